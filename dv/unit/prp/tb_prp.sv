// Random PRP and SGL requests on sx_prp against a segment model, a command table and a list memory.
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
  localparam int unsigned RATE_COMMANDS = 400;  // 800 requests of 4 KiB
  localparam real READ_TARGET_CYCLES = 4096.0 / (6.5e9 / 360.0e6);  // 6.5 GB/s at 360 MHz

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
  sx_sq_del_t sq_del;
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
  logic slot_free_valid;
  logic [SX_SLOT_W-1:0] slot_free;

  sx_prp #(
      .CFG(SX_CFG)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_i            (ctl),
      .fw_cfg_i         (fw_cfg),
      .sq_del_i         (sq_del),
      .seg_req_valid_i  (seg_req_valid),
      .seg_req_ready_o  (seg_req_ready),
      .seg_req_i        (seg_req),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_i      (slot_free),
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
  int unsigned free_queue[$];  // retired slots whose return sx_cpl has not yet signalled
  bit free_pending[SLOTS];
  bit stray[XIDS];  // request for a slot that was returned, segments not checked
  int unsigned n_stray;
  int unsigned n_reuse_kept_cid;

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
  int unsigned n_corner_chain;  // PRP1 at offset 4092 and a request through a chain pointer

  // Functions: each command gets one, and a list or SGL page is read under the
  // function of the command that owns it. A page freed and given to another
  // command may still see a late prefetch of its previous owner.
  int page_fn_now[longint unsigned];
  int page_fn_old[longint unsigned];
  int unsigned n_user_checked;
  int unsigned n_drain_other;  // segments of other functions moved during a drain
  int unsigned drain_fn;

  // SGL MEMORY AND STATISTICS
  localparam longint unsigned SGL_BASE = 64'h0000_0002_0000_0000;
  localparam int unsigned SGL_POOL = 320;  // page pairs, one per segment
  localparam byte unsigned K_DATA = 8'h00;
  localparam byte unsigned K_BUCKET = 8'h10;
  localparam byte unsigned K_SEGMENT = 8'h20;
  localparam byte unsigned K_LAST = 8'h30;
  localparam byte unsigned ZERO_SC = 8'h2c;
  localparam byte unsigned BUCKET_SC = 8'h11;

  typedef enum int {
    SF_TYPE,
    SF_SEGMENT,
    SF_COUNT,
    SF_ZERO,
    SF_SHORT,
    SF_BUCKET,
    SF_HOST,
    SF_HIGH,
    SF_ABORT_DEL,
    SF_ABORT_DRAIN,
    SF_KINDS
  } sgl_stat_e;

  int unsigned sgl_free[$];
  int unsigned sgl_pairs[SLOTS][$];
  bit sgl_cmd[SLOTS];
  bit may_abort[XIDS];
  int unsigned last_off[SLOTS];
  int unsigned n_sgl_cmds;
  int unsigned n_sgl_chained;  // three segments or more
  int unsigned n_sgl_cross;  // segment that crosses a 4 KiB page
  int unsigned n_sgl_small;  // data blocks of 64 bytes or less
  int unsigned n_sgl_bucket_segs;
  int unsigned n_sgl_bucket_last;  // bit bucket right after a last segment descriptor
  int unsigned n_sgl_backward;  // request below an earlier one of the same command
  int unsigned n_sgl_reads;
  int unsigned n_sgl_zero_ok;
  int unsigned n_sgl_err[SF_KINDS];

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

  function automatic void own_page(longint unsigned page, int fn);
    page_fn_old[page] = page_fn_now.exists(page) ? page_fn_now[page] : -1;
    page_fn_now[page] = fn;
  endfunction

  // Picks the function of a new command and records it for its pages
  function automatic void set_fn(int unsigned s);
    int fn;
    fn = $urandom_range(0, SX_FN - 1);
    entry[s].fn = SX_FN_W'(fn);
    foreach (list_pages[s][i]) own_page(LIST_BASE + longint'(list_pages[s][i]) * PAGE, fn);
    foreach (sgl_pairs[s][i]) begin
      own_page(SGL_BASE + longint'(sgl_pairs[s][i]) * 2 * PAGE, fn);
      own_page(SGL_BASE + longint'(sgl_pairs[s][i]) * 2 * PAGE + PAGE, fn);
    end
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
    entry[s].sqid = SX_QID_W'($urandom_range(1, 4));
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
      entry[s].opclass = SX_OP_ADMIN;
      entry[s].psdt = 2'b01;
      entry[s].nlb = 16'($urandom);
      cmd_len[s] = rand64(1, 8192);
      cmd_total[s] = cmd_len[s];
    end else begin
      entry[s].opclass = SX_OP_FLUSH;
      entry[s].nlb = 16'($urandom);
      cmd_len[s] = 0;
      cmd_total[s] = 0;
    end

    sgl_cmd[s] = SX_CFG.sgl_enable && (entry[s].opclass inside {SX_OP_READ, SX_OP_WRITE, SX_OP_DSM}) &&
        ($urandom_range(0, 99) < 45);
    o1 = 0;
    if (sgl_cmd[s]) begin
      make_sgl(s);
    end else begin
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
        if (o1 == 4092 && nlist[s] > 1) begin
          cap0 = $urandom_range(1, (nlist[s] > 8) ? 8 : nlist[s] - 1);
        end else if ($urandom_range(0, 3) == 0) begin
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
    end

    // Requests: the data cut into chunks, shuffled, with some repeats and range errors
    total = int'(cmd_len[s]);
    pos   = 0;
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
    // Some SGL commands keep their chunks in order, so the walk never goes back
    for (int unsigned i = 0; i < chunk_off[s].size(); i++) begin
      if (sgl_cmd[s] && chunk_off[s].size() > 3 && chunk_off[s][0] == 0 && (cid_next % 2 == 0))
        break;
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
    last_off[s]    = 0;
    commands_made++;
  endtask

  // SGL BUILDER
  // Each segment gets a fresh pair of pages, so a segment may straddle 4 KiB
  // and nothing around it belongs to any command.
  function automatic longint unsigned alloc_sgl_pair(int unsigned s);
    int unsigned index;
    longint unsigned base;
    index = sgl_free.pop_front();
    sgl_pairs[s].push_back(index);
    base = SGL_BASE + longint'(index) * 2 * PAGE;
    for (longint unsigned q = 0; q < 1024; q++) begin
      mem.delete(base + 8 * q);
      poison.delete(base + 8 * q);
      needed.delete(base + 8 * q);
    end
    return base;
  endfunction

  function automatic longint unsigned host_addr();
    longint unsigned addr;
    addr = {12'h000, 20'($urandom), 32'($urandom)};
    case ($urandom_range(
        0, 3
    ))
      0: addr[11:0] = 12'h000;
      1: addr[11:0] = 12'hfff - 12'($urandom_range(0, 40));
      default: ;
    endcase
    return addr;
  endfunction

  function automatic void put_desc(longint unsigned addr, byte unsigned kind,
                                   longint unsigned length, longint unsigned where);
    mem[where] = addr;
    mem[where+8] = {kind, 24'h0, 32'(length)};
    poison[where] = 1'b0;
    poison[where+8] = 1'b0;
    needed[where] = 1'b1;
    needed[where+8] = 1'b1;
  endfunction

  task automatic make_sgl(int unsigned s);
    longint unsigned covered;
    longint unsigned length;
    longint unsigned base;
    longint unsigned where;
    longint unsigned seg_addr[$];
    int unsigned seg_count[$];
    int unsigned groups;
    int unsigned items;
    int unsigned left;
    int unsigned take;
    int unsigned fault;
    int unsigned pick;
    int unsigned slot_index;
    byte unsigned kind;
    byte unsigned kinds[$];
    longint unsigned lengths[$];
    longint unsigned addrs[$];
    bit from_host;

    n_sgl_cmds++;
    entry[s].psdt = 2'b01;
    from_host = (entry[s].opclass != SX_OP_READ);

    // SGL1 alone
    if ($urandom_range(0, 9) < 3) begin
      kind   = K_DATA;
      length = cmd_len[s] + (($urandom_range(0, 1) == 0) ? 0 : $urandom_range(0, 5000));
      if ($urandom_range(0, 19) == 0) length = $urandom_range(0, 2) * cmd_len[s] / 3;
      if (!from_host && $urandom_range(0, 9) == 0) kind = K_BUCKET;
      if ($urandom_range(0, 49) == 0) kind = 8'h01;
      entry[s].dptr = {kind, 32'(length), 8'h00, 52'(host_addr())};
      return;
    end

    // Data items until the command is covered, sometimes stopping short or running on
    covered = 0;
    while ((covered < cmd_len[s] || $urandom_range(
        0, 5
    ) == 0) && kinds.size() < 120) begin
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2: length = $urandom_range(1, 64);
        3: length = 0;
        4, 5: length = 4096;
        default: length = $urandom_range(1, 9000);
      endcase
      if (kinds.size() > 40 && length < 512) length = $urandom_range(512, 16384);
      kind = K_DATA;
      if ($urandom_range(0, 99) < (from_host ? 2 : 15)) kind = K_BUCKET;
      if (kind == K_DATA && length > 0 && length <= 64) n_sgl_small++;
      kinds.push_back(kind);
      lengths.push_back(length);
      addrs.push_back(host_addr());
      covered += length;
      if (covered >= cmd_len[s] && $urandom_range(0, 29) == 0) break;
    end
    if ($urandom_range(0, 24) == 0 && kinds.size() > 1) begin
      void'(kinds.pop_back());
      void'(lengths.pop_back());
      void'(addrs.pop_back());
    end

    // Segments: every one but the last ends with a pointer to the next
    items  = kinds.size();
    groups = $urandom_range(1, (items < 8) ? items : 8);
    left   = items;
    for (int unsigned g = 0; g < groups; g++) begin
      take = (g == groups - 1) ? left : $urandom_range(1, left - (groups - 1 - g));
      seg_count.push_back(take + ((g == groups - 1) ? 0 : 1));
      left -= take;
    end
    if (groups >= 3) n_sgl_chained++;
    if (!from_host && groups > 1 && $urandom_range(0, 2) == 0) begin
      kinds[items-seg_count[groups-1]] = K_BUCKET;
    end

    for (int unsigned g = 0; g < groups; g++) begin
      base = alloc_sgl_pair(s);
      if (seg_count[g] > 1 && $urandom_range(0, 2) == 0) begin
        where = base + 4096 - 16 * longint'($urandom_range(1, seg_count[g] - 1));
        n_sgl_cross++;
      end else begin
        where = base + 16 * longint'($urandom_range(0, 511 - seg_count[g]));
      end
      seg_addr.push_back(where);
    end

    pick = 0;
    for (int unsigned g = 0; g < groups; g++) begin
      where = seg_addr[g];
      for (int unsigned d = 0; d < seg_count[g]; d++) begin
        if (g < groups - 1 && d == seg_count[g] - 1) begin
          kind = (g + 1 == groups - 1 && $urandom_range(0, 5) != 0) ? K_LAST : K_SEGMENT;
          put_desc(seg_addr[g+1], kind, 16 * seg_count[g+1], where);
        end else begin
          put_desc(addrs[pick], kinds[pick], lengths[pick], where);
          pick++;
        end
        where += 16;
      end
    end
    kind = (groups == 1 && $urandom_range(0, 3) != 0) ? K_LAST : K_SEGMENT;
    entry[s].dptr = {kind, 32'(16 * seg_count[0]), 8'h00, 52'(seg_addr[0])};

    // One fault in some commands
    if ($urandom_range(0, 99) < 25) begin
      pick = $urandom_range(0, groups - 1);
      slot_index = $urandom_range(0, seg_count[pick] - 1);
      where = seg_addr[pick] + 16 * longint'(slot_index);
      fault = $urandom_range(0, 9);
      case (fault)
        0:
        mem[where+8][63:56] = ($urandom_range(0, 1) == 0) ? 8'(16 * $urandom_range(4, 15)) :
            8'($urandom_range(1, 15));
        1: begin
          // A pointer in the last place of an ordinary segment would be legal
          mem[where+8][63:56] = ($urandom_range(0, 1) == 0) ? K_SEGMENT : K_LAST;
          if (slot_index == seg_count[pick] - 1) mem[where] = mem[where] | 64'h8;
        end
        2, 3, 4: begin
          // The pointer to the chosen segment, in the one before or in SGL1
          length = (fault == 2) ? (($urandom_range(0, 1) == 0) ? 0 : 16 * seg_count[pick] + 8) :
              4096 + 16 * $urandom_range(1, 4);
          if (pick > 0) begin
            where = seg_addr[pick-1] + 16 * longint'(seg_count[pick-1] - 1);
            if (fault == 3) mem[where] = mem[where] + 8;
            else mem[where+8][31:0] = 32'(length);
          end else if (fault == 3) begin
            entry[s].dptr[SX_HADDR_W-1:0] = entry[s].dptr[SX_HADDR_W-1:0] + 8;
          end else begin
            entry[s].dptr[SX_DPTR_W-9-:32] = 32'(length);
          end
        end
        5: if (mem[where+8][63:56] == K_DATA) mem[where+8][31:0] = 0;
        6: mem[where][63:52] = 12'($urandom_range(1, 4095));
        7: poison[where+8*$urandom_range(0, 1)] = 1'b1;
        8: if (mem[where+8][63:56] == K_DATA) mem[where+8][63:56] = K_BUCKET;
        default: begin
          case ($urandom_range(
              0, 2
          ))
            0: entry[s].dptr[SX_DPTR_W-1-:8] = 8'h40;
            1: entry[s].dptr[SX_DPTR_W-9-:32] = entry[s].dptr[SX_DPTR_W-9-:32] + 4;
            default: entry[s].dptr[SX_DPTR_W-9-:32] = 4112;
          endcase
        end
      endcase
    end
  endtask

  // SGL MODEL
  // Walks from SGL1 for every request. A descriptor is looked at when the walk
  // needs data at or past its start, and the first fault ends the request.
  function automatic bit sgl_fault(byte unsigned kind, longint unsigned length,
                                   longint unsigned addr, bit in_list, bit last_in_segment,
                                   bit in_last_segment, bit from_host, bit bad,
                                   output sx_seg_t item, output sgl_stat_e stat);
    item = '0;
    item.last = 1'b1;
    item.error = SX_SERR_CODE;
    stat = SF_KINDS;
    if (bad) begin
      item.error = SX_SERR_DATA;
      item.sc = SX_SC_DATA_XFER_ERROR;
      stat = SF_HOST;
    end else if (kind[3:0] != 0 || kind[7:4] > 3) begin
      item.sc = SX_SC_SGL_TYPE_INVALID;
      stat = SF_TYPE;
    end else if (kind == K_SEGMENT || kind == K_LAST) begin
      if ((in_list && (!last_in_segment || in_last_segment)) || length == 0 || length % 16 != 0 ||
          addr % 16 != 0) begin
        item.sc = SX_SC_INVALID_SGL_SEGMENT;
        stat = SF_SEGMENT;
      end else if (length > 4096) begin
        item.sc = SX_SC_INVALID_SGL_COUNT;
        stat = SF_COUNT;
      end else if (addr >> 52 != 0) begin
        item.sc = SX_SC_INVALID_FIELD;
        stat = SF_HIGH;
      end
    end else if (kind == K_BUCKET) begin
      if (from_host) begin
        item.sc = BUCKET_SC;
        stat = SF_BUCKET;
      end
    end else if (length == 0 && fw_cfg.sgl_zero_sc != 0) begin
      item.sc = fw_cfg.sgl_zero_sc;
      stat = SF_ZERO;
    end else if (addr >> 52 != 0) begin
      item.sc = SX_SC_INVALID_FIELD;
      stat = SF_HIGH;
    end
    return stat != SF_KINDS;
  endfunction

  task automatic predict_sgl(int unsigned x, int unsigned s, int unsigned off, int unsigned len);
    longint unsigned req_end;
    longint unsigned base;
    longint unsigned data_end;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned n;
    longint unsigned addr;
    longint unsigned length;
    longint unsigned next;
    byte unsigned kind;
    int unsigned seg_left;
    bit in_list;
    bit last_segment;
    bit first_of_last;
    bit bad;
    bit from_host;
    sx_seg_t item;
    sgl_stat_e stat;

    req_end = longint'(off) + longint'(len);
    from_host = (entry[s].opclass != SX_OP_READ);
    base = 0;
    kind = entry[s].dptr[SX_DPTR_W-1-:8];
    length = entry[s].dptr[SX_DPTR_W-9-:32];
    addr = entry[s].dptr[SX_HADDR_W-1:0];
    in_list = 1'b0;
    last_segment = 1'b0;
    first_of_last = 1'b0;
    seg_left = 0;
    next = 0;
    bad = 1'b0;

    forever begin
      if (sgl_fault(
              kind, length, addr, in_list, seg_left == 0, last_segment, from_host, bad, item, stat
          )) begin
        expected[x].push_back(item);
        n_sgl_err[stat]++;
        return;
      end

      if (kind == K_SEGMENT || kind == K_LAST) begin
        seg_left = int'(length / 16);
        next = addr;
        last_segment = (kind == K_LAST);
        first_of_last = (kind == K_LAST);
      end else begin
        if (kind == K_DATA && length == 0) n_sgl_zero_ok++;
        data_end = base + length;
        lo = (base > off) ? base : longint'(off);
        hi = (data_end < req_end) ? data_end : req_end;
        while (lo < hi) begin
          item = '0;
          if (kind == K_BUCKET) begin
            n = (hi - lo > PAGE) ? PAGE : hi - lo;
            item.bucket = 1'b1;
            n_sgl_bucket_segs++;
            if (first_of_last) n_sgl_bucket_last++;
          end else begin
            item.addr = SX_HADDR_W'(addr + (lo - base));
            n = PAGE - ((addr + (lo - base)) % PAGE);
            if (n > hi - lo) n = hi - lo;
          end
          item.length = 13'(n);
          item.last   = (lo + n == req_end);
          expected[x].push_back(item);
          lo += n;
        end
        base = data_end;
        first_of_last = 1'b0;
        if (base >= req_end) return;
        if (seg_left == 0) begin
          item = '0;
          item.last = 1'b1;
          item.error = SX_SERR_CODE;
          item.sc = SX_SC_SGL_LENGTH_INVALID;
          expected[x].push_back(item);
          n_sgl_err[SF_SHORT]++;
          return;
        end
      end

      // Next descriptor of the segment
      in_list = 1'b1;
      addr = mem.exists(next) ? mem[next] : 64'h0;
      kind = mem.exists(next + 8) ? mem[next+8][63:56] : 8'h00;
      length = mem.exists(next + 8) ? mem[next+8][31:0] : 0;
      bad = (poison.exists(next) && poison[next]) || (poison.exists(next + 8) && poison[next+8]);
      if (!needed.exists(next) || !needed.exists(next + 8)) begin
        $error("model walked off the SGL of slot %0d at %h", s, next);
        errors++;
      end
      next += 16;
      seg_left--;
    end
  endtask

  // An 8 KiB read moved as two 4 KiB requests, with PRP1 and PRP2 or one SGL1
  // data block, or a 64 KiB read in one request on one SGL1 data block
  task automatic make_rate_command(int unsigned s);
    int unsigned bytes;
    bytes = rate_big ? 65536 : 8192;
    entry[s] = '0;
    entry[s].cid = 16'(cid_next);
    cid_next++;
    entry[s].sqid = SX_QID_W'(1);
    entry[s].opclass = SX_OP_READ;
    entry[s].ns = '0;
    entry[s].nlb = 16'((bytes >> (fw_cfg.ns[0].lbads + 9)) - 1);
    cmd_len[s] = longint'(bytes);
    cmd_total[s] = 0;
    region_page[s].delete();
    region_first[s].delete();
    list_pages[s].delete();
    chunk_off[s].delete();
    chunk_len[s].delete();
    prp1[s] = data_page();
    prp2[s] = data_page();
    nlist[s] = 0;
    list_unaligned[s] = 1'b0;
    sgl_cmd[s] = rate_sgl;
    if (rate_sgl) begin
      entry[s].psdt = 2'b01;
      entry[s].dptr = {K_DATA, 32'(bytes), 8'h00, 52'(prp1[s])};
    end else begin
      entry[s].dptr = {prp2[s][SX_HADDR_W-1:2], prp1[s][SX_HADDR_W-1:2]};
    end
    for (int unsigned i = 0; i < (rate_big ? 1 : 2); i++) begin
      chunk_off[s].push_back(4096 * i);
      chunk_len[s].push_back(rate_big ? bytes : 4096);
    end
    slot_busy[s] = 1'b1;
    outstanding[s] = 0;
    last_off[s] = 0;
    commands_made++;
  endtask

  task automatic retire_command(int unsigned s);
    foreach (list_pages[s][i]) begin
      list_free.push_back(list_pages[s][i]);
    end
    list_pages[s].delete();
    foreach (sgl_pairs[s][i]) begin
      sgl_free.push_back(sgl_pairs[s][i]);
    end
    sgl_pairs[s].delete();
    slot_busy[s] = 1'b0;
    commands_done++;
    free_queue.push_back(s);
    free_pending[s] = 1'b1;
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
        item.error = SX_SERR_CODE;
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
    if (sq_del.active && entry[s].sqid == sq_del.sqid) begin
      item = '0;
      item.aborted = 1'b1;
      item.last = 1'b1;
      expected[x].push_back(item);
      n_sgl_err[SF_ABORT_DEL]++;
      return;
    end
    if (ctl.drain[entry[s].fn]) begin
      item = '0;
      item.aborted = 1'b1;
      item.last = 1'b1;
      expected[x].push_back(item);
      n_sgl_err[SF_ABORT_DRAIN]++;
      return;
    end
    if (sgl_cmd[s]) begin
      if (len == 0 || longint'(off) + longint'(len) > cmd_len[s]) begin
        expected[x].push_back(error_seg(FAULT_POISON));
        n_err[0]++;
        return;
      end
      if (off < last_off[s]) n_sgl_backward++;
      last_off[s] = off;
      predict_sgl(x, s, off, len);
      return;
    end
    if (entry[s].psdt != 2'b00) begin
      item = error_seg(FAULT_POISON);
      item.error = SX_SERR_CODE;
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
    if (used_chain && prp1[s][11:0] == 12'd4092) n_corner_chain++;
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
    begin
      longint unsigned page;
      page = addr & ~(PAGE - 1);
      if (!page_fn_now.exists(page) ||
          (int'(req.user) != page_fn_now[page] && int'(req.user) != page_fn_old[page])) begin
        $error("list read %h with user %0d, page owned by function %0d", addr, req.user,
               page_fn_now.exists(page) ? page_fn_now[page] : -1);
        errors++;
      end
      n_user_checked++;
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
  bit hold_requests;
  bit rate_mode;
  bit rate_sgl;
  bit rate_big;  // one 64 KiB request per command
  int unsigned rate_left;
  int unsigned rate_next_slot;
  int unsigned next_phase;
  int unsigned drain_until;
  int unsigned n_drain_cut;  // requests cut short by a drain
  int unsigned n_drains;
  int unsigned due_count;
  int unsigned due_ids[$];
  bit directed_mode;  // no drains or configuration changes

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
    if (ar_valid && ctl.drain[ar.user]) begin
      $error("list read offered during a drain of its function");
      errors++;
    end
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
      if ($test$plusargs("trace")) $display("%0d seg xid %0d %p", cycle, seg.xid, seg);
      n_segments++;
      x = int'(seg.xid);
      got = seg;
      got.xid = '0;
      if (ctl.drain != '0 && !got.aborted && xid_busy[x] && !stray[x] &&
          int'(entry[xid_slot[x]].fn) != int'(drain_fn)) begin
        n_drain_other++;
      end
      if (xid_busy[x] && stray[x]) begin
        if (got.last) begin
          xid_busy[x]  = 1'b0;
          stray[x]     = 1'b0;
          may_abort[x] = 1'b0;
          outstanding[xid_slot[x]]--;
        end
      end else if (!xid_busy[x] || expected[x].size() == 0) begin
        $error("segment for xid %0d with no request open: %p", x, seg);
        errors++;
      end else begin
        want = expected[x].pop_front();
        if (may_abort[x] && got.aborted && got.last && !want.aborted) begin
          n_drain_cut++;
          expected[x].delete();
          want = got;
        end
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
          xid_busy[x]  = 1'b0;
          may_abort[x] = 1'b0;
          outstanding[xid_slot[x]]--;
        end
      end
    end
  endtask

  task automatic drive();
    bit quiet;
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
      if (!slot_busy[i] && !free_pending[i] && commands_made < COMMANDS &&
          $urandom_range(0, 3) == 0) begin
        make_command(i);
        set_fn(i);
      end
      if (!slot_busy[i] && !free_pending[i] && rate_mode && rate_left > 0) begin
        make_rate_command(i);
        set_fn(i);
        rate_left--;
      end
    end

    // Slot returns, one a cycle as from sx_cpl. A slot is bound again only
    // after its return.
    slot_free_valid = 1'b0;
    slot_free = '0;
    if (free_queue.size() > 0) begin
      slot_free_valid = 1'b1;
      slot_free = SX_SLOT_W'(free_queue[0]);
      free_pending[free_queue.pop_front()] = 1'b0;
    end

    // Drains and configuration changes
    // Configuration and the deleted SQ change only while no request is open,
    // because the model decides each request when it is made. A clear pulse
    // with each change drops the kept walk positions, which were checked
    // under the old CFG_SGL.
    ctl.clear = 1'b0;
    quiet = !req_pending;
    for (int unsigned x = 0; x < XIDS; x++) begin
      if (xid_busy[x]) quiet = 1'b0;
    end
    if (!hold_requests && ((ctl.drain && cycle >= drain_until) ||
                           (!ctl.drain && !rate_mode && !directed_mode &&
                            commands_done >= next_phase))) begin
      hold_requests = 1'b1;
    end
    if (hold_requests && quiet) begin
      hold_requests = 1'b0;
      if (ctl.drain != '0) begin
        ctl.drain = '0;
        ctl.clear = 1'b1;
      end else begin
        next_phase += 150;
        ctl.clear = 1'b1;
        fw_cfg.sgl_zero_sc = (fw_cfg.sgl_zero_sc == 0) ? ZERO_SC : 8'h00;
        sq_del.active = ($urandom_range(0, 1) == 0);
        sq_del.sqid = SX_QID_W'($urandom_range(1, 4));
      end
    end
    if (!ctl.drain && !hold_requests && !rate_mode && !directed_mode &&
        $urandom_range(0, 3999) == 0) begin
      drain_fn = $urandom_range(0, SX_FN - 1);
      ctl.drain[drain_fn] = 1'b1;
      drain_until = cycle + $urandom_range(20, 400);
      n_drains++;
      for (int unsigned x = 0; x < XIDS; x++) begin
        if (xid_busy[x] && int'(entry[xid_slot[x]].fn) == int'(drain_fn)) may_abort[x] = 1'b1;
      end
    end

    // Next request
    if (!req_pending) begin
      seg_req_valid = 1'b0;
    end
    if (!req_pending && !hold_requests) begin
      free_xid = XIDS;
      for (int unsigned x = 0; x < XIDS; x++) begin
        if (!xid_busy[x] && free_xid == XIDS) free_xid = x;
      end
      pick_slot = $urandom_range(0, SLOTS - 1);
      if (rate_mode) begin
        for (int unsigned i = 0; i < SLOTS; i++) begin
          pick_slot = (rate_next_slot + i) % SLOTS;
          if (slot_busy[pick_slot] && chunk_off[pick_slot].size() > 0) break;
        end
        rate_next_slot = (pick_slot + 1) % SLOTS;
      end
      if (free_xid < XIDS && slot_busy[pick_slot] && chunk_off[pick_slot].size() > 0 &&
          (rate_mode || $urandom_range(
              0, 2
          ) != 0)) begin
        s = pick_slot;
        seg_req = '0;
        seg_req.xid = 4'(free_xid);
        seg_req.slot = SX_SLOT_W'(s);
        seg_req.offset = SX_XOFF_W'(chunk_off[s][0]);
        seg_req.length = SX_XLEN_W'(chunk_len[s][0]);
        seg_req.total = SX_XLEN_W'(cmd_total[s]);
        predict(free_xid, s, chunk_off[s][0], chunk_len[s][0]);
        foreach (expected[free_xid][i]) expected[free_xid][i].fn = entry[s].fn;
        if ($test$plusargs("trace")) begin
          $display("%0d req xid %0d slot %0d off %0d len %0d expect %0d", cycle, free_xid, s,
                   chunk_off[s][0], chunk_len[s][0], expected[free_xid].size());
        end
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
    tbl_req_ready = rate_mode || ($urandom_range(0, 3) != 0);
    ar_ready = rate_mode || ($urandom_range(0, 2) != 0);
    seg_ready = rate_mode || ($urandom_range(0, 9) < 7);
  endtask

  task automatic tick();
    @(posedge clk);
    cycle++;
    sample ();
    @(negedge clk);
    drive();
  endtask

  // One request offered by hand, waited for until its last segment
  task automatic directed_request(int unsigned s, int unsigned off, int unsigned len,
                                  bit is_stray);
    int unsigned x;
    x = XIDS;
    while (x == XIDS || req_pending) begin
      tick();
      x = XIDS;
      for (int unsigned i = 0; i < XIDS; i++) begin
        if (!xid_busy[i] && x == XIDS) x = i;
      end
    end
    seg_req = '0;
    seg_req.xid = 4'(x);
    seg_req.slot = SX_SLOT_W'(s);
    seg_req.offset = SX_XOFF_W'(off);
    seg_req.length = SX_XLEN_W'(len);
    seg_req.total = SX_XLEN_W'(cmd_total[s]);
    expected[x].delete();
    if (!is_stray) predict(x, s, off, len);
    foreach (expected[x][i]) expected[x][i].fn = entry[s].fn;
    stray[x] = is_stray;
    xid_busy[x] = 1'b1;
    xid_slot[x] = s;
    outstanding[s]++;
    n_requests++;
    seg_req_valid = 1'b1;
    req_pending = 1'b1;
    while (xid_busy[x]) tick();
  endtask

  // A read of five pages with PRP1 page aligned and a four-entry list at the
  // start of a list page
  task automatic make_list_command(int unsigned s, int unsigned cid);
    longint unsigned page;
    entry[s] = '0;
    entry[s].cid = 16'(cid);
    entry[s].sqid = SX_QID_W'(1);
    entry[s].opclass = SX_OP_READ;
    entry[s].ns = '0;
    entry[s].nlb = 16'((5 * PAGE >> (fw_cfg.ns[0].lbads + 9)) - 1);
    cmd_len[s] = 5 * PAGE;
    cmd_total[s] = 0;
    region_page[s].delete();
    region_first[s].delete();
    list_pages[s].delete();
    chunk_off[s].delete();
    chunk_len[s].delete();
    sgl_cmd[s] = 1'b0;
    prp1[s] = data_page();
    page = alloc_list_page();
    list_pages[s].push_back(int'((page - LIST_BASE) / PAGE));
    prp2[s] = page;
    nlist[s] = 4;
    list_unaligned[s] = 1'b0;
    region_page[s].push_back(page);
    region_first[s].push_back(0);
    for (int unsigned k = 0; k < 4; k++) put_qword(page + 8 * longint'(k), data_page(), FAULT_NONE);
    entry[s].dptr = {prp2[s][SX_HADDR_W-1:2], prp1[s][SX_HADDR_W-1:2]};
    slot_busy[s] = 1'b1;
    outstanding[s] = 1;  // held until the directed requests are done
    last_off[s] = 0;
    commands_made++;
  endtask

  // RUN
  initial begin
    int unsigned wait_idle;
    int unsigned rate_start;
    int unsigned rate_cycles[3];
    int unsigned rate_segments;
    ctl = '0;
    sq_del = '0;
    fw_cfg = '0;
    for (int n = 0; n < SX_CFG.namespaces; n++) begin
      fw_cfg.ns[n].active = 1'b1;
      fw_cfg.ns[n].lbads  = 4'(n);
      fw_cfg.ns[n].nsze   = '1;
    end
    fw_cfg.sgl_bucket_sc = BUCKET_SC;
    for (int unsigned i = 0; i < LIST_POOL; i++) list_free.push_back(i);
    for (int unsigned i = 0; i < SGL_POOL; i++) sgl_free.push_back(i);
    hold_requests = 1'b0;
    directed_mode = 1'b0;
    n_stray = 0;
    n_reuse_kept_cid = 0;
    slot_free_valid = 1'b0;
    slot_free = '0;
    rate_mode = 1'b0;
    rate_sgl = 1'b0;
    rate_big = 1'b0;
    rate_left = 0;
    rate_next_slot = 0;
    next_phase = 150;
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

        // Throughput of back-to-back 4 KiB requests, PRP and then SGL
        while (ctl.drain != '0 || hold_requests) begin
          @(posedge clk);
          cycle++;
          sample ();
          @(negedge clk);
          drive();
        end
        sq_del = '0;

        // A request for a returned slot loads the old table word into a
        // context. The next command bound to that slot, with the same CID and
        // length but a new list page, must not walk the old list.
        directed_mode = 1'b1;
        for (int unsigned round = 0; round < 8; round++) begin
          int unsigned s;
          int unsigned cid;
          s = $urandom_range(0, SLOTS - 1);
          cid = cid_next;
          cid_next++;
          while (slot_busy[s] || free_pending[s]) tick();
          make_list_command(s, cid);
          set_fn(s);
          directed_request(s, 8192, 4096, 1'b0);
          outstanding[s]--;
          while (slot_busy[s] || free_pending[s]) tick();
          directed_request(s, 12288, 4096, 1'b1);
          n_stray++;
          make_list_command(s, cid);
          set_fn(s);
          directed_request(s, 12288, 4096, 1'b0);
          outstanding[s]--;
          n_reuse_kept_cid++;
          while (slot_busy[s] || free_pending[s]) tick();
        end
        directed_mode = 1'b0;

        for (int mode = 0; mode < 3; mode++) begin
          if (mode >= 1 && !SX_CFG.sgl_enable) break;
          rate_mode = 1'b1;
          rate_sgl = (mode >= 1);
          rate_big = (mode == 2);
          rate_segments = n_segments;
          rate_left = RATE_COMMANDS;
          rate_start = commands_done;
          rate_cycles[mode] = cycle;
          while (commands_done < rate_start + RATE_COMMANDS) begin
            @(posedge clk);
            cycle++;
            sample ();
            @(negedge clk);
            drive();
          end
          rate_cycles[mode] = cycle - rate_cycles[mode];
          rate_segments = n_segments - rate_segments;
        end
        rate_mode = 1'b0;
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
    $display("unaligned list pointers: %0d, PRP1 at 4092 with a chained list: %0d",
             n_unaligned_list, n_corner_chain);
    $display("SGL commands %0d, three or more segments %0d, segments across 4 KiB %0d", n_sgl_cmds,
             n_sgl_chained, n_sgl_cross);
    $display("SGL small data blocks %0d, zero-length accepted %0d, backward requests %0d",
             n_sgl_small, n_sgl_zero_ok, n_sgl_backward);
    $display("SGL bit bucket segments %0d, right after a last segment descriptor %0d",
             n_sgl_bucket_segs, n_sgl_bucket_last);
    $display("SGL faults: type %0d, segment %0d, count %0d, zero length %0d, short %0d",
             n_sgl_err[SF_TYPE], n_sgl_err[SF_SEGMENT], n_sgl_err[SF_COUNT], n_sgl_err[SF_ZERO],
             n_sgl_err[SF_SHORT]);
    $display("SGL faults: bit bucket %0d, host error %0d, address high %0d", n_sgl_err[SF_BUCKET],
             n_sgl_err[SF_HOST], n_sgl_err[SF_HIGH]);
    $display("4 KiB requests: PRP %0.1f cycles each, SGL1 data block %0.1f cycles each",
             real'(rate_cycles[0]) / (2.0 * RATE_COMMANDS),
             real'(rate_cycles[1]) / (2.0 * RATE_COMMANDS));
    if (real'(rate_cycles[0]) / (2.0 * RATE_COMMANDS) > READ_TARGET_CYCLES ||
        (SX_CFG.sgl_enable && real'(rate_cycles[1]) / (2.0 * RATE_COMMANDS) > READ_TARGET_CYCLES)) begin
      $error("segment rate below one 4 KiB request per %0.1f cycles", READ_TARGET_CYCLES);
      errors++;
    end
    if (SX_CFG.sgl_enable) begin
      $display("64 KiB requests on one SGL1 data block: %0d segments in %0d cycles", rate_segments,
               rate_cycles[2]);
      if (rate_segments != 16 * RATE_COMMANDS || real'(rate_cycles[2]) > 1.25 * rate_segments) begin
        $error("SGL data block segments slower than one per cycle");
        errors++;
      end
    end
    $display("requests for returned slots %0d, rebound with the same CID %0d", n_stray,
             n_reuse_kept_cid);
    $display("aborted: SQ deletion %0d, in a drain %0d, cut by a drain %0d, drains %0d",
             n_sgl_err[SF_ABORT_DEL], n_sgl_err[SF_ABORT_DRAIN], n_drain_cut, n_drains);
    $display("list reads checked for their function %0d, segments of other functions in a drain %0d",
             n_user_checked, n_drain_other);
    if (n_user_checked == 0 || (SX_FN > 1 && n_drain_other == 0)) begin
      $error("no list read function checked, or no other function ran through a drain");
      errors++;
    end

    // Each corner must have been reached, or the run proves nothing about it
    if (n_chain_requests == 0 || n_partial_reads == 0 || n_edge_prp1 == 0 || n_err[1] == 0 ||
        n_err[2] == 0 || n_err[3] == 0 || n_err[4] == 0 || n_err[0] == 0 ||
        n_unaligned_list == 0 || n_corner_chain == 0) begin
      $error("a required PRP case was not reached");
      errors++;
    end
    if (SX_CFG.sgl_enable && (n_sgl_chained == 0 || n_sgl_cross == 0 || n_sgl_small == 0 ||
        n_sgl_zero_ok == 0 || n_sgl_backward == 0 || n_sgl_bucket_segs == 0 ||
        n_sgl_bucket_last == 0)) begin
      $error("a required SGL shape was not reached");
      errors++;
    end
    for (int k = 0; k < SF_KINDS; k++) begin
      if (k == SF_ABORT_DEL || k == SF_ABORT_DRAIN || SX_CFG.sgl_enable) begin
        if (n_sgl_err[k] == 0) begin
          $error("SGL or abort answer %0d was not reached", k);
          errors++;
        end
      end
    end
    if (n_stray == 0 || n_reuse_kept_cid == 0) begin
      $error("no request for a returned slot");
      errors++;
    end
    if (n_drain_cut == 0) begin
      $error("no request was cut short by a drain");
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
