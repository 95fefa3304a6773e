// CQE writes to the host, B tracking, slot returns and the completion events.
module sx_cpl_out
  import sx_pkg::*;
#(
    parameter sx_cfg_t     CFG     = SX_CFG,
    parameter type         entry_t = logic,
    parameter int unsigned DEPTH   = 4
) (
    input logic clk,
    input logic rst_n,

    input sx_ctl_t ctl_i,

    // popped slots with their CQ entry
    input  logic                         in_valid_i,
    input  entry_t                       in_i,
    output logic   [$clog2(DEPTH+1)-1:0] count_o,

    // state of the oldest slot, read from the unit's RAMs
    output logic                                  read_o,
    output logic                                  capture_o,
    output entry_t                                head_o,
    input  logic   [                       127:0] cqe_i,
    input  logic   [      CFG.host_addr_bits-1:0] addr_i,
    input  logic   [$clog2(CFG.msix_vectors)-1:0] vector_i,
    input  logic                                  ien_i,

    // oldest queued entry of a CQ
    input  logic [$clog2(CFG.io_queues+CFG.functions)-1:0] lookup_cq_i,
    output logic                                           lookup_hit_o,
    output logic [          $clog2(CFG.queue_entries)-1:0] lookup_entry_o,

    // host write source
    output logic              aw_valid_o,
    input  logic              aw_ready_i,
    output sx_host_ax_t       aw_o,
    output logic              w_valid_o,
    input  logic              w_ready_i,
    output sx_host_w_t        w_o,
    input  logic              b_valid_i,
    input  logic        [1:0] b_resp_i,

    // CQE issued, for the CQ tail
    output logic                                           post_valid_o,
    output logic [$clog2(CFG.io_queues+CFG.functions)-1:0] post_cq_o,
    output logic [          $clog2(CFG.queue_entries)-1:0] post_entry_o,

    output logic                 slot_free_valid_o,
    output logic [SX_SLOT_W-1:0] slot_free_o,
    output logic [  SX_FN_W-1:0] slot_free_fn_o,

    output logic           posted_valid_o,
    output sx_cqe_posted_t posted_o,

    // CQ head doorbell events
    input logic      db_ev_valid_i,
    input sx_event_t db_ev_i,

    output logic            ev_valid_o,
    output sx_event_t       ev_o,
    output logic      [1:0] ev_lost_o,

    output logic busy_o
);

  localparam int unsigned F = CFG.functions;
  localparam int unsigned QID_W = $clog2(CFG.io_queues + F);  // CQ index, admin CQs first
  localparam int unsigned IDX_W = $clog2(CFG.queue_entries);
  localparam int unsigned DATA_W = CFG.axi_data_width;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned LANE_W = $clog2(STRB_W);
  localparam int unsigned CQE_W = 128;
  localparam int unsigned B_DEPTH = 32;  // CQE writes waiting for B
  localparam int unsigned B_PTR_W = $clog2(B_DEPTH);
  localparam int unsigned B_COUNT_W = $clog2(B_DEPTH + 1);
  localparam int unsigned EV_DEPTH = 4;  // CQE write errors waiting for the event port
  // The B word is padded to the RAM wrapper's macro threshold, because a
  // macro costs far fewer cells than 32 words of flops. On the client build
  // the bytes come from the narrower admin CQ word of sx_cpl_cq. The small
  // configuration of the proofs has no macro models and keeps the flops.
  localparam int unsigned MACRO_MIN_BITS = 1024;
  localparam bit PAD_TO_MACRO = (CFG.slots >= 64);
  localparam int unsigned B_FILL = PAD_TO_MACRO ? (MACRO_MIN_BITS + B_DEPTH - 1) / B_DEPTH : 0;
  localparam int unsigned B_BITS = SX_FN_W + QID_W + IDX_W;
  localparam int unsigned B_WORD_W = (B_BITS > B_FILL) ? B_BITS : B_FILL;

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef logic [QID_W-1:0] qid_t;
  typedef logic [IDX_W-1:0] idx_t;

  typedef struct packed {
    logic [SX_FN_W-1:0] fn;
    qid_t               cq;
    idx_t               entry;
  } b_entry_t;

  // Global queue number of a CQ index: 0 for the admin CQ of a function
  function automatic logic [SX_QID_W-1:0] global_qid(input qid_t cq);
    if (32'(cq) < F) return '0;
    return SX_QID_W'(cq - qid_t'(F - 1));
  endfunction

  // INDEX QUEUE
  // Popped slots wait in allocation order. The queue is searched by CQ for
  // the head doorbell check, because its oldest entry of a CQ is that CQ's
  // posted tail. DEPTH is a power of two, so the pointers wrap by themselves.
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  entry_t               queue_q       [DEPTH];
  logic   [  PTR_W-1:0] queue_read_q;
  logic   [  PTR_W-1:0] queue_write_q;
  logic   [COUNT_W-1:0] queue_count_q;
  logic                 queue_ready;
  logic                 head_valid;
  logic                 out_complete;
  entry_t               head;

  assign queue_ready = (32'(queue_count_q) < DEPTH);
  assign head_valid = (queue_count_q != '0);
  assign head = queue_q[queue_read_q];
  assign count_o = queue_count_q;

  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      queue_q[queue_write_q] <= in_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else if (ctl_i.clear == '1) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (in_valid_i) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (out_complete) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      queue_count_q <= queue_count_q + COUNT_W'(in_valid_i) - COUNT_W'(out_complete);
    end
  end

  // OLDEST ENTRY OF A CQ
  always_comb begin
    logic [PTR_W-1:0] index;
    lookup_hit_o   = 1'b0;
    lookup_entry_o = '0;
    for (int k = int'(DEPTH) - 1; k >= 0; k--) begin
      index = queue_read_q + PTR_W'(k);
      if (k < int'(queue_count_q) && queue_q[index].cq == lookup_cq_i) begin
        lookup_hit_o   = 1'b1;
        lookup_entry_o = queue_q[index].entry;
      end
    end
  end

  assign head_o = head;

  // TURN
  // The head's slot and CQ words are read once. The RAM outputs hold them,
  // and the SQ head and status are captured a cycle later, so the offer
  // stays stable without a copy of the CQE. A drain drops every head not
  // yet offered, and an offered one stays up until the mux takes it.
  logic reading_q;
  logic loaded_q;
  logic aw_done_q;
  logic w_done_q;
  logic offered_q;
  logic b_room;
  logic started;
  logic head_drop;
  logic offer;
  logic aw_handshake;
  logic w_handshake;

  assign started = aw_done_q || w_done_q || offered_q;

  // With one function the function field is taken as 0 whatever it holds
  logic [SX_FN_W-1:0] head_fn;

  assign head_fn = (F == 1) ? '0 : SX_FN_W'(head.fn);
  assign head_drop = head_valid && ctl_i.drain[head_fn] && !started;
  assign read_o = head_valid && !reading_q && !loaded_q && !head_drop && !ctl_i.clear[head_fn];
  assign capture_o = reading_q;
  assign offer = head_valid && loaded_q && !head_drop && (started || (b_room && ctl_i.run[head_fn]));
  assign aw_valid_o = offer && !aw_done_q;
  assign w_valid_o = offer && !w_done_q;
  assign aw_handshake = aw_valid_o && aw_ready_i;
  assign w_handshake = w_valid_o && w_ready_i;
  assign out_complete = head_drop ||
      (offer && (aw_done_q || aw_handshake) && (w_done_q || w_handshake));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q <= 1'b0;
      loaded_q  <= 1'b0;
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
      offered_q <= 1'b0;
    end else if (out_complete || (ctl_i.clear == '1)) begin
      reading_q <= 1'b0;
      loaded_q  <= 1'b0;
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
      offered_q <= 1'b0;
    end else begin
      reading_q <= read_o;
      loaded_q  <= loaded_q || reading_q;
      aw_done_q <= aw_done_q || aw_handshake;
      w_done_q  <= w_done_q || w_handshake;
      offered_q <= offered_q || offer;
    end
  end

  always_comb begin
    aw_o = '0;
    aw_o.user = head_fn;
    aw_o.id = SX_ID_WRITE;
    aw_o.addr = SX_HOST_ADDR_W'(addr_i);
    aw_o.len = '0;
    aw_o.size = 3'(LANE_W);
    aw_o.burst = BURST_INCR;

    w_o = '0;
    w_o.data = {(DATA_W / CQE_W) {cqe_i}};
    w_o.strb = STRB_W'(16'hFFFF) << addr_i[LANE_W-1:0];
    w_o.last = 1'b1;
  end

  // POST AND SLOT RETURN
  logic post;

  assign post = out_complete && !head_drop;
  assign post_valid_o = post;
  assign post_cq_o = head.cq;
  assign post_entry_o = head.entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_valid_o <= 1'b0;
      slot_free_o <= '0;
      slot_free_fn_o <= '0;
      posted_valid_o <= 1'b0;
      posted_o <= '0;
    end else begin
      slot_free_valid_o <= out_complete;
      posted_valid_o <= post;
      if (out_complete) begin
        slot_free_o <= SX_SLOT_W'(head.slot);
        slot_free_fn_o <= head_fn;
      end
      if (post) begin
        posted_o.fn <= head_fn;
        posted_o.cqid <= global_qid(head.cq);
        posted_o.vector <= SX_VEC_W'(vector_i);
        posted_o.ien <= ien_i;
      end
    end
  end

  // B RESPONSES
  // Writes waiting for B keep their CQ and entry in a RAM ring. Each B reads
  // its own word, and an error becomes an event a cycle later.
  logic     [  B_PTR_W-1:0] b_write_ptr_q;
  logic     [  B_PTR_W-1:0] b_read_ptr_q;
  logic     [B_COUNT_W-1:0] b_count_q;
  logic                     b_pending;
  logic                     b_error_q;
  logic     [ B_WORD_W-1:0] b_rdata;
  b_entry_t                 b_head;
  b_entry_t                 b_wdata;

  assign b_pending = (b_count_q != '0);
  assign b_room = (32'(b_count_q) < B_DEPTH);
  assign b_wdata = '{fn: head_fn, cq: head.cq, entry: head.entry};
  assign b_head = b_entry_t'(b_rdata[$bits(b_entry_t)-1:0]);

  sx_ram_1r1w #(
      .WIDTH(B_WORD_W),
      .DEPTH(B_DEPTH)
  ) u_b (
      .clk    (clk),
      .we_i   (post),
      .waddr_i(b_write_ptr_q),
      .wdata_i(B_WORD_W'(b_wdata)),
      .wmask_i({B_WORD_W{1'b1}}),
      .re_i   (b_valid_i),
      .raddr_i(b_read_ptr_q),
      .rdata_o(b_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_write_ptr_q <= '0;
      b_read_ptr_q <= '0;
      b_count_q <= '0;
      b_error_q <= 1'b0;
    end else begin
      if (post) begin
        b_write_ptr_q <= b_write_ptr_q + 1'b1;
      end
      if (b_valid_i) begin
        b_read_ptr_q <= b_read_ptr_q + 1'b1;
      end
      b_count_q <= b_count_q + B_COUNT_W'(post) - B_COUNT_W'(b_valid_i);
      b_error_q <= b_valid_i && (b_resp_i != RESP_OKAY);
    end
  end

  // EVENTS
  // CQE write errors queue up, and a doorbell event waits in one register.
  // The two take turns at the port when both wait. An event that finds its
  // queue full is dropped and counted on ev_lost_o.
  sx_event_t                          b_ev;
  logic                               b_ev_push_ready;
  logic                               b_ev_valid;
  sx_event_t                          b_ev_head;
  logic                               b_ev_take;
  logic                               db_wait_q;
  sx_event_t                          db_wait_ev_q;
  logic                               db_take;
  logic                               db_turn_q;
  logic      [$clog2(EV_DEPTH+1)-1:0] b_ev_count;

  always_comb begin
    b_ev = '0;
    b_ev.fn = (F == 1) ? '0 : b_head.fn;
    b_ev.code = SX_EV_CQE_WRITE;
    b_ev.qid = global_qid(b_head.cq);
    b_ev.info = 16'(b_head.entry);
  end

  sx_fifo #(
      .T    (sx_event_t),
      .DEPTH(EV_DEPTH)
  ) u_ev (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (b_error_q),
      .in_ready_o (b_ev_push_ready),
      .in_data_i  (b_ev),
      .out_valid_o(b_ev_valid),
      .out_ready_i(b_ev_take),
      .out_data_o (b_ev_head),
      .count_o    (b_ev_count)
  );

  assign db_take   = db_wait_q && (!b_ev_valid || db_turn_q);
  assign b_ev_take = b_ev_valid && !db_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_wait_q <= 1'b0;
      db_wait_ev_q <= '0;
      db_turn_q <= 1'b0;
      ev_valid_o <= 1'b0;
      ev_o <= '0;
      ev_lost_o <= '0;
    end else begin
      if (db_ev_valid_i && (!db_wait_q || db_take)) begin
        db_wait_q <= 1'b1;
        db_wait_ev_q <= db_ev_i;
      end else if (db_take) begin
        db_wait_q <= 1'b0;
      end

      if (db_take || b_ev_take) begin
        db_turn_q <= b_ev_take;
      end

      ev_valid_o <= db_take || b_ev_take;
      if (db_take) begin
        ev_o <= db_wait_ev_q;
      end else if (b_ev_take) begin
        ev_o <= b_ev_head;
      end

      ev_lost_o <= 2'(db_ev_valid_i && db_wait_q && !db_take) + 2'(b_error_q && !b_ev_push_ready);
    end
  end

  assign busy_o = head_valid || b_pending || b_error_q || b_ev_valid || db_wait_q ||
      ev_valid_o || slot_free_valid_o || posted_valid_o;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_i |-> b_pending);

  a_depth_power_of_two :
  assert property (@(posedge clk) (DEPTH & (DEPTH - 1)) == 0);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_i |-> queue_ready);

  a_clear_without_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_i.clear[head_fn] |-> !aw_valid_o && !w_valid_o);

  a_no_start_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer && !started |-> ctl_i.run[head_fn] && !ctl_i.drain[head_fn]);

  a_offer_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) offer |-> loaded_q && !reading_q);

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));

  a_one_event_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(db_take && b_ev_take));
`endif

  logic unused_signals;
  assign unused_signals = ^{b_ev_count, b_rdata, ctl_i.start, ctl_i.fetch, ctl_i.flush, ctl_i.flr,
                            ctl_i.all};

endmodule
