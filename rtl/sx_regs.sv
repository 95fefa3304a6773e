// BAR0 controller registers and doorbell decode, with the MSI-X and firmware blocks.
module sx_regs
  import sx_pkg::*;
#(
    parameter sx_cfg_t     CFG           = SX_CFG,
    parameter type         bar_req_t     = sx_bar_req_t,
    parameter type         bar_rsp_t     = sx_bar_rsp_t,
    parameter type         fw_req_t      = sx_fw_req_t,
    parameter type         fw_rsp_t      = sx_fw_rsp_t,
    parameter int unsigned EVENT_SOURCES = SX_EVENT_SOURCES
) (
    input logic clk,
    input logic rst_n,

    input  bar_req_t bar_req_i,
    output bar_rsp_t bar_rsp_o,

    input  fw_req_t fw_req_i,
    output fw_rsp_t fw_rsp_o,
    output logic    fw_irq_o,

    input  sx_pcie_t                       pcie_i,
    input  sx_ctl_t                        ctl_i,
    input  sx_csts_t   [CFG.functions-1:0] csts_i,
    output sx_cc_t     [CFG.functions-1:0] cc_o,
    output sx_fw_cfg_t                     fw_cfg_o,
    output logic       [CFG.functions-1:0] fw_enable_ack_o,
    output logic       [CFG.functions-1:0] fw_drain_ack_o,
    output logic       [CFG.functions-1:0] fw_flush_ack_o,
    input  logic       [CFG.functions-1:0] fw_flush_request_i,

    output sx_hmb_cfg_t hmb_cfg_o,
    input  logic        hmb_busy_i,

    output sx_qcfg_t admin_sq_cfg_o,
    output sx_qcfg_t admin_cq_cfg_o,

    output logic         sq_db_valid_o,
    output sx_doorbell_t sq_db_o,
    output logic         cq_db_valid_o,
    output sx_doorbell_t cq_db_o,
    input  logic         db_hold_i,      // no new write beat while set

    input logic      [EVENT_SOURCES-1:0] ev_valid_i,
    input sx_event_t [EVENT_SOURCES-1:0] ev_i,
    input logic                          ev_lost_i,

    input  logic           [                  1:0] mbx_count_i,
    input  logic           [$clog2(CFG.slots)-1:0] mbx_slot_i,
    input  logic           [          SX_FN_W-1:0] mbx_fn_i,
    output logic           [                  3:0] mbx_rd_index_o,
    input  logic           [                 31:0] mbx_rd_data_i,
    output logic                                   mbx_pop_o,
    output logic                                   mbx_answer_valid_o,
    input  logic                                   mbx_answer_ready_i,
    output sx_mbx_answer_t                         mbx_answer_o,
    output logic                                   park_valid_o,
    output logic           [$clog2(CFG.slots)-1:0] park_slot_o,

    input logic                                fire_valid_i,
    input logic [$clog2(CFG.msix_vectors)-1:0] fire_vector_i,

    output logic                                                     msg_valid_o,
    input  logic                                                     msg_ready_i,
    output sx_msix_msg_t                                             msg_o,
    output logic         [$clog2(CFG.msix_vectors)-1:0]              msg_vector_o,
    output logic         [        CFG.msix_vectors-1:0]              grant_o,
    output logic         [        CFG.msix_vectors-1:0]              queued_open_o,
    input  logic                                                     issued_valid_i,
    input  logic         [$clog2(CFG.msix_vectors)-1:0]              issued_vector_i,
    output logic         [        CFG.msix_vectors-1:0][SX_FN_W-1:0] vector_fn_o,
    output logic         [        CFG.msix_vectors-1:0]              vector_reset_o,

    output logic [CFG.functions-1:0] cfs_o,
    output logic [CFG.functions-1:0] fatal_o,
    output logic [CFG.functions-1:0] fn_active_o,
    output logic                     idle_o
);

  localparam int unsigned F = CFG.functions;
  localparam int unsigned FN_W = SX_FN_W;
  localparam int unsigned ADDR_W = SX_BAR_ADDR_W;
  localparam int unsigned QID_W = $clog2(CFG.io_queues + 1);
  localparam int unsigned VECTORS = CFG.msix_vectors;
  localparam int unsigned VEC_W = $clog2(VECTORS);
  localparam int unsigned PBA_WORDS = (VECTORS + 63) / 64;
  localparam int unsigned SOURCES = EVENT_SOURCES + 2;
  localparam int unsigned DB_DWORD_W = 12;  // dwords from 0x1000 to 0x3FFF
  localparam int unsigned LOCAL_VEC_W = 9;  // table entry number in the window

  // CONTROLLER REGISTER WORDS (8-byte index)
  localparam int unsigned WORD_CAP = 0;
  localparam int unsigned WORD_VS_INTMS = 1;
  localparam int unsigned WORD_INTMC_CC = 2;
  localparam int unsigned WORD_CSTS = 3;
  localparam int unsigned WORD_AQA = 4;
  localparam int unsigned WORD_ASQ = 5;
  localparam int unsigned WORD_ACQ = 6;
  localparam int unsigned WORDS = 7;

  localparam logic [31:0] CC_BITS = 32'h00FF_FFF1;  // EN, CSS, MPS, AMS, SHN, IOSQES, IOCQES
  localparam logic [2:0] AMS_ROUND_ROBIN = 3'b000;
  localparam logic [2:0] AMS_WEIGHTED = 3'b001;
  localparam logic [DB_DWORD_W-1:0] DB_FIRST_DWORD = SX_REG_DOORBELL[13:2];

  // REGION DECODE
  typedef struct packed {
    logic ctrl;
    logic doorbell;
    logic table_entry;
    logic pba;
  } region_t;

  function automatic logic is_table(input logic [ADDR_W-1:4] entry_addr);
    return (entry_addr[15:13] == SX_REG_MSIX_TABLE[15:13]) && (32'(entry_addr[12:4]) < VECTORS);
  endfunction

  function automatic region_t decode_region(input logic [ADDR_W-1:3] word_addr);
    region_t region;
    region.ctrl = (word_addr[15:12] == 4'h0);
    region.doorbell = (word_addr[15:14] == 2'b00) && (word_addr[13:12] != 2'b00);
    region.table_entry = is_table(word_addr[ADDR_W-1:4]);
    region.pba = (word_addr[15:13] == SX_REG_MSIX_PBA[15:13]) && (32'(word_addr[12:3]) < PBA_WORDS);
    return region;
  endfunction

  // FUNCTION DECODE
  // Per-function flags of the function that made an access
  function automatic logic [F-1:0] fn_select(input logic [FN_W-1:0] fn);
    logic [F-1:0] select;
    for (int f = 0; f < int'(F); f++) begin
      select[f] = (F == 1) || (32'(fn) == f);
    end
    return select;
  endfunction

  // A PF FLR is a global drain and clears every function
  logic [F-1:0] fn_flr;

  always_comb begin
    for (int f = 0; f < int'(F); f++) begin
      fn_flr[f] = (ctl_i.clear[f] && ctl_i.flr[f]) ||
          (F > 1 && ctl_i.all && ((ctl_i.clear & ctl_i.flr) != '0));
    end
  end

  // BAR0 SLAVE
  logic              wr_valid;
  logic [  FN_W-1:0] wr_next_fn;
  logic [      12:4] wr_next_entry;
  logic [  FN_W-1:0] wr_fn;
  logic [ADDR_W-1:3] wr_addr;
  logic [      63:0] wr_data;
  logic [       7:0] wr_strb;
  logic              rd_hold;
  logic              rd_valid;
  logic [  FN_W-1:0] rd_fn;
  logic [ADDR_W-1:3] rd_addr;
  logic [      63:0] rd_data;

  sx_regs_bar #(
      .bar_req_t(bar_req_t),
      .bar_rsp_t(bar_rsp_t)
  ) u_bar (
      .clk       (clk),
      .rst_n     (rst_n),
      .bar_req_i (bar_req_i),
      .bar_rsp_o (bar_rsp_o),
      .wr_hold_i     (db_hold_i),
      .wr_next_fn_o  (wr_next_fn),
      .wr_next_entry_o(wr_next_entry),
      .wr_valid_o(wr_valid),
      .wr_fn_o   (wr_fn),
      .wr_addr_o (wr_addr),
      .wr_data_o (wr_data),
      .wr_strb_o (wr_strb),
      .rd_hold_i (rd_hold),
      .rd_valid_o(rd_valid),
      .rd_fn_o   (rd_fn),
      .rd_addr_o (rd_addr),
      .rd_data_i (rd_data)
  );

  // WRITE DECODE
  region_t             wr_region;
  logic    [      1:0] dword_full;
  logic    [      1:0] dword_partial;
  logic                wr_ctrl;
  logic    [WORDS-1:0] wr_word;
  logic    [    F-1:0] wr_select;

  assign wr_region = decode_region(wr_addr);
  assign wr_ctrl   = wr_valid && wr_region.ctrl;
  assign wr_select = fn_select(wr_fn);

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      dword_full[h] = (wr_strb[4*h+:4] == 4'hF);
      dword_partial[h] = (wr_strb[4*h+:4] != 4'h0) && !dword_full[h];
    end
  end

  always_comb begin
    for (int w = 0; w < int'(WORDS); w++) begin
      wr_word[w] = wr_ctrl && (wr_addr[11:3] == 9'(w));
    end
  end

  // FUNCTION RESOURCES
  sx_fn_cfg_t [F-1:0] fn_cfg;

  assign fn_cfg = fw_cfg_o.fn;

  // CONTROLLER REGISTERS
  // CC is kept in flops for every function, because sx_ctl and sx_arb read it
  // every cycle. INTMS and INTMC exist for the PF only. A VF has MSI-X alone,
  // for which the registers have no use, so they read zero there.
  sx_cc_t [F-1:0] cc_q;
  logic   [ 31:0] intm_q;
  logic   [F-1:0] admin_writable;
  sx_cc_t         cc_write;
  logic   [  2:0] old_ams;
  sx_cc_t         cc_next;

  always_comb begin
    for (int f = 0; f < int'(F); f++) begin
      admin_writable[f] = !cc_q[f].en && !csts_i[f].rdy;
    end
  end

  // An unsupported AMS keeps the old one. Every SHN write is stored, and
  // sx_ctl decides whether it starts a shutdown.
  assign cc_write = sx_cc_t'(wr_data[63:32] & CC_BITS);

  always_comb begin
    old_ams = '0;
    for (int f = 0; f < int'(F); f++) begin
      if (wr_select[f]) old_ams = cc_q[f].ams;
    end
    cc_next = cc_write;
    if (!(cc_write.ams inside {AMS_ROUND_ROBIN, AMS_WEIGHTED})) begin
      cc_next.ams = old_ams;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_q   <= '0;
      intm_q <= '0;
    end else begin
      for (int f = 0; f < int'(F); f++) begin
        if (fn_flr[f]) begin
          cc_q[f] <= '0;
        end else if (wr_word[WORD_INTMC_CC] && dword_full[1] && wr_select[f]) begin
          cc_q[f] <= cc_next;
        end
      end
      if (!fn_flr[0] && wr_select[0]) begin
        if (wr_word[WORD_VS_INTMS] && dword_full[1]) begin
          intm_q <= intm_q | wr_data[63:32];
        end else if (wr_word[WORD_INTMC_CC] && dword_full[0]) begin
          intm_q <= intm_q & ~wr_data[31:0];
        end
      end
    end
  end

  assign cc_o = cc_q;

  // ADMIN QUEUE REGISTERS
  logic [     ADDR_W-1:3] rd1_addr_q;
  logic [       FN_W-1:0] rd1_fn_q;
  logic                   rd1_valid_q;
  logic [     ADDR_W-1:3] rd2_addr_q;
  logic [            2:0] rd1_admin_word;
  logic [            2:0] rd2_admin_word;
  logic [           63:0] admin_rd_data;
  logic                   admin_rd_hold;
  logic                   enable_write;
  logic [       FN_W-1:0] enable_fn;
  logic                   enable_hold;
  logic [       FN_W-1:0] admin_start_fn;
  logic [SX_HADDR_W-1:12] start_sq_base;
  logic [SX_HADDR_W-1:12] start_cq_base;
  logic [           11:0] start_sq_size;
  logic [           11:0] start_cq_size;

  function automatic logic [2:0] admin_word(input logic [ADDR_W-1:3] word_addr);
    logic ctrl;
    ctrl = decode_region(word_addr).ctrl;
    return {
      ctrl && word_addr[11:3] == 9'(WORD_ACQ),
      ctrl && word_addr[11:3] == 9'(WORD_ASQ),
      ctrl && word_addr[11:3] == 9'(WORD_AQA)
    };
  endfunction

  assign rd1_admin_word = rd1_valid_q ? admin_word(rd1_addr_q) : '0;
  assign rd2_admin_word = admin_word(rd2_addr_q);

  sx_regs_admin #(
      .CFG(CFG)
  ) u_admin (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_i        (ctl_i.start),
      .fn_flr_i       (fn_flr),
      .writable_i     (admin_writable),
      .wr_word_i      ({wr_word[WORD_ACQ], wr_word[WORD_ASQ], wr_word[WORD_AQA]}),
      .wr_fn_i        (wr_fn),
      .wr_dword_i     (dword_full),
      .wr_data_i      (wr_data),
      .rd1_word_i     (rd1_admin_word),
      .rd1_fn_i       (rd1_fn_q),
      .rd2_word_i     (rd2_admin_word),
      .rd2_data_o     (admin_rd_data),
      .rd_hold_o      (admin_rd_hold),
      .enable_write_i (enable_write),
      .enable_fn_i    (enable_fn),
      .enable_hold_o  (enable_hold),
      .start_fn_o     (admin_start_fn),
      .start_sq_base_o(start_sq_base),
      .start_sq_size_o(start_sq_size),
      .start_cq_base_o(start_cq_base),
      .start_cq_size_o(start_cq_size)
  );

  // ADMIN QUEUE SET-UP
  // The admin CQ signals on the first vector of its function, and on none
  // when the function has no vector.
  logic [ SX_VEC_W-1:0] start_vec_base;
  logic [SX_VCNT_W-1:0] start_vec_count;

  always_comb begin
    start_vec_base  = '0;
    start_vec_count = '0;
    for (int f = 0; f < int'(F); f++) begin
      if (F == 1 || 32'(admin_start_fn) == f) begin
        start_vec_base  = fn_cfg[f].vec_base;
        start_vec_count = fn_cfg[f].vec_count;
      end
    end

    admin_sq_cfg_o = '0;
    admin_sq_cfg_o.fn = admin_start_fn;
    admin_sq_cfg_o.create = 1'b1;
    admin_sq_cfg_o.base = start_sq_base;
    admin_sq_cfg_o.size = SX_QIDX_W'(start_sq_size);
    admin_sq_cfg_o.ien = 1'b1;

    admin_cq_cfg_o = '0;
    admin_cq_cfg_o.fn = admin_start_fn;
    admin_cq_cfg_o.create = 1'b1;
    admin_cq_cfg_o.base = start_cq_base;
    admin_cq_cfg_o.size = SX_QIDX_W'(start_cq_size);
    admin_cq_cfg_o.vector = start_vec_base;
    admin_cq_cfg_o.ien = (start_vec_count != '0);
  end

  // DOORBELL DECODE
  // Dword d of the doorbell region is queue d >> (DSTRD + 1), and bit DSTRD of
  // d picks the CQ head. Dwords between strided doorbells are ignored. The
  // queue number written is local to the function: 0 is its admin queue and
  // 1 to sq_count are global sq_base onwards. A number past the count is a
  // queue that does not exist.
  logic       [DB_DWORD_W-1:0] db_dword        [2];
  logic       [DB_DWORD_W-1:0] db_index        [2];
  logic       [DB_DWORD_W-2:0] db_local        [2];
  logic       [           1:0] db_hit;
  logic       [           1:0] db_is_cq;
  logic       [           1:0] db_fits;
  logic       [           1:0] db_past_count;
  logic       [     QID_W-1:0] db_qid          [2];
  logic       [           1:0] sq_hit;
  logic       [           1:0] cq_hit;
  logic       [           1:0] db_out_of_range;
  logic       [           1:0] dstrd;
  logic                        wr_run;
  logic       [  SX_QID_W-1:0] wr_sq_base;
  logic       [ SX_QCNT_W-1:0] wr_sq_count;

  assign dstrd = fw_cfg_o.cap_dstrd;

  always_comb begin
    wr_sq_base = '0;
    wr_sq_count = '0;
    wr_run = 1'b0;
    for (int f = 0; f < int'(F); f++) begin
      if (wr_select[f]) begin
        wr_sq_base = fn_cfg[f].sq_base;
        wr_sq_count = fn_cfg[f].sq_count;
        wr_run = ctl_i.run[f];
      end
    end
  end

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      db_dword[h] = {wr_addr[13:3], 1'(h)} - DB_FIRST_DWORD;
      db_index[h] = db_dword[h] >> dstrd;
      db_hit[h] = wr_valid && wr_region.doorbell && dword_full[h] &&
          ((db_dword[h] & ((DB_DWORD_W'(1) << dstrd) - 1'b1)) == '0);
      db_is_cq[h] = db_index[h][0];
      db_local[h] = db_index[h][DB_DWORD_W-1:1];
      db_fits[h] = (32'(db_local[h]) < (1 << QID_W));
      if (F > 1) begin
        db_past_count[h] = db_fits[h] && (32'(db_local[h]) > 32'(wr_sq_count));
        db_qid[h] = (db_local[h] == '0) ? '0 :
            QID_W'(wr_sq_base) + QID_W'(db_local[h]) - QID_W'(1);
      end else begin
        db_past_count[h] = 1'b0;
        db_qid[h] = QID_W'(db_local[h]);
      end
      sq_hit[h] = db_hit[h] && db_fits[h] && !db_past_count[h] && !db_is_cq[h];
      cq_hit[h] = db_hit[h] && db_fits[h] && !db_past_count[h] && db_is_cq[h];
      db_out_of_range[h] = db_hit[h] && (!db_fits[h] || (db_past_count[h] && wr_run));
    end
  end

  logic         sq_db_valid_q;
  logic         cq_db_valid_q;
  sx_doorbell_t sq_db_q;
  sx_doorbell_t cq_db_q;

  // Doorbells written while run is low are dropped here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_db_valid_q <= 1'b0;
      cq_db_valid_q <= 1'b0;
    end else begin
      sq_db_valid_q <= wr_run && (sq_hit != '0);
      cq_db_valid_q <= wr_run && (cq_hit != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (sq_hit != '0) begin
      sq_db_q.fn    <= wr_fn;
      sq_db_q.qid   <= sq_hit[0] ? db_qid[0] : db_qid[1];
      sq_db_q.value <= sq_hit[0] ? wr_data[15:0] : wr_data[47:32];
    end
    if (cq_hit != '0) begin
      cq_db_q.fn    <= wr_fn;
      cq_db_q.qid   <= cq_hit[1] ? db_qid[1] : db_qid[0];
      cq_db_q.value <= cq_hit[1] ? wr_data[47:32] : wr_data[15:0];
    end
  end

  assign sq_db_valid_o = sq_db_valid_q;
  assign sq_db_o = sq_db_q;
  assign cq_db_valid_o = cq_db_valid_q;
  assign cq_db_o = cq_db_q;

  // BAR ACCESS EVENTS
  // A partial dword write is ignored and reported as a BAR access, once per
  // beat. A doorbell for a queue number the QID field cannot carry is ignored
  // and reported as an invalid doorbell of a queue that does not exist, with
  // every QID bit set, and one past the function's queue count likewise with
  // the number written. Each dword of a beat has an event source of its own,
  // so a beat that carries two such doorbells reports both.
  logic      [1:0] bar_ev_valid_q;
  sx_event_t [1:0] bar_ev_q;
  logic      [1:0] half_partial_event;
  logic      [1:0] half_doorbell_event;

  assign half_partial_event  = {dword_partial[1] && !dword_partial[0], dword_partial[0]};
  assign half_doorbell_event = db_out_of_range & ~half_partial_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_ev_valid_q <= '0;
    end else begin
      bar_ev_valid_q <= {2{wr_valid}} & (half_partial_event | half_doorbell_event);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      for (int h = 0; h < 2; h++) begin
        bar_ev_q[h].fn <= wr_fn;
        if (half_partial_event[h]) begin
          bar_ev_q[h].code <= SX_EV_BAR_ACCESS;
          bar_ev_q[h].qid  <= '0;
          bar_ev_q[h].info <= {wr_addr, 3'b000};
        end else begin
          bar_ev_q[h].code <= db_is_cq[h] ? SX_EV_CQ_DOORBELL : SX_EV_SQ_DOORBELL;
          bar_ev_q[h].qid  <= db_fits[h] ? QID_W'(db_local[h]) : '1;
          bar_ev_q[h].info <= wr_data[32*h+:16];
        end
        bar_ev_q[h].detail <= 1'b0;
      end
    end
  end

  // MSI-X WINDOWS
  // Entry v of a function's table and bit v of its PBA are global vector
  // vec_base + v for v below vec_count. Entries past the count read zero and
  // ignore writes. A beat is translated in the cycle before its decode, from
  // the address and function that the burst registers hold, so the table RAM
  // and the mask bits are driven from flops. A range that changes in that
  // cycle is a resource write that meets the access, whose order is free.
  logic [    VEC_W-1:0] next_vector;
  logic                 next_window;
  logic [    VEC_W-1:0] wr_vector_q;
  logic                 wr_window_q;
  logic [    VEC_W-1:0] rd_vector;
  logic                 rd_window;
  logic [    VEC_W-1:0] rd1_vector_q;
  logic                 rd1_window_q;
  logic                 table_we;
  logic                 table_re;
  logic [         95:0] table_rdata;
  logic [  VECTORS-1:0] msix_mask;
  logic [  VECTORS-1:0] msix_pba;
  logic [  VECTORS-1:0] vector_owned;

  // Entry numbers of the window are below VECTORS, checked by the region decode
  function automatic logic in_window(input logic [LOCAL_VEC_W-1:0] entry,
                                     input logic [SX_VCNT_W-1:0] count);
    return (F == 1) ? (32'(entry) < VECTORS) : (32'(entry) < 32'(count));
  endfunction

  function automatic logic [VEC_W-1:0] global_vector(input logic [VEC_W-1:0] entry,
                                                     input logic [SX_VEC_W-1:0] base);
    return (F == 1) ? entry : VEC_W'(base) + entry;
  endfunction

  always_comb begin
    logic [ SX_VEC_W-1:0] next_base;
    logic [SX_VCNT_W-1:0] next_count;
    logic [ SX_VEC_W-1:0] rd_base;
    logic [SX_VCNT_W-1:0] rd_count;
    next_base = '0;
    next_count = '0;
    rd_base = '0;
    rd_count = '0;
    for (int f = 0; f < int'(F); f++) begin
      if (F == 1 || 32'(wr_next_fn) == f) begin
        next_base  = fn_cfg[f].vec_base;
        next_count = fn_cfg[f].vec_count;
      end
      if (F == 1 || 32'(rd_fn) == f) begin
        rd_base  = fn_cfg[f].vec_base;
        rd_count = fn_cfg[f].vec_count;
      end
    end
    next_vector = global_vector(VEC_W'(wr_next_entry), next_base);
    next_window = in_window(wr_next_entry, next_count);
    rd_vector = global_vector(VEC_W'(rd_addr[12:4]), rd_base);
    rd_window = in_window(rd_addr[12:4], rd_count);
  end

  always_ff @(posedge clk) begin
    wr_vector_q <= next_vector;
    wr_window_q <= next_window;
  end

  // READ PIPELINE
  // Stage 1 reads the table and admin RAMs, whose registered words are
  // selected in stage 2.
  logic [ FN_W-1:0] rd2_fn_q;
  logic [VEC_W-1:0] rd2_vector_q;
  logic             rd2_window_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd1_valid_q <= 1'b0;
    end else begin
      rd1_valid_q <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      rd1_addr_q   <= rd_addr;
      rd1_fn_q     <= rd_fn;
      rd1_vector_q <= rd_vector;
      rd1_window_q <= rd_window;
    end
    if (rd1_valid_q) begin
      rd2_addr_q   <= rd1_addr_q;
      rd2_fn_q     <= rd1_fn_q;
      rd2_vector_q <= rd1_vector_q;
      rd2_window_q <= rd1_window_q;
    end
  end

  assign table_we = wr_valid && wr_region.table_entry && wr_window_q && (dword_full != '0);

  // On the client build a BAR read issued with a table write would read the
  // table RAMs in the cycle the write reaches them, so it waits a cycle.
  assign rd_hold = admin_rd_hold || (F > 1 && table_we);
  assign table_re = rd1_valid_q && is_table(rd1_addr_q[ADDR_W-1:4]) && rd1_window_q;

  sx_regs_msix #(
      .CFG(CFG)
  ) u_msix (
      .clk            (clk),
      .rst_n          (rst_n),
      .pcie_i         (pcie_i),
      .ctl_i          (ctl_i),
      .vector_fn_i    (vector_fn_o),
      .vector_owned_i (vector_owned),
      .vector_reset_i (vector_reset_o),
      .host_we_i      (table_we),
      .host_wvector_i (wr_vector_q),
      .host_wword_i   (wr_addr[3]),
      .host_wdword_i  (dword_full),
      .host_wdata_i   (wr_data),
      .host_re_i      (table_re),
      .host_rvector_i (rd1_vector_q),
      .table_rdata_o  (table_rdata),
      .mask_o         (msix_mask),
      .pba_o          (msix_pba),
      .fire_valid_i   (fire_valid_i),
      .fire_vector_i  (fire_vector_i),
      .msg_valid_o    (msg_valid_o),
      .msg_ready_i    (msg_ready_i),
      .msg_o          (msg_o),
      .msg_vector_o   (msg_vector_o),
      .grant_o        (grant_o),
      .queued_open_o  (queued_open_o),
      .issued_valid_i (issued_valid_i),
      .issued_vector_i(issued_vector_i),
      .fn_active_o    (fn_active_o),
      .idle_o         (idle_o)
  );

  // READ SELECT
  logic     [            63:0] cap;
  region_t                     rd2_region;
  logic     [64*PBA_WORDS-1:0] pba_words;
  logic     [    SX_VEC_W-1:0] rd2_vec_base;
  logic     [   SX_VCNT_W-1:0] rd2_vec_count;
  sx_csts_t                    rd2_csts;
  sx_cc_t                      rd2_cc;

  always_comb begin
    cap = '0;
    cap[15:0] = 16'(CFG.queue_entries - 1);  // MQES
    cap[16] = 1'b1;  // CQR
    cap[17] = 1'b1;  // AMS, weighted round robin with urgent class
    cap[31:24] = fw_cfg_o.cap_to;
    cap[33:32] = fw_cfg_o.cap_dstrd;
    cap[37] = 1'b1;  // NVM command set
  end

  always_comb begin
    rd2_vec_base = '0;
    rd2_vec_count = '0;
    rd2_csts = '0;
    rd2_cc = '0;
    for (int f = 0; f < int'(F); f++) begin
      if (F == 1 || 32'(rd2_fn_q) == f) begin
        rd2_vec_base = fn_cfg[f].vec_base;
        rd2_vec_count = fn_cfg[f].vec_count;
        rd2_csts = csts_i[f];
        rd2_cc = cc_q[f];
      end
    end
  end

  // The PBA of a function is the global PBA from its first vector on, cut at
  // its count.
  always_comb begin
    logic [VECTORS-1:0] shifted;
    if (F > 1) begin
      shifted = msix_pba >> rd2_vec_base;
      for (int v = 0; v < int'(VECTORS); v++) begin
        if (32'(v) >= 32'(rd2_vec_count)) shifted[v] = 1'b0;
      end
    end else begin
      shifted = msix_pba;
    end
    pba_words = (64 * PBA_WORDS)'(shifted);
  end

  assign rd2_region = decode_region(rd2_addr_q);

  always_comb begin
    logic [31:0] intm;
    intm = (F == 1 || 32'(rd2_fn_q) == 0) ? intm_q : '0;
    rd_data = '0;
    if (rd2_region.ctrl) begin
      case (32'(rd2_addr_q[11:3]))
        WORD_CAP: rd_data = cap;
        WORD_VS_INTMS: rd_data = {intm, SX_VS_VALUE};
        WORD_INTMC_CC: rd_data = {rd2_cc, intm};
        WORD_CSTS: rd_data = {rd2_csts, 32'b0};
        WORD_AQA, WORD_ASQ, WORD_ACQ: rd_data = admin_rd_data;
        default: ;
      endcase
    end else if (rd2_region.table_entry && rd2_window_q) begin
      if (rd2_addr_q[3]) begin
        rd_data = {31'b0, msix_mask[rd2_vector_q], table_rdata[95:64]};
      end else begin
        rd_data = table_rdata[63:0];
      end
    end else if (rd2_region.pba) begin
      for (int w = 0; w < int'(PBA_WORDS); w++) begin
        if (32'(rd2_addr_q[12:3]) == w) rd_data = pba_words[64*w+:64];
      end
    end
  end

  // FIRMWARE REGISTERS
  logic      [SOURCES-1:0] fw_ev_valid;
  sx_event_t [SOURCES-1:0] fw_ev;

  assign fw_ev_valid = {bar_ev_valid_q, ev_valid_i};
  assign fw_ev = {bar_ev_q, ev_i};

  sx_regs_fw #(
      .CFG     (CFG),
      .fw_req_t(fw_req_t),
      .fw_rsp_t(fw_rsp_t),
      .SOURCES (SOURCES)
  ) u_fw (
      .clk               (clk),
      .rst_n             (rst_n),
      .fw_req_i          (fw_req_i),
      .fw_rsp_o          (fw_rsp_o),
      .fw_irq_o          (fw_irq_o),
      .ctl_i             (ctl_i),
      .cc_i              (cc_q),
      .csts_i            (csts_i),
      .fw_cfg_o          (fw_cfg_o),
      .fw_enable_ack_o   (fw_enable_ack_o),
      .fw_drain_ack_o    (fw_drain_ack_o),
      .fw_flush_ack_o    (fw_flush_ack_o),
      .fw_flush_request_i(fw_flush_request_i),
      .enable_write_o    (enable_write),
      .enable_hold_i     (enable_hold),
      .enable_fn_o       (enable_fn),
      .vector_fn_o       (vector_fn_o),
      .vector_owned_o    (vector_owned),
      .vector_reset_o    (vector_reset_o),
      .hmb_cfg_o         (hmb_cfg_o),
      .hmb_busy_i        (hmb_busy_i),
      .ev_valid_i        (fw_ev_valid),
      .ev_i              (fw_ev),
      .ev_lost_i         (ev_lost_i),
      .mbx_count_i       (mbx_count_i),
      .mbx_slot_i        (mbx_slot_i),
      .mbx_fn_i          (mbx_fn_i),
      .mbx_rd_index_o    (mbx_rd_index_o),
      .mbx_rd_data_i     (mbx_rd_data_i),
      .mbx_pop_o         (mbx_pop_o),
      .mbx_answer_valid_o(mbx_answer_valid_o),
      .mbx_answer_ready_i(mbx_answer_ready_i),
      .mbx_answer_o      (mbx_answer_o),
      .park_valid_o      (park_valid_o),
      .park_slot_o       (park_slot_o),
      .cfs_o             (cfs_o),
      .fatal_o           (fatal_o)
  );


`ifndef SYNTHESIS
  // ASSERTIONS
  a_write_region_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> $onehot0(wr_region));

  a_read_region_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd2_region));

  a_write_word_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_word));

  a_sq_doorbell_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sq_hit));

  a_cq_doorbell_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cq_hit));

  a_doorbell_dstrd_zero_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sq_hit != '0) && (cq_hit != '0) |-> dstrd == '0 && db_qid[0] == db_qid[1]);

  // With one function sx_arb checks the queue number, as in release 1.0
  if (F > 1) begin : g_global_check
    a_doorbell_global_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        sq_db_valid_q |-> 32'(sq_db_q.qid) <= CFG.io_queues);
  end

  a_start_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctl_i.start));
`endif

endmodule
