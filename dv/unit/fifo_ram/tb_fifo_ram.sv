// Random push, pop, flush and reset on sx_fifo_ram at several depths.
module tb_fifo_ram;

  localparam int unsigned LANES = 7;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic [LANES-1:0] done;
  int errors[LANES];

  always #5 clk = ~clk;

  // DEPTHS UNDER TEST
  tb_fifo_lane #(
      .USE_RAM(1'b1),
      .DEPTH  (1)
  ) u_depth1 (
      .clk     (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  tb_fifo_lane #(
      .USE_RAM(1'b1),
      .DEPTH  (2)
  ) u_depth2 (
      .clk     (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  tb_fifo_lane #(
      .USE_RAM(1'b1),
      .DEPTH  (3)
  ) u_depth3 (
      .clk     (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  tb_fifo_lane #(
      .USE_RAM(1'b1),
      .DEPTH  (4)
  ) u_depth4 (
      .clk     (clk),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  tb_fifo_lane #(
      .USE_RAM(1'b1),
      .DEPTH  (5)
  ) u_depth5 (
      .clk     (clk),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  tb_fifo_lane #(
      .USE_RAM(1'b1),
      .DEPTH  (16)
  ) u_depth16 (
      .clk     (clk),
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  // Longer rate periods and rarer flushes let the slot-deep queue fill.
  tb_fifo_lane #(
      .USE_RAM    (1'b1),
      .DEPTH      (256),
      .CYCLES     (100000),
      .RATE_PERIOD(4000),
      .EVENT_ODDS (20000)
  ) u_depth256 (
      .clk     (clk),
      .done_o  (done[6]),
      .errors_o(errors[6])
  );

  // RESULT
  initial begin
    int total;
    fork
      wait (&done);
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "watchdog: lanes still running after %0d cycles", WATCHDOG_CYCLES);
      end
    join_any
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
    end
    $finish;
  end

endmodule
