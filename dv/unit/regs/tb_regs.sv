// Unit test of sx_regs against a register, doorbell and MSI-X model of its own.
module tb_regs;
  import sx_pkg::*;

  localparam int unsigned VECTORS = SX_CFG.msix_vectors;
  localparam int unsigned VEC_W = $clog2(VECTORS);
  localparam int unsigned SOURCES = 6;
  localparam int unsigned QidLimit = 1 << SX_QID_W;
  localparam int unsigned EventDepth = 8;
  localparam longint WatchdogCycles = 300000;

  // Message address and data of vector v are made from v, so a message names its vector.
  localparam logic [31:0] MsgDataBase = 32'hC0DE_0000;
  localparam logic [31:0] MsgAddrBase = 32'hFEE0_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: test still running after %0d cycles", cycle);
  end

  // DEVICE UNDER TEST
  sx_bar_req_t                    bar_req;
  sx_bar_rsp_t                    bar_rsp;
  sx_fw_req_t                     fw_req;
  sx_fw_rsp_t                     fw_rsp;
  logic                           fw_irq;
  sx_pcie_t                       pcie;
  sx_ctl_t                        ctl;
  sx_csts_t                       csts;
  sx_cc_t                         cc;
  sx_fw_cfg_t                     fw_cfg;
  logic                           fw_enable_ack;
  logic                           fw_drain_ack;
  logic                           fw_flush_ack;
  logic                           fw_flush_request;
  sx_hmb_cfg_t                    hmb_cfg;
  logic                           hmb_busy;
  sx_qcfg_t                       admin_sq_cfg;
  sx_qcfg_t                       admin_cq_cfg;
  logic                           sq_db_valid;
  sx_doorbell_t                   sq_db;
  logic                           cq_db_valid;
  sx_doorbell_t                   cq_db;
  logic           [  SOURCES-1:0] ev_valid;
  sx_event_t      [  SOURCES-1:0] ev;
  logic           [          1:0] mbx_count;
  logic           [SX_SLOT_W-1:0] mbx_slot;
  logic           [          3:0] mbx_rd_index;
  logic           [         31:0] mbx_rd_data;
  logic                           mbx_pop;
  logic                           mbx_answer_valid;
  logic                           mbx_answer_ready;
  sx_mbx_answer_t                 mbx_answer;
  logic                           park_valid;
  logic           [SX_SLOT_W-1:0] park_slot;
  logic                           fire_valid;
  logic           [     VEC_W-1:0] fire_vector;
  logic                           msg_valid;
  logic                           msg_ready;
  sx_msix_msg_t                   msg;
  logic           [     VEC_W-1:0] msg_vector;
  logic           [  VECTORS-1:0] msix_grant;
  logic           [  VECTORS-1:0] msix_queued_open;
  logic                           issued_valid;
  logic           [     VEC_W-1:0] issued_vector;
  logic                           fatal;
  logic                           idle;

  sx_regs #(
      .CFG         (SX_CFG),
      .EVENT_SOURCES(SOURCES)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .bar_req_i         (bar_req),
      .bar_rsp_o         (bar_rsp),
      .fw_req_i          (fw_req),
      .fw_rsp_o          (fw_rsp),
      .fw_irq_o          (fw_irq),
      .pcie_i            (pcie),
      .ctl_i             (ctl),
      .csts_i            (csts),
      .cc_o              (cc),
      .fw_cfg_o          (fw_cfg),
      .fw_enable_ack_o   (fw_enable_ack),
      .fw_drain_ack_o    (fw_drain_ack),
      .fw_flush_ack_o    (fw_flush_ack),
      .fw_flush_request_i(fw_flush_request),
      .hmb_cfg_o         (hmb_cfg),
      .hmb_busy_i        (hmb_busy),
      .admin_sq_cfg_o    (admin_sq_cfg),
      .admin_cq_cfg_o    (admin_cq_cfg),
      .sq_db_valid_o     (sq_db_valid),
      .sq_db_o           (sq_db),
      .cq_db_valid_o     (cq_db_valid),
      .cq_db_o           (cq_db),
      .db_hold_i         (1'b0),
      .ev_valid_i        (ev_valid),
      .ev_i              (ev),
      .ev_lost_i         (1'b0),
      .mbx_count_i       (mbx_count),
      .mbx_slot_i        (mbx_slot),
      .mbx_rd_index_o    (mbx_rd_index),
      .mbx_rd_data_i     (mbx_rd_data),
      .mbx_pop_o         (mbx_pop),
      .mbx_answer_valid_o(mbx_answer_valid),
      .mbx_answer_ready_i(mbx_answer_ready),
      .mbx_answer_o      (mbx_answer),
      .park_valid_o      (park_valid),
      .park_slot_o       (park_slot),
      .fire_valid_i      (fire_valid),
      .fire_vector_i     (fire_vector),
      .msg_valid_o       (msg_valid),
      .msg_ready_i       (msg_ready),
      .msg_o             (msg),
      .msg_vector_o      (msg_vector),
      .grant_o           (msix_grant),
      .queued_open_o     (msix_queued_open),
      .issued_valid_i    (issued_valid),
      .issued_vector_i   (issued_vector),
      .fatal_o           (fatal),
      .idle_o            (idle)
  );

  // The testbench stands in for sx_irq, whose host mux takes each message in
  // the cycle it is handed over and reports it one cycle later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_valid  <= 1'b0;
      issued_vector <= '0;
    end else begin
      issued_valid  <= msg_valid && msg_ready;
      issued_vector <= msg_vector;
    end
  end

  // Mailbox dwords as the admin unit returns them, one cycle after the index
  always_ff @(posedge clk) begin
    mbx_rd_data <= 32'h5A00_0000 + 32'(mbx_rd_index) * 32'h0001_0203;
  end

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // BAR0 MASTER QUEUES
  typedef struct {
    logic [15:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [7:0]  id;
  } burst_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
    int          gap;
  } wbeat_t;

  typedef struct {
    logic [7:0]  id;
    logic [63:0] data;
    logic        last;
  } rbeat_t;

  burst_t aw_queue[$];
  wbeat_t w_queue[$];
  burst_t ar_queue[$];
  rbeat_t r_seen[$];
  logic [7:0] b_expected[$];
  int b_received = 0;
  int b_sent = 0;
  int ready_percent = 100;  // b_ready and r_ready
  int w_gap_percent = 0;

  longint w_handshake_cycles[$];
  longint r_handshake_cycles[$];

  logic aw_fire, w_fire, ar_fire;
  int w_gap_left = 0;

  // Channel drivers change outputs on the falling edge only.
  always @(negedge clk) begin
    if (!rst_n) begin
      bar_req.aw_valid = 1'b0;
      bar_req.w_valid  = 1'b0;
      bar_req.ar_valid = 1'b0;
      bar_req.b_ready  = 1'b0;
      bar_req.r_ready  = 1'b0;
    end else begin
      if (!bar_req.aw_valid || aw_fire) begin
        bar_req.aw_valid = 1'b0;
        if (aw_queue.size() != 0) begin
          automatic burst_t next = aw_queue.pop_front();
          bar_req.aw_valid = 1'b1;
          bar_req.aw.addr = next.addr;
          bar_req.aw.len = next.len;
          bar_req.aw.size = next.size;
          bar_req.aw.burst = next.burst;
          bar_req.aw.id = next.id;
        end
      end

      if (!bar_req.w_valid || w_fire) begin
        bar_req.w_valid = 1'b0;
        if (w_queue.size() != 0) begin
          if (w_gap_left == 0 && w_queue[0].gap > 0) begin
            w_gap_left = w_queue[0].gap;
            w_queue[0].gap = 0;
          end
          if (w_gap_left > 0) begin
            w_gap_left--;
          end else if ($urandom_range(99) >= w_gap_percent) begin
            automatic wbeat_t next = w_queue.pop_front();
            bar_req.w_valid = 1'b1;
            bar_req.w.data  = next.data;
            bar_req.w.strb  = next.strb;
            bar_req.w.last  = next.last;
          end
        end
      end

      if (!bar_req.ar_valid || ar_fire) begin
        bar_req.ar_valid = 1'b0;
        if (ar_queue.size() != 0) begin
          automatic burst_t next = ar_queue.pop_front();
          bar_req.ar_valid = 1'b1;
          bar_req.ar.addr = next.addr;
          bar_req.ar.len = next.len;
          bar_req.ar.size = next.size;
          bar_req.ar.burst = next.burst;
          bar_req.ar.id = next.id;
        end
      end

      bar_req.b_ready = ($urandom_range(99) < ready_percent);
      bar_req.r_ready = ($urandom_range(99) < ready_percent);
    end
  end

  // RESPONSE MONITOR
  always @(posedge clk) begin
    aw_fire = bar_req.aw_valid && bar_rsp.aw_ready;
    w_fire  = bar_req.w_valid && bar_rsp.w_ready;
    ar_fire = bar_req.ar_valid && bar_rsp.ar_ready;
    if (rst_n) begin
      if (w_fire) w_handshake_cycles.push_back(cycle);
      if (bar_rsp.b_valid && bar_req.b_ready) begin
        if (b_expected.size() == 0) begin
          fail("B response with no write outstanding");
        end else begin
          automatic logic [7:0] id = b_expected.pop_front();
          if (bar_rsp.b.id != id) fail($sformatf("B id %0h, expected %0h", bar_rsp.b.id, id));
          if (bar_rsp.b.resp != 2'b00) fail("B response not OKAY");
        end
        b_received++;
        b_total++;
      end
      if (bar_rsp.r_valid && bar_req.r_ready) begin
        rbeat_t beat;
        beat.id   = bar_rsp.r.id;
        beat.data = bar_rsp.r.data;
        beat.last = bar_rsp.r.last;
        if (bar_rsp.r.resp != 2'b00) fail("R response not OKAY");
        r_seen.push_back(beat);
        r_handshake_cycles.push_back(cycle);
      end
    end
  end

  // REGISTER MODEL
  // Host-visible state as the NVMe register layout and the firmware map define it.
  logic [31:0] m_intm;
  logic [31:0] m_cc;
  logic [31:0] m_aqa;
  logic [63:0] m_asq;
  logic [63:0] m_acq;
  logic [31:0] m_table_lo[VECTORS];
  logic [31:0] m_table_hi[VECTORS];
  logic [31:0] m_table_data[VECTORS];
  logic [VECTORS-1:0] m_mask;
  logic [VECTORS-1:0] m_pba;
  logic [VECTORS-1:0] m_queued;  // granted, not yet reported issued
  logic [VECTORS-1:0] m_table_valid;
  bit m_drain_acked;
  int merges = 0;
  logic [31:0] m_fw[int];  // firmware RW registers by address
  logic [31:0] m_fw_bits[int];

  typedef struct {
    logic [SX_QID_W-1:0] qid;
    logic [15:0] value;
    longint cycle;
  } db_expect_t;

  db_expect_t sq_expected[$];
  db_expect_t cq_expected[$];
  logic [31:0] event_expected[$];  // FW_EVENT words in queue order
  bit event_lost_expected = 0;

  bit m_enable_acked = 0;

  function automatic logic [1:0] m_dstrd();
    return m_fw[32'h100][9:8];
  endfunction

  function automatic logic [63:0] m_cap();
    logic [63:0] value = '0;
    value[15:0] = 16'(SX_CFG.queue_entries - 1);
    value[16] = 1'b1;
    value[17] = 1'b1;
    value[31:24] = m_fw[32'h100][7:0];
    value[35:32] = {2'b00, m_fw[32'h100][9:8]};
    value[37] = 1'b1;
    return value;
  endfunction

  function automatic void m_reset();
    m_intm = '0;
    m_cc = '0;
    m_aqa = '0;
    m_asq = '0;
    m_acq = '0;
    m_mask = '1;
    m_pba = '0;
    m_queued = '0;
    m_table_valid = '0;
    m_drain_acked = 0;
    m_granted = '0;
    m_read_queue.delete();
    m_fw.delete();
    m_fw_bits.delete();
    m_fw[32'h004] = 0;
    m_fw_bits[32'h004] = 32'h0000_004F;
    m_fw[32'h028] = 0;
    m_fw_bits[32'h028] = 32'hFFFF_FFFF;
    m_fw[32'h100] = 32'h0000_0014;
    m_fw_bits[32'h100] = 32'h0000_03FF;
    m_fw[32'h104] = 0;
    m_fw_bits[32'h104] = 32'h0000_000F;
    m_fw[32'h108] = 32'h0000_0007;
    m_fw_bits[32'h108] = 32'hFFFF_FF07;
    m_fw[32'h10C] = 0;
    m_fw_bits[32'h10C] = 32'h00FF_FF01;
    m_fw[32'h110] = 32'd36000;
    m_fw_bits[32'h110] = 32'h0000_FFFF;
    m_fw[32'h114] = 32'h0000_1100;
    m_fw_bits[32'h114] = 32'h0000_FFFF;
    for (int k = 0; k < (int'(VECTORS) + 31) / 32; k++) begin
      m_fw[32'h120+4*k] = 0;
      m_fw_bits[32'h120+4*k] = (int'(VECTORS) - 32 * k >= 32) ? 32'hFFFF_FFFF :
          (32'h1 << (int'(VECTORS) - 32 * k)) - 1;
    end
    if (SX_CFG.hmb_enable) begin
      m_fw[32'h180] = 0;
      m_fw_bits[32'h180] = 32'h0000_0001;
      m_fw[32'h184] = 0;
      m_fw_bits[32'h184] = 32'hFFFF_FFF0;
      m_fw[32'h188] = 0;
      m_fw_bits[32'h188] = 32'hFFFF_FFFF;
      m_fw[32'h18C] = 0;
      m_fw_bits[32'h18C] = 32'h0000_FFFF;
      m_fw[32'h190] = 0;
      m_fw_bits[32'h190] = 32'h0000_000F;
    end
    for (int n = 0; n < int'(SX_CFG.namespaces); n++) begin
      m_fw[32'h200+16*n] = 0;
      m_fw_bits[32'h200+16*n] = 32'hFFFF_FFFF;
      m_fw[32'h204+16*n] = 0;
      m_fw_bits[32'h204+16*n] = 32'h0000_00FF;
      m_fw[32'h208+16*n] = 0;
      m_fw_bits[32'h208+16*n] = 32'h0000_00F1;
    end
    sq_expected.delete();
    cq_expected.delete();
    event_expected.delete();
    event_lost_expected = 0;
  endfunction

  function automatic logic [63:0] m_bar_read(input logic [15:0] addr);
    logic [15:0] word = {addr[15:3], 3'b000};
    if (word == 16'h0000) return m_cap();
    if (word == 16'h0008) return {m_intm, 32'h0001_0400};
    if (word == 16'h0010) return {m_cc, m_intm};
    if (word == 16'h0018) return {32'(csts), 32'h0};
    if (word == 16'h0020) return {m_aqa, 32'h0};
    if (word == 16'h0028) return m_asq;
    if (word == 16'h0030) return m_acq;
    if (word >= 16'h4000 && word < 16'h4000 + 16'(16 * VECTORS)) begin
      int v = (int'(word) - 'h4000) / 16;
      if (word[3]) return {31'b0, m_mask[v], m_table_valid[v] ? m_table_data[v] : 32'h0};
      return m_table_valid[v] ? {m_table_hi[v], m_table_lo[v]} : 64'h0;
    end
    if (word >= 16'h6000 && word < 16'h6000 + 16'(8 * ((VECTORS + 63) / 64))) begin
      logic [127:0] pba_wide = 128'(m_pba);
      return pba_wide[64*((int'(word)-'h6000)/8)+:64];
    end
    return 64'h0;
  endfunction

  // A mask write changes the grant decision one cycle after its W handshake.
  bit mask_write_next = 0;
  int mask_write_vector;
  bit mask_write_value;
  bit event_from_beat;

  function automatic void m_write_dword(input logic [15:0] addr, input logic [31:0] value);
    if (addr >= 16'h1000 && addr < 16'h4000) begin
      int offset = int'(addr) - 'h1000;
      int stride = 4 << m_dstrd();
      if (offset % stride == 0) begin
        int n = offset / stride;
        db_expect_t entry;
        entry.qid   = SX_QID_W'(n / 2);
        entry.value = value[15:0];
        entry.cycle = cycle;
        if (n / 2 >= int'(QidLimit)) begin
          // No such queue, and the QID field cannot name it
          m_push_event({
                       1'b1,
                       3'b0,
                       (n % 2 == 0) ? SX_EV_SQ_DOORBELL : SX_EV_CQ_DOORBELL,
                       1'b0,
                       7'(SX_QID_W'('1)),
                       value[15:0]
                       });
        end else if (ctl.run) begin
          if (n % 2 == 0) sq_expected.push_back(entry);
          else cq_expected.push_back(entry);
        end
      end
      return;
    end
    if (addr >= 16'h4000 && addr < 16'h4000 + 16'(16 * VECTORS)) begin
      int v = (int'(addr) - 'h4000) / 16;
      if (addr[3:2] != 2'd3 && !m_table_valid[v]) begin
        m_table_lo[v] = '0;
        m_table_hi[v] = '0;
        m_table_data[v] = '0;
        m_table_valid[v] = 1'b1;
      end
      case (addr[3:2])
        2'd0: m_table_lo[v] = value;
        2'd1: m_table_hi[v] = value;
        2'd2: m_table_data[v] = value;
        default: begin
          mask_write_next   = 1;
          mask_write_vector = v;
          mask_write_value  = value[0];
        end
      endcase
      return;
    end
    case (addr)
      16'h000C: m_intm = m_intm | value;
      16'h0010: m_intm = m_intm & ~value;
      16'h0014: begin
        logic [31:0] next = value & 32'h00FF_FFF1;
        if (next[13:11] > 3'd1) next[13:11] = m_cc[13:11];
        m_cc = next;
      end
      16'h0024: if (!m_cc[0] && !csts.rdy) m_aqa = value & 32'h0FFF_0FFF;
      16'h0028: if (!m_cc[0] && !csts.rdy) m_asq[31:0] = value & 32'hFFFF_F000;
      16'h002C: if (!m_cc[0] && !csts.rdy) m_asq[63:32] = value;
      16'h0030: if (!m_cc[0] && !csts.rdy) m_acq[31:0] = value & 32'hFFFF_F000;
      16'h0034: if (!m_cc[0] && !csts.rdy) m_acq[63:32] = value;
      default:  ;
    endcase
  endfunction

  // Write beats as the model sees them, with its own burst address count
  burst_t model_aw[$];
  int model_beat = 0;

  function automatic void m_write_beat(input logic [63:0] data, input logic [7:0] strb);
    burst_t head = model_aw[0];
    logic [15:0] addr = head.addr;
    int unsigned step = 1 << head.size;
    if (head.burst != 2'b00 && model_beat > 0) begin
      addr = (head.addr & ~16'(step - 1)) + 16'(step * model_beat);
    end
    event_from_beat = 0;
    for (int h = 0; h < 2; h++) begin
      logic [3:0] nibble = strb[4*h+:4];
      if (nibble == 4'hF) begin
        m_write_dword({addr[15:3], 3'b000} + 16'(4 * h), data[32*h+:32]);
      end else if (nibble != 4'h0 && !event_from_beat) begin
        event_from_beat = 1;
        m_push_event({1'b1, 3'b0, SX_EV_BAR_ACCESS, 1'b0, 7'd0, addr[15:3], 3'b000});
      end
    end
    model_beat++;
    if (model_beat == int'(head.len) + 1) begin
      void'(model_aw.pop_front());
      model_beat = 0;
    end
  endfunction

  function automatic void m_push_event(input logic [31:0] word);
    if (event_expected.size() < EventDepth) event_expected.push_back(word);
    else event_lost_expected = 1;
  endfunction

  // MSI-X MODEL
  int grants[VECTORS];
  int messages[VECTORS];
  longint last_grant[VECTORS];
  longint last_message[VECTORS];
  logic [VECTORS-1:0] m_granted;  // granted and not yet read from the table
  int m_read_queue[$];  // vectors read, in message order

  function automatic logic [VECTORS-1:0] lowest(input logic [VECTORS-1:0] bits);
    for (int v = 0; v < int'(VECTORS); v++) begin
      if (bits[v]) return VECTORS'(1) << v;
    end
    return '0;
  endfunction

  logic [VECTORS-1:0] m_last_grant;
  logic [VECTORS-1:0] m_last_release;

  function automatic void m_msix_step();
    logic [VECTORS-1:0] mask_next = m_mask;
    logic [VECTORS-1:0] written = '0;
    logic [VECTORS-1:0] fired = '0;
    logic [VECTORS-1:0] open;
    logic [VECTORS-1:0] pending_open;
    logic [VECTORS-1:0] released;
    logic [VECTORS-1:0] granted;
    if (mask_write_next) begin
      mask_next[mask_write_vector] = mask_write_value;
      if (!mask_write_value) written[mask_write_vector] = 1'b1;
    end
    if (fire_valid) fired[fire_vector] = 1'b1;
    open = ~mask_next & {VECTORS{pcie.msix_en && !pcie.msix_fmask}};
    pending_open = m_pba & open & {VECTORS{ctl.run}};
    released = pending_open & (lowest(pending_open) | fired | written);
    granted = (fired & open & ~m_queued & {VECTORS{ctl.run}}) | released;
    if ((fired & open & m_queued) != '0) merges++;
    m_last_grant = granted;
    m_last_release = released;

    // In a drain, after SHST reads 10b and while disabled, nothing is sent or
    // pended. A vector released then loses its PBA bit and its message.
    m_pba = (m_pba & ~released & ~(open & {VECTORS{!ctl.run}})) | (fired & ~open & {VECTORS{ctl.run}});
    m_mask = mask_next;
    m_granted = m_granted | granted;
    if (issued_valid) m_queued[issued_vector] = 1'b0;
    m_queued = m_queued | granted;
    if (ctl.clear) m_queued = '0;
    if (ctl.clear && ctl.flr) begin
      m_mask = '1;
      m_pba = '0;
      m_queued = '0;
      m_granted = '0;
      m_table_valid = '0;
    end
    for (int v = 0; v < int'(VECTORS); v++) begin
      if (granted[v]) begin
        grant_total++;
        grants[v]++;
        last_grant[v] = cycle;
      end
    end
  endfunction

  // Model clock: compare state, then step the MSI-X decision and apply this cycle's writes.
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_write_next = 0;
      model_aw.delete();
      model_beat = 0;
    end else begin
      if (u_dut.u_msix.mask_q !== m_mask) begin
        fail($sformatf("mask bits %h, model %h", u_dut.u_msix.mask_q, m_mask));
      end
      if (u_dut.u_msix.pba_q !== m_pba) begin
        fail($sformatf("PBA %h, model %h", u_dut.u_msix.pba_q, m_pba));
      end
      if (u_dut.u_msix.granted_q !== m_granted) begin
        fail($sformatf("granted bits %h, model %h", u_dut.u_msix.granted_q, m_granted));
      end
      if (msix_queued_open !== (m_queued & ~m_mask & {VECTORS{pcie.msix_en && !pcie.msix_fmask}})) begin
        fail("queued_open_o differs from the model");
      end
      if (u_dut.u_msix.queued_q !== m_queued) begin
        fail($sformatf("queued bits %h, model %h", u_dut.u_msix.queued_q, m_queued));
      end

      // A table read clears the granted bit of its vector. A grant in the same
      // cycle sets it again.
      if (u_dut.u_msix.read_issue) begin
        automatic int rv = int'(u_dut.u_msix.read_vector);
        if (!m_granted[rv]) fail($sformatf("table read for vector %0d with no grant", rv));
        m_granted[rv] = 1'b0;
        m_read_queue.push_back(rv);
      end

      if (msg_valid && msg_ready) begin
        automatic int v = int'(msg.data - MsgDataBase);
        if (v < 0 || v >= int'(VECTORS) || msg.data != m_table_data[v] || !m_table_valid[v]) begin
          fail($sformatf("message data %h names no vector", msg.data));
        end else begin
          if (msg.addr != {m_table_hi[v], m_table_lo[v]}) begin
            fail($sformatf("vector %0d message address %h", v, msg.addr));
          end
          if (m_read_queue.size() == 0) begin
            fail($sformatf("vector %0d message with no table read", v));
          end else begin
            automatic int rv = m_read_queue.pop_front();
            if (rv != v) fail($sformatf("message for vector %0d, table read was %0d", v, rv));
            if (int'(msg_vector) != rv)
              fail($sformatf("message vector %0d, table read was %0d", msg_vector, rv));
          end
          if (messages[v] + 1 > grants[v]) begin
            fail($sformatf(
                 "vector %0d message %0d with only %0d grants", v, messages[v] + 1, grants[v]));
          end
          messages[v]++;
          message_total++;
          last_message[v] = cycle;
        end
      end

      m_msix_step();
      if (msix_grant !== m_last_grant)
        fail($sformatf("grant_o %h, model %h", msix_grant, m_last_grant));
      if (m_last_release != '0 && idle) fail($sformatf("idle_o high while vectors %h leave the PBA", m_last_release));
      mask_write_next = 0;

      if (aw_fire)
        model_aw.push_back('{bar_req.aw.addr, bar_req.aw.len,
                           (bar_req.aw.size > 3) ? 3'd3 : bar_req.aw.size, bar_req.aw.burst,
                           bar_req.aw.id});
      if (w_fire) begin
        if (model_aw.size() == 0) fail("W beat before its AW in the model");
        else m_write_beat(bar_req.w.data, bar_req.w.strb);
      end
    end
  end

  // DOORBELL MONITOR
  int doorbells_checked = 0;
  int grant_total = 0;
  int message_total = 0;
  int b_total = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (sq_db_valid) begin
        if (sq_expected.size() == 0) begin
          fail($sformatf("unexpected SQ doorbell qid %0d value %0d", sq_db.qid, sq_db.value));
        end else begin
          automatic db_expect_t entry = sq_expected.pop_front();
          if (sq_db.qid != entry.qid || sq_db.value != entry.value) begin
            fail($sformatf(
                 "SQ doorbell qid %0d value %0d, expected qid %0d value %0d",
                 sq_db.qid,
                 sq_db.value,
                 entry.qid,
                 entry.value
                 ));
          end
          if (cycle - entry.cycle > 3) fail("SQ doorbell later than 3 cycles after its beat");
          doorbells_checked++;
        end
      end
      if (cq_db_valid) begin
        if (cq_expected.size() == 0) begin
          fail($sformatf("unexpected CQ doorbell qid %0d value %0d", cq_db.qid, cq_db.value));
        end else begin
          automatic db_expect_t entry = cq_expected.pop_front();
          if (cq_db.qid != entry.qid || cq_db.value != entry.value) begin
            fail($sformatf(
                 "CQ doorbell qid %0d value %0d, expected qid %0d value %0d",
                 cq_db.qid,
                 cq_db.value,
                 entry.qid,
                 entry.value
                 ));
          end
          if (cycle - entry.cycle > 3) fail("CQ doorbell later than 3 cycles after its beat");
          doorbells_checked++;
        end
      end
    end
  end

  // FIRMWARE-SIDE MONITORS
  int enable_acks = 0;
  int mbx_pops = 0;
  sx_mbx_answer_t answer_expected[$];
  int park_expected[$];
  int parks = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (fw_enable_ack) enable_acks++;
      if (mbx_pop) mbx_pops++;
      if (park_valid) begin
        parks++;
        if (park_expected.size() == 0) begin
          fail($sformatf("park pulse for slot %0d with no MBX_PARK write", park_slot));
        end else begin
          automatic int expected = park_expected.pop_front();
          if (int'(park_slot) != expected) begin
            fail($sformatf("park pulse for slot %0d, expected %0d", park_slot, expected));
          end
        end
      end
      if (mbx_answer_valid && mbx_answer_ready) begin
        if (answer_expected.size() == 0) begin
          fail("mailbox answer with none expected");
        end else begin
          automatic sx_mbx_answer_t expected = answer_expected.pop_front();
          if (mbx_answer !== expected) begin
            fail($sformatf("mailbox answer %h, expected %h", mbx_answer, expected));
          end
        end
      end
    end
  end

  // BAR0 TASKS
  int next_id = 1;

  task automatic bar_write_burst(input logic [15:0] addr, input logic [2:0] size,
                                 input logic [1:0] burst, input logic [63:0] data[$],
                                 input logic [7:0] strb[$]);
    burst_t head;
    head.addr = addr;
    head.len = 8'(data.size() - 1);
    head.size = size;
    head.burst = burst;
    head.id = 8'(next_id++);
    b_expected.push_back(head.id);
    aw_queue.push_back(head);
    foreach (data[i]) begin
      wbeat_t beat;
      beat.data = data[i];
      beat.strb = strb[i];
      beat.last = (i == data.size() - 1);
      beat.gap  = 0;
      w_queue.push_back(beat);
    end
    b_sent++;
  endtask

  task automatic bar_write(input logic [15:0] addr, input logic [63:0] data,
                           input logic [7:0] strb = 8'hFF);
    logic [63:0] beats[$];
    logic [ 7:0] strbs[$];
    beats.push_back(data);
    strbs.push_back(strb);
    bar_write_burst(addr, 3'd3, 2'b01, beats, strbs);
  endtask

  task automatic bar_write32(input logic [15:0] addr, input logic [31:0] value);
    logic [63:0] beats[$];
    logic [ 7:0] strbs[$];
    beats.push_back(addr[2] ? {value, 32'h0} : {32'h0, value});
    strbs.push_back(addr[2] ? 8'hF0 : 8'h0F);
    bar_write_burst(addr, 3'd2, 2'b01, beats, strbs);
  endtask

  task automatic bar_drain();
    while (b_received != b_sent || aw_queue.size() != 0 || w_queue.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // Reads one burst and checks every beat against the model.
  task automatic bar_read_check(input logic [15:0] addr, input logic [7:0] len,
                                input logic [2:0] size, input string what);
    burst_t head;
    int unsigned step = 1 << size;
    head.addr = addr;
    head.len = len;
    head.size = size;
    head.burst = 2'b01;
    head.id = 8'(next_id++);
    r_seen.delete();
    ar_queue.push_back(head);
    while (r_seen.size() < int'(len) + 1) @(posedge clk);
    for (int i = 0; i <= int'(len); i++) begin
      logic [15:0] beat_addr = (i == 0) ? addr : (addr & ~16'(step - 1)) + 16'(step * i);
      logic [63:0] expected = m_bar_read(beat_addr);
      logic [63:0] lanes = '1;
      if (step == 4) lanes = beat_addr[2] ? 64'hFFFF_FFFF_0000_0000 : 64'h0000_0000_FFFF_FFFF;
      if (r_seen[i].id != head.id) fail($sformatf("%s: R id %0h", what, r_seen[i].id));
      if (r_seen[i].last != (i == int'(len))) fail($sformatf("%s: RLAST on beat %0d", what, i));
      if ((r_seen[i].data & lanes) !== (expected & lanes)) begin
        fail($sformatf(
             "%s: read %h beat %0d got %h expected %h", what, beat_addr, i, r_seen[i].data, expected
             ));
      end
    end
    r_seen.delete();
  endtask

  // FIRMWARE TASKS
  task automatic fw_write(input logic [15:0] addr, input logic [31:0] data,
                          input logic [3:0] strb = 4'hF, output longint b_cycle);
    bit aw_done = 0;
    bit w_done = 0;
    @(negedge clk);
    fw_req.aw_valid = 1'b1;
    fw_req.aw_addr  = addr;
    fw_req.w_valid  = 1'b1;
    fw_req.w_data   = data;
    fw_req.w_strb   = strb;
    fw_req.b_ready  = 1'b0;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (fw_req.aw_valid && fw_rsp.aw_ready) aw_done = 1;
      if (fw_req.w_valid && fw_rsp.w_ready) w_done = 1;
      @(negedge clk);
      if (aw_done) fw_req.aw_valid = 1'b0;
      if (w_done) fw_req.w_valid = 1'b0;
    end
    repeat ($urandom_range(2)) @(negedge clk);
    fw_req.b_ready = 1'b1;
    do @(posedge clk); while (!fw_rsp.b_valid);
    b_cycle = cycle;
    if (fw_rsp.b_resp != 2'b00) fail($sformatf("firmware write %h: B not OKAY", addr));
    @(negedge clk);
    fw_req.b_ready = 1'b0;
  endtask

  task automatic fw_wr(input logic [15:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF);
    longint unused_cycle;
    fw_write(addr, data, strb, unused_cycle);
  endtask

  task automatic fw_read(input logic [15:0] addr, output logic [31:0] data);
    @(negedge clk);
    fw_req.ar_valid = 1'b1;
    fw_req.ar_addr  = addr;
    fw_req.r_ready  = 1'b0;
    do @(posedge clk); while (!fw_rsp.ar_ready);
    @(negedge clk);
    fw_req.ar_valid = 1'b0;
    repeat ($urandom_range(2)) @(negedge clk);
    fw_req.r_ready = 1'b1;
    do @(posedge clk); while (!fw_rsp.r_valid);
    data = fw_rsp.r_data;
    if (fw_rsp.r_resp != 2'b00) fail($sformatf("firmware read %h: R not OKAY", addr));
    @(negedge clk);
    fw_req.r_ready = 1'b0;
  endtask

  task automatic fw_check(input logic [15:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    fw_read(addr, data);
    if (data !== expected)
      fail($sformatf("%s: firmware %h read %h expected %h", what, addr, data, expected));
  endtask

  // Firmware register model write, from the map's field list
  function automatic void m_fw_write(input logic [15:0] addr, input logic [31:0] data,
                                     input logic [3:0] strb);
    int key = int'({addr[15:2], 2'b00});
    if (key >= 'h184 && key <= 'h190 && (m_fw[32'h180][0] || hmb_busy)) return;
    if (key == 'h180 && !strb[0]) return;
    if (m_fw.exists(key)) begin
      logic [31:0] bytes = '0;
      for (int b = 0; b < 4; b++) if (strb[b]) bytes[8*b+:8] = 8'hFF;
      m_fw[key] = ((m_fw[key] & ~bytes) | (data & bytes)) & m_fw_bits[key];
    end
  endfunction

  function automatic logic [31:0] m_fw_status();
    logic [31:0] value = '0;
    value[0]   = (event_expected.size() != 0);
    value[1]   = (mbx_count != 0);
    value[2]   = m_cc[0] && !csts.rdy && !m_enable_acked;
    value[3]   = fw_flush_request;
    value[5:4] = mbx_count;
    value[6]   = ctl.drain && !m_drain_acked;
    return value;
  endfunction

  always @(posedge clk) begin
    if (rst_n && ctl.clear && m_fw.exists('h180)) m_fw['h180] = 0;
    if (!m_cc[0]) m_enable_acked = 0;
    if (!ctl.drain) m_drain_acked = 0;
  end

  function automatic logic [31:0] m_fw_read(input logic [15:0] addr);
    int key = int'({addr[15:2], 2'b00});
    if (key == 'h180 && m_fw.exists(key)) return m_fw[key] | {30'b0, hmb_busy, 1'b0};
    if (m_fw.exists(key)) return m_fw[key];
    case (key)
      'h000:   return m_fw_status();
      'h00C:   return m_cc;
      'h014:   return {31'b0, event_lost_expected};
      'h020:   return {mbx_count != 0, 7'b0, 8'(mbx_slot), 14'b0, mbx_count};
      default: ;
    endcase
    if (key >= 'h40 && key < 'h80) return 32'h5A00_0000 + 32'((key - 'h40) / 4) * 32'h0001_0203;
    return 32'h0;
  endfunction

  task automatic check_fw_cfg(input string what);
    for (int n = 0; n < int'(SX_CFG.namespaces); n++) begin
      if (fw_cfg.ns[n].active !== m_fw[32'h208+16*n][0] ||
          fw_cfg.ns[n].lbads !== m_fw[32'h208+16*n][7:4] ||
          fw_cfg.ns[n].nsze !== {m_fw[32'h204+16*n][7:0], m_fw[32'h200+16*n]})
        fail($sformatf("%s: namespace %0d configuration", what, n));
    end
    if (fw_cfg.mdts !== m_fw[32'h104][3:0]) fail({what, ": mdts"});
    if (fw_cfg.cap_to !== m_fw[32'h100][7:0]) fail({what, ": cap_to"});
    if (fw_cfg.cap_dstrd !== m_fw[32'h100][9:8]) fail({what, ": cap_dstrd"});
    if (fw_cfg.arb_burst !== m_fw[32'h108][2:0]) fail({what, ": arb_burst"});
    if (fw_cfg.wrr_low !== m_fw[32'h108][15:8]) fail({what, ": wrr_low"});
    if (fw_cfg.wrr_medium !== m_fw[32'h108][23:16]) fail({what, ": wrr_medium"});
    if (fw_cfg.wrr_high !== m_fw[32'h108][31:24]) fail({what, ": wrr_high"});
    if (fw_cfg.coal_enable !== m_fw[32'h10C][0]) fail({what, ": coal_enable"});
    if (fw_cfg.coal_threshold !== m_fw[32'h10C][15:8]) fail({what, ": coal_threshold"});
    if (fw_cfg.coal_time !== m_fw[32'h10C][23:16]) fail({what, ": coal_time"});
    if (fw_cfg.coal_tick !== m_fw[32'h110][15:0]) fail({what, ": coal_tick"});
    if (fw_cfg.sgl_zero_sc !== m_fw[32'h114][7:0]) fail({what, ": sgl_zero_sc"});
    if (fw_cfg.sgl_bucket_sc !== m_fw[32'h114][15:8]) fail({what, ": sgl_bucket_sc"});
    for (int v = 0; v < int'(VECTORS); v++) begin
      if (fw_cfg.coal_disable[v] !== m_fw[32'h120+4*(v/32)][v%32]) fail({what, ": coal_disable"});
    end
    if (SX_CFG.hmb_enable) begin
      if (hmb_cfg.enable !== m_fw[32'h180][0] || hmb_cfg.list_addr !== {m_fw[32'h188], m_fw[32'h184][31:4]} ||
          hmb_cfg.count !== m_fw[32'h18C][15:0] || hmb_cfg.page_shift !== m_fw[32'h190][3:0])
        fail($sformatf("%s: HMB configuration %p", what, hmb_cfg));
    end else if (hmb_cfg !== '0) begin
      fail({what, ": HMB configuration on a build without HMB"});
    end
  endtask

  task automatic set_dstrd(input logic [1:0] dstrd);
    logic [31:0] value = {m_fw[32'h100][31:10], dstrd, m_fw[32'h100][7:0]};
    fw_wr(16'h100, value);
    m_fw_write(16'h100, value, 4'hF);
  endtask

  // Reads every firmware event and compares with the model queue.
  task automatic fw_check_events(input string what);
    logic [31:0] data;
    fw_check(16'h014, {31'b0, event_lost_expected}, {what, ": FW_EVENT_LOST"});
    event_lost_expected = 0;
    fw_check(16'h014, 32'h0, {what, ": FW_EVENT_LOST after read"});
    while (event_expected.size() != 0) begin
      logic [31:0] expected = event_expected.pop_front();
      fw_read(16'h010, data);
      if (data !== expected) fail($sformatf("%s: FW_EVENT %h expected %h", what, data, expected));
    end
    fw_check(16'h010, 32'h0, {what, ": FW_EVENT empty"});
  endtask

  task automatic wait_idle();
    int waited = 0;
    @(posedge clk);
    while (!idle || msg_valid) begin
      @(posedge clk);
      if (++waited > 2000) begin
        fail("sx_regs not idle 2000 cycles after its last grant");
        return;
      end
    end
    repeat (2) @(posedge clk);
    @(negedge clk);
    if (m_granted != '0 || m_read_queue.size() != 0) begin
      fail($sformatf(
           "idle with grants %h and %0d reads not delivered", m_granted, m_read_queue.size()));
    end
  endtask

  `include "tb_regs_tests.svh"

endmodule
