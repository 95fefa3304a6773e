// Admin commands run in hardware: Create and Delete I/O SQ and CQ, and Abort.
module sx_adm_queue
  import sx_pkg::*;
#(
    parameter sx_cfg_t     CFG           = SX_CFG,
    parameter int unsigned ABORT_ENTRIES = SX_ABORT_ENTRIES,
    parameter int unsigned ABORT_INDEX_W = SX_ABORT_INDEX_W
) (
    input logic       clk,
    input logic       rst_n,
    input sx_ctl_t    ctl_i,
    input sx_fw_cfg_t fw_cfg_i,

    // command fields from the entry RAM and buffers, loaded only while the
    // field register is free: the queue base first or in the same cycle,
    // then the rest, which completes the command
    output logic                   cmd_free_o,
    input  logic                   cmd_base_valid_i,
    input  logic [SX_HADDR_W-13:0] cmd_base_i,        // PRP1 bits 51:12
    input  logic                   cmd_valid_i,
    input  logic [    SX_FN_W-1:0] cmd_fn_i,
    input  logic [  SX_SLOT_W-1:0] cmd_slot_i,
    input  logic [            7:0] cmd_opcode_i,
    input  logic [           31:0] cmd_cdw10_i,
    input  logic [           31:0] cmd_cdw11_i,
    input  logic                   cmd_base_bad_i,    // PRP1 bits 11:0 or above 51 set

    // completions
    output logic          done_valid_o,
    input  logic          done_ready_i,
    output sx_slot_done_t done_o,

    // queue set-up
    output logic     sq_cfg_valid_o,
    output sx_qcfg_t sq_cfg_o,
    output logic     cq_cfg_valid_o,
    output sx_qcfg_t cq_cfg_o,
    input  logic     cq_cfg_ready_i,  // the credit table has no create waiting

    // SQ deletion
    output sx_sq_del_t sq_del_o,
    output logic       mark_o,
    input  logic       marked_busy_i,
    input  logic       del_fetch_busy_i,

    // Abort table, compared at dispatch in sx_cmd
    output logic        [ABORT_ENTRIES-1:0]               abort_valid_o,
    output logic        [ABORT_ENTRIES-1:0][SX_QID_W-1:0] abort_sqid_o,
    output logic        [ABORT_ENTRIES-1:0][        15:0] abort_cid_o,
    output logic        [ABORT_ENTRIES-1:0][ SX_FN_W-1:0] abort_fn_o,
    input  logic                                          abort_hit_valid_i,
    input  logic        [ABORT_INDEX_W-1:0]               abort_hit_i,
    output logic                                          abort_req_valid_o,
    input  logic                                          abort_req_ready_i,
    output sx_ftl_cmd_t                                   abort_req_o,
    input  logic                                          ftl_abort_valid_i,
    input  sx_ftl_cpl_t                                   ftl_abort_i,

    output logic idle_o
);

  localparam int unsigned FUNCTIONS = CFG.functions;
  localparam int unsigned PF_ABORTS = ABORT_ENTRIES - (FUNCTIONS - 1);  // entries of the PF

  // Cycles before del_fetch_busy_i covers the grants and doorbells that were
  // on their way through sx_arb when sq_del rose
  localparam int unsigned GRANT_LAG = 4;

  typedef logic [SX_QID_W-1:0] qid_t;

  logic clear_all;  // every function at once, the clear of release 1.0
  logic walk_block;  // the command's queue map entries are being cleared

  // QUEUE MAP SHAPES
  // The CQ of each SQ and the number of created SQs on each CQ, each with a
  // created bit, indexed by global QID - 1.
  localparam int unsigned IO_QUEUES = CFG.io_queues;
  localparam int unsigned MAP_ADDR_W = (IO_QUEUES > 1) ? $clog2(IO_QUEUES) : 1;
  localparam int unsigned COUNT_W = $clog2(IO_QUEUES + 1);
  localparam int unsigned CQID_MAP_W = macro_width(SX_QID_W + 1, IO_QUEUES);
  localparam int unsigned COUNT_MAP_W = macro_width(COUNT_W + 1, IO_QUEUES);

  typedef logic [MAP_ADDR_W-1:0] map_addr_t;

  logic [ CQID_MAP_W-1:0] cqid_map_rdata;
  logic [COUNT_MAP_W-1:0] count_map_rdata;

  assign clear_all = &ctl_i.clear;

  // An array of 256 to 1,023 bits is widened to 1,024 bits, so the RAM
  // wrapper puts it in a macro instead of about four cells a bit of flops.
  function automatic int unsigned macro_width(input int unsigned width, input int unsigned depth);
    if (width * depth >= 256 && width * depth < 1024) begin
      return (1024 + depth - 1) / depth;
    end
    return width;
  endfunction

  typedef enum logic [2:0] {
    CMD_CREATE_CQ,
    CMD_CREATE_SQ,
    CMD_DELETE_CQ,
    CMD_DELETE_SQ,
    CMD_ABORT
  } kind_e;

  typedef enum logic [1:0] {
    DEL_IDLE,
    DEL_FETCH,  // waiting for the SQ to be fetched up to its tail
    DEL_MARK,
    DEL_SLOTS   // waiting for the marked slots to be freed
  } del_state_e;

  // FIELDS
  logic                    fields_valid_q;
  kind_e                   kind_q;
  logic  [    SX_FN_W-1:0] fn_q;
  logic  [  SX_SLOT_W-1:0] slot_q;
  logic  [           15:0] qid_q;
  logic  [           15:0] cdw10_high_q;
  logic  [           31:0] cdw11_q;
  logic  [SX_HADDR_W-13:0] base_q;
  logic                    base_bad_q;
  logic                    check_fire;
  logic                    map_valid_q;  // queue maps read for the command
  kind_e                   cmd_kind;

  always_comb begin
    unique case (cmd_opcode_i)
      SX_ADM_CREATE_CQ: cmd_kind = CMD_CREATE_CQ;
      SX_ADM_CREATE_SQ: cmd_kind = CMD_CREATE_SQ;
      SX_ADM_DELETE_CQ: cmd_kind = CMD_DELETE_CQ;
      SX_ADM_DELETE_SQ: cmd_kind = CMD_DELETE_SQ;
      default:          cmd_kind = CMD_ABORT;
    endcase
  end

  assign cmd_free_o = !fields_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields_valid_q <= 1'b0;
    end else if (clear_all) begin
      fields_valid_q <= 1'b0;
    end else if (cmd_valid_i) begin
      fields_valid_q <= 1'b1;
    end else if (check_fire) begin
      fields_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_base_valid_i) begin
      base_q <= cmd_base_i;
    end
    if (cmd_valid_i) begin
      kind_q       <= cmd_kind;
      fn_q         <= cmd_fn_i;
      slot_q       <= cmd_slot_i;
      qid_q        <= cmd_cdw10_i[15:0];
      cdw10_high_q <= cmd_cdw10_i[31:16];
      cdw11_q      <= cmd_cdw11_i;
      base_bad_q   <= cmd_base_bad_i;
    end
  end

  // FUNCTION RANGES
  // QID, CQID and IV are local to the entry's function. With one function
  // the ranges are those of the build.
  logic [ SX_QID_W-1:0] sq_base;
  logic [SX_QCNT_W-1:0] sq_count;
  logic [ SX_VEC_W-1:0] vec_base;
  logic [SX_VCNT_W-1:0] vec_count;

  if (FUNCTIONS == 1) begin : g_build_ranges
    assign sq_base   = SX_QID_W'(1);
    assign sq_count  = SX_QCNT_W'(CFG.io_queues);
    assign vec_base  = '0;
    assign vec_count = SX_VCNT_W'(CFG.msix_vectors);
  end else begin : g_function_ranges
    assign sq_base   = fw_cfg_i.fn[fn_q].sq_base;
    assign sq_count  = fw_cfg_i.fn[fn_q].sq_count;
    assign vec_base  = fw_cfg_i.fn[fn_q].vec_base;
    assign vec_count = fw_cfg_i.fn[fn_q].vec_count;
  end

  // QUEUE STATE
  // The created bits come from the queue maps, read a cycle before the
  // check: the SQ's at its QID, the CQ's at the QID of a CQ command or at
  // the CQID of a Create I/O SQ.
  logic sq_created;
  logic cq_created;
  logic cq_used;  // a created SQ names the CQ being checked

  assign sq_created = cqid_map_rdata[SX_QID_W];
  assign cq_created = count_map_rdata[COUNT_W];

  // CHECKS
  logic       [        15:0] cqid;  // local
  logic       [        15:0] vector;  // local
  qid_t                      qid;  // global
  qid_t                      cqid_global;
  qid_t                      abort_sqid;  // global, 0 for the function's admin SQ
  logic       [SX_VEC_W-1:0] vector_global;
  logic                      is_sq;
  logic                      is_create;
  logic                      qid_in_range;
  logic                      qid_past;  // past the function's queue count, all 16 bits
  logic                      cqid_in_range;
  logic                      qid_bad;
  logic                      cqid_bad;
  logic                      size_bad;
  logic                      base_bad;
  logic                      vector_bad;
  logic                      abort_full;
  sx_status_t                check_status;
  logic                      check_ok;
  logic                      check_immediate;  // completes at the check
  sx_qcfg_t                  check_cfg;

  assign cqid = cdw11_q[31:16];
  assign vector = cdw11_q[31:16];
  assign qid = sq_base + qid_t'(qid_q) - qid_t'(1);
  assign cqid_global = sq_base + qid_t'(cqid) - qid_t'(1);
  assign abort_sqid = (qid_q == '0) ? '0 : qid;
  assign vector_global = vec_base + SX_VEC_W'(vector);

  assign is_sq = kind_q == CMD_CREATE_SQ || kind_q == CMD_DELETE_SQ;
  assign is_create = kind_q == CMD_CREATE_SQ || kind_q == CMD_CREATE_CQ;
  assign qid_past = qid_q > 16'(sq_count);
  assign qid_in_range = qid_q != '0 && !qid_past;
  assign cqid_in_range = cqid != '0 && cqid <= 16'(sq_count);
  assign qid_bad = !qid_in_range || (is_create == (is_sq ? sq_created : cq_created));
  assign cqid_bad = kind_q == CMD_CREATE_SQ && (!cqid_in_range || !cq_created);
  assign size_bad = cdw10_high_q == '0 || 32'(cdw10_high_q) > CFG.queue_entries - 1;
  assign base_bad = base_bad_q;
  assign vector_bad = kind_q == CMD_CREATE_CQ && vector >= 16'(vec_count);

  always_comb begin
    check_ok = 1'b0;
    check_status = sx_status(SX_SCT_GENERIC, SX_SC_SUCCESS, 1'b0);
    if (kind_q == CMD_ABORT) begin
      // An SQID past the function's queue count names no command, so the
      // Abort completes at once, not found, with no entry and no request.
      if (abort_full) begin
        check_status = sx_status(SX_SCT_CMD_SPECIFIC, SX_SC_ABORT_LIMIT, 1'b0);
      end else if (!qid_past) begin
        check_ok = 1'b1;
      end
    end else if (qid_bad) begin
      check_status = sx_status(SX_SCT_CMD_SPECIFIC, SX_SC_INVALID_QID, 1'b1);
    end else if (kind_q == CMD_DELETE_CQ) begin
      if (cq_used) begin
        check_status = sx_status(SX_SCT_CMD_SPECIFIC, SX_SC_INVALID_QDELETE, 1'b1);
      end else begin
        check_ok = 1'b1;
      end
    end else if (kind_q == CMD_DELETE_SQ) begin
      check_ok = 1'b1;
    end else if (cqid_bad) begin
      check_status = sx_status(SX_SCT_CMD_SPECIFIC, SX_SC_CQ_INVALID, 1'b1);
    end else if (size_bad) begin
      check_status = sx_status(SX_SCT_CMD_SPECIFIC, SX_SC_INVALID_QSIZE, 1'b1);
    end else if (!cdw11_q[0] || base_bad) begin
      check_status = sx_status(SX_SCT_GENERIC, SX_SC_INVALID_FIELD, 1'b1);
    end else if (vector_bad) begin
      check_status = sx_status(SX_SCT_CMD_SPECIFIC, SX_SC_INVALID_VECTOR, 1'b1);
    end else begin
      check_ok = 1'b1;
    end

    check_immediate = !check_ok || kind_q inside {CMD_CREATE_CQ, CMD_CREATE_SQ, CMD_DELETE_CQ};

    check_cfg = '0;
    check_cfg.fn = fn_q;
    check_cfg.qid = qid;
    check_cfg.create = is_create;
    if (is_create) begin
      check_cfg.base = base_q;
      check_cfg.size = SX_QIDX_W'(cdw10_high_q);
    end
    if (kind_q == CMD_CREATE_SQ) begin
      check_cfg.cqid = cqid_global;
      check_cfg.prio = cdw11_q[2:1];
    end else if (kind_q == CMD_CREATE_CQ) begin
      check_cfg.vector = vector_global;
      check_cfg.ien = cdw11_q[1];
    end
  end

  // DONE ARBITRATION
  // A check result goes first, then the end of a delete, then an Abort. The
  // winner is registered, so the offered completion never changes.
  del_state_e                     del_state_q;
  logic                           del_finish;
  logic                           del_done;
  logic                           abort_finish_any;
  logic       [ABORT_INDEX_W-1:0] abort_finish_index;
  logic                           abort_done;
  logic                           req_pending_q;
  logic                           blocked;
  logic                           abort_dw0;
  logic       [    SX_SLOT_W-1:0] del_slot_q;
  logic       [    SX_SLOT_W-1:0] abort_slot_q       [ABORT_ENTRIES];

  // A delete holds back later commands of its function and every other
  // delete. Commands of other functions name other queues, so they pass it.
  // An Abort waits for the request of the one before it to leave. A CQ set-up
  // waits while the credit table still holds an earlier create, because it
  // has room for one only and can keep it for several cycles under a
  // doorbell storm.
  logic       [      SX_FN_W-1:0] del_fn_q;

  assign blocked = (del_state_q != DEL_IDLE && (fn_q == del_fn_q || kind_q == CMD_DELETE_SQ)) ||
      (kind_q == CMD_ABORT && req_pending_q) ||
      (kind_q inside {CMD_CREATE_CQ, CMD_DELETE_CQ} && !cq_cfg_ready_i);
  logic          out_valid_q;
  sx_slot_done_t out_q;
  logic          out_free;
  logic          out_load;
  sx_slot_done_t out_next;

  assign out_free = !out_valid_q || done_ready_i;
  assign check_fire = fields_valid_q && map_valid_q && !blocked && (!check_immediate || out_free);
  assign del_done = del_finish && out_free && !(check_fire && check_immediate);
  assign abort_done = abort_finish_any && out_free && !(check_fire && check_immediate) &&
      !del_finish;
  assign out_load = (check_fire && check_immediate) || del_done || abort_done;

  always_comb begin
    if (check_fire && check_immediate) begin
      out_next = '{slot: slot_q, status: check_status, dw0: {31'h0, kind_q == CMD_ABORT}};
    end else if (del_done) begin
      out_next = '{
          slot: del_slot_q,
          status: sx_status(SX_SCT_GENERIC, SX_SC_SUCCESS, 1'b0),
          dw0: '0
      };
    end else begin
      out_next = '{
          slot: abort_slot_q[abort_finish_index],
          status: sx_status(SX_SCT_GENERIC, SX_SC_SUCCESS, 1'b0),
          dw0: {31'h0, abort_dw0}
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else if (clear_all) begin
      out_valid_q <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q <= 1'b1;
        out_q       <= out_next;
      end else if (done_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign done_valid_o = out_valid_q;
  assign done_o = out_q;

  // DELETE I/O SQ
  // The SQ is still fetched up to the tail it had when sq_del rose, and
  // sx_cmd ends those entries. Once it has no entry left to fetch and its
  // last fetch is back (del_fetch_busy_i carries both), every I/O slot in use
  // is marked in sx_sqf, and the delete completes when the marked slots are
  // free and no list read of the SQ is out, both of which marked_busy_i
  // carries. A drain of its function ends it at once, and its completion is
  // then discarded with the function's others.
  logic       del_active_q;
  qid_t       del_qid_q;
  logic [2:0] del_wait_q;
  logic       del_start;
  logic       del_drain;

  assign del_start = check_fire && kind_q == CMD_DELETE_SQ && check_ok;
  assign del_drain = ctl_i.drain[del_fn_q];
  assign del_finish = del_state_q == DEL_SLOTS && (!marked_busy_i || del_drain);
  assign mark_o = del_state_q == DEL_MARK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      del_state_q  <= DEL_IDLE;
      del_active_q <= 1'b0;
      del_qid_q    <= '0;
      del_fn_q     <= '0;
      del_slot_q   <= '0;
      del_wait_q   <= '0;
    end else if (clear_all || ctl_i.clear[del_fn_q]) begin
      del_state_q  <= DEL_IDLE;
      del_active_q <= 1'b0;
      del_wait_q   <= '0;
    end else begin
      unique case (del_state_q)
        DEL_IDLE: begin
          if (del_start) begin
            del_state_q  <= DEL_FETCH;
            del_active_q <= 1'b1;
            del_qid_q    <= qid;
            del_fn_q     <= fn_q;
            del_slot_q   <= slot_q;
            del_wait_q   <= 3'(GRANT_LAG);
          end
        end
        DEL_FETCH: begin
          if (del_wait_q != '0) begin
            del_wait_q <= del_wait_q - 1'b1;
          end else if (!del_fetch_busy_i || del_drain) begin
            del_state_q <= DEL_MARK;
          end
        end
        DEL_MARK: begin
          del_state_q <= DEL_SLOTS;
        end
        DEL_SLOTS: begin
          if (del_done) begin
            del_state_q  <= DEL_IDLE;
            del_active_q <= 1'b0;
          end
        end
        default: begin
          del_state_q <= DEL_IDLE;
        end
      endcase
    end
  end

  assign sq_del_o = '{active: del_active_q, sqid: del_qid_q};

  // SQ AND CQ MAPS
  // A command in the field register reads both maps once it is not blocked
  // and is checked a cycle later, so no earlier write is missed. Create I/O
  // SQ and CQ set their created bit, Delete I/O CQ clears it with the count,
  // and Delete I/O SQ clears the SQ's bit at its check, because later
  // commands of its function wait for the delete and no other function names
  // the queue. Delete I/O SQ reads its CQ's count at its start and writes it
  // back decremented a cycle later.
  map_addr_t               del_cq_q;
  logic                    map_read;
  logic                    dec_pending_q;
  logic      [COUNT_W-1:0] cq_count;
  map_addr_t               count_raddr;
  logic                    count_re;
  logic                    count_we;
  map_addr_t               count_waddr;
  logic                    cqid_we;
  map_addr_t               cqid_waddr;
  logic      [ SX_QID_W:0] cqid_wdata;
  logic      [  COUNT_W:0] count_wdata;

  assign map_read = fields_valid_q && !map_valid_q && !blocked && !walk_block && !dec_pending_q;
  assign cq_count = COUNT_W'(count_map_rdata);

  // MAP CLEAR
  // The maps have no reset, so after rst_n and every global clear a walk
  // writes every entry as not created, one per cycle, and with several
  // functions the entries of a cleared function are walked the same way.
  // The walk takes the write ports only in cycles in which no command can
  // write, so a map write never waits for the check.
  //
  // CSTS.RDY of a function falls in the cycle of its clear, and from then on
  // firmware may give its queues to another function. Each clear therefore
  // keeps the range as it was in that cycle, and no command reads the maps
  // while any walk is pending or running, so a new owner never sees the
  // created bits of the old one and its creates are never walked over. A
  // command whose maps were read before the walk was asked for is checked
  // first, because it names none of the walked queues.
  logic                      walk_active_q;
  logic                      walk_write;
  map_addr_t                 walk_addr_q;
  map_addr_t                 walk_left_q;  // entries after walk_addr_q
  logic      [FUNCTIONS-1:0] walk_pending_q;
  logic      [FUNCTIONS-1:0] walk_keep;
  logic      [FUNCTIONS-1:0] walk_take;  // clear with queues to walk
  logic      [FUNCTIONS-1:0] walk_pick;
  logic      [  SX_FN_W-1:0] walk_pick_fn;
  logic                      walk_start;
  map_addr_t [FUNCTIONS-1:0] clear_base_q;
  map_addr_t [FUNCTIONS-1:0] clear_count_q;

  always_comb begin
    walk_pick = '0;
    walk_pick_fn = '0;
    for (int f = FUNCTIONS - 1; f >= 0; f--) begin
      if (walk_pending_q[f]) begin
        walk_pick = '0;
        walk_pick[f] = 1'b1;
        walk_pick_fn = SX_FN_W'(f);
      end
    end
  end

  // A second clear of a function whose walk has not started keeps the first
  // range. The function created nothing since, because its commands waited
  // for the walk, and its new range holds no created bit of its own.
  always_comb begin
    walk_keep = walk_pending_q & ~(walk_start ? walk_pick : '0);
    for (int f = 0; f < int'(FUNCTIONS); f++) begin
      walk_take[f] = FUNCTIONS > 1 && ctl_i.clear[f] && !walk_keep[f] &&
          fw_cfg_i.fn[f].sq_count != '0;
    end
  end

  assign walk_write = walk_active_q && !dec_pending_q && !(fields_valid_q && map_valid_q);
  assign walk_start = FUNCTIONS > 1 && !walk_active_q && walk_pending_q != '0;
  assign walk_block = walk_active_q || walk_pending_q != '0;

  // Base and count are kept modulo the map depth (QID 64 and a count of 64
  // both read 0), and the walk takes one off each at its start.
  always_ff @(posedge clk) begin
    for (int f = 0; f < int'(FUNCTIONS); f++) begin
      if (walk_take[f]) begin
        clear_base_q[f]  <= map_addr_t'(fw_cfg_i.fn[f].sq_base);
        clear_count_q[f] <= map_addr_t'(fw_cfg_i.fn[f].sq_count);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q  <= 1'b1;
      walk_addr_q    <= '0;
      walk_left_q    <= map_addr_t'(IO_QUEUES - 1);
      walk_pending_q <= '0;
    end else if (clear_all) begin
      walk_active_q  <= 1'b1;
      walk_addr_q    <= '0;
      walk_left_q    <= map_addr_t'(IO_QUEUES - 1);
      walk_pending_q <= '0;
    end else begin
      walk_pending_q <= walk_keep | walk_take;
      if (walk_start) begin
        walk_active_q <= 1'b1;
        walk_addr_q   <= clear_base_q[walk_pick_fn] - 1'b1;
        walk_left_q   <= clear_count_q[walk_pick_fn] - 1'b1;
      end else if (walk_write) begin
        walk_active_q <= walk_left_q != '0;
        walk_addr_q   <= walk_addr_q + 1'b1;
        walk_left_q   <= walk_left_q - 1'b1;
      end
    end
  end
  assign cq_used = cq_count != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid_q   <= 1'b0;
      dec_pending_q <= 1'b0;
    end else if (clear_all) begin
      map_valid_q   <= 1'b0;
      dec_pending_q <= 1'b0;
    end else begin
      if (check_fire) begin
        map_valid_q <= 1'b0;
      end else if (map_read) begin
        map_valid_q <= 1'b1;
      end
      dec_pending_q <= del_start;
    end
  end

  // A Create I/O SQ reads its CQ's count, everything else the count of its
  // own QID. Delete I/O SQ reads again at its start, at its CQ.
  always_comb begin
    count_re = map_read || del_start;
    if (del_start) begin
      count_raddr = map_addr_t'(SX_QID_W'(cqid_map_rdata) - 1'b1);
    end else if (kind_q == CMD_CREATE_SQ) begin
      count_raddr = map_addr_t'(cqid_global - 1'b1);
    end else begin
      count_raddr = map_addr_t'(qid - 1'b1);
    end

    // Only the enable waits for the check. The low address bit picks the
    // write mask lane of the folded macro word, so the address and data must
    // not wait for the check on their way to the mask pins.
    // The count word of a created CQ keeps its created bit.
    count_we = dec_pending_q || walk_write ||
        (check_fire && check_ok && kind_q inside {CMD_CREATE_CQ, CMD_CREATE_SQ, CMD_DELETE_CQ});
    count_waddr = map_addr_t'(qid - 1'b1);
    count_wdata = '0;
    if (dec_pending_q) begin
      count_waddr = del_cq_q;
      count_wdata = {1'b1, cq_count - 1'b1};
    end else if (walk_active_q && !(fields_valid_q && map_valid_q)) begin
      count_waddr = walk_addr_q;
    end else if (kind_q == CMD_CREATE_SQ) begin
      count_waddr = map_addr_t'(cqid_global - 1'b1);
      count_wdata = {1'b1, cq_count + 1'b1};
    end else if (kind_q == CMD_CREATE_CQ) begin
      count_wdata = {1'b1, COUNT_W'(0)};
    end
    cqid_we = walk_write ||
        (check_fire && check_ok && kind_q inside {CMD_CREATE_SQ, CMD_DELETE_SQ});
    cqid_waddr = walk_write ? walk_addr_q : map_addr_t'(qid - 1'b1);
    cqid_wdata = (kind_q == CMD_CREATE_SQ && !walk_write) ? {1'b1, cqid_global} : '0;
  end

  always_ff @(posedge clk) begin
    if (del_start) begin
      del_cq_q <= count_raddr;
    end
  end

  sx_ram_1r1w #(
      .WIDTH(CQID_MAP_W),
      .DEPTH(IO_QUEUES)
  ) u_cqid_map (
      .clk    (clk),
      .we_i   (cqid_we),
      .waddr_i(cqid_waddr),
      .wdata_i(CQID_MAP_W'(cqid_wdata)),
      .wmask_i('1),
      .re_i   (map_read),
      .raddr_i(map_addr_t'(qid - 1'b1)),
      .rdata_o(cqid_map_rdata)
  );

  sx_ram_1r1w #(
      .WIDTH(COUNT_MAP_W),
      .DEPTH(IO_QUEUES)
  ) u_count_map (
      .clk    (clk),
      .we_i   (count_we),
      .waddr_i(count_waddr),
      .wdata_i(COUNT_MAP_W'(count_wdata)),
      .wmask_i('1),
      .re_i   (count_re),
      .raddr_i(count_raddr),
      .rdata_o(count_map_rdata)
  );

  // QUEUE UPDATES
  // One register drives both sq_cfg and cq_cfg, because at most one of the
  // two valids rises in a cycle and the receivers read the word only then.
  sx_qcfg_t cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_cfg_valid_o <= 1'b0;
      cq_cfg_valid_o <= 1'b0;
      cfg_q          <= '0;
    end else if (clear_all) begin
      sq_cfg_valid_o <= 1'b0;
      cq_cfg_valid_o <= 1'b0;
    end else begin
      sq_cfg_valid_o <= (check_fire && check_ok && kind_q == CMD_CREATE_SQ) || del_done;
      cq_cfg_valid_o <= check_fire && check_ok && kind_q inside {CMD_CREATE_CQ, CMD_DELETE_CQ};

      if (check_fire && check_ok && kind_q != CMD_DELETE_SQ && kind_q != CMD_ABORT) begin
        cfg_q <= check_cfg;
      end
      if (del_done) begin
        cfg_q <= '{fn: del_fn_q, qid: del_qid_q, create: 1'b0, default: '0};
      end
    end
  end

  assign sq_cfg_o = cfg_q;
  assign cq_cfg_o = cfg_q;

  // ABORT TABLE
  // Each entry waits for the FTL's answer to its kind-1 request. A command
  // that met the entry at dispatch counts as aborted too. The PF owns the
  // first entries and each VF one after them, so no function takes the room
  // of another.
  logic [ABORT_ENTRIES-1:0][SX_FN_W-1:0] entry_fn;
  logic [ABORT_ENTRIES-1:0] abort_drain;  // the entry's function drains
  logic [ABORT_ENTRIES-1:0] abort_clear;  // the entry's function is cleared
  logic [ABORT_ENTRIES-1:0] abort_valid_q;
  logic [ABORT_ENTRIES-1:0] abort_sent_q;  // request taken by sx_cmd
  logic [ABORT_INDEX_W-1:0] req_index_q;  // entry of the pending request
  logic req_fire;
  qid_t abort_sqid_q[ABORT_ENTRIES];
  logic [15:0] abort_cid_q[ABORT_ENTRIES];
  logic [ABORT_ENTRIES-1:0] abort_answered_q;
  logic [ABORT_ENTRIES-1:0] abort_found_q;
  logic [ABORT_INDEX_W-1:0] abort_free_index;
  logic abort_insert;
  sx_ftl_cmd_t req_q;
  logic req_drain;

  always_comb begin
    for (int e = 0; e < int'(ABORT_ENTRIES); e++) begin
      entry_fn[e] = (e < int'(PF_ABORTS)) ? '0 : SX_FN_W'(e - int'(PF_ABORTS) + 1);
      abort_drain[e] = ctl_i.drain[entry_fn[e]];
      abort_clear[e] = ctl_i.clear[entry_fn[e]];
    end
  end

  always_comb begin
    abort_free_index = ABORT_INDEX_W'(int'(PF_ABORTS) - 1 + int'(fn_q));
    abort_full = abort_valid_q[abort_free_index];
    if (fn_q == '0) begin
      abort_full = &abort_valid_q[PF_ABORTS-1:0];
      for (int e = int'(PF_ABORTS) - 1; e >= 0; e--) begin
        if (!abort_valid_q[e]) begin
          abort_free_index = ABORT_INDEX_W'(e);
        end
      end
    end
  end

  always_comb begin
    abort_finish_any   = 1'b0;
    abort_finish_index = '0;
    for (int e = int'(ABORT_ENTRIES) - 1; e >= 0; e--) begin
      if (abort_valid_q[e] && (abort_answered_q[e] || (abort_drain[e] && !abort_sent_q[e]))) begin
        abort_finish_any   = 1'b1;
        abort_finish_index = ABORT_INDEX_W'(e);
      end
    end
  end

  // A hit is registered only at the edge that frees the finishing entry, so
  // a hit of that entry in its finishing cycle is counted here.
  assign abort_dw0 = !(abort_found_q[abort_finish_index] ||
                       (abort_hit_valid_i && abort_hit_i == abort_finish_index));
  assign abort_insert = check_fire && kind_q == CMD_ABORT && check_ok;
  assign req_fire = abort_req_valid_o && abort_req_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid_q    <= '0;
      abort_sent_q     <= '0;
      abort_answered_q <= '0;
      abort_found_q    <= '0;
      req_pending_q    <= 1'b0;
      req_index_q      <= '0;
      req_q            <= '0;
      for (int e = 0; e < int'(ABORT_ENTRIES); e++) begin
        abort_sqid_q[e] <= '0;
        abort_cid_q[e]  <= '0;
        abort_slot_q[e] <= '0;
      end
    end else if (clear_all) begin
      abort_valid_q    <= '0;
      abort_sent_q     <= '0;
      abort_answered_q <= '0;
      req_pending_q    <= 1'b0;
    end else begin
      for (int e = 0; e < int'(ABORT_ENTRIES); e++) begin
        if (ftl_abort_valid_i && abort_valid_q[e] && ftl_abort_i.kind == SX_CPL_ABORT &&
            abort_slot_q[e] == ftl_abort_i.slot) begin
          abort_answered_q[e] <= 1'b1;
          if (ftl_abort_i.found) begin
            abort_found_q[e] <= 1'b1;
          end
        end
      end
      if (abort_hit_valid_i && abort_valid_q[abort_hit_i]) begin
        abort_found_q[abort_hit_i] <= 1'b1;
      end
      if (req_fire) begin
        abort_sent_q[req_index_q] <= 1'b1;
      end

      if (abort_insert) begin
        abort_sent_q[abort_free_index] <= 1'b0;
        abort_answered_q[abort_free_index] <= 1'b0;
        abort_found_q[abort_free_index] <= 1'b0;
        abort_sqid_q[abort_free_index] <= abort_sqid;
        abort_cid_q[abort_free_index] <= cdw10_high_q;
        abort_slot_q[abort_free_index] <= slot_q;
        req_pending_q <= 1'b1;
        req_index_q <= abort_free_index;
        req_q <= '{
            kind: SX_FTL_ABORT_CMD,
            fn: fn_q,
            slot: slot_q,
            sqid: abort_sqid,
            cid: cdw10_high_q,
            default: '0
        };
      end else if (abort_req_ready_i || req_drain) begin
        req_pending_q <= 1'b0;
      end

      // A function clear drops what is left of its entries
      abort_valid_q <= abort_valid_q & ~abort_clear &
          ~(abort_done ? ABORT_ENTRIES'(1) << abort_finish_index : '0) |
          (abort_insert ? ABORT_ENTRIES'(1) << abort_free_index : '0);
      if (abort_clear[req_index_q] && !abort_insert) begin
        req_pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < int'(ABORT_ENTRIES); e++) begin
      abort_sqid_o[e] = abort_sqid_q[e];
      abort_cid_o[e]  = abort_cid_q[e];
      abort_fn_o[e]   = entry_fn[e];
    end
  end

  // An entry stops matching after its first hit or a found answer, so a later
  // command that reuses the CID is not killed. The FTL answers every request
  // that sx_cmd took, even in a drain, and such an entry waits for its answer
  // because a late answer would otherwise match a new Abort in the same slot.
  // A request still here at drain start is withdrawn, because the FTL gets an
  // abort-all.
  assign abort_valid_o = abort_valid_q & ~abort_found_q;
  assign req_drain = ctl_i.drain[req_q.fn];
  assign abort_req_valid_o = req_pending_q && !req_drain;
  assign abort_req_o = req_q;

  // IDLE
  assign idle_o = !fields_valid_q && !out_valid_q && del_state_q == DEL_IDLE && abort_valid_q == '0 &&
      !dec_pending_q &&
      !req_pending_q && !sq_cfg_valid_o && !cq_cfg_valid_o;

  logic unused_signals;
  assign unused_signals = ^{ctl_i, fw_cfg_i, cdw11_q[15:3], ftl_abort_i.status, cqid_map_rdata,
                            count_map_rdata};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid_i || cmd_base_valid_i |-> !fields_valid_q);

  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_o && !done_ready_i && !clear_all |=> done_valid_o && $stable(
      done_o
  ));

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_fire |-> abort_valid_q[req_index_q] && !abort_sent_q[req_index_q]);

  a_answer_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftl_abort_valid_i && ftl_abort_i.kind == SX_CPL_ABORT |->
      (abort_valid_q & abort_sent_q) != '0);

  a_insert_room :
  assert property (@(posedge clk) disable iff (!rst_n) abort_insert |-> !abort_valid_q[abort_free_index]);

  a_delete_alone :
  assert property (@(posedge clk) disable iff (!rst_n) del_start |-> del_state_q == DEL_IDLE);

  a_del_qid :
  assert property (@(posedge clk) disable iff (!rst_n) del_active_q |-> del_qid_q != '0);

  // A command passes a delete only when it belongs to another function and
  // is no delete itself
  a_pass_other_function :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_fire && del_state_q != DEL_IDLE |-> fn_q != del_fn_q && kind_q != CMD_DELETE_SQ);

  a_abort_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_insert |-> entry_fn[abort_free_index] == fn_q);

  // A function holds a slot while its command is in the field register, so
  // its own clear never finds one there
  a_clear_no_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      fields_valid_q && !clear_all |-> !ctl_i.clear[fn_q]);

  a_walk_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) map_read |-> !walk_active_q);

  a_one_config :
  assert property (@(posedge clk) disable iff (!rst_n) !(sq_cfg_valid_o && cq_cfg_valid_o));

  // The ready is read one cycle before a set-up leaves, which is safe only
  // while no set-up leaves in the cycle of a check.
  a_config_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) cq_cfg_valid_o |-> !check_fire);

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {check_fire && check_immediate, del_done, abort_done}
  ));

  // A request waits until it is taken, or is withdrawn when a drain of its
  // function begins
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_req_valid_o && !abort_req_ready_i |=>
      ctl_i.drain[$past(
      abort_req_o.fn
  )] || (abort_req_valid_o && $stable(
      abort_req_o
  )));
`endif

endmodule
