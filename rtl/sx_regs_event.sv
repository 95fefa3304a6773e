// Firmware event queue, with one waiting event per function and code when MERGE is set.
module sx_regs_event
  import sx_pkg::*;
#(
    parameter int unsigned SOURCES = 8,
    parameter int unsigned DEPTH   = 8,
    parameter bit          MERGE   = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic clear_i,  // empties the queue, the events of this cycle are kept

    // events, lower source first within a cycle
    input logic      [SOURCES-1:0] ev_valid_i,
    input sx_event_t [SOURCES-1:0] ev_i,
    input logic                    ev_lost_i,   // dropped by a source before reaching the queue

    input  logic            pop_i,           // FW_EVENT read
    input  logic            lost_read_i,     // FW_EVENT_LOST read
    output logic            pending_o,
    output sx_event_t       head_o,
    output logic      [3:0] head_count_o,    // further events merged into the head
    output logic      [3:0] popped_count_o,  // FW_EVENT_COUNT
    output logic            lost_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned MERGE_W = 4;
  localparam logic [MERGE_W-1:0] MERGE_MAX = '1;

  function automatic logic [MERGE_W-1:0] saturate(input logic [MERGE_W:0] value);
    return value[MERGE_W] ? MERGE_MAX : value[MERGE_W-1:0];
  endfunction

  logic [COUNT_W-1:0] room;
  logic               dropped;
  logic               lost_q;

  if (!MERGE) begin : g_plain
    // PLAIN QUEUE
    // Every event of a cycle is taken while there is room, lower source first.
    // Room is counted before a pop in the same cycle.
    sx_event_t               mem_q   [  DEPTH];
    logic      [  PTR_W-1:0] wptr_q;
    logic      [  PTR_W-1:0] rptr_q;
    logic      [COUNT_W-1:0] count_q;
    logic      [SOURCES-1:0] accept;
    logic      [COUNT_W-1:0] rank    [SOURCES];
    logic      [COUNT_W-1:0] pushed;
    logic                    pop;
    logic      [  PTR_W-1:0] base;
    logic      [SOURCES-1:0] target  [  DEPTH];
    sx_event_t               write   [  DEPTH];

    assign room = clear_i ? COUNT_W'(DEPTH) : COUNT_W'(DEPTH) - count_q;
    assign pop  = pop_i && (count_q != '0);

    always_comb begin
      pushed  = '0;
      dropped = 1'b0;
      for (int s = 0; s < int'(SOURCES); s++) begin
        rank[s] = pushed;
        accept[s] = ev_valid_i[s] && (pushed < room);
        dropped = dropped || (ev_valid_i[s] && !accept[s]);
        pushed = pushed + COUNT_W'(accept[s]);
      end
    end

    // Accepted sources have distinct ranks, so at most one source targets an
    // entry and its event is picked with an AND-OR instead of a priority chain.
    assign base = clear_i ? '0 : wptr_q;

    always_comb begin
      for (int e = 0; e < int'(DEPTH); e++) begin
        write[e] = '0;
        for (int s = 0; s < int'(SOURCES); s++) begin
          target[e][s] = accept[s] && (base + PTR_W'(rank[s]) == PTR_W'(e));
          write[e] = write[e] | (ev_i[s] & {$bits(sx_event_t) {target[e][s]}});
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int e = 0; e < int'(DEPTH); e++) begin
        if (target[e] != '0) begin
          mem_q[e] <= write[e];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wptr_q  <= '0;
        rptr_q  <= '0;
        count_q <= '0;
      end else if (clear_i) begin
        wptr_q  <= PTR_W'(pushed);
        rptr_q  <= '0;
        count_q <= pushed;
      end else begin
        wptr_q  <= wptr_q + PTR_W'(pushed);
        rptr_q  <= rptr_q + PTR_W'(pop);
        count_q <= count_q + pushed - COUNT_W'(pop);
      end
    end

    assign pending_o = (count_q != '0);
    assign head_o = mem_q[rptr_q];
    assign head_count_o = '0;
    assign popped_count_o = '0;

`ifndef SYNTHESIS
    for (genvar e = 0; e < int'(DEPTH); e++) begin : g_target_check
      a_event_target_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(target[e]));
    end

    a_event_count :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= DEPTH);
`endif
  end else begin : g_merge
    // MERGING QUEUE
    // At most one entry waits for each function and code. A later event with
    // the same function and code only adds to the count of that entry, so a
    // flood from one function keeps one place in the queue.
    localparam int unsigned KEY_W = SX_FN_W + 4;

    // The events taken in one cycle fill consecutive entries, so with as
    // many banks as sources each bank takes at most one of them. The write
    // select is built once per bank and not once per entry.
    localparam int unsigned SOURCE_SPAN = 1 << $clog2(SOURCES);
    localparam int unsigned BANKS = (SOURCE_SPAN < DEPTH) ? SOURCE_SPAN : DEPTH;
    localparam int unsigned ROW_W = (DEPTH > BANKS) ? $clog2(DEPTH / BANKS) : 1;

    sx_event_t               entry_q        [  DEPTH];
    logic      [MERGE_W-1:0] merged_q       [  DEPTH];
    logic      [  DEPTH-1:0] valid_q;
    logic      [  PTR_W-1:0] wptr_q;
    logic      [  PTR_W-1:0] rptr_q;
    logic      [COUNT_W-1:0] used_q;
    logic                    pop;
    logic      [  DEPTH-1:0] live;
    logic      [  KEY_W-1:0] key            [SOURCES];
    logic      [  DEPTH-1:0] hit            [SOURCES];
    logic      [SOURCES-1:0] queue_hit;
    logic      [SOURCES-1:0] same           [SOURCES];  // same[a][b]: a earlier than b, same key
    logic      [SOURCES-1:0] first;
    logic      [MERGE_W-1:0] copies         [SOURCES];  // events of the key in this cycle
    logic      [SOURCES-1:0] accept;
    logic      [  PTR_W-1:0] slot           [SOURCES];
    logic      [COUNT_W-1:0] pushed;
    logic      [  PTR_W-1:0] base;
    logic      [SOURCES-1:0] bank_target    [  BANKS];
    logic      [  ROW_W-1:0] bank_row       [  BANKS];
    sx_event_t               bank_write     [  BANKS];
    logic      [MERGE_W-1:0] bank_count     [  BANKS];
    logic      [  DEPTH-1:0] target;
    logic      [MERGE_W-1:0] added          [  DEPTH];
    logic      [MERGE_W-1:0] popped_count_q;

    // The head popped in this cycle takes no merge, because its count has
    // already been read.
    assign pop  = pop_i && (used_q != '0);
    assign room = clear_i ? COUNT_W'(DEPTH) : COUNT_W'(DEPTH) - used_q;
    assign base = clear_i ? '0 : wptr_q;

    always_comb begin
      for (int e = 0; e < int'(DEPTH); e++) begin
        live[e] = valid_q[e] && !clear_i && !(pop && rptr_q == PTR_W'(e));
      end
    end

    // Events of one cycle with the same key: the first stands for all of
    // them, and the others only count.
    always_comb begin
      for (int s = 0; s < int'(SOURCES); s++) begin
        key[s] = {ev_i[s].fn, ev_i[s].code};
      end
      for (int a = 0; a < int'(SOURCES); a++) begin
        for (int b = 0; b < int'(SOURCES); b++) begin
          same[a][b] = (a < b) && ev_valid_i[a] && ev_valid_i[b] && (key[a] == key[b]);
        end
      end
      for (int b = 0; b < int'(SOURCES); b++) begin
        logic repeated;
        logic [MERGE_W-1:0] total;
        repeated = 1'b0;
        total = MERGE_W'(1);
        for (int a = 0; a < int'(SOURCES); a++) begin
          repeated = repeated || same[a][b];
          total = total + MERGE_W'(same[b][a]);
        end
        first[b]  = ev_valid_i[b] && !repeated;
        copies[b] = total;
      end
    end

    // Only the first event of a key looks for a waiting entry
    always_comb begin
      for (int s = 0; s < int'(SOURCES); s++) begin
        for (int e = 0; e < int'(DEPTH); e++) begin
          hit[s][e] = first[s] && live[e] && ({entry_q[e].fn, entry_q[e].code} == key[s]);
        end
        queue_hit[s] = (hit[s] != '0);
      end
    end

    always_comb begin
      pushed  = '0;
      dropped = 1'b0;
      for (int s = 0; s < int'(SOURCES); s++) begin
        slot[s] = base + PTR_W'(pushed);
        accept[s] = first[s] && !queue_hit[s] && (pushed < room);
        dropped = dropped || (first[s] && !queue_hit[s] && !accept[s]);
        pushed = pushed + COUNT_W'(accept[s]);
      end
    end

    // BANKED WRITE
    always_comb begin
      for (int b = 0; b < int'(BANKS); b++) begin
        bank_write[b] = '0;
        bank_count[b] = '0;
        bank_row[b]   = '0;
        for (int s = 0; s < int'(SOURCES); s++) begin
          bank_target[b][s] = accept[s] && (32'(slot[s]) % BANKS == b);
          bank_write[b] = bank_write[b] | (ev_i[s] & {$bits(sx_event_t) {bank_target[b][s]}});
          bank_count[b] = bank_count[b] | ((copies[s] - 1'b1) & {MERGE_W{bank_target[b][s]}});
          bank_row[b] = bank_row[b] | (ROW_W'(32'(slot[s]) / BANKS) & {ROW_W{bank_target[b][s]}});
        end
      end
      for (int e = 0; e < int'(DEPTH); e++) begin
        target[e] = (bank_target[e%BANKS] != '0) &&
            (DEPTH == BANKS || 32'(bank_row[e%BANKS]) == e / int'(BANKS));
      end
    end

    always_comb begin
      for (int e = 0; e < int'(DEPTH); e++) begin
        added[e] = '0;
        for (int s = 0; s < int'(SOURCES); s++) begin
          added[e] = added[e] | (copies[s] & {MERGE_W{hit[s][e]}});
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int e = 0; e < int'(DEPTH); e++) begin
        if (target[e]) begin
          entry_q[e]  <= bank_write[e%BANKS];
          merged_q[e] <= bank_count[e%BANKS];
        end else if (added[e] != '0) begin
          merged_q[e] <= saturate((MERGE_W + 1)'(merged_q[e]) + (MERGE_W + 1)'(added[e]));
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
        wptr_q  <= '0;
        rptr_q  <= '0;
        used_q  <= '0;
      end else begin
        for (int e = 0; e < int'(DEPTH); e++) begin
          valid_q[e] <= live[e] || target[e];
        end
        if (clear_i) begin
          wptr_q <= PTR_W'(pushed);
          rptr_q <= '0;
          used_q <= pushed;
        end else begin
          wptr_q <= wptr_q + PTR_W'(pushed);
          rptr_q <= rptr_q + PTR_W'(pop);
          used_q <= used_q + pushed - COUNT_W'(pop);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        popped_count_q <= '0;
      end else if (pop_i) begin
        popped_count_q <= pop ? merged_q[rptr_q] : '0;  // an empty read clears it
      end
    end

    assign pending_o = (used_q != '0);
    assign head_o = entry_q[rptr_q];
    assign head_count_o = merged_q[rptr_q];
    assign popped_count_o = popped_count_q;

`ifndef SYNTHESIS
    for (genvar b = 0; b < int'(BANKS); b++) begin : g_bank_check
      a_event_bank_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_target[b]));
    end

    for (genvar e = 0; e < int'(DEPTH); e++) begin : g_target_check
      a_event_write_free :
      assert property (@(posedge clk) disable iff (!rst_n) target[e] |-> !live[e]);
    end

    a_event_banks :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(pushed) <= BANKS);

    for (genvar s = 0; s < int'(SOURCES); s++) begin : g_key_check
      a_one_entry_per_key :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit[s]));
    end

    a_event_used :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(used_q) == 32'($countones(valid_q)));
`endif
  end

  // LOST EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= 1'b0;
    end else if (clear_i) begin
      lost_q <= ev_lost_i;
    end else begin
      lost_q <= (lost_q && !lost_read_i) || dropped || ev_lost_i;
    end
  end

  assign lost_o = lost_q;

endmodule
