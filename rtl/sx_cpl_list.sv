// Per-CQ pending lists of finished slots and the round-robin pop among them.
module sx_cpl_list
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic clk,
    input logic rst_n,
    input logic clear_i,

    input logic                                           append_valid_i,
    input logic [$clog2(CFG.io_queues+CFG.functions)-1:0] append_cq_i,
    input logic [                  $clog2(CFG.slots)-1:0] append_slot_i,

    input  logic                                           pick_enable_i,
    input  logic [        CFG.io_queues+CFG.functions-1:0] cq_open_i,      // CQs that may pop
    output logic                                           pop_valid_o,
    output logic [$clog2(CFG.io_queues+CFG.functions)-1:0] pop_cq_o,
    output logic [                  $clog2(CFG.slots)-1:0] pop_slot_o,

    output logic busy_o
);

  localparam int unsigned QUEUES = CFG.io_queues + CFG.functions;  // admin CQs first
  localparam int unsigned QID_W = $clog2(QUEUES);
  localparam int unsigned SLOT_W = $clog2(CFG.slots);

  // The boot build pads the link word up to the RAM wrapper's macro
  // threshold, because there a macro costs far fewer cells than flops.
  localparam int unsigned MACRO_MIN_BITS = 1024;
  localparam bit PAD_TO_MACRO = (CFG.slots == 64);
  localparam int unsigned MACRO_FILL = PAD_TO_MACRO ? (MACRO_MIN_BITS + CFG.slots - 1) / CFG.slots : 0;
  localparam int unsigned LINK_W = (SLOT_W > MACRO_FILL) ? SLOT_W : MACRO_FILL;

  typedef logic [QID_W-1:0] qid_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // One-hot list select from two partial decodes. The lists are read through
  // the select and an AND-OR, which takes far fewer cells than a mux tree.
  localparam int unsigned QID_LOW_W = QID_W / 2;
  localparam int unsigned QID_HIGH_W = QID_W - QID_LOW_W;

  function automatic logic [QUEUES-1:0] list_decode(input qid_t qid, input logic enable);
    logic [2**QID_LOW_W-1:0] low;
    logic [2**QID_HIGH_W-1:0] high;
    logic [QUEUES-1:0] result;
    for (int i = 0; i < 2 ** QID_LOW_W; i++) begin
      low[i] = (qid[QID_LOW_W-1:0] == QID_LOW_W'(i));
    end
    for (int i = 0; i < 2 ** QID_HIGH_W; i++) begin
      high[i] = enable && (qid[QID_W-1:QID_LOW_W] == QID_HIGH_W'(i));
    end
    for (int q = 0; q < int'(QUEUES); q++) begin
      result[q] = high[q>>QID_LOW_W] && low[q%(2**QID_LOW_W)];
    end
    return result;
  endfunction

  function automatic slot_t list_read(input slot_t list[QUEUES], input logic [QUEUES-1:0] select);
    slot_t result;
    result = '0;
    for (int q = 0; q < int'(QUEUES); q++) begin
      result = result | (list[q] & {SLOT_W{select[q]}});
    end
    return result;
  endfunction

  // LIST STATE
  slot_t              head_q                                             [QUEUES];
  slot_t              tail_q                                             [QUEUES];
  logic  [QUEUES-1:0] nonempty_q;
  logic  [QUEUES-1:0] in_flight_q;  // pop picked, new head not yet known

  // PICK
  logic  [QUEUES-1:0] pick_request;
  logic  [QUEUES-1:0] pick_grant;
  qid_t               pick_index;
  logic               pick_any;
  logic               pick;

  assign pick_request = nonempty_q & ~in_flight_q & cq_open_i;
  assign pick = pick_any && pick_enable_i && !clear_i;

  sx_rr_arb #(
      .N(QUEUES)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (pick_request),
      .advance_i  (pick),
      .gnt_o      (pick_grant),
      .gnt_idx_o  (pick_index),
      .gnt_valid_o(pick_any)
  );

  logic pop_valid_q;
  qid_t pop_cq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_valid_q <= 1'b0;
      pop_cq_q <= '0;
    end else begin
      pop_valid_q <= pick;
      if (pick) begin
        pop_cq_q <= pick_index;
      end
    end
  end

  // POP
  // A list whose head equals its tail holds one entry, so the pop empties it
  // without waiting for the link.
  logic  [QUEUES-1:0] pop_select;
  slot_t              pop_head;
  logic               pop_single;
  logic               pop_empties;
  logic               link_read;

  assign pop_select = list_decode(pop_cq_q, 1'b1);
  assign pop_head = list_read(head_q, pop_select);
  assign pop_single = (pop_head == list_read(tail_q, pop_select));
  assign pop_empties = pop_valid_q && pop_single;
  assign link_read = pop_valid_q && !pop_single;

  assign pop_valid_o = pop_valid_q;
  assign pop_cq_o = pop_cq_q;
  assign pop_slot_o = pop_head;

  // APPEND
  // An append to the list that this cycle's pop empties starts a new list, so
  // it writes the head instead of the link of the departing slot.
  logic  [QUEUES-1:0] append_select;
  logic               append_open;
  logic               link_write;
  slot_t              link_write_addr;

  assign append_select = list_decode(append_cq_i, 1'b1);
  assign append_open = |(nonempty_q & append_select) && !(pop_empties && pop_cq_q == append_cq_i);
  assign link_write = append_valid_i && append_open && !clear_i;
  assign link_write_addr = list_read(tail_q, append_select);

  // LINK RAM
  // The link written is the tail's and a link is read only for a head that
  // is not the tail, so a read and a write never meet on one slot and the
  // read needs no forward.
  logic [LINK_W-1:0] link_rdata;

  sx_ram_1r1w #(
      .WIDTH(LINK_W),
      .DEPTH(CFG.slots)
  ) u_link (
      .clk    (clk),
      .we_i   (link_write),
      .waddr_i(link_write_addr),
      .wdata_i(LINK_W'(append_slot_i)),
      .wmask_i({LINK_W{1'b1}}),
      .re_i   (link_read),
      .raddr_i(pop_head),
      .rdata_o(link_rdata)
  );

  // LINK RETURN
  logic  next_valid_q;
  qid_t  next_cq_q;
  slot_t next_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_cq_q <= '0;
    end else begin
      next_valid_q <= link_read && !clear_i;
      if (link_read) begin
        next_cq_q <= pop_cq_q;
      end
    end
  end

  assign next_head = slot_t'(link_rdata);

  // LIST UPDATE
  logic [QUEUES-1:0] next_select;

  assign next_select = list_decode(next_cq_q, next_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q  <= '0;
      in_flight_q <= '0;
      for (int q = 0; q < int'(QUEUES); q++) begin
        head_q[q] <= '0;
        tail_q[q] <= '0;
      end
    end else if (clear_i) begin
      nonempty_q  <= '0;
      in_flight_q <= '0;
    end else begin
      for (int q = 0; q < int'(QUEUES); q++) begin
        if (append_valid_i && append_select[q]) begin
          tail_q[q] <= append_slot_i;
        end

        if (append_valid_i && append_select[q] && !append_open) begin
          head_q[q] <= append_slot_i;
          nonempty_q[q] <= 1'b1;
        end else begin
          if (next_select[q]) begin
            head_q[q] <= next_head;
          end
          if (pop_empties && pop_select[q]) begin
            nonempty_q[q] <= 1'b0;
          end
        end

        if (pick && pick_grant[q]) begin
          in_flight_q[q] <= 1'b1;
        end else if ((pop_empties && pop_select[q]) || next_select[q]) begin
          in_flight_q[q] <= 1'b0;
        end
      end
    end
  end

  assign busy_o = (nonempty_q != '0) || (in_flight_q != '0) || pop_valid_q || next_valid_q;

  logic unused_link;
  assign unused_link = ^link_rdata;

`ifndef SYNTHESIS
  // ASSERTIONS
  // Shadow of list membership: the CQ each listed slot waits on and the
  // number of entries per list.
  logic [CFG.slots-1:0] listed_q;
  qid_t listed_cq_q[CFG.slots];
  int unsigned length_q[QUEUES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_q <= '0;
      for (int q = 0; q < int'(QUEUES); q++) begin
        length_q[q] <= 0;
      end
    end else if (clear_i) begin
      listed_q <= '0;
      for (int q = 0; q < int'(QUEUES); q++) begin
        length_q[q] <= 0;
      end
    end else begin
      if (pop_valid_q) begin
        listed_q[pop_head] <= 1'b0;
      end
      if (append_valid_i) begin
        listed_q[append_slot_i] <= 1'b1;
        listed_cq_q[append_slot_i] <= append_cq_i;
      end
      for (int q = 0; q < int'(QUEUES); q++) begin
        length_q[q] <= length_q[q] + ((append_valid_i && append_cq_i == qid_t'(q)) ? 1 : 0) -
            ((pop_valid_q && pop_cq_q == qid_t'(q)) ? 1 : 0);
      end
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_list_check
    a_nonempty_matches_length :
    assert property (@(posedge clk) disable iff (!rst_n) nonempty_q[q] == (length_q[q] != 0));

    a_single_matches_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        nonempty_q[q] && !(next_valid_q && next_cq_q == qid_t'(q)) |->
        (head_q[q] == tail_q[q]) == (length_q[q] == 1));
  end

  a_append_cq_range :
  assert property (@(posedge clk) disable iff (!rst_n) append_valid_i |-> 32'(append_cq_i) < QUEUES);

  a_append_unlisted :
  assert property (@(posedge clk) disable iff (!rst_n) append_valid_i |-> !listed_q[append_slot_i]);

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_q |-> nonempty_q[pop_cq_q]);

  a_pop_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid_q |-> listed_q[pop_head] && listed_cq_q[pop_head] == pop_cq_q);

  a_pick_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> !in_flight_q[pick_index]);

  a_pop_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_q |-> in_flight_q[pop_cq_q]);

  a_next_head_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_valid_q |-> listed_q[next_head] && listed_cq_q[next_head] == next_cq_q);

  a_link_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_read && link_write |-> link_write_addr != pop_head);

  a_one_head_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_valid_q && append_valid_i && append_cq_i == next_cq_q |-> append_open);
`endif

endmodule
