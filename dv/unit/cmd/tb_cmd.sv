// Random SQEs on interleaved fetch tags through sx_cmd against a parser model.
module tb_cmd;
  import sx_pkg::*;

  localparam sx_cfg_t CFG = SX_CFG;
  localparam int unsigned TAGS = CFG.fetch_tags;
  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned BEATS = 512 / CFG.axi_data_width;
  localparam int unsigned BeatBits = CFG.axi_data_width;
  localparam int unsigned QUEUES = CFG.io_queues + 1;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned FNS = SX_FN;
  localparam int unsigned ABORTS = SX_ABORT_ENTRIES;

  typedef enum int {
    K_VALID,
    K_DPTR_IGNORED,
    K_FETCH_ERROR,
    K_OPCODE,
    K_FUSE,
    K_PSDT,
    K_NSID,
    K_SLBA_HIGH,
    K_LBA_RANGE,
    K_SIZE,
    K_PRP_OFFSET,
    K_PRP_HIGH,
    K_SGL_HIGH,
    K_RANDOM,
    K_ADMIN,
    K_COUNT
  } kind_e;

  typedef enum int {
    E_DROP,
    E_ADMIN,
    E_LOCAL,
    E_PASS
  } outcome_e;

  typedef struct {
    outcome_e      outcome;
    logic [7:0]    sc;
    logic [15:0]   cid;
    int            fn;
    int            sqid;
    sx_ftl_cmd_t   ftl;
    sx_cmd_entry_t word;
  } expect_t;

  typedef struct {
    logic [511:0] bits;
    int           fn;
    int           sqid;
    logic [3:0]   error_beats;
    kind_e        kind;
  } entry_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  sx_ctl_t ctl;
  sx_fw_cfg_t fw_cfg;
  logic sqe_valid;
  sx_sqe_beat_t sqe;
  logic [SX_FN_W-1:0] cq_lookup_fn;
  logic [SX_QID_W-1:0] cq_lookup_sqid;
  logic [SX_QID_W-1:0] cq_lookup_cqid;
  logic adm_sqe_valid;
  sx_sqe_beat_t adm_sqe;
  logic slot_info_valid;
  sx_slot_info_t slot_info;
  logic local_done_valid;
  logic local_done_ready;
  sx_slot_done_t local_done;
  logic drop_valid;
  logic [SX_SLOT_W-1:0] drop;
  logic [SX_FN_W-1:0] drop_fn;
  logic adm_drop;
  logic ftl_cmd_valid;
  logic ftl_cmd_ready;
  sx_ftl_cmd_t ftl_cmd;
  logic tbl_req_valid;
  logic tbl_req_ready;
  logic [SX_SLOT_W-1:0] tbl_req_slot;
  logic tbl_rsp_valid;
  sx_cmd_entry_t tbl_rsp;
  logic idle;
  sx_sq_del_t sq_del;
  logic [ABORTS-1:0] abort_valid;
  logic [ABORTS-1:0][SX_QID_W-1:0] abort_sqid;
  logic [ABORTS-1:0][15:0] abort_cid;
  logic [ABORTS-1:0][SX_FN_W-1:0] abort_fn;
  logic abort_hit_valid;
  logic [SX_ABORT_INDEX_W-1:0] abort_hit;
  logic abort_req_valid;
  logic abort_req_ready;
  sx_ftl_cmd_t abort_req;

  always #5 clk = ~clk;

  sx_cmd #(
      .CFG(CFG)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_i             (ctl),
      .fw_cfg_i          (fw_cfg),
      .sq_del_i          (sq_del),
      .abort_valid_i     (abort_valid),
      .abort_sqid_i      (abort_sqid),
      .abort_cid_i       (abort_cid),
      .abort_fn_i        (abort_fn),
      .abort_hit_valid_o (abort_hit_valid),
      .abort_hit_o       (abort_hit),
      .abort_req_valid_i (abort_req_valid),
      .abort_req_ready_o (abort_req_ready),
      .abort_req_i       (abort_req),
      .sqe_valid_i       (sqe_valid),
      .sqe_i             (sqe),
      .cq_lookup_fn_o    (cq_lookup_fn),
      .cq_lookup_sqid_o  (cq_lookup_sqid),
      .cq_lookup_cqid_i  (cq_lookup_cqid),
      .adm_sqe_valid_o   (adm_sqe_valid),
      .adm_sqe_o         (adm_sqe),
      .slot_info_valid_o (slot_info_valid),
      .slot_info_o       (slot_info),
      .local_done_valid_o(local_done_valid),
      .local_done_ready_i(local_done_ready),
      .local_done_o      (local_done),
      .drop_valid_o      (drop_valid),
      .drop_o            (drop),
      .drop_fn_o         (drop_fn),
      .adm_drop_o        (adm_drop),
      .ftl_cmd_valid_o   (ftl_cmd_valid),
      .ftl_cmd_ready_i   (ftl_cmd_ready),
      .ftl_cmd_o         (ftl_cmd),
      .tbl_req_valid_i   (tbl_req_valid),
      .tbl_req_ready_o   (tbl_req_ready),
      .tbl_req_slot_i    (tbl_req_slot),
      .tbl_rsp_valid_o   (tbl_rsp_valid),
      .tbl_rsp_o         (tbl_rsp),
      .idle_o            (idle)
  );

  // CQ LOOKUP STAND-IN
  // The stand-in answers with a CQ that depends on the function too, so a
  // wrong cq_lookup_fn shows in slot_info.
  function automatic logic [SX_QID_W-1:0] cqid_of(input int sqid, input int fn);
    return SX_QID_W'((sqid * 5 + fn * 3 + 3) % QUEUES);
  endfunction

  assign cq_lookup_cqid = cqid_of(int'(cq_lookup_sqid), int'(cq_lookup_fn));

  // I/O SQs belong to functions in ranges of equal size, as fw_cfg gives
  // them, and admin entries to any function.
  function automatic int fn_of(input int sqid);
    return (sqid == 0) ? 0 : (sqid - 1) * int'(FNS) / (int'(QUEUES) - 1);
  endfunction

  // REFERENCE MODEL
  longint unsigned max_bytes;
  int errors = 0;

  function automatic longint unsigned model_max_bytes(input logic [3:0] mdts);
    longint unsigned limit;
    limit = longint'(CFG.mdts_bytes);
    if (mdts == 0) return limit;
    return ((64'd4096 << mdts) < limit) ? (64'd4096 << mdts) : limit;
  endfunction

  function automatic expect_t model(input logic [511:0] e, input int sqid, input int fn,
                                    input bit dropped);
    expect_t x;
    logic [7:0] opcode;
    logic [1:0] fuse;
    logic [1:0] psdt;
    logic [31:0] nsid;
    logic [63:0] prp1;
    logic [63:0] prp2;
    logic [31:0] cdw10;
    logic [31:0] cdw11;
    logic [31:0] cdw12;
    longint unsigned slba;
    longint unsigned nlb;
    longint unsigned bytes;
    bit rw;
    bit wz;
    bit dsm;
    bit known;
    sx_ns_t ns;

    opcode = e[7:0];
    fuse = e[9:8];
    psdt = e[15:14];
    nsid = e[63:32];
    prp1 = e[24*8+:64];
    prp2 = e[32*8+:64];
    cdw10 = e[40*8+:32];
    cdw11 = e[44*8+:32];
    cdw12 = e[48*8+:32];
    slba = {cdw11, cdw10};
    nlb = longint'(cdw12[15:0]);

    x = '{outcome: E_PASS, sc: 8'h00, cid: e[31:16], fn: fn, sqid: sqid, ftl: '0, word: '0};
    x.word.cid = e[31:16];
    x.word.fn = SX_FN_W'(fn);
    x.word.sqid = SX_QID_W'(sqid);
    x.word.psdt = psdt;

    if (dropped) begin
      x.outcome = E_DROP;
      return x;
    end

    if (sqid == 0) begin
      x.outcome = E_ADMIN;
      x.word.opclass = SX_OP_ADMIN;
      x.word.dptr = {prp2[SX_HADDR_W-1:2], prp1[SX_HADDR_W-1:2]};
      return x;
    end

    rw = opcode == 8'h01 || opcode == 8'h02;
    wz = opcode == 8'h08;
    dsm = opcode == 8'h09;
    known = rw || wz || dsm || opcode == 8'h00;
    x.outcome = E_LOCAL;
    if (!known) begin
      x.sc = 8'h01;
      return x;
    end
    if (fuse != 0) begin
      x.sc = 8'h02;
      return x;
    end
    if (psdt[1] || (psdt == 2'b01 && !CFG.sgl_enable)) begin
      x.sc = 8'h02;
      return x;
    end
    if (nsid == 0 || nsid > CFG.namespaces || !fw_cfg.ns[nsid-1].active) begin
      x.sc = 8'h0B;
      return x;
    end
    // An active namespace not attached to the function. One function has
    // every namespace.
    if (FNS > 1 && !fw_cfg.fn[fn].ns_attach[nsid-1]) begin
      x.sc = 8'h0B;
      detached_count++;
      return x;
    end
    ns = fw_cfg.ns[nsid-1];
    if ((rw || wz) && ((slba >> 40) != 0 || slba + nlb + 1 > longint'(ns.nsze))) begin
      x.sc = 8'h80;
      return x;
    end
    bytes = (nlb + 1) << (ns.lbads + 9);
    if (rw && bytes > max_bytes) begin
      x.sc = 8'h02;
      return x;
    end
    if (rw || dsm) begin
      if (psdt == 2'b01) begin
        if ((prp1 >> 52) != 0) begin
          x.sc = 8'h02;
          return x;
        end
      end else begin
        if (prp1[1:0] != 0) begin
          x.sc = 8'h13;
          return x;
        end
        if ((prp1 >> 52) != 0 || (prp2 >> 52) != 0) begin
          x.sc = 8'h02;
          return x;
        end
      end
    end

    x.outcome = E_PASS;
    x.ftl.kind = SX_FTL_CMD;
    x.ftl.fn = SX_FN_W'(fn);
    x.ftl.sqid = SX_QID_W'(sqid);
    x.ftl.cid = e[31:16];
    x.ftl.opcode = opcode;
    x.ftl.ns = SX_NS_W'(nsid - 1);
    if (rw || wz) begin
      x.ftl.slba = slba[SX_LBA_W-1:0];
      x.ftl.nlb  = cdw12[15:0];
      x.ftl.attr = {wz ? cdw12[25] : 1'b0, cdw12[30], cdw12[31]};
    end else if (dsm) begin
      x.ftl.nlb  = {8'h00, cdw10[7:0]};
      x.ftl.attr = {cdw11[2], cdw11[1], cdw11[0]};
    end
    case (opcode)
      8'h00:   x.word.opclass = SX_OP_FLUSH;
      8'h01:   x.word.opclass = SX_OP_WRITE;
      8'h02:   x.word.opclass = SX_OP_READ;
      8'h08:   x.word.opclass = SX_OP_WZ;
      default: x.word.opclass = SX_OP_DSM;
    endcase
    x.word.ns   = x.ftl.ns;
    x.word.slba = x.ftl.slba;
    x.word.nlb  = x.ftl.nlb;
    x.word.attr = x.ftl.attr;
    if (psdt == 2'b01) begin
      x.word.dptr = {prp2[63:56], prp2[31:0], 8'h00, prp1[SX_HADDR_W-1:0]};
    end else begin
      x.word.dptr = {prp2[SX_HADDR_W-1:2], prp1[SX_HADDR_W-1:2]};
    end
    return x;
  endfunction

  // STIMULUS GENERATION
  function automatic longint unsigned rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic longint unsigned rand_below(input longint unsigned limit);
    if (limit == 0) return 0;
    return rand64() % limit;
  endfunction

  function automatic logic [7:0] pick_opcode(input bit with_flush, input bit with_wz,
                                             input bit with_dsm);
    logic [7:0] choices[$];
    choices = '{8'h01, 8'h02};
    if (with_flush) choices.push_back(8'h00);
    if (with_wz) choices.push_back(8'h08);
    if (with_dsm) choices.push_back(8'h09);
    return choices[$urandom_range(0, choices.size()-1)];
  endfunction

  function automatic entry_t gen_entry(input kind_e kind);
    entry_t entry;
    logic [511:0] e;
    logic [7:0] opcode;
    logic [1:0] psdt;
    int ns_index;
    sx_ns_t ns;
    longint unsigned max_blocks;
    longint unsigned nlb;
    longint unsigned slba;
    longint unsigned prp1;
    longint unsigned prp2;
    logic [31:0] cdw12;
    int choice;

    for (int i = 0; i < 16; i++) e[i*32+:32] = $urandom();
    entry.kind = kind;
    entry.error_beats = '0;
    entry.sqid = (narrow_sqids != 0) ? $urandom_range(1, narrow_sqids) : $urandom_range(1, QUEUES - 1);

    case (kind)
      K_LBA_RANGE, K_SLBA_HIGH: opcode = pick_opcode(0, 1, 0);
      K_SIZE: opcode = pick_opcode(0, 0, 0);
      K_PRP_OFFSET, K_PRP_HIGH, K_SGL_HIGH: opcode = pick_opcode(0, 0, 1);
      K_DPTR_IGNORED: opcode = ($urandom_range(0, 1) == 0) ? 8'h00 : 8'h08;
      default: opcode = pick_opcode(1, 1, 1);
    endcase
    psdt = (CFG.sgl_enable && $urandom_range(0, 2) == 0) ? 2'b01 : 2'b00;
    if (kind == K_PRP_OFFSET || kind == K_PRP_HIGH) psdt = 2'b00;
    if (kind == K_SGL_HIGH) psdt = 2'b01;

    // Active namespaces are 0, 1 and 3
    choice   = $urandom_range(0, 2);
    ns_index = (choice == 2) ? 3 : choice;
    if (kind == K_SIZE) ns_index = $urandom_range(0, 1);
    ns = fw_cfg.ns[ns_index];

    // Length and start inside the namespace and the transfer limit
    max_blocks = max_bytes >> (ns.lbads + 9);
    if (opcode == 8'h01 || opcode == 8'h02) begin
      nlb = ($urandom_range(0, 3) == 0) ? max_blocks - 1 : rand_below(max_blocks);
    end else begin
      nlb = rand_below(65536);
    end
    if (nlb > 65535) nlb = 65535;
    if (nlb + 1 > longint'(ns.nsze)) nlb = longint'(ns.nsze) - 1;
    if (kind == K_SIZE) begin
      nlb = max_blocks + rand_below(65536 - max_blocks);
    end
    slba = ($urandom_range(0, 3) == 0) ? longint'(ns.nsze) - nlb - 1 :
        rand_below(longint'(ns.nsze) - nlb);
    if (kind == K_LBA_RANGE) begin
      slba = longint'(ns.nsze) - nlb + rand_below(4);
      if (slba >= (64'd1 << 40)) slba = (64'd1 << 40) - 1;
    end
    if (kind == K_SLBA_HIGH) begin
      slba = slba | (rand_below(64'hFF_FFFF) + 64'd1) << 40;
    end

    prp1 = rand64() & ((64'd1 << 52) - 1);
    prp2 = rand64() & ((64'd1 << 52) - 1);
    if (psdt == 2'b00) prp1[1:0] = 2'b00;
    if (psdt == 2'b01) prp2 = rand64();
    if (kind == K_PRP_OFFSET) prp1[1:0] = 2'($urandom_range(1, 3));
    if (kind == K_PRP_HIGH || kind == K_DPTR_IGNORED) begin
      if ($urandom_range(0, 1) == 0) prp1[52+$urandom_range(0, 11)] = 1'b1;
      else prp2[52+$urandom_range(0, 11)] = 1'b1;
      if (kind == K_DPTR_IGNORED) prp1[1:0] = 2'($urandom_range(0, 3));
    end
    if (kind == K_SGL_HIGH) prp1[52+$urandom_range(0, 11)] = 1'b1;

    cdw12 = $urandom();
    cdw12[15:0] = nlb[15:0];

    e[7:0] = opcode;
    e[9:8] = 2'b00;
    e[15:14] = psdt;
    e[63:32] = ns_index + 1;
    e[24*8+:64] = prp1;
    e[32*8+:64] = prp2;
    e[40*8+:64] = slba;
    e[48*8+:32] = cdw12;

    case (kind)
      K_FETCH_ERROR: begin
        entry.error_beats = 4'($urandom_range(1, (1 << BEATS) - 1));
      end
      K_OPCODE: begin
        do e[7:0] = 8'($urandom()); while (e[7:0] inside {8'h00, 8'h01, 8'h02, 8'h08, 8'h09});
      end
      K_FUSE:  e[9:8] = 2'($urandom_range(1, 3));
      K_PSDT:  e[15:14] = CFG.sgl_enable ? 2'($urandom_range(2, 3)) : 2'($urandom_range(1, 3));
      K_NSID: begin
        choice = $urandom_range(0, 2);
        if (choice == 0) e[63:32] = 0;
        else if (choice == 1) e[63:32] = $urandom_range(CFG.namespaces + 1, 32'hFFFF_FFFF);
        else e[63:32] = 3;
      end
      K_RANDOM: begin
        e[7:0] = ($urandom_range(0, 1) == 0) ? pick_opcode(1, 1, 1) : 8'($urandom());
        e[63:32] = $urandom_range(0, CFG.namespaces + 1);
        e[40*8+:32] = ($urandom_range(0, 1) == 0) ? e[40*8+:32] : $urandom();
        e[44*8+:32] = ($urandom_range(0, 1) == 0) ? e[44*8+:32] : $urandom();
        e[48*8+:32] = ($urandom_range(0, 1) == 0) ? e[48*8+:32] : $urandom();
        e[24*8+:64] = ($urandom_range(0, 1) == 0) ? e[24*8+:64] : rand64();
        e[32*8+:64] = ($urandom_range(0, 1) == 0) ? e[32*8+:64] : rand64();
        if ($urandom_range(0, 3) == 0) e[9:8] = 2'($urandom());
        if ($urandom_range(0, 3) == 0) e[15:14] = 2'($urandom());
        if ($urandom_range(0, 9) == 0) entry.error_beats = 4'($urandom_range(1, (1 << BEATS) - 1));
      end
      K_ADMIN: begin
        entry.sqid = 0;
        if ($urandom_range(0, 9) == 0) entry.error_beats = 4'($urandom_range(1, (1 << BEATS) - 1));
      end
      default: ;
    endcase
    if (narrow_sqids != 0 && entry.sqid <= named_sqids && $urandom_range(0, 4) == 0)
      e[31:16] = 16'hABC0 + 16'(entry.sqid);
    entry.bits = e;
    return entry;
  endfunction

  // SLOT BOOKKEEPING
  // A slot is free, in flight in the DUT, or held by the TB as its FTL or
  // firmware owner, when its table word can be read back.
  int free_slots[$];
  bit live[SLOTS];
  bit info_seen[SLOTS];
  expect_t expected[SLOTS];
  bit held[SLOTS];
  longint held_until[SLOTS];
  longint readable_at[SLOTS];
  int reads_open[SLOTS];
  longint cycle = 0;

  int kind_count[K_COUNT];
  int outcome_count[4];
  int retired = 0;
  int launched = 0;
  int aborts_seen = 0;
  int detached_count = 0;
  int adm_drops_expected = 0;
  int adm_drops_seen = 0;
  int fn_drops = 0;  // dispatch drops of a draining function while others run

  // Abort-all requests due, per function and global, and the functions
  // whose abort-all has gone while they still drain
  int abort_fn_due[FNS];
  int abort_all_due = 0;
  bit aborted_fn[FNS];
  int ftl_while_stopped = 0;
  int stopped_cycles = 0;

  // Expected admin beats in order
  sx_sqe_beat_t adm_expected[$];
  int rsp_expected[$];

  function automatic void fail(input string message);
    $error("%0d: %s", cycle, message);
    errors++;
  endfunction

  function automatic void retire(input int slot, input bit hold);
    live[slot] = 1'b0;
    info_seen[slot] = 1'b0;
    retired++;
    if (hold) begin
      held[slot] = 1'b1;
      held_until[slot] = cycle + $urandom_range(5, 200);
      readable_at[slot] = cycle + 3;
    end else begin
      free_slots.push_back(slot);
    end
  endfunction

  // MONITORS
  bit   tbl_handshake;
  logic [SX_FN-1:0] drain_now;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      drain_now = ctl.drain;
      for (int f = 0; f < int'(FNS); f++) if (!ctl.drain[f]) aborted_fn[f] = 1'b0;

      if (slot_info_valid) begin
        int s;
        s = int'(slot_info.slot);
        if (!live[s]) fail($sformatf("slot_info for slot %0d not in flight", s));
        else if (expected[s].outcome == E_DROP)
          fail($sformatf("slot_info for dropped slot %0d", s));
        else if (info_seen[s]) fail($sformatf("second slot_info for slot %0d", s));
        else begin
          if (slot_info.cid != expected[s].cid || int'(slot_info.sqid) != expected[s].sqid ||
              int'(slot_info.fn) != expected[s].fn ||
              slot_info.cqid != cqid_of(
                  expected[s].sqid, expected[s].fn
              )) begin
            fail($sformatf(
                 "slot_info %p for slot %0d, expected cid %h sqid %0d",
                 slot_info,
                 s,
                 expected[s].cid,
                 expected[s].sqid
                 ));
          end
          info_seen[s] = 1'b1;
          if (expected[s].outcome == E_ADMIN) begin
            outcome_count[E_ADMIN]++;
            retire(s, 1'b1);
          end
        end
      end

      if (local_done_valid && local_done_ready) begin
        int s;
        s = int'(local_done.slot);
        if (live[s] && local_done.status.sc == SX_SC_ABORT_SQ_DELETED &&
            expected[s].outcome inside {E_LOCAL, E_PASS}) begin
          if (!deleted_seen[expected[s].sqid]) fail($sformatf("slot %0d aborted with no delete of its SQ", s));
          if (local_done.status != sx_status(SX_SCT_GENERIC, SX_SC_ABORT_SQ_DELETED, 1'b0))
            fail($sformatf("slot %0d deletion status %p", s, local_done.status));
          deleted_count++;
          retire(s, 1'b0);
        end else if (live[s] && local_done.status.sc == SX_SC_ABORT_REQUESTED &&
                     expected[s].outcome == E_PASS) begin
          int e;
          e = abort_match(expected[s].fn, expected[s].sqid, expected[s].cid);
          if (e < 0) fail($sformatf("slot %0d aborted with no matching table entry", s));
          else if (!hit_seen[s]) fail($sformatf("slot %0d aborted without a hit pulse", s));
          if (local_done.status != sx_status(SX_SCT_GENERIC, SX_SC_ABORT_REQUESTED, 1'b0))
            fail($sformatf("slot %0d abort status %p", s, local_done.status));
          aborted_count++;
          retire(s, 1'b0);
        end else if (!live[s] || expected[s].outcome != E_LOCAL) begin
          fail($sformatf(
               "local_done for slot %0d, expected outcome %s", s, expected[s].outcome.name()));
        end else begin
          if (!info_seen[s]) fail($sformatf("local_done before slot_info, slot %0d", s));
          if (local_done.status != sx_status(
                  SX_SCT_GENERIC, expected[s].sc, 1'b1
              ) || local_done.dw0 != 0) begin
            fail($sformatf(
                 "slot %0d status %p, expected sc %h", s, local_done.status, expected[s].sc));
          end
          outcome_count[E_LOCAL]++;
          retire(s, 1'b0);
        end
      end

      if (drop_valid) begin
        int s;
        s = int'(drop);
        if (!live[s]) fail($sformatf("drop of slot %0d not in flight", s));
        else if (!(expected[s].outcome == E_DROP ||
                   (expected[s].outcome == E_PASS && drain_now[expected[s].fn] && info_seen[s]))) begin
          fail($sformatf("drop of slot %0d, expected outcome %s", s, expected[s].outcome.name()));
        end else begin
          if (int'(drop_fn) != expected[s].fn)
            fail($sformatf("drop of slot %0d with function %0d, expected %0d", s, drop_fn, expected[s].fn));
          // Only an admin entry dropped at the parser returns mailbox room.
          if (adm_drop != (expected[s].outcome == E_DROP && expected[s].sqid == 0))
            fail($sformatf("adm_drop %0d on the drop of slot %0d", adm_drop, s));
          if (expected[s].outcome == E_DROP && expected[s].sqid == 0) adm_drops_expected++;
          if (expected[s].outcome == E_PASS && drain_now != '1) fn_drops++;
          outcome_count[E_DROP]++;
          retire(s, 1'b0);
        end
      end

      if (adm_drop) adm_drops_seen++;
      if (adm_drop && !drop_valid) fail("adm_drop without a drop");

      if (ftl_cmd_valid && ftl_cmd_ready) begin
        if (ftl_cmd.kind == SX_FTL_CMD && !ctl.run[ftl_cmd.fn]) ftl_while_stopped++;
        if (ftl_cmd.kind == SX_FTL_ABORT_ALL) begin
          aborts_seen++;
          if (ftl_cmd.all_fn) begin
            if (abort_all_due == 0) fail("global abort-all without a global drain");
            else abort_all_due--;
            for (int f = 0; f < int'(FNS); f++) if (ctl.drain[f]) aborted_fn[f] = 1'b1;
          end else if (abort_fn_due[ftl_cmd.fn] == 0) begin
            fail($sformatf("abort-all of function %0d without its drain", ftl_cmd.fn));
          end else begin
            abort_fn_due[ftl_cmd.fn]--;
            aborted_fn[ftl_cmd.fn] = 1'b1;
          end
        end else if (ftl_cmd.kind == SX_FTL_ABORT_SQ) begin
          if (!sq_del.active || ftl_cmd.sqid != sq_del.sqid) fail("abort-SQ request without a delete");
          if (int'(ftl_cmd.fn) != fn_of(int'(ftl_cmd.sqid)))
            fail($sformatf("abort-SQ request of SQ %0d names function %0d", ftl_cmd.sqid, ftl_cmd.fn));
          if (sq_abort_sent) fail("second abort-SQ request for one delete");
          sq_abort_sent = 1'b1;
        end else if (ftl_cmd.kind == SX_FTL_ABORT_CMD) begin
          if (req_expected.size() == 0) fail("abort request from nowhere");
          else if (ftl_cmd != req_expected.pop_front()) fail($sformatf("abort request %p", ftl_cmd));
          requests_seen++;
        end else begin
          int s;
          s = int'(ftl_cmd.slot);
          if (!live[s] || expected[s].outcome != E_PASS) begin
            fail($sformatf("FTL command for slot %0d not expected", s));
          end else begin
            sx_ftl_cmd_t want;
            want = expected[s].ftl;
            want.slot = SX_SLOT_W'(s);
            if (!info_seen[s]) fail($sformatf("FTL command before slot_info, slot %0d", s));
            if (aborted_fn[expected[s].fn])
              fail($sformatf("command of function %0d after its abort-all", expected[s].fn));
            if (ftl_cmd != want) fail($sformatf("FTL command %p, expected %p", ftl_cmd, want));
            if (sq_abort_sent && int'(ftl_cmd.sqid) == int'(sq_del.sqid) && sq_del.active)
              fail($sformatf("command of SQ %0d after its abort-SQ request", ftl_cmd.sqid));
            if (abort_match(expected[s].fn, expected[s].sqid, expected[s].cid) >= 0 && table_static)
              fail($sformatf("slot %0d named by a pending Abort went to the FTL", s));
            outcome_count[E_PASS]++;
            retire(s, 1'b1);
          end
        end
      end

      if (adm_sqe_valid) begin
        if (adm_expected.size() == 0) fail("unexpected admin beat");
        else begin
          sx_sqe_beat_t want;
          want = adm_expected.pop_front();
          if (adm_sqe != want) fail($sformatf("admin beat %p, expected %p", adm_sqe, want));
        end
      end

      tbl_handshake = tbl_req_valid && tbl_req_ready;
      if (tbl_handshake) begin
        rsp_expected.push_back(int'(tbl_req_slot));
      end

      if (tbl_rsp_valid) begin
        if (rsp_expected.size() == 0) fail("table response without request");
        else begin
          int s;
          s = rsp_expected.pop_front();
          if (tbl_rsp != expected[s].word) begin
            fail($sformatf("table word of slot %0d %p, expected %p", s, tbl_rsp, expected[s].word));
          end
          reads_open[s]--;
        end
      end
    end
  end

  // DELETE AND ABORT STAND-INS
  // The table and sq_del play sx_adm. Entries of a deleting SQ and commands
  // named by a table entry must end locally, and the FTL gets one abort-SQ.
  bit deleted_seen[QUEUES];
  bit sq_abort_sent;
  bit table_static;
  bit req_taken;
  bit hit_seen[SLOTS];
  int hit_count[ABORTS];
  int deleted_count = 0;
  int aborted_count = 0;
  int requests_seen = 0;
  sx_ftl_cmd_t req_expected[$];

  function automatic int abort_match(input int fn, input int sqid, input logic [15:0] cid);
    for (int e = 0; e < int'(ABORTS); e++) begin
      if (abort_valid[e] && int'(abort_fn[e]) == fn && int'(abort_sqid[e]) == sqid &&
          abort_cid[e] == cid)
        return e;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (sq_del.active) deleted_seen[sq_del.sqid] = 1'b1;
      if (abort_hit_valid) begin
        int found;
        found = 0;
        for (int s = 0; s < int'(SLOTS); s++) begin
          if (live[s] && expected[s].outcome == E_PASS &&
              abort_match(expected[s].fn, expected[s].sqid, expected[s].cid) == int'(abort_hit)) begin
            hit_seen[s] = 1'b1;
            if (found == 0) hit_count[abort_hit]++;
            found = 1;
          end
        end
        if (found == 0) fail("abort hit for no command");
      end
      if (abort_req_valid && abort_req_ready) req_expected.push_back(abort_req);
    end
    req_taken = rst_n && abort_req_valid && abort_req_ready;
  end

  // A request is changed only after the edge that took it, because ready may
  // rise a cycle after valid.
  always @(negedge clk) begin
    if (rst_n && (!abort_req_valid || req_taken) && $urandom_range(0, 99) < req_rate) begin
      sx_ftl_cmd_t req;
      req = '0;
      req.kind = SX_FTL_ABORT_CMD;
      req.slot = SX_SLOT_W'($urandom());
      req.sqid = SX_QID_W'($urandom_range(1, QUEUES - 1));
      req.fn = SX_FN_W'(fn_of(int'(req.sqid)));
      req.cid = 16'($urandom());
      abort_req <= req;
      abort_req_valid <= 1'b1;
    end else if (req_taken) begin
      abort_req_valid <= 1'b0;
    end
  end

  int req_rate = 0;
  int narrow_sqids = 0;  // entries go to SQs 1 to narrow_sqids when not zero
  int named_sqids = (ABORTS > 4) ? 5 : 4;  // SQs whose CID ABC0 + SQ a static Abort names

  // TABLE READER
  // Stands in for sx_prp and reads words of held slots.
  int read_rate = 30;

  always @(negedge clk) begin
    if (!rst_n) begin
      tbl_req_valid <= 1'b0;
      tbl_req_slot  <= '0;
    end else begin
      if (tbl_handshake) begin
        tbl_req_valid <= 1'b0;
      end
      if ((!tbl_req_valid || tbl_handshake) && $urandom_range(0, 99) < read_rate) begin
        int s;
        s = $urandom_range(0, SLOTS - 1);
        if (held[s] && cycle >= readable_at[s]) begin
          tbl_req_valid <= 1'b1;
          tbl_req_slot  <= SX_SLOT_W'(s);
          reads_open[s]++;
        end
      end

      // Held slots go back to the pool once no read is open
      for (int s = 0; s < int'(SLOTS); s++) begin
        if (held[s] && cycle >= held_until[s] && reads_open[s] == 0 &&
            !(tbl_req_valid && int'(tbl_req_slot) == s)) begin
          held[s] = 1'b0;
          free_slots.push_back(s);
        end
      end
    end
  end

  // READY BACKPRESSURE
  int ftl_ready_rate = 70;
  int local_ready_rate = 70;

  always @(negedge clk) begin
    ftl_cmd_ready <= $urandom_range(0, 99) < ftl_ready_rate;
    local_done_ready <= $urandom_range(0, 99) < local_ready_rate;
    if (!ctl.run) stopped_cycles++;
  end

  // BEAT DRIVER
  // Each tag carries a batch of entries of one SQ, beat by beat in order, and
  // a random tag with work is picked every cycle.
  entry_t streams[TAGS][$];
  int stream_beat[TAGS];
  int stream_slot[TAGS];
  bit stream_dropped[TAGS];
  int beat_rate = 80;
  int admin_weight = 8;
  int to_launch = 0;

  function automatic kind_e pick_kind();
    int roll;
    roll = $urandom_range(0, 99);
    if (roll < admin_weight) return K_ADMIN;
    if (roll < 30) return K_VALID;
    if (roll < 45) return K_RANDOM;
    return kind_e'($urandom_range(int'(K_DPTR_IGNORED), int'(K_SGL_HIGH)));
  endfunction

  function automatic bit streams_empty();
    for (int t = 0; t < int'(TAGS); t++) begin
      if (streams[t].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drive_cycle();
    int candidates[$];
    @(negedge clk);
    sqe_valid = 1'b0;
    sqe = '0;

    // New batches on idle tags
    for (int t = 0; t < int'(TAGS); t++) begin
      if (streams[t].size() == 0 && to_launch > 0 && $urandom_range(0, 9) == 0) begin
        int count;
        int sqid;
        int fn;
        count = $urandom_range(1, 8);
        if (count > to_launch) count = to_launch;
        sqid = -1;
        fn = 0;
        for (int i = 0; i < count; i++) begin
          entry_t entry;
          kind_e  kind;
          kind = (sqid == 0) ? K_ADMIN : pick_kind();
          if (sqid > 0 && kind == K_ADMIN) kind = K_VALID;
          entry = gen_entry(kind);
          if (sqid < 0) begin
            sqid = entry.sqid;
            fn = (sqid == 0) ? $urandom_range(0, FNS - 1) : fn_of(sqid);
          end
          entry.sqid = sqid;
          entry.fn = fn;
          if (narrow_sqids != 0 && sqid <= named_sqids && entry.bits[31:16] >= 16'hABC1 &&
              entry.bits[31:16] <= 16'hABC0 + 16'(named_sqids))
            entry.bits[31:16] = 16'hABC0 + 16'(sqid);
          streams[t].push_back(entry);
          kind_count[kind]++;
        end
        to_launch -= count;
      end
    end

    if ($urandom_range(0, 99) >= beat_rate) return;
    for (int t = 0; t < int'(TAGS); t++) begin
      if (streams[t].size() != 0 && (stream_beat[t] != 0 || free_slots.size() != 0)) begin
        candidates.push_back(t);
      end
    end
    if (candidates.size() == 0) return;

    begin
      int t;
      int b;
      entry_t entry;
      t = candidates[$urandom_range(0, candidates.size()-1)];
      b = stream_beat[t];
      entry = streams[t][0];
      if (b == 0) begin
        int pick;
        pick = $urandom_range(0, free_slots.size() - 1);
        stream_slot[t] = free_slots[pick];
        free_slots.delete(pick);
        stream_dropped[t] = 1'b0;
      end
      sqe_valid = 1'b1;
      sqe.data  = entry.bits[b*BeatBits+:BeatBits];
      sqe.fn    = SX_FN_W'(entry.fn);
      sqe.sqid  = SX_QID_W'(entry.sqid);
      sqe.tag   = SX_TAG_W'(t);
      sqe.slot  = SX_SLOT_W'(stream_slot[t]);
      sqe.beat  = SX_SQE_BEAT_W'(b);
      sqe.error = entry.error_beats[b];
      if (entry.error_beats[b] || ctl.drain[entry.fn]) stream_dropped[t] = 1'b1;
      if (entry.sqid == 0) begin
        sx_sqe_beat_t want;
        want = sqe;
        want.error = entry.error_beats[b] || ctl.drain[entry.fn];
        adm_expected.push_back(want);
      end
      if (b == int'(BEATS) - 1) begin
        int s;
        s = stream_slot[t];
        expected[s] = model(entry.bits, entry.sqid, entry.fn, stream_dropped[t]);
        live[s] = 1'b1;
        info_seen[s] = 1'b0;
        launched++;
        stream_beat[t] = 0;
        void'(streams[t].pop_front());
      end else begin
        stream_beat[t] = b + 1;
      end
    end
  endtask

  task automatic run_entries(input int count);
    to_launch = count;
    while (to_launch > 0 || !streams_empty()) drive_cycle();
    repeat (6) drive_cycle();
  endtask

  task automatic settle();
    int waited;
    waited = 0;
    while ((retired != launched || !idle) && waited < 20000) begin
      drive_cycle();
      waited++;
    end
    if (retired != launched) fail($sformatf("%0d entries never left", launched - retired));
    if (!idle) fail("idle_o low after every entry left");
  endtask

  task automatic set_mdts(input logic [3:0] mdts);
    fw_cfg.mdts = mdts;
    max_bytes   = model_max_bytes(mdts);
    repeat (3) drive_cycle();
  endtask

  // NAMESPACE ATTACHMENT
  // Each function gets its own set of attached namespaces. An active
  // namespace that is not attached completes like an inactive one.
  task automatic namespace_attachment();
    int detached_before;
    detached_before = detached_count;
    for (int f = 0; f < int'(FNS); f++) begin
      fw_cfg.fn[f].ns_attach = SX_CFG.namespaces'($urandom_range(0, 15));
    end
    fw_cfg.fn[1].ns_attach = '0;
    fw_cfg.fn[2].ns_attach = 4'b0010;
    repeat (3) drive_cycle();
    run_entries(1000);
    settle();
    for (int f = 0; f < int'(FNS); f++) fw_cfg.fn[f].ns_attach = '1;
    repeat (3) drive_cycle();
    if (detached_count - detached_before < 50) begin
      fail($sformatf("only %0d entries met a namespace not attached", detached_count - detached_before));
    end
    $display("namespace attachment: %0d entries completed as not attached", detached_count - detached_before);
  endtask

  // FUNCTION DRAINS
  // Functions 1 and 2 start draining in the same cycle while the FTL takes
  // nothing, function 3 starts while their abort-all requests wait, and the
  // others keep dispatching. Then a global drain sends one abort-all for
  // every function.
  task automatic function_drains();
    int drops_before;
    drops_before = fn_drops;
    ftl_ready_rate = 0;
    run_entries(SLOTS / 2);
    ctl.run[1] = 1'b0;
    ctl.run[2] = 1'b0;
    ctl.drain[1] = 1'b1;
    ctl.drain[2] = 1'b1;
    abort_fn_due[1]++;
    abort_fn_due[2]++;
    repeat (6) drive_cycle();
    if (abort_fn_due[1] != 1 || abort_fn_due[2] != 1) fail("abort-all sent while the FTL took nothing");
    ctl.run[3] = 1'b0;
    ctl.drain[3] = 1'b1;
    abort_fn_due[3]++;
    repeat (3) drive_cycle();
    ftl_ready_rate = 60;
    run_entries(400);
    settle();
    for (int f = 1; f <= 3; f++) begin
      if (abort_fn_due[f] != 0) fail($sformatf("no abort-all for the drain of function %0d", f));
    end
    if (fn_drops - drops_before < 3) begin
      fail($sformatf("only %0d queued commands dropped in function drains", fn_drops - drops_before));
    end
    ctl.drain = '0;
    repeat (2) drive_cycle();
    ctl.clear[3:1] = '1;
    drive_cycle();
    ctl.clear = '0;
    ctl.run = '1;
    $display("function drains: %0d queued commands of draining functions dropped",
             fn_drops - drops_before);

    ftl_ready_rate = 0;
    run_entries(SLOTS / 4);
    ctl.run = '0;
    ctl.all = 1'b1;
    ctl.drain = '1;
    abort_all_due++;
    repeat (3) drive_cycle();
    ctl.drain[5] = 1'b0;
    drive_cycle();
    ctl.drain[5] = 1'b1;
    ftl_ready_rate = 60;
    run_entries(200);
    settle();
    if (abort_all_due != 0) fail("no abort-all for the global drain");
    ctl.drain = '0;
    ctl.all = 1'b0;
    repeat (2) drive_cycle();
    ctl.clear = '1;
    drive_cycle();
    ctl.clear = '0;
    ctl.run = '1;
  endtask

  // SEQUENCE
  initial begin
    rst_n = 1'b0;
    ctl = '0;
    fw_cfg = '0;
    sq_del = '0;
    abort_valid = '0;
    abort_sqid = '0;
    abort_cid = '0;
    abort_fn = '0;
    abort_req_valid = 1'b0;
    abort_req = '0;
    table_static = 1'b0;
    sqe_valid = 1'b0;
    sqe = '0;
    fw_cfg.ns[0] = '{active: 1'b1, lbads: 4'd0, nsze: 40'd1 << 20};
    fw_cfg.ns[1] = '{active: 1'b1, lbads: 4'd3, nsze: 40'hFF_FFFF_FFFF};
    fw_cfg.ns[2] = '{active: 1'b0, lbads: 4'd0, nsze: 40'd1 << 30};
    fw_cfg.ns[3] = '{active: 1'b1, lbads: 4'd0, nsze: 40'd1000};
    for (int f = 0; f < int'(FNS); f++) begin
      fw_cfg.fn[f].ns_attach = '1;
      fw_cfg.fn[f].sq_base = SX_QID_W'(1 + f * (int'(QUEUES) - 1) / int'(FNS));
      fw_cfg.fn[f].sq_count = SX_QCNT_W'((int'(QUEUES) - 1) / int'(FNS));
    end
    max_bytes = model_max_bytes(4'd0);
    for (int s = 0; s < int'(SLOTS); s++) free_slots.push_back(s);
    repeat (4) @(negedge clk);
    rst_n   = 1'b1;
    ctl.run = '1;

    // Normal traffic with backpressure
    run_entries(1500);
    settle();

    // Dispatch stopped while entries arrive
    ctl.run = '0;
    repeat (10) drive_cycle();
    ftl_while_stopped = 0;
    run_entries(SLOTS);
    if (ftl_while_stopped != 0)
      fail($sformatf("%0d FTL commands while run was low", ftl_while_stopped));
    ctl.run = '1;
    settle();

    // Smaller transfer limit, slow local completions
    set_mdts(4'd5);
    local_ready_rate = 5;
    beat_rate = 100;
    run_entries(800);
    local_ready_rate = 70;
    beat_rate = 80;
    settle();

    // Drain of every function with queued commands, then clear. Each
    // function starts its own drain, so each gets an abort-all.
    ftl_ready_rate = 0;
    run_entries(SLOTS / 2);
    ctl.run   = '0;
    ctl.drain = '1;
    for (int f = 0; f < int'(FNS); f++) abort_fn_due[f]++;
    repeat (3) drive_cycle();
    ftl_ready_rate = 60;
    run_entries(200);
    settle();
    ctl.drain = '0;
    repeat (2) drive_cycle();
    ctl.clear = '1;
    drive_cycle();
    ctl.clear = '0;
    ctl.run   = '1;

    if (FNS > 1) begin
      namespace_attachment();
      function_drains();
    end

    // Pending Aborts, a Delete I/O SQ and abort requests under traffic. The
    // table is static, so every named command must end locally. On the
    // client the first entries name the same SQ and CID under another
    // function, which must never match, and the entries behind them name
    // SQs 1 to 5 under their own functions.
    begin
      int wrong;
      wrong = int'(ABORTS) - named_sqids;
      for (int e = 0; e < int'(ABORTS); e++) begin
        int q;
        q = (e < wrong) ? e % named_sqids + 1 : e - wrong + 1;
        abort_valid[e] = 1'b1;
        abort_fn[e] = SX_FN_W'((e < wrong) ? (fn_of(q) + 1) % FNS : fn_of(q));
        abort_sqid[e] = SX_QID_W'(q);
        abort_cid[e] = 16'hABC0 + 16'(q);
      end
    end
    hit_count = '{default: 0};
    table_static = 1'b1;
    narrow_sqids = 6;
    req_rate = 5;
    run_entries(600);
    for (int round = 0; round < 8; round++) begin
      sq_abort_sent = 1'b0;
      sq_del = '{active: 1'b1, sqid: SX_QID_W'($urandom_range(1, 6))};
      run_entries(150);
      settle();
      if (!sq_abort_sent) fail("no abort-SQ request for a delete");
      sq_del = '0;
      repeat (2) drive_cycle();
    end
    // Deletes of SQs anywhere in the range, so the abort-SQ requests name
    // every function
    narrow_sqids = 0;
    for (int round = 0; round < 8; round++) begin
      sq_abort_sent = 1'b0;
      sq_del = '{active: 1'b1, sqid: SX_QID_W'(1 + round * (int'(QUEUES) - 1) / 8)};
      run_entries(60);
      settle();
      if (!sq_abort_sent) fail("no abort-SQ request for a delete");
      sq_del = '0;
      repeat (2) drive_cycle();
    end
    narrow_sqids = 6;
    req_rate = 0;
    run_entries(300);
    settle();
    table_static = 1'b0;
    abort_valid = '0;
    narrow_sqids = 0;
    for (int e = 0; e < int'(ABORTS) - named_sqids; e++) begin
      if (hit_count[e] != 0) fail($sformatf("Abort entry %0d of another function hit", e));
    end
    if (hit_count[ABORTS-1] == 0) fail("the last Abort entry never hit");
    if (req_expected.size() != 0) fail("abort requests never reached the FTL");
    if (deleted_count < 50 || aborted_count < 20 || requests_seen < 20) begin
      fail($sformatf("%0d deleted, %0d aborted, %0d requests", deleted_count, aborted_count,
                     requests_seen));
    end
    $display("deletion and abort: %0d deleted, %0d aborted, %0d requests", deleted_count,
             aborted_count, requests_seen);

    // Smallest limits and boot-sized bursts after the drain
    set_mdts(4'd1);
    admin_weight = 20;
    run_entries(1200);
    settle();

    // RESULT
    for (int f = 0; f < int'(FNS); f++) begin
      if (abort_fn_due[f] != 0) fail($sformatf("abort-all of function %0d never sent", f));
    end
    if (abort_all_due != 0) fail("global abort-all never sent");
    if (adm_drops_seen != adm_drops_expected || adm_drops_expected < 20) begin
      fail($sformatf("%0d adm_drop pulses, %0d admin entries dropped", adm_drops_seen,
                     adm_drops_expected));
    end
    $display("%0d abort-all requests, %0d admin entries dropped", aborts_seen, adm_drops_seen);
    for (int k = 0; k < int'(K_COUNT); k++) begin
      if (k == int'(K_SGL_HIGH) && !CFG.sgl_enable) continue;
      if (kind_count[k] < 20) fail($sformatf("kind %0d drawn only %0d times", k, kind_count[k]));
    end
    for (int o = 0; o < 4; o++) begin
      if (outcome_count[o] < 50)
        fail($sformatf("outcome %0d seen only %0d times", o, outcome_count[o]));
    end
    if (adm_expected.size() != 0) fail("admin beats not forwarded");
    $display("entries %0d: pass %0d local %0d drop %0d admin %0d, errors %0d", launched,
             outcome_count[E_PASS], outcome_count[E_LOCAL], outcome_count[E_DROP],
             outcome_count[E_ADMIN], errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d cycles", WatchdogCycles);
  end

endmodule
