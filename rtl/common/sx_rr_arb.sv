// Round-robin arbiter with a thermometer priority mask.
module sx_rr_arb #(
    parameter int unsigned N = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic [                      N-1:0] req_i,
    input  logic                               advance_i,
    output logic [                      N-1:0] gnt_o,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] gnt_idx_o,
    output logic                               gnt_valid_o
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  // Log-depth prefix OR: bit i is the OR of bits 0 to i.
  function automatic logic [N-1:0] prefix_or(input logic [N-1:0] bits);
    logic [N-1:0] result;
    result = bits;
    for (int shift = 1; shift < int'(N); shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  function automatic logic [N-1:0] lowest_set(input logic [N-1:0] bits);
    return bits & ~(prefix_or(bits) << 1);
  endfunction

  // PRIORITY MASK
  // Bits at and above the next index in turn are set. Index 0 comes first
  // after reset.
  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;
  logic [N-1:0] next_mask;

  assign masked_req = req_i & mask_q;
  assign masked_gnt = lowest_set(masked_req);
  assign plain_gnt = lowest_set(req_i);

  // GRANT
  assign gnt_o = (|masked_req) ? masked_gnt : plain_gnt;
  assign gnt_valid_o = |req_i;

  always_comb begin
    gnt_idx_o = '0;
    for (int i = 0; i < int'(N); i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o = gnt_idx_o | IDX_W'(i);
      end
    end
  end

  // POINTER UPDATE
  assign next_mask = prefix_or(gnt_o) << 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else if (advance_i) begin
      mask_q <= next_mask;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt_o));

  a_grant_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt_o & ~req_i) == '0);

  a_grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid_o == (gnt_o != '0));

  a_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid_o |-> gnt_o[gnt_idx_o]);

  a_advance_with_grant :
  assert property (@(posedge clk) disable iff (!rst_n) advance_i |-> gnt_valid_o);

  // Grants taken by others while a request is held stay below N.
  for (genvar r = 0; r < N; r++) begin : g_fairness
    logic [$clog2(N+1)-1:0] passed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= '0;
      end else if (!req_i[r] || (advance_i && gnt_o[r])) begin
        passed_q <= '0;
      end else if (advance_i) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    a_bounded_wait :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(passed_q) < N);
  end
`endif

endmodule
