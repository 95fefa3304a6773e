// Function round robin and the round robin or weighted round robin pick of the next SQ to fetch.
module sx_arb_pick
  import sx_pkg::*;
#(
    parameter int unsigned SQS       = 65,  // PF admin SQ, I/O SQs, then the VF admin SQs
    parameter int unsigned IO_QUEUES = 64,
    parameter int unsigned FN        = 1,
    parameter int unsigned FN_W      = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [SQS-1:0] clear_i,    // the function of the SQ is cleared
    input logic [ FN-1:0] fn_clear_i,

    input logic [FN-1:0]      wrr_i,
    input logic [FN-1:0][7:0] weight_high_i,
    input logic [FN-1:0][7:0] weight_medium_i,
    input logic [FN-1:0][7:0] weight_low_i,

    input logic [SQS-1:0]           request_i,
    input logic [SQS-1:0][     1:0] prio_i,
    input logic [SQS-1:0][FN_W-1:0] fn_i,

    input  logic                   advance_i,
    output logic                   pick_valid_o,
    output logic [$clog2(SQS)-1:0] pick_index_o,
    output logic [        SQS-1:0] pick_onehot_o,
    output logic [            1:0] pick_class_o,   // weighted class, 0 for no weight
    output logic [       FN_W-1:0] pick_fn_o,

    // pick waiting in the batch stage, and its grant
    input logic                   held_valid_i,
    input logic [$clog2(SQS)-1:0] held_index_i,
    input logic                   commit_i,
    input logic                   retry_i        // held pick dropped without a grant
);

  localparam int unsigned IDX_W = $clog2(SQS);
  localparam int unsigned LANES = 4;  // round robin or urgent, high, medium, low
  localparam int unsigned WEIGHT_W = 9;

  localparam logic [1:0] URGENT = 2'd0;

  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [FN_W-1:0] fn_t;
  typedef logic [IDX_W-1:0] index_t;

  // Admin SQ of function f: index 0 for the PF, IO_QUEUES + f for a VF
  function automatic logic is_admin(input int s);
    return s == 0 || s > int'(IO_QUEUES);
  endfunction

  function automatic index_t admin_index(input fn_t fn);
    return (fn == '0) ? '0 : index_t'(IO_QUEUES) + index_t'(fn);
  endfunction

  // Log-depth prefix OR, bit i is the OR of bits 0 to i
  function automatic logic [SQS-1:0] prefix_or(input logic [SQS-1:0] bits);
    logic [SQS-1:0] result;
    result = bits;
    for (int shift = 1; shift < int'(SQS); shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // FUNCTION LEVEL
  // The function in turn is chosen one cycle ahead from the requests of
  // that cycle, so the within-function pick starts from a register and adds
  // no stage. A chosen function whose SQs stopped requesting meanwhile
  // leaves the within pick empty, and the same search then runs over every
  // request instead (the plain pick).
  fn_t            chosen;
  logic           chosen_valid;
  logic [SQS-1:0] member;
  logic [SQS-1:0] fn_request;
  logic           use_plain;
  logic           held_within_q;
  fn_t            held_fn_q;

  always_comb begin
    for (int s = 0; s < int'(SQS); s++) begin
      member[s] = (fn_i[s] == chosen);
    end
  end

  assign fn_request = request_i & member & {SQS{chosen_valid}};

  if (FN > 1) begin : g_levels
    fn_t                    fn_next_q;  // first function in turn
    fn_t                    chosen_q;
    logic                   chosen_valid_q;
    logic [ FN-1:0]         eligible;

    // Each request is steered to its function one bit of the function
    // number at a time, so the steering of one SQ costs 2 * (FN - 1) gates.
    logic [SQS-1:0][FN-1:0] steered;

    always_comb begin
      for (int s = 0; s < int'(SQS); s++) begin
        steered[s] = '0;
        steered[s][0] = request_i[s];
        for (int b = FN_W - 1; b >= 0; b--) begin
          for (int f = 0; f < int'(FN); f++) begin
            if (f % (2 ** (b + 1)) == 0) begin
              steered[s][f+2**b] = steered[s][f] && fn_i[s][b];
              steered[s][f] = steered[s][f] && !fn_i[s][b];
            end
          end
        end
      end
      eligible = '0;
      for (int s = 0; s < int'(SQS); s++) begin
        eligible = eligible | steered[s];
      end
    end

    // First eligible function at or after start, in cyclic order
    function automatic fn_t first_from(input logic [FN-1:0] bits, input fn_t start);
      logic [2*FN-1:0] rotated;
      fn_t step;
      rotated = {bits, bits} >> start;
      step = '0;
      for (int k = int'(FN) - 1; k >= 0; k--) begin
        if (rotated[k]) begin
          step = fn_t'(k);
        end
      end
      return start + step;
    endfunction

    // A within pick moves the turn past its function when it is loaded, and
    // one dropped without a grant gives the turn back. A plain pick leaves
    // the turn alone.
    fn_t after_advance;
    fn_t after_retry;
    fn_t after_stay;

    assign after_advance = chosen_q + 1'b1;
    assign after_retry   = held_fn_q;
    assign after_stay    = fn_next_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fn_next_q <= '0;
        chosen_q <= '0;
        chosen_valid_q <= 1'b0;
      end else begin
        chosen_valid_q <= |eligible;
        if (advance_i && !use_plain) begin
          fn_next_q <= after_advance;
          chosen_q  <= first_from(eligible, after_advance);
        end else if (retry_i && held_within_q) begin
          fn_next_q <= after_retry;
          chosen_q  <= first_from(eligible, after_retry);
        end else begin
          chosen_q <= first_from(eligible, after_stay);
        end
      end
    end

    assign chosen = chosen_q;
    assign chosen_valid = chosen_valid_q;
  end else begin : g_one_function
    assign chosen = '0;
    assign chosen_valid = 1'b1;

    logic unused_held;
    assign unused_held = held_within_q;
  end

  // CLASS REQUESTS
  // Lane 0 takes every SQ of the function under round robin and its urgent
  // class under weighted round robin. The admin SQ bypasses the lanes under
  // weighted round robin. Every SQ is in one lane at most.
  logic                        wrr;
  index_t                      admin_sq;
  logic   [LANES-1:0][SQS-1:0] in_lane;
  logic   [LANES-1:0][SQS-1:0] lane_request;
  logic   [LANES-1:0]          lane_any;

  assign wrr = wrr_i[chosen];
  assign admin_sq = admin_index(chosen);

  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      for (int s = 0; s < int'(SQS); s++) begin
        if (!wrr) begin
          in_lane[lane][s] = (lane == 0);
        end else begin
          in_lane[lane][s] = !is_admin(s) && (prio_i[s] == 2'(lane));
        end
        lane_request[lane][s] = fn_request[s] && in_lane[lane][s];
      end
      lane_any[lane] = |lane_request[lane];
    end
  end

  // TURN MASK
  // Bit s is set while SQ s is at or above the next SQ in turn of its own
  // lane and function, so one vector holds the turns of all of them. Only
  // the chosen lane of the chosen function is searched, once the class is
  // known. A pick moves its lane past itself when it is loaded, and a held
  // pick dropped without a grant puts the bits it moved back on its own SQ,
  // so it keeps its turn.
  logic   [SQS-1:0] turn_q;
  logic   [SQS-1:0] moved_q;  // bits the held pick moved
  logic   [SQS-1:0] chosen_request;
  logic   [SQS-1:0] chosen_masked;
  logic   [SQS-1:0] masked_prefix;
  logic   [SQS-1:0] request_prefix;
  logic   [SQS-1:0] pick_prefix;
  logic   [SQS-1:0] pick_grant;
  logic   [SQS-1:0] pick_next;  // SQs above the pick
  index_t           lane_index;
  logic   [SQS-1:0] advance_bits;
  logic   [SQS-1:0] held_turn;
  logic   [    1:0] search_lane;

  assign chosen_request = use_plain ? request_i : lane_request[search_lane];
  assign chosen_masked = chosen_request & turn_q;
  assign masked_prefix = prefix_or(chosen_masked);
  assign request_prefix = prefix_or(chosen_request);
  assign pick_prefix = masked_prefix[SQS-1] ? masked_prefix : request_prefix;
  assign pick_grant = pick_prefix & ~(pick_prefix << 1);
  assign pick_next = pick_prefix << 1;

  always_comb begin
    lane_index = '0;
    for (int s = 0; s < int'(SQS); s++) begin
      if (pick_grant[s]) begin
        lane_index = lane_index | index_t'(s);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < int'(SQS); s++) begin
      held_turn[s] = (s >= int'(held_index_i));
    end
  end

  // The plain pick takes the first request at or above its turn bit,
  // whatever its function and lane. It moves no turn and spends no weight.
  fn_t plain_fn;

  assign use_plain = (FN > 1) && !(|fn_request);

  always_comb begin
    plain_fn = '0;
    for (int s = 0; s < int'(SQS); s++) begin
      plain_fn = plain_fn | (pick_grant[s] ? fn_i[s] : '0);
    end
  end

  // WEIGHTS
  // A class may be chosen while its count, less a pick of it still waiting
  // for its grant, is above zero. When no requesting class has any left,
  // every count is reloaded and the first requesting class is chosen. A
  // grant spends one count, and a pick that ends without a grant spends
  // none. Each function has counts of its own.
  weight_t [   FN-1:0][LANES-1:1] count_q;
  weight_t [LANES-1:1]            reload_value;
  logic    [LANES-1:1]            left;
  logic    [LANES-1:1]            candidate;
  logic                           admin;
  logic                           urgent;
  logic                           weighted;
  logic                           reload;
  logic    [      1:0]            chosen_class;
  logic    [      1:0]            held_class_q;
  logic                           held_here;

  // Reads by function, AND-OR over a one-hot select
  logic    [   FN-1:0]            chosen_onehot;
  logic    [   FN-1:0]            held_onehot;
  weight_t [LANES-1:1]            chosen_count;
  logic    [LANES-1:1][      7:0] chosen_weight;
  weight_t                        held_count;

  always_comb begin
    chosen_count = '0;
    chosen_weight = '0;
    held_count = '0;
    for (int f = 0; f < int'(FN); f++) begin
      chosen_onehot[f] = (chosen == fn_t'(f));
      held_onehot[f]   = (held_fn_q == fn_t'(f));
      for (int c = 1; c < int'(LANES); c++) begin
        chosen_count[c] = chosen_count[c] | (chosen_onehot[f] ? count_q[f][c] : '0);
        if (held_onehot[f] && (held_class_q == 2'(c) || (c == 1 && held_class_q == URGENT))) begin
          held_count = held_count | count_q[f][c];
        end
      end
      chosen_weight[1] = chosen_weight[1] | (chosen_onehot[f] ? weight_high_i[f] : '0);
      chosen_weight[2] = chosen_weight[2] | (chosen_onehot[f] ? weight_medium_i[f] : '0);
      chosen_weight[3] = chosen_weight[3] | (chosen_onehot[f] ? weight_low_i[f] : '0);
    end
  end

  assign reload_value[1] = weight_t'(chosen_weight[1]) + 1'b1;
  assign reload_value[2] = weight_t'(chosen_weight[2]) + 1'b1;
  assign reload_value[3] = weight_t'(chosen_weight[3]) + 1'b1;
  assign held_here = held_valid_i && held_fn_q == chosen;

  always_comb begin
    for (int c = 1; c < int'(LANES); c++) begin
      left[c] = lane_any[c] && (chosen_count[c] > weight_t'(held_here && held_class_q == 2'(c)));
    end
  end

  assign admin = wrr && fn_request[admin_sq];
  assign urgent = wrr && lane_any[0];
  assign weighted = wrr && (|lane_any[LANES-1:1]);
  assign reload = weighted && !(|left);
  assign candidate = reload ? lane_any[LANES-1:1] : left;

  always_comb begin
    chosen_class = URGENT;
    for (int c = int'(LANES) - 1; c >= 1; c--) begin
      if (candidate[c]) begin
        chosen_class = 2'(c);
      end
    end
  end

  // PICK
  logic   within_valid;
  index_t within_index;
  logic   lane_moves;  // a load moves the turn of the lane
  logic   lane_advance;
  logic   within_class_pick;

  always_comb begin
    within_valid = 1'b0;
    within_class_pick = 1'b0;
    lane_moves = 1'b0;
    if (!wrr) begin
      within_valid = lane_any[0];
      lane_moves   = 1'b1;
    end else if (admin) begin
      within_valid = 1'b1;
    end else if (urgent) begin
      within_valid = 1'b1;
      lane_moves   = 1'b1;
    end else if (weighted) begin
      within_valid = 1'b1;
      within_class_pick = 1'b1;
      lane_moves = 1'b1;
    end
  end

  assign search_lane = within_class_pick ? chosen_class : URGENT;
  assign within_index = (wrr && admin) ? admin_sq : lane_index;

  assign lane_advance = advance_i && lane_moves;

  assign pick_valid_o = within_valid || (use_plain && (|request_i));
  assign pick_index_o = use_plain ? lane_index : within_index;
  assign pick_onehot_o = (!use_plain && wrr && admin) ? (SQS)'(1) << admin_sq : pick_grant;
  assign pick_class_o = (use_plain || !within_class_pick) ? URGENT : chosen_class;
  assign pick_fn_o = use_plain ? plain_fn : chosen;
  assign advance_bits = in_lane[search_lane] & member;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
      moved_q <= '0;
      held_class_q <= URGENT;
      held_fn_q <= '0;
      held_within_q <= 1'b0;
    end else begin
      for (int s = 0; s < int'(SQS); s++) begin
        if (clear_i[s]) begin
          turn_q[s] <= 1'b0;
        end else if (retry_i && moved_q[s]) begin
          turn_q[s] <= held_turn[s];
        end else if (lane_advance && !use_plain && advance_bits[s]) begin
          turn_q[s] <= pick_next[s];
        end
      end
      if (advance_i) begin
        moved_q <= (lane_advance && !use_plain) ? advance_bits : '0;
        held_class_q <= pick_class_o;
        held_fn_q <= chosen;
        held_within_q <= !use_plain;
      end
    end
  end

  // Only the class of the held pick spends, so one decrement serves all
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int f = 0; f < int'(FN); f++) begin
        for (int c = 1; c < int'(LANES); c++) begin
          if (fn_clear_i[f]) begin
            count_q[f][c] <= '0;
          end else if (advance_i && !use_plain && !admin && !urgent && reload &&
                       chosen == fn_t'(f)) begin
            count_q[f][c] <= reload_value[c];
          end else if (commit_i && held_fn_q == fn_t'(f) && held_class_q == 2'(c) &&
                       held_count != '0) begin
            count_q[f][c] <= held_count - 1'b1;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (FN == 1 || (2 ** FN_W == FN && FN <= IO_QUEUES))
    else $fatal(1, "sx_arb_pick: the function count must be a power of two");
  end

  a_pick_requested :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid_o |-> request_i[pick_index_o]);

  a_pick_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid_o == (request_i != '0));

  a_pick_function :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid_o |-> fn_i[pick_index_o] == pick_fn_o);

  a_admin_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrr && fn_request[admin_sq] |-> pick_index_o == admin_sq);

  a_urgent_before_weighted :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrr && pick_valid_o && pick_class_o != URGENT |-> !lane_any[0] && !fn_request[admin_sq]);

  a_plain_only_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) use_plain |-> fn_request == '0);

  a_retry_without_load :
  assert property (@(posedge clk) disable iff (!rst_n) retry_i |-> !advance_i);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (pick_grant & ~chosen_request) == '0);

  a_onehot_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid_o |-> pick_onehot_o == (SQS)'(1) << pick_index_o);

  a_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_lane[0] & in_lane[1]) == '0 && (in_lane[2] & in_lane[3]) == '0 &&
      ((in_lane[0] | in_lane[1]) & (in_lane[2] | in_lane[3])) == '0);

  for (genvar f = 0; f < FN; f++) begin : g_weight_bound
    a_weight_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_q[f][1] <= 9'd256 && count_q[f][2] <= 9'd256 && count_q[f][3] <= 9'd256);
  end
`endif

endmodule
