// Host write staging: reads data SRAM, aligns to the host address and offers whole bursts.
module sx_buf_stage
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic             clk,
    input logic             rst_n,
    input logic [SX_FN-1:0] drain_i,

    input  logic       rpiece_valid_i,
    output logic       rpiece_ready_o,
    input  sx_rpiece_t rpiece_i,

    // data SRAM read channels
    output logic        ar_valid_o,
    input  logic        ar_ready_i,
    output sx_sram_ax_t ar_o,
    input  logic        r_valid_i,
    output logic        r_ready_o,
    input  sx_sram_r_t  r_i,

    // host write burst
    output logic        aw_valid_o,
    input  logic        aw_ready_i,
    output sx_host_ax_t aw_o,
    output logic        w_valid_o,
    input  logic        w_ready_i,
    output sx_host_w_t  w_o,

    output logic idle_o
);

  localparam int unsigned DATA_W = CFG.axi_data_width;
  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned LANE_W = $clog2(BYTES);
  localparam int unsigned HOST_W = CFG.host_addr_bits;
  localparam int unsigned BEAT_W = $clog2(512 / BYTES + 2);
  localparam int unsigned SPAN_W = SX_PIECE_LEN_W + 1;
  localparam int unsigned LAST_W = SX_PIECE_LEN_W - 1;
  localparam int unsigned LINES = 2048 / BYTES;
  localparam int unsigned PTR_W = $clog2(LINES);
  localparam int unsigned PAGE_BEATS = 4096 / BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS);
  localparam int unsigned PIECE_SLOTS = 4;
  localparam int unsigned PIECE_W = $clog2(PIECE_SLOTS);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  function automatic logic [BYTES-1:0] lanes_from(input logic [LANE_W-1:0] lane);
    logic [BYTES-1:0] mask;
    for (int j = 0; j < int'(BYTES); j++) begin
      mask[j] = (LANE_W'(j) >= lane);
    end
    return mask;
  endfunction

  typedef struct packed {
    logic [SX_FN_W-1:0] fn;
    logic [HOST_W-1:0]  host;
    logic [LANE_W-1:0]  sram_lane;
    logic [LAST_W-1:0]  last_byte;  // length - 1
  } piece_t;

  // READY AFTER RESET
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // PIECE ACCEPT
  // Staging lines for the whole host burst are taken before the SRAM read
  // is issued, so aligned beats can always be written and R never stalls on
  // space. A drain of its function stops a new piece here. Pieces of that
  // function already taken run to the host write mux, which drops their
  // bursts, and their SRAM reads are not issued.
  logic   [SPAN_W-1:0] sram_span;
  logic   [SPAN_W-1:0] host_span;
  logic   [BEAT_W-1:0] sram_beats;
  logic   [BEAT_W-1:0] host_beats;
  logic   [   PTR_W:0] free_lines_q;
  logic   [ PIECE_W:0] waiting_q;  // pieces taken whose AW has not been taken
  logic                reading_q;
  logic                read_job_take;
  logic                piece_accept;
  piece_t              piece_next;

  assign sram_span = SPAN_W'(rpiece_i.sram_addr[LANE_W-1:0]) + SPAN_W'(rpiece_i.length) +
      SPAN_W'(BYTES - 1);
  assign host_span = SPAN_W'(rpiece_i.host_addr[LANE_W-1:0]) + SPAN_W'(rpiece_i.length) +
      SPAN_W'(BYTES - 1);
  assign sram_beats = BEAT_W'(sram_span >> LANE_W);
  assign host_beats = BEAT_W'(host_span >> LANE_W);

  assign rpiece_ready_o = live_q && !drain_i[rpiece_i.fn] && read_job_take &&
      32'(waiting_q) < PIECE_SLOTS &&
      (PTR_W + 1)'(host_beats) <= free_lines_q;
  assign piece_accept = rpiece_valid_i && rpiece_ready_o;

  assign piece_next.fn = rpiece_i.fn;
  assign piece_next.host = rpiece_i.host_addr[HOST_W-1:0];
  assign piece_next.sram_lane = rpiece_i.sram_addr[LANE_W-1:0];
  assign piece_next.last_byte = LAST_W'(rpiece_i.length - 1'b1);

  // PIECE TABLE
  logic [PIECE_W-1:0] accept_ptr_q;
  logic [PIECE_W-1:0] align_ptr_q;
  logic [PIECE_W-1:0] send_ptr_q;
  logic [  PIECE_W:0] unaligned_q;  // pieces taken whose aligner job has not started
  logic               align_job_ready;
  logic               align_job_take;
  logic               host_job_take;
  logic               aw_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_ptr_q <= '0;
      align_ptr_q <= '0;
      send_ptr_q <= '0;
      waiting_q <= '0;
      unaligned_q <= '0;
    end else begin
      if (piece_accept) begin
        accept_ptr_q <= accept_ptr_q + 1'b1;
      end
      if (align_job_take) begin
        align_ptr_q <= align_ptr_q + 1'b1;
      end
      if (aw_fire) begin
        send_ptr_q <= send_ptr_q + 1'b1;
      end
      waiting_q   <= waiting_q + (PIECE_W + 1)'(piece_accept) - (PIECE_W + 1)'(aw_fire);
      unaligned_q <= unaligned_q + (PIECE_W + 1)'(piece_accept) - (PIECE_W + 1)'(align_job_take);
    end
  end

  piece_t pieces_q[PIECE_SLOTS];

  always_ff @(posedge clk) begin
    if (piece_accept) begin
      pieces_q[accept_ptr_q] <= piece_next;
    end
  end

  // SRAM READ REQUESTS
  // A read that crosses a 4 KiB SRAM boundary is split in two bursts. The
  // beats still arrive in order on the single read ID. A burst whose
  // function drains is not issued and stands in as zero beats, which reach
  // the aligner once every issued beat is in, so the staging pipeline stays
  // in step. A burst of another function is issued only after the stand-in
  // beats before it, so its beats cannot pass them.
  logic [SX_SRAM_ADDR_W-LANE_W-1:0] read_addr_q;
  logic [              SX_FN_W-1:0] read_fn_q;
  logic                             read_drain;
  logic [                  PTR_W:0] issued_beats_q;  // SRAM read beats requested and not yet in
  logic [                  PTR_W:0] stand_in_beats_q;
  logic [               BEAT_W-1:0] read_left_q;
  logic [                 PAGE_W:0] page_left;
  logic [               BEAT_W-1:0] burst_beats;
  logic                             burst_fire;
  logic                             burst_final;
  logic                             ar_valid_q;
  logic [SX_SRAM_ADDR_W-LANE_W-1:0] ar_addr_q;
  logic [               BEAT_W-1:0] ar_len_q;

  assign page_left = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(read_addr_q[PAGE_W-1:0]);
  assign burst_beats = (32'(read_left_q) > 32'(page_left)) ? BEAT_W'(page_left) : read_left_q;
  assign read_drain = drain_i[read_fn_q];
  assign burst_fire = reading_q && (!ar_valid_q || ar_ready_i) &&
      (read_drain || (stand_in_beats_q == '0));
  assign burst_final = burst_beats == read_left_q;
  assign read_job_take = !reading_q || (burst_fire && burst_final);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q  <= 1'b0;
      ar_valid_q <= 1'b0;
    end else begin
      if (piece_accept) begin
        reading_q <= 1'b1;
      end else if (burst_fire && burst_final) begin
        reading_q <= 1'b0;
      end
      if (!ar_valid_q || ar_ready_i) begin
        ar_valid_q <= burst_fire && !read_drain;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (piece_accept) begin
      read_fn_q   <= rpiece_i.fn;
      read_addr_q <= rpiece_i.sram_addr[SX_SRAM_ADDR_W-1:LANE_W];
      read_left_q <= sram_beats;
    end else if (burst_fire) begin
      read_addr_q <= read_addr_q + (SX_SRAM_ADDR_W - LANE_W)'(burst_beats);
      read_left_q <= read_left_q - burst_beats;
    end
    if (burst_fire) begin
      ar_addr_q <= read_addr_q;
      ar_len_q  <= burst_beats - 1'b1;
    end
  end

  always_comb begin
    ar_o = '0;
    ar_o.addr = {ar_addr_q, LANE_W'(0)};
    ar_o.len = 8'(ar_len_q);
    ar_o.size = 3'(LANE_W);
    ar_o.burst = BURST_INCR;
  end

  assign ar_valid_o = ar_valid_q;

  // SRAM READ DATA
  logic stand_in;
  logic r_take;
  logic align_in_ready;

  assign r_ready_o = align_in_ready && live_q;
  assign r_take = r_valid_i && r_ready_o;
  assign stand_in = (stand_in_beats_q != '0) && (issued_beats_q == '0) && align_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_beats_q   <= '0;
      stand_in_beats_q <= '0;
    end else begin
      issued_beats_q <= issued_beats_q - (PTR_W + 1)'(r_take) +
          ((burst_fire && !read_drain) ? (PTR_W + 1)'(burst_beats) : '0);
      stand_in_beats_q <= stand_in_beats_q - (PTR_W + 1)'(stand_in) +
          ((burst_fire && read_drain) ? (PTR_W + 1)'(burst_beats) : '0);
    end
  end

  // ALIGNER
  // Its output is written to the staging buffer in the same cycle, and space
  // was reserved at accept, so the output never waits.
  piece_t              align_piece;
  logic                align_job_valid;
  logic                aligned_valid;
  logic   [DATA_W-1:0] aligned_data;
  logic   [ BYTES-1:0] aligned_strb;
  logic                aligned_last;
  logic                align_select;
  logic                align_idle;

  assign align_piece = pieces_q[align_ptr_q];
  assign align_job_valid = unaligned_q != '0;
  assign align_job_take = align_job_valid && align_job_ready;

  sx_buf_align #(
      .CFG(CFG)
  ) u_align (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid_i   (align_job_valid),
      .job_ready_o   (align_job_ready),
      .job_in_lane_i (align_piece.sram_lane),
      .job_out_lane_i(align_piece.host[LANE_W-1:0]),
      .job_length_i  (SX_PIECE_LEN_W'(align_piece.last_byte) + 1'b1),
      .in_valid_i    ((r_valid_i && live_q) || stand_in),
      .in_ready_o    (align_in_ready),
      .in_data_i     (stand_in ? '0 : r_i.data),
      .in_select_o   (align_select),
      .out_valid_o   (aligned_valid),
      .out_ready_i   (1'b1),
      .out_data_o    (aligned_data),
      .out_strb_o    (aligned_strb),
      .out_last_o    (aligned_last),
      .idle_o        (align_idle)
  );

  // STAGING BUFFER
  logic [ PTR_W-1:0] write_ptr_q;
  logic [ PTR_W-1:0] read_ptr_q;
  logic              read_fire;
  logic [DATA_W-1:0] stage_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (aligned_valid) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read_fire) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  sx_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(LINES)
  ) u_ram (
      .clk    (clk),
      .we_i   (aligned_valid),
      .waddr_i(write_ptr_q),
      .wdata_i(aligned_data),
      .wmask_i('1),
      .re_i   (read_fire),
      .raddr_i(read_ptr_q),
      .rdata_o(stage_data)
  );

  // HOST BURST ISSUE
  // Lines written but not yet handed to a burst. The oldest piece goes out
  // once all of its lines are in. Its table entry drives the AW and is freed
  // when the AW is taken.
  piece_t              send_piece;
  logic   [SPAN_W-1:0] send_span;
  logic   [BEAT_W-1:0] send_beats;
  logic   [   PTR_W:0] ready_lines_q;
  logic                sending_q;
  logic   [BEAT_W-1:0] send_left_q;
  logic                send_first_q;
  logic   [LANE_W-1:0] first_lane_q;
  logic   [LANE_W-1:0] last_lane_q;
  logic                send_final;
  logic                aw_valid_q;
  logic                w_valid_q;
  logic   [ BYTES-1:0] first_mask;
  logic   [ BYTES-1:0] last_mask;
  logic   [ BYTES-1:0] w_strb_q;
  logic                w_last_q;

  assign send_piece = pieces_q[send_ptr_q];
  assign send_span = SPAN_W'(send_piece.host[LANE_W-1:0]) + SPAN_W'(send_piece.last_byte) +
      SPAN_W'(BYTES);
  assign send_beats = BEAT_W'(send_span >> LANE_W);

  assign first_mask = send_first_q ? lanes_from(first_lane_q) : '1;
  assign last_mask = send_final ? ~(lanes_from(last_lane_q) << 1) : '1;

  // The staging RAM output register is the W data register. It holds until
  // the next read, so a line is read only when the beat before it is taken.
  assign read_fire = sending_q && (!w_valid_q || w_ready_i);
  assign send_final = send_left_q == BEAT_W'(1);
  assign host_job_take = waiting_q != '0 && !aw_valid_q &&
      (PTR_W + 1)'(send_beats) <= ready_lines_q && (!sending_q || (read_fire && send_final));
  assign aw_fire = aw_valid_q && aw_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_lines_q <= (PTR_W + 1)'(LINES);
      ready_lines_q <= '0;
      sending_q <= 1'b0;
      aw_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
    end else begin
      free_lines_q <= free_lines_q - (piece_accept ? (PTR_W + 1)'(host_beats) : '0) +
          (PTR_W + 1)'(read_fire);
      ready_lines_q <= ready_lines_q + (PTR_W + 1)'(aligned_valid) -
          (host_job_take ? (PTR_W + 1)'(send_beats) : '0);
      if (host_job_take) begin
        sending_q <= 1'b1;
      end else if (read_fire && send_final) begin
        sending_q <= 1'b0;
      end
      if (host_job_take) begin
        aw_valid_q <= 1'b1;
      end else if (aw_ready_i) begin
        aw_valid_q <= 1'b0;
      end
      if (read_fire) begin
        w_valid_q <= 1'b1;
      end else if (w_ready_i) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_job_take) begin
      send_left_q  <= send_beats;
      send_first_q <= 1'b1;
      first_lane_q <= send_piece.host[LANE_W-1:0];
      last_lane_q  <= send_piece.host[LANE_W-1:0] + LANE_W'(send_piece.last_byte);
    end else if (read_fire) begin
      send_left_q  <= send_left_q - 1'b1;
      send_first_q <= 1'b0;
    end
    if (read_fire) begin
      w_strb_q <= first_mask & last_mask;
      w_last_q <= send_final;
    end
  end

  always_comb begin
    aw_o = '0;
    aw_o.user = send_piece.fn;
    aw_o.id = SX_ID_WRITE;
    aw_o.addr = SX_HOST_ADDR_W'(send_piece.host);
    aw_o.len = 8'(send_beats - 1'b1);
    aw_o.size = 3'(LANE_W);
    aw_o.burst = BURST_INCR;
  end

  assign aw_valid_o = aw_valid_q;

  // HOST WRITE DATA
  assign w_valid_o = w_valid_q;
  assign w_o.data = stage_data;
  assign w_o.strb = w_strb_q;
  assign w_o.last = w_last_q;

  // IDLE
  // A piece is open from its accept to its last W beat: waiting until its AW
  // is taken, sending from its burst start, and in W until the last beat goes.
  assign idle_o = waiting_q == '0 && !sending_q && !w_valid_q;

  logic unused_signals;
  assign unused_signals = ^{
    r_i.id,
    r_i.resp,
    r_i.last,
    rpiece_i.host_addr,
    aligned_strb,
    aligned_last,
    align_select,
    align_idle,
    align_piece.fn,
    send_piece.sram_lane
  };

`ifndef SYNTHESIS
  // ASSERTIONS
  a_piece_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_accept |-> rpiece_i.length != '0 && rpiece_i.length <= SX_PIECE_LEN_W'(512));

  a_piece_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_accept |-> 32'(rpiece_i.host_addr[11:0]) + 32'(rpiece_i.length) <= 4096);

  a_piece_host_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_accept |-> rpiece_i.host_addr >> HOST_W == '0);

  a_sram_read_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_i && r_ready_o |-> r_i.resp == RESP_OKAY);

  a_staging_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      aligned_valid |-> ready_lines_q + free_lines_q < (PTR_W + 1)'(LINES));

  a_no_read_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) burst_fire && read_drain |=> !ar_valid_o);

  a_no_piece_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) piece_accept |-> !drain_i[rpiece_i.fn]);

  a_beats_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> issued_beats_q != '0);

  a_no_stand_in_with_r :
  assert property (@(posedge clk) disable iff (!rst_n) stand_in |-> !r_valid_i);

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));
`endif

endmodule
