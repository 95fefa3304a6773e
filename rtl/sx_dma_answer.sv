// Transfer answers: context pick, status, slot error and HMB done.
module sx_dma_answer
  import sx_pkg::*;
#(
    parameter type         ftl_done_t = sx_ftl_done_t,
    parameter int unsigned XFERS      = 16
) (
    input logic clk,
    input logic rst_n,

    // context flags
    input logic [XFERS-1:0] answerable_i,
    input logic [XFERS-1:0] direct_i,
    input logic [XFERS-1:0] aborted_i,
    input logic [XFERS-1:0] host_err_i,
    input logic [XFERS-1:0] ptr_err_i,

    // context RAM read of the picked context
    input  logic                             seg_load_i,
    output logic                             read_o,
    output logic         [$clog2(XFERS)-1:0] xid_o,           // context being answered
    input  logic         [              7:0] ctx_tag_i,
    input  logic         [    SX_SLOT_W-1:0] ctx_slot_i,
    input  logic                             ctx_protocol_i,
    input  logic                             ctx_hmb_i,
    input  sx_slot_err_e                     ctx_ptr_kind_i,
    input  logic         [              7:0] ctx_ptr_sc_i,

    output logic      done_valid_o,
    input  logic      done_ready_i,
    output ftl_done_t done_o,
    output logic      done_fire_o,

    output logic         slot_err_valid_o,
    output sx_slot_err_t slot_err_o,
    output logic         hmb_done_o,
    output logic         ev_valid_o,
    output sx_event_t    ev_o,
    output logic         idle_o
);

  localparam int unsigned XID_W = $clog2(XFERS);

  // PICK
  // A picked context reads its tag and slot from the context RAM, and the
  // answer leaves the cycle after the read.
  logic            [XFERS-1:0] answer_req;
  logic            [XFERS-1:0] unused_answer_gnt;
  logic            [XID_W-1:0] answer_idx;
  logic                        answer_pick;
  logic                        answer_busy;
  logic                        answer_wait_q;
  logic                        answer_read_q;
  logic            [XID_W-1:0] answer_xid_q;
  sx_xfer_status_e             answer_status;
  logic                        done_hmb_q;

  assign answer_busy = answer_wait_q || answer_read_q || done_valid_o;
  assign answer_req  = answer_busy ? '0 : answerable_i;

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

  assign read_o = answer_wait_q && !seg_load_i;
  assign xid_o  = answer_xid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_wait_q <= 1'b0;
      answer_read_q <= 1'b0;
      answer_xid_q  <= '0;
    end else begin
      answer_read_q <= read_o;
      if (read_o) begin
        answer_wait_q <= 1'b0;
      end
      if (answer_pick) begin
        answer_wait_q <= 1'b1;
        answer_xid_q  <= answer_idx;
      end
    end
  end

  // STATUS
  // A direct answer is a protocol fault when intake found one or its slot
  // was not owned (pointer fault flag of a direct context).
  logic fault;
  assign fault = ctx_protocol_i || ptr_err_i[answer_xid_q];

  always_comb begin
    if (direct_i[answer_xid_q]) begin
      answer_status = fault ? SX_XFER_PROTOCOL : SX_XFER_ABORTED;
    end else if (aborted_i[answer_xid_q]) begin
      answer_status = SX_XFER_ABORTED;
    end else if (ptr_err_i[answer_xid_q] && (ctx_ptr_kind_i == SX_SERR_DATA)) begin
      answer_status = SX_XFER_HOST_ERR;  // host error on a list or descriptor read
    end else if (ptr_err_i[answer_xid_q] && ctx_hmb_i) begin
      answer_status = SX_XFER_PROTOCOL;  // HMB fault, reported by sx_hmb
    end else if (ptr_err_i[answer_xid_q]) begin
      answer_status = SX_XFER_PTR_ERR;
    end else if (host_err_i[answer_xid_q]) begin
      answer_status = SX_XFER_HOST_ERR;
    end else begin
      answer_status = SX_XFER_OK;
    end
  end

  assign done_fire_o = done_valid_o && done_ready_i;

  // ANSWER AND SLOT ERROR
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
      hmb_done_o <= done_fire_o && done_hmb_q;
      if (done_fire_o) begin
        done_valid_o <= 1'b0;
      end
      if (answer_read_q) begin
        done_valid_o <= 1'b1;
        done_o.tag <= ctx_tag_i;
        done_o.slot <= ctx_slot_i;
        done_o.status <= answer_status;
        slot_err_o.slot <= ctx_slot_i;
        done_hmb_q <= ctx_hmb_i && !direct_i[answer_xid_q];
        if (ctx_hmb_i) begin
          slot_err_valid_o <= 1'b0;
        end else if (answer_status == SX_XFER_PTR_ERR) begin
          slot_err_valid_o <= 1'b1;
          slot_err_o.kind  <= ctx_ptr_kind_i;
          slot_err_o.sc    <= ctx_ptr_sc_i;
        end else if (answer_status == SX_XFER_HOST_ERR) begin
          slot_err_valid_o <= 1'b1;
          slot_err_o.kind  <= SX_SERR_DATA;
          slot_err_o.sc    <= SX_SC_DATA_XFER_ERROR;
        end else if (answer_status == SX_XFER_ABORTED && !direct_i[answer_xid_q]) begin
          slot_err_valid_o <= 1'b1;
          slot_err_o.kind  <= SX_SERR_CODE;
          slot_err_o.sc    <= SX_SC_ABORT_SQ_DELETED;
        end
      end
    end
  end

  // EVENTS
  // A request answered as a protocol fault without a walk raises its event
  // with the answer, so at most one event leaves a cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_o <= 1'b0;
      ev_o <= '0;
    end else begin
      ev_valid_o <= answer_read_q && direct_i[answer_xid_q] && fault;
      if (answer_read_q) begin
        // Every field is written here, so none is left to the reset alone
        ev_o <= '0;
        ev_o.code <= SX_EV_FTL_PROTOCOL;
        ev_o.info <= {ctx_tag_i, 8'(ctx_slot_i)};
      end
    end
  end

  assign idle_o = !answer_wait_q && !answer_read_q && !slot_err_valid_o && !hmb_done_o &&
      !ev_valid_o;

  logic unused_gnt;
  assign unused_gnt = ^unused_answer_gnt;

`ifndef SYNTHESIS
  // ASSERTIONS
  int unsigned picked_q;
  int unsigned answered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked_q   <= 0;
      answered_q <= 0;
    end else begin
      picked_q   <= picked_q + 32'(answer_pick);
      answered_q <= answered_q + 32'(done_fire_o);
    end
  end

  a_one_answer_per_pick :
  assert property (@(posedge clk) disable iff (!rst_n) answered_q + 32'(done_valid_o) <= picked_q);

  a_answer_answerable :
  assert property (@(posedge clk) disable iff (!rst_n) answer_pick |-> answerable_i[answer_idx]);

  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ));

  // A pointer fault carries a code firmware chose (CFG_SGL), which may equal
  // any of the fixed codes, so the checks key on the answer and not the code.
  logic aborted_answer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_answer_q <= 1'b0;
    end else begin
      aborted_answer_q <= answer_read_q && (answer_status == SX_XFER_ABORTED) &&
          !direct_i[answer_xid_q] && !ctx_hmb_i;
    end
  end

  a_aborted_slot_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      aborted_answer_q |-> slot_err_valid_o && (slot_err_o.kind == SX_SERR_CODE) &&
      (slot_err_o.sc == SX_SC_ABORT_SQ_DELETED));

  a_slot_error_with_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_err_valid_o |-> done_valid_o && (done_o.slot == slot_err_o.slot) &&
      (done_o.status inside {SX_XFER_PTR_ERR, SX_XFER_HOST_ERR, SX_XFER_ABORTED}));
`endif

endmodule
