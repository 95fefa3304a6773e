// CQ credits, admin CQ takes of parked commands and the per-SQ credit flags.
module sx_arb_credit
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic             clk,
    input logic             rst_n,
    input logic [SX_FN-1:0] clear_i,
    input logic             clear_all_i, // every function at once

    // CQ set-up, and the admin CQ load of one function at its start
    input  logic                cq_cfg_valid_i,
    input  logic                cq_cfg_create_i,
    input  logic [ SX_FN_W-1:0] cq_cfg_fn_i,
    input  logic [SX_QID_W-1:0] cq_cfg_qid_i,
    input  logic [ SX_QIDX_W:0] cq_cfg_credit_i,
    output logic                cq_cfg_ready_o,   // no create waiting
    input  logic                start_valid_i,
    input  logic [ SX_FN_W-1:0] start_fn_i,
    input  logic [ SX_QIDX_W:0] start_credit_i,

    // an I/O SQ set-up copies the flag of its CQ
    input logic [CFG.io_queues+CFG.functions-1:0] sq_setup_i,
    input logic                                   sq_cfg_create_i,

    input logic [CFG.io_queues+CFG.functions-1:0][SX_QID_W-1:0] sq_cqid_i,
    input logic [CFG.io_queues+CFG.functions-1:0]               sq_clear_i,

    // credit read port, taken by a pick load only while port_busy_o is low
    output logic                port_busy_o,
    input  logic                load_valid_i,
    input  logic [SX_QID_W-1:0] load_cqid_i,

    // CQ of the pick in the batch stage
    input  logic                pick_valid_i,
    input  logic [ SX_FN_W-1:0] pick_fn_i,
    input  logic [SX_QID_W-1:0] pick_cqid_i,
    output logic [ SX_QIDX_W:0] pick_credit_o,
    input  logic                commit_i,
    input  logic [         3:0] commit_count_i,

    input logic       credit_valid_i,
    input sx_credit_t credit_i,

    // admin CQ entries of parked commands, both of function park_fn_i
    input  logic               park_return_i,
    input  logic [SX_FN_W-1:0] park_fn_i,
    input  logic               park_take_valid_i,
    output logic               park_take_ready_o,

    output logic [CFG.io_queues+CFG.functions-1:0] sq_credit_ok_o,
    input logic create_yield_i,  // a held-off pick goes before a create
    output logic create_wait_o,  // a create is kept off the credit port
    output logic busy_o
);

  localparam int unsigned QUEUES = CFG.io_queues + 1;
  localparam int unsigned IO_QUEUES = CFG.io_queues;
  localparam int unsigned FN = CFG.functions;
  localparam int unsigned SQS = IO_QUEUES + FN;
  localparam int unsigned RAM_AW = (IO_QUEUES > 1) ? $clog2(IO_QUEUES) : 1;
  localparam int unsigned QID_W = SX_QID_W;
  localparam int unsigned CREDIT_W = SX_QIDX_W + 1;
  // The word is padded to 16 bits where that brings the table to the
  // 1,024 bits of a macro, which costs less than the table in flops.
  localparam int unsigned WORD_W =
      (IO_QUEUES * CREDIT_W < 1024 && IO_QUEUES * 16 >= 1024) ? 16 : CREDIT_W;

  typedef logic [QID_W-1:0] qid_t;
  typedef logic [SX_FN_W-1:0] fn_t;
  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [RAM_AW-1:0] row_t;

  typedef enum logic [1:0] {
    OP_NONE,
    OP_RETURN,
    OP_CREATE
  } op_e;

  // Queue q is kept in row q modulo the depth, so the last queue takes the
  // row that queue 0 would have had, and no subtraction sits on the address.

  // RETURNS
  // Returns are registered first and added one stage later, so a count is
  // never seen as free before its owner has it back.
  logic       ret_credit_valid_q;
  sx_credit_t ret_credit_q;
  logic       ret_park_q;
  fn_t        ret_park_fn_q;
  logic       ret_io;

  function automatic logic clear_of(input fn_t fn);
    return (FN == 1) ? clear_i[0] : clear_i[fn];
  endfunction

  function automatic fn_t fn_index(input fn_t fn);
    return (FN == 1) ? '0 : fn;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_credit_valid_q <= 1'b0;
      ret_credit_q <= '0;
      ret_park_q <= 1'b0;
      ret_park_fn_q <= '0;
    end else if (clear_all_i) begin
      ret_credit_valid_q <= 1'b0;
      ret_park_q <= 1'b0;
    end else begin
      ret_credit_valid_q <= credit_valid_i && (32'(credit_i.cqid) < QUEUES);
      ret_credit_q <= credit_i;
      ret_park_q <= park_return_i;
      ret_park_fn_q <= fn_index(park_fn_i);
    end
  end

  assign ret_io = ret_credit_valid_q && ret_credit_q.cqid != '0;

  // PENDING CREATE
  // A CQ create writes its credit through the table's one write stage and
  // waits here while a return or a held-off pick holds the port. A waiting
  // create raises the BAR0 hold through create_wait_o, so the returns stop
  // within their fixed delay and it goes in within 8 cycles. The sender
  // keeps every CQ set-up back while one waits, because a second create would
  // overwrite it and a delete would overtake it.
  logic    create_pending_q;
  qid_t    create_cqid_q;
  credit_t create_value_q;
  logic    cq_io_cfg;
  logic    cq_io_create;
  logic    cq_io_delete;
  logic    take_create;

  assign cq_io_cfg = cq_cfg_valid_i && cq_cfg_qid_i != '0;
  assign cq_io_create = cq_io_cfg && cq_cfg_create_i;
  assign cq_io_delete = cq_io_cfg && !cq_cfg_create_i;
  assign take_create = create_pending_q && !ret_io && !create_yield_i;
  assign create_wait_o = create_pending_q && !take_create;
  assign port_busy_o = ret_io || take_create;
  assign cq_cfg_ready_o = !create_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      create_pending_q <= 1'b0;
      create_cqid_q <= '0;
      create_value_q <= '0;
    end else if (clear_all_i) begin
      create_pending_q <= 1'b0;
    end else begin
      if (cq_io_create) begin
        create_pending_q <= 1'b1;
        create_cqid_q <= cq_cfg_qid_i;
        create_value_q <= cq_cfg_credit_i;
      end else if (take_create) begin
        create_pending_q <= 1'b0;
      end
    end
  end

  // CREDIT TABLE
  // One read and one write a cycle. The read stage serves a return, then a
  // create, then a pick load, and the next stage writes.
  op_e                     op_q;
  qid_t                    op_cqid_q;
  credit_t                 op_value_q;
  credit_t                 table_word;
  credit_t                 stored_credit;
  logic    [IO_QUEUES-1:0] zero_q;  // credit reads as 0
  logic                    write_valid;
  qid_t                    write_cqid;
  credit_t                 write_value;
  logic                    last_valid_q;
  qid_t                    last_cqid_q;
  credit_t                 last_value_q;
  qid_t                    read_cqid;
  logic                    read_valid;
  logic    [   WORD_W-1:0] ram_rdata;

  always_comb begin
    read_valid = 1'b1;
    read_cqid  = load_cqid_i;
    if (ret_io) begin
      read_cqid = ret_credit_q.cqid;
    end else if (!load_valid_i) begin
      read_valid = 1'b0;
    end
  end

  sx_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(IO_QUEUES)
  ) u_credit (
      .clk    (clk),
      .we_i   (write_valid),
      .waddr_i(row_t'(write_cqid)),
      .wdata_i(WORD_W'(write_value)),
      .wmask_i('1),
      .re_i   (read_valid),
      .raddr_i(row_t'(read_cqid)),
      .rdata_o(ram_rdata)
  );

  assign table_word = credit_t'(ram_rdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= OP_NONE;
      op_cqid_q <= '0;
      op_value_q <= '0;
    end else begin
      op_q <= OP_NONE;
      if (clear_all_i) begin
        op_q <= OP_NONE;
      end else if (ret_io) begin
        op_q <= OP_RETURN;
        op_cqid_q <= ret_credit_q.cqid;
        op_value_q <= credit_t'(ret_credit_q.count);
      end else if (take_create) begin
        op_q <= OP_CREATE;
        op_cqid_q <= create_cqid_q;
        op_value_q <= create_value_q;
      end
    end
  end

  // Credit of the CQ in the write stage, as the table holds it now
  function automatic credit_t current(input qid_t cqid);
    credit_t value;
    value = zero_q[row_t'(cqid)] ? '0 : table_word;
    if (last_valid_q && last_cqid_q == cqid) begin
      value = last_value_q;
    end
    return value;
  endfunction

  assign stored_credit = current((op_q != OP_NONE) ? op_cqid_q : pick_cqid_i);

  always_comb begin
    write_valid = 1'b0;
    write_cqid  = op_cqid_q;
    write_value = stored_credit + op_value_q;
    unique case (op_q)
      OP_RETURN: write_valid = 1'b1;
      OP_CREATE: begin
        write_valid = 1'b1;
        write_value = op_value_q;
      end
      default: begin
        write_valid = commit_i && pick_cqid_i != '0;
        write_cqid  = pick_cqid_i;
        write_value = stored_credit - credit_t'(commit_count_i);
      end
    endcase
    if (clear_all_i || (cq_io_delete && cq_cfg_qid_i == write_cqid)) begin
      write_valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_cqid_q <= '0;
      last_value_q <= '0;
      zero_q <= '1;
    end else begin
      last_valid_q <= write_valid;
      last_cqid_q  <= write_cqid;
      last_value_q <= write_value;
      for (int c = 0; c < int'(IO_QUEUES); c++) begin
        if (clear_all_i || (cq_io_delete && row_t'(cq_cfg_qid_i) == row_t'(c))) begin
          zero_q[c] <= 1'b1;
        end else if (write_valid && row_t'(write_cqid) == row_t'(c)) begin
          zero_q[c] <= 1'b0;
        end
      end
    end
  end

  // ADMIN CQS
  // The admin CQ of each function serves its admin SQ only and stays in
  // flops with its takes and parked entries. A take is granted from the
  // registered credit only while no batch on that admin CQ is being
  // checked, so a take and a grant never both spend the last entry.
  credit_t [FN-1:0] admin_credit_q;
  credit_t [FN-1:0] admin_credit;
  logic    [FN-1:0] admin_load;
  credit_t          admin_load_value;
  fn_t              park_fn;
  fn_t              pick_fn;
  logic             park_take;

  assign park_fn = fn_index(park_fn_i);
  assign pick_fn = fn_index(pick_fn_i);

  // A CQ set-up of queue 0 from sx_adm, which it never sends, loads the
  // admin CQ of its function unless a start does.
  always_comb begin
    for (int f = 0; f < int'(FN); f++) begin
      admin_load[f] = (start_valid_i && fn_index(start_fn_i) == fn_t'(f)) ||
          (cq_cfg_valid_i && cq_cfg_qid_i == '0 && fn_index(cq_cfg_fn_i) == fn_t'(f));
    end
  end

  assign admin_load_value = start_valid_i ? start_credit_i : cq_cfg_create_i ? cq_cfg_credit_i : '0;
  assign park_take_ready_o = !clear_of(
      park_fn
  ) && !admin_load[park_fn] && (admin_credit_q[park_fn] != '0) &&
      !(pick_valid_i && pick_cqid_i == '0 && pick_fn == park_fn);
  assign park_take = park_take_valid_i && park_take_ready_o;

  // Parks and takes move a credit by one, and each function adds its own
  // step. Only one function gets a head doorbell return and only one a grant
  // in a cycle, so each of those is added once. The grant comes last,
  // because its batch is the latest signal.
  typedef logic signed [1:0] step_t;

  step_t   [FN-1:0] step;
  credit_t [FN-1:0] stepped;
  credit_t [FN-1:0] settled;  // all but the grant
  logic             return_admin;
  fn_t              return_fn;
  credit_t          returned;
  credit_t          granted;
  logic             grant_admin;

  assign return_admin = ret_credit_valid_q && ret_credit_q.cqid == '0;
  assign return_fn = fn_index(ret_credit_q.fn);
  assign grant_admin = commit_i && pick_cqid_i == '0;

  always_comb begin
    for (int f = 0; f < int'(FN); f++) begin
      step[f] = step_t'(ret_park_q && ret_park_fn_q == fn_t'(f)) -
          step_t'(park_take && park_fn == fn_t'(f));
      stepped[f] = admin_credit_q[f] + credit_t'(step[f]);
    end
  end

  assign returned = stepped[return_fn] + credit_t'(ret_credit_q.count);

  always_comb begin
    for (int f = 0; f < int'(FN); f++) begin
      settled[f] = (return_admin && return_fn == fn_t'(f)) ? returned : stepped[f];
    end
  end

  assign granted = settled[pick_fn] - credit_t'(commit_count_i);

  always_comb begin
    for (int f = 0; f < int'(FN); f++) begin
      admin_credit[f] = (grant_admin && pick_fn == fn_t'(f)) ? granted : settled[f];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_credit_q <= '0;
    end else begin
      for (int f = 0; f < int'(FN); f++) begin
        if (clear_of(fn_t'(f))) begin
          admin_credit_q[f] <= '0;
        end else if (admin_load[f]) begin
          admin_credit_q[f] <= admin_load_value;
        end else begin
          admin_credit_q[f] <= admin_credit[f];
        end
      end
    end
  end

  assign pick_credit_o = (pick_cqid_i == '0) ? admin_credit_q[pick_fn] : stored_credit;

  // CREDIT FLAGS
  // Every write of an I/O CQ, and every credit a batch check reads, is
  // broadcast the next cycle to the flags of its SQs. A new SQ starts with
  // its flag set, so its first pick reads the credit and a CQ without credit
  // clears the flag after one pick that is not granted. The flags only steer
  // the pick. SQs on CQ 0 follow the admin credit.
  logic           lane_valid_q;
  qid_t           lane_cqid_q;
  logic           lane_nonzero_q;
  logic [ FN-1:0] admin_nonzero_q;
  logic [SQS-1:0] io_flag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= 1'b0;
      lane_cqid_q <= '0;
      lane_nonzero_q <= 1'b0;
      admin_nonzero_q <= '0;
    end else begin
      lane_valid_q <= (write_valid || (op_q == OP_NONE && pick_valid_i && pick_cqid_i != '0)) &&
          !clear_all_i && !(cq_io_delete && cq_cfg_qid_i == write_cqid);
      lane_cqid_q <= write_cqid;
      lane_nonzero_q <= write_valid ? (write_value != '0) : (stored_credit != '0);
      for (int f = 0; f < int'(FN); f++) begin
        admin_nonzero_q[f] <= !clear_of(fn_t'(f)) && admin_credit_q[f] != '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_flag_q <= '0;
    end else begin
      for (int s = 0; s < int'(SQS); s++) begin
        if (sq_clear_i[s]) begin
          io_flag_q[s] <= 1'b0;
        end else if (sq_setup_i[s]) begin
          io_flag_q[s] <= sq_cfg_create_i;
        end else if (lane_valid_q && lane_cqid_q == sq_cqid_i[s]) begin
          io_flag_q[s] <= lane_nonzero_q;
        end
      end
    end
  end

  // An admin SQ follows the admin CQ of its function. sx_adm never puts an
  // I/O SQ on CQ 0, and one that was would follow the admin CQ of the PF.
  always_comb begin
    for (int s = 0; s < int'(SQS); s++) begin
      if (s > int'(IO_QUEUES)) begin
        sq_credit_ok_o[s] = admin_nonzero_q[s-int'(IO_QUEUES)];
      end else begin
        sq_credit_ok_o[s] = (sq_cqid_i[s] == '0) ? admin_nonzero_q[0] : io_flag_q[s];
      end
    end
  end

  assign busy_o = ret_credit_valid_q || ret_park_q || create_pending_q || (op_q != OP_NONE) ||
      lane_valid_q;

  logic unused_signals;
  assign unused_signals = ^{ram_rdata, read_cqid, cq_cfg_fn_i};

`ifndef SYNTHESIS
  // ASSERTIONS
  // Simulation copy of each CQ size for the credit bound
  credit_t cq_size_sim[QUEUES];

  always_ff @(posedge clk) begin
    if (cq_cfg_valid_i && cq_cfg_create_i) begin
      cq_size_sim[cq_cfg_qid_i] <= cq_cfg_credit_i;
    end
  end

  a_one_table_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_valid_i && port_busy_o));

  a_batch_stage_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(pick_valid_i && op_q != OP_NONE));

  a_create_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) cq_io_cfg |-> !create_pending_q);

  a_credit_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_i |-> credit_t'(commit_count_i) <= pick_credit_o);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> write_value <= cq_size_sim[write_cqid]);

  // Simulation copy of each admin CQ size
  credit_t admin_size_sim[FN];

  always_ff @(posedge clk) begin
    for (int f = 0; f < int'(FN); f++) begin
      if (admin_load[f]) begin
        admin_size_sim[f] <= admin_load_value;
      end
    end
  end

  for (genvar f = 0; f < FN; f++) begin : g_admin_bound
    a_admin_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_of(
        fn_t'(f)
    ) && !admin_load[f] |-> admin_credit[f] <= admin_size_sim[f]);
  end

  a_take_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_take |-> admin_credit_q[park_fn] != '0 &&
      !(commit_i && pick_cqid_i == '0 && pick_fn == park_fn));

  // Consecutive cycles a pending create has been kept off the credit port
  localparam int unsigned CREATE_WAIT_LIMIT = 7;

  int unsigned create_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      create_wait_q <= 0;
    end else begin
      create_wait_q <= create_wait_o ? create_wait_q + 1 : 0;
    end
  end

  a_create_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      create_wait_o |-> create_wait_q < CREATE_WAIT_LIMIT);
`endif

endmodule
