// CQ credits, admin CQ takes of parked commands and the per-SQ credit flags.
module sx_arb_credit
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic clk,
    input logic rst_n,
    input logic clear_i,

    // CQ set-up, already decoded from the admin load and cq_cfg
    input logic                cq_cfg_valid_i,
    input logic                cq_cfg_create_i,
    input logic [SX_QID_W-1:0] cq_cfg_qid_i,
    input logic [ SX_QIDX_W:0] cq_cfg_credit_i,

    // SQ set-up names the CQ whose flag the SQ copies
    input logic                sq_cfg_valid_i,
    input logic                sq_cfg_create_i,
    input logic [SX_QID_W-1:0] sq_cfg_qid_i,
    input logic [SX_QID_W-1:0] sq_cfg_cqid_i,

    input logic [CFG.io_queues:0][SX_QID_W-1:0] sq_cqid_i,

    // CQ of the pick in the batch stage
    input  logic                pick_valid_i,
    input  logic [SX_QID_W-1:0] pick_cqid_i,
    output logic [ SX_QIDX_W:0] pick_credit_o,
    input  logic                commit_i,
    input  logic [         3:0] commit_count_i,

    input logic       credit_valid_i,
    input sx_credit_t credit_i,
    input logic       park_return_i,

    input  logic park_take_valid_i,
    output logic park_take_ready_o,

    output logic [CFG.io_queues:0] sq_credit_ok_o,
    output logic                   busy_o
);

  localparam int unsigned QUEUES = CFG.io_queues + 1;
  localparam int unsigned QID_W = SX_QID_W;
  localparam int unsigned CREDIT_W = SX_QIDX_W + 1;
  localparam int unsigned TOUCH_LANES = 4;

  typedef logic [QID_W-1:0] qid_t;
  typedef logic [CREDIT_W-1:0] credit_t;

  // Credit read as a binary tree of 2:1 muxes on the queue number
  localparam int unsigned TREE = 2 ** QID_W;

  function automatic credit_t credit_read(input credit_t words[QUEUES], input qid_t qid);
    credit_t level[TREE];
    for (int i = 0; i < int'(TREE); i++) begin
      level[i] = (i < int'(QUEUES)) ? words[i] : '0;
    end
    for (int b = 0; b < int'(QID_W); b++) begin
      for (int i = 0; i < int'(TREE >> (b + 1)); i++) begin
        level[i] = qid[b] ? level[2*i+1] : level[2*i];
      end
    end
    return level[0];
  endfunction

  credit_t cq_credit_q  [QUEUES];
  credit_t nonzero_table[QUEUES];

  always_comb begin
    for (int q = 0; q < int'(QUEUES); q++) begin
      nonzero_table[q] = credit_t'(cq_credit_q[q] != '0);
    end
  end

  // RETURNS
  // Returns are registered first and added in the batch stage, so a count
  // is never seen as free before its owner has it back.
  logic       ret_credit_valid_q;
  sx_credit_t ret_credit_q;
  logic       ret_park_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_credit_valid_q <= 1'b0;
      ret_credit_q <= '0;
      ret_park_q <= 1'b0;
    end else if (clear_i) begin
      ret_credit_valid_q <= 1'b0;
      ret_park_q <= 1'b0;
    end else begin
      ret_credit_valid_q <= credit_valid_i && (32'(credit_i.cqid) < QUEUES);
      ret_credit_q <= credit_i;
      ret_park_q <= park_return_i;
    end
  end

  assign pick_credit_o = credit_read(cq_credit_q, pick_cqid_i);

  // ADMIN CQ TAKE
  // A take is granted from the registered credit only while no SQ 0 batch is
  // being checked, so a take and a grant never both spend the last entry.
  logic park_take;

  assign park_take_ready_o = !clear_i && !(cq_cfg_valid_i && cq_cfg_qid_i == '0) &&
      (cq_credit_q[0] != '0) && !(pick_valid_i && pick_cqid_i == '0);
  assign park_take = park_take_valid_i && park_take_ready_o;

  // CQ CREDIT
  // CQ 0 also gains an entry for each parked command and loses one for each
  // take, in the same write as its grants and head doorbell returns.
  credit_t grant_credit;
  credit_t grant_return;
  credit_t return_credit;
  credit_t admin_credit;
  logic return_same_cq;
  logic return_admin_cq;
  logic park_same_cq;

  assign return_same_cq = ret_credit_valid_q && (ret_credit_q.cqid == pick_cqid_i);
  assign return_admin_cq = ret_credit_valid_q && (ret_credit_q.cqid == '0);
  assign park_same_cq = ret_park_q && (pick_cqid_i == '0);
  assign grant_return = (return_same_cq ? credit_t'(ret_credit_q.count) : '0) +
      credit_t'(park_same_cq);
  assign grant_credit = pick_credit_o - credit_t'(commit_count_i) + grant_return;
  assign return_credit = credit_read(
      cq_credit_q, ret_credit_q.cqid
  ) + credit_t'(ret_credit_q.count);
  assign admin_credit = cq_credit_q[0] + (return_admin_cq ? credit_t'(ret_credit_q.count) : '0) +
      credit_t'(ret_park_q) - credit_t'(park_take);

  logic [QUEUES-1:0] cq_cfg_sel;
  logic [QUEUES-1:0] cq_grant_sel;
  logic [QUEUES-1:0] cq_return_sel;
  credit_t cq_cfg_value;

  assign cq_cfg_sel = sx_qid_decode(cq_cfg_qid_i, cq_cfg_valid_i);
  assign cq_grant_sel = sx_qid_decode(pick_cqid_i, commit_i);
  assign cq_return_sel = sx_qid_decode(ret_credit_q.cqid, ret_credit_valid_q);
  assign cq_cfg_value = (cq_cfg_create_i && !clear_i) ? cq_cfg_credit_i : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < int'(QUEUES); c++) begin
        cq_credit_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < int'(QUEUES); c++) begin
        if (clear_i || cq_cfg_sel[c]) begin
          cq_credit_q[c] <= cq_cfg_value;
        end else if (cq_grant_sel[c]) begin
          cq_credit_q[c] <= grant_credit;
        end else if (c == 0) begin
          cq_credit_q[c] <= admin_credit;
        end else if (cq_return_sel[c]) begin
          cq_credit_q[c] <= return_credit;
        end
      end
    end
  end

  // CREDIT FLAGS
  // A CQ whose credit changed is broadcast the next cycle to the flags of
  // its SQs. The flags only steer the pick, and the batch stage checks the
  // credit itself. A CQ is set up before its SQs, so its set-up needs no
  // broadcast.
  logic [TOUCH_LANES-1:0] touch_valid_q;
  qid_t                   touch_cqid_q  [TOUCH_LANES];
  logic [TOUCH_LANES-1:0] touch_nonzero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touch_valid_q <= '0;
      for (int lane = 0; lane < int'(TOUCH_LANES); lane++) begin
        touch_cqid_q[lane] <= '0;
      end
    end else begin
      touch_valid_q <= {ret_park_q || park_take, sq_cfg_valid_i && sq_cfg_create_i,
                        ret_credit_valid_q, commit_i} &
          {TOUCH_LANES{!clear_i}};
      touch_cqid_q[0] <= pick_cqid_i;
      touch_cqid_q[1] <= ret_credit_q.cqid;
      touch_cqid_q[2] <= sx_qid_clamp(sq_cfg_cqid_i);
      touch_cqid_q[3] <= '0;
    end
  end

  always_comb begin
    for (int lane = 0; lane < int'(TOUCH_LANES); lane++) begin
      touch_nonzero[lane] = credit_read(nonzero_table, touch_cqid_q[lane]) != '0;
    end
  end

  // Every lane that names a CQ reads the same credit, so the lanes that hit
  // an SQ are simply ORed.
  logic [QUEUES-1:0] touch_hit;
  logic [QUEUES-1:0] touch_value;
  logic [QUEUES-1:0] sq_cfg_sel;

  assign sq_cfg_sel = sx_qid_decode(sq_cfg_qid_i, sq_cfg_valid_i);

  always_comb begin
    for (int q = 0; q < int'(QUEUES); q++) begin
      touch_hit[q]   = 1'b0;
      touch_value[q] = 1'b0;
      for (int lane = 0; lane < int'(TOUCH_LANES); lane++) begin
        if (touch_valid_q[lane] && touch_cqid_q[lane] == sq_cqid_i[q]) begin
          touch_hit[q]   = 1'b1;
          touch_value[q] = touch_value[q] || touch_nonzero[lane];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_credit_ok_o <= '0;
    end else begin
      for (int q = 0; q < int'(QUEUES); q++) begin
        if (clear_i || sq_cfg_sel[q]) begin
          sq_credit_ok_o[q] <= 1'b0;
        end else if (touch_hit[q]) begin
          sq_credit_ok_o[q] <= touch_value[q];
        end
      end
    end
  end

  assign busy_o = ret_credit_valid_q || ret_park_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // Simulation copy of each CQ size for the credit bound
  credit_t cq_size_sim[QUEUES];

  always_ff @(posedge clk) begin
    if (cq_cfg_valid_i && cq_cfg_create_i) begin
      cq_size_sim[cq_cfg_qid_i] <= cq_cfg_credit_i;
    end
  end

  a_credit_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_i |-> credit_t'(commit_count_i) <= pick_credit_o);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_credit_valid_q && !cq_cfg_sel[ret_credit_q.cqid] |->
      return_credit <= cq_size_sim[ret_credit_q.cqid]);

  a_grant_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_i |-> grant_credit <= cq_size_sim[pick_cqid_i]);

  a_admin_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_park_q && !(commit_i && pick_cqid_i == '0) |-> admin_credit <= cq_size_sim[0]);

  a_take_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_take |-> cq_credit_q[0] != '0 && !(commit_i && pick_cqid_i == '0));
`endif

endmodule
