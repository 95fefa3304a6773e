// Completion engine: per-slot completion state, pending lists and CQE build.
module sx_cpl
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG       = SX_CFG,
    parameter type     ftl_cpl_t = sx_ftl_cpl_t
) (
    input logic clk,
    input logic rst_n,

    input sx_ctl_t    ctl_i,
    input sx_fw_cfg_t fw_cfg_i,
    input sx_qcfg_t   admin_cq_cfg_i,
    input logic       cq_cfg_valid_i,
    input sx_qcfg_t   cq_cfg_i,

    input logic         cq_db_valid_i,
    input sx_doorbell_t cq_db_i,

    input logic          slot_info_valid_i,
    input sx_slot_info_t slot_info_i,

    // completion sources
    input  logic          ftl_cpl_valid_i,
    output logic          ftl_cpl_ready_o,
    input  ftl_cpl_t      ftl_cpl_i,
    input  logic          local_done_valid_i,
    output logic          local_done_ready_o,
    input  sx_slot_done_t local_done_i,
    input  logic          adm_done_valid_i,
    output logic          adm_done_ready_o,
    input  sx_slot_done_t adm_done_i,

    input logic         slot_err_valid_i,
    input sx_slot_err_t slot_err_i,

    output logic [ SX_QID_W-1:0] head_lookup_sqid_o,
    output logic [  SX_FN_W-1:0] head_lookup_fn_o,
    input  logic [SX_QIDX_W-1:0] head_lookup_head_i,

    // host write source
    output logic              aw_valid_o,
    input  logic              aw_ready_i,
    output sx_host_ax_t       aw_o,
    output logic              w_valid_o,
    input  logic              w_ready_i,
    output sx_host_w_t        w_o,
    input  logic              b_valid_i,
    input  logic        [1:0] b_resp_i,

    output logic       credit_valid_o,
    output sx_credit_t credit_o,

    output logic                 slot_free_valid_o,
    output logic [SX_SLOT_W-1:0] slot_free_o,
    output logic [  SX_FN_W-1:0] slot_free_fn_o,

    output logic           posted_valid_o,
    output sx_cqe_posted_t posted_o,

    // abort answers for sx_adm
    output logic     ftl_abort_valid_o,
    output ftl_cpl_t ftl_abort_o,

    output logic            ev_valid_o,
    output sx_event_t       ev_o,
    output logic      [1:0] ev_lost_o,

    output logic idle_o
);

  localparam int unsigned F = CFG.functions;
  localparam int unsigned QUEUES = CFG.io_queues + 1;
  localparam int unsigned CQS = CFG.io_queues + F;  // admin CQs first, then I/O CQ q at q + F - 1
  localparam int unsigned QID_W = $clog2(QUEUES);
  localparam int unsigned CQ_W = $clog2(CQS);
  localparam int unsigned SLOT_W = $clog2(CFG.slots);
  localparam int unsigned IDX_W = $clog2(CFG.queue_entries);
  localparam int unsigned VEC_W = $clog2(CFG.msix_vectors);
  localparam int unsigned HADDR_W = CFG.host_addr_bits;
  localparam int unsigned CQE_W = 128;
  localparam int unsigned SOURCES = 3;
  localparam int unsigned SRC_FTL = 0;
  localparam int unsigned SRC_LOCAL = 1;
  localparam int unsigned SRC_ADMIN = 2;
  localparam int unsigned OUT_DEPTH = 4;  // turn queue, covers the pop stage
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [QID_W-1:0] qid_t;
  typedef logic [CQ_W-1:0] cq_t;
  typedef logic [SX_FN_W-1:0] fn_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [IDX_W-1:0] idx_t;

  typedef struct packed {
    logic [15:0] cid;
    qid_t        sqid;  // global
  } info_t;

  typedef struct packed {
    logic [15:0] cid;
    qid_t        sqid;  // local
  } shown_t;

  typedef struct packed {
    sx_status_t  status;
    logic [31:0] dw0;
  } done_t;

  typedef struct packed {
    sx_slot_err_e kind;
    logic [7:0]   sc;
  } fault_t;

  // The function of a slot is that of its CQ. The CQ index names the admin CQ
  // of each function, and an I/O CQ keeps its function from its create.
  typedef struct packed {
    info_t info;
    cq_t   cq;
  } parsed_t;

  typedef struct packed {
    done_t  done;
    fault_t fault;
  } result_t;

  localparam int unsigned PARSED_W = $bits(parsed_t);
  localparam int unsigned RESULT_W = $bits(result_t);
  localparam int unsigned FAULT_W = $bits(fault_t);

  typedef struct packed {
    slot_t slot;
    cq_t   cq;
    fn_t   fn;     // function of the CQ
    idx_t  entry;
    logic  phase;
  } turn_t;

  // A queue is named by its function and global number, and the admin CQ of
  // each function has an index of its own
  function automatic cq_t cq_index(input logic [SX_FN_W-1:0] fn, input logic [SX_QID_W-1:0] qid);
    if (qid == '0) return (F == 1) ? '0 : cq_t'(fn);
    return cq_t'(qid) + cq_t'(F - 1);
  endfunction

  // One-hot slot select from two partial decodes, so the per-slot enables
  // share their gates
  localparam int unsigned SLOT_LOW_W = SLOT_W / 2;
  localparam int unsigned SLOT_HIGH_W = SLOT_W - SLOT_LOW_W;

  function automatic logic [CFG.slots-1:0] slot_decode(input slot_t slot, input logic enable);
    logic [2**SLOT_LOW_W-1:0] low;
    logic [2**SLOT_HIGH_W-1:0] high;
    logic [CFG.slots-1:0] result;
    for (int i = 0; i < 2 ** SLOT_LOW_W; i++) begin
      low[i] = (slot[SLOT_LOW_W-1:0] == SLOT_LOW_W'(i));
    end
    for (int i = 0; i < 2 ** SLOT_HIGH_W; i++) begin
      high[i] = enable && (slot[SLOT_W-1:SLOT_LOW_W] == SLOT_HIGH_W'(i));
    end
    for (int s = 0; s < int'(CFG.slots); s++) begin
      result[s] = high[s>>SLOT_LOW_W] && low[s%(2**SLOT_LOW_W)];
    end
    return result;
  endfunction

  // SQID written in the CQE: local to the function, 0 for its admin SQ
  function automatic logic [SX_QID_W-1:0] local_sqid(input qid_t sqid, input fn_t fn);
    if (F == 1 || sqid == '0) return SX_QID_W'(sqid);
    return SX_QID_W'(sqid - qid_t'(fw_cfg_i.fn[fn].sq_base) + 1'b1);
  endfunction

  // The whole unit is reset only when every function is cleared at once
  logic clear_all;
  assign clear_all = (ctl_i.clear == '1);

  function automatic sx_status_t merge_status(sx_slot_err_e kind, logic [7:0] sc,
                                              sx_status_t given);
    case (kind)
      SX_SERR_DATA: return sx_status(SX_SCT_GENERIC, SX_SC_DATA_XFER_ERROR, 1'b0);
      SX_SERR_PRP_OFFSET: return sx_status(SX_SCT_GENERIC, SX_SC_PRP_OFFSET_INVALID, 1'b1);
      SX_SERR_CODE: return sx_status(SX_SCT_GENERIC, sc, sx_generic_dnr(sc));
      default: return given;
    endcase
  endfunction

  // OUT OF RESET
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // APPEND ARBITRATION
  // Round robin among the FTL, local and admin completions, one per cycle.
  // The lists always have room. An append waits in a cycle in which the turn
  // reads the parsed word or a transfer error writes the result word, because
  // each of those RAMs has a single read and a single write port.
  logic                        turn_read;
  logic                        fault_write;
  logic  [        SOURCES-1:0] source_request;
  logic  [        SOURCES-1:0] source_grant;
  logic  [$clog2(SOURCES)-1:0] source_index;
  logic                        source_any;
  logic                        accept;
  logic                        accept_abort;
  slot_t                       accept_slot;
  done_t                       accept_done;

  assign source_request = {adm_done_valid_i, local_done_valid_i, ftl_cpl_valid_i} &
      {SOURCES{live_q && !clear_all && !turn_read && !fault_write}};

  sx_rr_arb #(
      .N(SOURCES)
  ) u_source (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (source_request),
      .advance_i  (accept),
      .gnt_o      (source_grant),
      .gnt_idx_o  (source_index),
      .gnt_valid_o(source_any)
  );

  assign accept = source_any;
  assign ftl_cpl_ready_o = source_grant[SRC_FTL];
  assign local_done_ready_o = source_grant[SRC_LOCAL];
  assign adm_done_ready_o = source_grant[SRC_ADMIN];

  always_comb begin
    accept_abort = 1'b0;
    accept_slot = slot_t'(ftl_cpl_i.slot);
    accept_done.status = ftl_cpl_i.status;
    accept_done.dw0 = '0;
    if (source_grant[SRC_LOCAL]) begin
      accept_slot = slot_t'(local_done_i.slot);
      accept_done.status = local_done_i.status;
      accept_done.dw0 = local_done_i.dw0;
    end else if (source_grant[SRC_ADMIN]) begin
      accept_slot = slot_t'(adm_done_i.slot);
      accept_done.status = adm_done_i.status;
      accept_done.dw0 = adm_done_i.dw0;
    end else begin
      accept_abort = (ftl_cpl_i.kind != SX_CPL_SLOT);
    end
  end

  // ABORT ANSWERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftl_abort_valid_o <= 1'b0;
      ftl_abort_o <= '0;
    end else begin
      ftl_abort_valid_o <= accept && accept_abort && !clear_all;
      if (accept && accept_abort) begin
        ftl_abort_o <= ftl_cpl_i;
      end
    end
  end

  // PER-SLOT STATE
  // The parsed word {CID, SQID, CQID} is written when the entry is parsed.
  // The append reads its CQID and the turn reads the rest. The result word
  // {status, DW0, fault} is written in two parts under the mask, at append
  // and on a transfer error, and read by the turn.
  logic append_write;
  parsed_t parsed_wdata;
  parsed_t parsed_rdata;
  result_t result_wdata;
  result_t result_rdata;
  logic [RESULT_W-1:0] result_wmask;
  cq_t cqid_rdata;
  info_t info_rdata;
  done_t done_rdata;
  logic pop_valid;
  cq_t pop_cq;
  slot_t pop_slot;
  logic turn_capture;
  turn_t turn_head;

  assign append_write = accept && !accept_abort;
  assign parsed_wdata = '{
          info: '{cid: slot_info_i.cid, sqid: qid_t'(slot_info_i.sqid)},
          cq: cq_index(slot_info_i.fn, slot_info_i.cqid)
      };

  sx_ram_1r1w #(
      .WIDTH(PARSED_W),
      .DEPTH(CFG.slots)
  ) u_parsed (
      .clk    (clk),
      .we_i   (slot_info_valid_i),
      .waddr_i(slot_t'(slot_info_i.slot)),
      .wdata_i(parsed_wdata),
      .wmask_i({PARSED_W{1'b1}}),
      .re_i   (turn_read || append_write),
      .raddr_i(turn_read ? turn_head.slot : accept_slot),
      .rdata_o(parsed_rdata)
  );

  assign cqid_rdata = parsed_rdata.cq;
  assign info_rdata = parsed_rdata.info;

  // TRANSFER ERRORS
  // The first error of a command is kept, and the next command in the slot
  // starts clean. A flag per slot says whether the result word holds an
  // error of the current command.
  logic   [CFG.slots-1:0] fault_q;
  logic   [CFG.slots-1:0] fault_set;
  logic   [CFG.slots-1:0] fault_clear;
  slot_t                  fault_slot;
  fault_t                 fault_wdata;
  fault_t                 fault_rdata;

  assign fault_slot  = slot_t'(slot_err_i.slot);
  assign fault_write = slot_err_valid_i && !fault_q[fault_slot];
  assign fault_wdata = '{kind: slot_err_i.kind, sc: slot_err_i.sc};
  assign fault_set   = slot_decode(fault_slot, slot_err_valid_i && slot_err_i.kind != SX_SERR_NONE);
  assign fault_clear = slot_decode(slot_t'(slot_info_i.slot), slot_info_valid_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_q <= '0;
    end else begin
      fault_q <= (fault_q | fault_set) & ~fault_clear;
    end
  end

  // RESULT WORD
  // Only the error bits are masked. An error write clears the status and DW0
  // bits, which the append of the slot fills later, because an error always
  // comes before its slot's completion. A mask net on every bit would drive
  // about a hundred macro pins, which synthesis leaves unbuffered.
  assign result_wdata = '{done: fault_write ? '0 : accept_done, fault: fault_wdata};
  assign result_wmask = {{(RESULT_W - FAULT_W) {1'b1}}, {FAULT_W{fault_write}}};

  sx_ram_1r1w #(
      .WIDTH(RESULT_W),
      .DEPTH(CFG.slots)
  ) u_result (
      .clk    (clk),
      .we_i   (fault_write || append_write),
      .waddr_i(fault_write ? fault_slot : accept_slot),
      .wdata_i(result_wdata),
      .wmask_i(result_wmask),
      .re_i   (turn_read),
      .raddr_i(turn_head.slot),
      .rdata_o(result_rdata)
  );

  assign done_rdata  = result_rdata.done;
  assign fault_rdata = result_rdata.fault;

  // An error written in the cycle of the turn read misses the read, so it is
  // forwarded.
  logic   fault_forward_q;
  fault_t fault_forward_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_forward_q <= 1'b0;
      fault_forward_data_q <= '0;
    end else if (turn_read) begin
      fault_forward_q <= fault_write && fault_slot == turn_head.slot;
      fault_forward_data_q <= fault_wdata;
    end
  end

  // APPEND PIPELINE
  // The CQID read returns a cycle after the accept and is registered before
  // the list uses it.
  logic  read_valid_q;
  slot_t read_slot_q;
  logic  link_valid_q;
  slot_t link_slot_q;
  cq_t   link_cq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_slot_q  <= '0;
      link_valid_q <= 1'b0;
      link_slot_q  <= '0;
      link_cq_q    <= '0;
    end else begin
      read_valid_q <= append_write && !clear_all;
      link_valid_q <= read_valid_q && !clear_all;
      if (append_write) begin
        read_slot_q <= accept_slot;
      end
      if (read_valid_q) begin
        link_slot_q <= read_slot_q;
        link_cq_q   <= cqid_rdata;
      end
    end
  end

  // PENDING LISTS
  logic                   pick_enable;
  logic                   list_busy;
  logic [OUT_COUNT_W-1:0] out_count;
  logic [        CQS-1:0] cq_open;
  fn_t                    pop_fn;

  // Completions wait in their lists while their function's posting is
  // stopped, except in a drain, which pops them to free their slots.
  assign pick_enable = ((32'(pop_valid) + 32'(out_count)) < OUT_DEPTH);

  sx_cpl_list #(
      .CFG(CFG)
  ) u_list (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_i       (clear_all),
      .append_valid_i(link_valid_q),
      .append_cq_i   (link_cq_q),
      .append_slot_i (link_slot_q),
      .pick_enable_i (pick_enable),
      .cq_open_i     (cq_open),
      .pop_valid_o   (pop_valid),
      .pop_cq_o      (pop_cq),
      .pop_slot_o    (pop_slot),
      .busy_o        (list_busy)
  );

  // CQ STATE
  idx_t                     alloc_entry;
  logic                     alloc_phase;
  logic                     alloc_exists;
  logic      [HADDR_W-1:12] turn_base;
  logic      [   VEC_W-1:0] turn_vector;
  logic                     turn_ien;
  logic                     post;
  cq_t                      post_cq;
  cq_t                      db_cq;
  idx_t                     post_entry;
  logic                     db_ev_valid;
  sx_event_t                db_ev;
  logic                     cq_busy;
  logic                     unposted_hit;
  idx_t                     unposted_entry;

  assign db_cq = cq_index(cq_db_i.fn, cq_db_i.qid);

  sx_cpl_cq #(
      .CFG(CFG)
  ) u_cq (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_i           (ctl_i),
      .fw_cfg_i        (fw_cfg_i),
      .admin_cq_cfg_i  (admin_cq_cfg_i),
      .cq_cfg_valid_i  (cq_cfg_valid_i),
      .cq_cfg_i        (cq_cfg_i),
      .alloc_valid_i   (pop_valid),
      .alloc_cq_i      (pop_cq),
      .alloc_entry_o   (alloc_entry),
      .alloc_phase_o   (alloc_phase),
      .alloc_exists_o  (alloc_exists),
      .alloc_fn_o      (pop_fn),
      .cq_open_o       (cq_open),
      .field_read_i    (turn_read),
      .field_cq_i      (turn_head.cq),
      .field_base_o    (turn_base),
      .field_vector_o  (turn_vector),
      .field_ien_o     (turn_ien),
      .post_valid_i    (post),
      .post_cq_i       (post_cq),
      .post_entry_i    (post_entry),
      .cq_db_valid_i   (cq_db_valid_i),
      .cq_db_i         (cq_db_i),
      .cq_db_cq_i      (db_cq),
      .unposted_hit_i  (unposted_hit),
      .unposted_entry_i(unposted_entry),
      .credit_valid_o  (credit_valid_o),
      .credit_o        (credit_o),
      .ev_valid_o      (db_ev_valid),
      .ev_o            (db_ev),
      .busy_o          (cq_busy)
  );

  // TURN CAPTURE
  // The RAM words of the oldest popped slot arrive. The SQ head, the status
  // with its transfer fault and the CID and SQID are registered here, because
  // the next append read replaces the parsed word while the CQE waits.
  turn_t                        turn_entry;
  logic                         turn_fault;
  sx_slot_err_e                 turn_err_kind;
  logic         [          7:0] turn_err_sc;
  logic         [SX_QIDX_W-1:0] turn_sq_head_q;
  sx_status_t                   turn_status_q;
  shown_t                       turn_info_q;

  assign turn_entry = '{
          slot: pop_slot,
          cq: pop_cq,
          fn: pop_fn,
          entry: alloc_entry,
          phase: alloc_phase
      };

  assign head_lookup_sqid_o = SX_QID_W'(info_rdata.sqid);
  assign head_lookup_fn_o = SX_FN_W'(turn_head.fn);
  assign turn_fault = fault_q[turn_head.slot];
  assign turn_err_kind = !turn_fault ? SX_SERR_NONE :
      (fault_forward_q ? fault_forward_data_q.kind : fault_rdata.kind);
  assign turn_err_sc = fault_forward_q ? fault_forward_data_q.sc : fault_rdata.sc;

  always_ff @(posedge clk) begin
    if (turn_capture) begin
      turn_sq_head_q <= head_lookup_head_i;
      turn_info_q <= '{
          cid: info_rdata.cid,
          sqid: qid_t'(local_sqid(info_rdata.sqid, turn_head.fn))
      };
      turn_status_q <= merge_status(turn_err_kind, turn_err_sc, done_rdata.status);
    end
  end

  // CQE BUILD
  // Built from the RAM outputs, the queue head and the capture, which all
  // hold until the CQE leaves.
  logic [  CQE_W-1:0] turn_cqe;
  logic [HADDR_W-1:0] turn_addr;

  always_comb begin
    turn_addr = {turn_base, 12'h000} + (HADDR_W'(turn_head.entry) << 4);
    turn_cqe = '0;
    turn_cqe[31:0] = done_rdata.dw0;
    turn_cqe[79:64] = 16'(turn_sq_head_q);
    turn_cqe[95:80] = 16'(turn_info_q.sqid);
    turn_cqe[127:113] = turn_status_q;
    turn_cqe[112] = turn_head.phase;
    turn_cqe[111:96] = turn_info_q.cid;
  end

  // CQE WRITE
  logic out_busy;

  sx_cpl_out #(
      .CFG    (CFG),
      .entry_t(turn_t),
      .DEPTH  (OUT_DEPTH)
  ) u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_i            (ctl_i),
      .in_valid_i       (pop_valid && !clear_all),
      .in_i             (turn_entry),
      .count_o          (out_count),
      .read_o           (turn_read),
      .capture_o        (turn_capture),
      .head_o           (turn_head),
      .lookup_cq_i      (db_cq),
      .lookup_hit_o     (unposted_hit),
      .lookup_entry_o   (unposted_entry),
      .cqe_i            (turn_cqe),
      .addr_i           (turn_addr),
      .vector_i         (turn_vector),
      .ien_i            (turn_ien),
      .aw_valid_o       (aw_valid_o),
      .aw_ready_i       (aw_ready_i),
      .aw_o             (aw_o),
      .w_valid_o        (w_valid_o),
      .w_ready_i        (w_ready_i),
      .w_o              (w_o),
      .b_valid_i        (b_valid_i),
      .b_resp_i         (b_resp_i),
      .post_valid_o     (post),
      .post_cq_o        (post_cq),
      .post_entry_o     (post_entry),
      .slot_free_valid_o(slot_free_valid_o),
      .slot_free_o      (slot_free_o),
      .slot_free_fn_o   (slot_free_fn_o),
      .posted_valid_o   (posted_valid_o),
      .posted_o         (posted_o),
      .db_ev_valid_i    (db_ev_valid),
      .db_ev_i          (db_ev),
      .ev_valid_o       (ev_valid_o),
      .ev_o             (ev_o),
      .ev_lost_o        (ev_lost_o),
      .busy_o           (out_busy)
  );

  // IDLE
  assign idle_o = !read_valid_q && !link_valid_q && !list_busy && !out_busy && !cq_busy &&
      !credit_valid_o && !ftl_abort_valid_o;

  logic unused_signals;
  assign unused_signals = ^{source_index};

`ifndef SYNTHESIS
  // ASSERTIONS
  // One owner per slot: a slot is held from its append until it is freed.
  logic [CFG.slots-1:0] owned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else if (clear_all) begin
      owned_q <= '0;
    end else begin
      if (slot_free_valid_o) begin
        owned_q[slot_t'(slot_free_o)] <= 1'b0;
      end
      if (append_write) begin
        owned_q[accept_slot] <= 1'b1;
      end
    end
  end

  // A slot's own function is the function of its CQ
  logic [SX_FN_W-1:0] slot_fn_q[CFG.slots];

  always_ff @(posedge clk) begin
    if (slot_info_valid_i) begin
      slot_fn_q[slot_t'(slot_info_i.slot)] <= slot_info_i.fn;
    end
  end

  a_turn_function :
  assert property (@(posedge clk) disable iff (!rst_n)
      turn_capture && F > 1 |-> slot_fn_q[turn_head.slot] == SX_FN_W'(turn_head.fn));

  a_append_once :
  assert property (@(posedge clk) disable iff (!rst_n) append_write |-> !owned_q[accept_slot]);

  a_info_before_append :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_info_valid_i |-> !owned_q[slot_t'(slot_info_i.slot)] &&
      !(append_write && accept_slot == slot_t'(slot_info_i.slot)));

  a_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_free_valid_o |-> owned_q[slot_t'(slot_free_o)]);

  a_turn_owned :
  assert property (@(posedge clk) disable iff (!rst_n) turn_read |-> owned_q[turn_head.slot]);

  a_pop_existing_cq :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> alloc_exists);

  a_error_before_append :
  assert property (@(posedge clk) disable iff (!rst_n) fault_write |-> !owned_q[fault_slot]);

  a_append_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) append_write |-> !turn_read && !fault_write);

  a_abort_not_appended :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && source_grant[SRC_FTL] && ftl_cpl_i.kind == SX_CPL_ABORT |-> !append_write);

  logic [CQS-1:0] cq_open_q;

  always_ff @(posedge clk) begin
    cq_open_q <= cq_open;
  end

  a_no_pop_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> cq_open_q[pop_cq]);


  a_ready_out_of_reset :
  assert property (@(posedge clk) !rst_n |-> !ftl_cpl_ready_o && !local_done_ready_o &&
      !adm_done_ready_o && !aw_valid_o && !w_valid_o);
`endif

endmodule
