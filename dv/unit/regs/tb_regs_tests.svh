// TEST SEQUENCES

function automatic logic [15:0] vector_control(input int v);
  return 16'h4000 + 16'(16 * v + 12);
endfunction

task automatic set_mask(input int v, input bit masked);
  bar_write32(vector_control(v), {31'b0, masked});
endtask

task automatic fire(input int v);
  @(negedge clk);
  fire_valid  = 1'b1;
  fire_vector = VEC_W'(v);
  @(negedge clk);
  fire_valid = 1'b0;
endtask

// A clear of every function, which empties the queues they share
task automatic pulse_clear();
  @(negedge clk);
  ctl.clear = '1;
  ctl.all = (F > 1);
  @(negedge clk);
  ctl.clear = '0;
  ctl.all = 1'b0;
endtask

int expected_enable_acks = 0;

// The admin queues reach admin_sq_cfg_o and admin_cq_cfg_o for ctl.start,
// which follows an enable acknowledgement one cycle after its pulse.
task automatic check_admin_start(input int f, input string what);
  logic [31:0] aqa = (f == 0) ? m_aqa : m_fn_aqa[f];
  logic [63:0] asq = (f == 0) ? m_asq : m_fn_asq[f];
  logic [63:0] acq = (f == 0) ? m_acq : m_fn_acq[f];
  fw_wr((f == 0) ? 16'h008 : 16'h404 + 16'(32 * f), 32'h1);
  if (f == 0) begin
    m_enable_acked = m_cc[0];
    expected_enable_acks++;
  end else begin
    m_fn_enable_acked[f] = m_fn_cc[f][0];
  end
  @(negedge clk);
  ctl.start = F'(1) << f;
  #1;
  if ((F > 1 && int'(admin_sq_cfg.fn) != f) || admin_sq_cfg.qid !== '0 || admin_sq_cfg.create !== 1'b1 ||
      admin_sq_cfg.base !== asq[SX_HADDR_W-1:12] || admin_sq_cfg.size !== aqa[11:0] ||
      admin_sq_cfg.cqid !== '0 || admin_sq_cfg.vector !== '0 || admin_sq_cfg.ien !== 1'b1)
    fail($sformatf("%s: admin SQ configuration of function %0d: %p", what, f, admin_sq_cfg));
  if ((F > 1 && int'(admin_cq_cfg.fn) != f) || admin_cq_cfg.qid !== '0 || admin_cq_cfg.create !== 1'b1 ||
      admin_cq_cfg.base !== acq[SX_HADDR_W-1:12] || admin_cq_cfg.size !== aqa[27:16] ||
      int'(admin_cq_cfg.vector) != vec_base(f) || admin_cq_cfg.ien !== (vec_count(f) != 0))
    fail($sformatf("%s: admin CQ configuration of function %0d: %p", what, f, admin_cq_cfg));
  @(negedge clk);
  ctl.start = '0;
endtask

task automatic check_reset_state(input string what);
  bar_read_check(16'h0000, 8'd6, 3'd3, {what, ": controller registers"});
  for (int v = 0; v < int'(VECTORS); v += 7) begin
    bar_read_check(vector_control(v), 8'd0, 3'd2, {what, ": vector control"});
  end
  bar_read_check(16'h6000, 8'((VECTORS + 63) / 64 - 1), 3'd3, {what, ": PBA"});
  foreach (m_fw[key]) fw_check(16'(key), m_fw[key], {what, ": firmware register"});
  fw_check(16'h000, m_fw_status(), {what, ": FW_STATUS"});
  fw_check(16'h010, 32'h0, {what, ": FW_EVENT"});
  fw_check(16'h014, 32'h0, {what, ": FW_EVENT_LOST"});
  if (fatal !== 1'b0) fail({what, ": fatal_o set"});
  if (fw_irq !== 1'b0) fail({what, ": fw_irq_o set"});
  if (!idle) fail({what, ": idle_o low"});
endtask

task automatic test_reset_values();
  check_reset_state("reset");
  fw_check(16'h0FC, 32'h0, "unmapped firmware address");
  fw_check(16'h1000, 32'h0, "unmapped firmware address");
  for (int i = 0; i < 16; i++) begin
    fw_check(16'h040 + 16'(4 * i), m_fw_read(16'h040 + 16'(4 * i)), "MBX_SQE");
  end
endtask

task automatic test_controller_registers();
  logic [63:0] value;
  for (int i = 0; i < 40; i++) begin
    value = {$urandom, $urandom};
    case ($urandom_range(
        3
    ))
      0: bar_write32(16'h0014, value[31:0] & ~32'h1);
      1: bar_write(16'h0008, value, 8'hF0);
      2: bar_write32(16'h0010, value[31:0]);
      default: bar_write(16'h0010, {value[63:32] & ~32'h1, value[31:0]});
    endcase
    bar_drain();
    bar_read_check(16'h0008, 8'd1, 3'd3, "VS, INTMS, INTMC and CC");
    bar_read_check(16'h0014, 8'd0, 3'd2, "CC as a dword");
    if (cc !== m_cc) fail($sformatf("cc_o %h, model %h", cc, m_cc));
  end

  // Admin queue registers follow CC.EN and CSTS.RDY
  for (int i = 0; i < 24; i++) begin
    logic enable = i[0];
    logic ready = i[1];
    bar_write32(16'h0014, {m_cc[31:1], enable});
    @(negedge clk);
    csts.rdy = ready;
    bar_drain();
    bar_write32(16'h0024, $urandom);
    bar_write(16'h0028, {$urandom, $urandom});
    bar_write32(16'h0030, $urandom);
    bar_write32(16'h0034, $urandom);
    bar_drain();
    bar_read_check(16'h0018, 8'd3, 3'd3, "CSTS, AQA, ASQ and ACQ");
    check_admin_start(0, "admin queue registers");
  end
  @(negedge clk);
  csts = '0;
  bar_write32(16'h0014, 32'h0);
  bar_drain();

  for (int i = 0; i < 8; i++) begin
    @(negedge clk);
    csts = sx_csts_t'($urandom & 32'h3F);
    bar_read_check(16'h001C, 8'd0, 3'd2, "CSTS");
  end
  @(negedge clk);
  csts = '0;
endtask

task automatic write_table_entry(input int v, input bit masked);
  logic [63:0] beats[$];
  logic [ 7:0] strbs[$];
  beats.push_back({32'(v), MsgAddrBase + 32'(16 * v)});
  beats.push_back({31'b0, masked, MsgDataBase + 32'(v)});
  strbs.push_back(8'hFF);
  strbs.push_back(8'hFF);
  bar_write_burst(16'h4000 + 16'(16 * v), 3'd3, 2'b01, beats, strbs);
endtask

task automatic test_bursts_and_sizes();
  // Scratch values over the table with random 64-bit bursts, masks kept set
  int word = 0;
  while (word < int'(2 * VECTORS)) begin
    int beats = $urandom_range(1, 16);
    logic [63:0] data[$];
    logic [7:0] strb[$];
    if (word + beats > int'(2 * VECTORS)) beats = int'(2 * VECTORS) - word;
    for (int i = 0; i < beats; i++) begin
      data.push_back({$urandom, $urandom} | ((word + i) % 2 == 1 ? 64'h1_0000_0000 : 64'h0));
      strb.push_back(8'hFF);
    end
    bar_write_burst(16'h4000 + 16'(8 * word), 3'd3, 2'b01, data, strb);
    word += beats;
  end
  bar_drain();
  word = 0;
  while (word < int'(2 * VECTORS)) begin
    int beats = $urandom_range(1, 16);
    if (word + beats > int'(2 * VECTORS)) beats = int'(2 * VECTORS) - word;
    bar_read_check(16'h4000 + 16'(8 * word), 8'(beats - 1), 3'd3, "table burst read");
    word += beats;
  end

  // 32-bit bursts over the address dwords, strobes alternating with the lane
  for (int i = 0; i < 12; i++) begin
    int v = $urandom_range(VECTORS - 1);
    logic [63:0] data[$];
    logic [7:0] strb[$];
    data.push_back({32'h0, $urandom});
    strb.push_back(8'h0F);
    data.push_back({$urandom, 32'h0});
    strb.push_back(8'hF0);
    bar_write_burst(16'h4000 + 16'(16 * v), 3'd2, 2'b01, data, strb);
    bar_drain();
    bar_read_check(16'h4000 + 16'(16 * v), 8'd3, 3'd2, "32-bit table burst read");
    bar_read_check(16'h4000 + 16'(16 * v), 8'd1, 3'd3, "64-bit table read");
  end

  // Bursts across the controller registers with back-pressure on B and R
  ready_percent = 50;
  for (int i = 0; i < 6; i++) begin
    bar_read_check(16'h0000, 8'($urandom_range(6)), 3'd3, "register burst read");
    bar_read_check(16'h0000, 8'($urandom_range(13)), 3'd2, "register 32-bit burst read");
  end
  ready_percent = 100;

  // Pipelined reads return in order
  r_seen.delete();
  for (int i = 0; i < 6; i++) begin
    burst_t head;
    head.addr = 16'h0008;
    head.len = 8'd0;
    head.size = 3'd3;
    head.burst = 2'b01;
    head.id = 8'(8'h80 + i);
    head.fn = bar_fn;
    ar_queue.push_back(head);
  end
  while (r_seen.size() < 6) @(posedge clk);
  foreach (r_seen[i]) begin
    if (r_seen[i].id != 8'(8'h80 + i))
      fail($sformatf("pipelined read %0d has id %h", i, r_seen[i].id));
    if (r_seen[i].data != m_bar_read(16'h0008)) fail("pipelined read data");
  end
  r_seen.delete();

  // Leave every vector with its own address and data, masked
  for (int v = 0; v < int'(VECTORS); v++) write_table_entry(v, 1'b1);
  bar_drain();
endtask

task automatic check_consecutive(input longint cycles[$], input int count, input string what);
  if (cycles.size() != count) begin
    fail($sformatf("%s: %0d handshakes, expected %0d", what, cycles.size(), count));
  end else if (cycles[count-1] - cycles[0] != 64'(count - 1)) begin
    fail($sformatf("%s: %0d beats took %0d cycles", what, count, cycles[count-1] - cycles[0] + 1));
  end
endtask

task automatic test_throughput();
  logic [63:0] data[$];
  logic [ 7:0] strb[$];
  ready_percent = 100;

  w_handshake_cycles.delete();
  for (int i = 0; i < 16; i++) begin
    data.push_back({32'h1, MsgDataBase + 32'(i / 2)});
    strb.push_back(8'hFF);
  end
  for (int i = 0; i < 16; i += 2) data[i] = {32'(i / 2), MsgAddrBase + 32'(8 * i)};
  bar_write_burst(16'h4000, 3'd3, 2'b01, data, strb);
  bar_drain();
  check_consecutive(w_handshake_cycles, 16, "16-beat write burst");

  w_handshake_cycles.delete();
  for (int i = 0; i < 16; i++) bar_write(16'h0008, 64'h0, 8'hF0);
  bar_drain();
  check_consecutive(w_handshake_cycles, 16, "16 single-beat writes");

  // B held off while single-beat writes keep coming
  ready_percent = 0;
  for (int i = 0; i < 12; i++) bar_write(16'h0008, 64'h0, 8'hF0);
  repeat (40) @(posedge clk);
  ready_percent = 100;
  bar_drain();

  r_handshake_cycles.delete();
  bar_read_check(16'h4000, 8'd15, 3'd3, "16-beat read burst");
  check_consecutive(r_handshake_cycles, 16, "16-beat read burst");
endtask

// One doorbell write of the given kind; size 2 for a dword, 3 for both dwords of a word
task automatic ring(input int qid, input bit cq, input logic [15:0] value);
  int stride = 4 << m_dstrd();
  int addr = 'h1000 + (2 * qid + int'(cq)) * stride;
  if (addr >= 'h4000) return;
  bar_write32(16'(addr), {$urandom & 32'hFFFF_0000 | 32'(value)});
endtask

longint last_sq_cycle = 0;
longint last_cq_cycle = 0;

always @(posedge clk) begin
  if (sq_db_valid) last_sq_cycle <= cycle;
  if (cq_db_valid) last_cq_cycle <= cycle;
end

task automatic test_doorbells();
  for (int dstrd = 0; dstrd < 4; dstrd++) begin
    set_dstrd(2'(dstrd));
    bar_read_check(16'h0000, 8'd0, 3'd3, "CAP with DSTRD");
    for (int i = 0; i < 60; i++) begin
      int qid = ($urandom_range(9) == 0) ? $urandom_range(1535) : $urandom_range(70);
      ring(qid, 1'($urandom_range(1)), 16'($urandom));
      if ($urandom_range(3) == 0) bar_drain();
    end

    // Dwords between strided doorbells are not doorbells
    if (dstrd > 0) begin
      for (int i = 0; i < 8; i++) begin
        int qid = $urandom_range(64);
        bar_write32(16'h1000 + 16'((2 * qid) * (4 << dstrd) + 4 * $urandom_range(1, (1 << dstrd) - 1
                    )), $urandom);
      end
    end
    bar_drain();
    repeat (4) @(posedge clk);
    if (sq_expected.size() != 0 || cq_expected.size() != 0) begin
      fail($sformatf(
           "DSTRD %0d: %0d SQ and %0d CQ doorbells missing",
           dstrd,
           sq_expected.size(),
           cq_expected.size()
           ));
      sq_expected.delete();
      cq_expected.delete();
    end
    fw_check_events($sformatf("doorbells with DSTRD %0d", dstrd));
  end

  // A 64-bit write carries an SQ tail and a CQ head that leave together
  set_dstrd(2'd0);
  for (int i = 0; i < 10; i++) begin
    int qid = $urandom_range((F > 1) ? sq_count(0) : QidLimit - 1);
    bar_write(16'h1000 + 16'(8 * qid), {16'h0, 16'($urandom), 16'h0, 16'($urandom)});
    bar_drain();
    if (last_sq_cycle != last_cq_cycle)
      fail("SQ and CQ doorbells of one write in different cycles");
  end

  // Doorbell reads return 0
  bar_read_check(16'h1000, 8'd7, 3'd3, "doorbell read");

  // Dropped while run is low
  @(negedge clk);
  ctl.run = 1'b0;
  for (int i = 0; i < 10; i++) ring($urandom_range(64), 1'($urandom_range(1)), 16'($urandom));
  bar_drain();
  @(negedge clk);
  ctl.run = 1'b1;
  repeat (4) @(posedge clk);
  fw_check_events("doorbells while run is low");
endtask

task automatic test_bar_events();
  bar_write(16'h0010, 64'h0000_4001_0000_0000, 8'h30);
  bar_write(16'h4000, 64'h1234_5678_9ABC_DEF0, 8'h03);
  bar_write(16'h1008, 64'h0, 8'h01);
  // Doorbells past the QID field: both of one beat, and one beside a partial dword
  bar_write(16'h1000 + 16'(8 * 200), 64'h0000_1234_0000_5678);
  bar_write(16'h1000 + 16'(8 * 300), 64'h0000_0000_0000_0042, 8'h3F);
  bar_write(16'h1000 + 16'(8 * 301), 64'h0000_0043_0000_0000, 8'hF1);
  bar_drain();
  bar_read_check(16'h0010, 8'd0, 3'd3, "CC after a partial write");
  bar_read_check(16'h4000, 8'd0, 3'd3, "table after a partial write");
  fw_check_events("partial BAR writes");
endtask

// MSI-X grant-or-pend with a write or a function-mask change at each offset
// around a fire. Offsets are measured from the W handshake of the write.
int offset_seen[string][int];

task automatic scenario(input string kind, input int v, input int delay);
  int grants_before = grants[v];
  int messages_before = messages[v];
  longint fire_cycle;
  longint write_cycle;

  // Starting state
  case (kind)
    "unmask", "unmask_pending", "fmask": set_mask(v, 1'b1);
    default: set_mask(v, 1'b0);
  endcase
  bar_drain();
  if (kind == "unmask_pending" || kind == "fmask") begin
    if (kind == "fmask") begin
      set_mask(v, 1'b0);
      bar_drain();
      @(negedge clk);
      pcie.msix_fmask = 1'b1;
    end
    fire(v);
  end
  wait_idle();
  grants_before   = grants[v];
  messages_before = messages[v];

  w_handshake_cycles.delete();
  fork
    begin
      if (kind == "fmask") begin
        @(negedge clk);
        repeat (4) @(negedge clk);
        pcie.msix_fmask = 1'b0;
        write_cycle = cycle;
      end else begin
        repeat (3) @(negedge clk);
        set_mask(v, kind == "mask");
        while (w_handshake_cycles.size() == 0) @(posedge clk);
        write_cycle = w_handshake_cycles[0];
      end
    end
    begin
      @(negedge clk);
      repeat (delay) @(negedge clk);
      fire_valid  = 1'b1;
      fire_vector = VEC_W'(v);
      fire_cycle  = cycle;
      @(negedge clk);
      fire_valid = 1'b0;
    end
  join
  bar_drain();
  wait_idle();
  offset_seen[kind][int'(fire_cycle-write_cycle)] = 1;
  $display("%s vector %0d: fire at %0d cycles from the change, %0d grants", kind, v,
           fire_cycle - write_cycle, grants[v] - grants_before);

  if (messages[v] - messages_before != grants[v] - grants_before) begin
    fail($sformatf(
         "%s vector %0d fire offset %0d: %0d messages for %0d grants",
         kind,
         v,
         fire_cycle - write_cycle,
         messages[v] - messages_before,
         grants[v] - grants_before
         ));
  end
  bar_read_check(16'h6000, 8'((VECTORS + 63) / 64 - 1), 3'd3, {kind, ": PBA"});
  bar_read_check(vector_control(v), 8'd0, 3'd2, {kind, ": vector control"});

  // Back to masked and not pending
  set_mask(v, 1'b0);
  set_mask(v, 1'b1);
  bar_drain();
  wait_idle();
endtask

task automatic test_msix_offsets();
  string kinds[4] = '{"unmask", "unmask_pending", "mask", "fmask"};
  foreach (kinds[k]) begin
    for (int delay = 0; delay < 10; delay++) begin
      scenario(kinds[k], (delay * 7 + k) % int'(VECTORS), delay);
    end
    for (int offset = -2; offset <= 2; offset++) begin
      if (!offset_seen[kinds[k]].exists(offset)) begin
        fail($sformatf("%s: fire offset %0d not reached", kinds[k], offset));
      end
    end
  end
endtask

task automatic test_msix_function_mask();
  // Pending vectors leave one per cycle once the function opens
  for (int round = 0; round < 2; round++) begin
    for (int v = 0; v < int'(VECTORS); v++) set_mask(v, v % 3 == 0);
    bar_drain();
    @(negedge clk);
    if (round == 0) pcie.msix_fmask = 1'b1;
    else pcie.msix_en = 1'b0;
    for (int v = 0; v < int'(VECTORS); v += 2) fire(v);
    repeat (3) @(negedge clk);
    bar_read_check(16'h6000, 8'((VECTORS + 63) / 64 - 1), 3'd3, "PBA with the function closed");
    @(negedge clk);
    pcie.msix_fmask = 1'b0;
    pcie.msix_en = 1'b1;
    wait_idle();
    for (int v = 0; v < int'(VECTORS); v++) set_mask(v, 1'b0);
    bar_drain();
    wait_idle();
    if (m_pba != '0) fail("model PBA not empty after every vector was opened");
    bar_read_check(16'h6000, 8'((VECTORS + 63) / 64 - 1), 3'd3, "PBA after the function opened");
    for (int v = 0; v < int'(VECTORS); v++) begin
      if (messages[v] != grants[v]) begin
        fail($sformatf("vector %0d: %0d messages for %0d grants", v, messages[v], grants[v]));
      end
    end
  end
  for (int v = 0; v < int'(VECTORS); v++) set_mask(v, 1'b1);
  bar_drain();
endtask

bit random_traffic = 0;

// Random fires every cycle with mask writes, function changes and back-pressure
task automatic test_msix_random(input int cycles);
  random_traffic = 1;
  fork
    begin
      for (int i = 0; i < cycles; i++) begin
        @(negedge clk);
        fire_valid  = ($urandom_range(99) < 40);
        fire_vector = VEC_W'($urandom_range(VECTORS - 1));
        msg_ready   = ($urandom_range(99) < 60);
        if ($urandom_range(99) < 2) pcie.msix_fmask = !pcie.msix_fmask;
        if ($urandom_range(199) == 0) pcie.msix_en = !pcie.msix_en;
      end
      @(negedge clk);
      fire_valid = 1'b0;
      random_traffic = 0;
    end
    begin
      while (random_traffic) begin
        int v = $urandom_range(VECTORS - 1);
        case ($urandom_range(
            3
        ))
          0: bar_write(16'h4000 + 16'(16 * v + 8), {31'b0, 1'($urandom), MsgDataBase + 32'(v)});
          1: begin
            burst_t head;
            head.addr = 16'h4000 + 16'(16 * v);
            head.len = 8'($urandom_range(3));
            head.size = 3'd3;
            head.burst = 2'b01;
            head.id = 8'hEE;
            head.fn = bar_fn;
            ar_queue.push_back(head);
          end
          default: set_mask(v, 1'($urandom));
        endcase
        repeat ($urandom_range(4)) @(posedge clk);
        if (aw_queue.size() > 4) bar_drain();
      end
    end
  join
  bar_drain();
  while (ar_queue.size() != 0) @(posedge clk);
  repeat (20) @(posedge clk);
  r_seen.delete();

  // Open everything and let every grant out
  @(negedge clk);
  msg_ready = 1'b1;
  pcie.msix_fmask = 1'b0;
  pcie.msix_en = 1'b1;
  for (int v = 0; v < int'(VECTORS); v++) set_mask(v, 1'b0);
  bar_drain();
  wait_idle();
  if (m_pba != '0) fail("model PBA not empty after the random run");
  bar_read_check(16'h6000, 8'((VECTORS + 63) / 64 - 1), 3'd3, "PBA after the random run");
  for (int v = 0; v < int'(VECTORS); v++) begin
    if (grants[v] > 0 && (messages[v] == 0 || last_message[v] <= last_grant[v])) begin
      fail($sformatf("vector %0d: last grant at %0d has no message after it", v, last_grant[v]));
    end
  end
  for (int v = 0; v < int'(VECTORS); v++) set_mask(v, 1'b1);
  bar_drain();
endtask

task automatic test_firmware_registers();
  logic [15:0] addrs[$];
  foreach (m_fw[key]) addrs.push_back(16'(key));
  addrs.push_back(16'h000);
  addrs.push_back(16'h00C);
  addrs.push_back(16'h010);
  addrs.push_back(16'h014);
  addrs.push_back(16'h018);
  addrs.push_back(16'h020);
  addrs.push_back(16'h044);
  addrs.push_back(16'h0FC);
  addrs.push_back(16'h114);
  addrs.push_back(16'h12C);
  addrs.push_back(16'h194);
  addrs.push_back(16'h240);
  addrs.push_back(16'h400);
  for (int i = 0; i < 200; i++) begin
    logic [15:0] addr = addrs[$urandom_range(addrs.size()-1)];
    logic [31:0] data = $urandom;
    logic [ 3:0] strb = ($urandom_range(1) == 0) ? 4'hF : 4'($urandom);
    fw_wr(addr, data, strb);
    m_fw_write(addr, data, strb);
    addr = addrs[$urandom_range(addrs.size()-1)];
    fw_check(addr, m_fw_read(addr), "firmware register");
    check_fw_cfg("firmware configuration");
  end
  foreach (m_fw[key]) fw_check(16'(key), m_fw[key], "firmware register sweep");
  if (enable_acks != expected_enable_acks) fail("enable acknowledge without an FW_CTRL write");
endtask

// Each AR is offered as soon as the one before it is taken, and R is held off at
// first, so an address arrives while the previous read still waits for its data.
task automatic test_firmware_read_queue();
  logic [15:0] keys[$];
  logic [15:0] addrs[$];
  logic [31:0] expected[$];
  logic [31:0] data;
  int issued;
  int returned;
  int hold;

  foreach (m_fw[key]) keys.push_back(16'(key));
  foreach (keys[i]) begin
    data = $urandom;
    fw_wr(keys[i], data, 4'hF);
    m_fw_write(keys[i], data, 4'hF);
  end

  for (int round = 0; round < 50; round++) begin
    addrs.delete();
    expected.delete();
    for (int i = 0; i < 4; i++) begin
      addrs.push_back(keys[$urandom_range(keys.size()-1)]);
      expected.push_back(m_fw_read(addrs[i]));
    end
    issued = 0;
    returned = 0;
    hold = $urandom_range(1, 6);
    @(negedge clk);
    fw_req.ar_valid = 1'b1;
    fw_req.ar_addr  = addrs[0];
    fw_req.r_ready  = 1'b0;
    while (returned < 4) begin
      @(posedge clk);
      if (fw_req.r_ready && fw_rsp.r_valid) begin
        if (fw_rsp.r_data !== expected[returned])
          fail($sformatf(
               "queued firmware read %0d of %h: %h expected %h",
               returned,
               addrs[returned],
               fw_rsp.r_data,
               expected[returned]
               ));
        returned++;
      end
      if (fw_req.ar_valid && fw_rsp.ar_ready) issued++;
      @(negedge clk);
      fw_req.ar_valid = (issued < 4);
      if (issued < 4) fw_req.ar_addr = addrs[issued];
      if (hold > 0) hold--;
      fw_req.r_ready = (hold == 0) && ($urandom_range(0, 2) != 0);
    end
    fw_req.ar_valid = 1'b0;
    fw_req.r_ready  = 1'b0;
  end
endtask

task automatic check_irq(input string what);
  logic [31:0] status;
  repeat (3) @(posedge clk);
  status = m_fw_status();
  if (fw_irq !== |(status & m_fw[32'h004] & m_fw_bits[32'h004])) begin
    fail($sformatf(
         "%s: fw_irq_o %b for status %h and enable %h", what, fw_irq, status, m_fw[32'h004]));
  end
endtask

task automatic test_firmware_status();
  int acks;
  for (int en = 0; en < 16; en++) begin
    fw_wr(16'h004, 32'(en));
    m_fw_write(16'h004, 32'(en), 4'hF);
    check_irq("idle status");

    @(negedge clk);
    mbx_count = 2'($urandom_range(1, 2));
    mbx_slot  = SX_SLOT_W'($urandom);
    check_irq("mailbox");
    fw_check(16'h000, m_fw_status(), "FW_STATUS with mailbox");
    fw_check(16'h020, m_fw_read(16'h020), "MBX_HEAD");
    @(negedge clk);
    mbx_count = 2'd0;

    bar_write32(16'h0014, 32'h1);
    bar_drain();
    check_irq("enable request");
    fw_check(16'h000, m_fw_status(), "FW_STATUS with an enable request");
    fw_check(16'h00C, m_cc, "FW_CC");
    acks = enable_acks;
    fw_wr(16'h008, 32'h1);
    m_enable_acked = m_cc[0];
    repeat (2) @(posedge clk);
    if (enable_acks != acks + 1) fail("FW_CTRL write did not pulse the enable acknowledge once");
    check_irq("enable acknowledged");
    fw_check(16'h000, m_fw_status(), "FW_STATUS after the acknowledge");

    // A CC.SHN write alone does not raise FW_STATUS[3], only sx_ctl does.
    bar_write32(16'h0014, 32'h4001);
    bar_drain();
    check_irq("CC.SHN written");
    fw_check(16'h000, m_fw_status(), "FW_STATUS after a CC.SHN write");
    if (m_fw_status() & 32'h8) fail("model raised FW_STATUS[3] on a CC.SHN write");
    @(negedge clk);
    fw_flush_request = 1'b1;
    check_irq("shutdown request");
    fw_check(16'h000, m_fw_status(), "FW_STATUS with a shutdown request");
    @(negedge clk);
    fw_flush_request = 1'b0;
    bar_write32(16'h0014, 32'h0);
    bar_drain();
    bar_write32(16'h0014, 32'h1);
    bar_drain();
    fw_check(16'h000, m_fw_status(), "FW_STATUS after CC.EN cleared and set");
    @(negedge clk);
    csts.rdy = 1'b1;
    fw_check(16'h000, m_fw_status(), "FW_STATUS with CSTS.RDY");
    @(negedge clk);
    csts.rdy = 1'b0;
    bar_write32(16'h0014, 32'h0);
    bar_drain();

    @(negedge clk);
    ev_valid[0] = 1'b1;
    ev[0] = '{fn: '0, code: SX_EV_SQ_DOORBELL, detail: 1'b0, qid: SX_QID_W'(en), info: 16'(en)};
    m_push_event({1'b1, 3'b0, SX_EV_SQ_DOORBELL, 1'b0, 7'(en), 16'(en)});
    @(negedge clk);
    ev_valid = '0;
    check_irq("event pending");
    fw_check_events("status event");
    check_irq("events read");
  end
  fw_wr(16'h004, 32'h0);
  m_fw_write(16'h004, 32'h0, 4'hF);

  for (int i = 0; i < 16; i++)
    fw_check(16'h040 + 16'(4 * i), m_fw_read(16'h040 + 16'(4 * i)), "MBX_SQE");

  // MBX_POP releases the head only when there is one
  mbx_pops = 0;
  @(negedge clk);
  mbx_count = 2'd2;
  fw_wr(16'h024, $urandom);
  @(negedge clk);
  mbx_count = 2'd0;
  fw_wr(16'h024, $urandom);
  repeat (2) @(posedge clk);
  if (mbx_pops != 1) fail($sformatf("MBX_POP gave %0d pops, expected 1", mbx_pops));
endtask

task automatic post_answer(input logic [31:0] dw0, input int slot, input logic [14:0] status,
                           output longint b_cycle);
  sx_mbx_answer_t answer;
  fw_wr(16'h028, dw0);
  m_fw_write(16'h028, dw0, 4'hF);
  answer.slot = SX_SLOT_W'(slot);
  answer.status = status;
  answer.dw0 = dw0;
  answer_expected.push_back(answer);
  fw_write(16'h02C, {8'h0, 8'(slot), 1'b0, status}, 4'hF, b_cycle);
endtask

task automatic test_mailbox();
  longint b_cycle;
  longint ready_cycle;
  @(negedge clk);
  mbx_answer_ready = 1'b0;
  post_answer($urandom, $urandom_range(SX_CFG.slots - 1), 15'($urandom), b_cycle);
  post_answer($urandom, $urandom_range(SX_CFG.slots - 1), 15'($urandom), b_cycle);
  fork
    post_answer($urandom, $urandom_range(SX_CFG.slots - 1), 15'($urandom), b_cycle);
    begin
      repeat (30) @(negedge clk);
      mbx_answer_ready = 1'b1;
      ready_cycle = cycle;
    end
  join
  if (b_cycle <= ready_cycle) fail("MBX_ANSWER B returned while the answer queue was full");
  repeat (4) @(posedge clk);
  if (answer_expected.size() != 0) fail("mailbox answers not delivered");

  // A controller clear empties the answer queue
  @(negedge clk);
  mbx_answer_ready = 1'b0;
  post_answer($urandom, 1, 15'h0, b_cycle);
  pulse_clear();
  answer_expected.delete();
  repeat (2) @(posedge clk);
  if (mbx_answer_valid) fail("answer queue not emptied by ctl.clear");
  @(negedge clk);
  mbx_answer_ready = 1'b1;
endtask

task automatic test_mailbox_park();
  logic [31:0] data;
  logic [31:0] read_value;
  int parks_before;
  longint b_cycle;

  // Every write pulses once with bits 23:16 as the slot
  parks_before = parks;
  for (int i = 0; i < 40; i++) begin
    data = $urandom;
    if (i < 2) data[16+:SX_SLOT_W] = (i == 0) ? '0 : '1;
    park_expected.push_back(int'(data[16+:SX_SLOT_W]));
    fw_write(16'h030, data, 4'hF, b_cycle);
    if (park_expected.size() != 0) begin
      repeat (2) @(posedge clk);
      if (park_expected.size() != 0) fail("MBX_PARK write gave no pulse");
    end
  end
  if (parks != parks_before + 40)
    fail($sformatf("%0d park pulses for 40 writes", parks - parks_before));

  // Neighbouring addresses and reads give none, and the register reads zero
  fw_wr(16'h034, $urandom);
  fw_wr(16'h038, $urandom);
  fw_read(16'h030, read_value);
  if (read_value != 32'h0) fail($sformatf("MBX_PARK read %h, expected 0", read_value));
  repeat (4) @(posedge clk);
  if (parks != parks_before + 40) fail("park pulse without an MBX_PARK write");

  // Back to back with other mailbox writes
  park_expected.push_back(5);
  fw_wr(16'h030, 32'h0005_0000);
  fw_wr(16'h024, $urandom);
  park_expected.push_back(SX_CFG.slots - 1);
  fw_wr(16'h030, 32'(SX_CFG.slots - 1) << 16);
  repeat (4) @(posedge clk);
  if (park_expected.size() != 0) fail("MBX_PARK pulses missing");
endtask

task automatic inject(input logic [SOURCES-1:0] valid, input sx_event_t events[SOURCES]);
  @(negedge clk);
  ev_valid = valid;
  for (int s = 0; s < int'(SOURCES); s++) begin
    ev[s] = events[s];
    if (valid[s]) begin
      m_push_event({1'b1, 3'(events[s].fn), events[s].code, events[s].detail, 7'(events[s].qid),
                    events[s].info});
    end
  end
  @(negedge clk);
  ev_valid = '0;
endtask

task automatic test_events();
  sx_event_t events[SOURCES];
  for (int round = 0; round < 20; round++) begin
    int cycles = $urandom_range(1, 4);
    for (int c = 0; c < cycles; c++) begin
      for (int s = 0; s < int'(SOURCES); s++) begin
        events[s].code = ($urandom_range(1) == 0) ? SX_EV_SQ_DOORBELL :
            sx_event_e'($urandom_range(1, 7));
        if (events[s].code inside {SX_EV_SQE_FETCH, SX_EV_CQE_WRITE, SX_EV_MSIX_WRITE}) begin
          events[s].code = SX_EV_FTL_PROTOCOL;
        end
        events[s].fn   = '0;
        events[s].qid  = SX_QID_W'($urandom);
        events[s].info = 16'($urandom);
      end
      inject(SOURCES'($urandom), events);
    end
    if (fatal) fail("fatal_o set by an event that is not fatal");
    fw_check_events("event queue");
  end

  // Fatal events, and ctl.clear. The PF reads ready, because the flags of a
  // function with CC.EN 0, RDY 0 and no drain are dropped at once.
  csts.rdy = 1'b1;
  for (int code = int'(SX_EV_SQE_FETCH); code <= int'(SX_EV_MSIX_WRITE); code++) begin
    for (int s = 0; s < int'(SOURCES); s++) begin
      events[s] = '{fn: '0, code: sx_event_e'(code), detail: 1'b0, qid: '0, info: 16'(s)};
    end
    inject(SOURCES'(1) << (code % SOURCES), events);
    @(posedge clk);
    if (!fatal) fail($sformatf("event code %0d did not raise fatal_o", code));
    fw_check(16'h000, m_fw_status(), "FW_STATUS with an event");
    pulse_clear();
    event_expected.delete();
    event_counts.delete();
    event_lost_expected = 0;
    @(posedge clk);
    if (fatal) fail("fatal_o not cleared by ctl.clear");
    fw_check(16'h010, 32'h0, "FW_EVENT after ctl.clear");
  end

  // The same events with the PF disabled set nothing
  csts.rdy = 1'b0;
  for (int s = 0; s < int'(SOURCES); s++) begin
    events[s] = '{fn: '0, code: SX_EV_CQE_WRITE, detail: 1'b0, qid: '0, info: 16'(s)};
  end
  inject(SOURCES'(1), events);
  @(posedge clk);
  if (fatal) fail("event code 4 raised fatal_o of a disabled function");
  event_expected.delete();
  event_counts.delete();
  event_lost_expected = 0;
  pulse_clear();
  @(posedge clk);
endtask

// Reset in the middle of BAR, MSI-X and event traffic, then an access in the
// first cycle after the reset ends
task automatic test_reset_mid_traffic();
  for (int v = 0; v < int'(VECTORS); v += 3) set_mask(v, 1'b0);
  for (int i = 0; i < 6; i++) write_table_entry($urandom_range(VECTORS - 1), 1'b0);
  fork
    begin
      repeat (20) begin
        @(negedge clk);
        fire_valid = 1'b1;
        fire_vector = VEC_W'($urandom_range(VECTORS - 1));
        ev_valid = SOURCES'($urandom);
      end
    end
    begin
      repeat (9) @(negedge clk);
      rst_n = 1'b0;
    end
  join
  @(negedge clk);
  fire_valid = 1'b0;
  ev_valid   = '0;
  aw_queue.delete();
  w_queue.delete();
  ar_queue.delete();
  b_expected.delete();
  b_sent = 0;
  b_received = 0;
  r_seen.delete();
  m_reset();
  for (int v = 0; v < int'(VECTORS); v++) begin
    grants[v]   = 0;
    messages[v] = 0;
  end
  repeat (3) @(negedge clk);
  @(posedge clk);
  #1 rst_n = 1'b1;
  bar_write32(16'h0024, 32'h0003_0007);
  bar_read_check(16'h0020, 8'd0, 3'd3, "AQA in the first cycle after reset");
  bar_drain();
  bar_read_check(16'h0020, 8'd0, 3'd3, "AQA after reset");
  bar_write32(16'h0024, 32'h0);
  bar_drain();
  check_reset_state("after reset in traffic");
endtask


// A fire that finds its vector's message queued and not yet issued rides on it.
task automatic test_msix_merge();
  int v = 5;
  int grants_before;
  int merges_before;
  set_mask(v, 1'b0);
  bar_drain();
  wait_idle();
  @(negedge clk);
  msg_ready = 1'b0;
  grants_before = grants[v];
  merges_before = merges;
  fire(v);
  repeat (4) @(negedge clk);
  fire(v);
  fire(v);
  repeat (4) @(negedge clk);
  if (grants[v] != grants_before + 1) fail($sformatf("merge: %0d grants for three fires while queued",
                                                    grants[v] - grants_before));
  if (merges != merges_before + 2) fail("merge: fires on a queued vector not merged");

  // Taken in the cycle of a fire, the message still counts as queued for it
  @(negedge clk);
  msg_ready = 1'b1;
  fire_valid = 1'b1;
  fire_vector = VEC_W'(v);
  @(negedge clk);
  msg_ready = 1'b0;
  fire_valid = 1'b0;
  repeat (2) @(negedge clk);
  if (grants[v] != grants_before + 1) fail("merge: fire in the issue cycle not merged");

  // Two cycles after the issue the vector takes a new grant
  fire(v);
  repeat (2) @(negedge clk);
  if (grants[v] != grants_before + 2) fail("merge: fire after the issue report not granted");
  @(negedge clk);
  msg_ready = 1'b1;
  wait_idle();
  set_mask(v, 1'b1);
  bar_drain();
endtask

// FLR clears the MSI-X state, the admin queue registers and CC. A plain clear keeps them.
task automatic test_flr_clear();
  for (int round = 0; round < 2; round++) begin
    for (int v = 0; v < int'(VECTORS); v += 4) write_table_entry(v, 1'b0);
    bar_write32(16'h0024, 32'h001F_000F);
    bar_write(16'h0028, 64'h0000_0001_2345_6000);
    bar_write(16'h0030, 64'h0000_0002_3456_7000);
    bar_drain();
    bar_write32(16'h0014, 32'h0046_0001);
    bar_drain();
    @(negedge clk);
    pcie.msix_fmask = 1'b1;
    for (int v = 0; v < int'(VECTORS); v += 8) fire(v);
    @(negedge clk);
    ctl.clear = '1;
    ctl.flr = (round == 1) ? '1 : '0;
    ctl.all = (F > 1);
    @(negedge clk);
    ctl.clear = '0;
    ctl.flr = '0;
    ctl.all = 1'b0;
    if (round == 1) begin
      m_cc = '0;
      m_aqa = '0;
      m_asq = '0;
      m_acq = '0;
      for (int f = 0; f < int'(F); f++) begin
        m_fn_cc[f] = '0;
        m_fn_aqa[f] = '0;
        m_fn_asq[f] = '0;
        m_fn_acq[f] = '0;
      end
    end
    @(negedge clk);
    pcie.msix_fmask = 1'b0;
    bar_read_check(16'h0000, 8'd6, 3'd3, $sformatf("controller registers after clear %0d", round));
    bar_read_check(16'h4000, 8'(2 * VECTORS - 1), 3'd3, $sformatf("table after clear %0d", round));
    bar_read_check(16'h6000, 8'((VECTORS + 63) / 64 - 1), 3'd3, "PBA after clear");
    if (cc !== m_cc) fail("cc_o after clear");
    bar_write32(16'h0014, 32'h0);
    bar_drain();
    for (int v = 0; v < int'(VECTORS); v++) set_mask(v, 1'b0);
    bar_drain();
    wait_idle();
    for (int v = 0; v < int'(VECTORS); v++) set_mask(v, 1'b1);
    bar_drain();
  end
  // Written again, every entry works as before
  for (int v = 0; v < int'(VECTORS); v++) write_table_entry(v, 1'b1);
  bar_drain();
  bar_read_check(16'h4000, 8'(2 * VECTORS - 1), 3'd3, "table written after FLR");
endtask

// A pending vector that opens in a drain loses its PBA bit and sends nothing,
// then or after run rises, whether its mask, the function mask or MSI-X enable
// opened it. A fire while run is low sends nothing and sets no PBA bit.
task automatic test_release_stopped();
  int v = 3;
  int previous;
  write_table_entry(v, 1'b1);
  bar_drain();
  for (int round = 0; round < 3; round++) begin
    fire(v);
    repeat (3) @(negedge clk);
    if (!m_pba[v]) fail("masked fire set no PBA bit");
    previous = messages[v];
    if (round != 0) begin
      pcie.msix_fmask = (round == 1);
      pcie.msix_en = (round != 2);
      set_mask(v, 1'b0);
      bar_drain();
      repeat (3) @(negedge clk);
      if (!m_pba[v]) fail("PBA bit lost by an unmask under a closed function");
    end
    @(negedge clk);
    ctl.run = 1'b0;
    ctl.drain = 1'b1;
    repeat (2) @(negedge clk);
    if (round == 0) begin
      set_mask(v, 1'b0);
      bar_drain();
    end else begin
      pcie.msix_fmask = 1'b0;
      pcie.msix_en = 1'b1;
    end
    repeat (20) @(negedge clk);
    if (m_pba[v]) fail($sformatf("round %0d: model PBA bit kept by a release in a drain", round));
    bar_read_check(16'h6000, 8'd0, 3'd3, "PBA after a release in a drain");
    if (!idle) fail("idle_o low after a release in a drain");

    // Fires in the drain, on the open vector and then masked
    fire(v);
    set_mask(v, 1'b1);
    bar_drain();
    fire(v);
    repeat (3) @(negedge clk);
    if (m_pba[v]) fail("fire in a drain set the PBA bit");
    bar_read_check(16'h6000, 8'd0, 3'd3, "PBA after fires in a drain");
    ctl.drain = 1'b0;
    @(negedge clk);
    ctl.run = 1'b1;
    repeat (20) @(negedge clk);
    if (messages[v] != previous) fail($sformatf("round %0d: message of a vector released in a drain", round));
  end

  // Running, the release leaves at once and idle_o drops in the write cycle
  fire(v);
  repeat (3) @(negedge clk);
  set_mask(v, 1'b0);
  bar_drain();
  wait_idle();
  if (messages[v] != previous + 1) fail("unmask of a pending vector while running sent no message");
  set_mask(v, 1'b1);
  bar_drain();
endtask

// An unmask after a completed shutdown clears the PBA bit and sends nothing,
// then or after the next enable, and so does one with CC.EN clear.
task automatic test_halted_unmask();
  int v = 5;
  int previous;
  write_table_entry(v, 1'b1);
  bar_write32(16'h0014, 32'h0000_0001);
  bar_drain();
  fire(v);
  repeat (3) @(negedge clk);
  if (!m_pba[v]) fail("masked fire set no PBA bit");
  previous = messages[v];
  ctl.run = 1'b0;
  csts.rdy = 1'b1;
  csts.shst = SX_SHST_COMPLETE;
  set_mask(v, 1'b0);
  bar_drain();
  repeat (20) @(negedge clk);
  if (m_pba[v]) fail("model PBA bit kept by an unmask after SHST 10b");
  bar_read_check(16'h6000, 8'd0, 3'd3, "PBA after an unmask after SHST 10b");
  csts.shst = SX_SHST_NORMAL;
  csts.rdy = 1'b0;
  ctl.run = 1'b1;
  repeat (20) @(negedge clk);
  if (messages[v] != previous) fail("unmask after SHST 10b sent a message");

  // Disabled with SHST still 10b: the same
  set_mask(v, 1'b1);
  bar_write32(16'h0014, 32'h0000_0000);
  bar_drain();
  fire(v);
  repeat (3) @(negedge clk);
  if (!m_pba[v]) fail("masked fire set no PBA bit");
  ctl.run = 1'b0;
  csts.shst = SX_SHST_COMPLETE;
  set_mask(v, 1'b0);
  bar_drain();
  repeat (20) @(negedge clk);
  if (m_pba[v]) fail("model PBA bit kept by an unmask with CC.EN clear");
  bar_read_check(16'h6000, 8'd0, 3'd3, "PBA after an unmask with CC.EN clear");
  csts.shst = SX_SHST_NORMAL;
  ctl.run = 1'b1;
  repeat (20) @(negedge clk);
  if (messages[v] != previous) fail("unmask with CC.EN clear sent a message");
  set_mask(v, 1'b1);
  bar_drain();
endtask

// Reads one 64-bit word through BAR0 without the model.
task automatic bar_read_raw(input logic [15:0] addr, output logic [63:0] data);
  burst_t head;
  head.addr = addr;
  head.len = 8'd0;
  head.size = 3'd3;
  head.burst = 2'b01;
  head.id = 8'(next_id++);
  head.fn = bar_fn;
  r_seen.delete();
  ar_queue.push_back(head);
  while (r_seen.size() < 1) @(posedge clk);
  data = r_seen[0].data;
  r_seen.delete();
endtask

// Three vectors pend under the function mask, which is cleared `offset` cycles
// before a drain starts. The vectors granted before the drain are the lowest
// `offset` of them, one per cycle. The others lose their PBA bits and send no
// message, in the drain or after run rises again.
task automatic release_before_drain(input int offset, input int round);
  localparam int Pending = 3;
  localparam int Watch = 12;
  int pending[$];
  logic [63:0] pending_bits = '0;
  logic [63:0] pba;
  int messages_before[Pending];
  logic [VECTORS-1:0] seen_grant[Watch];
  bit seen_fmask[Watch];
  bit seen_run[Watch];
  int dut_grants[Pending];
  bit counting = 1;
  int open_at = -1;
  int drain_at = -1;
  string what = $sformatf("release %0d cycles before a drain, round %0d", offset, round);

  // Three vectors of the first 64, lowest first
  while (pending.size() < Pending) begin
    int v = $urandom_range((VECTORS > 64 ? 64 : VECTORS) - 1);
    if (!pending_bits[v]) begin
      pending_bits[v] = 1'b1;
      pending.push_back(v);
    end
  end
  pending.sort();

  // Pending under the function mask, each vector unmasked
  foreach (pending[i]) write_table_entry(pending[i], 1'b0);
  bar_drain();
  wait_idle();
  @(negedge clk);
  pcie.msix_fmask = 1'b1;
  foreach (pending[i]) fire(pending[i]);
  repeat (3) @(negedge clk);
  bar_read_raw(16'h6000, pba);
  if (pba !== pending_bits) begin
    fail($sformatf("%s: PBA %h before the release, expected %h", what, pba, pending_bits));
    @(negedge clk);
    pcie.msix_fmask = 1'b0;
    return;
  end
  foreach (pending[i]) begin
    messages_before[i] = messages[pending[i]];
  end

  // Grants seen at grant_o until run has risen again
  foreach (pending[i]) dut_grants[i] = 0;
  fork
    while (counting) begin
      @(posedge clk);
      foreach (pending[i]) if (msix_grant[pending[i]]) dut_grants[i]++;
    end
  join_none

  // Function mask cleared, drain `offset` cycles later
  fork
    begin
      @(negedge clk);
      pcie.msix_fmask = 1'b0;
      repeat (offset) @(negedge clk);
      ctl.run = 1'b0;
      ctl.drain = 1'b1;
    end
    begin
      for (int c = 0; c < Watch; c++) begin
        @(posedge clk);
        seen_grant[c] = msix_grant;
        seen_fmask[c] = pcie.msix_fmask;
        seen_run[c] = ctl.run;
      end
    end
  join

  // The intended cycles, then one grant per cycle, lowest first
  for (int c = Watch - 1; c >= 0; c--) begin
    if (!seen_fmask[c]) open_at = c;
    if (!seen_run[c]) drain_at = c;
  end
  if (open_at < 0 || drain_at - open_at != offset) begin
    fail($sformatf("%s: function opened in watched cycle %0d and drain started in %0d", what, open_at, drain_at));
  end else begin
    for (int c = 0; c < Watch; c++) begin
      logic [VECTORS-1:0] expected = '0;
      if (c >= open_at && c - open_at < offset && c - open_at < Pending) expected[pending[c-open_at]] = 1'b1;
      if (seen_grant[c] !== expected)
        fail($sformatf("%s: grant_o %h in cycle %0d after the release, expected %h", what, seen_grant[c],
                       c - open_at, expected));
    end
  end

  // PBA in the drain and after it
  repeat (20) @(negedge clk);
  bar_read_raw(16'h6000, pba);
  if (pba !== '0) fail($sformatf("%s: PBA %h in the drain, expected 0", what, pba));
  ctl.drain = 1'b0;
  @(negedge clk);
  ctl.run = 1'b1;
  repeat (30) @(negedge clk);
  bar_read_raw(16'h6000, pba);
  if (pba !== '0) fail($sformatf("%s: PBA %h after run rose, expected 0", what, pba));
  counting = 0;
  @(posedge clk);
  foreach (pending[i]) begin
    int granted = i < offset ? 1 : 0;
    if (dut_grants[i] != granted)
      fail($sformatf("%s: vector %0d had %0d grants, expected %0d", what, pending[i], dut_grants[i], granted));
    if (i >= offset && messages[pending[i]] != messages_before[i])
      fail($sformatf("%s: vector %0d, released but not granted before the drain, sent %0d messages", what,
                     pending[i], messages[pending[i]] - messages_before[i]));
  end
  $display("%s: vectors %0d, %0d and %0d, %0d granted", what, pending[0], pending[1], pending[2],
           offset < Pending ? offset : Pending);

  // Masked and idle again
  wait_idle();
  foreach (pending[i]) set_mask(pending[i], 1'b1);
  bar_drain();
  wait_idle();
endtask

task automatic test_release_before_drain();
  for (int round = 0; round < 2; round++) begin
    for (int offset = 0; offset <= 2; offset++) release_before_drain(offset, round);
  end
endtask

// CC.AMS keeps its value on an unsupported code, and every CC.SHN write is stored.
task automatic test_cc_rules();
  for (int i = 0; i < 40; i++) begin
    logic [31:0] value = $urandom & 32'h00FF_FFF0;
    value[0] = 1'($urandom);
    @(negedge clk);
    csts.shst = 2'($urandom_range(2));
    bar_write32(16'h0014, value);
    bar_drain();
    bar_read_check(16'h0014, 8'd0, 3'd2, "CC after a write with AMS and SHN");
    if (cc !== m_cc) fail($sformatf("cc_o %h, model %h", cc, m_cc));
  end
  @(negedge clk);
  csts = '0;

  // SHN cleared and set again after a completed shutdown (DR-20)
  @(negedge clk);
  csts.rdy = 1'b1;
  csts.shst = SX_SHST_COMPLETE;
  bar_write32(16'h0014, 32'h0000_4001);
  bar_drain();
  if (cc.shn != SX_SHN_NORMAL) fail("CC.SHN 01b not stored with SHST 10b");
  bar_write32(16'h0014, 32'h0000_0000);
  bar_drain();
  if (cc.shn != SX_SHN_NONE || cc.en) fail("CC.SHN clear not stored with SHST 10b");
  @(negedge clk);
  csts.rdy = 1'b0;
  bar_write32(16'h0014, 32'h0000_0001);
  bar_drain();
  if (cc.shn != SX_SHN_NONE || !cc.en) fail("CC.EN set with SHN 00b after a shutdown not stored");
  bar_write32(16'h0014, 32'h0000_8001);
  bar_drain();
  if (cc.shn != SX_SHN_ABRUPT) fail("CC.SHN 10b not stored with SHST 10b");
  if (cc !== m_cc) fail($sformatf("cc_o %h, model %h", cc, m_cc));
  bar_write32(16'h0014, 32'h0);
  bar_drain();
  @(negedge clk);
  csts = '0;

  // Writes during a drain are stored, CC.EN included
  @(negedge clk);
  ctl.drain = 1'b1;
  bar_write32(16'h0014, 32'h0000_0001);
  bar_drain();
  if (cc !== m_cc || !cc.en) fail("CC.EN written during a drain not stored");
  @(negedge clk);
  ctl.drain = 1'b0;
  bar_write32(16'h0014, 32'h0);
  bar_drain();
endtask

task automatic fw_ctrl(input logic [31:0] value);
  fw_wr(16'h008, value);
  if (value[1] && ctl.drain[0]) m_drain_acked = 1;
endtask

// Drain and flush acknowledges pulse once per FW_CTRL write, and FW_STATUS[3] and [6] follow them.
// The flush request stands in for sx_ctl, which drops it the cycle after the
// acknowledgement pulse.
int drain_acks = 0;
int flush_acks = 0;

always @(posedge clk) begin
  if (rst_n && fw_drain_ack) drain_acks++;
  if (rst_n && fw_flush_ack) flush_acks++;
  if (rst_n && fw_flush_ack) fw_flush_request <= 1'b0;
end

task automatic test_fw_handshakes();
  int drains;
  int flushes;
  fw_wr(16'h004, 32'h0000_0048);
  m_fw_write(16'h004, 32'h0000_0048, 4'hF);
  for (int round = 0; round < 6; round++) begin
    drains = drain_acks;
    flushes = flush_acks;
    @(negedge clk);
    ctl.drain = 1'b1;
    check_irq("drain request");
    fw_check(16'h000, m_fw_status(), "FW_STATUS with a drain request");
    fw_ctrl(32'h2);
    check_irq("drain acknowledged");
    fw_check(16'h000, m_fw_status(), "FW_STATUS after the drain acknowledge");
    @(negedge clk);
    ctl.drain = 1'b0;
    @(negedge clk);
    ctl.drain = 1'b1;
    fw_check(16'h000, m_fw_status(), "FW_STATUS with a second drain");
    @(negedge clk);
    ctl.drain = 1'b0;
    @(negedge clk);
    if (drain_acks != drains + 1) fail("FW_CTRL[1] did not pulse the drain acknowledge once");

    bar_write32(16'h0014, 32'h0000_4001);
    bar_drain();
    fw_check(16'h000, m_fw_status(), "FW_STATUS after a CC.SHN write");
    @(negedge clk);
    fw_flush_request = 1'b1;
    check_irq("shutdown request");
    fw_check(16'h000, m_fw_status(), "FW_STATUS with a shutdown request");
    fw_ctrl(32'h4);
    check_irq("shutdown acknowledged");
    fw_check(16'h000, m_fw_status(), "FW_STATUS after the flush acknowledge");
    if (flush_acks != flushes + 1) fail("FW_CTRL[2] did not pulse the flush acknowledge once");
    bar_write32(16'h0014, 32'h0000_8001);
    bar_drain();
    fw_check(16'h000, m_fw_status(), "FW_STATUS after a new SHN");
    bar_write32(16'h0014, 32'h0);
    bar_drain();
  end
  fw_wr(16'h004, 32'h0);
  m_fw_write(16'h004, 32'h0, 4'hF);
endtask

// FW_STATUS[3] AT THE FLUSH ACKNOWLEDGE
// A read returns the values of the cycle before its RVALID rises. FW_STATUS[3] must read 1 in every cycle before
// BVALID of the FW_CTRL[2] write rises and 0 from that cycle on. Each round moves one FW_STATUS read against the
// write by -4 to 11 cycles, and the cycles that must be seen are the one BVALID rises in and the one before.
longint fw_b_rise = 0;
longint fw_r_rise = 0;
bit fw_b_high = 0;
bit fw_r_high = 0;

always @(posedge clk) begin
  if (rst_n && fw_rsp.b_valid && !fw_b_high) fw_b_rise = cycle;
  if (rst_n && fw_rsp.r_valid && !fw_r_high) fw_r_rise = cycle;
  fw_b_high = rst_n && fw_rsp.b_valid;
  fw_r_high = rst_n && fw_rsp.r_valid;
end

// Starts a read `delay` falling edges from now and returns the word and the cycle it samples.
task automatic fw_read_after(input logic [15:0] addr, input int delay, output logic [31:0] data,
                             output longint sampled);
  repeat (delay + 1) @(negedge clk);
  fw_req.ar_valid = 1'b1;
  fw_req.ar_addr  = addr;
  fw_req.r_ready  = 1'b1;
  do @(posedge clk); while (!fw_rsp.ar_ready);
  @(negedge clk);
  fw_req.ar_valid = 1'b0;
  while (!fw_rsp.r_valid) @(negedge clk);
  @(posedge clk);
  data = fw_rsp.r_data;
  @(negedge clk);
  fw_req.r_ready = 1'b0;
  sampled = fw_r_rise - 1;
endtask

task automatic test_flush_status_cycle();
  int seen[longint];
  bit value[longint];
  string summary = "";
  int flushes;
  for (int round = 0; round < 32; round++) begin
    logic [31:0] data;
    longint sampled;
    longint b_unused;
    longint offset;
    bit expected;
    int shift = round % 16 - 4;
    @(negedge clk);
    fw_flush_request = 1'b1;
    repeat (3) @(negedge clk);
    flushes = flush_acks;
    fw_b_rise = 0;
    fw_r_rise = 0;
    fork
      begin
        repeat (shift < 0 ? -shift : 0) @(negedge clk);
        fw_write(16'h008, 32'h4, 4'hF, b_unused);
      end
      fw_read_after(16'h000, shift > 0 ? shift : 0, data, sampled);
    join
    offset = sampled - fw_b_rise;
    expected = offset < 0;
    if (data[3] !== expected) begin
      fail($sformatf("FW_STATUS[3] read %b in the cycle %0d from the rise of BVALID of FW_CTRL[2], expected %b",
                     data[3], offset, expected));
    end
    seen[offset] = seen.exists(offset) ? seen[offset] + 1 : 1;
    value[offset] = data[3];
    repeat (3) @(posedge clk);
    if (flush_acks != flushes + 1) fail("FW_CTRL[2] did not pulse the flush acknowledge once");
    fw_check(16'h000, m_fw_status(), "FW_STATUS after the flush acknowledge");
  end
  foreach (seen[offset]) summary = {summary, $sformatf(" %0d:%b(x%0d)", offset, value[offset], seen[offset])};
  $display("FW_STATUS[3] by read cycle from the rise of BVALID:%s", summary);
  for (longint offset = -1; offset <= 0; offset++) begin
    if (!seen.exists(offset))
      fail($sformatf("no FW_STATUS read sampled the cycle %0d from the rise of BVALID of FW_CTRL[2]", offset));
  end
endtask

// HMB registers take list writes only while the HMB is off and not busy, and a clear disables it.
task automatic test_hmb_registers();
  if (!SX_CFG.hmb_enable) return;
  for (int i = 0; i < 60; i++) begin
    logic [15:0] addr = 16'h180 + 16'(4 * $urandom_range(4));
    logic [31:0] data = $urandom;
    @(negedge clk);
    hmb_busy = ($urandom_range(3) == 0);
    if (addr == 16'h180) data = $urandom_range(1);
    fw_wr(addr, data);
    m_fw_write(addr, data, 4'hF);
    fw_check(16'h180, m_fw_read(16'h180), "HMB_CTRL");
    fw_check(addr, m_fw_read(addr), "HMB register");
    check_fw_cfg("HMB configuration");
  end
  @(negedge clk);
  hmb_busy = 1'b0;
  fw_wr(16'h180, 32'h1);
  m_fw_write(16'h180, 32'h1, 4'hF);
  pulse_clear();
  event_expected.delete();
  event_counts.delete();
  event_lost_expected = 0;
  fw_check(16'h180, 32'h0, "HMB_CTRL after a clear");
  check_fw_cfg("HMB configuration after a clear");
endtask

// Events of the clear cycle are kept, so no event is lost to a clear.
task automatic test_event_clear();
  sx_event_t events[SOURCES];
  for (int round = 0; round < 8; round++) begin
    for (int s = 0; s < int'(SOURCES); s++) begin
      events[s] = '{fn: '0, code: SX_EV_FTL_PROTOCOL, detail: 1'($urandom), qid: SX_QID_W'($urandom),
                    info: 16'($urandom)};
    end
    for (int c = 0; c < 3; c++) inject(SOURCES'($urandom), events);
    @(negedge clk);
    event_expected.delete();
    event_counts.delete();
    event_lost_expected = 0;
    ctl.clear = '1;
    ctl.all = (F > 1);
    ev_valid = SOURCES'($urandom) | SOURCES'(1);
    for (int s = 0; s < int'(SOURCES); s++) begin
      ev[s] = events[s];
      if (ev_valid[s]) begin
        m_push_event({1'b1, 3'b0, events[s].code, events[s].detail, 7'(events[s].qid),
                      events[s].info});
      end
    end
    @(negedge clk);
    ctl.clear = '0;
    ctl.all = 1'b0;
    ev_valid = '0;
    fw_check_events("events in the clear cycle");
  end
endtask

// MAIN
initial begin
  rst_n = 1'b0;
  bar_req = '0;
  fw_req = '0;
  pcie = '0;
  pcie.msix_en = 1'b1;
  ctl = '0;
  ctl.run = 1'b1;
  csts = '0;
  foreach (vf_csts[f]) vf_csts[f] = '0;
  vf_flush_request = '0;
  mbx_fn = '0;
  ev_valid = '0;
  ev = '0;
  mbx_count = '0;
  mbx_slot = '0;
  fw_flush_request = 1'b0;
  mbx_answer_ready = 1'b1;
  fire_valid = 1'b0;
  fire_vector = '0;
  msg_ready = 1'b1;
  hmb_busy = 1'b0;
  m_reset();
  for (int v = 0; v < int'(VECTORS); v++) begin
    grants[v] = 0;
    messages[v] = 0;
    last_grant[v] = 0;
    last_message[v] = 0;
  end
  repeat (3) @(negedge clk);
  rst_n = 1'b1;

  test_reset_values();
  pf_takes_every_vector();
  test_controller_registers();
  test_bursts_and_sizes();
  test_throughput();
  test_doorbells();
  test_bar_events();
  test_msix_offsets();
  test_msix_function_mask();
  test_msix_merge();
  test_msix_random(3000);
  test_flr_clear();
  test_release_stopped();
  test_halted_unmask();
  test_release_before_drain();
  test_cc_rules();
  test_firmware_registers();
  test_firmware_read_queue();
  test_firmware_status();
  test_mailbox();
  test_mailbox_park();
  test_events();
  test_event_clear();
  test_fw_handshakes();
  test_flush_status_cycle();
  test_hmb_registers();
  test_fn_bar();
  test_fn_doorbells();
  test_fn_msix();
  test_fn_resources();
  test_vector_join();
  test_event_merge();
  test_fn_handshakes();
  test_vf_flr();
  test_mailbox_function();
  pf_takes_every_vector();
  test_reset_mid_traffic();

  repeat (10) @(posedge clk);
  if (b_expected.size() != 0) fail("B responses missing at the end");
  if (sq_expected.size() != 0 || cq_expected.size() != 0) fail("doorbells missing at the end");
  $display("checked: %0d BAR writes, %0d doorbells, %0d MSI-X grants, %0d messages, %0d merges",
           b_total, doorbells_checked, grant_total, message_total, merges);
  if (merges == 0) fail("no fire was merged");
  if (errors == 0) begin
    $display("TEST PASSED");
    $finish;
  end else begin
    $fatal(1, "TEST FAILED: %0d errors", errors);
  end
end
