// Admin entries on two interleaved tags through sx_adm, with parks, deletes, Aborts and drains, against a queue model.
module tb_adm;
  import sx_pkg::*;

  localparam sx_cfg_t CFG = SX_CFG;
  localparam int unsigned BEATS = 512 / CFG.axi_data_width;
  localparam int unsigned BeatBits = CFG.axi_data_width;
  localparam int unsigned QUEUES = CFG.io_queues + 1;
  localparam int unsigned Room = 2;
  localparam int unsigned RoundEntries = (CFG.io_queues > 16) ? 200 : 40;
  localparam int unsigned PARK_LIMIT = 4;  // of the PF, 1 for each VF
  localparam int unsigned FUNCTIONS = CFG.functions;
  localparam int unsigned ABORTS = SX_ABORT_ENTRIES;
  localparam int unsigned PARK_DELAY = (FUNCTIONS > 1) ? 1 : 0;  // cycles before a park acts
  localparam int unsigned WatchdogCycles = 400000;

  typedef enum int {
    K_CREATE_CQ,
    K_CREATE_SQ,
    K_MAILBOX,
    K_FETCH_ERROR,
    K_DELETE_SQ,
    K_DELETE_CQ,
    K_ABORT,
    K_COUNT
  } kind_e;

  typedef struct {
    logic [511:0] bits;
    logic [3:0]   error_beats;
    kind_e        kind;
    int           fn;
  } entry_t;

  typedef struct {
    int           slot;
    logic [511:0] bits;
    int           serial;
    int           fn;
  } mail_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  sx_ctl_t ctl;
  logic sqe_valid;
  sx_sqe_beat_t sqe;
  logic sq_cfg_valid;
  sx_qcfg_t sq_cfg;
  logic cq_cfg_valid;
  sx_qcfg_t cq_cfg;
  logic done_valid;
  logic done_ready;
  sx_slot_done_t done;
  logic mbx_room_free;
  logic [1:0] mbx_count;
  logic [SX_SLOT_W-1:0] mbx_slot;
  logic [SX_FN_W-1:0] mbx_fn;
  logic [3:0] mbx_rd_index;
  logic [31:0] mbx_rd_data;
  logic held_set_valid;
  logic [SX_SLOT_W-1:0] held_set_slot;
  logic [SX_FN_W-1:0] held_set_fn;
  logic held_clear_valid;
  logic [SX_SLOT_W-1:0] held_clear_slot;
  logic mbx_pop;
  logic mbx_answer_valid;
  logic mbx_answer_ready;
  sx_mbx_answer_t mbx_answer;
  logic park_valid;
  logic [SX_SLOT_W-1:0] park_slot;
  logic park_return;
  logic park_take_valid;
  logic park_take_ready;
  logic [SX_FN_W-1:0] park_fn;
  logic [SX_PARK_W-1:0] parked_count;
  logic [FUNCTIONS-1:0][SX_PARK_W-1:0] fn_parked;
  logic [FUNCTIONS-1:0] fw_drain_ack;
  logic release_valid;
  logic release_ready;
  logic [SX_SLOT_W-1:0] release_slot;
  logic [SX_FN_W-1:0] release_fn;
  sx_fw_cfg_t fw_cfg;
  sx_sq_del_t sq_del;
  logic mark;
  logic marked_busy;
  logic del_fetch_busy;
  logic [ABORTS-1:0] abort_valid;
  logic [ABORTS-1:0][SX_QID_W-1:0] abort_sqid;
  logic [ABORTS-1:0][15:0] abort_cid;
  logic [ABORTS-1:0][SX_FN_W-1:0] abort_fn;
  logic abort_hit_valid;
  logic [SX_ABORT_INDEX_W-1:0] abort_hit;
  logic abort_req_valid;
  logic abort_req_ready;
  sx_ftl_cmd_t abort_req;
  logic ftl_abort_valid;
  sx_ftl_cpl_t ftl_abort;
  logic idle;
  logic cq_cfg_ready;

  always #5 clk = ~clk;

  sx_adm #(
      .CFG(CFG)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_i             (ctl),
      .fw_cfg_i          (fw_cfg),
      .sqe_valid_i       (sqe_valid),
      .sqe_i             (sqe),
      .sq_cfg_valid_o    (sq_cfg_valid),
      .sq_cfg_o          (sq_cfg),
      .cq_cfg_valid_o    (cq_cfg_valid),
      .cq_cfg_o          (cq_cfg),
      .cq_cfg_ready_i    (cq_cfg_ready),
      .done_valid_o      (done_valid),
      .done_ready_i      (done_ready),
      .done_o            (done),
      .mbx_room_free_o   (mbx_room_free),
      .mbx_count_o       (mbx_count),
      .mbx_slot_o        (mbx_slot),
      .mbx_fn_o          (mbx_fn),
      .mbx_rd_index_i    (mbx_rd_index),
      .mbx_rd_data_o     (mbx_rd_data),
      .mbx_pop_i         (mbx_pop),
      .mbx_answer_valid_i(mbx_answer_valid),
      .mbx_answer_ready_o(mbx_answer_ready),
      .mbx_answer_i      (mbx_answer),
      .park_valid_i      (park_valid),
      .park_slot_i       (park_slot),
      .park_return_o     (park_return),
      .park_take_valid_o (park_take_valid),
      .park_take_ready_i (park_take_ready),
      .park_fn_o         (park_fn),
      .parked_count_o    (parked_count),
      .fn_parked_o       (fn_parked),
      .held_set_valid_o  (held_set_valid),
      .held_set_slot_o   (held_set_slot),
      .held_set_fn_o     (held_set_fn),
      .held_clear_valid_o(held_clear_valid),
      .held_clear_slot_o (held_clear_slot),
      .fw_drain_ack_i    (fw_drain_ack),
      .release_valid_o   (release_valid),
      .release_ready_i   (release_ready),
      .release_slot_o    (release_slot),
      .release_fn_o      (release_fn),
      .sq_del_o          (sq_del),
      .mark_o            (mark),
      .marked_busy_i     (marked_busy),
      .del_fetch_busy_i  (del_fetch_busy),
      .abort_valid_o     (abort_valid),
      .abort_sqid_o      (abort_sqid),
      .abort_cid_o       (abort_cid),
      .abort_fn_o        (abort_fn),
      .abort_hit_valid_i (abort_hit_valid),
      .abort_hit_i       (abort_hit),
      .abort_req_valid_o (abort_req_valid),
      .abort_req_ready_i (abort_req_ready),
      .abort_req_o       (abort_req),
      .ftl_abort_valid_i (ftl_abort_valid),
      .ftl_abort_i       (ftl_abort),
      .idle_o            (idle)
  );

  // REFERENCE MODEL
  bit sq_created[QUEUES];
  bit cq_created[QUEUES];
  sx_qcfg_t sq_cfg_expected[$];
  sx_qcfg_t cq_cfg_expected[$];
  // An entry enters the mailbox of the DUT a cycle after its last beat, while
  // firmware holds its slot from that beat on. The model keeps it here at once
  // and counts it in mailbox_lag until the DUT shows it.
  mail_t mailbox[$];
  int mailbox_lag = 0;
  int mail_serial = 0;
  bit done_expected[int];
  sx_slot_done_t done_want[int];
  int errors = 0;
  longint cycle = 0;
  int status_count[string];

  function automatic void fail(input string message);
    $error("%0d: %s", cycle, message);
    errors++;
  endfunction

  // FUNCTION RANGES
  // Local QID q of function f is global queue base + q - 1, local IV v is
  // global vector vector base + v.
  function automatic int qcount(input int fn);
    return int'(fw_cfg.fn[fn].sq_count);
  endfunction

  function automatic int qbase(input int fn);
    return int'(fw_cfg.fn[fn].sq_base);
  endfunction

  function automatic int vcount(input int fn);
    return int'(fw_cfg.fn[fn].vec_count);
  endfunction

  function automatic int glob(input int fn, input int q);
    return qbase(fn) + q - 1;
  endfunction

  function automatic sx_status_t status_of(input int sct, input int sc);
    sx_status_t status;
    status = '0;
    status.sct = 3'(sct);
    status.sc = 8'(sc);
    status.dnr = 1'b1;
    return status;
  endfunction

  typedef struct {
    int slot;
    int qid;  // global
    bit marked;
    int fn;
  } delete_t;

  int sq_cqid[QUEUES];
  delete_t delete_pending[$];
  bit deferred[int];

  // Create handling in completion order, from the queue-creation rules
  function automatic void model_create(input int slot, input logic [511:0] e, input int fn);
    logic [7:0] opcode;
    int qid;
    int qsize;
    int cqid;
    int vector;
    logic pc;
    logic [63:0] base;
    logic [31:0] cdw11;
    sx_status_t status;
    sx_qcfg_t cfg;
    bit sq;
    string label;

    opcode = e[7:0];
    sq = opcode == 8'h01;
    qid = int'(e[40*8+:16]);
    qsize = int'(e[42*8+:16]);
    cdw11 = e[44*8+:32];
    pc = cdw11[0];
    cqid = int'(cdw11[31:16]);
    vector = int'(cdw11[31:16]);
    base = e[24*8+:64];

    status = '0;
    if (qid == 0 || qid > qcount(fn) ||
        (sq ? sq_created[glob(fn, qid)] : cq_created[glob(fn, qid)])) begin
      status = status_of(1, 1);
      label  = "invalid qid";
    end else if (sq && (cqid == 0 || cqid > qcount(fn) || !cq_created[glob(fn, cqid)])) begin
      status = status_of(1, 'h00);
      label  = "cq invalid";
    end else if (qsize == 0 || qsize > int'(CFG.queue_entries) - 1) begin
      status = status_of(1, 'h02);
      label  = "invalid size";
    end else if (!pc) begin
      status = status_of(0, 'h02);
      label  = "pc clear";
    end else if (base[11:0] != 0 || (base >> 52) != 0) begin
      status = status_of(0, 'h02);
      label  = "bad base";
    end else if (!sq && vector >= vcount(fn)) begin
      status = status_of(1, 'h08);
      label  = "invalid vector";
    end else begin
      label = sq ? "sq created" : "cq created";
      cfg = '0;
      cfg.fn = SX_FN_W'(fn);
      cfg.qid = SX_QID_W'(glob(fn, qid));
      cfg.create = 1'b1;
      cfg.base = base[SX_HADDR_W-1:12];
      cfg.size = SX_QIDX_W'(qsize);
      if (sq) begin
        cfg.cqid = SX_QID_W'(glob(fn, cqid));
        cfg.prio = cdw11[2:1];
        sq_created[glob(fn, qid)] = 1'b1;
        sq_cqid[glob(fn, qid)] = glob(fn, cqid);
        sq_cfg_expected.push_back(cfg);
      end else begin
        cfg.vector = SX_VEC_W'(int'(fw_cfg.fn[fn].vec_base) + vector);
        cfg.ien = cdw11[1];
        cq_created[glob(fn, qid)] = 1'b1;
        cq_cfg_expected.push_back(cfg);
      end
    end
    status_count[label]++;
    if (done_expected.exists(slot)) fail($sformatf("slot %0d reused before its done", slot));
    done_expected[slot] = 1'b1;
    done_want[slot] = '{slot: SX_SLOT_W'(slot), status: status, dw0: 32'h0};
  endfunction

  // Delete and Abort handling in completion order. A valid Delete I/O SQ
  // completes only after its marked slots are free, an Abort after the FTL's
  // answer.
  int delete_slot = -1;  // Delete I/O SQ in progress
  int delete_qid;
  bit delete_marked;
  bit delete_settled;  // marked slots reported free after the mark
  int aborts_open[int];  // slot of the Abort: index into the request list
  logic [15:0] abort_cid_of[int];
  int abort_sqid_of[int];  // global
  int abort_fn_of[int];
  bit abort_hit_of[int];
  bit abort_found_of[int];
  int abort_requests[$];  // Abort slots whose kind-1 request is due
  // Aborts between their last beat and the DUT's check. The table count the
  // DUT checks must be the one the model saw, so FTL answers wait meanwhile.
  int unchecked_aborts = 0;
  bit limit_slot[int];  // Abort not decided yet
  bit seen_full[int];  // the table was full while the Abort was undecided
  bit seen_room[int];  // the table had room while the Abort was undecided
  // Aborts whose SQID is past the I/O queue count. Unless the table is full
  // they complete at the check, not found, with no entry and no request.
  int past_slot[int];  // slot: SQID
  int aborts_asked[$];  // Abort slots whose request left, waiting for the answer
  bit withdrawn[int];  // Abort whose request was still waiting when its drain began

  function automatic void model_hardware(input int slot, input logic [511:0] e, input int fn);
    logic [7:0] opcode;
    int qid;
    sx_status_t status;
    sx_qcfg_t cfg;
    bit used;
    string label;
    bit immediate;

    opcode = e[7:0];
    qid = int'(e[40*8+:16]);
    status = '0;
    immediate = 1'b1;
    if (opcode == 8'h08) begin
      // Whether the table is full is decided when the DUT reaches the entry,
      // so the outcome is left open until its request or its done shows.
      unchecked_aborts++;
      limit_slot[slot] = 1'b1;
      seen_full[slot] = 1'b0;
      seen_room[slot] = 1'b0;
      immediate = 1'b0;
      label = "abort";
      abort_fn_of[slot] = fn;
      if (qid > qcount(fn)) begin
        past_slot[slot] = qid;
      end else begin
        aborts_open[slot] = 1;
        abort_sqid_of[slot] = (qid == 0) ? 0 : glob(fn, qid);
        abort_cid_of[slot] = e[42*8+:16];
        abort_hit_of[slot] = 1'b0;
        abort_found_of[slot] = 1'b0;
        abort_requests.push_back(slot);
      end
    end else if (qid == 0 || qid > qcount(fn) ||
                 !(opcode == 8'h00 ? sq_created[glob(fn, qid)] : cq_created[glob(fn, qid)])) begin
      status = status_of(1, 1);
      label  = "delete bad qid";
    end else if (opcode == 8'h04) begin
      used = 1'b0;
      qid = glob(fn, qid);
      for (int q = 1; q < int'(QUEUES); q++) if (sq_created[q] && sq_cqid[q] == qid) used = 1'b1;
      if (used) begin
        status = status_of(1, 'h0C);
        label  = "cq in use";
      end else begin
        label = "cq deleted";
        cfg = '0;
        cfg.fn = SX_FN_W'(fn);
        cfg.qid = SX_QID_W'(qid);
        cq_created[qid] = 1'b0;
        cq_cfg_expected.push_back(cfg);
      end
    end else begin
      label = "sq deleted";
      immediate = 1'b0;
      qid = glob(fn, qid);
      cfg = '0;
      cfg.fn = SX_FN_W'(fn);
      cfg.qid = SX_QID_W'(qid);
      sq_created[qid] = 1'b0;
      delete_pending.push_back('{slot: slot, qid: qid, marked: 1'b0, fn: fn});
      sq_cfg_expected.push_back(cfg);
    end
    status_count[label]++;
    if (done_expected.exists(slot)) fail($sformatf("slot %0d reused before its done", slot));
    if (immediate) begin
      done_expected[slot] = 1'b1;
      done_want[slot] = '{slot: SX_SLOT_W'(slot), status: status, dw0: {31'h0, opcode == 8'h08}};
    end else begin
      deferred[slot] = 1'b1;
    end
  endfunction

  // STIMULUS GENERATION
  // Queue numbers are local to the entry's function.
  function automatic int rnd(input int low, input int high);
    return (high < low) ? low : $urandom_range(low, high);
  endfunction

  function automatic int pick_qid(input bit sq, input int fn);
    int roll;
    int open_qids[$];
    int count = qcount(fn);
    roll = $urandom_range(0, 99);
    if (roll < 5) return 0;
    if (roll < 7) return count + 1;
    if (roll < 10) return rnd(count + 1, 65535);
    for (int q = 1; q <= count; q++) begin
      if (!(sq ? sq_created[glob(fn, q)] : cq_created[glob(fn, q)])) open_qids.push_back(q);
    end
    if (roll < 70 && open_qids.size() != 0) return open_qids[$urandom_range(0, open_qids.size()-1)];
    return rnd(1, count);
  endfunction

  function automatic int pick_created(input bit sq, input int fn);
    int found[$];
    int roll;
    int count = qcount(fn);
    roll = $urandom_range(0, 99);
    if (roll < 5) return 0;
    if (roll < 8) return rnd(count + 1, 65535);
    for (int q = 1; q <= count; q++) if (sq ? sq_created[glob(fn, q)] : cq_created[glob(fn, q)]) found.push_back(q);
    if (found.size() == 0 || roll < 20) return rnd(1, count);
    return found[$urandom_range(0, found.size()-1)];
  endfunction

  function automatic int created_cq(input int fn);
    int found[$];
    for (int q = 1; q <= qcount(fn); q++) if (cq_created[glob(fn, q)]) found.push_back(q);
    if (found.size() == 0) return rnd(1, qcount(fn));
    return found[$urandom_range(0, found.size()-1)];
  endfunction

  // SQIDs past the queue count include ones whose low bits name a queue
  // of the build (the first power of two past the count plus 1, 257, 32,769).
  int abort_past_rate = 10;

  function automatic int pick_abort_sqid(input int fn);
    int roll;
    int count = qcount(fn);
    roll = $urandom_range(0, 99);
    if (roll >= abort_past_rate) begin
      return ($urandom_range(0, 49) == 0 || count == 0) ? 0 : rnd(1, count);
    end
    case ($urandom_range(0, 7))
      0: return count + 1;
      1: return (1 << SX_QID_W) - 1;
      2: return (1 << SX_QID_W) + 1;
      3: return (1 << SX_QID_W) + rnd(1, count);
      4: return 257;
      5: return 32769;
      6: return 65535;
      default: return rnd(count + 1, 65535);
    endcase
  endfunction

  function automatic entry_t gen_entry(input kind_e kind, input int fn);
    entry_t entry;
    logic [511:0] e;
    logic [63:0] base;
    logic [31:0] cdw11;
    int qsize;
    int roll;
    int vectors = vcount(fn);

    for (int i = 0; i < 16; i++) e[i*32+:32] = $urandom();
    entry.kind = kind;
    entry.fn = fn;
    entry.error_beats = '0;

    if (kind == K_CREATE_CQ || kind == K_CREATE_SQ || kind == K_FETCH_ERROR) begin
      e[7:0] = (kind == K_CREATE_SQ || (kind == K_FETCH_ERROR && $urandom_range(0, 1) == 0)) ?
          8'h01 : 8'h05;
      e[40*8+:16] = 16'(pick_qid(e[7:0] == 8'h01, fn));

      roll = $urandom_range(0, 99);
      if (roll < 5) qsize = 0;
      else if (roll < 7) qsize = CFG.queue_entries;
      else if (roll < 10) qsize = $urandom_range(CFG.queue_entries, 65535);
      else if (roll < 15) qsize = CFG.queue_entries - 1;
      else qsize = $urandom_range(1, CFG.queue_entries - 1);
      e[42*8+:16] = 16'(qsize);

      base = {$urandom(), $urandom()} & ((64'd1 << 52) - 1);
      base[11:0] = 12'h000;
      roll = $urandom_range(0, 99);
      if (roll < 5) base[$urandom_range(0, 11)] = 1'b1;
      else if (roll < 10) base[$urandom_range(52, 63)] = 1'b1;
      e[24*8+:64] = base;

      cdw11 = $urandom();
      cdw11[0] = ($urandom_range(0, 99) >= 6);
      if (e[7:0] == 8'h01) begin
        roll = $urandom_range(0, 99);
        if (roll < 5) cdw11[31:16] = 16'h0;
        else if (roll < 7) cdw11[31:16] = 16'(qcount(fn) + 1);
        else if (roll < 10) cdw11[31:16] = 16'(rnd(qcount(fn) + 1, 65535));
        else if (roll < 20) cdw11[31:16] = 16'(rnd(1, qcount(fn)));
        else cdw11[31:16] = 16'(created_cq(fn));
      end else begin
        roll = $urandom_range(0, 99);
        if (roll < 4) cdw11[31:16] = 16'(vectors);
        else if (roll < 8) cdw11[31:16] = 16'(rnd(vectors, 65535));
        else if (roll < 14) cdw11[31:16] = 16'(rnd(vectors - 1, vectors - 1));
        else cdw11[31:16] = 16'(rnd(0, vectors - 1));
      end
      e[44*8+:32] = cdw11;
    end else if (kind == K_DELETE_SQ || kind == K_DELETE_CQ) begin
      e[7:0] = (kind == K_DELETE_SQ) ? 8'h00 : 8'h04;
      e[40*8+:16] = 16'(pick_created(kind == K_DELETE_SQ, fn));
    end else if (kind == K_ABORT) begin
      e[7:0] = 8'h08;
      e[40*8+:16] = 16'(pick_abort_sqid(fn));
    end else begin
      do e[7:0] = 8'($urandom()); while (e[7:0] inside {8'h00, 8'h01, 8'h04, 8'h05, 8'h08});
    end
    if (kind == K_FETCH_ERROR) begin
      entry.error_beats = 4'($urandom_range(1, (1 << BEATS) - 1));
    end
    entry.bits = e;
    return entry;
  endfunction

  // MONITORS
  // Model updates happen at the clock edge, like the DUT, so the mailbox can
  // be compared exactly between edges.
  int room = Room;
  int fw_owned[$];
  int kind_count[K_COUNT];
  int completed = 0;
  int dones = 0;
  bit lane_error[2];
  bit answer_handshake;

  // Parked-slot model. A slot is held from its mailbox push until its answer
  // is taken, and only a held slot that is not parked yet can be parked. A
  // parked slot counts against the limit until its completion leaves on done.
  // Parked answers take admin CQ entries in answer order and may leave on done
  // only after their take, while other answers go on without them.
  bit parked[int];
  bit parked_answered[int];  // answered, completion not out yet
  int wait_take[$];  // parked answers without an entry, oldest first
  bit taken[int];
  int parked_live = 0;
  int parked_live_fn[FUNCTIONS];
  // A release frees its parked entry only after the edge, so a park decided
  // at the same edge still counts it
  time release_time = 0;
  int release_time_fn;
  int slot_fn[int];  // function of the entry last given each slot
  int park_pipe[$];  // parks on their way to the decision, slot and cycle
  longint park_pipe_cycle[$];
  int return_fn;
  bit answer_pending;  // firmware answer driven and not yet taken
  int answer_slot;
  bit return_due;
  int park_count[string];
  int takes = 0;
  int take_waits = 0;
  int overtakes = 0;  // other completions out while a parked answer waited

  function automatic int park_limit_of(input int fn);
    return (fn == 0) ? int'(PARK_LIMIT) : 1;
  endfunction

  function automatic bit held(input int slot);
    foreach (mailbox[i]) if (mailbox[i].slot == slot) return 1'b1;
    foreach (fw_owned[i]) if (fw_owned[i] == slot) return 1'b1;
    return answer_pending && answer_slot == slot;
  endfunction

  int answered_slot = -1;  // answer taken in the cycle before, outside a drain
  bit model_acked[FUNCTIONS];
  longint done_cycle[int];
  sx_status_t done_status[int][$];  // in done order, for directed cases

  // Parked counts per function, between edges
  always @(negedge clk) begin
    if (rst_n) begin
      for (int f = 0; f < int'(FUNCTIONS); f++) begin
        if (int'(fn_parked[f]) != parked_live_fn[f]) begin
          fail($sformatf("function %0d parked count %0d, expected %0d", f, fn_parked[f], parked_live_fn[f]));
        end
      end
      if (int'(parked_count) != parked_live) fail($sformatf("parked count %0d, expected %0d", parked_count, parked_live));
    end
  end

  function automatic void check_cfg(input sx_qcfg_t got, ref sx_qcfg_t expected[$], input string what);
    int pick = -1;
    foreach (expected[i]) if (pick < 0 && expected[i].fn == got.fn) pick = i;
    if (pick < 0) begin
      fail($sformatf("unexpected %s %p", what, got));
    end else begin
      if (got != expected[pick]) fail($sformatf("%s %p, expected %p", what, got, expected[pick]));
      expected.delete(pick);
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // HELD-SLOT REPORTS
      // A report comes in the cycle after the change of the held bit.
      if (mailbox_lag != 0) begin
        if (!held_set_valid || int'(held_set_slot) != mailbox[$].slot ||
            int'(held_set_fn) != mailbox[$].fn) begin
          fail($sformatf("held set %b slot %0d fn %0d, expected slot %0d fn %0d", held_set_valid,
                         held_set_slot, held_set_fn, mailbox[$].slot, mailbox[$].fn));
        end
        hw_count["held set"]++;
      end else if (held_set_valid) begin
        fail($sformatf("held set for slot %0d without a mailbox entry", held_set_slot));
      end
      mailbox_lag = 0;
      if (answered_slot >= 0) begin
        if (!held_clear_valid || int'(held_clear_slot) != answered_slot) begin
          fail($sformatf("held clear %b slot %0d, expected slot %0d", held_clear_valid,
                         held_clear_slot, answered_slot));
        end
        hw_count["held clear"]++;
      end else if (held_clear_valid && ctl.drain == 0) begin
        fail($sformatf("held clear for slot %0d without an answer", held_clear_slot));
      end
      answered_slot = -1;

      // PARK, TAKE AND RETURN CHECKS
      // A park acts PARK_DELAY cycles after it arrives.
      if (park_return !== return_due) begin
        fail($sformatf("park_return %b, expected %b", park_return, return_due));
      end else if (park_return && int'(park_fn) != return_fn) begin
        fail($sformatf("park_return with function %0d, expected %0d", park_fn, return_fn));
      end
      return_due = 1'b0;

      if (park_take_valid === 1'b1 && wait_take.size() == 0) begin
        fail("park_take_valid with no parked answer waiting");
      end else if (park_take_valid !== 1'b0 && park_take_valid !== 1'b1) begin
        fail("park_take_valid unknown");
      end
      // A take goes to the oldest waiting answer of the function it names
      if (park_take_valid && wait_take.size() != 0) begin
        int pick;
        pick = -1;
        foreach (wait_take[i]) if (pick < 0 && slot_fn[wait_take[i]] == int'(park_fn)) pick = i;
        if (pick < 0) begin
          fail($sformatf("take offered for function %0d with no answer of it waiting", park_fn));
        end else if (park_take_ready) begin
          taken[wait_take[pick]] = 1'b1;
          wait_take.delete(pick);
          takes++;
        end else begin
          take_waits++;
        end
      end

      if (mbx_answer_valid && !mbx_answer_ready && parked.exists(int'(mbx_answer.slot))) begin
        fail($sformatf("answer of parked slot %0d not taken at once", mbx_answer.slot));
      end

      if (park_valid && ctl.clear != '1) begin
        park_pipe.push_back(int'(park_slot));
        park_pipe_cycle.push_back(cycle + longint'(PARK_DELAY));
      end
      if (ctl.clear == '1) begin
        park_pipe.delete();
        park_pipe_cycle.delete();
      end
      while (park_pipe.size() != 0 && park_pipe_cycle[0] == cycle) begin
        int s;
        int f;
        bit parked_leaving;
        s = park_pipe.pop_front();
        void'(park_pipe_cycle.pop_front());
        f = slot_fn.exists(s) ? slot_fn[s] : 0;
        parked_leaving = done_valid && done_ready && parked_answered.exists(int'(done.slot)) &&
            slot_fn[int'(done.slot)] == f;
        if (mbx_answer_valid && mbx_answer_ready && int'(mbx_answer.slot) == s) begin
          park_count["answered in the same cycle"]++;
        end else if (release_valid && release_ready && int'(release_slot) == s) begin
          park_count["released in the same cycle"]++;
        end else if (!held(s)) begin
          park_count["not held"]++;
        end else if (parked.exists(s)) begin
          park_count["already parked"]++;
        end else if (parked_live_fn[f] + ((release_time == $time && release_time_fn == f) ? 1 : 0) >=
                     park_limit_of(f) && !parked_leaving) begin
          park_count["over the limit"]++;
          if (f != 0) park_count["vf over the limit"]++;
        end else begin
          park_count["accepted"]++;
          parked[s] = 1'b1;
          parked_live++;
          parked_live_fn[f]++;
          return_due = 1'b1;
          return_fn = f;
        end
      end

      if (mbx_room_free) begin
        room++;
        if (room > int'(Room)) fail("mailbox room returned twice");
      end

      // Set-ups keep entry order within a function. Another function's
      // command may pass a waiting Delete I/O SQ.
      if (sq_cfg_valid) check_cfg(sq_cfg, sq_cfg_expected, "sq_cfg");
      if (cq_cfg_valid) check_cfg(cq_cfg, cq_cfg_expected, "cq_cfg");

      if (done_valid && done_ready) begin
        int s;
        s = int'(done.slot);
        dones++;
        if (past_slot.exists(s)) begin
          sx_slot_done_t want;
          want = '{slot: SX_SLOT_W'(s), status: status_of(1, 'h03), dw0: 32'h1};
          want.status.dnr = 1'b0;
          if (done == want) begin
            if (!seen_full[s]) fail($sformatf("Abort of SQ past the count in slot %0d refused with room", s));
            status_count["abort limit"]++;
            hw_count["abort sqid past at the limit"]++;
          end else begin
            want.status = '0;
            if (done != want) begin
              fail($sformatf("Abort of SQ past the count in slot %0d done %p, expected %p", s, done, want));
            end
            if (!seen_room[s]) fail($sformatf("Abort of SQ past the count in slot %0d taken with the table full", s));
            status_count["abort sqid past"]++;
          end
          past_slot.delete(s);
          limit_slot.delete(s);
          seen_full.delete(s);
          seen_room.delete(s);
          deferred.delete(s);
          unchecked_aborts--;
          slot_busy.delete(s);
        end else if (withdrawn.exists(s)) begin
          // The drain discards this completion, so only its slot is checked
          withdrawn.delete(s);
          limit_slot.delete(s);
          seen_full.delete(s);
          seen_room.delete(s);
          aborts_open.delete(s);
          foreach (abort_requests[i]) if (abort_requests[i] == s) begin
            abort_requests.delete(i);
            break;
          end
          deferred.delete(s);
          unchecked_aborts--;
          hw_count["abort withdrawn in a drain"]++;
          hit_at_finish.delete(s);
          slot_busy.delete(s);
        end else if (limit_slot.exists(s)) begin
          sx_slot_done_t want;
          want = '{slot: SX_SLOT_W'(s), status: status_of(1, 'h03), dw0: 32'h1};
          want.status.dnr = 1'b0;
          if (done != want) fail($sformatf("undecided Abort done %p, expected the limit", done));
          if (!seen_full[s]) fail($sformatf("Abort in slot %0d refused with room in the table", s));
          limit_slot.delete(s);
          seen_full.delete(s);
          seen_room.delete(s);
          aborts_open.delete(s);
          foreach (abort_requests[i]) if (abort_requests[i] == s) begin
            abort_requests.delete(i);
            break;
          end
          deferred.delete(s);
          unchecked_aborts--;
          status_count["abort limit"]++;
          slot_busy.delete(s);
        end else if (deferred.exists(s)) begin
          check_deferred_done(s);
          slot_busy.delete(s);
        end else if (released.exists(s)) begin
          fail($sformatf("done for slot %0d after its release", s));
        end else if (!done_expected.exists(s)) fail($sformatf("unexpected done for slot %0d", s));
        else begin
          if (done != done_want[s]) fail($sformatf("done %p, expected %p", done, done_want[s]));
          if (parked_answered.exists(s)) begin
            if (!taken.exists(s)) fail($sformatf("parked slot %0d done before its take", s));
            taken.delete(s);
            parked_answered.delete(s);
            parked_live--;
            parked_live_fn[slot_fn[s]]--;
          end else if (wait_take.size() != 0) begin
            overtakes++;
          end
          done_expected.delete(s);
          done_want.delete(s);
          slot_busy.delete(s);
        end
      end

      // A drain acknowledgement of one function collects its mailbox entries
      for (int f = 0; f < int'(FUNCTIONS); f++) begin
        if (fw_drain_ack[f] && ctl.drain[f] && !model_acked[f] && !global_drain()) begin
          model_acked[f] = 1'b1;
          for (int i = mailbox.size() - 1; i >= 0; i--) begin
            if (mailbox[i].fn == f) begin
              mailbox.delete(i);
              hw_count["collected from the mailbox"]++;
            end
          end
        end
        if (ctl.clear[f]) model_acked[f] = 1'b0;
      end

      if (done_valid && done_ready) begin
        done_cycle[int'(done.slot)]  = cycle;
        done_status[int'(done.slot)].push_back(done.status);
        done_dw0[int'(done.slot)] = done.dw0;
      end

      if (mbx_pop) begin
        mail_t mail;
        if (mailbox.size() == 0) fail("pop of an empty mailbox");
        else begin
          mail = mailbox.pop_front();
          fw_owned.push_back(mail.slot);
        end
      end

      answer_handshake = mbx_answer_valid && mbx_answer_ready;
      if (answer_handshake) begin
        int s;
        s = int'(mbx_answer.slot);
        if (ctl.drain == 0 && ctl.clear == 0) answered_slot = s;
        if (parked.exists(s)) begin
          park_count["answered"]++;
          parked_answered[s] = 1'b1;
          wait_take.push_back(s);
        end
        parked.delete(s);
        answer_pending = 1'b0;
        if (done_expected.exists(s)) fail($sformatf("slot %0d answered twice", s));
        done_expected[s] = 1'b1;
        done_want[s] = '{slot: mbx_answer.slot, status: mbx_answer.status, dw0: mbx_answer.dw0};
      end

      if (sqe_valid && int'(sqe.beat) == int'(BEATS) - 1) begin
        completed++;
        if (lane_error[lane_of_tag(sqe.tag)]) begin
          // sx_cmd drops the failed entry and returns its room
          slot_busy.delete(int'(sqe.slot));
          room++;
          if (room > int'(Room)) fail("mailbox room of a failed entry returned twice");
        end else if (lane_entry[lane_of_tag(sqe.tag)].bits[7:0] inside {8'h01, 8'h05}) begin
          model_create(int'(sqe.slot), lane_entry[lane_of_tag(sqe.tag)].bits,
                       lane_entry[lane_of_tag(sqe.tag)].fn);
        end else if (lane_entry[lane_of_tag(sqe.tag)].bits[7:0] inside {8'h00, 8'h04, 8'h08}) begin
          model_hardware(int'(sqe.slot), lane_entry[lane_of_tag(sqe.tag)].bits,
                         lane_entry[lane_of_tag(sqe.tag)].fn);
        end else begin
          mailbox.push_back('{slot: int'(sqe.slot), bits: lane_entry[lane_of_tag(sqe.tag)].bits,
                              serial: mail_serial++, fn: lane_entry[lane_of_tag(sqe.tag)].fn});
          mailbox_lag = 1;
        end
      end
    end
  end

  // DELETE AND ABORT STAND-INS
  // They play sx_sqf (fetches of the deleting SQ, marked slots), sx_cmd (the
  // abort request and dispatch hits) and the FTL (abort answers).
  int fetch_busy_left = 0;
  int marked_min = 0;
  int marked_left = 0;
  int del_active_cycles = 0;
  bit fetch_quiet_seen = 1'b0;
  int answer_delay[int];
  int answer_delay_min = 1;
  int abort_req_rate = 70;
  int released[int];
  int release_rate = 70;
  int hw_count[string];
  int untaken_released = 0;
  int hit_rate = 3;  // per cent of cycles that try a random hit
  bit ftl_not_found = 1'b0;  // every FTL answer says not found
  // Hits in a finishing cycle. When the FTL answers the Abort in slot a, the
  // entry of the Abort in slot finish_hit[a] is hit in the next cycle, which
  // is the cycle in which the entry of a finishes when done is free.
  int finish_hit[int];
  int finish_hit_due = -1;  // Abort slot whose entry is hit at the next negedge
  bit hit_at_finish[int];  // Abort slots hit in the cycle their entry finished
  logic [31:0] done_dw0[int];  // DW0 of the last done of each slot

  task automatic check_deferred_done(input int s);
    sx_slot_done_t want;
    want = '{slot: SX_SLOT_W'(s), status: '0, dw0: '0};
    if (delete_pending.size() != 0 && delete_pending[0].slot == s) begin
      // A drain of its function ends the delete without its slots
      if (ctl.drain[delete_pending[0].fn]) begin
        hw_count["delete ended by a drain"]++;
      end else if (!delete_pending[0].marked ||
          (marked_left != 0 && (delete_pending.size() == 1 || !delete_pending[1].marked))) begin
        fail($sformatf("delete in slot %0d done before its slots", s));
      end
      delete_pending.pop_front();
      hw_count["delete done"]++;
    end else if (aborts_open.exists(s)) begin
      if (!answer_delay.exists(s) || answer_delay[s] > 0) begin
        fail($sformatf("Abort in slot %0d done before the FTL answered", s));
      end
      want.dw0 = {31'h0, !(abort_found_of[s] || abort_hit_of[s])};
      hw_count[(abort_found_of[s] || abort_hit_of[s]) ? "abort found" : "abort not found"]++;
      if (done.dw0 != want.dw0) begin
        string when;
        when = hit_at_finish.exists(s) ? " in the Abort's finishing cycle" : "";
        fail($sformatf("Abort in slot %0d done with DW0 %h, expected %h (FTL found %0d, hit %0d%s)", s,
                       done.dw0, want.dw0, abort_found_of[s], abort_hit_of[s], when));
        want.dw0 = done.dw0;  // reported once
      end
      hit_at_finish.delete(s);
      aborts_open.delete(s);
      answer_delay.delete(s);
    end else begin
      fail($sformatf("deferred done for slot %0d with nothing open", s));
    end
    if (done != want) fail($sformatf("done %p, expected %p", done, want));
    deferred.delete(s);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // SQ deletion
      if (sq_del.active) begin
        bit named;
        named = 1'b0;
        foreach (delete_pending[i]) if (int'(sq_del.sqid) == delete_pending[i].qid) named = 1'b1;
        if (!named) fail($sformatf("sq_del names no open delete: sqid %0d, open %p", sq_del.sqid, delete_pending));
        del_active_cycles++;
      end else begin
        del_active_cycles = 0;
      end
      if (mark) begin
        if (!sq_del.active) fail("mark without a delete");
        if (!fetch_quiet_seen || del_active_cycles < 4) fail("mark before the SQ's fetches returned");
        delete_marked = 1'b0;
        foreach (delete_pending[i]) begin
          if (!delete_marked && !delete_pending[i].marked && delete_pending[i].qid == int'(sq_del.sqid)) begin
            delete_pending[i].marked = 1'b1;
            delete_marked = 1'b1;
          end
        end
        if (!delete_marked) fail("mark with no unmarked delete of that SQ");
        marked_left = $urandom_range(marked_min, marked_min + 300);
      end
      fetch_quiet_seen = sq_del.active && !del_fetch_busy;

      // The entry RAM read port lent to a hardware command while firmware
      // reads a mailbox entry, whose dword is then shown again from a copy,
      // and a hardware command waiting for the port
      if (u_dut.lent_q && u_dut.mailbox_out_valid) hw_count["port lent with a mailbox entry"]++;
      if (u_dut.create_out_valid && u_dut.fields_free && !u_dut.create_pop && !u_dut.port_free) begin
        hw_count["hardware read waiting for the port"]++;
      end

      // Abort requests and answers
      // The table's own valid bits, because abort_valid drops for an entry that
      // has found its command.
      // The PF owns entries 0 to 3 and VF f entry 3 + f.
      foreach (seen_full[a]) begin
        bit full;
        int f;
        f = abort_fn_of[a];
        full = (f == 0) ? &u_dut.u_queue.abort_valid_q[3:0] : u_dut.u_queue.abort_valid_q[3 + f];
        if (full) seen_full[a] = 1'b1;
        else seen_room[a] = 1'b1;
      end
      if (abort_req_valid && abort_req_ready && past_slot.exists(int'(abort_req.slot))) begin
        fail($sformatf("kind-1 request (sqid %0d cid %h) of the Abort in slot %0d, whose SQID %0d is past the queue count",
                       abort_req.sqid, abort_req.cid, abort_req.slot, past_slot[int'(abort_req.slot)]));
      end else if (abort_req_valid && abort_req_ready) begin
        int position;
        position = -1;
        foreach (abort_requests[i]) if (position < 0 && abort_requests[i] == int'(abort_req.slot)) position = i;
        if (abort_requests.size() == 0) fail($sformatf("abort request without an Abort: slot %0d, open %0d, valid %b", abort_req.slot, aborts_open.size(), abort_valid));
        else if (position < 0) begin
          fail($sformatf("abort request for slot %0d, which has no request due (next due: slot %0d)", abort_req.slot, abort_requests[0]));
        end else begin
          int a;
          // Aborts are checked in entry order, so the ones ahead of this
          // request were checked before it and sent nothing. Each was refused
          // at the limit or withdrawn by a drain, and its done, which can
          // still wait behind done_ready, must show which. A request of one
          // of them later finds nothing due and fails.
          repeat (position) begin
            void'(abort_requests.pop_front());
            hw_count["request past a queued done"]++;
          end
          a = abort_requests.pop_front();
          if (limit_slot.exists(a)) begin
            limit_slot.delete(a);
            seen_full.delete(a);
            seen_room.delete(a);
            status_count["abort taken"]++;
          end
          if (abort_req.kind != SX_FTL_ABORT_CMD || int'(abort_req.slot) != a ||
              int'(abort_req.sqid) != abort_sqid_of[a] || abort_req.cid != abort_cid_of[a] ||
              int'(abort_req.fn) != abort_fn_of[a]) begin
            fail($sformatf("abort request kind %0d slot %0d sqid %0d cid %h for Abort slot %0d sqid %0d cid %h", abort_req.kind, abort_req.slot, abort_req.sqid, abort_req.cid, a, abort_sqid_of[a], abort_cid_of[a]));
          end
          answer_delay[a] = $urandom_range(answer_delay_min, answer_delay_min + 200);
          unchecked_aborts--;
        end
      end
      if (abort_hit_valid) abort_hit_of[hit_slot] = 1'b1;
      // A hit in the cycle an entry finishes, of that entry or of another
      if (abort_hit_valid && u_dut.u_queue.abort_done) begin
        if (abort_hit == u_dut.u_queue.abort_finish_index) begin
          hw_count["hit in the finishing cycle"]++;
          hit_at_finish[hit_slot] = 1'b1;
        end else hw_count["hit of another entry in a finishing cycle"]++;
      end

      // An entry matches at most once, so a command that reuses the CID after
      // the hit is not killed.
      if (hit_check_valid) begin
        if (abort_valid[hit_check_entry]) fail($sformatf("Abort entry %0d still matches after its hit", hit_check_entry));
        hw_count["match cleared"]++;
      end
      hit_check_valid = abort_hit_valid;
      hit_check_entry = int'(abort_hit);
      if (ftl_abort_valid && aborts_open.exists(int'(ftl_abort.slot))) begin
        abort_found_of[int'(ftl_abort.slot)] = ftl_abort.found;
      end

      if (release_valid && release_ready) begin
        int r;
        r = int'(release_slot);
        if (!ctl.drain[release_fn]) fail($sformatf("release of slot %0d outside a drain of its function", r));
        if (slot_fn.exists(r) && int'(release_fn) != slot_fn[r]) begin
          fail($sformatf("slot %0d released for function %0d, its function is %0d", r, release_fn, slot_fn[r]));
        end
        if (released.exists(r)) fail($sformatf("slot %0d released twice", r));
        released[r] = 1;
        foreach (fw_owned[i]) if (fw_owned[i] == r) begin
          fw_owned.delete(i);
          break;
        end
        // A released parked slot stops counting, answered or not
        if (parked.exists(r) || parked_answered.exists(r)) begin
          parked_live--;
          parked_live_fn[slot_fn[r]]--;
          release_time = $time;
          release_time_fn = slot_fn[r];
          parked.delete(r);
          if (parked_answered.exists(r)) begin
            parked_answered.delete(r);
            done_expected.delete(r);
            done_want.delete(r);
            if (taken.exists(r)) fail($sformatf("slot %0d released after its take", r));
            foreach (wait_take[i]) if (wait_take[i] == r) begin
              wait_take.delete(i);
              untaken_released++;
              break;
            end
          end
        end
      end
    end
  end

  int hit_slot;
  bit hit_check_valid = 1'b0;
  int hit_check_entry = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      del_fetch_busy <= 1'b0;
      marked_busy <= 1'b0;
      abort_req_ready <= 1'b0;
      abort_hit_valid <= 1'b0;
      abort_hit <= '0;
      ftl_abort_valid <= 1'b0;
      ftl_abort <= '0;
      release_ready <= 1'b0;
    end else begin
      if (sq_del.active && del_active_cycles == 1) fetch_busy_left = $urandom_range(0, 100);
      if (fetch_busy_left > 0) fetch_busy_left--;
      del_fetch_busy <= sq_del.active ? fetch_busy_left != 0 : $urandom_range(0, 1) == 1;
      if (marked_left > 0) marked_left--;
      marked_busy <= delete_marked ? marked_left != 0 : $urandom_range(0, 1) == 1;
      abort_req_ready <= $urandom_range(0, 99) < abort_req_rate;
      release_ready <= $urandom_range(0, 99) < release_rate;

      // A hit at dispatch for an open entry whose request has left
      abort_hit_valid <= 1'b0;
      if (finish_hit_due >= 0) begin
        bit hit_found;
        hit_found = 1'b0;
        for (int e = 0; e < int'(ABORTS); e++) begin
          if (!hit_found && abort_valid[e] && int'(abort_sqid[e]) == abort_sqid_of[finish_hit_due] &&
              abort_cid[e] == abort_cid_of[finish_hit_due] &&
              int'(abort_fn[e]) == abort_fn_of[finish_hit_due]) begin
            abort_hit_valid <= 1'b1;
            abort_hit <= SX_ABORT_INDEX_W'(e);
            hit_slot = finish_hit_due;
            hit_found = 1'b1;
          end
        end
        if (!hit_found)
          fail($sformatf("no open entry of the Abort in slot %0d to hit in a finishing cycle", finish_hit_due));
        finish_hit_due = -1;
      end else if ($urandom_range(0, 99) < hit_rate) begin
        foreach (answer_delay[a]) begin
          if (answer_delay[a] > 1) begin
            for (int e = 0; e < int'(ABORTS); e++) begin
              if (abort_valid[e] && int'(abort_sqid[e]) == abort_sqid_of[a] &&
                  abort_cid[e] == abort_cid_of[a] && int'(abort_fn[e]) == abort_fn_of[a]) begin
                abort_hit_valid <= 1'b1;
                abort_hit <= SX_ABORT_INDEX_W'(e);
                hit_slot = a;
              end
            end
            break;
          end
        end
      end

      // FTL answers, and now and then one for a slot that is no Abort
      ftl_abort_valid <= 1'b0;
      foreach (answer_delay[a]) begin
        if (answer_delay[a] > 1 || (answer_delay[a] == 1 && unchecked_aborts == 0)) begin
          answer_delay[a]--;
          if (answer_delay[a] == 0) begin
            ftl_abort_valid <= 1'b1;
            ftl_abort <= '{kind: SX_CPL_ABORT, slot: SX_SLOT_W'(a), status: '0,
                           found: !ftl_not_found && !finish_hit.exists(a) && $urandom_range(0, 1) == 1};
            if (finish_hit.exists(a)) begin
              finish_hit_due = finish_hit[a];
              finish_hit.delete(a);
            end
            break;
          end
        end
      end
    end
  end

  // CREDIT TABLE
  // A Create I/O CQ waits in the credit table of sx_arb for 1 to 8 cycles, as
  // under a doorbell hold or CQ head returns, and the ready is low meanwhile.
  // No CQ set-up may arrive while it is low. A command waiting for the ready
  // reads the queue maps in the cycle it rises, is checked a cycle later and
  // sends its set-up the cycle after, which is counted as right after a wait.
  int create_wait_left = 0;
  bit [2:0] ready_history = '1;  // bit k: ready k + 1 cycles before

  always @(posedge clk) begin
    if (!rst_n || ctl.clear != 0) begin
      create_wait_left = 0;
    end else begin
      if (cq_cfg_valid && cq_cfg.qid != '0) begin
        if (cq_cfg_ready !== 1'b1) begin
          fail($sformatf("CQ %0d set-up while a create waits in the credit table", cq_cfg.qid));
        end else if (!ready_history[2]) begin
          hw_count["cq set-up right after a wait"]++;
        end
      end
      if (create_wait_left > 0) create_wait_left--;
      if (cq_cfg_valid && cq_cfg.qid != '0 && cq_cfg.create) create_wait_left = $urandom_range(1, 8);
    end
    ready_history = {ready_history[1:0], cq_cfg_ready === 1'b1};
    cq_cfg_ready <= create_wait_left == 0;
  end

  // FIRMWARE
  int pop_rate = 30;
  int answer_rate = 30;
  int done_ready_rate = 70;
  int park_rate = 10;
  int take_ready_rate = 50;
  int take_stretch_rate = 0;  // per mille, starts a long stretch of take ready low
  int take_low_left = 0;
  bit take_hold = 1'b0;
  // sx_arb grants a take from the admin CQ credit of the function it names
  logic park_take_offer;
  logic [FUNCTIONS-1:0] take_block = '0;  // functions whose admin CQ is full

  assign park_take_ready = park_take_offer && !take_block[park_fn];
  int read_dword = 0;
  bit read_armed = 1'b0;  // the mailbox was not empty in the cycle before
  int head_serial = -1;  // entry checked at the head in the cycle before
  int directed_park = -1;
  int park_at_release = -1;  // slot parked in the cycle the drain scan releases it
  int directed_answer = -1;

  function automatic int park_target();
    int candidates[$];
    foreach (mailbox[i]) candidates.push_back(mailbox[i].slot);
    foreach (fw_owned[i]) candidates.push_back(fw_owned[i]);
    if (answer_pending) candidates.push_back(answer_slot);
    if (candidates.size() == 0 || $urandom_range(0, 99) < 25)
      return $urandom_range(0, CFG.slots - 1);
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  // The dword follows the index of the cycle before, so the index is
  // scrambled between the RAM read and the check.
  always @(posedge clk) begin
    #1 mbx_rd_index = 4'($urandom);
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      mbx_pop <= 1'b0;
      mbx_rd_index = '0;
      read_dword   = 0;
      read_armed   = 1'b0;
      mbx_answer_valid <= 1'b0;
      mbx_answer <= '0;
      done_ready <= 1'b0;
      park_valid <= 1'b0;
      park_slot <= '0;
      park_take_offer <= 1'b0;
    end else begin
      done_ready <= $urandom_range(0, 99) < done_ready_rate;
      mbx_pop <= 1'b0;
      if (take_low_left == 0 && $urandom_range(0, 999) < take_stretch_rate) begin
        take_low_left = $urandom_range(200, 2000);
      end
      if (take_low_left > 0) take_low_left--;
      park_take_offer <= !take_hold && take_low_left == 0 && $urandom_range(
          0, 99
      ) < take_ready_rate;
      park_valid <= 1'b0;
      if (park_at_release >= 0 && release_valid && int'(release_slot) == park_at_release) begin
        park_valid <= 1'b1;
        park_slot  <= SX_SLOT_W'(park_at_release);
        park_at_release = -1;
      end else if (directed_park >= 0) begin
        park_valid <= 1'b1;
        park_slot  <= SX_SLOT_W'(directed_park);
        directed_park = -1;
      end else if ($urandom_range(0, 99) < park_rate) begin
        park_valid <= 1'b1;
        park_slot  <= SX_SLOT_W'(park_target());
      end

      if (!global_drain() && int'(mbx_count) != mailbox.size() - mailbox_lag) begin
        fail($sformatf("mailbox count %0d, expected %0d", mbx_count, mailbox.size() - mailbox_lag));
      end

      // Read the oldest entry a dword per cycle, then take it
      // A dword comes a cycle after its index and belongs to the entry at the
      // head in the cycle it comes, the first cycle of a new head included.
      // It is zero while the mailbox is empty.
      if (!global_drain() && mailbox.size() - mailbox_lag == 0) begin
        if (mbx_rd_data !== '0) fail($sformatf("dword %h read from an empty mailbox", mbx_rd_data));
        read_armed = 1'b0;
      end else if (!global_drain()) begin
        if (int'(mbx_slot) != mailbox[0].slot || int'(mbx_fn) != mailbox[0].fn) begin
          fail($sformatf("mailbox slot %0d fn %0d, expected %0d fn %0d", mbx_slot, mbx_fn,
                         mailbox[0].slot, mailbox[0].fn));
        end
        if (mbx_rd_data !== mailbox[0].bits[read_dword*32+:32]) begin
          fail($sformatf(
               "mailbox dword %0d %h, expected %h",
               read_dword,
               mbx_rd_data,
               mailbox[0].bits[read_dword*32+:32]
               ));
        end
        if (mailbox[0].serial != head_serial) begin
          hw_count[read_armed ? "read at a new head after a pop" : "read at a new head from empty"]++;
          head_serial = mailbox[0].serial;
        end
        read_armed = 1'b1;
        if (!mbx_pop && (read_dword > 0 || $urandom_range(0, 99) < pop_rate)) begin
          if (read_dword == 15) begin
            read_dword = 0;
            mbx_pop <= 1'b1;
          end else begin
            read_dword++;
          end
        end
      end
      mbx_rd_index = 4'(read_dword);

      if (answer_handshake) mbx_answer_valid <= 1'b0;
      if ((!mbx_answer_valid || answer_handshake) && fw_owned.size() != 0 &&
          (directed_answer >= 0 || $urandom_range(
              0, 99
          ) < answer_rate)) begin
        int pick;
        sx_mbx_answer_t answer;
        pick = $urandom_range(0, fw_owned.size() - 1);
        if (directed_answer >= 0) begin
          foreach (fw_owned[i]) if (fw_owned[i] == directed_answer) pick = i;
          if (fw_owned[pick] != directed_answer) fail("directed answer of a slot not owned");
          directed_answer = -1;
        end
        answer.slot = SX_SLOT_W'(fw_owned[pick]);
        answer.status = sx_status_t'($urandom());
        answer.dw0 = $urandom();
        fw_owned.delete(pick);
        mbx_answer_valid <= 1'b1;
        mbx_answer <= answer;
        answer_pending = 1'b1;
        answer_slot = int'(answer.slot);
      end
    end
  end

  // BEAT DRIVER
  // Two lanes, each with its own tag, carry one entry at a time.
  entry_t lane_entry[2];
  bit lane_busy[2];
  int lane_beat[2];
  int lane_tag[2];
  int lane_slot[2];
  int beat_rate = 70;
  int next_slot = 0;
  int to_launch = 0;
  int slot_busy[int];

  function automatic int lane_of_tag(input logic [SX_TAG_W-1:0] tag);
    for (int l = 0; l < 2; l++) if (lane_busy[l] && lane_tag[l] == int'(tag)) return l;
    return 0;
  endfunction

  kind_e only_kind = K_COUNT;

  function automatic kind_e pick_kind();
    int roll;
    if (only_kind != K_COUNT) return only_kind;
    roll = $urandom_range(0, 99);
    if (roll < 30) return K_CREATE_CQ;
    if (roll < 60) return K_CREATE_SQ;
    if (roll < 78) return K_MAILBOX;
    if (roll < 84) return K_DELETE_SQ;
    if (roll < 90) return K_DELETE_CQ;
    if (roll < 95) return K_ABORT;
    return K_FETCH_ERROR;
  endfunction

  int fn_pool[$] = '{0};  // functions that entries are drawn from
  entry_t queued_entries[$];  // directed entries, launched first
  int launched_slots[$];  // slot of every entry launched, in order

  // The drains of the release 1.0 cases are global: every function at once,
  // which is a PF FLR with several functions.
  function automatic bit global_drain();
    return (FUNCTIONS == 1) ? ctl.drain[0] : ctl.all;
  endfunction

  task automatic set_global_drain(input bit on);
    ctl.drain = on ? '1 : '0;
    ctl.all = on && FUNCTIONS > 1;
    ctl.run = on ? '0 : '1;
  endtask

  task automatic drive_cycle();
    int candidates[$];
    int lane_fn;
    @(negedge clk);
    sqe_valid = 1'b0;
    sqe = '0;

    // The last beat of a lane was taken at the edge just passed
    for (int l = 0; l < 2; l++) begin
      if (lane_busy[l] && lane_beat[l] == int'(BEATS)) lane_busy[l] = 1'b0;
    end

    // Start an entry where room was reserved
    for (int l = 0; l < 2; l++) begin
      if (!lane_busy[l] && to_launch > 0 && room > 0 && $urandom_range(0, 3) == 0) begin
        kind_e kind;
        int tag;
        if (queued_entries.size() != 0) begin
          lane_entry[l] = queued_entries.pop_front();
          kind = lane_entry[l].kind;
          lane_fn = lane_entry[l].fn;
        end else begin
          kind = pick_kind();
          lane_fn = fn_pool[$urandom_range(0, fn_pool.size() - 1)];
          lane_entry[l] = gen_entry(kind, lane_fn);
        end
        kind_count[kind]++;
        do
        tag = $urandom_range(0, CFG.fetch_tags - 1);
        while (lane_busy[1-l] && lane_tag[1-l] == tag);
        lane_tag[l] = tag;
        do lane_slot[l] = $urandom_range(0, CFG.slots - 1); while (slot_busy.exists(lane_slot[l]));
        slot_busy[lane_slot[l]] = 1;
        slot_fn[lane_slot[l]] = lane_fn;
        launched_slots.push_back(lane_slot[l]);
        lane_beat[l] = 0;
        lane_busy[l] = 1'b1;
        lane_error[l] = 1'b0;
        room--;
        to_launch--;
      end
    end

    if ($urandom_range(0, 99) >= beat_rate) return;
    for (int l = 0; l < 2; l++)
      if (lane_busy[l] && lane_beat[l] < int'(BEATS)) candidates.push_back(l);
    if (candidates.size() == 0) return;

    begin
      int l;
      int b;
      l = candidates[$urandom_range(0, candidates.size()-1)];
      b = lane_beat[l];
      sqe_valid = 1'b1;
      sqe.data = lane_entry[l].bits[b*BeatBits+:BeatBits];
      sqe.sqid = '0;
      sqe.fn = SX_FN_W'(lane_entry[l].fn);
      sqe.tag = SX_TAG_W'(lane_tag[l]);
      sqe.slot = SX_SLOT_W'(lane_slot[l]);
      sqe.beat = SX_SQE_BEAT_W'(b);
      sqe.error = lane_entry[l].error_beats[b];
      if (sqe.error) lane_error[l] = 1'b1;
      lane_beat[l] = b + 1;
    end
  endtask

  function automatic bit lanes_idle();
    return !lane_busy[0] && !lane_busy[1];
  endfunction

  task automatic run_entries(input int count);
    to_launch = count;
    while (to_launch > 0 || !lanes_idle()) drive_cycle();
  endtask

  task automatic settle();
    int waited;
    waited = 0;
    while ((mailbox.size() != 0 || fw_owned.size() != 0 || done_expected.size() != 0 ||
            deferred.size() != 0 || room != int'(Room) || !idle || answer_pending) &&
           waited < 20000) begin
      drive_cycle();
      waited++;
    end
    if (mailbox.size() != 0 || fw_owned.size() != 0) fail("mailbox entries left");
    if (done_expected.size() != 0) fail($sformatf("%0d completions missing", done_expected.size()));
    if (deferred.size() != 0) fail($sformatf("%0d deletes or Aborts never completed", deferred.size()));
    if (room != int'(Room)) fail($sformatf("mailbox room %0d after settling", room));
    if (!idle) fail("idle_o low after settling");
    if (parked.size() != 0) fail($sformatf("%0d slots still parked after settling", parked.size()));
    if (parked_live != 0 || wait_take.size() != 0 || taken.size() != 0) begin
      fail($sformatf(
           "%0d parked slots, %0d waiting for a take, %0d taken after settling",
           parked_live,
           wait_take.size(),
           taken.size()
           ));
    end
    if (sq_cfg_expected.size() != 0 || cq_cfg_expected.size() != 0) fail("queue set-up missing");
  endtask

  task automatic cycles(input int count);
    repeat (count) drive_cycle();
  endtask

  function automatic bit owned(input int slot);
    foreach (fw_owned[i]) if (fw_owned[i] == slot) return 1'b1;
    return 1'b0;
  endfunction

  task automatic directed_rates();
    only_kind = K_MAILBOX;
    pop_rate = 100;
    answer_rate = 0;
    park_rate = 0;
    done_ready_rate = 100;
    take_ready_rate = 100;
    take_stretch_rate = 0;
    beat_rate = 100;
  endtask

  // Fetch one mailbox entry and wait until firmware has popped it
  task automatic fetch_to_firmware(output int slot);
    int owned_before;
    int waited;
    owned_before = fw_owned.size();
    run_entries(1);
    waited = 0;
    while (fw_owned.size() == owned_before && waited < 200) begin
      drive_cycle();
      waited++;
    end
    if (fw_owned.size() == owned_before) begin
      fail("directed entry never reached firmware");
      slot = -1;
    end else begin
      slot = fw_owned[$];
    end
  endtask

  task automatic answer_slot_now(input int slot);
    int waited;
    directed_answer = slot;
    waited = 0;
    while ((owned(
        slot
    ) || (answer_pending && answer_slot == slot)) && waited < 50) begin
      drive_cycle();
      waited++;
    end
    if (owned(slot) || answer_pending) fail($sformatf("answer of slot %0d not taken", slot));
  endtask

  // Admin CQ of two entries: an event request is parked, so its entry goes
  // back and Identify takes it. The event answer then waits for an entry that
  // only the Identify CQE can free, so Identify must complete first.
  task automatic parked_answer_hang();
    int event_slot;
    int identify_slot;
    int waited;
    directed_rates();
    take_hold = 1'b1;

    fetch_to_firmware(event_slot);
    directed_park = event_slot;
    cycles(4);
    if (!parked.exists(event_slot)) fail("event request not parked");

    fetch_to_firmware(identify_slot);
    answer_slot_now(event_slot);
    answer_slot_now(identify_slot);

    waited = 0;
    while (done_expected.exists(
        identify_slot
    ) && waited < 200) begin
      drive_cycle();
      waited++;
    end
    if (done_expected.exists(identify_slot)) begin
      fail("Identify completion held behind a parked answer waiting for an admin CQ entry");
    end
    if (!done_expected.exists(event_slot)) fail("parked event answer completed without a take");

    // The host consumes the Identify CQE, so an entry is free again
    cycles(20);
    take_hold = 1'b0;
    settle();
    only_kind = K_COUNT;
  endtask

  // One park more than the limit, answers of all parked slots while no entry
  // is free, and a park that meets its own answer
  task automatic park_limit();
    int slots[$];
    int slot;
    int accepted;
    int over;
    int same;
    directed_rates();
    take_hold = 1'b1;

    for (int i = 0; i <= int'(PARK_LIMIT); i++) begin
      fetch_to_firmware(slot);
      slots.push_back(slot);
    end
    accepted = park_count["accepted"];
    over = park_count["over the limit"];
    foreach (slots[i]) begin
      directed_park = slots[i];
      cycles(2);
    end
    if (park_count["accepted"] - accepted != int'(PARK_LIMIT) ||
        park_count["over the limit"] - over != 1) begin
      fail($sformatf(
           "%0d parks accepted and %0d over the limit, expected %0d and 1",
           park_count["accepted"] - accepted,
           park_count["over the limit"] - over,
           PARK_LIMIT
           ));
    end

    // Every parked answer is taken at once, and the unparked one completes
    for (int i = 0; i < int'(PARK_LIMIT); i++) answer_slot_now(slots[i]);
    answer_slot_now(slots[PARK_LIMIT]);
    cycles(20);
    if (done_expected.exists(slots[PARK_LIMIT])) fail("unparked answer held behind parked answers");
    if (wait_take.size() != int'(PARK_LIMIT)) fail("parked answers left without a take");
    take_hold = 1'b0;
    settle();

    fetch_to_firmware(slot);
    same = park_count["answered in the same cycle"];
    // A park acts PARK_DELAY cycles after it arrives
    directed_park = slot;
    if (PARK_DELAY != 0) drive_cycle();
    directed_answer = slot;
    settle();
    if (park_count["answered in the same cycle"] - same != 1) begin
      fail("park in the cycle of its own answer not reached");
    end
    only_kind = K_COUNT;
  endtask

  // Firmware holds mailbox entries, answers and parked commands when a drain
  // starts. Its acknowledgement gives every one of them back without a CQE,
  // except parked answers that already hold their admin CQ entry.
  task automatic drain_release();
    int expect_release[int];
    int waited;
    directed_rates();
    only_kind = K_MAILBOX;
    pop_rate = 60;
    answer_rate = 3;
    park_rate = 30;
    take_ready_rate = 5;
    done_ready_rate = 60;
    run_entries($urandom_range(4, 40));
    cycles($urandom_range(0, 200));
    answer_rate = 0;
    park_rate = 0;
    pop_rate = 0;
    waited = 0;
    while ((answer_pending || read_dword != 0 || mbx_pop) && waited < 100) begin
      drive_cycle();
      waited++;
    end
    foreach (mailbox[i]) expect_release[mailbox[i].slot] = 1;
    foreach (fw_owned[i]) expect_release[fw_owned[i]] = 1;
    foreach (wait_take[i]) expect_release[wait_take[i]] = 1;
    hw_count["released expected"] += expect_release.size();
    set_global_drain(1'b1);
    cycles($urandom_range(1, 10));
    fw_drain_ack = 1;
    drive_cycle();
    fw_drain_ack = '0;
    waited = 0;
    while ((!idle || done_valid) && waited < 4000) begin
      drive_cycle();
      waited++;
    end
    cycles(4);
    if (!idle) fail("idle_o low after the drain acknowledgement");
    foreach (expect_release[r]) begin
      if (!released.exists(r) && !(parked_answered.exists(r) && !done_expected.exists(r))) begin
        fail($sformatf("held slot %0d neither released nor completed", r));
      end
    end
    foreach (released[r]) begin
      if (!expect_release.exists(r)) fail($sformatf("slot %0d released but not held", r));
      if (done_expected.exists(r) && !parked_answered.exists(r)) fail($sformatf("released slot %0d also due a done", r));
      slot_busy.delete(r);
      hw_count["released"]++;
    end
    mailbox.delete();
    mailbox_lag = 0;
    fw_owned.delete();
    parked.delete();
    foreach (parked_answered[r]) begin
      done_expected.delete(r);
      done_want.delete(r);
    end
    parked_answered.delete();
    wait_take.delete();
    taken.delete();
    released.delete();
    parked_live = 0;
    for (int f = 0; f < int'(FUNCTIONS); f++) parked_live_fn[f] = 0;
    room = Room;
    ctl.drain = '0;
    ctl.all = 1'b0;
    clear_queues();
    ctl.run = '1;
    only_kind = K_COUNT;
  endtask

  // Firmware holding a slot, parked or not, leaves the unit idle, because in
  // a drain the free slot count of sx_sqf waits for those slots.
  task automatic parked_idle();
    int event_slot;
    directed_rates();
    fetch_to_firmware(event_slot);
    cycles(10);
    if (!idle) fail("idle_o low with only a slot held by firmware");
    directed_park = event_slot;
    cycles(4);
    if (!parked.exists(event_slot)) fail("event request not parked");
    cycles(10);
    if (!idle) fail("idle_o low with only a parked slot");
    hw_count["idle while parked"]++;
    answer_slot_now(event_slot);
    settle();
    only_kind = K_COUNT;
  endtask

  // A drain starts after sx_cmd has taken the kind-1 request of an Abort. The
  // entry stays and the unit stays busy until the FTL answers, so the answer
  // can never meet a later Abort given the same slot.
  task automatic abort_drain();
    int waited;
    directed_rates();
    only_kind = K_ABORT;
    abort_past_rate = 0;
    answer_delay_min = $urandom_range(20, 400);
    run_entries(1);
    waited = 0;
    while (answer_delay.size() == 0 && waited < 200) begin
      drive_cycle();
      waited++;
    end
    if (answer_delay.size() == 0) fail("kind-1 request never taken");
    set_global_drain(1'b1);
    cycles(10);
    if (idle) fail("idle_o high in a drain with a kind-1 request unanswered");
    waited = 0;
    while ((answer_delay.size() != 0 || aborts_open.size() != 0 || !idle || done_valid) &&
           waited < 2000) begin
      drive_cycle();
      waited++;
    end
    if (aborts_open.size() != 0) fail("Abort never completed in the drain");
    if (!idle) fail("idle_o low after the kind-1 answer in a drain");
    hw_count["abort answered in a drain"]++;
    answer_delay_min = 1;
    abort_past_rate = 10;
    ctl.drain = '0;
    ctl.all = 1'b0;
    clear_queues();
    ctl.run = '1;
    only_kind = K_COUNT;
  endtask

  // A drain starts while the kind-1 request of an Abort waits for sx_cmd. The
  // request is withdrawn in the first cycle of the drain, and the Abort ends
  // without an FTL answer.
  task automatic abort_request_at_drain();
    int waited;
    directed_rates();
    only_kind = K_ABORT;
    abort_past_rate = 0;
    abort_req_rate = 0;
    run_entries(1);
    waited = 0;
    while (!abort_req_valid && waited < 200) begin
      drive_cycle();
      waited++;
    end
    if (!abort_req_valid) fail("kind-1 request never offered");
    cycles($urandom_range(1, 4));
    if (!abort_req_valid) fail("kind-1 request withdrawn outside a drain");
    foreach (abort_requests[i]) withdrawn[abort_requests[i]] = 1'b1;
    set_global_drain(1'b1);
    drive_cycle();
    if (abort_req_valid) fail("kind-1 request still offered in the drain");
    waited = 0;
    while ((withdrawn.size() != 0 || !idle || done_valid) && waited < 2000) begin
      drive_cycle();
      waited++;
    end
    if (withdrawn.size() != 0) fail("Abort with a withdrawn request never completed");
    if (!idle) fail("idle_o low after an Abort withdrawn in a drain");
    abort_req_rate = 70;
    abort_past_rate = 10;
    ctl.drain = '0;
    ctl.all = 1'b0;
    clear_queues();
    ctl.run = '1;
    only_kind = K_COUNT;
  endtask

  // Firmware holds four slots at a drain, and after its acknowledgement parks
  // one of them in the cycle the scan releases it. The slot is no longer held,
  // so the park is ignored.
  task automatic park_at_scan_release();
    int slots[$];
    int slot;
    int waited;
    int same;
    int not_held;
    directed_rates();
    release_rate = 100;
    for (int i = 0; i < 4; i++) begin
      fetch_to_firmware(slot);
      slots.push_back(slot);
    end
    cycles(4);
    same = park_count["released in the same cycle"];
    not_held = park_count["not held"];
    set_global_drain(1'b1);
    cycles($urandom_range(1, 10));
    park_at_release = slots[$urandom_range(0, 3)];
    fw_drain_ack = 1;
    drive_cycle();
    fw_drain_ack = '0;
    waited = 0;
    while ((!idle || done_valid || park_at_release >= 0) && waited < 4000) begin
      drive_cycle();
      waited++;
    end
    cycles(4);
    if (park_at_release >= 0) fail("park at the release of its slot never driven");
    foreach (slots[i]) begin
      if (!released.exists(slots[i])) fail($sformatf("held slot %0d not released", slots[i]));
      slot_busy.delete(slots[i]);
    end
    // The park acts in the cycle of the release with one function and a
    // cycle later with several
    if (PARK_DELAY == 0 && park_count["released in the same cycle"] != same + 1) begin
      fail("park in the cycle of its release not reached");
    end
    if (PARK_DELAY != 0 && park_count["not held"] != not_held + 1) begin
      fail("park after its release not decided as not held");
    end
    if (parked.size() != 0 || parked_live != 0) fail("park taken for a released slot");
    hw_count["park at a scan release"]++;
    fw_owned.delete();
    released.delete();
    release_rate = 70;
    ctl.drain = '0;
    ctl.all = 1'b0;
    clear_queues();
    ctl.run = '1;
    only_kind = K_COUNT;
  endtask

  // Five Aborts while the FTL answers slowly, so the fifth finds the table full
  task automatic abort_limit();
    only_kind = K_ABORT;
    abort_past_rate = 0;
    answer_delay_min = 2000;
    beat_rate = 100;
    run_entries(5);
    answer_delay_min = 1;
    settle();
    abort_past_rate = 10;
    only_kind = K_COUNT;
  endtask

  // Aborts naming an SQ past the I/O queue count while the FTL answers
  // slowly: two with room in the table, which complete not found without
  // waiting for an answer and send no request, then four of SQs inside the
  // count, which fill the table, and two more, which meet the limit.
  task automatic abort_sqid_past();
    int waited;
    directed_rates();
    only_kind = K_ABORT;
    answer_delay_min = 1000;
    abort_past_rate = 100;
    run_entries(2);
    abort_past_rate = 0;
    run_entries(4);
    abort_past_rate = 100;
    run_entries(2);
    waited = 0;
    while (past_slot.size() != 0 && waited < 200) begin
      drive_cycle();
      waited++;
    end
    if (past_slot.size() != 0) fail("Abort of an SQ past the queue count still open 200 cycles after the last one");
    answer_delay_min = 1;
    abort_past_rate = 10;
    settle();
    only_kind = K_COUNT;
  endtask

  // HITS IN THE FINISHING CYCLE
  // The FTL answers an Abort not found, and sx_cmd kills the Abort's command
  // in the cycle in which the entry finishes. The command ended with Command
  // Abort Requested, so the Abort must complete found (DW0 bit 0 clear). A
  // hit of another entry in that cycle counts for the other Abort only.

  // One Abort of function fn, held until the task answers it
  task automatic launch_abort(input int fn, input int sqid, input logic [15:0] cid, output int slot);
    entry_t entry;
    int waited;
    entry = make_entry(8'h08, fn, sqid, 0);
    entry.bits[42*8+:16] = cid;
    launched_slots.delete();
    queued_entries.push_back(entry);
    run_queued();
    slot = launched_slots[0];
    waited = 0;
    while (!answer_delay.exists(slot) && waited < 200) begin
      drive_cycle();
      waited++;
    end
    if (!answer_delay.exists(slot)) fail($sformatf("kind-1 request of the Abort in slot %0d never taken", slot));
    answer_delay[slot] = 1000000;
    done_dw0.delete(slot);
  endtask

  // The FTL answers the Abort in slot a not found now. With hit_of >= 0 the
  // entry of the Abort in slot hit_of is hit in the finishing cycle of a.
  task automatic finish_abort(input int a, input int hit_of, input bit want_found, input string what);
    int waited;
    int self_before;
    int other_before;
    string want_word;
    want_word = want_found ? "found" : "not found";
    self_before = hw_count["hit in the finishing cycle"];
    other_before = hw_count["hit of another entry in a finishing cycle"];
    if (hit_of >= 0) finish_hit[a] = hit_of;
    answer_delay[a] = 2;
    waited = 0;
    while (!done_dw0.exists(a) && waited < 100) begin
      drive_cycle();
      waited++;
    end
    if (!done_dw0.exists(a)) begin
      fail($sformatf("%s: Abort in slot %0d never completed", what, a));
    end else if (done_dw0[a] != {31'h0, !want_found}) begin
      fail($sformatf("%s: Abort in slot %0d completed with DW0 %h, expected %0d (%s)", what, a,
                     done_dw0[a], !want_found, want_word));
    end
    if (hit_of == a && (hw_count["hit in the finishing cycle"] != self_before + 1 ||
                        hw_count["hit of another entry in a finishing cycle"] != other_before)) begin
      fail($sformatf("%s: the hit of slot %0d missed the finishing cycle of its entry", what, a));
    end
    if (hit_of >= 0 && hit_of != a && (hw_count["hit of another entry in a finishing cycle"] != other_before + 1 ||
                                       hw_count["hit in the finishing cycle"] != self_before)) begin
      fail($sformatf("%s: the hit of slot %0d missed the finishing cycle of slot %0d", what, hit_of, a));
    end
    if (finish_hit.exists(a)) fail($sformatf("%s: the FTL never answered slot %0d", what, a));
  endtask

  // With pair set, two Aborts of the function are open at once, so a hit
  // meets the finishing cycle of another entry and of an entry other than
  // the first.
  task automatic abort_hit_at_finish(input int fn, input int sqids, input bit pair);
    int a;
    int b;
    directed_rates();
    only_kind = K_ABORT;
    abort_past_rate = 0;
    hit_rate = 0;
    ftl_not_found = 1'b1;
    answer_delay_min = 1000;

    launch_abort(fn, 1, 16'hA100 + 16'(fn), a);
    finish_abort(a, a, 1'b1, "command hit in the Abort's finishing cycle");

    if (pair) begin
      launch_abort(fn, 1, 16'hA200, a);
      launch_abort(fn, sqids, 16'hA201, b);
      finish_abort(b, a, 1'b0, "command of another Abort hit in this Abort's finishing cycle");
      finish_abort(a, -1, 1'b1, "command hit in another Abort's finishing cycle");

      launch_abort(fn, 1, 16'hA300, a);
      launch_abort(fn, sqids, 16'hA301, b);
      finish_abort(b, b, 1'b1, "command hit in the finishing cycle of the second entry");
      finish_abort(a, -1, 1'b0, "no hit");
    end

    answer_delay_min = 1;
    ftl_not_found = 1'b0;
    hit_rate = 3;
    settle();
    abort_past_rate = 10;
    only_kind = K_COUNT;
    hw_count["abort hit at finish cases"]++;
  endtask

  task automatic clear_queues();
    ctl.clear = '1;
    drive_cycle();
    ctl.clear = '0;
    for (int q = 0; q < int'(QUEUES); q++) begin
      sq_created[q] = 1'b0;
      cq_created[q] = 1'b0;
    end
  endtask

  // CQ SET-UPS BACK TO BACK
  // Runs of Create and Delete I/O CQ entries, so that set-ups follow each
  // other as closely as sx_adm sends them while the ready is low.
  task automatic cq_setup_runs();
    directed_rates();
    for (int run = 0; run < 10; run++) begin
      only_kind = K_CREATE_CQ;
      run_entries(16);
      only_kind = K_DELETE_CQ;
      run_entries(8);
      settle();
      clear_queues();
    end
    only_kind = K_COUNT;
  endtask

  // FUNCTIONS
  // The queues and vectors are split over five functions, so local numbers,
  // counts and limits differ between them. VFs 5 to 7 own nothing.
  task automatic function_ranges();
    int sq_first[5] = '{1, 41, 49, 53, 55};
    int sq_counts[5] = '{40, 8, 4, 2, 10};
    int vec_first[5] = '{0, 40, 48, 52, 54};
    for (int f = 0; f < int'(FUNCTIONS); f++) fw_cfg.fn[f] = '0;
    for (int f = 0; f < 5; f++) begin
      fw_cfg.fn[f].sq_base = SX_QID_W'(sq_first[f]);
      fw_cfg.fn[f].sq_count = SX_QCNT_W'(sq_counts[f]);
      fw_cfg.fn[f].vec_base = SX_VEC_W'(vec_first[f]);
      fw_cfg.fn[f].vec_count = SX_VCNT_W'(sq_counts[f]);
    end
  endtask

  function automatic entry_t make_entry(input logic [7:0] opcode, input int fn, input int qid,
                                        input int cdw11_high);
    entry_t entry;
    logic [511:0] e;
    for (int i = 0; i < 16; i++) e[i*32+:32] = $urandom();
    e[7:0] = opcode;
    e[24*8+:64] = {12'h0, 20'($urandom()), 20'($urandom()), 12'h000};
    e[40*8+:16] = 16'(qid);
    e[42*8+:16] = 16'(15);
    e[44*8+:32] = {16'(cdw11_high), 13'h0, 2'b00, 1'b1};
    entry.bits = e;
    entry.error_beats = '0;
    entry.fn = fn;
    entry.kind = (opcode == 8'h05) ? K_CREATE_CQ : (opcode == 8'h01) ? K_CREATE_SQ :
        (opcode == 8'h00) ? K_DELETE_SQ : (opcode == 8'h04) ? K_DELETE_CQ :
        (opcode == 8'h08) ? K_ABORT : K_MAILBOX;
    return entry;
  endfunction

  // One at a time, so the entries complete in the order they were queued
  task automatic run_queued();
    while (queued_entries.size() != 0) begin
      run_entries(1);
      cycles(2);
    end
  endtask

  // A per-function clear: the function's created queues are gone.
  task automatic clear_function(input int f);
    ctl.drain[f] = 1'b0;
    ctl.clear[f] = 1'b1;
    drive_cycle();
    ctl.clear[f] = 1'b0;
    ctl.run[f] = 1'b1;
    for (int q = 1; q <= qcount(f); q++) begin
      sq_created[glob(f, q)] = 1'b0;
      cq_created[glob(f, q)] = 1'b0;
    end
  endtask

  // Random entries of five functions at once: local numbers, past-count
  // refusals, Abort and park limits and takes are all per function.
  task automatic functions_random();
    fn_pool = '{0, 1, 2, 3, 4};
    for (int round = 0; round < 8; round++) begin
      pop_rate = (round % 3 == 0) ? 5 : 40;
      done_ready_rate = (round % 4 == 1) ? 10 : 80;
      beat_rate = (round % 2 == 0) ? 100 : 60;
      take_ready_rate = (round % 5 == 2) ? 2 : 50;
      park_rate = (round % 3 == 2) ? 40 : 10;
      answer_rate = (round % 3 == 2) ? 8 : 30;
      take_block = (round % 2 == 1) ? FUNCTIONS'(1 << (1 + round % 4)) : '0;
      run_entries(120);
      take_block = '0;
      settle();
      clear_queues();
    end
    fn_pool = '{0};
  endtask

  // Two Aborts of a VF while the FTL answers slowly: the second meets the
  // limit of one, and four of the PF still find room.
  task automatic function_abort_limits();
    int limit_before;
    int taken_before;
    directed_rates();
    only_kind = K_ABORT;
    abort_past_rate = 0;
    answer_delay_min = 1500;
    limit_before = status_count["abort limit"];
    taken_before = status_count["abort taken"];
    fn_pool = '{3};
    run_entries(2);
    cycles(30);
    fn_pool = '{0};
    run_entries(4);
    cycles(30);
    if (status_count["abort limit"] - limit_before != 1 || status_count["abort taken"] - taken_before != 5) begin
      fail($sformatf("VF and PF Aborts: %0d refused and %0d taken, expected 1 and 5",
                     status_count["abort limit"] - limit_before, status_count["abort taken"] - taken_before));
    end
    answer_delay_min = 1;
    settle();
    abort_past_rate = 10;
    only_kind = K_COUNT;
    hw_count["function abort limits"]++;
  endtask

  // Parks of one VF stop at one while the PF parks four. A VF whose admin CQ
  // is full keeps its parked answer, and the PF's answers are taken past it.
  task automatic function_park_limits();
    int vf_slots[$];
    int pf_slots[$];
    int slot;
    int over_before;
    int accepted_before;
    int waited;
    directed_rates();
    take_hold = 1'b0;
    take_block = FUNCTIONS'(1 << 2);
    fn_pool = '{2};
    for (int i = 0; i < 2; i++) begin
      fetch_to_firmware(slot);
      vf_slots.push_back(slot);
    end
    fn_pool = '{0};
    for (int i = 0; i < 4; i++) begin
      fetch_to_firmware(slot);
      pf_slots.push_back(slot);
    end
    over_before = park_count["vf over the limit"];
    accepted_before = park_count["accepted"];
    foreach (vf_slots[i]) begin
      directed_park = vf_slots[i];
      cycles(3);
    end
    foreach (pf_slots[i]) begin
      directed_park = pf_slots[i];
      cycles(3);
    end
    if (park_count["vf over the limit"] - over_before != 1 || park_count["accepted"] - accepted_before != 5) begin
      fail($sformatf("VF and PF parks: %0d over the VF limit and %0d accepted, expected 1 and 5",
                     park_count["vf over the limit"] - over_before, park_count["accepted"] - accepted_before));
    end
    // The VF's parked answer first, then the PF's
    answer_slot_now(vf_slots[0]);
    foreach (pf_slots[i]) answer_slot_now(pf_slots[i]);
    waited = 0;
    while (waited < 300 && (done_expected.exists(pf_slots[0]) || done_expected.exists(pf_slots[3]))) begin
      drive_cycle();
      waited++;
    end
    foreach (pf_slots[i]) begin
      if (done_expected.exists(pf_slots[i])) fail("PF parked answer held behind a VF without admin CQ room");
    end
    if (!done_expected.exists(vf_slots[0])) fail("VF parked answer completed without a take");
    take_block = '0;
    answer_slot_now(vf_slots[1]);
    settle();

    // The same with the PF's admin CQ full and its answer first
    take_block = FUNCTIONS'(1);
    fn_pool = '{0};
    fetch_to_firmware(slot);
    pf_slots[0] = slot;
    fn_pool = '{2};
    fetch_to_firmware(slot);
    vf_slots[0] = slot;
    fn_pool = '{0};
    directed_park = pf_slots[0];
    cycles(3);
    directed_park = vf_slots[0];
    cycles(3);
    answer_slot_now(pf_slots[0]);
    answer_slot_now(vf_slots[0]);
    waited = 0;
    while (waited < 300 && done_expected.exists(vf_slots[0])) begin
      drive_cycle();
      waited++;
    end
    if (done_expected.exists(vf_slots[0])) fail("VF parked answer held behind a PF without admin CQ room");
    if (!done_expected.exists(pf_slots[0])) fail("PF parked answer completed without a take");
    take_block = '0;
    settle();
    hw_count["take past a full function"]++;
  endtask

  // Firmware holds slots of VF 1 and VF 4 in every way when VF 1 drains. Its
  // acknowledgement gives back exactly the slots of VF 1, collects its
  // mailbox entries with their room, and VF 4 goes on.
  task automatic function_release();
    int expect_release[int];
    int keep[int];
    int owned1[$];
    int owned4[$];
    int waited;
    directed_rates();
    take_block = '1;
    fn_pool = '{1, 4};
    run_entries(10);
    waited = 0;
    while (mailbox.size() != 0 && waited < 400) begin
      drive_cycle();
      waited++;
    end
    foreach (fw_owned[i]) begin
      if (slot_fn[fw_owned[i]] == 1) owned1.push_back(fw_owned[i]);
      else owned4.push_back(fw_owned[i]);
    end
    if (owned1.size() < 2 || owned4.size() < 1) begin
      fn_pool = '{1};
      queued_entries.push_back(make_entry(8'hC0, 1, 0, 0));
      queued_entries.push_back(make_entry(8'hC0, 1, 0, 0));
      run_queued();
      fn_pool = '{4};
      queued_entries.push_back(make_entry(8'hC0, 4, 0, 0));
      run_queued();
      cycles(100);
      owned1.delete();
      owned4.delete();
      foreach (fw_owned[i]) begin
        if (slot_fn[fw_owned[i]] == 1) owned1.push_back(fw_owned[i]);
        else owned4.push_back(fw_owned[i]);
      end
    end
    // VF 1: one parked and answered, VF 4: one parked
    directed_park = owned1[0];
    cycles(3);
    directed_park = owned4[0];
    cycles(3);
    answer_slot_now(owned1[0]);
    // One entry of each function left in the mailbox
    pop_rate = 0;
    queued_entries.push_back(make_entry(8'hC1, 1, 0, 0));
    queued_entries.push_back(make_entry(8'hC1, 4, 0, 0));
    run_queued();
    cycles(5);
    foreach (mailbox[i]) begin
      if (mailbox[i].fn == 1) expect_release[mailbox[i].slot] = 1;
      else keep[mailbox[i].slot] = 1;
    end
    foreach (fw_owned[i]) begin
      if (slot_fn[fw_owned[i]] == 1) expect_release[fw_owned[i]] = 1;
      else keep[fw_owned[i]] = 1;
    end
    foreach (wait_take[i]) expect_release[wait_take[i]] = 1;
    if (expect_release.size() < 3 || keep.size() < 2) fail("function release set-up incomplete");

    ctl.run[1] = 1'b0;
    ctl.drain[1] = 1'b1;
    cycles($urandom_range(1, 10));
    fw_drain_ack[1] = 1'b1;
    drive_cycle();
    fw_drain_ack = '0;
    waited = 0;
    while (waited < 2000 && released.size() != expect_release.size()) begin
      drive_cycle();
      waited++;
    end
    cycles(300);
    foreach (expect_release[r]) if (!released.exists(r)) fail($sformatf("VF 1 slot %0d not released", r));
    foreach (released[r]) begin
      if (!expect_release.exists(r)) fail($sformatf("slot %0d of VF 4 released in the drain of VF 1", r));
      slot_busy.delete(r);
    end
    if (mailbox.size() != 1 || mailbox[0].fn != 4) fail("VF 4 entry not left alone in the mailbox");
    if (int'(fn_parked[1]) != 0 || int'(fn_parked[4]) != 1) fail("parked counts wrong after the release of VF 1");
    hw_count["released for one function"] += released.size();
    released.delete();
    clear_function(1);
    take_block = '0;
    pop_rate = 100;
    answer_rate = 30;
    settle();
    if (room != int'(Room)) fail("mailbox room of collected entries not returned");
    hw_count["function release"]++;
  endtask

  // A Delete I/O SQ of VF 2 waits long for its slots. A Create I/O CQ and an
  // Abort of VF 4 complete meanwhile, while VF 2's own Delete I/O CQ waits
  // for the delete. A second delete ends early in a drain of VF 2.
  task automatic delete_pass();
    int slots[$];
    int waited;
    directed_rates();
    queued_entries.push_back(make_entry(8'h05, 2, 1, 0));
    queued_entries.push_back(make_entry(8'h01, 2, 1, 1));
    queued_entries.push_back(make_entry(8'h05, 4, 1, 0));
    run_queued();
    settle();
    marked_min = 400;
    launched_slots.delete();
    queued_entries.push_back(make_entry(8'h00, 2, 1, 0));
    queued_entries.push_back(make_entry(8'h05, 4, 2, 1));
    queued_entries.push_back(make_entry(8'h08, 4, 0, 32'h1234));
    queued_entries.push_back(make_entry(8'h04, 2, 1, 0));
    run_queued();
    settle();
    slots = launched_slots;
    if (slots.size() != 4) fail("delete pass entries not launched");
    else if (!(done_cycle[slots[1]] < done_cycle[slots[0]] && done_cycle[slots[2]] < done_cycle[slots[0]])) begin
      fail($sformatf("VF 4 commands done at %0d and %0d, not before the VF 2 delete at %0d",
                     done_cycle[slots[1]], done_cycle[slots[2]], done_cycle[slots[0]]));
    end else if (done_cycle[slots[3]] < done_cycle[slots[0]]) begin
      fail("VF 2 Delete I/O CQ passed its own function's delete");
    end else begin
      hw_count["passed a delete"]++;
    end

    // A delete of VF 2 cut short by its drain ends without its slots
    queued_entries.push_back(make_entry(8'h05, 2, 2, 1));
    queued_entries.push_back(make_entry(8'h01, 2, 2, 2));
    run_queued();
    settle();
    marked_min = 2000;
    queued_entries.push_back(make_entry(8'h00, 2, 2, 0));
    run_queued();
    waited = 0;
    while (!mark && waited < 500) begin
      drive_cycle();
      waited++;
    end
    cycles(20);
    if (!sq_del.active) fail("VF 2 delete not waiting for its slots");
    ctl.run[2] = 1'b0;
    ctl.drain[2] = 1'b1;
    waited = 0;
    while (sq_del.active && waited < 50) begin
      drive_cycle();
      waited++;
    end
    if (sq_del.active) fail("VF 2 delete still waiting in the drain of VF 2");
    settle();
    clear_function(2);
    marked_min = 0;
    hw_count["delete cut by a drain"]++;
  endtask

  // QUEUES MOVED AT A CLEAR
  // The PF and VF 1 are cleared in one cycle, so the walk of the PF's 40
  // queues runs first. From the next cycle VF 5 has global queues 41 to 48,
  // VF 1 has 33 to 40 taken from the PF, and VF 1 is cleared a second time.
  // Entries of VF 5 arrive while the queues of VF 1 are not yet walked. Each
  // must find them as the clear left them, and its creates must still be
  // there later.
  task automatic queues_moved();
    int slots[$];
    sx_status_t want[$];
    directed_rates();
    queued_entries.push_back(make_entry(8'h05, 0, 1, 0));
    queued_entries.push_back(make_entry(8'h05, 1, 1, 0));
    queued_entries.push_back(make_entry(8'h05, 1, 2, 1));
    queued_entries.push_back(make_entry(8'h01, 1, 1, 1));
    run_queued();
    settle();

    ctl.clear[1:0] = 2'b11;
    ctl.drain[1:0] = 2'b00;
    for (int f = 0; f < 2; f++) begin
      for (int q = 1; q <= qcount(f); q++) begin
        sq_created[glob(f, q)] = 1'b0;
        cq_created[glob(f, q)] = 1'b0;
      end
    end
    drive_cycle();
    ctl.clear[1:0] = 2'b00;
    fw_cfg.fn[5] = fw_cfg.fn[1];
    fw_cfg.fn[0].sq_count = SX_QCNT_W'(32);
    fw_cfg.fn[0].vec_count = SX_VCNT_W'(32);
    fw_cfg.fn[1].sq_base = SX_QID_W'(33);
    fw_cfg.fn[1].vec_base = SX_VEC_W'(32);
    drive_cycle();
    ctl.clear[1] = 1'b1;
    drive_cycle();
    ctl.clear[1] = 1'b0;

    launched_slots.delete();
    done_status.delete();
    queued_entries.push_back(make_entry(8'h05, 5, 1, 0));
    want.push_back('0);
    queued_entries.push_back(make_entry(8'h01, 5, 1, 2));
    want.push_back(status_of(1, 'h00));
    queued_entries.push_back(make_entry(8'h01, 5, 1, 1));
    want.push_back('0);
    queued_entries.push_back(make_entry(8'h05, 5, 2, 1));
    want.push_back('0);
    queued_entries.push_back(make_entry(8'h05, 0, 1, 0));
    want.push_back('0);
    queued_entries.push_back(make_entry(8'h05, 1, 1, 0));
    want.push_back('0);
    run_queued();
    settle();

    // Both walks are long over. The queues VF 5 created are still there.
    cycles(100);
    queued_entries.push_back(make_entry(8'h05, 5, 1, 0));
    want.push_back(status_of(1, 'h01));
    queued_entries.push_back(make_entry(8'h01, 5, 1, 1));
    want.push_back(status_of(1, 'h01));
    queued_entries.push_back(make_entry(8'h04, 5, 1, 0));
    want.push_back(status_of(1, 'h0C));
    run_queued();
    settle();
    slots = launched_slots;
    if (slots.size() != want.size()) begin
      fail("moved-queue entries not launched");
      return;
    end
    foreach (slots[i]) begin
      sx_status_t got;
      if (!done_status.exists(slots[i]) || done_status[slots[i]].size() == 0) begin
        fail($sformatf("moved-queue entry %0d has no done", i));
        return;
      end
      got = done_status[slots[i]].pop_front();
      if (got != want[i]) begin
        fail($sformatf("moved-queue entry %0d ended with status %h, expected %h", i, got, want[i]));
        return;
      end
    end
    hw_count["queues moved at a clear"]++;
  endtask

  // SEQUENCE
  initial begin
    rst_n = 1'b0;
    ctl = '0;
    fw_cfg = '0;
    sqe_valid = 1'b0;
    sqe = '0;
    repeat (4) @(negedge clk);
    rst_n   = 1'b1;
    ctl.run = '1;
    for (int f = 0; f < int'(FUNCTIONS); f++) begin
      fw_cfg.fn[f] = '0;
      parked_live_fn[f] = 0;
    end
    // The PF owns every queue and vector, as firmware may set it
    fw_cfg.fn[0].sq_base = SX_QID_W'(1);
    fw_cfg.fn[0].sq_count = SX_QCNT_W'(CFG.io_queues);
    fw_cfg.fn[0].vec_count = SX_VCNT_W'(CFG.msix_vectors);

    fw_drain_ack = '0;
    parked_answer_hang();
    park_limit();
    clear_queues();
    for (int i = 0; i < 20; i++) drain_release();
    for (int i = 0; i < 25; i++) abort_limit();
    for (int i = 0; i < 10; i++) abort_sqid_past();
    for (int i = 0; i < 4; i++) abort_hit_at_finish(0, 2, 1'b1);
    parked_idle();
    for (int i = 0; i < 20; i++) abort_drain();
    for (int i = 0; i < 4; i++) abort_request_at_drain();
    for (int i = 0; i < 4; i++) park_at_scan_release();
    cq_setup_runs();

    // A round ends in a clear, and a round is shorter on the boot build so
    // that free queue numbers remain for the later checks.
    // Functions, on the client build
    if (FUNCTIONS > 1) begin
      function_ranges();
      clear_queues();
      functions_random();
      function_abort_limits();
      // VF 3 owns entry 6 and two queues
      abort_hit_at_finish(3, 2, 1'b0);
      function_park_limits();
      function_release();
      delete_pass();
      queues_moved();
      only_kind = K_COUNT;
      fn_pool = '{0};
      clear_queues();
      for (int f = 0; f < int'(FUNCTIONS); f++) fw_cfg.fn[f] = '0;
      fw_cfg.fn[0].sq_base = SX_QID_W'(1);
      fw_cfg.fn[0].sq_count = SX_QCNT_W'(CFG.io_queues);
      fw_cfg.fn[0].vec_count = SX_VCNT_W'(CFG.msix_vectors);
      foreach (hw_count[label]) $display("%-28s %0d", label, hw_count[label]);
      if (hw_count["function abort limits"] != 1 || hw_count["take past a full function"] != 1 ||
          hw_count["function release"] != 1 || hw_count["passed a delete"] != 1 ||
          hw_count["delete cut by a drain"] != 1 || hw_count["delete ended by a drain"] < 1 ||
          hw_count["queues moved at a clear"] != 1 || hw_count["abort hit at finish cases"] != 5 ||
          hw_count["collected from the mailbox"] < 1 || park_count["vf over the limit"] < 1)
        fail("a function case did not run to its end");
    end

    for (int round = 0; round < 2400 / RoundEntries; round++) begin
      pop_rate = (round % 3 == 0) ? 5 : 40;
      done_ready_rate = (round % 4 == 1) ? 10 : 80;
      beat_rate = (round % 2 == 0) ? 100 : 60;
      take_ready_rate = (round % 5 == 2) ? 2 : 50;
      take_stretch_rate = (round % 2 == 1) ? 3 : 0;
      park_rate = (round % 3 == 2) ? 40 : 10;
      answer_rate = (round % 3 == 2) ? 8 : 30;
      run_entries(RoundEntries);
      settle();
      clear_queues();
    end

    // RESULT
    for (int k = 0; k < int'(K_COUNT); k++) begin
      if (kind_count[k] < 50) fail($sformatf("kind %0d drawn only %0d times", k, kind_count[k]));
    end
    foreach (status_count[label]) begin
      $display("%-16s %0d", label, status_count[label]);
      if (status_count[label] < 20)
        fail($sformatf("outcome %s seen only %0d times", label, status_count[label]));
    end
    if (status_count.size() != 16)
      fail($sformatf("%0d create, delete and Abort outcomes seen, expected 16", status_count.size()));
    foreach (hw_count[label]) $display("%-20s %0d", label, hw_count[label]);
    if (hw_count["delete done"] < 20 || hw_count["abort found"] < 20 ||
        hw_count["abort not found"] < 20 || hw_count["released"] < 50 ||
        hw_count["match cleared"] < 20 || hw_count["abort answered in a drain"] != 20 ||
        hw_count["idle while parked"] != 1 || hw_count["read at a new head after a pop"] < 50 ||
        hw_count["abort withdrawn in a drain"] != 4 || hw_count["park at a scan release"] != 4 ||
        hw_count["abort hit at finish cases"] != ((FUNCTIONS > 1) ? 5 : 4) ||
        hw_count["hit in the finishing cycle"] < ((FUNCTIONS > 1) ? 9 : 8) ||
        hw_count["hit of another entry in a finishing cycle"] < 4 ||
        hw_count["read at a new head from empty"] < 50 || hw_count["held set"] < 100 ||
        hw_count["held clear"] < 100 || hw_count["cq set-up right after a wait"] < 20 ||
        hw_count["abort sqid past at the limit"] < 20 ||
        hw_count["port lent with a mailbox entry"] < 100 ||
        hw_count["hardware read waiting for the port"] < 100) begin
      fail("too few deletes, Aborts, releases, set-ups after a wait or port loans completed");
    end
    foreach (park_count[label]) $display("park %-26s %0d", label, park_count[label]);
    $display("takes %0d, cycles a take waited %0d, completions past a waiting take %0d", takes,
             take_waits, overtakes);
    if (overtakes < 50) fail($sformatf("only %0d completions passed a waiting take", overtakes));
    foreach (park_count[label]) begin
      if (label != "answered in the same cycle" && label != "vf over the limit" &&
          label != "released in the same cycle" &&
          park_count[label] < 50) begin
        fail($sformatf("park outcome %s seen only %0d times", label, park_count[label]));
      end
    end
    if (park_count.size() < 4) fail($sformatf("%0d park outcomes seen", park_count.size()));
    if (takes + untaken_released != park_count["answered"]) begin
      fail($sformatf("%0d takes for %0d parked answers", takes, park_count["answered"]));
    end
    if (take_waits < 1000) fail($sformatf("takes waited only %0d cycles in all", take_waits));
    $display("entries %0d, completions %0d, errors %0d", completed, dones, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d cycles", WatchdogCycles);
  end

endmodule
