// Random PRP requests on sx_prp against a segment model, a command table and a list memory.
module tb_prp;
  import sx_pkg::*;

  localparam int unsigned SLOTS = 16;
  localparam int unsigned XIDS = 16;
  localparam int unsigned COMMANDS = 2000;
  localparam int unsigned WATCHDOG_CYCLES = 600000;
  localparam int unsigned LANES = SX_DW / 64;
  localparam int unsigned LIST_POOL = 192;
  localparam longint unsigned LIST_BASE = 64'h0000_0001_0000_0000;
  localparam longint unsigned PAGE = 4096;
  localparam int unsigned MAX_LEN = SX_CFG.mdts_bytes;

  typedef enum int {
    FAULT_NONE,
    FAULT_OFFSET,
    FAULT_HIGH,
    FAULT_POISON
  } fault_e;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // DUT
  sx_ctl_t ctl;
  sx_fw_cfg_t fw_cfg;
  logic seg_req_valid;
  logic seg_req_ready;
  sx_seg_req_t seg_req;
  logic seg_valid;
  logic seg_ready;
  sx_seg_t seg;
  logic tbl_req_valid;
  logic tbl_req_ready;
  logic [SX_SLOT_W-1:0] tbl_req_slot;
  logic tbl_rsp_valid;
  sx_cmd_entry_t tbl_rsp;
  logic ar_valid;
  logic ar_ready;
  sx_host_ax_t ar;
  logic r_valid;
  sx_host_r_t r;
  logic idle;

  sx_prp #(
      .CFG(SX_CFG)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_i            (ctl),
      .fw_cfg_i         (fw_cfg),
      .seg_req_valid_i  (seg_req_valid),
      .seg_req_ready_o  (seg_req_ready),
      .seg_req_i        (seg_req),
      .slot_free_valid_i(1'b0),
      .slot_free_i      ('0),
      .seg_valid_o      (seg_valid),
      .seg_ready_i      (seg_ready),
      .seg_o            (seg),
      .tbl_req_valid_o  (tbl_req_valid),
      .tbl_req_ready_i  (tbl_req_ready),
      .tbl_req_slot_o   (tbl_req_slot),
      .tbl_rsp_valid_i  (tbl_rsp_valid),
      .tbl_rsp_i        (tbl_rsp),
      .ar_valid_o       (ar_valid),
      .ar_ready_i       (ar_ready),
      .ar_o             (ar),
      .r_valid_i        (r_valid),
      .r_i              (r),
      .idle_o           (idle)
  );

  // COMMAND MODEL
  int unsigned cycle;
  int errors;
  bit slot_busy[SLOTS];
  sx_cmd_entry_t entry[SLOTS];
  longint unsigned cmd_len[SLOTS];
  longint unsigned cmd_total[SLOTS];
  longint unsigned prp1[SLOTS];
  longint unsigned prp2[SLOTS];
  int unsigned nlist[SLOTS];
  bit list_unaligned[SLOTS];  // PRP2 list pointer not qword aligned
  longint unsigned region_page[SLOTS][$];  // address of slot 0 of each list region
  int unsigned region_first[SLOTS][$];  // list entry held in the region's first slot
  int unsigned list_pages[SLOTS][$];
  int unsigned chunk_off[SLOTS][$];
  int unsigned chunk_len[SLOTS][$];
  int unsigned outstanding[SLOTS];
  int unsigned xid_slot[XIDS];
  bit xid_busy[XIDS];
  sx_seg_t expected[XIDS][$];
  int unsigned list_free[$];
  int unsigned commands_made;
  int unsigned commands_done;
  int unsigned cid_next;

  // List memory: value, owner flag and poisoned qwords
  longint unsigned mem[longint unsigned];
  bit poison[longint unsigned];
  bit needed[longint unsigned];

  // Statistics
  int unsigned n_requests;
  int unsigned n_segments;
  int unsigned n_list_reads;
  int unsigned n_partial_reads;
  int unsigned n_chained;
  int unsigned n_chain_requests;
  int unsigned n_edge_prp1;
  int unsigned n_err[5];  // range, PRP offset, address high, poisoned, SGL
  int unsigned n_list_cmds;
  int unsigned n_unaligned_list;

  function automatic longint unsigned rand64(longint unsigned lo, longint unsigned hi);
    longint unsigned span;
    span = hi - lo + 1;
    return lo + (({32'($urandom), 32'($urandom)}) % span);
  endfunction

  function automatic longint unsigned data_page();
    return {12'h000, 8'h00, 32'($urandom), 12'h000} | (64'(1) << 44);
  endfunction

  function automatic longint unsigned corrupt(longint unsigned value, fault_e fault);
    case (fault)
      FAULT_OFFSET: return value | (64'($urandom_range(1, 1023)) << 2);
      FAULT_HIGH: return value | (64'(1) << $urandom_range(52, 63));
      default: return value;
    endcase
  endfunction

  function automatic fault_e pick_fault(bit allow_poison);
    int unsigned roll;
    roll = $urandom_range(0, 2);
    if (roll == 0) return FAULT_OFFSET;
    if (roll == 1 || !allow_poison) return FAULT_HIGH;
    return FAULT_POISON;
  endfunction

  function automatic void put_qword(longint unsigned addr, longint unsigned value, fault_e fault);
    mem[addr] = corrupt(value, fault);
    poison[addr] = (fault == FAULT_POISON);
    needed[addr] = 1'b1;
  endfunction

  // A page is reused long after its command retired, so late prefetches of the
  // old command are still checked against the old entries.
  function automatic longint unsigned alloc_list_page();
    int unsigned index;
    longint unsigned page;
    index = list_free.pop_front();
    page  = LIST_BASE + longint'(index) * PAGE;
    for (longint unsigned q = 0; q < 512; q++) begin
      mem.delete(page + 8 * q);
      poison.delete(page + 8 * q);
      needed.delete(page + 8 * q);
    end
    return page;
  endfunction

  // Build a command in a slot: table word, data length, PRP entries and list pages
  task automatic make_command(int unsigned s);
    int unsigned kind;
    int unsigned lbads;
    int unsigned blocks;
    int unsigned o1;
    int unsigned npages;
    int unsigned cap0;
    int unsigned lo;
    int unsigned first;
    int unsigned pos;
    int unsigned total;
    int unsigned chunk;
    int unsigned pick;
    int unsigned tmp_off;
    int unsigned tmp_len;
    int unsigned fault_entry;
    fault_e fault;
    longint unsigned page;
    longint unsigned value;
    bit chained;
    bit fault_cmd;

    entry[s] = '0;
    entry[s].cid = 16'(cid_next);
    cid_next++;
    entry[s].sqid = SX_QID_W'($urandom_range(1, SX_CFG.io_queues));
    entry[s].slba = SX_LBA_W'({$urandom, $urandom});
    entry[s].attr = 3'($urandom);
    region_page[s].delete();
    region_first[s].delete();
    list_pages[s].delete();
    chunk_off[s].delete();
    chunk_len[s].delete();

    // Command class and data length
    kind = $urandom_range(0, 99);
    if (kind < 80) begin
      entry[s].opclass = ($urandom_range(0, 1) == 0) ? SX_OP_READ : SX_OP_WRITE;
      entry[s].ns = SX_NS_W'($urandom_range(0, SX_CFG.namespaces - 1));
      lbads = int'(fw_cfg.ns[entry[s].ns].lbads);
      blocks = (MAX_LEN >> (lbads + 9));
      case ($urandom_range(
          0, 3
      ))
        0: blocks = 1;
        1: blocks = $urandom_range(1, (blocks > 8) ? 8 : blocks);
        2: blocks = blocks;
        default: blocks = $urandom_range(1, blocks);
      endcase
      entry[s].nlb = 16'(blocks - 1);
      cmd_len[s]   = longint'(blocks) << (lbads + 9);
      cmd_total[s] = rand64(0, 1000);
    end else if (kind < 86) begin
      entry[s].opclass = SX_OP_DSM;
      entry[s].nlb = 16'($urandom_range(0, 255)) | 16'h1200;
      cmd_len[s] = (longint'(entry[s].nlb[7:0]) + 1) * 16;
      cmd_total[s] = rand64(0, 1000);
    end else if (kind < 94) begin
      entry[s].opclass = SX_OP_ADMIN;
      entry[s].nlb = 16'($urandom);
      cmd_len[s] = rand64(1, MAX_LEN);
      cmd_total[s] = cmd_len[s];
    end else if (kind < 98) begin
      entry[s].opclass = SX_OP_READ;
      entry[s].psdt = 2'b01;
      entry[s].nlb = 16'($urandom_range(0, 7));
      cmd_len[s] = (longint'(entry[s].nlb) + 1) << (fw_cfg.ns[0].lbads + 9);
      cmd_total[s] = 0;
    end else begin
      entry[s].opclass = SX_OP_FLUSH;
      entry[s].nlb = 16'($urandom);
      cmd_len[s] = 0;
      cmd_total[s] = 0;
    end

    // PRP1 and the page count
    case ($urandom_range(
        0, 9
    ))
      0: o1 = 4092;
      1, 2: o1 = 0;
      default: o1 = 4 * $urandom_range(0, 1023);
    endcase
    if (o1 == 4092) n_edge_prp1++;
    prp1[s] = data_page() | longint'(o1);
    npages = (cmd_len[s] == 0) ? 1 : int'((longint'(o1) + cmd_len[s] + PAGE - 1) / PAGE);
    nlist[s] = (npages > 2) ? npages - 1 : 0;
    fault_cmd = ($urandom_range(0, 99) < 15);
    list_unaligned[s] = 1'b0;

    if (npages <= 2) begin
      prp2[s] = data_page();
      if (fault_cmd && npages == 2) begin
        prp2[s] = prp2[s] | longint'(4 * $urandom_range(1, 1023));
      end
    end else begin
      // List pages, sometimes placed so that the first page chains
      n_list_cmds++;
      page = alloc_list_page();
      list_pages[s].push_back(int'((page - LIST_BASE) / PAGE));
      if ($urandom_range(0, 3) == 0) begin
        cap0 = $urandom_range(1, nlist[s] - 1);
      end else begin
        cap0 = $urandom_range(1, 512);
      end
      lo = 4096 - 8 * cap0;
      prp2[s] = page | longint'(lo);
      if (fault_cmd && $urandom_range(0, 3) == 0) begin
        list_unaligned[s] = 1'b1;
        prp2[s] = prp2[s] | 64'h4;
      end
      region_page[s].push_back(page);
      region_first[s].push_back(0);
      chained = (nlist[s] > cap0);
      if (chained) n_chained++;
      fault_entry = fault_cmd ? $urandom_range(0, nlist[s]) : 32'hffff_ffff;

      first = 0;
      pos = lo / 8;
      for (int unsigned k = 0; k < nlist[s]; k++) begin
        // Chain pointer in the last slot when more entries remain
        if (pos == 511 && (nlist[s] - k) > 1) begin
          page = alloc_list_page();
          list_pages[s].push_back(int'((page - LIST_BASE) / PAGE));
          fault = (fault_entry == nlist[s]) ? pick_fault(1'b1) : FAULT_NONE;
          put_qword(region_page[s][$] + 8 * 511, page, fault);
          region_page[s].push_back(page);
          region_first[s].push_back(k);
          pos = 0;
        end
        value = data_page();
        fault = (fault_entry == k) ? pick_fault(1'b1) : FAULT_NONE;
        put_qword(region_page[s][$] + 8 * longint'(pos), value, fault);
        pos++;
      end
    end

    entry[s].dptr = {prp2[s][SX_HADDR_W-1:2], prp1[s][SX_HADDR_W-1:2]};

    // Requests: the data cut into chunks, shuffled, with some repeats and range errors
    total = int'(cmd_len[s]);
    pos = 0;
    while (pos < total) begin
      case ($urandom_range(
          0, 4
      ))
        0: chunk = 4096 - (pos % 4096);
        4: chunk = 4096 - ((o1 + pos) % 4096);
        1: chunk = $urandom_range(1, 600);
        2: chunk = $urandom_range(1, 40000);
        default: chunk = total - pos;
      endcase
      if (chunk > total - pos) chunk = total - pos;
      chunk_off[s].push_back(pos);
      chunk_len[s].push_back(chunk);
      pos += chunk;
    end
    if (chunk_off[s].size() > 0 && $urandom_range(0, 9) == 0) begin
      pick = $urandom_range(0, chunk_off[s].size() - 1);
      chunk_off[s].push_back(chunk_off[s][pick]);
      chunk_len[s].push_back(chunk_len[s][pick]);
    end
    if ($urandom_range(0, 29) == 0 || total == 0) begin
      chunk_off[s].push_back((total > 0) ? $urandom_range(0, total - 1) : 0);
      chunk_len[s].push_back($urandom_range(1, 9000) + total);
    end
    for (int unsigned i = 0; i < chunk_off[s].size(); i++) begin
      pick = $urandom_range(i, chunk_off[s].size() - 1);
      tmp_off = chunk_off[s][i];
      tmp_len = chunk_len[s][i];
      chunk_off[s][i] = chunk_off[s][pick];
      chunk_len[s][i] = chunk_len[s][pick];
      chunk_off[s][pick] = tmp_off;
      chunk_len[s][pick] = tmp_len;
    end

    // Keep every request inside the port widths
    for (int unsigned i = 0; i < chunk_off[s].size(); i++) begin
      if (chunk_off[s][i] >= (1 << SX_XOFF_W)) chunk_off[s][i] = (1 << SX_XOFF_W) - 1;
      if (chunk_len[s][i] >= (1 << SX_XLEN_W)) chunk_len[s][i] = (1 << SX_XLEN_W) - 1;
    end

    slot_busy[s]   = 1'b1;
    outstanding[s] = 0;
    commands_made++;
  endtask

  task automatic retire_command(int unsigned s);
    foreach (list_pages[s][i]) begin
      list_free.push_back(list_pages[s][i]);
    end
    list_pages[s].delete();
    slot_busy[s] = 1'b0;
    commands_done++;
  endtask

  // List entry k of a slot: qword address
  function automatic longint unsigned entry_addr(int unsigned s, int unsigned k,
                                                 output int unsigned region);
    region = 0;
    for (int unsigned r = 0; r < region_first[s].size(); r++) begin
      if (k >= region_first[s][r]) region = r;
    end
    if (region == 0) begin
      return prp2[s] + 8 * longint'(k);
    end
    return region_page[s][region] + 8 * longint'(k - region_first[s][region]);
  endfunction

  function automatic fault_e qword_fault(longint unsigned addr);
    longint unsigned value;
    value = mem[addr];
    if (poison[addr]) return FAULT_POISON;
    if (value[63:52] != 0) return FAULT_HIGH;
    if (value[11:0] != 0) return FAULT_OFFSET;
    return FAULT_NONE;
  endfunction

  function automatic sx_seg_t error_seg(fault_e fault);
    sx_seg_t item;
    item = '0;
    item.last = 1'b1;
    case (fault)
      FAULT_OFFSET: begin
        item.error = SX_SERR_PRP_OFFSET;
        item.sc = SX_SC_PRP_OFFSET_INVALID;
      end
      FAULT_HIGH: begin
        item.error = SX_SERR_SGL;
        item.sc = SX_SC_INVALID_FIELD;
      end
      default: begin
        item.error = SX_SERR_DATA;
        item.sc = SX_SC_DATA_XFER_ERROR;
      end
    endcase
    return item;
  endfunction

  // Expected segments of one request
  task automatic predict(int unsigned x, int unsigned s, int unsigned off, int unsigned len);
    longint unsigned pos;
    longint unsigned left;
    longint unsigned n;
    longint unsigned base;
    longint unsigned addr;
    longint unsigned poff;
    int unsigned index;
    int unsigned region;
    fault_e fault;
    sx_seg_t item;
    bit used_chain;

    expected[x].delete();
    if (entry[s].psdt != 2'b00) begin
      item = error_seg(FAULT_POISON);
      item.error = SX_SERR_SGL;
      item.sc = SX_SC_SGL_TYPE_INVALID;
      expected[x].push_back(item);
      n_err[4]++;
      return;
    end
    if (len == 0 || longint'(off) + longint'(len) > cmd_len[s]) begin
      expected[x].push_back(error_seg(FAULT_POISON));
      n_err[0]++;
      return;
    end

    pos = (prp1[s] & 64'hfff) + longint'(off);
    left = longint'(len);
    used_chain = 1'b0;
    while (left > 0) begin
      index = int'(pos / PAGE);
      poff = pos % PAGE;
      n = (PAGE - poff < left) ? PAGE - poff : left;
      fault = FAULT_NONE;
      if (index == 0) begin
        base = prp1[s];
      end else if (nlist[s] == 0) begin
        base = prp2[s];
        if (prp2[s][11:0] != 0) fault = FAULT_OFFSET;
      end else if (list_unaligned[s]) begin
        fault = FAULT_OFFSET;
        n_unaligned_list++;
      end else begin
        addr = entry_addr(s, index - 1, region);
        for (int unsigned r = 1; r <= region; r++) begin
          used_chain = 1'b1;
          if (fault == FAULT_NONE) begin
            fault = qword_fault(region_page[s][r-1] + 8 * 511);
          end
        end
        if (fault == FAULT_NONE) fault = qword_fault(addr);
        base = mem[addr];
      end
      if (fault != FAULT_NONE) begin
        expected[x].push_back(error_seg(fault));
        n_err[int'(fault)]++;
        return;
      end
      item = '0;
      item.addr = SX_HADDR_W'((base & ~longint'(64'hfff)) | poff);
      item.length = 13'(n);
      item.last = (left == n);
      expected[x].push_back(item);
      pos += n;
      left -= n;
    end
    if (used_chain) n_chain_requests++;
  endtask

  // TABLE RESPONDER
  int unsigned tbl_slot_q[$];
  int unsigned tbl_due_q [$];

  // LIST MEMORY RESPONDER
  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    int unsigned sent;
    int unsigned due;
  } list_read_t;

  list_read_t reads[4][$];

  task automatic check_list_read(sx_host_ax_t req);
    longint unsigned addr;
    int unsigned beats;
    addr  = longint'(req.addr);
    beats = int'(req.len) + 1;
    n_list_reads++;
    if (beats < 8) n_partial_reads++;
    if (req.id < SX_ID_LIST || req.id > SX_ID_LIST + 3) begin
      $error("list read with id %0d", req.id);
      errors++;
    end
    if (req.size != 3'd3 || req.burst != 2'b01 || addr[2:0] != 0) begin
      $error("list read %h: size %0d burst %0d", addr, req.size, req.burst);
      errors++;
    end
    if ((addr % PAGE) + 8 * beats > PAGE) begin
      $error("list read %h of %0d entries crosses a page", addr, beats);
      errors++;
    end
    for (int unsigned b = 0; b < beats; b++) begin
      if (!needed.exists(addr + 8 * b)) begin
        $error("list read %h of %0d entries touches %h, not a list entry of any command", addr,
               beats, addr + 8 * b);
        errors++;
        break;
      end
    end
  endtask

  // STIMULUS AND CHECKS
  int unsigned free_xid;
  int unsigned pick_slot;
  bit req_pending;
  int unsigned due_count;
  int unsigned due_ids[$];

  task automatic sample ();
    int unsigned x;
    int unsigned id;
    sx_seg_t got;
    sx_seg_t want;
    list_read_t rd;

    // Requests taken
    if (seg_req_valid && seg_req_ready) begin
      req_pending = 1'b0;
    end

    // Table reads
    if (tbl_req_valid && tbl_req_ready) begin
      tbl_slot_q.push_back(int'(tbl_req_slot));
      tbl_due_q.push_back(cycle + $urandom_range(1, 4));
    end

    // List reads
    if (ar_valid && ar_ready) begin
      check_list_read(ar);
      id = int'(ar.id) & 3;
      rd.addr = longint'(ar.addr);
      rd.beats = int'(ar.len) + 1;
      rd.sent = 0;
      rd.due = cycle + $urandom_range(2, 60);
      reads[id].push_back(rd);
    end

    // Segments
    if (seg_valid && seg_ready) begin
      n_segments++;
      x = int'(seg.xid);
      got = seg;
      got.xid = '0;
      if (!xid_busy[x] || expected[x].size() == 0) begin
        $error("segment for xid %0d with no request open: %p", x, seg);
        errors++;
      end else begin
        want = expected[x].pop_front();
        if (got !== want) begin
          $error(
              "xid %0d slot %0d: segment addr %h len %0d last %0d err %0d sc %h, expected addr %h len %0d last %0d err %0d sc %h",
              x, xid_slot[x], got.addr, got.length, got.last, got.error, got.sc, want.addr,
              want.length, want.last, want.error, want.sc);
          errors++;
          expected[x].delete();
          got.last = 1'b1;
        end
        if (got.last) begin
          if (expected[x].size() != 0) begin
            $error("xid %0d: last segment with %0d more expected", x, expected[x].size());
            errors++;
          end
          xid_busy[x] = 1'b0;
          outstanding[xid_slot[x]]--;
        end
      end
    end
  endtask

  task automatic drive();
    list_read_t rd;
    int unsigned id;
    int unsigned s;
    longint unsigned addr;
    sx_host_r_t beat;

    // Retire finished commands and make new ones
    for (int unsigned i = 0; i < SLOTS; i++) begin
      if (slot_busy[i] && chunk_off[i].size() == 0 && outstanding[i] == 0) begin
        retire_command(i);
      end
      if (!slot_busy[i] && commands_made < COMMANDS && $urandom_range(0, 3) == 0) begin
        make_command(i);
      end
    end

    // Next request
    if (!req_pending) begin
      seg_req_valid = 1'b0;
      free_xid = XIDS;
      for (int unsigned x = 0; x < XIDS; x++) begin
        if (!xid_busy[x] && free_xid == XIDS) free_xid = x;
      end
      pick_slot = $urandom_range(0, SLOTS - 1);
      if (free_xid < XIDS && slot_busy[pick_slot] && chunk_off[pick_slot].size() > 0 &&
          $urandom_range(
              0, 2
          ) != 0) begin
        s = pick_slot;
        seg_req = '0;
        seg_req.xid = 4'(free_xid);
        seg_req.slot = SX_SLOT_W'(s);
        seg_req.offset = SX_XOFF_W'(chunk_off[s][0]);
        seg_req.length = SX_XLEN_W'(chunk_len[s][0]);
        seg_req.total = SX_XLEN_W'(cmd_total[s]);
        predict(free_xid, s, chunk_off[s][0], chunk_len[s][0]);
        void'(chunk_off[s].pop_front());
        void'(chunk_len[s].pop_front());
        xid_busy[free_xid] = 1'b1;
        xid_slot[free_xid] = s;
        outstanding[s]++;
        n_requests++;
        seg_req_valid = 1'b1;
        req_pending   = 1'b1;
      end
    end

    // Table answers in request order
    tbl_rsp_valid = 1'b0;
    tbl_rsp = sx_cmd_entry_t
        '($bits(sx_cmd_entry_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom}));
    if (tbl_due_q.size() > 0 && tbl_due_q[0] <= cycle) begin
      void'(tbl_due_q.pop_front());
      tbl_rsp_valid = 1'b1;
      tbl_rsp = entry[tbl_slot_q.pop_front()];
    end

    // One list beat per cycle, from any ID whose read is due
    r_valid = 1'b0;
    beat = sx_host_r_t'($bits(sx_host_r_t)'({$urandom, $urandom, $urandom, $urandom, $urandom,
                                             $urandom, $urandom, $urandom, $urandom}));
    due_ids.delete();
    for (int unsigned i = 0; i < 4; i++) begin
      if (reads[i].size() > 0 && reads[i][0].due <= cycle) due_ids.push_back(i);
    end
    if (due_ids.size() > 0) begin
      id = due_ids[$urandom_range(0, due_ids.size()-1)];
      rd = reads[id][0];
      addr = rd.addr + 8 * longint'(rd.sent);
      beat.id = SX_ID_LIST | SX_HOST_ID_W'(id);
      beat.data[64*((addr/8)%LANES)+:64] = mem.exists(addr) ? mem[addr] : 64'hdead_beef_dead_beef;
      beat.resp = (poison.exists(addr) && poison[addr]) ? 2'b10 : 2'b00;
      beat.last = (rd.sent + 1 == rd.beats);
      r_valid = 1'b1;
      r = beat;
      rd.sent++;
      if (beat.last) begin
        void'(reads[id].pop_front());
      end else begin
        reads[id][0] = rd;
      end
    end else begin
      r = beat;
    end

    // Backpressure
    tbl_req_ready = ($urandom_range(0, 3) != 0);
    ar_ready = ($urandom_range(0, 2) != 0);
    seg_ready = ($urandom_range(0, 9) < 7);
  endtask

  // RUN
  initial begin
    int unsigned wait_idle;
    ctl = '0;
    fw_cfg = '0;
    for (int n = 0; n < SX_CFG.namespaces; n++) begin
      fw_cfg.ns[n].active = 1'b1;
      fw_cfg.ns[n].lbads  = 4'(n);
      fw_cfg.ns[n].nsze   = '1;
    end
    for (int unsigned i = 0; i < LIST_POOL; i++) list_free.push_back(i);
    errors = 0;
    cycle = 0;
    cid_next = 1;
    req_pending = 1'b0;
    seg_req_valid = 1'b0;
    seg_req = '0;
    seg_ready = 1'b0;
    tbl_req_ready = 1'b0;
    tbl_rsp_valid = 1'b0;
    tbl_rsp = '0;
    ar_ready = 1'b0;
    r_valid = 1'b0;
    r = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    fork
      begin
        while (commands_done < COMMANDS) begin
          @(posedge clk);
          cycle++;
          sample ();
          @(negedge clk);
          drive();
        end
        wait_idle = 0;
        // Late prefetches still get their data
        while (!idle && wait_idle < 1000) begin
          @(posedge clk);
          cycle++;
          sample ();
          @(negedge clk);
          drive();
          wait_idle++;
        end
        if (!idle) begin
          $error("sx_prp not idle %0d cycles after the last segment", wait_idle);
          errors++;
        end
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "watchdog: %0d of %0d commands done after %0d cycles", commands_done, COMMANDS,
               WATCHDOG_CYCLES);
      end
    join_any

    $display("requests %0d, segments %0d, list commands %0d, chained %0d, chain requests %0d",
             n_requests, n_segments, n_list_cmds, n_chained, n_chain_requests);
    $display("list reads %0d (%0d clipped), PRP1 at offset 4092: %0d", n_list_reads,
             n_partial_reads, n_edge_prp1);
    $display("error answers: range %0d, PRP offset %0d, address high %0d, poisoned %0d, SGL %0d",
             n_err[0], n_err[1], n_err[2], n_err[3], n_err[4]);
    $display("unaligned list pointers: %0d", n_unaligned_list);

    // Each corner must have been reached, or the run proves nothing about it
    if (n_chain_requests == 0 || n_partial_reads == 0 || n_edge_prp1 == 0 || n_err[1] == 0 ||
        n_err[2] == 0 || n_err[3] == 0 || n_err[4] == 0 || n_err[0] == 0 ||
        n_unaligned_list == 0) begin
      $error("a required case was not reached");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
