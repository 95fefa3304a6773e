// SQE fields held per fetch tag in one RAM until the last beat of the entry.
module sx_cmd_field
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG,
    parameter int unsigned FIELDS = 1,
    parameter int unsigned OFFSET[FIELDS] = '{0},  // byte offsets in the entry
    parameter int unsigned WIDTH[FIELDS] = '{32},
    parameter int unsigned TOTAL_W = 32  // sum of the widths
) (
    input logic clk,
    input logic rst_n,
    input logic beat_valid_i,
    input sx_sqe_beat_t beat_i,
    output logic [TOTAL_W-1:0] fields_o  // first field in the top bits, a cycle after the last beat
);

  localparam int unsigned BEAT_BYTES = CFG.axi_data_width / 8;
  localparam int unsigned BEATS = 512 / CFG.axi_data_width;
  localparam int unsigned TAG_W = $clog2(CFG.fetch_tags);

  // FIELD LAYOUT
  function automatic bit held(input int unsigned offset);
    return (offset / BEAT_BYTES) != BEATS - 1;
  endfunction

  function automatic int unsigned held_position(input int unsigned field);
    int unsigned position;
    position = 0;
    for (int unsigned f = 0; f < field; f++) begin
      if (held(OFFSET[f])) begin
        position += WIDTH[f];
      end
    end
    return position;
  endfunction

  function automatic int unsigned out_position(input int unsigned field);
    int unsigned position;
    position = TOTAL_W;
    for (int unsigned f = 0; f <= field; f++) begin
      position -= WIDTH[f];
    end
    return position;
  endfunction

  localparam int unsigned HELD_W = held_position(FIELDS);

  logic last_beat;

  assign last_beat = beat_valid_i && 32'(beat_i.beat) == BEATS - 1;

  // WRITE STAGE
  // Held fields reach the RAM a cycle after their beat, from flops, because
  // the beat number at the port fans out to every mask bit and the input
  // delay of a unit port leaves too little of the cycle for that. A last beat
  // that reads the word while its previous beat is being written takes that
  // beat's fields from the stage instead of the RAM.
  //
  // The mask and the stage select of a last beat come from flops of their
  // own, one-hot by beat. A mask bit drives the macro mask pin of every held
  // bit of its beat, so a select decoded from it would wait for that net.
  localparam int unsigned HELD_BEATS = BEATS - 1;

  logic write_q;
  logic [HELD_BEATS-1:0] forward_q;  // beat in the stage, for a last beat of its tag
  logic [TAG_W-1:0] write_tag_q;
  logic [HELD_BEATS-1:0] write_beat_q;  // one-hot beat in the stage
  logic [HELD_BEATS-1:0] beat_select;
  logic [HELD_W-1:0] write_data_q;
  logic [HELD_W-1:0] beat_data;
  logic [HELD_W-1:0] held_wmask;
  logic [HELD_W-1:0] held_rdata;

  for (genvar b = 0; b < HELD_BEATS; b++) begin : g_beat
    assign beat_select[b] = 32'(beat_i.beat) == b;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q   <= 1'b0;
      forward_q <= '0;
    end else begin
      write_q <= beat_valid_i && !last_beat;
      forward_q <= {HELD_BEATS{last_beat && write_q && write_tag_q == TAG_W'(beat_i.tag)}} &
          write_beat_q;
    end
  end

  // Loaded by write beats only, so a last beat finds its previous beat here
  always_ff @(posedge clk) begin
    if (beat_valid_i && !last_beat) begin
      write_tag_q  <= TAG_W'(beat_i.tag);
      write_beat_q <= beat_select;
      write_data_q <= beat_data;
    end
  end

  // HELD FIELDS
  // Every earlier beat writes its own fields through the mask, and the last
  // beat reads the word, so all fields appear together a cycle later.
  for (genvar f = 0; f < FIELDS; f++) begin : g_field
    localparam int unsigned FIELD_BEAT = OFFSET[f] / BEAT_BYTES;
    localparam int unsigned LANE = (OFFSET[f] % BEAT_BYTES) * 8;
    localparam int unsigned OUT = out_position(f);

    if (held(OFFSET[f])) begin : g_held
      localparam int unsigned POSITION = held_position(f);
      logic take_stage;

      assign beat_data[POSITION+:WIDTH[f]] = beat_i.data[LANE+:WIDTH[f]];

      // With two beats only beat 0 writes, so the mask is constant
      if (BEATS == 2) begin : g_one_beat
        assign held_wmask[POSITION+:WIDTH[f]] = '1;
        assign take_stage = forward_q[0];
      end else begin : g_beat_mask
        assign held_wmask[POSITION+:WIDTH[f]] = {WIDTH[f]{write_beat_q[FIELD_BEAT]}};
        assign take_stage = forward_q[FIELD_BEAT];
      end
      assign fields_o[OUT+:WIDTH[f]] = take_stage ? write_data_q[POSITION+:WIDTH[f]] :
          held_rdata[POSITION+:WIDTH[f]];

    end else begin : g_direct
      logic [WIDTH[f]-1:0] field_q;

      always_ff @(posedge clk) begin
        if (last_beat) begin
          field_q <= beat_i.data[LANE+:WIDTH[f]];
        end
      end

      assign fields_o[OUT+:WIDTH[f]] = field_q;
    end
  end

  sx_ram_1r1w #(
      .WIDTH(HELD_W),
      .DEPTH(CFG.fetch_tags)
  ) u_held (
      .clk    (clk),
      .we_i   (write_q),
      .waddr_i(write_tag_q),
      .wdata_i(write_data_q),
      .wmask_i(held_wmask),
      .re_i   (last_beat),
      .raddr_i(TAG_W'(beat_i.tag)),
      .rdata_o(held_rdata)
  );

  logic unused_beat;

  assign unused_beat = ^beat_i;

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    int unsigned total;
    total = 0;
    for (int unsigned f = 0; f < FIELDS; f++) begin
      total += WIDTH[f];
      assert ((OFFSET[f] % BEAT_BYTES) * 8 + WIDTH[f] <= CFG.axi_data_width)
      else $fatal(1, "sx_cmd_field: field at byte %0d straddles two beats", OFFSET[f]);
    end
    assert (total == TOTAL_W)
    else $fatal(1, "sx_cmd_field: TOTAL_W %0d, fields add up to %0d", TOTAL_W, total);
    assert (HELD_W > 0)
    else $fatal(1, "sx_cmd_field: every field is in the last beat");
  end
`endif

endmodule
