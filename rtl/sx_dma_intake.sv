// Transfer intake: request checks, HMB hand-off and segment requests to sx_prp.
module sx_dma_intake
  import sx_pkg::*;
#(
    parameter sx_cfg_t     CFG        = SX_CFG,
    parameter type         ftl_xfer_t = sx_ftl_xfer_t,
    parameter int unsigned XFERS      = 16
) (
    input logic    clk,
    input logic    rst_n,
    input sx_ctl_t ctl_i,

    input  logic      xfer_valid_i,
    output logic      xfer_ready_o,
    input  ftl_xfer_t xfer_i,

    // context allocation
    input  logic                     free_valid_i,
    input  logic [$clog2(XFERS)-1:0] free_idx_i,
    input  logic                     hold_i,           // context RAM written by the splitter
    output logic                     accept_o,
    output logic                     protocol_o,       // request is a protocol fault
    output logic                     accept_direct_o,  // answered without host access
    output logic [        XFERS-1:0] direct_set_o,     // answered without host access
    output logic [        XFERS-1:0] unowned_set_o,    // slot not owned, a protocol fault

    // the function of the queue head and of the request register drains
    output logic [$clog2(XFERS)-1:0] head_xid_o,
    input  logic                     head_drain_i,
    output logic [$clog2(XFERS)-1:0] req_xid_o,
    input  logic                     req_drain_i,

    // function of a checked or HMB request, known two cycles after it is taken
    output logic                     fn_valid_o,
    output logic [$clog2(XFERS)-1:0] fn_xid_o,
    output logic [      SX_FN_W-1:0] fn_o,
    output logic                     check_busy_o, // a request waits for its function

    // slot ownership events
    input logic                 own_cmd_valid_i,
    input logic [SX_SLOT_W-1:0] own_cmd_slot_i,
    input logic [  SX_FN_W-1:0] own_cmd_fn_i,
    input logic                 own_cpl_valid_i,
    input logic [SX_SLOT_W-1:0] own_cpl_slot_i,
    input logic                 own_mbx_enter_valid_i,
    input logic [SX_SLOT_W-1:0] own_mbx_enter_slot_i,
    input logic [  SX_FN_W-1:0] own_mbx_enter_fn_i,
    input logic                 own_mbx_answer_valid_i,
    input logic [SX_SLOT_W-1:0] own_mbx_answer_slot_i,
    input logic                 own_mbx_release_valid_i,
    input logic [SX_SLOT_W-1:0] own_mbx_release_slot_i,

    output logic        hmb_req_valid_o,
    input  logic        hmb_req_ready_i,
    output sx_hmb_req_t hmb_req_o,

    // context RAM read for the queue head
    input  logic                     seg_load_i,
    input  logic                     answer_read_i,
    output logic                     read_o,
    output logic [$clog2(XFERS)-1:0] read_xid_o,
    input  logic [    SX_SLOT_W-1:0] ctx_slot_i,
    input  logic [    SX_XOFF_W-1:0] ctx_offset_i,
    input  logic [    SX_XLEN_W-1:0] ctx_length_i,
    input  logic [    SX_XLEN_W-1:0] ctx_total_i,

    output logic        seg_req_valid_o,
    input  logic        seg_req_ready_i,
    output sx_seg_req_t seg_req_o,

    output logic idle_o
);

  localparam int unsigned XID_W = $clog2(XFERS);
  localparam logic [SX_XLEN_W-1:0] MDTS = SX_XLEN_W'(CFG.mdts_bytes);
  localparam bit HMB = CFG.hmb_enable;
  localparam int unsigned FN = CFG.functions;

  // A command request meets a drain of every function at once only in a
  // global drain (or with one function), which is known when it is taken.
  // The drain of its own function is known with its slot's function, two
  // cycles later. HMB accesses are the PF's.
  logic all_drain;
  logic any_live;
  logic hmb_drain;
  logic table_clear;

  assign all_drain = &ctl_i.drain;
  assign any_live = |(ctl_i.run | ctl_i.drain);
  assign hmb_drain = ctl_i.drain[0];

  // The table is cleared at once only when every function ends its drain,
  // because it keeps no function per slot in flops. The slots of one
  // draining function leave it through their completions, answers and drain
  // releases.
  assign table_clear = (FN == 1) ? ctl_i.clear[0] : ((&ctl_i.clear) || (ctl_i.all && (|ctl_i.clear)));

  // REQUEST CHECKS
  // Length 0, over MDTS, an offset past MDTS or an HMB access on a build
  // without HMB is a protocol fault of the FTL and gets no host access. So is
  // a command transfer while the controller is neither running nor draining,
  // because no command slot can be owned then. HMB accesses go to sx_hmb,
  // everything else queues for sx_prp. Intake waits while the splitter
  // writes a cursor or a segment fault into the context RAM.
  logic to_hmb;
  logic intake_open;

  assign protocol_o = (xfer_i.length == '0) || (xfer_i.length > MDTS) ||
      (xfer_i.hmb ? !HMB : ((xfer_i.offset[39:SX_XOFF_W] != '0) || !any_live));
  assign to_hmb = HMB && xfer_i.hmb && !protocol_o && !hmb_drain;
  assign intake_open = free_valid_i && !hold_i;
  assign xfer_ready_o = intake_open && (!to_hmb || hmb_req_ready_i);
  assign accept_o = xfer_valid_i && xfer_ready_o;
  assign accept_direct_o = protocol_o || ((HMB && xfer_i.hmb) ? hmb_drain : all_drain);

  assign hmb_req_valid_o = xfer_valid_i && intake_open && to_hmb;
  always_comb begin
    hmb_req_o        = '0;
    hmb_req_o.xid    = free_idx_i;
    hmb_req_o.index  = xfer_i.offset[39:32];
    hmb_req_o.offset = xfer_i.offset[31:0];
    hmb_req_o.length = xfer_i.length;
  end

  // OWNERSHIP CHECK
  // A command transfer that passes the checks above waits two cycles for the
  // ownership of its slot. Only an owned one is queued for sx_prp, so an
  // unowned slot never reaches the walker or the host.
  logic               check_valid;
  logic               result_valid;
  logic [  XID_W-1:0] result_xid;
  logic               result_owned;
  logic [SX_FN_W-1:0] result_fn;
  logic               owner_idle;

  assign check_valid = accept_o && !accept_direct_o && !(HMB && xfer_i.hmb);

  sx_dma_owner #(
      .SLOTS    (CFG.slots),
      .XFERS    (XFERS),
      .FUNCTIONS(FN)
  ) u_owner (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear_i            (table_clear),
      .cmd_valid_i        (own_cmd_valid_i),
      .cmd_slot_i         (own_cmd_slot_i),
      .cmd_fn_i           (own_cmd_fn_i),
      .cpl_valid_i        (own_cpl_valid_i),
      .cpl_slot_i         (own_cpl_slot_i),
      .mbx_enter_valid_i  (own_mbx_enter_valid_i),
      .mbx_enter_slot_i   (own_mbx_enter_slot_i),
      .mbx_enter_fn_i     (own_mbx_enter_fn_i),
      .mbx_answer_valid_i (own_mbx_answer_valid_i),
      .mbx_answer_slot_i  (own_mbx_answer_slot_i),
      .mbx_release_valid_i(own_mbx_release_valid_i),
      .mbx_release_slot_i (own_mbx_release_slot_i),
      .check_valid_i      (check_valid),
      .check_slot_i       (xfer_i.slot),
      .check_xid_i        (free_idx_i),
      .result_valid_o     (result_valid),
      .result_xid_o       (result_xid),
      .result_owned_o     (result_owned),
      .result_fn_o        (result_fn),
      .idle_o             (owner_idle)
  );

  // CHECK RESULT
  // With functions, a request whose function drains when its check ends is
  // answered as aborted without a walk, whether its slot is owned or not.
  // With one function the request was taken outside the drain, and an
  // unowned slot gives a protocol fault as before.
  logic             c1_note_q;  // a checked or HMB request, learning its function
  logic             c1_hmb_q;
  logic [XID_W-1:0] c1_xid_q;
  logic             c2_note_q;
  logic             c2_hmb_q;
  logic [XID_W-1:0] c2_xid_q;
  logic             result_drained;
  logic             result_queue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_note_q <= 1'b0;
      c1_hmb_q  <= 1'b0;
      c1_xid_q  <= '0;
      c2_note_q <= 1'b0;
      c2_hmb_q  <= 1'b0;
      c2_xid_q  <= '0;
    end else begin
      c1_note_q <= accept_o && !accept_direct_o;
      c1_hmb_q  <= HMB && xfer_i.hmb;
      c1_xid_q  <= free_idx_i;
      c2_note_q <= c1_note_q;
      c2_hmb_q  <= c1_hmb_q;
      c2_xid_q  <= c1_xid_q;
    end
  end

  assign result_drained = (FN > 1) && ctl_i.drain[result_fn];
  assign result_queue = result_valid && result_owned && !result_drained;

  // HMB accesses are the PF's, and take the same two cycles
  assign fn_valid_o = c2_note_q;
  assign fn_xid_o = c2_xid_q;
  assign fn_o = c2_hmb_q ? '0 : result_fn;
  assign check_busy_o = c1_note_q;

  // SEGMENT QUEUE
  logic             seg_q_valid;
  logic [XID_W-1:0] seg_q_xid;
  logic             seg_q_pop;
  logic             seg_q_abort;
  logic             unused_seg_q_ready;
  logic [  XID_W:0] unused_seg_q_count;

  sx_fifo #(
      .T    (logic [XID_W-1:0]),
      .DEPTH(XFERS)
  ) u_seg_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (result_queue),
      .in_ready_o (unused_seg_q_ready),
      .in_data_i  (result_xid),
      .out_valid_o(seg_q_valid),
      .out_ready_i(seg_q_pop),
      .out_data_o (seg_q_xid),
      .count_o    (unused_seg_q_count)
  );

  // SEGMENT REQUESTS
  // The queue head reads its context word when the splitter and the answer
  // leave the read port free. A request not yet offered to sx_prp is
  // answered as aborted in a drain, in the queue or in the request register.
  logic                 req_read_q;
  logic                 req_valid_q;
  logic [    XID_W-1:0] req_xid_q;
  logic [SX_SLOT_W-1:0] req_slot_q;
  logic [SX_XOFF_W-1:0] req_offset_q;
  logic [SX_XLEN_W-1:0] req_length_q;
  logic [SX_XLEN_W-1:0] req_total_q;
  logic                 req_offered_q;
  logic                 req_abort;

  assign head_xid_o = seg_q_xid;
  assign req_xid_o = req_xid_q;
  assign read_o = seg_q_valid && !head_drain_i && !req_valid_q && !req_read_q &&
      !seg_load_i && !answer_read_i;
  assign read_xid_o = seg_q_xid;
  assign seg_q_abort = seg_q_valid && head_drain_i;
  assign seg_q_pop = seg_q_abort || read_o;
  assign req_abort = req_valid_q && req_drain_i && !req_offered_q;
  assign seg_req_valid_o = req_valid_q && !req_abort;

  always_comb begin
    for (int x = 0; x < XFERS; x++) begin
      unowned_set_o[x] = result_valid && !result_drained && !result_owned &&
          (result_xid == XID_W'(x));
      direct_set_o[x] = (seg_q_abort && (seg_q_xid == XID_W'(x))) ||
          (req_abort && (req_xid_q == XID_W'(x))) ||
          (result_valid && !result_queue && (result_xid == XID_W'(x)));
    end
  end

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
      req_read_q    <= read_o;
      req_offered_q <= seg_req_valid_o && !seg_req_ready_i;
      if (read_o) begin
        req_xid_q <= seg_q_xid;
      end
      if ((seg_req_valid_o && seg_req_ready_i) || req_abort) begin
        req_valid_q <= 1'b0;
      end
      if (req_read_q) begin
        req_valid_q  <= 1'b1;
        req_slot_q   <= ctx_slot_i;
        req_offset_q <= ctx_offset_i;
        req_length_q <= ctx_length_i;
        req_total_q  <= ctx_total_i;
      end
    end
  end

  assign idle_o = owner_idle && !seg_q_valid && !req_read_q && !req_valid_q;

  logic unused_fields;
  assign unused_fields = ^{ctl_i.start, ctl_i.fetch, ctl_i.flush, ctl_i.flr, ctl_i.all, xfer_i.tag,
                           xfer_i.to_host, xfer_i.sram_addr, xfer_i.total, unused_seg_q_ready,
                           unused_seg_q_count};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_seg_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_req_valid_o && !seg_req_ready_i |=> seg_req_valid_o && $stable(
      seg_req_o
  ));

  a_hmb_req_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      hmb_req_valid_o |-> !protocol_o && !hmb_drain);

  a_fn_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> c2_note_q && !c2_hmb_q && (c2_xid_q == result_xid));
`endif

endmodule
