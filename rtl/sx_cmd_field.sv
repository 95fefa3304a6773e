// One SQE field held per fetch tag until the last beat of its entry.
module sx_cmd_field
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG,
    parameter int unsigned OFFSET = 0,  // byte offset in the entry
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic beat_valid_i,
    input sx_sqe_beat_t beat_i,
    output logic [WIDTH-1:0] field_o  // valid with the last beat of the entry
);

  localparam int unsigned BeatBytes = CFG.axi_data_width / 8;
  localparam int unsigned Beats = 512 / CFG.axi_data_width;
  localparam int unsigned FieldBeat = OFFSET / BeatBytes;
  localparam int unsigned Lane = (OFFSET % BeatBytes) * 8;

  logic [WIDTH-1:0] beat_field;

  assign beat_field = beat_i.data[Lane+:WIDTH];

  if (FieldBeat == Beats - 1) begin : g_direct
    logic unused_inputs;

    assign unused_inputs = ^{clk, beat_valid_i, beat_i};
    assign field_o = beat_field;

  end else begin : g_held
    logic [WIDTH-1:0] held_q[CFG.fetch_tags];
    logic unused_beat;

    always_ff @(posedge clk) begin
      if (beat_valid_i && 32'(beat_i.beat) == FieldBeat) begin
        held_q[beat_i.tag] <= beat_field;
      end
    end

    assign unused_beat = ^beat_i;
    assign field_o = held_q[beat_i.tag];
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (Lane + WIDTH <= CFG.axi_data_width)
    else $fatal(1, "sx_cmd_field: field at byte %0d straddles two beats", OFFSET);
  end
`endif

endmodule
