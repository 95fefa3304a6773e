// Round robin or weighted round robin pick of the next SQ to fetch.
module sx_arb_pick
  import sx_pkg::*;
#(
    parameter int unsigned QUEUES = 65
) (
    input logic clk,
    input logic rst_n,
    input logic clear_i,

    input logic       wrr_i,
    input logic [7:0] weight_high_i,
    input logic [7:0] weight_medium_i,
    input logic [7:0] weight_low_i,

    input logic [QUEUES-1:0]      request_i,
    input logic [QUEUES-1:0][1:0] prio_i,

    input  logic                      advance_i,
    output logic                      pick_valid_o,
    output logic [$clog2(QUEUES)-1:0] pick_index_o,
    output logic [               1:0] pick_class_o,  // weighted class, 0 for no weight

    // pick waiting in the batch stage, and its grant
    input logic                      held_valid_i,
    input logic [$clog2(QUEUES)-1:0] held_index_i,
    input logic [               1:0] held_class_i,
    input logic                      commit_i,
    input logic                      retry_i  // held pick dropped without a grant
);

  localparam int unsigned IDX_W = $clog2(QUEUES);
  localparam int unsigned LANES = 4;  // round robin or urgent, high, medium, low
  localparam int unsigned WEIGHT_W = 9;

  localparam logic [1:0] URGENT = 2'd0;

  typedef logic [WEIGHT_W-1:0] weight_t;

  // CLASS REQUESTS
  // Lane 0 takes every SQ under round robin and the urgent class under
  // weighted round robin. The admin SQ bypasses the lanes under weighted
  // round robin.
  logic [LANES-1:0][QUEUES-1:0] lane_request;
  logic [LANES-1:0][QUEUES-1:0] lane_grant;
  logic [LANES-1:0][ IDX_W-1:0] lane_index;
  logic [LANES-1:0]             lane_any;
  logic [LANES-1:0]             lane_advance;

  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      for (int q = 0; q < int'(QUEUES); q++) begin
        if (!wrr_i) begin
          lane_request[lane][q] = (lane == 0) && request_i[q];
        end else begin
          lane_request[lane][q] = (q != 0) && request_i[q] && (prio_i[q] == 2'(lane));
        end
      end
    end
  end

  // Log-depth prefix OR, bit i is the OR of bits 0 to i
  function automatic logic [QUEUES-1:0] prefix_or(input logic [QUEUES-1:0] bits);
    logic [QUEUES-1:0] result;
    result = bits;
    for (int shift = 1; shift < int'(QUEUES); shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  function automatic logic [QUEUES-1:0] lowest_set(input logic [QUEUES-1:0] bits);
    return bits & ~(prefix_or(bits) << 1);
  endfunction

  // TURN MASKS
  // Each lane keeps the SQs at and above the next one in turn. A pick moves
  // the mask past itself when it is loaded. A held pick that is dropped
  // without a grant puts the mask back on its own SQ, so it keeps its turn.
  logic [LANES-1:0][QUEUES-1:0] turn_q;
  logic [LANES-1:0][QUEUES-1:0] masked_request;
  logic [LANES-1:0][QUEUES-1:0] lane_next;
  logic [   QUEUES-1:0]         held_turn;
  logic [LANES-1:0]             lane_retry;

  always_comb begin
    for (int q = 0; q < int'(QUEUES); q++) begin
      held_turn[q] = (q >= int'(held_index_i));
    end
    for (int lane = 0; lane < int'(LANES); lane++) begin
      lane_retry[lane] = retry_i && (held_class_i == 2'(lane)) && (!wrr_i || held_index_i != '0);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign masked_request[lane] = lane_request[lane] & turn_q[lane];
    assign lane_grant[lane] = (|masked_request[lane]) ? lowest_set(masked_request[lane]) :
        lowest_set(lane_request[lane]);
    assign lane_any[lane] = |lane_request[lane];
    assign lane_next[lane] = prefix_or(lane_grant[lane]) << 1;

    always_comb begin
      lane_index[lane] = '0;
      for (int q = 0; q < int'(QUEUES); q++) begin
        if (lane_grant[lane][q]) begin
          lane_index[lane] = lane_index[lane] | IDX_W'(q);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        turn_q[lane] <= '0;
      end else if (clear_i) begin
        turn_q[lane] <= '0;
      end else if (lane_retry[lane]) begin
        turn_q[lane] <= held_turn;
      end else if (lane_advance[lane]) begin
        turn_q[lane] <= lane_next[lane];
      end
    end
  end

  // WEIGHTS
  // A class may be chosen while its count, less a pick of it still waiting
  // for its grant, is above zero. When no requesting class has any left,
  // every count is reloaded and the first requesting class is chosen. A
  // grant spends one count, and a pick that ends without a grant spends
  // none.
  weight_t [LANES-1:1] count_q;
  weight_t [LANES-1:1] reload_value;
  logic    [LANES-1:1] left;
  logic    [LANES-1:1] candidate;
  logic                admin;
  logic                urgent;
  logic                weighted;
  logic                reload;
  logic    [      1:0] chosen;

  assign reload_value[1] = weight_t'(weight_high_i) + 1'b1;
  assign reload_value[2] = weight_t'(weight_medium_i) + 1'b1;
  assign reload_value[3] = weight_t'(weight_low_i) + 1'b1;

  always_comb begin
    for (int c = 1; c < int'(LANES); c++) begin
      left[c] = lane_any[c] && (count_q[c] > weight_t'(held_valid_i && held_class_i == 2'(c)));
    end
  end

  assign admin = wrr_i && request_i[0];
  assign urgent = wrr_i && lane_any[0];
  assign weighted = wrr_i && (|lane_any[LANES-1:1]);
  assign reload = weighted && !(|left);
  assign candidate = reload ? lane_any[LANES-1:1] : left;

  always_comb begin
    chosen = URGENT;
    for (int c = int'(LANES) - 1; c >= 1; c--) begin
      if (candidate[c]) begin
        chosen = 2'(c);
      end
    end
  end

  // PICK
  always_comb begin
    pick_valid_o = 1'b0;
    pick_index_o = '0;
    pick_class_o = URGENT;
    lane_advance = '0;
    if (!wrr_i) begin
      pick_valid_o = lane_any[0];
      pick_index_o = lane_index[0];
      lane_advance[0] = advance_i;
    end else if (admin) begin
      pick_valid_o = 1'b1;
    end else if (urgent) begin
      pick_valid_o = 1'b1;
      pick_index_o = lane_index[0];
      lane_advance[0] = advance_i;
    end else if (weighted) begin
      pick_valid_o = 1'b1;
      pick_index_o = lane_index[chosen];
      pick_class_o = chosen;
      lane_advance[chosen] = advance_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else begin
      for (int c = 1; c < int'(LANES); c++) begin
        if (advance_i && !admin && !urgent && reload) begin
          count_q[c] <= reload_value[c];
        end else if (commit_i && held_class_i == 2'(c) && count_q[c] != '0) begin
          count_q[c] <= count_q[c] - 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_pick_requested :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid_o |-> request_i[pick_index_o]);

  a_pick_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid_o == (request_i != '0));

  a_admin_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrr_i && request_i[0] |-> pick_index_o == '0);

  a_urgent_before_weighted :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrr_i && pick_valid_o && pick_class_o != URGENT |-> !lane_any[0] && !request_i[0]);

  a_retry_without_load :
  assert property (@(posedge clk) disable iff (!rst_n) retry_i |-> !advance_i);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_lane_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_grant[lane]));

    a_lane_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        (lane_grant[lane] & ~lane_request[lane]) == '0);
  end

  a_weight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_q[1] <= 9'd256 && count_q[2] <= 9'd256 && count_q[3] <= 9'd256);
`endif

endmodule
