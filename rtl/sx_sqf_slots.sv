// Free command-slot list and the slot accounting for Delete I/O SQ.
module sx_sqf_slots
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic clk,
    input logic rst_n,
    input logic clear_i,

    // hand-out at the first beat of an entry
    input  logic                 pop_i,
    input  logic                 pop_io_i,  // the entry belongs to an I/O SQ
    input  logic [  SX_FN_W-1:0] pop_fn_i,
    output logic [SX_SLOT_W-1:0] head_o,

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

    // slot accounting
    output logic [SX_SLOT_W:0]              free_slots_o,
    output logic [  SX_FN-1:0][SX_SLOT_W:0] fn_held_o,
    input  logic                            mark_i,        // snapshot the I/O slots in use
    output logic                            marked_busy_o  // a snapshot slot is still in use
);

  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned SLOT_W = SX_SLOT_W;
  localparam logic [SLOT_W:0] SLOTS_ALL = (SLOT_W + 1)'(SLOTS);
  localparam int unsigned WORDS = SLOTS / 2;
  localparam int unsigned WORD_W = 2 * SLOT_W;
  localparam int unsigned WINDOW = (SLOTS < 8) ? SLOTS : 8;
  localparam int unsigned WINDOW_W = $clog2(WINDOW);

  localparam int unsigned LIST_RAM_W = sx_ram_width(WORD_W, WORDS);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SLOT_W-2:0] word_t;
  typedef logic [WINDOW_W-1:0] window_t;

  // FREE SLOT LIST
  // Slots never handed out since reset come from a counter, so no reset
  // sweep fills the list. Returned slots queue behind them.
  logic  [  SLOT_W:0] fresh_q;
  slot_t              list_wptr_q;
  slot_t              list_rptr_q;
  logic  [  SLOT_W:0] list_count_q;
  slot_t              window_slot_q  [WINDOW];  // head entries by index
  logic  [WINDOW-1:0] window_valid_q;
  logic               pop_fresh;

  assign pop_fresh = (fresh_q != SLOTS_ALL);
  assign head_o = pop_fresh ? fresh_q[SLOT_W-1:0] : window_slot_q[window_t'(list_rptr_q)];

  // FREE SLOT LIST UPDATE
  logic push_cpl;
  logic push_drop;
  logic [1:0] push_count;
  slot_t drop_wptr;

  slot_t drop_slot;

  // Released admin slots share the drop push, which is free in most cycles.
  assign release_ready_o = !drop_valid_i;
  assign push_cpl = cpl_free_valid_i;
  assign push_drop = drop_valid_i || release_valid_i;
  assign drop_slot = drop_valid_i ? drop_i : release_i;
  assign push_count = 2'(push_cpl) + 2'(push_drop);
  assign drop_wptr = push_cpl ? list_wptr_q + 1'b1 : list_wptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
      list_wptr_q <= '0;
      list_rptr_q <= '0;
      list_count_q <= '0;
    end else if (clear_i) begin
      fresh_q <= '0;
      list_wptr_q <= '0;
      list_rptr_q <= '0;
      list_count_q <= '0;
    end else begin
      if (pop_i && pop_fresh) begin
        fresh_q <= fresh_q + 1'b1;
      end
      if (pop_i && !pop_fresh) begin
        list_rptr_q <= list_rptr_q + 1'b1;
      end
      list_wptr_q <= list_wptr_q + slot_t'(push_count);
      list_count_q <= list_count_q + (SLOT_W + 1)'(push_count) - (SLOT_W + 1)'(pop_i && !pop_fresh);
    end
  end

  // Copy of the list in index order for the assertions and the slot
  // ownership checker. It has no loads in the design, so synthesis drops it.
  slot_t list_q[SLOTS];

  always_ff @(posedge clk) begin
    if (push_cpl) begin
      list_q[list_wptr_q] <= cpl_free_i;
    end
    if (push_drop) begin
      list_q[drop_wptr] <= drop_slot;
    end
  end

  // LIST RAM WRITE
  // The list RAM holds two slots per word at fixed places (word = index / 2)
  // and has one write port. Each cycle writes the word of the oldest unwritten
  // entry, and a second push that starts the next word waits one cycle in
  // the pending register.
  logic pend_valid_q;
  slot_t pend_slot_q;
  slot_t write_first;
  slot_t entry[3];
  logic [1:0] entries;
  logic list_we;
  word_t list_waddr;
  logic [WORD_W-1:0] list_wdata;
  logic [WORD_W-1:0] list_wmask;
  logic pend_next;
  slot_t pend_slot_next;

  always_comb begin
    entry[0] = push_cpl ? cpl_free_i : drop_slot;
    entry[1] = drop_slot;
    entry[2] = drop_slot;
    if (pend_valid_q) begin
      entry[0] = pend_slot_q;
      entry[1] = push_cpl ? cpl_free_i : drop_slot;
    end
    entries = 2'(pend_valid_q) + push_count;
    write_first = list_wptr_q - slot_t'(pend_valid_q);

    list_we = (entries != '0);
    list_waddr = write_first[SLOT_W-1:1];
    list_wdata = {entry[0], entry[0]};
    list_wmask = '0;
    pend_next = 1'b0;
    pend_slot_next = entry[1];
    if (!write_first[0]) begin
      list_wdata = {entry[1], entry[0]};
      list_wmask[SLOT_W-1:0] = '1;
      list_wmask[WORD_W-1:SLOT_W] = {SLOT_W{entries >= 2'd2}};
      pend_next = (entries == 2'd3);
      pend_slot_next = entry[2];
    end else begin
      list_wmask[WORD_W-1:SLOT_W] = '1;
      pend_next = (entries == 2'd2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
    end else if (clear_i) begin
      pend_valid_q <= 1'b0;
    end else begin
      pend_valid_q <= pend_next;
    end
  end

  always_ff @(posedge clk) begin
    if (pend_next) begin
      pend_slot_q <= pend_slot_next;
    end
  end

  logic list_re;
  word_t list_raddr;
  logic [WORD_W-1:0] list_rdata;
  logic [LIST_RAM_W-1:0] list_rdata_wide;

  sx_ram_1r1w #(
      .WIDTH(LIST_RAM_W),
      .DEPTH(WORDS)
  ) u_list (
      .clk    (clk),
      .we_i   (list_we),
      .waddr_i(list_waddr),
      .wdata_i(LIST_RAM_W'(list_wdata)),
      .wmask_i(LIST_RAM_W'(list_wmask)),
      .re_i   (list_re),
      .raddr_i(list_raddr),
      .rdata_o(list_rdata_wide)
  );

  assign list_rdata = list_rdata_wide[WORD_W-1:0];

  // HEAD WINDOW
  // Flops hold the list entries from the read pointer on, at index modulo
  // WINDOW. A push that lands inside the window is written here at once, so
  // it can be popped the next cycle. Entries beyond it are read from the RAM
  // oldest first, one word per cycle, and an entry enters the window at least
  // WINDOW - 1 pops before it is needed.
  logic [SLOT_W:0] written;
  logic read_valid_q;
  word_t read_word_q;
  logic [1:0] read_halves_q;
  logic [1:0] read_halves;
  logic read_found;
  word_t read_word;
  slot_t window_base;  // read pointer after this cycle's pop

  function automatic logic in_window(input slot_t index, input slot_t base);
    return ((SLOT_W + 1)'(slot_t'(index - base)) < (SLOT_W + 1)'(WINDOW));
  endfunction

  function automatic logic in_written(input slot_t index);
    return ((SLOT_W + 1)'(slot_t'(index - list_rptr_q)) < written);
  endfunction

  assign written = list_count_q - (SLOT_W + 1)'(pend_valid_q);
  assign window_base = list_rptr_q + slot_t'(pop_i && !pop_fresh);

  always_comb begin
    read_found = 1'b0;
    read_word  = word_t'(list_rptr_q >> 1);
    for (int k = int'(WINDOW) - 1; k >= 0; k--) begin
      if (!window_valid_q[window_t'(list_rptr_q + slot_t'(k))] &&
          (SLOT_W + 1)'(k) < written &&
          !(read_valid_q && read_word_q == word_t'((list_rptr_q + slot_t'(k)) >> 1))) begin
        read_found = 1'b1;
        read_word  = word_t'((list_rptr_q + slot_t'(k)) >> 1);
      end
    end
    read_halves[0] = in_written({read_word, 1'b0});
    read_halves[1] = in_written({read_word, 1'b1});
  end

  // A half is taken only if it was written before the read and is still
  // missing from the window.
  logic [1:0] capture;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      capture[h] = read_valid_q && read_halves_q[h] && in_window({read_word_q, h[0]}, list_rptr_q)
          && !window_valid_q[window_t'({read_word_q, h[0]})];
    end
  end

  assign list_re = read_found && !clear_i;
  assign list_raddr = read_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= list_re;
    end
  end

  always_ff @(posedge clk) begin
    if (list_re) begin
      read_word_q   <= list_raddr;
      read_halves_q <= read_halves;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_q <= '0;
    end else if (clear_i) begin
      window_valid_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (capture[h]) begin
          window_valid_q[window_t'({read_word_q, h[0]})] <= 1'b1;
        end
      end

      // The pop clears its place first, because a push one window ahead of
      // the old head lands in the same place.
      if (pop_i && !pop_fresh) begin
        window_valid_q[window_t'(list_rptr_q)] <= 1'b0;
      end

      if (push_cpl && in_window(list_wptr_q, window_base)) begin
        window_valid_q[window_t'(list_wptr_q)] <= 1'b1;
      end
      if (push_drop && in_window(drop_wptr, window_base)) begin
        window_valid_q[window_t'(drop_wptr)] <= 1'b1;
      end
    end
  end

  // Window entries are read only under their valid bits
  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      if (capture[h]) begin
        window_slot_q[window_t'({read_word_q, h[0]})] <= list_rdata[h*SLOT_W+:SLOT_W];
      end
    end
    if (push_cpl && in_window(list_wptr_q, window_base)) begin
      window_slot_q[window_t'(list_wptr_q)] <= cpl_free_i;
    end
    if (push_drop && in_window(drop_wptr, window_base)) begin
      window_slot_q[window_t'(drop_wptr)] <= drop_slot;
    end
  end

  // SLOT ACCOUNTING
  // A Delete I/O SQ snapshots the I/O slots in use once the SQ has no fetch
  // left, and completes when every one of them is free again. Admin slots are
  // left out, because parked commands may never complete.
  localparam int unsigned FNS = SX_FN;

  assign free_slots_o = SLOTS_ALL - fresh_q + list_count_q;

  logic [SLOTS-1:0] io_busy_q;
  logic [SLOTS-1:0] marked_q;
  logic [SLOTS-1:0] freed;
  logic [SLOTS-1:0] bound;
  logic [SLOTS-1:0] busy_kept;  // in use and not freed in this cycle

  // One-hot slot select, built from two partial decodes so the 256 enables
  // of each select share their gates
  localparam int unsigned LOW_W = SLOT_W / 2;
  localparam int unsigned HIGH_W = SLOT_W - LOW_W;

  function automatic logic [SLOTS-1:0] slot_decode(input slot_t slot, input logic enable);
    logic [2**LOW_W-1:0] low;
    logic [2**HIGH_W-1:0] high;
    logic [SLOTS-1:0] result;
    for (int i = 0; i < 2 ** LOW_W; i++) begin
      low[i] = (slot[LOW_W-1:0] == LOW_W'(i));
    end
    for (int i = 0; i < 2 ** HIGH_W; i++) begin
      high[i] = enable && (slot[SLOT_W-1:LOW_W] == HIGH_W'(i));
    end
    for (int s = 0; s < int'(SLOTS); s++) begin
      result[s] = high[s>>LOW_W] && low[s%(2**LOW_W)];
    end
    return result;
  endfunction

  assign freed = slot_decode(cpl_free_i, push_cpl) | slot_decode(drop_slot, push_drop);
  assign bound = slot_decode(head_o, pop_i && pop_io_i && !clear_i);
  assign busy_kept = io_busy_q & ~freed;

  // A clear comes only with every slot free, when both sets are empty
  // already, so they take no clear. Marked slots are a subset of the busy
  // ones, so the marks kept are the busy slots kept that were marked.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_busy_q <= '0;
      marked_q  <= '0;
    end else begin
      io_busy_q <= busy_kept | bound;
      marked_q  <= busy_kept & (marked_q | {SLOTS{mark_i}});
    end
  end

  assign marked_busy_o = |marked_q;

  // SLOTS HELD PER FUNCTION
  // A slot counts for its function from the pop to the cycle it is pushed
  // back, the same span in which it is missing from free_slots_o. With one
  // function that is the whole difference.

  typedef logic [SX_FN_W-1:0] fn_t;

  if (FNS == 1) begin : g_one_fn
    assign fn_held_o[0] = SLOTS_ALL - free_slots_o;

    logic unused_fn;
    assign unused_fn = ^{pop_fn_i, cpl_free_fn_i, drop_fn_i, release_fn_i};
  end else begin : g_fn_held
    logic [FNS-1:0][SLOT_W:0] fn_held_q;
    fn_t push_drop_fn;

    assign push_drop_fn = drop_valid_i ? drop_fn_i : release_fn_i;

    // Change of each count in a cycle, -2 to +1, so each count takes a
    // single adder.
    logic [FNS-1:0][1:0] held_delta;

    always_comb begin
      for (int f = 0; f < int'(FNS); f++) begin
        held_delta[f] = 2'(pop_i && pop_fn_i == fn_t'(f)) -
            2'(push_cpl && cpl_free_fn_i == fn_t'(f)) - 2'(push_drop && push_drop_fn == fn_t'(f));
      end
    end

    // A clear comes only with every slot free, when every count is zero
    // already, so the counts take no clear.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fn_held_q <= '0;
      end else begin
        for (int f = 0; f < int'(FNS); f++) begin
          fn_held_q[f] <= fn_held_q[f] + {{(SLOT_W - 1) {held_delta[f][1]}}, held_delta[f]};
        end
      end
    end

    assign fn_held_o = fn_held_q;

`ifndef SYNTHESIS
    logic [SLOT_W+3:0] held_sum;

    always_comb begin
      held_sum = '0;
      for (int f = 0; f < int'(FNS); f++) begin
        held_sum = held_sum + (SLOT_W + 4)'(fn_held_q[f]);
      end
    end

    a_held_zero_at_clear :
    assert property (@(posedge clk) disable iff (!rst_n) clear_i |-> fn_held_q == '0);

    a_held_sum :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_sum == (SLOT_W + 4)'(SLOTS_ALL - free_slots_o));

    // A slot comes back under the function it was bound for
    fn_t slot_fn_sim[SLOTS];

    always_ff @(posedge clk) begin
      if (pop_i) begin
        slot_fn_sim[head_o] <= pop_fn_i;
      end
    end

    a_cpl_fn :
    assert property (@(posedge clk) disable iff (!rst_n)
        push_cpl |-> cpl_free_fn_i == slot_fn_sim[cpl_free_i]);

    a_drop_fn :
    assert property (@(posedge clk) disable iff (!rst_n)
        push_drop |-> push_drop_fn == slot_fn_sim[drop_slot]);
`endif
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_o <= '0;
    end else begin
      slot_free_o <= push_count;
    end
  end

  logic unused_rdata;
  assign unused_rdata = ^list_rdata_wide;

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (SLOTS >= 4 && SLOTS == 2 ** SLOT_W)
    else $fatal(1, "sx_sqf_slots: the slot count must be a power of two of at least 4");
  end

  // Simulation bitmap of the slots on the free list
  logic [SLOTS-1:0] slot_free_sim;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_sim <= '1;
    end else if (clear_i) begin
      slot_free_sim <= '1;
    end else begin
      if (pop_i) begin
        slot_free_sim[head_o] <= 1'b0;
      end
      if (push_cpl) begin
        slot_free_sim[cpl_free_i] <= 1'b1;
      end
      if (push_drop) begin
        slot_free_sim[drop_slot] <= 1'b1;
      end
    end
  end

  a_pop_from_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> pop_fresh || list_count_q != '0);

  a_window_head_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_i && !pop_fresh |-> window_valid_q[window_t'(list_rptr_q)]);

  a_window_head_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_i && !pop_fresh |-> head_o == list_q[list_rptr_q]);

  a_popped_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> slot_free_sim[head_o]);

  a_cpl_push_once :
  assert property (@(posedge clk) disable iff (!rst_n) push_cpl |-> !slot_free_sim[cpl_free_i]);

  a_drop_push_once :
  assert property (@(posedge clk) disable iff (!rst_n) push_drop |-> !slot_free_sim[drop_slot]);

  a_pushes_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_cpl && push_drop |-> cpl_free_i != drop_slot);

  a_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (SLOT_W + 2)'(list_count_q) + (SLOT_W + 2)'(SLOTS_ALL - fresh_q) <= (SLOT_W + 2)'(SLOTS));

  a_marked_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) (marked_q & ~io_busy_q) == '0);

  a_busy_zero_at_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear_i |-> io_busy_q == '0);

  a_io_busy_not_free :
  assert property (@(posedge clk) disable iff (!rst_n) (io_busy_q & slot_free_sim) == '0);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid_i && !release_ready_o |=> release_valid_i);
`endif

  // INDUCTION INVARIANTS
  // These hold in every reachable state and make the slot ownership proof
  // inductive. They are built for the proof and for simulation.
`ifdef FORMAL
  `define SX_SQF_SLOTS_INVARIANTS
`elsif SYNTHESIS
`else
  `define SX_SQF_SLOTS_INVARIANTS
`endif

`ifdef SX_SQF_SLOTS_INVARIANTS
  logic window_ok;
  logic window_holds_list;

  // A valid window place inside the list holds that entry. With a window as
  // large as the slot count every push lands in it, so every entry is there.
  slot_t window_offset[WINDOW];

  always_comb begin
    window_ok = 1'b1;
    window_holds_list = 1'b1;
    for (int w = 0; w < int'(WINDOW); w++) begin
      window_offset[w] = slot_t'(window_t'(window_t'(w) - window_t'(list_rptr_q)));
      if (window_valid_q[w] && (SLOT_W + 1)'(window_offset[w]) < list_count_q &&
          window_slot_q[w] != list_q[list_rptr_q+window_offset[w]]) begin
        window_ok = 1'b0;
      end
      if (WINDOW == SLOTS && (SLOT_W + 1)'(window_offset[w]) < list_count_q &&
          !window_valid_q[w]) begin
        window_holds_list = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (window_ok);
      assert (window_holds_list);
    end
  end
`else
  a_window_ok :
  assert property (@(posedge clk) disable iff (!rst_n) window_ok);

  a_window_holds_list :
  assert property (@(posedge clk) disable iff (!rst_n) window_holds_list);
`endif
  `undef SX_SQF_SLOTS_INVARIANTS
`endif

endmodule
