// Unit testbench for sx_hmb with a host descriptor list, a cache model and an offset translation model.
module tb_hmb;
  import sx_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned BUS_BYTES = SX_DW / 8;
  localparam int unsigned WAYS = 8;
  localparam int unsigned LIST_MAX = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT
  sx_ctl_t     ctl;
  sx_hmb_cfg_t cfg;
  logic        busy;
  logic        req_valid;
  logic        req_ready;
  sx_hmb_req_t req;
  logic        seg_valid;
  logic        seg_ready;
  sx_seg_t     seg;
  logic        done;
  logic        ar_valid;
  logic        ar_ready;
  sx_host_ax_t ar;
  logic        r_valid;
  sx_host_r_t  r;
  logic        ev_valid;
  sx_event_t   ev;
  logic        idle;

  sx_hmb #(
      .CFG(SX_CFG)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_i      (ctl),
      .cfg_i      (cfg),
      .busy_o     (busy),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i      (req),
      .seg_valid_o(seg_valid),
      .seg_ready_i(seg_ready),
      .seg_o      (seg),
      .done_i     (done),
      .ar_valid_o (ar_valid),
      .ar_ready_i (ar_ready),
      .ar_o       (ar),
      .r_valid_i  (r_valid),
      .r_i        (r),
      .ev_valid_o (ev_valid),
      .ev_o       (ev),
      .idle_o     (idle)
  );

  int unsigned errors = 0;
  int unsigned cycle = 0;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // HOST DESCRIPTOR LIST
  // One list per generation, so a list written after a disable is told apart
  // from the one cached before it.
  logic [63:0] desc_addr[LIST_MAX];
  logic [31:0] desc_bsize[LIST_MAX];
  bit read_error[LIST_MAX];  // the descriptor read of this entry fails

  function automatic void new_list(input int unsigned count);
    logic [63:0] list;
    for (int i = 0; i < int'(LIST_MAX); i++) begin
      desc_addr[i] = ({32'($urandom), 32'($urandom)} & 64'h000f_ffff_ffff_f000);
      desc_bsize[i] = 32'($urandom_range(1, 4));
      read_error[i] = ($urandom_range(0, 19) == 0);
    end
    list = {32'($urandom_range(0, 255)), 32'($urandom)} & 64'h0000_00ff_ffff_fff0;
    cfg.list_addr = list[63:4];
    cfg.count = 16'(count);
    cfg.page_shift = 4'($urandom_range(0, 2));
  endfunction

  // New descriptors at the same list address, as a host that took its buffers back
  function automatic void rewrite_descriptors();
    for (int i = 0; i < int'(LIST_MAX); i++) begin
      desc_addr[i] = ({32'($urandom), 32'($urandom)} & 64'h000f_ffff_ffff_f000);
      desc_bsize[i] = 32'($urandom_range(1, 4));
      read_error[i] = 1'b0;
    end
  endfunction

  // CACHE MODEL
  // Eight entries, filled in turn, emptied by a disable or a controller clear.
  int unsigned cached[$];

  function automatic bit model_hit(input int unsigned index);
    foreach (cached[i]) if (cached[i] == index) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void model_fill(input int unsigned index);
    if (cached.size() == WAYS) void'(cached.pop_front());
    cached.push_back(index);
  endfunction

  // EXPECTED SEGMENTS
  typedef struct {
    sx_seg_t seg;
    bit read;  // a descriptor read comes first
    int unsigned index;
    int unsigned rid;  // request number
    bit first;
    bit may_abort;  // not started when the drain began, so one aborted segment may replace it
  } want_t;

  int unsigned next_rid = 0;

  want_t want_q[$];
  int unsigned req_xid[$];
  bit model_enabled;
  bit model_stopping;  // HMB_CTRL[0] was cleared and the disable has not taken effect
  int unsigned n_hit, n_miss, n_replace, n_fault[5], n_abort, n_segs, n_reads, n_relist_miss;
  int unsigned n_held_drain, n_reenable_miss, n_taken_at_clear;

  // Translation of one request, in request order, from the model's own state
  function automatic void expect_request(input sx_hmb_req_t q);
    want_t w;
    longint unsigned size;
    longint unsigned host;
    longint unsigned left;
    longint unsigned n;
    int unsigned reason;
    bit miss;
    w.seg = '0;
    w.seg.xid = q.xid;
    w.seg.last = 1'b1;
    w.read = 1'b0;
    w.index = q.index;
    w.rid = next_rid++;
    w.first = 1'b1;
    w.may_abort = 1'b0;
    reason = 0;
    miss = 1'b0;
    if (ctl.drain[0]) begin
      w.seg.aborted = 1'b1;
      want_q.push_back(w);
      return;
    end
    if (!model_enabled || model_stopping || !cfg.enable) begin
      reason = 1;
    end else if (int'(q.index) >= int'(cfg.count)) begin
      reason = 2;
    end else if (!model_hit(q.index)) begin
      miss = 1'b1;
      w.read = 1'b1;
      n_miss++;
      if (cached.size() == WAYS) n_replace++;
      if (read_error[q.index]) begin
        reason = 4;
      end else begin
        model_fill(q.index);
      end
    end else begin
      n_hit++;
    end
    if (reason == 0) begin
      size = longint'(desc_bsize[q.index]) * (longint'(4096) << cfg.page_shift);
      if (longint'(q.offset) + longint'(q.length) > size) reason = 3;
    end
    if (reason != 0) begin
      w.seg.error = (reason == 4) ? SX_SERR_DATA : SX_SERR_CODE;
      w.seg.sc = 8'(reason);
      n_fault[reason]++;
      want_q.push_back(w);
      return;
    end
    host = (desc_addr[q.index] & 64'h000f_ffff_ffff_f000) + longint'(q.offset);
    left = longint'(q.length);
    while (left > 0) begin
      n = 4096 - host % 4096;
      if (n > left) n = left;
      w.seg.addr = SX_HADDR_W'(host);
      w.seg.length = 13'(n);
      w.seg.last = (n == left);
      want_q.push_back(w);
      w.read = 1'b0;
      w.first = 1'b0;
      host += n;
      left -= n;
    end
  endfunction

  // DESCRIPTOR READS
  typedef struct {
    int unsigned due;
    sx_host_r_t beat;
  } rd_t;

  rd_t reads[$];
  int unsigned want_events[$];
  int unsigned reads_expected;

  // REQUESTS AND ANSWERS
  sx_hmb_req_t pending_req[$];  // to offer
  int unsigned done_due[$];
  int unsigned open_count;
  bit quiet;  // no segment backpressure
  bit hold_reads;  // descriptor beats are held back
  int unsigned last_read_index;

  function automatic sx_hmb_req_t make_req(input int unsigned index, input bit fit);
    sx_hmb_req_t q;
    longint unsigned size;
    q = '0;
    q.xid = 4'($urandom);
    q.index = 8'(index);
    q.length = SX_XLEN_W'($urandom_range(1, 9000));
    size = longint'(desc_bsize[index % LIST_MAX]) * (longint'(4096) << cfg.page_shift);
    // Accesses that end exactly at the buffer end, or one byte past it, are common
    if (fit && size > longint'(q.length)) begin
      q.offset = ($urandom_range(0, 3) == 0) ? 32'(size - longint'(q.length)) :
          32'($urandom_range(0, int'(size - longint'(q.length))));
    end else begin
      q.offset = 32'(size - longint'(q.length) +
                     (($urandom_range(0, 1) == 0) ? 1 : longint'($urandom_range(2, 100))));
    end
    return q;
  endfunction

  task automatic sample();
    sx_hmb_req_t q;
    want_t w;
    rd_t rd;
    int unsigned index;
    cycle++;

    if (req_valid && req_ready) begin
      q = pending_req.pop_front();
      expect_request(q);
      open_count++;
    end

    if (ar_valid && ar_ready) begin
      if (ctl.drain[0]) fail("descriptor read issued in a PF drain");
      if (ar.user != '0) fail($sformatf("descriptor read with user %0d, not the PF", ar.user));
      if (want_q.size() == 0 || !want_q[0].read) begin
        fail($sformatf("descriptor read %h with no miss expected", ar.addr));
        index = 0;
      end else begin
        index = want_q[0].index;
        want_q[0].read = 1'b0;
      end
      if (ar.id != SX_ID_HMB || ar.len != 0 || ar.size != 3'd4 || ar.burst != 2'b01 ||
          ar.addr != {cfg.list_addr, 4'b0} + 64'(16 * index))
        fail($sformatf("descriptor read %p for index %0d", ar, index));
      rd.due = cycle + $urandom_range(5, 80);
      rd.beat = '0;
      rd.beat.id = ar.id;
      rd.beat.last = 1'b1;
      for (int b = 0; b < int'(BUS_BYTES); b++) rd.beat.data[b*8+:8] = 8'($urandom);
      rd.beat.data[(ar.addr%BUS_BYTES)*8+:128] = {32'($urandom), desc_bsize[index % LIST_MAX],
                                                  desc_addr[index % LIST_MAX] | 64'($urandom_range(0, 4095))};
      rd.beat.resp = read_error[index % LIST_MAX] ? 2'b10 : 2'b00;
      reads.push_back(rd);
      n_reads++;
    end

    if (seg_valid && seg_ready) begin
      if (want_q.size() == 0) begin
        fail($sformatf("segment %p with none expected", seg));
      end else begin
        w = want_q.pop_front();
        if (seg.aborted && w.may_abort && w.first) begin
          // The drain caught this request before its first segment
          while (want_q.size() > 0 && want_q[0].rid == w.rid) void'(want_q.pop_front());
          w.seg = '0;
          w.seg.xid = seg.xid;
          w.seg.aborted = 1'b1;
          w.seg.last = 1'b1;
          w.read = 1'b0;
        end
        if (w.read) fail("segment before the descriptor read");
        if (seg !== w.seg) fail($sformatf("segment %p, expected %p", seg, w.seg));
        if (seg.error != SX_SERR_NONE) want_events.push_back(seg.sc);
        if (seg.aborted) n_abort++;
        n_segs++;
        if (seg.last) done_due.push_back(cycle + $urandom_range(1, 60));
      end
    end

    if (ev_valid) begin
      if (want_events.size() == 0) begin
        fail("event with no fault");
      end else if (ev.code != SX_EV_HMB || ev.info != 16'(want_events.pop_front())) begin
        fail($sformatf("event %p", ev));
      end
    end
  endtask

  task automatic drive();
    req_valid = pending_req.size() > 0 && $urandom_range(0, 2) != 0;
    req = (pending_req.size() > 0) ? pending_req[0] : '0;
    seg_ready = quiet || $urandom_range(0, 3) != 0;
    ar_ready = $urandom_range(0, 2) != 0;

    r_valid = 1'b0;
    r = '0;
    if (!hold_reads && reads.size() > 0 && reads[0].due <= cycle) begin
      r_valid = 1'b1;
      r = reads.pop_front().beat;
    end

    done = 1'b0;
    if (done_due.size() > 0 && done_due[0] <= cycle) begin
      void'(done_due.pop_front());
      done = 1'b1;
      open_count--;
    end
  endtask

  task automatic step(input int unsigned n);
    repeat (n) begin
      @(posedge clk);
      sample();
      @(negedge clk);
      drive();
    end
  endtask

  task automatic run_until_quiet();
    int unsigned guard;
    guard = 0;
    while ((pending_req.size() > 0 || want_q.size() > 0 || done_due.size() > 0 ||
            reads.size() > 0 || !idle) && guard < 100000) begin
      step(1);
      guard++;
    end
    step(5);
    if (want_q.size() != 0 || pending_req.size() != 0) fail("requests left unanswered");
    if (want_events.size() != 0) fail("fault without its event");
  endtask

  task automatic set_enable(input bit enable);
    int unsigned guard;
    cfg.enable = enable;
    step(1);
    guard = 0;
    while (busy && guard < 10000) begin
      step(1);
      guard++;
    end
    if (busy) fail("enable change never took effect");
    model_enabled = enable;
    if (!enable) cached.delete();
  endtask

  // DRAIN
  // Requests not started may be answered aborted. One whose segments have
  // begun goes on as expected.
  task automatic start_drain();
    ctl.drain[0] = 1'b1;
    for (int i = 0; i < want_q.size(); i++) begin
      if (want_q[i].first || (i > 0 && want_q[i - 1].may_abort &&
                              want_q[i - 1].rid == want_q[i].rid))
        want_q[i].may_abort = 1'b1;
    end
    if (want_q.size() > 0 && !want_q[0].first) begin
      for (int i = 0; i < want_q.size() && want_q[i].rid == want_q[0].rid; i++)
        want_q[i].may_abort = 1'b0;
    end
  endtask

  task automatic end_drain();
    ctl.clear[0] = 1'b1;
    cfg.enable = 1'b0;
    step(1);
    ctl.clear = '0;
    ctl.drain = '0;
    model_enabled = 1'b0;
    model_stopping = 1'b0;
    cached.delete();
    step(3);
    if (busy) fail("busy after the controller clear");
  endtask

  task automatic traffic(input int unsigned n, input int unsigned count);
    for (int i = 0; i < int'(n); i++) begin
      int unsigned index;
      int unsigned pick;
      pick = $urandom_range(0, 99);
      // Mostly a small working set, so hits, misses and replacement all occur
      if (pick < 70) index = $urandom_range(0, 11);
      else if (pick < 90) index = $urandom_range(0, count - 1);
      else index = $urandom_range(count, count + 20);
      pending_req.push_back(make_req(index, $urandom_range(0, 9) != 0));
    end
  endtask

  initial begin
    int unsigned count;
    int unsigned open_before;
    bit busy_seen;
    ctl = '0;
    cfg = '0;
    req_valid = 1'b0;
    req = '0;
    seg_ready = 1'b0;
    done = 1'b0;
    ar_ready = 1'b0;
    r_valid = 1'b0;
    r = '0;
    model_enabled = 1'b0;
    model_stopping = 1'b0;
    hold_reads = 1'b0;
    open_count = 0;
    quiet = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    fork
      begin
        // Disabled at reset: every access is refused
        count = 40;
        new_list(count);
        traffic(10, count);
        run_until_quiet();

        // Hits, misses, replacement, each fault
        set_enable(1'b1);
        traffic(600, count);
        run_until_quiet();

        // A new list after disable and enable: the same indices miss again and
        // translate through the new descriptors
        set_enable(1'b0);
        new_list(count);
        set_enable(1'b1);
        for (int i = 0; i < 8; i++) pending_req.push_back(make_req(i, 1'b1));
        begin
          int unsigned misses_before;
          misses_before = n_miss;
          run_until_quiet();
          n_relist_miss = n_miss - misses_before;
          if (n_relist_miss != 8) fail($sformatf("%0d misses after the new list, expected 8",
                                                 n_relist_miss));
        end

        // Disable with accesses in flight: busy until every answer is back,
        // and a request in the meantime is refused
        for (int i = 0; i < 6; i++) pending_req.push_back(make_req(i, 1'b1));
        while (pending_req.size() > 0 || want_q.size() > 0) step(1);
        if (open_count == 0) fail("no HMB access in flight for the disable");
        open_before = open_count;
        cfg.enable = 1'b0;
        pending_req.push_back(make_req(2, 1'b1));
        busy_seen = 1'b0;
        while (open_count > 0 || pending_req.size() > 0 || want_q.size() > 0) begin
          step(1);
          if (busy) busy_seen = 1'b1;
          if (!busy && open_count > 0) fail("disable took effect with accesses in flight");
        end
        if (!busy_seen) fail("busy never seen during the disable");
        set_enable(1'b0);
        set_enable(1'b1);
        traffic(100, count);
        run_until_quiet();

        // Disable in the cycle after the last of six requests is taken. Those
        // still queued or being translated were taken before the clear, so
        // they translate normally, and only the request after it is refused.
        begin
          int unsigned unstarted;
          int unsigned last_rid;
          for (int i = 0; i < 6; i++) pending_req.push_back(make_req(12 + 2 * i, 1'b1));
          while (pending_req.size() > 0) step(1);
          unstarted = 0;
          last_rid = '1;
          foreach (want_q[i]) begin
            if (want_q[i].first && want_q[i].rid != last_rid) unstarted++;
            last_rid = want_q[i].rid;
          end
          if (unstarted < 2) fail($sformatf("%0d requests waiting at the clear, expected 2 or more",
                                            unstarted));
          n_taken_at_clear = unstarted;
          cfg.enable = 1'b0;
          pending_req.push_back(make_req(3, 1'b1));
          busy_seen = 1'b0;
          while (open_count > 0 || pending_req.size() > 0 || want_q.size() > 0) begin
            step(1);
            if (busy) busy_seen = 1'b1;
            if (!busy && open_count > 0) fail("disable took effect with accesses in flight");
          end
          if (!busy_seen) fail("busy never seen during the disable");
          set_enable(1'b0);
          set_enable(1'b1);
        end

        // Drains and clears of the VFs leave the HMB to the PF: requests
        // translate, the cache stays filled and the unit stays enabled
        begin
          int unsigned misses_before;
          int unsigned aborts_before;
          traffic(60, count);
          step(20);
          ctl.drain[SX_FN-1:1] = '1;
          run_until_quiet();
          ctl.clear[SX_FN-1:1] = '1;
          step(1);
          ctl.clear = '0;
          ctl.drain = '0;
          step(2);
          if (busy) fail("busy after a VF clear");
          misses_before = n_miss;
          aborts_before = n_abort;
          for (int i = 0; i < 8; i++) pending_req.push_back(make_req(cached[i % cached.size()], 1'b1));
          run_until_quiet();
          if (n_miss != misses_before || n_abort != aborts_before) begin
            fail($sformatf("VF drain touched the HMB: %0d misses, %0d aborts", n_miss - misses_before,
                           n_abort - aborts_before));
          end
        end

        // Drain with requests queued and a descriptor read outstanding
        traffic(40, count);
        step(30);
        start_drain();
        run_until_quiet();
        end_drain();
        set_enable(1'b1);
        traffic(100, count);
        run_until_quiet();

        // Drain with a descriptor beat held back: idle stays low until the
        // beat, and after a clear and a new list the same index reads the
        // new descriptor
        begin
          int unsigned reads_before;
          int unsigned index;
          int unsigned held_cycles;
          index = 0;
          while (model_hit(index) || read_error[index]) index++;
          hold_reads = 1'b1;
          reads_before = n_reads;
          pending_req.push_back(make_req(index, 1'b1));
          while (n_reads == reads_before && want_q.size() + pending_req.size() > 0) step(1);
          if (n_reads == reads_before) fail("no descriptor read for the held-read drain");
          start_drain();
          held_cycles = 0;
          repeat (200) begin
            step(1);
            if (idle) fail("idle with a descriptor read outstanding");
            if (seg_valid) fail("request answered before its descriptor beat");
            held_cycles++;
          end
          hold_reads = 1'b0;
          run_until_quiet();
          end_drain();
          new_list(count);
          read_error[index] = 1'b0;
          set_enable(1'b1);
          pending_req.push_back(make_req(index, 1'b1));
          run_until_quiet();
          n_held_drain = held_cycles;
        end

        // Enable written back while a disable waits for answers: it is applied
        // only after the disable, so the cache starts empty and every index
        // reads the rewritten descriptors
        begin
          int unsigned misses_before;
          bit busy_fell;
          for (int i = 0; i < 8; i++) pending_req.push_back(make_req(i, 1'b1));
          run_until_quiet();
          for (int i = 0; i < 8; i++) pending_req.push_back(make_req(i, 1'b1));
          while (pending_req.size() > 0 || want_q.size() > 0) step(1);
          if (open_count == 0) fail("no HMB access in flight for the re-enable");
          cfg.enable = 1'b0;
          model_stopping = 1'b1;
          step(2);
          rewrite_descriptors();
          cfg.enable = 1'b1;
          pending_req.push_back(make_req(1, 1'b1));
          busy_fell = 1'b0;
          while (!busy_fell && open_count + pending_req.size() + want_q.size() > 0) begin
            step(1);
            if (!busy && open_count > 0) fail("re-enable took effect with accesses in flight");
            busy_fell = !busy;
          end
          for (int guard = 0; guard < 1000 && busy; guard++) step(1);
          if (busy) fail("re-enable never took effect");
          model_stopping = 1'b0;
          cached.delete();
          misses_before = n_miss;
          for (int i = 0; i < 8; i++) pending_req.push_back(make_req(i, 1'b1));
          run_until_quiet();
          if (n_miss - misses_before != 8)
            fail($sformatf("%0d misses after the re-enable, expected 8", n_miss - misses_before));
          n_reenable_miss = n_miss - misses_before;
        end

        $display("hits %0d, misses %0d, replacements %0d, reads %0d, segments %0d, aborted %0d",
                 n_hit, n_miss, n_replace, n_reads, n_segs, n_abort);
        $display("held-read drain %0d cycles, misses after the re-enable %0d", n_held_drain,
                 n_reenable_miss);
        $display("requests not started at the clear %0d", n_taken_at_clear);
        $display("faults: disabled %0d, index %0d, bounds %0d, read error %0d", n_fault[1],
                 n_fault[2], n_fault[3], n_fault[4]);
        if (n_hit == 0 || n_miss == 0 || n_replace == 0 || n_abort == 0 || n_fault[1] == 0 ||
            n_fault[2] == 0 || n_fault[3] == 0 || n_fault[4] == 0)
          fail("a required case was not reached");
        if (open_count != 0) fail("answers left open");
        if (errors == 0) $display("TEST PASSED");
        else $display("TEST FAILED: %0d errors", errors);
        $finish;
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
      end
    join_any
  end

endmodule
