// Unit test of sx_regs against a register, doorbell and MSI-X model of its own.
module tb_regs;
  import sx_pkg::*;

  localparam int unsigned VECTORS = SX_CFG.msix_vectors;
  localparam int unsigned VEC_W = $clog2(VECTORS);
  localparam int unsigned SOURCES = 6;
  localparam int unsigned QidLimit = 1 << SX_QID_W;
  localparam int unsigned F = SX_FN;
  localparam int unsigned FN_W = SX_FN_W;
  localparam bit Merge = (F > 1);  // one waiting event per function and code
  localparam int unsigned EventDepth = (F > 1) ? 16 : 8;
  localparam int unsigned IoQueues = SX_CFG.io_queues;
  localparam int unsigned PfVectors = (IoQueues + 1 < VECTORS) ? IoQueues + 1 : VECTORS;
  localparam longint WatchdogCycles = 300000;

  // Message address and data of vector v are made from v, so a message names its vector.
  localparam logic [31:0] MsgDataBase = 32'hC0DE_0000;
  localparam logic [31:0] MsgAddrBase = 32'hFEE0_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // lowered at time 0, an edge for the asynchronous resets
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
  sx_csts_t                       csts;  // the PF's, vf_csts for the others
  sx_csts_t                       vf_csts[F];
  sx_csts_t       [        F-1:0] csts_all;
  sx_cc_t         [        F-1:0] cc_all;
  sx_cc_t                         cc;
  sx_fw_cfg_t                     fw_cfg;
  logic           [        F-1:0] enable_ack_all;
  logic           [        F-1:0] drain_ack_all;
  logic           [        F-1:0] flush_ack_all;
  logic           [        F-1:0] flush_request_all;
  logic           [        F-1:0] vf_flush_request;
  logic           [        F-1:0] fatal_all;  // CSTS.CFS
  logic           [        F-1:0] stop_all;   // fatal error that drains
  logic           [        F-1:0] fn_active;
  logic           [     FN_W-1:0] mbx_fn;
  logic [VECTORS-1:0][FN_W-1:0]   vector_fn;
  logic           [  VECTORS-1:0] vector_reset;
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

  always_comb begin
    csts_all[0] = csts;
    for (int f = 1; f < int'(F); f++) csts_all[f] = vf_csts[f];
    flush_request_all = vf_flush_request;
    flush_request_all[0] = fw_flush_request;
  end

  assign cc = cc_all[0];
  assign fw_enable_ack = enable_ack_all[0];
  assign fw_drain_ack = drain_ack_all[0];
  assign fw_flush_ack = flush_ack_all[0];
  assign fatal = fatal_all[0];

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
      .csts_i            (csts_all),
      .cc_o              (cc_all),
      .fw_cfg_o          (fw_cfg),
      .fw_enable_ack_o   (enable_ack_all),
      .fw_drain_ack_o    (drain_ack_all),
      .fw_flush_ack_o    (flush_ack_all),
      .fw_flush_request_i(flush_request_all),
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
      .mbx_fn_i          (mbx_fn),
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
      .vector_fn_o       (vector_fn),
      .vector_reset_o    (vector_reset),
      .cfs_o             (fatal_all),
      .fatal_o           (stop_all),
      .fn_active_o       (fn_active),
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
    logic [FN_W-1:0] fn;
  } burst_t;

  logic [FN_W-1:0] bar_fn = '0;  // function of the BAR0 accesses the tasks make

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
          bar_req.aw.user = next.fn;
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
          bar_req.ar.user = next.fn;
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
  logic [31:0] m_cc;  // the PF's controller registers, m_fn_* for the others
  logic [31:0] m_aqa;
  logic [63:0] m_asq;
  logic [63:0] m_acq;
  logic [31:0] m_fn_cc[F];
  logic [31:0] m_fn_aqa[F];
  logic [63:0] m_fn_asq[F];
  logic [63:0] m_fn_acq[F];

  // Function resources, arbitration, coalescing and namespaces. The PF's
  // FN_ARB and FN_COAL are CFG_ARB and CFG_COAL in m_fw.
  logic [31:0] m_queues[F];
  logic [31:0] m_vectors[F];
  logic [31:0] m_fn_arb[F];
  logic [31:0] m_fn_coal[F];
  logic [31:0] m_fn_ns[F];
  bit m_refused[F];
  bit m_fn_enable_acked[F];
  bit m_fn_drain_acked[F];
  int m_owner[VECTORS];
  bit m_owned[VECTORS];
  logic [VECTORS-1:0] m_join_expected;  // vectors the last range write adds
  logic [VECTORS-1:0] m_join_seen;  // and those reset so far
  bit m_join_pending = 0;
  logic [3:0] m_popped_count;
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
    logic [FN_W-1:0] fn;
    logic [SX_QID_W-1:0] qid;
    logic [15:0] value;
    longint cycle;
  } db_expect_t;

  db_expect_t sq_expected[$];
  db_expect_t cq_expected[$];
  logic [31:0] event_expected[$];  // FW_EVENT words in queue order
  int event_counts[$];  // events merged into each, up to 15
  bit event_lost_expected = 0;

  bit m_enable_acked = 0;

  // The testbench drives csts and vf_csts and the model reads them at once
  function automatic sx_csts_t csts_of(input int f);
    return (f == 0) ? csts : vf_csts[f];
  endfunction

  function automatic logic [31:0] fn_cc(input int f);
    return (f == 0) ? m_cc : m_fn_cc[f];
  endfunction

  function automatic int sq_base(input int f);
    return (F == 1) ? 1 : int'(m_queues[f][6:0]);
  endfunction

  function automatic int sq_count(input int f);
    return (F == 1) ? int'(IoQueues) : int'(m_queues[f][22:16]);
  endfunction

  function automatic int vec_base(input int f);
    return (F == 1) ? 0 : int'(m_vectors[f][6:0]);
  endfunction

  function automatic int vec_count(input int f);
    return (F == 1) ? int'(VECTORS) : int'(m_vectors[f][22:16]);
  endfunction

  function automatic logic [31:0] fn_arb(input int f);
    return (f == 0) ? m_fw[32'h108] : m_fn_arb[f];
  endfunction

  function automatic logic [31:0] fn_coal(input int f);
    return (f == 0) ? m_fw[32'h10C] : m_fn_coal[f];
  endfunction

  function automatic bit fn_flr(input int f);
    return (ctl.clear[f] && ctl.flr[f]) || (F > 1 && ctl.all && ((ctl.clear & ctl.flr) != '0));
  endfunction

  function automatic bit vector_open_fn(input int v);
    return m_owned[v] && pcie.msix_en[m_owner[v]] && !pcie.msix_fmask[m_owner[v]];
  endfunction

  function automatic bit vector_run(input int v);
    return m_owned[v] && ctl.run[m_owner[v]];
  endfunction

  // FN_STATUS[4], [5] and [6]
  function automatic bit fn_enable_request(input int f);
    return fn_cc(f)[0] && !csts_of(f).rdy && !((f == 0) ? m_enable_acked : m_fn_enable_acked[f]);
  endfunction

  function automatic bit fn_drain_request(input int f);
    return ctl.drain[f] && !((f == 0) ? m_drain_acked : m_fn_drain_acked[f]);
  endfunction

  function automatic logic [F-1:0] fn_pending();
    logic [F-1:0] bits;
    for (int f = 0; f < int'(F); f++) begin
      bits[f] = fn_enable_request(f) || ((f == 0) ? fw_flush_request : vf_flush_request[f]) || fn_drain_request(f);
    end
    return bits;
  endfunction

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
    m_last_read = int'(VECTORS) - 1;
    m_read_queue.delete();
    m_fw.delete();
    m_fw_bits.delete();
    m_fw[32'h004] = 0;
    m_fw_bits[32'h004] = (F > 1) ? 32'h0000_00CF : 32'h0000_004F;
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
    for (int f = 0; f < int'(F); f++) begin
      m_fn_cc[f] = '0;
      m_fn_aqa[f] = '0;
      m_fn_asq[f] = '0;
      m_fn_acq[f] = '0;
      m_queues[f] = (f == 0) ? {9'b0, 7'(IoQueues), 16'h0001} : '0;
      m_vectors[f] = (f == 0) ? {9'b0, 7'(PfVectors), 16'h0000} : '0;
      m_fn_arb[f] = 32'h0000_0007;
      m_fn_coal[f] = '0;
      m_fn_ns[f] = (f == 0) ? 32'((1 << SX_CFG.namespaces) - 1) : '0;
      m_refused[f] = 0;
      m_fn_enable_acked[f] = 0;
      m_fn_drain_acked[f] = 0;
    end
    for (int v = 0; v < int'(VECTORS); v++) begin
      m_owner[v] = 0;
      m_owned[v] = (F == 1) || (v < int'(PfVectors));
    end
    m_join_pending = 0;
    m_popped_count = '0;
    sq_expected.delete();
    cq_expected.delete();
    event_expected.delete();
    event_counts.delete();
    event_lost_expected = 0;
  endfunction

  function automatic logic [63:0] m_bar_read(input logic [15:0] addr, input int f = 0);
    logic [15:0] word = {addr[15:3], 3'b000};
    logic [31:0] intm = (f == 0) ? m_intm : 32'h0;
    if (word == 16'h0000) return m_cap();
    if (word == 16'h0008) return {intm, 32'h0001_0400};
    if (word == 16'h0010) return {fn_cc(f), intm};
    if (word == 16'h0018) return {32'(csts_of(f)), 32'h0};
    if (word == 16'h0020) return {(f == 0) ? m_aqa : m_fn_aqa[f], 32'h0};
    if (word == 16'h0028) return (f == 0) ? m_asq : m_fn_asq[f];
    if (word == 16'h0030) return (f == 0) ? m_acq : m_fn_acq[f];
    if (word >= 16'h4000 && word < 16'h4000 + 16'(16 * VECTORS)) begin
      int local_v = (int'(word) - 'h4000) / 16;
      int v = vec_base(f) + local_v;
      if (local_v >= vec_count(f)) return 64'h0;
      if (word[3]) return {31'b0, m_mask[v], m_table_valid[v] ? m_table_data[v] : 32'h0};
      return m_table_valid[v] ? {m_table_hi[v], m_table_lo[v]} : 64'h0;
    end
    if (word >= 16'h6000 && word < 16'h6000 + 16'(8 * ((VECTORS + 63) / 64))) begin
      logic [127:0] pba_wide = '0;
      for (int local_v = 0; local_v < vec_count(f); local_v++) pba_wide[local_v] = m_pba[vec_base(f)+local_v];
      return pba_wide[64*((int'(word)-'h6000)/8)+:64];
    end
    return 64'h0;
  endfunction

  // A mask write changes the grant decision one cycle after its W handshake.
  bit mask_write_next = 0;
  int mask_write_vector;
  bit mask_write_value;
  bit event_from_beat;

  function automatic void m_write_dword(input logic [15:0] addr, input logic [31:0] value,
                                       input int f = 0);
    bit writable = !fn_cc(f)[0] && !csts_of(f).rdy;
    if (addr >= 16'h1000 && addr < 16'h4000) begin
      int offset = int'(addr) - 'h1000;
      int stride = 4 << m_dstrd();
      if (offset % stride == 0) begin
        int n = offset / stride;
        int q = n / 2;
        logic [3:0] code = (n % 2 == 0) ? SX_EV_SQ_DOORBELL : SX_EV_CQ_DOORBELL;
        db_expect_t entry;
        entry.qid   = (q == 0) ? '0 : SX_QID_W'(sq_base(f) + q - 1);
        entry.fn    = FN_W'(f);
        entry.value = value[15:0];
        entry.cycle = cycle;
        if (q >= int'(QidLimit)) begin
          // No such queue, and the QID field cannot name it
          m_push_event({1'b1, 3'(f), code, 1'b0, 7'(SX_QID_W'('1)), value[15:0]});
        end else if (F > 1 && q > sq_count(f)) begin
          // Past the function's queues: the local number is reported
          if (ctl.run[f]) m_push_event({1'b1, 3'(f), code, 1'b0, 7'(q), value[15:0]});
        end else if (ctl.run[f]) begin
          if (n % 2 == 0) sq_expected.push_back(entry);
          else cq_expected.push_back(entry);
        end
      end
      return;
    end
    if (addr >= 16'h4000 && addr < 16'h4000 + 16'(16 * VECTORS)) begin
      int local_v = (int'(addr) - 'h4000) / 16;
      int v = vec_base(f) + local_v;
      if (local_v >= vec_count(f)) return;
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
      16'h000C: if (f == 0) m_intm = m_intm | value;
      16'h0010: if (f == 0) m_intm = m_intm & ~value;
      16'h0014: begin
        logic [31:0] next = value & 32'h00FF_FFF1;
        if (next[13:11] > 3'd1) next[13:11] = fn_cc(f)[13:11];
        if (f == 0) m_cc = next;
        else m_fn_cc[f] = next;
      end
      default: ;
    endcase
    if (!writable) return;
    if (f == 0) begin
      case (addr)
        16'h0024: m_aqa = value & 32'h0FFF_0FFF;
        16'h0028: m_asq[31:0] = value & 32'hFFFF_F000;
        16'h002C: m_asq[63:32] = value;
        16'h0030: m_acq[31:0] = value & 32'hFFFF_F000;
        16'h0034: m_acq[63:32] = value;
        default:  ;
      endcase
    end else begin
      case (addr)
        16'h0024: m_fn_aqa[f] = value & 32'h0FFF_0FFF;
        16'h0028: m_fn_asq[f][31:0] = value & 32'hFFFF_F000;
        16'h002C: m_fn_asq[f][63:32] = value;
        16'h0030: m_fn_acq[f][31:0] = value & 32'hFFFF_F000;
        16'h0034: m_fn_acq[f][63:32] = value;
        default:  ;
      endcase
    end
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
        m_write_dword({addr[15:3], 3'b000} + 16'(4 * h), data[32*h+:32], int'(head.fn));
      end else if (nibble != 4'h0 && !event_from_beat) begin
        event_from_beat = 1;
        m_push_event({1'b1, 3'(head.fn), SX_EV_BAR_ACCESS, 1'b0, 7'd0, addr[15:3], 3'b000});
      end
    end
    model_beat++;
    if (model_beat == int'(head.len) + 1) begin
      void'(model_aw.pop_front());
      model_beat = 0;
    end
  endfunction

  // With one waiting event per function and code, a later one only counts
  function automatic void m_push_event(input logic [31:0] word);
    if (Merge) begin
      foreach (event_expected[i]) begin
        if (event_expected[i][30:24] == word[30:24]) begin
          if (event_counts[i] < 15) event_counts[i]++;
          return;
        end
      end
    end
    if (event_expected.size() < EventDepth) begin
      event_expected.push_back(word);
      event_counts.push_back(0);
    end else begin
      event_lost_expected = 1;
    end
  endfunction

  // MSI-X MODEL
  int grants[VECTORS];
  int messages[VECTORS];
  longint last_grant[VECTORS];
  longint last_message[VECTORS];
  logic [VECTORS-1:0] m_granted;  // granted and not yet read from the table
  int m_read_queue[$];  // vectors read, in message order
  int m_last_read;  // round robin of the table reads restarts above it

  function automatic logic [VECTORS-1:0] lowest(input logic [VECTORS-1:0] bits);
    for (int v = 0; v < int'(VECTORS); v++) begin
      if (bits[v]) return VECTORS'(1) << v;
    end
    return '0;
  endfunction

  logic [VECTORS-1:0] m_last_grant;
  logic [VECTORS-1:0] m_last_release;

  logic [F-1:0] m_last_active;  // fn_active_o as the model sees it before the step

  // A function is active with a grant not yet read, a vector about to be
  // released, or a message read and not yet taken
  function automatic logic [F-1:0] m_active();
    logic [F-1:0] active = '0;
    for (int v = 0; v < int'(VECTORS); v++) begin
      bit masked = (mask_write_next && mask_write_vector == v) ? mask_write_value : m_mask[v];
      bit pending_open = m_pba[v] && !masked && vector_open_fn(v) && vector_run(v);
      if (m_owned[v] && (m_granted[v] || pending_open)) active[m_owner[v]] = 1'b1;
    end
    foreach (m_read_queue[i]) active[m_owner[m_read_queue[i]]] = 1'b1;
    return active;
  endfunction

  function automatic void m_msix_step();
    logic [VECTORS-1:0] mask_next = m_mask;
    logic [VECTORS-1:0] written = '0;
    logic [VECTORS-1:0] fired = '0;
    logic [VECTORS-1:0] open;
    logic [VECTORS-1:0] run;
    logic [VECTORS-1:0] pending_open;
    logic [VECTORS-1:0] released;
    logic [VECTORS-1:0] granted;
    logic [VECTORS-1:0] wipe = '0;
    logic [VECTORS-1:0] cleared = '0;
    if (mask_write_next) begin
      mask_next[mask_write_vector] = mask_write_value;
      if (!mask_write_value) written[mask_write_vector] = 1'b1;
    end
    if (fire_valid) fired[fire_vector] = 1'b1;
    for (int v = 0; v < int'(VECTORS); v++) begin
      open[v] = !mask_next[v] && vector_open_fn(v);
      run[v] = vector_run(v);
      if (m_owned[v] && fn_flr(m_owner[v])) wipe[v] = 1'b1;
      if (m_owned[v] && ctl.clear[m_owner[v]]) cleared[v] = 1'b1;
    end
    pending_open = m_pba & open & run;
    released = pending_open & (lowest(pending_open) | fired | written);
    granted = (fired & open & ~m_queued & run) | released;
    if ((fired & open & m_queued) != '0) merges++;
    m_last_grant = granted;
    m_last_release = released;

    // A vector joining a range is reset in the cycle of the reset pulse
    if (vector_reset != '0) begin
      wipe = wipe | vector_reset;
      m_join_seen = m_join_seen | vector_reset;
    end

    // In a drain, after SHST reads 10b and while disabled, nothing is sent or
    // pended. A vector released then loses its PBA bit and its message.
    m_pba = (m_pba & ~released & ~(open & ~run)) | (fired & ~open & run);
    m_mask = mask_next;
    m_granted = m_granted | granted;
    if (issued_valid) m_queued[issued_vector] = 1'b0;
    m_queued = (m_queued | granted) & ~cleared;
    m_mask = m_mask | wipe;
    m_pba = m_pba & ~wipe;
    m_queued = m_queued & ~wipe;
    m_granted = m_granted & ~wipe;
    m_table_valid = m_table_valid & ~wipe;
    for (int i = m_read_queue.size() - 1; i >= 0; i--) begin
      if (m_owned[m_read_queue[i]] && fn_flr(m_owner[m_read_queue[i]])) m_read_queue.delete(i);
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
      begin
        logic [VECTORS-1:0] expected_open;
        for (int v = 0; v < int'(VECTORS); v++) begin
          expected_open[v] = m_queued[v] && !m_mask[v] && vector_open_fn(v);
        end
        if (msix_queued_open !== expected_open) fail("queued_open_o differs from the model");
      end

      if (u_dut.u_msix.queued_q !== m_queued) begin
        fail($sformatf("queued bits %h, model %h", u_dut.u_msix.queued_q, m_queued));
      end

      m_last_active = m_active();

      // A table read clears the granted bit of its vector. A grant in the same
      // cycle sets it again.
      if (u_dut.u_msix.read_issue) begin
        automatic int rv = int'(u_dut.u_msix.read_vector);
        automatic int want = -1;
        if (!m_granted[rv]) fail($sformatf("table read for vector %0d with no grant", rv));
        for (int step = 1; step <= int'(VECTORS) && want < 0; step++) begin
          if (m_granted[(m_last_read + step) % int'(VECTORS)]) want = (m_last_read + step) % int'(VECTORS);
        end
        if (rv != want) fail($sformatf("table read for vector %0d, round robin gives %0d", rv, want));
        m_last_read = rv;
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
          if (F > 1 && int'(msg.fn) != m_owner[v]) begin
            fail($sformatf("vector %0d message of function %0d, owner %0d", v, msg.fn, m_owner[v]));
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

      if (vector_reset != '0 && (!m_join_pending || (vector_reset & ~m_join_expected) != '0 ||
                                 (vector_reset & m_join_seen) != '0)) begin
        fail($sformatf("vector_reset_o %h, expected among %h and not %h", vector_reset,
                       m_join_pending ? m_join_expected : '0, m_join_seen));
      end
      m_msix_step();
      if (fn_active !== m_last_active)
        fail($sformatf("fn_active_o %b, model %b", fn_active, m_last_active));
      if (msix_grant !== m_last_grant)
        fail($sformatf("grant_o %h, model %h", msix_grant, m_last_grant));
      if (m_last_release != '0 && idle) fail($sformatf("idle_o high while vectors %h leave the PBA", m_last_release));
      mask_write_next = 0;

      if (aw_fire)
        model_aw.push_back('{bar_req.aw.addr, bar_req.aw.len,
                           (bar_req.aw.size > 3) ? 3'd3 : bar_req.aw.size, bar_req.aw.burst,
                           bar_req.aw.id, bar_req.aw.user});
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
          if (sq_db.qid != entry.qid || sq_db.value != entry.value ||
              (F > 1 && sq_db.fn != entry.fn)) begin
            fail($sformatf(
                 "SQ doorbell fn %0d qid %0d value %0d, expected fn %0d qid %0d value %0d",
                 sq_db.fn,
                 sq_db.qid,
                 sq_db.value,
                 entry.fn,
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
          if (cq_db.qid != entry.qid || cq_db.value != entry.value ||
              (F > 1 && cq_db.fn != entry.fn)) begin
            fail($sformatf(
                 "CQ doorbell fn %0d qid %0d value %0d, expected fn %0d qid %0d value %0d",
                 cq_db.fn,
                 cq_db.qid,
                 cq_db.value,
                 entry.fn,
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
    head.fn = bar_fn;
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
    head.fn = bar_fn;
    r_seen.delete();
    ar_queue.push_back(head);
    while (r_seen.size() < int'(len) + 1) @(posedge clk);
    for (int i = 0; i <= int'(len); i++) begin
      logic [15:0] beat_addr = (i == 0) ? addr : (addr & ~16'(step - 1)) + 16'(step * i);
      logic [63:0] expected = m_bar_read(beat_addr, int'(head.fn));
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
  function automatic logic [31:0] strobe_merge(input logic [31:0] old, input logic [31:0] data,
                                               input logic [3:0] strb, input logic [31:0] bits);
    logic [31:0] bytes = '0;
    for (int b = 0; b < 4; b++) if (strb[b]) bytes[8*b+:8] = 8'hFF;
    return ((old & ~bytes) | (data & bytes)) & bits;
  endfunction

  // A resource write is refused while its function is enabled, past the pool
  // or over another function's range. A count of zero is an empty range.
  function automatic bit range_refused(input int f, input bit vectors, input logic [31:0] range);
    int first = int'(range[6:0]);
    int count = int'(range[22:16]);
    if (fn_cc(f)[0] || csts_of(f).rdy) return 1;
    if (count == 0) return 0;
    if (vectors ? (first + count > int'(VECTORS)) : (first < 1 || first + count - 1 > int'(IoQueues)))
      return 1;
    for (int g = 0; g < int'(F); g++) begin
      logic [31:0] other = vectors ? m_vectors[g] : m_queues[g];
      int other_first = int'(other[6:0]);
      int other_count = int'(other[22:16]);
      if (g != f && other_count != 0 && first < other_first + other_count &&
          other_first < first + count)
        return 1;
    end
    return 0;
  endfunction

  function automatic void m_fn_write(input int f, input int register, input logic [31:0] data,
                                     input logic [3:0] strb);
    case (register)
      2: begin
        logic [31:0] range = strobe_merge(m_queues[f], data, strb, 32'h007F_007F);
        m_refused[f] = range_refused(f, 0, range);
        if (!m_refused[f]) m_queues[f] = range;
      end
      3: begin
        logic [31:0] range = strobe_merge(m_vectors[f], data, strb, 32'h007F_007F);
        m_refused[f] = range_refused(f, 1, range);
        if (!m_refused[f]) begin
          m_join_expected = '0;
          for (int v = 0; v < int'(VECTORS); v++) begin
            bit inside_range = v >= int'(range[6:0]) && v < int'(range[6:0]) + int'(range[22:16]);
            if (inside_range && !(m_owned[v] && m_owner[v] == f)) m_join_expected[v] = 1'b1;
            if (inside_range) begin
              m_owned[v] = 1;
              m_owner[v] = f;
            end else if (m_owned[v] && m_owner[v] == f) begin
              m_owned[v] = 0;
            end
          end
          m_join_pending = (m_join_expected != '0);
          m_join_seen = '0;
          m_vectors[f] = range;
        end
      end
      4: begin
        if (f == 0) m_fw[32'h108] = strobe_merge(m_fw[32'h108], data, strb, 32'hFFFF_FF07);
        else m_fn_arb[f] = strobe_merge(m_fn_arb[f], data, strb, 32'hFFFF_FF07);
      end
      5: begin
        if (f == 0) m_fw[32'h10C] = strobe_merge(m_fw[32'h10C], data, strb, 32'h00FF_FF01);
        else m_fn_coal[f] = strobe_merge(m_fn_coal[f], data, strb, 32'h00FF_FF01);
      end
      6: m_fn_ns[f] = strobe_merge(m_fn_ns[f], data, strb, 32'((1 << SX_CFG.namespaces) - 1));
      default: ;
    endcase
  endfunction

  function automatic void m_fw_write(input logic [15:0] addr, input logic [31:0] data,
                                     input logic [3:0] strb);
    int key = int'({addr[15:2], 2'b00});
    if (F > 1 && key >= 'h400 && key < 'h400 + 32 * int'(F)) begin
      m_fn_write((key - 'h400) / 32, ((key - 'h400) % 32) / 4, data, strb);
      return;
    end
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
    value[2]   = fn_enable_request(0);
    value[3]   = fw_flush_request;
    value[5:4] = mbx_count;
    value[6]   = ctl.drain[0] && !m_drain_acked;
    value[7]   = (F > 1) && ((fn_pending() >> 1) != '0);
    return value;
  endfunction

  always @(posedge clk) begin
    if (rst_n && ctl.clear[0] && m_fw.exists('h180)) m_fw['h180] = 0;
    if (!m_cc[0]) m_enable_acked = 0;
    if (!ctl.drain[0]) m_drain_acked = 0;
    for (int f = 1; f < int'(F); f++) begin
      if (!m_fn_cc[f][0]) m_fn_enable_acked[f] = 0;
      if (!ctl.drain[f]) m_fn_drain_acked[f] = 0;
    end
  end

  function automatic logic [31:0] m_fn_status(input int f);
    logic [31:0] value = '0;
    value[0] = csts_of(f).rdy;
    value[1] = csts_of(f).cfs;
    value[3:2] = csts_of(f).shst;
    value[4] = fn_enable_request(f);
    value[5] = (f == 0) ? fw_flush_request : vf_flush_request[f];
    value[6] = fn_drain_request(f);
    value[7] = m_refused[f];
    value[8] = fn_cc(f)[0];
    return value;
  endfunction

  function automatic logic [31:0] m_fn_read(input int f, input int register);
    case (register)
      0: return m_fn_status(f);
      2: return m_queues[f];
      3: return m_vectors[f];
      4: return fn_arb(f);
      5: return fn_coal(f);
      6: return m_fn_ns[f];
      7: return fn_cc(f);
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] m_fw_read(input logic [15:0] addr);
    int key = int'({addr[15:2], 2'b00});
    if (key == 'h180 && m_fw.exists(key)) return m_fw[key] | {30'b0, hmb_busy, 1'b0};
    if (m_fw.exists(key)) return m_fw[key];
    if (F > 1 && key >= 'h400 && key < 'h400 + 32 * int'(F)) return m_fn_read((key - 'h400) / 32, ((key - 'h400) % 32) / 4);
    case (key)
      'h000:   return m_fw_status();
      'h00C:   return m_cc;
      'h014:   return {31'b0, event_lost_expected};
      'h018:   return (F > 1) ? 32'(fn_pending()) : 32'h0;
      'h01C:   return (F > 1) ? 32'(m_popped_count) : 32'h0;
      'h020:   return {mbx_count != 0, 4'b0, (F > 1) ? 3'(mbx_fn) : 3'b0, 8'(mbx_slot), 14'b0, mbx_count};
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
    for (int f = 0; f < int'(F); f++) begin
      logic [31:0] arb = fn_arb(f);
      logic [31:0] coal = fn_coal(f);
      if (fw_cfg.fn[f].arb_burst !== arb[2:0]) fail($sformatf("%s: fn %0d arb_burst", what, f));
      if (fw_cfg.fn[f].wrr_low !== arb[15:8]) fail($sformatf("%s: fn %0d wrr_low", what, f));
      if (fw_cfg.fn[f].wrr_medium !== arb[23:16]) fail($sformatf("%s: fn %0d wrr_medium", what, f));
      if (fw_cfg.fn[f].wrr_high !== arb[31:24]) fail($sformatf("%s: fn %0d wrr_high", what, f));
      if (fw_cfg.fn[f].coal_enable !== coal[0]) fail($sformatf("%s: fn %0d coal_enable", what, f));
      if (fw_cfg.fn[f].coal_threshold !== coal[15:8]) fail($sformatf("%s: fn %0d coal_threshold", what, f));
      if (fw_cfg.fn[f].coal_time !== coal[23:16]) fail($sformatf("%s: fn %0d coal_time", what, f));
      if (int'(fw_cfg.fn[f].sq_base) != sq_base(f) || int'(fw_cfg.fn[f].sq_count) != sq_count(f))
        fail($sformatf("%s: fn %0d queue range %0d, %0d", what, f, fw_cfg.fn[f].sq_base, fw_cfg.fn[f].sq_count));
      if (int'(fw_cfg.fn[f].vec_base) != vec_base(f) || int'(fw_cfg.fn[f].vec_count) != vec_count(f))
        fail($sformatf("%s: fn %0d vector range %0d, %0d", what, f, fw_cfg.fn[f].vec_base, fw_cfg.fn[f].vec_count));
      if (fw_cfg.fn[f].ns_attach !== ((F == 1) ? '1 : m_fn_ns[f][SX_CFG.namespaces-1:0]))
        fail($sformatf("%s: fn %0d namespaces", what, f));
    end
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
      int count = event_counts.pop_front();
      fw_read(16'h010, data);
      if (data !== expected) fail($sformatf("%s: FW_EVENT %h expected %h", what, data, expected));
      m_popped_count = 4'(count);
      if (F > 1) fw_check(16'h01C, 32'(count), {what, ": FW_EVENT_COUNT"});
    end
    fw_check(16'h010, 32'h0, {what, ": FW_EVENT empty"});
    m_popped_count = '0;  // an empty read clears FW_EVENT_COUNT
    if (F > 1) fw_check(16'h01C, 32'h0, {what, ": FW_EVENT_COUNT after an empty read"});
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

  `include "tb_regs_fn_tests.svh"
  `include "tb_regs_tests.svh"

endmodule
