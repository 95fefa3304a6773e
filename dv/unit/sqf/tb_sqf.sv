// Grants, interleaved read data of several IDs, drains, deletion marks and slot returns on sx_sqf against a model of IDs, slots and heads.
module tb_sqf;
  import sx_pkg::*;

  localparam sx_cfg_t CFG = SX_CFG;
  localparam int TAGS = CFG.fetch_tags;
  localparam int SLOTS = CFG.slots;
  localparam int BEATS = SX_SQE_BEATS;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RANDOM_CYCLES = 20000;
  localparam int REPORT_DELAY = 2;  // cycles from the last beat of an entry to its head report
  localparam int RETURN_DELAY = 2;  // cycles from the last beat of a read to its tag return
  localparam int SQS = 5;
  localparam int FNS = SX_FN;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT PORTS
  sx_ctl_t                      ctl;
  logic                         grant_valid;
  logic                         grant_ready;
  sx_grant_t                    grant;
  logic                         ar_valid;
  logic                         ar_ready;
  sx_host_ax_t                  ar;
  logic                         r_valid;
  sx_host_r_t                   r;
  logic                         sqe_valid;
  sx_sqe_beat_t                 sqe;
  logic         [   SX_TAG_W:0] tag_free;
  logic                         sq_head_valid;
  sx_sq_head_t                  sq_head;
  logic                         cpl_free_valid;
  logic         [SX_SLOT_W-1:0] cpl_free;
  logic         [  SX_FN_W-1:0] cpl_free_fn;
  logic                         drop_valid;
  logic         [SX_SLOT_W-1:0] drop;
  logic         [  SX_FN_W-1:0] drop_fn;
  logic         [          1:0] slot_free;
  logic         [          3:0] unbound_slots;
  logic         [          3:0] unbound_room;
  logic [SX_FN-1:0][SX_SLOT_W:0] fn_held;
  logic         [    SX_FN-1:0] fn_active;
  logic                         ev_valid;
  sx_event_t                    ev;
  logic                         idle;
  sx_sq_del_t                   sq_del;
  logic                         release_valid;
  logic                         release_ready;
  logic         [SX_SLOT_W-1:0] release_slot;
  logic         [  SX_FN_W-1:0] release_fn;
  logic         [  SX_SLOT_W:0] free_slots;
  logic                         mark;
  logic                         marked_busy;
  logic                         del_fetch_busy;
  logic                         quiet;

  sx_sqf #(
      .CFG(CFG)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_i           (ctl),
      .sq_del_i        (sq_del),
      .grant_valid_i   (grant_valid),
      .grant_ready_o   (grant_ready),
      .grant_i         (grant),
      .ar_valid_o      (ar_valid),
      .ar_ready_i      (ar_ready),
      .ar_o            (ar),
      .r_valid_i       (r_valid),
      .r_i             (r),
      .sqe_valid_o     (sqe_valid),
      .sqe_o           (sqe),
      .tag_free_o      (tag_free),
      .sq_head_valid_o (sq_head_valid),
      .sq_head_o       (sq_head),
      .cpl_free_valid_i(cpl_free_valid),
      .cpl_free_i      (cpl_free),
      .cpl_free_fn_i   (cpl_free_fn),
      .drop_valid_i    (drop_valid),
      .drop_i          (drop),
      .drop_fn_i       (drop_fn),
      .release_valid_i (release_valid),
      .release_ready_o (release_ready),
      .release_i       (release_slot),
      .release_fn_i    (release_fn),
      .slot_free_o     (slot_free),
      .unbound_slots_o (unbound_slots),
      .unbound_room_o  (unbound_room),
      .free_slots_o    (free_slots),
      .fn_held_o       (fn_held),
      .fn_active_o     (fn_active),
      .mark_i          (mark),
      .marked_busy_o   (marked_busy),
      .del_fetch_busy_o(del_fetch_busy),
      .quiet_o         (quiet),
      .ev_valid_o      (ev_valid),
      .ev_o            (ev),
      .idle_o          (idle)
  );

  // MODEL STATE
  typedef struct {
    int              serial;
    int              fn;
    int              sqid;
    int              index;
    int              count;
    longint unsigned addr;
    int              tag;         // -1 until issued, then the read ID less the SQE base
    int              beats_sent;
    int              credited;    // beats of the ID counted against this read
    bit              local_answer;  // answered with error beats ahead of older reads of its ID
    longint          ready_at;
    bit              error;       // beats of this fetch return SLVERR
    bit              held;        // data withheld until released
    bit              complete;
    bit              entry_kept;
    longint          granted_at;
  } fetch_t;

  typedef struct {
    logic [SX_DW-1:0] data;
    int               serial;
    int               fn;
    int               sqid;
    int               tag;
    int               beat;
    bit               error;
    bit               last;
    bit               kept;  // forwarded, which an entry started in a drain is not
  } beat_t;

  int sq_entries[SQS];
  int sq_fetch[SQS];
  fetch_t fetches[$];  // granted, in grant order
  fetch_t reads[$];  // AR issued, data outstanding
  int grant_order[int][$];  // serials per SQ (fn * 256 + SQ) in grant order
  bit serial_complete[int];
  longint serial_done_at[int];  // cycle the data of the serial was all sent
  int order_model[$];  // serials granted whose tag has not returned
  int del_order_checked = 0;
  int report_checks = 0;
  int overtakes = 0;  // head reports while an earlier read of another SQ is out
  int serial_tag[int];  // tag seen on the forwarded beats of each serial

  // Head reports and tag returns due, by the cycle they are due in
  typedef struct {
    longint due;
    int     fn;
    int     sqid;
    int     head;
    int     serial;
    bit     overtook;
  } report_t;

  report_t reports_due[$];
  report_t returns_tag_due[$];
  beat_t expected_beat[$];
  int slot_owner[SLOTS];  // -1 when free
  int entry_slot[int];  // serial * 8 + entry
  int returns_due[$];
  longint returns_time[$];
  int serial_errors[int];
  int serial_fn[int];
  int serial_sqid[int];

  // Per-function model: slots bound and not yet returned, and the function
  // of every bound slot. Returns driven in a cycle count from the next one.
  int model_held[FNS];
  int slot_fn[SLOTS];
  int returns_fn[$];
  int held_checks;
  int active_checks;
  int fn_returns[3];  // returns of a function other than 0, by path

  // Reservations of entries that bind no slot, by the rules, and as seen
  longint unbound_slots_due;
  longint unbound_room_due;
  longint unbound_slots_seen;
  longint unbound_room_seen;

  // Head reports in the order they were seen, as fn * 256 + SQ, and their heads
  int head_log[$];
  int head_values[$];

  longint cycle;
  int errors;
  int next_serial;
  int tags_out;
  int slots_left;
  int pushed_last;
  bit expect_tag_free;
  int expected_ev_qid[$];
  int expected_ev_info[$];
  int expected_ev_fn[$];
  int grants_done;
  int beats_seen;
  int heads_seen;
  int grant_percent;
  int beat_percent;
  int ar_ready_percent;
  int error_permille;
  int max_interleave;
  bit hold_next;
  bit grant_taken;
  int held_serial;

  function automatic int sq_key(input int fn, input int q);
    return fn * 256 + q;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors < 10) $error("cycle %0d: %s", cycle, message);
  endtask

  // OBSERVE
  int slot_sqid[SLOTS];
  bit snapshot[int];  // slots marked for a delete and not yet returned
  int marks_checked;
  int busy_checked;
  int ghost_beats;
  int released_count;
  int drained_beats = 0;  // beats sent while their function drains

  function automatic bit deleted_fetch_open(input int q);
    foreach (fetches[i]) begin
      if (fetches[i].sqid == q && !serial_complete[fetches[i].serial]) return 1'b1;
    end
    return grant_valid && int'(grant.sqid) == q;
  endfunction

  // A fetch of the SQ, other than the held one, is granted or offered and
  // its data is not all back.
  function automatic bit fetch_open(input int q);
    foreach (fetches[i]) begin
      if (fetches[i].sqid == q && fetches[i].serial != held_serial &&
          !serial_complete[fetches[i].serial])
        return 1'b1;
    end
    return grant_valid && int'(grant.sqid) == q;
  endfunction

  // The host model starts a read at most 204 cycles after its AR and sends a
  // beat a cycle here, so 1,000 cycles is ample for every fetch of the SQ.
  task automatic wait_for_data(input int q, input string what);
    int budget;
    budget = 1000;
    while (fetch_open(q) && budget > 0) begin
      step();
      budget--;
    end
    if (fetch_open(q)) fail($sformatf("%s: SQ %0d fetch still open after 1000 cycles", what, q));
    repeat (20) step();
  endtask

  function automatic bit model_active(input int f);
    foreach (order_model[i]) if (serial_fn[order_model[i]] == f) return 1'b1;
    return grant_valid && int'(grant.fn) == f;
  endfunction

  // Called after the beats of the cycle are taken into the model
  task automatic observe_held();
    foreach (returns_fn[i]) model_held[returns_fn[i]]--;
    returns_fn.delete();
    for (int f = 0; f < FNS; f++) begin
      if (int'(fn_held[f]) != model_held[f]) begin
        fail($sformatf("fn_held[%0d] %0d, %0d slots bound to the function", f, fn_held[f],
                       model_held[f]));
      end
    end
    held_checks++;
  endtask

  // Called before the head report of the cycle leaves the model
  task automatic observe_functions();
    for (int f = 0; f < FNS; f++) begin
      // With one function fn_active is the unit's quiet, which also covers
      // its pulses, so only the model's active cycles are checked there.
      if (FNS > 1 && fn_active[f] != model_active(f)) begin
        fail($sformatf("fn_active[%0d] %0d, expected %0d", f, fn_active[f], model_active(f)));
      end else if (FNS == 1 && model_active(f) && !fn_active[f]) begin
        fail("fn_active low with a fetch granted and not retired");
      end
    end
    active_checks++;
    unbound_slots_seen += unbound_slots;
    unbound_room_seen  += unbound_room;
  endtask

  task automatic observe_outputs();
    observe_functions();
    // Exact idle: never idle while a slot, tag or beat is out
    if (idle) begin
      if (tags_out > discards_due || expected_beat.size() != 0) fail("idle with a fetch outstanding");
      foreach (slot_owner[s]) if (slot_owner[s] != -1) begin
        fail($sformatf("idle with slot %0d out", s));
        break;
      end
      if (free_slots != (SX_SLOT_W + 1)'(SLOTS)) fail("idle without every slot free");
    end
    if (marked_busy != (snapshot.size() != 0)) begin
      fail($sformatf("marked_busy %0d with %0d marked slots out", marked_busy, snapshot.size()));
    end
    if (snapshot.size() != 0) marks_checked++;
    if (sq_del.active) begin
      // Discards in a drain are only known to the model at the end of it.
      if (!drain_window() && !del_fetch_busy && deleted_fetch_open(int'(sq_del.sqid)))
        fail("del_fetch_busy low with a fetch open");
      busy_checked++;
    end

    // Entry beats leave one cycle after they arrive.
    if (expected_beat.size() > 0 && !expected_beat[0].kept) begin
      beat_t exp;
      exp = expected_beat.pop_front();
      ghost_beats++;
      // The entry took no slot, so the count reserved for it comes back here.
      if (exp.beat % BEATS == 0) begin
        slots_left++;
        unbound_slots_due++;
        if (exp.sqid == 0) unbound_room_due++;
      end
      if (sqe_valid) fail("beat of an entry started in a drain forwarded");
    end else if (expected_beat.size() > 0) begin
      beat_t exp;
      exp = expected_beat.pop_front();
      if (!sqe_valid) begin
        fail("beat not forwarded in the cycle after it arrived");
      end else begin
        int entry;
        int key;
        entry = exp.beat / BEATS;
        key   = exp.serial * 8 + entry;
        beats_seen++;
        if (sqe.data != exp.data) fail("entry data corrupted");
        if (int'(sqe.sqid) != exp.sqid)
          fail($sformatf("beat SQ %0d, expected %0d", sqe.sqid, exp.sqid));
        if (int'(sqe.fn) != exp.fn)
          fail($sformatf("beat function %0d, expected %0d", sqe.fn, exp.fn));
        // The tag is the unit's own, so it is checked for being one per
        // fetch: fixed over its beats and held by no other open fetch.
        if (serial_tag.exists(exp.serial)) begin
          if (serial_tag[exp.serial] != int'(sqe.tag))
            fail($sformatf("fetch %0d changed tag from %0d to %0d", exp.serial,
                           serial_tag[exp.serial], sqe.tag));
        end else begin
          foreach (order_model[i]) begin
            if (order_model[i] != exp.serial && serial_tag.exists(order_model[i]) &&
                serial_tag[order_model[i]] == int'(sqe.tag))
              fail($sformatf("tag %0d of fetch %0d is still held by fetch %0d", sqe.tag,
                             exp.serial, order_model[i]));
          end
          serial_tag[exp.serial] = int'(sqe.tag);
        end
        if (int'(sqe.beat) != exp.beat % BEATS) fail("beat number within the entry wrong");
        if (sqe.error != exp.error) fail("beat error flag wrong");
        if (exp.beat % BEATS == 0) begin
          if (slot_owner[sqe.slot] != -1) begin
            fail($sformatf(
                 "slot %0d handed out while owned by entry %0d", sqe.slot, slot_owner[sqe.slot]));
          end
          slot_owner[sqe.slot] = key;
          slot_sqid[sqe.slot] = exp.sqid;
          slot_fn[sqe.slot] = exp.fn;
          model_held[exp.fn]++;
          entry_slot[key] = int'(sqe.slot);
        end else if (!entry_slot.exists(key) || entry_slot[key] != int'(sqe.slot)) begin
          fail($sformatf("entry %0d changed slot within its beats", key));
        end
        if (exp.beat % BEATS == BEATS - 1) begin
          returns_due.push_back(int'(sqe.slot));
          returns_time.push_back(cycle + 5 + $urandom_range(300));
        end
      end
    end else begin
      if (sqe_valid) fail("beat out of nowhere");
    end

    if (int'(tag_free) > 1) fail($sformatf("tag_free %0d, at most one tag returns", tag_free));

    observe_held();

    if (int'(slot_free) != pushed_last) begin
      fail($sformatf("slot_free %0d, %0d slots pushed", slot_free, pushed_last));
    end
    slots_left += int'(slot_free);

    if (ev_valid) begin
      if (expected_ev_qid.size() == 0) begin
        fail("unexpected fetch error event");
      end else begin
        int eq;
        int einfo;
        int efn;
        eq = expected_ev_qid.pop_front();
        einfo = expected_ev_info.pop_front();
        efn = expected_ev_fn.pop_front();
        if (int'(ev.fn) != efn) fail($sformatf("event function %0d, expected %0d", ev.fn, efn));
        if (ev.code != SX_EV_SQE_FETCH || int'(ev.qid) != eq || int'(ev.info) != einfo) begin
          fail($sformatf(
               "event %0d SQ %0d info %0d, expected %0d/%0d", ev.code, ev.qid, ev.info, eq, einfo));
        end
      end
    end else if (expected_ev_qid.size() > 0) begin
      fail("fetch error event missing");
      expected_ev_qid.delete();
      expected_ev_info.delete();
      expected_ev_fn.delete();
    end

    // A delete waits while a fetch of its SQ holds its tag or is offered. A
    // discard in a drain frees the SQ before its tag is back, so the exact
    // check stops in drains.
    if (sq_del.active && !drain_window()) begin
      bit want;
      want = grant_valid && grant.sqid == sq_del.sqid;
      foreach (order_model[i]) if (serial_sqid[order_model[i]] == int'(sq_del.sqid)) want = 1'b1;
      if (del_fetch_busy != want) begin
        fail($sformatf("del_fetch_busy %0d, expected %0d: SQ %0d", del_fetch_busy, want,
                       sq_del.sqid));
      end
      del_order_checked++;
    end

    // One head report per entry, two cycles after its last beat, at the ring
    // index of the fetch plus the entries of the fetch arrived so far.
    if (reports_due.size() > 0 && reports_due[0].due < cycle) begin
      fail($sformatf("head report of SQ %0d head %0d missed its cycle", reports_due[0].sqid,
                     reports_due[0].head));
      void'(reports_due.pop_front());
    end
    if (reports_due.size() > 0 && reports_due[0].due == cycle) begin
      report_t exp;
      exp = reports_due.pop_front();
      if (!sq_head_valid) begin
        fail($sformatf("no head report for SQ %0d head %0d", exp.sqid, exp.head));
      end else begin
        if (int'(sq_head.fn) != exp.fn || int'(sq_head.sqid) != exp.sqid ||
            int'(sq_head.head) != exp.head) begin
          fail($sformatf("head report fn %0d SQ %0d head %0d, expected %0d/%0d/%0d", sq_head.fn,
                         sq_head.sqid, sq_head.head, exp.fn, exp.sqid, exp.head));
        end
        report_checks++;
        if (exp.overtook) overtakes++;
      end
    end else if (sq_head_valid) begin
      fail($sformatf("head report of SQ %0d head %0d with no entry due", sq_head.sqid,
                     sq_head.head));
    end
    if (sq_head_valid) begin
      head_log.push_back(sq_key(int'(sq_head.fn), int'(sq_head.sqid)));
      head_values.push_back(int'(sq_head.head));
      heads_seen++;
    end

    // A tag returns two cycles after the last beat of its read. Any other
    // return is a read discarded in a drain, oldest unissued first.
    if (returns_tag_due.size() > 0 && returns_tag_due[0].due == cycle) begin
      report_t exp;
      exp = returns_tag_due.pop_front();
      if (tag_free != 1) fail($sformatf("tag of fetch %0d not returned two cycles after its data",
                                        exp.serial));
      retire_serial(exp.serial);
    end else if (tag_free != 0) begin
      if (!drain_window()) fail("tag returned with no read done and no drain");
      else discard_oldest();
    end
    tags_out -= int'(tag_free);
  endtask

  // Tags of one SQ return in fetch order, except that a discarded read may
  // return ahead of older reads of its SQ still in flight.
  task automatic retire_serial(input int serial, input bit discarded = 1'b0);
    int key;
    int place;
    key = sq_key(serial_fn[serial], serial_sqid[serial]);
    place = -1;
    if (grant_order.exists(key)) begin
      foreach (grant_order[key][i]) if (grant_order[key][i] == serial) place = i;
    end
    if (place < 0 || (place != 0 && !discarded)) begin
      fail($sformatf("fetch %0d returns ahead of an older fetch of its SQ", serial));
    end else begin
      grant_order[key].delete(place);
    end
    foreach (order_model[i]) begin
      if (order_model[i] == serial) begin
        order_model.delete(i);
        break;
      end
    end
  endtask

  // The discarded read is the oldest one not issued. Its tag and reserved
  // slots come back without data.
  task automatic discard_oldest();
    int f;
    f = -1;
    foreach (fetches[i]) begin
      if (fetches[i].tag < 0) begin
        f = i;
        break;
      end
    end
    if (f < 0) begin
      fail("tag returned with no read to discard");
    end else begin
      serial_complete[fetches[f].serial] = 1'b1;
      slots_left += fetches[f].count;
      unbound_slots_due += fetches[f].count;
      if (fetches[f].sqid == 0) unbound_room_due += fetches[f].count;
      discards_done++;
      retire_serial(fetches[f].serial, 1'b1);
      fetches.delete(f);
    end
  endtask

  task automatic observe_ar();
    if (ar_valid && ar_ready) begin
      int f;
      f = -1;
      // Reads of a draining function are discarded, never issued.
      for (int i = 0; i < fetches.size(); i++) begin
        if (fetches[i].tag < 0 && !ctl.drain[fetches[i].fn]) begin
          f = i;
          break;
        end
      end
      if (f < 0) begin
        fail("read request without a grant");
      end else begin
        fetch_t item;
        int tag;
        item = fetches[f];
        tag  = int'(ar.id) - int'(SX_ID_SQE);
        if (tag < 0 || tag >= TAGS) fail($sformatf("read ID %0d outside the SQE class", ar.id));
        // Reads in flight share an ID exactly when they are of one SQ
        foreach (reads[i]) begin
          if ((reads[i].fn == item.fn && reads[i].sqid == item.sqid) != (reads[i].tag == tag)) begin
            fail($sformatf("read of fn %0d SQ %0d on ID %0d beside fn %0d SQ %0d on ID %0d",
                           item.fn, item.sqid, ar.id, reads[i].fn, reads[i].sqid,
                           int'(SX_ID_SQE) + reads[i].tag));
          end
        end
        if (longint'(ar.addr) != item.addr) fail($sformatf("read address %h differs from the grant %h (serial %0d, granted %0d, drain %0d)", ar.addr, item.addr, item.serial, item.granted_at, ctl.drain));
        if (int'(ar.len) != item.count * BEATS - 1) fail("read length wrong");
        if (int'(ar.user) != item.fn)
          fail($sformatf("read of function %0d carries user %0d", item.fn, ar.user));
        if (int'(ar.size) != $clog2(SX_DW / 8)) fail("read size wrong");
        if (ar.burst != 2'b01) fail("read burst not INCR");
        fetches[f].tag = tag;
        item.tag = tag;
        item.ready_at = cycle + 4 + $urandom_range(200);
        item.held = hold_next;
        if (hold_next) held_serial = item.serial;
        hold_next = 1'b0;
        reads.push_back(item);
      end
    end
  endtask

  // DRIVE
  // A grant offered at a falling edge is taken at the next rising edge when
  // grant_ready is high at the falling edge.
  task automatic take_grant();
    if (grant_valid && grant_ready) begin
      fetch_t item;
      item.serial = next_serial++;
      item.fn = int'(grant.fn);
      item.sqid = int'(grant.sqid);
      item.index = int'(grant.index);
      item.count = int'(grant.count);
      item.addr = longint'(grant.addr);
      item.tag = -1;
      item.beats_sent = 0;
      item.credited = 0;
      item.local_answer = 1'b0;
      item.complete = 1'b0;
      item.granted_at = cycle;
      item.error = ($urandom_range(999) < error_permille);
      fetches.push_back(item);
      grant_order[sq_key(item.fn, item.sqid)].push_back(item.serial);
      order_model.push_back(item.serial);
      serial_complete[item.serial] = 1'b0;
      serial_fn[item.serial] = item.fn;
      serial_sqid[item.serial] = item.sqid;
      tags_out++;
      slots_left -= item.count;
      grants_done++;
      grant_taken = 1'b1;
    end
  endtask

  // Random traffic puts each SQ in one function. SQ 0 stands for the admin
  // queue of function 0.
  function automatic int fn_of(input int q);
    return q % FNS;
  endfunction

  task automatic offer_grant(input int q, input int index, input int count, input int fn = -1);
    grant_valid = 1'b1;
    grant.fn    = SX_FN_W'((fn < 0) ? fn_of(q) : fn);
    grant.sqid  = SX_QID_W'(q);
    grant.index = SX_QIDX_W'(index);
    grant.count = 4'(count);
    grant.addr  = SX_HADDR_W'(64'h1_2345_6000 + longint'(q) * 64'h10_0000 + longint'(index) * 64);
    sq_fetch[q] = (index + count) % sq_entries[q];
  endtask

  // Largest batch sx_arb can grant at the fetch pointer: never past the ring
  // end, a 4 KiB page of the ring or 8 entries.
  function automatic int batch_room(input int q);
    int room;
    room = sq_entries[q] - sq_fetch[q];
    if (64 - (sq_fetch[q] % 64) < room) room = 64 - (sq_fetch[q] % 64);
    if (room > 8) room = 8;
    return room;
  endfunction

  task automatic drive_grant();
    if (grant_taken) begin
      grant_valid = 1'b0;
      grant_taken = 1'b0;
    end

    if (!grant_valid && tags_out < TAGS && $urandom_range(99) < grant_percent) begin
      int q;
      int room;
      int count;
      q = $urandom_range(SQS - 1);
      room = batch_room(q);
      count = 1 + $urandom_range(room - 1);
      if (count <= slots_left) offer_grant(q, sq_fetch[q], count);
    end
    take_grant();
  endtask

  // AXI returns the reads of one ID in order, so only the oldest read of each
  // ID with data left may send, except a read answered locally in a drain.
  // The beats of an ID are counted against its reads in AR order, which is
  // what the unit sees. The two differ only for a local answer.
  task automatic drive_beat();
    int candidates[$];
    r_valid = 1'b0;
    for (int i = 0; i < reads.size(); i++) begin
      bit first;
      first = 1'b1;
      for (int j = 0; j < i; j++) begin
        if (reads[j].tag == reads[i].tag && reads[j].beats_sent < reads[j].count * BEATS)
          first = 1'b0;
      end
      if (reads[i].beats_sent < reads[i].count * BEATS && ((first && reads[i].ready_at <= cycle &&
          !reads[i].held) || reads[i].local_answer))
        candidates.push_back(i);
    end
    if (candidates.size() > max_interleave) max_interleave = candidates.size();
    if (candidates.size() > 0 && $urandom_range(99) < beat_percent) begin
      int i;
      int c;
      beat_t exp;
      int total;
      bit send_error;
      bit send_last;
      i = candidates[$urandom_range(candidates.size()-1)];
      c = -1;
      for (int j = 0; j < reads.size() && c < 0; j++) begin
        if (reads[j].tag == reads[i].tag && reads[j].credited < reads[j].count * BEATS) c = j;
      end
      send_last = (reads[i].beats_sent == reads[i].count * BEATS - 1);
      send_error = reads[i].local_answer ||
          (reads[i].error && ($urandom_range(1) == 0 || send_last));
      total = reads[c].count * BEATS;
      exp.serial = reads[c].serial;
      exp.fn = reads[c].fn;
      exp.sqid = reads[c].sqid;
      exp.tag = reads[c].tag;
      exp.beat = reads[c].credited;
      exp.error = send_error;
      exp.last = (exp.beat == total - 1);
      if (exp.beat % BEATS == 0) reads[c].entry_kept = !ctl.drain[exp.fn];
      exp.kept = reads[c].entry_kept;
      for (int w = 0; w < SX_DW / 32; w++) exp.data[w*32+:32] = $urandom();
      // Error beats of a draining function raise no event.
      if (exp.error && serial_errors[exp.serial] == 0 && !ctl.drain[exp.fn]) begin
        expected_ev_qid.push_back(exp.sqid);
        expected_ev_info.push_back(reads[c].index);
        expected_ev_fn.push_back(exp.fn);
      end
      if (exp.error) serial_errors[exp.serial]++;
      r_valid = 1'b1;
      r.id = SX_HOST_ID_W'(int'(SX_ID_SQE) + reads[i].tag);
      r.data = exp.data;
      r.resp = send_error ? 2'b10 : 2'b00;
      r.last = send_last;
      expected_beat.push_back(exp);
      if (ctl.drain[exp.fn]) drained_beats++;
      // No head moves in a drain of the function
      if (exp.beat % BEATS == BEATS - 1 && !ctl.drain[exp.fn]) begin
        report_t due;
        due.due = cycle + REPORT_DELAY;
        due.fn = exp.fn;
        due.sqid = exp.sqid;
        // The head field holds a ring of the largest queue size, which sx_arb
        // wraps at the size of the SQ.
        due.head = (reads[c].index + exp.beat / BEATS + 1) % (1 << SX_QIDX_W);
        due.serial = exp.serial;
        due.overtook = 1'b0;
        for (int j = 0; j < c; j++) begin
          if (reads[j].tag != reads[c].tag) due.overtook = 1'b1;
        end
        reports_due.push_back(due);
      end
      if (exp.last) begin
        report_t due;
        due.due = cycle + RETURN_DELAY;
        due.serial = exp.serial;
        returns_tag_due.push_back(due);
        serial_complete[exp.serial] = 1'b1;
        serial_done_at[exp.serial] = cycle;
      end
      reads[i].beats_sent++;
      reads[c].credited++;
      // A read leaves once its data is sent and its tag has closed
      for (int j = reads.size() - 1; j >= 0; j--) begin
        if (reads[j].beats_sent == reads[j].count * BEATS &&
            reads[j].credited == reads[j].count * BEATS)
          reads.delete(j);
      end
    end
  endtask

  task automatic drive_returns();
    cpl_free_valid = 1'b0;
    drop_valid = 1'b0;
    release_valid = 1'b0;
    pushed_last = 0;
    for (int k = 0; k < 2; k++) begin
      int pick;
      pick = -1;
      for (int i = 0; i < returns_due.size(); i++) begin
        if (returns_time[i] <= cycle) begin
          pick = i;
          break;
        end
      end
      if (pick >= 0 && $urandom_range(3) != 0) begin
        int s;
        s = returns_due[pick];
        returns_due.delete(pick);
        returns_time.delete(pick);
        slot_owner[s] = -1;
        snapshot.delete(s);
        pushed_last++;
        returns_fn.push_back(slot_fn[s]);
        if (k == 0) begin
          cpl_free_valid = 1'b1;
          cpl_free = SX_SLOT_W'(s);
          cpl_free_fn = SX_FN_W'(slot_fn[s]);
          if (slot_fn[s] != 0) fn_returns[0]++;
        end else if ($urandom_range(1) == 0) begin
          release_valid = 1'b1;
          release_slot = SX_SLOT_W'(s);
          release_fn = SX_FN_W'(slot_fn[s]);
          released_count++;
          if (slot_fn[s] != 0) fn_returns[1]++;
        end else begin
          drop_valid = 1'b1;
          drop = SX_SLOT_W'(s);
          drop_fn = SX_FN_W'(slot_fn[s]);
          if (slot_fn[s] != 0) fn_returns[2]++;
        end
      end
    end
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", WATCHDOG_CYCLES);
    ctl.clear = '0;
    drain_tail = (ctl.drain != '0) ? 3 : (drain_tail > 0 ? drain_tail - 1 : 0);
    // ar_valid follows drain at once, so it settles before it is sampled.
    ctl.drain = drain_next;
    #1;
    observe_outputs();
    ar_ready = ($urandom_range(99) < ar_ready_percent);
    observe_ar();
    drive_grant();
    drive_beat();
    drive_returns();

    // Snapshot of the I/O slots in use, as a Delete I/O SQ takes it
    mark = mark_percent != 0 && $urandom_range(999) < mark_percent &&
        (snapshot.size() == 0 || overlap_marks);
    if (mark && snapshot.size() != 0) overlapped++;
    if (mark) begin
      foreach (slot_owner[s]) if (slot_owner[s] != -1 && slot_sqid[s] != 0) snapshot[s] = 1'b1;
    end
  endtask

  int mark_percent = 0;  // per mille
  bit overlap_marks = 1'b0;  // marks while an earlier snapshot is out
  int overlapped = 0;
  logic [SX_FN-1:0] drain_next = '0;

  always @(posedge clk) begin
    if (rst_n && release_valid && !release_ready) fail("release refused with the drop port free");
  end

  // In a drain the reads not yet issued are discarded, and their tags and
  // reserved slots come back without data.
  int discards_due = 0;
  int discards_done = 0;

  // Discards are recognised by their tag returns up to a few cycles after
  // the drain ends.
  int drain_tail = 0;

  function automatic bit drain_window();
    return ctl.drain != '0 || drain_tail > 0;
  endfunction

  function automatic int unissued();
    int count;
    count = 0;
    foreach (fetches[i]) begin
      if (fetches[i].tag < 0) count++;
    end
    return count;
  endfunction

  task automatic drain(input string phase);
    int budget;
    budget = 20000;
    grant_percent = 0;
    beat_percent = 100;
    ar_ready_percent = 100;
    while (budget > 0 && (grant_valid || unissued() > 0 || reads.size() > 0 ||
                          returns_due.size() > 0 || expected_beat.size() > 0 || !idle ||
                          tags_out > discards_due)) begin
      step();
      budget--;
    end
    repeat (4) step();
    if (tags_out != 0) fail($sformatf("%s: %0d tags not returned", phase, tags_out));
    if (budget == 0) fail($sformatf("%s: no progress", phase));
    if (slots_left != SLOTS) fail($sformatf("%s: %0d slots accounted free", phase, slots_left));
    if (unbound_slots_seen != unbound_slots_due || unbound_room_seen != unbound_room_due) begin
      fail($sformatf("%s: %0d slots and %0d mailbox entries given back unbound, expected %0d and %0d",
                     phase, unbound_slots_seen, unbound_room_seen, unbound_slots_due,
                     unbound_room_due));
    end
    for (int f = 0; f < FNS; f++) begin
      if (model_held[f] != 0) fail($sformatf("%s: function %0d still holds %0d slots", phase, f, model_held[f]));
      if (fn_held[f] != 0 || fn_active[f]) fail($sformatf("%s: function %0d not at rest", phase, f));
    end
    foreach (grant_order[key]) begin
      foreach (grant_order[key][i]) begin
        fail($sformatf("%s: SQ %0d fetch %0d never returned its tag", phase, key % 256,
                       grant_order[key][i]));
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_owner[s] != -1) fail($sformatf("%s: slot %0d never returned", phase, s));
    end
    fetches.delete();
  endtask

  // FUNCTION DRAINS
  // Waits up to the budget for a condition checked by the caller's function
  function automatic int find_serial(input int serial);
    foreach (fetches[i]) if (fetches[i].serial == serial) return i;
    return -1;
  endfunction

  function automatic int find_read(input int serial);
    foreach (reads[i]) if (reads[i].serial == serial) return i;
    return -1;
  endfunction

  task automatic function_drains();
    int a_serial;
    int b_serial;
    int a_count;
    int b_count;
    int heads_before;
    longint slots_before;
    longint room_before;
    int budget;

    // Function 1's admin read waits unissued behind ARREADY low, with a later
    // read of function 2 behind it. The drain of function 1 discards it, so
    // its tag returns with no head report while function 2's data is out.
    grant_percent = 0;
    beat_percent = 100;
    ar_ready_percent = 0;
    repeat (2) step();
    a_count = (batch_room(0) < 2) ? batch_room(0) : 2;
    b_count = (batch_room(2) < 4) ? batch_room(2) : 4;
    a_serial = next_serial;
    offer_grant(0, sq_fetch[0], a_count, 1);
    take_grant();
    step();
    b_serial = next_serial;
    offer_grant(2, sq_fetch[2], b_count, 2);
    take_grant();
    repeat (3) step();
    if (unissued() != 2) fail($sformatf("discard case: %0d reads unissued, expected 2", unissued()));
    heads_before = head_log.size();
    slots_before = unbound_slots_seen;
    room_before  = unbound_room_seen;
    drain_next[1] = 1'b1;
    step();
    ar_ready_percent = 100;
    budget = 50;
    while (find_serial(a_serial) >= 0 && budget > 0) begin
      step();
      budget--;
    end
    if (find_serial(a_serial) >= 0) begin
      fail("discarded read of function 1 never returned its tag");
    end else if (serial_complete[b_serial]) begin
      fail("function 2's read was back before the discarded tag returned");
    end
    step();
    if (fn_active[1]) fail("function 1 active after its discarded fetch returned its tag");
    if (!fn_active[2]) fail("function 2 inactive with its read out");
    budget = 1000;
    while (head_log.size() < heads_before + b_count && budget > 0) begin
      step();
      budget--;
    end
    if (head_log.size() != heads_before + b_count) begin
      fail($sformatf("%0d head reports after the discard, expected %0d of function 2",
                     head_log.size() - heads_before, b_count));
    end else begin
      for (int k = heads_before; k < heads_before + b_count; k++) begin
        if (head_log[k] != 2 * 256 + 2) fail("head report of the discarded read");
      end
    end
    repeat (4) step();
    drain_next = '0;
    if (unbound_slots_seen - slots_before != a_count || unbound_room_seen - room_before != a_count) begin
      fail($sformatf("discard gave back %0d slots and %0d mailbox entries, expected %0d of each",
                     unbound_slots_seen - slots_before, unbound_room_seen - room_before, a_count));
    end
    drain("discard before issue");
    $display("function drain: discarded read of function 1 returned ahead of function 2");

    // Function 3's read returns error beats, the first one before its drain
    // and the rest in it, while function 4's read returns beside them. Only
    // the entry bound before the drain is forwarded, and no event is raised
    // in the drain.
    begin
      int c_serial;
      int d_serial;
      int c_count;
      int d_count;
      int ghosts_before;
      int index;
      ar_ready_percent = 100;
      beat_percent = 100;
      c_count = (batch_room(3) < 4) ? batch_room(3) : 4;
      d_count = (batch_room(1) < 3) ? batch_room(1) : 3;
      c_serial = next_serial;
      hold_next = 1'b1;
      offer_grant(3, sq_fetch[3], c_count, 3);
      take_grant();
      budget = 50;
      while (find_read(c_serial) < 0 && budget > 0) begin
        step();
        budget--;
      end
      d_serial = next_serial;
      hold_next = 1'b1;
      offer_grant(1, sq_fetch[1], d_count, 4);
      take_grant();
      budget = 50;
      while (find_read(d_serial) < 0 && budget > 0) begin
        step();
        budget--;
      end
      index = find_read(c_serial);
      if (index < 0 || find_read(d_serial) < 0) begin
        fail("drop case: reads not issued");
      end else begin
        reads[index].error = 1'b1;
        reads[index].held  = 1'b0;
        budget = 300;
        while (reads[find_read(c_serial)].beats_sent == 0 && budget > 0) begin
          step();
          budget--;
        end
        reads[find_read(c_serial)].held = 1'b1;
        ghosts_before = ghost_beats;
        drain_next[3] = 1'b1;
        step();
        foreach (reads[i]) reads[i].held = 1'b0;
        wait_for_data(3, "drop case");
        wait_for_data(1, "drop case");
        if (ghost_beats - ghosts_before != (c_count - 1) * BEATS) begin
          fail($sformatf("%0d beats of function 3 dropped, expected %0d", ghost_beats - ghosts_before,
                         (c_count - 1) * BEATS));
        end
      end
      drain_next = '0;
      drain("beats of a draining function");
      $display("function drain: %0d entries of function 3 dropped beside function 4's read",
               c_count - 1);
    end
  endtask

  // LOCAL ANSWER IN A DRAIN
  // A younger read of SQ 3 is answered with local error beats on its ID ahead
  // of an older read of the SQ that had one beat back before the drain. The
  // unit counts those beats against the older read, so it must report no
  // head of the draining function, finish the entry bound before the drain,
  // and give back every tag and slot. With several functions a read of
  // another function runs beside it with exact head reports.
  function automatic int heads_of(input int key, input int from);
    int count;
    count = 0;
    for (int k = from; k < head_log.size(); k++) if (head_log[k] == key) count++;
    return count;
  endfunction

  task automatic wait_issued(input int serial, input string what);
    int budget;
    budget = 50;
    while (find_read(serial) < 0 && budget > 0) begin
      step();
      budget--;
    end
    if (find_read(serial) < 0) fail($sformatf("%s: read not issued", what));
  endtask

  task automatic local_answer_drain();
    int fa;
    int fb;
    int old_serial;
    int young_serial;
    int other_serial;
    int old_count;
    int other_count;
    int budget;
    int heads_before;
    int ghosts_before;
    int beats_before;
    longint slots_before;
    longint room_before;

    fa = (FNS > 1) ? 5 : 0;
    fb = (FNS > 1) ? 6 : 0;
    grant_percent = 0;
    beat_percent = 100;
    ar_ready_percent = 100;
    step();

    // Room for a full batch at the ring index of the older read
    if (batch_room(3) < 8) begin
      offer_grant(3, sq_fetch[3], batch_room(3), fa);
      take_grant();
      wait_for_data(3, "local answer setup");
    end

    old_count = 8;
    old_serial = next_serial;
    hold_next = 1'b1;
    offer_grant(3, sq_fetch[3], old_count, fa);
    take_grant();
    wait_issued(old_serial, "local answer, older read");
    young_serial = next_serial;
    hold_next = 1'b1;
    offer_grant(3, sq_fetch[3], 1, fa);
    take_grant();
    wait_issued(young_serial, "local answer, younger read");
    other_serial = -1;
    other_count = 0;
    if (FNS > 1) begin
      other_count = (batch_room(2) < 4) ? batch_room(2) : 4;
      other_serial = next_serial;
      hold_next = 1'b1;
      offer_grant(2, sq_fetch[2], other_count, fb);
      take_grant();
      wait_issued(other_serial, "local answer, other function");
    end
    held_serial = -1;
    if (find_read(old_serial) < 0 || find_read(young_serial) < 0) return;
    if (reads[find_read(old_serial)].tag != reads[find_read(young_serial)].tag)
      fail("local answer: two reads of one SQ on different IDs");

    // Entry 0 of the older read binds its slot before the drain
    beats_before = beats_seen;
    reads[find_read(old_serial)].held = 1'b0;
    budget = 300;
    while (reads[find_read(old_serial)].beats_sent == 0 && budget > 0) begin
      step();
      budget--;
    end
    reads[find_read(old_serial)].held = 1'b1;
    if (reads[find_read(old_serial)].beats_sent != 1) fail("local answer: first beat not sent");

    heads_before  = head_log.size();
    ghosts_before = ghost_beats;
    slots_before  = unbound_slots_seen;
    room_before   = unbound_room_seen;
    drain_next[fa] = 1'b1;
    step();

    // Local error beats of the younger read, all ahead of the older read
    reads[find_read(young_serial)].local_answer = 1'b1;
    budget = 50;
    while (reads[find_read(young_serial)].beats_sent < BEATS && budget > 0) begin
      step();
      budget--;
    end
    if (reads[find_read(old_serial)].beats_sent != 1)
      fail("local answer: older read sent data ahead of the local answer");
    if (find_read(young_serial) < 0 || reads[find_read(young_serial)].beats_sent != BEATS)
      fail("local answer: younger read not answered");

    foreach (reads[i]) reads[i].held = 1'b0;
    wait_for_data(3, "local answer");
    if (FNS > 1) wait_for_data(2, "local answer, other function");
    repeat (4) step();

    if (heads_of(sq_key(fa, 3), heads_before) != 0)
      fail($sformatf("local answer: %0d head reports of the draining function",
                     heads_of(sq_key(fa, 3), heads_before)));
    if (FNS > 1 && heads_of(sq_key(fb, 2), heads_before) != other_count)
      fail($sformatf("local answer: %0d head reports of the other function, expected %0d",
                     heads_of(sq_key(fb, 2), heads_before), other_count));
    if (ghost_beats - ghosts_before != old_count * BEATS)
      fail($sformatf("local answer: %0d beats dropped, expected %0d", ghost_beats - ghosts_before,
                     old_count * BEATS));
    if (beats_seen - beats_before != (1 + other_count) * BEATS)
      fail($sformatf("local answer: %0d beats forwarded, expected %0d", beats_seen - beats_before,
                     (1 + other_count) * BEATS));
    if (unbound_slots_seen - slots_before != old_count || unbound_room_seen != room_before)
      fail($sformatf("local answer: %0d slots and %0d mailbox entries given back unbound",
                     unbound_slots_seen - slots_before, unbound_room_seen - room_before));
    if (fn_active[fa]) fail("local answer: draining function still active");
    drain_next = '0;
    drain("local answer in a drain");
    $display("local answer: %0d beats dropped, %0d heads of the other function",
             ghost_beats - ghosts_before, heads_of(sq_key(fb, 2), heads_before));
  endtask

  initial begin
    ctl = '0;
    grant_valid = 1'b0;
    grant = '0;
    ar_ready = 1'b0;
    r_valid = 1'b0;
    r = '0;
    cpl_free_valid = 1'b0;
    cpl_free = '0;
    drop_valid = 1'b0;
    drop = '0;
    cpl_free_fn = '0;
    drop_fn = '0;
    release_fn = '0;
    sq_del = '0;
    release_valid = 1'b0;
    release_slot = '0;
    foreach (model_held[f]) model_held[f] = 0;
    foreach (fn_returns[k]) fn_returns[k] = 0;
    held_checks = 0;
    active_checks = 0;
    unbound_slots_due = 0;
    unbound_room_due = 0;
    unbound_slots_seen = 0;
    unbound_room_seen = 0;
    mark = 1'b0;
    marks_checked = 0;
    busy_checked = 0;
    ghost_beats = 0;
    released_count = 0;
    cycle = 0;
    errors = 0;
    next_serial = 0;
    tags_out = 0;
    slots_left = SLOTS;
    pushed_last = 0;
    hold_next = 1'b0;
    grant_taken = 1'b0;
    held_serial = -1;
    max_interleave = 0;
    error_permille = 0;
    foreach (slot_owner[s]) slot_owner[s] = -1;
    sq_entries = '{16, 100, 4096, 64, 2};
    foreach (sq_fetch[q]) sq_fetch[q] = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    ctl.run = '1;

    // SQ 0 wraps while its fetch of entries 12 to 15 is held back. The fetch
    // at index 0 shares its ID, so its data follows, and the heads run
    // 13 to 16 and then 1 to 3 (16 is the ring size, which sx_arb wraps).
    grant_percent = 0;
    beat_percent = 100;
    ar_ready_percent = 100;
    step();
    hold_next = 1'b1;
    offer_grant(0, 12, 4);
    take_grant();
    repeat (3) step();
    offer_grant(0, 0, 3);
    take_grant();
    repeat (300) step();
    if (grant_order[sq_key(0, 0)].size() != 2) fail("wrapped fetch returned before the older one");
    if (head_log.size() != 0) fail("head reported with the older fetch held");
    foreach (reads[i]) reads[i].held = 1'b0;
    drain("wrap");
    if (head_values != '{13, 14, 15, 16, 1, 2, 3}) fail("wrap: heads out of order");
    $display("wrap: %0d heads reported", heads_seen);

    // Random traffic, then with fetch errors and slow read acceptance
    for (int phase = 0; phase < 3; phase++) begin
      error_permille = (phase == 1) ? 80 : 0;
      for (int i = 0; i < RANDOM_CYCLES; i++) begin
        grant_percent = (i % 2000 < 1000) ? 90 : 20;
        beat_percent = (i % 3000 < 1500) ? 90 : 50;
        ar_ready_percent = (phase == 2) ? 30 : 90;
        step();
      end
      drain($sformatf("random phase %0d", phase));
      $display("random phase %0d: %0d grants, %0d beats, %0d heads, %0d reads ready at once",
               phase, grants_done, beats_seen, heads_seen, max_interleave);
    end

    // Drains that start and end under traffic, deletion marks and a deleting
    // SQ. The first three rounds drain every function, the last three one
    // function while the others run.
    mark_percent = 20;
    for (int round = 0; round < 6; round++) begin
      logic [SX_FN-1:0] draining;
      draining = '1;
      if (round >= 3) begin
        draining = '0;
        draining[$urandom_range(FNS - 1)] = 1'b1;
      end
      sq_del = '{active: 1'b1, sqid: SX_QID_W'($urandom_range(SQS - 1))};
      for (int i = 0; i < 3000; i++) begin
        grant_percent = ((i % 1000) >= 780 && (i % 1000) < 800) ? 0 : 80;
        beat_percent = 80;
        ar_ready_percent = (i % 1000 < 600) ? 20 : ((i % 1000) >= 780 ? 100 : 80);
        drain_next = ((i % 1000) >= 600 && (i % 1000) < 800) ? draining : '0;
        step();
      end
      drain_next = '0;
      drain($sformatf("drain round %0d", round));
    end
    sq_del = '0;
    mark_percent = 0;
    snapshot.delete();
    if (ghost_beats < 100 || marks_checked < 1000 || busy_checked < 1000 || released_count < 100) begin
      fail($sformatf("%0d dropped beats, %0d mark and %0d busy checks, %0d releases", ghost_beats,
                     marks_checked, busy_checked, released_count));
    end
    $display("drains: %0d dropped beats, %0d discarded reads, %0d mark checks, %0d busy checks, %0d releases",
             ghost_beats, discards_done, marks_checked, busy_checked, released_count);
    if (discards_done < 20) fail($sformatf("only %0d reads discarded", discards_done));

    if (del_order_checked < 1000) fail($sformatf("only %0d delete order checks", del_order_checked));
    if (report_checks < 1000) fail($sformatf("only %0d head reports checked", report_checks));
    if (overtakes < 100) fail($sformatf("only %0d reports ahead of an older read of another SQ",
                                        overtakes));
    $display("head reports: %0d checked, %0d ahead of an older read of another SQ", report_checks,
             overtakes);

    // SQ 1 fetches entries 0 to 7 and its data is back, while an older fetch
    // of SQ 2 is held. SQ 1's head must retire at once, and a delete of SQ 1
    // then has nothing to wait for. SQ 2's head follows once its data is back.
    grant_percent = 0;
    beat_percent = 100;
    ar_ready_percent = 100;
    step();
    hold_next = 1'b1;
    offer_grant(2, sq_fetch[2], (batch_room(2) < 4) ? batch_room(2) : 4);
    take_grant();
    repeat (3) step();
    offer_grant(1, sq_fetch[1], batch_room(1));
    take_grant();
    wait_for_data(1, "SQ head behind an older fetch of another SQ");
    if (grant_order[sq_key(fn_of(1), 1)].size() != 0) fail("SQ 1 head waits behind the held SQ 2 fetch");
    if (grant_order[sq_key(fn_of(2), 2)].size() != 1) fail("SQ 2 head retired before its data");
    sq_del = '{active: 1'b1, sqid: SX_QID_W'(1)};
    step();
    if (del_fetch_busy) fail("del_fetch_busy high with every SQ 1 head reported");
    sq_del = '{active: 1'b1, sqid: SX_QID_W'(2)};
    repeat (20) begin
      step();
      if (!del_fetch_busy) fail("del_fetch_busy low while the SQ 2 fetch is out");
    end
    foreach (reads[i]) reads[i].held = 1'b0;
    repeat (200) step();
    if (del_fetch_busy) fail("del_fetch_busy high after the SQ 2 head retired");
    if (grant_order[sq_key(fn_of(2), 2)].size() != 0) fail("SQ 2 head not reported");
    sq_del = '0;
    drain("SQ head behind an older fetch of another SQ");

    local_answer_drain();
    if (FNS > 1) function_drains();

    // Marks over earlier marks that are still out, as after a delete given
    // up in a function reset. Once traffic stops every mark must end.
    overlap_marks = 1'b1;
    mark_percent = 10;
    for (int i = 0; i < 6000; i++) begin
      grant_percent = 80;
      beat_percent = 80;
      ar_ready_percent = 80;
      step();
    end
    mark_percent = 0;
    drain("overlapping marks");
    if (marked_busy) fail("marked_busy high with every slot free");
    snapshot.delete();
    overlap_marks = 1'b0;
    if (overlapped < 5) fail($sformatf("only %0d marks over an earlier one", overlapped));
    $display("overlapping marks: %0d", overlapped);
    if (fn_returns[0] < 100 || fn_returns[1] < 100 || fn_returns[2] < 100) begin
      if (FNS > 1) fail($sformatf("slots of functions above 0 returned %0d, %0d and %0d times",
                                  fn_returns[0], fn_returns[1], fn_returns[2]));
    end
    $display("functions: %0d held and %0d active checks, returns of functions above 0 %0d/%0d/%0d",
             held_checks, active_checks, fn_returns[0], fn_returns[1], fn_returns[2]);

    // Clear at rest, then the free list starts over.
    step();
    ctl.clear = '1;
    order_model.delete();
    step();
    grant_percent = 90;
    beat_percent  = 90;
    repeat (2000) step();
    drain("after clear");

    if (errors == 0) begin
      $display("%0d grants, %0d beats, %0d heads checked", grants_done, beats_seen, heads_seen);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
