// Admin entries on two interleaved tags through sx_adm, with parks, deletes, Aborts and drains, against a queue model.
module tb_adm;
  import sx_pkg::*;

  localparam sx_cfg_t CFG = SX_CFG;
  localparam int unsigned BEATS = 512 / CFG.axi_data_width;
  localparam int unsigned BeatBits = CFG.axi_data_width;
  localparam int unsigned QUEUES = CFG.io_queues + 1;
  localparam int unsigned Room = 2;
  localparam int unsigned RoundEntries = (CFG.io_queues > 16) ? 200 : 40;
  localparam int unsigned PARK_LIMIT = 4;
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
  } entry_t;

  typedef struct {
    int           slot;
    logic [511:0] bits;
    int           serial;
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
  logic [3:0] mbx_rd_index;
  logic [31:0] mbx_rd_data;
  logic held_set_valid;
  logic [SX_SLOT_W-1:0] held_set_slot;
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
  logic [2:0] parked_count;
  logic fw_drain_ack;
  logic release_valid;
  logic release_ready;
  logic [SX_SLOT_W-1:0] release_slot;
  sx_sq_del_t sq_del;
  logic mark;
  logic marked_busy;
  logic del_fetch_busy;
  logic [3:0] abort_valid;
  logic [3:0][SX_QID_W-1:0] abort_sqid;
  logic [3:0][15:0] abort_cid;
  logic abort_hit_valid;
  logic [1:0] abort_hit;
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
      .parked_count_o    (parked_count),
      .held_set_valid_o  (held_set_valid),
      .held_set_slot_o   (held_set_slot),
      .held_clear_valid_o(held_clear_valid),
      .held_clear_slot_o (held_clear_slot),
      .fw_drain_ack_i    (fw_drain_ack),
      .release_valid_o   (release_valid),
      .release_ready_i   (release_ready),
      .release_slot_o    (release_slot),
      .sq_del_o          (sq_del),
      .mark_o            (mark),
      .marked_busy_i     (marked_busy),
      .del_fetch_busy_i  (del_fetch_busy),
      .abort_valid_o     (abort_valid),
      .abort_sqid_o      (abort_sqid),
      .abort_cid_o       (abort_cid),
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
    int qid;
    bit marked;
  } delete_t;

  int sq_cqid[QUEUES];
  delete_t delete_pending[$];
  bit deferred[int];

  // Create handling in completion order, from the queue-creation rules
  function automatic void model_create(input int slot, input logic [511:0] e);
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
    if (qid == 0 || qid > int'(CFG.io_queues) || (sq ? sq_created[qid] : cq_created[qid])) begin
      status = status_of(1, 1);
      label  = "invalid qid";
    end else if (sq && (cqid == 0 || cqid > int'(CFG.io_queues) || !cq_created[cqid])) begin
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
    end else if (!sq && vector >= int'(CFG.msix_vectors)) begin
      status = status_of(1, 'h08);
      label  = "invalid vector";
    end else begin
      label = sq ? "sq created" : "cq created";
      cfg = '0;
      cfg.qid = SX_QID_W'(qid);
      cfg.create = 1'b1;
      cfg.base = base[SX_HADDR_W-1:12];
      cfg.size = SX_QIDX_W'(qsize);
      if (sq) begin
        cfg.cqid = SX_QID_W'(cqid);
        cfg.prio = cdw11[2:1];
        sq_created[qid] = 1'b1;
        sq_cqid[qid] = cqid;
        sq_cfg_expected.push_back(cfg);
      end else begin
        cfg.vector = SX_VEC_W'(vector);
        cfg.ien = cdw11[1];
        cq_created[qid] = 1'b1;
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
  int abort_sqid_of[int];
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

  function automatic void model_hardware(input int slot, input logic [511:0] e);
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
      if (qid > int'(CFG.io_queues)) begin
        past_slot[slot] = qid;
      end else begin
        aborts_open[slot] = 1;
        abort_sqid_of[slot] = qid & ((1 << SX_QID_W) - 1);
        abort_cid_of[slot] = e[42*8+:16];
        abort_hit_of[slot] = 1'b0;
        abort_found_of[slot] = 1'b0;
        abort_requests.push_back(slot);
      end
    end else if (qid == 0 || qid > int'(CFG.io_queues) ||
                 !(opcode == 8'h00 ? sq_created[qid] : cq_created[qid])) begin
      status = status_of(1, 1);
      label  = "delete bad qid";
    end else if (opcode == 8'h04) begin
      used = 1'b0;
      for (int q = 1; q < int'(QUEUES); q++) if (sq_created[q] && sq_cqid[q] == qid) used = 1'b1;
      if (used) begin
        status = status_of(1, 'h0C);
        label  = "cq in use";
      end else begin
        label = "cq deleted";
        cfg = '0;
        cfg.qid = SX_QID_W'(qid);
        cq_created[qid] = 1'b0;
        cq_cfg_expected.push_back(cfg);
      end
    end else begin
      label = "sq deleted";
      immediate = 1'b0;
      cfg = '0;
      cfg.qid = SX_QID_W'(qid);
      sq_created[qid] = 1'b0;
      delete_pending.push_back('{slot: slot, qid: qid, marked: 1'b0});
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
  function automatic int pick_qid(input bit sq);
    int roll;
    int open_qids[$];
    roll = $urandom_range(0, 99);
    if (roll < 5) return 0;
    if (roll < 7) return CFG.io_queues + 1;
    if (roll < 10) return $urandom_range(CFG.io_queues + 1, 65535);
    for (int q = 1; q < int'(QUEUES); q++) begin
      if (!(sq ? sq_created[q] : cq_created[q])) open_qids.push_back(q);
    end
    if (roll < 70 && open_qids.size() != 0) return open_qids[$urandom_range(0, open_qids.size()-1)];
    return $urandom_range(1, CFG.io_queues);
  endfunction

  function automatic int pick_created(input bit sq);
    int found[$];
    int roll;
    roll = $urandom_range(0, 99);
    if (roll < 5) return 0;
    if (roll < 8) return $urandom_range(CFG.io_queues + 1, 65535);
    for (int q = 1; q < int'(QUEUES); q++) if (sq ? sq_created[q] : cq_created[q]) found.push_back(q);
    if (found.size() == 0 || roll < 20) return $urandom_range(1, CFG.io_queues);
    return found[$urandom_range(0, found.size()-1)];
  endfunction

  function automatic int created_cq();
    int found[$];
    for (int q = 1; q < int'(QUEUES); q++) if (cq_created[q]) found.push_back(q);
    if (found.size() == 0) return $urandom_range(1, CFG.io_queues);
    return found[$urandom_range(0, found.size()-1)];
  endfunction

  // SQIDs past the I/O queue count include ones whose low bits name a queue
  // of the build (the first power of two past the count plus 1, 257, 32,769).
  int abort_past_rate = 10;

  function automatic int pick_abort_sqid();
    int roll;
    roll = $urandom_range(0, 99);
    if (roll >= abort_past_rate) begin
      return ($urandom_range(0, 49) == 0) ? 0 : $urandom_range(1, CFG.io_queues);
    end
    case ($urandom_range(0, 7))
      0: return CFG.io_queues + 1;
      1: return (1 << SX_QID_W) - 1;
      2: return (1 << SX_QID_W) + 1;
      3: return (1 << SX_QID_W) + $urandom_range(1, CFG.io_queues);
      4: return 257;
      5: return 32769;
      6: return 65535;
      default: return $urandom_range(CFG.io_queues + 1, 65535);
    endcase
  endfunction

  function automatic entry_t gen_entry(input kind_e kind);
    entry_t entry;
    logic [511:0] e;
    logic [63:0] base;
    logic [31:0] cdw11;
    int qsize;
    int roll;

    for (int i = 0; i < 16; i++) e[i*32+:32] = $urandom();
    entry.kind = kind;
    entry.error_beats = '0;

    if (kind == K_CREATE_CQ || kind == K_CREATE_SQ || kind == K_FETCH_ERROR) begin
      e[7:0] = (kind == K_CREATE_SQ || (kind == K_FETCH_ERROR && $urandom_range(0, 1) == 0)) ?
          8'h01 : 8'h05;
      e[40*8+:16] = 16'(pick_qid(e[7:0] == 8'h01));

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
        else if (roll < 7) cdw11[31:16] = 16'(CFG.io_queues + 1);
        else if (roll < 10) cdw11[31:16] = 16'($urandom_range(CFG.io_queues + 1, 65535));
        else if (roll < 20) cdw11[31:16] = 16'($urandom_range(1, CFG.io_queues));
        else cdw11[31:16] = 16'(created_cq());
      end else begin
        roll = $urandom_range(0, 99);
        if (roll < 4) cdw11[31:16] = 16'(CFG.msix_vectors);
        else if (roll < 8) cdw11[31:16] = 16'($urandom_range(CFG.msix_vectors, 65535));
        else if (roll < 14) cdw11[31:16] = 16'(CFG.msix_vectors - 1);
        else cdw11[31:16] = 16'($urandom_range(0, CFG.msix_vectors - 1));
      end
      e[44*8+:32] = cdw11;
    end else if (kind == K_DELETE_SQ || kind == K_DELETE_CQ) begin
      e[7:0] = (kind == K_DELETE_SQ) ? 8'h00 : 8'h04;
      e[40*8+:16] = 16'(pick_created(kind == K_DELETE_SQ));
    end else if (kind == K_ABORT) begin
      e[7:0] = 8'h08;
      e[40*8+:16] = 16'(pick_abort_sqid());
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
  bit answer_pending;  // firmware answer driven and not yet taken
  int answer_slot;
  bit return_due;
  int park_count[string];
  int takes = 0;
  int take_waits = 0;
  int overtakes = 0;  // other completions out while a parked answer waited

  function automatic bit held(input int slot);
    foreach (mailbox[i]) if (mailbox[i].slot == slot) return 1'b1;
    foreach (fw_owned[i]) if (fw_owned[i] == slot) return 1'b1;
    return answer_pending && answer_slot == slot;
  endfunction

  int answered_slot = -1;  // answer taken in the cycle before, outside a drain

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // HELD-SLOT REPORTS
      // A report comes in the cycle after the change of the held bit.
      if (mailbox_lag != 0) begin
        if (!held_set_valid || int'(held_set_slot) != mailbox[$].slot) begin
          fail($sformatf("held set %b slot %0d, expected slot %0d", held_set_valid, held_set_slot,
                         mailbox[$].slot));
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
      end else if (held_clear_valid && !ctl.drain) begin
        fail($sformatf("held clear for slot %0d without an answer", held_clear_slot));
      end
      answered_slot = -1;

      // PARK, TAKE AND RETURN CHECKS
      if (park_return !== return_due) begin
        fail($sformatf("park_return %b, expected %b", park_return, return_due));
      end
      return_due = 1'b0;

      if (park_take_valid === 1'b1 && wait_take.size() == 0) begin
        fail("park_take_valid with no parked answer waiting");
      end else if (park_take_valid !== 1'b0 && park_take_valid !== 1'b1) begin
        fail("park_take_valid unknown");
      end
      if (park_take_valid && park_take_ready && wait_take.size() != 0) begin
        taken[wait_take.pop_front()] = 1'b1;
        takes++;
      end else if (park_take_valid) begin
        take_waits++;
      end

      if (mbx_answer_valid && !mbx_answer_ready && parked.exists(int'(mbx_answer.slot))) begin
        fail($sformatf("answer of parked slot %0d not taken at once", mbx_answer.slot));
      end

      if (park_valid && !ctl.clear) begin
        int s;
        bit parked_leaving;
        s = int'(park_slot);
        parked_leaving = done_valid && done_ready && parked_answered.exists(int'(done.slot));
        if (mbx_answer_valid && mbx_answer_ready && int'(mbx_answer.slot) == s) begin
          park_count["answered in the same cycle"]++;
        end else if (!held(s)) begin
          park_count["not held"]++;
        end else if (parked.exists(s)) begin
          park_count["already parked"]++;
        end else if (parked_live >= int'(PARK_LIMIT) && !parked_leaving) begin
          park_count["over the limit"]++;
        end else begin
          park_count["accepted"]++;
          parked[s] = 1'b1;
          parked_live++;
          return_due = 1'b1;
        end
      end

      if (mbx_room_free) begin
        room++;
        if (room > int'(Room)) fail("mailbox room returned twice");
      end

      if (sq_cfg_valid) begin
        if (sq_cfg_expected.size() == 0) fail($sformatf("unexpected sq_cfg %p", sq_cfg));
        else begin
          sx_qcfg_t want;
          want = sq_cfg_expected.pop_front();
          if (sq_cfg != want) fail($sformatf("sq_cfg %p, expected %p", sq_cfg, want));
        end
      end

      if (cq_cfg_valid) begin
        if (cq_cfg_expected.size() == 0) fail($sformatf("unexpected cq_cfg %p", cq_cfg));
        else begin
          sx_qcfg_t want;
          want = cq_cfg_expected.pop_front();
          if (cq_cfg != want) fail($sformatf("cq_cfg %p, expected %p", cq_cfg, want));
        end
      end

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
          end else if (wait_take.size() != 0) begin
            overtakes++;
          end
          done_expected.delete(s);
          done_want.delete(s);
          slot_busy.delete(s);
        end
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
        if (!ctl.drain && !ctl.clear) answered_slot = s;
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
          slot_busy.delete(int'(sqe.slot));
        end else if (lane_entry[lane_of_tag(sqe.tag)].bits[7:0] inside {8'h01, 8'h05}) begin
          model_create(int'(sqe.slot), lane_entry[lane_of_tag(sqe.tag)].bits);
        end else if (lane_entry[lane_of_tag(sqe.tag)].bits[7:0] inside {8'h00, 8'h04, 8'h08}) begin
          model_hardware(int'(sqe.slot), lane_entry[lane_of_tag(sqe.tag)].bits);
        end else begin
          mailbox.push_back('{slot: int'(sqe.slot), bits: lane_entry[lane_of_tag(sqe.tag)].bits,
                              serial: mail_serial++});
          mailbox_lag = 1;
        end
      end
    end
  end

  // DELETE AND ABORT STAND-INS
  // They play sx_sqf (fetches of the deleting SQ, marked slots), sx_cmd (the
  // abort request and dispatch hits) and the FTL (abort answers).
  int fetch_busy_left = 0;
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

  task automatic check_deferred_done(input int s);
    sx_slot_done_t want;
    want = '{slot: SX_SLOT_W'(s), status: '0, dw0: '0};
    if (delete_pending.size() != 0 && delete_pending[0].slot == s) begin
      if (!delete_pending[0].marked ||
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
        marked_left = $urandom_range(0, 300);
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
      if (u_dut.u_queue.abort_valid_q == '1) foreach (seen_full[a]) seen_full[a] = 1'b1;
      else foreach (seen_room[a]) seen_room[a] = 1'b1;
      if (abort_req_valid && abort_req_ready && past_slot.exists(int'(abort_req.slot))) begin
        fail($sformatf("kind-1 request (sqid %0d cid %h) of the Abort in slot %0d, whose SQID %0d is past the queue count",
                       abort_req.sqid, abort_req.cid, abort_req.slot, past_slot[int'(abort_req.slot)]));
      end else if (abort_req_valid && abort_req_ready) begin
        if (abort_requests.size() == 0) fail($sformatf("abort request without an Abort: slot %0d, open %0d, valid %b", abort_req.slot, aborts_open.size(), abort_valid));
        else begin
          int a;
          a = abort_requests.pop_front();
          if (limit_slot.exists(a)) begin
            limit_slot.delete(a);
            seen_full.delete(a);
            seen_room.delete(a);
            status_count["abort taken"]++;
          end
          if (abort_req.kind != SX_FTL_ABORT_CMD || int'(abort_req.slot) != a ||
              int'(abort_req.sqid) != abort_sqid_of[a] || abort_req.cid != abort_cid_of[a]) begin
            fail($sformatf("abort request kind %0d slot %0d sqid %0d cid %h for Abort slot %0d sqid %0d cid %h", abort_req.kind, abort_req.slot, abort_req.sqid, abort_req.cid, a, abort_sqid_of[a], abort_cid_of[a]));
          end
          answer_delay[a] = $urandom_range(answer_delay_min, answer_delay_min + 200);
          unchecked_aborts--;
        end
      end
      if (abort_hit_valid) abort_hit_of[hit_slot] = 1'b1;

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
        if (!ctl.drain) fail($sformatf("release of slot %0d outside a drain", r));
        if (released.exists(r)) fail($sformatf("slot %0d released twice", r));
        released[r] = 1;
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
      if ($urandom_range(0, 99) < 3) begin
        foreach (answer_delay[a]) begin
          if (answer_delay[a] > 1) begin
            for (int e = 0; e < 4; e++) begin
              if (abort_valid[e] && int'(abort_sqid[e]) == abort_sqid_of[a] &&
                  abort_cid[e] == abort_cid_of[a]) begin
                abort_hit_valid <= 1'b1;
                abort_hit <= 2'(e);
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
                           found: $urandom_range(0, 1) == 1};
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
    if (!rst_n || ctl.clear) begin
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
  int read_dword = 0;
  bit read_armed = 1'b0;  // the mailbox was not empty in the cycle before
  int head_serial = -1;  // entry checked at the head in the cycle before
  int directed_park = -1;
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
      park_take_ready <= 1'b0;
    end else begin
      done_ready <= $urandom_range(0, 99) < done_ready_rate;
      mbx_pop <= 1'b0;
      if (take_low_left == 0 && $urandom_range(0, 999) < take_stretch_rate) begin
        take_low_left = $urandom_range(200, 2000);
      end
      if (take_low_left > 0) take_low_left--;
      park_take_ready <= !take_hold && take_low_left == 0 && $urandom_range(
          0, 99
      ) < take_ready_rate;
      park_valid <= 1'b0;
      if (directed_park >= 0) begin
        park_valid <= 1'b1;
        park_slot  <= SX_SLOT_W'(directed_park);
        directed_park = -1;
      end else if ($urandom_range(0, 99) < park_rate) begin
        park_valid <= 1'b1;
        park_slot  <= SX_SLOT_W'(park_target());
      end

      if (!ctl.drain && int'(mbx_count) != mailbox.size() - mailbox_lag) begin
        fail($sformatf("mailbox count %0d, expected %0d", mbx_count, mailbox.size() - mailbox_lag));
      end

      // Read the oldest entry a dword per cycle, then take it
      // A dword comes a cycle after its index and belongs to the entry at the
      // head in the cycle it comes, the first cycle of a new head included.
      // It is zero while the mailbox is empty.
      if (!ctl.drain && mailbox.size() - mailbox_lag == 0) begin
        if (mbx_rd_data !== '0) fail($sformatf("dword %h read from an empty mailbox", mbx_rd_data));
        read_armed = 1'b0;
      end else if (!ctl.drain) begin
        if (int'(mbx_slot) != mailbox[0].slot) begin
          fail($sformatf("mailbox slot %0d, expected %0d", mbx_slot, mailbox[0].slot));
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

  task automatic drive_cycle();
    int candidates[$];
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
        kind = pick_kind();
        lane_entry[l] = gen_entry(kind);
        kind_count[kind]++;
        do
        tag = $urandom_range(0, CFG.fetch_tags - 1);
        while (lane_busy[1-l] && lane_tag[1-l] == tag);
        lane_tag[l] = tag;
        do lane_slot[l] = $urandom_range(0, CFG.slots - 1); while (slot_busy.exists(lane_slot[l]));
        slot_busy[lane_slot[l]] = 1;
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
    directed_park = slot;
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
    foreach (wait_take[i]) begin
      expect_release[wait_take[i]] = 1;
      if (!taken.exists(wait_take[i])) untaken_released++;
    end
    hw_count["released expected"] += expect_release.size();
    ctl.run = 1'b0;
    ctl.drain = 1'b1;
    cycles($urandom_range(1, 10));
    fw_drain_ack = 1'b1;
    drive_cycle();
    fw_drain_ack = 1'b0;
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
    room = Room;
    ctl.drain = 1'b0;
    clear_queues();
    ctl.run = 1'b1;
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
    ctl.run = 1'b0;
    ctl.drain = 1'b1;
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
    ctl.drain = 1'b0;
    clear_queues();
    ctl.run = 1'b1;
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

  task automatic clear_queues();
    ctl.clear = 1'b1;
    drive_cycle();
    ctl.clear = 1'b0;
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

  // SEQUENCE
  initial begin
    rst_n = 1'b0;
    ctl = '0;
    sqe_valid = 1'b0;
    sqe = '0;
    repeat (4) @(negedge clk);
    rst_n   = 1'b1;
    ctl.run = 1'b1;

    fw_drain_ack = 1'b0;
    parked_answer_hang();
    park_limit();
    clear_queues();
    for (int i = 0; i < 20; i++) drain_release();
    for (int i = 0; i < 25; i++) abort_limit();
    for (int i = 0; i < 10; i++) abort_sqid_past();
    parked_idle();
    for (int i = 0; i < 20; i++) abort_drain();
    cq_setup_runs();

    // A round ends in a clear, and a round is shorter on the boot build so
    // that free queue numbers remain for the later checks.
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
      if (label != "answered in the same cycle" && park_count[label] < 50) begin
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
