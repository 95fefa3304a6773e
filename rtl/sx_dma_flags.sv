// Transfer context flags: busy, split progress, abort and error state and open pieces.
module sx_dma_flags
  import sx_pkg::*;
#(
    parameter int unsigned XFERS     = 16,
    parameter int unsigned CNT_W     = 6,
    parameter int unsigned FUNCTIONS = SX_FN
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [FUNCTIONS-1:0] drain_i,

    // context allocation
    output logic                     free_valid_o,    // a context is free
    output logic [$clog2(XFERS)-1:0] free_idx_o,      // lowest free context
    input  logic                     accept_i,
    input  logic                     accept_direct_i, // answered without host access

    // function of a checked or HMB request, two cycles after it is taken
    input logic                     fn_valid_i,
    input logic [$clog2(XFERS)-1:0] fn_xid_i,
    input logic [      SX_FN_W-1:0] fn_i,

    // requests answered before they reach sx_prp
    input logic [XFERS-1:0] direct_set_i,
    input logic [XFERS-1:0] unowned_set_i,

    // segments
    input logic                     seg_take_i,
    input logic [$clog2(XFERS)-1:0] seg_xid_i,
    input logic                     seg_error_i,
    input logic                     seg_aborted_i,
    input logic                     seg_last_i,

    // pieces
    input logic                     take_i,
    input logic [$clog2(XFERS)-1:0] take_xid_i,
    input logic                     skip_i,
    input logic                     final_i,
    input logic                     hold_drop_i,
    input logic [$clog2(XFERS)-1:0] hold_xid_i,
    input logic                     wdone_i,
    input logic [$clog2(XFERS)-1:0] wdone_xid_i,
    input logic                     wdone_error_i,
    input logic                     data_b_i,
    input logic [$clog2(XFERS)-1:0] data_b_xid_i,
    input logic                     data_b_error_i,
    input logic                     data_b_drop_i,

    // answer
    input logic                     done_fire_i,
    input logic [$clog2(XFERS)-1:0] done_xid_i,

    output logic [        XFERS-1:0] busy_o,
    output logic [        XFERS-1:0] answerable_o,    // split and no piece open, or direct
    output logic [        XFERS-1:0] direct_o,
    output logic [        XFERS-1:0] aborted_o,
    output logic [        XFERS-1:0] host_err_o,
    output logic [        XFERS-1:0] ptr_err_o,
    output logic [        XFERS-1:0] split_done_o,
    // the drain of the function of two contexts
    input  logic [$clog2(XFERS)-1:0] look_a_xid_i,
    output logic                     look_a_drain_o,
    input  logic [$clog2(XFERS)-1:0] look_b_xid_i,
    output logic                     look_b_drain_o,

    // a context gets its function, a context with a function is answered
    output logic               fn_start_o,
    output logic [SX_FN_W-1:0] fn_start_fn_o,
    output logic               fn_end_o,
    output logic [SX_FN_W-1:0] fn_end_fn_o
);

  localparam int unsigned XID_W = $clog2(XFERS);

  logic [XFERS-1:0]              busy_q;
  logic [XFERS-1:0]              split_done_q;
  logic [XFERS-1:0]              direct_q;  // answered without host access
  logic [XFERS-1:0]              aborted_q;
  logic [XFERS-1:0]              host_err_q;
  logic [XFERS-1:0]              ptr_err_q;
  logic [XFERS-1:0][  CNT_W-1:0] pending_q;  // pieces taken and not finished
  logic [XFERS-1:0]              fn_known_q;
  logic [XFERS-1:0][SX_FN_W-1:0] fn_q;

  // A piece that ends in a global drain marks its transfer aborted. In the
  // drain of one function a wdone of that function does the same, because
  // sx_buf skips the SRAM write of a piece whose function drains. A host
  // write B keeps the outcome of its data, and a dropped piece reports itself.
  logic                          all_drain;
  logic [XFERS-1:0]              xfer_drain;
  assign all_drain = &drain_i;

  // FUNCTIONS
  // A context learns its function two cycles after it is taken, from the
  // check of its slot or as an HMB access. Direct answers of the intake
  // never learn one. The start and the end of each context with a function
  // go to the request counts of sx_dma_mux, so no compare per context is
  // needed.
  logic               fn_end;
  logic [SX_FN_W-1:0] fn_end_fn;

  assign fn_end = done_fire_i && fn_known_q[done_xid_i];
  assign fn_end_fn = fn_q[done_xid_i];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_known_q <= '0;
      fn_q       <= '0;
    end else begin
      for (int x = 0; x < XFERS; x++) begin
        if (accept_i && (free_idx_o == XID_W'(x))) begin
          fn_known_q[x] <= 1'b0;
        end
        if (fn_valid_i && (fn_xid_i == XID_W'(x))) begin
          fn_known_q[x] <= 1'b1;
          fn_q[x]       <= fn_i;
        end
      end
    end
  end

  assign fn_start_o    = fn_valid_i;
  assign fn_start_fn_o = fn_i;
  assign fn_end_o      = fn_end;
  assign fn_end_fn_o   = fn_end_fn;

  always_comb begin
    for (int x = 0; x < XFERS; x++) begin
      xfer_drain[x] = all_drain || (fn_known_q[x] && drain_i[fn_q[x]]);
    end
  end

  assign look_a_drain_o = fn_known_q[look_a_xid_i] && drain_i[fn_q[look_a_xid_i]];
  assign look_b_drain_o = fn_known_q[look_b_xid_i] && drain_i[fn_q[look_b_xid_i]];

  // FREE CONTEXT
  always_comb begin
    free_idx_o = '0;
    for (int x = XFERS - 1; x >= 0; x--) begin
      if (!busy_q[x]) free_idx_o = XID_W'(x);
    end
  end

  assign free_valid_o = !(&busy_q);

  // UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= '0;
      pending_q    <= '0;
      split_done_q <= '0;
      direct_q     <= '0;
      aborted_q    <= '0;
      host_err_q   <= '0;
      ptr_err_q    <= '0;
    end else begin
      for (int x = 0; x < XFERS; x++) begin
        // Pieces taken and finished this cycle
        pending_q[x] <= pending_q[x] + CNT_W'(take_i && (take_xid_i == XID_W'(x))) -
            CNT_W'(hold_drop_i && (hold_xid_i == XID_W'(x))) -
            CNT_W'(wdone_i && (wdone_xid_i == XID_W'(x))) -
            CNT_W'(data_b_i && (data_b_xid_i == XID_W'(x)));

        if (accept_i && (free_idx_o == XID_W'(x))) begin
          busy_q[x]       <= 1'b1;
          split_done_q[x] <= 1'b0;
          direct_q[x]     <= accept_direct_i;
          aborted_q[x]    <= 1'b0;
          host_err_q[x]   <= 1'b0;
          ptr_err_q[x]    <= 1'b0;
        end

        if (direct_set_i[x]) begin
          direct_q[x] <= 1'b1;
        end
        // A direct context takes no segment, so its pointer fault flag marks
        // a request for a slot that is not owned.
        if (unowned_set_i[x]) begin
          ptr_err_q[x] <= 1'b1;
        end

        // Segments
        if (seg_take_i && seg_error_i && (seg_xid_i == XID_W'(x))) begin
          split_done_q[x] <= 1'b1;
          ptr_err_q[x]    <= 1'b1;
        end else if (seg_take_i && seg_aborted_i && (seg_xid_i == XID_W'(x))) begin
          aborted_q[x] <= 1'b1;
          if (seg_last_i) begin
            split_done_q[x] <= 1'b1;
          end
        end
        if ((skip_i || final_i) && (take_xid_i == XID_W'(x))) begin
          if (skip_i) begin
            aborted_q[x] <= 1'b1;
          end
          if (final_i) begin
            split_done_q[x] <= 1'b1;
          end
        end

        // Finished pieces
        if ((hold_drop_i && (hold_xid_i == XID_W'(x))) ||
            (xfer_drain[x] && wdone_i && (wdone_xid_i == XID_W'(x))) ||
            (data_b_i && (data_b_drop_i || all_drain) && (data_b_xid_i == XID_W'(x)))) begin
          aborted_q[x] <= 1'b1;
        end
        if ((wdone_i && wdone_error_i && (wdone_xid_i == XID_W'(x))) ||
            (data_b_i && data_b_error_i && (data_b_xid_i == XID_W'(x)))) begin
          host_err_q[x] <= 1'b1;
        end

        // Answer
        if (done_fire_i && (done_xid_i == XID_W'(x))) begin
          busy_q[x] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int x = 0; x < XFERS; x++) begin
      answerable_o[x] = busy_q[x] && (direct_q[x] || (split_done_q[x] && (pending_q[x] == '0)));
    end
  end

  assign busy_o       = busy_q;
  assign direct_o     = direct_q;
  assign aborted_o    = aborted_q;
  assign host_err_o   = host_err_q;
  assign ptr_err_o    = ptr_err_q;
  assign split_done_o = split_done_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_accept_free :
  assert property (@(posedge clk) disable iff (!rst_n) accept_i |-> free_valid_o);

  a_seg_for_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_take_i |-> busy_q[seg_xid_i] && !direct_q[seg_xid_i] && !split_done_q[seg_xid_i]);

  a_wdone_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      wdone_i |-> busy_q[wdone_xid_i] && (pending_q[wdone_xid_i] != '0));

  a_data_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_b_i |-> busy_q[data_b_xid_i] && (pending_q[data_b_xid_i] != '0));

  // The write owner FIFO (32 entries) takes an rpiece only with room, and a
  // wpiece needs a free reorder slot, so no context has more than 32 open.
  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_i |-> pending_q[take_xid_i] < CNT_W'(32));

  a_unowned_unanswered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (unowned_set_i & ~(busy_q & ~direct_q & ~split_done_q)) == '0);

  a_fn_for_busy :
  assert property (@(posedge clk) disable iff (!rst_n) fn_valid_i |-> busy_q[fn_xid_i]);

  a_done_for_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done_fire_i |-> busy_q[done_xid_i]);
`endif

endmodule
