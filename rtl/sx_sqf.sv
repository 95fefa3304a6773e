// Batched SQE fetch on one read ID per SQ, slot binding and per-entry SQ head reports.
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
    output logic        [SX_TAG_W:0] tag_free_o,       // fetch tag returned, 0 or 1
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
    output logic [SX_FN-1:0] fn_active_o,  // a fetch of the function is offered or holds a tag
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
  localparam int unsigned LANES = TAGS;
  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned SLOT_W = SX_SLOT_W;
  localparam int unsigned BEATS = SX_SQE_BEATS;
  localparam int unsigned BEAT_W = SX_SQE_BEAT_W;
  localparam int unsigned FETCH_BEAT_W = $clog2(8 * BEATS);
  localparam int unsigned ENTRY_W = FETCH_BEAT_W - BEAT_W;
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
  typedef logic [TAG_W-1:0] lane_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [FETCH_BEAT_W-1:0] fetch_beat_t;
  typedef logic [FN_W-1:0] fn_t;
  typedef logic [QID_W-1:0] qid_t;

  // Shared state is cleared only when every function clears at once, which
  // with one function is every clear.
  logic clear_all;

  assign clear_all = &ctl_i.clear;

  // TAG STATE
  logic [TAGS-1:0] tag_held_q;  // granted and not returned
  fetch_beat_t tag_beat_q[TAGS];  // next beat of the fetch
  logic [ENTRY_W-1:0] tag_entries_q[TAGS];  // entries of the fetch less one
  fetch_beat_t tag_last[TAGS];
  slot_t tag_slot_q[TAGS];  // slot of the entry in progress
  logic [TAGS-1:0] tag_error_q;
  logic [TAGS-1:0] tag_bound_q;  // entry in progress holds a slot
  tag_t tag_next_q[TAGS];  // next issued read of the same lane

  always_comb begin
    for (int t = 0; t < int'(TAGS); t++) begin
      tag_last[t] = {tag_entries_q[t], {BEAT_W{1'b1}}};
    end
  end

  // LANE STATE
  // A lane is the read ID of one SQ while that SQ has reads queued or in
  // flight. Its issued reads form a list in AR order, which AXI keeps for
  // the data of one ID, so the list head owns the next beat of the lane.
  logic [LANES-1:0] lane_live_q;  // list not empty
  fn_t lane_fn_q[LANES];
  qid_t lane_sqid_q[LANES];
  tag_t lane_head_q[LANES];  // oldest issued read
  tag_t lane_tail_q[LANES];  // youngest issued read

  // Tag and lane of each read in the AR FIFO, oldest first
  logic [1:0] queued_valid_q;
  tag_t queued_tag_q[2];
  lane_t queued_lane_q[2];

  logic [LANES-1:0] lane_used;

  always_comb begin
    for (int l = 0; l < int'(LANES); l++) begin
      lane_used[l] = lane_live_q[l] || (queued_valid_q[0] && queued_lane_q[0] == lane_t'(l)) ||
          (queued_valid_q[1] && queued_lane_q[1] == lane_t'(l));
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

  // LANE OF THE GRANT
  // The grant joins the lane of its SQ if there is one, or else opens the
  // lowest unused lane. Used lanes never outnumber held tags, so a grant
  // with a free tag always finds one.
  logic [LANES-1:0] lane_hit;
  lane_t hit_lane;
  lane_t open_lane;
  lane_t grant_lane;
  logic lane_found;

  always_comb begin
    hit_lane  = '0;
    open_lane = '0;
    for (int l = 0; l < int'(LANES); l++) begin
      lane_hit[l] = lane_used[l] && lane_fn_q[l] == grant_i.fn && lane_sqid_q[l] == grant_i.sqid;
      if (lane_hit[l]) begin
        hit_lane = hit_lane | lane_t'(l);
      end
    end
    for (int l = int'(LANES) - 1; l >= 0; l--) begin
      if (!lane_used[l]) begin
        open_lane = lane_t'(l);
      end
    end
  end

  assign lane_found = (lane_hit != '0);
  assign grant_lane = lane_found ? hit_lane : open_lane;

  // READ REQUEST
  // A drain of the read's function discards it before issue, even with bus
  // master enable low. The tag then returns with no data. The discard waits
  // a cycle behind a last beat, so that at most one tag returns in a cycle.
  sx_host_ax_t ar_new;
  logic ar_out_valid;
  logic [1:0] ar_count;
  logic ar_drain;
  logic ar_issue;
  logic ar_discard;
  logic ar_pop;
  tag_t discard_tag;
  lane_t issue_lane;
  logic last_beat_in;

  assign ar_drain = ctl_i.drain[ar_o.user];
  assign ar_issue = ar_valid_o && ar_ready_i;
  assign ar_discard = ar_out_valid && ar_drain && !last_beat_in;
  assign ar_pop = ar_issue || ar_discard;
  assign discard_tag = queued_tag_q[0];
  assign issue_lane = queued_lane_q[0];

  always_comb begin
    ar_new = '0;
    ar_new.user = grant_i.fn;
    ar_new.id = SX_ID_SQE | SX_HOST_ID_W'(grant_lane);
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
      .out_ready_i(ar_pop),
      .out_data_o (ar_o),
      .count_o    (ar_count)
  );

  assign ar_valid_o = ar_out_valid && !ar_drain;

  // QUEUED READS
  logic queue_slot;  // place of the grant after this cycle's pop

  assign queue_slot = ar_pop ? queued_valid_q[1] : queued_valid_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_valid_q <= '0;
      for (int e = 0; e < 2; e++) begin
        queued_tag_q[e]  <= '0;
        queued_lane_q[e] <= '0;
      end
    end else if (clear_all) begin
      queued_valid_q <= '0;
    end else begin
      if (ar_pop) begin
        queued_valid_q   <= {1'b0, queued_valid_q[1]};
        queued_tag_q[0]  <= queued_tag_q[1];
        queued_lane_q[0] <= queued_lane_q[1];
      end
      if (accept) begin
        queued_valid_q[queue_slot] <= 1'b1;
        queued_tag_q[queue_slot]   <= free_tag;
        queued_lane_q[queue_slot]  <= grant_lane;
      end
    end
  end

  // BEAT DECODE
  // In a drain sx_dma answers a read it still holds with local error beats on
  // its ID, and they can come ahead of an older read of the same ID. The
  // beats of a draining function are therefore counted against the lane head
  // whichever read they belong to. Each read still closes after its own beat
  // count, and those beats make no head report.
  lane_t beat_lane;
  tag_t beat_tag;
  fetch_beat_t beat_number;
  logic entry_first;
  logic entry_last;
  logic fetch_last;
  logic beat_error;
  logic first_error;
  slot_t free_head;
  slot_t beat_slot;
  logic slot_pop;
  logic beat_io;  // entry of an I/O SQ
  logic beat_keep;
  fn_t beat_fn;
  qid_t beat_sqid;
  logic beat_drain;
  logic entry_unbound;

  assign beat_lane = lane_t'(r_i.id);
  assign beat_tag = lane_head_q[beat_lane];
  assign beat_number = tag_beat_q[beat_tag];
  assign entry_first = (beat_number[BEAT_W-1:0] == '0);
  assign entry_last = (beat_number[BEAT_W-1:0] == '1);
  assign fetch_last = (beat_number == tag_last[beat_tag]);
  assign last_beat_in = r_valid_i && fetch_last;
  assign beat_error = (r_i.resp != RESP_OKAY);
  assign beat_fn = lane_fn_q[beat_lane];
  assign beat_sqid = lane_sqid_q[beat_lane];
  assign beat_drain = ctl_i.drain[beat_fn];

  // Error beats of a draining function raise no event, because sx_dma
  // answers a read it drops before issue with local error beats.
  assign first_error = r_valid_i && beat_error && !tag_error_q[beat_tag] && !beat_drain;

  assign beat_io = (beat_sqid != '0);
  assign beat_slot = entry_first ? free_head : tag_slot_q[beat_tag];
  // During a drain of its function an entry that has not started gets no
  // slot and is not forwarded. One already holding a slot goes on, and
  // sx_cmd drops it.
  assign beat_keep = entry_first ? !beat_drain : tag_bound_q[beat_tag];
  assign slot_pop = r_valid_i && entry_first && !beat_drain;
  assign entry_unbound = r_valid_i && entry_first && beat_drain;

  // TAG TABLE UPDATE
  logic return_valid_q;  // tag returns in the next cycle
  tag_t return_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_held_q  <= '0;
      tag_error_q <= '0;
      tag_bound_q <= '0;
    end else if (clear_all) begin
      tag_held_q <= '0;
    end else begin
      if (r_valid_i) begin
        if (entry_first) begin
          tag_bound_q[beat_tag] <= slot_pop;
        end
        if (beat_error) begin
          tag_error_q[beat_tag] <= 1'b1;
        end
      end

      if (return_valid_q) begin
        tag_held_q[return_tag_q] <= 1'b0;
      end

      // The returning tag is still held in the flops, so the allocation
      // never picks it.
      if (accept) begin
        tag_held_q[free_tag]  <= 1'b1;
        tag_error_q[free_tag] <= 1'b0;
      end
    end
  end

  // Beat count, slot and link of a tag are set at its grant, first beat or
  // issue before any use, so they take no reset. A clear comes only at rest,
  // when none of them is in use.
  always_ff @(posedge clk) begin
    if (r_valid_i) begin
      tag_beat_q[beat_tag] <= beat_number + 1'b1;
      if (entry_first) begin
        tag_slot_q[beat_tag] <= free_head;
      end
    end

    if (ar_issue && lane_live_q[issue_lane]) begin
      tag_next_q[lane_tail_q[issue_lane]] <= queued_tag_q[0];
    end

    if (accept) begin
      tag_beat_q[free_tag] <= '0;
      tag_entries_q[free_tag] <= ENTRY_W'(grant_i.count - 1'b1);
    end
  end

  // LANE UPDATE
  // A last beat moves the lane head on, and an issue appends to the tail.
  // When the last beat empties the lane in the cycle of an issue to it, the
  // issued read becomes the head at once.
  logic lane_empties;

  assign lane_empties = !lane_live_q[issue_lane] ||
      (last_beat_in && beat_lane == issue_lane && beat_tag == lane_tail_q[issue_lane]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_live_q <= '0;
    end else if (clear_all) begin
      lane_live_q <= '0;
    end else begin
      if (last_beat_in && beat_tag == lane_tail_q[beat_lane]) begin
        lane_live_q[beat_lane] <= 1'b0;
      end
      if (ar_issue) begin
        lane_live_q[issue_lane] <= 1'b1;
      end
    end
  end

  // The SQ of a lane is set when it opens and its list ends at its first
  // issue, so neither takes a reset or a clear.
  always_ff @(posedge clk) begin
    if (accept && !lane_found) begin
      lane_fn_q[open_lane]   <= grant_i.fn;
      lane_sqid_q[open_lane] <= grant_i.sqid;
    end

    if (last_beat_in) begin
      lane_head_q[beat_lane] <= tag_next_q[beat_tag];
    end

    if (ar_issue) begin
      lane_tail_q[issue_lane] <= queued_tag_q[0];
      if (lane_empties) begin
        lane_head_q[issue_lane] <= queued_tag_q[0];
      end
    end
  end

  // HEAD REPORTS
  // The last beat of an entry reads the ring index of its fetch, and two
  // cycles later the head report passes that entry. The index comes raw from
  // the RAM, so it is registered before the add.
  logic report_valid_q;
  logic report_drain_q;  // entry of a draining function, not reported
  fn_t report_fn_q;
  qid_t report_sqid_q;
  logic [ENTRY_W:0] report_count_q;  // entries of the fetch arrived
  fn_t return_fn_q;
  fn_t free_fn_q;
  fn_t head_fn_q;
  qid_t head_sqid_q;
  logic [IDX_W-1:0] head_base_q;
  logic [ENTRY_W:0] head_count_q;
  logic [IDX_W-1:0] index_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid_q <= 1'b0;
      report_drain_q <= 1'b0;
      return_valid_q <= 1'b0;
      sq_head_valid_o <= 1'b0;
      tag_free_o <= '0;
    end else begin
      report_valid_q <= r_valid_i && entry_last && !clear_all;
      report_drain_q <= beat_drain;
      return_valid_q <= (last_beat_in || ar_discard) && !clear_all;
      sq_head_valid_o <= report_valid_q && !report_drain_q && !clear_all;
      tag_free_o <= (COUNT_W)'(return_valid_q && !clear_all);
    end
  end

  // Report and return fields are read only under their valids
  always_ff @(posedge clk) begin
    if (r_valid_i && entry_last) begin
      report_fn_q <= beat_fn;
      report_sqid_q <= beat_sqid;
      report_count_q <= (ENTRY_W + 1)'(beat_number[FETCH_BEAT_W-1:BEAT_W]) + 1'b1;
    end
    if (last_beat_in) begin
      return_tag_q <= beat_tag;
      return_fn_q  <= beat_fn;
    end else if (ar_discard) begin
      return_tag_q <= discard_tag;
      return_fn_q  <= ar_o.user;
    end

    if (report_valid_q) begin
      head_fn_q <= report_fn_q;
      head_sqid_q <= report_sqid_q;
      head_base_q <= index_read;
      head_count_q <= report_count_q;
    end
    free_fn_q <= return_fn_q;
  end

  assign sq_head_o.fn   = head_fn_q;
  assign sq_head_o.sqid = head_sqid_q;
  assign sq_head_o.head = head_base_q + IDX_W'(head_count_q);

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
  // Written at the grant and read at the last beat of each entry and at the
  // first error beat of a fetch, which are beats of the same tag. The tag
  // is held during the read, so the write of a new grant never meets it.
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
      .re_i   ((r_valid_i && entry_last) || first_error),
      .raddr_i(INDEX_ADDR_W'(beat_tag)),
      .rdata_o(index_rdata)
  );

  assign index_read = index_rdata[IDX_W-1:0];

  always_comb begin
    ev_o = '0;
    ev_o.fn = sqe_o.fn;
    ev_o.code = SX_EV_SQE_FETCH;
    ev_o.qid = sqe_o.sqid;
    ev_o.info = 16'(index_read);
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

  assign discard_admin = lane_sqid_q[queued_lane_q[0]] == '0;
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
      ev_valid_o <= 1'b0;
      unbound_slots_o <= '0;
      unbound_room_o <= '0;
    end else begin
      sqe_valid_o <= r_valid_i && beat_keep;
      ev_valid_o <= first_error;
      unbound_slots_o <= clear_all ? '0 : unbound_slots;
      unbound_room_o <= clear_all ? '0 : unbound_room;
    end
  end

  // The beat is taken in every cycle. Receivers read it only under
  // sqe_valid_o, and an enable on 256 data bits would cost a mux per bit.
  always_ff @(posedge clk) begin
    sqe_o.data  <= r_i.data;
    sqe_o.fn    <= beat_fn;
    sqe_o.sqid  <= beat_sqid;
    sqe_o.tag   <= beat_tag;
    sqe_o.slot  <= beat_slot;
    sqe_o.beat  <= beat_number[BEAT_W-1:0];
    sqe_o.error <= beat_error;
  end

  // DELETED SQ FETCHES
  // The delete waits for the head reports of its SQ as well as the data,
  // because a late head would land on the SQ once it is created again.
  logic [LANES-1:0] lane_deleting;

  always_comb begin
    for (int l = 0; l < int'(LANES); l++) begin
      lane_deleting[l] = lane_used[l] && lane_sqid_q[l] == sq_del_i.sqid;
    end
  end

  assign del_fetch_busy_o = (lane_deleting != '0) ||
      (report_valid_q && report_sqid_q == sq_del_i.sqid) ||
      (sq_head_valid_o && sq_head_o.sqid == sq_del_i.sqid) ||
      (grant_valid_i && grant_i.sqid == sq_del_i.sqid);

  // IDLE
  assign quiet_o = !(|tag_held_q) && !ar_out_valid && !sqe_valid_o && tag_free_o == '0 &&
      !sq_head_valid_o && slot_free_o == '0 && !ev_valid_o && unbound_slots_o == '0 &&
      unbound_room_o == '0;
  assign idle_o = quiet_o && free_slots_o == SLOTS_ALL;

  // FETCHES PER FUNCTION
  // A function is active from the grant offer until its tag has returned.
  // Every beat, head report and event of a fetch comes before the tag
  // returns, so the count covers them.
  if (FNS == 1) begin : g_one_fn
    assign fn_active_o = !quiet_o || grant_valid_i;

    logic unused_fn;
    assign unused_fn = ^free_fn_q;
  end else begin : g_fn_fetches
    logic [FNS-1:0][COUNT_W-1:0] fn_fetches_q;  // 0 to TAGS
    logic [FNS-1:0] fetch_up;
    logic [FNS-1:0] fetch_down;

    for (genvar f = 0; f < int'(FNS); f++) begin : g_change
      assign fetch_up[f]   = accept && grant_i.fn == fn_t'(f);
      assign fetch_down[f] = tag_free_o[0] && free_fn_q == fn_t'(f);
    end

    // A clear comes only at rest, when every count is zero already.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fn_fetches_q <= '0;
      end else begin
        for (int f = 0; f < int'(FNS); f++) begin
          if (fetch_up[f] != fetch_down[f]) begin
            fn_fetches_q[f] <= fetch_up[f] ? fn_fetches_q[f] + 1'b1 : fn_fetches_q[f] - 1'b1;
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

    // Every held tag and the tag being returned belong to one function
    a_fetch_counts :
    assert property (@(posedge clk) disable iff (!rst_n) fetch_sum == held_sum);
`endif
  end

  // Response fields this unit does not act on
  logic unused_inputs;
  assign unused_inputs = ^{ctl_i.start, ctl_i.fetch, ctl_i.flush, ctl_i.flr, ctl_i.run, ctl_i.all,
      ctl_i.clear, sq_del_i.active, r_i.last, ar_count, index_rdata};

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

  a_grant_finds_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> lane_found || !lane_used[open_lane]);

  a_grant_entry_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid_i |-> grant_i.addr[5:0] == '0);

  a_grant_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid_i |-> grant_i.count >= 4'd1 && grant_i.count <= 4'd8);

  a_beat_id_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_i |-> r_i.id >= SX_ID_SQE && 32'(r_i.id) < 32'(SX_ID_SQE) + LANES);

  a_beat_lane_live :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_i |-> lane_live_q[beat_lane]);

  // Local answers in a drain may close a read that is not the lane head
  a_beat_last_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_i && !beat_drain |-> r_i.last == fetch_last);

  a_kept_beat_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_i && beat_keep |=> sqe_valid_o);

  a_one_tag_returns :
  assert property (@(posedge clk) disable iff (!rst_n) !(last_beat_in && ar_discard));

  a_tag_free_bit :
  assert property (@(posedge clk) disable iff (!rst_n) tag_free_o <= (TAG_W + 1)'(1));

  a_return_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_valid_q |-> tag_held_q[return_tag_q] && !(accept && free_tag == return_tag_q));

  a_queue_matches_fifo :
  assert property (@(posedge clk) disable iff (!rst_n)
      queued_valid_q == {ar_count == 2'd2, ar_count != '0} &&
      (!ar_out_valid || lane_t'(ar_o.id) == queued_lane_q[0]));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid_o && !ar_ready_i && !clear_all |=> ar_drain || (ar_valid_o && $stable(
      ar_o
  )));
`endif

  // INDUCTION INVARIANTS
  // These hold in every reachable state and make the slot ownership proof
  // inductive. They are built for the proof and for simulation, and the AR
  // FIFO is read through its hierarchy. The shadow of each read records its
  // SQ, lane and AR order apart from the lane lists, which are checked
  // against it.
`ifdef FORMAL
  `define SX_SQF_INVARIANTS
`elsif SYNTHESIS
`else
  `define SX_SQF_INVARIANTS
`endif

`ifdef SX_SQF_INVARIANTS
  logic [TAGS-1:0] tag_busy_q;  // granted, data still to come and not discarded
  logic [TAGS-1:0] tag_issued_q;  // taken on AR, data still to come
  lane_t tag_lane_q[TAGS];
  fn_t tag_fn_q[TAGS];
  qid_t tag_sqid_q[TAGS];
  logic [TAGS-1:0] tag_before_q[TAGS];  // reads of the lane taken on AR earlier
  logic [TAGS-1:0] issued_in_lane;

  always_comb begin
    for (int t = 0; t < int'(TAGS); t++) begin
      issued_in_lane[t] = tag_issued_q[t] && tag_lane_q[t] == issue_lane &&
          !(last_beat_in && beat_tag == tag_t'(t));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q   <= '0;
      tag_issued_q <= '0;
      for (int t = 0; t < int'(TAGS); t++) begin
        tag_lane_q[t]   <= '0;
        tag_fn_q[t]     <= '0;
        tag_sqid_q[t]   <= '0;
        tag_before_q[t] <= '0;
      end
    end else if (clear_all) begin
      tag_busy_q   <= '0;
      tag_issued_q <= '0;
      for (int t = 0; t < int'(TAGS); t++) begin
        tag_before_q[t] <= '0;
      end
    end else begin
      if (last_beat_in) begin
        tag_busy_q[beat_tag]   <= 1'b0;
        tag_issued_q[beat_tag] <= 1'b0;
        tag_before_q[beat_tag] <= '0;
        for (int t = 0; t < int'(TAGS); t++) begin
          tag_before_q[t][beat_tag] <= 1'b0;
        end
      end
      if (ar_discard) begin
        tag_busy_q[discard_tag] <= 1'b0;
      end
      if (ar_issue) begin
        tag_issued_q[queued_tag_q[0]] <= 1'b1;
        tag_before_q[queued_tag_q[0]] <= issued_in_lane;
      end
      if (accept) begin
        tag_busy_q[free_tag] <= 1'b1;
        tag_lane_q[free_tag] <= grant_lane;
        tag_fn_q[free_tag]   <= grant_i.fn;
        tag_sqid_q[free_tag] <= grant_i.sqid;
      end
    end
  end

  // AR FIFO entries, oldest first
  sx_host_ax_t queued_read[2];
  logic [TAGS-1:0] tag_queued;  // read of the tag still in the AR FIFO
  logic queue_ok;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      queued_read[e] = u_ar_fifo.entries[1'(u_ar_fifo.read_ptr_q+1'(e))];
    end
    tag_queued = '0;
    for (int e = 0; e < 2; e++) begin
      if (queued_valid_q[e]) begin
        tag_queued[queued_tag_q[e]] = 1'b1;
      end
    end
  end

  always_comb begin
    queue_ok = (u_ar_fifo.count_q <= 2'd2) &&
        (u_ar_fifo.full_q == (u_ar_fifo.count_q == 2'd2)) &&
        (u_ar_fifo.empty_q == (u_ar_fifo.count_q == '0)) &&
        (u_ar_fifo.write_ptr_q == u_ar_fifo.read_ptr_q + u_ar_fifo.count_q[0]) &&
        (queued_valid_q == {u_ar_fifo.count_q == 2'd2, u_ar_fifo.count_q != '0}) &&
        !(queued_valid_q[1] && queued_tag_q[0] == queued_tag_q[1]) &&
        (tag_queued & tag_issued_q) == '0 &&
        (tag_busy_q & ~tag_issued_q) == tag_queued;
    for (int e = 0; e < 2; e++) begin
      if (queued_valid_q[e] && (tag_beat_q[queued_tag_q[e]] != '0 ||
          queued_read[e].id != (SX_ID_SQE | SX_HOST_ID_W'(queued_lane_q[e])) ||
          queued_read[e].user != tag_fn_q[queued_tag_q[e]] ||
          tag_lane_q[queued_tag_q[e]] != queued_lane_q[e] ||
          fetch_beat_t'(queued_read[e].len) != tag_last[queued_tag_q[e]] ||
          32'(queued_read[e].len) >= 8 * BEATS)) begin
        queue_ok = 1'b0;
      end
    end
  end

  // Tag bounds and the return pipeline. A held tag whose data is all in is
  // exactly the one on its way back.
  logic tags_ok;
  logic [TAGS-1:0] returning;

  always_comb begin
    returning = '0;
    if (return_valid_q) begin
      returning[return_tag_q] = 1'b1;
    end
    tags_ok = (tag_busy_q & ~tag_held_q) == '0 && (tag_issued_q & ~tag_busy_q) == '0 &&
        (tag_held_q & ~tag_busy_q) == returning &&
        (!return_valid_q || return_fn_q == tag_fn_q[return_tag_q]);
    for (int t = 0; t < int'(TAGS); t++) begin
      if (tag_busy_q[t] && tag_beat_q[t] > tag_last[t]) begin
        tags_ok = 1'b0;
      end
    end
  end

  // One lane per SQ. A busy read sits in a used lane named for its SQ, and
  // two used lanes never name the same SQ.
  logic lanes_ok;

  always_comb begin
    lanes_ok = 1'b1;
    for (int t = 0; t < int'(TAGS); t++) begin
      if (tag_busy_q[t] && (!lane_used[tag_lane_q[t]] || lane_fn_q[tag_lane_q[t]] != tag_fn_q[t] ||
          lane_sqid_q[tag_lane_q[t]] != tag_sqid_q[t])) begin
        lanes_ok = 1'b0;
      end
    end
    for (int l = 0; l < int'(LANES); l++) begin
      for (int m = l + 1; m < int'(LANES); m++) begin
        if (lane_used[l] && lane_used[m] && lane_fn_q[l] == lane_fn_q[m] &&
            lane_sqid_q[l] == lane_sqid_q[m]) begin
          lanes_ok = 1'b0;
        end
      end
    end
  end

  // Lane lists. A live lane runs from its oldest issued read to its
  // youngest, each read linking to the one taken on AR right after it.
  logic list_ok;
  logic [LANES-1:0] lane_has_read;

  always_comb begin
    list_ok = 1'b1;
    lane_has_read = '0;
    for (int t = 0; t < int'(TAGS); t++) begin
      if (tag_issued_q[t]) begin
        lane_has_read[tag_lane_q[t]] = 1'b1;
      end
    end
    if (lane_has_read != lane_live_q) begin
      list_ok = 1'b0;
    end
    for (int l = 0; l < int'(LANES); l++) begin
      if (lane_live_q[l] && (!tag_issued_q[lane_head_q[l]] ||
          tag_lane_q[lane_head_q[l]] != lane_t'(l) || tag_before_q[lane_head_q[l]] != '0 ||
          !tag_issued_q[lane_tail_q[l]] || tag_lane_q[lane_tail_q[l]] != lane_t'(l))) begin
        list_ok = 1'b0;
      end
    end
    for (int t = 0; t < int'(TAGS); t++) begin
      if (!tag_issued_q[t] && tag_before_q[t] != '0) begin
        list_ok = 1'b0;
      end
      if (tag_issued_q[t]) begin
        if (tag_before_q[t][t]) begin
          list_ok = 1'b0;
        end
        for (int u = 0; u < int'(TAGS); u++) begin
          if (tag_before_q[t][u] && (!tag_issued_q[u] || tag_lane_q[u] != tag_lane_q[t] ||
              (tag_before_q[u] & ~tag_before_q[t]) != '0)) begin
            list_ok = 1'b0;
          end
          if (u != t && tag_issued_q[u] && tag_lane_q[u] == tag_lane_q[t] &&
              tag_before_q[t][u] == tag_before_q[u][t]) begin
            list_ok = 1'b0;
          end
        end
        if (tag_t'(t) == lane_tail_q[tag_lane_q[t]]) begin
          for (int u = 0; u < int'(TAGS); u++) begin
            if (u != t && tag_issued_q[u] && tag_lane_q[u] == tag_lane_q[t] &&
                !tag_before_q[t][u]) begin
              list_ok = 1'b0;
            end
          end
        end else if (!tag_issued_q[tag_next_q[t]] || tag_lane_q[tag_next_q[t]] != tag_lane_q[t] ||
            tag_before_q[tag_next_q[t]] != (tag_before_q[t] | (TAGS'(1) << t))) begin
          list_ok = 1'b0;
        end
      end
    end
  end

  // The data of a lane goes to its oldest issued read
  logic beat_oldest;

  assign beat_oldest = !r_valid_i || (tag_issued_q[beat_tag] && tag_lane_q[beat_tag] == beat_lane &&
      tag_before_q[beat_tag] == '0);

  // Reads in flight or queued share a lane exactly when they share an SQ
  logic sq_lanes_ok;

  always_comb begin
    sq_lanes_ok = 1'b1;
    for (int t = 0; t < int'(TAGS); t++) begin
      for (int u = 0; u < int'(TAGS); u++) begin
        if (tag_busy_q[t] && tag_busy_q[u] &&
            ((tag_fn_q[t] == tag_fn_q[u] && tag_sqid_q[t] == tag_sqid_q[u]) !=
            (tag_lane_q[t] == tag_lane_q[u]))) begin
          sq_lanes_ok = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (queue_ok);
      assert (tags_ok);
      assert (lanes_ok);
      assert (list_ok);
      assert (beat_oldest);
      assert (sq_lanes_ok);
    end
  end
`else
  a_queue_ok :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ok);

  a_tags_ok :
  assert property (@(posedge clk) disable iff (!rst_n) tags_ok);

  a_lanes_ok :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_ok);

  a_lane_lists :
  assert property (@(posedge clk) disable iff (!rst_n) list_ok);

  a_beat_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) beat_oldest);

  a_one_lane_per_sq :
  assert property (@(posedge clk) disable iff (!rst_n) sq_lanes_ok);

  a_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !tag_busy_q[free_tag]);

  // HEAD REPORT CHECK
  // Each entry whose last beat arrives outside a drain is reported two cycles
  // later, for the SQ its tag was granted for, at the ring index of its fetch
  // plus the entries of the fetch arrived so far.
  logic [IDX_W-1:0] tag_index_sim[TAGS];
  logic [ENTRY_W:0] tag_arrived_sim[TAGS];
  logic [1:0] expect_valid_sim;
  sx_sq_head_t expect_sim[2];
  sx_sq_head_t expect_next;

  always_comb begin
    expect_next.fn   = tag_fn_q[beat_tag];
    expect_next.sqid = tag_sqid_q[beat_tag];
    expect_next.head = tag_index_sim[beat_tag] + IDX_W'(tag_arrived_sim[beat_tag]) + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_sim <= '0;
    end else begin
      expect_valid_sim <= {
        expect_valid_sim[0] && !clear_all, r_valid_i && entry_last && !beat_drain && !clear_all
      };
      expect_sim[0] <= expect_next;
      expect_sim[1] <= expect_sim[0];
      if (r_valid_i && entry_last) begin
        tag_arrived_sim[beat_tag] <= tag_arrived_sim[beat_tag] + 1'b1;
      end
      if (accept) begin
        tag_index_sim[free_tag]   <= grant_i.index;
        tag_arrived_sim[free_tag] <= '0;
      end
    end
  end

  a_head_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_head_valid_o == expect_valid_sim[1] &&
      (!sq_head_valid_o || sq_head_o == expect_sim[1]));
`endif
  `undef SX_SQF_INVARIANTS
`endif

endmodule
