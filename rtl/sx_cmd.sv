// Streaming SQE parser and checker with the command table and FTL dispatch.
module sx_cmd
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG,
    parameter type ftl_cmd_t = sx_ftl_cmd_t,
    parameter int unsigned ABORT_ENTRIES = SX_ABORT_ENTRIES,
    parameter int unsigned ABORT_INDEX_W = SX_ABORT_INDEX_W
) (
    input logic clk,
    input logic rst_n,
    input sx_ctl_t ctl_i,
    input sx_fw_cfg_t fw_cfg_i,
    input sx_sq_del_t sq_del_i,

    // pending Aborts from sx_adm
    input logic [ABORT_ENTRIES-1:0] abort_valid_i,
    input logic [ABORT_ENTRIES-1:0][SX_QID_W-1:0] abort_sqid_i,
    input logic [ABORT_ENTRIES-1:0][15:0] abort_cid_i,
    input logic [ABORT_ENTRIES-1:0][SX_FN_W-1:0] abort_fn_i,
    output logic abort_hit_valid_o,
    output logic [ABORT_INDEX_W-1:0] abort_hit_o,
    input logic abort_req_valid_i,
    output logic abort_req_ready_o,
    input sx_ftl_cmd_t abort_req_i,

    // SQE beats from sx_sqf
    input logic sqe_valid_i,
    input sx_sqe_beat_t sqe_i,

    // CQ of an SQ, looked up in sx_arb
    output logic [ SX_FN_W-1:0] cq_lookup_fn_o,
    output logic [SX_QID_W-1:0] cq_lookup_sqid_o,
    input  logic [SX_QID_W-1:0] cq_lookup_cqid_i,

    // admin beats to sx_adm
    output logic adm_sqe_valid_o,
    output sx_sqe_beat_t adm_sqe_o,

    // slot state to sx_cpl
    output logic slot_info_valid_o,
    output sx_slot_info_t slot_info_o,
    output logic local_done_valid_o,
    input logic local_done_ready_i,
    output sx_slot_done_t local_done_o,

    // dropped slots back to sx_sqf
    output logic drop_valid_o,
    output logic [SX_SLOT_W-1:0] drop_o,
    output logic [SX_FN_W-1:0] drop_fn_o,
    output logic adm_drop_o,  // an admin entry was dropped, its mailbox room returns

    // FTL descriptors
    output logic ftl_cmd_valid_o,
    input logic ftl_cmd_ready_i,
    output ftl_cmd_t ftl_cmd_o,

    // table reads from sx_prp
    input logic tbl_req_valid_i,
    output logic tbl_req_ready_o,
    input logic [SX_SLOT_W-1:0] tbl_req_slot_i,
    output logic tbl_rsp_valid_o,
    output sx_cmd_entry_t tbl_rsp_o,

    output logic [SX_FN-1:0] fn_abort_owed_o,
    output logic idle_o
);

  localparam int unsigned TAGS = CFG.fetch_tags;
  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned BEATS = 512 / CFG.axi_data_width;
  localparam logic [SX_SQE_BEAT_W-1:0] LAST_BEAT = SX_SQE_BEAT_W'(BEATS - 1);
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned BYTES_W = 42;  // (NLB + 1) << 24 at most

  // SQE byte offsets
  localparam int unsigned OFFSET_CDW0 = 0;
  localparam int unsigned OFFSET_NSID = 4;
  localparam int unsigned OFFSET_PRP1 = 24;
  localparam int unsigned OFFSET_PRP2 = 32;
  localparam int unsigned OFFSET_CDW10 = 40;
  localparam int unsigned OFFSET_CDW11 = 44;
  localparam int unsigned OFFSET_CDW12 = 48;

  typedef logic [SX_SLOT_W-1:0] slot_t;
  typedef logic [SX_FN_W-1:0] fn_t;

  typedef enum logic [2:0] {
    FAIL_NONE,
    FAIL_OPCODE,
    FAIL_FIELD,
    FAIL_NAMESPACE,
    FAIL_LBA,
    FAIL_PRP_OFFSET,
    FAIL_SQ_DELETED,
    FAIL_ABORTED
  } fail_e;

  typedef enum logic [1:0] {
    OUT_DROP,
    OUT_ADMIN,
    OUT_LOCAL,
    OUT_PASS
  } outcome_e;

  typedef struct packed {
    slot_t               slot;
    fn_t                 fn;
    logic [SX_QID_W-1:0] sqid;
    logic                drop;
    logic [31:0]         cdw0;
    logic [31:0]         nsid;
    logic [63:0]         prp1;
    logic [63:0]         prp2;
    logic [31:0]         cdw10;
    logic [31:0]         cdw11;
    logic [31:0]         cdw12;
  } parsed_t;

  typedef struct packed {
    slot_t               slot;
    fn_t                 fn;
    logic [SX_QID_W-1:0] sqid;
    logic [SX_QID_W-1:0] cqid;
    logic [15:0]         cid;
    logic                drop;
    logic                admin;
    fail_e               early_fail;   // opcode, fused, PSDT and namespace
    fail_e               dptr_fail;
    logic                range_check;
    logic                size_check;
    logic                slba_high;
    logic [SX_LBA_W:0]   lba_end;
    logic [SX_NS_W-1:0]  ns;
    logic [BYTES_W-1:0]  bytes;
  } checked_t;

  typedef struct packed {
    slot_t    slot;
    fn_t      fn;
    outcome_e outcome;
    fail_e    fail;
  } result_t;

  typedef struct packed {
    slot_t slot;
    fail_e fail;
  } local_t;

  // ENTRY TRACKING PER TAG
  // A tag holds one entry at a time, and its beats arrive in order.
  logic last_beat;
  logic beat_error;
  logic entry_error;
  logic [TAGS-1:0] tag_busy_q;
  logic [TAGS-1:0] tag_error_q;

  assign last_beat   = sqe_valid_i && sqe_i.beat == LAST_BEAT;
  assign beat_error  = sqe_i.error || ctl_i.drain[sqe_i.fn];
  assign entry_error = beat_error || (sqe_i.beat != '0 && tag_error_q[sqe_i.tag]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q  <= '0;
      tag_error_q <= '0;
    end else if (sqe_valid_i) begin
      tag_busy_q[sqe_i.tag]  <= !last_beat;
      tag_error_q[sqe_i.tag] <= !last_beat && entry_error;
    end
  end

  // ADMIN BEATS
  // Admin beats pass straight to sx_adm, which stores them. A drain of the
  // entry's function marks them as failed, so sx_adm discards the entry just
  // as this parser drops it.
  always_comb begin
    adm_sqe_valid_o = sqe_valid_i && sqe_i.sqid == '0;
    adm_sqe_o = sqe_i;
    adm_sqe_o.error = beat_error;
  end

  // FIELD CAPTURE
  // The held fields come out of a RAM a cycle after the last beat, so the
  // rest of the entry waits one stage for them.
  localparam int unsigned FIELDS = 7;
  localparam int unsigned FieldOffset[FIELDS] = '{
      OFFSET_CDW0,
      OFFSET_NSID,
      OFFSET_PRP1,
      OFFSET_PRP2,
      OFFSET_CDW10,
      OFFSET_CDW11,
      OFFSET_CDW12
  };
  localparam int unsigned FieldWidth[FIELDS] = '{32, 32, 64, 64, 32, 32, 32};
  localparam int unsigned FIELDS_W = 288;

  logic s0_valid_q;
  slot_t s0_slot_q;
  fn_t s0_fn_q;
  logic [SX_QID_W-1:0] s0_sqid_q;
  logic s0_drop_q;
  logic [FIELDS_W-1:0] fields;
  parsed_t parsed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= last_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (last_beat) begin
      s0_slot_q <= sqe_i.slot;
      s0_fn_q   <= sqe_i.fn;
      s0_sqid_q <= sqe_i.sqid;
      s0_drop_q <= entry_error;
    end
  end

  sx_cmd_field #(
      .CFG    (CFG),
      .FIELDS (FIELDS),
      .OFFSET (FieldOffset),
      .WIDTH  (FieldWidth),
      .TOTAL_W(FIELDS_W)
  ) u_fields (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid_i(sqe_valid_i),
      .beat_i      (sqe_i),
      .fields_o    (fields)
  );

  assign {parsed.cdw0, parsed.nsid, parsed.prp1, parsed.prp2, parsed.cdw10, parsed.cdw11,
          parsed.cdw12} = fields;
  assign parsed.slot = s0_slot_q;
  assign parsed.fn = s0_fn_q;
  assign parsed.sqid = s0_sqid_q;
  assign parsed.drop = s0_drop_q;

  // DECODE
  // The entry is decoded straight from the field RAM output and the
  // last-beat flops, and lands in the range stage.
  assign cq_lookup_fn_o = s0_fn_q;
  assign cq_lookup_sqid_o = s0_sqid_q;

  logic [7:0] opcode;
  logic [63:0] slba;
  logic [15:0] nlb;
  logic [SX_NS_W-1:0] ns;
  logic is_admin;
  logic is_rw;
  logic is_wz;
  logic is_dsm;
  logic opcode_ok;
  logic psdt_sgl;
  logic psdt_ok;
  logic ns_ok;
  logic ns_attached;
  sx_opclass_e opclass;
  checked_t checked;
  sx_cmd_entry_t entry;

  always_comb begin
    opcode = parsed.cdw0[7:0];
    slba = {parsed.cdw11, parsed.cdw10};
    nlb = parsed.cdw12[15:0];
    ns = SX_NS_W'(parsed.nsid - 32'd1);
    is_admin = parsed.sqid == '0;

    opcode_ok = 1'b1;
    case (opcode)
      SX_NVM_FLUSH: opclass = SX_OP_FLUSH;
      SX_NVM_WRITE: opclass = SX_OP_WRITE;
      SX_NVM_READ: opclass = SX_OP_READ;
      SX_NVM_WRITE_ZEROES: opclass = SX_OP_WZ;
      SX_NVM_DSM: opclass = SX_OP_DSM;
      default: begin
        opclass   = SX_OP_FLUSH;
        opcode_ok = 1'b0;
      end
    endcase
    is_rw = opclass == SX_OP_READ || opclass == SX_OP_WRITE;
    is_wz = opclass == SX_OP_WZ;
    is_dsm = opclass == SX_OP_DSM;

    psdt_sgl = parsed.cdw0[15:14] == 2'b01;
    psdt_ok = parsed.cdw0[15] == 1'b0 && (CFG.sgl_enable || !psdt_sgl);
    // With one function every namespace is attached, as before functions.
    ns_attached = (SX_FN == 1) || fw_cfg_i.fn[parsed.fn].ns_attach[ns];
    ns_ok = parsed.nsid != '0 && parsed.nsid <= CFG.namespaces && fw_cfg_i.ns[ns].active &&
        ns_attached;

    // Checks in priority order
    checked = '0;
    checked.slot = parsed.slot;
    checked.fn = parsed.fn;
    checked.sqid = parsed.sqid;
    checked.cid = parsed.cdw0[31:16];
    checked.cqid = cq_lookup_cqid_i;
    checked.drop = parsed.drop;
    checked.admin = is_admin;
    if (!opcode_ok) begin
      checked.early_fail = FAIL_OPCODE;
    end else if (parsed.cdw0[9:8] != 2'b00 || !psdt_ok) begin
      checked.early_fail = FAIL_FIELD;
    end else if (!ns_ok) begin
      checked.early_fail = FAIL_NAMESPACE;
    end else begin
      checked.early_fail = FAIL_NONE;
    end

    if (psdt_sgl) begin
      checked.dptr_fail = (parsed.prp1[63:SX_HADDR_W] != '0) ? FAIL_FIELD : FAIL_NONE;
    end else if (parsed.prp1[1:0] != 2'b00) begin
      checked.dptr_fail = FAIL_PRP_OFFSET;
    end else if (parsed.prp1[63:SX_HADDR_W] != '0 || parsed.prp2[63:SX_HADDR_W] != '0) begin
      checked.dptr_fail = FAIL_FIELD;
    end else begin
      checked.dptr_fail = FAIL_NONE;
    end
    if (!(is_rw || is_dsm)) begin
      checked.dptr_fail = FAIL_NONE;
    end

    checked.range_check = is_rw || is_wz;
    checked.size_check = is_rw;
    checked.slba_high = slba[63:SX_LBA_W] != '0;
    checked.lba_end = {1'b0, slba[SX_LBA_W-1:0]} + (SX_LBA_W + 1)'(nlb) + 1'b1;
    checked.ns = ns;
    checked.bytes = (BYTES_W'(nlb) + 1'b1) << (5'(fw_cfg_i.ns[ns].lbads) + 5'd9);

    // Table word
    entry = '0;
    entry.cid = parsed.cdw0[31:16];
    entry.fn = parsed.fn;
    entry.sqid = parsed.sqid;
    entry.psdt = parsed.cdw0[15:14];
    if (is_admin) begin
      entry.opclass = SX_OP_ADMIN;
    end else begin
      entry.opclass = opclass;
      entry.ns = ns;
    end
    if (!is_admin && (is_rw || is_wz)) begin
      entry.slba = slba[SX_LBA_W-1:0];
      entry.nlb  = nlb;
      entry.attr = {is_wz && parsed.cdw12[25], parsed.cdw12[30], parsed.cdw12[31]};
    end else if (!is_admin && is_dsm) begin
      entry.nlb  = {8'h00, parsed.cdw10[7:0]};
      entry.attr = parsed.cdw11[2:0];
    end
    if (!is_admin && CFG.sgl_enable && psdt_sgl) begin
      entry.dptr = {parsed.prp2[63:56], parsed.prp2[31:0], 8'h00, parsed.prp1[SX_HADDR_W-1:0]};
    end else begin
      entry.dptr = {parsed.prp2[SX_HADDR_W-1:2], parsed.prp1[SX_HADDR_W-1:2]};
    end
  end

  // RANGE AND SIZE
  logic s1_valid_q;
  checked_t s1_q;
  logic [BYTES_W-1:0] max_bytes_q;
  logic lba_bad;
  logic size_bad;
  result_t result;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q  <= 1'b0;
      max_bytes_q <= '0;
    end else begin
      s1_valid_q <= s0_valid_q;
      if (fw_cfg_i.mdts == '0 || (BYTES_W'(4096) << fw_cfg_i.mdts) > BYTES_W'(CFG.mdts_bytes)) begin
        max_bytes_q <= BYTES_W'(CFG.mdts_bytes);
      end else begin
        max_bytes_q <= BYTES_W'(4096) << fw_cfg_i.mdts;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid_q) begin
      s1_q <= checked;
    end
  end

  assign slot_info_valid_o = s1_valid_q && !s1_q.drop;
  assign slot_info_o = '{
          slot: s1_q.slot,
          cid: s1_q.cid,
          fn: s1_q.fn,
          sqid: s1_q.sqid,
          cqid: s1_q.cqid
      };

  // The namespace table is firmware configuration, read again here rather
  // than carried from the decode stage.
  assign lba_bad = s1_q.slba_high || s1_q.lba_end > {1'b0, fw_cfg_i.ns[s1_q.ns].nsze};
  assign size_bad = s1_q.bytes > max_bytes_q;

  logic s1_deleted;

  assign s1_deleted = sq_del_i.active && sq_del_i.sqid == s1_q.sqid;

  always_comb begin
    result.slot = s1_q.slot;
    result.fn   = s1_q.fn;
    if (s1_deleted) begin
      result.fail = FAIL_SQ_DELETED;
    end else if (s1_q.early_fail != FAIL_NONE) begin
      result.fail = s1_q.early_fail;
    end else if (s1_q.range_check && lba_bad) begin
      result.fail = FAIL_LBA;
    end else if (s1_q.size_check && size_bad) begin
      result.fail = FAIL_FIELD;
    end else begin
      result.fail = s1_q.dptr_fail;
    end

    if (s1_q.drop) begin
      result.outcome = OUT_DROP;
    end else if (s1_q.admin) begin
      result.outcome = OUT_ADMIN;
    end else if (result.fail != FAIL_NONE) begin
      result.outcome = OUT_LOCAL;
    end else begin
      result.outcome = OUT_PASS;
    end
  end

  // TABLE WRITE AND QUEUES
  // Every entry that is not dropped writes its word from the decode stage,
  // a cycle before its outcome is known. A word of an entry that then fails
  // a check is never read.
  logic parse_drop;
  logic table_write;
  logic queue_push;
  logic local_push;

  assign parse_drop  = s1_valid_q && result.outcome == OUT_DROP;
  assign table_write = s0_valid_q && !parsed.drop;
  assign queue_push  = s1_valid_q && result.outcome == OUT_PASS;
  assign local_push  = s1_valid_q && result.outcome == OUT_LOCAL;

  // An array of 256 to 1,023 bits is widened to 1,024 bits, so the RAM
  // wrapper puts it in a macro instead of about four cells a bit of flops.
  function automatic int unsigned macro_width(input int unsigned width, input int unsigned depth);
    if (width * depth >= 256 && width * depth < 1024) begin
      return (1024 + depth - 1) / depth;
    end
    return width;
  endfunction

  // LOCAL COMPLETIONS
  // Every slot can fail at once while sx_cpl stalls, so the queue holds all
  // of them.
  logic local_in_ready;
  localparam int unsigned LOCAL_W = macro_width($bits(local_t), SLOTS);

  local_t local_entry;
  local_t local_head;
  logic [LOCAL_W-1:0] local_word;
  logic [SLOT_COUNT_W-1:0] local_count;
  logic [7:0] local_sc;

  logic kill_valid;
  logic kill_ready;
  logic [SX_SLOT_W-1:0] kill_slot;
  logic kill_deleted;
  logic local_in_valid;

  // Parser results win the FIFO input, and a command ended at dispatch waits.
  assign kill_ready = !local_push && local_in_ready;
  assign local_in_valid = local_push || kill_valid;
  assign local_entry = local_push ?
      '{slot: result.slot, fail: result.fail} :
      '{slot: kill_slot, fail: kill_deleted ? FAIL_SQ_DELETED : FAIL_ABORTED};

  sx_fifo_ram #(
      .T    (logic [LOCAL_W-1:0]),
      .DEPTH(SLOTS)
  ) u_local (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (local_in_valid),
      .in_ready_o (local_in_ready),
      .in_data_i  (LOCAL_W'(local_entry)),
      .out_valid_o(local_done_valid_o),
      .out_ready_i(local_done_ready_i),
      .out_data_o (local_word),
      .count_o    (local_count)
  );

  assign local_head = local_t'(local_word[$bits(local_t)-1:0]);

  logic local_dnr;

  assign local_dnr = !(local_head.fail inside {FAIL_SQ_DELETED, FAIL_ABORTED});

  always_comb begin
    case (local_head.fail)
      FAIL_SQ_DELETED: local_sc = SX_SC_ABORT_SQ_DELETED;
      FAIL_ABORTED: local_sc = SX_SC_ABORT_REQUESTED;
      FAIL_OPCODE: local_sc = SX_SC_INVALID_OPCODE;
      FAIL_NAMESPACE: local_sc = SX_SC_INVALID_NAMESPACE;
      FAIL_LBA: local_sc = SX_SC_LBA_OUT_OF_RANGE;
      FAIL_PRP_OFFSET: local_sc = SX_SC_PRP_OFFSET_INVALID;
      default: local_sc = SX_SC_INVALID_FIELD;
    endcase
  end

  assign local_done_o = '{
          slot: local_head.slot,
          status: sx_status(SX_SCT_GENERIC, local_sc, local_dnr),
          dw0: 32'h0
      };

  // FUNCTION OF THE DELETED SQ
  // The abort-SQ request names the function whose queue range holds the SQ.
  // Deletes are rare, so one range is compared a cycle and the request waits
  // for the answer, at most one cycle per function. Ranges change only while
  // their function is disabled, so they need no hand-off.
  fn_t  del_fn;
  logic del_fn_valid;

  if (SX_FN == 1) begin : g_one_fn
    assign del_fn = '0;
    assign del_fn_valid = 1'b1;
  end else begin : g_del_scan
    localparam int unsigned RANGE_W = SX_QID_W + 1;

    sx_sq_del_t del_seen_q;
    logic [SX_QID_W-1:0] del_sqid_q;
    fn_t del_scan_q;
    fn_t del_fn_q;
    logic del_fn_valid_q;
    logic del_start;
    logic del_hit;
    logic [SX_QID_W-1:0] scan_base;
    logic [SX_QCNT_W-1:0] scan_count;

    // A new delete starts the scan in the cycle the table queues its request
    assign del_start = sq_del_i.active && !(del_seen_q.active && del_seen_q.sqid == sq_del_i.sqid);
    assign scan_base = fw_cfg_i.fn[del_scan_q].sq_base;
    assign scan_count = fw_cfg_i.fn[del_scan_q].sq_count;
    // An SQ below the base wraps to a difference above every count
    assign del_hit = RANGE_W'(del_sqid_q) - RANGE_W'(scan_base) < RANGE_W'(scan_count);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        del_seen_q <= '0;
        del_sqid_q <= '0;
        del_scan_q <= '0;
        del_fn_q <= '0;
        del_fn_valid_q <= 1'b0;
      end else begin
        del_seen_q <= sq_del_i;
        if (del_start) begin
          del_sqid_q <= sq_del_i.sqid;
          del_scan_q <= '0;
          del_fn_valid_q <= 1'b0;
        end else if (!del_fn_valid_q) begin
          if (del_hit || del_scan_q == fn_t'(SX_FN - 1)) begin
            del_fn_q <= del_hit ? del_scan_q : '0;
            del_fn_valid_q <= 1'b1;
          end
          del_scan_q <= del_scan_q + 1'b1;
        end
      end
    end

    assign del_fn = del_fn_q;
    assign del_fn_valid = del_fn_valid_q;
  end

  // TABLE AND DISPATCH
  logic drain_drop_valid;
  logic [SX_SLOT_W-1:0] drain_drop_slot;
  fn_t drain_drop_fn;
  logic table_idle;

  sx_cmd_table #(
      .CFG          (CFG),
      .ftl_cmd_t    (ftl_cmd_t),
      .ABORT_ENTRIES(ABORT_ENTRIES),
      .ABORT_INDEX_W(ABORT_INDEX_W)
  ) u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .run_i             (ctl_i.run),
      .drain_i           (ctl_i.drain),
      .drain_all_i       (ctl_i.all),
      .sq_del_i          (sq_del_i),
      .sq_del_fn_i       (del_fn),
      .sq_del_fn_valid_i (del_fn_valid),
      .abort_valid_i     (abort_valid_i),
      .abort_sqid_i      (abort_sqid_i),
      .abort_cid_i       (abort_cid_i),
      .abort_fn_i        (abort_fn_i),
      .abort_hit_valid_o (abort_hit_valid_o),
      .abort_hit_o       (abort_hit_o),
      .abort_req_valid_i (abort_req_valid_i),
      .abort_req_ready_o (abort_req_ready_o),
      .abort_req_i       (abort_req_i),
      .write_valid_i     (table_write),
      .write_slot_i      (parsed.slot),
      .write_entry_i     (entry),
      .queue_valid_i     (queue_push),
      .queue_slot_i      (result.slot),
      .queue_fn_i        (result.fn),
      .tbl_req_valid_i   (tbl_req_valid_i),
      .tbl_req_ready_o   (tbl_req_ready_o),
      .tbl_req_slot_i    (tbl_req_slot_i),
      .tbl_rsp_valid_o   (tbl_rsp_valid_o),
      .tbl_rsp_o         (tbl_rsp_o),
      .ftl_cmd_valid_o   (ftl_cmd_valid_o),
      .ftl_cmd_ready_i   (ftl_cmd_ready_i),
      .ftl_cmd_o         (ftl_cmd_o),
      .drain_drop_valid_o(drain_drop_valid),
      .drain_drop_ready_i(!parse_drop),
      .drain_drop_slot_o (drain_drop_slot),
      .drain_drop_fn_o   (drain_drop_fn),
      .kill_valid_o      (kill_valid),
      .kill_ready_i      (kill_ready),
      .kill_slot_o       (kill_slot),
      .kill_deleted_o    (kill_deleted),
      .abort_owed_o      (fn_abort_owed_o),
      .idle_o            (table_idle)
  );

  // DROPS
  // A parser drop wins, and a drained queue entry waits a cycle.
  assign drop_valid_o = parse_drop || drain_drop_valid;
  assign drop_o = parse_drop ? result.slot : drain_drop_slot;
  assign drop_fn_o = parse_drop ? result.fn : drain_drop_fn;

  // sx_arb reserved mailbox room for every admin entry it granted, and an
  // entry dropped here never reaches the mailbox.
  assign adm_drop_o = parse_drop && s1_q.admin;

  assign idle_o = tag_busy_q == '0 && !adm_sqe_valid_o && !s0_valid_q && !s1_valid_q &&
      !local_done_valid_o && table_idle;

  logic unused_signals;
  assign unused_signals = ^{fw_cfg_i, ctl_i, local_count, local_word, parsed.cdw0[13:10],
                            parsed.cdw12[29:26], parsed.cdw12[24:16]};

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [SX_SQE_BEAT_W-1:0] next_beat_q[TAGS];
  slot_t entry_slot_q[TAGS];
  logic [SLOTS-1:0] owned_q;
  logic ftl_leave;
  logic local_leave;
  logic drain_leave;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tag = 0; tag < int'(TAGS); tag++) begin
        next_beat_q[tag] <= '0;
      end
    end else if (sqe_valid_i) begin
      next_beat_q[sqe_i.tag] <= last_beat ? '0 : sqe_i.beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sqe_valid_i && sqe_i.beat == '0) begin
      entry_slot_q[sqe_i.tag] <= sqe_i.slot;
    end
  end

  // Ownership of slots between the parser and their next owner
  assign ftl_leave   = ftl_cmd_valid_o && ftl_cmd_ready_i && ftl_cmd_o.kind == SX_FTL_CMD;
  assign local_leave = local_done_valid_o && local_done_ready_i;
  assign drain_leave = drop_valid_o && !parse_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      if (ftl_leave) owned_q[ftl_cmd_o.slot] <= 1'b0;
      if (local_leave) owned_q[local_done_o.slot] <= 1'b0;
      if (drain_leave) owned_q[drop_o] <= 1'b0;
      if (queue_push || local_push) owned_q[result.slot] <= 1'b1;
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqe_valid_i |-> sqe_i.beat == next_beat_q[sqe_i.tag]);

  a_beat_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqe_valid_i && sqe_i.beat != '0 |-> sqe_i.slot == entry_slot_q[sqe_i.tag]);

  a_local_room :
  assert property (@(posedge clk) disable iff (!rst_n) local_push |-> local_in_ready);


  a_parsed_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q |-> !owned_q[result.slot]);

  a_ftl_leave_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ftl_leave |-> owned_q[ftl_cmd_o.slot]);

  a_local_leave_owned :
  assert property (@(posedge clk) disable iff (!rst_n) local_leave |-> owned_q[local_done_o.slot]);

  a_drain_leave_owned :
  assert property (@(posedge clk) disable iff (!rst_n) drain_leave |-> owned_q[drop_o]);

  a_leave_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ftl_leave && local_leave && ftl_cmd_o.slot == local_done_o.slot) &&
      !(ftl_leave && drain_leave && ftl_cmd_o.slot == drop_o) &&
      !(local_leave && drain_leave && local_done_o.slot == drop_o));

  a_local_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      local_done_valid_o && !local_done_ready_i |=> local_done_valid_o && $stable(
      local_done_o
  ));
`endif

endmodule
