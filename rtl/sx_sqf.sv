// Batched SQE fetch with out-of-order returns, slot binding and per-SQ head retirement.
module sx_sqf
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic clk,
    input logic rst_n,

    input sx_ctl_t    ctl_i,
    input sx_sq_del_t sq_del_i,

    // fetch grants
    input  logic      grant_valid_i,
    output logic      grant_ready_o,
    input  sx_grant_t grant_i,

    // host reads
    output logic        ar_valid_o,
    input  logic        ar_ready_i,
    output sx_host_ax_t ar_o,
    input  logic        r_valid_i,
    input  sx_host_r_t  r_i,

    // entries to the parser
    output logic         sqe_valid_o,
    output sx_sqe_beat_t sqe_o,

    // returns to sx_arb
    output logic        [SX_TAG_W:0] tag_free_o,       // tags of the fetches retired
    output logic                     sq_head_valid_o,
    output sx_sq_head_t              sq_head_o,

    // slots coming back
    input  logic                 cpl_free_valid_i,
    input  logic [SX_SLOT_W-1:0] cpl_free_i,
    input  logic [  SX_FN_W-1:0] cpl_free_fn_i,
    input  logic                 drop_valid_i,
    input  logic [SX_SLOT_W-1:0] drop_i,
    input  logic [  SX_FN_W-1:0] drop_fn_i,
    input  logic                 release_valid_i,   // admin slots firmware gave up
    output logic                 release_ready_o,
    input  logic [SX_SLOT_W-1:0] release_i,
    input  logic [  SX_FN_W-1:0] release_fn_i,
    output logic [          1:0] slot_free_o,

    // reservations of entries that never bind a slot
    output logic [3:0] unbound_slots_o,
    output logic [3:0] unbound_room_o,   // admin entries: mailbox room

    // slot accounting
    output logic [SX_SLOT_W:0] free_slots_o,
    output logic [SX_FN-1:0][SX_SLOT_W:0] fn_held_o,  // slots bound to entries of each function
    output logic [SX_FN-1:0] fn_active_o,  // a fetch of the function is offered or not retired
    input logic mark_i,  // snapshot the I/O slots in use
    output logic marked_busy_o,  // a snapshot slot is still in use
    output logic del_fetch_busy_o,  // a fetch of the deleting SQ is out
    output logic quiet_o,

    output logic      ev_valid_o,
    output sx_event_t ev_o,
    output logic      idle_o
);

  localparam int unsigned TAGS = CFG.fetch_tags;
  localparam int unsigned TAG_W = SX_TAG_W;
  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned SLOT_W = SX_SLOT_W;
  localparam int unsigned BEATS = SX_SQE_BEATS;
  localparam int unsigned BEAT_W = SX_SQE_BEAT_W;
  localparam int unsigned FETCH_BEAT_W = $clog2(8 * BEATS);
  localparam int unsigned COUNT_W = TAG_W + 1;
  localparam int unsigned IDX_W = SX_QIDX_W;
  localparam int unsigned QID_W = SX_QID_W;
  localparam int unsigned FNS = SX_FN;
  localparam int unsigned FN_W = SX_FN_W;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(SX_DW / 8));
  localparam logic [SLOT_W:0] SLOTS_ALL = (SLOT_W + 1)'(SLOTS);

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [FETCH_BEAT_W-1:0] fetch_beat_t;
  typedef logic [FN_W-1:0] fn_t;

  // Shared state is cleared only when every function clears at once, which
  // with one function is every clear.
  logic clear_all;

  assign clear_all = &ctl_i.clear;

  // TAG STATE
  logic [TAGS-1:0] tag_held_q;  // granted and not retired
  logic [TAGS-1:0] tag_busy_q;  // read not fully returned
  logic [QID_W-1:0] tag_sqid_q[TAGS];
  fn_t tag_fn_q[TAGS];
  fetch_beat_t tag_beat_q[TAGS];  // next beat of the fetch
  logic [2:0] tag_entries_q[TAGS];  // entries of the fetch less one
  fetch_beat_t tag_last[TAGS];
  slot_t tag_slot_q[TAGS];  // slot of the entry in progress
  logic [TAGS-1:0] tag_error_q;

  // FETCH ORDER PER SQ
  logic [TAGS-1:0] tag_older_q[TAGS];  // held older fetches of the same SQ

  always_comb begin
    for (int t = 0; t < int'(TAGS); t++) begin
      tag_last[t] = {tag_entries_q[t], {BEAT_W{1'b1}}};
    end
  end

  // TAG ALLOCATION
  tag_t free_tag;
  logic tag_available;
  logic ar_in_ready;
  logic accept;

  always_comb begin
    free_tag = '0;
    for (int t = int'(TAGS) - 1; t >= 0; t--) begin
      if (!tag_held_q[t]) begin
        free_tag = tag_t'(t);
      end
    end
  end

  assign tag_available = !(&tag_held_q);
  assign grant_ready_o = tag_available && ar_in_ready && !clear_all;
  assign accept = grant_valid_i && grant_ready_o;

  // READ REQUEST
  // A drain of the read's function discards it before issue, even with bus
  // master enable low. The fetch then counts as returned with no data. The
  // discard waits a cycle behind a last beat, so that at most one fetch
  // returns in a cycle and its chain can retire at once.
  sx_host_ax_t ar_new;
  logic ar_out_valid;
  logic [1:0] ar_count;
  logic ar_drain;
  logic ar_discard;
  tag_t discard_tag;
  logic last_beat_in;

  assign ar_drain = ctl_i.drain[ar_o.user];
  assign ar_discard = ar_out_valid && ar_drain && !last_beat_in;
  assign discard_tag = tag_t'(ar_o.id - SX_ID_SQE);

  always_comb begin
    ar_new = '0;
    ar_new.user = grant_i.fn;
    ar_new.id = SX_ID_SQE | SX_HOST_ID_W'(free_tag);
    ar_new.addr = SX_HOST_ADDR_W'({grant_i.addr[SX_HADDR_W-1:6], 6'b0});
    ar_new.len = 8'({3'(grant_i.count - 1'b1), {BEAT_W{1'b1}}});
    ar_new.size = BEAT_SIZE;
    ar_new.burst = BURST_INCR;
  end

  sx_fifo #(
      .T    (sx_host_ax_t),
      .DEPTH(2)
  ) u_ar_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (clear_all),
      .in_valid_i (accept),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_new),
      .out_valid_o(ar_out_valid),
      .out_ready_i((ar_valid_o && ar_ready_i) || ar_discard),
      .out_data_o (ar_o),
      .count_o    (ar_count)
  );

  assign ar_valid_o = ar_out_valid && !ar_drain;

  // BEAT DECODE
  tag_t beat_tag;
  fetch_beat_t beat_number;
  logic entry_first;
  logic fetch_last;
  logic beat_error;
  logic first_error;
  slot_t free_head;
  slot_t beat_slot;
  logic slot_pop;
  logic beat_io;  // entry of an I/O SQ
  logic beat_keep;
  fn_t beat_fn;
  logic beat_drain;
  logic entry_unbound;
  logic [TAGS-1:0] tag_bound_q;  // entry in progress holds a slot

  assign beat_tag = tag_t'(r_i.id - SX_ID_SQE);
  assign beat_number = tag_beat_q[beat_tag];
  assign entry_first = (beat_number[BEAT_W-1:0] == '0);
  assign fetch_last = (beat_number == tag_last[beat_tag]);
  assign last_beat_in = r_valid_i && fetch_last;
  assign beat_error = (r_i.resp != RESP_OKAY);
  assign beat_fn = tag_fn_q[beat_tag];
  assign beat_drain = ctl_i.drain[beat_fn];

  // Error beats of a draining function raise no event, because sx_dma
  // answers a read it drops before issue with local error beats.
  assign first_error = r_valid_i && beat_error && !tag_error_q[beat_tag] && !beat_drain;

  assign beat_io = (tag_sqid_q[beat_tag] != '0);
  assign beat_slot = entry_first ? free_head : tag_slot_q[beat_tag];
  // During a drain of its function an entry that has not started gets no
  // slot and is not forwarded. One already holding a slot goes on, and
  // sx_cmd drops it.
  assign beat_keep = entry_first ? !beat_drain : tag_bound_q[beat_tag];
  assign slot_pop = r_valid_i && entry_first && !beat_drain;
  assign entry_unbound = r_valid_i && entry_first && beat_drain;

  // OLDER FETCHES OF THE GRANT
  // Fetches of the SQ that retire in the grant cycle are left out.
  logic [TAGS-1:0] grant_sq;
  logic [TAGS-1:0] grant_older;
  logic retire;
  logic [TAGS-1:0] retire_ready;

  always_comb begin
    for (int t = 0; t < int'(TAGS); t++) begin
      grant_sq[t] = tag_held_q[t] && tag_fn_q[t] == grant_i.fn && tag_sqid_q[t] == grant_i.sqid;
    end
  end

  assign grant_older = retire ? grant_sq & ~retire_ready : grant_sq;

  // TAG TABLE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_held_q  <= '0;
      tag_busy_q  <= '0;
      tag_error_q <= '0;
      tag_bound_q <= '0;
      for (int t = 0; t < int'(TAGS); t++) begin
        tag_sqid_q[t] <= '0;
        tag_fn_q[t] <= '0;
        tag_beat_q[t] <= '0;
        tag_entries_q[t] <= '0;
        tag_slot_q[t] <= '0;
        tag_older_q[t] <= '0;
      end
    end else if (clear_all) begin
      tag_held_q  <= '0;
      tag_busy_q  <= '0;
      tag_error_q <= '0;
      for (int t = 0; t < int'(TAGS); t++) begin
        tag_older_q[t] <= '0;
      end
    end else begin
      if (r_valid_i) begin
        tag_beat_q[beat_tag] <= beat_number + 1'b1;
        if (entry_first) begin
          tag_slot_q[beat_tag] <= free_head;
        end
        if (entry_first) begin
          tag_bound_q[beat_tag] <= slot_pop;
        end
        if (beat_error) begin
          tag_error_q[beat_tag] <= 1'b1;
        end
        if (fetch_last) begin
          tag_busy_q[beat_tag] <= 1'b0;
        end
      end

      if (ar_discard) begin
        tag_busy_q[discard_tag] <= 1'b0;
      end

      if (retire) begin
        tag_held_q <= tag_held_q & ~retire_ready;
        for (int t = 0; t < int'(TAGS); t++) begin
          tag_older_q[t] <= tag_older_q[t] & ~retire_ready;
        end
      end

      // A tag retired this cycle is still held in the flops, so the
      // allocation never picks it.
      if (accept) begin
        tag_held_q[free_tag] <= 1'b1;
        tag_busy_q[free_tag] <= 1'b1;
        tag_older_q[free_tag] <= grant_older;
        tag_error_q[free_tag] <= 1'b0;
        tag_sqid_q[free_tag] <= grant_i.sqid;
        tag_fn_q[free_tag] <= grant_i.fn;
        tag_beat_q[free_tag] <= '0;
        tag_entries_q[free_tag] <= 3'(grant_i.count - 1'b1);
      end
    end
  end

  // HEAD RETIREMENT
  // A fetch is ready when it and every older fetch of its SQ have returned,
  // the return of this cycle included. Every ready fetch retires at once.
  // At most one fetch returns in a cycle and nothing else blocks a retire,
  // so the ready fetches are always the returning one and the returned
  // fetches of its SQ next to it in fetch order. The head written is that
  // of the youngest, the one in no other ready fetch's mask.
  logic [TAGS-1:0] returning;
  logic [TAGS-1:0] fetch_done;
  logic [TAGS-1:0] retire_youngest;
  logic [TAGS-1:0] younger_ready;
  tag_t retire_tag;
  logic [TAG_W:0] retire_count;

  always_comb begin
    returning = '0;
    if (last_beat_in) begin
      returning[beat_tag] = 1'b1;
    end
    if (ar_discard) begin
      returning[discard_tag] = 1'b1;
    end
  end

  assign fetch_done = ~tag_busy_q | returning;

  always_comb begin
    for (int t = 0; t < int'(TAGS); t++) begin
      retire_ready[t] = tag_held_q[t] && fetch_done[t] && (tag_older_q[t] & ~fetch_done) == '0;
    end
  end

  always_comb begin
    younger_ready = '0;
    for (int u = 0; u < int'(TAGS); u++) begin
      if (retire_ready[u]) begin
        younger_ready = younger_ready | tag_older_q[u];
      end
    end
  end

  assign retire_youngest = retire_ready & ~younger_ready;
  assign retire = (retire_ready != '0) && !clear_all;

  always_comb begin
    retire_tag = '0;
    for (int t = 0; t < int'(TAGS); t++) begin
      if (retire_youngest[t]) begin
        retire_tag = retire_tag | tag_t'(t);
      end
    end
  end

  // Tags back to sx_arb, counted as a tree of pair sums
  always_comb begin
    logic [TAG_W:0] sums[TAGS];

    for (int t = 0; t < int'(TAGS); t++) begin
      sums[t] = (TAG_W + 1)'(retire_ready[t]);
    end
    for (int span = 1; span < int'(TAGS); span = span * 2) begin
      for (int t = 0; t + span < int'(TAGS); t = t + 2 * span) begin
        sums[t] = sums[t] + sums[t+span];
      end
    end
    retire_count = sums[0];
  end

  // HEAD RAM
  // One word per tag with the SQ and index + count, written at the grant
  // and read at the retire, whose registered word is sq_head_o. The read is
  // of a held tag and the write goes to a free one, so they never meet.
  localparam int unsigned HEAD_ENTRY_W = FN_W + QID_W + IDX_W;
  localparam int unsigned HEAD_RAM_W = sx_ram_width(HEAD_ENTRY_W, TAGS);
  localparam int unsigned HEAD_RAM_DEPTH = sx_ram_depth(HEAD_ENTRY_W, TAGS);
  localparam int unsigned HEAD_ADDR_W = $clog2(HEAD_RAM_DEPTH);

  sx_sq_head_t head_wdata;
  logic [HEAD_RAM_W-1:0] head_rdata;

  assign head_wdata.fn   = grant_i.fn;
  assign head_wdata.sqid = grant_i.sqid;
  assign head_wdata.head = grant_i.index + IDX_W'(grant_i.count);

  sx_ram_1r1w #(
      .WIDTH(HEAD_RAM_W),
      .DEPTH(HEAD_RAM_DEPTH)
  ) u_head (
      .clk    (clk),
      .we_i   (accept),
      .waddr_i(HEAD_ADDR_W'(free_tag)),
      .wdata_i(HEAD_RAM_W'(head_wdata)),
      .wmask_i('1),
      .re_i   (retire),
      .raddr_i(HEAD_ADDR_W'(retire_tag)),
      .rdata_o(head_rdata)
  );

  assign sq_head_o = sx_sq_head_t'(head_rdata[HEAD_ENTRY_W-1:0]);

  // FREE SLOT LIST
  sx_sqf_slots #(
      .CFG(CFG)
  ) u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_i         (clear_all),
      .pop_i           (slot_pop),
      .pop_io_i        (beat_io),
      .pop_fn_i        (beat_fn),
      .head_o          (free_head),
      .cpl_free_valid_i(cpl_free_valid_i),
      .cpl_free_i      (cpl_free_i),
      .cpl_free_fn_i   (cpl_free_fn_i),
      .drop_valid_i    (drop_valid_i),
      .drop_i          (drop_i),
      .drop_fn_i       (drop_fn_i),
      .release_valid_i (release_valid_i),
      .release_ready_o (release_ready_o),
      .release_i       (release_i),
      .release_fn_i    (release_fn_i),
      .slot_free_o     (slot_free_o),
      .free_slots_o    (free_slots_o),
      .fn_held_o       (fn_held_o),
      .mark_i          (mark_i),
      .marked_busy_o   (marked_busy_o)
  );

  // RING INDEX PER TAG
  // Only the fetch-error event needs the ring index. It has a RAM of its own
  // so that the first error beat never takes the read port of the head RAM
  // from a retire. The tag is busy during the read, so the write of a new
  // grant never meets it.
  localparam int unsigned INDEX_RAM_W = sx_ram_width(IDX_W, TAGS);
  localparam int unsigned INDEX_RAM_DEPTH = sx_ram_depth(IDX_W, TAGS);
  localparam int unsigned INDEX_ADDR_W = $clog2(INDEX_RAM_DEPTH);

  logic [INDEX_RAM_W-1:0] index_rdata;

  sx_ram_1r1w #(
      .WIDTH(INDEX_RAM_W),
      .DEPTH(INDEX_RAM_DEPTH)
  ) u_index (
      .clk    (clk),
      .we_i   (accept),
      .waddr_i(INDEX_ADDR_W'(free_tag)),
      .wdata_i(INDEX_RAM_W'(grant_i.index)),
      .wmask_i('1),
      .re_i   (first_error),
      .raddr_i(INDEX_ADDR_W'(beat_tag)),
      .rdata_o(index_rdata)
  );

  always_comb begin
    ev_o = '0;
    ev_o.fn = sqe_o.fn;
    ev_o.code = SX_EV_SQE_FETCH;
    ev_o.qid = sqe_o.sqid;
    ev_o.info = 16'(index_rdata[IDX_W-1:0]);
  end

  // UNBOUND RESERVATIONS
  // sx_arb reserved a slot, and for SQ 0 mailbox room, for every entry of a
  // grant. An entry that binds no slot gives both back here: every entry of
  // a discarded read, and an entry whose first beat arrives in a drain.
  logic [3:0] unbound_slots;
  logic [3:0] unbound_room;
  logic discard_admin;
  logic beat_admin;
  logic [3:0] discard_entries;

  assign discard_admin = tag_sqid_q[discard_tag] == '0;
  assign discard_entries = 4'(ar_o.len[7:BEAT_W]) + 4'd1;
  assign beat_admin = !beat_io;

  always_comb begin
    unbound_slots = 4'(entry_unbound);
    unbound_room  = 4'(entry_unbound && beat_admin);
    if (ar_discard) begin
      unbound_slots = unbound_slots + discard_entries;
      if (discard_admin) begin
        unbound_room = unbound_room + discard_entries;
      end
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sqe_valid_o <= 1'b0;
      sqe_o <= '0;
      tag_free_o <= '0;
      sq_head_valid_o <= 1'b0;
      ev_valid_o <= 1'b0;
      unbound_slots_o <= '0;
      unbound_room_o <= '0;
    end else begin
      sqe_valid_o <= r_valid_i && beat_keep;
      if (r_valid_i) begin
        sqe_o.data  <= r_i.data;
        sqe_o.fn    <= beat_fn;
        sqe_o.sqid  <= tag_sqid_q[beat_tag];
        sqe_o.tag   <= beat_tag;
        sqe_o.slot  <= beat_slot;
        sqe_o.beat  <= beat_number[BEAT_W-1:0];
        sqe_o.error <= beat_error;
      end

      tag_free_o <= retire ? retire_count : '0;
      sq_head_valid_o <= retire;
      ev_valid_o <= first_error;
      unbound_slots_o <= clear_all ? '0 : unbound_slots;
      unbound_room_o <= clear_all ? '0 : unbound_room;
    end
  end

  // DELETED SQ FETCHES
  // The delete waits for the head reports of its SQ as well as the data,
  // because a late head would land on the SQ once it is created again.
  logic [TAGS-1:0] tag_deleting;

  always_comb begin
    for (int t = 0; t < int'(TAGS); t++) begin
      tag_deleting[t] = tag_held_q[t] && tag_sqid_q[t] == sq_del_i.sqid;
    end
  end

  assign del_fetch_busy_o = (tag_deleting != '0) ||
      (sq_head_valid_o && sq_head_o.sqid == sq_del_i.sqid) ||
      (grant_valid_i && grant_i.sqid == sq_del_i.sqid);

  // IDLE
  assign quiet_o = !(|tag_held_q) && !ar_out_valid && !sqe_valid_o && tag_free_o == '0 &&
      !sq_head_valid_o && slot_free_o == '0 && !ev_valid_o && unbound_slots_o == '0 &&
      unbound_room_o == '0;
  assign idle_o = quiet_o && free_slots_o == SLOTS_ALL;

  // FETCHES PER FUNCTION
  // A function is active from the grant offer until its head report has
  // left. Every beat, tag return and event of a fetch comes before its
  // head report, so the count covers them. A head report takes all the
  // tags it returns off the count.
  if (FNS == 1) begin : g_one_fn
    assign fn_active_o = !quiet_o || grant_valid_i;
  end else begin : g_fn_fetches
    logic [FNS-1:0][COUNT_W:0] fn_fetches_q;
    logic [FNS-1:0] fetch_up;
    logic [FNS-1:0] fetch_down;

    for (genvar f = 0; f < int'(FNS); f++) begin : g_change
      assign fetch_up[f]   = accept && grant_i.fn == fn_t'(f);
      assign fetch_down[f] = sq_head_valid_o && sq_head_o.fn == fn_t'(f);
    end

    // A clear comes only at rest, when every count is zero already.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fn_fetches_q <= '0;
      end else begin
        for (int f = 0; f < int'(FNS); f++) begin
          if (fetch_up[f] || fetch_down[f]) begin
            fn_fetches_q[f] <= fn_fetches_q[f] + (COUNT_W + 1)'(fetch_up[f]) -
                (fetch_down[f] ? (COUNT_W + 1)'(tag_free_o) : '0);
          end
        end
      end
    end

    for (genvar f = 0; f < int'(FNS); f++) begin : g_active
      assign fn_active_o[f] = fn_fetches_q[f] != '0 || (grant_valid_i && grant_i.fn == fn_t'(f));
    end

`ifndef SYNTHESIS
    logic [COUNT_W+3:0] fetch_sum;
    logic [COUNT_W+3:0] held_sum;

    always_comb begin
      fetch_sum = '0;
      held_sum  = (COUNT_W + 4)'(tag_free_o);
      for (int f = 0; f < int'(FNS); f++) begin
        fetch_sum = fetch_sum + (COUNT_W + 4)'(fn_fetches_q[f]);
      end
      for (int t = 0; t < int'(TAGS); t++) begin
        held_sum = held_sum + (COUNT_W + 4)'(tag_held_q[t]);
      end
    end

    a_fetches_zero_at_clear :
    assert property (@(posedge clk) disable iff (!rst_n) clear_all |-> fn_fetches_q == '0);

    // Every held tag and the head report in flight belong to one function
    a_fetch_counts :
    assert property (@(posedge clk) disable iff (!rst_n) fetch_sum == held_sum);
`endif
  end

  // Response fields this unit does not act on
  logic unused_inputs;
  assign unused_inputs = ^{ctl_i.start, ctl_i.fetch, ctl_i.flush, ctl_i.flr, ctl_i.run, ctl_i.all,
      ctl_i.clear, sq_del_i.active, r_i.last, ar_count, head_rdata, index_rdata};

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (BEATS >= 2 && SLOTS == 2 ** SLOT_W && TAGS == 2 ** TAG_W)
    else $fatal(1, "sx_sqf: entry beats, slot and tag counts must be powers of two");
    assert (32'(SX_ID_SQE) % TAGS == 0)
    else $fatal(1, "sx_sqf: the SQE read IDs must start at a multiple of the tag count");
  end

  a_grant_with_tag :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid_i |-> tag_available);

  a_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !tag_busy_q[free_tag]);

  a_grant_entry_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid_i |-> grant_i.addr[5:0] == '0);

  a_grant_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid_i |-> grant_i.count >= 4'd1 && grant_i.count <= 4'd8);

  a_beat_id_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_i |-> r_i.id >= SX_ID_SQE && 32'(r_i.id) < 32'(SX_ID_SQE) + TAGS);

  a_beat_tag_busy :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_i |-> tag_busy_q[beat_tag]);

  a_busy_held :
  assert property (@(posedge clk) disable iff (!rst_n) (tag_busy_q & ~tag_held_q) == '0);

  a_beat_last_flag :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_i |-> r_i.last == fetch_last);

  a_kept_beat_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_i && beat_keep |=> sqe_valid_o);

  a_one_fetch_returns :
  assert property (@(posedge clk) disable iff (!rst_n) !(last_beat_in && ar_discard));

  a_retire_youngest :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> $onehot(retire_youngest));

  // Retired tags are free in the next cycle, and the head report is that of
  // the youngest of them.
  logic [TAGS-1:0] retired_q;
  fn_t retired_fn_q;
  logic [QID_W-1:0] retired_sqid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q <= '0;
      retired_fn_q <= '0;
      retired_sqid_q <= '0;
    end else begin
      retired_q <= retire ? retire_ready : '0;
      retired_fn_q <= tag_fn_q[retire_tag];
      retired_sqid_q <= tag_sqid_q[retire_tag];
    end
  end

  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n) (retired_q & tag_held_q) == '0);

  a_tags_returned :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(tag_free_o) == $countones(retired_q));

  a_head_report_sq :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_head_valid_o |-> retired_q != '0 && sq_head_o.fn == retired_fn_q &&
      sq_head_o.sqid == retired_sqid_q);

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid_o && !ar_ready_i && !clear_all |=> ar_drain || (ar_valid_o && $stable(
      ar_o
  )));

`endif

  // INDUCTION INVARIANTS
  // These hold in every reachable state and make the slot ownership proof
  // inductive. They are built for the proof and for simulation, and the AR
  // FIFO is read through its hierarchy.
`ifdef FORMAL
  `define SX_SQF_INVARIANTS
`elsif SYNTHESIS
`else
  `define SX_SQF_INVARIANTS
`endif

`ifdef SX_SQF_INVARIANTS
  logic [TAGS-1:0] tag_queued;  // read of the tag still in the AR FIFO
  logic ar_fifo_ok;
  logic tags_ok;
  logic [TAGS-1:0] order_ok;
  logic [TAGS-1:0] left_ready;

  // AR FIFO entries, oldest first
  sx_host_ax_t queued_read[2];
  tag_t queued_tag[2];
  logic [1:0] queued_valid;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      queued_valid[e] = 2'(e) < u_ar_fifo.count_q;
      queued_read[e]  = u_ar_fifo.entries[1'(u_ar_fifo.read_ptr_q+1'(e))];
      queued_tag[e]   = tag_t'(queued_read[e].id - SX_ID_SQE);
    end
  end

  always_comb begin
    for (int t = 0; t < int'(TAGS); t++) begin
      tag_queued[t] = (queued_valid[0] && queued_tag[0] == tag_t'(t)) ||
          (queued_valid[1] && queued_tag[1] == tag_t'(t));
    end
  end

  always_comb begin
    ar_fifo_ok = (u_ar_fifo.count_q <= 2'd2) &&
        (u_ar_fifo.full_q == (u_ar_fifo.count_q == 2'd2)) &&
        (u_ar_fifo.empty_q == (u_ar_fifo.count_q == '0)) &&
        (u_ar_fifo.write_ptr_q == u_ar_fifo.read_ptr_q + u_ar_fifo.count_q[0]) &&
        !(queued_valid[1] && queued_tag[0] == queued_tag[1]) &&
        (tag_queued & ~tag_busy_q) == '0;
    for (int e = 0; e < 2; e++) begin
      if (queued_valid[e] && (tag_beat_q[queued_tag[e]] != '0 ||
          32'(queued_read[e].id) < 32'(SX_ID_SQE) ||
          32'(queued_read[e].id) >= 32'(SX_ID_SQE) + TAGS ||
          fetch_beat_t'(queued_read[e].len) != tag_last[queued_tag[e]] ||
          32'(queued_read[e].len) >= 8 * BEATS)) begin
        ar_fifo_ok = 1'b0;
      end
    end
  end

  always_comb begin
    tags_ok = 1'b1;
    for (int t = 0; t < int'(TAGS); t++) begin
      if (tag_busy_q[t] && tag_beat_q[t] > tag_last[t]) begin
        tags_ok = 1'b0;
      end
    end
  end

  // Per-SQ order. The masks of the held tags of one SQ order them fully and
  // name no other tag, so a retiring tag has no older fetch of its SQ left
  // and the head it writes passes only entries that have arrived.
  always_comb begin
    for (int t = 0; t < int'(TAGS); t++) begin
      order_ok[t] = tag_held_q[t] || tag_older_q[t] == '0;
      for (int u = 0; u < int'(TAGS); u++) begin
        if (tag_older_q[t][u] && (u == t || !tag_held_q[u] || tag_fn_q[u] != tag_fn_q[t] ||
            tag_sqid_q[u] != tag_sqid_q[t] || (tag_older_q[u] & ~tag_older_q[t]) != '0)) begin
          order_ok[t] = 1'b0;
        end
        if (u != t && tag_held_q[t] && tag_held_q[u] && tag_fn_q[u] == tag_fn_q[t] &&
            tag_sqid_q[u] == tag_sqid_q[t] && tag_older_q[t][u] == tag_older_q[u][t]) begin
          order_ok[t] = 1'b0;
        end
      end
    end
  end

  // Retirement bound. A fetch retires in the cycle in which it and every
  // older fetch of its SQ have returned, so a held fetch whose read came
  // back in an earlier cycle always waits for an older read still out. With
  // the order this also keeps every retirement within one SQ.
  always_comb begin
    for (int t = 0; t < int'(TAGS); t++) begin
      left_ready[t] = tag_held_q[t] && !tag_busy_q[t] && (tag_older_q[t] & tag_busy_q) == '0;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (ar_fifo_ok);
      assert (tags_ok);
      assert (order_ok == '1);
      assert (left_ready == '0);
    end
  end
`else
  a_ar_fifo_ok :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fifo_ok);

  a_tags_ok :
  assert property (@(posedge clk) disable iff (!rst_n) tags_ok);

  a_fetch_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok == '1);

  a_no_ready_left :
  assert property (@(posedge clk) disable iff (!rst_n) left_ready == '0);
`endif
  `undef SX_SQF_INVARIANTS
`endif

endmodule
