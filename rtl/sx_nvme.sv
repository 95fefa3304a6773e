// NVMe host-interface controller top level.
module sx_nvme
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG        = SX_CFG,
    parameter type     bar_req_t  = sx_bar_req_t,
    parameter type     bar_rsp_t  = sx_bar_rsp_t,
    parameter type     host_req_t = sx_host_req_t,
    parameter type     host_rsp_t = sx_host_rsp_t,
    parameter type     sram_req_t = sx_sram_req_t,
    parameter type     sram_rsp_t = sx_sram_rsp_t,
    parameter type     fw_req_t   = sx_fw_req_t,
    parameter type     fw_rsp_t   = sx_fw_rsp_t,
    parameter type     ftl_cmd_t  = sx_ftl_cmd_t,
    parameter type     ftl_xfer_t = sx_ftl_xfer_t,
    parameter type     ftl_done_t = sx_ftl_done_t,
    parameter type     ftl_cpl_t  = sx_ftl_cpl_t
) (
    input logic clk,
    input logic rst_n,

    // BAR0 slave
    input  bar_req_t bar_req_i,
    output bar_rsp_t bar_rsp_o,

    // host master
    output host_req_t host_req_o,
    input  host_rsp_t host_rsp_i,

    // PCIe function state
    input  sx_pcie_t               pcie_i,
    output logic     [SX_FN-1:0] flr_done_o,

    // FTL command and abort requests
    output logic     ftl_cmd_valid_o,
    input  logic     ftl_cmd_ready_i,
    output ftl_cmd_t ftl_cmd_o,

    // FTL transfer requests
    input  logic      ftl_xfer_valid_i,
    output logic      ftl_xfer_ready_o,
    input  ftl_xfer_t ftl_xfer_i,

    // FTL transfer answers
    output logic      ftl_done_valid_o,
    input  logic      ftl_done_ready_i,
    output ftl_done_t ftl_done_o,

    // FTL completions
    input  logic     ftl_cpl_valid_i,
    output logic     ftl_cpl_ready_o,
    input  ftl_cpl_t ftl_cpl_i,

    // data SRAM master
    output sram_req_t sram_req_o,
    input  sram_rsp_t sram_rsp_i,

    // firmware slave
    input  fw_req_t fw_req_i,
    output fw_rsp_t fw_rsp_o,
    output logic    fw_irq_o
);

  localparam int unsigned EVENT_SOURCES = SX_EVENT_SOURCES;
  localparam int unsigned EV_ARB = 0;
  localparam int unsigned EV_SQF = 1;
  localparam int unsigned EV_CPL = 2;
  localparam int unsigned EV_DMA = 3;
  localparam int unsigned EV_IRQ = 4;
  localparam int unsigned EV_HMB = 5;
  localparam int unsigned VECTORS = CFG.msix_vectors;
  localparam int unsigned FUNCTIONS = CFG.functions;

  localparam int unsigned IDLE_UNITS = 10;
  localparam int unsigned FETCH_UNIT = 2;
  localparam int unsigned PARK_W = SX_PARK_W;
  localparam int unsigned ABORT_ENTRIES = SX_ABORT_ENTRIES;
  localparam int unsigned ABORT_INDEX_W = SX_ABORT_INDEX_W;

  // CONTROL
  sx_ctl_t                                           ctl;
  sx_cc_t          [    FUNCTIONS-1:0]               cc;
  sx_csts_t        [    FUNCTIONS-1:0]               csts;
  sx_csts_state_t  [    FUNCTIONS-1:0]               csts_state;
  sx_fw_cfg_t                                        fw_cfg;
  logic            [    FUNCTIONS-1:0]               fw_enable_ack;
  logic            [    FUNCTIONS-1:0]               fw_drain_ack;
  logic            [    FUNCTIONS-1:0]               fw_flush_ack;
  logic            [    FUNCTIONS-1:0]               fw_flush_request;
  sx_hmb_cfg_t                                       hmb_cfg;
  logic                                              hmb_busy;
  logic                                              fetch_quiet;
  logic            [      SX_SLOT_W:0]               free_slots;
  logic            [       PARK_W-1:0]               parked_slots;
  logic            [    FUNCTIONS-1:0]               cfs;
  logic            [    FUNCTIONS-1:0]               fatal;
  logic            [   IDLE_UNITS-1:0]               unit_idle;

  // FUNCTION ACCOUNTING
  logic            [    FUNCTIONS-1:0][SX_SLOT_W:0]  fn_held;
  logic            [    FUNCTIONS-1:0][ PARK_W-1:0]  fn_parked;
  logic            [    FUNCTIONS-1:0]               fn_active;
  logic            [    FUNCTIONS-1:0]               regs_fn_active;
  logic            [    FUNCTIONS-1:0]               sqf_fn_active;
  logic            [    FUNCTIONS-1:0]               dma_fn_active;
  logic            [    FUNCTIONS-1:0]               irq_fn_active;
  logic            [    FUNCTIONS-1:0]               cmd_fn_active;
  logic            [      VECTORS-1:0][SX_FN_W-1:0]  vector_fn;
  logic            [      VECTORS-1:0]               vector_reset;

  assign fn_active = regs_fn_active | sqf_fn_active | dma_fn_active | irq_fn_active | cmd_fn_active;

  // QUEUE SET-UP
  sx_qcfg_t                                          admin_sq_cfg;
  sx_qcfg_t                                          admin_cq_cfg;
  logic                                              sq_cfg_valid;
  sx_qcfg_t                                          sq_cfg;
  logic                                              cq_cfg_valid;
  sx_qcfg_t                                          cq_cfg;
  logic                                              cq_cfg_ready;

  // DOORBELLS
  logic                                              sq_db_valid;
  sx_doorbell_t                                      sq_db;
  logic                                              cq_db_valid;
  sx_doorbell_t                                      cq_db;
  logic                                              db_hold;

  // EVENTS
  logic            [EVENT_SOURCES-1:0]               ev_valid;
  sx_event_t       [EVENT_SOURCES-1:0]               ev;
  logic            [              1:0]               cpl_ev_lost;  // events sx_cpl had to drop

  // FETCH
  logic                                              grant_valid;
  logic                                              grant_ready;
  sx_grant_t                                         grant;
  logic            [         SX_TAG_W:0]               tag_free;  // fetch tag returned this cycle
  logic            [              1:0]               slot_free;  // slots returned this cycle
  logic                                              sq_head_valid;
  sx_sq_head_t                                       sq_head;
  logic                                              mbx_room_free;
  logic            [              3:0]               unbound_slots;  // reserved, never bound
  logic            [              3:0]               unbound_room;
  logic                                              sqe_valid;
  sx_sqe_beat_t                                      sqe;

  // PARSE AND DISPATCH
  logic                                              adm_sqe_valid;
  sx_sqe_beat_t                                      adm_sqe;
  logic            [      SX_FN_W-1:0]               cq_lookup_fn;
  logic            [     SX_QID_W-1:0]               cq_lookup_sqid;
  logic            [     SX_QID_W-1:0]               cq_lookup_cqid;
  logic                                              slot_info_valid;
  sx_slot_info_t                                     slot_info;
  logic                                              local_done_valid;
  logic                                              local_done_ready;
  sx_slot_done_t                                     local_done;
  logic                                              slot_drop_valid;
  logic            [    SX_SLOT_W-1:0]               slot_drop;
  logic            [      SX_FN_W-1:0]               slot_drop_fn;
  logic                                              adm_drop;
  logic                                              tbl_req_valid;
  logic                                              tbl_req_ready;
  logic            [    SX_SLOT_W-1:0]               tbl_req_slot;
  logic                                              tbl_rsp_valid;
  sx_cmd_entry_t                                     tbl_rsp;

  // ADMIN AND MAILBOX
  logic                                              adm_done_valid;
  logic                                              adm_done_ready;
  sx_slot_done_t                                     adm_done;
  logic            [              1:0]               mbx_count;
  logic            [    SX_SLOT_W-1:0]               mbx_slot;
  logic            [      SX_FN_W-1:0]               mbx_fn;
  logic            [              3:0]               mbx_rd_index;
  logic            [             31:0]               mbx_rd_data;
  logic                                              mbx_pop;
  logic                                              mbx_answer_valid;
  logic                                              mbx_answer_ready;
  sx_mbx_answer_t                                    mbx_answer;
  logic                                              fw_answer_open;
  logic                                              adm_answer_valid;
  logic                                              adm_answer_ready;
  logic                                              park_valid;
  logic            [    SX_SLOT_W-1:0]               park_slot;
  logic                                              park_return;
  logic            [      SX_FN_W-1:0]               park_fn;
  logic                                              park_take_valid;
  logic                                              park_take_ready;

  // DELETION AND ABORT
  sx_sq_del_t                                        sq_del;
  logic                                              slot_mark;
  logic                                              marked_busy;
  logic                                              del_fetch_busy;
  logic                                              del_unfetched;
  logic                                              prp_del_busy;
  logic                                              release_valid;
  logic                                              release_ready;
  logic            [    SX_SLOT_W-1:0]               release_slot;
  logic            [      SX_FN_W-1:0]               release_fn;
  logic                                              held_set_valid;
  logic            [    SX_SLOT_W-1:0]               held_set_slot;
  logic            [      SX_FN_W-1:0]               held_set_fn;
  logic                                              held_clear_valid;
  logic            [    SX_SLOT_W-1:0]               held_clear_slot;
  logic            [ABORT_ENTRIES-1:0]               abort_valid;
  logic            [ABORT_ENTRIES-1:0][SX_QID_W-1:0] abort_sqid;
  logic            [ABORT_ENTRIES-1:0][        15:0] abort_cid;
  logic            [ABORT_ENTRIES-1:0][ SX_FN_W-1:0] abort_fn;
  logic                                              abort_hit_valid;
  logic            [ABORT_INDEX_W-1:0]               abort_hit;
  logic                                              abort_req_valid;
  logic                                              abort_req_ready;
  sx_ftl_cmd_t                                       abort_req;
  logic                                              ftl_abort_valid;
  sx_ftl_cpl_t                                       ftl_abort;

  // SEGMENTS
  logic                                              seg_req_valid;
  logic                                              seg_req_ready;
  sx_seg_req_t                                       seg_req;
  logic                                              seg_valid;
  logic                                              seg_ready;
  sx_seg_t                                           seg;

  // HOST READ SOURCES AND RETURNS
  logic                                              sqe_ar_valid;
  logic                                              sqe_ar_ready;
  sx_host_ax_t                                       sqe_ar;
  logic                                              list_ar_valid;
  logic                                              list_ar_ready;
  sx_host_ax_t                                       list_ar;
  sx_host_r_t                                        host_r;
  logic                                              sqe_r_valid;
  logic                                              list_r_valid;
  logic                                              data_r_valid;

  // HOST WRITE SOURCES
  logic                                              data_aw_valid;
  logic                                              data_aw_ready;
  sx_host_ax_t                                       data_aw;
  logic                                              data_w_valid;
  logic                                              data_w_ready;
  sx_host_w_t                                        data_w;
  logic                                              cqe_aw_valid;
  logic                                              cqe_aw_ready;
  sx_host_ax_t                                       cqe_aw;
  logic                                              cqe_w_valid;
  logic                                              cqe_w_ready;
  sx_host_w_t                                        cqe_w;
  logic                                              cqe_b_valid;
  logic            [              1:0]               cqe_b_resp;
  logic                                              msix_aw_valid;
  logic                                              msix_aw_ready;
  sx_host_ax_t                                       msix_aw;
  logic            [      SX_FN_W-1:0]               msix_aw_user;
  logic            [             63:2]               msix_aw_addr;
  logic                                              msix_w_valid;
  logic                                              msix_w_ready;
  sx_host_w_t                                        msix_w;
  logic            [             31:0]               msix_w_data;
  logic            [    SX_STRB_W-1:0]               msix_w_strb;
  logic            [      SX_FN_W-1:0]               msix_ev_fn;
  logic            [              1:0]               msix_ev_resp;
  logic                                              msix_b_valid;
  logic            [              1:0]               msix_b_resp;

  // DATA PIECES
  logic                                              wpiece_valid;
  logic                                              wpiece_ready;
  sx_wpiece_t                                        wpiece;
  logic                                              wdone_valid;
  sx_wpiece_done_t                                   wdone;
  logic                                              rpiece_valid;
  logic                                              rpiece_ready;
  sx_rpiece_t                                        rpiece;
  logic                                              slot_err_valid;
  sx_slot_err_t                                      slot_err;

  // COMPLETION AND INTERRUPTS
  logic                                              credit_valid;
  sx_credit_t                                        credit;
  logic            [      SX_FN_W-1:0]               head_lookup_fn;
  logic            [     SX_QID_W-1:0]               head_lookup_sqid;
  logic            [    SX_QIDX_W-1:0]               head_lookup_head;
  logic                                              cpl_slot_free_valid;
  logic            [    SX_SLOT_W-1:0]               cpl_slot_free;
  logic            [      SX_FN_W-1:0]               cpl_slot_free_fn;
  logic                                              posted_valid;
  sx_cqe_posted_t                                    posted;
  logic                                              fire_valid;
  logic            [     SX_VEC_W-1:0]               fire_vector;
  logic                                              msg_valid;
  logic                                              msg_ready;
  sx_msix_msg_t                                      msg;
  logic            [     SX_VEC_W-1:0]               msg_vector;
  logic            [      VECTORS-1:0]               msix_grant;
  logic            [      VECTORS-1:0]               msix_queued_open;
  logic                                              msix_issued_valid;
  logic            [     SX_VEC_W-1:0]               msix_issued_vector;

  // PORT ENABLE
  // Every input handshake is held off until the cycle after rst_n is released,
  // so no port takes a transfer while the logic behind it is in reset.
  logic                                              port_enable_q;
  bar_req_t                                          bar_req;
  bar_rsp_t                                          bar_rsp;
  host_req_t                                         host_req;
  host_rsp_t                                         host_rsp;
  sram_req_t                                         sram_req;
  sram_rsp_t                                         sram_rsp;
  fw_req_t                                           fw_req;
  fw_rsp_t                                           fw_rsp;
  logic                                              ftl_xfer_valid;
  logic                                              ftl_xfer_ready;
  logic                                              ftl_cpl_valid;
  logic                                              ftl_cpl_ready;
  logic                                              gated_cpl_valid;  // FTL completion past sx_dma
  logic                                              gated_cpl_ready;
  ftl_cpl_t                                          gated_cpl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_enable_q <= 1'b0;
    end else begin
      port_enable_q <= 1'b1;
    end
  end

  always_comb begin
    bar_req = bar_req_i;
    bar_req.aw_valid = bar_req_i.aw_valid && port_enable_q;
    bar_req.w_valid = bar_req_i.w_valid && port_enable_q;
    bar_req.ar_valid = bar_req_i.ar_valid && port_enable_q;
    bar_rsp_o = bar_rsp;
    bar_rsp_o.aw_ready = bar_rsp.aw_ready && port_enable_q;
    bar_rsp_o.w_ready = bar_rsp.w_ready && port_enable_q;
    bar_rsp_o.ar_ready = bar_rsp.ar_ready && port_enable_q;

    host_rsp = host_rsp_i;
    host_rsp.b_valid = host_rsp_i.b_valid && port_enable_q;
    host_rsp.r_valid = host_rsp_i.r_valid && port_enable_q;
    host_req_o = host_req;
    host_req_o.b_ready = host_req.b_ready && port_enable_q;
    host_req_o.r_ready = host_req.r_ready && port_enable_q;

    sram_rsp = sram_rsp_i;
    sram_rsp.b_valid = sram_rsp_i.b_valid && port_enable_q;
    sram_rsp.r_valid = sram_rsp_i.r_valid && port_enable_q;
    sram_req_o = sram_req;
    sram_req_o.b_ready = sram_req.b_ready && port_enable_q;
    sram_req_o.r_ready = sram_req.r_ready && port_enable_q;

    fw_req = fw_req_i;
    fw_req.aw_valid = fw_req_i.aw_valid && port_enable_q;
    fw_req.w_valid = fw_req_i.w_valid && port_enable_q;
    fw_req.ar_valid = fw_req_i.ar_valid && port_enable_q;
    fw_rsp_o = fw_rsp;
    fw_rsp_o.aw_ready = fw_rsp.aw_ready && port_enable_q;
    fw_rsp_o.w_ready = fw_rsp.w_ready && port_enable_q;
    fw_rsp_o.ar_ready = fw_rsp.ar_ready && port_enable_q;
  end

  assign ftl_xfer_valid   = ftl_xfer_valid_i && port_enable_q;
  assign ftl_xfer_ready_o = ftl_xfer_ready && port_enable_q;
  assign ftl_cpl_valid    = ftl_cpl_valid_i && port_enable_q;
  assign ftl_cpl_ready_o  = ftl_cpl_ready && port_enable_q;

  // REGISTERS
  sx_regs #(
      .CFG          (CFG),
      .bar_req_t    (bar_req_t),
      .bar_rsp_t    (bar_rsp_t),
      .fw_req_t     (fw_req_t),
      .fw_rsp_t     (fw_rsp_t),
      .EVENT_SOURCES(EVENT_SOURCES)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .bar_req_i         (bar_req),
      .bar_rsp_o         (bar_rsp),
      .fw_req_i          (fw_req),
      .fw_rsp_o          (fw_rsp),
      .fw_irq_o          (fw_irq_o),
      .pcie_i            (pcie_i),
      .ctl_i             (ctl),
      .csts_i            (csts),
      .cc_o              (cc),
      .fw_cfg_o          (fw_cfg),
      .fw_enable_ack_o   (fw_enable_ack),
      .fw_drain_ack_o    (fw_drain_ack),
      .fw_flush_ack_o    (fw_flush_ack),
      .fw_flush_request_i(fw_flush_request),
      .cfs_o             (cfs),
      .fatal_o           (fatal),
      .hmb_cfg_o         (hmb_cfg),
      .hmb_busy_i        (hmb_busy),
      .admin_sq_cfg_o    (admin_sq_cfg),
      .admin_cq_cfg_o    (admin_cq_cfg),
      .sq_db_valid_o     (sq_db_valid),
      .sq_db_o           (sq_db),
      .cq_db_valid_o     (cq_db_valid),
      .cq_db_o           (cq_db),
      .db_hold_i         (db_hold),
      .ev_valid_i        (ev_valid),
      .ev_i              (ev),
      .ev_lost_i         (cpl_ev_lost != '0),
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
      .issued_valid_i    (msix_issued_valid),
      .issued_vector_i   (msix_issued_vector),
      .vector_fn_o       (vector_fn),
      .vector_reset_o    (vector_reset),
      .fn_active_o       (regs_fn_active),
      .idle_o            (unit_idle[0])
  );

  // CONTROLLER STATE
  // The constant bits of CSTS are set here rather than on the sx_ctl ports,
  // where synthesis would give every one of them a buffer.
  always_comb begin
    for (int f = 0; f < int'(FUNCTIONS); f++) begin
      csts[f]      = '0;
      csts[f].rdy  = csts_state[f].rdy;
      csts[f].cfs  = csts_state[f].cfs;
      csts[f].shst = csts_state[f].shst;
    end
  end

  sx_ctl #(
      .CFG       (CFG),
      .IDLE_UNITS(IDLE_UNITS),
      .FETCH_UNIT(FETCH_UNIT),
      .PARK_W    (PARK_W)
  ) u_ctl (
      .clk               (clk),
      .rst_n             (rst_n),
      .cc_i              (cc),
      .pcie_i            (pcie_i),
      .fw_enable_ack_i   (fw_enable_ack),
      .fw_flush_ack_i    (fw_flush_ack),
      .cfs_i             (cfs),
      .fatal_i           (fatal),
      .unit_idle_i       (unit_idle),
      .fetch_quiet_i     (fetch_quiet),
      .free_slots_i      (free_slots),
      .parked_slots_i    (parked_slots),
      .fn_held_i         (fn_held),
      .fn_parked_i       (fn_parked),
      .fn_active_i       (fn_active),
      .ctl_o             (ctl),
      .csts_o            (csts_state),
      .flr_done_o        (flr_done_o),
      .fw_flush_request_o(fw_flush_request)
  );

  // SQ ARBITRATION
  sx_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_i             (ctl),
      .cc_i              (cc),
      .fw_cfg_i          (fw_cfg),
      .pcie_i            (pcie_i),
      .sq_del_i          (sq_del),
      .admin_sq_cfg_i    (admin_sq_cfg),
      .admin_cq_cfg_i    (admin_cq_cfg),
      .sq_cfg_valid_i    (sq_cfg_valid),
      .sq_cfg_i          (sq_cfg),
      .cq_cfg_valid_i    (cq_cfg_valid),
      .cq_cfg_i          (cq_cfg),
      .cq_cfg_ready_o    (cq_cfg_ready),
      .sq_db_valid_i     (sq_db_valid),
      .sq_db_i           (sq_db),
      .db_hold_o         (db_hold),
      .grant_valid_o     (grant_valid),
      .grant_ready_i     (grant_ready),
      .grant_o           (grant),
      .tag_free_i        (tag_free),
      .slot_free_i       (slot_free),
      .sq_head_valid_i   (sq_head_valid),
      .sq_head_i         (sq_head),
      .credit_valid_i    (credit_valid),
      .credit_i          (credit),
      .mbx_room_free_i   (mbx_room_free),
      .adm_drop_i        (adm_drop),
      .unbound_slots_i   (unbound_slots),
      .unbound_room_i    (unbound_room),
      .park_fn_i         (park_fn),
      .park_return_i     (park_return),
      .park_take_valid_i (park_take_valid),
      .park_take_ready_o (park_take_ready),
      .head_lookup_fn_i  (head_lookup_fn),
      .head_lookup_sqid_i(head_lookup_sqid),
      .head_lookup_head_o(head_lookup_head),
      .cq_lookup_fn_i    (cq_lookup_fn),
      .cq_lookup_sqid_i  (cq_lookup_sqid),
      .cq_lookup_cqid_o  (cq_lookup_cqid),
      .del_unfetched_o   (del_unfetched),
      .ev_valid_o        (ev_valid[EV_ARB]),
      .ev_o              (ev[EV_ARB]),
      .idle_o            (unit_idle[1])
  );

  // SQE FETCH
  sx_sqf #(
      .CFG(CFG)
  ) u_sqf (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_i           (ctl),
      .sq_del_i        (sq_del),
      .grant_valid_i   (grant_valid),
      .grant_ready_o   (grant_ready),
      .grant_i         (grant),
      .ar_valid_o      (sqe_ar_valid),
      .ar_ready_i      (sqe_ar_ready),
      .ar_o            (sqe_ar),
      .r_valid_i       (sqe_r_valid),
      .r_i             (host_r),
      .sqe_valid_o     (sqe_valid),
      .sqe_o           (sqe),
      .tag_free_o      (tag_free),
      .sq_head_valid_o (sq_head_valid),
      .sq_head_o       (sq_head),
      .cpl_free_valid_i(cpl_slot_free_valid),
      .cpl_free_i      (cpl_slot_free),
      .cpl_free_fn_i   (cpl_slot_free_fn),
      .drop_valid_i    (slot_drop_valid),
      .drop_i          (slot_drop),
      .drop_fn_i       (slot_drop_fn),
      .release_valid_i (release_valid),
      .release_ready_o (release_ready),
      .release_i       (release_slot),
      .release_fn_i    (release_fn),
      .slot_free_o     (slot_free),
      .free_slots_o    (free_slots),
      .unbound_slots_o (unbound_slots),
      .unbound_room_o  (unbound_room),
      .fn_held_o       (fn_held),
      .fn_active_o     (sqf_fn_active),
      .mark_i          (slot_mark),
      .marked_busy_o   (marked_busy),
      .del_fetch_busy_o(del_fetch_busy),
      .quiet_o         (fetch_quiet),
      .ev_valid_o      (ev_valid[EV_SQF]),
      .ev_o            (ev[EV_SQF]),
      .idle_o          (unit_idle[FETCH_UNIT])
  );

  // PARSE AND DISPATCH
  sx_cmd #(
      .CFG          (CFG),
      .ftl_cmd_t    (ftl_cmd_t),
      .ABORT_ENTRIES(ABORT_ENTRIES),
      .ABORT_INDEX_W(ABORT_INDEX_W)
  ) u_cmd (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_i             (ctl),
      .fw_cfg_i          (fw_cfg),
      .sq_del_i          (sq_del),
      .abort_valid_i     (abort_valid),
      .abort_sqid_i      (abort_sqid),
      .abort_cid_i       (abort_cid),
      .abort_fn_i        (abort_fn),
      .abort_hit_valid_o (abort_hit_valid),
      .abort_hit_o       (abort_hit),
      .abort_req_valid_i (abort_req_valid),
      .abort_req_ready_o (abort_req_ready),
      .abort_req_i       (abort_req),
      .sqe_valid_i       (sqe_valid),
      .sqe_i             (sqe),
      .cq_lookup_fn_o    (cq_lookup_fn),
      .cq_lookup_sqid_o  (cq_lookup_sqid),
      .cq_lookup_cqid_i  (cq_lookup_cqid),
      .adm_sqe_valid_o   (adm_sqe_valid),
      .adm_sqe_o         (adm_sqe),
      .slot_info_valid_o (slot_info_valid),
      .slot_info_o       (slot_info),
      .local_done_valid_o(local_done_valid),
      .local_done_ready_i(local_done_ready),
      .local_done_o      (local_done),
      .drop_valid_o      (slot_drop_valid),
      .drop_o            (slot_drop),
      .drop_fn_o         (slot_drop_fn),
      .adm_drop_o        (adm_drop),
      .ftl_cmd_valid_o   (ftl_cmd_valid_o),
      .ftl_cmd_ready_i   (ftl_cmd_ready_i),
      .ftl_cmd_o         (ftl_cmd_o),
      .tbl_req_valid_i   (tbl_req_valid),
      .tbl_req_ready_o   (tbl_req_ready),
      .tbl_req_slot_i    (tbl_req_slot),
      .tbl_rsp_valid_o   (tbl_rsp_valid),
      .tbl_rsp_o         (tbl_rsp),
      .fn_abort_owed_o   (cmd_fn_active),
      .idle_o            (unit_idle[3])
  );

  // FIRMWARE ANSWER GATE
  // The answer at the head of the queue waits while sx_dma has a transfer
  // request of its slot open, so its CQE never passes that transfer's writes.
  // fw_answer_open comes from flops of sx_dma only, which keeps FTL inputs
  // out of sx_adm and sx_regs in the same cycle.
  assign adm_answer_valid = mbx_answer_valid && !fw_answer_open;
  assign mbx_answer_ready = adm_answer_ready && !fw_answer_open;

  // ADMIN QUEUE
  sx_adm #(
      .CFG          (CFG),
      .ABORT_ENTRIES(ABORT_ENTRIES),
      .ABORT_INDEX_W(ABORT_INDEX_W),
      .PARK_W       (PARK_W)
  ) u_adm (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_i             (ctl),
      .fw_cfg_i          (fw_cfg),
      .sqe_valid_i       (adm_sqe_valid),
      .sqe_i             (adm_sqe),
      .sq_cfg_valid_o    (sq_cfg_valid),
      .sq_cfg_o          (sq_cfg),
      .cq_cfg_valid_o    (cq_cfg_valid),
      .cq_cfg_o          (cq_cfg),
      .cq_cfg_ready_i    (cq_cfg_ready),
      .done_valid_o      (adm_done_valid),
      .done_ready_i      (adm_done_ready),
      .done_o            (adm_done),
      .mbx_room_free_o   (mbx_room_free),
      .mbx_count_o       (mbx_count),
      .mbx_slot_o        (mbx_slot),
      .mbx_fn_o          (mbx_fn),
      .mbx_rd_index_i    (mbx_rd_index),
      .mbx_rd_data_o     (mbx_rd_data),
      .mbx_pop_i         (mbx_pop),
      .mbx_answer_valid_i(adm_answer_valid),
      .mbx_answer_ready_o(adm_answer_ready),
      .mbx_answer_i      (mbx_answer),
      .park_valid_i      (park_valid),
      .park_slot_i       (park_slot),
      .park_fn_o         (park_fn),
      .park_return_o     (park_return),
      .park_take_valid_o (park_take_valid),
      .park_take_ready_i (park_take_ready),
      .parked_count_o    (parked_slots),
      .fn_parked_o       (fn_parked),
      .held_set_valid_o  (held_set_valid),
      .held_set_slot_o   (held_set_slot),
      .held_set_fn_o     (held_set_fn),
      .held_clear_valid_o(held_clear_valid),
      .held_clear_slot_o (held_clear_slot),
      .fw_drain_ack_i    (fw_drain_ack),
      .release_valid_o   (release_valid),
      .release_ready_i   (release_ready),
      .release_slot_o    (release_slot),
      .release_fn_o      (release_fn),
      .sq_del_o          (sq_del),
      .mark_o            (slot_mark),
      .marked_busy_i     (marked_busy || prp_del_busy),
      .del_fetch_busy_i  (del_fetch_busy || del_unfetched),
      .abort_valid_o     (abort_valid),
      .abort_sqid_o      (abort_sqid),
      .abort_cid_o       (abort_cid),
      .abort_fn_o        (abort_fn),
      .abort_hit_valid_i (abort_hit_valid),
      .abort_hit_i       (abort_hit),
      .abort_req_valid_o (abort_req_valid),
      .abort_req_ready_i (abort_req_ready),
      .abort_req_o       (abort_req),
      .ftl_abort_valid_i (ftl_abort_valid),
      .ftl_abort_i       (ftl_abort),
      .idle_o            (unit_idle[4])
  );

  // PRP AND SGL WALKER
  sx_prp #(
      .CFG(CFG)
  ) u_prp (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_i            (ctl),
      .fw_cfg_i         (fw_cfg),
      .sq_del_i         (sq_del),
      .seg_req_valid_i  (seg_req_valid),
      .seg_req_ready_o  (seg_req_ready),
      .seg_req_i        (seg_req),
      .slot_free_valid_i(cpl_slot_free_valid),
      .slot_free_i      (cpl_slot_free),
      .seg_valid_o      (seg_valid),
      .seg_ready_i      (seg_ready),
      .seg_o            (seg),
      .tbl_req_valid_o  (tbl_req_valid),
      .tbl_req_ready_i  (tbl_req_ready),
      .tbl_req_slot_o   (tbl_req_slot),
      .tbl_rsp_valid_i  (tbl_rsp_valid),
      .tbl_rsp_i        (tbl_rsp),
      .ar_valid_o       (list_ar_valid),
      .ar_ready_i       (list_ar_ready),
      .ar_o             (list_ar),
      .r_valid_i        (list_r_valid),
      .r_i              (host_r),
      .del_busy_o       (prp_del_busy),
      .idle_o           (unit_idle[5])
  );

  // HOST MEMORY BUFFER
  logic        hmb_req_valid;
  logic        hmb_req_ready;
  sx_hmb_req_t hmb_req;
  logic        hmb_seg_valid;
  logic        hmb_seg_ready;
  sx_seg_t     hmb_seg;
  logic        hmb_done;
  logic        hmb_ar_valid;
  logic        hmb_ar_ready;
  sx_host_ax_t hmb_ar;
  logic        hmb_r_valid;
  logic        hmb_idle;
  logic        dma_idle;

  if (CFG.hmb_enable) begin : g_hmb
    sx_hmb #(
        .CFG(CFG)
    ) u_hmb (
        .clk        (clk),
        .rst_n      (rst_n),
        .ctl_i      (ctl),
        .cfg_i      (hmb_cfg),
        .busy_o     (hmb_busy),
        .req_valid_i(hmb_req_valid),
        .req_ready_o(hmb_req_ready),
        .req_i      (hmb_req),
        .seg_valid_o(hmb_seg_valid),
        .seg_ready_i(hmb_seg_ready),
        .seg_o      (hmb_seg),
        .done_i     (hmb_done),
        .ar_valid_o (hmb_ar_valid),
        .ar_ready_i (hmb_ar_ready),
        .ar_o       (hmb_ar),
        .r_valid_i  (hmb_r_valid),
        .r_i        (host_r),
        .ev_valid_o (ev_valid[EV_HMB]),
        .ev_o       (ev[EV_HMB]),
        .idle_o     (hmb_idle)
    );
  end else begin : g_no_hmb
    assign hmb_busy = 1'b0;
    assign hmb_req_ready = 1'b0;
    assign hmb_seg_valid = 1'b0;
    assign hmb_seg = '0;
    assign hmb_ar_valid = 1'b0;
    assign hmb_ar = '0;
    assign ev_valid[EV_HMB] = 1'b0;
    assign ev[EV_HMB] = '0;
    assign hmb_idle = 1'b1;

    logic unused_hmb;
    assign unused_hmb = ^{hmb_cfg, hmb_req_valid, hmb_req, hmb_seg_ready, hmb_done, hmb_ar_ready,
                          hmb_r_valid};
  end

  assign unit_idle[6] = dma_idle && hmb_idle;

  // SLOT OWNERSHIP EVENTS
  // sx_adm reports an admin slot held by firmware in the cycle after its
  // entry's last beat. Firmware stops holding it in the cycle its answer is
  // taken, and sx_adm reports that a cycle later, so sx_dma also applies the
  // report to the request taken in the cycle before. sx_dma sees the FTL
  // completion handshake itself.
  logic own_cmd_valid;
  logic own_mbx_enter_valid;
  logic own_mbx_answer_valid;

  assign own_cmd_valid = ftl_cmd_valid_o && ftl_cmd_ready_i && (ftl_cmd_o.kind == SX_FTL_CMD);
  assign own_mbx_enter_valid = held_set_valid;
  assign own_mbx_answer_valid = held_clear_valid;

  // TRANSFERS AND HOST MASTER
  sx_dma #(
      .CFG       (CFG),
      .host_req_t(host_req_t),
      .host_rsp_t(host_rsp_t),
      .ftl_xfer_t(ftl_xfer_t),
      .ftl_done_t(ftl_done_t),
      .ftl_cpl_t (ftl_cpl_t)
  ) u_dma (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_i                 (ctl),
      .pcie_i                (pcie_i),
      .xfer_valid_i          (ftl_xfer_valid),
      .xfer_ready_o          (ftl_xfer_ready),
      .xfer_i                (ftl_xfer_i),
      .cpl_valid_i           (ftl_cpl_valid),
      .cpl_ready_o           (ftl_cpl_ready),
      .cpl_i                 (ftl_cpl_i),
      .cpl_valid_o           (gated_cpl_valid),
      .cpl_ready_i           (gated_cpl_ready),
      .cpl_o                 (gated_cpl),
      .own_cmd_valid_i       (own_cmd_valid),
      .own_cmd_slot_i        (ftl_cmd_o.slot),
      .own_cmd_fn_i          (ftl_cmd_o.fn),
      .own_mbx_enter_valid_i (own_mbx_enter_valid),
      .own_mbx_enter_slot_i  (held_set_slot),
      .held_set_fn_i         (held_set_fn),
      .own_mbx_answer_valid_i(own_mbx_answer_valid),
      .own_mbx_answer_slot_i (held_clear_slot),
      .own_mbx_release_valid_i(release_valid && release_ready),
      .own_mbx_release_slot_i (release_slot),
      .fw_answer_slot_i      (mbx_answer.slot),
      .fw_answer_open_o      (fw_answer_open),
      .done_valid_o          (ftl_done_valid_o),
      .done_ready_i          (ftl_done_ready_i),
      .done_o                (ftl_done_o),
      .seg_req_valid_o       (seg_req_valid),
      .seg_req_ready_i       (seg_req_ready),
      .seg_req_o             (seg_req),
      .seg_valid_i           (seg_valid),
      .seg_ready_o           (seg_ready),
      .seg_i                 (seg),
      .slot_err_valid_o      (slot_err_valid),
      .slot_err_o            (slot_err),
      .hmb_req_valid_o       (hmb_req_valid),
      .hmb_req_ready_i       (hmb_req_ready),
      .hmb_req_o             (hmb_req),
      .hmb_seg_valid_i       (hmb_seg_valid),
      .hmb_seg_ready_o       (hmb_seg_ready),
      .hmb_seg_i             (hmb_seg),
      .hmb_done_o            (hmb_done),
      .hmb_ar_valid_i        (hmb_ar_valid),
      .hmb_ar_ready_o        (hmb_ar_ready),
      .hmb_ar_i              (hmb_ar),
      .hmb_r_valid_o         (hmb_r_valid),
      .wpiece_valid_o        (wpiece_valid),
      .wpiece_ready_i        (wpiece_ready),
      .wpiece_o              (wpiece),
      .wdone_valid_i         (wdone_valid),
      .wdone_i               (wdone),
      .rpiece_valid_o        (rpiece_valid),
      .rpiece_ready_i        (rpiece_ready),
      .rpiece_o              (rpiece),
      .host_req_o            (host_req),
      .host_rsp_i            (host_rsp),
      .sqe_ar_valid_i        (sqe_ar_valid),
      .sqe_ar_ready_o        (sqe_ar_ready),
      .sqe_ar_i              (sqe_ar),
      .list_ar_valid_i       (list_ar_valid),
      .list_ar_ready_o       (list_ar_ready),
      .list_ar_i             (list_ar),
      .r_o                   (host_r),
      .sqe_r_valid_o         (sqe_r_valid),
      .list_r_valid_o        (list_r_valid),
      .data_r_valid_o        (data_r_valid),
      .data_aw_valid_i       (data_aw_valid),
      .data_aw_ready_o       (data_aw_ready),
      .data_aw_i             (data_aw),
      .data_w_valid_i        (data_w_valid),
      .data_w_ready_o        (data_w_ready),
      .data_w_i              (data_w),
      .cqe_aw_valid_i        (cqe_aw_valid),
      .cqe_aw_ready_o        (cqe_aw_ready),
      .cqe_aw_i              (cqe_aw),
      .cqe_w_valid_i         (cqe_w_valid),
      .cqe_w_ready_o         (cqe_w_ready),
      .cqe_w_i               (cqe_w),
      .cqe_b_valid_o         (cqe_b_valid),
      .cqe_b_resp_o          (cqe_b_resp),
      .msix_aw_valid_i       (msix_aw_valid),
      .msix_aw_ready_o       (msix_aw_ready),
      .msix_aw_i             (msix_aw),
      .msix_w_valid_i        (msix_w_valid),
      .msix_w_ready_o        (msix_w_ready),
      .msix_w_i              (msix_w),
      .msix_b_valid_o        (msix_b_valid),
      .msix_b_resp_o         (msix_b_resp),
      .ev_valid_o            (ev_valid[EV_DMA]),
      .ev_o                  (ev[EV_DMA]),
      .fn_active_o           (dma_fn_active),
      .idle_o                (dma_idle)
  );

  // REORDER BUFFER AND DATA SRAM
  sx_buf #(
      .CFG       (CFG),
      .sram_req_t(sram_req_t),
      .sram_rsp_t(sram_rsp_t)
  ) u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_i         (ctl),
      .r_valid_i     (data_r_valid),
      .r_i           (host_r),
      .wpiece_valid_i(wpiece_valid),
      .wpiece_ready_o(wpiece_ready),
      .wpiece_i      (wpiece),
      .wdone_valid_o (wdone_valid),
      .wdone_o       (wdone),
      .rpiece_valid_i(rpiece_valid),
      .rpiece_ready_o(rpiece_ready),
      .rpiece_i      (rpiece),
      .aw_valid_o    (data_aw_valid),
      .aw_ready_i    (data_aw_ready),
      .aw_o          (data_aw),
      .w_valid_o     (data_w_valid),
      .w_ready_i     (data_w_ready),
      .w_o           (data_w),
      .sram_req_o    (sram_req),
      .sram_rsp_i    (sram_rsp),
      .idle_o        (unit_idle[7])
  );

  // COMPLETION
  sx_cpl #(
      .CFG      (CFG),
      .ftl_cpl_t(ftl_cpl_t)
  ) u_cpl (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_i             (ctl),
      .fw_cfg_i          (fw_cfg),
      .admin_cq_cfg_i    (admin_cq_cfg),
      .cq_cfg_valid_i    (cq_cfg_valid),
      .cq_cfg_i          (cq_cfg),
      .cq_db_valid_i     (cq_db_valid),
      .cq_db_i           (cq_db),
      .slot_info_valid_i (slot_info_valid),
      .slot_info_i       (slot_info),
      .ftl_cpl_valid_i   (gated_cpl_valid),
      .ftl_cpl_ready_o   (gated_cpl_ready),
      .ftl_cpl_i         (gated_cpl),
      .local_done_valid_i(local_done_valid),
      .local_done_ready_o(local_done_ready),
      .local_done_i      (local_done),
      .adm_done_valid_i  (adm_done_valid),
      .adm_done_ready_o  (adm_done_ready),
      .adm_done_i        (adm_done),
      .slot_err_valid_i  (slot_err_valid),
      .slot_err_i        (slot_err),
      .head_lookup_fn_o  (head_lookup_fn),
      .head_lookup_sqid_o(head_lookup_sqid),
      .head_lookup_head_i(head_lookup_head),
      .aw_valid_o        (cqe_aw_valid),
      .aw_ready_i        (cqe_aw_ready),
      .aw_o              (cqe_aw),
      .w_valid_o         (cqe_w_valid),
      .w_ready_i         (cqe_w_ready),
      .w_o               (cqe_w),
      .b_valid_i         (cqe_b_valid),
      .b_resp_i          (cqe_b_resp),
      .credit_valid_o    (credit_valid),
      .credit_o          (credit),
      .slot_free_valid_o (cpl_slot_free_valid),
      .slot_free_o       (cpl_slot_free),
      .slot_free_fn_o    (cpl_slot_free_fn),
      .posted_valid_o    (posted_valid),
      .posted_o          (posted),
      .ftl_abort_valid_o (ftl_abort_valid),
      .ftl_abort_o       (ftl_abort),
      .ev_valid_o        (ev_valid[EV_CPL]),
      .ev_o              (ev[EV_CPL]),
      .ev_lost_o         (cpl_ev_lost),
      .idle_o            (unit_idle[8])
  );

  // INTERRUPTS
  sx_irq #(
      .CFG(CFG)
  ) u_irq (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_i          (ctl),
      .fw_cfg_i       (fw_cfg),
      .posted_valid_i (posted_valid),
      .posted_i       (posted),
      .vector_fn_i    (vector_fn),
      .vector_reset_i (vector_reset),
      .fire_valid_o   (fire_valid),
      .fire_vector_o  (fire_vector),
      .grant_i        (msix_grant),
      .queued_open_i  (msix_queued_open),
      .msg_valid_i    (msg_valid),
      .msg_ready_o    (msg_ready),
      .msg_i          (msg),
      .msg_vector_i   (msg_vector),
      .issued_valid_o (msix_issued_valid),
      .issued_vector_o(msix_issued_vector),
      .aw_valid_o     (msix_aw_valid),
      .aw_ready_i     (msix_aw_ready),
      .aw_user_o      (msix_aw_user),
      .aw_addr_o      (msix_aw_addr),
      .w_valid_o      (msix_w_valid),
      .w_ready_i      (msix_w_ready),
      .w_data_o       (msix_w_data),
      .w_strb_o       (msix_w_strb),
      .b_valid_i      (msix_b_valid),
      .b_resp_i       (msix_b_resp),
      .ev_valid_o     (ev_valid[EV_IRQ]),
      .ev_fn_o        (msix_ev_fn),
      .ev_resp_o      (msix_ev_resp),
      .fn_active_o    (irq_fn_active),
      .idle_o         (unit_idle[9])
  );

  // MSI-X WRITE BEATS
  // The fixed fields of a message write and the copies of its data in every
  // lane are set here rather than on the sx_irq ports, where synthesis would
  // give every constant or copied bit a buffer.
  always_comb begin
    msix_aw       = '0;
    msix_aw.user  = msix_aw_user;
    msix_aw.id    = SX_ID_WRITE;
    msix_aw.addr  = {msix_aw_addr, 2'b00};
    msix_aw.len   = '0;
    msix_aw.size  = 3'd2;  // 4 bytes
    msix_aw.burst = 2'b01;  // INCR

    msix_w        = '0;
    msix_w.data   = {(SX_DW / 32) {msix_w_data}};
    msix_w.strb   = msix_w_strb;
    msix_w.last   = 1'b1;
  end

  assign ev[EV_IRQ] = '{
      fn: msix_ev_fn,
      code: SX_EV_MSIX_WRITE,
      detail: 1'b0,
      qid: '0,
      info: {14'b0, msix_ev_resp}
  };

`ifndef SYNTHESIS
  // IDLE ACCOUNTING
  // The shared counters of sx_arb see their returns two cycles late, so an
  // idle block is checked from its third idle cycle.
  logic [1:0] idle_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cycles_q <= '0;
    end else if (!(&unit_idle)) begin
      idle_cycles_q <= '0;
    end else if (idle_cycles_q != 2'd3) begin
      idle_cycles_q <= idle_cycles_q + 2'd1;
    end
  end

  a_idle_all_free :
  assert property (@(posedge clk) disable iff (!rst_n) idle_cycles_q == 2'd3 |->
      32'(free_slots) == CFG.slots && 32'(u_arb.free_slots_q) == CFG.slots &&
      32'(u_arb.free_tags_q) == CFG.fetch_tags && u_arb.mbx_room_q == u_arb.MBX_RESET);

  // BUILD CONSISTENCY
  initial begin
    assert (CFG == SX_CFG)
    else $fatal(1, "sx_nvme: CFG differs from the build configuration in sx_pkg");
    assert ($bits(sx_host_w_t) == CFG.axi_data_width * 9 / 8 + 1)
    else $fatal(1, "sx_nvme: host data width differs from CFG");
  end
`endif

endmodule
