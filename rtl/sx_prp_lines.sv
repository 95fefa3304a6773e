// List prefetch buffer of the walker: lines, lookups and list reads per context.
module sx_prp_lines
  import sx_pkg::*;
#(
    parameter sx_cfg_t     CFG      = SX_CFG,
    parameter int unsigned CONTEXTS = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic [SX_FN-1:0] drain_i, // per function

    input logic                        load_valid_i,
    input logic [$clog2(CONTEXTS)-1:0] load_ctx_i,
    input logic                        load_keep_i,

    // S2 lookup
    input logic                        s2_valid_i,
    input logic [$clog2(CONTEXTS)-1:0] s2_ctx_i,
    input logic                        s2_lookup_i,
    input logic                        s2_pair_i,      // descriptor, two qwords
    input logic [      SX_HADDR_W-7:0] s2_tag_i,
    input logic [                 2:0] s2_index_i,
    input logic [                 2:0] s2_rd_last_i,
    input logic                        s2_next_i,
    input logic [                 2:0] s2_next_last_i,

    // S4 result
    input  logic                                   s4_valid_i,
    input  logic [           $clog2(CONTEXTS)-1:0] s4_ctx_i,
    input  logic                                   s4_done_i,
    input  logic [                    SX_FN_W-1:0] s4_fn_i,
    output logic                                   s4_hit_o,
    output logic                                   s4_bad_o,
    output logic [                           63:0] s4_entry_o,
    output logic [(CFG.sgl_enable ? 128 : 64)-1:0] s4_word_o,

    output logic [CONTEXTS-1:0] blocked_o,  // waiting for beats of its read
    output logic [CONTEXTS-1:0] rd_busy_o,

    output logic        ar_valid_o,
    input  logic        ar_ready_i,
    output sx_host_ax_t ar_o,
    input  logic        r_valid_i,
    input  sx_host_r_t  r_i,

    output logic idle_o
);

  localparam int unsigned CTX_W = $clog2(CONTEXTS);
  localparam int unsigned COUNT_W = $clog2(CONTEXTS + 1);
  localparam int unsigned TAG_W = SX_HADDR_W - 6;  // host address of a 64-byte line
  localparam int unsigned LINES = 2;
  localparam int unsigned LINE_ENTRIES = 8;
  localparam int unsigned LANES = CFG.axi_data_width / 64;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam logic [2:0] SIZE_QWORD = 3'd3;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [12:0] PAGE_BYTES = 13'd4096;

  // With SGL a buffer word holds a qword pair, so a descriptor is one read.
  localparam int unsigned PAIR = CFG.sgl_enable ? 1 : 0;
  localparam int unsigned BUF_W = 64 << PAIR;
  // Rows are addressed by {context, line, entry}, so the depth is rounded up to a
  // power of two of contexts. The client's 32-row macros hold those rows anyway.
  localparam int unsigned BUF_DEPTH = (2 ** $clog2(CONTEXTS) * LINES * LINE_ENTRIES) >> PAIR;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);

  // LINE STATE
  logic [       TAG_W-1:0] line_tag_q      [CONTEXTS]                                      [LINES];
  logic [LINE_ENTRIES-1:0] line_valid_q    [CONTEXTS]                                      [LINES];
  logic [LINE_ENTRIES-1:0] line_bad_q      [CONTEXTS]                                      [LINES];
  logic                    mru_q           [CONTEXTS];

  // List read in flight
  logic                    rd_busy_q       [CONTEXTS];
  logic                    rd_issued_q     [CONTEXTS];
  logic                    rd_line_q       [CONTEXTS];
  logic [             2:0] rd_index_q      [CONTEXTS];
  logic [             2:0] rd_last_q       [CONTEXTS];
  logic                    rd_drop_q       [CONTEXTS];
  logic                    wait_q          [CONTEXTS];
  logic [     SX_FN_W-1:0] rd_fn_q         [CONTEXTS];  // requester of the read
  logic                    rd_cancel_q     [CONTEXTS];  // not issued, its function drained

  // STAGE S2: LOOKUP, BUFFER READ AND READ PLANNING
  logic [       TAG_W-1:0] s2_next_tag;
  logic [             2:0] s2_index_pair;
  logic [       LINES-1:0] s2_tag_eq;
  logic [       LINES-1:0] s2_hit_line;
  logic                    s2_hit;
  logic                    s2_line;
  logic                    s2_bad;
  logic                    s2_next_present;
  logic                    s2_prefetch;
  logic                    s2_miss_read;
  logic                    s2_wait;
  logic                    s2_rd_line;
  logic [       TAG_W-1:0] s2_rd_tag;
  logic [             2:0] s2_rd_first;
  logic [             2:0] s2_rd_last;
  logic                    s2_rd_keep;
  logic                    s2_ram_re;
  logic [  BUF_ADDR_W-1:0] s2_ram_raddr;
  logic                    s3_ram_re_q;
  logic [  BUF_ADDR_W-1:0] s3_ram_raddr_q;

  assign s2_next_tag   = s2_tag_i + 1'b1;
  assign s2_index_pair = s2_index_i | 3'((PAIR != 0) && s2_pair_i);

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      s2_tag_eq[l] = (line_tag_q[s2_ctx_i][l] == s2_tag_i);
      s2_hit_line[l] = s2_tag_eq[l] && line_valid_q[s2_ctx_i][l][s2_index_i] &&
          line_valid_q[s2_ctx_i][l][s2_index_pair];
    end
  end

  assign s2_hit = s2_lookup_i && (|s2_hit_line);
  assign s2_line = s2_hit_line[1];
  assign s2_bad = line_bad_q[s2_ctx_i][s2_line][s2_index_i] ||
      line_bad_q[s2_ctx_i][s2_line][s2_index_pair];
  assign s2_ram_re = s2_valid_i && s2_hit;
  assign s2_ram_raddr = BUF_ADDR_W'({s2_ctx_i, s2_line, s2_index_i} >> PAIR);

  assign s2_next_present = (line_tag_q[s2_ctx_i][!s2_line] == s2_next_tag) &&
      line_valid_q[s2_ctx_i][!s2_line][0];
  assign s2_prefetch = s2_hit && s2_next_i && !s2_next_present && !rd_busy_q[s2_ctx_i];
  assign s2_miss_read = s2_lookup_i && !s2_hit && !rd_busy_q[s2_ctx_i];
  assign s2_wait = s2_lookup_i && !s2_hit && rd_busy_q[s2_ctx_i];

  // A hit prefetches the next line, a miss reads from the entry needed
  always_comb begin
    if (s2_prefetch) begin
      s2_rd_line  = !s2_line;
      s2_rd_tag   = s2_next_tag;
      s2_rd_first = '0;
      s2_rd_last  = s2_next_last_i;
      s2_rd_keep  = 1'b0;
    end else begin
      s2_rd_line  = s2_tag_eq[0] ? 1'b0 : (s2_tag_eq[1] ? 1'b1 : !mru_q[s2_ctx_i]);
      s2_rd_tag   = s2_tag_i;
      s2_rd_first = s2_index_i;
      s2_rd_last  = s2_rd_last_i;
      s2_rd_keep  = |s2_tag_eq;
    end
  end

  typedef struct packed {
    logic             hit;
    logic             line;
    logic             half;
    logic             bad;
    logic             rd_req;
    logic             rd_line;
    logic             rd_keep;
    logic [TAG_W-1:0] rd_tag;
    logic [2:0]       rd_first;
    logic [2:0]       rd_last;
    logic             wait_beat;
  } plan_t;

  plan_t s2_plan;
  plan_t s3_plan_q;
  plan_t s4_plan_q;

  always_comb begin
    s2_plan.hit       = s2_hit;
    s2_plan.line      = s2_line;
    s2_plan.half      = s2_index_i[0];
    s2_plan.bad       = s2_bad;
    s2_plan.rd_req    = s2_prefetch || s2_miss_read;
    s2_plan.rd_line   = s2_rd_line;
    s2_plan.rd_keep   = s2_rd_keep;
    s2_plan.rd_tag    = s2_rd_tag;
    s2_plan.rd_first  = s2_rd_first;
    s2_plan.rd_last   = s2_rd_last;
    s2_plan.wait_beat = s2_wait;
  end

  // PREFETCH BUFFER
  logic                  ram_we;
  logic [BUF_ADDR_W-1:0] ram_waddr;
  logic [     BUF_W-1:0] ram_wdata;
  logic [     BUF_W-1:0] ram_wmask;
  logic [     BUF_W-1:0] ram_rdata;
  logic [          63:0] beat_qword;
  logic                  beat;
  logic [     CTX_W-1:0] beat_ctx;
  logic [    LANE_W-1:0] beat_lane;

  assign beat = r_valid_i;
  assign beat_ctx = r_i.id[CTX_W-1:0];
  assign beat_lane = LANE_W'(rd_index_q[beat_ctx]);
  assign ram_we = beat;
  assign ram_waddr = BUF_ADDR_W'({beat_ctx, rd_line_q[beat_ctx], rd_index_q[beat_ctx]} >> PAIR);

  // A read of size 8 places entry n of the line on lane n mod LANES
  if (LANES > 1) begin : g_lane_mux
    assign beat_qword = r_i.data[64*beat_lane+:64];
  end else begin : g_lane_one
    logic unused_lane;
    assign unused_lane = ^beat_lane;
    assign beat_qword  = r_i.data[63:0];
  end

  if (PAIR != 0) begin : g_pair_write
    assign ram_wdata = {2{beat_qword}};
    assign ram_wmask = rd_index_q[beat_ctx][0] ? {{64{1'b1}}, 64'h0} : {64'h0, {64{1'b1}}};
  end else begin : g_qword_write
    assign ram_wdata = beat_qword;
    assign ram_wmask = '1;
  end

  sx_ram_1r1w #(
      .WIDTH(BUF_W),
      .DEPTH(BUF_DEPTH)
  ) u_list_buf (
      .clk    (clk),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask),
      .re_i   (s3_ram_re_q),
      .raddr_i(s3_ram_raddr_q),
      .rdata_o(ram_rdata)
  );

  // STAGES S3 AND S4
  // The buffer is read in S3, so its registered output is the S4 word. The
  // entry cannot be refilled between the lookup and the read, because only
  // this operation's own context can start a read into its lines.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_plan_q      <= '0;
      s4_plan_q      <= '0;
      s3_ram_re_q    <= 1'b0;
      s3_ram_raddr_q <= '0;
    end else begin
      s3_plan_q      <= s2_plan;
      s4_plan_q      <= s3_plan_q;
      s3_ram_re_q    <= s2_ram_re;
      s3_ram_raddr_q <= s2_ram_raddr;
    end
  end

  assign s4_hit_o  = s4_plan_q.hit;
  assign s4_bad_o  = s4_plan_q.bad;
  assign s4_word_o = ram_rdata;

  if (PAIR != 0) begin : g_pair_read
    assign s4_entry_o = s4_plan_q.half ? ram_rdata[127:64] : ram_rdata[63:0];
  end else begin : g_qword_read
    assign s4_entry_o = ram_rdata;
  end

  // Reads not yet handed to the host master are dropped in a drain of their
  // function
  logic s4_ar_push;
  logic [CONTEXTS-1:0] ctx_drain;
  logic ar_drop;
  logic [CTX_W-1:0] ar_ctx;

  assign s4_ar_push = s4_valid_i && s4_plan_q.rd_req && !s4_done_i && !drain_i[s4_fn_i];

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_drain[c] = drain_i[rd_fn_q[c]];
    end
  end

  // LINE AND READ UPDATE
  logic ar_take;
  assign ar_take = ar_valid_o && ar_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        mru_q[c]       <= 1'b0;
        rd_busy_q[c]   <= 1'b0;
        rd_issued_q[c] <= 1'b0;
        rd_line_q[c]   <= 1'b0;
        rd_index_q[c]  <= '0;
        rd_last_q[c]   <= '0;
        rd_drop_q[c]   <= 1'b0;
        wait_q[c]      <= 1'b0;
        rd_fn_q[c]     <= '0;
        rd_cancel_q[c] <= 1'b0;
        for (int l = 0; l < LINES; l++) begin
          line_tag_q[c][l]   <= '0;
          line_valid_q[c][l] <= '0;
          line_bad_q[c][l]   <= '0;
        end
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        // List beats
        if (beat && (beat_ctx == CTX_W'(c))) begin
          rd_index_q[c] <= rd_index_q[c] + 1'b1;
          wait_q[c] <= 1'b0;
          if (!rd_drop_q[c]) begin
            line_valid_q[c][rd_line_q[c]][rd_index_q[c]] <= 1'b1;
            line_bad_q[c][rd_line_q[c]][rd_index_q[c]]   <= (r_i.resp != 2'b00);
          end
          if (r_i.last) begin
            rd_busy_q[c] <= 1'b0;
          end
        end

        if (ar_take && (ar_o.id[CTX_W-1:0] == CTX_W'(c))) begin
          rd_issued_q[c] <= 1'b1;
        end

        // A read never handed over will get no beats. It stays busy until
        // its queue entry is dropped at the head, so the context cannot queue
        // a second read meanwhile.
        if (ctx_drain[c] && rd_busy_q[c] && !rd_issued_q[c]) begin
          rd_cancel_q[c] <= 1'b1;
        end
        if (ar_drop && (ar_ctx == CTX_W'(c))) begin
          rd_busy_q[c]   <= 1'b0;
          rd_cancel_q[c] <= 1'b0;
          wait_q[c]      <= 1'b0;
        end

        // A new command drops the lines and any read still in flight
        if (load_valid_i && (load_ctx_i == CTX_W'(c)) && !load_keep_i) begin
          rd_drop_q[c] <= rd_busy_q[c];
          for (int l = 0; l < LINES; l++) begin
            line_valid_q[c][l] <= '0;
          end
        end

        if (s4_valid_i && (s4_ctx_i == CTX_W'(c))) begin
          if (s4_plan_q.hit) begin
            mru_q[c] <= s4_plan_q.line;
          end

          if (s4_ar_push) begin
            rd_busy_q[c]                     <= 1'b1;
            rd_issued_q[c]                   <= 1'b0;
            rd_line_q[c]                     <= s4_plan_q.rd_line;
            rd_index_q[c]                    <= s4_plan_q.rd_first;
            rd_last_q[c]                     <= s4_plan_q.rd_last;
            rd_drop_q[c]                     <= 1'b0;
            wait_q[c]                        <= 1'b0;
            rd_fn_q[c]                       <= s4_fn_i;
            rd_cancel_q[c]                   <= 1'b0;
            line_tag_q[c][s4_plan_q.rd_line] <= s4_plan_q.rd_tag;
            if (!s4_plan_q.rd_keep) begin
              line_valid_q[c][s4_plan_q.rd_line] <= '0;
            end
          end

          // A beat in this cycle means the read is still moving
          if (s4_plan_q.wait_beat && !(beat && (beat_ctx == CTX_W'(c)))) begin
            wait_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      blocked_o[c] = wait_q[c] && rd_busy_q[c];
      rd_busy_o[c] = rd_busy_q[c];
    end
  end

  // LIST READS
  // Only the context waits in the queue. Its line tag, first and last entry
  // cannot change before the beats come back, because a context has one
  // read in flight and a new command only marks that read to be dropped.
  // A read of a draining function leaves the queue at its head without
  // being offered, one per cycle, while reads of other functions go on.
  logic               unused_ar_ready;
  logic               ar_fifo_valid;
  logic               ar_head_cancel;
  logic [COUNT_W-1:0] ar_count;

  assign ar_head_cancel = rd_cancel_q[ar_ctx] || ctx_drain[ar_ctx];
  assign ar_drop = ar_fifo_valid && ar_head_cancel;

  sx_fifo #(
      .T    (logic [CTX_W-1:0]),
      .DEPTH(CONTEXTS)
  ) u_ar_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (s4_ar_push),
      .in_ready_o (unused_ar_ready),
      .in_data_i  (s4_ctx_i),
      .out_valid_o(ar_fifo_valid),
      .out_ready_i(ar_ready_i || ar_head_cancel),
      .out_data_o (ar_ctx),
      .count_o    (ar_count)
  );

  always_comb begin
    ar_o = '0;
    ar_o.user = rd_fn_q[ar_ctx];
    ar_o.id = SX_ID_LIST | SX_HOST_ID_W'(ar_ctx);
    ar_o.addr = SX_HOST_ADDR_W'({
      line_tag_q[ar_ctx][rd_line_q[ar_ctx]], rd_index_q[ar_ctx], 3'b000
    });
    ar_o.len = 8'(rd_last_q[ar_ctx] - rd_index_q[ar_ctx]);
    ar_o.size = SIZE_QWORD;
    ar_o.burst = BURST_INCR;
  end

  assign ar_valid_o = ar_fifo_valid && !ar_head_cancel;
  assign idle_o = (ar_count == '0);

  logic unused_inputs;
  assign unused_inputs = ^{r_i.id, s4_plan_q.half};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_list_read_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid_o |-> ({1'b0, ar_o.addr[11:0]} + {2'b00, ar_o.len, 3'b000} + 13'd8 <= PAGE_BYTES));

  a_list_read_in_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid_o |-> (9'(ar_o.addr[5:3]) + 9'(ar_o.len) < 9'(LINE_ENTRIES)));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid_o && !ar_ready_i |=> (ar_valid_o && $stable(
      ar_o
  )) || ar_head_cancel);

  a_no_read_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid_o |-> !drain_i[ar_o.user]);

  a_cancel_not_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_fifo_valid && ar_head_cancel |-> rd_busy_q[ar_ctx] && !rd_issued_q[ar_ctx]);

  a_ar_room :
  assert property (@(posedge clk) disable iff (!rst_n) s4_ar_push |-> unused_ar_ready);

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat |-> rd_busy_q[beat_ctx] && rd_issued_q[beat_ctx] &&
      (r_i.id[SX_HOST_ID_W-1:CTX_W] == SX_ID_LIST[SX_HOST_ID_W-1:CTX_W]));
`endif

endmodule
