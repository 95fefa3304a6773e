// Exactly-once completion checker for sx_cpl, bound into the unit.
module cpl_once_check
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic clk,
    input logic rst_n,

    input sx_ctl_t    ctl_i,
    input sx_fw_cfg_t fw_cfg_i,
    input sx_qcfg_t   admin_cq_cfg_i,
    input logic       cq_cfg_valid_i,
    input sx_qcfg_t   cq_cfg_i,

    input logic          slot_info_valid_i,
    input sx_slot_info_t slot_info_i,

    input logic          ftl_cpl_valid_i,
    input logic          ftl_cpl_ready_o,
    input sx_ftl_cpl_t   ftl_cpl_i,
    input logic          local_done_valid_i,
    input logic          local_done_ready_o,
    input sx_slot_done_t local_done_i,
    input logic          adm_done_valid_i,
    input logic          adm_done_ready_o,
    input sx_slot_done_t adm_done_i,

    input logic         slot_err_valid_i,
    input sx_slot_err_t slot_err_i,

    input logic        aw_valid_o,
    input logic        aw_ready_i,
    input sx_host_ax_t aw_o,
    input logic        w_valid_o,
    input logic        w_ready_i,
    input sx_host_w_t  w_o,
    input logic        b_valid_i,

    input logic                 slot_free_valid_o,
    input logic [SX_SLOT_W-1:0] slot_free_o
);

  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned F = CFG.functions;
  localparam int unsigned QUEUES = CFG.io_queues + F;  // every CQ, admin CQs first
  localparam int unsigned SLOT_W = SX_SLOT_W;
  localparam int unsigned QID_W = $clog2(QUEUES);
  localparam int unsigned IDX_W = SX_QIDX_W;
  localparam int unsigned STRB_W = SX_STRB_W;
  localparam int unsigned B_COUNT_W = 8;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [QID_W-1:0] qid_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [SX_FN_W-1:0] fn_t;

  // With one function a stray function bit is taken as function 0, as the
  // unit does
  function automatic fn_t fn_of(input fn_t fn);
    return (F == 1) ? '0 : fn;
  endfunction

  // A CQ is named by its function and global number: the admin CQ of each
  // function first, then I/O CQ q at q + F - 1
  function automatic qid_t cq_key(input fn_t fn, input logic [SX_QID_W-1:0] qid);
    if (qid == '0) return (F == 1) ? '0 : qid_t'(fn);
    return qid_t'(qid) + qid_t'(F - 1);
  endfunction

  // The CQE carries the SQID local to the function of the command
  function automatic logic [SX_QID_W-1:0] local_sqid(input logic [SX_QID_W-1:0] sqid,
                                                      input fn_t fn);
    if (F == 1 || sqid == '0) return sqid;
    return sqid - fw_cfg_i.fn[fn].sq_base + 1'b1;
  endfunction

  logic clear_all;
  assign clear_all = (ctl_i.clear == '1);

  // Status after a sticky transfer fault, taken from the NVMe generic codes
  function automatic sx_status_t fault_status(sx_slot_err_e kind, logic [7:0] sc,
                                              sx_status_t given);
    sx_status_t status;
    status = given;
    if (kind == SX_SERR_DATA) begin
      status = '0;
      status.sc = SX_SC_DATA_XFER_ERROR;
    end else if (kind == SX_SERR_PRP_OFFSET) begin
      status = '0;
      status.sc = SX_SC_PRP_OFFSET_INVALID;
      status.dnr = 1'b1;
    end else if (kind == SX_SERR_CODE) begin
      status = '0;
      status.sc = sc;
      status.dnr = !(sc inside {8'h04, 8'h07, 8'h08});
    end
    return status;
  endfunction

  // APPEND SEEN AT THE PORTS
  logic ftl_take;
  logic local_take;
  logic adm_take;
  logic append_now;
  slot_t append_slot;
  sx_status_t append_status;
  logic [31:0] append_dw0;

  assign ftl_take   = ftl_cpl_valid_i && ftl_cpl_ready_o && ftl_cpl_i.kind == SX_CPL_SLOT;
  assign local_take = local_done_valid_i && local_done_ready_o;
  assign adm_take   = adm_done_valid_i && adm_done_ready_o;
  assign append_now = ftl_take || local_take || adm_take;

  always_comb begin
    append_slot = slot_t'(ftl_cpl_i.slot);
    append_status = ftl_cpl_i.status;
    append_dw0 = '0;
    if (local_take) begin
      append_slot = slot_t'(local_done_i.slot);
      append_status = local_done_i.status;
      append_dw0 = local_done_i.dw0;
    end else if (adm_take) begin
      append_slot = slot_t'(adm_done_i.slot);
      append_status = adm_done_i.status;
      append_dw0 = adm_done_i.dw0;
    end
  end

  // SHADOW PER SLOT
  // A slot is parsed once slot_info names it, pending from its append until
  // it leaves on slot_free_o. Older holds the slots pending on the same CQ
  // when it was appended.
  logic         [SLOTS-1:0] parsed_q;
  logic         [SLOTS-1:0] pending_q;
  logic         [SLOTS-1:0] older_q         [SLOTS];
  logic         [     15:0] cid_q           [SLOTS];
  logic         [SX_QID_W-1:0] sqid_q       [SLOTS];
  fn_t                      fn_q            [SLOTS];
  qid_t                     cq_q            [SLOTS];
  sx_status_t               status_q        [SLOTS];
  logic         [     31:0] dw0_q           [SLOTS];
  sx_slot_err_e             err_kind_q      [SLOTS];
  logic         [      7:0] err_sc_q        [SLOTS];
  slot_t                    free_slot;
  logic         [SLOTS-1:0] same_cq_pending;

  assign free_slot = slot_t'(slot_free_o);

  always_comb begin
    for (int s = 0; s < int'(SLOTS); s++) begin
      same_cq_pending[s] = pending_q[s] && cq_q[s] == cq_q[append_slot] &&
          !(slot_free_valid_o && free_slot == slot_t'(s));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parsed_q  <= '0;
      pending_q <= '0;
      for (int s = 0; s < int'(SLOTS); s++) begin
        older_q[s]    <= '0;
        cid_q[s]      <= '0;
        sqid_q[s]     <= '0;
        fn_q[s]       <= '0;
        cq_q[s]       <= '0;
        status_q[s]   <= '0;
        dw0_q[s]      <= '0;
        err_kind_q[s] <= SX_SERR_NONE;
        err_sc_q[s]   <= '0;
      end
    end else begin
      // A freed slot is no longer older than anything, even once reused
      if (slot_free_valid_o) begin
        pending_q[free_slot] <= 1'b0;
        for (int s = 0; s < int'(SLOTS); s++) begin
          older_q[s][free_slot] <= 1'b0;
        end
      end

      // The first fault after slot_info is kept
      if (slot_err_valid_i && err_kind_q[slot_t'(slot_err_i.slot)] == SX_SERR_NONE) begin
        err_kind_q[slot_t'(slot_err_i.slot)] <= slot_err_i.kind;
        err_sc_q[slot_t'(slot_err_i.slot)]   <= slot_err_i.sc;
      end

      if (slot_info_valid_i) begin
        parsed_q[slot_t'(slot_info_i.slot)]   <= 1'b1;
        cid_q[slot_t'(slot_info_i.slot)]      <= slot_info_i.cid;
        sqid_q[slot_t'(slot_info_i.slot)]     <= slot_info_i.sqid;
        fn_q[slot_t'(slot_info_i.slot)]       <= fn_of(slot_info_i.fn);
        cq_q[slot_t'(slot_info_i.slot)]       <= cq_key(slot_info_i.fn, slot_info_i.cqid);
        err_kind_q[slot_t'(slot_info_i.slot)] <= SX_SERR_NONE;
      end

      if (append_now && !clear_all) begin
        parsed_q[append_slot]  <= 1'b0;
        pending_q[append_slot] <= 1'b1;
        older_q[append_slot]   <= same_cq_pending;
        status_q[append_slot]  <= append_status;
        dw0_q[append_slot]     <= append_dw0;
      end
    end
  end

  // CQ MODEL
  // Tail and phase advance once per CQE written, from the queue's own
  // configuration.
  logic [QUEUES-1:0] cq_exists_q;
  logic [SX_HADDR_W-1:12] cq_base_q[QUEUES];
  idx_t cq_size_q[QUEUES];
  idx_t cq_tail_q[QUEUES];
  logic [QUEUES-1:0] cq_phase_q;
  fn_t cq_fn_q[QUEUES];
  logic [QUEUES-1:0] cfg_touch;
  logic [QUEUES-1:0] cq_clear;
  logic io_hit;
  qid_t io_cq;

  // An admin CQ is loaded by its function's start, an I/O CQ by a set-up
  always_comb begin
    io_hit = cq_cfg_valid_i && cq_cfg_i.qid != '0 && 32'(cq_cfg_i.qid) <= CFG.io_queues;
    io_cq = cq_key(cq_cfg_i.fn, cq_cfg_i.qid);
    for (int q = 0; q < int'(QUEUES); q++) begin
      cfg_touch[q] = (q < int'(F) && ctl_i.start[q]) || (io_hit && io_cq == qid_t'(q));
      cq_clear[q] = ctl_i.clear[(q < int'(F)) ? fn_t'(q) : fn_of(cq_fn_q[q])];
    end
  end

  // CQE WRITES
  // AW and W of one CQE may be taken in different cycles. The written CQE is
  // held until its slot is freed, one cycle after both are taken.
  logic aw_take;
  logic w_take;
  logic aw_seen_q;
  logic w_seen_q;
  logic [SX_HOST_ADDR_W-1:0] aw_addr_q;
  logic [127:0] cqe_now;
  logic [127:0] cqe_q;
  logic [SX_HOST_ADDR_W-1:0] lane_offset;
  logic write_done;
  logic written_q;
  logic [127:0] written_cqe_q;
  logic [SX_HOST_ADDR_W-1:0] written_addr_q;
  logic [SX_HOST_ADDR_W-1:0] w_lane_q;  // byte lane of the CQE in its W beat
  logic [SX_HOST_ADDR_W-1:0] written_lane_q;
  logic [B_COUNT_W-1:0] b_owed_q;
  logic [F-1:0] drain_seen_q;  // a drain of the function has been seen
  logic free_drained;
  logic [QUEUES-1:0] cq_drained;

  assign aw_take = aw_valid_o && aw_ready_i;
  assign w_take = w_valid_o && w_ready_i;
  assign write_done = (aw_take || w_take) && (aw_seen_q || aw_take) && (w_seen_q || w_take);

  always_comb begin
    lane_offset = '0;
    for (int lane = STRB_W - 16; lane >= 0; lane -= 16) begin
      if (w_o.strb[lane]) begin
        lane_offset = SX_HOST_ADDR_W'(lane);
      end
    end
    cqe_now = w_o.data[lane_offset[$clog2(STRB_W)-1:0]*8+:128];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_seen_q <= 1'b0;
      w_seen_q <= 1'b0;
      aw_addr_q <= '0;
      cqe_q <= '0;
      written_q <= 1'b0;
      written_cqe_q <= '0;
      written_addr_q <= '0;
      w_lane_q <= '0;
      written_lane_q <= '0;
      b_owed_q <= '0;
      drain_seen_q <= '0;
      cq_exists_q <= '0;
      cq_phase_q <= '0;
      for (int q = 0; q < int'(QUEUES); q++) begin
        cq_base_q[q] <= '0;
        cq_size_q[q] <= '0;
        cq_tail_q[q] <= '0;
        cq_fn_q[q] <= '0;
      end
    end else begin
      drain_seen_q <= drain_seen_q | ctl_i.drain;
      b_owed_q <= b_owed_q + B_COUNT_W'(write_done) - B_COUNT_W'(b_valid_i);

      if (aw_take) begin
        aw_addr_q <= aw_o.addr;
      end
      if (w_take) begin
        cqe_q <= cqe_now;
        w_lane_q <= lane_offset;
      end
      if (write_done) begin
        aw_seen_q <= 1'b0;
        w_seen_q <= 1'b0;
        written_q <= 1'b1;
        written_cqe_q <= w_take ? cqe_now : cqe_q;
        written_addr_q <= aw_take ? aw_o.addr : aw_addr_q;
        written_lane_q <= w_take ? lane_offset : w_lane_q;
      end else begin
        aw_seen_q <= aw_seen_q || aw_take;
        w_seen_q  <= w_seen_q || w_take;
        if (slot_free_valid_o) begin
          written_q <= 1'b0;
        end
      end

      for (int q = 0; q < int'(QUEUES); q++) begin
        if (cq_clear[q]) begin
          cq_exists_q[q] <= 1'b0;
        end else if (q < int'(F) && ctl_i.start[q]) begin
          cq_exists_q[q] <= 1'b1;
          cq_fn_q[q]     <= fn_t'(q);
          cq_base_q[q]   <= admin_cq_cfg_i.base;
          cq_size_q[q]   <= admin_cq_cfg_i.size;
          cq_tail_q[q]   <= '0;
          cq_phase_q[q]  <= 1'b1;
        end else if (io_hit && io_cq == qid_t'(q)) begin
          cq_exists_q[q] <= cq_cfg_i.create;
          if (cq_cfg_i.create) begin
            cq_fn_q[q]    <= fn_of(cq_cfg_i.fn);
            cq_base_q[q]  <= cq_cfg_i.base;
            cq_size_q[q]  <= cq_cfg_i.size;
            cq_tail_q[q]  <= '0;
            cq_phase_q[q] <= 1'b1;
          end
        end else if (slot_free_valid_o && written_q && cq_q[free_slot] == qid_t'(q)) begin
          cq_tail_q[q] <= (cq_tail_q[q] == cq_size_q[q]) ? '0 : cq_tail_q[q] + 1'b1;
          if (cq_tail_q[q] == cq_size_q[q]) begin
            cq_phase_q[q] <= !cq_phase_q[q];
          end
        end
      end
    end
  end

  // EXPECTED CQE
  qid_t free_cq;
  sx_status_t expected_status;
  logic [127:0] expected_cqe;
  logic [127:0] cqe_mask;
  logic [SX_HOST_ADDR_W-1:0] expected_addr;

  assign free_cq = cq_q[free_slot];
  assign free_drained = drain_seen_q[fn_of(fn_q[free_slot])];

  always_comb begin
    for (int q = 0; q < int'(QUEUES); q++) begin
      cq_drained[q] = drain_seen_q[fn_of(cq_fn_q[q])];
    end
  end
  assign expected_status = fault_status(
      err_kind_q[free_slot], err_sc_q[free_slot], status_q[free_slot]
  );

  // The SQ head field comes from sx_arb through a lookup and is not modelled.
  always_comb begin
    expected_cqe = '0;
    expected_cqe[31:0] = dw0_q[free_slot];
    expected_cqe[95:80] = 16'(local_sqid(sqid_q[free_slot], fn_q[free_slot]));
    expected_cqe[111:96] = cid_q[free_slot];
    expected_cqe[112] = cq_phase_q[free_cq];
    expected_cqe[127:113] = expected_status;
    cqe_mask = '1;
    cqe_mask[79:64] = '0;
    cqe_mask[112] = !free_drained;
    expected_addr = {12'h000, cq_base_q[free_cq], 12'h000} + (SX_HOST_ADDR_W'(cq_tail_q[free_cq]) << 4);
  end

  // ENVIRONMENT
  logic [QUEUES-1:0] cq_in_use;
  logic cfg_safe;
  logic info_ok;
  logic sources_ok;
  logic err_ok;
  logic b_ok;
  logic clear_ok;
  logic start_ok;
  logic cfg_not_cleared;
  logic range_stable;
  logic [SLOTS-1:0] on_cleared;

  always_comb begin
    cq_in_use = '0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      if (parsed_q[s] || pending_q[s]) begin
        cq_in_use[cq_q[s]] = 1'b1;
      end
    end
  end

  function automatic logic source_slot_ok(logic valid, slot_t slot);
    return !valid || (parsed_q[slot] && !pending_q[slot]);
  endfunction

  assign cfg_safe = (cfg_touch & cq_in_use) == '0;
  assign info_ok = !slot_info_valid_i || (!pending_q[slot_t'(slot_info_i.slot)] &&
      32'(slot_info_i.cqid) <= CFG.io_queues &&
      cq_exists_q[cq_key(slot_info_i.fn, slot_info_i.cqid)] &&
      cq_fn_q[cq_key(slot_info_i.fn, slot_info_i.cqid)] == fn_of(slot_info_i.fn) &&
      !cfg_touch[cq_key(slot_info_i.fn, slot_info_i.cqid)] &&
      !(append_now && append_slot == slot_t'(slot_info_i.slot)) &&
      !(slot_err_valid_i && slot_err_i.slot == slot_info_i.slot));
  assign sources_ok = source_slot_ok(
      ftl_cpl_valid_i && ftl_cpl_i.kind == SX_CPL_SLOT, slot_t'(ftl_cpl_i.slot)
  ) && source_slot_ok(
      local_done_valid_i, slot_t'(local_done_i.slot)
  ) && source_slot_ok(
      adm_done_valid_i, slot_t'(adm_done_i.slot)
  ) && !(ftl_cpl_valid_i && ftl_cpl_i.kind == SX_CPL_SLOT && local_done_valid_i && ftl_cpl_i.slot ==
         local_done_i.slot) && !(ftl_cpl_valid_i && ftl_cpl_i.kind == SX_CPL_SLOT &&
                                 adm_done_valid_i && ftl_cpl_i.slot == adm_done_i.slot) &&
      !(local_done_valid_i && adm_done_valid_i && local_done_i.slot == adm_done_i.slot);
  assign err_ok = !slot_err_valid_i ||
      (parsed_q[slot_t'(slot_err_i.slot)] && !pending_q[slot_t'(slot_err_i.slot)]);
  assign b_ok = !b_valid_i || b_owed_q != '0;
  // A clear finds no slot of its function in the unit
  always_comb begin
    for (int s = 0; s < int'(SLOTS); s++) begin
      on_cleared[s] = (parsed_q[s] || pending_q[s]) && ctl_i.clear[fn_of(fn_q[s])];
    end
  end

  assign clear_ok = (ctl_i.clear == '0) || (on_cleared == '0 &&
      !(slot_info_valid_i && ctl_i.clear[fn_of(slot_info_i.fn)]));

  // sx_ctl starts one function per cycle
  assign start_ok = (ctl_i.start & (ctl_i.start - 1'b1)) == '0;

  // The SQ range of a function changes only while no slot of it is in the
  // unit, because ranges change only while their function is disabled
  logic [F-1:0] fn_in_use;
  logic [F-1:0][$bits(fw_cfg_i.fn[0].sq_base)-1:0] sq_base_q;

  always_comb begin
    fn_in_use = '0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      if (parsed_q[s] || pending_q[s]) begin
        fn_in_use[fn_of(fn_q[s])] = 1'b1;
      end
    end
    range_stable = 1'b1;
    for (int f = 0; f < int'(F); f++) begin
      if (fn_in_use[f] && fw_cfg_i.fn[f].sq_base != sq_base_q[f]) begin
        range_stable = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_base_q <= '0;
    end else begin
      for (int f = 0; f < int'(F); f++) begin
        sq_base_q[f] <= fw_cfg_i.fn[f].sq_base;
      end
    end
  end

  // A CQ is never set up in the cycle that clears its function
  assign cfg_not_cleared = (cfg_touch & cq_clear) == '0 &&
      !(io_hit && ctl_i.clear[fn_of(cq_cfg_i.fn)]);

  // INVARIANTS
  // The induction proof needs the unit's pipeline, lists and turn queue tied
  // to the shadow above. Each slot that is pending sits in exactly one place,
  // and rank orders the places from the oldest (being freed) to the newest
  // (the CQID read after its append).
  localparam int unsigned QDEPTH = 4;
  localparam int unsigned RANK_W = 16;

  logic [SLOTS-1:0] at_free;
  logic [SLOTS-1:0] at_queue;
  logic [SLOTS-1:0] at_read;
  logic [SLOTS-1:0] at_link;
  logic [SLOTS-1:0] at_list;
  logic [SLOTS-1:0] on_chain;
  logic [RANK_W-1:0] rank[SLOTS];
  logic [RANK_W-1:0] list_length[QUEUES];
  logic queue_ok;
  logic pipe_ok;
  logic list_ok;
  logic order_ok;
  logic turn_ok;

  always_comb begin
    logic [QDEPTH-1:0] queue_index;
    slot_t cursor;
    slot_t queued;

    at_free = '0;
    at_queue = '0;
    at_read = '0;
    at_link = '0;
    queue_ok = (32'(u_out.queue_count_q) <= QDEPTH) &&
        (2'(u_out.queue_write_q - u_out.queue_read_q) == 2'(u_out.queue_count_q));
    pipe_ok = 1'b1;
    list_ok = 1'b1;
    order_ok = 1'b1;
    for (int t = 0; t < int'(SLOTS); t++) begin
      rank[t] = '0;
    end

    if (slot_free_valid_o) begin
      at_free[free_slot] = 1'b1;
    end

    for (int k = 0; k < int'(QDEPTH); k++) begin
      queue_index = QDEPTH'(u_out.queue_read_q + 2'(k));
      queued = u_out.queue_q[queue_index[1:0]].slot;
      if (k < int'(u_out.queue_count_q)) begin
        if (at_queue[queued] || at_free[queued] || !pending_q[queued] ||
            u_out.queue_q[queue_index[1:0]].cq != cq_q[queued] ||
            fn_of(u_out.queue_q[queue_index[1:0]].fn) != fn_q[queued]) begin
          queue_ok = 1'b0;
        end
        at_queue[queued] = 1'b1;
        rank[queued] = RANK_W'(1 + k);
      end
    end

    if (sx_cpl.read_valid_q) begin
      at_read[sx_cpl.read_slot_q] = 1'b1;
      rank[sx_cpl.read_slot_q] = RANK_W'(2 + QDEPTH + 2 * SLOTS);
      if (!pending_q[sx_cpl.read_slot_q] || at_queue[sx_cpl.read_slot_q] || at_free[sx_cpl.read_slot_q] ||
          sx_cpl.cqid_rdata != cq_q[sx_cpl.read_slot_q]) begin
        pipe_ok = 1'b0;
      end
    end

    if (sx_cpl.link_valid_q) begin
      at_link[sx_cpl.link_slot_q] = 1'b1;
      rank[sx_cpl.link_slot_q] = RANK_W'(1 + QDEPTH + 2 * SLOTS);
      if (!pending_q[sx_cpl.link_slot_q] || at_queue[sx_cpl.link_slot_q] || at_free[sx_cpl.link_slot_q] ||
          at_read[sx_cpl.link_slot_q] || sx_cpl.link_cq_q != cq_q[sx_cpl.link_slot_q]) begin
        pipe_ok = 1'b0;
      end
    end

    for (int t = 0; t < int'(SLOTS); t++) begin
      if ((parsed_q[t] || pending_q[t]) && qid_t'(u_parsed.g_flops.mem[t]) != cq_q[t]) begin
        pipe_ok = 1'b0;
      end
      if (parsed_q[t] && pending_q[t]) begin
        pipe_ok = 1'b0;
      end
      if ((parsed_q[t] || pending_q[t]) &&
          (!cq_exists_q[cq_q[t]] || cq_fn_q[cq_q[t]] != fn_q[t])) begin
        pipe_ok = 1'b0;
      end
    end

    // The unit and the model agree on the function of every CQ
    for (int q = 0; q < int'(QUEUES); q++) begin
      if (cq_exists_q[q] && fn_of(sx_cpl.u_cq.cq_fn[q]) != cq_fn_q[q]) begin
        pipe_ok = 1'b0;
      end
    end

    at_list = pending_q & ~at_free & ~at_queue & ~at_read & ~at_link;

    // Each list, from its head (or the link read in flight) along the links
    on_chain = '0;
    for (int q = 0; q < int'(QUEUES); q++) begin
      list_length[q] = '0;
      for (int t = 0; t < int'(SLOTS); t++) begin
        if (at_list[t] && cq_q[t] == qid_t'(q)) begin
          list_length[q] = list_length[q] + 1'b1;
        end
      end

      if (u_list.next_valid_q && u_list.next_cq_q == qid_t'(q)) begin
        cursor = slot_t'(u_list.link_rdata);
      end else begin
        cursor = u_list.head_q[q];
      end

      if (u_list.nonempty_q[q] != (list_length[q] != '0)) begin
        list_ok = 1'b0;
      end
      if (u_list.in_flight_q[q] != ((u_list.pop_valid_q && u_list.pop_cq_q == qid_t'(q)) ||
                                    (u_list.next_valid_q && u_list.next_cq_q == qid_t'(q)))) begin
        list_ok = 1'b0;
      end

      for (int i = 0; i < int'(SLOTS); i++) begin
        if (i < int'(list_length[q])) begin
          if (!at_list[cursor] || on_chain[cursor] || cq_q[cursor] != qid_t'(q)) begin
            list_ok = 1'b0;
          end
          on_chain[cursor] = 1'b1;
          rank[cursor] = RANK_W'(1 + QDEPTH + i);
          if (i == int'(list_length[q]) - 1 && u_list.tail_q[q] != cursor) begin
            list_ok = 1'b0;
          end
          cursor = slot_t'(u_list.u_link.g_flops.mem[cursor]);
        end
      end
    end

    if (u_list.pop_valid_q && u_list.next_valid_q && u_list.pop_cq_q == u_list.next_cq_q) begin
      list_ok = 1'b0;
    end

    // An older slot of the same CQ is always nearer the front.
    for (int a = 0; a < int'(SLOTS); a++) begin
      for (int b = 0; b < int'(SLOTS); b++) begin
        if (older_q[a][b] && (!pending_q[b] || a == b)) begin
          order_ok = 1'b0;
        end
        if (pending_q[a] && pending_q[b] && older_q[a][b] &&
            (cq_q[a] != cq_q[b] || rank[b] >= rank[a])) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  // CQ STATE OF THE UNIT
  // On the client the I/O CQ sizes sit in two RAMs, which must agree, and a
  // pop advances its CQ's tail and phase a cycle late, so the pending advance
  // is applied here.
  localparam bit SIZE_IN_RAM = (CFG.io_queues >= 64);

  idx_t unit_size[QUEUES];
  idx_t unit_tail[QUEUES];
  logic [QUEUES-1:0] unit_phase;
  logic [QUEUES-1:0] size_copies_agree;

  if (SIZE_IN_RAM) begin : g_size_ram
    logic [15:0] pop_copy;
    logic [15:0] db_copy;

    always_comb begin
      pop_copy = '0;
      db_copy  = '0;
      for (int q = 0; q < int'(QUEUES); q++) begin
        size_copies_agree[q] = 1'b1;
        if (q < int'(F)) begin
          unit_size[q] = sx_cpl.u_cq.size_q[q%F];
        end else begin
          // A create is written to both RAMs a cycle late
          pop_copy = sx_cpl.u_cq.g_size_ram.u_pop_size.g_flops.mem[q%CFG.io_queues];
          db_copy = sx_cpl.u_cq.g_size_ram.u_db_size.g_flops.mem[q%CFG.io_queues];
          if (sx_cpl.u_cq.g_size_ram.size_write_q &&
              32'(sx_cpl.u_cq.g_size_ram.size_waddr_q) == q % CFG.io_queues) begin
            pop_copy = 16'(sx_cpl.u_cq.g_size_ram.size_wdata_q);
            db_copy  = 16'(sx_cpl.u_cq.g_size_ram.size_wdata_q);
          end
          unit_size[q] = idx_t'(pop_copy);
          size_copies_agree[q] = (pop_copy == db_copy);
        end
        unit_tail[q] = sx_cpl.u_cq.tail_zero_q[q] ? '0 : sx_cpl.u_cq.alloc_tail_q[q];
        unit_phase[q] = sx_cpl.u_cq.alloc_phase_q[q];
        if (sx_cpl.u_cq.advance_valid && sx_cpl.u_cq.advance_cq == qid_t'(q)) begin
          unit_tail[q] = sx_cpl.u_cq.advance_tail_next;
          unit_phase[q] = unit_phase[q] ^ sx_cpl.u_cq.advance_wrap;
        end
      end
    end
  end else begin : g_size_flops
    always_comb begin
      for (int q = 0; q < int'(QUEUES); q++) begin
        unit_size[q] = sx_cpl.u_cq.size_q[q];
        size_copies_agree[q] = 1'b1;
        unit_tail[q] = sx_cpl.u_cq.tail_zero_q[q] ? '0 : sx_cpl.u_cq.alloc_tail_q[q];
        unit_phase[q] = sx_cpl.u_cq.alloc_phase_q[q];
      end
    end
  end

  // CQE DATA INVARIANTS
  // The slot RAMs hold the shadow's fields, the turn's RAM outputs and
  // capture hold those of the queue head, and the queued entries of a CQ
  // follow the modelled tail one after the other.
  logic data_ok;
  logic place_ok;

  always_comb begin
    slot_t head_slot;
    qid_t head_cq;
    idx_t position[QUEUES];
    logic phase[QUEUES];
    logic [QDEPTH-1:0] queue_index;
    slot_t queued;
    qid_t queued_cq;

    data_ok = 1'b1;
    place_ok = 1'b1;
    head_slot = u_out.head.slot;
    head_cq = u_out.head.cq;

    for (int t = 0; t < int'(SLOTS); t++) begin
      if ((parsed_q[t] || pending_q[t]) && !cq_exists_q[cq_q[t]]) begin
        data_ok = 1'b0;
      end
      if ((parsed_q[t] || pending_q[t]) &&
          (sx_cpl.u_parsed.g_flops.mem[t] >> $bits(qid_t)) != {cid_q[t], SX_QID_W'(sqid_q[t])}) begin
        data_ok = 1'b0;
      end
      if (pending_q[t] && (sx_cpl.u_result.g_flops.mem[t] >> ($bits(sx_slot_err_e) + 8)) !=
                          {status_q[t], dw0_q[t]}) begin
        data_ok = 1'b0;
      end
      if ((parsed_q[t] || pending_q[t]) &&
          sx_cpl.fault_q[t] != (err_kind_q[t] != SX_SERR_NONE)) begin
        data_ok = 1'b0;
      end
      if ((parsed_q[t] || pending_q[t]) && sx_cpl.fault_q[t] &&
          sx_cpl.u_result.g_flops.mem[t][$bits(sx_slot_err_e)+7:0] != {err_kind_q[t], err_sc_q[t]}) begin
        data_ok = 1'b0;
      end
    end

    for (int q = F; q < int'(QUEUES); q++) begin
      if (cq_exists_q[q] &&
          sx_cpl.u_cq.u_fields.g_flops.mem[q-F][SX_HADDR_W-12+SX_VEC_W:SX_VEC_W+1] !=
          cq_base_q[q]) begin
        data_ok = 1'b0;
      end
    end
    for (int q = 0; q < int'(F); q++) begin
      if (cq_exists_q[q] &&
          sx_cpl.u_cq.u_admin_fields.g_flops.mem[q] !=
          cq_base_q[q]) begin
        data_ok = 1'b0;
      end
    end
    for (int q = 0; q < int'(QUEUES); q++) begin
      if (sx_cpl.u_cq.valid_q[q] != cq_exists_q[q] ||
          (cq_exists_q[q] && (unit_size[q] != cq_size_q[q] || !size_copies_agree[q]))) begin
        data_ok = 1'b0;
      end
    end

    if (u_out.reading_q || u_out.loaded_q) begin
      if ((u_out.reading_q && sx_cpl.info_rdata != {cid_q[head_slot], sqid_q[head_slot]}) ||
          (u_out.loaded_q && sx_cpl.turn_info_q !=
           {cid_q[head_slot], local_sqid(sqid_q[head_slot], fn_q[head_slot])}) ||
          sx_cpl.done_rdata != {status_q[head_slot], dw0_q[head_slot]} || sx_cpl.fault_forward_q ||
          (sx_cpl.fault_q[head_slot] &&
           sx_cpl.fault_rdata != {err_kind_q[head_slot], err_sc_q[head_slot]}) ||
          sx_cpl.u_cq.field_admin_q != (32'(head_cq) < F) ||
          (32'(head_cq) >= F && sx_cpl.u_cq.fields_rdata.base != cq_base_q[head_cq]) ||
          (32'(head_cq) < F && sx_cpl.u_cq.admin_rdata.base != cq_base_q[head_cq])) begin
        data_ok = 1'b0;
      end
    end
    if (u_out.loaded_q && sx_cpl.turn_status_q !=
        fault_status(err_kind_q[head_slot], err_sc_q[head_slot], status_q[head_slot])) begin
      data_ok = 1'b0;
    end
    if (aw_seen_q && aw_addr_q != SX_HOST_ADDR_W'(sx_cpl.turn_addr)) begin
      data_ok = 1'b0;
    end
    if (w_seen_q && cqe_q != sx_cpl.turn_cqe) begin
      data_ok = 1'b0;
    end
    if (written_q && ((written_cqe_q & cqe_mask) != (expected_cqe & cqe_mask) ||
                      (!free_drained && written_addr_q != expected_addr) ||
                      written_lane_q != (written_addr_q & SX_HOST_ADDR_W'(STRB_W - 1)))) begin
      data_ok = 1'b0;
    end

    // Entries from the modelled tail, the freed one first when it was written
    for (int q = 0; q < int'(QUEUES); q++) begin
      position[q] = cq_tail_q[q];
      phase[q] = cq_phase_q[q];
      if (written_q && slot_free_valid_o && cq_q[free_slot] == qid_t'(q)) begin
        phase[q] = (position[q] == cq_size_q[q]) ? !phase[q] : phase[q];
        position[q] = (position[q] == cq_size_q[q]) ? '0 : position[q] + 1'b1;
      end
    end
    for (int k = 0; k < int'(QDEPTH); k++) begin
      queue_index = QDEPTH'(u_out.queue_read_q + 2'(k));
      queued = u_out.queue_q[queue_index[1:0]].slot;
      queued_cq = u_out.queue_q[queue_index[1:0]].cq;
      if (k < int'(u_out.queue_count_q)) begin
        if (!cq_drained[queued_cq] &&
            (u_out.queue_q[queue_index[1:0]].entry != position[queued_cq] ||
             u_out.queue_q[queue_index[1:0]].phase != phase[queued_cq])) begin
          place_ok = 1'b0;
        end
        phase[queued_cq] = (position[queued_cq] == cq_size_q[queued_cq]) ? !phase[queued_cq] :
            phase[queued_cq];
        position[queued_cq] = (position[queued_cq] == cq_size_q[queued_cq]) ? '0 :
            position[queued_cq] + 1'b1;
      end
    end
    for (int q = 0; q < int'(QUEUES); q++) begin
      if (cq_exists_q[q] && !cq_drained[q] && (unit_tail[q] != position[q] ||
                             unit_phase[q] != phase[q] ||
                             cq_tail_q[q] > cq_size_q[q])) begin
        place_ok = 1'b0;
      end
    end
  end

  // The offer steps one way, and the checker's half-taken write is the unit's.
  assign turn_ok = (!u_out.reading_q || (u_out.head_valid && !u_out.loaded_q)) &&
      (!u_out.loaded_q || u_out.head_valid) && (!u_out.offered_q || u_out.loaded_q) &&
      (!u_out.aw_done_q || u_out.offered_q) && (!u_out.w_done_q || u_out.offered_q) &&
      (aw_seen_q == u_out.aw_done_q) && (w_seen_q == u_out.w_done_q) &&
      (!written_q || slot_free_valid_o);

  // PROPERTIES
  logic free_was_appended;
  logic free_in_order;
  logic free_has_cqe;
  logic cqe_matches;
  logic cqe_in_place;
  logic one_write_per_free;

  assign free_was_appended = !slot_free_valid_o || pending_q[free_slot];
  assign free_in_order = !slot_free_valid_o || (older_q[free_slot] & pending_q) == '0;
  assign free_has_cqe = !slot_free_valid_o || free_drained || written_q;
  assign cqe_matches = !(slot_free_valid_o && written_q) ||
      (written_cqe_q & cqe_mask) == (expected_cqe & cqe_mask);
  assign cqe_in_place = !(slot_free_valid_o && written_q) || free_drained ||
      written_addr_q == expected_addr;
  assign one_write_per_free = !written_q || slot_free_valid_o || !write_done;

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
    assume (cfg_safe);
    assume (info_ok);
    assume (sources_ok);
    assume (err_ok);
    assume (b_ok);
    assume (clear_ok);
    assume (start_ok);
    assume (cfg_not_cleared);
    assume (range_stable);
    // The CQE contents take most of the solver time, so they are proved in a
    // run of their own.
    if (rst_n) begin
`ifdef CPL_CQE
      assert (cqe_matches);
      assert (cqe_in_place);
      assert (data_ok);
      assert (place_ok);
`else
      assert (free_was_appended);
      assert (free_in_order);
      assert (free_has_cqe);
      assert (one_write_per_free);
`endif
      assert (queue_ok);
      assert (pipe_ok);
      assert (list_ok);
      assert (order_ok);
      assert (turn_ok);
    end
  end
`else
  // Simulation runs the environment rules as checks on the testbench.
  e_cfg_safe :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_safe);

  e_info_ok :
  assert property (@(posedge clk) disable iff (!rst_n) slot_info_valid_i |-> info_ok);

  e_sources_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftl_cpl_valid_i || local_done_valid_i || adm_done_valid_i |-> sources_ok);

  e_err_ok :
  assert property (@(posedge clk) disable iff (!rst_n) slot_err_valid_i |-> err_ok);

  e_b_ok :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_i |-> b_owed_q != '0);

  e_clear_ok :
  assert property (@(posedge clk) disable iff (!rst_n) clear_ok);

  e_cfg_not_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_not_cleared);

  e_range_stable :
  assert property (@(posedge clk) disable iff (!rst_n) range_stable);

  e_start_ok :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctl_i.start));

  a_free_was_appended :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free_valid_o |-> pending_q[free_slot]);

  a_free_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_free_valid_o |-> (older_q[free_slot] & pending_q) == '0);

  a_free_has_cqe :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_free_valid_o && !free_drained |-> written_q);

  a_cqe_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_free_valid_o && written_q |-> (written_cqe_q & cqe_mask) == (expected_cqe & cqe_mask));

  a_cqe_in_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_free_valid_o && written_q && !free_drained |-> written_addr_q == expected_addr);

  a_one_write_per_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_done && written_q |-> slot_free_valid_o);

  a_queue_ok :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ok);

  a_pipe_ok :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_ok);

  a_list_ok :
  assert property (@(posedge clk) disable iff (!rst_n) list_ok);

  a_order_ok :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  a_turn_ok :
  assert property (@(posedge clk) disable iff (!rst_n) turn_ok);

  a_data_ok :
  assert property (@(posedge clk) disable iff (!rst_n) data_ok);

  a_place_ok :
  assert property (@(posedge clk) disable iff (!rst_n) place_ok);

  a_not_pending_after_free :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free_valid_o |=> !pending_q[$past(
      free_slot
  )]);
`endif

endmodule

bind sx_cpl cpl_once_check #(
    .CFG(CFG)
) u_once_check (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_i             (ctl_i),
    .fw_cfg_i          (fw_cfg_i),
    .admin_cq_cfg_i    (admin_cq_cfg_i),
    .cq_cfg_valid_i    (cq_cfg_valid_i),
    .cq_cfg_i          (cq_cfg_i),
    .slot_info_valid_i (slot_info_valid_i),
    .slot_info_i       (slot_info_i),
    .ftl_cpl_valid_i   (ftl_cpl_valid_i),
    .ftl_cpl_ready_o   (ftl_cpl_ready_o),
    .ftl_cpl_i         (ftl_cpl_i),
    .local_done_valid_i(local_done_valid_i),
    .local_done_ready_o(local_done_ready_o),
    .local_done_i      (local_done_i),
    .adm_done_valid_i  (adm_done_valid_i),
    .adm_done_ready_o  (adm_done_ready_o),
    .adm_done_i        (adm_done_i),
    .slot_err_valid_i  (slot_err_valid_i),
    .slot_err_i        (slot_err_i),
    .aw_valid_o        (aw_valid_o),
    .aw_ready_i        (aw_ready_i),
    .aw_o              (aw_o),
    .w_valid_o         (w_valid_o),
    .w_ready_i         (w_ready_i),
    .w_o               (w_o),
    .b_valid_i         (b_valid_i),
    .slot_free_valid_o (slot_free_valid_o),
    .slot_free_o       (slot_free_o)
);

// The bypass case of the pending lists that the proofs must reach, and the
// link read and write that must never meet on one slot.
module cpl_list_cover
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         pop_empties,
    input logic                         append_valid_i,
    input logic                         append_same_cq,
    input logic                         link_read,
    input logic                         link_write,
    input logic [$clog2(CFG.slots)-1:0] link_read_addr,
    input logic [$clog2(CFG.slots)-1:0] link_write_addr
);

  logic append_to_emptying;
  logic link_apart;

  assign append_to_emptying = pop_empties && append_valid_i && append_same_cq;
  assign link_apart = !(link_read && link_write && link_read_addr == link_write_addr);

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      cover (append_to_emptying);
`ifndef CPL_CQE
      assert (link_apart);
`endif
    end
  end
`else
  c_append_to_emptying :
  cover property (@(posedge clk) disable iff (!rst_n) append_to_emptying);

  a_link_apart :
  assert property (@(posedge clk) disable iff (!rst_n) link_apart);
`endif

endmodule

bind sx_cpl_list cpl_list_cover #(
    .CFG(CFG)
) u_list_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .pop_empties    (pop_empties),
    .append_valid_i (append_valid_i),
    .append_same_cq (append_cq_i == pop_cq_q),
    .link_read      (link_read),
    .link_write     (link_write),
    .link_read_addr (pop_head),
    .link_write_addr(link_write_addr)
);
