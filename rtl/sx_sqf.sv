// Batched SQE fetch with out-of-order returns, slot binding and in-order head retirement.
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
    output logic        tag_free_o,
    output logic        sq_head_valid_o,
    output sx_sq_head_t sq_head_o,

    // slots coming back
    input  logic                 cpl_free_valid_i,
    input  logic [SX_SLOT_W-1:0] cpl_free_i,
    input  logic                 drop_valid_i,
    input  logic [SX_SLOT_W-1:0] drop_i,
    input  logic                 release_valid_i,  // admin slots firmware gave up
    output logic                 release_ready_o,
    input  logic [SX_SLOT_W-1:0] release_i,
    output logic [          1:0] slot_free_o,

    // slot accounting
    output logic [SX_SLOT_W:0] free_slots_o,
    input  logic               mark_i,            // snapshot the I/O slots in use
    output logic               marked_busy_o,     // a snapshot slot is still in use
    output logic               del_fetch_busy_o,  // a fetch of the deleting SQ is out
    output logic               quiet_o,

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
  localparam int unsigned ORDER_DEPTH = 2 * TAGS;
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH);
  localparam int unsigned IDX_W = SX_QIDX_W;
  localparam int unsigned QID_W = SX_QID_W;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(SX_DW / 8));
  localparam logic [SLOT_W:0] SLOTS_ALL = (SLOT_W + 1)'(SLOTS);
  localparam logic [ORDER_W:0] ORDER_FULL = (ORDER_W + 1)'(ORDER_DEPTH);
  localparam int unsigned WORDS = SLOTS / 2;
  localparam int unsigned WORD_W = 2 * SLOT_W;
  localparam int unsigned WINDOW = (SLOTS < 8) ? SLOTS : 8;
  localparam int unsigned WINDOW_W = $clog2(WINDOW);

  // A table of 128 to 1,023 bits is grown to 32 entries and 1,024 bits, the
  // size from which the RAM wrappers place a macro. One fakeregfile_32x46
  // costs less than the flops and their read mux.
  function automatic int unsigned ram_depth(input int unsigned width, input int unsigned depth);
    if (width * depth >= 128 && width * depth < 1024 && depth < 32) begin
      return 32;
    end
    return depth;
  endfunction

  function automatic int unsigned ram_width(input int unsigned width, input int unsigned depth);
    if (width * depth >= 128 && width * depth < 1024) begin
      return (width * ram_depth(width, depth) >= 1024) ? width : 1024 / ram_depth(width, depth);
    end
    return width;
  endfunction

  localparam int unsigned LIST_RAM_W = ram_width(WORD_W, WORDS);

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [FETCH_BEAT_W-1:0] fetch_beat_t;
  typedef logic [ORDER_W-1:0] order_t;
  typedef logic [SLOT_W-2:0] word_t;
  typedef logic [WINDOW_W-1:0] window_t;

  // TAG STATE
  logic        [       TAGS-1:0] tag_busy_q;
  logic        [      QID_W-1:0] tag_sqid_q     [       TAGS];
  fetch_beat_t                   tag_beat_q     [       TAGS];  // next beat of the fetch
  logic        [            2:0] tag_entries_q  [       TAGS];  // entries of the fetch less one
  fetch_beat_t                   tag_last       [       TAGS];
  slot_t                         tag_slot_q     [       TAGS];  // slot of the entry in progress
  logic        [       TAGS-1:0] tag_error_q;
  order_t                        tag_order_q    [       TAGS];

  // GRANT ORDER QUEUE
  // Entries hold the head each fetch retires to, in a RAM. A tag returns as
  // soon as its last beat is in, so the queue is twice the tag count and
  // grants wait only if one slow fetch holds back that many younger ones.
  logic        [ORDER_DEPTH-1:0] order_done_q;
  order_t                        order_wptr_q;
  order_t                        order_rptr_q;
  logic        [      ORDER_W:0] order_count_q;

  // FREE SLOT LIST
  // Slots never handed out since reset come from a counter, so no reset
  // sweep fills the list. Returned slots queue behind them.
  logic        [       SLOT_W:0] fresh_q;
  slot_t                         list_wptr_q;
  slot_t                         list_rptr_q;
  logic        [       SLOT_W:0] list_count_q;
  slot_t                         window_slot_q  [     WINDOW];  // head entries by index
  logic        [     WINDOW-1:0] window_valid_q;

  always_comb begin
    for (int t = 0; t < int'(TAGS); t++) begin
      tag_last[t] = {tag_entries_q[t], {BEAT_W{1'b1}}};
    end
  end

  // TAG ALLOCATION
  tag_t                          free_tag;
  logic                          tag_available;
  logic                          ar_in_ready;
  logic                          accept;

  always_comb begin
    free_tag = '0;
    for (int t = int'(TAGS) - 1; t >= 0; t--) begin
      if (!tag_busy_q[t]) begin
        free_tag = tag_t'(t);
      end
    end
  end

  assign tag_available = !(&tag_busy_q);
  assign grant_ready_o = tag_available && ar_in_ready && (order_count_q != ORDER_FULL) &&
      !ctl_i.clear;
  assign accept = grant_valid_i && grant_ready_o;

  // READ REQUEST
  // A drain discards reads not yet issued, even with bus master enable low.
  // Their tags come back at once and their order entries count as done.
  sx_host_ax_t ar_new;
  logic ar_out_valid;
  logic [1:0] ar_count;
  logic ar_discard;
  tag_t discard_tag;

  assign ar_discard = ar_out_valid && ctl_i.drain;
  assign discard_tag = tag_t'(ar_o.id - SX_ID_SQE);

  always_comb begin
    ar_new = '0;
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
      .flush_i    (ctl_i.clear),
      .in_valid_i (accept),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_new),
      .out_valid_o(ar_out_valid),
      .out_ready_i(ar_ready_i || ctl_i.drain),
      .out_data_o (ar_o),
      .count_o    (ar_count)
  );

  assign ar_valid_o = ar_out_valid && !ctl_i.drain;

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
  logic pop_fresh;
  logic beat_keep;
  logic [TAGS-1:0] tag_bound_q;  // entry in progress holds a slot

  assign beat_tag = tag_t'(r_i.id - SX_ID_SQE);
  assign beat_number = tag_beat_q[beat_tag];
  assign entry_first = (beat_number[BEAT_W-1:0] == '0);
  assign fetch_last = (beat_number == tag_last[beat_tag]);
  assign beat_error = (r_i.resp != RESP_OKAY);
  assign first_error = r_valid_i && beat_error && !tag_error_q[beat_tag];

  assign pop_fresh = (fresh_q != SLOTS_ALL);
  assign free_head = pop_fresh ? fresh_q[SLOT_W-1:0] : window_slot_q[window_t'(list_rptr_q)];
  assign beat_slot = entry_first ? free_head : tag_slot_q[beat_tag];
  // During a drain an entry that has not started gets no slot and is not
  // forwarded. One already holding a slot goes on, and sx_cmd drops it.
  assign beat_keep = entry_first ? !ctl_i.drain : tag_bound_q[beat_tag];
  assign slot_pop = r_valid_i && entry_first && !ctl_i.drain;

  // TAG TABLE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q  <= '0;
      tag_error_q <= '0;
      tag_bound_q <= '0;
      for (int t = 0; t < int'(TAGS); t++) begin
        tag_sqid_q[t]  <= '0;
        tag_beat_q[t]  <= '0;
        tag_entries_q[t] <= '0;
        tag_slot_q[t]  <= '0;
        tag_order_q[t] <= '0;
      end
    end else if (ctl_i.clear) begin
      tag_busy_q  <= '0;
      tag_error_q <= '0;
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

      // A tag returned this cycle is still busy in the flops, so the
      // allocation never picks it.
      if (accept) begin
        tag_busy_q[free_tag]  <= 1'b1;
        tag_error_q[free_tag] <= 1'b0;
        tag_sqid_q[free_tag]  <= grant_i.sqid;
        tag_beat_q[free_tag]  <= '0;
        tag_entries_q[free_tag] <= 3'(grant_i.count - 1'b1);
        tag_order_q[free_tag] <= order_wptr_q;
      end
    end
  end

  // HEAD RETIREMENT
  logic retire;
  logic [ORDER_W:0] order_count_next;

  assign retire = (order_count_q != '0) && order_done_q[order_rptr_q];
  assign order_count_next = order_count_q + (ORDER_W + 1)'(accept) - (ORDER_W + 1)'(retire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_done_q  <= '0;
      order_wptr_q  <= '0;
      order_rptr_q  <= '0;
      order_count_q <= '0;
    end else if (ctl_i.clear) begin
      order_done_q  <= '0;
      order_wptr_q  <= '0;
      order_rptr_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (r_valid_i && fetch_last) begin
        order_done_q[tag_order_q[beat_tag]] <= 1'b1;
      end
      if (ar_discard) begin
        order_done_q[tag_order_q[discard_tag]] <= 1'b1;
      end

      if (retire) begin
        order_done_q[order_rptr_q] <= 1'b0;
        order_rptr_q <= order_rptr_q + 1'b1;
      end

      // sx_arb turns a head equal to the ring size into 0, because it owns
      // the size.
      if (accept) begin
        order_done_q[order_wptr_q] <= 1'b0;
        order_wptr_q <= order_wptr_q + 1'b1;
      end

      order_count_q <= order_count_next;
    end
  end

  // ORDER RAM
  // Written at the grant and read at the retire, whose registered word is
  // sq_head_o. The two meet on one entry only with the queue empty or full,
  // when the other cannot happen.
  localparam int unsigned ORDER_ENTRY_W = QID_W + IDX_W;
  localparam int unsigned ORDER_RAM_W = ram_width(ORDER_ENTRY_W, ORDER_DEPTH);
  localparam int unsigned ORDER_RAM_DEPTH = ram_depth(ORDER_ENTRY_W, ORDER_DEPTH);
  localparam int unsigned ORDER_ADDR_W = $clog2(ORDER_RAM_DEPTH);

  sx_sq_head_t order_wdata;
  logic [ORDER_RAM_W-1:0] order_rdata;

  assign order_wdata.sqid = grant_i.sqid;
  assign order_wdata.head = grant_i.index + IDX_W'(grant_i.count);

  sx_ram_1r1w #(
      .WIDTH(ORDER_RAM_W),
      .DEPTH(ORDER_RAM_DEPTH)
  ) u_order (
      .clk    (clk),
      .we_i   (accept),
      .waddr_i(ORDER_ADDR_W'(order_wptr_q)),
      .wdata_i(ORDER_RAM_W'(order_wdata)),
      .wmask_i('1),
      .re_i   (retire),
      .raddr_i(ORDER_ADDR_W'(order_rptr_q)),
      .rdata_o(order_rdata)
  );

  assign sq_head_o = sx_sq_head_t'(order_rdata[ORDER_ENTRY_W-1:0]);

  // FREE SLOT LIST UPDATE
  logic push_cpl;
  logic push_drop;
  logic [1:0] push_count;
  slot_t drop_wptr;

  slot_t drop_slot;

  // Released admin slots share the drop push, which is free in most cycles.
  assign release_ready_o = !drop_valid_i;
  assign push_cpl   = cpl_free_valid_i;
  assign push_drop  = drop_valid_i || release_valid_i;
  assign drop_slot  = drop_valid_i ? drop_i : release_i;
  assign push_count = 2'(push_cpl) + 2'(push_drop);
  assign drop_wptr  = push_cpl ? list_wptr_q + 1'b1 : list_wptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
      list_wptr_q <= '0;
      list_rptr_q <= '0;
      list_count_q <= '0;
    end else if (ctl_i.clear) begin
      fresh_q <= '0;
      list_wptr_q <= '0;
      list_rptr_q <= '0;
      list_count_q <= '0;
    end else begin
      if (slot_pop && pop_fresh) begin
        fresh_q <= fresh_q + 1'b1;
      end
      if (slot_pop && !pop_fresh) begin
        list_rptr_q <= list_rptr_q + 1'b1;
      end
      list_wptr_q <= list_wptr_q + slot_t'(push_count);
      list_count_q <= list_count_q + (SLOT_W + 1)'(push_count) -
          (SLOT_W + 1)'(slot_pop && !pop_fresh);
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
      pend_slot_q  <= '0;
    end else if (ctl_i.clear) begin
      pend_valid_q <= 1'b0;
    end else begin
      pend_valid_q <= pend_next;
      if (pend_next) begin
        pend_slot_q <= pend_slot_next;
      end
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
  assign window_base = list_rptr_q + slot_t'(slot_pop && !pop_fresh);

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

  assign list_re = read_found && !ctl_i.clear;
  assign list_raddr = read_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      read_word_q   <= '0;
      read_halves_q <= '0;
    end else begin
      read_valid_q <= list_re;
      if (list_re) begin
        read_word_q   <= list_raddr;
        read_halves_q <= read_halves;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_q <= '0;
      for (int w = 0; w < int'(WINDOW); w++) begin
        window_slot_q[w] <= '0;
      end
    end else if (ctl_i.clear) begin
      window_valid_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (capture[h]) begin
          window_valid_q[window_t'({read_word_q, h[0]})] <= 1'b1;
          window_slot_q[window_t'({read_word_q, h[0]})]  <= list_rdata[h*SLOT_W+:SLOT_W];
        end
      end

      // The pop clears its place first, because a push one window ahead of
      // the old head lands in the same place.
      if (slot_pop && !pop_fresh) begin
        window_valid_q[window_t'(list_rptr_q)] <= 1'b0;
      end

      if (push_cpl && in_window(list_wptr_q, window_base)) begin
        window_valid_q[window_t'(list_wptr_q)] <= 1'b1;
        window_slot_q[window_t'(list_wptr_q)]  <= cpl_free_i;
      end
      if (push_drop && in_window(drop_wptr, window_base)) begin
        window_valid_q[window_t'(drop_wptr)] <= 1'b1;
        window_slot_q[window_t'(drop_wptr)]  <= drop_slot;
      end
    end
  end

  // RING INDEX PER TAG
  // Only the fetch-error event needs the ring index, so it sits in a RAM read
  // at the first error beat, whose registered word is the event's info. The
  // tag is busy during the read, so the write of a new grant never meets it.
  localparam int unsigned INDEX_RAM_W = ram_width(IDX_W, TAGS);
  localparam int unsigned INDEX_RAM_DEPTH = ram_depth(IDX_W, TAGS);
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
    ev_o.code = SX_EV_SQE_FETCH;
    ev_o.qid = sqe_o.sqid;
    ev_o.info = 16'(index_rdata[IDX_W-1:0]);
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sqe_valid_o <= 1'b0;
      sqe_o <= '0;
      tag_free_o <= 1'b0;
      sq_head_valid_o <= 1'b0;
      slot_free_o <= '0;
      ev_valid_o <= 1'b0;
    end else begin
      sqe_valid_o <= r_valid_i && beat_keep;
      if (r_valid_i) begin
        sqe_o.data  <= r_i.data;
        sqe_o.sqid  <= tag_sqid_q[beat_tag];
        sqe_o.tag   <= beat_tag;
        sqe_o.slot  <= beat_slot;
        sqe_o.beat  <= beat_number[BEAT_W-1:0];
        sqe_o.error <= beat_error;
      end

      // A discard in the cycle of a last beat returns one tag only, which
      // is harmless because the drain ends with a clear of the tag count.
      tag_free_o <= ((r_valid_i && fetch_last) || ar_discard) && !ctl_i.clear;

      sq_head_valid_o <= retire && !ctl_i.clear;

      slot_free_o <= push_count;

      ev_valid_o <= first_error;
    end
  end

  // SLOT ACCOUNTING
  // A Delete I/O SQ snapshots the I/O slots in use once the SQ has no fetch
  // left, and completes when every one of them is free again. Admin slots are
  // left out, because parked commands may never complete.
  logic [SLOTS-1:0] io_busy_q;
  logic [SLOTS-1:0] marked_q;
  logic [SLOTS-1:0] freed;

  always_comb begin
    freed = '0;
    if (push_cpl) begin
      freed[cpl_free_i] = 1'b1;
    end
    if (push_drop) begin
      freed[drop_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_busy_q <= '0;
      marked_q  <= '0;
    end else if (ctl_i.clear) begin
      io_busy_q <= '0;
      marked_q  <= '0;
    end else begin
      io_busy_q <= io_busy_q & ~freed;
      marked_q  <= (mark_i ? io_busy_q : marked_q) & ~freed;
      if (slot_pop && tag_sqid_q[beat_tag] != '0) begin
        io_busy_q[beat_slot] <= 1'b1;
      end
    end
  end

  // DELETED SQ FETCHES
  // A fetch whose data is back still retires its head in grant order, and a
  // late head would land on the SQ once it is created again. The count covers
  // the order entries up to the newest one of the deleting SQ, so the delete
  // waits until that entry has retired. Outside a delete it follows the
  // queue, which loads it with every entry present when sq_del rises.
  logic [ORDER_W:0] del_order_q;
  logic             del_accept;

  assign del_accept = accept && grant_i.sqid == sq_del_i.sqid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      del_order_q <= '0;
    end else if (ctl_i.clear) begin
      del_order_q <= '0;
    end else if (!sq_del_i.active || del_accept) begin
      del_order_q <= order_count_next;
    end else if (retire && del_order_q != '0) begin
      del_order_q <= del_order_q - 1'b1;
    end
  end

  assign marked_busy_o = |marked_q;
  assign del_fetch_busy_o = (del_order_q != '0) || (grant_valid_i && grant_i.sqid == sq_del_i.sqid);
  assign free_slots_o = SLOTS_ALL - fresh_q + list_count_q;

  // IDLE
  assign quiet_o = !(|tag_busy_q) && (order_count_q == '0) && !ar_out_valid && !sqe_valid_o &&
      !tag_free_o && !sq_head_valid_o && slot_free_o == '0 && !ev_valid_o;
  assign idle_o = quiet_o && free_slots_o == SLOTS_ALL;

  // Response fields this unit does not act on
  logic unused_inputs;
  assign unused_inputs = ^{ctl_i.start, ctl_i.fetch, ctl_i.flush, ctl_i.flr, ctl_i.run, r_i.last, ar_count,
      list_rdata_wide, order_rdata, index_rdata};

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (BEATS >= 2 && SLOTS == 2 ** SLOT_W && TAGS == 2 ** TAG_W)
    else $fatal(1, "sx_sqf: entry beats, slot and tag counts must be powers of two");
    assert (32'(SX_ID_SQE) % TAGS == 0)
    else $fatal(1, "sx_sqf: the SQE read IDs must start at a multiple of the tag count");
  end

  // Simulation bitmap of the slots on the free list
  logic [SLOTS-1:0] slot_free_sim;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_sim <= '1;
    end else if (ctl_i.clear) begin
      slot_free_sim <= '1;
    end else begin
      if (slot_pop) begin
        slot_free_sim[beat_slot] <= 1'b0;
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
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_pop |-> pop_fresh || list_count_q != '0);

  a_window_head_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_pop && !pop_fresh |-> window_valid_q[window_t'(list_rptr_q)]);

  a_window_head_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_pop && !pop_fresh |-> free_head == list_q[list_rptr_q]);

  a_popped_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) slot_pop |-> slot_free_sim[beat_slot]);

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

  a_beat_last_flag :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_i |-> r_i.last == fetch_last);

  a_kept_beat_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_i && beat_keep |=> sqe_valid_o);

  a_marked_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) (marked_q & ~io_busy_q) == '0);

  a_io_busy_not_free :
  assert property (@(posedge clk) disable iff (!rst_n) (io_busy_q & slot_free_sim) == '0);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid_i && !release_ready_o |=> release_valid_i);

  logic [TAGS-1:0] tag_sqid_match;

  always_comb begin
    for (int t = 0; t < int'(TAGS); t++) begin
      tag_sqid_match[t] = tag_sqid_q[t] == sq_del_i.sqid;
    end
  end

  a_del_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) del_order_q <= order_count_q);

  // No tag of the deleting SQ is out once the count is zero.
  a_del_tags_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_del_i.active && del_order_q == '0 |->
      (tag_busy_q & tag_sqid_match) == '0);

  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) order_count_q <= ORDER_FULL);

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid_o && !ar_ready_i && !ctl_i.clear && !ctl_i.drain |=> ctl_i.drain || (ar_valid_o && $stable(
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
  logic window_ok;
  logic window_holds_list;

  // AR FIFO entries, oldest first
  sx_host_ax_t queued_read[2];
  tag_t queued_tag[2];
  logic [1:0] queued_valid;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      queued_valid[e] = 2'(e) < u_ar_fifo.count_q;
      queued_read[e] = u_ar_fifo.entries[1'(u_ar_fifo.read_ptr_q+1'(e))];
      queued_tag[e] = tag_t'(queued_read[e].id - SX_ID_SQE);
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
      if (tag_busy_q[t] &&
          tag_beat_q[t] > tag_last[t]) begin
        tags_ok = 1'b0;
      end
    end
  end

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
      assert (ar_fifo_ok);
      assert (tags_ok);
      assert (window_ok);
      assert (window_holds_list);
    end
  end
`else
  a_ar_fifo_ok :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fifo_ok);

  a_tags_ok :
  assert property (@(posedge clk) disable iff (!rst_n) tags_ok);

  a_window_ok :
  assert property (@(posedge clk) disable iff (!rst_n) window_ok);

  a_window_holds_list :
  assert property (@(posedge clk) disable iff (!rst_n) window_holds_list);
`endif
`undef SX_SQF_INVARIANTS
`endif

endmodule
