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

    input  sx_pcie_t   pcie_i,
    input  sx_ctl_t    ctl_i,
    input  sx_csts_t   csts_i,
    output sx_cc_t     cc_o,
    output sx_fw_cfg_t fw_cfg_o,
    output logic       fw_enable_ack_o,
    output logic       fw_drain_ack_o,
    output logic       fw_flush_ack_o,
    input  logic       fw_flush_request_i,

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

    output logic                                        msg_valid_o,
    input  logic                                        msg_ready_i,
    output sx_msix_msg_t                                msg_o,
    output logic         [$clog2(CFG.msix_vectors)-1:0] msg_vector_o,
    output logic         [        CFG.msix_vectors-1:0] grant_o,
    output logic         [        CFG.msix_vectors-1:0] queued_open_o,
    input  logic                                        issued_valid_i,
    input  logic         [$clog2(CFG.msix_vectors)-1:0] issued_vector_i,

    output logic fatal_o,
    output logic idle_o
);

  localparam int unsigned ADDR_W = SX_BAR_ADDR_W;
  localparam int unsigned QID_W = $clog2(CFG.io_queues + 1);
  localparam int unsigned VECTORS = CFG.msix_vectors;
  localparam int unsigned VEC_W = $clog2(VECTORS);
  localparam int unsigned PBA_WORDS = (VECTORS + 63) / 64;
  localparam int unsigned SOURCES = EVENT_SOURCES + 2;
  localparam int unsigned DB_DWORD_W = 12;  // dwords from 0x1000 to 0x3FFF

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

  // BAR0 SLAVE
  logic              wr_valid;
  logic [ADDR_W-1:3] wr_addr;
  logic [      63:0] wr_data;
  logic [       7:0] wr_strb;
  logic              rd_valid;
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
      .wr_hold_i (db_hold_i),
      .wr_valid_o(wr_valid),
      .wr_addr_o (wr_addr),
      .wr_data_o (wr_data),
      .wr_strb_o (wr_strb),
      .rd_valid_o(rd_valid),
      .rd_addr_o (rd_addr),
      .rd_data_i (rd_data)
  );

  // WRITE DECODE
  region_t             wr_region;
  logic    [      1:0] dword_full;
  logic    [      1:0] dword_partial;
  logic                wr_ctrl;
  logic    [WORDS-1:0] wr_word;

  assign wr_region = decode_region(wr_addr);
  assign wr_ctrl   = wr_valid && wr_region.ctrl;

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

  // CONTROLLER REGISTERS
  sx_cc_t         cc_q;
  logic   [ 31:0] intm_q;
  logic   [ 11:0] asqs_q;
  logic   [ 11:0] acqs_q;
  logic   [63:12] asq_q;
  logic   [63:12] acq_q;
  logic           admin_writable;
  sx_cc_t         cc_write;
  sx_cc_t         cc_next;
  logic           flr_clear;

  assign admin_writable = !cc_q.en && !csts_i.rdy;
  assign flr_clear = ctl_i.clear && ctl_i.flr;

  // An unsupported AMS keeps the old one. Every SHN write is stored, and
  // sx_ctl decides whether it starts a shutdown.
  assign cc_write = sx_cc_t'(wr_data[63:32] & CC_BITS);

  always_comb begin
    cc_next = cc_write;
    if (!(cc_write.ams inside {AMS_ROUND_ROBIN, AMS_WEIGHTED})) begin
      cc_next.ams = cc_q.ams;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_q   <= '0;
      intm_q <= '0;
      asqs_q <= '0;
      acqs_q <= '0;
      asq_q  <= '0;
      acq_q  <= '0;
    end else if (flr_clear) begin
      cc_q   <= '0;
      asqs_q <= '0;
      acqs_q <= '0;
      asq_q  <= '0;
      acq_q  <= '0;
    end else begin
      if (wr_word[WORD_VS_INTMS] && dword_full[1]) begin
        intm_q <= intm_q | wr_data[63:32];
      end else if (wr_word[WORD_INTMC_CC] && dword_full[0]) begin
        intm_q <= intm_q & ~wr_data[31:0];
      end

      if (wr_word[WORD_INTMC_CC] && dword_full[1]) begin
        cc_q <= cc_next;
      end

      if (admin_writable) begin
        if (wr_word[WORD_AQA] && dword_full[1]) begin
          asqs_q <= wr_data[43:32];
          acqs_q <= wr_data[59:48];
        end
        if (wr_word[WORD_ASQ] && dword_full[0]) asq_q[31:12] <= wr_data[31:12];
        if (wr_word[WORD_ASQ] && dword_full[1]) asq_q[63:32] <= wr_data[63:32];
        if (wr_word[WORD_ACQ] && dword_full[0]) acq_q[31:12] <= wr_data[31:12];
        if (wr_word[WORD_ACQ] && dword_full[1]) acq_q[63:32] <= wr_data[63:32];
      end
    end
  end

  assign cc_o = cc_q;

  // ADMIN QUEUE SET-UP
  always_comb begin
    admin_sq_cfg_o = '0;
    admin_sq_cfg_o.create = 1'b1;
    admin_sq_cfg_o.base = asq_q[SX_HADDR_W-1:12];
    admin_sq_cfg_o.size = SX_QIDX_W'(asqs_q);
    admin_sq_cfg_o.ien = 1'b1;

    admin_cq_cfg_o = '0;
    admin_cq_cfg_o.create = 1'b1;
    admin_cq_cfg_o.base = acq_q[SX_HADDR_W-1:12];
    admin_cq_cfg_o.size = SX_QIDX_W'(acqs_q);
    admin_cq_cfg_o.ien = 1'b1;
  end

  // DOORBELL DECODE
  // Dword d of the doorbell region is queue d >> (DSTRD + 1), and bit DSTRD of
  // d picks the CQ head. Dwords between strided doorbells are ignored.
  logic [DB_DWORD_W-1:0] db_dword        [2];
  logic [DB_DWORD_W-1:0] db_index        [2];
  logic [           1:0] db_hit;
  logic [           1:0] db_is_cq;
  logic [           1:0] db_fits;
  logic [     QID_W-1:0] db_qid          [2];
  logic [           1:0] sq_hit;
  logic [           1:0] cq_hit;
  logic [           1:0] db_out_of_range;
  logic [           1:0] dstrd;

  assign dstrd = fw_cfg_o.cap_dstrd;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      db_dword[h] = {wr_addr[13:3], 1'(h)} - DB_FIRST_DWORD;
      db_index[h] = db_dword[h] >> dstrd;
      db_hit[h] = wr_valid && wr_region.doorbell && dword_full[h] &&
          ((db_dword[h] & ((DB_DWORD_W'(1) << dstrd) - 1'b1)) == '0);
      db_is_cq[h] = db_index[h][0];
      db_fits[h] = (32'(db_index[h][DB_DWORD_W-1:1]) < (1 << QID_W));
      db_qid[h] = QID_W'(db_index[h][DB_DWORD_W-1:1]);
      sq_hit[h] = db_hit[h] && db_fits[h] && !db_is_cq[h];
      cq_hit[h] = db_hit[h] && db_fits[h] && db_is_cq[h];
      db_out_of_range[h] = db_hit[h] && !db_fits[h];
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
      sq_db_valid_q <= ctl_i.run && (sq_hit != '0);
      cq_db_valid_q <= ctl_i.run && (cq_hit != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (sq_hit != '0) begin
      sq_db_q.qid   <= sq_hit[0] ? db_qid[0] : db_qid[1];
      sq_db_q.value <= sq_hit[0] ? wr_data[15:0] : wr_data[47:32];
    end
    if (cq_hit != '0) begin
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
  // every QID bit set. Each dword of a beat has an event source of its own, so
  // a beat that carries two such doorbells reports both.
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
        if (half_partial_event[h]) begin
          bar_ev_q[h].code <= SX_EV_BAR_ACCESS;
          bar_ev_q[h].qid  <= '0;
          bar_ev_q[h].info <= {wr_addr, 3'b000};
        end else begin
          bar_ev_q[h].code <= db_is_cq[h] ? SX_EV_CQ_DOORBELL : SX_EV_SQ_DOORBELL;
          bar_ev_q[h].qid  <= '1;
          bar_ev_q[h].info <= wr_data[32*h+:16];
        end
        bar_ev_q[h].detail <= 1'b0;
      end
    end
  end

  // MSI-X
  logic [  VEC_W-1:0] table_wvector;
  logic [  VEC_W-1:0] table_rvector;
  logic               table_we;
  logic               table_re;
  logic [       95:0] table_rdata;
  logic [VECTORS-1:0] msix_mask;
  logic [VECTORS-1:0] msix_pba;

  // READ PIPELINE
  // Stage 1 reads the table RAM, whose registered word is selected in stage 2.
  logic               rd1_valid_q;
  logic [ ADDR_W-1:3] rd1_addr_q;
  logic [ ADDR_W-1:3] rd2_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd1_valid_q <= 1'b0;
    end else begin
      rd1_valid_q <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      rd1_addr_q <= rd_addr;
    end
    if (rd1_valid_q) begin
      rd2_addr_q <= rd1_addr_q;
    end
  end

  assign table_wvector = VEC_W'(wr_addr[12:4]);
  assign table_we = wr_valid && wr_region.table_entry && (dword_full != '0);
  assign table_rvector = VEC_W'(rd1_addr_q[12:4]);
  assign table_re = rd1_valid_q && is_table(rd1_addr_q[ADDR_W-1:4]);

  sx_regs_msix #(
      .CFG(CFG)
  ) u_msix (
      .clk            (clk),
      .rst_n          (rst_n),
      .pcie_i         (pcie_i),
      .ctl_i          (ctl_i),
      .host_we_i      (table_we),
      .host_wvector_i (table_wvector),
      .host_wword_i   (wr_addr[3]),
      .host_wdword_i  (dword_full),
      .host_wdata_i   (wr_data),
      .host_re_i      (table_re),
      .host_rvector_i (table_rvector),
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
      .idle_o         (idle_o)
  );

  // READ SELECT
  logic    [            63:0] cap;
  logic    [            31:0] aqa;
  region_t                    rd2_region;
  logic    [       VEC_W-1:0] rd2_vector;
  logic    [64*PBA_WORDS-1:0] pba_words;

  always_comb begin
    cap = '0;
    cap[15:0] = 16'(CFG.queue_entries - 1);  // MQES
    cap[16] = 1'b1;  // CQR
    cap[17] = 1'b1;  // AMS, weighted round robin with urgent class
    cap[31:24] = fw_cfg_o.cap_to;
    cap[33:32] = fw_cfg_o.cap_dstrd;
    cap[37] = 1'b1;  // NVM command set
  end

  assign aqa = {4'b0, acqs_q, 4'b0, asqs_q};
  assign rd2_region = decode_region(rd2_addr_q);
  assign rd2_vector = VEC_W'(rd2_addr_q[12:4]);
  assign pba_words = (64 * PBA_WORDS)'(msix_pba);

  always_comb begin
    rd_data = '0;
    if (rd2_region.ctrl) begin
      case (32'(rd2_addr_q[11:3]))
        WORD_CAP: rd_data = cap;
        WORD_VS_INTMS: rd_data = {intm_q, SX_VS_VALUE};
        WORD_INTMC_CC: rd_data = {cc_q, intm_q};
        WORD_CSTS: rd_data = {csts_i, 32'b0};
        WORD_AQA: rd_data = {aqa, 32'b0};
        WORD_ASQ: rd_data = {asq_q, 12'b0};
        WORD_ACQ: rd_data = {acq_q, 12'b0};
        default: ;
      endcase
    end else if (rd2_region.table_entry) begin
      if (rd2_addr_q[3]) begin
        rd_data = {31'b0, msix_mask[rd2_vector], table_rdata[95:64]};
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
      .hmb_cfg_o         (hmb_cfg_o),
      .hmb_busy_i        (hmb_busy_i),
      .ev_valid_i        (fw_ev_valid),
      .ev_i              (fw_ev),
      .ev_lost_i         (ev_lost_i),
      .mbx_count_i       (mbx_count_i),
      .mbx_slot_i        (mbx_slot_i),
      .mbx_rd_index_o    (mbx_rd_index_o),
      .mbx_rd_data_i     (mbx_rd_data_i),
      .mbx_pop_o         (mbx_pop_o),
      .mbx_answer_valid_o(mbx_answer_valid_o),
      .mbx_answer_ready_i(mbx_answer_ready_i),
      .mbx_answer_o      (mbx_answer_o),
      .park_valid_o      (park_valid_o),
      .park_slot_o       (park_slot_o),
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
`endif

endmodule
