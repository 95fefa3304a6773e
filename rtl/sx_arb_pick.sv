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
    output logic [        QUEUES-1:0] pick_onehot_o,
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
  // round robin. Every SQ is in one lane at most.
  logic [LANES-1:0][QUEUES-1:0] in_lane;
  logic [LANES-1:0][QUEUES-1:0] lane_request;
  logic [LANES-1:0]             lane_any;

  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      for (int q = 0; q < int'(QUEUES); q++) begin
        if (!wrr_i) begin
          in_lane[lane][q] = (lane == 0);
        end else begin
          in_lane[lane][q] = (q != 0) && (prio_i[q] == 2'(lane));
        end
        lane_request[lane][q] = request_i[q] && in_lane[lane][q];
      end
      lane_any[lane] = |lane_request[lane];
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

  // TURN MASK
  // Bit q is set while SQ q is at or above the next SQ in turn of its own
  // lane, so one vector holds the turns of all lanes. Only the chosen lane
  // is searched, once the class is known. A pick moves its lane past itself
  // when it is loaded, and a held pick dropped without a grant puts its lane
  // back on its own SQ, so it keeps its turn.
  logic [QUEUES-1:0] turn_q;
  logic [QUEUES-1:0] chosen_request;
  logic [QUEUES-1:0] chosen_masked;
  logic [QUEUES-1:0] masked_prefix;
  logic [QUEUES-1:0] request_prefix;
  logic [QUEUES-1:0] pick_prefix;
  logic [QUEUES-1:0] pick_grant;
  logic [QUEUES-1:0] pick_next;  // SQs above the pick
  logic [IDX_W-1:0]  lane_index;
  logic [QUEUES-1:0] advance_bits;
  logic [QUEUES-1:0] retry_bits;
  logic [QUEUES-1:0] held_turn;
  logic [       1:0] search_lane;

  assign chosen_request = lane_request[search_lane];
  assign chosen_masked = chosen_request & turn_q;
  assign masked_prefix = prefix_or(chosen_masked);
  assign request_prefix = prefix_or(chosen_request);
  assign pick_prefix = masked_prefix[QUEUES-1] ? masked_prefix : request_prefix;
  assign pick_grant = pick_prefix & ~(pick_prefix << 1);
  assign pick_next = pick_prefix << 1;

  always_comb begin
    lane_index = '0;
    for (int q = 0; q < int'(QUEUES); q++) begin
      if (pick_grant[q]) begin
        lane_index = lane_index | IDX_W'(q);
      end
    end
  end

  always_comb begin
    for (int q = 0; q < int'(QUEUES); q++) begin
      held_turn[q] = (q >= int'(held_index_i));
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
  logic lane_advance;
  logic lane_retry;

  always_comb begin
    pick_valid_o = 1'b0;
    pick_index_o = '0;
    pick_class_o = URGENT;
    search_lane = URGENT;
    lane_advance = 1'b0;
    if (!wrr_i) begin
      pick_valid_o = lane_any[0];
      pick_index_o = lane_index;
      lane_advance = advance_i;
    end else if (admin) begin
      pick_valid_o = 1'b1;
    end else if (urgent) begin
      pick_valid_o = 1'b1;
      pick_index_o = lane_index;
      lane_advance = advance_i;
    end else if (weighted) begin
      pick_valid_o = 1'b1;
      search_lane  = chosen;
      pick_index_o = lane_index;
      pick_class_o = chosen;
      lane_advance = advance_i;
    end
  end

  assign pick_onehot_o = (wrr_i && admin) ? QUEUES'(1) : pick_grant;
  assign lane_retry = retry_i && (!wrr_i || held_index_i != '0);
  assign advance_bits = in_lane[search_lane];
  assign retry_bits = in_lane[held_class_i];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
    end else if (clear_i) begin
      turn_q <= '0;
    end else begin
      for (int q = 0; q < int'(QUEUES); q++) begin
        if (lane_retry && retry_bits[q]) begin
          turn_q[q] <= held_turn[q];
        end else if (lane_advance && advance_bits[q]) begin
          turn_q[q] <= pick_next[q];
        end
      end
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

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (pick_grant & ~chosen_request) == '0);

  a_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_lane[0] & in_lane[1]) == '0 && (in_lane[2] & in_lane[3]) == '0 &&
      ((in_lane[0] | in_lane[1]) & (in_lane[2] | in_lane[3])) == '0);

  a_weight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_q[1] <= 9'd256 && count_q[2] <= 9'd256 && count_q[3] <= 9'd256);
`endif

endmodule
