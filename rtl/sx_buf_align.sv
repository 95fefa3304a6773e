// Byte-lane aligner that shifts one piece at a time to a new lane offset.
module sx_buf_align
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG,
    localparam int unsigned DataW = CFG.axi_data_width,
    localparam int unsigned Bytes = DataW / 8,
    localparam int unsigned LaneW = $clog2(Bytes)
) (
    input logic clk,
    input logic rst_n,

    // piece jobs
    input  logic                      job_valid_i,
    output logic                      job_ready_o,
    input  logic [         LaneW-1:0] job_in_lane_i,
    input  logic [         LaneW-1:0] job_out_lane_i,
    input  logic [SX_PIECE_LEN_W-1:0] job_length_i,

    // beats in input alignment
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [DataW-1:0] in_data_i,
    output logic             in_select_o, // parity of the input beat wanted

    // beats in output alignment
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [DataW-1:0] out_data_o,
    output logic [Bytes-1:0] out_strb_o,
    output logic             out_last_o,

    output logic idle_o
);

  localparam int unsigned BeatW = $clog2(512 / Bytes + 2);
  localparam int unsigned SpanW = SX_PIECE_LEN_W + 1;

  function automatic logic [DataW-1:0] rotate_down(input logic [DataW-1:0] data,
                                                   input logic [LaneW-1:0] amount);
    logic [DataW-1:0] result;
    result = data;
    for (int level = 0; level < int'(LaneW); level++) begin
      if (amount[level]) begin
        result = (result >> (8 << level)) | (result << (DataW - (8 << level)));
      end
    end
    return result;
  endfunction

  function automatic logic [Bytes-1:0] lanes_from(input logic [LaneW-1:0] lane);
    logic [Bytes-1:0] mask;
    for (int j = 0; j < int'(Bytes); j++) begin
      mask[j] = (LaneW'(j) >= lane);
    end
    return mask;
  endfunction

  // JOB DECODE
  // A piece needs one priming step when its input offset is larger than its
  // output offset, because output beat k then takes lanes of input beats k
  // and k + 1.
  logic [SpanW-1:0] in_span;
  logic [SpanW-1:0] out_span;
  logic [BeatW-1:0] job_in_beats;
  logic [BeatW-1:0] job_out_beats;
  logic             job_prime;
  logic [LaneW-1:0] job_last_lane;

  assign in_span = SpanW'(job_in_lane_i) + SpanW'(job_length_i) + SpanW'(Bytes - 1);
  assign out_span = SpanW'(job_out_lane_i) + SpanW'(job_length_i) + SpanW'(Bytes - 1);
  assign job_in_beats = BeatW'(in_span >> LaneW);
  assign job_out_beats = BeatW'(out_span >> LaneW);
  assign job_prime = job_in_lane_i > job_out_lane_i;
  assign job_last_lane = job_out_lane_i + LaneW'(job_length_i) - LaneW'(1);

  // JOB REGISTER
  logic             job_valid_q;
  logic [LaneW-1:0] rotate_q;
  logic             prime_q;
  logic [BeatW-1:0] in_beats_q;
  logic [BeatW-1:0] last_step_q;
  logic [Bytes-1:0] first_strb_q;
  logic [Bytes-1:0] last_strb_q;
  logic [BeatW-1:0] step_q;

  // STEP
  logic             needs_input;
  logic             step_last;
  logic             step_fire;
  logic             step_emit;
  logic             step_first_out;
  logic [Bytes-1:0] step_strb;
  logic             s1_accept;

  assign needs_input = step_q < in_beats_q;
  assign step_last = step_q == last_step_q;
  assign step_emit = !(prime_q && step_q == '0);
  assign step_first_out = step_q == BeatW'(prime_q);
  assign step_strb = (step_first_out ? first_strb_q : '1) & (step_last ? last_strb_q : '1);

  assign step_fire = job_valid_q && s1_accept && (!needs_input || in_valid_i);
  assign in_ready_o = job_valid_q && s1_accept && needs_input;
  assign in_select_o = step_q[0];
  assign job_ready_o = !job_valid_q || (step_fire && step_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      step_q <= '0;
    end else if (job_ready_o) begin
      job_valid_q <= job_valid_i;
      step_q <= '0;
    end else if (step_fire) begin
      step_q <= step_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job_ready_o && job_valid_i) begin
      rotate_q <= job_in_lane_i - job_out_lane_i;
      prime_q <= job_prime;
      in_beats_q <= job_in_beats;
      last_step_q <= job_out_beats + BeatW'(job_prime) - 1'b1;
      first_strb_q <= lanes_from(job_out_lane_i);
      last_strb_q <= ~(lanes_from(job_last_lane) << 1);
    end
  end

  // PIPELINE CONTROL
  logic             s1_valid_q;
  logic [DataW-1:0] s1_data_q;
  logic [LaneW-1:0] s1_rotate_q;
  logic             s1_emit_q;
  logic [Bytes-1:0] s1_strb_q;
  logic             s1_last_q;

  logic             s2_valid_q;
  logic [DataW-1:0] s2_data_q;
  logic [Bytes-1:0] s2_current_q;  // lanes taken from this beat, the rest from the previous
  logic             s2_emit_q;
  logic [Bytes-1:0] s2_strb_q;
  logic             s2_last_q;

  logic [DataW-1:0] previous_q;
  logic             out_valid_q;
  logic [DataW-1:0] out_data_q;
  logic [Bytes-1:0] out_strb_q;
  logic             out_last_q;

  logic             s3_accept;
  logic             s2_move;
  logic             s2_accept;
  logic             s1_move;

  assign s3_accept = !out_valid_q || out_ready_i;
  assign s2_move   = s2_valid_q && (!s2_emit_q || s3_accept);
  assign s2_accept = !s2_valid_q || s2_move;
  assign s1_move   = s1_valid_q && s2_accept;
  assign s1_accept = !s1_valid_q || s1_move;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (s1_accept) begin
        s1_valid_q <= step_fire;
      end
      if (s2_accept) begin
        s2_valid_q <= s1_move;
      end
      if (s3_accept) begin
        out_valid_q <= s2_move && s2_emit_q;
      end
    end
  end

  // STEP TO ROTATE
  always_ff @(posedge clk) begin
    if (s1_accept && step_fire) begin
      s1_data_q   <= in_data_i;
      s1_rotate_q <= rotate_q;
      s1_emit_q   <= step_emit;
      s1_strb_q   <= step_strb;
      s1_last_q   <= step_last;
    end
  end

  // ROTATE
  always_ff @(posedge clk) begin
    if (s1_move) begin
      s2_data_q <= rotate_down(s1_data_q, s1_rotate_q);
      s2_current_q <= lanes_from(LaneW'(0) - s1_rotate_q);
      s2_emit_q <= s1_emit_q;
      s2_strb_q <= s1_strb_q;
      s2_last_q <= s1_last_q;
    end
  end

  // MERGE
  always_ff @(posedge clk) begin
    if (s2_move) begin
      previous_q <= s2_data_q;
    end
    if (s2_move && s2_emit_q && s3_accept) begin
      for (int j = 0; j < int'(Bytes); j++) begin
        out_data_q[j*8+:8] <= s2_current_q[j] ? s2_data_q[j*8+:8] : previous_q[j*8+:8];
      end
      out_strb_q <= s2_strb_q;
      out_last_q <= s2_last_q;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o = out_data_q;
  assign out_strb_o = out_strb_q;
  assign out_last_o = out_last_q;
  assign idle_o = !job_valid_q && !s1_valid_q && !s2_valid_q && !out_valid_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_job_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid_i && job_ready_o |-> job_length_i != '0 && job_length_i <= SX_PIECE_LEN_W'(512));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      {out_data_o, out_strb_o, out_last_o}
  ));

  a_strobe_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o |-> out_strb_o != '0);
`endif

endmodule
