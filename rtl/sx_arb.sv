// SQE fetch arbitration: pick, batch check and the shared fetch counters.
module sx_arb
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic clk,
    input logic rst_n,

    input sx_ctl_t                ctl_i,
    input sx_cc_t     [SX_FN-1:0] cc_i,
    input sx_fw_cfg_t             fw_cfg_i,
    input sx_pcie_t               pcie_i,
    input sx_sq_del_t             sq_del_i,

    // queue set-up
    input  sx_qcfg_t admin_sq_cfg_i,  // function of the start bit
    input  sx_qcfg_t admin_cq_cfg_i,
    input  logic     sq_cfg_valid_i,
    input  sx_qcfg_t sq_cfg_i,
    input  logic     cq_cfg_valid_i,
    input  sx_qcfg_t cq_cfg_i,
    output logic     cq_cfg_ready_o,  // a CQ set-up may leave sx_adm

    // SQ tail doorbells, queue 0 the admin SQ of the function
    input  logic         sq_db_valid_i,
    input  sx_doorbell_t sq_db_i,
    output logic         db_hold_o,      // BAR0 write beats held for a waiting pick or create

    // fetch grants
    output logic      grant_valid_o,
    input  logic      grant_ready_i,
    output sx_grant_t grant_o,

    // returned resources
    input logic        [SX_TAG_W:0] tag_free_i,       // fetch tag returned, 0 or 1
    input logic        [       1:0] slot_free_i,
    input logic                     sq_head_valid_i,
    input sx_sq_head_t              sq_head_i,
    input logic                     credit_valid_i,
    input sx_credit_t               credit_i,
    input logic                     mbx_room_free_i,
    input logic                     adm_drop_i,       // admin entry dropped at the parser
    input logic        [       3:0] unbound_slots_i,  // entries granted that bind no slot
    input logic        [       3:0] unbound_room_i,   // those of admin SQs, mailbox room

    // admin CQ entries of parked commands, per admin CQ
    input  logic               park_return_i,
    input  logic [SX_FN_W-1:0] park_fn_i,
    input  logic               park_take_valid_i,
    output logic               park_take_ready_o,

    // lookups
    input  logic [  SX_FN_W-1:0] head_lookup_fn_i,
    input  logic [ SX_QID_W-1:0] head_lookup_sqid_i,
    output logic [SX_QIDX_W-1:0] head_lookup_head_o,
    input  logic [  SX_FN_W-1:0] cq_lookup_fn_i,
    input  logic [ SX_QID_W-1:0] cq_lookup_sqid_i,
    output logic [ SX_QID_W-1:0] cq_lookup_cqid_o,

    output logic      del_unfetched_o,  // the deleting SQ still has entries to fetch
    output logic      ev_valid_o,
    output sx_event_t ev_o,
    output logic      idle_o
);

  localparam int unsigned QUEUES = CFG.io_queues + 1;
  localparam int unsigned IO_QUEUES = CFG.io_queues;
  localparam int unsigned FN = CFG.functions;
  localparam int unsigned SQS = IO_QUEUES + FN;
  localparam int unsigned QID_W = SX_QID_W;
  localparam int unsigned FN_W = SX_FN_W;
  localparam int unsigned IDX_W = SX_QIDX_W;
  localparam int unsigned BASE_W = SX_HADDR_W - 12;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned CREDIT_W = SX_QIDX_W + 1;
  localparam int unsigned SLOT_COUNT_W = $clog2(CFG.slots + 1);
  localparam int unsigned TAG_COUNT_W = $clog2(CFG.fetch_tags + 1);
  localparam int unsigned MBX_ROOM = 2;
  localparam int unsigned MBX_COUNT_W = 2;

  localparam logic [COUNT_W-1:0] MAX_BATCH = COUNT_W'(8);
  localparam logic [SLOT_COUNT_W-1:0] SLOTS_RESET = SLOT_COUNT_W'(CFG.slots);
  localparam logic [TAG_COUNT_W-1:0] TAGS_RESET = TAG_COUNT_W'(CFG.fetch_tags);
  localparam logic [MBX_COUNT_W-1:0] MBX_RESET = MBX_COUNT_W'(MBX_ROOM);
  localparam logic [2:0] AMS_WRR = 3'b001;

  typedef logic [QID_W-1:0] qid_t;
  typedef logic [QID_W-1:0] index_t;  // SQ index, see sx_arb_sq
  typedef logic [FN_W-1:0] fn_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [CREDIT_W-1:0] credit_t;

  // A count clipped to 8, the largest batch
  function automatic count_t clip8(input logic [15:0] value);
    return (|value[15:3]) ? MAX_BATCH : {1'b0, value[2:0]};
  endfunction

  function automatic count_t min_count(input count_t a, input count_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic is_admin(input index_t index);
    return index == '0 || 32'(index) > IO_QUEUES;
  endfunction

  function automatic fn_t fn_index(input fn_t fn);
    return (FN == 1) ? '0 : fn;
  endfunction

  // GLOBAL COUNTERS
  // Free slots, free tags and mailbox room are shared by every function.
  // They are reset only when every function clears at once, so with one
  // function a clear resets them and with several only the returns of the
  // units that drop the work bring them back.
  logic   [SLOT_COUNT_W-1:0] free_slots_q;
  logic   [ TAG_COUNT_W-1:0] free_tags_q;
  logic   [ MBX_COUNT_W-1:0] mbx_room_q;
  count_t                    grant_limit_q;  // of the pick in the batch stage
  count_t                    mrrs_limit_q;
  logic                      clear_all;
  logic                      clear_any;

  assign clear_all = &ctl_i.clear;
  assign clear_any = |ctl_i.clear;

  // RETURN REGISTERS
  logic [TAG_COUNT_W-1:0] ret_tag_q;
  logic [            3:0] ret_slots_q;
  logic [            3:0] ret_mbx_q;

  // QUEUE CONFIGURATION
  // The admin load of a starting function and an I/O set-up may meet in one
  // cycle, and each takes its own path.
  logic       start_valid;
  fn_t        start_fn;
  logic       cq_cfg_hit;

  always_comb begin
    start_fn = '0;
    for (int f = 0; f < int'(FN); f++) begin
      if (ctl_i.start[f]) begin
        start_fn = fn_t'(f);
      end
    end
  end

  assign start_valid = |ctl_i.start;
  assign cq_cfg_hit  = cq_cfg_valid_i && 32'(cq_cfg_i.qid) < QUEUES;

  // ARBITRATION MODE
  // CC.AMS of each function counts only as written when its CC.EN rises.
  logic [FN-1:0] enable_q;
  logic [FN-1:0] wrr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
      wrr_q <= '0;
    end else begin
      for (int f = 0; f < int'(FN); f++) begin
        enable_q[f] <= cc_i[f].en;
        if (cc_i[f].en && !enable_q[f]) begin
          wrr_q[f] <= (cc_i[f].ams == AMS_WRR);
        end
      end
    end
  end

  // PER-SQ STATE
  logic                           pick_valid_q;
  index_t                         pick_sqid_q;
  fn_t                            pick_fn_q;
  qid_t                           pick_cqid_q;
  logic                           commit;
  count_t                         batch;
  logic                           pick_live;
  logic                           pick_setup;
  count_t                         pick_fetchable;
  idx_t                           pick_index_ring;
  index_t                         pick_index;
  fn_t                            pick_fn;
  qid_t                           load_cqid;
  logic   [   SQS-1:0]            sq_ready;
  logic   [   SQS-1:0][      1:0] sq_prio;
  logic   [   SQS-1:0][QID_W-1:0] sq_cqid;
  logic   [   SQS-1:0][ FN_W-1:0] sq_fn;
  logic   [   SQS-1:0]            sq_clear;
  logic   [   SQS-1:0]            sq_setup;
  logic                           sq_busy;
  logic   [BASE_W-1:0]            pick_base;
  logic                           pick_load;
  logic   [   SQS-1:0]            pick_onehot;

  sx_event_t sq_event;

  sx_sq_del_t del_q;  // sq_del a cycle late

  sx_arb_sq #(
      .CFG(CFG)
  ) u_sq (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear_i           (ctl_i.clear),
      .cfg_valid_i       (sq_cfg_valid_i),
      .cfg_i             (sq_cfg_i),
      .start_valid_i     (start_valid),
      .start_fn_i        (start_fn),
      .start_cfg_i       (admin_sq_cfg_i),
      .db_valid_i        (sq_db_valid_i),
      .db_i              (sq_db_i),
      .del_i             (del_q),
      .head_valid_i      (sq_head_valid_i),
      .head_i            (sq_head_i),
      .mrrs_limit_i      (mrrs_limit_q),
      .load_valid_i      (pick_load),
      .load_index_i      (pick_index),
      .load_onehot_i     (pick_onehot),
      .load_cqid_o       (load_cqid),
      .pick_index_i      (pick_sqid_q),
      .pick_fn_i         (pick_fn_q),
      .pick_setup_o      (pick_setup),
      .pick_live_o       (pick_live),
      .pick_fetchable_o  (pick_fetchable),
      .pick_index_o      (pick_index_ring),
      .pick_base_o       (pick_base),
      .commit_i          (commit),
      .commit_count_i    (batch),
      .sq_ready_o        (sq_ready),
      .sq_prio_o         (sq_prio),
      .sq_cqid_o         (sq_cqid),
      .sq_fn_o           (sq_fn),
      .sq_clear_o        (sq_clear),
      .sq_setup_o        (sq_setup),
      .head_lookup_fn_i  (head_lookup_fn_i),
      .head_lookup_sqid_i(head_lookup_sqid_i),
      .head_lookup_head_o(head_lookup_head_o),
      .cq_lookup_fn_i    (cq_lookup_fn_i),
      .cq_lookup_sqid_i  (cq_lookup_sqid_i),
      .cq_lookup_cqid_o  (cq_lookup_cqid_o),
      .ev_valid_o        (ev_valid_o),
      .ev_o              (sq_event),
      .busy_o            (sq_busy)
  );

  // Doorbell events name the queue as the host wrote it, local to its
  // function, so a global I/O queue goes back by the function's base. The
  // all-ones number of a doorbell past every queue passes as it is.
  always_comb begin
    ev_o = sq_event;
    if (sq_event.qid != '0 && 32'(sq_event.qid) <= CFG.io_queues) begin
      ev_o.qid = sq_event.qid - fw_cfg_i.fn[sq_event.fn].sq_base + SX_QID_W'(1);
    end
  end

  // CQ CREDITS
  logic              pick_held_q;
  logic              create_wait;
  credit_t           pick_credit;
  logic    [SQS-1:0] sq_credit_ok;
  logic              credit_busy;
  logic              credit_port_busy;

  sx_arb_credit #(
      .CFG(CFG)
  ) u_credit (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear_i          (ctl_i.clear),
      .clear_all_i      (clear_all),
      .cq_cfg_valid_i   (cq_cfg_hit),
      .cq_cfg_create_i  (cq_cfg_i.create),
      .cq_cfg_fn_i      (cq_cfg_i.fn),
      .cq_cfg_qid_i     (cq_cfg_i.qid),
      .cq_cfg_credit_i  (credit_t'(cq_cfg_i.size)),
      .cq_cfg_ready_o   (cq_cfg_ready_o),
      .start_valid_i    (start_valid),
      .start_fn_i       (start_fn),
      .start_credit_i   (credit_t'(admin_cq_cfg_i.size)),
      .sq_setup_i       (sq_setup),
      .sq_cfg_create_i  (sq_cfg_i.create),
      .sq_cqid_i        (sq_cqid),
      .sq_clear_i       (sq_clear),
      .port_busy_o      (credit_port_busy),
      .load_valid_i     (pick_load),
      .load_cqid_i      (load_cqid),
      .pick_valid_i     (pick_valid_q),
      .pick_fn_i        (pick_fn_q),
      .pick_cqid_i      (pick_cqid_q),
      .pick_credit_o    (pick_credit),
      .commit_i         (commit),
      .commit_count_i   (batch),
      .credit_valid_i   (credit_valid_i),
      .credit_i         (credit_i),
      .park_return_i    (park_return_i),
      .park_fn_i        (park_fn_i),
      .park_take_valid_i(park_take_valid_i),
      .park_take_ready_o(park_take_ready_o),
      .sq_credit_ok_o   (sq_credit_ok),
      .create_yield_i   (pick_held_q),
      .create_wait_o    (create_wait),
      .busy_o           (credit_busy)
  );

  // PICK
  // A grant is one arbitration turn, so the burst left is the whole burst and
  // folds into the per-grant limit. The SQ in the batch stage still requests,
  // so it can be granted again in the next cycle when no other SQ of its lane
  // is waiting. The last fetch tag is kept for the pick already waiting, so
  // that a pick rarely ends without a grant.
  logic [SQS-1:0] request;
  logic           pick_any;
  logic [    1:0] pick_class;
  logic           pick_retry;
  logic           stall;
  logic           tags_open;
  logic           fetch_open;
  logic [SQS-1:0] deleted_sel;
  logic           del_waiting;
  logic [SQS-1:0] fetch_sel;
  logic [ FN-1:0] fetch_q;

  assign tags_open  = (free_tags_q > TAG_COUNT_W'(pick_valid_q));
  assign fetch_open = (|ctl_i.fetch) && !clear_any && (free_slots_q != '0) && tags_open;

  // DELETING SQ
  // An SQ under deletion keeps its grants up to the tail it had when the
  // delete started, because sx_cmd can end an entry only once it has been
  // read. Its later doorbells are ignored in sx_arb_sq. The delete waits
  // while the SQ has entries left and its function may fetch, so a normal
  // shutdown, which stops the fetch, lets it go on without them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      del_q           <= '0;
      del_unfetched_o <= 1'b0;
      fetch_q         <= '0;
    end else begin
      del_q           <= sq_del_i;
      del_unfetched_o <= |(sq_ready & deleted_sel & fetch_sel);
      fetch_q         <= ctl_i.fetch;
    end
  end

  assign del_waiting = |(sq_ready & deleted_sel);

  always_comb begin
    for (int s = 0; s < int'(SQS); s++) begin
      deleted_sel[s] = del_q.active && (del_q.sqid == qid_t'(s)) && s < int'(QUEUES);
      // AND-OR over the function decode, which maps smaller than a mux
      fetch_sel[s] = 1'b0;
      for (int f = 0; f < int'(FN); f++) begin
        fetch_sel[s] = fetch_sel[s] | (fn_index(sq_fn[s]) == fn_t'(f) && fetch_q[f]);
      end
      request[s] = sq_ready[s] && sq_credit_ok[s] && (FN == 1 || fetch_sel[s]);
      if (is_admin(index_t'(s))) begin
        request[s] = request[s] && (mbx_room_q != '0);
      end
    end
  end

  logic [FN-1:0][7:0] weight_high;
  logic [FN-1:0][7:0] weight_medium;
  logic [FN-1:0][7:0] weight_low;

  always_comb begin
    for (int f = 0; f < int'(FN); f++) begin
      weight_high[f]   = fw_cfg_i.fn[f].wrr_high;
      weight_medium[f] = fw_cfg_i.fn[f].wrr_medium;
      weight_low[f]    = fw_cfg_i.fn[f].wrr_low;
    end
  end

  sx_arb_pick #(
      .SQS      (SQS),
      .IO_QUEUES(IO_QUEUES),
      .FN       (FN),
      .FN_W     (FN_W)
  ) u_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_i        (sq_clear),
      .fn_clear_i     (ctl_i.clear),
      .wrr_i          (wrr_q),
      .weight_high_i  (weight_high),
      .weight_medium_i(weight_medium),
      .weight_low_i   (weight_low),
      .request_i      (request),
      .prio_i         (sq_prio),
      .fn_i           (sq_fn),
      .advance_i      (pick_load),
      .pick_valid_o   (pick_any),
      .pick_index_o   (pick_index),
      .pick_onehot_o  (pick_onehot),
      .pick_class_o   (pick_class),
      .pick_fn_o      (pick_fn),
      .held_valid_i   (pick_valid_q),
      .held_index_i   (pick_sqid_q),
      .commit_i       (commit),
      .retry_i        (pick_retry)
  );

  // A new pick is loaded only behind a grant and never in a cycle in which a
  // doorbell owns the pointer read port or a return or set-up owns the credit
  // read port. A pick that is not granted in its one batch cycle is dropped and
  // keeps its turn, so the pointer writes of a grant and of a doorbell never
  // meet.
  logic pick_ready;
  logic pick_blocked;

  assign stall = grant_valid_o && !grant_ready_i;
  assign pick_ready = pick_any && fetch_open && (!pick_valid_q || commit);
  assign pick_blocked = pick_ready && (sq_db_valid_i || credit_port_busy);
  assign pick_load = pick_ready && !sq_db_valid_i && !credit_port_busy;
  assign pick_retry = pick_valid_q && !commit && !ctl_i.clear[pick_fn_q];

  // DOORBELL HOLD
  // Doorbells and CQ head returns come from BAR0 writes at up to one a cycle.
  // A held-off pick or a waiting CQ create therefore stops BAR0 write beats
  // until it has its port, and the beats already taken drain within 5 cycles.
  // A pick held off in the cycle before goes ahead of a waiting create, so
  // the create never adds to the pick bound.
  logic hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_held_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      pick_held_q <= pick_blocked;
      hold_q <= pick_blocked || create_wait;
    end
  end

  assign db_hold_o = hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_sqid_q  <= '0;
      pick_fn_q    <= '0;
      pick_cqid_q  <= '0;
    end else begin
      pick_valid_q <= pick_load;
      if (pick_load) begin
        pick_sqid_q <= pick_index;
        pick_fn_q   <= fn_index(pick_fn);
        pick_cqid_q <= load_cqid;
      end
    end
  end

  // BATCH AND COUNTER CHECK
  count_t queue_limit;
  count_t pool_limit;
  count_t mbx_limit;
  logic   pick_admin;

  assign pick_admin = is_admin(pick_sqid_q);
  assign queue_limit = min_count(pick_fetchable, grant_limit_q);
  assign pool_limit = min_count(clip8(16'(free_slots_q)), clip8(16'(pick_credit)));
  assign mbx_limit = pick_admin ? count_t'(mbx_room_q) : MAX_BATCH;
  assign batch = min_count(min_count(queue_limit, pool_limit), mbx_limit);

  assign commit = pick_valid_q && !stall && ctl_i.fetch[pick_fn_q] && !ctl_i.clear[pick_fn_q] &&
      pick_live && (batch != '0) && (free_tags_q != '0) && !pick_setup;

  // GRANT REGISTER
  // A grant already made keeps its place through a clear of its function
  // while others run, because its slots, tag and mailbox room come back only
  // through sx_sqf.
  logic grant_valid_q;
  sx_grant_t grant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
      grant_q <= '0;
    end else if (clear_all) begin
      grant_valid_q <= 1'b0;
    end else if (commit) begin
      grant_valid_q <= 1'b1;
      grant_q.fn <= pick_fn_q;
      grant_q.sqid <= pick_admin ? '0 : pick_sqid_q;
      grant_q.addr <= {pick_base + BASE_W'(pick_index_ring[IDX_W-1:6]), pick_index_ring[5:0], 6'b0};
      grant_q.count <= batch;
      grant_q.index <= pick_index_ring;
    end else if (grant_ready_i) begin
      grant_valid_q <= 1'b0;
    end
  end

  assign grant_valid_o = grant_valid_q;
  assign grant_o = grant_q;

  // GLOBAL COUNTER UPDATE
  logic [3:0] mbx_spent;

  assign mbx_spent = (commit && pick_admin) ? 4'(batch) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_slots_q <= SLOTS_RESET;
      free_tags_q  <= TAGS_RESET;
      mbx_room_q   <= MBX_RESET;
    end else if (clear_all) begin
      free_slots_q <= SLOTS_RESET;
      free_tags_q  <= TAGS_RESET;
      mbx_room_q   <= MBX_RESET;
    end else begin
      free_slots_q <= free_slots_q - (commit ? SLOT_COUNT_W'(batch) : '0) +
          SLOT_COUNT_W'(ret_slots_q);
      free_tags_q <= free_tags_q - TAG_COUNT_W'(commit) + ret_tag_q;
      mbx_room_q <= MBX_COUNT_W'(4'(mbx_room_q) - mbx_spent + ret_mbx_q);
    end
  end

  // Arbitration burst is 2^value, 7 for no limit, and MRRS allows 128 << mrrs
  // bytes. The per-grant limit is registered with the pick at its load, from
  // the burst of the pick's function in that cycle.
  logic [2:0] load_burst;

  assign load_burst = fw_cfg_i.fn[fn_index(pick_fn)].arb_burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrrs_limit_q  <= COUNT_W'(2);
      grant_limit_q <= COUNT_W'(1);
    end else begin
      mrrs_limit_q <= (pcie_i.mrrs >= 3'd2) ? MAX_BATCH : COUNT_W'(2) << pcie_i.mrrs;
      if (pick_load) begin
        grant_limit_q <=
            min_count(mrrs_limit_q, (load_burst >= 3'd3) ? MAX_BATCH : COUNT_W'(1) << load_burst);
      end
    end
  end

  // RETURNS
  // Returns are registered first and added in the batch stage, so a count
  // is never seen as free before its owner has it back. Slots come back from
  // the free list and from sx_sqf for entries that bind none. Mailbox room
  // comes back from sx_adm, from sx_cmd for an admin entry dropped at the
  // parser and from sx_sqf for one that never reaches it, in any mix in one
  // cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_tag_q   <= '0;
      ret_slots_q <= '0;
      ret_mbx_q   <= '0;
    end else if (clear_all) begin
      ret_tag_q   <= '0;
      ret_slots_q <= '0;
      ret_mbx_q   <= '0;
    end else begin
      ret_tag_q   <= TAG_COUNT_W'(tag_free_i);
      ret_slots_q <= 4'(slot_free_i) + unbound_slots_i;
      ret_mbx_q   <= 4'(mbx_room_free_i) + 4'(adm_drop_i) + unbound_room_i;
    end
  end

  assign idle_o = !pick_valid_q && !grant_valid_q && !sq_busy && !credit_busy && ret_tag_q == '0 &&
      (ret_slots_q == '0) && (ret_mbx_q == '0);

  // Fields this unit does not act on
  logic unused_inputs;
  assign unused_inputs = ^{
    fw_cfg_i,
    pcie_i,
    cc_i,
    admin_sq_cfg_i,
    admin_cq_cfg_i,
    ctl_i.drain,
    ctl_i.run,
    ctl_i.flush,
    ctl_i.flr,
    ctl_i.all,
    sq_cfg_i,
    cq_cfg_i,
    pick_class
  };

`ifndef SYNTHESIS
  // ASSERTIONS
  a_slots_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_slots_q <= SLOTS_RESET);

  a_tags_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_tags_q <= TAGS_RESET);

  a_mbx_bound :
  assert property (@(posedge clk) disable iff (!rst_n) mbx_room_q <= MBX_RESET);

  a_mbx_return_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear_all |-> 4'(mbx_room_q) + ret_mbx_q <= 4'(MBX_RESET) + mbx_spent);

  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctl_i.start));

  a_slots_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> SLOT_COUNT_W'(batch) <= free_slots_q);

  a_tags_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> free_tags_q != '0);

  a_mbx_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && pick_admin |-> MBX_COUNT_W'(batch) <= mbx_room_q);

  a_batch_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> batch >= COUNT_W'(1) && batch <= MAX_BATCH);

  a_batch_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> batch <= pick_fetchable && batch <= grant_limit_q);

  a_no_page_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> 7'(pick_index_ring[5:0]) + 7'(batch) <= 7'd64);

  // Once the deleting SQ has nothing left to fetch, no doorbell gives it more
  a_deleted_sq_stays_empty :
  assert property (@(posedge clk) disable iff (!rst_n) del_q.active && $past(
      del_q.active
  ) && $stable(
      del_q.sqid
  ) && !$past(
      del_waiting
  ) |-> !del_waiting);

  a_no_grant_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> ctl_i.fetch[pick_fn_q]);

  // Consecutive cycles a ready pick has been held off the read ports
  localparam int unsigned PICK_WAIT_LIMIT = 6;

  int unsigned pick_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_wait_q <= 0;
    end else begin
      pick_wait_q <= pick_blocked ? pick_wait_q + 1 : 0;
    end
  end

  a_pick_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_blocked |-> pick_wait_q < PICK_WAIT_LIMIT);

  // Consecutive cycles of the BAR0 hold before this one. A pick and a create
  // can each take the last free cycle of a hold, and a pick that the create
  // holds off extends it by one more.
  localparam int unsigned HOLD_RUN_LIMIT = 8;

  int unsigned hold_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_run_q <= 0;
    end else begin
      hold_run_q <= hold_q ? hold_run_q + 1 : 0;
    end
  end

  a_hold_run_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hold_q |-> hold_run_q < HOLD_RUN_LIMIT);

  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid_o && !grant_ready_i && !clear_all |=> grant_valid_o && $stable(
      grant_o
  ));
`endif

endmodule
