// Synchronous FIFO in a two-port RAM behind a two-entry flop head stage.
module sx_fifo_ram #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 256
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

  localparam int unsigned WIDTH = $bits(T);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam int unsigned HEAD_DEPTH = 2;

  // OCCUPANCY
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] stored_q;  // entries in the RAM not yet read
  logic full_q;
  logic push;
  logic pop;

  assign in_ready_o = !full_q;
  assign count_o = count_q;
  assign push = in_valid_i && !full_q;
  assign pop = out_ready_i && out_valid_o;

  // HEAD STAGE
  // The head stage plus the read in flight always hold the oldest two
  // entries, or all of them when fewer are queued. A push therefore goes
  // straight to the head stage while the RAM is empty and there is room,
  // so the one-cycle read latency never shows at the output.
  T head_q[HEAD_DEPTH];
  logic [1:0] head_count_q;
  logic read_pending_q;
  logic [1:0] staged_after_pop;
  logic read_issue;
  logic bypass;

  assign out_valid_o = (head_count_q != '0);
  assign out_data_o = head_q[0];

  assign staged_after_pop = head_count_q - 2'(pop) + 2'(read_pending_q);
  assign read_issue = (stored_q != '0) && (staged_after_pop < 2'(HEAD_DEPTH));
  assign bypass = push && (stored_q == '0) && (staged_after_pop < 2'(HEAD_DEPTH));

  // STORAGE
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [WIDTH-1:0] ram_rdata;

  sx_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .we_i   (push && !bypass),
      .waddr_i(write_ptr_q),
      .wdata_i(in_data_i),
      .wmask_i({WIDTH{1'b1}}),
      .re_i   (read_issue),
      .raddr_i(read_ptr_q),
      .rdata_o(ram_rdata)
  );

  // HEAD UPDATE
  T head_next[HEAD_DEPTH];
  logic [1:0] head_count_next;

  always_comb begin
    head_next = head_q;
    head_count_next = head_count_q;
    if (pop) begin
      head_next[0] = head_q[1];
      head_count_next = head_count_next - 1'b1;
    end
    if (read_pending_q) begin
      head_next[head_count_next[0]] = T'(ram_rdata);
      head_count_next = head_count_next + 1'b1;
    end
    if (bypass) begin
      head_next[head_count_next[0]] = in_data_i;
      head_count_next = head_count_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    head_q <= head_next;
  end

  // POINTERS AND FLAGS
  // A flush drops every entry, including a push accepted in the same cycle
  // and a read still in flight.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      stored_q <= '0;
      full_q <= 1'b0;
      head_count_q <= '0;
      read_pending_q <= 1'b0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      stored_q <= '0;
      full_q <= 1'b0;
      head_count_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      head_count_q   <= head_count_next;
      read_pending_q <= read_issue;

      if (push && !bypass) begin
        write_ptr_q <= (write_ptr_q == LAST_PTR) ? '0 : write_ptr_q + 1'b1;
      end

      if (read_issue) begin
        read_ptr_q <= (read_ptr_q == LAST_PTR) ? '0 : read_ptr_q + 1'b1;
      end

      stored_q <= stored_q + COUNT_W'(push && !bypass) - COUNT_W'(read_issue);

      if (push && !pop) begin
        count_q <= count_q + 1'b1;
        full_q  <= (count_q == FULL_COUNT - 1'b1);
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
        full_q  <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (DEPTH >= 1)
    else $fatal(1, "sx_fifo_ram: DEPTH must be at least 1");
  end

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full_q == (count_q == FULL_COUNT));

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count_q) == 32'(stored_q) + 32'(head_count_q) + 32'(read_pending_q));

  a_head_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(head_count_q) + 32'(read_pending_q) <= HEAD_DEPTH);

  // The head stage is full whenever anything waits behind it.
  a_head_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      stored_q != '0 |-> 32'(head_count_q) + 32'(read_pending_q) == HEAD_DEPTH);

  a_valid_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o == (count_q != '0));

  a_pointer_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(write_ptr_q) + DEPTH - 32'(read_ptr_q)) % DEPTH == 32'(stored_q) % DEPTH);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(
      out_data_o
  ));
`endif

endmodule
