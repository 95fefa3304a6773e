// Transfer engine: splits FTL transfers into host pieces and answers each one.
module sx_dma
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG        = SX_CFG,
    parameter type     host_req_t = sx_host_req_t,
    parameter type     host_rsp_t = sx_host_rsp_t,
    parameter type     ftl_xfer_t = sx_ftl_xfer_t,
    parameter type     ftl_done_t = sx_ftl_done_t
) (
    input logic     clk,
    input logic     rst_n,
    input sx_ctl_t  ctl_i,
    input sx_pcie_t pcie_i,

    input  logic      xfer_valid_i,
    output logic      xfer_ready_o,
    input  ftl_xfer_t xfer_i,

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

    output logic      ev_valid_o,
    output sx_event_t ev_o,
    output logic      idle_o
);

  localparam int unsigned XFERS = 16;  // transfer contexts, one per segment xid
  localparam int unsigned XID_W = 4;
  localparam int unsigned CNT_W = 6;  // pieces open per transfer, 32 at most
  localparam logic [SX_XLEN_W-1:0] MDTS = SX_XLEN_W'(CFG.mdts_bytes);
  localparam bit HMB = CFG.hmb_enable;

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
    logic [31:0]          cursor;  // data SRAM address of the next segment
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

  // CONTEXT FLAGS
  logic             busy_q      [XFERS];
  logic             split_done_q[XFERS];
  logic             direct_q    [XFERS];  // answered without host access
  logic             aborted_q   [XFERS];
  logic             host_err_q  [XFERS];
  logic             ptr_err_q   [XFERS];
  logic [CNT_W-1:0] pending_q   [XFERS];  // pieces taken and not finished

  logic drain;
  assign drain = ctl_i.drain;

  // REQUEST INTAKE
  // Length 0, over MDTS, an offset past MDTS or an HMB access on a build
  // without HMB is a protocol fault of the FTL and gets no host access. So is
  // a command transfer while the controller is neither running nor draining,
  // because no command slot can be owned then. HMB accesses go to sx_hmb,
  // everything else queues for sx_prp. Intake waits while the splitter
  // writes a cursor or a segment fault into the context RAM.
  logic [XFERS-1:0] free;
  logic [XID_W-1:0] free_idx;
  logic             accept;
  logic             protocol;
  logic             to_hmb;
  logic             intake_open;
  logic             seg_q_valid;
  logic [XID_W-1:0] seg_q_xid;
  logic             seg_q_pop;
  logic             seg_q_abort;
  logic             unused_seg_q_ready;
  logic [  XID_W:0] unused_seg_q_count;
  logic             write_back;
  logic [XID_W-1:0] write_back_xid;
  logic [     31:0] write_back_cursor;
  logic             write_back_next;
  logic             intake_hold_q;  // write_back or fault_q, in a flop of its own for the port
  logic             fault_q;
  logic [XID_W-1:0] fault_xid_q;
  sx_slot_err_e     fault_kind_q;
  logic [      7:0] fault_sc_q;

  always_comb begin
    free_idx = '0;
    for (int x = XFERS - 1; x >= 0; x--) begin
      free[x] = !busy_q[x];
      if (!busy_q[x]) free_idx = XID_W'(x);
    end
  end

  assign protocol = (xfer_i.length == '0) || (xfer_i.length > MDTS) ||
      (xfer_i.hmb ? !HMB : ((xfer_i.offset[39:SX_XOFF_W] != '0) || (!ctl_i.run && !drain)));
  assign to_hmb = HMB && xfer_i.hmb && !protocol && !drain;
  assign intake_open = |free && !intake_hold_q;
  assign xfer_ready_o = intake_open && (!to_hmb || hmb_req_ready_i);
  assign accept = xfer_valid_i && xfer_ready_o;

  assign hmb_req_valid_o = xfer_valid_i && intake_open && to_hmb;
  always_comb begin
    hmb_req_o        = '0;
    hmb_req_o.xid    = free_idx;
    hmb_req_o.index  = xfer_i.offset[39:32];
    hmb_req_o.offset = xfer_i.offset[31:0];
    hmb_req_o.length = xfer_i.length;
  end

  sx_fifo #(
      .T    (logic [XID_W-1:0]),
      .DEPTH(XFERS)
  ) u_seg_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (accept && !protocol && !drain && !to_hmb),
      .in_ready_o (unused_seg_q_ready),
      .in_data_i  (free_idx),
      .out_valid_o(seg_q_valid),
      .out_ready_i(seg_q_pop),
      .out_data_o (seg_q_xid),
      .count_o    (unused_seg_q_count)
  );

  // CONTEXT RAM PORTS
  // The write port takes a new context, the cursor after a segment or the
  // fault of a segment, which is written the cycle after it is taken. One
  // read a cycle: the splitter for a new segment, then the answer, then the
  // next segment request. A reader that loses asks again in the next cycle.
  logic                 seg_load;
  logic                 answer_wait_q;
  logic                 answer_read;
  logic                 answer_read_q;
  logic [    XID_W-1:0] answer_xid_q;
  logic                 req_read;
  logic                 req_read_q;
  logic                 req_valid_q;
  logic [    XID_W-1:0] req_xid_q;
  logic [SX_SLOT_W-1:0] req_slot_q;
  logic [SX_XOFF_W-1:0] req_offset_q;
  logic [SX_XLEN_W-1:0] req_length_q;
  logic [SX_XLEN_W-1:0] req_total_q;
  logic                 req_offered_q;
  logic                 req_abort;
  sx_seg_t              seg;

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

  assign answer_read = answer_wait_q && !seg_load;
  assign req_read = seg_q_valid && !drain && !req_valid_q && !req_read_q && !seg_load &&
      !answer_read;
  assign ctx_re = seg_load || answer_read || req_read;
  always_comb begin
    if (seg_load) begin
      ctx_raddr = seg.xid[XID_W-1:0];
    end else if (answer_read) begin
      ctx_raddr = answer_xid_q;
    end else begin
      ctx_raddr = seg_q_xid;
    end
  end

  // SEGMENT REQUESTS
  // A request not yet offered to sx_prp is answered as aborted in a drain,
  // in the queue or in the request register.
  assign seg_q_abort = seg_q_valid && drain;
  assign seg_q_pop = seg_q_abort || req_read;
  assign req_abort = req_valid_q && drain && !req_offered_q;
  assign seg_req_valid_o = req_valid_q && !req_abort;

  always_comb begin
    seg_req_o        = '0;
    seg_req_o.xid    = req_xid_q;
    seg_req_o.slot   = req_slot_q;
    seg_req_o.offset = req_offset_q;
    seg_req_o.length = req_length_q;
    seg_req_o.total  = req_total_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_read_q    <= 1'b0;
      req_valid_q   <= 1'b0;
      req_xid_q     <= '0;
      req_slot_q    <= '0;
      req_offset_q  <= '0;
      req_length_q  <= '0;
      req_total_q   <= '0;
      req_offered_q <= 1'b0;
    end else begin
      req_read_q    <= req_read;
      req_offered_q <= seg_req_valid_o && !seg_req_ready_i;
      if (req_read) begin
        req_xid_q <= seg_q_xid;
      end
      if ((seg_req_valid_o && seg_req_ready_i) || req_abort) begin
        req_valid_q <= 1'b0;
      end
      if (req_read_q) begin
        req_valid_q  <= 1'b1;
        req_slot_q   <= ctx_rdata.slot;
        req_offset_q <= ctx_rdata.offset;
        req_length_q <= ctx_rdata.length;
        req_total_q  <= ctx_rdata.total;
      end
    end
  end

  // SPLITTER AND PIECES
  logic                  seg_take;
  logic                  seg_error;
  logic                  seg_ready;
  logic                  piece_take;
  logic [     XID_W-1:0] take_xid;
  logic                  piece_skip;
  logic                  piece_final;
  logic                  hold_drop;
  logic [     XID_W-1:0] hold_xid;
  logic                  wdone;
  logic [     XID_W-1:0] wdone_xid;
  logic                  wdone_error;
  logic                  data_b_valid;
  logic [     XID_W-1:0] data_b_xid;
  logic                  data_b_error;
  logic                  data_b_drop;
  logic                  host_b_valid;
  logic                  host_b_error;
  logic                  host_b_drop;
  logic                  data_ar_valid;
  logic                  data_ar_ready;
  sx_host_ax_t           data_ar;
  logic [     XFERS-1:0] skip;
  logic                  piece_idle;

  // Segments from sx_prp and sx_hmb take turns when both wait, so command
  // data and HMB accesses share the splitter and the reorder slots.
  logic    seg_valid;
  logic    pick_hmb;
  logic    hmb_turn_q;

  assign pick_hmb = HMB && hmb_seg_valid_i && (!seg_valid_i || hmb_turn_q);
  assign seg_valid = seg_valid_i || (HMB && hmb_seg_valid_i);
  assign seg = pick_hmb ? hmb_seg_i : seg_i;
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

  always_comb begin
    for (int x = 0; x < XFERS; x++) begin
      skip[x] = aborted_q[x];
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
      .skip_i         (skip),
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

  // TRANSFER ANSWERS
  // A picked context reads its tag and slot from the context RAM, and the
  // answer leaves the cycle after the read.
  logic            [XFERS-1:0] answer_req;
  logic            [XFERS-1:0] unused_answer_gnt;
  logic            [XID_W-1:0] answer_idx;
  logic                        answer_pick;
  logic                        answer_busy;
  logic                        done_fire;
  sx_xfer_status_e             answer_status;
  logic                        done_hmb_q;

  assign answer_busy = answer_wait_q || answer_read_q || done_valid_o;

  always_comb begin
    for (int x = 0; x < XFERS; x++) begin
      answer_req[x] = busy_q[x] && !answer_busy &&
          (direct_q[x] || (split_done_q[x] && (pending_q[x] == '0)));
    end
  end

  sx_rr_arb #(
      .N(XFERS)
  ) u_answer_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (answer_req),
      .advance_i  (answer_pick),
      .gnt_o      (unused_answer_gnt),
      .gnt_idx_o  (answer_idx),
      .gnt_valid_o(answer_pick)
  );

  always_comb begin
    if (direct_q[answer_xid_q]) begin
      answer_status = ctx_rdata.protocol ? SX_XFER_PROTOCOL : SX_XFER_ABORTED;
    end else if (aborted_q[answer_xid_q]) begin
      answer_status = SX_XFER_ABORTED;
    end else if (ptr_err_q[answer_xid_q] && (ctx_rdata.ptr_kind == SX_SERR_DATA)) begin
      answer_status = SX_XFER_HOST_ERR;  // host error on a list or descriptor read
    end else if (ptr_err_q[answer_xid_q] && ctx_rdata.hmb) begin
      answer_status = SX_XFER_PROTOCOL;  // HMB fault, reported by sx_hmb
    end else if (ptr_err_q[answer_xid_q]) begin
      answer_status = SX_XFER_PTR_ERR;
    end else if (host_err_q[answer_xid_q]) begin
      answer_status = SX_XFER_HOST_ERR;
    end else begin
      answer_status = SX_XFER_OK;
    end
  end

  assign done_fire = done_valid_o && done_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_wait_q <= 1'b0;
      answer_read_q <= 1'b0;
      answer_xid_q  <= '0;
    end else begin
      answer_read_q <= answer_read;
      if (answer_read) begin
        answer_wait_q <= 1'b0;
      end
      if (answer_pick) begin
        answer_wait_q <= 1'b1;
        answer_xid_q  <= answer_idx;
      end
    end
  end

  // The slot error leaves with the answer, before the FTL can complete the
  // slot. An HMB access names no slot and records none. An aborted answer
  // records Command Aborted due to SQ Deletion (as a generic code), so a
  // command whose data was not moved never completes with success even if
  // the FTL ignores the abort of its SQ. In a drain the status is discarded.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_o <= 1'b0;
      done_o <= '0;
      done_hmb_q <= 1'b0;
      slot_err_valid_o <= 1'b0;
      slot_err_o <= '0;
      hmb_done_o <= 1'b0;
    end else begin
      slot_err_valid_o <= 1'b0;
      hmb_done_o <= done_fire && done_hmb_q;
      if (done_fire) begin
        done_valid_o <= 1'b0;
      end
      if (answer_read_q) begin
        done_valid_o <= 1'b1;
        done_o.tag <= ctx_rdata.tag;
        done_o.slot <= ctx_rdata.slot;
        done_o.status <= answer_status;
        slot_err_o.slot <= ctx_rdata.slot;
        done_hmb_q <= ctx_rdata.hmb && !direct_q[answer_xid_q];
        if (ctx_rdata.hmb) begin
          slot_err_valid_o <= 1'b0;
        end else if (answer_status == SX_XFER_PTR_ERR) begin
          slot_err_valid_o <= 1'b1;
          slot_err_o.kind  <= ctx_rdata.ptr_kind;
          slot_err_o.sc    <= ctx_rdata.ptr_sc;
        end else if (answer_status == SX_XFER_HOST_ERR) begin
          slot_err_valid_o <= 1'b1;
          slot_err_o.kind  <= SX_SERR_DATA;
          slot_err_o.sc    <= SX_SC_DATA_XFER_ERROR;
        end else if (answer_status == SX_XFER_ABORTED && !direct_q[answer_xid_q]) begin
          slot_err_valid_o <= 1'b1;
          slot_err_o.kind  <= SX_SERR_SGL;
          slot_err_o.sc    <= SX_SC_ABORT_SQ_DELETED;
        end
      end
    end
  end

  // CONTEXT UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int x = 0; x < XFERS; x++) begin
        busy_q[x]       <= 1'b0;
        pending_q[x]    <= '0;
        split_done_q[x] <= 1'b0;
        direct_q[x]     <= 1'b0;
        aborted_q[x]    <= 1'b0;
        host_err_q[x]   <= 1'b0;
        ptr_err_q[x]    <= 1'b0;
      end
    end else begin
      for (int x = 0; x < XFERS; x++) begin
        // Pieces taken and finished this cycle
        pending_q[x] <= pending_q[x] + CNT_W'(piece_take && (take_xid == XID_W'(x))) -
            CNT_W'(hold_drop && (hold_xid == XID_W'(x))) -
            CNT_W'(wdone && (wdone_xid == XID_W'(x))) -
            CNT_W'(data_b_valid && (data_b_xid == XID_W'(x)));

        if (accept && (free_idx == XID_W'(x))) begin
          busy_q[x]       <= 1'b1;
          split_done_q[x] <= 1'b0;
          direct_q[x]     <= protocol || drain;
          aborted_q[x]    <= 1'b0;
          host_err_q[x]   <= 1'b0;
          ptr_err_q[x]    <= 1'b0;
        end

        if ((seg_q_abort && (seg_q_xid == XID_W'(x))) ||
            (req_abort && (req_xid_q == XID_W'(x)))) begin
          direct_q[x] <= 1'b1;
        end

        // Segments
        if (seg_take && seg_error && (seg.xid == XID_W'(x))) begin
          split_done_q[x] <= 1'b1;
          ptr_err_q[x]    <= 1'b1;
        end else if (seg_take && seg.aborted && (seg.xid == XID_W'(x))) begin
          aborted_q[x] <= 1'b1;
          if (seg.last) begin
            split_done_q[x] <= 1'b1;
          end
        end
        if ((piece_skip || piece_final) && (take_xid == XID_W'(x))) begin
          if (piece_skip) begin
            aborted_q[x] <= 1'b1;
          end
          if (piece_final) begin
            split_done_q[x] <= 1'b1;
          end
        end

        // Finished pieces
        if ((hold_drop && (hold_xid == XID_W'(x))) ||
            (drain && wdone && (wdone_xid == XID_W'(x))) ||
            (data_b_valid && (data_b_drop || drain) && (data_b_xid == XID_W'(x)))) begin
          aborted_q[x] <= 1'b1;
        end
        if ((wdone && wdone_error && (wdone_xid == XID_W'(x))) ||
            (data_b_valid && data_b_error && (data_b_xid == XID_W'(x)))) begin
          host_err_q[x] <= 1'b1;
        end

        // Answer
        if (done_fire && (answer_xid_q == XID_W'(x))) begin
          busy_q[x] <= 1'b0;
        end
      end
    end
  end

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_o <= 1'b0;
      ev_o <= '0;
    end else begin
      ev_valid_o <= accept && protocol;
      if (accept && protocol) begin
        ev_o.code <= SX_EV_FTL_PROTOCOL;
        ev_o.qid  <= '0;
        ev_o.info <= {xfer_i.tag, 8'(xfer_i.slot)};
      end
    end
  end

  // HOST MASTER
  logic mux_idle;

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
      .idle_o         (mux_idle)
  );

  // IDLE
  always_comb begin
    idle_o = mux_idle && piece_idle && !seg_q_valid && !req_read_q && !req_valid_q &&
        !answer_wait_q && !answer_read_q && !ev_valid_o && !slot_err_valid_o && !hmb_done_o;
    for (int x = 0; x < XFERS; x++) begin
      idle_o = idle_o && !busy_q[x];
    end
  end

  logic unused_fields;
  assign unused_fields = ^{ctl_i.start, ctl_i.fetch, ctl_i.flush, ctl_i.flr,
                           ctl_i.clear, unused_seg_q_ready, unused_seg_q_count,
                           unused_answer_gnt};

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
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_o |-> busy_q[answer_xid_q]);

  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ));

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_back && fault_q));

  a_intake_hold :
  assert property (@(posedge clk) disable iff (!rst_n) intake_hold_q == (write_back || fault_q));

  a_seg_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_req_valid_o && !seg_req_ready_i |=> seg_req_valid_o && $stable(
      seg_req_o
  ));

  a_seg_for_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_take |-> busy_q[seg.xid] && !direct_q[seg.xid] && !split_done_q[seg.xid]);

  // HMB flag per context, kept here for the check only
  logic hmb_check_q[XFERS];
  always_ff @(posedge clk) begin
    if (accept) hmb_check_q[free_idx] <= HMB && xfer_i.hmb;
  end

  a_hmb_seg_for_hmb :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_take |-> hmb_check_q[seg.xid] == pick_hmb);

  a_wdone_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      wdone |-> busy_q[wdone_xid] && (pending_q[wdone_xid] != '0));

  a_data_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_b_valid |-> busy_q[data_b_xid] && (pending_q[data_b_xid] != '0));

  // The write owner FIFO (32 entries) takes an rpiece only with room, and a
  // wpiece needs a free reorder slot, so no context has more than 32 open.
  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_take |-> pending_q[take_xid] < CNT_W'(32));

  a_aborted_slot_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_err_valid_o && (slot_err_o.sc == SX_SC_ABORT_SQ_DELETED) |->
      done_valid_o && (done_o.status == SX_XFER_ABORTED));
`endif

endmodule
