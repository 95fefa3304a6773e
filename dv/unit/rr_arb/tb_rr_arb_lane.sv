// One sx_rr_arb of a given size against a rotating-pointer model.
module tb_rr_arb_lane #(
    parameter int unsigned N = 4,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  typedef enum int {
    MODE_RANDOM,
    MODE_HOLD,
    MODE_ALL
  } mode_e;

  logic rst_n;
  logic [N-1:0] req;
  logic advance;
  logic [N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic gnt_valid;

  sx_rr_arb #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (req),
      .advance_i  (advance),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  // REFERENCE MODEL
  // Index 0 is first in turn after reset, and the turn passes to the index
  // after each grant taken.
  int next_turn;
  int errors;
  int taken;
  int resets;
  int longest_wait;
  int waited[N];
  int grants[N];
  mode_e mode;
  int density;
  int advance_rate;

  function automatic int expected_grant(input logic [N-1:0] request);
    for (int step = 0; step < int'(N); step++) begin
      if (request[(next_turn+step)%N]) begin
        return (next_turn + step) % N;
      end
    end
    return -1;
  endfunction

  task automatic check_grant();
    int winner;
    winner = expected_grant(req);
    if (gnt_valid !== (winner >= 0)) begin
      $error("N %0d: gnt_valid %b, expected %b", N, gnt_valid, winner >= 0);
      errors++;
    end
    if (winner >= 0) begin
      if (gnt !== (N'(1) << winner) || 32'(gnt_idx) != winner) begin
        $error("N %0d: grant %h index %0d, expected index %0d (req %h)", N, gnt, gnt_idx, winner,
               req);
        errors++;
      end
    end else if (gnt !== '0) begin
      $error("N %0d: grant %h without request", N, gnt);
      errors++;
    end
  endtask

  // STIMULUS
  initial begin
    int winner;
    int served;
    done_o = 1'b0;
    errors = 0;
    taken = 0;
    resets = 0;
    longest_wait = 0;
    next_turn = 0;
    served = -1;
    foreach (waited[i]) waited[i] = 0;
    foreach (grants[i]) grants[i] = 0;
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < int'(CYCLES); cycle++) begin
      @(negedge clk);

      if (cycle % 1000 == 0) begin
        mode = mode_e'($urandom_range(0, 2));
        density = $urandom_range(5, 90);
        advance_rate = $urandom_range(30, 100);
      end

      // Reset in mid-traffic, then a request in the first cycle after it
      if (cycle > 100 && $urandom_range(0, 2999) == 0) begin
        rst_n = 1'b0;
        req = '0;
        advance = 1'b0;
        next_turn = 0;
        foreach (waited[i]) waited[i] = 0;
        resets++;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_n = 1'b1;
      end

      // Requests for this cycle
      // A held request drops once its grant has been taken.
      for (int i = 0; i < int'(N); i++) begin
        case (mode)
          MODE_RANDOM: req[i] = ($urandom_range(0, 99) < density);
          MODE_HOLD: req[i] = (req[i] && i != served) || ($urandom_range(0, 99) < density);
          default: req[i] = 1'b1;
        endcase
      end
      advance = (req != '0) && ($urandom_range(0, 99) < advance_rate);
      served  = -1;

      #1;
      check_grant();

      // Predict the rising edge
      winner = expected_grant(req);
      for (int i = 0; i < int'(N); i++) begin
        if (!req[i]) begin
          waited[i] = 0;
        end else if (advance && i != winner) begin
          waited[i]++;
          if (waited[i] > longest_wait) longest_wait = waited[i];
          if (waited[i] >= int'(N)) begin
            $error("N %0d: requester %0d passed over %0d times", N, i, waited[i]);
            errors++;
          end
        end
      end
      if (advance) begin
        waited[winner] = 0;
        grants[winner]++;
        taken++;
        next_turn = (winner + 1) % N;
        served = winner;
      end
    end

    // Every requester must have been served
    foreach (grants[i]) begin
      if (grants[i] == 0) begin
        $error("N %0d: requester %0d never granted", N, i);
        errors++;
      end
    end
    if (resets == 0 || taken < int'(CYCLES) / 10) begin
      $error("N %0d: missed a case (%0d resets, %0d grants)", N, resets, taken);
      errors++;
    end

    $display("N %0d: %0d grants, longest wait %0d grants, %0d resets", N, taken, longest_wait,
             resets);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
