// Read-reorder buffer and the write path from host read data to data SRAM.
module sx_buf_rob
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear_i,
    input logic [SX_FN-1:0] drain_i,

    // host read data of the data class, registered by the sender
    input logic       r_valid_i,
    input sx_host_r_t r_i,

    input  logic       wpiece_valid_i,
    output logic       wpiece_ready_o,
    input  sx_wpiece_t wpiece_i,

    output logic            wdone_valid_o,
    output sx_wpiece_done_t wdone_o,

    // data SRAM write channels
    output logic        aw_valid_o,
    input  logic        aw_ready_i,
    output sx_sram_ax_t aw_o,
    output logic        w_valid_o,
    input  logic        w_ready_i,
    output sx_sram_w_t  w_o,
    input  logic        b_valid_i,
    output logic        b_ready_o,
    input  sx_sram_b_t  b_i,

    output logic idle_o
);

  localparam int unsigned DATA_W = CFG.axi_data_width;
  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned LANE_W = $clog2(BYTES);
  localparam int unsigned ROBS = CFG.rob_reads;
  localparam int unsigned ROB_W = $clog2(ROBS);
  localparam int unsigned ROB_LINES = 512 / BYTES;
  localparam int unsigned LINE_W = $clog2(ROB_LINES);
  localparam int unsigned HALF_W = LINE_W - 1;
  localparam int unsigned BEAT_W = $clog2(ROB_LINES + 2);
  localparam int unsigned SPAN_W = SX_PIECE_LEN_W + 1;
  localparam int unsigned LAST_W = SX_PIECE_LEN_W - 1;
  localparam int unsigned OUTSTANDING = 4;
  localparam int unsigned FNS = SX_FN;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct packed {
    logic [SX_SRAM_ADDR_W-1:0] sram;
    logic [LANE_W-1:0]         lane;       // host lane
    logic [LAST_W-1:0]         last_byte;  // length - 1
  } desc_t;

  typedef struct packed {
    logic [ROB_W-1:0] rob;
    logic             error;
    logic             skip;   // dropped in a drain, no SRAM write
  } track_t;

  // READY AFTER RESET
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign wpiece_ready_o = live_q;

  // INCOMING BEATS
  // sx_dma registers every R beat, so a beat is written in its arrival cycle.
  logic                          beat_valid;
  logic [ ROB_W-1:0]             beat_rob;
  logic [LINE_W-1:0]             beat_line;
  logic                          beat_error;

  logic [  ROBS-1:0][LINE_W-1:0] beat_count_q;
  logic [  ROBS-1:0]             error_q;

  assign beat_valid = r_valid_i && live_q;
  assign beat_rob   = ROB_W'(r_i.id - SX_ID_DATA);
  assign beat_line  = beat_count_q[beat_rob];
  assign beat_error = r_i.resp != RESP_OKAY;

  // PER-SLOT COUNTS
  logic wpiece_take;

  assign wpiece_take = wpiece_valid_i && wpiece_ready_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
      error_q <= '0;
    end else begin
      if (beat_valid) begin
        beat_count_q[beat_rob] <= beat_line + 1'b1;
        error_q[beat_rob] <= error_q[beat_rob] | beat_error;
      end
      if (wpiece_take) begin
        beat_count_q[wpiece_i.rob] <= '0;
        error_q[wpiece_i.rob] <= 1'b0;
      end
    end
  end

  // Slots that have received a beat and are not yet answered
  logic [ROB_W:0] busy_q;
  logic           done_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else if (clear_i) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_q + (ROB_W + 1)'(beat_valid && beat_line == '0) - (ROB_W + 1)'(done_take);
    end
  end

  // DESCRIPTORS
  logic lookup_load;
  logic [ROB_W-1:0] queue_rob;
  desc_t desc_next;
  desc_t desc;

  assign desc_next.sram = wpiece_i.sram_addr;
  assign desc_next.lane = wpiece_i.host_lane[LANE_W-1:0];
  assign desc_next.last_byte = LAST_W'(wpiece_i.length - 1'b1);

  sx_ram_1r1w #(
      .WIDTH($bits(desc_t)),
      .DEPTH(ROBS)
  ) u_desc (
      .clk    (clk),
      .we_i   (wpiece_take),
      .waddr_i(wpiece_i.rob),
      .wdata_i(desc_next),
      .wmask_i('1),
      .re_i   (lookup_load),
      .raddr_i(queue_rob),
      .rdata_o(desc)
  );

  // BANKS
  // Beat k of a slot sits in bank k mod 2, so the two halves of every piece
  // can be read in parallel while an incoming beat holds the other bank.
  logic [      1:0]             bank_write;
  logic [      1:0]             bank_job_valid;
  logic [      1:0]             bank_job_ready;
  logic [      1:0][  HALF_W:0] bank_job_lines;
  logic [      1:0]             bank_want;
  logic [      1:0]             bank_read;
  logic [      1:0]             line_valid;
  logic [      1:0]             line_taken;
  logic [      1:0][DATA_W-1:0] line;
  logic [      1:0]             bank_idle;
  logic [ROB_W-1:0]             lookup_rob_q;

  assign bank_write[0] = beat_valid && !beat_line[0];
  assign bank_write[1] = beat_valid && beat_line[0];

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    sx_buf_bank #(
        .CFG(CFG)
    ) u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .write_i     (bank_write[bank]),
        .write_addr_i({beat_rob, beat_line[LINE_W-1:1]}),
        .write_data_i(r_i.data),
        .job_valid_i (bank_job_valid[bank]),
        .job_ready_o (bank_job_ready[bank]),
        .job_rob_i   (lookup_rob_q),
        .job_lines_i (bank_job_lines[bank]),
        .want_o      (bank_want[bank]),
        .read_i      (bank_read[bank]),
        .line_valid_o(line_valid[bank]),
        .line_taken_i(line_taken[bank]),
        .line_o      (line[bank]),
        .idle_o      (bank_idle[bank])
    );
  end

  // SKID
  // The drain holds up to three lines: one in each RAM output and an older
  // one of either bank in the skid register. A bank reads again while its
  // RAM output still holds a line only if that line can move to the skid,
  // and bank 0 gets the skid first.
  logic              skid_valid_q;
  logic              skid_bank_q;
  logic [DATA_W-1:0] skid_q;
  logic              align_select;
  logic              align_in_ready;
  logic              align_in_valid;
  logic [DATA_W-1:0] align_in_data;
  logic              head_in_skid;
  logic              take;
  logic              skid_left;
  logic [       1:0] line_left;
  logic [       1:0] skid_load;

  assign head_in_skid = skid_valid_q && skid_bank_q == align_select;
  assign align_in_valid = head_in_skid || line_valid[align_select];
  assign align_in_data = head_in_skid ? skid_q : line[align_select];
  assign take = align_in_valid && align_in_ready;

  assign skid_left = skid_valid_q && !(take && head_in_skid);
  assign line_left[0] = line_valid[0] && !(take && !head_in_skid && !align_select);
  assign line_left[1] = line_valid[1] && !(take && !head_in_skid && align_select);

  assign bank_read[0] = !line_left[0] || !skid_left;
  assign bank_read[1] = !line_left[1] || (!skid_left && !skid_load[0]);
  assign skid_load[0] = bank_want[0] && bank_read[0] && line_left[0];
  assign skid_load[1] = bank_want[1] && bank_read[1] && line_left[1];
  assign line_taken[0] = (line_valid[0] && !line_left[0]) || skid_load[0];
  assign line_taken[1] = (line_valid[1] && !line_left[1]) || skid_load[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else begin
      skid_valid_q <= skid_left || |skid_load;
    end
  end

  always_ff @(posedge clk) begin
    if (|skid_load) begin
      skid_bank_q <= skid_load[1];
      skid_q <= skid_load[1] ? line[1] : line[0];
    end
  end

  // COMPLETION ORDER
  logic           queue_valid;
  logic           queue_ready;
  logic [ROB_W:0] completed_count;

  sx_fifo #(
      .T    (logic [ROB_W-1:0]),
      .DEPTH(ROBS)
  ) u_completed (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (beat_valid && r_i.last),
      .in_ready_o (queue_ready),
      .in_data_i  (beat_rob),
      .out_valid_o(queue_valid),
      .out_ready_i(lookup_load),
      .out_data_o (queue_rob),
      .count_o    (completed_count)
  );

  // DESCRIPTOR LOOKUP
  // The oldest completed slot is popped and its descriptor read. The RAM
  // output holds until the next pop, which waits for the piece to leave.
  logic lookup_valid_q;
  logic lookup_error_q;
  logic setup_move;
  logic setup_skip;
  logic lookup_free;

  assign lookup_free = !lookup_valid_q || setup_move || setup_skip;
  assign lookup_load = queue_valid && lookup_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else if (lookup_free) begin
      lookup_valid_q <= queue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_load) begin
      lookup_rob_q   <= queue_rob;
      lookup_error_q <= error_q[queue_rob];
    end
  end

  // FUNCTION PER SLOT
  // Kept in flops beside the error bit rather than in the descriptor RAM,
  // which would no longer fit one macro word.
  logic [SX_FN_W-1:0] lookup_fn;
  logic               lookup_drain;

  if (FNS > 1) begin : g_fn
    logic [   ROBS-1:0][SX_FN_W-1:0] fn_q;
    logic [SX_FN_W-1:0]              lookup_fn_q;

    always_ff @(posedge clk) begin
      if (wpiece_take) begin
        fn_q[wpiece_i.rob] <= wpiece_i.fn;
      end
      if (lookup_load) begin
        lookup_fn_q <= fn_q[queue_rob];
      end
    end

    assign lookup_fn = lookup_fn_q;
  end else begin : g_one_fn
    logic unused_fn;
    assign unused_fn = ^wpiece_i.fn;
    assign lookup_fn = '0;
  end

  assign lookup_drain = drain_i[lookup_fn];

  // DRAIN SET-UP
  // The piece leaves to every consumer in one cycle. One set up during a
  // drain of its function is answered without its SRAM write, because no new
  // SRAM request of a draining function may leave.
  logic [SPAN_W-1:0] host_span;
  logic [SPAN_W-1:0] sram_span;
  logic [BEAT_W-1:0] host_beats;
  logic [BEAT_W-1:0] sram_beats;
  logic              job_ready;
  logic              aw_free;
  logic              track_ready;

  assign host_span = SPAN_W'(desc.lane) + SPAN_W'(desc.last_byte) + SPAN_W'(BYTES);
  assign sram_span = SPAN_W'(desc.sram[LANE_W-1:0]) + SPAN_W'(desc.last_byte) + SPAN_W'(BYTES);
  assign host_beats = BEAT_W'(host_span >> LANE_W);
  assign sram_beats = BEAT_W'(sram_span >> LANE_W);
  assign bank_job_lines[0] = (HALF_W + 1)'((host_beats + 1'b1) >> 1);
  assign bank_job_lines[1] = (HALF_W + 1)'(host_beats >> 1);

  assign setup_move = lookup_valid_q && !lookup_drain && job_ready && aw_free && track_ready &&
      bank_job_ready[0] && (bank_job_ready[1] || bank_job_lines[1] == '0);
  assign setup_skip = lookup_valid_q && lookup_drain && track_ready;
  assign bank_job_valid[0] = setup_move;
  assign bank_job_valid[1] = setup_move && bank_job_lines[1] != '0;

  // SRAM WRITE ADDRESS
  logic                             aw_valid_q;
  logic [SX_SRAM_ADDR_W-LANE_W-1:0] aw_addr_q;
  logic [               BEAT_W-1:0] aw_len_q;

  assign aw_free = !aw_valid_q || aw_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (setup_move) begin
      aw_valid_q <= 1'b1;
    end else if (aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (setup_move) begin
      aw_addr_q <= desc.sram[SX_SRAM_ADDR_W-1:LANE_W];
      aw_len_q  <= sram_beats - 1'b1;
    end
  end

  always_comb begin
    aw_o = '0;
    aw_o.addr = {aw_addr_q, LANE_W'(0)};
    aw_o.len = 8'(aw_len_q);
    aw_o.size = 3'(LANE_W);
    aw_o.burst = BURST_INCR;
  end

  assign aw_valid_o = aw_valid_q;

  // ALIGNER
  // One job waits while the aligner finishes the previous piece, so the
  // readers can start on the next piece early.
  logic                      job_valid;
  logic [        LANE_W-1:0] job_in_lane;
  logic [        LANE_W-1:0] job_out_lane;
  logic [SX_PIECE_LEN_W-1:0] job_length;
  logic                      job_take;
  logic                      align_idle;
  logic                      job_count;

  sx_fifo #(
      .T    (logic [2*LANE_W+SX_PIECE_LEN_W-1:0]),
      .DEPTH(1)
  ) u_jobs (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (setup_move),
      .in_ready_o (job_ready),
      .in_data_i  ({desc.lane, desc.sram[LANE_W-1:0], SX_PIECE_LEN_W'(desc.last_byte) + 1'b1}),
      .out_valid_o(job_valid),
      .out_ready_i(job_take),
      .out_data_o ({job_in_lane, job_out_lane, job_length}),
      .count_o    (job_count)
  );

  sx_buf_align #(
      .CFG(CFG)
  ) u_align (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid_i   (job_valid),
      .job_ready_o   (job_take),
      .job_in_lane_i (job_in_lane),
      .job_out_lane_i(job_out_lane),
      .job_length_i  (job_length),
      .in_valid_i    (align_in_valid),
      .in_ready_o    (align_in_ready),
      .in_data_i     (align_in_data),
      .in_select_o   (align_select),
      .out_valid_o   (w_valid_o),
      .out_ready_i   (w_ready_i),
      .out_data_o    (w_o.data),
      .out_strb_o    (w_o.strb),
      .out_last_o    (w_o.last),
      .idle_o        (align_idle)
  );

  // WRITE RESPONSES
  // Every AW carries ID 0, so responses return in issue order and the
  // oldest tracked piece owns each B.
  logic track_valid;
  track_t track_next;
  track_t done_track;
  logic [$clog2(OUTSTANDING+1)-1:0] track_count;

  assign track_next.rob   = lookup_rob_q;
  assign track_next.error = lookup_error_q;
  assign track_next.skip  = lookup_drain;

  sx_fifo #(
      .T    (track_t),
      .DEPTH(OUTSTANDING)
  ) u_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (setup_move || setup_skip),
      .in_ready_o (track_ready),
      .in_data_i  (track_next),
      .out_valid_o(track_valid),
      .out_ready_i(done_take),
      .out_data_o (done_track),
      .count_o    (track_count)
  );

  // A piece skipped in the drain of its function can reach the head of the
  // response order while a later piece of another function has its response
  // on the bus, so that response waits until the skipped piece is answered.
  assign b_ready_o = live_q && !(track_valid && done_track.skip);

  assign done_take = track_valid && (done_track.skip || (b_valid_i && b_ready_o));

  logic            wdone_valid_q;
  sx_wpiece_done_t wdone_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdone_valid_q <= 1'b0;
    end else begin
      wdone_valid_q <= done_take;
    end
  end

  always_ff @(posedge clk) begin
    if (done_take) begin
      wdone_q.rob   <= done_track.rob;
      wdone_q.error <= done_track.error || (!done_track.skip && b_i.resp != RESP_OKAY);
    end
  end

  assign wdone_valid_o = wdone_valid_q;
  assign wdone_o = wdone_q;

  // Slots still waiting for their first beat are left out, because their
  // read may never have been issued and sx_dma counts its own reads.
  assign idle_o = busy_q == '0 && !beat_valid && !wdone_valid_q;

  logic unused_signals;
  assign unused_signals = ^{
    b_i.id,
    r_i.id,
    wpiece_i.host_lane,
    bank_idle,
    align_idle,
    completed_count,
    job_count,
    track_count
  };

`ifndef SYNTHESIS
  // ASSERTIONS
  // Descriptor fields and busy slots kept beside the RAM for the checks below
  logic [ROBS-1:0] desc_valid_q;
  logic [ROBS-1:0] busy_check_q;
  logic [ROBS-1:0][LANE_W-1:0] check_lane_q;
  logic [ROBS-1:0][SX_PIECE_LEN_W-1:0] check_length_q;
  logic [SPAN_W-1:0] beat_limit_span;
  logic [BEAT_W-1:0] beat_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_q <= '0;
      busy_check_q <= '0;
    end else if (clear_i) begin
      desc_valid_q <= '0;
      busy_check_q <= '0;
    end else begin
      if (lookup_load) begin
        desc_valid_q[queue_rob] <= 1'b0;
      end
      if (done_take) begin
        busy_check_q[done_track.rob] <= 1'b0;
      end
      if (beat_valid) begin
        busy_check_q[beat_rob] <= 1'b1;
      end
      if (wpiece_take) begin
        desc_valid_q[wpiece_i.rob] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wpiece_take) begin
      check_lane_q[wpiece_i.rob]   <= wpiece_i.host_lane[LANE_W-1:0];
      check_length_q[wpiece_i.rob] <= wpiece_i.length;
    end
  end

  assign beat_limit_span = SPAN_W'(check_lane_q[beat_rob]) + SPAN_W'(check_length_q[beat_rob]) +
      SPAN_W'(BYTES - 1);
  assign beat_limit = BEAT_W'(beat_limit_span >> LANE_W);

  a_beat_needs_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> desc_valid_q[beat_rob]);

  a_beat_within_piece :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> BEAT_W'(beat_line) < beat_limit);

  a_last_on_final_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> r_i.last == (BEAT_W'(beat_line) + 1'b1 == beat_limit));

  a_completion_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && r_i.last |-> queue_ready);

  a_lookup_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid_q |-> desc.lane == check_lane_q[lookup_rob_q] &&
      SX_PIECE_LEN_W'(desc.last_byte) + 1'b1 == check_length_q[lookup_rob_q]);

  // A slot whose read was dropped in a drain keeps its descriptor until reuse
  a_wpiece_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) wpiece_take |-> !busy_check_q[wpiece_i.rob]);

  a_busy_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(busy_q) == $countones(busy_check_q));

  a_wpiece_fits_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      wpiece_take |-> wpiece_i.length != '0 &&
      (32'(wpiece_i.host_lane[LANE_W-1:0]) + 32'(wpiece_i.length)) <= 512);

  a_wpiece_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      wpiece_take |-> 32'(wpiece_i.sram_addr[11:0]) + 32'(wpiece_i.length) <= 4096);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid_i && b_ready_o |-> track_valid && !done_track.skip);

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
