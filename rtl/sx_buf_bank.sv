// One reorder-buffer bank with its drain reader and a two-line read buffer.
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

  // READER
  // The RAM output register holds one line and the skid register a second,
  // older one. A read issues only when at most one line stays held after this
  // cycle's take, and a line left in the RAM output moves to the skid first.
  logic             active_q;
  logic [ RobW-1:0] rob_q;
  logic [HalfW-1:0] index_q;
  logic [HalfW-1:0] last_q;
  logic             ram_valid_q;
  logic             skid_valid_q;
  logic [DataW-1:0] skid_q;
  logic [DataW-1:0] read_data;
  logic             take;
  logic             take_ram;
  logic             read_fire;
  logic             read_done;
  logic             skid_load;

  assign take = out_ready_i && out_valid_o;
  assign take_ram = take && !skid_valid_q;
  assign read_fire = active_q && !write_i && (!(ram_valid_q && skid_valid_q) || take);
  assign read_done = read_fire && index_q == last_q;
  assign skid_load = read_fire && ram_valid_q && !take_ram;
  assign job_ready_o = !active_q || read_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      index_q <= '0;
      ram_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (job_ready_o) begin
        active_q <= job_valid_i;
        index_q  <= '0;
      end else if (read_fire) begin
        index_q <= index_q + 1'b1;
      end
      ram_valid_q  <= read_fire || (ram_valid_q && !take_ram && !skid_load);
      skid_valid_q <= skid_load || (skid_valid_q && !take);
    end
  end

  always_ff @(posedge clk) begin
    if (job_ready_o && job_valid_i) begin
      rob_q  <= job_rob_i;
      last_q <= HalfW'(job_lines_i - 1'b1);
    end
    if (skid_load) begin
      skid_q <= read_data;
    end
  end

  // BANK RAM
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

  assign out_valid_o = ram_valid_q || skid_valid_q;
  assign out_data_o = skid_valid_q ? skid_q : read_data;
  assign idle_o = !active_q && !out_valid_o;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_job_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid_i && job_ready_o |-> job_lines_i != '0 && job_lines_i <= (HalfW + 1)'(RobLines / 2));

  a_skid_before_ram :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> ram_valid_q);

  a_write_wins :
  assert property (@(posedge clk) disable iff (!rst_n) write_i |-> !read_fire);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));
`endif

endmodule
