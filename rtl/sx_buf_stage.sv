// Host write staging: reads data SRAM, aligns to the host address and offers whole bursts.
module sx_buf_stage
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic clk,
    input logic rst_n,
    input logic drain_i,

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

  localparam int unsigned DataW = CFG.axi_data_width;
  localparam int unsigned Bytes = DataW / 8;
  localparam int unsigned LaneW = $clog2(Bytes);
  localparam int unsigned BeatW = $clog2(512 / Bytes + 2);
  localparam int unsigned SpanW = SX_PIECE_LEN_W + 1;
  localparam int unsigned Lines = 2048 / Bytes;
  localparam int unsigned PtrW = $clog2(Lines);
  localparam int unsigned Columns = 4;
  localparam int unsigned ColumnW = DataW / Columns;
  localparam int unsigned PageBeats = 4096 / Bytes;
  localparam int unsigned PageW = $clog2(PageBeats);
  localparam int unsigned PieceSlots = 4;
  localparam int unsigned PieceCountW = PtrW + 2;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;

  function automatic logic [Bytes-1:0] lanes_from(input logic [LaneW-1:0] lane);
    logic [Bytes-1:0] mask;
    for (int j = 0; j < int'(Bytes); j++) begin
      mask[j] = (LaneW'(j) >= lane);
    end
    return mask;
  endfunction

  typedef struct packed {
    logic [SX_SRAM_ADDR_W-1:0] addr;
    logic [BeatW-1:0]          beats;
  } read_job_t;

  typedef struct packed {
    logic [SX_HOST_ADDR_W-1:0] addr;
    logic [BeatW-1:0]          beats;
    logic [LaneW-1:0]          first_lane;
    logic [LaneW-1:0]          last_lane;
  } host_job_t;

  typedef struct packed {
    logic [LaneW-1:0]          in_lane;
    logic [LaneW-1:0]          out_lane;
    logic [SX_PIECE_LEN_W-1:0] length;
  } align_job_t;

  // READY AFTER RESET
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // PIECE QUEUE
  // A drain stops new pieces here. Pieces already taken run to the host write
  // mux, which drops their bursts, and their SRAM reads are not issued.
  logic             piece_ready;
  logic             piece_valid;
  logic             piece_take;
  sx_rpiece_t       piece;
  logic       [1:0] piece_count;
  logic             piece_accept;

  assign rpiece_ready_o = piece_ready && live_q && !drain_i;
  assign piece_accept   = rpiece_valid_i && rpiece_ready_o;

  sx_fifo #(
      .T    (sx_rpiece_t),
      .DEPTH(2)
  ) u_pieces (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (piece_accept),
      .in_ready_o (piece_ready),
      .in_data_i  (rpiece_i),
      .out_valid_o(piece_valid),
      .out_ready_i(piece_take),
      .out_data_o (piece),
      .count_o    (piece_count)
  );

  // SPACE RESERVATION
  // Staging lines for the whole host burst are taken before the SRAM read
  // is issued, so aligned beats can always be written and R never stalls on
  // space.
  logic       [SpanW-1:0] sram_span;
  logic       [SpanW-1:0] host_span;
  logic       [BeatW-1:0] sram_beats;
  logic       [BeatW-1:0] host_beats;
  logic       [   PtrW:0] free_lines_q;
  logic                   read_job_ready;
  logic                   host_job_ready;
  logic                   align_job_ready;
  read_job_t              read_job_next;
  host_job_t              host_job_next;
  align_job_t             align_job_next;

  assign sram_span = SpanW'(piece.sram_addr[LaneW-1:0]) + SpanW'(piece.length) + SpanW'(Bytes - 1);
  assign host_span = SpanW'(piece.host_addr[LaneW-1:0]) + SpanW'(piece.length) + SpanW'(Bytes - 1);
  assign sram_beats = BeatW'(sram_span >> LaneW);
  assign host_beats = BeatW'(host_span >> LaneW);

  assign piece_take = piece_valid && (PtrW + 1)'(host_beats) <= free_lines_q && read_job_ready &&
      host_job_ready && align_job_ready;

  assign read_job_next.addr = {piece.sram_addr[SX_SRAM_ADDR_W-1:LaneW], LaneW'(0)};
  assign read_job_next.beats = sram_beats;

  assign host_job_next.addr = {piece.host_addr[SX_HOST_ADDR_W-1:LaneW], LaneW'(0)};
  assign host_job_next.beats = host_beats;
  assign host_job_next.first_lane = piece.host_addr[LaneW-1:0];
  assign host_job_next.last_lane = piece.host_addr[LaneW-1:0] + LaneW'(piece.length) - LaneW'(1);

  assign align_job_next.in_lane = piece.sram_addr[LaneW-1:0];
  assign align_job_next.out_lane = piece.host_addr[LaneW-1:0];
  assign align_job_next.length = piece.length;

  // SRAM READ REQUESTS
  logic                             read_job_valid;
  logic                             read_job_take;
  read_job_t                        read_job;
  logic        [               1:0] read_job_count;
  logic                             reading_q;
  logic        [SX_SRAM_ADDR_W-1:0] read_addr_q;
  logic        [         BeatW-1:0] read_left_q;
  logic        [           PageW:0] page_left;
  logic        [         BeatW-1:0] burst_beats;
  logic                             burst_fire;
  logic                             burst_final;
  logic                             ar_valid_q;
  sx_sram_ax_t                      ar_q;

  sx_fifo #(
      .T    (read_job_t),
      .DEPTH(2)
  ) u_read_jobs (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (piece_take),
      .in_ready_o (read_job_ready),
      .in_data_i  (read_job_next),
      .out_valid_o(read_job_valid),
      .out_ready_i(read_job_take),
      .out_data_o (read_job),
      .count_o    (read_job_count)
  );

  // A read that crosses a 4 KiB SRAM boundary is split in two bursts. The
  // beats still arrive in order on the single read ID. In a drain a burst is
  // not issued and stands in as zero beats, which enter the R queue once
  // every issued beat is in, so the staging pipeline stays in step.
  assign page_left = (PageW + 1)'(PageBeats) - (PageW + 1)'(read_addr_q[11:LaneW]);
  assign burst_beats = (32'(read_left_q) > 32'(page_left)) ? BeatW'(page_left) : read_left_q;
  assign burst_fire = reading_q && (!ar_valid_q || ar_ready_i);
  assign burst_final = burst_beats == read_left_q;
  assign read_job_take = !reading_q || (burst_fire && burst_final);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q  <= 1'b0;
      ar_valid_q <= 1'b0;
    end else begin
      if (read_job_take) begin
        reading_q <= read_job_valid;
      end
      if (!ar_valid_q || ar_ready_i) begin
        ar_valid_q <= burst_fire && !drain_i;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_job_take && read_job_valid) begin
      read_addr_q <= read_job.addr;
      read_left_q <= read_job.beats;
    end else if (burst_fire) begin
      read_addr_q <= read_addr_q + SX_SRAM_ADDR_W'({burst_beats, LaneW'(0)});
      read_left_q <= read_left_q - burst_beats;
    end
    if (burst_fire) begin
      ar_q <= '0;
      ar_q.addr <= read_addr_q;
      ar_q.len <= 8'(burst_beats - 1'b1);
      ar_q.size <= 3'(LaneW);
      ar_q.burst <= BurstIncr;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  // SRAM READ DATA
  logic             r_queue_ready;
  logic             r_queue_valid;
  logic             r_queue_take;
  logic [DataW-1:0] r_queue_data;
  logic [      1:0] r_queue_count;

  logic [PtrW:0] issued_beats_q;  // SRAM read beats requested and not yet in
  logic [PtrW:0] stand_in_beats_q;
  logic          stand_in;
  logic          r_take;

  assign r_ready_o = r_queue_ready && live_q;
  assign r_take = r_valid_i && r_ready_o;
  assign stand_in = (stand_in_beats_q != '0) && (issued_beats_q == '0) && r_queue_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_beats_q   <= '0;
      stand_in_beats_q <= '0;
    end else begin
      issued_beats_q <= issued_beats_q - (PtrW + 1)'(r_take) +
          ((burst_fire && !drain_i) ? (PtrW + 1)'(burst_beats) : '0);
      stand_in_beats_q <= stand_in_beats_q - (PtrW + 1)'(stand_in) +
          ((burst_fire && drain_i) ? (PtrW + 1)'(burst_beats) : '0);
    end
  end

  sx_fifo #(
      .T    (logic [DataW-1:0]),
      .DEPTH(2)
  ) u_r (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (r_take || stand_in),
      .in_ready_o (r_queue_ready),
      .in_data_i  (stand_in ? '0 : r_i.data),
      .out_valid_o(r_queue_valid),
      .out_ready_i(r_queue_take),
      .out_data_o (r_queue_data),
      .count_o    (r_queue_count)
  );

  // ALIGNER
  logic                   align_job_valid;
  logic                   align_job_take;
  align_job_t             align_job;
  logic       [      1:0] align_job_count;
  logic                   aligned_valid;
  logic       [DataW-1:0] aligned_data;
  logic       [Bytes-1:0] aligned_strb;
  logic                   aligned_last;
  logic                   align_select;
  logic                   align_idle;

  sx_fifo #(
      .T    (align_job_t),
      .DEPTH(2)
  ) u_align_jobs (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (piece_take),
      .in_ready_o (align_job_ready),
      .in_data_i  (align_job_next),
      .out_valid_o(align_job_valid),
      .out_ready_i(align_job_take),
      .out_data_o (align_job),
      .count_o    (align_job_count)
  );

  sx_buf_align #(
      .CFG(CFG)
  ) u_align (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid_i   (align_job_valid),
      .job_ready_o   (align_job_take),
      .job_in_lane_i (align_job.in_lane),
      .job_out_lane_i(align_job.out_lane),
      .job_length_i  (align_job.length),
      .in_valid_i    (r_queue_valid),
      .in_ready_o    (r_queue_take),
      .in_data_i     (r_queue_data),
      .in_select_o   (align_select),
      .out_valid_o   (aligned_valid),
      .out_ready_i   (1'b1),
      .out_data_o    (aligned_data),
      .out_strb_o    (aligned_strb),
      .out_last_o    (aligned_last),
      .idle_o        (align_idle)
  );

  // STAGING BUFFER
  logic [ PtrW-1:0] write_ptr_q;
  logic [ PtrW-1:0] read_ptr_q;
  logic             read_fire;
  logic [DataW-1:0] stage_data;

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

  for (genvar column = 0; column < Columns; column++) begin : g_column
    sx_ram_1r1w #(
        .WIDTH(ColumnW),
        .DEPTH(Lines)
    ) u_ram (
        .clk    (clk),
        .we_i   (aligned_valid),
        .waddr_i(write_ptr_q),
        .wdata_i(aligned_data[column*ColumnW+:ColumnW]),
        .wmask_i('1),
        .re_i   (read_fire),
        .raddr_i(read_ptr_q),
        .rdata_o(stage_data[column*ColumnW+:ColumnW])
    );
  end

  // HOST BURST ISSUE
  // Lines written but not yet handed to a burst. The oldest piece goes out
  // once all of its lines are in.
  logic        [                  PtrW:0] ready_lines_q;
  logic                                   host_job_valid;
  logic                                   host_job_take;
  host_job_t                              host_job;
  logic        [$clog2(PieceSlots+1)-1:0] host_job_count;
  logic                                   sending_q;
  logic        [               BeatW-1:0] send_left_q;
  logic                                   send_first_q;
  logic        [               Bytes-1:0] first_strb_q;
  logic        [               Bytes-1:0] last_strb_q;
  logic                                   send_final;
  logic                                   aw_valid_q;
  sx_host_ax_t                            aw_q;
  logic                                   w_valid_q;
  logic        [               Bytes-1:0] w_strb_q;
  logic                                   w_last_q;

  sx_fifo #(
      .T    (host_job_t),
      .DEPTH(PieceSlots)
  ) u_host_jobs (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (piece_take),
      .in_ready_o (host_job_ready),
      .in_data_i  (host_job_next),
      .out_valid_o(host_job_valid),
      .out_ready_i(host_job_take),
      .out_data_o (host_job),
      .count_o    (host_job_count)
  );

  // The staging RAM output register is the W data register. It holds until
  // the next read, so a line is read only when the beat before it is taken.
  assign read_fire = sending_q && (!w_valid_q || w_ready_i);
  assign send_final = send_left_q == BeatW'(1);
  assign host_job_take = host_job_valid && (PtrW + 1)'(host_job.beats) <= ready_lines_q &&
      (!aw_valid_q || aw_ready_i) && (!sending_q || (read_fire && send_final));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_lines_q <= (PtrW + 1)'(Lines);
      ready_lines_q <= '0;
      sending_q <= 1'b0;
      aw_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
    end else begin
      free_lines_q <= free_lines_q - (piece_take ? (PtrW + 1)'(host_beats) : '0) +
          (PtrW + 1)'(read_fire);
      ready_lines_q <= ready_lines_q + (PtrW + 1)'(aligned_valid) -
          (host_job_take ? (PtrW + 1)'(host_job.beats) : '0);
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
      aw_q <= '0;
      aw_q.id <= SX_ID_WRITE;
      aw_q.addr <= host_job.addr;
      aw_q.len <= 8'(host_job.beats - 1'b1);
      aw_q.size <= 3'(LaneW);
      aw_q.burst <= BurstIncr;
      send_left_q <= host_job.beats;
      send_first_q <= 1'b1;
      first_strb_q <= lanes_from(host_job.first_lane);
      last_strb_q <= ~(lanes_from(host_job.last_lane) << 1);
    end else if (read_fire) begin
      send_left_q  <= send_left_q - 1'b1;
      send_first_q <= 1'b0;
    end
    if (read_fire) begin
      w_strb_q <= (send_first_q ? first_strb_q : '1) & (send_final ? last_strb_q : '1);
      w_last_q <= send_final;
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o = aw_q;

  // HOST WRITE DATA
  assign w_valid_o = w_valid_q;
  assign w_o.data  = stage_data;
  assign w_o.strb  = w_strb_q;
  assign w_o.last  = w_last_q;

  // IDLE
  logic [PieceCountW-1:0] pieces_q;
  logic                   piece_sent;

  assign piece_sent = w_valid_o && w_ready_i && w_o.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pieces_q <= '0;
    end else begin
      pieces_q <= pieces_q + PieceCountW'(piece_accept) - PieceCountW'(piece_sent);
    end
  end

  assign idle_o = pieces_q == '0;

  logic unused_signals;
  assign unused_signals = ^{
    r_i.id,
    r_i.resp,
    r_i.last,
    aligned_strb,
    aligned_last,
    align_select,
    align_idle,
    piece_count,
    read_job_count,
    r_queue_count,
    align_job_count,
    host_job_count
  };

`ifndef SYNTHESIS
  // ASSERTIONS
  a_piece_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_accept |-> rpiece_i.length != '0 && rpiece_i.length <= SX_PIECE_LEN_W'(512));

  a_piece_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_accept |-> 32'(rpiece_i.host_addr[11:0]) + 32'(rpiece_i.length) <= 4096);

  a_sram_read_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_i && r_ready_o |-> r_i.resp == RespOkay);

  a_staging_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      aligned_valid |-> ready_lines_q + free_lines_q < (PtrW + 1)'(Lines));

  a_no_read_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) drain_i && !ar_valid_o |=> !ar_valid_o);

  a_beats_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> issued_beats_q != '0);

  a_no_accept_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) drain_i |-> !piece_accept);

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
