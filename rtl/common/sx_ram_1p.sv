// Single-port RAM with one cycle of read latency.
module sx_ram_1p #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256
) (
    input  logic                                       clk,
    input  logic                                       en_i,
    input  logic                                       we_i,
    input  logic [(DEPTH > 1 ? $clog2(DEPTH) : 1)-1:0] addr_i,
    input  logic [                          WIDTH-1:0] wdata_i,
    output logic [                          WIDTH-1:0] rdata_o
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // rdata_o changes only the cycle after a read and holds through writes and
  // idle cycles.
`ifdef SYNTHESIS
  // Arrays of 1,024 bits and more go into macros. In flops they cost about
  // four cells a bit with their write enables and read mux.
  localparam int unsigned MACRO_MIN_BITS = 1024;
  localparam bit USE_MACRO = (WIDTH * DEPTH >= MACRO_MIN_BITS);

  // MACRO SHAPES
  // Cost is the footprint in square microns from the platform LEF, grown by
  // the 2 um placement halo on every side.
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned cost;
  } shape_t;

  localparam int unsigned SHAPES = 11;
  localparam shape_t SHAPE_TABLE[SHAPES] = '{
      '{256, 256, 3278},  // fakeram7_256x256
      '{64, 256, 1892},  // fakeram7_64x256
      '{256, 128, 1823},  // fakeram_256x128
      '{256, 64, 953},  // fakeram_256x64
      '{256, 34, 595},  // fakeram7_256x34
      '{256, 32, 569},  // fakeram7_256x32
      '{128, 64, 530},  // fakeram7_128x64
      '{2048, 39, 4151},  // fakeram7_2048x39
      '{512, 8, 376},  // fakeram_512x8
      '{64, 28, 186},  // fakeram7_64x28
      '{32, 46, 153}  // fakeram_32x46
  };

  function automatic int unsigned tiles(input int unsigned shape);
    return ((DEPTH + SHAPE_TABLE[shape].depth - 1) / SHAPE_TABLE[shape].depth) *
        ((WIDTH + SHAPE_TABLE[shape].width - 1) / SHAPE_TABLE[shape].width);
  endfunction

  // Cheapest tiling, and the fewer macros on a tie
  function automatic int unsigned pick_shape();
    int unsigned best;
    int unsigned best_cost;
    int unsigned cost;
    best = 0;
    best_cost = tiles(0) * SHAPE_TABLE[0].cost;
    for (int unsigned shape = 1; shape < SHAPES; shape++) begin
      cost = tiles(shape) * SHAPE_TABLE[shape].cost;
      if (cost < best_cost || (cost == best_cost && tiles(shape) < tiles(best))) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int unsigned SHAPE = pick_shape();
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end

`ifdef SYNTHESIS
  if (USE_MACRO) begin : g_macros
    localparam int unsigned MACRO_DEPTH = SHAPE_TABLE[SHAPE].depth;
    localparam int unsigned MACRO_WIDTH = SHAPE_TABLE[SHAPE].width;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    // ADDRESS SPLIT
    logic [MACRO_ADDR_W+ROW_W-1:0] addr_wide;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [COLS*MACRO_WIDTH-1:0] rdata_rows[ROWS];

    assign addr_wide = (MACRO_ADDR_W + ROW_W)'(addr_i);
    assign macro_addr = addr_wide[MACRO_ADDR_W-1:0];
    assign row = addr_wide[MACRO_ADDR_W+:ROW_W];
    assign wdata_wide = (COLS * MACRO_WIDTH)'(wdata_i);

    // MACRO ARRAY
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic chip_enable;
      assign chip_enable = en_i && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;
        assign tile_wdata = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (SHAPE)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          8: begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          9: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_32x46
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

    // READ HOLD
    // The macro output is only defined the cycle after a read, and a write
    // also drives it, so the last read word is kept in flops.
    logic read_q;
    logic [ROW_W-1:0] row_q;
    logic [WIDTH-1:0] hold_q;

    always_ff @(posedge clk) begin
      read_q <= en_i && !we_i;
      if (en_i && !we_i) begin
        row_q <= row;
      end
      hold_q <= rdata_o;
    end

    assign rdata_o = read_q ? rdata_rows[row_q][WIDTH-1:0] : hold_q;
  end
`endif

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (WIDTH >= 1 && DEPTH >= 1)
    else $fatal(1, "sx_ram_1p: WIDTH and DEPTH must be at least 1");
  end

  if (2 ** ADDR_W != DEPTH) begin : g_addr_check
    a_addr_range :
    assert property (@(posedge clk) en_i |-> 32'(addr_i) < DEPTH);
  end
`endif

endmodule
