// SQ state, fetch counters and round-robin arbitration of SQE fetches.
module sx_arb
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic clk,
    input logic rst_n,

    input sx_ctl_t    ctl_i,
    input sx_fw_cfg_t fw_cfg_i,
    input sx_pcie_t   pcie_i,

    // queue set-up
    input sx_qcfg_t admin_sq_cfg_i,
    input sx_qcfg_t admin_cq_cfg_i,
    input logic     sq_cfg_valid_i,
    input sx_qcfg_t sq_cfg_i,
    input logic     cq_cfg_valid_i,
    input sx_qcfg_t cq_cfg_i,

    // SQ tail doorbells
    input logic         sq_db_valid_i,
    input sx_doorbell_t sq_db_i,

    // fetch grants
    output logic      grant_valid_o,
    input  logic      grant_ready_i,
    output sx_grant_t grant_o,

    // returned resources
    input logic              tag_free_i,
    input logic        [1:0] slot_free_i,
    input logic              sq_head_valid_i,
    input sx_sq_head_t       sq_head_i,
    input logic              credit_valid_i,
    input sx_credit_t        credit_i,
    input logic              mbx_room_free_i,

    // admin CQ entries of parked commands
    input  logic park_return_i,
    input  logic park_take_valid_i,
    output logic park_take_ready_o,

    // lookups
    input  logic [ SX_QID_W-1:0] head_lookup_sqid_i,
    output logic [SX_QIDX_W-1:0] head_lookup_head_o,
    input  logic [ SX_QID_W-1:0] cq_lookup_sqid_i,
    output logic [ SX_QID_W-1:0] cq_lookup_cqid_o,

    output logic      ev_valid_o,
    output sx_event_t ev_o,
    output logic      idle_o
);

  localparam int unsigned QUEUES = CFG.io_queues + 1;
  localparam int unsigned QID_W = SX_QID_W;
  localparam int unsigned IDX_W = SX_QIDX_W;
  localparam int unsigned BASE_W = SX_HADDR_W - 12;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned CREDIT_W = SX_QIDX_W + 1;
  localparam int unsigned SLOT_COUNT_W = $clog2(CFG.slots + 1);
  localparam int unsigned TAG_COUNT_W = $clog2(CFG.fetch_tags + 1);
  localparam int unsigned MBX_ROOM = 2;
  localparam int unsigned MBX_COUNT_W = 2;
  localparam int unsigned TOUCH_LANES = 4;

  localparam logic [COUNT_W-1:0] MAX_BATCH = COUNT_W'(8);
  localparam logic [SLOT_COUNT_W-1:0] SLOTS_RESET = SLOT_COUNT_W'(CFG.slots);
  localparam logic [TAG_COUNT_W-1:0] TAGS_RESET = TAG_COUNT_W'(CFG.fetch_tags);
  localparam logic [MBX_COUNT_W-1:0] MBX_RESET = MBX_COUNT_W'(MBX_ROOM);

  typedef logic [QID_W-1:0] qid_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [CREDIT_W-1:0] credit_t;

  // A count clipped to 8, the largest batch
  function automatic count_t clip8(input logic [15:0] value);
    return (|value[15:3]) ? MAX_BATCH : {1'b0, value[2:0]};
  endfunction

  function automatic count_t min_count(input count_t a, input count_t b);
    return (a < b) ? a : b;
  endfunction

  // Out-of-range queue numbers read entry 0 and are rejected separately
  function automatic qid_t clamp_qid(input qid_t qid);
    return (32'(qid) < QUEUES) ? qid : '0;
  endfunction

  // One-hot queue select, built from two partial decodes so the many
  // per-queue enables share their gates
  localparam int unsigned LOW_W = QID_W / 2;
  localparam int unsigned HIGH_W = QID_W - LOW_W;

  function automatic logic [QUEUES-1:0] decode(input qid_t qid, input logic enable);
    logic [2**LOW_W-1:0] low;
    logic [2**HIGH_W-1:0] high;
    logic [QUEUES-1:0] result;
    for (int i = 0; i < 2 ** LOW_W; i++) begin
      low[i] = (qid[LOW_W-1:0] == LOW_W'(i));
    end
    for (int i = 0; i < 2 ** HIGH_W; i++) begin
      high[i] = enable && (qid[QID_W-1:LOW_W] == HIGH_W'(i));
    end
    for (int q = 0; q < int'(QUEUES); q++) begin
      result[q] = high[q>>LOW_W] && low[q%(2**LOW_W)];
    end
    return result;
  endfunction

  // Per-queue read as a binary tree of 2:1 muxes on the queue number, which
  // maps to fewer cells here than an indexed read of the arrays. Queue
  // numbers past the last queue read 0.
  localparam int unsigned WORD_W = CREDIT_W;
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

  // QUEUE STATE
  logic [QUEUES-1:0] sq_valid_q;
  idx_t sq_size_q[QUEUES];
  qid_t sq_cqid_q[QUEUES];
  logic [1:0] sq_prio_q[QUEUES];  // kept for weighted arbitration
  idx_t sq_tail_q[QUEUES];
  idx_t sq_fetch_q[QUEUES];
  idx_t sq_head_q[QUEUES];
  logic [QUEUES-1:0] sq_fetch_zero_q;  // fetch pointer reads as 0
  logic [QUEUES-1:0] sq_head_zero_q;  // head reads as 0
  count_t sq_fetchable_q[QUEUES];
  logic [QUEUES-1:0] sq_credit_ok_q;
  credit_t cq_credit_q[QUEUES];

  // READ TABLES
  // The zero flags ride in the top bit of the pointer words.
  word_t size_table[QUEUES];
  word_t tail_table[QUEUES];
  word_t fetch_table[QUEUES];
  word_t head_table[QUEUES];
  word_t cqid_table[QUEUES];
  word_t count_table[QUEUES];
  word_t credit_table[QUEUES];
  word_t nonzero_table[QUEUES];

  always_comb begin
    for (int q = 0; q < int'(QUEUES); q++) begin
      size_table[q] = word_t'(sq_size_q[q]);
      tail_table[q] = word_t'(sq_tail_q[q]);
      fetch_table[q] = word_t'({sq_fetch_zero_q[q], sq_fetch_q[q]});
      head_table[q] = word_t'({sq_head_zero_q[q], sq_head_q[q]});
      cqid_table[q] = word_t'(sq_cqid_q[q]);
      count_table[q] = word_t'({sq_valid_q[q], sq_fetchable_q[q]});
      credit_table[q] = word_t'(cq_credit_q[q]);
      nonzero_table[q] = word_t'(cq_credit_q[q] != '0);
    end
  end

  // Pointer word with its zero flag applied
  function automatic idx_t pointer(input word_t word);
    return word[IDX_W] ? '0 : word[IDX_W-1:0];
  endfunction

  // GLOBAL COUNTERS
  logic       [SLOT_COUNT_W-1:0] free_slots_q;
  logic       [ TAG_COUNT_W-1:0] free_tags_q;
  logic       [ MBX_COUNT_W-1:0] mbx_room_q;
  count_t                        grant_limit_q;

  // RETURN REGISTERS
  logic                          ret_tag_q;
  logic       [             1:0] ret_slots_q;
  logic                          ret_mbx_q;
  logic                          ret_credit_valid_q;
  sx_credit_t                    ret_credit_q;
  logic                          ret_park_q;

  // QUEUE CONFIGURATION
  logic                          sq_cfg_hit;
  logic                          sq_cfg_create;
  qid_t                          sq_cfg_qid;
  sx_qcfg_t                      sq_cfg_new;
  logic                          cq_cfg_hit;
  logic                          cq_cfg_create;
  qid_t                          cq_cfg_qid;
  credit_t                       cq_cfg_credit;

  always_comb begin
    sq_cfg_hit = 1'b0;
    sq_cfg_create = 1'b0;
    sq_cfg_new = sq_cfg_i;
    if (ctl_i.start) begin
      sq_cfg_hit = 1'b1;
      sq_cfg_create = 1'b1;
      sq_cfg_new = admin_sq_cfg_i;
      sq_cfg_new.qid = '0;
      sq_cfg_new.cqid = '0;
      sq_cfg_new.prio = '0;
    end else if (sq_cfg_valid_i && 32'(sq_cfg_i.qid) < QUEUES) begin
      sq_cfg_hit = 1'b1;
      sq_cfg_create = sq_cfg_i.create;
    end
    sq_cfg_qid = sq_cfg_new.qid;
  end

  always_comb begin
    cq_cfg_hit = 1'b0;
    cq_cfg_create = 1'b0;
    cq_cfg_qid = cq_cfg_i.qid;
    cq_cfg_credit = credit_t'(cq_cfg_i.size);
    if (ctl_i.start) begin
      cq_cfg_hit = 1'b1;
      cq_cfg_create = 1'b1;
      cq_cfg_qid = '0;
      cq_cfg_credit = credit_t'(admin_cq_cfg_i.size);
    end else if (cq_cfg_valid_i && 32'(cq_cfg_i.qid) < QUEUES) begin
      cq_cfg_hit = 1'b1;
      cq_cfg_create = cq_cfg_i.create;
    end
  end

  logic [QUEUES-1:0] sq_cfg_sel;

  assign sq_cfg_sel = decode(sq_cfg_qid, sq_cfg_hit);

  // DOORBELL CHECK
  qid_t db_qid;
  idx_t db_tail;
  idx_t db_size;
  idx_t db_fetch;
  logic db_fits;
  logic db_ok;
  logic db_bad;

  assign db_qid = clamp_qid(sq_db_i.qid);
  assign db_tail = sq_db_i.value[IDX_W-1:0];
  assign db_size = idx_t'(queue_read(size_table, db_qid));
  assign db_fetch = pointer(queue_read(fetch_table, db_qid));
  assign db_fits = (sq_db_i.value[15:IDX_W] == '0) && (db_tail <= db_size);
  assign db_ok = sq_db_valid_i && (32'(sq_db_i.qid) < QUEUES) && sq_valid_q[db_qid] && db_fits;
  assign db_bad = sq_db_valid_i && !db_ok;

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
  count_t mrrs_limit_q;
  count_t d_count;
  count_t g_count;
  logic d_write;
  logic g_write;

  // GRANT PIPELINE SIGNALS
  logic stall;
  logic pick_valid_q;
  qid_t pick_sqid_q;
  qid_t pick_cqid_q;
  logic commit;
  count_t batch;
  logic s3_valid_q;
  qid_t s3_sqid_q;
  idx_t s3_index_q;
  count_t s3_count_q;
  idx_t s3_size_q;
  idx_t s3_next;

  assign d_first = refresh_first(db_ok, db_qid, db_tail, db_fetch, db_size);
  assign g_first = refresh_first(
      g_start_q, g_qid_q, idx_t'(queue_read(tail_table, g_qid_q)), g_fetch_q, g_size_q
  );

  function automatic logic refresh_killed(input qid_t qid);
    return ctl_i.clear || (sq_cfg_hit && sq_cfg_qid == qid) || (commit && pick_sqid_q == qid) ||
        (s3_valid_q && s3_sqid_q == qid) || (d_first.valid && d_first.qid == qid) ||
        (g_first.valid && g_first.qid == qid);
  endfunction

  assign d_count = min_count(min_count(d_second_q.to_tail, d_second_q.to_page), mrrs_limit_q);
  assign g_count = min_count(min_count(g_second_q.to_tail, g_second_q.to_page), mrrs_limit_q);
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
      if (ctl_i.clear || (sq_cfg_hit && sq_cfg_qid == d_first.qid)) begin
        d_second_q.valid <= 1'b0;
      end
      if (ctl_i.clear || (sq_cfg_hit && sq_cfg_qid == g_first.qid)) begin
        g_second_q.valid <= 1'b0;
      end
      // A set-up of the granted SQ in the pointer update cycle zeroes its
      // count anyway, so that refresh is dropped here.
      g_start_q <= s3_valid_q && !ctl_i.clear && !(sq_cfg_hit && sq_cfg_qid == s3_sqid_q);
      g_qid_q   <= s3_sqid_q;
      g_fetch_q <= s3_next;
      g_size_q  <= s3_size_q;
    end
  end

  // PICK
  // Every grant is one arbitration turn under round robin, so the burst left
  // is the whole burst, which folds into the per-grant limit. A weighted
  // scheme adds per-class request vectors and a turn counter here.
  logic [QUEUES-1:0] request;
  logic [QUEUES-1:0] pick_onehot;
  logic [QID_W-1:0] pick_index;
  logic pick_any;
  logic pick_load;
  logic fetch_open;

  assign fetch_open = ctl_i.fetch && !ctl_i.clear && (free_slots_q != '0) && (free_tags_q != '0);

  logic [QUEUES-1:0] picked_sel;

  assign picked_sel = decode(pick_sqid_q, pick_valid_q);

  always_comb begin
    for (int q = 0; q < int'(QUEUES); q++) begin
      request[q] = fetch_open && sq_valid_q[q] && (sq_fetchable_q[q] != '0) && sq_credit_ok_q[q] &&
          !picked_sel[q];
    end
    request[0] = request[0] && (mbx_room_q != '0);
  end

  sx_rr_arb #(
      .N(QUEUES)
  ) u_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (request),
      .advance_i  (pick_load),
      .gnt_o      (pick_onehot),
      .gnt_idx_o  (pick_index),
      .gnt_valid_o(pick_any)
  );

  assign stall = grant_valid_o && !grant_ready_i;
  assign pick_load = pick_any && (!pick_valid_q || !stall);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_sqid_q  <= '0;
      pick_cqid_q  <= '0;
    end else if (ctl_i.clear) begin
      pick_valid_q <= 1'b0;
    end else if (pick_load) begin
      pick_valid_q <= 1'b1;
      pick_sqid_q  <= pick_index;
      pick_cqid_q  <= qid_t'(queue_read(cqid_table, pick_index));
    end else if (!stall) begin
      pick_valid_q <= 1'b0;
    end
  end

  // SQ BASE TABLE
  logic [BASE_W-1:0] pick_base;

  sx_ram_1r1w #(
      .WIDTH(BASE_W),
      .DEPTH(QUEUES)
  ) u_base (
      .clk    (clk),
      .we_i   (sq_cfg_hit && sq_cfg_create),
      .waddr_i(sq_cfg_qid),
      .wdata_i(sq_cfg_new.base),
      .wmask_i('1),
      .re_i   (pick_load),
      .raddr_i(pick_index),
      .rdata_o(pick_base)
  );

  // BATCH AND COUNTER CHECK
  count_t pick_fetchable;
  idx_t pick_index_ring;
  credit_t pick_credit;
  count_t queue_limit;
  count_t pool_limit;
  count_t mbx_limit;

  word_t pick_count_word;

  assign pick_count_word = queue_read(count_table, pick_sqid_q);
  assign pick_fetchable = pick_count_word[COUNT_W-1:0];
  assign pick_index_ring = pointer(queue_read(fetch_table, pick_sqid_q));
  assign pick_credit = credit_t'(queue_read(credit_table, pick_cqid_q));
  assign queue_limit = min_count(pick_fetchable, grant_limit_q);
  assign pool_limit = min_count(clip8(16'(free_slots_q)), clip8(16'(pick_credit)));
  assign mbx_limit = (pick_sqid_q == '0) ? count_t'(mbx_room_q) : MAX_BATCH;
  assign batch = min_count(min_count(queue_limit, pool_limit), mbx_limit);

  assign commit = pick_valid_q && !stall && ctl_i.fetch && !ctl_i.clear &&
      pick_count_word[COUNT_W] && (batch != '0) && (free_tags_q != '0) &&
      !(sq_cfg_hit && sq_cfg_qid == pick_sqid_q);

  // GRANT REGISTER
  logic grant_valid_q;
  sx_grant_t grant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
      grant_q <= '0;
    end else if (ctl_i.clear) begin
      grant_valid_q <= 1'b0;
    end else if (commit) begin
      grant_valid_q <= 1'b1;
      grant_q.sqid <= pick_sqid_q;
      grant_q.addr <= {pick_base + BASE_W'(pick_index_ring[IDX_W-1:6]), pick_index_ring[5:0], 6'b0};
      grant_q.count <= batch;
      grant_q.index <= pick_index_ring;
    end else if (grant_ready_i) begin
      grant_valid_q <= 1'b0;
    end
  end

  assign grant_valid_o = grant_valid_q;
  assign grant_o = grant_q;

  // FETCH POINTER UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_sqid_q  <= '0;
      s3_index_q <= '0;
      s3_count_q <= '0;
      s3_size_q  <= '0;
    end else begin
      s3_valid_q <= commit;
      if (commit) begin
        s3_sqid_q  <= pick_sqid_q;
        s3_index_q <= pick_index_ring;
        s3_count_q <= batch;
        s3_size_q  <= idx_t'(queue_read(size_table, pick_sqid_q));
      end
    end
  end

  assign s3_next = ring_next(s3_index_q, s3_count_q, s3_size_q);

  // GLOBAL COUNTER UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_slots_q <= SLOTS_RESET;
      free_tags_q  <= TAGS_RESET;
      mbx_room_q   <= MBX_RESET;
    end else if (ctl_i.clear) begin
      free_slots_q <= SLOTS_RESET;
      free_tags_q  <= TAGS_RESET;
      mbx_room_q   <= MBX_RESET;
    end else begin
      free_slots_q <= free_slots_q - (commit ? SLOT_COUNT_W'(batch) : '0) +
          SLOT_COUNT_W'(ret_slots_q);
      free_tags_q <= free_tags_q - TAG_COUNT_W'(commit) + TAG_COUNT_W'(ret_tag_q);
      mbx_room_q <= mbx_room_q - ((commit && pick_sqid_q == '0) ? MBX_COUNT_W'(batch) : '0) +
          MBX_COUNT_W'(ret_mbx_q);
    end
  end

  // Arbitration burst is 2^value, 7 for no limit, and MRRS allows 128 << mrrs bytes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrrs_limit_q  <= COUNT_W'(2);
      grant_limit_q <= COUNT_W'(1);
    end else begin
      mrrs_limit_q <= (pcie_i.mrrs >= 3'd2) ? MAX_BATCH : COUNT_W'(2) << pcie_i.mrrs;
      grant_limit_q <= min_count(
          mrrs_limit_q, (fw_cfg_i.arb_burst >= 3'd3) ? MAX_BATCH : COUNT_W'(1) << fw_cfg_i.arb_burst
      );
    end
  end

  // RETURNS
  // Returns are registered first and added in the batch stage, so a count
  // is never seen as free before its owner has it back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_tag_q <= 1'b0;
      ret_slots_q <= '0;
      ret_mbx_q <= 1'b0;
      ret_credit_valid_q <= 1'b0;
      ret_credit_q <= '0;
      ret_park_q <= 1'b0;
    end else if (ctl_i.clear) begin
      ret_tag_q <= 1'b0;
      ret_slots_q <= '0;
      ret_mbx_q <= 1'b0;
      ret_credit_valid_q <= 1'b0;
      ret_park_q <= 1'b0;
    end else begin
      ret_tag_q <= tag_free_i;
      ret_slots_q <= slot_free_i;
      ret_mbx_q <= mbx_room_free_i;
      ret_credit_valid_q <= credit_valid_i && (32'(credit_i.cqid) < QUEUES);
      ret_credit_q <= credit_i;
      ret_park_q <= park_return_i;
    end
  end

  // ADMIN CQ TAKE
  // A take is granted from the registered credit only while no SQ 0 batch is
  // being checked, so a take and a grant never both spend the last entry.
  logic park_take;

  assign park_take_ready_o = !ctl_i.clear && !(cq_cfg_hit && cq_cfg_qid == '0) &&
      (cq_credit_q[0] != '0) && !(pick_valid_q && pick_cqid_q == '0);
  assign park_take = park_take_valid_i && park_take_ready_o;

  // CQ CREDIT
  // CQ 0 also gains an entry for each parked command and loses one for each
  // take, in the same write as its grants and head doorbell returns.
  credit_t grant_credit;
  credit_t grant_return;
  credit_t return_credit;
  credit_t admin_credit;
  logic return_same_cq;
  logic return_admin_cq;
  logic park_same_cq;

  assign return_same_cq = ret_credit_valid_q && (ret_credit_q.cqid == pick_cqid_q);
  assign return_admin_cq = ret_credit_valid_q && (ret_credit_q.cqid == '0);
  assign park_same_cq = ret_park_q && (pick_cqid_q == '0);
  assign grant_return = (return_same_cq ? credit_t'(ret_credit_q.count) : '0) +
      credit_t'(park_same_cq);
  assign grant_credit = pick_credit - credit_t'(batch) + grant_return;
  assign return_credit = credit_t'(queue_read(
      credit_table, ret_credit_q.cqid
  )) + credit_t'(ret_credit_q.count);
  assign admin_credit = cq_credit_q[0] + (return_admin_cq ? credit_t'(ret_credit_q.count) : '0) +
      credit_t'(ret_park_q) - credit_t'(park_take);

  logic [QUEUES-1:0] cq_cfg_sel;
  logic [QUEUES-1:0] cq_grant_sel;
  logic [QUEUES-1:0] cq_return_sel;
  credit_t cq_cfg_value;

  assign cq_cfg_sel = decode(cq_cfg_qid, cq_cfg_hit);
  assign cq_grant_sel = decode(pick_cqid_q, commit);
  assign cq_return_sel = decode(ret_credit_q.cqid, ret_credit_valid_q);
  assign cq_cfg_value = (cq_cfg_create && !ctl_i.clear) ? cq_cfg_credit : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < int'(QUEUES); c++) begin
        cq_credit_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < int'(QUEUES); c++) begin
        if (ctl_i.clear || cq_cfg_sel[c]) begin
          cq_credit_q[c] <= cq_cfg_value;
        end else if (cq_grant_sel[c]) begin
          cq_credit_q[c] <= grant_credit;
        end else if (c == 0) begin
          cq_credit_q[c] <= admin_credit;
        end else if (cq_return_sel[c]) begin
          cq_credit_q[c] <= return_credit;
        end
      end
    end
  end

  // CREDIT FLAGS
  // A CQ whose credit changed is broadcast the next cycle to the flags of
  // its SQs. The flags only steer the pick, and the batch stage checks the
  // credit itself.
  logic [TOUCH_LANES-1:0] touch_valid_q;
  qid_t                   touch_cqid_q  [TOUCH_LANES];
  logic [TOUCH_LANES-1:0] touch_nonzero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touch_valid_q <= '0;
      for (int lane = 0; lane < int'(TOUCH_LANES); lane++) begin
        touch_cqid_q[lane] <= '0;
      end
    end else begin
      touch_valid_q <= {ret_park_q || park_take, sq_cfg_hit && sq_cfg_create,
                        ret_credit_valid_q, commit} & {TOUCH_LANES{!ctl_i.clear}};
      touch_cqid_q[0] <= pick_cqid_q;
      touch_cqid_q[1] <= ret_credit_q.cqid;
      touch_cqid_q[2] <= clamp_qid(sq_cfg_new.cqid);
      touch_cqid_q[3] <= '0;
    end
  end

  always_comb begin
    for (int lane = 0; lane < int'(TOUCH_LANES); lane++) begin
      touch_nonzero[lane] = queue_read(nonzero_table, touch_cqid_q[lane]) != '0;
    end
  end

  // Every lane that names a CQ reads the same credit, so the lanes that hit
  // an SQ are simply ORed.
  logic [QUEUES-1:0] touch_hit;
  logic [QUEUES-1:0] touch_value;

  always_comb begin
    for (int q = 0; q < int'(QUEUES); q++) begin
      touch_hit[q]   = 1'b0;
      touch_value[q] = 1'b0;
      for (int lane = 0; lane < int'(TOUCH_LANES); lane++) begin
        if (touch_valid_q[lane] && touch_cqid_q[lane] == sq_cqid_q[q]) begin
          touch_hit[q]   = 1'b1;
          touch_value[q] = touch_value[q] || touch_nonzero[lane];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_credit_ok_q <= '0;
    end else begin
      for (int q = 0; q < int'(QUEUES); q++) begin
        if (ctl_i.clear || sq_cfg_sel[q]) begin
          sq_credit_ok_q[q] <= 1'b0;
        end else if (touch_hit[q]) begin
          sq_credit_ok_q[q] <= touch_value[q];
        end
      end
    end
  end

  // PER-SQ STATE UPDATE
  idx_t head_value;
  logic [QUEUES-1:0] db_sel;
  logic [QUEUES-1:0] fetch_sel;
  logic [QUEUES-1:0] head_sel;
  logic [QUEUES-1:0] grant_sel;
  logic [QUEUES-1:0] d_sel;
  logic [QUEUES-1:0] g_sel;

  assign head_value = ring_next(
      sq_head_i.head, '0, idx_t'(queue_read(size_table, clamp_qid(sq_head_i.sqid)))
  );
  assign db_sel = decode(db_qid, db_ok);
  assign fetch_sel = decode(s3_sqid_q, s3_valid_q);
  assign head_sel = decode(sq_head_i.sqid, sq_head_valid_i);
  assign grant_sel = decode(pick_sqid_q, commit);
  assign d_sel = decode(d_second_q.qid, d_write);
  assign g_sel = decode(g_second_q.qid, g_write);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid_q <= '0;
      sq_fetch_zero_q <= '1;
      sq_head_zero_q <= '1;
      for (int q = 0; q < int'(QUEUES); q++) begin
        sq_fetchable_q[q] <= '0;
      end
    end else begin
      for (int q = 0; q < int'(QUEUES); q++) begin
        if (ctl_i.clear || sq_cfg_sel[q]) begin
          sq_valid_q[q] <= sq_cfg_sel[q] && sq_cfg_create && !ctl_i.clear;
          sq_fetch_zero_q[q] <= 1'b1;
          sq_head_zero_q[q] <= 1'b1;
          sq_fetchable_q[q] <= '0;
        end else begin
          if (fetch_sel[q]) begin
            sq_fetch_zero_q[q] <= 1'b0;
          end

          if (head_sel[q]) begin
            sq_head_zero_q[q] <= 1'b0;
          end

          if (grant_sel[q]) begin
            sq_fetchable_q[q] <= '0;
          end else if (d_sel[q]) begin
            sq_fetchable_q[q] <= d_count;
          end else if (g_sel[q]) begin
            sq_fetchable_q[q] <= g_count;
          end
        end
      end
    end
  end

  // POINTER AND CONFIGURATION WORDS
  // Each field takes its one shared source under a per-queue enable. A clear
  // or set-up zeroes the fetch pointer and head through their zero flags. The
  // tail is not zeroed, because it is read only by the refresh after a grant,
  // and a grant on a new queue always follows a doorbell that wrote it.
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
        if (sq_cfg_sel[q] && sq_cfg_create) begin
          sq_size_q[q] <= sq_cfg_new.size;
          sq_cqid_q[q] <= clamp_qid(sq_cfg_new.cqid);
          sq_prio_q[q] <= sq_cfg_new.prio;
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
  assign head_lookup_head_o = pointer(queue_read(head_table, clamp_qid(head_lookup_sqid_i)));
  assign cq_lookup_cqid_o   = qid_t'(queue_read(cqid_table, clamp_qid(cq_lookup_sqid_i)));

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_o <= 1'b0;
      ev_o <= '0;
    end else begin
      ev_valid_o <= db_bad;
      if (db_bad) begin
        ev_o.code <= SX_EV_SQ_DOORBELL;
        ev_o.qid  <= sq_db_i.qid;
        ev_o.info <= sq_db_i.value;
      end
    end
  end

  assign idle_o = !pick_valid_q && !s3_valid_q && !grant_valid_q;

  // Fields this unit does not act on
  logic unused_inputs;
  assign unused_inputs = ^{
    fw_cfg_i,
    pcie_i,
    admin_sq_cfg_i,
    admin_cq_cfg_i,
    ctl_i.drain,
    ctl_i.run,
    ctl_i.flush,
    ctl_i.flr,
    sq_cfg_new.create,
    sq_cfg_new.vector,
    sq_cfg_new.ien,
    sq_cfg_i,
    cq_cfg_i,
    pick_onehot,
    sq_prio_q[0]
  };

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (IDX_W >= 6 && QUEUES <= 2 ** QID_W)
    else $fatal(1, "sx_arb: queue index must cover a 4 KiB page of entries");
  end

  // Simulation copy of each CQ size for the credit bound
  credit_t cq_size_sim[QUEUES];

  always_ff @(posedge clk) begin
    if (cq_cfg_hit && cq_cfg_create) begin
      cq_size_sim[cq_cfg_qid] <= cq_cfg_credit;
    end
  end

  function automatic idx_t sim_to_tail(input qid_t qid);
    idx_t fetch;
    fetch = sq_fetch_zero_q[qid] ? '0 : sq_fetch_q[qid];
    if (sq_tail_q[qid] >= fetch) begin
      return sq_tail_q[qid] - fetch;
    end
    return sq_size_q[qid] + 1'b1 - fetch + sq_tail_q[qid];
  endfunction

  a_slots_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_slots_q <= SLOTS_RESET);

  a_tags_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_tags_q <= TAGS_RESET);

  a_mbx_bound :
  assert property (@(posedge clk) disable iff (!rst_n) mbx_room_q <= MBX_RESET);

  a_slots_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> SLOT_COUNT_W'(batch) <= free_slots_q);

  a_tags_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> free_tags_q != '0);

  a_mbx_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && pick_sqid_q == '0 |-> MBX_COUNT_W'(batch) <= mbx_room_q);

  a_credit_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> credit_t'(batch) <= pick_credit);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_credit_valid_q |-> return_credit <= cq_size_sim[ret_credit_q.cqid]);

  a_grant_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> grant_credit <= cq_size_sim[pick_cqid_q]);

  a_admin_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_park_q && !(commit && pick_cqid_q == '0) |-> admin_credit <= cq_size_sim[0]);

  a_take_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_take |-> cq_credit_q[0] != '0 && !(commit && pick_cqid_q == '0));

  a_batch_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> batch >= COUNT_W'(1) && batch <= MAX_BATCH);

  a_batch_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> batch <= pick_fetchable && batch <= grant_limit_q);

  a_no_page_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> 7'(pick_index_ring[5:0]) + 7'(batch) <= 7'd64);

  a_no_ring_end_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> (IDX_W + 1)'(pick_index_ring) + (IDX_W + 1)'(batch) <=
      (IDX_W + 1)'(sq_size_q[pick_sqid_q]) + 1'b1);

  a_fetch_within_tail :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> idx_t'(batch) <= sim_to_tail(
      pick_sqid_q
  ));

  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid_o && !grant_ready_i && !ctl_i.clear |=> grant_valid_o && $stable(
      grant_o
  ));
`endif

endmodule
