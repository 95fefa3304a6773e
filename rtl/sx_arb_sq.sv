// Per-SQ pointers, configuration, fetchable counts and the tail doorbell check.
module sx_arb_sq
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic clk,
    input logic rst_n,
    input logic [SX_FN-1:0] clear_i,

    // SQ set-up, and the admin SQ load of one function at its start
    input logic                   cfg_valid_i,
    input sx_qcfg_t               cfg_i,
    input logic                   start_valid_i,
    input logic     [SX_FN_W-1:0] start_fn_i,
    input sx_qcfg_t               start_cfg_i,

    input logic         db_valid_i,
    input sx_doorbell_t db_i,
    input sx_sq_del_t   del_i,       // SQ under deletion, whose doorbells are ignored

    input logic        head_valid_i,
    input sx_sq_head_t head_i,

    input logic [3:0] mrrs_limit_i,

    // pick loaded in this cycle, never in a doorbell cycle
    input  logic                                   load_valid_i,
    input  logic [                   SX_QID_W-1:0] load_index_i,
    input  logic [CFG.io_queues+CFG.functions-1:0] load_onehot_i,
    output logic [                   SX_QID_W-1:0] load_cqid_o,

    // picked SQ in the batch stage
    input  logic [   SX_QID_W-1:0] pick_index_i,
    input  logic [    SX_FN_W-1:0] pick_fn_i,
    output logic                   pick_setup_o,      // a set-up or clear meets the pick
    output logic                   pick_live_o,
    output logic [            3:0] pick_fetchable_o,
    output logic [  SX_QIDX_W-1:0] pick_index_o,
    output logic [SX_HADDR_W-13:0] pick_base_o,

    // grant of pick_sqid_i with its count
    input logic       commit_i,
    input logic [3:0] commit_count_i,

    // per-SQ flags and fields for the pick and the credit flags
    output logic [CFG.io_queues+CFG.functions-1:0]               sq_ready_o,
    output logic [CFG.io_queues+CFG.functions-1:0][         1:0] sq_prio_o,
    output logic [CFG.io_queues+CFG.functions-1:0][SX_QID_W-1:0] sq_cqid_o,
    output logic [CFG.io_queues+CFG.functions-1:0][ SX_FN_W-1:0] sq_fn_o,
    output logic [CFG.io_queues+CFG.functions-1:0]               sq_clear_o,
    output logic [CFG.io_queues+CFG.functions-1:0]               sq_setup_o,  // I/O set-up

    input  logic [  SX_FN_W-1:0] head_lookup_fn_i,
    input  logic [ SX_QID_W-1:0] head_lookup_sqid_i,
    output logic [SX_QIDX_W-1:0] head_lookup_head_o,
    input  logic [  SX_FN_W-1:0] cq_lookup_fn_i,
    input  logic [ SX_QID_W-1:0] cq_lookup_sqid_i,
    output logic [ SX_QID_W-1:0] cq_lookup_cqid_o,

    output logic      ev_valid_o,
    output sx_event_t ev_o,
    output logic      busy_o
);

  localparam int unsigned QUEUES = CFG.io_queues + 1;
  localparam int unsigned IO_QUEUES = CFG.io_queues;
  localparam int unsigned FN = CFG.functions;
  localparam int unsigned SQS = IO_QUEUES + FN;  // SQ index: PF admin, I/O SQs, VF admins
  localparam int unsigned RAM_AW = (IO_QUEUES > 1) ? $clog2(IO_QUEUES) : 1;
  localparam int unsigned QID_W = SX_QID_W;
  localparam int unsigned FN_W = SX_FN_W;
  localparam int unsigned IDX_W = SX_QIDX_W;
  localparam int unsigned BASE_W = SX_HADDR_W - 12;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned ADMIN_ROWS = sx_ram_depth(BASE_W, FN);
  localparam int unsigned ADMIN_WORD_W = sx_ram_width(BASE_W, FN);
  localparam int unsigned ADMIN_AW = (ADMIN_ROWS > 1) ? $clog2(ADMIN_ROWS) : 1;

  localparam logic [COUNT_W-1:0] MAX_BATCH = COUNT_W'(8);

  typedef logic [QID_W-1:0] qid_t;
  typedef logic [QID_W-1:0] index_t;
  typedef logic [FN_W-1:0] fn_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BASE_W-1:0] base_t;
  typedef logic [RAM_AW-1:0] row_t;

  typedef struct packed {
    idx_t tail;
    idx_t fetch;
  } pointers_t;

  // A count clipped to 8, the largest batch
  function automatic count_t clip8(input logic [15:0] value);
    return (|value[15:3]) ? MAX_BATCH : {1'b0, value[2:0]};
  endfunction

  function automatic count_t min_count(input count_t a, input count_t b);
    return (a < b) ? a : b;
  endfunction

  // SQ INDEX
  // Every SQ has an index: the PF admin SQ 0, I/O SQ q its own number and
  // the admin SQ of VF f IO_QUEUES + f, so the release numbering is kept and
  // the VF admin SQs follow the last I/O SQ. Queue numbers past the last
  // queue name the admin SQ and are rejected separately.
  function automatic index_t admin_index(input fn_t fn);
    return (FN == 1 || fn == '0) ? '0 : index_t'(IO_QUEUES) + index_t'(fn);
  endfunction

  function automatic index_t sq_index(input fn_t fn, input qid_t qid);
    return (sx_qid_clamp(qid) == '0) ? admin_index(fn) : index_t'(qid);
  endfunction

  function automatic logic is_admin(input index_t index);
    return index == '0 || 32'(index) > IO_QUEUES;
  endfunction

  // One-hot SQ select, built from two partial decodes so the many per-SQ
  // enables share their gates
  localparam int unsigned LOW_W = QID_W / 2;
  localparam int unsigned HIGH_W = QID_W - LOW_W;

  function automatic logic [SQS-1:0] index_decode(input index_t index, input logic enable);
    logic [2**LOW_W-1:0] low;
    logic [2**HIGH_W-1:0] high;
    logic [SQS-1:0] result;
    for (int i = 0; i < 2 ** LOW_W; i++) begin
      low[i] = (index[LOW_W-1:0] == LOW_W'(i));
    end
    for (int i = 0; i < 2 ** HIGH_W; i++) begin
      high[i] = enable && (index[QID_W-1:LOW_W] == HIGH_W'(i));
    end
    for (int s = 0; s < int'(SQS); s++) begin
      result[s] = high[s>>LOW_W] && low[s%(2**LOW_W)];
    end
    return result;
  endfunction

  // Per-SQ read as an AND-OR over a one-hot select, which maps to fewer
  // cells than a mux tree on the index and lets a read share the decode of
  // a write. Narrower words are zero-extended by the caller and sliced from
  // the result.
  typedef struct packed {
    logic   valid;
    logic   zero;
    fn_t    fn;
    count_t count;
    idx_t   size;
  } stage_word_t;  // what stage 1 reads of its SQ

  localparam int unsigned WORD_W = $bits(stage_word_t);

  typedef logic [WORD_W-1:0] word_t;

  function automatic word_t select_read(input word_t [SQS-1:0] words, input logic [SQS-1:0] select);
    word_t result;
    result = '0;
    for (int s = 0; s < int'(SQS); s++) begin
      result = result | (select[s] ? words[s] : '0);
    end
    return result;
  endfunction

  // Ring index after the last fetched or reported entry, 0 at the ring end
  function automatic idx_t ring_next(input idx_t index, input count_t count, input idx_t size);
    logic [IDX_W:0] next;
    next = {1'b0, index} + (IDX_W + 1)'(count);
    return (next == {1'b0, size} + 1'b1) ? '0 : next[IDX_W-1:0];
  endfunction

  // Fetchable count at a fetch pointer: entries to the tail or the ring end,
  // to the next 4 KiB boundary, MRRS / 64 and 8
  function automatic count_t fetchable(input idx_t tail, input idx_t fetch, input idx_t size,
                                       input count_t limit);
    logic [IDX_W:0] to_tail;
    logic [6:0] to_page;
    if (tail >= fetch) begin
      to_tail = {1'b0, tail} - {1'b0, fetch};
    end else begin
      to_tail = {1'b0, size} + 1'b1 - {1'b0, fetch};
    end
    to_page = 7'd64 - {1'b0, fetch[5:0]};
    return min_count(min_count(clip8(16'(to_tail)), clip8(16'(to_page))), limit);
  endfunction

  function automatic logic clear_of(input fn_t fn);
    return (FN == 1) ? clear_i[0] : clear_i[fn];
  endfunction

  // QUEUE STATE IN FLOPS
  // The pick needs valid, priority, CQ, function and count of every SQ at
  // once, and the head and CQ lookups are answered in the cycle they are
  // asked.
  logic   [SQS-1:0] sq_valid_q;
  idx_t   [SQS-1:0] sq_size_q;
  qid_t             sq_cqid_q                                             [SQS];
  logic   [    1:0] sq_prio_q                                             [SQS];
  fn_t              sq_fn_q                                               [SQS];  // I/O SQs
  idx_t   [SQS-1:0] sq_head_q;
  count_t           sq_fetchable_q                                        [SQS];
  logic   [SQS-1:0] sq_refresh_q;  // count write of a grant still to come
  logic   [SQS-1:0] sq_zero_q;  // pointer word reads as 0
  fn_t    [SQS-1:0] fn_of;
  logic   [SQS-1:0] cleared;

  always_comb begin
    for (int s = 0; s < int'(SQS); s++) begin
      if (FN == 1 || s == 0) begin
        fn_of[s] = '0;
      end else if (s > int'(IO_QUEUES)) begin
        fn_of[s] = fn_t'(s - int'(IO_QUEUES));
      end else begin
        fn_of[s] = sq_fn_q[s];
      end
      // AND-OR over the function decode, which maps smaller than a mux
      cleared[s] = 1'b0;
      for (int f = 0; f < int'(FN); f++) begin
        cleared[s] = cleared[s] | (fn_of[s] == fn_t'(f) && clear_i[f]);
      end
    end
  end

  // SET-UP
  // An SQ set-up and the admin load of a starting function can come in one
  // cycle, always for different SQs.
  logic             cfg_create;
  index_t           cfg_index;
  index_t           start_index;
  logic   [SQS-1:0] cfg_sel;
  logic   [SQS-1:0] start_sel;
  logic   [SQS-1:0] setup_sel;

  assign cfg_create = cfg_i.create;
  assign cfg_index = sq_index(cfg_i.fn, cfg_i.qid);
  assign start_index = admin_index(start_fn_i);
  assign cfg_sel = index_decode(cfg_index, cfg_valid_i && (32'(cfg_i.qid) < QUEUES));
  // Only admin SQs take a start, which the decode is built to show
  always_comb begin
    for (int s = 0; s < int'(SQS); s++) begin
      if (s == 0) begin
        start_sel[s] = start_valid_i && (FN == 1 || start_fn_i == '0);
      end else if (s > int'(IO_QUEUES)) begin
        start_sel[s] = start_valid_i && start_fn_i == fn_t'(s - int'(IO_QUEUES));
      end else begin
        start_sel[s] = 1'b0;
      end
    end
  end
  assign setup_sel = cfg_sel | start_sel;

  function automatic logic setup_hits(input index_t index, input fn_t fn);
    return clear_of(fn) || (cfg_valid_i && (32'(cfg_i.qid) < QUEUES) && cfg_index == index) ||
        (start_valid_i && start_index == index);
  endfunction

  // READ PORT
  // A doorbell always takes the read port, and the top loads a pick only in
  // a cycle without one, so one operation reaches stage 1 per cycle.
  index_t              db_index;
  index_t              read_index;
  word_t     [SQS-1:0] head_table;
  pointers_t           ram_pointers;
  base_t               ram_base;
  base_t               admin_base;

  assign db_index   = sq_index(db_i.fn, db_i.qid);
  assign read_index = db_valid_i ? db_index : load_index_i;

  always_comb begin
    for (int s = 0; s < int'(SQS); s++) begin
      head_table[s] = word_t'(sq_head_q[s]);
    end
  end

  // STAGE 2 WRITE
  logic      s2_valid_q;
  logic      s2_grant_q;
  index_t    s2_index_q;
  fn_t       s2_fn_q;
  idx_t      s2_tail_q;
  idx_t      s2_ring_q;
  count_t    s2_count_q;
  idx_t      s2_size_q;
  logic      s2_write;
  pointers_t s2_pointers;

  assign s2_write = s2_valid_q && !setup_hits(s2_index_q, s2_fn_q);
  assign s2_pointers.tail = s2_tail_q;
  assign s2_pointers.fetch = s2_grant_q ? ring_next(s2_ring_q, s2_count_q, s2_size_q) : s2_ring_q;

  // Admin SQs share the pointer table with the I/O SQs, one row per index
  sx_ram_1r1w #(
      .WIDTH($bits(pointers_t)),
      .DEPTH(SQS)
  ) u_pointers (
      .clk    (clk),
      .we_i   (s2_write),
      .waddr_i(s2_index_q),
      .wdata_i(s2_pointers),
      .wmask_i('1),
      .re_i   (db_valid_i || load_valid_i),
      .raddr_i(read_index),
      .rdata_o(ram_pointers)
  );

  // I/O SQ q is kept in row q modulo the depth, so the last queue takes row
  // 0 and no subtraction sits on the address.
  sx_ram_1r1w #(
      .WIDTH(BASE_W),
      .DEPTH(IO_QUEUES)
  ) u_base (
      .clk    (clk),
      .we_i   (cfg_valid_i && cfg_create && cfg_i.qid != '0 && (32'(cfg_i.qid) < QUEUES)),
      .waddr_i(row_t'(cfg_i.qid)),
      .wdata_i(cfg_i.base),
      .wmask_i('1),
      .re_i   (load_valid_i),
      .raddr_i(row_t'(load_index_i)),
      .rdata_o(ram_base)
  );

  // ADMIN BASES
  // One function keeps its admin base in flops. Several keep theirs in a
  // table read with the pick load, whose address is the function: the low
  // bits of a VF admin index.
  logic  admin_base_write;
  fn_t   admin_base_fn;
  base_t admin_base_value;

  always_comb begin
    admin_base_write = 1'b0;
    admin_base_fn = start_fn_i;
    admin_base_value = start_cfg_i.base;
    if (start_valid_i) begin
      admin_base_write = 1'b1;
    end else if (cfg_valid_i && cfg_create && cfg_i.qid == '0) begin
      admin_base_write = 1'b1;
      admin_base_fn = cfg_i.fn;
      admin_base_value = cfg_i.base;
    end
  end

  if (FN > 1) begin : g_admin_base_table
    logic [ADMIN_WORD_W-1:0] admin_rdata;

    sx_ram_1r1w #(
        .WIDTH(ADMIN_WORD_W),
        .DEPTH(ADMIN_ROWS)
    ) u_admin_base (
        .clk    (clk),
        .we_i   (admin_base_write),
        .waddr_i(ADMIN_AW'(admin_base_fn)),
        .wdata_i(ADMIN_WORD_W'(admin_base_value)),
        .wmask_i('1),
        .re_i   (load_valid_i),
        .raddr_i(ADMIN_AW'(load_index_i[FN_W-1:0])),
        .rdata_o(admin_rdata)
    );

    assign admin_base = base_t'(admin_rdata);
  end else begin : g_admin_base_flops
    base_t admin_base_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        admin_base_q <= '0;
      end else if (admin_base_write) begin
        admin_base_q <= admin_base_value;
      end
    end

    assign admin_base = admin_base_q;

    logic unused_fn;
    assign unused_fn = ^admin_base_fn;
  end

  // The write of the last cycle, which the RAM did not return to a read
  // made in that cycle
  logic      last_valid_q;
  index_t    last_index_q;
  pointers_t last_pointers_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_index_q <= '0;
      last_pointers_q <= '0;
    end else begin
      last_valid_q <= s2_write;
      last_index_q <= s2_index_q;
      last_pointers_q <= s2_pointers;
    end
  end

  // STAGE 1
  logic             s1_db_q;
  qid_t             s1_db_qid_q;  // as written, for the event
  fn_t              s1_db_fn_q;
  index_t           s1_db_index_q;
  logic      [15:0] s1_db_value_q;
  idx_t             s1_db_head_q;  // head as of the doorbell cycle
  index_t           s1_index;
  fn_t              s1_fn;
  pointers_t        s1_pointers;
  idx_t             s1_size;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_db_q <= 1'b0;
      s1_db_qid_q <= '0;
      s1_db_fn_q <= '0;
      s1_db_index_q <= '0;
      s1_db_value_q <= '0;
      s1_db_head_q <= '0;
    end else begin
      s1_db_q <= db_valid_i && !clear_of(db_i.fn);
      if (db_valid_i) begin
        s1_db_qid_q   <= db_i.qid;
        s1_db_fn_q    <= db_i.fn;
        s1_db_index_q <= db_index;
        s1_db_value_q <= db_i.value;
        s1_db_head_q  <= idx_t'(select_read(head_table, index_decode(db_index, 1'b1)));
      end
    end
  end

  // STAGE 1 READ
  // One read serves the doorbell check and the batch check, because a pick
  // is never in stage 1 beside a doorbell. The owner of the SQ of a doorbell
  // is looked up here.
  word_t       [SQS-1:0] stage_table;
  logic        [SQS-1:0] s1_onehot;
  stage_word_t           s1_word;
  fn_t                   pick_fn;

  // Fields in the order of stage_word_t
  always_comb begin
    for (int s = 0; s < int'(SQS); s++) begin
      stage_table[s] = word_t'({
        sq_valid_q[s], sq_zero_q[s], fn_of[s], sq_fetchable_q[s], sq_size_q[s]
      });
    end
  end

  assign s1_index = s1_db_q ? s1_db_index_q : pick_index_i;
  assign s1_onehot = index_decode(s1_index, 1'b1);
  assign s1_word = stage_word_t'(select_read(stage_table, s1_onehot));
  assign pick_fn = (FN == 1) ? '0 : pick_fn_i;
  assign s1_fn = s1_db_q ? s1_db_fn_q : pick_fn;
  assign s1_size = s1_word.size;

  always_comb begin
    if (s1_word.zero) begin
      s1_pointers = '0;
    end else begin
      s1_pointers = ram_pointers;
    end
    if (last_valid_q && last_index_q == s1_index) begin
      s1_pointers = last_pointers_q;
    end
    if (s2_write && s2_index_q == s1_index) begin
      s1_pointers = s2_pointers;
    end
  end

  // DOORBELL CHECK
  // The tail must stay below the size, and it may only move forward from the
  // last accepted tail without reaching the head. The head is taken in the
  // doorbell cycle, because a head reported one cycle later could let a tail
  // moved back over submitted entries pass as a full ring. With the three pointers
  // compared against the head, the ring order is known without a subtraction.
  // An SQ under deletion counts as not created, so its tail stays where the
  // delete found it.
  logic   db_deleting;
  logic   db_known;
  idx_t   db_tail;
  idx_t   db_old;
  idx_t   db_head;
  logic   db_fits;
  logic   db_new_past_head;
  logic   db_old_past_head;
  logic   db_forward;
  logic   db_ok;
  logic   db_bad;
  logic   db_write;
  count_t db_count;

  assign db_deleting = del_i.active && s1_db_index_q == del_i.sqid;
  assign db_known = (32'(s1_db_qid_q) < QUEUES) && s1_word.valid &&
      (FN == 1 || s1_word.fn == s1_db_fn_q) && !db_deleting;
  assign db_tail = s1_db_value_q[IDX_W-1:0];
  assign db_old = s1_pointers.tail;
  assign db_head = s1_db_head_q;
  assign db_fits = (s1_db_value_q[15:IDX_W] == '0) && (db_tail <= s1_size);
  assign db_new_past_head = (db_tail >= db_head);
  assign db_old_past_head = (db_old >= db_head);
  assign db_forward = (db_new_past_head == db_old_past_head) ? (db_tail >= db_old) :
      (db_old_past_head && !db_new_past_head);
  assign db_ok = s1_db_q && db_known && db_fits && db_forward;
  assign db_bad = s1_db_q && !db_ok;
  assign db_write = db_ok && !setup_hits(s1_index, s1_fn);
  assign db_count = fetchable(db_tail, s1_pointers.fetch, s1_size, mrrs_limit_i);

  // BATCH STAGE READS
  assign pick_live_o = s1_word.valid;
  assign pick_fetchable_o = s1_word.count;
  assign pick_index_o = s1_pointers.fetch;
  assign pick_base_o = is_admin(pick_index_i) ? admin_base : ram_base;
  assign pick_setup_o = setup_hits(pick_index_i, pick_fn);

  // The CQ of a pick is selected by its one-hot grant, which is ready before
  // the encoded index.
  always_comb begin
    load_cqid_o = '0;
    for (int s = 0; s < int'(SQS); s++) begin
      load_cqid_o = load_cqid_o | (load_onehot_i[s] ? sq_cqid_q[s] : '0);
    end
  end

  // STAGE 2 LOAD
  // A doorbell writes its tail and a grant its fetch pointer, each with the
  // other pointer as stage 1 saw it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_grant_q <= 1'b0;
      s2_index_q <= '0;
      s2_fn_q    <= '0;
      s2_tail_q  <= '0;
      s2_ring_q  <= '0;
      s2_count_q <= '0;
      s2_size_q  <= '0;
    end else begin
      s2_valid_q <= db_write || commit_i;
      s2_grant_q <= commit_i;
      s2_index_q <= s1_index;
      s2_fn_q    <= s1_fn;
      s2_tail_q  <= commit_i ? s1_pointers.tail : db_tail;
      s2_ring_q  <= s1_pointers.fetch;
      s2_count_q <= commit_count_i;
      s2_size_q  <= s1_size;
    end
  end

  // REFRESH AFTER A GRANT
  // The exact count at the new fetch pointer is written in stage 3. A
  // doorbell count write, a new grant, a set-up or a clear of the SQ while
  // the grant is in stage 2 or 3 drops it, because each of them writes a
  // count at least as new.
  logic   s3_valid_q;
  logic   s3_live_q;
  index_t s3_index_q;
  fn_t    s3_fn_q;
  idx_t   s3_fetch_q;
  idx_t   s3_tail_q;
  idx_t   s3_size_q;
  logic   s3_write;
  count_t s3_count;

  function automatic logic refresh_dropped(input index_t index, input fn_t fn);
    return setup_hits(index, fn) || (db_write && s1_index == index) ||
        (commit_i && pick_index_i == index);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_live_q  <= 1'b0;
      s3_index_q <= '0;
      s3_fn_q    <= '0;
      s3_fetch_q <= '0;
      s3_tail_q  <= '0;
      s3_size_q  <= '0;
    end else begin
      s3_valid_q <= s2_write && s2_grant_q;
      s3_live_q  <= !refresh_dropped(s2_index_q, s2_fn_q);
      s3_index_q <= s2_index_q;
      s3_fn_q    <= s2_fn_q;
      s3_fetch_q <= s2_pointers.fetch;
      s3_tail_q  <= s2_tail_q;
      s3_size_q  <= s2_size_q;
    end
  end

  assign s3_write = s3_valid_q && s3_live_q && !refresh_dropped(s3_index_q, s3_fn_q);
  assign s3_count = fetchable(s3_tail_q, s3_fetch_q, s3_size_q, mrrs_limit_i);

  always_comb begin
    for (int s = 0; s < int'(SQS); s++) begin
      sq_ready_o[s] = sq_valid_q[s] && ((sq_fetchable_q[s] != '0) || sq_refresh_q[s]);
      sq_prio_o[s]  = sq_prio_q[s];
      sq_cqid_o[s]  = sq_cqid_q[s];
      sq_fn_o[s]    = fn_of[s];
    end
  end

  assign sq_clear_o = cleared;
  assign sq_setup_o = cfg_sel;

  // COUNT UPDATE
  // A grant leaves its count less the batch. Every term of the count shrinks
  // by at least the batch, so this never exceeds the entries that are left,
  // and the refresh restores the exact count. Stage 1 holds either the
  // doorbell or the grant, so one count write of stage 1 serves both.
  count_t           grant_left;
  count_t           s1_count;
  logic   [SQS-1:0] s1_sel;
  logic   [SQS-1:0] refresh_sel;
  logic   [SQS-1:0] write_sel;

  assign grant_left = pick_fetchable_o - commit_count_i;
  assign s1_count = commit_i ? grant_left : db_count;
  assign s1_sel = s1_onehot & {SQS{commit_i || db_write}};
  assign refresh_sel = index_decode(s3_index_q, s3_write);
  assign write_sel = index_decode(s2_index_q, s2_write);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid_q <= '0;
      sq_refresh_q <= '0;
      sq_zero_q <= '1;
      for (int s = 0; s < int'(SQS); s++) begin
        sq_fetchable_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < int'(SQS); s++) begin
        if (cleared[s] || setup_sel[s]) begin
          sq_valid_q[s] <= (start_sel[s] || (cfg_sel[s] && cfg_create)) && !cleared[s];
          sq_fetchable_q[s] <= '0;
          sq_refresh_q[s] <= 1'b0;
          sq_zero_q[s] <= 1'b1;
        end else begin
          if (write_sel[s]) begin
            sq_zero_q[s] <= 1'b0;
          end

          if (s1_sel[s]) begin
            sq_fetchable_q[s] <= s1_count;
            sq_refresh_q[s]   <= commit_i;
          end else if (refresh_sel[s]) begin
            sq_fetchable_q[s] <= s3_count;
            sq_refresh_q[s]   <= 1'b0;
          end
        end
      end
    end
  end

  // CONFIGURATION AND HEAD
  // sx_sqf reports index + count, so a head equal to the entry count is
  // stored as 0.
  index_t           head_index;
  logic   [SQS-1:0] head_onehot;
  idx_t             head_value;
  logic   [SQS-1:0] head_sel;
  word_t  [SQS-1:0] size_table;

  always_comb begin
    for (int s = 0; s < int'(SQS); s++) begin
      size_table[s] = word_t'(sq_size_q[s]);
    end
  end

  assign head_index = sq_index(head_i.fn, head_i.sqid);
  assign head_onehot = index_decode(head_index, 1'b1);
  assign head_value = ring_next(head_i.head, '0, idx_t'(select_read(size_table, head_onehot)));
  assign head_sel = head_onehot & {SQS{head_valid_i}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < int'(SQS); s++) begin
        sq_size_q[s] <= '0;
        sq_cqid_q[s] <= '0;
        sq_prio_q[s] <= '0;
        sq_fn_q[s]   <= '0;
        sq_head_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < int'(SQS); s++) begin
        if (start_sel[s]) begin
          sq_size_q[s] <= start_cfg_i.size;
        end else if (cfg_sel[s] && cfg_create) begin
          sq_size_q[s] <= cfg_i.size;
        end

        // An admin SQ keeps CQ 0 and no class whatever its set-up says. Its
        // row is written with zeros in every cycle, because read_slang leaves
        // an array element that is assigned only under reset without a
        // driver, and the netlist would read it as X.
        if (s == 0 || s > int'(IO_QUEUES)) begin
          sq_cqid_q[s] <= '0;
          sq_prio_q[s] <= '0;
          sq_fn_q[s]   <= '0;
        end else if (cfg_sel[s] && cfg_create) begin
          sq_cqid_q[s] <= sx_qid_clamp(cfg_i.cqid);
          sq_prio_q[s] <= cfg_i.prio;
          sq_fn_q[s]   <= cfg_i.fn;
        end

        if (cleared[s] || setup_sel[s]) begin
          sq_head_q[s] <= '0;
        end else if (head_sel[s]) begin
          sq_head_q[s] <= head_value;
        end
      end
    end
  end

  // LOOKUPS
  word_t [SQS-1:0] cqid_table;

  always_comb begin
    for (int s = 0; s < int'(SQS); s++) begin
      cqid_table[s] = word_t'(sq_cqid_q[s]);
    end
  end

  assign head_lookup_head_o = idx_t'(select_read(
      head_table, index_decode(sq_index(head_lookup_fn_i, head_lookup_sqid_i), 1'b1)
  ));
  assign cq_lookup_cqid_o = qid_t'(select_read(
      cqid_table, index_decode(sq_index(cq_lookup_fn_i, cq_lookup_sqid_i), 1'b1)
  ));

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_o <= 1'b0;
      ev_o <= '0;
    end else begin
      ev_valid_o <= db_bad && !clear_of(s1_db_fn_q);
      if (db_bad) begin
        ev_o.fn     <= s1_db_fn_q;
        ev_o.code   <= SX_EV_SQ_DOORBELL;
        ev_o.detail <= db_known;
        ev_o.qid    <= s1_db_qid_q;
        ev_o.info   <= s1_db_value_q;
      end
    end
  end

  assign busy_o = s1_db_q || s2_valid_q || s3_valid_q || ev_valid_o;

  logic unused_signals;
  assign unused_signals = ^{
    cfg_i.vector,
    cfg_i.ien,
    start_cfg_i,
    read_index,
    sq_fn_q[0],
    load_index_i
  };

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (IDX_W >= 6 && SQS <= 2 ** QID_W)
    else $fatal(1, "sx_arb_sq: queue index must cover a 4 KiB page of entries and every SQ");
    assert (WORD_W >= IDX_W && WORD_W >= QID_W)
    else $fatal(1, "sx_arb_sq: read words must hold a ring index or a queue number");
    assert (2 ** RAM_AW == IO_QUEUES && (FN == 1 || IO_QUEUES % (2 ** FN_W) == 0))
    else $fatal(1, "sx_arb_sq: the I/O queue count must be a power of two");
  end

  a_load_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid_i |-> load_onehot_i == (SQS)'(1) << load_index_i);

  a_setups_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (cfg_sel & start_sel) == '0);

  function automatic idx_t to_tail(input pointers_t pointers, input idx_t size);
    if (pointers.tail >= pointers.fetch) begin
      return pointers.tail - pointers.fetch;
    end
    return size + 1'b1 - pointers.fetch + pointers.tail;
  endfunction

  a_one_op_in_stage1 :
  assert property (@(posedge clk) disable iff (!rst_n) !(db_valid_i && load_valid_i));

  a_commit_live :
  assert property (@(posedge clk) disable iff (!rst_n) commit_i |-> pick_live_o && !s1_db_q);

  a_commit_index :
  assert property (@(posedge clk) disable iff (!rst_n) commit_i |-> s1_index == pick_index_i);

  a_commit_function :
  assert property (@(posedge clk) disable iff (!rst_n) commit_i |-> fn_of[pick_index_i] == pick_fn);

  a_no_ring_end_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_i |-> (IDX_W + 1)'(pick_index_o) + (IDX_W + 1)'(commit_count_i) <=
      (IDX_W + 1)'(s1_size) + 1'b1);

  a_fetch_within_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_i |-> idx_t'(commit_count_i) <= to_tail(
      s1_pointers, s1_size
  ));

  a_accepted_tail_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) db_ok |-> db_tail <= s1_size);

  a_count_not_above_entries :
  assert property (@(posedge clk) disable iff (!rst_n) s3_write |-> idx_t'(s3_count) <= to_tail(
      '{tail: s3_tail_q, fetch: s3_fetch_q}, s3_size_q
  ));
`endif

endmodule
