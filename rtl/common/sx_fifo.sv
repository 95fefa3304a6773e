// Synchronous FIFO in flops with registered full and empty flags.
module sx_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush_i,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o,

    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  // STORAGE
  T entries[DEPTH];

  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic full_q;
  logic empty_q;

  logic push;
  logic pop;

  assign in_ready_o = !full_q;
  assign out_valid_o = !empty_q;
  assign out_data_o = entries[read_ptr_q];
  assign count_o = count_q;

  assign push = in_valid_i && !full_q;
  assign pop = out_ready_i && !empty_q;

  // DATA WRITE
  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_ptr_q] <= in_data_i;
    end
  end

  // POINTERS AND FLAGS
  // A flush drops every entry, including a push accepted in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      full_q <= 1'b0;
      empty_q <= 1'b1;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      full_q <= 1'b0;
      empty_q <= 1'b1;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST_PTR) ? '0 : write_ptr_q + 1'b1;
      end

      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST_PTR) ? '0 : read_ptr_q + 1'b1;
      end

      if (push && !pop) begin
        count_q <= count_q + 1'b1;
        full_q  <= (count_q == FULL_COUNT - 1'b1);
        empty_q <= 1'b0;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
        full_q  <= 1'b0;
        empty_q <= (count_q == COUNT_W'(1));
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (DEPTH >= 1)
    else $fatal(1, "sx_fifo: DEPTH must be at least 1");
  end

  // Only checkable when the count register can hold values above DEPTH
  if (DEPTH + 1 < 2 ** COUNT_W) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) count_q <= FULL_COUNT);
  end

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full_q == (count_q == FULL_COUNT));

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty_q == (count_q == '0));

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == FULL_COUNT |-> !push);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == '0 |-> !pop);

  a_pointer_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(write_ptr_q) + DEPTH - 32'(read_ptr_q)) % DEPTH == 32'(count_q) % DEPTH);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(
      out_data_o
  ));
`endif

endmodule
