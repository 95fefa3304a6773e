// Random doorbells, returns, parks and backpressure on sx_arb against a model of its counters and its arbitration.
module tb_arb;
  import sx_pkg::*;

  localparam sx_cfg_t CFG = SX_CFG;
  localparam int QUEUES = CFG.io_queues + 1;
  localparam int LAST_QUEUE = QUEUES - 1;
  localparam int FNS = CFG.functions;
  // Model SQ and CQ numbers: the global number of an I/O queue, 0 for the
  // admin queues of the PF and QUEUES + f - 1 for those of VF f
  localparam int MSQS = QUEUES + FNS - 1;
  localparam int TAGS = CFG.fetch_tags;
  localparam int SLOTS = CFG.slots;
  localparam int MBX_ROOM = 2;
  localparam int LATENCY_LIMIT = 6;  // sx_arb share of the 12-cycle doorbell-to-AR target
  // Doorbell to grant on an idle controller: the check, the count write, the
  // pick and the batch check of the architecture's latency budget, one cycle
  // each
  localparam int IDLE_LATENCY = 4;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RANDOM_CYCLES = 6000;
  localparam int STORM_CYCLES = 2500;
  // Doorbells reach sx_arb 2 cycles after their BAR0 write beat and CQ head
  // returns 4 cycles after it, through sx_regs and sx_cpl.
  localparam int SQ_DOORBELL_DELAY = 2;
  localparam int CQ_RETURN_DELAY = 4;
  // Longest gap between grants while an SQ can be granted throughout, from
  // the interface specification (Arbitration)
  localparam int GRANT_GAP_LIMIT = 12;
  // Cycles cq_cfg_ready may stay low after a Create I/O CQ set-up, from the
  // same section
  localparam int CREATE_WAIT_LIMIT = 8;
  // Entries per grant in the order test. The boot build has fewer slots than
  // 16 grants of 8 entries, and slot returns must never limit a grant there.
  localparam int ORDER_BATCH = (SLOTS >= TAGS * 8) ? 8 : SLOTS / TAGS / 2;
  localparam logic [2:0] ORDER_MRRS = (ORDER_BATCH >= 8) ? 3'd2 : (ORDER_BATCH >= 4) ? 3'd1 : 3'd0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT PORTS
  sx_ctl_t                      ctl;
  sx_cc_t       [    SX_FN-1:0] cc;
  sx_sq_del_t                   sq_del;
  sx_fw_cfg_t                   fw_cfg;
  sx_pcie_t                     pcie;
  sx_qcfg_t                     admin_sq_cfg;
  sx_qcfg_t                     admin_cq_cfg;
  logic                         sq_cfg_valid;
  sx_qcfg_t                     sq_cfg;
  logic                         cq_cfg_valid;
  sx_qcfg_t                     cq_cfg;
  logic                         cq_cfg_ready;
  logic                         sq_db_valid;
  sx_doorbell_t                 sq_db;
  logic                         db_hold;
  logic                         grant_valid;
  logic                         grant_ready;
  sx_grant_t                    grant;
  logic         [   SX_TAG_W:0] tag_free;
  logic         [          1:0] slot_free;
  logic                         sq_head_valid;
  sx_sq_head_t                  sq_head;
  logic                         credit_valid;
  sx_credit_t                   credit;
  logic                         mbx_room_free;
  logic                         adm_drop;
  logic         [          3:0] unbound_slots;
  logic         [          3:0] unbound_room;
  logic                         park_return;
  logic         [  SX_FN_W-1:0] park_fn;
  logic                         park_take_valid;
  logic                         park_take_ready;
  logic         [  SX_FN_W-1:0] head_lookup_fn;
  logic         [ SX_QID_W-1:0] head_lookup_sqid;
  logic         [SX_QIDX_W-1:0] head_lookup_head;
  logic         [  SX_FN_W-1:0] cq_lookup_fn;
  logic         [ SX_QID_W-1:0] cq_lookup_sqid;
  logic         [ SX_QID_W-1:0] cq_lookup_cqid;
  logic                         ev_valid;
  logic                         del_unfetched;
  sx_event_t                    ev;
  logic                         idle;

  sx_arb #(
      .CFG(CFG)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_i             (ctl),
      .cc_i              (cc),
      .fw_cfg_i          (fw_cfg),
      .pcie_i            (pcie),
      .sq_del_i          (sq_del),
      .admin_sq_cfg_i    (admin_sq_cfg),
      .admin_cq_cfg_i    (admin_cq_cfg),
      .sq_cfg_valid_i    (sq_cfg_valid),
      .sq_cfg_i          (sq_cfg),
      .cq_cfg_valid_i    (cq_cfg_valid),
      .cq_cfg_i          (cq_cfg),
      .cq_cfg_ready_o    (cq_cfg_ready),
      .sq_db_valid_i     (sq_db_valid),
      .sq_db_i           (sq_db),
      .db_hold_o         (db_hold),
      .grant_valid_o     (grant_valid),
      .grant_ready_i     (grant_ready),
      .grant_o           (grant),
      .tag_free_i        (tag_free),
      .slot_free_i       (slot_free),
      .sq_head_valid_i   (sq_head_valid),
      .sq_head_i         (sq_head),
      .credit_valid_i    (credit_valid),
      .credit_i          (credit),
      .mbx_room_free_i   (mbx_room_free),
      .adm_drop_i        (adm_drop),
      .unbound_slots_i   (unbound_slots),
      .unbound_room_i    (unbound_room),
      .park_return_i     (park_return),
      .park_fn_i         (park_fn),
      .park_take_valid_i (park_take_valid),
      .park_take_ready_o (park_take_ready),
      .head_lookup_fn_i  (head_lookup_fn),
      .head_lookup_sqid_i(head_lookup_sqid),
      .head_lookup_head_o(head_lookup_head),
      .cq_lookup_fn_i    (cq_lookup_fn),
      .cq_lookup_sqid_i  (cq_lookup_sqid),
      .cq_lookup_cqid_o  (cq_lookup_cqid),
      .del_unfetched_o   (del_unfetched),
      .ev_valid_o        (ev_valid),
      .ev_o              (ev),
      .idle_o            (idle)
  );

  // MODEL STATE
  bit              sq_live    [MSQS];
  int              sq_fn      [MSQS];
  int              sq_entries [MSQS];
  int              sq_cq      [MSQS];
  longint unsigned sq_base    [MSQS];
  int              host_tail  [MSQS];
  int              model_fetch[MSQS];
  int              model_head [MSQS];  // last retired head, wrapped
  int              seen_head  [MSQS];  // head the DUT has registered
  int              last_done  [MSQS];
  int              cq_fn      [MSQS];
  int              cq_entries [MSQS];
  int              cq_credit  [MSQS];
  int              cq_posted  [MSQS];
  int              free_slots;
  int              tags_out;
  int              mbx_out;

  typedef struct {
    longint due;
    int kind;  // 0 tag and head, 1 slot and CQE, 2 mailbox room, 3 park, 4 answer of a parked entry
    int sqid;
    int head;
  } return_t;

  return_t returns[$];
  int tag_queue[$];  // head reports waiting for the port
  int head_queue[$];
  int slot_queue[$];
  int cqe_queue[$];
  int mbx_queue;
  int drop_queue;  // admin entries dropped at the parser, room not yet returned
  int park_queue;  // parks waiting for the port
  int take_queue;  // answers of parked entries waiting for an admin CQ entry
  int park_fns[$];  // function of each waiting park
  int take_fns[$];  // function of each waiting answer
  int parks_seen;
  int takes_seen;
  int park_percent;
  int admin_percent;
  int expected_ev_qid[$];
  int expected_ev_info[$];
  int expected_ev_detail[$];
  int expected_ev_fn[$];
  int tag_budget;  // tags let through while returns are held
  int slot_budget;  // slots let through while slots are held
  int grants_of[MSQS];
  int grant_fns[$];  // function of every grant, in order
  int drop_percent;  // admin entries dropped at the parser instead of taken
  int dead_fn;  // cleared function, whose CQs take no more CQEs
  int answer_delay;  // least cycles from a park to its answer
  bit unbound_mode;  // slots of the cleared function and mailbox room come back in bulk
  bit all_admin;  // random doorbells and CQ returns reach every admin queue
  bit hold_mbx;  // mailbox room returns kept back
  bit stop_check;  // a grant of a function whose fetch was low fails
  bit [SX_FN-1:0] fetch_prev;  // fetch of the cycle whose grant is observed
  int grant_order[$];

  longint cycle;
  int errors;
  int prio_next;  // QPRIO of the next SQ created
  int grants_seen;
  int entries_seen;
  bit hold_returns;  // tags and slots kept back in the limit phase
  bit hold_slots;
  bit hold_parks;  // park returns kept back in the directed park test
  bit hold_consume;  // host leaves posted CQEs in place
  int return_storm_cq;  // CQ freed one entry per BAR0 beat, or -1
  int return_gap;  // every this many beats of the return storm one is left out, 0 for none
  int return_beats;
  int ready_percent;
  int doorbell_percent;
  int bad_doorbell_percent;
  int max_batch;
  int last_grant_sqid;
  int last_grant_count;
  int last_grant_index;
  longint last_grant_cycle;
  bit first_error_shown;
  bit [7:0] hold_history;  // bit k: BAR0 write hold k cycles ago

  task automatic fail(input string message);
    errors++;
    if (!first_error_shown || errors < 10) begin
      $error("cycle %0d: %s", cycle, message);
    end
    first_error_shown = 1'b1;
  endtask

  function automatic int msq(input int fn, input int qid);
    return (qid != 0) ? qid : (fn == 0) ? 0 : QUEUES + fn - 1;
  endfunction

  function automatic bit m_admin(input int m);
    return m == 0 || m >= QUEUES;
  endfunction

  function automatic int m_qid(input int m);
    return m_admin(m) ? 0 : m;
  endfunction

  function automatic int m_fn(input int m);
    return (m == 0) ? 0 : (m >= QUEUES) ? m - QUEUES + 1 : sq_fn[m];
  endfunction

  function automatic int m_cq_fn(input int c);
    return (c == 0) ? 0 : (c >= QUEUES) ? c - QUEUES + 1 : cq_fn[c];
  endfunction

  // Room is judged from the head the DUT has seen, as a host judges it from
  // the head of a CQE it has read.
  function automatic int ring_used(input int q);
    return (host_tail[q] - seen_head[q] + sq_entries[q]) % sq_entries[q];
  endfunction

  function automatic int unfetched(input int q);
    return (host_tail[q] - model_fetch[q] + sq_entries[q]) % sq_entries[q];
  endfunction

  function automatic int mrrs_entries();
    return (128 << pcie.mrrs) / 64;
  endfunction

  function automatic int burst_entries(input int fn);
    return (fw_cfg.fn[fn].arb_burst == 3'd7) ? 1 << 30 : 1 << fw_cfg.fn[fn].arb_burst;
  endfunction

  // GRANT CHECK
  task automatic check_grant();
    int q;
    int count;
    int index;
    int c;
    longint unsigned addr;
    q = (int'(grant.sqid) < QUEUES && int'(grant.fn) < FNS) ? msq(int'(grant.fn), int'(grant.sqid)) :
        MSQS;
    count = int'(grant.count);
    index = int'(grant.index);
    grants_seen++;
    entries_seen += count;
    if (q < MSQS) grants_of[q]++;
    grant_order.push_back(q);
    grant_fns.push_back(int'(grant.fn));
    last_grant_sqid  = q;
    last_grant_count = count;
    last_grant_index = index;
    last_grant_cycle = cycle;
    if (count > max_batch) max_batch = count;

    if (q >= MSQS || !sq_live[q]) begin
      fail($sformatf("grant for SQ %0d of function %0d that does not exist", grant.sqid, grant.fn));
      return;
    end
    if (int'(grant.fn) != m_fn(q)) begin
      fail($sformatf("grant for SQ %0d names function %0d, the SQ is of function %0d", q, grant.fn,
                     m_fn(q)));
    end
    c = sq_cq[q];
    addr = sq_base[q] + longint'(index) * 64;
    if (count < 1 || count > 8) fail($sformatf("grant count %0d out of 1..8", count));
    if (stop_check && !fetch_prev[m_fn(q)]) begin
      fail($sformatf("grant for SQ %0d while the fetch of function %0d was stopped", q, m_fn(q)));
    end
    if (index != model_fetch[q]) begin
      fail($sformatf(
           "SQ %0d granted index %0d, next unfetched entry is %0d", q, index, model_fetch[q]));
    end
    if (count > unfetched(q)) begin
      fail($sformatf("SQ %0d granted %0d entries with %0d unfetched", q, count, unfetched(q)));
    end
    if (index + count > sq_entries[q]) fail($sformatf("SQ %0d grant crosses the ring end", q));
    if ((index % 64) + count > 64) fail($sformatf("SQ %0d grant crosses a 4 KiB boundary", q));
    if (count > mrrs_entries()) fail($sformatf("grant of %0d entries exceeds MRRS", count));
    if (count > burst_entries(m_fn(q))) fail($sformatf("grant of %0d exceeds the burst", count));
    if (longint'(grant.addr) != addr) begin
      fail($sformatf("SQ %0d index %0d address %h, expected %h", q, index, grant.addr, addr));
    end

    cq_credit[c] -= count;
    free_slots -= count;
    tags_out++;
    if (m_admin(q)) mbx_out += count;
    if (cq_credit[c] < 0) fail($sformatf("CQ %0d over-committed by %0d", c, -cq_credit[c]));
    if (free_slots < 0) fail("more slots granted than exist");
    if (tags_out > TAGS) fail("more fetches outstanding than tags");
    if (mbx_out > MBX_ROOM) fail("admin entries granted beyond mailbox room");

    model_fetch[q] = (index + count) % sq_entries[q];

    // Fetches of one SQ complete in grant order, as sx_sqf retires them.
    begin
      return_t item;
      longint  due;
      due = cycle + 4 + $urandom_range(60);
      if (due <= last_done[q]) due = last_done[q] + 1;
      last_done[q] = int'(due);
      item.due = due;
      item.kind = 0;
      item.sqid = q;
      item.head = index + count;
      returns.push_back(item);
      for (int e = 0; e < count; e++) begin
        item.due  = due + 10 + $urandom_range(300);
        item.kind = (m_admin(q) && $urandom_range(99) < park_percent) ? 3 : 1;
        returns.push_back(item);
        if (m_admin(q)) begin
          item.due  = due + 2 + $urandom_range(80);
          item.kind = (drop_percent > 0 && $urandom_range(99) < drop_percent) ? 5 : 2;
          returns.push_back(item);
        end
      end
    end
  endtask

  // RETURNS DUE
  task automatic collect_returns();
    for (int i = returns.size() - 1; i >= 0; i--) begin
      if (returns[i].due <= cycle) begin
        case (returns[i].kind)
          0: begin
            tag_queue.push_back(returns[i].sqid);
            head_queue.push_back(returns[i].sqid);
            head_queue.push_back(returns[i].head);
          end
          1: begin
            slot_queue.push_back(returns[i].sqid);
          end
          3: begin
            park_queue++;
            park_fns.push_back(m_fn(returns[i].sqid));
          end
          4: begin
            take_queue++;
            take_fns.push_back(m_fn(returns[i].sqid));
          end
          5: drop_queue++;
          default: mbx_queue++;
        endcase
        returns.delete(i);
      end
    end
  endtask

  // DRIVE ONE CYCLE
  task automatic drive_returns();
    tag_free = '0;
    sq_head_valid = 1'b0;
    slot_free = '0;
    credit_valid = 1'b0;
    mbx_room_free = 1'b0;

    // A head report can return the tags of several fetches at once.
    repeat ($urandom_range(1, 3)) begin
      if ((!hold_returns || tag_budget > 0) && tag_queue.size() > 0) begin
        void'(tag_queue.pop_front());
        tag_free++;
        tags_out--;
        if (hold_returns) tag_budget--;
      end
    end

    if (!hold_returns && head_queue.size() > 0) begin
      int q;
      int head;
      q = head_queue.pop_front();
      head = head_queue.pop_front();
      sq_head_valid = 1'b1;
      sq_head.fn = SX_FN_W'(m_fn(q));
      sq_head.sqid = SX_QID_W'(m_qid(q));
      sq_head.head = SX_QIDX_W'(head);  // ring size at the ring end
      model_head[q] = head % sq_entries[q];
    end

    // A returned slot posts its CQE, which the host consumes later.
    if (hold_slots && slot_budget > 0 && slot_queue.size() > 0) begin
      int q;
      q = slot_queue.pop_front();
      slot_budget--;
      slot_free = 2'd1;
      free_slots++;
      if (!(m_fn(q) == dead_fn && !sq_live[q])) cq_posted[sq_cq[q]]++;
    end else if (!hold_slots) begin
      for (int k = 0; k < 2; k++) begin
        if (slot_queue.size() > 0 && $urandom_range(3) != 0) begin
          int q;
          q = slot_queue.pop_front();
          slot_free = slot_free + 1'b1;
          free_slots++;
          if (!(m_fn(q) == dead_fn && !sq_live[q])) cq_posted[sq_cq[q]]++;
        end
      end
    end

    if (return_storm_cq >= 0) begin
      int c;
      c = return_storm_cq;
      if (!hold_history[CQ_RETURN_DELAY] && cq_posted[c] > 0) begin
        return_beats++;
        if (return_gap == 0 || return_beats % return_gap != 0) begin
          cq_posted[c]--;
          cq_credit[c]++;
          credit_valid = 1'b1;
          credit.fn    = SX_FN_W'(m_cq_fn(c));
          credit.cqid  = SX_QID_W'(m_qid(c));
          credit.count = (SX_QIDX_W + 1)'(1);
        end
      end
    end else begin
      int c;
      c = (admin_percent > 0 && $urandom_range(1) == 0) ? 0 : $urandom_range(LAST_QUEUE);
      if (all_admin && $urandom_range(1) == 0) c = msq($urandom_range(FNS - 1), 0);
      if (!hold_consume && !hold_history[CQ_RETURN_DELAY] && cq_posted[c] > 0 &&
          $urandom_range(3) == 0) begin
        int count;
        count = 1 + $urandom_range(cq_posted[c] - 1);
        cq_posted[c] -= count;
        cq_credit[c] += count;
        credit_valid = 1'b1;
        credit.fn    = SX_FN_W'(m_cq_fn(c));
        credit.cqid  = SX_QID_W'(m_qid(c));
        credit.count = (SX_QIDX_W + 1)'(count);
      end
    end

    if (!hold_mbx && mbx_queue > 0 && $urandom_range(1) == 0) begin
      mbx_queue--;
      mbx_out--;
      mbx_room_free = 1'b1;
    end
    // Reservations of entries that bind no slot come back up to 9 at a time
    unbound_slots = '0;
    unbound_room = '0;
    if (unbound_mode && $urandom_range(1) == 0) begin
      int limit;
      limit = $urandom_range(1, 9);
      for (int i = slot_queue.size() - 1; i >= 0 && int'(unbound_slots) < limit; i--) begin
        if (m_fn(slot_queue[i]) == dead_fn && !sq_live[slot_queue[i]]) begin
          slot_queue.delete(i);
          unbound_slots++;
          free_slots++;
        end
      end
      while (!hold_mbx && mbx_queue > 0 && int'(unbound_room) < 2) begin
        mbx_queue--;
        mbx_out--;
        unbound_room++;
      end
    end
    adm_drop = 1'b0;
    if (!hold_mbx && drop_queue > 0 && $urandom_range(1) == 0) begin
      drop_queue--;
      mbx_out--;
      adm_drop = 1'b1;
    end

    // A park gives the entry's admin CQ credit back, and its answer is due
    // later. A park and a take in one cycle share park_fn, so a take of
    // another function waits for a cycle without a park.
    park_return = 1'b0;
    park_fn = (take_queue > 0) ? SX_FN_W'(take_fns[0]) : '0;
    park_take_valid = (take_queue > 0);
    if (!hold_parks && park_queue > 0 && $urandom_range(2) == 0) begin
      return_t item;
      int pf;
      int pc;
      pf = park_fns.pop_front();
      pc = msq(pf, 0);
      park_queue--;
      park_return = 1'b1;
      park_fn = SX_FN_W'(pf);
      park_take_valid = (take_queue > 0) && take_fns[0] == pf;
      parks_seen++;
      cq_credit[pc]++;
      if (cq_credit[pc] > cq_entries[pc] - 1) fail("testbench parked more entries than it holds");
      item.due  = cycle + answer_delay + $urandom_range(200);
      item.kind = 4;
      item.sqid = pc;
      item.head = 0;
      returns.push_back(item);
    end
  endtask

  // An answer of a parked entry is taken at the edge, and its CQE is then
  // posted like any other completion.
  always @(posedge clk) begin
    if (rst_n && park_take_valid && park_take_ready) begin
      if (take_queue == 0) begin
        fail("take granted with none requested");
      end else begin
        int tc;
        tc = msq(take_fns.pop_front(), 0);
        take_queue--;
        takes_seen++;
        cq_credit[tc]--;
        if (cq_credit[tc] < 0)
          fail($sformatf("admin CQ %0d over-committed by %0d at a take", tc, -cq_credit[tc]));
        slot_queue.push_back(tc);
      end
    end
  end

  // Random doorbells come only from BAR0 write beats taken while the hold was
  // low.
  task automatic drive_doorbell();
    sq_db_valid = 1'b0;
    if (hold_history[SQ_DOORBELL_DELAY]) begin
      return;
    end
    if ($urandom_range(99) < doorbell_percent) begin
      int q;
      q = ($urandom_range(99) < admin_percent) ? 0 : $urandom_range(LAST_QUEUE);
      if (all_admin && $urandom_range(1) == 0) q = msq($urandom_range(FNS - 1), 0);
      if (sq_live[q]) begin
        int room;
        int add;
        room = sq_entries[q] - 1 - ring_used(q);
        if (room > 0) begin
          add = 1 + $urandom_range(((room < 24) ? room : 24) - 1);
          host_tail[q] = (host_tail[q] + add) % sq_entries[q];
          sq_db_valid = 1'b1;
          sq_db.fn = SX_FN_W'(m_fn(q));
          sq_db.qid = SX_QID_W'(m_qid(q));
          sq_db.value = 16'(host_tail[q]);
        end
      end
    end else if ($urandom_range(99) < bad_doorbell_percent) begin
      int q;
      int value;
      int detail;
      int used;
      q = $urandom_range((1 << SX_QID_W) - 1);
      detail = 1;
      if (q < QUEUES && sq_live[q]) begin
        used = ring_used(q);
        case ($urandom_range(2))
          0: value = sq_entries[q] + $urandom_range(100);
          // back over submitted entries
          1: value = (used == 0) ? sq_entries[q] : (host_tail[q] - 1 - $urandom_range(used - 1) +
                                                    sq_entries[q]) % sq_entries[q];
          // onto the head, which fills the ring
          default: value = (used == 0) ? sq_entries[q] + 1 : seen_head[q];
        endcase
      end else begin
        value  = $urandom_range(3);
        detail = 0;
      end
      sq_db_valid = 1'b1;
      sq_db.fn    = SX_FN_W'((q < QUEUES && sq_live[q]) ? m_fn(q) : 0);
      sq_db.qid   = SX_QID_W'(q);
      sq_db.value = 16'(value);
      expected_ev_qid.push_back(q);
      expected_ev_info.push_back(value);
      expected_ev_detail.push_back(detail);
      expected_ev_fn.push_back(int'(sq_db.fn));
    end
  endtask

  // OBSERVE ONE CYCLE
  // Outputs are sampled at the falling edge after grant_ready for the coming
  // rising edge is chosen, so a grant counts when it will be taken.
  task automatic observe();
    int q;
    if (ev_valid) begin
      if (expected_ev_qid.size() == 0) begin
        fail($sformatf("unexpected event code %0d for queue %0d", ev.code, ev.qid));
      end else begin
        int eq;
        int einfo;
        int edetail;
        int efn;
        eq = expected_ev_qid.pop_front();
        einfo = expected_ev_info.pop_front();
        edetail = expected_ev_detail.pop_front();
        efn = expected_ev_fn.pop_front();
        // doorbell events carry the queue number local to the function
        if (eq != 0 && eq <= int'(CFG.io_queues)) eq = eq - int'(fw_cfg.fn[efn].sq_base) + 1;
        if (ev.code != SX_EV_SQ_DOORBELL || int'(ev.qid) != eq || int'(ev.info) != einfo ||
            int'(ev.detail) != edetail || int'(ev.fn) != efn) begin
          fail($sformatf(
               "event %0d fn %0d queue %0d info %0d detail %0d, expected doorbell event %0d/%0d/%0d/%0d",
               ev.code,
               ev.fn,
               ev.qid,
               ev.info,
               ev.detail,
               efn,
               eq,
               einfo,
               edetail
               ));
        end
      end
    end

    q = msq(int'(head_lookup_fn), int'(head_lookup_sqid));
    if (sq_live[q] && int'(head_lookup_head) != model_head[q]) begin
      fail($sformatf("SQ %0d head lookup %0d, expected %0d", q, head_lookup_head, model_head[q]));
    end
    q = msq(int'(cq_lookup_fn), int'(cq_lookup_sqid));
    if (sq_live[q] && int'(cq_lookup_cqid) != m_qid(sq_cq[q])) begin
      fail($sformatf("SQ %0d CQ lookup %0d, expected %0d", q, cq_lookup_cqid, m_qid(sq_cq[q])));
    end

    if (grant_valid && grant_ready) check_grant();
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", WATCHDOG_CYCLES);
    hold_history = {hold_history[6:0], rst_n && db_hold === 1'b1};
    grant_ready = ($urandom_range(99) < ready_percent);
    fetch_prev = ctl.fetch;
    ctl.fetch = ctl.run;
    for (int q = 0; q < MSQS; q++) seen_head[q] = model_head[q];
    observe();
    collect_returns();
    ctl.start = '0;
    ctl.clear = '0;
    sq_cfg_valid = 1'b0;
    cq_cfg_valid = 1'b0;
    drive_returns();
    drive_doorbell();
    head_lookup_sqid = SX_QID_W'($urandom_range(LAST_QUEUE));
    cq_lookup_sqid   = SX_QID_W'($urandom_range(LAST_QUEUE));
    head_lookup_fn   = '0;
    cq_lookup_fn     = '0;
    if (FNS > 1) begin
      head_lookup_fn = SX_FN_W'($urandom_range(FNS - 1));
      cq_lookup_fn   = SX_FN_W'($urandom_range(FNS - 1));
    end
  endtask

  // QUEUE SET-UP
  // A CQ set-up leaves only after a cycle with the ready high, as sx_adm
  // sends it.
  task automatic send_cq_create(input int c, input int entries, input int fn = 0);
    cq_cfg_valid = 1'b1;
    cq_cfg = '0;
    cq_cfg.fn = SX_FN_W'(fn);
    cq_cfg.qid = SX_QID_W'(c);
    cq_cfg.create = 1'b1;
    cq_cfg.size = SX_QIDX_W'(entries - 1);
    cq_fn[c] = fn;
    cq_entries[c] = entries;
    cq_credit[c] = entries - 1;
    cq_posted[c] = 0;
  endtask

  task automatic create_cq(input int c, input int entries, input int fn = 0);
    step();
    while (cq_cfg_ready !== 1'b1) step();
    step();
    send_cq_create(c, entries, fn);
  endtask

  // The SQ set-up is driven in the current cycle
  task automatic send_sq_create(input int q, input int entries, input int c, input int fn = 0);
    sq_cfg_valid = 1'b1;
    sq_cfg = '0;
    sq_cfg.fn = SX_FN_W'(fn);
    sq_cfg.qid = SX_QID_W'(q);
    sq_cfg.create = 1'b1;
    sq_cfg.base = (SX_HADDR_W - 12)'({$urandom(), $urandom()});
    sq_cfg.size = SX_QIDX_W'(entries - 1);
    sq_cfg.cqid = SX_QID_W'(c);
    sq_cfg.prio = 2'(prio_next);
    sq_live[q] = 1'b1;
    sq_fn[q] = fn;
    sq_entries[q] = entries;
    sq_cq[q] = c;
    sq_base[q] = longint'(sq_cfg.base) << 12;
    host_tail[q] = 0;
    model_fetch[q] = 0;
    model_head[q] = 0;
    seen_head[q] = 0;
    last_done[q] = 0;
  endtask

  task automatic create_sq(input int q, input int entries, input int c, input int fn = 0);
    step();
    send_sq_create(q, entries, c, fn);
  endtask

  // The admin load is driven in the current cycle
  task automatic send_start(input int fn, input int sq_entries_admin, input int cq_entries_admin);
    int m;
    m = msq(fn, 0);
    admin_sq_cfg = '0;
    admin_sq_cfg.fn = SX_FN_W'(fn);
    admin_sq_cfg.base = (SX_HADDR_W - 12)'({$urandom(), $urandom()});
    admin_sq_cfg.size = SX_QIDX_W'(sq_entries_admin - 1);
    admin_cq_cfg = '0;
    admin_cq_cfg.fn = SX_FN_W'(fn);
    admin_cq_cfg.size = SX_QIDX_W'(cq_entries_admin - 1);
    ctl.start = SX_FN'(1) << fn;
    sq_live[m] = 1'b1;
    sq_entries[m] = sq_entries_admin;
    sq_cq[m] = m;
    sq_base[m] = longint'(admin_sq_cfg.base) << 12;
    host_tail[m] = 0;
    model_fetch[m] = 0;
    model_head[m] = 0;
    seen_head[m] = 0;
    last_done[m] = 0;
    cq_entries[m] = cq_entries_admin;
    cq_credit[m] = cq_entries_admin - 1;
    cq_posted[m] = 0;
  endtask

  task automatic start_admin(input int sq_entries_admin, input int cq_entries_admin,
                             input int fn = 0);
    step();
    send_start(fn, sq_entries_admin, cq_entries_admin);
  endtask

  task automatic clear_model();
    for (int q = 0; q < MSQS; q++) begin
      sq_live[q]   = 1'b0;
      cq_credit[q] = 0;
      cq_posted[q] = 0;
    end
    free_slots = SLOTS;
    tags_out = 0;
    mbx_out = 0;
    returns.delete();
    tag_queue.delete();
    head_queue.delete();
    slot_queue.delete();
    mbx_queue  = 0;
    drop_queue = 0;
    park_queue = 0;
    take_queue = 0;
    park_fns.delete();
    take_fns.delete();
  endtask

  task automatic drain(input string phase);
    int budget;
    budget = 20000;
    doorbell_percent = 0;
    bad_doorbell_percent = 0;
    ready_percent = 100;
    while (budget > 0) begin
      bit busy;
      busy = returns.size() > 0 || tag_queue.size() > 0 || head_queue.size() > 0 ||
          slot_queue.size() > 0 || mbx_queue > 0 || drop_queue > 0 || park_queue > 0 ||
          take_queue > 0 || !idle;
      for (int q = 0; q < MSQS; q++) begin
        if (sq_live[q] && model_fetch[q] != host_tail[q]) busy = 1'b1;
      end
      if (!busy) break;
      step();
      budget--;
    end
    if (budget == 0) begin
      for (int q = 0; q < MSQS; q++) begin
        if (sq_live[q] && model_fetch[q] != host_tail[q]) begin
          fail($sformatf(
               "%s: SQ %0d stuck at %0d with tail %0d", phase, q, model_fetch[q], host_tail[q]));
        end
      end
      fail($sformatf("%s: no progress", phase));
    end
    if (free_slots != SLOTS || tags_out != 0 || mbx_out != 0) begin
      fail($sformatf("%s: model not back at rest", phase));
    end
    repeat (4) step();
    if (expected_ev_qid.size() != 0) fail($sformatf("%s: doorbell event missing", phase));
  endtask

  // LATENCY
  task automatic measure_latency(input int q, input int add, output int latency);
    int start_grants;
    longint start_cycle;
    step();
    host_tail[q] = (host_tail[q] + add) % sq_entries[q];
    sq_db_valid = 1'b1;
    sq_db.fn = SX_FN_W'(m_fn(q));
    sq_db.qid = SX_QID_W'(m_qid(q));
    sq_db.value = 16'(host_tail[q]);
    start_grants = grants_seen;
    start_cycle = cycle;
    while (grants_seen == start_grants && cycle < start_cycle + 50) step();
    latency = int'(last_grant_cycle - start_cycle);
    if (grants_seen == start_grants || last_grant_sqid != q) begin
      fail($sformatf("no grant for SQ %0d after its doorbell", q));
      latency = 99;
    end
  endtask

  // HAZARD SWEEP
  // A second doorbell lands at every offset around the grant of the first,
  // so the refresh meets the batch stage, the fetch pointer update and the
  // refresh of the grant in turn.
  task automatic ring(input int q, input int add);
    host_tail[q] = (host_tail[q] + add) % sq_entries[q];
    sq_db_valid = 1'b1;
    sq_db.fn = SX_FN_W'(m_fn(q));
    sq_db.qid = SX_QID_W'(m_qid(q));
    sq_db.value = 16'(host_tail[q]);
  endtask

  // A doorbell from a BAR0 write beat taken while the hold was low
  task automatic ring_open(input int q, input int add);
    step();
    while (hold_history[SQ_DOORBELL_DELAY]) step();
    ring(q, add);
  endtask

  task automatic hazard_sweep(input int q);
    for (int offset = 1; offset <= 9; offset++) begin
      for (int second = 1; second <= 9; second += 4) begin
        for (int stalled = 0; stalled < 2; stalled++) begin
          step();
          ring(q, 1 + (offset % 3));
          for (int k = 0; k < offset; k++) begin
            ready_percent = (stalled != 0 && k >= 2) ? 0 : 100;
            step();
          end
          ready_percent = 100;
          ring(q, second);
          drain("hazard sweep");
        end
      end
    end
  endtask

  // PARK ON A TWO-ENTRY ADMIN CQ
  // One admin entry takes the only credit and is parked, which must let the
  // next entry be fetched. The answer of the parked entry then waits until
  // the host frees the CQE of the second one.
  task automatic wait_grants(input int target, input int limit, output int waited);
    waited = 0;
    while (grants_seen < target && waited < limit) begin
      step();
      waited++;
    end
  endtask

  task automatic park_directed();
    int grants_before;
    int takes_before;
    int parks_before;
    int waited;

    ctl.run = 1'b0;
    repeat (4) step();
    step();
    ctl.clear = '1;
    clear_model();
    step();
    start_admin(8, 2);
    ctl.run = 1'b1;
    ready_percent = 100;
    hold_parks = 1'b1;
    hold_consume = 1'b1;
    park_percent = 100;
    repeat (4) step();

    grants_before = grants_seen;
    step();
    ring(0, 1);
    wait_grants(grants_before + 1, 40, waited);
    if (grants_seen != grants_before + 1) fail("park test: first admin entry not fetched");
    park_percent = 0;

    step();
    ring(0, 1);
    repeat (60) step();
    if (grants_seen != grants_before + 1) fail("park test: second entry fetched without credit");

    // The answer comes after the second entry had time to be fetched, or it
    // would take the returned entry first.
    parks_before = parks_seen;
    answer_delay = 40;
    hold_parks   = 1'b0;
    while (parks_seen == parks_before && returns.size() + park_queue > 0) step();
    if (grants_seen != grants_before + 1) fail("park test: second entry fetched before the park");
    wait_grants(grants_before + 2, 20, waited);
    if (grants_seen != grants_before + 2) begin
      fail("park test: the park did not let the second entry be fetched");
    end

    takes_before = takes_seen;
    while (take_queue == 0 && returns.size() > 0) step();
    repeat (100) step();
    if (takes_seen != takes_before) fail("park test: take granted with the admin CQ full");
    if (take_queue != 1) fail("park test: answer of the parked entry not pending");

    hold_consume = 1'b0;
    answer_delay = 1;
    drain("park test");
    if (takes_seen != takes_before + 1) fail("park test: take not granted after the CQE was freed");
    $display("park test: second entry fetched %0d cycles after the park", waited);
  endtask

  // ARBITRATION ORDER
  // Every fetch tag is held and every SQ has entries. One tag is let through
  // at a time once every SQ has refreshed its count, so each grant is a
  // pick among all of them.
  task automatic set_mode(input bit wrr, input int fn = 0);
    step();
    cc[fn].en = 1'b0;
    step();
    cc[fn].ams = wrr ? 3'b001 : 3'b000;
    cc[fn].en  = 1'b1;
    step();
  endtask

  task automatic one_grant(output int q);
    int grants_before;
    int waited;
    grants_before = grants_seen;
    tag_budget = 1;
    waited = 0;
    while (grants_seen == grants_before && waited < 60) begin
      step();
      waited++;
    end
    tag_budget = 0;
    q = -1;
    if (grants_seen == grants_before) begin
      fail("no grant after one tag was returned");
    end else begin
      q = grant_order[$];
    end
    repeat (12) step();
    if (grants_seen > grants_before + 1) fail("more than one grant for one returned tag");
  endtask

  task automatic order_setup();
    int waited;
    ctl.run = 1'b0;
    repeat (4) step();
    step();
    ctl.clear = '1;
    clear_model();
    step();
    start_admin(64, 64);
    create_cq(1, 4096);
    for (int q = 1; q <= 7; q++) begin
      prio_next = (q == 7) ? 0 : (q + 1) / 2;
      create_sq(q, 4096, 1);
    end
    prio_next = 0;
    ctl.run = 1'b1;
    hold_returns = 1'b1;
    repeat (4) step();

    // Urgent SQ 7 takes every tag first, so the weighted picks start together
    pcie.mrrs = ORDER_MRRS;
    repeat (4) step();
    step();
    ring(7, TAGS * ORDER_BATCH);
    waited = 0;
    while (tags_out != TAGS && waited < 400) begin
      step();
      waited++;
    end
    if (tags_out != TAGS) fail("order test: tags not all taken");
    if (model_fetch[7] != host_tail[7]) fail("order test: SQ 7 not emptied by the tag pool");
    for (int q = 1; q <= 6; q++) begin
      step();
      ring(q, 4000);
    end

    // Slots of SQ 7 come back, so each later grant is decided by tags alone
    waited = 0;
    while (free_slots != SLOTS && waited < 1000) begin
      step();
      waited++;
    end
    if (free_slots != SLOTS) fail("order test: slots of SQ 7 not returned");
    repeat (20) step();
  endtask

  // Weighted shares from the weights alone: over whole rounds every class
  // gets exactly its weight + 1 grants per round, and the SQs of a class
  // share its grants equally.
  task automatic check_shares(input string phase, input int first, input int last,
                              input int per_queue[QUEUES]);
    for (int q = first; q <= last; q++) begin
      if (grants_of[q] != per_queue[q]) begin
        fail($sformatf("%s: SQ %0d got %0d grants, expected %0d", phase, q, grants_of[q],
                       per_queue[q]));
      end
    end
  endtask

  task automatic order_directed();
    int q;
    int weight[4];
    int expected[QUEUES];
    int rounds;
    int others;

    // Weighted round robin from a clear: high SQs 1 and 2, medium 3 and 4,
    // low 5 and 6, urgent 7
    set_mode(1'b1);
    fw_cfg.fn[0].arb_burst = 3'd7;
    fw_cfg.fn[0].wrr_high = 8'd2;
    fw_cfg.fn[0].wrr_medium = 8'd1;
    fw_cfg.fn[0].wrr_low = 8'd0;
    weight[1] = 3;
    weight[2] = 2;
    weight[3] = 1;
    order_setup();
    for (int i = 0; i < QUEUES; i++) begin
      grants_of[i] = 0;
      expected[i]  = 0;
    end
    rounds = 10;
    for (int i = 0; i < rounds * (weight[1] + weight[2] + weight[3]); i++) one_grant(q);
    for (int c = 1; c <= 3; c++) begin
      expected[2*c-1] = rounds * weight[c] / 2;
      expected[2*c]   = rounds * weight[c] / 2;
    end
    check_shares("weighted round robin", 1, 7, expected);
    $display("weighted round robin: SQ 1 to 6 got %0d %0d %0d %0d %0d %0d grants", grants_of[1],
             grants_of[2], grants_of[3], grants_of[4], grants_of[5], grants_of[6]);

    // Urgent before every weighted class, admin before urgent
    step();
    ring(7, 2 * ORDER_BATCH);
    repeat (8) step();
    for (int i = 0; i < 2; i++) begin
      one_grant(q);
      if (q != 7) fail($sformatf("urgent SQ 7 waiting, grant went to SQ %0d", q));
    end
    one_grant(q);
    if (q < 1 || q > 6) fail($sformatf("weighted SQ expected after the urgent SQ, got %0d", q));
    step();
    ring(7, ORDER_BATCH);
    step();
    ring(0, 1);
    repeat (8) step();
    one_grant(q);
    if (q != 0) fail($sformatf("admin SQ waiting, grant went to SQ %0d", q));
    one_grant(q);
    if (q != 7) fail($sformatf("urgent SQ 7 waiting after the admin SQ, grant went to SQ %0d", q));

    // Burst of one command per turn
    fw_cfg.fn[0].arb_burst = 3'd0;
    repeat (4) step();
    for (int i = 0; i < 12; i++) begin
      one_grant(q);
      if (last_grant_count != 1) fail($sformatf("burst 1: grant of %0d", last_grant_count));
    end
    fw_cfg.fn[0].arb_burst = 3'd1;
    repeat (4) step();
    for (int i = 0; i < 12; i++) begin
      one_grant(q);
      if (last_grant_count != ((last_grant_index % 64 == 63) ? 1 : 2)) begin
        fail($sformatf("burst 2: grant of %0d at index %0d", last_grant_count, last_grant_index));
      end
    end
    fw_cfg.fn[0].arb_burst = 3'd7;

    // Round robin: the SQs take turns whatever their class
    set_mode(1'b0);
    for (int i = 0; i < QUEUES; i++) grants_of[i] = 0;
    for (int i = 0; i < 36; i++) one_grant(q);
    for (int i = 0; i < QUEUES; i++) expected[i] = (i >= 1 && i <= 6) ? 6 : 0;
    check_shares("round robin", 0, 7, expected);

    // SQ 3 under deletion keeps its turns, then is deleted by its set-up
    sq_del.active = 1'b1;
    sq_del.sqid = SX_QID_W'(3);
    repeat (2) step();
    for (int i = 0; i < QUEUES; i++) grants_of[i] = 0;
    for (int i = 0; i < 24; i++) one_grant(q);
    if (grants_of[3] != 4) fail($sformatf("SQ 3 granted %0d of 24 times while deleted", grants_of[3]));
    others = grants_of[1] + grants_of[2] + grants_of[4] + grants_of[5] + grants_of[6];
    if (others != 20) fail("other SQs not granted during the deletion");
    if (del_unfetched !== 1'b1) fail("del_unfetched low while the deleting SQ 3 has entries");
    step();
    sq_cfg_valid = 1'b1;
    sq_cfg = '0;
    sq_cfg.qid = SX_QID_W'(3);
    sq_live[3] = 1'b0;
    step();
    sq_del.active = 1'b0;
    grants_of[3] = 0;
    for (int i = 0; i < 10; i++) one_grant(q);
    if (grants_of[3] != 0) fail("deleted SQ 3 granted");
    step();
    sq_db_valid = 1'b1;
    sq_db.fn = '0;
    sq_db.qid = SX_QID_W'(3);
    sq_db.value = 16'd1;
    expected_ev_qid.push_back(3);
    expected_ev_info.push_back(1);
    expected_ev_detail.push_back(0);
    expected_ev_fn.push_back(0);
    repeat (4) step();
    if (expected_ev_qid.size() != 0) fail("doorbell to a deleted SQ not reported");
    $display("order test: %0d grants in all", grants_seen);

    hold_returns = 1'b0;
    ctl.run = 1'b0;
    repeat (40) step();
    ctl.clear = '1;
    clear_model();
    step();
  endtask

  // TURNS UNDER PIPELINED PICKS
  // With one free slot, the pick behind the first grant finds no slot left
  // and must keep its turn. With two tags back to back, the urgent SQ must
  // take both, as the pick behind its own grant may choose it again.
  task automatic turn_directed();
    int q;
    int expected_q;
    int waited;
    int grants_before;
    int urgent_rounds;

    set_mode(1'b0);
    fw_cfg.fn[0].arb_burst = 3'd0;
    ctl.run = 1'b0;
    repeat (4) step();
    step();
    ctl.clear = '1;
    clear_model();
    step();
    start_admin(64, 64);
    create_cq(1, 4096);
    for (int sq = 1; sq <= 6; sq++) begin
      prio_next = (sq + 1) / 2;
      create_sq(sq, 4096, 1);
    end
    prio_next = 0;
    create_sq(7, 4096, 1);
    hold_slots = 1'b1;
    slot_budget = 0;
    ctl.run = 1'b1;
    repeat (4) step();
    for (int sq = 1; sq <= 6; sq++) begin
      step();
      ring(sq, 1000);
    end
    waited = 0;
    while (free_slots != 0 && waited < 2000) begin
      step();
      waited++;
    end
    if (free_slots != 0) fail("turn test: slots not all taken");
    repeat (40) step();

    for (int i = 0; i < QUEUES; i++) grants_of[i] = 0;
    expected_q = -1;
    for (int i = 0; i < 36; i++) begin
      grants_before = grants_seen;
      slot_budget = 1;
      waited = 0;
      while (grants_seen == grants_before && waited < 60) begin
        step();
        waited++;
      end
      repeat (12) step();
      if (grants_seen != grants_before + 1) begin
        fail($sformatf("turn test: %0d grants for one free slot", grants_seen - grants_before));
        continue;
      end
      q = grant_order[$];
      if (expected_q > 0 && q != expected_q) begin
        fail($sformatf("round robin with one free slot: SQ %0d granted, SQ %0d was next", q,
                       expected_q));
      end
      expected_q = q % 6 + 1;
    end
    for (int sq = 1; sq <= 6; sq++) begin
      if (grants_of[sq] != 6) begin
        fail($sformatf("round robin with one free slot: SQ %0d got %0d of 36 grants", sq,
                       grants_of[sq]));
      end
    end
    $display("turn test: one free slot at a time, SQ 1 to 6 got %0d %0d %0d %0d %0d %0d grants",
             grants_of[1], grants_of[2], grants_of[3], grants_of[4], grants_of[5], grants_of[6]);
    hold_slots = 1'b0;

    // Urgent SQ 7 against full weighted SQs, two tags at a time
    set_mode(1'b1);
    fw_cfg.fn[0].wrr_high = 8'd2;
    fw_cfg.fn[0].wrr_medium = 8'd1;
    fw_cfg.fn[0].wrr_low = 8'd0;
    fw_cfg.fn[0].arb_burst = 3'd7;
    order_setup();
    fw_cfg.fn[0].arb_burst = 3'd0;
    urgent_rounds = 0;
    for (int round = 0; round < 6; round++) begin
      step();
      ring(7, 2);
      repeat (8) step();
      grants_before = grants_seen;
      tag_budget = 2;
      waited = 0;
      while (grants_seen < grants_before + 2 && waited < 60) begin
        step();
        waited++;
      end
      tag_budget = 0;
      repeat (12) step();
      if (grants_seen != grants_before + 2) begin
        fail($sformatf("turn test: %0d grants for two tags", grants_seen - grants_before));
      end else if (grant_order[$] != 7 || grant_order[$-1] != 7) begin
        fail($sformatf("urgent SQ 7 had two entries, grants went to SQ %0d and %0d",
                       grant_order[$-1], grant_order[$]));
      end else begin
        urgent_rounds++;
      end
    end
    $display("turn test: urgent SQ 7 took both tags in %0d of 6 rounds", urgent_rounds);

    fw_cfg.fn[0].arb_burst = 3'd7;
    hold_returns = 1'b0;
    ctl.run = 1'b0;
    repeat (40) step();
    ctl.clear = '1;
    clear_model();
    step();
    set_mode(1'b0);
  endtask

  // DOORBELL STORM
  // The host writes a doorbell in every cycle in which BAR0 takes a write
  // beat, to the SQs from first to last in turn, while fetches, slot and
  // credit returns go on at their normal rate. One doorbell in 16 is past the
  // ring size, so a doorbell that is lost shows as a missing event and one
  // that overtakes another of its SQ shows as a tail moved back. Every window
  // from one grant to the next in which the model could grant all along must
  // be at most GRANT_GAP_LIMIT cycles long.
  function automatic bit can_grant(input int first, input int last);
    if (free_slots == 0 || tags_out > TAGS - 2) return 1'b0;
    for (int q = first; q <= last; q++) begin
      if (sq_live[q] && unfetched(q) > 0 && cq_credit[sq_cq[q]] > 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic doorbell_storm(input string phase, input int first, input int last);
    int q;
    int room;
    int add;
    int gap;
    int worst_gap;
    int windows;
    int doorbells;
    int held;
    int grants_before;
    int storm_grants;
    bit window_open;

    q = first;
    gap = 0;
    worst_gap = 0;
    windows = 0;
    doorbells = 0;
    held = 0;
    window_open = 1'b0;
    storm_grants = grants_seen;
    ready_percent = 100;
    for (int i = 0; i < STORM_CYCLES; i++) begin
      grants_before = grants_seen;
      step();

      // One write beat a cycle while BAR0 takes it
      if (hold_history[SQ_DOORBELL_DELAY]) begin
        held++;
      end else if ($urandom_range(15) == 0) begin
        sq_db_valid = 1'b1;
        sq_db.fn    = SX_FN_W'(m_fn(q));
        sq_db.qid   = SX_QID_W'(q);
        sq_db.value = 16'(sq_entries[q] + $urandom_range(7));
        expected_ev_qid.push_back(q);
        expected_ev_info.push_back(int'(sq_db.value));
        expected_ev_detail.push_back(1);
        expected_ev_fn.push_back(m_fn(q));
        doorbells++;
      end else begin
        room = sq_entries[q] - 1 - ring_used(q);
        add  = (room > 0) ? 1 + $urandom_range(((room < 8) ? room : 8) - 1) : 0;
        ring(q, add);
        doorbells++;
      end
      if (!hold_history[SQ_DOORBELL_DELAY]) q = (q == last) ? first : q + 1;

      // Grant gaps while an SQ can be granted
      if (grants_seen != grants_before) begin
        if (window_open) begin
          windows++;
          if (gap > worst_gap) worst_gap = gap;
        end
        window_open = 1'b1;
        gap = 0;
      end else if (!can_grant(first, last)) begin
        window_open = 1'b0;
      end else if (window_open) begin
        gap++;
        if (gap == GRANT_GAP_LIMIT + 1) begin
          fail($sformatf("%s: no grant for %0d cycles while SQs %0d to %0d could be granted",
                         phase, gap, first, last));
        end
      end
    end
    storm_grants = grants_seen - storm_grants;
    drain(phase);
    $display("%s: %0d doorbells in %0d cycles (%0d held), %0d grants, longest gap %0d over %0d gaps",
             phase, doorbells, STORM_CYCLES, held, storm_grants, worst_gap, windows);
    if (storm_grants < STORM_CYCLES / 50) begin
      fail($sformatf("%s: only %0d grants in %0d cycles of doorbells", phase, storm_grants,
                     STORM_CYCLES));
    end else if (doorbells < STORM_CYCLES / 2 || windows < 50) begin
      fail($sformatf("%s: %0d doorbells and %0d grant gaps checked are too few", phase,
                     doorbells, windows));
    end
  endtask

  // TWO CQ CREATES UNDER A HOLD OR BACK-TO-BACK RETURNS
  // Two Create I/O CQ set-ups leave as close as sx_adm sends them, 2 cycles
  // apart, while a held-off pick or two CQ head returns in a row keep the
  // credit port from the first. Both CQs must then give credit to their SQs.
  // SQ 3 on CQ 3 carries the doorbell storm and the returns.
  task automatic create_pair_setup();
    ctl.run = 1'b0;
    repeat (4) step();
    step();
    ctl.clear = '1;
    clear_model();
    step();
    set_mode(1'b0);
    pcie.mrrs = 3'd2;
    fw_cfg.fn[0].arb_burst = 3'd7;
    start_admin(16, 16);
    create_cq(3, 4096);
    create_sq(3, 256, 3);
    ctl.run = 1'b1;
    ready_percent = 100;
    repeat (4) step();
  endtask

  // One storm beat a cycle while BAR0 takes it
  task automatic storm_beat();
    int room;
    if (hold_history[SQ_DOORBELL_DELAY]) return;
    room = sq_entries[3] - 1 - ring_used(3);
    ring(3, (room > 0) ? 1 + $urandom_range(((room < 8) ? room : 8) - 1) : 0);
  endtask

  // The second set-up leaves in the cycle after a cycle with the ready high,
  // at the earliest 2 cycles after the first. Returns whether the hold or the
  // returns covered both cycles between the two set-ups.
  task automatic send_create_pair(input bit storm, output bit covered);
    bit ready_seen;
    bit hold_seen[2];
    bit hold_start;
    int waited;

    // First set-up at the start of a hold, or with the first of two returns
    if (storm) begin
      hold_start = 1'b0;
      waited = 0;
      while (!hold_start && waited < 2000) begin
        step();
        storm_beat();
        hold_start = db_hold === 1'b1 && !hold_history[1];
        waited++;
      end
      if (!hold_start) fail("create pair: no doorbell hold in 2000 cycles");
    end else begin
      step();
    end
    send_cq_create(1, 8);
    if (!storm) begin
      credit_valid = 1'b1;
      credit.cqid  = SX_QID_W'(3);
      credit.count = (SX_QIDX_W + 1)'(1);
      cq_posted[3]--;
      cq_credit[3]++;
    end

    step();
    if (storm) storm_beat();
    else begin
      credit_valid = 1'b1;
      credit.cqid  = SX_QID_W'(3);
      credit.count = (SX_QIDX_W + 1)'(1);
      cq_posted[3]--;
      cq_credit[3]++;
    end
    hold_seen[0] = db_hold === 1'b1;
    ready_seen   = cq_cfg_ready === 1'b1;

    step();
    if (storm) storm_beat();
    hold_seen[1] = db_hold === 1'b1;
    covered = !storm || (hold_seen[0] && hold_seen[1]);
    waited = 0;
    while (!ready_seen && waited < 50) begin
      ready_seen = cq_cfg_ready === 1'b1;
      step();
      if (storm) storm_beat();
      waited++;
    end
    if (!ready_seen) fail("create pair: second set-up held for 50 cycles");
    send_cq_create(2, 16);
  endtask

  task automatic create_pair_check(input string phase);
    create_sq(1, 64, 1);
    create_sq(2, 64, 2);
    repeat (4) step();
    step();
    ring(1, 20);
    step();
    ring(2, 20);
    drain(phase);
    if (grants_of[1] == 0 || grants_of[2] == 0) begin
      fail($sformatf("%s: SQ 1 granted %0d times, SQ 2 %0d times", phase, grants_of[1],
                     grants_of[2]));
    end
  endtask

  task automatic create_pair_directed();
    int covered_count;
    bit covered;

    covered_count = 0;
    for (int trial = 0; trial < 8; trial++) begin
      create_pair_setup();
      send_create_pair(1'b1, covered);
      if (covered) covered_count++;
      repeat (8) begin
        step();
        storm_beat();
      end
      grants_of[1] = 0;
      grants_of[2] = 0;
      create_pair_check($sformatf("create pair under a hold, trial %0d", trial));
    end
    $display("create pair under a hold: hold over both set-up gaps in %0d of 8 trials",
             covered_count);
    if (covered_count < 2) fail("create pair: the hold covered the gap in fewer than 2 trials");

    for (int trial = 0; trial < 4; trial++) begin
      create_pair_setup();
      hold_consume = 1'b1;
      step();
      ring(3, 16);
      while (cq_posted[3] < 2) step();
      send_create_pair(1'b0, covered);
      hold_consume = 1'b0;
      grants_of[1] = 0;
      grants_of[2] = 0;
      create_pair_check($sformatf("create pair under returns, trial %0d", trial));
    end
  endtask

  // CQ CREATE UNDER A RETURN IN EVERY CYCLE
  // The host frees one entry of CQ 3 in every cycle in which BAR0 takes a
  // write beat: with fetch off, then with picks of SQ 3 held off by the
  // returns, then with one beat in every 2 to 7 left out so that picks load
  // between returns. Create I/O CQ set-ups for CQ 1 arrive meanwhile, each
  // after a delete of the one before, and the ready must be back within
  // CREATE_WAIT_LIMIT cycles. SQ 1 and SQ 3 must then be granted exactly the
  // credit that the testbench counted for CQ 1 and CQ 3.
  task automatic return_storm_setup();
    int waited;
    return_storm_cq = -1;
    ctl.run = 1'b0;
    repeat (4) step();
    step();
    ctl.clear = '1;
    clear_model();
    step();
    set_mode(1'b0);
    pcie.mrrs = 3'd2;
    fw_cfg.fn[0].arb_burst = 3'd7;
    start_admin(16, 16);
    create_cq(3, 1024);
    create_sq(3, 256, 3);
    ctl.run = 1'b1;
    ready_percent = 100;
    hold_consume = 1'b1;

    // Posted entries of CQ 3 for the host to free
    waited = 0;
    while (cq_posted[3] < 600 && waited < 20000) begin
      step();
      storm_beat();
      waited++;
    end
    if (cq_posted[3] < 600) fail($sformatf("return storm: CQ 3 has only %0d posted entries",
                                           cq_posted[3]));
  endtask

  task automatic send_cq_delete(input int c);
    cq_cfg_valid = 1'b1;
    cq_cfg = '0;
    cq_cfg.qid = SX_QID_W'(c);
    cq_cfg.create = 1'b0;
    cq_credit[c] = 0;
    cq_posted[c] = 0;
  endtask

  // One cycle of the storm. SQ 3 gets a doorbell in about a third of the
  // beats, which keeps picks coming.
  task automatic return_storm_step(input bit ring_sq);
    step();
    if (ring_sq && $urandom_range(2) == 0) storm_beat();
  endtask

  // Entries cycles to SQ q must use up exactly the credit counted for its
  // CQ c, no more (the grant check fails first) and no less.
  task automatic check_credit_exact(input string phase, input int q, input int c);
    int quiet;
    int cycles;
    quiet = 0;
    cycles = 0;
    while (quiet < 200 && cycles < 4000) begin
      int granted_before;
      granted_before = grants_of[q];
      step();
      if (unfetched(q) < 8) begin
        int room;
        room = sq_entries[q] - 1 - ring_used(q);
        if (room > 0 && !hold_history[SQ_DOORBELL_DELAY]) ring(q, (room < 8) ? room : 8);
      end
      quiet = (grants_of[q] != granted_before) ? 0 : quiet + 1;
      cycles++;
    end
    if (cq_credit[c] != 0 || unfetched(q) == 0) begin
      fail($sformatf("%s: grants on CQ %0d stopped with %0d credit counted and %0d entries left",
                     phase, c, cq_credit[c], unfetched(q)));
    end
  endtask

  task automatic create_under_returns(input string phase, input int mode);
    int waited;
    int worst;
    int busy_trials;
    int held_before;
    int cycles_before;
    bit ring_sq;

    return_storm_setup();
    ring_sq = (mode != 0);
    ctl.run = ring_sq;
    repeat (4) step();
    return_storm_cq = 3;
    return_beats = 0;
    worst = 0;
    busy_trials = 0;
    held_before = 0;
    cycles_before = 0;
    for (int trial = 0; trial < 16; trial++) begin
      return_gap = (mode == 2) ? 2 + (trial % 6) : 0;
      if (trial > 0) begin
        while (cq_cfg_ready !== 1'b1) return_storm_step(ring_sq);
        return_storm_step(ring_sq);
        send_cq_delete(1);
      end
      repeat ($urandom_range(1, 8)) return_storm_step(ring_sq);
      while (cq_cfg_ready !== 1'b1) return_storm_step(ring_sq);
      return_storm_step(ring_sq);
      send_cq_create(1, 2 + trial);
      waited = 0;
      do begin
        return_storm_step(ring_sq);
        if (cq_cfg_ready !== 1'b1) waited++;
      end while (cq_cfg_ready !== 1'b1 && waited < 2000);
      if (waited > worst) worst = waited;
      if (waited > 1) busy_trials++;
      if (waited > CREATE_WAIT_LIMIT) begin
        fail($sformatf("%s: CQ create waited %0d cycles, limit %0d", phase, waited,
                       CREATE_WAIT_LIMIT));
      end
    end
    return_storm_cq = -1;
    return_gap = 0;
    $display("%s: 16 CQ creates, longest wait %0d cycles, %0d found the port busy, %0d returns",
             phase, worst, busy_trials, return_beats);
    if (busy_trials < 4) fail($sformatf("%s: only %0d creates met a busy credit port", phase,
                                        busy_trials));

    ctl.run = 1'b1;
    create_sq(1, 64, 1);
    check_credit_exact(phase, 1, 1);
    check_credit_exact(phase, 3, 3);
    hold_consume = 1'b0;
    drain(phase);
  endtask

  task automatic create_storm_directed();
    create_under_returns("create under returns, fetch off", 0);
    create_under_returns("create under returns and held-off picks", 1);
    create_under_returns("create under returns with gaps and picks", 2);
  endtask

  task automatic storm_directed();
    ctl.run = 1'b0;
    repeat (4) step();
    step();
    ctl.clear = '1;
    clear_model();
    step();
    set_mode(1'b0);
    pcie.mrrs = 3'd2;
    fw_cfg.fn[0].arb_burst = 3'd7;
    start_admin(64, 64);
    create_cq(1, 4096);
    for (int q = 1; q < QUEUES; q++) create_sq(q, 256, 1);
    ctl.run = 1'b1;
    repeat (4) step();
    doorbell_storm("doorbell storm over every I/O SQ", 1, LAST_QUEUE);
    doorbell_storm("doorbell storm on SQ 1", 1, 1);
    if (FNS > 1) begin
      // The I/O SQs spread over every function, each on a CQ of its own
      // function
      ctl.run = '0;
      repeat (4) step();
      step();
      ctl.clear = '1;
      clear_model();
      step();
      for (int f = 0; f < FNS; f++) start_admin(64, 64, f);
      for (int f = 0; f < FNS; f++) create_cq(f + 1, 4096, f);
      for (int q = 1; q < QUEUES; q++) create_sq(q, 256, (q - 1) % FNS + 1, (q - 1) % FNS);
      ctl.run = '1;
      repeat (4) step();
      doorbell_storm("doorbell storm over the I/O SQs of every function", 1, LAST_QUEUE);
    end
  endtask

  // FUNCTIONS
  // The tests below give queues to several functions. Only the admin
  // mailbox test runs on a build with one function.
  task automatic fn_reset();
    ctl.run = '0;
    repeat (4) step();
    step();
    ctl.clear = '1;
    clear_model();
    step();
    all_admin = 1'b0;
    drop_percent = 0;
    park_percent = 0;
    admin_percent = 0;
    pcie.mrrs = 3'd2;
    for (int f = 0; f < FNS; f++) begin
      fw_cfg.fn[f].arb_burst = 3'd7;
      set_mode(1'b0, f);
    end
  endtask

  task automatic random_cycles(input int cycles);
    ready_percent = 100;
    doorbell_percent = 30;
    bad_doorbell_percent = 5;
    repeat (cycles) step();
    doorbell_percent = 0;
    bad_doorbell_percent = 0;
  endtask

  // Admin queues of every function under random doorbells, parks, takes,
  // drops at the parser and admin CQ returns. The start of function 2 meets
  // an I/O SQ set-up of function 1 in one cycle.
  task automatic fn_admin_directed();
    fn_reset();
    create_cq(1, 64, 1);
    create_cq(2, 16, FNS - 1);
    for (int f = 0; f < FNS; f++) begin
      step();
      send_start(f, 8 + 4 * f, 2 + f);
      if (f == 2) send_sq_create(1, 64, 1, 1);
    end
    create_sq(2, 32, 2, FNS - 1);
    ctl.run = '1;
    all_admin = 1'b1;
    park_percent = 30;
    drop_percent = 25;
    parks_seen = 0;
    takes_seen = 0;
    for (int i = 0; i < MSQS; i++) grants_of[i] = 0;
    random_cycles(8000);
    drain("admin queues of every function");
    for (int f = 0; f < FNS; f++) begin
      if (grants_of[msq(f, 0)] < 20) begin
        fail($sformatf("admin SQ of function %0d granted %0d times", f, grants_of[msq(f, 0)]));
      end
    end
    $display("admin queues of %0d functions: %0d parks, %0d takes, admin grants of the last %0d",
             FNS, parks_seen, takes_seen, grants_of[msq(FNS - 1, 0)]);
    if (parks_seen < 20 || takes_seen != parks_seen) fail("admin queues: parks and takes");
    all_admin = 1'b0;
    park_percent = 0;
    drop_percent = 0;
  endtask

  // Grants from the two levels while both functions can always be granted:
  // no function takes two grants in a row, whatever the number of its SQs.
  task automatic check_alternation(input string phase, input int count, input int fa,
                                   input int fb);
    int grants_before;
    int waited;
    int runs;
    int of_a;
    grants_before = grants_seen;
    grant_fns.delete();
    waited = 0;
    while (grants_seen < grants_before + count && waited < 20000) begin
      step();
      waited++;
    end
    if (grant_fns.size() < count) begin
      fail($sformatf("%s: %0d grants in %0d cycles", phase, grant_fns.size(), waited));
      return;
    end
    runs = 0;
    of_a = 0;
    for (int i = 0; i < count; i++) begin
      if (grant_fns[i] != fa && grant_fns[i] != fb) begin
        fail($sformatf("%s: grant of function %0d", phase, grant_fns[i]));
      end
      if (grant_fns[i] == fa) of_a++;
      if (i > 0 && grant_fns[i] == grant_fns[i-1]) runs++;
    end
    $display("%s: %0d of %0d grants to function %0d, %0d back-to-back grants of one function",
             phase, of_a, count, fa, runs);
    if (runs != 0) fail($sformatf("%s: %0d grants followed one of the same function", phase, runs));
  endtask

  task automatic fn_fair_directed();
    int fa;
    int fb;
    fa = (FNS > 2) ? 2 : 0;
    fb = FNS - 1 - ((FNS > 4) ? 2 : 0);
    fn_reset();
    create_cq(10, 4096, fa);
    create_cq(20, 4096, fb);
    for (int q = 11; q <= 18; q++) begin
      prio_next = q % 4;
      create_sq(q, 4096, 10, fa);
    end
    prio_next = 0;
    create_sq(21, 4096, 20, fb);
    ctl.run = '1;
    ready_percent = 100;
    repeat (4) step();
    for (int q = 11; q <= 18; q++) ring_open(q, 4000);
    ring_open(21, 4000);
    repeat (30) step();
    check_alternation("function turns, round robin", 400, fa, fb);

    // Weighted round robin inside the function with eight SQs
    fw_cfg.fn[fa].wrr_high = 8'd4;
    fw_cfg.fn[fa].wrr_medium = 8'd2;
    fw_cfg.fn[fa].wrr_low = 8'd0;
    set_mode(1'b1, fa);
    check_alternation("function turns, weighted round robin", 400, fa, fb);
    set_mode(1'b0, fa);
    ctl.run = '0;
    repeat (40) step();
    ctl.clear = '1;
    clear_model();
    step();
  endtask

  // Per-function CC.AMS, weights and burst, one fetch tag at a time, so every
  // grant is a pick among all waiting SQs. Function 1 runs weighted round
  // robin (weights 2, 1, 0, burst 2) on SQs 1 to 6, two of each class, and
  // function 3 runs round robin (burst 1) on SQs 7 to 9.
  task automatic fn_ams_directed();
    int q;
    int waited;
    int expected[MSQS];
    fn_reset();
    fw_cfg.fn[1].wrr_high = 8'd2;
    fw_cfg.fn[1].wrr_medium = 8'd1;
    fw_cfg.fn[1].wrr_low = 8'd0;
    fw_cfg.fn[1].arb_burst = 3'd1;
    fw_cfg.fn[3].wrr_high = 8'd0;
    fw_cfg.fn[3].wrr_medium = 8'd0;
    fw_cfg.fn[3].wrr_low = 8'd0;
    fw_cfg.fn[3].arb_burst = 3'd0;
    set_mode(1'b1, 1);
    set_mode(1'b0, 3);
    create_cq(1, 4096, 1);
    create_cq(7, 4096, 3);
    for (int i = 1; i <= 6; i++) begin
      prio_next = (i + 1) / 2;
      create_sq(i, 4096, 1, 1);
    end
    for (int i = 7; i <= 9; i++) begin
      prio_next = (i == 9) ? 0 : 3;
      create_sq(i, 4096, 7, 3);
    end
    prio_next = 0;
    ctl.run = '1;
    hold_returns = 1'b1;
    ready_percent = 100;
    repeat (4) step();
    for (int i = 1; i <= 9; i++) ring_open(i, 4000);
    waited = 0;
    while (tags_out != TAGS && waited < 400) begin
      step();
      waited++;
    end
    if (tags_out != TAGS) fail("function arbitration: tags not all taken");
    repeat (20) step();

    for (int i = 0; i < MSQS; i++) begin
      grants_of[i] = 0;
      expected[i]  = 0;
    end
    grant_fns.delete();
    for (int i = 0; i < 120; i++) begin
      one_grant(q);
      if (q >= 1 && q <= 6 && last_grant_count != ((last_grant_index % 64 == 63) ? 1 : 2)) begin
        fail($sformatf("function 1, burst 2: grant of %0d at index %0d", last_grant_count,
                       last_grant_index));
      end
      if (q >= 7 && q <= 9 && last_grant_count != 1) begin
        fail($sformatf("function 3, burst 1: grant of %0d", last_grant_count));
      end
    end
    for (int i = 1; i < grant_fns.size(); i++) begin
      if (grant_fns[i] == grant_fns[i-1]) begin
        fail($sformatf("function arbitration: grants %0d and %0d both to function %0d", i - 1, i,
                       grant_fns[i]));
      end
    end
    // 60 grants of function 1 are 10 rounds of 3 : 2 : 1, shared by the two
    // SQs of each class, and 60 of function 3 go to its SQs in turn.
    expected[1] = 15;
    expected[2] = 15;
    expected[3] = 10;
    expected[4] = 10;
    expected[5] = 5;
    expected[6] = 5;
    expected[7] = 20;
    expected[8] = 20;
    expected[9] = 20;
    for (int i = 1; i <= 9; i++) begin
      if (grants_of[i] != expected[i]) begin
        fail($sformatf("function arbitration: SQ %0d got %0d grants, expected %0d", i, grants_of[i],
                       expected[i]));
      end
    end
    $display("function arbitration: SQ 1 to 9 got %0d %0d %0d %0d %0d %0d, %0d %0d %0d grants",
             grants_of[1], grants_of[2], grants_of[3], grants_of[4], grants_of[5], grants_of[6],
             grants_of[7], grants_of[8], grants_of[9]);
    hold_returns = 1'b0;
    ctl.run = '0;
    repeat (40) step();
    ctl.clear = '1;
    clear_model();
    step();
    set_mode(1'b0, 1);
  endtask

  // DELETION
  // An SQ under sq_del is fetched up to the tail it had, a doorbell of it is
  // ignored and reported as for a missing queue, and del_unfetched is high
  // exactly while it has entries left and its function may fetch. SQ 3 holds
  // 100 entries on CQ 2 of 64, so the credit stops it part way.
  task automatic deletion_directed();
    int value;
    int waited;
    drain("before the deletion");
    ready_percent = 0;
    step();
    ring(3, 40);
    repeat (4) step();

    // fetch stopped, so the delete does not wait for the entries
    ctl.run = 1'b0;
    sq_del.active = 1'b1;
    sq_del.sqid = SX_QID_W'(3);
    repeat (4) step();
    if (unfetched(3) == 0) fail("deletion: SQ 3 has no entries left to test with");
    if (del_unfetched !== 1'b0) fail("deletion: del_unfetched high while the fetch is stopped");

    // a doorbell during the deletion moves nothing
    value = (host_tail[3] + 5) % sq_entries[3];
    sq_db_valid = 1'b1;
    sq_db.fn = '0;
    sq_db.qid = SX_QID_W'(3);
    sq_db.value = 16'(value);
    expected_ev_qid.push_back(3);
    expected_ev_info.push_back(value);
    expected_ev_detail.push_back(0);
    expected_ev_fn.push_back(0);
    ctl.run = 1'b1;
    repeat (4) step();
    if (expected_ev_qid.size() != 0) fail("deletion: doorbell of the deleting SQ not reported");
    if (del_unfetched !== 1'b1) fail("deletion: del_unfetched low with entries left");

    // fetched up to the old tail, then low for good
    ready_percent = 100;
    waited = 0;
    while (model_fetch[3] != host_tail[3] && waited < 2000) begin
      if (del_unfetched !== 1'b1) fail("deletion: del_unfetched low before the tail was reached");
      step();
      waited++;
    end
    if (model_fetch[3] != host_tail[3]) fail("deletion: SQ 3 not fetched up to its tail");
    repeat (4) step();
    for (int i = 0; i < 40; i++) begin
      if (del_unfetched !== 1'b0) fail("deletion: del_unfetched high with SQ 3 fetched to its tail");
      step();
    end
    sq_del.active = 1'b0;
    drain("deletion");
    $display("deletion: SQ 3 fetched to its tail and its doorbell ignored");
  endtask

  // A function chosen on the requests of the cycle before has none left in
  // the cycle in which the tail of another function lands. Function 1 gets
  // a doorbell, and function 4 one a cycle later. In the next cycle a
  // doorbell to a missing queue keeps the pick of function 1 off the read
  // port and function 1 stops requesting (its fetch goes low, or its SQ is
  // deleted by its set-up). Function 4 must then be granted as fast as on an
  // idle controller.
  task automatic fn_fallback_directed();
    int idle_latency;
    int latency;
    int fa;
    int fb;
    fa = 1;
    fb = (FNS > 4) ? 4 : FNS - 1;
    fn_reset();
    create_cq(1, 256, fa);
    create_cq(2, 256, fb);
    create_sq(1, 256, 1, fa);
    create_sq(2, 256, 2, fb);
    ctl.run = '1;
    ready_percent = 100;
    repeat (8) step();
    measure_latency(2, 1, idle_latency);
    drain("fallback, idle latency");
    if (idle_latency != IDLE_LATENCY) begin
      fail($sformatf("fallback: idle doorbell to grant %0d cycles, expected %0d", idle_latency,
                     IDLE_LATENCY));
    end
    for (int i = 0; i < MSQS; i++) grants_of[i] = 0;
    for (int variant = 0; variant < 2; variant++) begin
      int grants_before;
      longint start_cycle;
      string name;
      name = (variant == 0) ? "fetch stop" : "SQ delete";
      step();
      ring(1, 3);
      step();
      ring(2, 1);
      start_cycle = cycle;
      grants_before = grants_seen;
      step();
      sq_db_valid = 1'b1;
      sq_db.fn    = SX_FN_W'(fa);
      sq_db.qid   = SX_QID_W'(LAST_QUEUE - 1);
      sq_db.value = 16'd5;
      expected_ev_qid.push_back(LAST_QUEUE - 1);
      expected_ev_info.push_back(5);
      expected_ev_detail.push_back(0);
      expected_ev_fn.push_back(fa);
      if (variant == 0) begin
        ctl.run[fa] = 1'b0;
        ctl.fetch[fa] = 1'b0;
      end else begin
        sq_cfg_valid = 1'b1;
        sq_cfg = '0;
        sq_cfg.fn = SX_FN_W'(fa);
        sq_cfg.qid = SX_QID_W'(1);
        sq_live[1] = 1'b0;
      end
      while (grants_seen == grants_before && cycle < start_cycle + 50) step();
      latency = int'(last_grant_cycle - start_cycle);
      if (grants_seen == grants_before || last_grant_sqid != 2) begin
        fail($sformatf("fallback, %s: SQ 2 not granted first", name));
      end else if (latency != IDLE_LATENCY) begin
        fail($sformatf("fallback, %s: SQ 2 granted %0d cycles after its doorbell, %0d when idle",
                       name, latency, IDLE_LATENCY));
      end
      $display("fallback, %s: SQ 2 granted after %0d cycles, %0d on an idle controller", name,
               latency, IDLE_LATENCY);
      repeat (10) step();
      if (grants_of[1] != 0) fail($sformatf("fallback, %s: SQ 1 granted while it could not be", name));
      ctl.run = '1;
      drain($sformatf("fallback, %s", name));
      for (int i = 0; i < MSQS; i++) grants_of[i] = 0;
    end
  endtask

  // Grant stop and clear of one function while two others run. The cleared
  // function still has fetches, slots and mailbox room out, which come back
  // after its clear. The shared pools must then be exactly whole.
  task automatic fn_stop_clear_directed();
    int fs;
    int outstanding;
    int grants_other;
    int limit_grants;
    fs = 2;
    fn_reset();
    for (int f = 1; f <= 3; f++) begin
      create_cq(2 * f - 1, 1024, f);
      start_admin(16, 8, f);
      create_sq(2 * f - 1, 512, 2 * f - 1, f);
      create_sq(2 * f, 64, 2 * f - 1, f);
    end
    ctl.run = '1;
    all_admin = 1'b1;
    drop_percent = 30;
    stop_check = 1'b1;
    random_cycles(1500);

    ctl.run[fs] = 1'b0;
    for (int i = 0; i < MSQS; i++) grants_of[i] = 0;
    random_cycles(1500);
    grants_other = 0;
    for (int i = 0; i < MSQS; i++) begin
      if (sq_live[i] && m_fn(i) != fs) grants_other += grants_of[i];
    end
    $display("grant stop of function %0d: %0d grants of the others in 1500 cycles", fs, grants_other);
    if (grants_other < 20) fail($sformatf("grant stop: other functions got %0d grants", grants_other));

    // Clear while the function still holds reservations: fetch again, then
    // stop and clear a few cycles later
    ctl.run[fs] = 1'b1;
    ring_open(msq(fs, 0), sq_entries[msq(fs, 0)] - 1 - ring_used(msq(fs, 0)));
    ring_open(2 * fs - 1, sq_entries[2 * fs - 1] - 1 - ring_used(2 * fs - 1));
    ring_open(2 * fs, sq_entries[2 * fs] - 1 - ring_used(2 * fs));
    random_cycles(60);
    ctl.run[fs] = 1'b0;
    ready_percent = 100;
    doorbell_percent = 30;
    repeat (4) step();
    outstanding = 0;
    foreach (returns[i]) begin
      if (sq_live[returns[i].sqid] && m_fn(returns[i].sqid) == fs) outstanding++;
    end
    step();
    ctl.clear[fs] = 1'b1;
    dead_fn = fs;
    for (int i = 0; i < MSQS; i++) begin
      if (sq_live[i] && m_fn(i) == fs) sq_live[i] = 1'b0;
      if (m_cq_fn(i) == fs && (i == msq(fs, 0) || i < QUEUES)) cq_posted[i] = 0;
    end
    unbound_mode = 1'b1;
    $display("clear of function %0d with %0d of its returns outstanding", fs, outstanding);
    if (outstanding == 0) fail("function clear: nothing of the function was outstanding");
    random_cycles(1500);
    drain("function clear");
    unbound_mode = 1'b0;
    dead_fn = -1;
    stop_check = 1'b0;
    all_admin = 1'b0;
    drop_percent = 0;

    // The pools are whole: exactly every tag and every slot is granted
    pcie.mrrs = 3'd0;
    hold_returns = 1'b1;
    hold_slots = 1'b1;
    slot_budget = 0;
    repeat (4) step();
    for (int q = 1; q <= 6; q++) begin
      if (sq_live[q]) ring_open(q, sq_entries[q] - 1 - ring_used(q));
    end
    limit_grants = grants_seen;
    repeat (100) step();
    if (tags_out != TAGS) begin
      fail($sformatf("after the clear: %0d fetches outstanding, tag pool is %0d", tags_out, TAGS));
    end
    hold_returns = 1'b0;
    repeat (600) step();
    if (free_slots != 0) fail($sformatf("after the clear: %0d slots left unused", free_slots));
    $display("after the clear: %0d grants with tags held, all %0d slots taken",
             grants_seen - limit_grants, SLOTS);
    hold_slots = 1'b0;
    drain("pools after the clear");
    pcie.mrrs = 3'd2;
  endtask

  // Mailbox room comes back from sx_adm and, for an admin entry dropped at
  // the parser, from sx_cmd, possibly in one cycle.
  task automatic adm_drop_directed();
    int grants_before;
    fn_reset();
    start_admin(16, 16);
    ctl.run = '1;
    ready_percent = 100;
    hold_mbx = 1'b1;
    drop_percent = 100;
    repeat (4) step();
    grants_before = grants_seen;
    step();
    ring(0, 3);
    repeat (60) step();
    if (mbx_out != 2 || grants_seen == grants_before) begin
      fail($sformatf("mailbox: %0d admin entries granted with room for 2", mbx_out));
    end
    while (drop_queue < 2 && returns.size() > 0) step();
    if (drop_queue != 2) fail($sformatf("mailbox: %0d entries dropped, expected 2", drop_queue));
    if (model_fetch[0] == host_tail[0]) fail("mailbox: third entry granted without room");

    // One drop gives one entry of room
    step();
    adm_drop = 1'b1;
    drop_queue--;
    mbx_out--;
    repeat (40) step();
    if (model_fetch[0] != host_tail[0]) fail("mailbox: room of a dropped entry not returned");
    if (mbx_out != 2) fail($sformatf("mailbox: %0d entries out after the drop", mbx_out));

    // A drop and a take by firmware in the same cycle give two
    while (drop_queue < 2 && returns.size() > 0) step();
    step();
    adm_drop = 1'b1;
    mbx_room_free = 1'b1;
    drop_queue -= 2;
    mbx_out -= 2;
    step();
    ring(0, 2);
    repeat (40) step();
    if (model_fetch[0] != host_tail[0] || mbx_out != 2) begin
      fail("mailbox: room of a drop and a take in one cycle not both returned");
    end
    // Two entries of room from sx_sqf in one cycle
    while (drop_queue < 2 && returns.size() > 0) step();
    step();
    unbound_room = 4'd2;
    drop_queue -= 2;
    mbx_out -= 2;
    step();
    ring(0, 2);
    repeat (40) step();
    if (model_fetch[0] != host_tail[0] || mbx_out != 2) begin
      fail("mailbox: room of two entries that bind no slot not returned");
    end
    $display("mailbox: 7 admin entries granted on room returned by drops, takes and sx_sqf");
    hold_mbx = 1'b0;
    drop_percent = 0;
    drain("mailbox room");
  endtask

  // RANDOM PHASE
  task automatic random_phase(input string phase, input int mrrs, input int burst);
    pcie.mrrs = 3'(mrrs);
    fw_cfg.fn[0].arb_burst = 3'(burst);
    repeat (4) step();
    max_batch = 0;
    ctl.run = 1'b1;
    doorbell_percent = 30;
    bad_doorbell_percent = 5;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      ready_percent = (i % 1000 < 500) ? 60 : 95;
      step();
    end
    drain(phase);
    $display("%s: %0d grants, %0d entries, largest batch %0d", phase, grants_seen, entries_seen,
             max_batch);
  endtask

  initial begin
    int latency_one;
    int latency_eight;
    int limit_grants;
    ctl = '0;
    cc = '0;
    sq_del = '0;
    tag_budget = 0;
    slot_budget = 0;
    prio_next = 0;
    fw_cfg = '0;
    pcie = '0;
    admin_sq_cfg = '0;
    admin_cq_cfg = '0;
    sq_cfg_valid = 1'b0;
    sq_cfg = '0;
    cq_cfg_valid = 1'b0;
    cq_cfg = '0;
    sq_db_valid = 1'b0;
    sq_db = '0;
    grant_ready = 1'b0;
    tag_free = '0;
    slot_free = '0;
    sq_head_valid = 1'b0;
    sq_head = '0;
    credit_valid = 1'b0;
    credit = '0;
    mbx_room_free = 1'b0;
    adm_drop = 1'b0;
    unbound_slots = '0;
    unbound_room = '0;
    unbound_mode = 1'b0;
    drop_percent = 0;
    dead_fn = -1;
    answer_delay = 1;
    all_admin = 1'b0;
    hold_mbx = 1'b0;
    stop_check = 1'b0;
    fetch_prev = '0;
    park_fn = '0;
    head_lookup_fn = '0;
    head_lookup_sqid = '0;
    cq_lookup_fn = '0;
    cq_lookup_sqid = '0;
    cycle = 0;
    errors = 0;
    hold_history = '0;
    clear_model();
    hold_returns = 1'b0;
    hold_slots = 1'b0;
    hold_parks = 1'b0;
    hold_consume = 1'b0;
    return_storm_cq = -1;
    return_gap = 0;
    return_beats = 0;
    park_return = 1'b0;
    park_take_valid = 1'b0;
    park_percent = 0;
    admin_percent = 0;
    parks_seen = 0;
    takes_seen = 0;
    ready_percent = 100;
    doorbell_percent = 0;
    bad_doorbell_percent = 0;
    pcie.mrrs = 3'd2;
    fw_cfg.fn[0].arb_burst = 3'd7;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Two SQs share CQ 1 of eight entries, SQ 4 has the largest ring.
    start_admin(32, 16);
    create_cq(1, 8);
    create_cq(2, 64);
    create_cq(LAST_QUEUE, 256);
    prio_next = 1;
    create_sq(1, 128, 1);
    prio_next = 0;
    create_sq(2, 16, 1);
    prio_next = 3;
    create_sq(3, 100, 2);
    prio_next = 2;
    create_sq(4, 4096, 2);
    prio_next = 1;
    create_sq(5, 70, LAST_QUEUE);
    prio_next = 3;
    create_sq(LAST_QUEUE, 2, LAST_QUEUE);
    prio_next = 0;
    ctl.run = 1'b1;
    repeat (4) step();

    // Doorbell to grant on an idle controller
    measure_latency(5, 1, latency_one);
    drain("latency one");
    measure_latency(4, 8, latency_eight);
    drain("latency eight");
    $display("doorbell to grant: %0d cycles for 1 entry, %0d for 8 entries (limit %0d)",
             latency_one, latency_eight, LATENCY_LIMIT);
    if (latency_one > LATENCY_LIMIT || latency_eight > LATENCY_LIMIT) begin
      fail("doorbell to grant latency over its budget");
    end

    hazard_sweep(4);
    hazard_sweep(3);
    hazard_sweep(0);
    $display("hazard sweep: %0d grants", grants_seen);

    random_phase("random, MRRS 512, no burst limit", 2, 7);
    random_phase("random, MRRS 128, burst 2", 0, 1);
    fw_cfg.fn[0].wrr_high = 8'd3;
    fw_cfg.fn[0].wrr_medium = 8'd1;
    fw_cfg.fn[0].wrr_low = 8'd0;
    set_mode(1'b1);
    random_phase("random weighted, MRRS 256, burst 1", 1, 0);
    random_phase("random weighted, MRRS 4096, burst 4", 5, 2);
    set_mode(1'b0);

    deletion_directed();

    // No grant while run is low, doorbells still land
    ctl.run = 1'b0;
    repeat (4) step();
    begin
      int grants_before;
      grants_before = grants_seen;
      doorbell_percent = 50;
      repeat (200) step();
      doorbell_percent = 0;
      if (grants_seen != grants_before) fail("grant issued while run was low");
    end
    ctl.run = 1'b1;
    drain("run restored");

    // Clear, then check that the tag and slot pools are exact.
    ctl.run = 1'b0;
    repeat (4) step();
    step();
    ctl.clear = '1;
    clear_model();
    step();
    begin
      step();
      sq_db_valid = 1'b1;
      sq_db.fn    = '0;
      sq_db.qid   = SX_QID_W'(1);
      sq_db.value = 16'd1;
      expected_ev_qid.push_back(1);
      expected_ev_info.push_back(1);
      expected_ev_detail.push_back(0);
      expected_ev_fn.push_back(0);
      repeat (4) step();
      if (expected_ev_qid.size() != 0) fail("doorbell to a cleared SQ was not reported");
    end
    start_admin(64, 64);
    create_cq(1, 4096);
    for (int q = 1; q <= 4; q++) create_sq(q, 1024, 1);

    // Two-entry grants, so the tags run out before the slots on both builds
    pcie.mrrs = 3'd0;
    fw_cfg.fn[0].arb_burst = 3'd7;
    hold_returns = 1'b1;
    hold_slots = 1'b1;
    ctl.run = 1'b1;
    repeat (4) step();
    for (int q = 1; q <= 4; q++) begin
      step();
      host_tail[q] = 1000;
      sq_db_valid = 1'b1;
      sq_db.fn = '0;
      sq_db.qid = SX_QID_W'(q);
      sq_db.value = 16'd1000;
    end
    limit_grants = grants_seen;
    repeat (100) step();
    limit_grants = grants_seen - limit_grants;
    if (tags_out != TAGS)
      fail($sformatf("%0d fetches outstanding, tag pool is %0d", tags_out, TAGS));
    hold_returns = 1'b0;
    repeat (600) step();
    if (free_slots != 0) begin
      fail($sformatf("%0d slots left unused with entries waiting", free_slots));
    end
    $display("limit phase: %0d grants with tags held, all %0d slots taken", limit_grants, SLOTS);
    hold_slots = 1'b0;
    drain("limit phase");

    // Parks and takes on small admin CQs, meeting grants and head doorbell
    // returns on CQ 0
    park_directed();
    for (int size = 2; size <= 4; size++) begin
      ctl.run = 1'b0;
      repeat (4) step();
      step();
      ctl.clear = '1;
      clear_model();
      step();
      start_admin(16, size);
      create_cq(1, 8);
      create_sq(1, 64, 1);
      park_percent  = 50;
      admin_percent = 70;
      // Two rounds, so the boot build's smaller slot count still sees 100 parks
      repeat (2) random_phase($sformatf("random parks, admin CQ of %0d", size), 2, 7);
    end
    park_percent  = 0;
    admin_percent = 0;
    $display("parks: %0d returns, %0d takes", parks_seen, takes_seen);
    if (parks_seen < 100 || takes_seen != parks_seen) begin
      fail($sformatf(
           "%0d parks and %0d takes, expected at least 100 and equal", parks_seen, takes_seen));
    end

    order_directed();
    turn_directed();
    storm_directed();
    create_pair_directed();
    create_storm_directed();

    adm_drop_directed();
    if (FNS > 1) begin
      fn_admin_directed();
      fn_fair_directed();
      fn_ams_directed();
      fn_fallback_directed();
      fn_stop_clear_directed();
    end else begin
      $display("one function: the tests of several functions apply to the client build only");
    end

    if (errors == 0) begin
      $display("%0d grants, %0d entries checked", grants_seen, entries_seen);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
