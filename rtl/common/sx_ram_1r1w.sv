// Two-port RAM with one write port, one read port and a bit write mask.
module sx_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,

    input logic                                       we_i,
    input logic [(DEPTH > 1 ? $clog2(DEPTH) : 1)-1:0] waddr_i,
    input logic [                          WIDTH-1:0] wdata_i,
    input logic [                          WIDTH-1:0] wmask_i,

    input  logic                                       re_i,
    input  logic [(DEPTH > 1 ? $clog2(DEPTH) : 1)-1:0] raddr_i,
    output logic [                          WIDTH-1:0] rdata_o
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // A read of the address written in the same cycle returns the old data, so
  // callers forward when they need the new value. rdata_o changes only the
  // cycle after a read.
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

  localparam int unsigned SHAPES = 3;
  localparam shape_t SHAPE_TABLE[SHAPES] = '{
      '{128, 64, 465},  // fakeregfile_128x64
      '{64, 64, 396},  // fakeregfile_64x64
      '{32, 46, 210}  // fakeregfile_32x46
  };

  // Narrow tables fold several entries into one macro word, written through
  // the mask, because a 256 x 8 queue would otherwise take a 2 KiB macro pair.
  localparam int unsigned MAX_FOLD = 8;

  function automatic int unsigned tiles(input int unsigned shape, input int unsigned fold);
    return ((DEPTH + fold * SHAPE_TABLE[shape].depth - 1) / (fold * SHAPE_TABLE[shape].depth)) *
        ((WIDTH * fold + SHAPE_TABLE[shape].width - 1) / SHAPE_TABLE[shape].width);
  endfunction

  // A fold is allowed only where the folded word fits one macro column
  function automatic bit fold_fits(input int unsigned shape, input int unsigned fold);
    return fold == 1 || (WIDTH * fold <= SHAPE_TABLE[shape].width && fold < DEPTH);
  endfunction

  // Fewest macro bits, because the SRAM limit counts every macro at its full
  // capacity, then the smaller footprint. Returns shape * 16 + fold.
  function automatic int unsigned pick_shape();
    int unsigned best;
    int unsigned best_fold;
    int unsigned best_bits;
    int unsigned best_cost;
    int unsigned bits;
    int unsigned cost;
    best = 0;
    best_fold = 1;
    best_bits = tiles(0, 1) * SHAPE_TABLE[0].depth * SHAPE_TABLE[0].width;
    best_cost = tiles(0, 1) * SHAPE_TABLE[0].cost;
    for (int unsigned shape = 0; shape < SHAPES; shape++) begin
      for (int unsigned fold = 1; fold <= MAX_FOLD; fold = fold * 2) begin
        if (fold_fits(shape, fold)) begin
          bits = tiles(shape, fold) * SHAPE_TABLE[shape].depth * SHAPE_TABLE[shape].width;
          cost = tiles(shape, fold) * SHAPE_TABLE[shape].cost;
          if (bits < best_bits || (bits == best_bits && cost < best_cost)) begin
            best = shape;
            best_fold = fold;
            best_bits = bits;
            best_cost = cost;
          end
        end
      end
    end
    return best * 16 + best_fold;
  endfunction

  localparam int unsigned PICK = pick_shape();
  localparam int unsigned SHAPE = PICK / 16;
  localparam int unsigned FOLD = PICK % 16;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (we_i) begin
        for (int b = 0; b < int'(WIDTH); b++) begin
          if (wmask_i[b]) begin
            mem[waddr_i][b] <= wdata_i[b];
          end
        end
      end

      if (re_i) begin
        rdata_q <= mem[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifdef SYNTHESIS
  if (USE_MACRO) begin : g_macros
    localparam int unsigned MACRO_DEPTH = SHAPE_TABLE[SHAPE].depth;
    localparam int unsigned MACRO_WIDTH = SHAPE_TABLE[SHAPE].width;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned LANE_W = (FOLD > 1) ? $clog2(FOLD) : 1;
    localparam int unsigned WORDS = (DEPTH + FOLD - 1) / FOLD;
    localparam int unsigned WORD_W = WIDTH * FOLD;
    localparam int unsigned ROWS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WORD_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    // ADDRESS SPLIT
    logic [MACRO_ADDR_W+ROW_W-1:0] waddr_wide;
    logic [MACRO_ADDR_W+ROW_W-1:0] raddr_wide;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [LANE_W-1:0] write_lane;
    logic [LANE_W-1:0] read_lane;
    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [COLS*MACRO_WIDTH-1:0] wmask_wide;
    logic [COLS*MACRO_WIDTH-1:0] rdata_rows[ROWS];

    if (FOLD > 1) begin : g_fold
      assign waddr_wide = (MACRO_ADDR_W + ROW_W)'(waddr_i >> LANE_W);
      assign raddr_wide = (MACRO_ADDR_W + ROW_W)'(raddr_i >> LANE_W);
      assign write_lane = waddr_i[LANE_W-1:0];
      assign read_lane = raddr_i[LANE_W-1:0];
      assign wdata_wide = (COLS * MACRO_WIDTH)'({FOLD{wdata_i}});
      assign wmask_wide = (COLS * MACRO_WIDTH)'(WORD_W'(wmask_i) << (write_lane * WIDTH));
    end else begin : g_flat
      assign waddr_wide = (MACRO_ADDR_W + ROW_W)'(waddr_i);
      assign raddr_wide = (MACRO_ADDR_W + ROW_W)'(raddr_i);
      assign write_lane = '0;
      assign read_lane = '0;
      assign wdata_wide = (COLS * MACRO_WIDTH)'(wdata_i);
      assign wmask_wide = (COLS * MACRO_WIDTH)'(wmask_i);
    end

    assign macro_waddr = waddr_wide[MACRO_ADDR_W-1:0];
    assign macro_raddr = raddr_wide[MACRO_ADDR_W-1:0];
    assign write_row = waddr_wide[MACRO_ADDR_W+:ROW_W];
    assign read_row = raddr_wide[MACRO_ADDR_W+:ROW_W];

    // MACRO ARRAY
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic write_enable;
      logic read_enable;
      assign write_enable = we_i && (write_row == ROW_W'(r));
      assign read_enable  = re_i && (read_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_wmask;
        logic [MACRO_WIDTH-1:0] tile_rdata;
        assign tile_wdata = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign tile_wmask = wmask_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (SHAPE)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
        endcase
      end
    end

    // READ HOLD
    // The macro output is only defined the cycle after a read, so the last
    // read word is kept in flops.
    logic read_q;
    logic [ROW_W-1:0] read_row_q;
    logic [LANE_W-1:0] read_lane_q;
    logic [WIDTH-1:0] hold_q;
    logic [COLS*MACRO_WIDTH-1:0] read_word;

    always_ff @(posedge clk) begin
      read_q <= re_i;
      if (re_i) begin
        read_row_q  <= read_row;
        read_lane_q <= read_lane;
      end
      hold_q <= rdata_o;
    end

    assign read_word = rdata_rows[read_row_q] >> (read_lane_q * WIDTH);
    assign rdata_o = read_q ? read_word[WIDTH-1:0] : hold_q;
  end
`endif

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (WIDTH >= 1 && DEPTH >= 1)
    else $fatal(1, "sx_ram_1r1w: WIDTH and DEPTH must be at least 1");
  end

  if (2 ** ADDR_W != DEPTH) begin : g_addr_check
    a_write_addr_range :
    assert property (@(posedge clk) we_i |-> 32'(waddr_i) < DEPTH);

    a_read_addr_range :
    assert property (@(posedge clk) re_i |-> 32'(raddr_i) < DEPTH);
  end
`endif

endmodule
