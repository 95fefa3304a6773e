// AQA, ASQ and ACQ of every function, with the copy loaded for ctl.start.
module sx_regs_admin
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic clk,
    input logic rst_n,

    input logic [CFG.functions-1:0] start_i,    // ctl.start, checked against the copy
    input logic [CFG.functions-1:0] fn_flr_i,
    input logic [CFG.functions-1:0] writable_i, // CC.EN and CSTS.RDY clear

    // host writes in stage 1, one-hot word AQA, ASQ, ACQ
    input logic [        2:0] wr_word_i,
    input logic [SX_FN_W-1:0] wr_fn_i,
    input logic [        1:0] wr_dword_i,
    input logic [       63:0] wr_data_i,

    // host reads: the RAM is read in stage 1 and the word is used in stage 2
    input  logic [        2:0] rd1_word_i,
    input  logic [SX_FN_W-1:0] rd1_fn_i,
    input  logic [        2:0] rd2_word_i,
    output logic [       63:0] rd2_data_o,
    output logic               rd_hold_o,   // no BAR read issue this cycle

    // enable acknowledgement written by firmware
    input  logic               enable_write_i,
    input  logic [SX_FN_W-1:0] enable_fn_i,
    output logic               enable_hold_o,

    output logic [    SX_FN_W-1:0] start_fn_o,
    output logic [SX_HADDR_W-1:12] start_sq_base_o,
    output logic [           11:0] start_sq_size_o,
    output logic [SX_HADDR_W-1:12] start_cq_base_o,
    output logic [           11:0] start_cq_size_o
);

  localparam int unsigned F = CFG.functions;
  localparam int unsigned FN_W = SX_FN_W;
  localparam int unsigned WORD_AQA = 0;
  localparam int unsigned WORD_ASQ = 1;
  localparam int unsigned WORD_ACQ = 2;

  // With several functions the registers sit in a RAM of one 128-bit word per
  // function. A valid bit per function stands for the zero word after reset
  // and FLR, as for the MSI-X table.
  localparam int unsigned ADMIN_W = 128;

  typedef struct packed {
    logic [63:12] acq;
    logic [63:12] asq;
    logic [11:0]  acqs;
    logic [11:0]  asqs;
  } admin_word_t;

  admin_word_t         admin_read;  // stage 2 word of the function read by the host
  admin_word_t         admin_start;
  logic        [  1:0] bypass;  // stage 2 dwords written in the cycle of their read
  logic        [63:12] bypass_data;

  if (F > 1) begin : g_ram
    logic        [      F-1:0] valid_q;
    logic                      ram_we;
    admin_word_t               ram_wdata;
    admin_word_t               ram_wmask;
    logic                      bar_read;
    logic                      prefetch;
    logic                      ram_re;
    logic        [   FN_W-1:0] ram_raddr;
    logic        [ADMIN_W-1:0] ram_rdata;
    logic                      read_valid_q;
    logic                      prefetch_q;
    admin_word_t               start_q;
    logic        [   FN_W-1:0] start_fn_q;
    logic                      first_write;

    // Host writes land in stage 1. The first write after reset or FLR stores
    // the whole word, with zeros outside the dword written.
    assign first_write = !valid_q[wr_fn_i];

    always_comb begin
      ram_we = 1'b0;
      ram_wdata = '0;
      ram_wmask = '0;
      if (writable_i[wr_fn_i]) begin
        if (wr_word_i[WORD_AQA] && wr_dword_i[1]) begin
          ram_we = 1'b1;
          ram_wdata.asqs = wr_data_i[43:32];
          ram_wdata.acqs = wr_data_i[59:48];
          ram_wmask.asqs = '1;
          ram_wmask.acqs = '1;
        end
        if (wr_word_i[WORD_ASQ] && wr_dword_i[0]) begin
          ram_we = 1'b1;
          ram_wdata.asq[31:12] = wr_data_i[31:12];
          ram_wmask.asq[31:12] = '1;
        end
        if (wr_word_i[WORD_ASQ] && wr_dword_i[1]) begin
          ram_we = 1'b1;
          ram_wdata.asq[63:32] = wr_data_i[63:32];
          ram_wmask.asq[63:32] = '1;
        end
        if (wr_word_i[WORD_ACQ] && wr_dword_i[0]) begin
          ram_we = 1'b1;
          ram_wdata.acq[31:12] = wr_data_i[31:12];
          ram_wmask.acq[31:12] = '1;
        end
        if (wr_word_i[WORD_ACQ] && wr_dword_i[1]) begin
          ram_we = 1'b1;
          ram_wdata.acq[63:32] = wr_data_i[63:32];
          ram_wmask.acq[63:32] = '1;
        end
      end
      if (first_write) begin
        ram_wmask = '1;
      end
    end

    // Host reads use the port in stage 1. An enable acknowledgement reads the
    // word of its function when it is written, so the word is in the start
    // register when ctl.start follows. The BAR read issue is held while the
    // acknowledgement waits, so it waits one cycle at most.
    assign bar_read = (rd1_word_i != '0);
    assign enable_hold_o = bar_read;
    assign prefetch = enable_write_i && !bar_read;
    assign ram_re = bar_read || prefetch;
    assign ram_raddr = bar_read ? rd1_fn_i : enable_fn_i;
    assign rd_hold_o = enable_write_i;

    sx_ram_1r1w #(
        .WIDTH(ADMIN_W),
        .DEPTH(F)
    ) u_admin (
        .clk    (clk),
        .we_i   (ram_we),
        .waddr_i(wr_fn_i),
        .wdata_i(ram_wdata),
        .wmask_i(ram_wmask),
        .re_i   (ram_re),
        .raddr_i(ram_raddr),
        .rdata_o(ram_rdata)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
        read_valid_q <= 1'b0;
        prefetch_q <= 1'b0;
      end else begin
        for (int f = 0; f < int'(F); f++) begin
          if (fn_flr_i[f]) begin
            valid_q[f] <= 1'b0;
          end else if (ram_we && 32'(wr_fn_i) == f) begin
            valid_q[f] <= 1'b1;
          end
        end
        if (ram_re) begin
          read_valid_q <= valid_q[ram_raddr];
        end
        prefetch_q <= prefetch;
      end
    end

    always_ff @(posedge clk) begin
      if (prefetch) begin
        start_fn_q <= enable_fn_i;
      end
      if (prefetch_q) begin
        start_q <= read_valid_q ? admin_word_t'(ram_rdata) : '0;
      end
    end

    // A host read meets a host write of the same word in stage 1, and the RAM
    // returns the old word. The dwords written are forwarded to stage 2.
    logic [  1:0] bypass_q;
    logic [63:12] bypass_data_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bypass_q <= '0;
      end else begin
        bypass_q <= '0;
        if (bar_read && ram_we && wr_fn_i == rd1_fn_i && wr_word_i == rd1_word_i) begin
          bypass_q <= wr_word_i[WORD_AQA] ? {wr_dword_i[1], 1'b0} : wr_dword_i;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (bar_read && ram_we) begin
        bypass_data_q <= wr_data_i[63:12];
      end
    end

    assign bypass = bypass_q;
    assign bypass_data = bypass_data_q;
    assign admin_read = read_valid_q ? admin_word_t'(ram_rdata) : '0;
    assign admin_start = start_q;
    assign start_fn_o = start_fn_q;

`ifndef SYNTHESIS
    a_start_prefetched :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_i != '0 |-> start_i == (F'(1) << start_fn_q) && !prefetch_q);

    a_enable_wait_one :
    assert property (@(posedge clk) disable iff (!rst_n) enable_write_i |=> !enable_hold_o);
`endif
  end else begin : g_flops
    admin_word_t admin_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        admin_q <= '0;
      end else if (fn_flr_i[0]) begin
        admin_q <= '0;
      end else if (writable_i[0]) begin
        if (wr_word_i[WORD_AQA] && wr_dword_i[1]) begin
          admin_q.asqs <= wr_data_i[43:32];
          admin_q.acqs <= wr_data_i[59:48];
        end
        if (wr_word_i[WORD_ASQ] && wr_dword_i[0]) admin_q.asq[31:12] <= wr_data_i[31:12];
        if (wr_word_i[WORD_ASQ] && wr_dword_i[1]) admin_q.asq[63:32] <= wr_data_i[63:32];
        if (wr_word_i[WORD_ACQ] && wr_dword_i[0]) admin_q.acq[31:12] <= wr_data_i[31:12];
        if (wr_word_i[WORD_ACQ] && wr_dword_i[1]) admin_q.acq[63:32] <= wr_data_i[63:32];
      end
    end

    assign admin_read = admin_q;
    assign bypass = '0;
    assign bypass_data = '0;
    assign admin_start = admin_q;
    assign start_fn_o = '0;
    assign enable_hold_o = 1'b0;
    assign rd_hold_o = 1'b0;

    logic unused_enable;
    assign unused_enable = ^{enable_write_i, enable_fn_i, rd1_fn_i, rd1_word_i, wr_fn_i, start_i};
  end

  // OUTPUTS
  always_comb begin
    rd2_data_o = '0;
    if (rd2_word_i[WORD_AQA]) rd2_data_o = {4'b0, admin_read.acqs, 4'b0, admin_read.asqs, 32'b0};
    if (rd2_word_i[WORD_ASQ]) rd2_data_o = {admin_read.asq, 12'b0};
    if (rd2_word_i[WORD_ACQ]) rd2_data_o = {admin_read.acq, 12'b0};
    if (bypass[0]) rd2_data_o[31:0] = {bypass_data[31:12], 12'b0};
    if (bypass[1]) begin
      rd2_data_o[63:32] = bypass_data[63:32];
      if (rd2_word_i[WORD_AQA]) rd2_data_o[63:32] = rd2_data_o[63:32] & 32'h0FFF_0FFF;
    end
  end

  assign start_sq_base_o = admin_start.asq[SX_HADDR_W-1:12];
  assign start_sq_size_o = admin_start.asqs;
  assign start_cq_base_o = admin_start.acq[SX_HADDR_W-1:12];
  assign start_cq_size_o = admin_start.acqs;

  logic unused_start;
  assign unused_start = ^{start_i, admin_start.asq[63:SX_HADDR_W], admin_start.acq[63:SX_HADDR_W],
      wr_data_i[11:0]};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_write_word_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_word_i));

  a_read_word_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      rd1_word_i
  ) && $onehot0(
      rd2_word_i
  ));
`endif

endmodule
