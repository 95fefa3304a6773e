// One reorder-buffer bank with its drain reader and read-ahead queue.
module sx_buf_bank
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG,
    localparam int unsigned DataW = CFG.axi_data_width,
    localparam int unsigned RobLines = 512 / (DataW / 8),
    localparam int unsigned RobW = $clog2(CFG.rob_reads),
    localparam int unsigned HalfW = $clog2(RobLines / 2),
    localparam int unsigned AddrW = RobW + HalfW
) (
    input logic clk,
    input logic rst_n,

    // incoming beat, always wins the port
    input logic             write_i,
    input logic [AddrW-1:0] write_addr_i,
    input logic [DataW-1:0] write_data_i,

    // lines of one piece held in this bank
    input  logic            job_valid_i,
    output logic            job_ready_o,
    input  logic [RobW-1:0] job_rob_i,
    input  logic [ HalfW:0] job_lines_i,

    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [DataW-1:0] out_data_o,

    output logic idle_o
);

  localparam int unsigned Depth = CFG.rob_reads * RobLines / 2;
  localparam int unsigned ReadAhead = 2;
  localparam int unsigned CountW = $clog2(ReadAhead + 1);

  typedef struct packed {
    logic [RobW-1:0]  rob;
    logic [HalfW-1:0] last;
  } job_t;

  // JOB QUEUE
  job_t job_in;
  job_t job;
  logic job_valid;
  logic job_pop;
  logic [1:0] job_count;

  assign job_in.rob  = job_rob_i;
  assign job_in.last = HalfW'(job_lines_i - 1'b1);

  sx_fifo #(
      .T    (job_t),
      .DEPTH(2)
  ) u_jobs (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (job_valid_i),
      .in_ready_o (job_ready_o),
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job),
      .count_o    (job_count)
  );

  // READER
  logic              active_q;
  logic [  RobW-1:0] rob_q;
  logic [ HalfW-1:0] index_q;
  logic [ HalfW-1:0] last_q;
  logic              pending_q;
  logic              read_fire;
  logic              read_done;
  logic              room;
  logic [CountW-1:0] queued;

  assign room = (32'(queued) + 32'(pending_q)) < ReadAhead;
  assign read_fire = active_q && !write_i && room;
  assign read_done = read_fire && index_q == last_q;
  assign job_pop = !active_q || read_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      index_q   <= '0;
      pending_q <= 1'b0;
    end else begin
      pending_q <= read_fire;
      if (job_pop) begin
        active_q <= job_valid;
        index_q  <= '0;
      end else if (read_fire) begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop && job_valid) begin
      rob_q  <= job.rob;
      last_q <= job.last;
    end
  end

  // BANK RAM
  logic [DataW-1:0] read_data;

  sx_ram_1p #(
      .WIDTH(DataW),
      .DEPTH(Depth)
  ) u_ram (
      .clk    (clk),
      .en_i   (write_i || read_fire),
      .we_i   (write_i),
      .addr_i (write_i ? write_addr_i : {rob_q, index_q}),
      .wdata_i(write_data_i),
      .rdata_o(read_data)
  );

  // READ-AHEAD QUEUE
  logic queue_ready;

  sx_fifo #(
      .T    (logic [DataW-1:0]),
      .DEPTH(ReadAhead)
  ) u_ahead (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (pending_q),
      .in_ready_o (queue_ready),
      .in_data_i  (read_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (queued)
  );

  assign idle_o = !active_q && !pending_q && job_count == '0 && queued == '0;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_job_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid_i && job_ready_o |-> job_lines_i != '0 && job_lines_i <= (HalfW + 1)'(RobLines / 2));

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q |-> queue_ready);

  a_write_wins :
  assert property (@(posedge clk) disable iff (!rst_n) write_i |-> !read_fire);
`endif

endmodule
