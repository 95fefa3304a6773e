// Request intake of the PRP walker: context choice, table read and command length.
module sx_prp_load
  import sx_pkg::*;
#(
    parameter sx_cfg_t     CFG      = SX_CFG,
    parameter int unsigned CONTEXTS = 4,
    parameter int unsigned POS_W    = SX_XLEN_W + 1,
    parameter int unsigned IDX_W    = POS_W - 12
) (
    input logic       clk,
    input logic       rst_n,
    input sx_ctl_t    ctl_i,
    input sx_fw_cfg_t fw_cfg_i,
    input sx_sq_del_t sq_del_i,

    input  logic        seg_req_valid_i,
    output logic        seg_req_ready_o,
    input  sx_seg_req_t seg_req_i,

    input logic                 slot_free_valid_i,
    input logic [SX_SLOT_W-1:0] slot_free_i,

    input  logic [CONTEXTS-1:0] ctx_free_i,
    output logic [CONTEXTS-1:0] alloc_o,
    output logic                accept_o,

    output logic                          tbl_req_valid_o,
    input  logic                          tbl_req_ready_i,
    output logic          [SX_SLOT_W-1:0] tbl_req_slot_o,
    input  logic                          tbl_rsp_valid_i,
    input  sx_cmd_entry_t                 tbl_rsp_i,

    output logic                                load_valid_o,
    output logic         [$clog2(CONTEXTS)-1:0] load_ctx_o,
    output logic                                load_keep_o,       // list position still valid
    output logic                                load_sgl_o,
    output logic                                load_from_host_o,
    output logic                                load_abort_o,      // SQ being deleted
    output logic         [        SX_QID_W-1:0] load_sqid_o,
    output logic         [         SX_FN_W-1:0] load_fn_o,
    output logic         [           IDX_W-1:0] load_nlist_o,
    output logic         [           POS_W-1:0] load_pos_o,
    output sx_slot_err_e                        load_err_o,
    output logic         [                 7:0] load_sc_o,

    // The context's DPTR copy is compared and rewritten when its table
    // answer arrives. Offset and length of its request are held in sx_prp.
    output logic [$clog2(CONTEXTS)-1:0] rsp_ctx_o,
    input  logic [       SX_DPTR_W-1:0] rsp_kept_dptr_i,
    input  logic [       SX_XOFF_W-1:0] t2_offset_i,
    input  logic [       SX_XLEN_W-1:0] t2_length_i,

    output logic busy_o
);

  localparam int unsigned CTX_W = $clog2(CONTEXTS);
  localparam int unsigned COUNT_W = $clog2(CONTEXTS + 1);
  localparam int unsigned WIDE_W = 48;
  localparam int unsigned LEN_W = $clog2(CFG.mdts_bytes) + 1;

  // REQUEST FIELDS
  logic [SX_SLOT_W-1:0] slot_q [CONTEXTS];
  logic [SX_XLEN_W-1:0] total_q[CONTEXTS];

  // Command each context served last. With the DPTR copy kept in sx_prp this
  // decides whether its list position may be reused.
  typedef struct packed {
    logic [15:0]         cid;
    logic [SX_FN_W-1:0]  fn;
    logic [SX_QID_W-1:0] sqid;
    logic                sgl;
    logic                from_host;
    logic [IDX_W-1:0]    nlist;
  } shape_t;

  logic sig_valid_q[CONTEXTS];
  logic [SX_SLOT_W-1:0] sig_slot_q[CONTEXTS];
  shape_t sig_shape_q[CONTEXTS];

  // REQUEST ACCEPT
  // A request goes to a free context that last served the same slot, so the
  // list position can be reused, and otherwise to the next free one in turn.
  logic [CONTEXTS-1:0] slot_match;
  logic [CONTEXTS-1:0] slot_pick;
  logic [CONTEXTS-1:0] free_gnt;
  logic [CTX_W-1:0] free_gnt_idx;
  logic free_gnt_valid;
  logic [CTX_W-1:0] alloc_idx;
  logic req_accept;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      slot_match[c] = ctx_free_i[c] && sig_valid_q[c] && (sig_slot_q[c] == seg_req_i.slot);
    end
  end

  assign slot_pick = slot_match & ~(slot_match - 1'b1);
  assign alloc_o = (|slot_match) ? slot_pick : free_gnt;
  assign seg_req_ready_o = |ctx_free_i;
  assign req_accept = seg_req_valid_i && seg_req_ready_o;

  always_comb begin
    alloc_idx = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (alloc_o[c]) begin
        alloc_idx = alloc_idx | CTX_W'(c);
      end
    end
  end

  sx_rr_arb #(
      .N(CONTEXTS)
  ) u_alloc_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (ctx_free_i),
      .advance_i  (req_accept && !(|slot_match)),
      .gnt_o      (free_gnt),
      .gnt_idx_o  (free_gnt_idx),
      .gnt_valid_o(free_gnt_valid)
  );

  // TABLE READ
  logic [  CTX_W-1:0] pend_ctx;
  logic [  CTX_W-1:0] rsp_ctx;
  logic               unused_pend_ready;
  logic               unused_wait_ready;
  logic               unused_wait_valid;
  logic [COUNT_W-1:0] unused_pend_count;
  logic [COUNT_W-1:0] unused_wait_count;

  sx_fifo #(
      .T    (logic [CTX_W-1:0]),
      .DEPTH(CONTEXTS)
  ) u_tbl_pend (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (req_accept),
      .in_ready_o (unused_pend_ready),
      .in_data_i  (alloc_idx),
      .out_valid_o(tbl_req_valid_o),
      .out_ready_i(tbl_req_ready_i),
      .out_data_o (pend_ctx),
      .count_o    (unused_pend_count)
  );

  assign tbl_req_slot_o = slot_q[pend_ctx];

  sx_fifo #(
      .T    (logic [CTX_W-1:0]),
      .DEPTH(CONTEXTS)
  ) u_tbl_wait (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (tbl_req_valid_o && tbl_req_ready_i),
      .in_ready_o (unused_wait_ready),
      .in_data_i  (pend_ctx),
      .out_valid_o(unused_wait_valid),
      .out_ready_i(tbl_rsp_valid_i),
      .out_data_o (rsp_ctx),
      .count_o    (unused_wait_count)
  );

  // Stage T2: data length of the command
  // The table answer is a register in sx_cmd, so it is used in its valid cycle.
  logic [      16:0] rsp_blocks;
  logic [       4:0] rsp_shift;
  logic [WIDE_W-1:0] rsp_wide_len;
  logic [ LEN_W-1:0] rsp_len;

  assign rsp_blocks = {1'b0, tbl_rsp_i.nlb} + 17'd1;
  assign rsp_shift  = {1'b0, fw_cfg_i.ns[tbl_rsp_i.ns].lbads} + 5'd9;

  always_comb begin
    case (tbl_rsp_i.opclass)
      SX_OP_READ, SX_OP_WRITE: rsp_wide_len = WIDE_W'(rsp_blocks) << rsp_shift;
      SX_OP_DSM: rsp_wide_len = WIDE_W'({1'b0, tbl_rsp_i.nlb[7:0]} + 9'd1) << 4;
      SX_OP_ADMIN: rsp_wide_len = WIDE_W'(total_q[rsp_ctx]);
      default: rsp_wide_len = '0;
    endcase
    rsp_len = (|rsp_wide_len[WIDE_W-1:LEN_W]) ? '1 : rsp_wide_len[LEN_W-1:0];
  end

  typedef struct packed {
    logic [15:0]         cid;
    logic [SX_FN_W-1:0]  fn;
    logic [SX_QID_W-1:0] sqid;
    sx_opclass_e         opclass;
    logic [1:0]          psdt;
    logic [9:0]          prp1_offset;  // PRP1 bits 11:2
    logic                same_dptr;    // equal to the context's last DPTR
    logic [LEN_W-1:0]    len;
  } command_t;

  logic                 t2_valid_q;
  logic     [CTX_W-1:0] t2_ctx_q;
  command_t             t2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_valid_q <= 1'b0;
      t2_ctx_q   <= '0;
      t2_q       <= '0;
    end else begin
      t2_valid_q <= tbl_rsp_valid_i;
      if (tbl_rsp_valid_i) begin
        t2_ctx_q         <= rsp_ctx;
        t2_q.cid         <= tbl_rsp_i.cid;
        t2_q.fn          <= tbl_rsp_i.fn;
        t2_q.sqid        <= tbl_rsp_i.sqid;
        t2_q.opclass     <= tbl_rsp_i.opclass;
        t2_q.psdt        <= tbl_rsp_i.psdt;
        t2_q.prp1_offset <= tbl_rsp_i.dptr[9:0];
        t2_q.same_dptr   <= (rsp_kept_dptr_i == tbl_rsp_i.dptr);
        t2_q.len         <= rsp_len;
      end
    end
  end

  // Stage T3: page count, start position, request checks and reuse
  logic                       t2_sgl;
  logic                       t2_from_host;
  logic                       t2_abort;
  logic         [       11:0] t2_prp1_offset;
  logic         [  POS_W-1:0] t2_span_last;
  logic         [  POS_W-1:0] t2_start_pos;
  logic         [  IDX_W-1:0] t2_nlist;
  logic         [SX_XLEN_W:0] t2_end;
  logic                       t2_out_of_range;
  sx_slot_err_e               t2_err;
  logic         [        7:0] t2_err_sc;
  shape_t                     t2_shape;
  logic                       t2_keep;

  assign t2_sgl = CFG.sgl_enable && (t2_q.psdt == 2'b01) && (t2_q.opclass != SX_OP_ADMIN);
  assign t2_from_host = (t2_q.opclass == SX_OP_WRITE) || (t2_q.opclass == SX_OP_DSM);
  assign t2_abort = sq_del_i.active && (t2_q.sqid == sq_del_i.sqid);
  assign t2_prp1_offset = t2_sgl ? 12'h000 : {t2_q.prp1_offset, 2'b00};
  assign t2_span_last = POS_W'(t2_prp1_offset) + POS_W'(t2_q.len) - 1'b1;
  assign t2_nlist = t2_span_last[POS_W-1:12];
  assign t2_start_pos = POS_W'(t2_prp1_offset) + POS_W'(t2_offset_i);
  assign t2_end = (SX_XLEN_W + 1)'(t2_offset_i) + (SX_XLEN_W + 1)'(t2_length_i);
  assign t2_out_of_range = (t2_length_i == '0) || (t2_end > {1'b0, t2_q.len});

  always_comb begin
    t2_shape.cid       = t2_q.cid;
    t2_shape.fn        = t2_q.fn;
    t2_shape.sqid      = t2_q.sqid;
    t2_shape.sgl       = t2_sgl;
    t2_shape.from_host = t2_from_host;
    t2_shape.nlist     = t2_nlist;
  end

  // A slot returned by sx_cpl has already cleared sig_valid. The DPTR and
  // shape compare also drops the position when a request for a slot the FTL
  // does not own brought in an old command.
  assign rsp_ctx_o = rsp_ctx;
  assign t2_keep = sig_valid_q[t2_ctx_q] && (sig_slot_q[t2_ctx_q] == slot_q[t2_ctx_q]) &&
      (sig_shape_q[t2_ctx_q] == t2_shape) && t2_q.same_dptr;

  // Admin slots keep PRPs in the table whatever their PSDT. A range outside
  // the command data is a Data Transfer Error.
  always_comb begin
    t2_err = SX_SERR_NONE;
    t2_err_sc = SX_SC_SUCCESS;
    if ((t2_q.psdt != 2'b00) && !t2_sgl) begin
      t2_err = SX_SERR_CODE;
      t2_err_sc = SX_SC_SGL_TYPE_INVALID;
    end else if (t2_out_of_range) begin
      t2_err = SX_SERR_DATA;
      t2_err_sc = SX_SC_DATA_XFER_ERROR;
    end
  end

  assign accept_o = req_accept;

  // REQUEST AND SIGNATURE STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        slot_q[c]      <= '0;
        total_q[c]     <= '0;
        sig_valid_q[c] <= 1'b0;
        sig_slot_q[c]  <= '0;
        sig_shape_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (req_accept && alloc_o[c]) begin
          slot_q[c]  <= seg_req_i.slot;
          total_q[c] <= seg_req_i.total;
        end

        if (t2_valid_q && (t2_ctx_q == CTX_W'(c))) begin
          sig_valid_q[c] <= 1'b1;
          sig_slot_q[c]  <= slot_q[c];
          sig_shape_q[c] <= t2_shape;
        end

        // A freed slot can come back with a rewritten list behind the same
        // pointers. A clear of any function drops every kept position.
        if ((|ctl_i.clear) || (slot_free_valid_i && (sig_slot_q[c] == slot_free_i))) begin
          sig_valid_q[c] <= 1'b0;
        end
      end
    end
  end

  // T3 RESULT
  // The context registers in sx_prp, sx_prp_list and sx_prp_lines take it
  // directly, so it is not registered here as well.
  assign load_valid_o = t2_valid_q;
  assign load_ctx_o = t2_ctx_q;
  assign load_keep_o = t2_keep;
  assign load_sgl_o = t2_sgl;
  assign load_from_host_o = t2_from_host;
  assign load_abort_o = t2_abort;
  assign load_sqid_o = t2_q.sqid;
  assign load_fn_o = t2_q.fn;
  assign load_nlist_o = t2_nlist;
  assign load_pos_o = t2_start_pos;
  assign load_err_o = t2_err;
  assign load_sc_o = t2_err_sc;

  assign busy_o = tbl_req_valid_o || unused_wait_valid || t2_valid_q;

  logic unused_fields;
  assign unused_fields = ^{ctl_i.start, ctl_i.fetch, ctl_i.flush, ctl_i.flr, ctl_i.run, ctl_i.drain,
                           ctl_i.all, fw_cfg_i, free_gnt_idx,
                           free_gnt_valid, t2_span_last[11:0], unused_pend_ready,
                           unused_wait_ready, unused_pend_count, unused_wait_count,
                           tbl_rsp_i.attr, tbl_rsp_i.slba, seg_req_i.xid, seg_req_i.offset,
                           seg_req_i.length};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_table_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp_valid_i |-> unused_wait_valid);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) accept_o |-> $onehot(
      alloc_o
  ) && ((alloc_o & ~ctx_free_i) == '0));
`endif

endmodule
