// Per-SQ pointers, configuration, fetchable counts and the tail doorbell check.
module sx_arb_sq
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic clk,
    input logic rst_n,
    input logic clear_i,

    // set-up, already decoded from the admin load and sq_cfg
    input logic     cfg_valid_i,
    input sx_qcfg_t cfg_i,

    input logic         db_valid_i,
    input sx_doorbell_t db_i,

    input logic        head_valid_i,
    input sx_sq_head_t head_i,

    input logic [3:0] mrrs_limit_i,

    // picked SQ for the batch stage
    input  logic [ SX_QID_W-1:0] pick_sqid_i,
    output logic                 pick_live_o,
    output logic [          3:0] pick_fetchable_o,
    output logic [SX_QIDX_W-1:0] pick_index_o,
    input  logic [ SX_QID_W-1:0] load_sqid_i,
    output logic [ SX_QID_W-1:0] load_cqid_o,

    // grant of pick_sqid_i with its first entry and count
    input logic                 commit_i,
    input logic [SX_QIDX_W-1:0] commit_index_i,
    input logic [          3:0] commit_count_i,

    // per-SQ flags and fields for the pick and the credit flags
    output logic [CFG.io_queues:0]               sq_ready_o,
    output logic [CFG.io_queues:0][         1:0] sq_prio_o,
    output logic [CFG.io_queues:0][SX_QID_W-1:0] sq_cqid_o,

    input  logic [ SX_QID_W-1:0] head_lookup_sqid_i,
    output logic [SX_QIDX_W-1:0] head_lookup_head_o,
    input  logic [ SX_QID_W-1:0] cq_lookup_sqid_i,
    output logic [ SX_QID_W-1:0] cq_lookup_cqid_o,

    output logic      ev_valid_o,
    output sx_event_t ev_o,
    output logic      busy_o
);

  localparam int unsigned QUEUES = CFG.io_queues + 1;
  localparam int unsigned QID_W = SX_QID_W;
  localparam int unsigned IDX_W = SX_QIDX_W;
  localparam int unsigned COUNT_W = 4;

  localparam logic [COUNT_W-1:0] MAX_BATCH = COUNT_W'(8);

  typedef logic [QID_W-1:0] qid_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [COUNT_W-1:0] count_t;

  // A count clipped to 8, the largest batch
  function automatic count_t clip8(input logic [15:0] value);
    return (|value[15:3]) ? MAX_BATCH : {1'b0, value[2:0]};
  endfunction

  function automatic count_t min_count(input count_t a, input count_t b);
    return (a < b) ? a : b;
  endfunction

  // Per-queue read as a binary tree of 2:1 muxes on the queue number, which
  // maps to fewer cells here than an indexed read of the arrays. Queue
  // numbers past the last queue read 0.
  localparam int unsigned WORD_W = IDX_W + 1;
  localparam int unsigned TREE = 2 ** QID_W;

  typedef logic [WORD_W-1:0] word_t;

  function automatic word_t queue_read(input word_t words[QUEUES], input qid_t qid);
    word_t level[TREE];
    for (int i = 0; i < int'(TREE); i++) begin
      level[i] = (i < int'(QUEUES)) ? words[i] : '0;
    end
    for (int b = 0; b < int'(QID_W); b++) begin
      for (int i = 0; i < int'(TREE >> (b + 1)); i++) begin
        level[i] = qid[b] ? level[2*i+1] : level[2*i];
      end
    end
    return level[0];
  endfunction

  // Ring index after the last fetched or retired entry, 0 at the ring end
  function automatic idx_t ring_next(input idx_t index, input count_t count, input idx_t size);
    logic [IDX_W:0] next;
    next = {1'b0, index} + (IDX_W + 1)'(count);
    return (next == {1'b0, size} + 1'b1) ? '0 : next[IDX_W-1:0];
  endfunction

  // Pointer word with its zero flag applied
  function automatic idx_t pointer(input word_t word);
    return word[IDX_W] ? '0 : word[IDX_W-1:0];
  endfunction

  // QUEUE STATE
  logic   [QUEUES-1:0] sq_valid_q;
  idx_t                sq_size_q                                    [QUEUES];
  qid_t                sq_cqid_q                                    [QUEUES];
  logic   [       1:0] sq_prio_q                                    [QUEUES];
  idx_t                sq_tail_q                                    [QUEUES];
  idx_t                sq_fetch_q                                   [QUEUES];
  idx_t                sq_head_q                                    [QUEUES];
  logic   [QUEUES-1:0] sq_tail_zero_q;  // tail reads as 0
  logic   [QUEUES-1:0] sq_fetch_zero_q;  // fetch pointer reads as 0
  logic   [QUEUES-1:0] sq_head_zero_q;  // head reads as 0
  count_t              sq_fetchable_q                               [QUEUES];
  logic   [QUEUES-1:0] sq_refresh_q;  // count write of a grant still to come

  // READ TABLES
  // The zero flags ride in the top bit of the pointer words.
  word_t               size_table                                   [QUEUES];
  word_t               tail_table                                   [QUEUES];
  word_t               fetch_table                                  [QUEUES];
  word_t               head_table                                   [QUEUES];
  word_t               cqid_table                                   [QUEUES];
  word_t               count_table                                  [QUEUES];

  always_comb begin
    for (int q = 0; q < int'(QUEUES); q++) begin
      size_table[q]  = word_t'(sq_size_q[q]);
      tail_table[q]  = word_t'({sq_tail_zero_q[q], sq_tail_q[q]});
      fetch_table[q] = word_t'({sq_fetch_zero_q[q], sq_fetch_q[q]});
      head_table[q]  = word_t'({sq_head_zero_q[q], sq_head_q[q]});
      cqid_table[q]  = word_t'(sq_cqid_q[q]);
      count_table[q] = word_t'({sq_valid_q[q], sq_fetchable_q[q]});
    end
  end

  logic              cfg_create;
  qid_t              cfg_qid;
  logic [QUEUES-1:0] cfg_sel;

  assign cfg_create = cfg_i.create;
  assign cfg_qid = cfg_i.qid;
  assign cfg_sel = sx_qid_decode(cfg_qid, cfg_valid_i);

  // DOORBELL CHECK
  // The tail must stay below the size, and it may only move forward from the
  // last accepted tail without reaching the head. With the three pointers
  // compared against the head, the ring order is known without a subtraction.
  qid_t db_qid;
  logic db_known;
  idx_t db_tail;
  idx_t db_size;
  idx_t db_fetch;
  idx_t db_old;
  idx_t db_head;
  logic db_fits;
  logic db_new_past_head;
  logic db_old_past_head;
  logic db_forward;
  logic db_ok;
  logic db_bad;

  assign db_qid = sx_qid_clamp(db_i.qid);
  assign db_known = (32'(db_i.qid) < QUEUES) && sq_valid_q[db_qid];
  assign db_tail = db_i.value[IDX_W-1:0];
  assign db_size = idx_t'(queue_read(size_table, db_qid));
  assign db_fetch = pointer(queue_read(fetch_table, db_qid));
  assign db_old = pointer(queue_read(tail_table, db_qid));
  assign db_head = pointer(queue_read(head_table, db_qid));
  assign db_fits = (db_i.value[15:IDX_W] == '0) && (db_tail <= db_size);
  assign db_new_past_head = (db_tail >= db_head);
  assign db_old_past_head = (db_old >= db_head);
  assign db_forward = (db_new_past_head == db_old_past_head) ? (db_tail >= db_old) :
      (db_old_past_head && !db_new_past_head);
  assign db_ok = db_valid_i && db_known && db_fits && db_forward;
  assign db_bad = db_valid_i && !db_ok;

  // FETCHABLE COUNT REFRESH
  // Lane D follows a doorbell and lane G follows the fetch pointer update of
  // a grant. The first stage computes the distances and the second writes the
  // count, unless a newer refresh, a grant or a set-up of the same SQ is in
  // flight; a write that loses is always followed by one that wins.
  typedef struct packed {
    logic   valid;
    qid_t   qid;
    count_t to_tail;  // clipped to 8
    count_t to_page;  // clipped to 8
  } refresh_t;

  function automatic refresh_t refresh_first(input logic valid, input qid_t qid, input idx_t tail,
                                             input idx_t fetch, input idx_t size);
    refresh_t result;
    logic [IDX_W:0] to_tail;
    logic [6:0] to_page;
    if (tail >= fetch) begin
      to_tail = {1'b0, tail} - {1'b0, fetch};
    end else begin
      to_tail = {1'b0, size} + 1'b1 - {1'b0, fetch};
    end
    to_page = 7'd64 - {1'b0, fetch[5:0]};
    result.valid = valid;
    result.qid = qid;
    result.to_tail = clip8(16'(to_tail));
    result.to_page = clip8(16'(to_page));
    return result;
  endfunction

  refresh_t d_first;
  refresh_t g_first;
  refresh_t d_second_q;
  refresh_t g_second_q;
  logic g_start_q;
  qid_t g_qid_q;
  idx_t g_fetch_q;  // fetch pointer the grant wrote
  idx_t g_size_q;
  count_t d_count;
  count_t g_count;
  logic d_write;
  logic g_write;

  // FETCH POINTER STAGE
  logic s3_valid_q;
  qid_t s3_sqid_q;
  idx_t s3_index_q;
  count_t s3_count_q;
  idx_t s3_size_q;
  idx_t s3_next;

  assign d_first = refresh_first(db_ok, db_qid, db_tail, db_fetch, db_size);
  assign g_first = refresh_first(
      g_start_q, g_qid_q, pointer(queue_read(tail_table, g_qid_q)), g_fetch_q, g_size_q
  );

  function automatic logic refresh_killed(input qid_t qid);
    return clear_i || (cfg_valid_i && cfg_qid == qid) || (commit_i && pick_sqid_i == qid) ||
        (s3_valid_q && s3_sqid_q == qid) || (d_first.valid && d_first.qid == qid) ||
        (g_first.valid && g_first.qid == qid);
  endfunction

  assign d_count = min_count(min_count(d_second_q.to_tail, d_second_q.to_page), mrrs_limit_i);
  assign g_count = min_count(min_count(g_second_q.to_tail, g_second_q.to_page), mrrs_limit_i);
  assign d_write = d_second_q.valid && !refresh_killed(d_second_q.qid);
  assign g_write = g_second_q.valid && !refresh_killed(
      g_second_q.qid
  ) && !(d_second_q.valid && d_second_q.qid == g_second_q.qid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_second_q <= '0;
      g_second_q <= '0;
      g_start_q <= 1'b0;
      g_qid_q <= '0;
      g_fetch_q <= '0;
      g_size_q <= '0;
    end else begin
      d_second_q <= d_first;
      g_second_q <= g_first;
      if (clear_i || (cfg_valid_i && cfg_qid == d_first.qid)) begin
        d_second_q.valid <= 1'b0;
      end
      if (clear_i || (cfg_valid_i && cfg_qid == g_first.qid)) begin
        g_second_q.valid <= 1'b0;
      end
      // A set-up of the granted SQ in the pointer update cycle zeroes its
      // count anyway, so that refresh is dropped here.
      g_start_q <= s3_valid_q && !clear_i && !(cfg_valid_i && cfg_qid == s3_sqid_q);
      g_qid_q   <= s3_sqid_q;
      g_fetch_q <= s3_next;
      g_size_q  <= s3_size_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_sqid_q  <= '0;
      s3_index_q <= '0;
      s3_count_q <= '0;
      s3_size_q  <= '0;
    end else begin
      s3_valid_q <= commit_i;
      if (commit_i) begin
        s3_sqid_q  <= pick_sqid_i;
        s3_index_q <= commit_index_i;
        s3_count_q <= commit_count_i;
        s3_size_q  <= idx_t'(queue_read(size_table, pick_sqid_i));
      end
    end
  end

  assign s3_next = ring_next(s3_index_q, s3_count_q, s3_size_q);

  // PICK READS
  word_t pick_count_word;

  assign pick_count_word = queue_read(count_table, pick_sqid_i);
  assign pick_live_o = pick_count_word[COUNT_W];
  assign pick_fetchable_o = pick_count_word[COUNT_W-1:0];
  // A pick of the SQ granted in the last cycle takes the fetch pointer that
  // is being written.
  assign pick_index_o = (s3_valid_q && s3_sqid_q == pick_sqid_i) ? s3_next :
      pointer(queue_read(fetch_table, pick_sqid_i));
  assign load_cqid_o = qid_t'(queue_read(cqid_table, load_sqid_i));

  always_comb begin
    for (int q = 0; q < int'(QUEUES); q++) begin
      sq_ready_o[q] = sq_valid_q[q] && ((sq_fetchable_q[q] != '0) || sq_refresh_q[q]);
      sq_prio_o[q]  = sq_prio_q[q];
      sq_cqid_o[q]  = sq_cqid_q[q];
    end
  end

  // PER-SQ STATE UPDATE
  // A grant leaves its count less the batch. Every term of the count shrinks
  // by at least the batch, so this never exceeds the entries that are left,
  // and the refresh after the pointer update restores the exact count.
  count_t grant_left;
  idx_t head_value;
  logic [QUEUES-1:0] db_sel;
  logic [QUEUES-1:0] fetch_sel;
  logic [QUEUES-1:0] head_sel;
  logic [QUEUES-1:0] grant_sel;
  logic [QUEUES-1:0] d_sel;
  logic [QUEUES-1:0] g_sel;

  assign grant_left = pick_fetchable_o - commit_count_i;
  assign head_value = ring_next(
      head_i.head, '0, idx_t'(queue_read(size_table, sx_qid_clamp(head_i.sqid)))
  );
  assign db_sel = sx_qid_decode(db_qid, db_ok);
  assign fetch_sel = sx_qid_decode(s3_sqid_q, s3_valid_q);
  assign head_sel = sx_qid_decode(head_i.sqid, head_valid_i);
  assign grant_sel = sx_qid_decode(pick_sqid_i, commit_i);
  assign d_sel = sx_qid_decode(d_second_q.qid, d_write);
  assign g_sel = sx_qid_decode(g_second_q.qid, g_write);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid_q <= '0;
      sq_tail_zero_q <= '1;
      sq_fetch_zero_q <= '1;
      sq_head_zero_q <= '1;
      sq_refresh_q <= '0;
      for (int q = 0; q < int'(QUEUES); q++) begin
        sq_fetchable_q[q] <= '0;
      end
    end else begin
      for (int q = 0; q < int'(QUEUES); q++) begin
        if (clear_i || cfg_sel[q]) begin
          sq_valid_q[q] <= cfg_sel[q] && cfg_create && !clear_i;
          sq_tail_zero_q[q] <= 1'b1;
          sq_fetch_zero_q[q] <= 1'b1;
          sq_head_zero_q[q] <= 1'b1;
          sq_fetchable_q[q] <= '0;
          sq_refresh_q[q] <= 1'b0;
        end else begin
          if (db_sel[q]) begin
            sq_tail_zero_q[q] <= 1'b0;
          end

          if (fetch_sel[q]) begin
            sq_fetch_zero_q[q] <= 1'b0;
          end

          if (head_sel[q]) begin
            sq_head_zero_q[q] <= 1'b0;
          end

          if (grant_sel[q]) begin
            sq_fetchable_q[q] <= grant_left;
            sq_refresh_q[q] <= 1'b1;
          end else if (d_sel[q]) begin
            sq_fetchable_q[q] <= d_count;
            sq_refresh_q[q] <= 1'b0;
          end else if (g_sel[q]) begin
            sq_fetchable_q[q] <= g_count;
            sq_refresh_q[q] <= 1'b0;
          end
        end
      end
    end
  end

  // POINTER AND CONFIGURATION WORDS
  // Each field takes its one shared source under a per-queue enable. A clear
  // or set-up zeroes the pointers through their zero flags.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < int'(QUEUES); q++) begin
        sq_size_q[q]  <= '0;
        sq_cqid_q[q]  <= '0;
        sq_prio_q[q]  <= '0;
        sq_tail_q[q]  <= '0;
        sq_fetch_q[q] <= '0;
        sq_head_q[q]  <= '0;
      end
    end else begin
      for (int q = 0; q < int'(QUEUES); q++) begin
        if (cfg_sel[q] && cfg_create) begin
          sq_size_q[q] <= cfg_i.size;
          sq_cqid_q[q] <= sx_qid_clamp(cfg_i.cqid);
          sq_prio_q[q] <= cfg_i.prio;
        end

        if (db_sel[q]) begin
          sq_tail_q[q] <= db_tail;
        end

        if (fetch_sel[q]) begin
          sq_fetch_q[q] <= s3_next;
        end

        if (head_sel[q]) begin
          sq_head_q[q] <= head_value;
        end
      end
    end
  end

  // LOOKUPS
  assign head_lookup_head_o = pointer(queue_read(head_table, sx_qid_clamp(head_lookup_sqid_i)));
  assign cq_lookup_cqid_o   = qid_t'(queue_read(cqid_table, sx_qid_clamp(cq_lookup_sqid_i)));

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_o <= 1'b0;
      ev_o <= '0;
    end else begin
      ev_valid_o <= db_bad && !clear_i;
      if (db_bad) begin
        ev_o.code   <= SX_EV_SQ_DOORBELL;
        ev_o.detail <= db_known;
        ev_o.qid    <= db_i.qid;
        ev_o.info   <= db_i.value;
      end
    end
  end

  assign busy_o = s3_valid_q || g_start_q || d_second_q.valid || g_second_q.valid || ev_valid_o;

  logic unused_signals;
  assign unused_signals = ^{cfg_i.base, cfg_i.vector, cfg_i.ien};

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (IDX_W >= 6 && QUEUES <= 2 ** QID_W)
    else $fatal(1, "sx_arb_sq: queue index must cover a 4 KiB page of entries");
  end

  function automatic idx_t sim_to_tail(input qid_t qid);
    idx_t fetch;
    idx_t tail;
    fetch = sq_fetch_zero_q[qid] ? '0 : sq_fetch_q[qid];
    tail  = sq_tail_zero_q[qid] ? '0 : sq_tail_q[qid];
    if (tail >= fetch) begin
      return tail - fetch;
    end
    return sq_size_q[qid] + 1'b1 - fetch + tail;
  endfunction

  a_commit_live :
  assert property (@(posedge clk) disable iff (!rst_n) commit_i |-> pick_live_o);

  a_no_ring_end_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_i |-> (IDX_W + 1)'(commit_index_i) + (IDX_W + 1)'(commit_count_i) <=
      (IDX_W + 1)'(sq_size_q[pick_sqid_i]) + 1'b1);

  a_fetch_within_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_i |-> idx_t'(commit_count_i) <= sim_to_tail(
      pick_sqid_i
  ));

  a_accepted_tail_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) db_ok |-> db_tail <= db_size);
`endif

endmodule
