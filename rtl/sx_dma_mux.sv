// Host AXI4 master: read request mux, read return fan-out and whole-burst write mux.
module sx_dma_mux
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG        = SX_CFG,
    parameter type     host_req_t = sx_host_req_t,
    parameter type     host_rsp_t = sx_host_rsp_t
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic     [SX_FN-1:0] drain_i,
    input sx_pcie_t             pcie_i,

    // read sources
    input  logic        sqe_ar_valid_i,
    output logic        sqe_ar_ready_o,
    input  sx_host_ax_t sqe_ar_i,
    input  logic        list_ar_valid_i,
    output logic        list_ar_ready_o,
    input  sx_host_ax_t list_ar_i,
    input  logic        hmb_ar_valid_i,
    output logic        hmb_ar_ready_o,
    input  sx_host_ax_t hmb_ar_i,
    input  logic        data_ar_valid_i,
    output logic        data_ar_ready_o,
    input  sx_host_ax_t data_ar_i,

    // read returns
    output sx_host_r_t r_o,
    output logic       sqe_r_valid_o,
    output logic       list_r_valid_o,
    output logic       hmb_r_valid_o,
    output logic       data_r_valid_o,

    // write sources
    input  logic        data_aw_valid_i,
    output logic        data_aw_ready_o,
    input  sx_host_ax_t data_aw_i,
    input  logic        data_w_valid_i,
    output logic        data_w_ready_o,
    input  sx_host_w_t  data_w_i,
    input  logic        cqe_aw_valid_i,
    output logic        cqe_aw_ready_o,
    input  sx_host_ax_t cqe_aw_i,
    input  logic        cqe_w_valid_i,
    output logic        cqe_w_ready_o,
    input  sx_host_w_t  cqe_w_i,
    input  logic        msix_aw_valid_i,
    output logic        msix_aw_ready_o,
    input  sx_host_ax_t msix_aw_i,
    input  logic        msix_w_valid_i,
    output logic        msix_w_ready_o,
    input  sx_host_w_t  msix_w_i,

    // write responses in issue order
    output logic       cqe_b_valid_o,
    output logic [1:0] cqe_b_resp_o,
    output logic       msix_b_valid_o,
    output logic [1:0] msix_b_resp_o,
    output logic       data_b_valid_o,
    output logic       data_b_error_o,
    output logic       data_b_drop_o,

    output host_req_t host_req_o,
    input  host_rsp_t host_rsp_i,

    // transfer contexts that gain a function and that are answered with one
    input logic               ctx_start_i,
    input logic [SX_FN_W-1:0] ctx_start_fn_i,
    input logic               ctx_end_i,
    input logic [SX_FN_W-1:0] ctx_end_fn_i,

    // bus master enable events, sent in a cycle with ev_ready_i
    output logic      ev_valid_o,
    input  logic      ev_ready_i,
    output sx_event_t ev_o,

    output logic [SX_FN-1:0] fn_active_o,  // a request or transfer of the function not finished
    output logic             idle_o
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned SRC_DATA = 0;
  localparam int unsigned SRC_CQE = 1;
  localparam int unsigned SRC_MSIX = 2;
  localparam int unsigned B_DEPTH = 32;  // bursts waiting for B
  localparam int unsigned B_COUNT_W = $clog2(B_DEPTH + 1);
  localparam int unsigned BUS_BYTES = CFG.axi_data_width / 8;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam int unsigned FN = CFG.functions;
  localparam int unsigned COUNT_W = 7;  // requests and transfers of one function, 105 at most
  localparam int unsigned ID_FN_W = sx_ram_width(SX_FN_W, 2 ** SX_HOST_ID_W);

  typedef struct packed {
    logic [SX_FN_W-1:0] fn;
    logic [1:0]         source;
    logic               drop;
  } b_owner_t;

  // A request is taken from its source only while its function has bus
  // master enable or drains. A request of a draining function is taken and
  // discarded, and one of a function with the enable low and no drain waits
  // at its source, with an event.
  logic [FN-1:0] bme;
  logic [FN-1:0] drain;
  logic [FN-1:0] held;  // enable low, no drain

  assign bme   = pcie_i.bus_master_en;
  assign drain = drain_i;
  assign held  = ~bme & ~drain;

  // READ REQUESTS
  // SQE, list and HMB descriptor reads go first. Every source has reserved
  // room for its data, so no read ever waits behind a data read for response
  // space. A read of a draining function goes to the drop register instead
  // of the AR stage, and a read of a function with the enable low is passed
  // over, so neither stops the reads of other functions.
  logic                           ar_valid_q;
  sx_host_ax_t                    ar_q;
  logic                           ar_free;
  logic                           ar_shown_q;
  logic                           ar_port_valid;
  logic                           ar_fire;
  logic                           ar_wants_drop;
  logic                           ar_to_drop;
  logic                           drop_valid_q;  // dropped read still owed its local beats
  logic        [SX_HOST_ID_W-1:0] drop_id_q;
  logic        [     SX_FN_W-1:0] drop_fn_q;
  logic        [             7:0] drop_left_q;  // local beats after this one
  logic                           drop_beat;
  logic                           drop_done;
  logic                           drop_free;
  logic                           source_drop_free;

  // The AR stage is registered, so the enable can fall between taking a
  // read and showing it. Such a read is never shown: it moves to the drop
  // register at once, and its source gets len + 1 local beats with SLVERR.
  // A read taken before a drain began is shown in its first cycle, as it
  // would have been without the drain.
  assign ar_port_valid = ar_valid_q && (ar_shown_q || bme[ar_q.user]);
  assign ar_fire = ar_port_valid && host_rsp_i.ar_ready;
  assign ar_wants_drop = ar_valid_q && !ar_shown_q && !bme[ar_q.user];
  assign drop_beat = drop_valid_q && !host_rsp_i.r_valid;
  assign drop_done = drop_beat && (drop_left_q == '0);
  assign drop_free = !drop_valid_q;
  assign ar_to_drop = ar_wants_drop && drop_free;
  assign source_drop_free = drop_free && !ar_wants_drop;
  assign ar_free = !ar_valid_q || ar_fire || ar_to_drop;

  // SOURCE PICK
  localparam int unsigned READS = 4;
  localparam int unsigned RD_SQE = 0;
  localparam int unsigned RD_LIST = 1;
  localparam int unsigned RD_HMB = 2;
  localparam int unsigned RD_DATA = 3;

  sx_host_ax_t [READS-1:0] rd_ar;
  logic        [READS-1:0] rd_valid;
  logic        [READS-1:0] rd_drop;
  logic        [READS-1:0] rd_ok;
  logic        [READS-1:0] rd_take;
  logic                    take_valid;
  logic                    take_drop;
  sx_host_ax_t             take_ar;

  assign rd_ar = {data_ar_i, hmb_ar_i, list_ar_i, sqe_ar_i};
  assign rd_valid = {data_ar_valid_i, hmb_ar_valid_i, list_ar_valid_i, sqe_ar_valid_i};

  always_comb begin
    for (int i = 0; i < READS; i++) begin
      rd_drop[i] = drain[rd_ar[i].user];
      rd_ok[i]   = rd_valid[i] && (rd_drop[i] ? source_drop_free : (bme[rd_ar[i].user] && ar_free));
    end
    rd_take[RD_SQE] = rd_ok[RD_SQE];
    rd_take[RD_LIST] = rd_ok[RD_LIST] && !rd_ok[RD_SQE];
    rd_take[RD_HMB] = rd_ok[RD_HMB] && !rd_ok[RD_SQE] && !rd_ok[RD_LIST];
    rd_take[RD_DATA] = rd_ok[RD_DATA] && !rd_ok[RD_SQE] && !rd_ok[RD_LIST] && !rd_ok[RD_HMB];
    take_valid = |rd_ok;
    if (rd_ok[RD_SQE]) begin
      take_ar   = sqe_ar_i;
      take_drop = rd_drop[RD_SQE];
    end else if (rd_ok[RD_LIST]) begin
      take_ar   = list_ar_i;
      take_drop = rd_drop[RD_LIST];
    end else if (rd_ok[RD_HMB]) begin
      take_ar   = hmb_ar_i;
      take_drop = rd_drop[RD_HMB];
    end else begin
      take_ar   = data_ar_i;
      take_drop = rd_drop[RD_DATA];
    end
  end

  assign sqe_ar_ready_o  = rd_take[RD_SQE];
  assign list_ar_ready_o = rd_take[RD_LIST];
  assign hmb_ar_ready_o  = rd_take[RD_HMB];
  assign data_ar_ready_o = rd_take[RD_DATA];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_shown_q <= 1'b0;
      ar_q <= '0;
    end else begin
      ar_shown_q <= ar_port_valid && !host_rsp_i.ar_ready;
      if (ar_free) begin
        ar_valid_q <= take_valid && !take_drop;
        if (take_valid && !take_drop) begin
          ar_q <= take_ar;
        end
      end
    end
  end

  // DROPPED READS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_q <= 1'b0;
      drop_id_q <= '0;
      drop_fn_q <= '0;
      drop_left_q <= '0;
    end else if (ar_to_drop) begin
      drop_valid_q <= 1'b1;
      drop_id_q <= ar_q.id;
      drop_fn_q <= ar_q.user;
      drop_left_q <= ar_q.len;
    end else if (take_valid && take_drop) begin
      drop_valid_q <= 1'b1;
      drop_id_q <= take_ar.id;
      drop_fn_q <= take_ar.user;
      drop_left_q <= take_ar.len;
    end else if (drop_beat) begin
      drop_valid_q <= (drop_left_q != '0);
      drop_left_q  <= drop_left_q - 8'(drop_left_q != '0);
    end
  end

  // LOCAL ANSWERS
  // A local beat goes out in a cycle without a host beat.
  sx_host_r_t beat;
  logic       beat_valid;

  always_comb begin
    beat = host_rsp_i.r;
    beat_valid = host_rsp_i.r_valid;
    if (drop_beat) begin
      beat = '0;
      beat.id = drop_id_q;
      beat.resp = RESP_SLVERR;
      beat.last = (drop_left_q == '0);
      beat_valid = 1'b1;
    end
  end

  // READ RETURNS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_o <= '0;
      sqe_r_valid_o <= 1'b0;
      list_r_valid_o <= 1'b0;
      hmb_r_valid_o <= 1'b0;
      data_r_valid_o <= 1'b0;
    end else begin
      sqe_r_valid_o  <= 1'b0;
      list_r_valid_o <= 1'b0;
      hmb_r_valid_o  <= 1'b0;
      data_r_valid_o <= 1'b0;
      if (beat_valid) begin
        r_o <= beat;
        data_r_valid_o <= (beat.id < SX_ID_SQE);
        sqe_r_valid_o <= (beat.id >= SX_ID_SQE) && (beat.id < SX_ID_LIST);
        list_r_valid_o <= (beat.id >= SX_ID_LIST) && (beat.id < SX_ID_HMB);
        hmb_r_valid_o <= (beat.id >= SX_ID_HMB) && (beat.id <= SX_ID_HMB_LAST);
      end
    end
  end

  // WRITE BURST PICK
  // A burst is taken whole: AW first, then its W beats up to last, which pass
  // from the source to the port. During a drain a burst not yet picked is
  // taken and dropped, whatever the bus master enable, and its B is answered
  // locally in order, so every source sees its request finish. A burst picked
  // before the drain still goes out whole.
  logic                                     burst_q;
  logic        [          1:0]              burst_src_q;
  logic        [  SX_FN_W-1:0]              burst_fn_q;
  logic                                     burst_drop_q;
  logic                                     aw_done_q;
  logic                                     aw_valid_q;
  sx_host_ax_t                              aw_q;

  logic        [  SOURCES-1:0]              aw_req;
  logic        [  SOURCES-1:0]              aw_gnt;
  logic        [          1:0]              aw_gnt_idx;
  logic                                     aw_gnt_valid;
  logic                                     pick;
  logic                                     pick_drop;
  logic                                     b_room;
  logic                                     aw_fire;
  sx_host_ax_t                              src_aw;
  logic                                     src_w_valid;
  sx_host_w_t                               src_w;
  logic                                     w_port_valid;
  logic                                     w_take;
  logic                                     burst_end;
  logic        [B_COUNT_W-1:0]              b_count;

  // A source whose function has the enable low and does not drain is passed
  // over. A burst of a draining function is picked and dropped.
  logic        [  SOURCES-1:0]              aw_src_valid;
  logic        [  SOURCES-1:0][SX_FN_W-1:0] aw_src_fn;

  assign aw_src_valid = {msix_aw_valid_i, cqe_aw_valid_i, data_aw_valid_i};
  assign aw_src_fn = {msix_aw_i.user, cqe_aw_i.user, data_aw_i.user};

  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      aw_req[i] = aw_src_valid[i] && !burst_q && b_room &&
          (bme[aw_src_fn[i]] || drain[aw_src_fn[i]]);
    end
  end

  assign pick = aw_gnt_valid;
  assign pick_drop = drain[src_aw.user];

  // A burst picked just before its enable fell is dropped without showing
  // its AW, because none of its beats has left.
  logic aw_shown_q;
  logic aw_port_valid;
  logic aw_to_drop;

  assign aw_port_valid = aw_valid_q && (aw_shown_q || bme[aw_q.user]);
  assign aw_fire = aw_port_valid && host_rsp_i.aw_ready;
  assign aw_to_drop = aw_valid_q && !aw_shown_q && !bme[aw_q.user];

  sx_rr_arb #(
      .N(SOURCES)
  ) u_aw_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (aw_req),
      .advance_i  (pick),
      .gnt_o      (aw_gnt),
      .gnt_idx_o  (aw_gnt_idx),
      .gnt_valid_o(aw_gnt_valid)
  );

  assign data_aw_ready_o = pick && aw_gnt[SRC_DATA];
  assign cqe_aw_ready_o  = pick && aw_gnt[SRC_CQE];
  assign msix_aw_ready_o = pick && aw_gnt[SRC_MSIX];

  always_comb begin
    case (aw_gnt_idx)
      2'(SRC_CQE): src_aw = cqe_aw_i;
      2'(SRC_MSIX): src_aw = msix_aw_i;
      default: src_aw = data_aw_i;
    endcase
    case (burst_src_q)
      2'(SRC_CQE): begin
        src_w_valid = cqe_w_valid_i;
        src_w = cqe_w_i;
      end
      2'(SRC_MSIX): begin
        src_w_valid = msix_w_valid_i;
        src_w = msix_w_i;
      end
      default: begin
        src_w_valid = data_w_valid_i;
        src_w = data_w_i;
      end
    endcase
  end

  // W beats of a burst follow its accepted AW
  assign w_port_valid = burst_q && !burst_drop_q && aw_done_q && src_w_valid;
  assign w_take = burst_q && src_w_valid && (burst_drop_q || (aw_done_q && host_rsp_i.w_ready));
  assign burst_end = w_take && src_w.last;

  assign data_w_ready_o = w_take && (burst_src_q == 2'(SRC_DATA));
  assign cqe_w_ready_o = w_take && (burst_src_q == 2'(SRC_CQE));
  assign msix_w_ready_o = w_take && (burst_src_q == 2'(SRC_MSIX));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_q <= 1'b0;
      burst_src_q <= '0;
      burst_fn_q <= '0;
      burst_drop_q <= 1'b0;
      aw_done_q <= 1'b0;
      aw_valid_q <= 1'b0;
      aw_shown_q <= 1'b0;
      aw_q <= '0;
    end else begin
      aw_shown_q <= aw_port_valid && !host_rsp_i.aw_ready;
      if (aw_fire) begin
        aw_valid_q <= 1'b0;
        aw_done_q  <= 1'b1;
      end
      if (aw_to_drop) begin
        aw_valid_q   <= 1'b0;
        burst_drop_q <= 1'b1;
      end

      if (pick) begin
        burst_q <= 1'b1;
        burst_src_q <= aw_gnt_idx;
        burst_fn_q <= src_aw.user;
        burst_drop_q <= pick_drop;
        aw_done_q <= 1'b0;
        if (!pick_drop) begin
          aw_valid_q <= 1'b1;
          aw_q <= src_aw;
          aw_q.id <= SX_ID_WRITE;
        end
      end

      if (burst_end) begin
        burst_q <= 1'b0;
      end
    end
  end

  // WRITE RESPONSES
  b_owner_t         b_owner_in;
  b_owner_t         b_owner;
  logic             b_owner_valid;
  logic             b_retire;
  logic             host_b_valid;
  sx_host_b_t       host_b;
  logic             host_b_ready;
  logic             unused_owner_ready;
  logic       [1:0] unused_host_b_count;

  assign b_room = (b_count < B_COUNT_W'(B_DEPTH));
  assign b_owner_in = '{fn: burst_fn_q, source: burst_src_q, drop: burst_drop_q};

  // With functions the owner word grows to the width at which the queue
  // fills one macro. With one function it stays in flops.
  if (FN > 1) begin : g_owner_ram
    localparam int unsigned OWNER_W = sx_ram_width($bits(b_owner_t), B_DEPTH);

    logic [OWNER_W-1:0] owner_word;

    sx_fifo_ram #(
        .T    (logic [OWNER_W-1:0]),
        .DEPTH(B_DEPTH)
    ) u_b_owner (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush_i    (1'b0),
        .in_valid_i (burst_end),
        .in_ready_o (unused_owner_ready),
        .in_data_i  (OWNER_W'(b_owner_in)),
        .out_valid_o(b_owner_valid),
        .out_ready_i(b_retire),
        .out_data_o (owner_word),
        .count_o    (b_count)
    );

    assign b_owner = b_owner_t'(owner_word[$bits(b_owner_t)-1:0]);

    logic unused_owner_word;
    assign unused_owner_word = ^owner_word;
  end else begin : g_owner_flops
    sx_fifo #(
        .T    (b_owner_t),
        .DEPTH(B_DEPTH)
    ) u_b_owner (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush_i    (1'b0),
        .in_valid_i (burst_end),
        .in_ready_o (unused_owner_ready),
        .in_data_i  (b_owner_in),
        .out_valid_o(b_owner_valid),
        .out_ready_i(b_retire),
        .out_data_o (b_owner),
        .count_o    (b_count)
    );
  end

  sx_fifo #(
      .T    (sx_host_b_t),
      .DEPTH(2)
  ) u_host_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (host_rsp_i.b_valid),
      .in_ready_o (host_b_ready),
      .in_data_i  (host_rsp_i.b),
      .out_valid_o(host_b_valid),
      .out_ready_i(b_retire && !b_owner.drop),
      .out_data_o (host_b),
      .count_o    (unused_host_b_count)
  );

  assign b_retire = b_owner_valid && (b_owner.drop || host_b_valid);
  assign cqe_b_valid_o = b_retire && (b_owner.source == 2'(SRC_CQE));
  assign msix_b_valid_o = b_retire && (b_owner.source == 2'(SRC_MSIX));
  assign data_b_valid_o = b_retire && (b_owner.source == 2'(SRC_DATA));
  assign cqe_b_resp_o = b_owner.drop ? 2'b00 : host_b.resp;
  assign msix_b_resp_o = b_owner.drop ? 2'b00 : host_b.resp;
  assign data_b_error_o = !b_owner.drop && host_b.resp[1];
  assign data_b_drop_o = b_owner.drop;

  // HOST PORT
  always_comb begin
    host_req_o = '0;
    host_req_o.ar = ar_q;
    host_req_o.ar_valid = ar_port_valid;
    host_req_o.r_ready = 1'b1;
    host_req_o.aw = aw_q;
    host_req_o.aw_valid = aw_port_valid;
    host_req_o.w = src_w;
    host_req_o.w_valid = w_port_valid;
    host_req_o.b_ready = host_b_ready;
  end

  assign idle_o = !ar_valid_q && !drop_valid_q && !aw_valid_q && !burst_q &&
      !b_owner_valid && !host_b_valid;

  // BUS MASTER ENABLE EVENTS
  // A request that waits for the enable of a function that does not drain
  // raises event 10 once, with information bit 0 set for a write, and no
  // more events of that function until its drain. One event waits at a time
  // for a free cycle of the event port. Other waiting requests stay where
  // they are, so their functions are taken up in later cycles, lowest first.
  // A read wins when both wait in one cycle.
  logic [     FN-1:0] wait_read;
  logic [     FN-1:0] wait_write;
  logic [     FN-1:0] wait_new;
  logic [     FN-1:0] sent_q;
  logic               ev_valid_q;
  logic [SX_FN_W-1:0] ev_fn_q;
  logic               ev_write_q;
  logic [SX_FN_W-1:0] new_fn;

  function automatic logic [FN-1:0] fn_hot(input logic valid, input logic [SX_FN_W-1:0] fn);
    logic [FN-1:0] hot;
    hot = '0;
    hot[fn] = valid;
    return hot;
  endfunction

  logic [FN-1:0] read_source_fn;
  logic [FN-1:0] write_source_fn;

  assign read_source_fn = fn_hot(
      sqe_ar_valid_i, sqe_ar_i.user
  ) | fn_hot(
      list_ar_valid_i, list_ar_i.user
  ) | fn_hot(
      hmb_ar_valid_i, hmb_ar_i.user
  ) | fn_hot(
      data_ar_valid_i, data_ar_i.user
  );
  assign write_source_fn = fn_hot(
      data_aw_valid_i, data_aw_i.user
  ) | fn_hot(
      cqe_aw_valid_i, cqe_aw_i.user
  ) | fn_hot(
      msix_aw_valid_i, msix_aw_i.user
  );
  assign wait_read = held & (read_source_fn | fn_hot(ar_valid_q && !ar_shown_q, ar_q.user));
  assign wait_write = held & (write_source_fn | fn_hot(aw_valid_q && !aw_shown_q, aw_q.user));
  assign wait_new = (wait_read | wait_write) & ~sent_q;

  always_comb begin
    new_fn = '0;
    for (int f = FN - 1; f >= 0; f--) begin
      if (wait_new[f]) new_fn = SX_FN_W'(f);
    end
  end

  assign ev_valid_o = ev_valid_q;

  always_comb begin
    ev_o = '0;
    ev_o.fn = ev_fn_q;
    ev_o.code = SX_EV_BUS_MASTER;
    ev_o.info = {15'd0, ev_write_q};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
      ev_valid_q <= 1'b0;
      ev_fn_q <= '0;
      ev_write_q <= 1'b0;
    end else begin
      if (ev_valid_q && (ev_ready_i || drain[ev_fn_q])) begin
        ev_valid_q <= 1'b0;
      end else if (!ev_valid_q && (wait_new != '0)) begin
        ev_valid_q <= 1'b1;
        ev_fn_q <= new_fn;
        ev_write_q <= !wait_read[new_fn];
      end
      for (int f = 0; f < FN; f++) begin
        if (drain[f]) begin
          sent_q[f] <= 1'b0;
        end else if (!ev_valid_q && (wait_new != '0) && (new_fn == SX_FN_W'(f))) begin
          sent_q[f] <= 1'b1;
        end
      end
    end
  end

  // REQUESTS PER FUNCTION
  // One count per function holds its reads from the cycle they are taken
  // until their last beat, from the host or local, its write bursts from
  // their pick until their B, and its transfer contexts from the cycle they
  // learn their function until their answer is taken. The function of a host read beat is read from
  // a table by read ID, written when the AR is taken, and the count falls
  // two cycles after the last beat. Requests still at a source count as
  // well.
  logic [     FN-1:0][COUNT_W-1:0] count_q;
  logic                            host_last;
  logic                            last_q;
  logic                            last_host_q;
  logic [SX_FN_W-1:0]              last_drop_fn_q;
  logic                            end_q;
  logic [SX_FN_W-1:0]              end_fn_q;
  logic [SX_FN_W-1:0]              host_last_fn;

  assign host_last = host_rsp_i.r_valid && host_rsp_i.r.last;

  // With one function every read is the PF's and needs no table
  if (FN > 1) begin : g_id_fn
    logic [ID_FN_W-1:0] id_fn_rdata;

    sx_ram_1r1w #(
        .WIDTH(ID_FN_W),
        .DEPTH(2 ** SX_HOST_ID_W)
    ) u_id_fn (
        .clk    (clk),
        .we_i   (ar_fire),
        .waddr_i(ar_q.id),
        .wdata_i(ID_FN_W'(ar_q.user)),
        .wmask_i('1),
        .re_i   (host_last),
        .raddr_i(host_rsp_i.r.id),
        .rdata_o(id_fn_rdata)
    );

    assign host_last_fn = id_fn_rdata[SX_FN_W-1:0];

    logic unused_id_fn;
    assign unused_id_fn = ^id_fn_rdata;
  end else begin : g_one_id_fn
    assign host_last_fn = '0;
  end

  // A local last beat comes in a cycle without a host beat and takes the
  // same two-cycle path, so at most one read ends a cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= 1'b0;
      last_host_q <= 1'b0;
      last_drop_fn_q <= '0;
      end_q <= 1'b0;
      end_fn_q <= '0;
    end else begin
      last_q <= host_last || drop_done;
      last_host_q <= host_last;
      last_drop_fn_q <= drop_fn_q;
      end_q <= last_q;
      end_fn_q <= last_host_q ? host_last_fn : last_drop_fn_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int f = 0; f < FN; f++) begin
        count_q[f] <= count_q[f] + COUNT_W'(take_valid && (take_ar.user == SX_FN_W'(f))) +
            COUNT_W'(pick && (src_aw.user == SX_FN_W'(f))) +
            COUNT_W'(ctx_start_i && (ctx_start_fn_i == SX_FN_W'(f))) -
            COUNT_W'(end_q && (end_fn_q == SX_FN_W'(f))) -
            COUNT_W'(b_retire && (b_owner.fn == SX_FN_W'(f))) -
            COUNT_W'(ctx_end_i && (ctx_end_fn_i == SX_FN_W'(f)));
      end
    end
  end

  always_comb begin
    for (int f = 0; f < FN; f++) begin
      fn_active_o[f] = read_source_fn[f] || write_source_fn[f] || (count_q[f] != '0);
    end
  end

`ifndef SYNTHESIS
  a_read_count :
  assert property (@(posedge clk) disable iff (!rst_n) end_q |-> count_q[end_fn_q] != '0);

  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n) b_retire |-> count_q[b_owner.fn] != '0);
`endif

  logic unused_fields;
  assign unused_fields = ^{host_b.id, unused_owner_ready, unused_host_b_count, pcie_i.msix_en,
                           pcie_i.msix_fmask, pcie_i.mps, pcie_i.mrrs, pcie_i.flr_req};

`ifndef SYNTHESIS
  // ASSERTIONS
  function automatic logic [12:0] burst_bytes(logic [7:0] len, logic [2:0] size);
    return 13'((32'(len) + 1) << size);
  endfunction

  function automatic logic [12:0] burst_end_offset(logic [11:0] offset, logic [7:0] len,
                                                   logic [2:0] size);
    return {1'b0, offset & ~12'((1 << size) - 1)} + burst_bytes(len, size);
  endfunction

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_o.ar_valid && !host_rsp_i.ar_ready |=> host_req_o.ar_valid && $stable(
      host_req_o.ar
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_o.aw_valid && !host_rsp_i.aw_ready |=> host_req_o.aw_valid && $stable(
      host_req_o.aw
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_o.w_valid && !host_rsp_i.w_ready |=> host_req_o.w_valid && $stable(
      host_req_o.w
  ));

  a_no_read_without_bme :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_o.ar_valid && !$past(
      host_req_o.ar_valid && !host_rsp_i.ar_ready
  ) |-> bme[host_req_o.ar.user]);

  a_no_write_without_bme :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_o.aw_valid && !$past(
      host_req_o.aw_valid && !host_rsp_i.aw_ready
  ) |-> bme[host_req_o.aw.user]);

  a_drop_not_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid_q && host_req_o.ar_valid |-> host_req_o.ar.id != drop_id_q);

  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_o.r_ready);

  logic [12:0] ar_end;
  logic [12:0] aw_end;
  logic [12:0] ar_bytes;
  logic [12:0] aw_bytes;

  assign ar_bytes = burst_bytes(host_req_o.ar.len, host_req_o.ar.size);
  assign aw_bytes = burst_bytes(host_req_o.aw.len, host_req_o.aw.size);
  assign ar_end = burst_end_offset(host_req_o.ar.addr[11:0], host_req_o.ar.len, host_req_o.ar.size);
  assign aw_end = burst_end_offset(host_req_o.aw.addr[11:0], host_req_o.aw.len, host_req_o.aw.size);

  a_ar_in_page :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_o.ar_valid |-> ar_end <= 13'd4096);

  a_aw_in_page :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_o.aw_valid |-> aw_end <= 13'd4096);

  a_ar_within_mrrs :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_o.ar_valid |-> 32'(ar_bytes) <= sx_pcie_size(
      pcie_i.mrrs
  ));

  a_aw_within_mps :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_o.aw_valid |-> 32'(aw_bytes) <= sx_pcie_size(
      pcie_i.mps
  ));

  a_aw_single_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_o.aw_valid |-> host_req_o.aw.id == SX_ID_WRITE);

  a_bus_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_o.aw_valid |-> (32'(1) << host_req_o.aw.size) <= BUS_BYTES);

  // W beats on the bus belong to a burst whose AW was accepted
  logic [7:0] aw_accepted_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_accepted_q <= '0;
    end else begin
      aw_accepted_q <= aw_accepted_q + 8'(aw_fire) -
          8'(host_req_o.w_valid && host_rsp_i.w_ready && host_req_o.w.last);
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_o.w_valid |-> aw_accepted_q != '0);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) host_b_valid |-> b_owner_valid);
`endif

endmodule
