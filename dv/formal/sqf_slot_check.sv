// Slot ownership checker for sx_sqf, bound into the unit.
module sqf_slot_check
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic clk,
    input logic rst_n,

    input sx_ctl_t                      ctl_i,
    input logic                         accept,
    input sx_grant_t                    grant_i,
    input logic                         ar_valid_o,
    input logic                         ar_ready_i,
    input sx_host_ax_t                  ar_o,
    input logic                         r_valid_i,
    input sx_host_r_t                   r_i,
    input logic                         sqe_valid_o,
    input sx_sqe_beat_t                 sqe_o,
    input logic                         cpl_free_valid_i,
    input logic         [SX_SLOT_W-1:0] cpl_free_i,
    input logic         [  SX_FN_W-1:0] cpl_free_fn_i,
    input logic                         drop_valid_i,
    input logic         [SX_SLOT_W-1:0] drop_i,
    input logic         [  SX_FN_W-1:0] drop_fn_i,
    input logic                         ar_discard,
    input logic         [ SX_TAG_W-1:0] discard_tag,
    input logic         [ SX_TAG_W-1:0] issue_tag,         // tag of the read on AR
    input logic         [ SX_TAG_W-1:0] beat_tag,          // tag the unit gives the beat on R

    input logic [SX_FN-1:0][SX_SLOT_W:0] fn_held_o,
    input logic [SX_FN-1:0]              fn_active_o,
    input logic                          quiet_o,

    input logic [        CFG.fetch_tags-1:0] tag_busy_q,
    input logic [        CFG.fetch_tags-1:0] tag_queued,
    input logic [               SX_FN_W-1:0] tag_fn_q    [CFG.fetch_tags],
    input logic [              SX_TAG_W-1:0] tag_lane_q  [CFG.fetch_tags],
    input logic [$clog2(8*SX_SQE_BEATS)-1:0] tag_beat_q  [CFG.fetch_tags],
    input logic [$clog2(8*SX_SQE_BEATS)-1:0] tag_last    [CFG.fetch_tags],
    input logic [               SX_SLOT_W:0] fresh_q,
    input logic [             SX_SLOT_W-1:0] list_q      [     CFG.slots],
    input logic [             SX_SLOT_W-1:0] list_rptr_q,
    input logic [             SX_SLOT_W-1:0] list_wptr_q,
    input logic [               SX_SLOT_W:0] list_count_q
);

  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned SLOT_W = SX_SLOT_W;
  localparam int unsigned COUNT_W = SLOT_W + 5;  // holds slots plus one grant
  localparam int unsigned TAGS = CFG.fetch_tags;
  localparam int unsigned BEATS = SX_SQE_BEATS;
  localparam int unsigned BEAT_W = SX_SQE_BEAT_W;

  typedef logic [SLOT_W-1:0] slot_t;

  // SHADOW OF HANDED-OUT SLOTS
  // A slot counts as handed out from its first entry beat on sqe_o until it
  // comes back on cpl_free or drop. Reserved entries are granted but not yet
  // bound to a slot.
  logic [SLOTS-1:0] held_q;
  logic [COUNT_W-1:0] reserved_q;
  logic hand_out;
  logic entry_dropped;  // first beat of an entry in a drain, which binds no slot
  logic [COUNT_W-1:0] held_count;
  logic [SLOTS-1:0] held_next;

  // Shared state is cleared only when every function clears at once.
  logic clear_all;

  assign clear_all = &ctl_i.clear;
  assign hand_out = sqe_valid_o && sqe_o.beat == '0;
  assign entry_dropped = r_valid_i && ctl_i.drain[tag_fn_q[beat_tag]] &&
      tag_beat_q[beat_tag][BEAT_W-1:0] == '0;

  always_comb begin
    held_count = '0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      held_count = held_count + COUNT_W'(held_q[s]);
    end
  end

  always_comb begin
    held_next = held_q;
    if (cpl_free_valid_i) begin
      held_next[cpl_free_i] = 1'b0;
    end
    if (drop_valid_i) begin
      held_next[drop_i] = 1'b0;
    end
    if (hand_out) begin
      held_next[sqe_o.slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      reserved_q <= '0;
    end else if (clear_all) begin
      held_q <= '0;
      reserved_q <= '0;
    end else begin
      held_q <= held_next;
      reserved_q <= reserved_q + (accept ? COUNT_W'(grant_i.count) : '0) - COUNT_W'(hand_out) -
          COUNT_W'(entry_dropped) -
          (ar_discard ? COUNT_W'(tag_last[discard_tag] >> BEAT_W) + 1'b1 : '0);
    end
  end

  // OWNERS PER SLOT
  // Every slot must have exactly one place: not yet handed out since reset,
  // queued on the free list, on its way out on sqe_o, or handed out. The
  // free list must also hold no slot twice.
  logic [SLOTS-1:0] in_list;
  logic [SLOTS-1:0] owner_ok;
  logic list_distinct;
  logic [3:0] places;

  always_comb begin
    in_list = '0;
    list_distinct = 1'b1;
    for (int i = 0; i < int'(SLOTS); i++) begin
      if ((SLOT_W + 1)'(i) < list_count_q) begin
        in_list[list_q[list_rptr_q+slot_t'(i)]] = 1'b1;
        for (int j = i + 1; j < int'(SLOTS); j++) begin
          if ((SLOT_W + 1)'(j) < list_count_q &&
              list_q[list_rptr_q+slot_t'(i)] == list_q[list_rptr_q+slot_t'(j)]) begin
            list_distinct = 1'b0;
          end
        end
      end
    end
    for (int s = 0; s < int'(SLOTS); s++) begin
      places = {
        (SLOT_W + 1)'(s) >= fresh_q, in_list[s], held_q[s], hand_out && sqe_o.slot == slot_t'(s)
      };
      owner_ok[s] = places != 4'b0000 && (places & (places - 4'b0001)) == 4'b0000;
    end
  end

  // FUNCTION OF EACH SLOT
  // A handed-out slot belongs to the function of its entry until it comes
  // back, and the unit's count of each function must match.
  localparam int unsigned FNS = SX_FN;

  typedef logic [SX_FN_W-1:0] fn_t;

  // With one function a stray function bit is taken as function 0
  function automatic fn_t fn_of(input fn_t fn);
    return (FNS == 1) ? '0 : fn;
  endfunction

  fn_t owner_q[SLOTS];
  logic [COUNT_W-1:0] owned[FNS];
  logic held_counts_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < int'(SLOTS); s++) begin
        owner_q[s] <= '0;
      end
    end else if (hand_out) begin
      owner_q[sqe_o.slot] <= fn_of(sqe_o.fn);
    end
  end

  always_comb begin
    held_counts_match = 1'b1;
    for (int f = 0; f < int'(FNS); f++) begin
      owned[f] = COUNT_W'(hand_out && fn_of(sqe_o.fn) == fn_t'(f));
      for (int s = 0; s < int'(SLOTS); s++) begin
        owned[f] = owned[f] + COUNT_W'(held_q[s] && owner_q[s] == fn_t'(f));
      end
      if (COUNT_W'(fn_held_o[f]) != owned[f]) begin
        held_counts_match = 1'b0;
      end
    end
  end

  // ENTRIES STILL TO BIND
  // Entries of busy tags whose first beat has not arrived, plus the one on
  // its way out on sqe_o, must match the grants counted at the ports. This
  // and the tag bounds below are what the induction step needs.
  logic [COUNT_W-1:0] unbound;
  logic [TAGS-1:0] tag_ok;

  always_comb begin
    unbound = COUNT_W'(hand_out);
    for (int t = 0; t < int'(TAGS); t++) begin
      tag_ok[t] = !tag_busy_q[t] || (tag_beat_q[t] <= tag_last[t] && tag_last[t][BEAT_W-1:0] == '1);
      if (tag_busy_q[t]) begin
        unbound = unbound + COUNT_W'(tag_last[t] >> BEAT_W) + 1'b1 -
            COUNT_W'((tag_beat_q[t] + (BEATS - 1)) >> BEAT_W);
      end
    end
  end

  // FETCHES PER FUNCTION
  // A function that shows no activity has no busy fetch tag, so no entry of
  // it can still bind a slot. The induction needs every busy tag held, and
  // with several functions the unit's fetch count of each function tied to
  // the held tags: each count covers the held tags of its function and the
  // tag on its way back on tag_free_o.
  logic [FNS-1:0] fn_has_tag;
  logic quiet_has_no_fetch;
  logic fetches_ok;
  logic busy_held;

  always_comb begin
    fn_has_tag = '0;
    for (int t = 0; t < int'(TAGS); t++) begin
      if (tag_busy_q[t]) begin
        fn_has_tag[fn_of(tag_fn_q[t])] = 1'b1;
      end
    end
  end

  assign quiet_has_no_fetch = (fn_has_tag & ~fn_active_o) == '0;
  assign busy_held = (tag_busy_q & ~sx_sqf.tag_held_q) == '0;

  if (FNS == 1) begin : g_one_fn
    assign fetches_ok = busy_held;
  end else begin : g_fetches
    localparam int unsigned HELD_W = SX_TAG_W + 2;

    logic [HELD_W-1:0] held_tags[FNS];

    always_comb begin
      for (int f = 0; f < int'(FNS); f++) begin
        held_tags[f] = (sx_sqf.tag_free_o[0] && sx_sqf.free_fn_q == fn_t'(f)) ? HELD_W'(1) : '0;
      end
      fetches_ok = busy_held;
      for (int t = 0; t < int'(TAGS); t++) begin
        if (sx_sqf.tag_held_q[t]) begin
          held_tags[tag_fn_q[t]] = held_tags[tag_fn_q[t]] + 1'b1;
        end
      end
      for (int f = 0; f < int'(FNS); f++) begin
        if (HELD_W'(sx_sqf.g_fn_fetches.fn_fetches_q[f]) != held_tags[f]) begin
          fetches_ok = 1'b0;
        end
      end
    end
  end

  // ISSUED READS
  // A tag's read is issued once it is taken on AR, and stays so until the
  // last beat of the fetch. A read discarded in a drain is never issued.
  logic [TAGS-1:0] issued_q;
  logic ar_taken;
  logic [SX_TAG_W-1:0] r_lane;
  logic [TAGS-1:0] lane_issued;

  assign ar_taken = ar_valid_o && ar_ready_i;
  assign r_lane   = SX_TAG_W'(r_i.id - SX_ID_SQE);

  always_comb begin
    for (int t = 0; t < int'(TAGS); t++) begin
      lane_issued[t] = issued_q[t] && tag_lane_q[t] == r_lane;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else if (clear_all) begin
      issued_q <= '0;
    end else begin
      if (r_valid_i && tag_beat_q[beat_tag] == tag_last[beat_tag]) begin
        issued_q[beat_tag] <= 1'b0;
      end
      if (ar_taken) begin
        issued_q[issue_tag] <= 1'b1;
      end
    end
  end

  // A busy tag has its read either still in the AR FIFO or issued, never
  // both, and a free tag has neither.
  logic tags_tracked;

  assign tags_tracked = ((tag_queued | issued_q) == tag_busy_q) && ((tag_queued & issued_q) == '0);

  // ENVIRONMENT
  logic grant_in_budget;
  logic returns_held;
  logic returns_by_owner;
  logic clear_at_rest;
  logic beat_for_issued_read;
  logic beat_to_issued_tag;

  assign grant_in_budget = !accept || (grant_i.count >= 4'd1 && grant_i.count <= 4'd8 &&
      reserved_q + held_count + COUNT_W'(grant_i.count) <= COUNT_W'(SLOTS));
  assign returns_held = (!cpl_free_valid_i || held_q[cpl_free_i]) &&
      (!drop_valid_i || held_q[drop_i]) &&
      !(cpl_free_valid_i && drop_valid_i && cpl_free_i == drop_i);
  assign returns_by_owner = FNS == 1 ||
      ((!cpl_free_valid_i || cpl_free_fn_i == owner_q[cpl_free_i]) &&
       (!drop_valid_i || drop_fn_i == owner_q[drop_i]));
  assign clear_at_rest = !clear_all || (held_q == '0 && reserved_q == '0 && quiet_o);
  // AXI sends read data of an ID only after an address handshake on it
  assign beat_for_issued_read = !r_valid_i ||
      (r_i.id >= SX_ID_SQE && 32'(r_i.id - SX_ID_SQE) < CFG.fetch_tags && lane_issued != '0);
  assign beat_to_issued_tag = !r_valid_i || lane_issued[beat_tag];

  // PROPERTIES
  logic every_slot_one_owner;
  logic handed_out_once;
  logic list_within_slots;

  assign every_slot_one_owner = (owner_ok == '1) && list_distinct;
  assign handed_out_once = !hand_out || !held_q[sqe_o.slot];
  assign list_within_slots = fresh_q <= (SLOT_W + 1)'(SLOTS) &&
      list_count_q <= (SLOT_W + 1)'(SLOTS) &&
      list_wptr_q == list_rptr_q + slot_t'(list_count_q);

  logic reserved_matches_tags;

  assign reserved_matches_tags = tag_ok == '1 && reserved_q == unbound &&
      reserved_q + held_count <= COUNT_W'(SLOTS);

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // In the drain harness sx_ctl drives the clear, so its timing is a
  // property there rather than a rule on the environment.
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
`ifdef SQF_DRAIN
    if (rst_n) begin
      assert (clear_at_rest);
    end
`else
    assume (clear_at_rest);
`endif
    assume (grant_in_budget);
    assume (returns_held);
    assume (returns_by_owner);
    assume (beat_for_issued_read);
    if (rst_n) begin
      assert (every_slot_one_owner);
      assert (handed_out_once);
      assert (list_within_slots);
      assert (reserved_matches_tags);
      assert (tags_tracked);
      assert (beat_to_issued_tag);
      assert (held_counts_match);
      assert (quiet_has_no_fetch);
      assert (fetches_ok);
      cover (held_count == COUNT_W'(SLOTS));
      cover (hand_out && fresh_q == (SLOT_W + 1)'(SLOTS));
    end
  end
`else
  // Simulation runs the environment rules as checks on the testbench.
  e_grant_in_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> grant_i.count >= 4'd1 && grant_i.count <= 4'd8 &&
      reserved_q + held_count + COUNT_W'(grant_i.count) <= COUNT_W'(SLOTS));

  e_cpl_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_free_valid_i |-> held_q[cpl_free_i]);

  e_drop_held :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid_i |-> held_q[drop_i]);

  e_returns_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_free_valid_i && drop_valid_i |-> cpl_free_i != drop_i);

  e_cpl_free_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_free_valid_i && FNS > 1 |-> cpl_free_fn_i == owner_q[cpl_free_i]);

  e_drop_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid_i && FNS > 1 |-> drop_fn_i == owner_q[drop_i]);

  e_clear_at_rest :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_all |-> held_q == '0 && reserved_q == '0 && quiet_o);

  e_beat_for_issued_read :
  assert property (@(posedge clk) disable iff (!rst_n) beat_for_issued_read);

  a_beat_to_issued_tag :
  assert property (@(posedge clk) disable iff (!rst_n) beat_to_issued_tag);

  a_every_slot_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) every_slot_one_owner);

  a_handed_out_once :
  assert property (@(posedge clk) disable iff (!rst_n) hand_out |-> !held_q[sqe_o.slot]);

  a_held_after_hand_out :
  assert property (@(posedge clk) disable iff (!rst_n) hand_out |=> held_q[$past(sqe_o.slot)]);

  a_list_within_slots :
  assert property (@(posedge clk) disable iff (!rst_n) list_within_slots);

  c_all_slots_held :
  cover property (@(posedge clk) disable iff (!rst_n) held_count == COUNT_W'(SLOTS));

  c_reused_slot :
  cover property (@(posedge clk) disable iff (!rst_n) hand_out && fresh_q == (SLOT_W + 1)'(SLOTS));

  a_tags_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) tags_tracked);

  a_reserved_matches_tags :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_matches_tags);

  for (genvar f = 0; f < int'(FNS); f++) begin : g_quiet
    a_quiet_has_no_fetch :
    assert property (@(posedge clk) disable iff (!rst_n) !fn_active_o[f] |-> !fn_has_tag[f]);

    a_held_count :
    assert property (@(posedge clk) disable iff (!rst_n) COUNT_W'(fn_held_o[f]) == owned[f]);
  end

  a_fetches_ok :
  assert property (@(posedge clk) disable iff (!rst_n) fetches_ok);
`endif

endmodule

bind sx_sqf sqf_slot_check #(
    .CFG(CFG)
) u_slot_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctl_i           (ctl_i),
    .accept          (accept),
    .grant_i         (grant_i),
    .ar_valid_o      (ar_valid_o),
    .ar_ready_i      (ar_ready_i),
    .ar_o            (ar_o),
    .r_valid_i       (r_valid_i),
    .r_i             (r_i),
    .sqe_valid_o     (sqe_valid_o),
    .sqe_o           (sqe_o),
    .cpl_free_valid_i(cpl_free_valid_i),
    .cpl_free_i      (cpl_free_i),
    .cpl_free_fn_i   (cpl_free_fn_i),
    .drop_valid_i    (u_slots.push_drop),
    .drop_i          (u_slots.drop_slot),
    .drop_fn_i       (drop_valid_i ? drop_fn_i : release_fn_i),
    .ar_discard      (ar_discard),
    .discard_tag     (discard_tag),
    .issue_tag       (queued_tag_q[0]),
    .beat_tag        (beat_tag),
    .fn_held_o       (fn_held_o),
    .fn_active_o     (fn_active_o),
    .quiet_o         (quiet_o),
    .tag_busy_q      (tag_busy_q),
    .tag_queued      (tag_queued),
    .tag_fn_q        (tag_fn_q),
    .tag_lane_q      (tag_lane_q),
    .tag_beat_q      (tag_beat_q),
    .tag_last        (tag_last),
    .fresh_q         (u_slots.fresh_q),
    .list_q          (u_slots.list_q),
    .list_rptr_q     (u_slots.list_rptr_q),
    .list_wptr_q     (u_slots.list_wptr_q),
    .list_count_q    (u_slots.list_count_q)
);
