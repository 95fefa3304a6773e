// Transfer engine: splits FTL transfers into host pieces and answers each one.
module sx_dma
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG        = SX_CFG,
    parameter type     host_req_t = sx_host_req_t,
    parameter type     host_rsp_t = sx_host_rsp_t,
    parameter type     ftl_xfer_t = sx_ftl_xfer_t,
    parameter type     ftl_done_t = sx_ftl_done_t,
    parameter type     ftl_cpl_t  = sx_ftl_cpl_t
) (
    input logic     clk,
    input logic     rst_n,
    input sx_ctl_t  ctl_i,
    input sx_pcie_t pcie_i,

    input  logic      xfer_valid_i,
    output logic      xfer_ready_o,
    input  ftl_xfer_t xfer_i,

    // FTL completions, held here while a transfer of their slot is open
    input  logic     cpl_valid_i,
    output logic     cpl_ready_o,
    input  ftl_cpl_t cpl_i,
    output logic     cpl_valid_o,
    input  logic     cpl_ready_i,
    output ftl_cpl_t cpl_o,

    // slot ownership: descriptor handshake and admin mailbox
    input logic                 own_cmd_valid_i,
    input logic [SX_SLOT_W-1:0] own_cmd_slot_i,
    input logic [  SX_FN_W-1:0] own_cmd_fn_i,
    input logic                 own_mbx_enter_valid_i,
    input logic [SX_SLOT_W-1:0] own_mbx_enter_slot_i,
    input logic [  SX_FN_W-1:0] held_set_fn_i,
    input logic                 own_mbx_answer_valid_i,
    input logic [SX_SLOT_W-1:0] own_mbx_answer_slot_i,
    input logic                 own_mbx_release_valid_i,  // drain release of an admin slot
    input logic [SX_SLOT_W-1:0] own_mbx_release_slot_i,

    // firmware answer at the head of its queue, held while its slot has an open request
    input  logic [SX_SLOT_W-1:0] fw_answer_slot_i,
    output logic                 fw_answer_open_o,

    output logic      done_valid_o,
    input  logic      done_ready_i,
    output ftl_done_t done_o,

    output logic        seg_req_valid_o,
    input  logic        seg_req_ready_i,
    output sx_seg_req_t seg_req_o,
    input  logic        seg_valid_i,
    output logic        seg_ready_o,
    input  sx_seg_t     seg_i,

    output logic         slot_err_valid_o,
    output sx_slot_err_t slot_err_o,

    // HMB translation, client build
    output logic        hmb_req_valid_o,
    input  logic        hmb_req_ready_i,
    output sx_hmb_req_t hmb_req_o,
    input  logic        hmb_seg_valid_i,
    output logic        hmb_seg_ready_o,
    input  sx_seg_t     hmb_seg_i,
    output logic        hmb_done_o,
    input  logic        hmb_ar_valid_i,
    output logic        hmb_ar_ready_o,
    input  sx_host_ax_t hmb_ar_i,
    output logic        hmb_r_valid_o,

    output logic            wpiece_valid_o,
    input  logic            wpiece_ready_i,
    output sx_wpiece_t      wpiece_o,
    input  logic            wdone_valid_i,
    input  sx_wpiece_done_t wdone_i,
    output logic            rpiece_valid_o,
    input  logic            rpiece_ready_i,
    output sx_rpiece_t      rpiece_o,

    output host_req_t host_req_o,
    input  host_rsp_t host_rsp_i,

    input  logic        sqe_ar_valid_i,
    output logic        sqe_ar_ready_o,
    input  sx_host_ax_t sqe_ar_i,
    input  logic        list_ar_valid_i,
    output logic        list_ar_ready_o,
    input  sx_host_ax_t list_ar_i,
    output sx_host_r_t  r_o,
    output logic        sqe_r_valid_o,
    output logic        list_r_valid_o,
    output logic        data_r_valid_o,

    input  logic              data_aw_valid_i,
    output logic              data_aw_ready_o,
    input  sx_host_ax_t       data_aw_i,
    input  logic              data_w_valid_i,
    output logic              data_w_ready_o,
    input  sx_host_w_t        data_w_i,
    input  logic              cqe_aw_valid_i,
    output logic              cqe_aw_ready_o,
    input  sx_host_ax_t       cqe_aw_i,
    input  logic              cqe_w_valid_i,
    output logic              cqe_w_ready_o,
    input  sx_host_w_t        cqe_w_i,
    output logic              cqe_b_valid_o,
    output logic        [1:0] cqe_b_resp_o,
    input  logic              msix_aw_valid_i,
    output logic              msix_aw_ready_o,
    input  sx_host_ax_t       msix_aw_i,
    input  logic              msix_w_valid_i,
    output logic              msix_w_ready_o,
    input  sx_host_w_t        msix_w_i,
    output logic              msix_b_valid_o,
    output logic        [1:0] msix_b_resp_o,

    output logic                  ev_valid_o,
    output sx_event_t             ev_o,
    output logic      [SX_FN-1:0] fn_active_o,
    output logic                  idle_o
);

  localparam int unsigned XFERS = 16;  // transfer contexts, one per segment xid
  localparam int unsigned XID_W = 4;
  localparam int unsigned CNT_W = 6;  // pieces open per transfer, 32 at most
  localparam bit HMB = CFG.hmb_enable;
  localparam int unsigned FN = CFG.functions;

  // CONTEXT RAM
  typedef struct packed {
    logic [7:0]           tag;
    logic [SX_SLOT_W-1:0] slot;
    logic                 to_host;
    logic                 hmb;       // HMB access, no slot
    logic                 protocol;  // answered as a protocol fault
    sx_slot_err_e         ptr_kind;
    logic [7:0]           ptr_sc;
    logic [SX_XOFF_W-1:0] offset;
    logic [SX_XLEN_W-1:0] length;
    logic [SX_XLEN_W-1:0] total;
    logic [31:0]          cursor;    // data SRAM address of the next segment
  } context_t;

  localparam int unsigned CTX_W = $bits(context_t);

  logic                 ctx_we;
  logic     [XID_W-1:0] ctx_waddr;
  context_t             ctx_wdata;
  context_t             ctx_wmask;
  logic                 ctx_re;
  logic     [XID_W-1:0] ctx_raddr;
  context_t             ctx_rdata;

  sx_ram_1r1w #(
      .WIDTH(CTX_W),
      .DEPTH(XFERS)
  ) u_context (
      .clk    (clk),
      .we_i   (ctx_we),
      .waddr_i(ctx_waddr),
      .wdata_i(ctx_wdata),
      .wmask_i(ctx_wmask),
      .re_i   (ctx_re),
      .raddr_i(ctx_raddr),
      .rdata_o(ctx_rdata)
  );

  // CONTEXTS
  logic [     FN-1:0] drain;
  logic [  XFERS-1:0] busy;
  logic [  XFERS-1:0] answerable;
  logic [  XFERS-1:0] direct;
  logic [  XFERS-1:0] aborted;
  logic [  XFERS-1:0] host_err;
  logic [  XFERS-1:0] ptr_err;
  logic [  XFERS-1:0] split_done;
  logic               free_valid;
  logic [  XID_W-1:0] free_idx;
  logic [  XFERS-1:0] direct_set;
  logic [  XFERS-1:0] unowned_set;
  logic [  XID_W-1:0] head_xid;
  logic               head_drain;
  logic [  XID_W-1:0] req_xid;
  logic               req_drain;
  logic               ctx_start;
  logic [SX_FN_W-1:0] ctx_start_fn;
  logic               ctx_end;
  logic [SX_FN_W-1:0] ctx_end_fn;
  logic               check_busy;
  logic               check_fn_valid;
  logic [  XID_W-1:0] check_fn_xid;
  logic [SX_FN_W-1:0] check_fn;

  assign drain = ctl_i.drain;

  // The FTL gives up a slot in the cycle its completion is taken at the port
  logic                 own_cpl_valid;
  logic [SX_SLOT_W-1:0] own_cpl_slot;

  assign own_cpl_valid = cpl_valid_i && cpl_ready_o && (cpl_i.kind == SX_CPL_SLOT);
  assign own_cpl_slot  = cpl_i.slot;

  // INTAKE
  logic             accept;
  logic             protocol;
  logic             accept_direct;
  logic             req_read;
  logic [XID_W-1:0] req_read_xid;
  logic             intake_idle;
  logic             intake_hold_q;  // write_back or fault_q, in a flop of its own for the port
  logic             seg_load;
  logic             answer_read;
  logic [XID_W-1:0] answer_xid;

  sx_dma_intake #(
      .CFG       (CFG),
      .ftl_xfer_t(ftl_xfer_t),
      .XFERS     (XFERS)
  ) u_intake (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctl_i                  (ctl_i),
      .xfer_valid_i           (xfer_valid_i),
      .xfer_ready_o           (xfer_ready_o),
      .xfer_i                 (xfer_i),
      .free_valid_i           (free_valid),
      .free_idx_i             (free_idx),
      .hold_i                 (intake_hold_q),
      .accept_o               (accept),
      .protocol_o             (protocol),
      .accept_direct_o        (accept_direct),
      .direct_set_o           (direct_set),
      .unowned_set_o          (unowned_set),
      .head_xid_o             (head_xid),
      .head_drain_i           (head_drain),
      .req_xid_o              (req_xid),
      .req_drain_i            (req_drain),
      .fn_valid_o             (check_fn_valid),
      .fn_xid_o               (check_fn_xid),
      .fn_o                   (check_fn),
      .check_busy_o           (check_busy),
      .own_cmd_valid_i        (own_cmd_valid_i),
      .own_cmd_slot_i         (own_cmd_slot_i),
      .own_cmd_fn_i           (own_cmd_fn_i),
      .own_cpl_valid_i        (own_cpl_valid),
      .own_cpl_slot_i         (own_cpl_slot),
      .own_mbx_enter_valid_i  (own_mbx_enter_valid_i),
      .own_mbx_enter_slot_i   (own_mbx_enter_slot_i),
      .own_mbx_enter_fn_i     (held_set_fn_i),
      .own_mbx_answer_valid_i (own_mbx_answer_valid_i),
      .own_mbx_answer_slot_i  (own_mbx_answer_slot_i),
      .own_mbx_release_valid_i(own_mbx_release_valid_i),
      .own_mbx_release_slot_i (own_mbx_release_slot_i),
      .hmb_req_valid_o        (hmb_req_valid_o),
      .hmb_req_ready_i        (hmb_req_ready_i),
      .hmb_req_o              (hmb_req_o),
      .seg_load_i             (seg_load),
      .answer_read_i          (answer_read),
      .read_o                 (req_read),
      .read_xid_o             (req_read_xid),
      .ctx_slot_i             (ctx_rdata.slot),
      .ctx_offset_i           (ctx_rdata.offset),
      .ctx_length_i           (ctx_rdata.length),
      .ctx_total_i            (ctx_rdata.total),
      .seg_req_valid_o        (seg_req_valid_o),
      .seg_req_ready_i        (seg_req_ready_i),
      .seg_req_o              (seg_req_o),
      .idle_o                 (intake_idle)
  );

  // CONTEXT RAM PORTS
  // The write port takes a new context, the cursor after a segment or the
  // fault of a segment, which is written the cycle after it is taken. One
  // read a cycle: the splitter for a new segment, then the answer, then the
  // next segment request. A reader that loses asks again in the next cycle.
  logic                     write_back;
  logic         [XID_W-1:0] write_back_xid;
  logic         [     31:0] write_back_cursor;
  logic                     write_back_next;
  logic                     fault_q;
  logic         [XID_W-1:0] fault_xid_q;
  sx_slot_err_e             fault_kind_q;
  logic         [      7:0] fault_sc_q;
  sx_seg_t                  seg;

  always_comb begin
    ctx_we    = write_back || fault_q || accept;
    ctx_waddr = free_idx;
    ctx_wdata = '0;
    ctx_wmask = '1;
    if (write_back) begin
      ctx_waddr        = write_back_xid;
      ctx_wmask        = '0;
      ctx_wmask.cursor = '1;
      ctx_wdata.cursor = write_back_cursor;
    end else if (fault_q) begin
      ctx_waddr          = fault_xid_q;
      ctx_wmask          = '0;
      ctx_wmask.ptr_kind = sx_slot_err_e'(2'b11);
      ctx_wmask.ptr_sc   = '1;
      ctx_wdata.ptr_kind = fault_kind_q;
      ctx_wdata.ptr_sc   = fault_sc_q;
    end else begin
      ctx_wdata.tag      = xfer_i.tag;
      ctx_wdata.slot     = xfer_i.slot;
      ctx_wdata.to_host  = xfer_i.to_host;
      ctx_wdata.hmb      = HMB && xfer_i.hmb;
      ctx_wdata.protocol = protocol;
      ctx_wdata.offset   = xfer_i.offset[SX_XOFF_W-1:0];
      ctx_wdata.length   = xfer_i.length;
      ctx_wdata.total    = xfer_i.total;
      ctx_wdata.cursor   = xfer_i.sram_addr;
    end
  end

  assign ctx_re = seg_load || answer_read || req_read;
  always_comb begin
    if (seg_load) begin
      ctx_raddr = seg.xid[XID_W-1:0];
    end else if (answer_read) begin
      ctx_raddr = answer_xid;
    end else begin
      ctx_raddr = req_read_xid;
    end
  end

  // SPLITTER AND PIECES
  logic                    seg_take;
  logic                    seg_error;
  logic                    seg_ready;
  logic                    piece_take;
  logic        [XID_W-1:0] take_xid;
  logic                    piece_skip;
  logic                    piece_final;
  logic                    hold_drop;
  logic        [XID_W-1:0] hold_xid;
  logic                    wdone;
  logic        [XID_W-1:0] wdone_xid;
  logic                    wdone_error;
  logic                    data_b_valid;
  logic        [XID_W-1:0] data_b_xid;
  logic                    data_b_error;
  logic                    data_b_drop;
  logic                    host_b_valid;
  logic                    host_b_error;
  logic                    host_b_drop;
  logic                    data_ar_valid;
  logic                    data_ar_ready;
  sx_host_ax_t             data_ar;
  logic                    piece_idle;

  // Segments from sx_prp and sx_hmb take turns when both wait, so command
  // data and HMB accesses share the splitter and the reorder slots. HMB
  // data moves under the PF.
  logic                    seg_valid;
  logic                    pick_hmb;
  logic                    hmb_turn_q;

  assign pick_hmb  = HMB && hmb_seg_valid_i && (!seg_valid_i || hmb_turn_q);
  assign seg_valid = seg_valid_i || (HMB && hmb_seg_valid_i);
  always_comb begin
    seg = seg_i;
    if (pick_hmb) begin
      seg = hmb_seg_i;
      seg.fn = '0;
    end
  end
  assign seg_ready_o = seg_ready && !pick_hmb;
  assign hmb_seg_ready_o = seg_ready && pick_hmb;
  assign seg_take = seg_valid && seg_ready;
  assign seg_error = seg.error != SX_SERR_NONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hmb_turn_q <= 1'b0;
    end else if (seg_take) begin
      hmb_turn_q <= !pick_hmb;
    end
  end

  // A segment is taken only when the splitter is not writing back, so the
  // fault write in the next cycle never meets a cursor write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_q       <= 1'b0;
      intake_hold_q <= 1'b0;
      fault_xid_q   <= '0;
      fault_kind_q  <= SX_SERR_NONE;
      fault_sc_q    <= '0;
    end else begin
      fault_q       <= seg_take && seg_error;
      intake_hold_q <= write_back_next || (seg_take && seg_error);
      if (seg_take && seg_error) begin
        fault_xid_q  <= seg.xid[XID_W-1:0];
        fault_kind_q <= seg.error;
        fault_sc_q   <= seg.sc;
      end
    end
  end

  sx_dma_piece #(
      .CFG  (CFG),
      .XFERS(XFERS)
  ) u_piece (
      .clk            (clk),
      .rst_n          (rst_n),
      .drain_i        (drain),
      .pcie_i         (pcie_i),
      .seg_valid_i    (seg_valid),
      .seg_ready_o    (seg_ready),
      .seg_i          (seg),
      .seg_load_o     (seg_load),
      .ctx_to_host_i  (ctx_rdata.to_host),
      .ctx_cursor_i   (ctx_rdata.cursor),
      .wb_o           (write_back),
      .wb_next_o      (write_back_next),
      .wb_xid_o       (write_back_xid),
      .wb_cursor_o    (write_back_cursor),
      .skip_i         (aborted),
      .take_o         (piece_take),
      .take_xid_o     (take_xid),
      .skip_o         (piece_skip),
      .final_o        (piece_final),
      .hold_drop_o    (hold_drop),
      .hold_xid_o     (hold_xid),
      .wdone_o        (wdone),
      .wdone_xid_o    (wdone_xid),
      .wdone_error_o  (wdone_error),
      .data_b_o       (data_b_valid),
      .data_b_xid_o   (data_b_xid),
      .data_b_error_o (data_b_error),
      .data_b_drop_o  (data_b_drop),
      .wpiece_valid_o (wpiece_valid_o),
      .wpiece_ready_i (wpiece_ready_i),
      .wpiece_o       (wpiece_o),
      .wdone_valid_i  (wdone_valid_i),
      .wdone_i        (wdone_i),
      .rpiece_valid_o (rpiece_valid_o),
      .rpiece_ready_i (rpiece_ready_i),
      .rpiece_o       (rpiece_o),
      .data_ar_valid_o(data_ar_valid),
      .data_ar_ready_i(data_ar_ready),
      .data_ar_o      (data_ar),
      .host_b_valid_i (host_b_valid),
      .host_b_error_i (host_b_error),
      .host_b_drop_i  (host_b_drop),
      .idle_o         (piece_idle)
  );

  // CONTEXT FLAGS
  logic done_fire;

  sx_dma_flags #(
      .XFERS    (XFERS),
      .CNT_W    (CNT_W),
      .FUNCTIONS(FN)
  ) u_flags (
      .clk            (clk),
      .rst_n          (rst_n),
      .drain_i        (drain),
      .free_valid_o   (free_valid),
      .free_idx_o     (free_idx),
      .accept_i       (accept),
      .accept_direct_i(accept_direct),
      .fn_valid_i     (check_fn_valid),
      .fn_xid_i       (check_fn_xid),
      .fn_i           (check_fn),
      .direct_set_i   (direct_set),
      .unowned_set_i  (unowned_set),
      .seg_take_i     (seg_take),
      .seg_xid_i      (seg.xid[XID_W-1:0]),
      .seg_error_i    (seg_error),
      .seg_aborted_i  (seg.aborted),
      .seg_last_i     (seg.last),
      .take_i         (piece_take),
      .take_xid_i     (take_xid),
      .skip_i         (piece_skip),
      .final_i        (piece_final),
      .hold_drop_i    (hold_drop),
      .hold_xid_i     (hold_xid),
      .wdone_i        (wdone),
      .wdone_xid_i    (wdone_xid),
      .wdone_error_i  (wdone_error),
      .data_b_i       (data_b_valid),
      .data_b_xid_i   (data_b_xid),
      .data_b_error_i (data_b_error),
      .data_b_drop_i  (data_b_drop),
      .done_fire_i    (done_fire),
      .done_xid_i     (answer_xid),
      .busy_o         (busy),
      .answerable_o   (answerable),
      .direct_o       (direct),
      .aborted_o      (aborted),
      .host_err_o     (host_err),
      .ptr_err_o      (ptr_err),
      .split_done_o   (split_done),
      .look_a_xid_i   (head_xid),
      .look_a_drain_o (head_drain),
      .look_b_xid_i   (req_xid),
      .look_b_drain_o (req_drain),
      .fn_start_o     (ctx_start),
      .fn_start_fn_o  (ctx_start_fn),
      .fn_end_o       (ctx_end),
      .fn_end_fn_o    (ctx_end_fn)
  );

  // TRANSFER ANSWERS
  logic      answer_idle;
  logic      answer_ev_valid;
  sx_event_t answer_ev;

  sx_dma_answer #(
      .ftl_done_t(ftl_done_t),
      .XFERS     (XFERS)
  ) u_answer (
      .clk             (clk),
      .rst_n           (rst_n),
      .answerable_i    (answerable),
      .direct_i        (direct),
      .aborted_i       (aborted),
      .host_err_i      (host_err),
      .ptr_err_i       (ptr_err),
      .seg_load_i      (seg_load),
      .read_o          (answer_read),
      .xid_o           (answer_xid),
      .ctx_tag_i       (ctx_rdata.tag),
      .ctx_slot_i      (ctx_rdata.slot),
      .ctx_protocol_i  (ctx_rdata.protocol),
      .ctx_hmb_i       (ctx_rdata.hmb),
      .ctx_ptr_kind_i  (ctx_rdata.ptr_kind),
      .ctx_ptr_sc_i    (ctx_rdata.ptr_sc),
      .done_valid_o    (done_valid_o),
      .done_ready_i    (done_ready_i),
      .done_o          (done_o),
      .done_fire_o     (done_fire),
      .slot_err_valid_o(slot_err_valid_o),
      .slot_err_o      (slot_err_o),
      .hmb_done_o      (hmb_done_o),
      .ev_valid_o      (answer_ev_valid),
      .ev_o            (answer_ev),
      .idle_o          (answer_idle)
  );

  // COMPLETION GATE
  logic      accept_open;
  logic      hold_ev_valid;
  sx_event_t hold_ev;
  logic      hold_idle;

  assign accept_open = accept && !accept_direct && !(HMB && xfer_i.hmb);

  sx_dma_hold #(
      .ftl_cpl_t(ftl_cpl_t),
      .XFERS    (XFERS)
  ) u_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .cpl_valid_i  (cpl_valid_i),
      .cpl_ready_o  (cpl_ready_o),
      .cpl_i        (cpl_i),
      .out_valid_o  (cpl_valid_o),
      .out_ready_i  (cpl_ready_i),
      .out_o        (cpl_o),
      .accept_i     (accept),
      .accept_xid_i (free_idx),
      .accept_open_i(accept_open),
      .accept_slot_i(xfer_i.slot),
      .done_fire_i  (done_fire),
      .done_xid_i   (answer_xid),
      .answer_slot_i(fw_answer_slot_i),
      .answer_open_o(fw_answer_open_o),
      .ev_busy_i    (answer_ev_valid),
      .ev_valid_o   (hold_ev_valid),
      .ev_o         (hold_ev),
      .idle_o       (hold_idle)
  );

  // HOST MASTER
  logic               mux_idle;
  logic               mux_ev_valid;
  logic               mux_ev_ready;
  sx_event_t          mux_ev;
  logic      [FN-1:0] mux_fn_active;

  // EVENTS
  // Events 6 and 9 leave from registers that cannot wait. A bus master
  // event waits in the mux for a cycle that neither uses.
  assign mux_ev_ready = !answer_ev_valid && !hold_ev_valid;
  assign ev_valid_o   = answer_ev_valid || hold_ev_valid || mux_ev_valid;
  always_comb begin
    if (answer_ev_valid) ev_o = answer_ev;
    else if (hold_ev_valid) ev_o = hold_ev;
    else ev_o = mux_ev;
  end

  sx_dma_mux #(
      .CFG       (CFG),
      .host_req_t(host_req_t),
      .host_rsp_t(host_rsp_t)
  ) u_mux (
      .clk            (clk),
      .rst_n          (rst_n),
      .drain_i        (drain),
      .pcie_i         (pcie_i),
      .sqe_ar_valid_i (sqe_ar_valid_i),
      .sqe_ar_ready_o (sqe_ar_ready_o),
      .sqe_ar_i       (sqe_ar_i),
      .list_ar_valid_i(list_ar_valid_i),
      .list_ar_ready_o(list_ar_ready_o),
      .list_ar_i      (list_ar_i),
      .hmb_ar_valid_i (hmb_ar_valid_i),
      .hmb_ar_ready_o (hmb_ar_ready_o),
      .hmb_ar_i       (hmb_ar_i),
      .hmb_r_valid_o  (hmb_r_valid_o),
      .data_ar_valid_i(data_ar_valid),
      .data_ar_ready_o(data_ar_ready),
      .data_ar_i      (data_ar),
      .r_o            (r_o),
      .sqe_r_valid_o  (sqe_r_valid_o),
      .list_r_valid_o (list_r_valid_o),
      .data_r_valid_o (data_r_valid_o),
      .data_aw_valid_i(data_aw_valid_i),
      .data_aw_ready_o(data_aw_ready_o),
      .data_aw_i      (data_aw_i),
      .data_w_valid_i (data_w_valid_i),
      .data_w_ready_o (data_w_ready_o),
      .data_w_i       (data_w_i),
      .cqe_aw_valid_i (cqe_aw_valid_i),
      .cqe_aw_ready_o (cqe_aw_ready_o),
      .cqe_aw_i       (cqe_aw_i),
      .cqe_w_valid_i  (cqe_w_valid_i),
      .cqe_w_ready_o  (cqe_w_ready_o),
      .cqe_w_i        (cqe_w_i),
      .msix_aw_valid_i(msix_aw_valid_i),
      .msix_aw_ready_o(msix_aw_ready_o),
      .msix_aw_i      (msix_aw_i),
      .msix_w_valid_i (msix_w_valid_i),
      .msix_w_ready_o (msix_w_ready_o),
      .msix_w_i       (msix_w_i),
      .cqe_b_valid_o  (cqe_b_valid_o),
      .cqe_b_resp_o   (cqe_b_resp_o),
      .msix_b_valid_o (msix_b_valid_o),
      .msix_b_resp_o  (msix_b_resp_o),
      .data_b_valid_o (host_b_valid),
      .data_b_error_o (host_b_error),
      .data_b_drop_o  (host_b_drop),
      .host_req_o     (host_req_o),
      .host_rsp_i     (host_rsp_i),
      .ctx_start_i    (ctx_start),
      .ctx_start_fn_i (ctx_start_fn),
      .ctx_end_i      (ctx_end),
      .ctx_end_fn_i   (ctx_end_fn),
      .ev_valid_o     (mux_ev_valid),
      .ev_ready_i     (mux_ev_ready),
      .ev_o           (mux_ev),
      .fn_active_o    (mux_fn_active),
      .idle_o         (mux_idle)
  );

  // IDLE
  assign idle_o = mux_idle && piece_idle && intake_idle && answer_idle && hold_idle && !done_valid_o &&
      !(|busy);

  // ACTIVE FUNCTIONS
  // A context counts for its function once the check of its slot gives it
  // one (the PF for HMB), in the mux counts from the cycle after, and for
  // every function in the cycle before. Direct answers of the intake touch
  // no host memory and count for none.
  always_comb begin
    fn_active_o = mux_fn_active | {FN{check_busy}};
    if (check_fn_valid) fn_active_o[check_fn] = 1'b1;
  end

  logic unused_flags;
  assign unused_flags = ^split_done;

`ifndef SYNTHESIS
  // ASSERTIONS
  int unsigned accepted_q;
  int unsigned answered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= 0;
      answered_q <= 0;
    end else begin
      accepted_q <= accepted_q + 32'(accept);
      answered_q <= answered_q + 32'(done_fire);
    end
  end

  a_one_answer_per_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      answered_q + 32'(done_valid_o) <= accepted_q);

  a_answer_for_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid_o |-> busy[answer_xid]);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_back && fault_q));

  a_intake_hold :
  assert property (@(posedge clk) disable iff (!rst_n) intake_hold_q == (write_back || fault_q));

  // HMB flag per context, kept here for the check only
  logic hmb_check_q[XFERS];
  always_ff @(posedge clk) begin
    if (accept) hmb_check_q[free_idx] <= HMB && xfer_i.hmb;
  end

  a_hmb_seg_for_hmb :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_take |-> hmb_check_q[seg.xid] == pick_hmb);

  // Slot ownership straight from the handshakes, as the interface defines
  // it: a request sees the handshakes of its own cycle, and the end of a
  // drain frees every slot. A firmware answer taken in the request cycle is
  // reported as a clear in the next one, and it takes the ownership back
  // from the request of the cycle before.
  localparam int unsigned SLOTS = CFG.slots;

  logic                 shadow_wipe;  // every function ends its drain
  logic [    SLOTS-1:0] shadow_owned_q;
  logic [    SLOTS-1:0] shadow_set;
  logic [    SLOTS-1:0] shadow_clear;
  logic                 shadow_now;
  logic [    XFERS-1:0] owned_at_accept_q;  // HMB requests count as owned
  logic                 last_accept_q;  // a request was taken in the previous cycle
  logic [    XID_W-1:0] last_xid_q;
  logic [SX_SLOT_W-1:0] last_slot_q;
  logic                 last_hmb_q;
  logic [    XFERS-1:0] last_taken;  // that request, one-hot
  logic [    XFERS-1:0] last_released;  // and its slot answer was taken in its cycle

  always_comb begin
    last_taken    = '0;
    last_released = '0;
    if (last_accept_q) last_taken[last_xid_q] = 1'b1;
    if (last_accept_q && !last_hmb_q && own_mbx_answer_valid_i &&
        (own_mbx_answer_slot_i == last_slot_q)) begin
      last_released[last_xid_q] = 1'b1;
    end
  end

  assign shadow_wipe = (FN == 1) ? ctl_i.clear[0] :
      ((&ctl_i.clear) || (ctl_i.all && (|ctl_i.clear)));

  always_comb begin
    shadow_set   = '0;
    shadow_clear = '0;
    if (own_cmd_valid_i) shadow_set[own_cmd_slot_i] = 1'b1;
    if (own_mbx_enter_valid_i) shadow_set[own_mbx_enter_slot_i] = 1'b1;
    if (own_cpl_valid) shadow_clear[own_cpl_slot] = 1'b1;
    if (own_mbx_answer_valid_i) shadow_clear[own_mbx_answer_slot_i] = 1'b1;
    if (own_mbx_release_valid_i) shadow_clear[own_mbx_release_slot_i] = 1'b1;
    shadow_now = shadow_set[xfer_i.slot] || (shadow_owned_q[xfer_i.slot] && !shadow_clear[xfer_i.slot]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_owned_q    <= '0;
      owned_at_accept_q <= '0;
      last_accept_q     <= 1'b0;
      last_xid_q        <= '0;
      last_slot_q       <= '0;
      last_hmb_q        <= 1'b0;
    end else begin
      shadow_owned_q <= shadow_wipe ? '0 : ((shadow_owned_q & ~shadow_clear) | shadow_set);
      owned_at_accept_q <= owned_at_accept_q & ~last_released;
      if (accept) owned_at_accept_q[free_idx] <= shadow_now || (HMB && xfer_i.hmb);
      last_accept_q <= accept;
      last_xid_q    <= free_idx;
      last_slot_q   <= xfer_i.slot;
      last_hmb_q    <= HMB && xfer_i.hmb;
    end
  end

  a_walk_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_req_valid_o |-> owned_at_accept_q[seg_req_o.xid[XID_W-1:0]]);

  a_piece_owned :
  assert property (@(posedge clk) disable iff (!rst_n) piece_take |-> owned_at_accept_q[take_xid]);

  a_unowned_only :
  assert property (@(posedge clk) disable iff (!rst_n) (unowned_set & owned_at_accept_q) == '0);

  // Owned requests still open, from the shadow above. sx_cpl builds a CQE
  // only from a completion it has taken here, so no CQE can be requested
  // for a slot while one of these is open.
  logic [XFERS-1:0]                owned_open_q;
  logic [XFERS-1:0][SX_SLOT_W-1:0] owned_slot_q;
  logic [XFERS-1:0]                owned_open_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_open_q <= '0;
      owned_slot_q <= '0;
    end else begin
      owned_open_q <= owned_open_q & ~last_released;
      if (accept) begin
        owned_open_q[free_idx] <= shadow_now && !accept_direct && !(HMB && xfer_i.hmb);
        owned_slot_q[free_idx] <= xfer_i.slot;
      end
      if (done_fire) owned_open_q[answer_xid] <= 1'b0;
    end
  end

  always_comb begin
    for (int x = 0; x < XFERS; x++) begin
      owned_open_hit[x] = owned_open_q[x] && (owned_slot_q[x] == cpl_o.slot);
    end
  end

  a_no_cqe_over_open_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid_o && cpl_ready_i && (cpl_o.kind == SX_CPL_SLOT) |-> owned_open_hit == '0);

  // A firmware answer taken in cycle T shows here in T+1 as the ownership
  // clear of its slot. Every owned request of the slot open in T must have
  // held it: those still open now, except one taken in T, which was not yet
  // open and is not owned, and those whose transfer answer was taken in T.
  // The check relies on the answer gate in sx_nvme, so a unit testbench
  // must release a slot only after a cycle in which no request of it was
  // open.
  logic [XFERS-1:0] owned_done_q;  // owned open requests answered in the previous cycle
  logic [XFERS-1:0] answer_open_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_done_q <= '0;
    end else begin
      owned_done_q <= '0;
      if (done_fire) owned_done_q[answer_xid] <= owned_open_q[answer_xid];
    end
  end

  always_comb begin
    for (int x = 0; x < XFERS; x++) begin
      answer_open_hit[x] = ((owned_open_q[x] && !last_taken[x]) || owned_done_q[x]) &&
          (owned_slot_q[x] == own_mbx_answer_slot_i);
    end
  end

  a_no_answer_over_open_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_mbx_answer_valid_i |-> answer_open_hit == '0);
`endif

endmodule
