// FUNCTION TESTS

localparam logic [15:0] FnBlock = 16'h400;
localparam int FnStatus = 0;
localparam int FnCtrl = 1;
localparam int FnQueues = 2;
localparam int FnVectors = 3;
localparam int FnArb = 4;
localparam int FnCoal = 5;
localparam int FnNs = 6;
localparam int FnCc = 7;

function automatic logic [15:0] fn_addr(input int f, input int register);
  return FnBlock + 16'(32 * f + 4 * register);
endfunction

function automatic logic [31:0] range_word(input int first, input int count);
  return {9'b0, 7'(count), 9'b0, 7'(first)};
endfunction

// Resets of vectors that join a range, seen at vector_reset_o
longint join_cycle = 0;

always @(posedge clk) begin
  if (rst_n && vector_reset != '0) join_cycle = cycle;
end

// A write to the block of function f. The model takes it first, because a
// vector range write resets the joining vectors before its B response.
task automatic fn_write(input int f, input int register, input logic [31:0] data,
                        input logic [3:0] strb = 4'hF);
  longint b_cycle;
  bit joining = 0;
  m_fw_write(fn_addr(f, register), data, strb);
  joining = (register == FnVectors) && m_join_pending;
  fw_write(fn_addr(f, register), data, strb, b_cycle);
  if (joining) begin
    if (m_join_seen !== m_join_expected)
      fail($sformatf("function %0d vector range write reset %h, expected %h", f, m_join_seen, m_join_expected));
    else if (join_cycle >= b_cycle) fail("B of a vector range write before its vector reset");
    m_join_pending = 0;
  end
  for (int v = 0; v < int'(VECTORS); v++) begin
    if (m_owned[v] && int'(vector_fn[v]) != m_owner[v]) begin
      fail($sformatf("vector_fn_o of vector %0d is %0d, expected %0d", v, vector_fn[v], m_owner[v]));
    end
  end
endtask

task automatic fn_check(input int f, input int register, input string what);
  fw_check(fn_addr(f, register), m_fn_read(f, register), $sformatf("%s: function %0d register %0d", what, f,
                                                                   register));
endtask

task automatic fn_ctrl(input int f, input logic [31:0] value);
  fw_wr(fn_addr(f, FnCtrl), value);
  if (value[0]) begin
    if (f == 0) begin
      m_enable_acked = m_cc[0];
      expected_enable_acks++;
    end else begin
      m_fn_enable_acked[f] = m_fn_cc[f][0];
    end
  end
  if (value[1] && ctl.drain[f]) begin
    if (f == 0) m_drain_acked = 1;
    else m_fn_drain_acked[f] = 1;
  end
endtask

// The PF takes every vector, so the tests of release 1.0 see the whole table
task automatic pf_takes_every_vector();
  if (F == 1) return;
  fn_write(0, FnVectors, range_word(0, VECTORS));
  fn_check(0, FnVectors, "PF with every vector");
  fn_check(0, FnStatus, "PF with every vector");
endtask

// Queue and vector ranges for the function tests: contiguous pieces, one
// function left without queues and one without vectors
int layout_queues[F];
int layout_vectors[F];

task automatic set_layout();
  int next_queue = 1;
  int next_vector = 0;
  for (int f = 0; f < int'(F); f++) begin
    fn_write(f, FnQueues, range_word(0, 0));
    fn_write(f, FnVectors, range_word(0, 0));
  end
  for (int f = 0; f < int'(F); f++) begin
    int queues = (f == 2) ? 0 : $urandom_range(1, (int'(IoQueues) - next_queue + 1) / (int'(F) - f));
    int vectors = (f == 3) ? 0 : $urandom_range(1, (int'(VECTORS) - next_vector) / (int'(F) - f));
    layout_queues[f] = queues;
    layout_vectors[f] = vectors;
    fn_write(f, FnQueues, range_word(queues == 0 ? 77 : next_queue, queues));
    fn_write(f, FnVectors, range_word(vectors == 0 ? 99 : next_vector, vectors));
    if (m_refused[f]) fail($sformatf("layout range of function %0d refused", f));
    next_queue += queues;
    next_vector += vectors;
  end
  check_fw_cfg("function layout");
endtask

// Each function has CC, CSTS, AQA, ASQ and ACQ of its own, and CAP and VS are shared.
task automatic test_fn_bar();
  if (F == 1) return;
  set_layout();
  for (int round = 0; round < 3; round++) begin
    for (int f = 0; f < int'(F); f++) begin
      bar_fn = FN_W'(f);
      bar_write32(16'h0014, $urandom & 32'h00FF_FFF0);
      bar_write32(16'h0024, $urandom);
      bar_write(16'h0028, {$urandom, $urandom});
      bar_write(16'h0030, {$urandom, $urandom});
      bar_write(16'h0008, {$urandom, 32'h0}, 8'hF0);
      bar_drain();
      @(negedge clk);
      if (f == 0) csts = sx_csts_t'($urandom & 32'h3E);
      else vf_csts[f] = sx_csts_t'($urandom & 32'h3E);
    end
    for (int f = 0; f < int'(F); f++) begin
      bar_fn = FN_W'(f);
      bar_read_check(16'h0000, 8'd6, 3'd3, $sformatf("registers of function %0d", f));
      bar_read_check(16'h0014, 8'd0, 3'd2, $sformatf("CC of function %0d", f));
      if (cc_all[f] !== fn_cc(f)) fail($sformatf("cc_o of function %0d %h, model %h", f, cc_all[f], fn_cc(f)));
      fn_check(f, FnCc, "FN_CC");
      fn_check(f, FnStatus, "FN_STATUS");
    end
    bar_fn = '0;
    for (int f = 0; f < int'(F); f++) check_admin_start(f, "function admin queues");
  end

  // Enable acknowledgements while the host reads the admin queue registers
  // every cycle, so the acknowledgement meets a read of the same RAM
  for (int f = 0; f < int'(F); f++) begin
    bit reading = 1;
    fork
      begin
        repeat ($urandom_range(2, 6)) @(negedge clk);
        check_admin_start(f, "acknowledgement beside host reads");
        reading = 0;
      end
      while (reading) begin
        bar_fn = FN_W'($urandom_range(F - 1));
        bar_read_check(16'h0020, 8'd2, 3'd3, "admin queue registers beside an acknowledgement");
      end
    join
    bar_fn = '0;
  end

  // Writes while enabled or ready are ignored per function
  for (int f = 0; f < int'(F); f++) begin
    bar_fn = FN_W'(f);
    bar_write32(16'h0014, 32'h0000_0001);
    bar_drain();
    bar_write32(16'h0024, $urandom);
    bar_write(16'h0028, {$urandom, $urandom});
    bar_drain();
    bar_read_check(16'h0020, 8'd1, 3'd3, $sformatf("AQA and ASQ of enabled function %0d", f));
    bar_write32(16'h0014, 32'h0);
    bar_drain();
  end
  bar_fn = '0;
  @(negedge clk);
  csts = '0;
  foreach (vf_csts[f]) vf_csts[f] = '0;
endtask

// Doorbells are local to the function: 0 is its admin queue, 1 to its count
// map from its first queue on, and a number past the count is a queue that
// does not exist.
task automatic test_fn_doorbells();
  if (F == 1) return;
  set_layout();
  for (int dstrd = 0; dstrd < 2; dstrd++) begin
    set_dstrd(2'(dstrd));
    for (int i = 0; i < 200; i++) begin
      int f = $urandom_range(F - 1);
      int q = ($urandom_range(15) == 0) ? $urandom_range(QidLimit, 700) :
          $urandom_range(0, layout_queues[f] + 3);
      if (i % 40 == 0) begin
        bar_drain();
        @(negedge clk);
        ctl.run = F'($urandom) | F'(1);
      end
      bar_fn = FN_W'(f);
      if ($urandom_range(3) == 0 && dstrd == 0) begin
        bar_write(16'h1000 + 16'(8 * q), {16'h0, 16'($urandom), 16'h0, 16'($urandom)});
      end else begin
        ring(q, 1'($urandom_range(1)), 16'($urandom));
      end
      if ($urandom_range(7) == 0) bar_drain();
    end
    bar_fn = '0;
    bar_drain();
    repeat (4) @(posedge clk);
    if (sq_expected.size() != 0 || cq_expected.size() != 0) begin
      fail($sformatf("function doorbells: %0d SQ and %0d CQ doorbells missing", sq_expected.size(),
                     cq_expected.size()));
      sq_expected.delete();
      cq_expected.delete();
    end
    fw_check_events($sformatf("function doorbells with DSTRD %0d", dstrd));
  end
  set_dstrd(2'd0);
  @(negedge clk);
  ctl.run = F'(1);
endtask

task automatic write_fn_entry(input int f, input int local_v, input bit masked);
  int v = vec_base(f) + local_v;
  logic [63:0] beats[$];
  logic [ 7:0] strbs[$];
  beats.push_back({32'(v), MsgAddrBase + 32'(16 * v)});
  beats.push_back({31'b0, masked, MsgDataBase + 32'(v)});
  strbs.push_back(8'hFF);
  strbs.push_back(8'hFF);
  bar_fn = FN_W'(f);
  bar_write_burst(16'h4000 + 16'(16 * local_v), 3'd3, 2'b01, beats, strbs);
  bar_fn = '0;
endtask

task automatic set_fn_mask(input int f, input int local_v, input bit masked);
  bar_fn = FN_W'(f);
  set_mask(local_v, masked);
  bar_fn = '0;
endtask

task automatic check_fn_pba(input int f, input string what);
  bar_fn = FN_W'(f);
  bar_read_check(16'h6000, 8'((VECTORS + 63) / 64 - 1), 3'd3, $sformatf("%s: PBA of function %0d", what, f));
  bar_fn = '0;
endtask

// The MSI-X table and PBA windows of each function, and its MSI-X enable and
// function mask
task automatic test_fn_msix();
  if (F == 1) return;
  set_layout();
  @(negedge clk);
  ctl.run = '1;
  for (int f = 0; f < int'(F); f++) begin
    for (int local_v = 0; local_v < layout_vectors[f] + 2; local_v++) write_fn_entry(f, local_v, 1'b1);
  end
  bar_drain();
  for (int f = 0; f < int'(F); f++) begin
    bar_fn = FN_W'(f);
    bar_read_check(16'h4000, 8'(2 * (layout_vectors[f] + 2) - 1), 3'd3, $sformatf("table of function %0d", f));
    bar_read_check(16'h4000 + 16'(16 * layout_vectors[f]), 8'd3, 3'd2,
                   $sformatf("entries past the count of function %0d", f));
    bar_fn = '0;
  end

  for (int round = 0; round < 12; round++) begin
    @(negedge clk);
    pcie.msix_en = F'($urandom) | F'(1 << (round % F));
    pcie.msix_fmask = F'($urandom);
    for (int i = 0; i < 30; i++) begin
      int f = $urandom_range(F - 1);
      if (layout_vectors[f] != 0) begin
        int local_v = $urandom_range(layout_vectors[f] - 1);
        case ($urandom_range(2))
          0: set_fn_mask(f, local_v, 1'($urandom));
          default: fire(vec_base(f) + local_v);
        endcase
      end
      if ($urandom_range(3) == 0) bar_drain();
    end
    bar_drain();
    repeat (4) @(negedge clk);
    for (int f = 0; f < int'(F); f++) check_fn_pba(f, "function vectors");
    @(negedge clk);
    pcie.msix_en = '1;
    pcie.msix_fmask = '0;
    for (int f = 0; f < int'(F); f++) begin
      for (int local_v = 0; local_v < layout_vectors[f]; local_v++) set_fn_mask(f, local_v, 1'b0);
    end
    bar_drain();
    wait_idle();
    if (m_pba != '0) fail("model PBA not empty with every function open");
    for (int f = 0; f < int'(F); f++) check_fn_pba(f, "every function open");
    for (int v = 0; v < int'(VECTORS); v++) begin
      if (grants[v] > 0 && (messages[v] == 0 || last_message[v] <= last_grant[v]))
        fail($sformatf("vector %0d: last grant at %0d has no message after it", v, last_grant[v]));
    end
    for (int f = 0; f < int'(F); f++) begin
      for (int local_v = 0; local_v < layout_vectors[f]; local_v++) set_fn_mask(f, local_v, 1'b1);
    end
    bar_drain();
  end
  @(negedge clk);
  pcie.msix_en = F'(1);
  pcie.msix_fmask = '0;
  ctl.run = F'(1);
endtask

// Refusals of resource writes: enabled, over another range, past the pool
task automatic test_fn_resources();
  if (F == 1) return;
  set_layout();

  // Directed cases on function 1, with every range empty
  for (int f = 0; f < int'(F); f++) begin
    fn_write(f, FnQueues, range_word(0, 0));
    fn_write(f, FnVectors, range_word(0, 0));
  end
  begin
    int f = 1;
    int g = 0;
    logic [31:0] kept;
    fn_write(f, FnQueues, range_word(0, 0));
    fn_write(g, FnQueues, range_word(1, 10));
    if (m_refused[f] || m_refused[g]) fail("empty and plain queue ranges refused by the model");
    fn_write(f, FnQueues, range_word(5, 3));
    fn_check(f, FnStatus, "queue range over another function");
    fn_check(f, FnQueues, "queue range over another function");
    if (!m_refused[f]) fail("model took a queue range over another function");
    fn_write(f, FnQueues, range_word(11, IoQueues - 10));
    fn_check(f, FnStatus, "queue range up to the pool end");
    if (m_refused[f]) fail("model refused a range up to the pool end");
    fn_write(f, FnQueues, range_word(12, IoQueues - 10));
    fn_check(f, FnStatus, "queue range past the pool");
    fn_check(f, FnQueues, "queue range past the pool");
    fn_write(f, FnQueues, range_word(0, 2));
    fn_check(f, FnStatus, "queue range from 0");
    fn_write(f, FnQueues, range_word(120, 0));
    fn_check(f, FnStatus, "empty queue range");
    fn_check(f, FnQueues, "empty queue range");
    fn_write(f, FnVectors, range_word(VECTORS - 4, 4));
    fn_write(f, FnVectors, range_word(VECTORS - 4, 5));
    fn_check(f, FnStatus, "vector range past the pool");
    fn_check(f, FnVectors, "vector range past the pool");

    // Enabled by CC.EN, then by CSTS.RDY
    kept = m_vectors[f];
    bar_fn = FN_W'(f);
    bar_write32(16'h0014, 32'h0000_0001);
    bar_drain();
    fn_write(f, FnVectors, range_word(0, 0));
    fn_check(f, FnStatus, "vector range of an enabled function");
    fn_check(f, FnVectors, "vector range of an enabled function");
    if (m_vectors[f] != kept) fail("model changed the range of an enabled function");
    bar_write32(16'h0014, 32'h0);
    bar_drain();
    bar_fn = '0;
    @(negedge clk);
    vf_csts[f].rdy = 1'b1;
    fn_write(f, FnQueues, range_word(0, 0));
    fn_check(f, FnStatus, "queue range of a ready function");
    @(negedge clk);
    vf_csts[f].rdy = 1'b0;
    fn_write(f, FnQueues, range_word(0, 0));
    fn_check(f, FnStatus, "accepted write after a refusal");
  end

  // Random writes against the model
  for (int i = 0; i < 300; i++) begin
    int f = $urandom_range(F - 1);
    int register = $urandom_range(FnQueues, FnVectors);
    int pool = (register == FnQueues) ? int'(IoQueues) : int'(VECTORS);
    int count = ($urandom_range(9) == 0) ? $urandom_range(127) : $urandom_range(pool / 4);
    int first = ($urandom_range(9) == 0) ? $urandom_range(127) : $urandom_range(pool);
    logic [3:0] strb = ($urandom_range(5) == 0) ? 4'($urandom) : 4'hF;
    if ($urandom_range(15) == 0) begin
      @(negedge clk);
      if (f == 0) csts.rdy = !csts.rdy;
      else vf_csts[f].rdy = !vf_csts[f].rdy;
    end
    fn_write(f, register, {$urandom} & 32'hFF80_FF80 | range_word(first, count), strb);
    fn_check(f, FnStatus, "random resource write");
    fn_check(f, register, "random resource write");
    if (i % 20 == 0) check_fw_cfg("random resource writes");
  end
  @(negedge clk);
  csts = '0;
  foreach (vf_csts[f]) vf_csts[f] = '0;
  check_fw_cfg("after the random resource writes");
  for (int f = 0; f < int'(F); f++) begin
    for (int register = 0; register < 8; register++) fn_check(f, register, "resource sweep");
  end
endtask

// A vector that joins a range is masked and loses its table entry and PBA bit
task automatic test_vector_join();
  if (F == 1) return;
  @(negedge clk);
  ctl.run = '1;
  for (int f = 0; f < int'(F); f++) begin
    fn_write(f, FnVectors, range_word(0, 0));
  end
  fn_write(0, FnVectors, range_word(0, 40));
  fn_write(1, FnVectors, range_word(40, 20));
  for (int local_v = 0; local_v < 20; local_v++) write_fn_entry(1, local_v, 1'b0);
  bar_drain();
  @(negedge clk);
  pcie.msix_fmask = F'(2);
  for (int local_v = 0; local_v < 20; local_v += 3) fire(40 + local_v);
  repeat (3) @(negedge clk);
  check_fn_pba(1, "before the join");

  // Function 1 shrinks, function 2 takes what it gave up and some unowned vectors
  fn_write(1, FnVectors, range_word(40, 10));
  fn_write(2, FnVectors, range_word(50, 15));
  fn_check(2, FnStatus, "joining range");
  bar_fn = FN_W'(2);
  bar_read_check(16'h4000, 8'(2 * 15 - 1), 3'd3, "table of the joined vectors");
  bar_fn = '0;
  check_fn_pba(2, "after the join");
  check_fn_pba(1, "function that kept its vectors");
  bar_fn = FN_W'(1);
  bar_read_check(16'h4000, 8'(2 * 10 - 1), 3'd3, "table of the vectors kept");
  bar_fn = '0;

  // A range written again over itself joins nothing
  fn_write(1, FnVectors, range_word(40, 10));
  check_fn_pba(1, "range written again");
  @(negedge clk);
  pcie.msix_fmask = '0;
  for (int local_v = 0; local_v < 10; local_v++) set_fn_mask(1, local_v, 1'b1);
  bar_drain();
  wait_idle();
  @(negedge clk);
  ctl.run = F'(1);
endtask

task automatic inject_one(input int source, input int f, input sx_event_e code, input logic [15:0] info);
  sx_event_t events[SOURCES];
  foreach (events[s]) events[s] = '{fn: FN_W'(f), code: code, detail: 1'b0, qid: SX_QID_W'(f), info: info};
  inject(SOURCES'(1) << source, events);
endtask

// One waiting event per function and code, later ones counted up to 15
task automatic test_event_merge();
  sx_event_t events[SOURCES];
  if (F == 1) return;

  // Same key from several sources of one cycle and from later cycles
  for (int s = 0; s < int'(SOURCES); s++) begin
    events[s] = '{fn: FN_W'(s % 2), code: SX_EV_FTL_PROTOCOL, detail: 1'b0, qid: SX_QID_W'(s), info: 16'(s)};
  end
  inject('1, events);
  inject(SOURCES'(6'b000101), events);
  fw_check_events("same key in one cycle");

  // Saturation at 15
  for (int i = 0; i < 20; i++) inject_one(i % SOURCES, 3, SX_EV_CPL_HELD, 16'(i));
  fw_check_events("merge count saturation");

  // Random keys, the queue full, and what it drops
  for (int round = 0; round < 30; round++) begin
    int cycles = $urandom_range(1, 6);
    for (int c = 0; c < cycles; c++) begin
      for (int s = 0; s < int'(SOURCES); s++) begin
        events[s].fn = FN_W'($urandom_range(F - 1));
        events[s].code = sx_event_e'($urandom_range(6, 9));
        events[s].detail = 1'($urandom);
        events[s].qid = SX_QID_W'($urandom);
        events[s].info = 16'($urandom);
      end
      inject(SOURCES'($urandom), events);
    end
    if (round % 3 == 0) fw_check_events("random merged events");
  end
  fw_check_events("random merged events");

  // Sixteen keys fill the queue, a seventeenth is lost and a repeat is merged
  for (int k = 0; k < int'(EventDepth); k++) inject_one(k % SOURCES, k % F, sx_event_e'(6 + k / F), 16'(k));
  inject_one(0, 0, SX_EV_HMB, 16'hDEAD);
  inject_one(1, 1, SX_EV_FTL_PROTOCOL, 16'hBEEF);
  if (!event_lost_expected) fail("model lost no event with the queue full");
  fw_check_events("full merged queue");

  // An event in the cycle its key is popped takes a new entry
  inject_one(2, 5, SX_EV_HMB, 16'h0001);
  fork
    begin
      logic [31:0] data;
      fw_read(16'h010, data);
      if (data !== event_expected[0]) fail($sformatf("popped event %h, expected %h", data, event_expected[0]));
      void'(event_expected.pop_front());
      m_popped_count = 4'(event_counts.pop_front());
    end
    begin
      do @(posedge clk); while (!(fw_req.ar_valid && fw_rsp.ar_ready));
      @(negedge clk);
      ev_valid = SOURCES'(1);
      ev[0] = '{fn: FN_W'(5), code: SX_EV_HMB, detail: 1'b0, qid: '0, info: 16'h0002};
      @(negedge clk);
      ev_valid = '0;
    end
  join
  event_expected.push_back({1'b1, 3'd5, SX_EV_HMB, 1'b0, 7'd0, 16'h0002});
  event_counts.push_back(0);
  fw_check(16'h01C, 32'h0, "FW_EVENT_COUNT of the popped event");
  fw_check_events("event in the pop cycle");

  // A new key on every source in one cycle, from every queue position. Each
  // round takes one entry more than there are sources, a number prime to the
  // depth, so the writes of a cycle start in every bank and cross the wrap.
  for (int round = 0; round < int'(EventDepth); round++) begin
    for (int s = 0; s < int'(SOURCES); s++) begin
      events[s].fn = FN_W'(s);
      events[s].code = sx_event_e'(6 + round % 4);
      events[s].detail = 1'($urandom);
      events[s].qid = SX_QID_W'($urandom);
      events[s].info = 16'($urandom);
    end
    inject('1, events);
    inject_one(round % SOURCES, round % F, SX_EV_HMB, 16'(round));
    fw_check_events("a new key on every source");
  end
endtask

// Enable, drain and shutdown handshakes, FN_CTRL[3] and fatal events per function
int fn_enable_acks[F];
int fn_drain_acks[F];
int fn_flush_acks[F];

always @(posedge clk) begin
  if (rst_n) begin
    for (int f = 0; f < int'(F); f++) begin
      if (enable_ack_all[f]) fn_enable_acks[f]++;
      if (drain_ack_all[f]) fn_drain_acks[f]++;
      if (flush_ack_all[f]) begin
        fn_flush_acks[f]++;
        if (f > 0) vf_flush_request[f] <= 1'b0;
      end
    end
  end
end

task automatic check_fn_acks(input int enables[F], input int drains[F], input int flushes[F], input string what);
  repeat (2) @(posedge clk);
  for (int f = 0; f < int'(F); f++) begin
    if (fn_enable_acks[f] != enables[f] || fn_drain_acks[f] != drains[f] || fn_flush_acks[f] != flushes[f]) begin
      fail($sformatf("%s: function %0d acknowledgements %0d %0d %0d, expected %0d %0d %0d", what, f,
                     fn_enable_acks[f], fn_drain_acks[f], fn_flush_acks[f], enables[f], drains[f], flushes[f]));
    end
  end
endtask

task automatic test_fn_handshakes();
  int enables[F];
  int drains[F];
  int flushes[F];
  if (F == 1) return;
  fw_wr(16'h004, 32'h0000_0080);
  m_fw_write(16'h004, 32'h0000_0080, 4'hF);
  for (int f = 0; f < int'(F); f++) begin
    enables[f] = fn_enable_acks[f];
    drains[f] = fn_drain_acks[f];
    flushes[f] = fn_flush_acks[f];
  end
  for (int f = 1; f < int'(F); f++) begin
    // Enable request and its acknowledgement
    bar_fn = FN_W'(f);
    bar_write32(16'h0014, 32'h0000_0001);
    bar_drain();
    bar_fn = '0;
    fn_check(f, FnStatus, "enable request");
    fw_check(16'h018, m_fw_read(16'h018), "FW_FN_PENDING with an enable request");
    fw_check(16'h000, m_fw_status(), "FW_STATUS with a function enable request");
    check_irq("function enable request");
    if (fw_irq !== 1'b1) fail("FW_STATUS[7] with FW_IRQ_EN[7] raised no interrupt");
    fn_ctrl(f, 32'h1);
    enables[f]++;
    check_fn_acks(enables, drains, flushes, "FN_CTRL[0]");
    fn_check(f, FnStatus, "enable acknowledged");
    fw_check(16'h000, m_fw_status(), "FW_STATUS after a function enable acknowledgement");
    check_irq("function enable acknowledged");

    // Reset notice
    @(negedge clk);
    ctl.drain[f] = 1'b1;
    fn_check(f, FnStatus, "reset notice");
    fw_check(16'h018, m_fw_read(16'h018), "FW_FN_PENDING with a reset notice");
    fn_ctrl(f, 32'h2);
    drains[f]++;
    check_fn_acks(enables, drains, flushes, "FN_CTRL[1]");
    fn_check(f, FnStatus, "reset released");
    @(negedge clk);
    ctl.drain[f] = 1'b0;

    // Shutdown request
    @(negedge clk);
    vf_flush_request[f] = 1'b1;
    fn_check(f, FnStatus, "shutdown request");
    fn_ctrl(f, 32'h4);
    flushes[f]++;
    check_fn_acks(enables, drains, flushes, "FN_CTRL[2]");
    fn_check(f, FnStatus, "shutdown acknowledged");

    // CSTS.CFS set by firmware, then cleared by the function's clear alone
    fn_ctrl(f, 32'h8);
    repeat (2) @(posedge clk);
    if (fatal_all !== F'(1) << f) fail($sformatf("fatal_o %b after FN_CTRL[3] of function %0d", fatal_all, f));
    if (stop_all !== F'(1) << f) fail($sformatf("stop %b after FN_CTRL[3] of function %0d", stop_all, f));
    @(negedge clk);
    ctl.clear[f] = 1'b1;
    @(negedge clk);
    ctl.clear[f] = 1'b0;
    @(posedge clk);
    if (fatal_all !== '0) fail($sformatf("fatal_o %b after the clear of function %0d", fatal_all, f));

    bar_fn = FN_W'(f);
    bar_write32(16'h0014, 32'h0);
    bar_drain();
    bar_fn = '0;
  end

  // Fatal event codes set CSTS.CFS of the event's function only. The function
  // reads ready, because a disabled one drops its flags at once.
  for (int i = 0; i < 12; i++) begin
    int f = $urandom_range(F - 1);
    sx_event_e codes[5] = '{SX_EV_SQE_FETCH, SX_EV_CQE_WRITE, SX_EV_MSIX_WRITE, SX_EV_BUS_MASTER,
                            SX_EV_FTL_PROTOCOL};
    sx_event_e code = codes[i % 5];
    if (f == 0) csts.rdy = 1'b1;
    else vf_csts[f].rdy = 1'b1;
    inject_one($urandom_range(SOURCES - 1), f, code, 16'(i));
    @(posedge clk);
    if (fatal_all !== ((code == SX_EV_FTL_PROTOCOL) ? '0 : F'(1) << f))
      fail($sformatf("fatal_o %b after event code %0d of function %0d", fatal_all, code, f));
    // only a request under a low bus master enable stops the function
    if (stop_all !== ((code == SX_EV_BUS_MASTER) ? F'(1) << f : '0))
      fail($sformatf("stop %b after event code %0d of function %0d", stop_all, code, f));
    pulse_clear();
    if (f == 0) csts.rdy = 1'b0;
    else vf_csts[f].rdy = 1'b0;
    event_expected.delete();
    event_counts.delete();
    event_lost_expected = 0;
  end

  // Arbitration, coalescing and namespaces per function
  for (int i = 0; i < 60; i++) begin
    int f = $urandom_range(F - 1);
    int register = $urandom_range(FnArb, FnNs);
    fn_write(f, register, $urandom, ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF);
    fn_check(f, register, "function configuration");
    if (f == 0 && register != FnNs) fw_check(register == FnArb ? 16'h108 : 16'h10C,
                                             m_fw_read(register == FnArb ? 16'h108 : 16'h10C), "PF alias");
    check_fw_cfg("function configuration");
  end
  fw_wr(16'h004, 32'h0);
  m_fw_write(16'h004, 32'h0, 4'hF);
  check_fn_acks(enables, drains, flushes, "end of the handshakes");
endtask

// A VF FLR clears that function's registers and vectors and nothing else
task automatic test_vf_flr();
  int f = 2;
  if (F == 1) return;
  set_layout();
  if (layout_vectors[f] == 0) f = 1;
  @(negedge clk);
  ctl.run = '1;
  for (int g = 0; g < int'(F); g++) begin
    bar_fn = FN_W'(g);
    bar_write32(16'h0024, $urandom);
    bar_write(16'h0028, {$urandom, $urandom});
    bar_write(16'h0030, {$urandom, $urandom});
    bar_write32(16'h0014, $urandom & 32'h00FF_FFF0);
    bar_drain();
    for (int local_v = 0; local_v < layout_vectors[g]; local_v++) write_fn_entry(g, local_v, local_v % 2);
  end
  bar_fn = '0;
  bar_drain();
  @(negedge clk);
  pcie.msix_fmask = '1;
  for (int v = 0; v < int'(VECTORS); v += 3) if (m_owned[v]) fire(v);
  repeat (3) @(negedge clk);
  @(negedge clk);
  ctl.run[f] = 1'b0;
  ctl.clear[f] = 1'b1;
  ctl.flr[f] = 1'b1;
  @(negedge clk);
  ctl.clear[f] = 1'b0;
  ctl.flr[f] = 1'b0;
  m_fn_cc[f] = '0;
  m_fn_aqa[f] = '0;
  m_fn_asq[f] = '0;
  m_fn_acq[f] = '0;
  for (int g = 0; g < int'(F); g++) begin
    bar_fn = FN_W'(g);
    bar_read_check(16'h0000, 8'd6, 3'd3, $sformatf("registers of function %0d after the FLR of %0d", g, f));
    if (layout_vectors[g] != 0)
      bar_read_check(16'h4000, 8'(2 * layout_vectors[g] - 1), 3'd3, $sformatf("table of function %0d after an FLR", g));
    bar_fn = '0;
    check_fn_pba(g, "after a VF FLR");
    fn_check(g, FnQueues, "resources after a VF FLR");
    fn_check(g, FnVectors, "resources after a VF FLR");
  end
  @(negedge clk);
  ctl.run[f] = 1'b1;
  pcie.msix_fmask = '0;
  for (int g = 0; g < int'(F); g++) begin
    for (int local_v = 0; local_v < layout_vectors[g]; local_v++) set_fn_mask(g, local_v, 1'b0);
  end
  bar_drain();
  wait_idle();
  for (int g = 0; g < int'(F); g++) begin
    for (int local_v = 0; local_v < layout_vectors[g]; local_v++) set_fn_mask(g, local_v, 1'b1);
  end
  bar_drain();
  @(negedge clk);
  ctl.run = F'(1);
  for (int g = 0; g < int'(F); g++) begin
    bar_fn = FN_W'(g);
    bar_write32(16'h0014, 32'h0);
  end
  bar_fn = '0;
  bar_drain();
endtask

// MBX_HEAD shows the function of the head entry
task automatic test_mailbox_function();
  if (F == 1) return;
  for (int f = 0; f < int'(F); f++) begin
    @(negedge clk);
    mbx_count = 2'd1;
    mbx_slot = SX_SLOT_W'($urandom);
    mbx_fn = FN_W'(f);
    fw_check(16'h020, m_fw_read(16'h020), "MBX_HEAD with a function");
  end
  @(negedge clk);
  mbx_count = 2'd0;
  mbx_fn = '0;
endtask
