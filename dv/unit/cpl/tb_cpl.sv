// Completions from three sources into sx_cpl, checked against a model of its slots and CQs.
module tb_cpl;
  import sx_pkg::*;

  localparam sx_cfg_t CFG = SX_CFG;
  localparam int QUEUES = CFG.io_queues + 1;
  localparam int F = CFG.functions;
  localparam int CQS = QUEUES + F - 1;  // every CQ: the admin CQ of each function, then I/O CQs
  localparam int FN_QUEUES = (F > 1) ? CFG.io_queues / F : CFG.io_queues;  // I/O queues per function
  localparam int SLOTS = CFG.slots;
  localparam int STRB = CFG.axi_data_width / 8;
  localparam int ENTRIES = CFG.queue_entries;
  localparam int LATENCY_LIMIT = 10;  // sx_cpl share of the 16-cycle completion-to-CQE target
  localparam int WATCHDOG_CYCLES = 300000;
  localparam int BURST_COMMANDS = 60;
  localparam int BURST_ROUNDS = 4;
  localparam int RANDOM_COMMANDS = 5000;
  localparam int DRAIN_COMMANDS = 24;
  localparam int HELD_COMMANDS = 16;  // held with run low, then drained
  localparam logic [63:0] CQ_REGION = 64'h0000_0010_0000_0000;

  localparam int SRC_FTL = 0;
  localparam int SRC_LOCAL = 1;
  localparam int SRC_ADMIN = 2;

  typedef enum int {
    SLOT_FREE,
    SLOT_ISSUED,
    SLOT_QUEUED,
    SLOT_APPENDED,
    SLOT_POSTED
  } slot_state_e;

  typedef struct {
    int cq;
    int entry;
  } b_owed_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // DUT PORTS
  sx_ctl_t                        ctl;
  sx_fw_cfg_t                     fw_cfg;
  sx_qcfg_t                       admin_cq_cfg;
  logic                           cq_cfg_valid;
  sx_qcfg_t                       cq_cfg;
  logic                           cq_db_valid;
  sx_doorbell_t                   cq_db;
  logic                           slot_info_valid;
  sx_slot_info_t                  slot_info;
  logic                           ftl_cpl_valid;
  logic                           ftl_cpl_ready;
  sx_ftl_cpl_t                    ftl_cpl;
  logic                           local_done_valid;
  logic                           local_done_ready;
  sx_slot_done_t                  local_done;
  logic                           adm_done_valid;
  logic                           adm_done_ready;
  sx_slot_done_t                  adm_done;
  logic                           slot_err_valid;
  sx_slot_err_t                   slot_err;
  logic           [ SX_QID_W-1:0] head_lookup_sqid;
  logic           [  SX_FN_W-1:0] head_lookup_fn;
  logic           [SX_QIDX_W-1:0] head_lookup_head;
  logic                           aw_valid;
  logic                           aw_ready;
  sx_host_ax_t                    aw;
  logic                           w_valid;
  logic                           w_ready;
  sx_host_w_t                     w;
  logic                           b_valid;
  logic           [          1:0] b_resp;
  logic                           credit_valid;
  sx_credit_t                     credit;
  logic                           slot_free_valid;
  logic           [SX_SLOT_W-1:0] slot_free;
  logic           [  SX_FN_W-1:0] slot_free_fn;
  logic                           posted_valid;
  sx_cqe_posted_t                 posted;
  logic                           ev_valid;
  sx_event_t                      ev;
  logic                 [    1:0] ev_lost;
  logic                           ftl_abort_valid;
  sx_ftl_cpl_t                    ftl_abort;
  logic                           idle;

  sx_cpl #(
      .CFG      (CFG),
      .ftl_cpl_t(sx_ftl_cpl_t)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_i             (ctl),
      .fw_cfg_i          (fw_cfg),
      .admin_cq_cfg_i    (admin_cq_cfg),
      .cq_cfg_valid_i    (cq_cfg_valid),
      .cq_cfg_i          (cq_cfg),
      .cq_db_valid_i     (cq_db_valid),
      .cq_db_i           (cq_db),
      .slot_info_valid_i (slot_info_valid),
      .slot_info_i       (slot_info),
      .ftl_cpl_valid_i   (ftl_cpl_valid),
      .ftl_cpl_ready_o   (ftl_cpl_ready),
      .ftl_cpl_i         (ftl_cpl),
      .local_done_valid_i(local_done_valid),
      .local_done_ready_o(local_done_ready),
      .local_done_i      (local_done),
      .adm_done_valid_i  (adm_done_valid),
      .adm_done_ready_o  (adm_done_ready),
      .adm_done_i        (adm_done),
      .slot_err_valid_i  (slot_err_valid),
      .slot_err_i        (slot_err),
      .head_lookup_sqid_o(head_lookup_sqid),
      .head_lookup_fn_o  (head_lookup_fn),
      .head_lookup_head_i(head_lookup_head),
      .aw_valid_o        (aw_valid),
      .aw_ready_i        (aw_ready),
      .aw_o              (aw),
      .w_valid_o         (w_valid),
      .w_ready_i         (w_ready),
      .w_o               (w),
      .b_valid_i         (b_valid),
      .b_resp_i          (b_resp),
      .credit_valid_o    (credit_valid),
      .credit_o          (credit),
      .slot_free_valid_o (slot_free_valid),
      .slot_free_o       (slot_free),
      .slot_free_fn_o    (slot_free_fn),
      .posted_valid_o    (posted_valid),
      .posted_o          (posted),
      .ftl_abort_valid_o (ftl_abort_valid),
      .ftl_abort_o       (ftl_abort),
      .ev_valid_o        (ev_valid),
      .ev_o              (ev),
      .ev_lost_o         (ev_lost),
      .idle_o            (idle)
  );

  // FUNCTIONS
  // Each function owns FN_QUEUES I/O queues from fn_first(f) on. A queue is
  // named by its function and global number, and the model keeps every CQ
  // under a key of its own: the function for an admin CQ, q + F - 1 for I/O
  // CQ q.
  function automatic int fn_first(int f);
    return 1 + f * FN_QUEUES;
  endfunction

  function automatic int owner_of(int q);
    return (q - 1) / FN_QUEUES;
  endfunction

  function automatic int key_of(int f, int qid);
    return (qid == 0) ? f : qid + F - 1;
  endfunction

  // Number the host uses inside its function: 0 for the admin queue
  function automatic int local_of(int qid, int f);
    if (qid == 0) return 0;
    return (qid - int'(fw_cfg.fn[f].sq_base) + 1) & ((1 << SX_QID_W) - 1);
  endfunction

  // SQ HEADS SEEN BY THE CQE
  // Each SQ reports a fixed head, changed between phases while the unit is idle.
  int head_salt = 0;

  function automatic int sq_head_of(int sqid, int f);
    return (sqid * 97 + f * 31 + head_salt) % ENTRIES;
  endfunction

  assign head_lookup_head = SX_QIDX_W'(sq_head_of(int'(head_lookup_sqid), int'(head_lookup_fn)));

  // EXPECTED STATUS
  // A recorded transfer error replaces the status given with the completion.
  // DNR stays clear for Data Transfer Error (0x04), Command Abort Requested
  // (0x07) and Command Aborted due to SQ Deletion (0x08).
  function automatic sx_status_t expected_status(sx_slot_err_e kind, logic [7:0] sc,
                                                 sx_status_t given);
    sx_status_t status;
    status = '0;
    if (kind == SX_SERR_NONE) begin
      return given;
    end
    status.sct = 3'd0;
    if (kind == SX_SERR_DATA) begin
      status.sc  = 8'h04;
      status.dnr = 1'b0;
    end else if (kind == SX_SERR_PRP_OFFSET) begin
      status.sc  = 8'h13;
      status.dnr = 1'b1;
    end else begin
      status.sc  = sc;
      status.dnr = !(sc inside {8'h04, 8'h07, 8'h08});
    end
    return status;
  endfunction

  // Generic codes carried by a code error: the SGL faults, Invalid Field,
  // the aborted transfer answer, and any code firmware may choose
  function automatic logic [7:0] random_code();
    int pick;
    pick = $urandom_range(0, 7);
    case (pick)
      0: return 8'h08;
      1: return 8'h07;
      2: return 8'h04;
      3: return 8'h02;
      4: return 8'h0D;
      5: return 8'h0F;
      6: return 8'h11;
      default: return 8'($urandom);
    endcase
  endfunction

  // MODEL STATE
  // CQ side, by key
  bit cq_exists[CQS];
  int cq_fn[CQS];
  int cq_qid[CQS];
  logic [63:0] cq_base[CQS];
  int cq_size[CQS];  // entries minus one
  int cq_vector[CQS];
  bit cq_ien[CQS];
  int cq_tail[CQS];  // posted entries
  bit cq_phase[CQS];
  int cq_head[CQS];  // released by the host
  int cq_credit[CQS];
  int cq_expect[CQS][$];  // slots in append order

  // slot side
  slot_state_e slot_state[SLOTS];
  int slot_cq[SLOTS];
  int slot_sqid[SLOTS];  // global
  int slot_fn[SLOTS];
  logic [15:0] slot_cid[SLOTS];
  sx_slot_err_e slot_kind[SLOTS];
  logic [7:0] slot_sc[SLOTS];
  sx_status_t slot_status[SLOTS];
  logic [31:0] slot_dw0[SLOTS];
  int slot_source[SLOTS];
  longint slot_due[SLOTS];
  longint slot_info_at[SLOTS];
  int free_pool[$];

  // outputs still owed by the DUT
  int expect_free[$];
  sx_cqe_posted_t expect_posted[$];
  sx_credit_t expect_credit[$];
  sx_event_t expect_event[$];
  sx_ftl_cpl_t expect_abort[$];  // abort answers taken, owed to sx_adm
  b_owed_t b_owed[$];
  longint b_due[$];

  int source_queue[3][$];
  int staged[$];
  sx_doorbell_t forced_doorbell[$];

  // TEST CONTROL
  longint cycle = 0;
  bit issue_enable = 0;
  int issue_limit = 0;
  int issued_count = 0;
  int done_count = 0;
  int burst_cq = -1;  // all commands on one CQ, sources held until released
  bit release_staged = 0;
  int source_rate = 70;  // percent of cycles a waiting source offers
  int host_rate = 100;  // percent of cycles AW and W are ready
  int doorbell_rate = 0;
  int error_rate = 15;
  int b_error_rate = 5;
  bit drain_mode = 0;
  int cqe_count = 0;
  int wrap_count = 0;
  int bad_doorbells = 0;
  int good_doorbells = 0;
  int err_slots = 0;
  int retry_cqes = 0;  // CQEs of code errors with DNR clear
  int b_errors = 0;
  int burst_cycles = 0;
  int post_race_count = 0;
  bit create_doorbell = 0;  // ring a new I/O CQ's head doorbell in the cycle after its create
  int create_doorbell_count = 0;
  int burst_appends = 0;
  int burst_turns = 0;  // CQE writes during bursts, one turn read each
  int error_waits = 0;  // offered cycles without an append, with a transfer error
  int double_waits = 0;  // an append held by an error write and then a turn read
  bit error_wait_last = 0;
  int source_count[3] = '{0, 0, 0};
  int abort_rate = 0;  // percent of FTL offers that are abort answers
  int abort_count = 0;
  bit hold_mode = 0;  // run low without a drain
  int fn_drain = -1;  // function draining alone
  int fn_hold = -1;  // function with posting stopped, no drain
  int fn_no_issue = -1;  // function that gets no new commands
  int fn_held_others = 0;
  int fn_started_cq = -1;  // its CQE offered before the drain, which still goes out
  int fn_drops = 0;
  int fn_other_cqes = 0;
  int admin_fns_seen[F];
  int vf_io_cqes = 0;

  // latency probe
  int probe_slot = -1;
  longint probe_offer = -1;
  longint probe_aw = -1;

  // CQE capture
  bit got_aw = 0;
  bit got_w = 0;
  sx_host_ax_t held_aw;
  sx_host_w_t held_w;

  // HELPERS
  function automatic int ring_distance(int from, int to, int entries);
    return (to - from + entries) % entries;
  endfunction

  function automatic void fail(string message);
    $error("cycle %0d: %s", cycle, message);
    $fatal(1, "TEST FAILED");
  endfunction

  function automatic void create_cq(int q, int size, int vector, bit ien);
    cq_exists[q] = 1;
    cq_fn[q] = (q < F) ? q : owner_of(q - F + 1);
    cq_qid[q] = (q < F) ? 0 : q - F + 1;
    cq_base[q] = CQ_REGION + 64'(q) * 64'h10_0000;
    cq_size[q] = size;
    cq_vector[q] = vector;
    cq_ien[q] = ien;
    cq_tail[q] = 0;
    cq_phase[q] = 1;
    cq_head[q] = 0;
    cq_credit[q] = size;
  endfunction

  function automatic sx_qcfg_t qcfg(int q);
    sx_qcfg_t config_word;
    config_word = '0;
    config_word.fn = SX_FN_W'(cq_fn[q]);
    config_word.qid = SX_QID_W'(cq_qid[q]);
    config_word.create = 1'b1;
    config_word.base = cq_base[q][SX_HADDR_W-1:12];
    config_word.size = SX_QIDX_W'(cq_size[q]);
    config_word.vector = SX_VEC_W'(cq_vector[q]);
    config_word.ien = cq_ien[q];
    return config_word;
  endfunction

  // CQ whose ring holds an address, -1 for none
  function automatic int cq_at(logic [63:0] addr);
    logic [63:0] line;
    line = addr & ~64'(STRB - 1);
    for (int q = 0; q < CQS; q++) begin
      if (cq_exists[q] && line >= (cq_base[q] & ~64'(STRB - 1)) &&
          line < cq_base[q] + 64'((longint'(cq_size[q]) + 1) * 16)) begin
        return q;
      end
    end
    return 0;
  endfunction

  // CQE CHECK
  // Called once both the AW and the W beat of a CQE have been taken.
  function automatic void check_cqe(sx_host_ax_t address_beat, sx_host_w_t data_beat);
    int offset;
    logic [63:0] addr;
    logic [127:0] cqe;
    logic [STRB-1:0] strobe_expected;
    int cq;
    int slot;
    sx_status_t status;

    if (address_beat.id != SX_ID_WRITE || address_beat.len != 0 || address_beat.size != 3'($clog2(
            STRB
        )) || address_beat.burst != 2'b01) begin
      fail($sformatf(
           "CQE AW fields id %0d len %0d size %0d burst %0d",
           address_beat.id,
           address_beat.len,
           address_beat.size,
           address_beat.burst
           ));
    end
    if (address_beat.addr % 16 != 0) fail($sformatf("CQE AW address %h not on an entry", address_beat.addr));
    if (address_beat.user != SX_FN_W'(cq_fn[cq_at(address_beat.addr)])) begin
      fail($sformatf("CQE AW user %0d, CQ of function %0d", address_beat.user,
                     cq_fn[cq_at(address_beat.addr)]));
    end
    if (!data_beat.last) fail("CQE W beat without last");

    offset = -1;
    for (int lane = 0; lane < STRB; lane++) begin
      if (data_beat.strb[lane] && offset < 0) offset = lane;
    end
    if (offset < 0 || offset % 16 != 0) fail($sformatf("CQE strobe %h", data_beat.strb));
    strobe_expected = '0;
    for (int lane = 0; lane < 16; lane++) strobe_expected[offset+lane] = 1'b1;
    if (data_beat.strb != strobe_expected) fail($sformatf("CQE strobe %h", data_beat.strb));
    if (64'(offset) != address_beat.addr % 64'(STRB))
      fail($sformatf("CQE AW address %h with strobes from lane %0d", address_beat.addr, offset));

    addr = address_beat.addr;
    cqe  = data_beat.data[offset*8+:128];

    cq   = -1;
    for (int q = 0; q < CQS; q++) begin
      if (cq_exists[q] && addr >= cq_base[q] && addr < cq_base[q] + 64'((longint'(cq_size[q]) + 1) * 16)) begin
        cq = q;
      end
    end
    if (cq < 0) fail($sformatf("CQE at %h outside every CQ", addr));
    if (cq_expect[cq].size() == 0) fail($sformatf("CQE on CQ %0d with nothing completed", cq));
    if (cq_fn[cq] == fn_hold) fail($sformatf("CQE on CQ %0d of a function with posting stopped", cq));
    if (fn_hold >= 0) fn_held_others++;
    if (fn_drain >= 0 && cq_fn[cq] == fn_drain) begin
      if (fn_started_cq != cq) fail($sformatf("CQE on CQ %0d of a draining function", cq));
      fn_started_cq = -1;
    end else if (fn_drain >= 0) begin
      fn_other_cqes++;
    end
    if (cq < F) admin_fns_seen[cq]++;
    if (cq >= F && cq_fn[cq] != 0) vf_io_cqes++;
    if (addr != cq_base[cq] + 64'(cq_tail[cq] * 16)) begin
      fail($sformatf(
           "CQE on CQ %0d at entry %0d, expected %0d",
           cq,
           int'((addr - cq_base[cq]) / 16),
           cq_tail[cq]
           ));
    end
    if (ring_distance(cq_head[cq], cq_tail[cq] + 1, cq_size[cq] + 1) == 0) begin
      fail($sformatf("CQE written into unreleased entry %0d of CQ %0d", cq_tail[cq], cq));
    end

    slot   = cq_expect[cq].pop_front();
    status = expected_status(slot_kind[slot], slot_sc[slot], slot_status[slot]);
    if (slot_kind[slot] == SX_SERR_CODE && !status.dnr) retry_cqes++;
    if (cqe[31:0] != slot_dw0[slot]) fail($sformatf("slot %0d DW0 %h", slot, cqe[31:0]));
    if (cqe[63:32] != 32'h0) fail($sformatf("slot %0d DW1 %h", slot, cqe[63:32]));
    if (cqe[79:64] != 16'(sq_head_of(slot_sqid[slot], slot_fn[slot]))) begin
      fail($sformatf("slot %0d SQ head %0d, expected %0d", slot, cqe[79:64],
                     sq_head_of(slot_sqid[slot], slot_fn[slot])));
    end
    if (cqe[95:80] != 16'(local_of(slot_sqid[slot], slot_fn[slot]))) begin
      fail($sformatf("slot %0d SQID %0d, expected %0d (global %0d of function %0d)", slot,
                     cqe[95:80], local_of(slot_sqid[slot], slot_fn[slot]), slot_sqid[slot],
                     slot_fn[slot]));
    end
    if (cqe[111:96] != slot_cid[slot]) begin
      fail($sformatf("slot %0d CID %h, expected %h", slot, cqe[111:96], slot_cid[slot]));
    end
    if (cqe[112] != cq_phase[cq])
      fail($sformatf("slot %0d phase %0b on CQ %0d", slot, cqe[112], cq));
    if (cqe[127:113] != status) begin
      fail($sformatf("slot %0d status %h, expected %h", slot, cqe[127:113], status));
    end

    b_owed.push_back('{cq: cq, entry: cq_tail[cq]});
    b_due.push_back(cycle + longint'($urandom_range(1, 40)));
    expect_free.push_back(slot);
    expect_posted.push_back('{fn: SX_FN_W'(cq_fn[cq]), cqid: SX_QID_W'(cq_qid[cq]),
                            vector: SX_VEC_W'(cq_vector[cq]), ien: cq_ien[cq]});
    slot_state[slot] = SLOT_POSTED;
    cqe_count++;

    if (cq_tail[cq] == cq_size[cq]) begin
      cq_tail[cq]  = 0;
      cq_phase[cq] = !cq_phase[cq];
      wrap_count++;
    end else begin
      cq_tail[cq]++;
    end
  endfunction

  // DOORBELL CHECK
  // The head is judged against the entries posted before the doorbell cycle.
  function automatic sx_event_t doorbell_event(sx_doorbell_t db, bit detail);
    return '{
        fn: db.fn,
        code: SX_EV_CQ_DOORBELL,
        detail: detail,
        qid: SX_QID_W'(local_of(int'(db.qid), int'(db.fn))),
        info: db.value
    };
  endfunction

  function automatic void check_doorbell(sx_doorbell_t db);
    int q;
    int entries;
    int released;
    q = (int'(db.qid) < QUEUES) ? key_of(int'(db.fn), int'(db.qid)) : CQS;
    if (q >= CQS || !cq_exists[q]) begin
      expect_event.push_back(doorbell_event(db, 1'b0));
      bad_doorbells++;
      return;
    end
    entries  = cq_size[q] + 1;
    released = ring_distance(cq_head[q], int'(db.value), entries);
    if (int'(db.value) >= entries || released > ring_distance(
            cq_head[q], cq_tail[q], entries
        )) begin
      expect_event.push_back(doorbell_event(db, 1'b1));
      bad_doorbells++;
      return;
    end
    good_doorbells++;
    cq_head[q] = int'(db.value);
    cq_credit[q] += released;
    if (released != 0) begin
      expect_credit.push_back('{fn: db.fn, cqid: db.qid, count: (SX_QIDX_W + 1)'(released)});
    end
  endfunction

  function automatic sx_doorbell_t pick_doorbell();
    sx_doorbell_t db;
    int q;
    int entries;
    int posted_count;
    int choice;
    q = $urandom_range(0, CQS - 1);
    for (int tries = 0; tries < 8 && (!cq_exists[q] || cq_fn[q] == fn_drain); tries++) begin
      q = $urandom_range(0, CQS - 1);
    end
    db.fn    = SX_FN_W'(cq_fn[q]);
    db.qid   = SX_QID_W'(cq_qid[q]);
    db.value = 16'($urandom_range(0, 15));
    choice   = $urandom_range(0, 99);
    if (!cq_exists[q] || cq_fn[q] == fn_drain || choice < 4) begin
      db.qid = SX_QID_W'($urandom_range(0, (1 << SX_QID_W) - 1));
      db.fn  = SX_FN_W'($urandom_range(0, F - 1));
      if (key_of(int'(db.fn), int'(db.qid)) < CQS && cq_fn[key_of(int'(db.fn), int'(db.qid))] ==
          fn_drain) begin
        db.qid = SX_QID_W'(QUEUES);
      end
      return db;
    end
    entries = cq_size[q] + 1;
    posted_count = ring_distance(cq_head[q], cq_tail[q], entries);
    if (choice < 70) begin
      db.value = 16'((cq_head[q] + posted_count) % entries);
    end else if (choice < 85) begin
      db.value = 16'((cq_head[q] + $urandom_range(0, posted_count)) % entries);
    end else if (choice < 92) begin
      db.value = 16'(entries + $urandom_range(0, 3));
    end else if (choice < 96) begin
      db.value = 16'((cq_tail[q] + 1 + $urandom_range(0, 2)) % entries);
    end else begin
      db.value = 16'hFFFF;
    end
    return db;
  endfunction

  // STIMULUS AND CHECKS
  sx_ftl_cpl_t   ftl_next;
  sx_slot_done_t done_next;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // doorbell presented this cycle
      if (cq_db_valid) check_doorbell(cq_db);

      // appends
      for (int s = 0; s < 3; s++) begin
        logic offered;
        logic taken;
        int   slot;
        offered = (s == SRC_FTL) ? ftl_cpl_valid : (s == SRC_LOCAL) ? local_done_valid : adm_done_valid;
        taken = offered && ((s == SRC_FTL) ? ftl_cpl_ready : (s == SRC_LOCAL) ?
            local_done_ready : adm_done_ready);
        if (offered && source_queue[s].size() != 0 && source_queue[s][0] == probe_slot &&
            probe_offer < 0) begin
          probe_offer = cycle;
        end
        if (taken && s == SRC_FTL && ftl_cpl.kind == SX_CPL_ABORT) begin
          expect_abort.push_back(ftl_cpl);
          abort_count++;
          taken = 0;
        end
        if (taken) begin
          slot = source_queue[s].pop_front();
          if (slot_state[slot] != SLOT_QUEUED) fail($sformatf("slot %0d appended twice", slot));
          slot_state[slot] = SLOT_APPENDED;
          cq_expect[slot_cq[slot]].push_back(slot);
          source_count[s]++;
        end
      end
      if (burst_cq >= 0 && (ftl_cpl_valid || local_done_valid || adm_done_valid)) begin
        burst_cycles++;
        if ((ftl_cpl_valid && ftl_cpl_ready) || (local_done_valid && local_done_ready) ||
            (adm_done_valid && adm_done_ready)) begin
          burst_appends++;
        end
      end
      if (burst_cq >= 0 && w_valid && w_ready) burst_turns++;
      if (slot_err_valid && (ftl_cpl_valid || local_done_valid || adm_done_valid) &&
          !ftl_cpl_ready && !local_done_ready && !adm_done_ready) begin
        error_waits++;
      end
      if (error_wait_last && u_dut.turn_read && (ftl_cpl_valid || local_done_valid || adm_done_valid) &&
          !ftl_cpl_ready && !local_done_ready && !adm_done_ready) begin
        double_waits++;
      end
      error_wait_last = slot_err_valid && (ftl_cpl_valid || local_done_valid || adm_done_valid) &&
          !ftl_cpl_ready && !local_done_ready && !adm_done_ready;
      if ((32'(ftl_cpl_ready) + 32'(local_done_ready) + 32'(adm_done_ready)) > 1) begin
        fail("more than one append in a cycle");
      end

      // CQE writes
      if (aw_valid && probe_aw < 0 && probe_offer >= 0) probe_aw = cycle;
      if (drain_mode && (aw_valid || w_valid)) fail("CQE write offered during a drain");
      if (aw_valid && aw_ready) begin
        if (got_aw) fail("second AW before the W of the first CQE");
        got_aw  = 1;
        held_aw = aw;
      end
      if (w_valid && w_ready) begin
        if (got_w) fail("second W before the AW of the first CQE");
        got_w  = 1;
        held_w = w;
      end
      if (got_aw && got_w) begin
        check_cqe(held_aw, held_w);
        got_aw = 0;
        got_w  = 0;
      end

      // returned slots and posts
      if (slot_free_valid) begin
        int slot;
        slot = int'(slot_free);
        if (slot_fn[slot] == fn_hold) fail($sformatf("slot %0d of a held function freed", slot));
        if (int'(slot_free_fn) != slot_fn[slot]) begin
          fail($sformatf("slot %0d freed with function %0d, expected %0d", slot, slot_free_fn,
                         slot_fn[slot]));
        end
        if (drain_mode || (fn_drain == slot_fn[slot] &&
                           (expect_free.size() == 0 || expect_free[0] != slot))) begin
          if (slot_state[slot] != SLOT_APPENDED)
            fail($sformatf("drained slot %0d not pending", slot));
          if (cq_expect[slot_cq[slot]][0] != slot)
            fail($sformatf("slot %0d drained out of order", slot));
          void'(cq_expect[slot_cq[slot]].pop_front());
          if (!drain_mode) fn_drops++;
        end else begin
          if (expect_free.size() == 0) fail($sformatf("slot %0d freed without a CQE", slot));
          if (expect_free[0] != slot) begin
            fail($sformatf("slot %0d freed, expected %0d", slot, expect_free[0]));
          end
          void'(expect_free.pop_front());
        end
        slot_state[slot] = SLOT_FREE;
        free_pool.push_back(slot);
        done_count++;
      end
      if (posted_valid) begin
        if (expect_posted.size() == 0 || posted != expect_posted[0]) begin
          fail($sformatf("posted fn %0d cq %0d vector %0d ien %0b unexpected", posted.fn,
                         posted.cqid, posted.vector, posted.ien));
        end
        void'(expect_posted.pop_front());
      end
      if (credit_valid) begin
        if (expect_credit.size() == 0 || credit != expect_credit[0]) begin
          fail($sformatf("credit fn %0d cq %0d count %0d unexpected", credit.fn, credit.cqid,
                         credit.count));
        end
        void'(expect_credit.pop_front());
      end
      if (ev_valid) begin
        int found;
        found = -1;
        foreach (expect_event[i]) begin
          if (found < 0 && expect_event[i] == ev) found = i;
        end
        if (found < 0) begin
          fail($sformatf("event fn %0d code %0d detail %0d qid %0d info %h unexpected", ev.fn,
                         ev.code, ev.detail, ev.qid, ev.info));
        end
        expect_event.delete(found);
      end
      if (ev_lost != 0) fail($sformatf("%0d events lost", ev_lost));

      // abort answers leave for sx_adm in the order taken
      if (ftl_abort_valid) begin
        if (expect_abort.size() == 0 || ftl_abort != expect_abort[0]) begin
          fail($sformatf("abort answer slot %0d found %0d unexpected", ftl_abort.slot,
                         ftl_abort.found));
        end
        void'(expect_abort.pop_front());
      end

      // run low without a drain: nothing leaves
      if (hold_mode && (aw_valid || w_valid || slot_free_valid || posted_valid)) begin
        fail("CQE offered or slot freed while posting is stopped");
      end

      // B responses
      b_valid <= 1'b0;
      b_resp  <= 2'b00;
      if (b_owed.size() != 0 && b_due[0] <= cycle && !b_valid) begin
        b_owed_t owed;
        owed = b_owed.pop_front();
        void'(b_due.pop_front());
        b_valid <= 1'b1;
        if ($urandom_range(0, 99) < b_error_rate) begin
          b_resp <= 2'b10;
          b_errors++;
          expect_event.push_back('{
              fn: SX_FN_W'(cq_fn[owed.cq]),
              code: SX_EV_CQE_WRITE,
              detail: 1'b0,
              qid: SX_QID_W'(cq_qid[owed.cq]),
              info: 16'(owed.entry)
          });
        end
      end

      // host readiness
      aw_ready <= ($urandom_range(0, 99) < host_rate);
      w_ready <= ($urandom_range(0, 99) < host_rate);

      // new commands
      slot_info_valid <= 1'b0;
      if (issue_enable && issued_count < issue_limit && free_pool.size() != 0) begin
        int q;
        q = (burst_cq >= 0) ? burst_cq : $urandom_range(0, CQS - 1);
        for (
            int tries = 0;
            tries < 4 && (!cq_exists[q] || cq_credit[q] == 0) && burst_cq < 0;
            tries++
        ) begin
          q = $urandom_range(0, CQS - 1);
        end
        if (cq_exists[q] && cq_credit[q] > 0 && cq_fn[q] != fn_no_issue &&
            (burst_cq >= 0 || $urandom_range(0, 99) < 60)) begin
          int slot;
          int pick;
          pick = $urandom_range(0, free_pool.size() - 1);
          foreach (free_pool[i]) begin
            if (free_pool[i] == probe_slot) pick = i;
          end
          slot = free_pool[pick];
          free_pool.delete(pick);
          cq_credit[q]--;
          slot_state[slot] = SLOT_ISSUED;
          slot_cq[slot] = q;
          slot_fn[slot] = cq_fn[q];
          // The admin SQ or an I/O SQ of the CQ's function
          slot_sqid[slot] = ($urandom_range(0, 3) == 0) ? 0 :
              fn_first(cq_fn[q]) + $urandom_range(0, FN_QUEUES - 1);
          slot_cid[slot] = 16'($urandom);
          slot_kind[slot] = SX_SERR_NONE;
          slot_sc[slot] = '0;
          slot_status[slot] = sx_status_t'($urandom);
          slot_source[slot] = (slot == probe_slot) ? SRC_FTL : $urandom_range(0, 2);
          slot_dw0[slot] = (slot_source[slot] == SRC_FTL) ? 32'h0 : $urandom;
          slot_due[slot] = cycle + 1 + longint'($urandom_range(0, (burst_cq >= 0) ? 0 : 30));
          slot_info_at[slot] = cycle;
          slot_info_valid <= 1'b1;
          slot_info <= '{
              slot: SX_SLOT_W'(slot),
              cid: slot_cid[slot],
              fn: SX_FN_W'(slot_fn[slot]),
              sqid: SX_QID_W'(slot_sqid[slot]),
              cqid: SX_QID_W'(cq_qid[q])
          };
          issued_count++;
        end
      end

      // transfer errors and completions of issued slots
      slot_err_valid <= 1'b0;
      begin
        bit err_used;
        err_used = 0;
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (slot_state[slot] == SLOT_ISSUED && cycle > slot_info_at[slot]) begin
            if (!err_used && $urandom_range(0, 999) < error_rate) begin
              sx_slot_err_e kind;
              logic [7:0] code;
              kind = sx_slot_err_e'($urandom_range(1, 3));
              code = random_code();
              slot_err_valid <= 1'b1;
              slot_err <= '{slot: SX_SLOT_W'(slot), kind: kind, sc: code};
              if (slot_kind[slot] == SX_SERR_NONE) begin
                slot_kind[slot] = kind;
                slot_sc[slot]   = code;
                err_slots++;
              end
              err_used = 1;
            end else if (cycle >= slot_due[slot]) begin
              slot_state[slot] = SLOT_QUEUED;
              if (burst_cq >= 0) staged.push_back(slot);
              else source_queue[slot_source[slot]].push_back(slot);
            end
          end
        end
      end
      if (release_staged) begin
        for (int i = 0; i < staged.size(); i++) begin
          slot_source[staged[i]] = i % 3;
          if (i % 3 == SRC_FTL) slot_dw0[staged[i]] = 32'h0;
          source_queue[i%3].push_back(staged[i]);
        end
        staged.delete();
        release_staged = 0;
      end

      // source offers, held until taken
      for (int s = 0; s < 3; s++) begin
        logic offered;
        logic taken;
        logic offer_next;
        int   slot;
        offered = (s == SRC_FTL) ? ftl_cpl_valid : (s == SRC_LOCAL) ? local_done_valid : adm_done_valid;
        taken = offered && ((s == SRC_FTL) ? ftl_cpl_ready : (s == SRC_LOCAL) ?
            local_done_ready : adm_done_ready);
        if (offered && !taken) continue;
        offer_next = source_queue[s].size() != 0 &&
            (burst_cq >= 0 || $urandom_range(0, 99) < source_rate);
        slot = offer_next ? source_queue[s][0] : 0;
        ftl_next = '{
            kind: SX_CPL_SLOT,
            slot: SX_SLOT_W'(slot),
            status: slot_status[slot],
            found: 1'b0
        };
        done_next = '{slot: SX_SLOT_W'(slot), status: slot_status[slot], dw0: slot_dw0[slot]};
        if (s == SRC_FTL && $urandom_range(0, 99) < abort_rate) begin
          ftl_next = '{
              kind: SX_CPL_ABORT,
              slot: SX_SLOT_W'($urandom_range(0, SLOTS - 1)),
              status: sx_status_t'($urandom),
              found: 1'($urandom_range(0, 1))
          };
          offer_next = 1'b1;
        end
        if (s == SRC_FTL) begin
          ftl_cpl_valid <= offer_next;
          ftl_cpl <= ftl_next;
        end else if (s == SRC_LOCAL) begin
          local_done_valid <= offer_next;
          local_done <= done_next;
        end else begin
          adm_done_valid <= offer_next;
          adm_done <= done_next;
        end
      end

      // head doorbells
      cq_db_valid <= 1'b0;
      if (create_doorbell && cq_cfg_valid && cq_cfg.create && cq_cfg.qid != '0 && !cq_db_valid) begin
        cq_db_valid <= 1'b1;
        cq_db <= '{fn: cq_cfg.fn, qid: cq_cfg.qid, value: 16'd0};
        create_doorbell_count++;
      end else if (forced_doorbell.size() != 0 && !cq_db_valid) begin
        cq_db_valid <= 1'b1;
        cq_db <= forced_doorbell.pop_front();
      end else if (aw_valid && w_valid && !aw_ready && !w_ready && !cq_db_valid &&
                   doorbell_rate != 0 && $urandom_range(
              0, 99
          ) < 30) begin
        // Take a waiting CQE next cycle and ring its CQ's head doorbell in the
        // same cycle, naming either the entry being posted or the old tail.
        int q;
        q = -1;
        for (int c = 0; c < CQS; c++) begin
          if (cq_exists[c] && aw.addr >= cq_base[c] &&
              aw.addr < cq_base[c] + 64'((longint'(cq_size[c]) + 1) * 16)) begin
            q = c;
          end
        end
        if (q >= 0 && cq_fn[q] != fn_drain) begin
          aw_ready <= 1'b1;
          w_ready <= 1'b1;
          cq_db_valid <= 1'b1;
          cq_db <= '{
              fn: SX_FN_W'(cq_fn[q]),
              qid: SX_QID_W'(cq_qid[q]),
              value: 16'((cq_tail[q] + $urandom_range(0, 1)) % (cq_size[q] + 1))
          };
          post_race_count++;
        end
      end else if ($urandom_range(0, 99) < doorbell_rate && !cq_db_valid) begin
        cq_db_valid <= 1'b1;
        cq_db <= pick_doorbell();
      end

      if (cycle > longint'(WATCHDOG_CYCLES)) fail("watchdog: test did not finish");
    end
  end

  // PIPELINE CASES REACHED
  // Counted from the list internals for the report only. The checks above do
  // not depend on them.
  int restart_count = 0;
  int overlap_count = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_list.append_valid_i && u_dut.u_list.pop_empties &&
        u_dut.u_list.pop_cq_q == u_dut.u_list.append_cq_i) begin
      restart_count++;
    end
    if (rst_n && u_dut.u_list.link_read && u_dut.u_list.link_write) overlap_count++;
  end

  // PHASES
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_done(string phase);
    while (done_count != issued_count || free_pool.size() != SLOTS || !idle ||
           forced_doorbell.size() != 0 ||
           expect_credit.size() != 0 || expect_event.size() != 0 || b_owed.size() != 0 ||
           expect_abort.size() != 0 || ftl_cpl_valid ||
           cq_db_valid || b_valid) begin
      @(posedge clk);
    end
    wait_cycles(4);
    if (!idle) fail($sformatf("%s: unit not idle at the end", phase));
    for (int q = 0; q < CQS; q++) begin
      if (cq_expect[q].size() != 0) fail($sformatf("%s: CQ %0d still owes CQEs", phase, q));
    end
  endtask

  task automatic release_all_heads();
    // Valid head doorbells releasing every posted entry, one CQ at a time.
    doorbell_rate = 0;
    wait_cycles(2);
    for (int q = 0; q < CQS; q++) begin
      if (cq_exists[q] && cq_fn[q] != fn_drain && cq_head[q] != cq_tail[q]) begin
        forced_doorbell.push_back('{fn: SX_FN_W'(cq_fn[q]), qid: SX_QID_W'(cq_qid[q]),
                                  value: 16'(cq_tail[q])});
      end
    end
    while (forced_doorbell.size() != 0) @(posedge clk);
  endtask

  initial begin
    sx_qcfg_t admin;
    int latency;
    int total_commands;

    // Reset is asserted with an edge, as at power-on.
    #1 rst_n = 1'b0;
    ctl = '0;
    fw_cfg = '0;
    for (int f = 0; f < F; f++) begin
      fw_cfg.fn[f].sq_base = SX_QID_W'(fn_first(f));
      fw_cfg.fn[f].sq_count = SX_QCNT_W'(FN_QUEUES);
      // The admin CQ of f uses the first of its nine vectors, f * 9.
      fw_cfg.fn[f].vec_base = SX_VEC_W'(f * 9);
      fw_cfg.fn[f].vec_count = SX_VCNT_W'(9);
    end
    for (int f = 0; f < F; f++) admin_fns_seen[f] = 0;
    cq_cfg_valid = 1'b0;
    cq_cfg = '0;
    cq_db_valid = 1'b0;
    cq_db = '0;
    slot_info_valid = 1'b0;
    slot_info = '0;
    ftl_cpl_valid = 1'b0;
    ftl_cpl = '0;
    local_done_valid = 1'b0;
    local_done = '0;
    adm_done_valid = 1'b0;
    adm_done = '0;
    slot_err_valid = 1'b0;
    slot_err = '0;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    b_valid = 1'b0;
    b_resp = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_state[s] = SLOT_FREE;
      free_pool.push_back(s);
    end

    // Admin CQ of 8 entries, vector 0, for the PF
    create_cq(0, 7, 0, 1);
    admin_cq_cfg  = qcfg(0);

    // Completions arriving during reset must wait.
    ftl_cpl_valid = 1'b1;
    repeat (4) @(posedge clk);
    if (ftl_cpl_ready || aw_valid || w_valid) fail("handshake offered in reset");
    ftl_cpl_valid = 1'b0;
    rst_n <= 1'b1;
    wait_cycles(3);

    ctl.run   <= '1;
    ctl.start <= 1;
    @(posedge clk);
    ctl.start <= '0;

    // The admin CQs of the other functions, one start a cycle
    for (int f = 1; f < F; f++) begin
      create_cq(f, $urandom_range(3, 15), f * 9, 1'b1);
      admin_cq_cfg <= qcfg(f);
      ctl.start <= '0;
      ctl.start[f] <= 1'b1;
      @(posedge clk);
    end
    ctl.start <= '0;

    // I/O CQs: CQ 1 takes the bursts, the rest get small rings to wrap often.
    for (int q = 1; q < QUEUES; q++) begin
      create_cq(key_of(owner_of(q), q), (q == 1) ? 63 : $urandom_range(1, 24),
                $urandom_range(0, CFG.msix_vectors - 1), 1'($urandom_range(0, 1)));
      cq_cfg_valid <= 1'b1;
      cq_cfg <= qcfg(key_of(owner_of(q), q));
      @(posedge clk);
    end
    cq_cfg_valid <= 1'b0;
    wait_cycles(2);

    // DR-02: three sources offering every cycle, all on CQ 1
    host_rate  = 100;
    error_rate = 5;
    for (int round = 0; round < BURST_ROUNDS; round++) begin
      doorbell_rate = 0;
      burst_cq = key_of(0, 1);
      issue_limit = issued_count + BURST_COMMANDS;
      issue_enable = 1;
      while (issued_count < issue_limit) @(posedge clk);
      issue_enable = 0;
      while (staged.size() != BURST_COMMANDS) @(posedge clk);
      host_rate = (round < 2) ? 100 : 50;
      release_staged = 1;
      while (source_queue[0].size() + source_queue[1].size() + source_queue[2].size() != 0 ||
             release_staged) begin
        @(posedge clk);
      end
      burst_cq = -1;
      while (done_count != issued_count) @(posedge clk);
      release_all_heads();
      wait_done("burst");
    end
    // An append waits only for a turn read or a transfer error write. Each CQE
    // written has one turn read, a round can end with one more in flight, and
    // no transfer error arrives while a burst is released.
    if (burst_cycles - burst_appends > burst_turns + BURST_ROUNDS) begin
      fail($sformatf("burst appended in %0d of %0d offered cycles with %0d CQE writes",
                     burst_appends, burst_cycles, burst_turns));
    end
    $display("burst: %0d rounds of %0d completions on CQ 1, %0d appends in %0d offered cycles",
             BURST_ROUNDS, BURST_COMMANDS, burst_appends, burst_cycles);

    // Random completions over every CQ with backpressure and doorbells
    head_salt = 1234;
    host_rate = 60;
    doorbell_rate = 25;
    error_rate = 15;
    b_error_rate = 20;
    abort_rate = 5;
    issue_limit = issued_count + RANDOM_COMMANDS;
    issue_enable = 1;
    while (issued_count < issue_limit) @(posedge clk);
    issue_enable = 0;
    abort_rate = 0;
    while (done_count != issued_count) @(posedge clk);
    release_all_heads();
    wait_done("random");
    b_error_rate = 5;
    $display("random: %0d commands, sources %0d/%0d/%0d, %0d wraps, %0d error slots",
             RANDOM_COMMANDS, source_count[0], source_count[1], source_count[2], wrap_count,
             err_slots);
    $display("doorbells: %0d valid, %0d invalid, %0d in the cycle of a post to their CQ",
             good_doorbells, bad_doorbells, post_race_count);
    $display("CQE write errors: %0d, abort answers routed: %0d", b_errors, abort_count);

    // Back-to-back CQE write errors meeting invalid doorbells: every one is
    // reported
    begin
      int errors_before;
      errors_before = b_errors;
      b_error_rate = 100;
      doorbell_rate = 60;
      host_rate = 100;
      issue_limit = issued_count + 200;
      issue_enable = 1;
      while (issued_count < issue_limit) @(posedge clk);
      issue_enable = 0;
      while (done_count != issued_count) @(posedge clk);
      release_all_heads();
      wait_done("error burst");
      b_error_rate = 5;
      $display("error burst: %0d CQE write errors reported with %0d invalid doorbells",
               b_errors - errors_before, bad_doorbells);
    end

    // Run low without a drain: completions wait in their lists, nothing is
    // posted or dropped, and all of them go out once run is back
    begin
      int done_before;
      doorbell_rate = 0;
      ctl.run <= '0;
      @(posedge clk);
      hold_mode = 1;
      done_before = done_count;
      issue_limit = issued_count + 48;
      issue_enable = 1;
      while (issued_count < issue_limit) @(posedge clk);
      issue_enable = 0;
      while (source_queue[0].size() + source_queue[1].size() + source_queue[2].size() != 0 ||
             ftl_cpl_valid || local_done_valid || adm_done_valid) begin
        @(posedge clk);
      end
      wait_cycles(200);
      if (done_count != done_before) fail("slots freed while posting was stopped");
      if (idle) fail("unit idle with completions waiting");
      hold_mode = 0;
      ctl.run <= '1;
      while (done_count != issued_count) @(posedge clk);
      release_all_heads();
      wait_done("run low");
      $display("run low: 48 completions held, then posted");
    end

    // Delete CQ 2: its doorbells are then for a missing queue, and a new CQ 2
    // starts at entry 0 with phase 1 and its new vector
    begin
      sx_qcfg_t delete_word;
      int key;
      key = key_of(owner_of(2), 2);
      delete_word = '0;
      delete_word.fn = SX_FN_W'(owner_of(2));
      delete_word.qid = SX_QID_W'(2);
      cq_cfg_valid <= 1'b1;
      cq_cfg <= delete_word;
      @(posedge clk);
      cq_cfg_valid <= 1'b0;
      cq_exists[key] = 0;
      @(posedge clk);
      forced_doorbell.push_back('{fn: SX_FN_W'(owner_of(2)), qid: SX_QID_W'(2), value: 16'd0});
      wait_done("CQ delete");
      create_cq(key, 5, (cq_vector[key] + 1) % CFG.msix_vectors, 1'b1);
      create_doorbell = 1;
      cq_cfg_valid <= 1'b1;
      cq_cfg <= qcfg(key);
      @(posedge clk);
      cq_cfg_valid <= 1'b0;
      @(posedge clk);
      create_doorbell = 0;
      burst_cq = -1;
      doorbell_rate = 25;
      issue_limit = issued_count + 300;
      issue_enable = 1;
      while (issued_count < issue_limit) @(posedge clk);
      issue_enable = 0;
      while (done_count != issued_count) @(posedge clk);
      release_all_heads();
      wait_done("after CQ delete");
      $display("CQ delete: doorbell reported as a missing queue, CQ 2 created again");
    end

    // Posting of one function stops without a drain, as after its shutdown:
    // its completions wait on their lists and every other function goes on
    if (F > 1) begin
      int busy_slots;
      fn_no_issue = $urandom_range(1, F - 1);
      doorbell_rate = 15;
      host_rate = 70;
      issue_limit = issued_count + 3000;
      issue_enable = 1;
      do begin
        @(posedge clk);
        busy_slots = 0;
        for (int t = 0; t < SLOTS; t++) begin
          if (slot_state[t] != SLOT_FREE && slot_fn[t] == fn_no_issue) busy_slots++;
        end
      end while (busy_slots != 0);
      @(negedge clk);
      ctl.run[fn_no_issue] = 1'b0;
      fn_hold = fn_no_issue;
      fn_no_issue = -1;
      while (issued_count < issue_limit - 1000) @(posedge clk);
      // Stop the others too and check that nothing of the held function moves
      fn_no_issue = fn_hold;
      while (issued_count < issue_limit) @(posedge clk);
      issue_enable = 0;
      wait_cycles(300);
      if (fn_held_others == 0) fail("no CQE of another function while one was held");
      @(negedge clk);
      $display("function %0d held: %0d CQEs of other functions meanwhile", fn_hold, fn_held_others);
      ctl.run[fn_hold] = 1'b1;
      fn_hold = -1;
      fn_no_issue = -1;
      while (done_count != issued_count) @(posedge clk);
      release_all_heads();
      wait_done("function hold");
    end

    // One function drains while the others post. Its CQEs are dropped and
    // their slots freed, and then its CQs are cleared and set up again.
    if (F > 1) begin
      int drops_before;
      int others_before;
      doorbell_rate = 15;
      host_rate = 70;
      error_rate = 10;
      fn_drain = -1;
      issue_limit = issued_count + 2000;
      issue_enable = 1;
      wait_cycles(300);
      // Take the function at random, with the CQE on offer (if any) allowed to finish
      @(negedge clk);
      fn_drain = $urandom_range(1, F - 1);
      fn_started_cq = -1;
      if (aw_valid || w_valid) begin
        int offered;
        offered = cq_at(aw.addr + 64'(0));
        if (cq_fn[offered] == fn_drain) fn_started_cq = offered;
      end
      ctl.drain[fn_drain] = 1'b1;
      ctl.run[fn_drain] = 1'b0;
      drops_before = fn_drops;
      others_before = fn_other_cqes;
      while (issued_count < issue_limit) @(posedge clk);
      issue_enable = 0;
      while (done_count != issued_count) @(posedge clk);
      release_all_heads();
      wait_done("function drain");
      if (fn_drops == drops_before || fn_other_cqes == others_before) begin
        fail($sformatf("function %0d drain: %0d dropped, %0d CQEs of other functions", fn_drain,
                       fn_drops - drops_before, fn_other_cqes - others_before));
      end
      $display("function %0d drained alone: %0d completions dropped, %0d CQEs of other functions",
               fn_drain, fn_drops - drops_before, fn_other_cqes - others_before);

      // Clear of that function only: its CQs are gone, the others keep running
      @(negedge clk);
      ctl.clear[fn_drain] = 1'b1;
      @(negedge clk);
      ctl.clear[fn_drain] = 1'b0;
      ctl.drain[fn_drain] = 1'b0;
      for (int q = 0; q < CQS; q++) if (cq_exists[q] && cq_fn[q] == fn_drain) cq_exists[q] = 0;
      forced_doorbell.push_back('{fn: SX_FN_W'(fn_drain), qid: '0, value: 16'd0});
      forced_doorbell.push_back('{fn: SX_FN_W'(fn_drain), qid: SX_QID_W'(fn_first(fn_drain)),
                                value: 16'd0});
      wait_done("function clear");

      // Set up again: admin CQ by its start, then its I/O CQs
      create_cq(fn_drain, 5, fn_drain * 9, 1'b1);
      @(negedge clk);
      admin_cq_cfg = qcfg(fn_drain);
      ctl.start[fn_drain] = 1'b1;
      @(negedge clk);
      ctl.start = '0;
      for (int q = fn_first(fn_drain); q < fn_first(fn_drain) + FN_QUEUES; q++) begin
        create_cq(key_of(fn_drain, q), $urandom_range(1, 24), $urandom_range(0, CFG.msix_vectors - 1),
                  1'b1);
        cq_cfg_valid = 1'b1;
        cq_cfg = qcfg(key_of(fn_drain, q));
        @(negedge clk);
      end
      cq_cfg_valid = 1'b0;
      ctl.run[fn_drain] = 1'b1;
      fn_drain = -1;
      doorbell_rate = 25;
      issue_limit = issued_count + 500;
      issue_enable = 1;
      while (issued_count < issue_limit) @(posedge clk);
      issue_enable = 0;
      while (done_count != issued_count) @(posedge clk);
      release_all_heads();
      wait_done("after function clear");
    end
    for (int f = 0; f < F; f++) begin
      if (admin_fns_seen[f] == 0) fail($sformatf("no CQE on the admin CQ of function %0d", f));
    end
    if (F > 1 && vf_io_cqes == 0) fail("no CQE on an I/O CQ of a VF");
    $display("CQEs on I/O CQs of VFs: %0d", vf_io_cqes);

    // Latency on an idle unit
    host_rate = 100;
    doorbell_rate = 0;
    error_rate = 0;
    probe_slot = free_pool[$urandom_range(0, free_pool.size()-1)];
    issue_limit = issued_count + 1;
    issue_enable = 1;
    while (probe_aw < 0) @(posedge clk);
    issue_enable = 0;
    latency = int'(probe_aw - probe_offer);
    wait_done("latency");
    probe_slot = -1;
    $display("completion to AW: %0d cycles (limit %0d)", latency, LATENCY_LIMIT);
    if (latency > LATENCY_LIMIT) fail("completion-to-AW latency over the limit");

    // Drain after a stop: completions held with run low are freed without a
    // CQE once the drain starts, as after a completed normal shutdown
    release_all_heads();
    doorbell_rate = 0;
    ctl.run <= '0;
    @(posedge clk);
    hold_mode = 1;
    issue_limit = issued_count + HELD_COMMANDS;
    issue_enable = 1;
    while (issued_count < issue_limit) @(posedge clk);
    issue_enable = 0;
    while (source_queue[0].size() + source_queue[1].size() + source_queue[2].size() != 0 ||
           ftl_cpl_valid || local_done_valid || adm_done_valid) begin
      @(posedge clk);
    end
    wait_cycles(50);
    hold_mode = 0;

    // Drain: slots come back with no CQE
    ctl.drain <= '1;
    @(posedge clk);
    drain_mode = 1;
    doorbell_rate = 0;
    error_rate = 10;
    issue_limit = issued_count + DRAIN_COMMANDS;
    issue_enable = 1;
    while (issued_count < issue_limit) @(posedge clk);
    issue_enable = 0;
    wait_done("drain");
    ctl.run <= '0;
    @(posedge clk);
    drain_mode = 0;
    ctl.drain <= '0;
    @(posedge clk);

    // Clear, then the admin CQ starts over at entry 0 with phase 1
    ctl.clear <= '1;
    @(posedge clk);
    ctl.clear <= '0;
    for (int q = 0; q < CQS; q++) cq_exists[q] = 0;
    wait_cycles(2);
    create_cq(0, 3, 0, 1);
    admin_cq_cfg <= qcfg(0);
    ctl.run <= '1;
    ctl.start <= 1;
    @(posedge clk);
    ctl.start <= '0;
    @(posedge clk);
    doorbell_rate = 25;
    host_rate = 70;
    issue_limit = issued_count + 40;
    issue_enable = 1;
    while (issued_count < issue_limit) @(posedge clk);
    issue_enable = 0;
    while (done_count != issued_count) @(posedge clk);
    release_all_heads();
    wait_done("after clear");

    total_commands = issued_count;
    if (cqe_count + HELD_COMMANDS + DRAIN_COMMANDS + fn_drops != total_commands) begin
      fail($sformatf("%0d CQEs for %0d commands", cqe_count, total_commands));
    end
    $display("%0d CQEs, %0d drained, every slot returned once", cqe_count,
             HELD_COMMANDS + DRAIN_COMMANDS + fn_drops);
    $display("append to a list emptied by its pop: %0d, link read beside a link write: %0d",
             restart_count, overlap_count);
    if (error_waits == 0) fail("no append waited for a transfer error write");
    if (double_waits == 0) fail("no append waited for an error write and then a turn read");
    $display("appends held by a transfer error write: %0d, then by a turn read: %0d", error_waits,
             double_waits);
    if (retry_cqes == 0) fail("no CQE of a code error with DNR clear");
    if (create_doorbell_count == 0) fail("no head doorbell in the cycle after a create");
    $display("CQEs of code errors with DNR clear: %0d", retry_cqes);
    $display("%0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
