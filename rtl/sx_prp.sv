// PRP walker that turns a byte range of a command into host page segments.
module sx_prp
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic       clk,
    input logic       rst_n,
    input sx_ctl_t    ctl_i,
    input sx_fw_cfg_t fw_cfg_i,

    input  logic        seg_req_valid_i,
    output logic        seg_req_ready_o,
    input  sx_seg_req_t seg_req_i,

    input logic                 slot_free_valid_i,
    input logic [SX_SLOT_W-1:0] slot_free_i,

    output logic    seg_valid_o,
    input  logic    seg_ready_i,
    output sx_seg_t seg_o,

    output logic                          tbl_req_valid_o,
    input  logic                          tbl_req_ready_i,
    output logic          [SX_SLOT_W-1:0] tbl_req_slot_o,
    input  logic                          tbl_rsp_valid_i,
    input  sx_cmd_entry_t                 tbl_rsp_i,

    output logic        ar_valid_o,
    input  logic        ar_ready_i,
    output sx_host_ax_t ar_o,
    input  logic        r_valid_i,
    input  sx_host_r_t  r_i,

    output logic idle_o
);

  localparam int unsigned CONTEXTS = 4;
  localparam int unsigned CTX_W = $clog2(CONTEXTS);
  localparam int unsigned PAGE_W = SX_HADDR_W - 12;
  localparam int unsigned POS_W = SX_XLEN_W + 1;  // PRP1 offset plus byte offset
  localparam int unsigned IDX_W = POS_W - 12;  // page index
  localparam int unsigned ENT_W = IDX_W + 2;  // list entry numbers, room for a chain step
  localparam int unsigned LINES = 2;  // prefetch lines per context
  localparam int unsigned LINE_ENTRIES = 8;
  localparam int unsigned BUF_DEPTH = CONTEXTS * LINES * LINE_ENTRIES;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int unsigned LANES = CFG.axi_data_width / 64;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned TAG_W = PAGE_W + 6;  // list page and line within it
  localparam int unsigned SEG_DEPTH = 8;
  localparam int unsigned SEG_COUNT_W = $clog2(SEG_DEPTH + 1);
  localparam int unsigned PIPE_OPS = 5;  // ops that may still push a segment
  localparam logic [8:0] LAST_SLOT = 9'd511;
  localparam logic [2:0] SIZE_QWORD = 3'd3;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [12:0] PAGE_BYTES = 13'd4096;

  typedef enum logic [1:0] {
    PH_IDLE,
    PH_TABLE,
    PH_WALK
  } phase_e;

  typedef enum logic [2:0] {
    OP_ERROR,
    OP_PRP1,
    OP_PRP2,
    OP_RESTART,
    OP_CHAIN,
    OP_ENTRY
  } op_e;

  // CONTEXT STATE
  phase_e phase_q[CONTEXTS];
  logic [3:0] xid_q[CONTEXTS];
  logic [SX_DPTR_W-1:0] dptr_q[CONTEXTS];
  logic use_list_q[CONTEXTS];
  logic [IDX_W-1:0] nlist_q[CONTEXTS];  // list entries of the command
  logic [POS_W-1:0] pos_q[CONTEXTS];
  logic [SX_XLEN_W-1:0] left_q[CONTEXTS];
  sx_slot_err_e err_q[CONTEXTS];
  logic [7:0] err_sc_q[CONTEXTS];
  logic op_busy_q[CONTEXTS];

  // List page in use
  logic reg_valid_q[CONTEXTS];
  logic [PAGE_W-1:0] reg_page_q[CONTEXTS];
  logic [8:0] reg_s0_q[CONTEXTS];  // slot of its first entry
  logic [ENT_W-1:0] reg_first_q[CONTEXTS];  // list entry held in that slot
  logic [ENT_W-1:0] reg_end_q[CONTEXTS];  // first list entry past this page
  logic [8:0] reg_need_q[CONTEXTS];  // last slot the command needs

  // Prefetch lines
  logic [TAG_W-1:0] line_tag_q[CONTEXTS][LINES];
  logic [LINE_ENTRIES-1:0] line_valid_q[CONTEXTS][LINES];
  logic [LINE_ENTRIES-1:0] line_bad_q[CONTEXTS][LINES];
  logic mru_q[CONTEXTS];

  // List read in flight
  logic rd_busy_q[CONTEXTS];
  logic rd_line_q[CONTEXTS];
  logic [2:0] rd_index_q[CONTEXTS];
  logic rd_drop_q[CONTEXTS];
  logic wait_q[CONTEXTS];


  // REQUEST INTAKE
  logic [CONTEXTS-1:0] ctx_free;
  logic [CONTEXTS-1:0] alloc;
  logic req_accept;
  logic load_valid;
  logic [CTX_W-1:0] load_ctx;
  logic [3:0] load_xid;
  logic [SX_DPTR_W-1:0] load_dptr;
  logic load_keep;
  logic [IDX_W-1:0] load_nlist;
  logic [POS_W-1:0] load_pos;
  logic [SX_XLEN_W-1:0] load_left;
  sx_slot_err_e load_err;
  logic [7:0] load_sc;
  logic load_busy;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_free[c] = (phase_q[c] == PH_IDLE);
    end
  end

  sx_prp_load #(
      .CFG     (CFG),
      .CONTEXTS(CONTEXTS),
      .POS_W   (POS_W),
      .IDX_W   (IDX_W)
  ) u_load (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_i            (ctl_i),
      .fw_cfg_i         (fw_cfg_i),
      .seg_req_valid_i  (seg_req_valid_i),
      .seg_req_ready_o  (seg_req_ready_o),
      .seg_req_i        (seg_req_i),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_i      (slot_free_i),
      .ctx_free_i       (ctx_free),
      .alloc_o          (alloc),
      .accept_o         (req_accept),
      .tbl_req_valid_o  (tbl_req_valid_o),
      .tbl_req_ready_i  (tbl_req_ready_i),
      .tbl_req_slot_o   (tbl_req_slot_o),
      .tbl_rsp_valid_i  (tbl_rsp_valid_i),
      .tbl_rsp_i        (tbl_rsp_i),
      .load_valid_o     (load_valid),
      .load_ctx_o       (load_ctx),
      .load_xid_o       (load_xid),
      .load_dptr_o      (load_dptr),
      .load_keep_o      (load_keep),
      .load_nlist_o     (load_nlist),
      .load_pos_o       (load_pos),
      .load_left_o      (load_left),
      .load_err_o       (load_err),
      .load_sc_o        (load_sc),
      .busy_o           (load_busy)
  );

  // WALK ISSUE
  logic [   CONTEXTS-1:0] walk_ready;
  logic [   CONTEXTS-1:0] unused_walk_gnt;
  logic [      CTX_W-1:0] issue_ctx;
  logic                   issue;
  logic [SEG_COUNT_W-1:0] seg_count;
  logic                   seg_room;

  assign seg_room = (32'(seg_count) + PIPE_OPS <= SEG_DEPTH);

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      walk_ready[c] = (phase_q[c] == PH_WALK) && !op_busy_q[c] && !(wait_q[c] && rd_busy_q[c]) &&
          seg_room;
    end
  end

  sx_rr_arb #(
      .N(CONTEXTS)
  ) u_walk_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (walk_ready),
      .advance_i  (issue),
      .gnt_o      (unused_walk_gnt),
      .gnt_idx_o  (issue_ctx),
      .gnt_valid_o(issue)
  );

  logic             s1_valid_q;
  logic [CTX_W-1:0] s1_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_ctx_q   <= '0;
    end else begin
      s1_valid_q <= issue;
      s1_ctx_q   <= issue_ctx;
    end
  end

  // Stage S1: page index and the PRP entry that maps it
  logic [    POS_W-1:0] s1_pos;
  logic [    IDX_W-1:0] s1_index;
  logic [         12:0] s1_room;
  logic [SX_XLEN_W-1:0] s1_left;
  logic [         12:0] s1_seg_len;
  logic                 s1_last;
  logic [    ENT_W-1:0] s1_entry;
  logic [    ENT_W-1:0] s1_rel;
  op_e                  s1_op;
  logic [          8:0] s1_slot;

  assign s1_pos = pos_q[s1_ctx_q];
  assign s1_index = s1_pos[POS_W-1:12];
  assign s1_room = PAGE_BYTES - {1'b0, s1_pos[11:0]};
  assign s1_left = left_q[s1_ctx_q];
  assign s1_last = (s1_left <= SX_XLEN_W'(s1_room));
  assign s1_seg_len = s1_last ? s1_left[12:0] : s1_room;
  assign s1_entry = ENT_W'(s1_index) - 1'b1;
  assign s1_rel = s1_entry - reg_first_q[s1_ctx_q];

  always_comb begin
    s1_slot = reg_s0_q[s1_ctx_q] + s1_rel[8:0];
    if (err_q[s1_ctx_q] != SX_SERR_NONE) begin
      s1_op = OP_ERROR;
    end else if (s1_index == '0) begin
      s1_op = OP_PRP1;
    end else if (!use_list_q[s1_ctx_q]) begin
      s1_op = OP_PRP2;
    end else if (!reg_valid_q[s1_ctx_q] || (s1_entry < reg_first_q[s1_ctx_q])) begin
      s1_op = OP_RESTART;
    end else if (s1_entry >= reg_end_q[s1_ctx_q]) begin
      s1_op   = OP_CHAIN;
      s1_slot = LAST_SLOT;
    end else begin
      s1_op = OP_ENTRY;
    end
  end

  logic             s2_valid_q;
  logic [CTX_W-1:0] s2_ctx_q;
  op_e              s2_op_q;
  logic [      8:0] s2_slot_q;
  logic [     11:0] s2_poff_q;
  logic [     12:0] s2_seg_len_q;
  logic             s2_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q   <= 1'b0;
      s2_ctx_q     <= '0;
      s2_op_q      <= OP_ERROR;
      s2_slot_q    <= '0;
      s2_poff_q    <= '0;
      s2_seg_len_q <= '0;
      s2_last_q    <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_ctx_q     <= s1_ctx_q;
        s2_op_q      <= s1_op;
        s2_slot_q    <= s1_slot;
        s2_poff_q    <= s1_pos[11:0];
        s2_seg_len_q <= s1_seg_len;
        s2_last_q    <= s1_last;
      end
    end
  end

  // Stage S2: prefetch line lookup, buffer read and list read planning
  logic [     TAG_W-1:0] s2_tag;
  logic [     TAG_W-1:0] s2_next_tag;
  logic [     LINES-1:0] s2_tag_eq;
  logic [     LINES-1:0] s2_hit_line;
  logic                  s2_list_op;
  logic                  s2_hit;
  logic                  s2_line;
  logic                  s2_bad;
  logic [           8:0] s2_need;
  logic [           8:0] s2_line_end;
  logic [           5:0] s2_next_line;
  logic [           8:0] s2_next_first;
  logic [           8:0] s2_next_end;
  logic                  s2_next_present;
  logic                  s2_prefetch;
  logic                  s2_miss_read;
  logic                  s2_wait;
  logic                  s2_rd_line;
  logic [           8:0] s2_rd_first;
  logic [           8:0] s2_rd_last;
  logic                  s2_rd_keep;
  logic                  s2_ram_re;
  logic [BUF_ADDR_W-1:0] s2_ram_raddr;

  assign s2_list_op = (s2_op_q == OP_ENTRY) || (s2_op_q == OP_CHAIN);
  assign s2_tag = {reg_page_q[s2_ctx_q], s2_slot_q[8:3]};
  assign s2_need = reg_need_q[s2_ctx_q];
  assign s2_line_end = {s2_slot_q[8:3], 3'b111};
  assign s2_next_line = s2_slot_q[8:3] + 1'b1;
  assign s2_next_first = {s2_next_line, 3'b000};
  assign s2_next_end = {s2_next_line, 3'b111};
  assign s2_next_tag = {reg_page_q[s2_ctx_q], s2_next_line};

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      s2_tag_eq[l]   = (line_tag_q[s2_ctx_q][l] == s2_tag);
      s2_hit_line[l] = s2_tag_eq[l] && line_valid_q[s2_ctx_q][l][s2_slot_q[2:0]];
    end
  end

  assign s2_hit = s2_list_op && (|s2_hit_line);
  assign s2_line = s2_hit_line[1];
  assign s2_bad = line_bad_q[s2_ctx_q][s2_line][s2_slot_q[2:0]];
  assign s2_ram_re = s2_valid_q && s2_hit;
  assign s2_ram_raddr = {s2_ctx_q, s2_line, s2_slot_q[2:0]};

  assign s2_next_present = (line_tag_q[s2_ctx_q][!s2_line] == s2_next_tag) &&
      line_valid_q[s2_ctx_q][!s2_line][0];
  assign s2_prefetch = s2_hit && (s2_op_q == OP_ENTRY) && (s2_slot_q[8:3] != 6'h3f) &&
      (s2_next_first <= s2_need) && !s2_next_present && !rd_busy_q[s2_ctx_q];
  assign s2_miss_read = s2_list_op && !s2_hit && !rd_busy_q[s2_ctx_q];
  assign s2_wait = s2_list_op && !s2_hit && rd_busy_q[s2_ctx_q];

  // Clip each read at the line end, the page end and the last slot needed
  always_comb begin
    s2_rd_keep = 1'b0;
    if (s2_prefetch) begin
      s2_rd_line  = !s2_line;
      s2_rd_first = s2_next_first;
      s2_rd_last  = (s2_next_end < s2_need) ? s2_next_end : s2_need;
    end else begin
      s2_rd_line  = s2_tag_eq[0] ? 1'b0 : (s2_tag_eq[1] ? 1'b1 : !mru_q[s2_ctx_q]);
      s2_rd_keep  = |s2_tag_eq;
      s2_rd_first = s2_slot_q;
      s2_rd_last  = (s2_line_end < s2_need) ? s2_line_end : s2_need;
    end
  end

  logic             s3_valid_q;
  logic [CTX_W-1:0] s3_ctx_q;
  op_e              s3_op_q;
  logic [     11:0] s3_poff_q;
  logic [     12:0] s3_seg_len_q;
  logic             s3_last_q;
  logic             s3_hit_q;
  logic             s3_line_q;
  logic             s3_bad_q;
  logic             s3_rd_req_q;
  logic             s3_rd_line_q;
  logic             s3_rd_keep_q;
  logic [      8:0] s3_rd_first_q;
  logic [      8:0] s3_rd_last_q;
  logic             s3_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q    <= 1'b0;
      s3_ctx_q      <= '0;
      s3_op_q       <= OP_ERROR;
      s3_poff_q     <= '0;
      s3_seg_len_q  <= '0;
      s3_last_q     <= 1'b0;
      s3_hit_q      <= 1'b0;
      s3_line_q     <= 1'b0;
      s3_bad_q      <= 1'b0;
      s3_rd_req_q   <= 1'b0;
      s3_rd_line_q  <= 1'b0;
      s3_rd_keep_q  <= 1'b0;
      s3_rd_first_q <= '0;
      s3_rd_last_q  <= '0;
      s3_wait_q     <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_ctx_q      <= s2_ctx_q;
        s3_op_q       <= s2_op_q;
        s3_poff_q     <= s2_poff_q;
        s3_seg_len_q  <= s2_seg_len_q;
        s3_last_q     <= s2_last_q;
        s3_hit_q      <= s2_hit;
        s3_line_q     <= s2_line;
        s3_bad_q      <= s2_bad;
        s3_rd_req_q   <= s2_prefetch || s2_miss_read;
        s3_rd_line_q  <= s2_rd_line;
        s3_rd_keep_q  <= s2_rd_keep && !s2_prefetch;
        s3_rd_first_q <= s2_rd_first;
        s3_rd_last_q  <= s2_rd_last;
        s3_wait_q     <= s2_wait;
      end
    end
  end

  // PREFETCH BUFFER
  logic                  ram_we;
  logic [BUF_ADDR_W-1:0] ram_waddr;
  logic [          63:0] ram_wdata;
  logic [          63:0] ram_rdata;
  logic                  beat;
  logic [     CTX_W-1:0] beat_ctx;
  logic [    LANE_W-1:0] beat_lane;

  assign beat = r_valid_i;
  assign beat_ctx = r_i.id[CTX_W-1:0];
  assign beat_lane = LANE_W'(rd_index_q[beat_ctx]);
  assign ram_we = beat;
  assign ram_waddr = {beat_ctx, rd_line_q[beat_ctx], rd_index_q[beat_ctx]};

  // A read of size 8 places entry n of the line on lane n mod LANES
  if (LANES > 1) begin : g_lane_mux
    assign ram_wdata = r_i.data[64*beat_lane+:64];
  end else begin : g_lane_one
    logic unused_lane;
    assign unused_lane = ^beat_lane;
    assign ram_wdata   = r_i.data[63:0];
  end

  sx_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(BUF_DEPTH)
  ) u_list_buf (
      .clk    (clk),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .wmask_i('1),
      .re_i   (s2_ram_re),
      .raddr_i(s2_ram_raddr),
      .rdata_o(ram_rdata)
  );

  // Stage S3: buffer output registered
  logic             s4_valid_q;
  logic [CTX_W-1:0] s4_ctx_q;
  op_e              s4_op_q;
  logic [     11:0] s4_poff_q;
  logic [     12:0] s4_seg_len_q;
  logic             s4_last_q;
  logic             s4_hit_q;
  logic             s4_line_q;
  logic             s4_bad_q;
  logic             s4_rd_req_q;
  logic             s4_rd_line_q;
  logic             s4_rd_keep_q;
  logic [      8:0] s4_rd_first_q;
  logic [      8:0] s4_rd_last_q;
  logic             s4_wait_q;
  logic [     63:0] s4_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q    <= 1'b0;
      s4_ctx_q      <= '0;
      s4_op_q       <= OP_ERROR;
      s4_poff_q     <= '0;
      s4_seg_len_q  <= '0;
      s4_last_q     <= 1'b0;
      s4_hit_q      <= 1'b0;
      s4_line_q     <= 1'b0;
      s4_bad_q      <= 1'b0;
      s4_rd_req_q   <= 1'b0;
      s4_rd_line_q  <= 1'b0;
      s4_rd_keep_q  <= 1'b0;
      s4_rd_first_q <= '0;
      s4_rd_last_q  <= '0;
      s4_wait_q     <= 1'b0;
      s4_entry_q    <= '0;
    end else begin
      s4_valid_q <= s3_valid_q;
      if (s3_valid_q) begin
        s4_ctx_q      <= s3_ctx_q;
        s4_op_q       <= s3_op_q;
        s4_poff_q     <= s3_poff_q;
        s4_seg_len_q  <= s3_seg_len_q;
        s4_last_q     <= s3_last_q;
        s4_hit_q      <= s3_hit_q;
        s4_line_q     <= s3_line_q;
        s4_bad_q      <= s3_bad_q;
        s4_rd_req_q   <= s3_rd_req_q;
        s4_rd_line_q  <= s3_rd_line_q;
        s4_rd_keep_q  <= s3_rd_keep_q;
        s4_rd_first_q <= s3_rd_first_q;
        s4_rd_last_q  <= s3_rd_last_q;
        s4_wait_q     <= s3_wait_q;
        s4_entry_q    <= ram_rdata;
      end
    end
  end

  // Stage S4: entry checks, segment out and context update
  logic        [    PAGE_W-1:0] s4_prp1_page;
  logic        [SX_HADDR_W-1:0] s4_prp2;
  logic                         s4_entry_high;
  logic                         s4_entry_offset;
  logic                         s4_prp2_offset;
  logic                         s4_list_offset;
  logic        [     ENT_W-1:0] s4_nlist;
  logic        [     ENT_W-1:0] s4_cap0;
  logic                         s4_chained0;
  logic                         s4_chained;
  logic        [     ENT_W-1:0] s4_reg_end;
  sx_seg_t                      s4_seg;
  logic                         s4_push;
  logic                         s4_done;
  logic                         s4_ar_push;
  sx_host_ax_t                  s4_ar;

  assign s4_prp1_page = dptr_q[s4_ctx_q][SX_HADDR_W-3:10];
  assign s4_prp2 = {dptr_q[s4_ctx_q][SX_DPTR_W-1:SX_HADDR_W-2], 2'b00};
  assign s4_entry_high = |s4_entry_q[63:SX_HADDR_W];
  assign s4_entry_offset = |s4_entry_q[11:0];
  assign s4_prp2_offset = |s4_prp2[11:0];
  assign s4_list_offset = s4_prp2[2];
  assign s4_nlist = ENT_W'(nlist_q[s4_ctx_q]);
  assign s4_reg_end = reg_end_q[s4_ctx_q];
  assign s4_cap0 = ENT_W'(10'd512 - {1'b0, s4_prp2[11:3]});
  assign s4_chained0 = (s4_cap0 < s4_nlist);
  assign s4_chained = (s4_reg_end + ENT_W'(512) < s4_nlist);

  always_comb begin
    s4_seg        = '0;
    s4_seg.xid    = xid_q[s4_ctx_q];
    s4_seg.length = s4_seg_len_q;
    s4_seg.last   = s4_last_q;
    s4_seg.error  = SX_SERR_NONE;
    s4_seg.sc     = SX_SC_SUCCESS;
    s4_push       = 1'b0;

    case (s4_op_q)
      OP_ERROR: begin
        s4_push = 1'b1;
        s4_seg.error = err_q[s4_ctx_q];
        s4_seg.sc = err_sc_q[s4_ctx_q];
      end
      OP_PRP1: begin
        s4_push = 1'b1;
        s4_seg.addr = {s4_prp1_page, s4_poff_q};
      end
      OP_PRP2: begin
        s4_push = 1'b1;
        s4_seg.addr = {s4_prp2[SX_HADDR_W-1:12], s4_poff_q};
        if (s4_prp2_offset) begin
          s4_seg.error = SX_SERR_PRP_OFFSET;
          s4_seg.sc = SX_SC_PRP_OFFSET_INVALID;
        end
      end
      OP_RESTART: begin
        if (s4_list_offset) begin
          s4_push = 1'b1;
          s4_seg.error = SX_SERR_PRP_OFFSET;
          s4_seg.sc = SX_SC_PRP_OFFSET_INVALID;
        end
      end
      OP_CHAIN, OP_ENTRY: begin
        if (s4_hit_q) begin
          s4_seg.addr = {s4_entry_q[SX_HADDR_W-1:12], s4_poff_q};
          s4_push = (s4_op_q == OP_ENTRY);
          if (s4_bad_q) begin
            s4_push = 1'b1;
            s4_seg.error = SX_SERR_DATA;
            s4_seg.sc = SX_SC_DATA_XFER_ERROR;
          end else if (s4_entry_high) begin
            s4_push = 1'b1;
            s4_seg.error = SX_SERR_SGL;
            s4_seg.sc = SX_SC_INVALID_FIELD;
          end else if (s4_entry_offset) begin
            s4_push = 1'b1;
            s4_seg.error = SX_SERR_PRP_OFFSET;
            s4_seg.sc = SX_SC_PRP_OFFSET_INVALID;
          end
        end
      end
      default: ;
    endcase

    if (s4_seg.error != SX_SERR_NONE) begin
      s4_seg.addr   = '0;
      s4_seg.length = '0;
      s4_seg.last   = 1'b1;
    end
    s4_push = s4_valid_q && s4_push;
    s4_done = s4_push && s4_seg.last;
  end

  assign s4_ar_push = s4_valid_q && s4_rd_req_q && !s4_done;

  always_comb begin
    s4_ar       = '0;
    s4_ar.id    = SX_ID_LIST | SX_HOST_ID_W'(s4_ctx_q);
    s4_ar.addr  = SX_HOST_ADDR_W'({reg_page_q[s4_ctx_q], s4_rd_first_q, 3'b000});
    s4_ar.len   = 8'(s4_rd_last_q - s4_rd_first_q);
    s4_ar.size  = SIZE_QWORD;
    s4_ar.burst = BURST_INCR;
  end

  // CONTEXT UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        phase_q[c]     <= PH_IDLE;
        xid_q[c]       <= '0;
        dptr_q[c]      <= '0;
        use_list_q[c]  <= 1'b0;
        nlist_q[c]     <= '0;
        pos_q[c]       <= '0;
        left_q[c]      <= '0;
        err_q[c]       <= SX_SERR_NONE;
        err_sc_q[c]    <= '0;
        op_busy_q[c]   <= 1'b0;
        reg_valid_q[c] <= 1'b0;
        reg_page_q[c]  <= '0;
        reg_s0_q[c]    <= '0;
        reg_first_q[c] <= '0;
        reg_end_q[c]   <= '0;
        reg_need_q[c]  <= '0;
        mru_q[c]       <= 1'b0;
        rd_busy_q[c]   <= 1'b0;
        rd_line_q[c]   <= 1'b0;
        rd_index_q[c]  <= '0;
        rd_drop_q[c]   <= 1'b0;
        wait_q[c]      <= 1'b0;
        for (int l = 0; l < LINES; l++) begin
          line_tag_q[c][l]   <= '0;
          line_valid_q[c][l] <= '0;
          line_bad_q[c][l]   <= '0;
        end
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        // New request
        if (req_accept && alloc[c]) begin
          phase_q[c] <= PH_TABLE;
        end

        // List beats
        if (beat && (beat_ctx == CTX_W'(c))) begin
          rd_index_q[c] <= rd_index_q[c] + 1'b1;
          wait_q[c] <= 1'b0;
          if (!rd_drop_q[c]) begin
            line_valid_q[c][rd_line_q[c]][rd_index_q[c]] <= 1'b1;
            line_bad_q[c][rd_line_q[c]][rd_index_q[c]]   <= (r_i.resp != 2'b00);
          end
          if (r_i.last) begin
            rd_busy_q[c] <= 1'b0;
          end
        end

        // Table word in
        if (load_valid && (load_ctx == CTX_W'(c))) begin
          phase_q[c]    <= PH_WALK;
          xid_q[c]      <= load_xid;
          dptr_q[c]     <= load_dptr;
          use_list_q[c] <= (load_nlist >= IDX_W'(2));
          nlist_q[c]    <= load_nlist;
          pos_q[c]      <= load_pos;
          left_q[c]     <= load_left;
          err_q[c]      <= load_err;
          err_sc_q[c]   <= load_sc;
          if (!load_keep) begin
            reg_valid_q[c] <= 1'b0;
            rd_drop_q[c]   <= rd_busy_q[c];
            for (int l = 0; l < LINES; l++) begin
              line_valid_q[c][l] <= '0;
            end
          end
        end

        // Walk issue
        if (issue && (issue_ctx == CTX_W'(c))) begin
          op_busy_q[c] <= 1'b1;
        end

        // Walk writeback
        if (s4_valid_q && (s4_ctx_q == CTX_W'(c))) begin
          op_busy_q[c] <= 1'b0;
          if (s4_done) begin
            phase_q[c] <= PH_IDLE;
          end

          if (s4_push && (s4_seg.error == SX_SERR_NONE)) begin
            pos_q[c]  <= pos_q[c] + POS_W'(s4_seg_len_q);
            left_q[c] <= left_q[c] - SX_XLEN_W'(s4_seg_len_q);
          end

          if (s4_hit_q) begin
            mru_q[c] <= s4_line_q;
          end

          if ((s4_op_q == OP_RESTART) && !s4_list_offset) begin
            reg_valid_q[c] <= 1'b1;
            reg_page_q[c]  <= s4_prp2[SX_HADDR_W-1:12];
            reg_s0_q[c]    <= s4_prp2[11:3];
            reg_first_q[c] <= '0;
            reg_end_q[c]   <= s4_chained0 ? s4_cap0 - 1'b1 : s4_nlist;
            reg_need_q[c]  <= s4_chained0 ? LAST_SLOT : s4_prp2[11:3] + s4_nlist[8:0] - 1'b1;
          end

          if ((s4_op_q == OP_CHAIN) && s4_hit_q && !s4_done) begin
            reg_page_q[c]  <= s4_entry_q[SX_HADDR_W-1:12];
            reg_s0_q[c]    <= '0;
            reg_first_q[c] <= s4_reg_end;
            reg_end_q[c]   <= s4_chained ? s4_reg_end + ENT_W'(511) : s4_nlist;
            reg_need_q[c]  <= s4_chained ? LAST_SLOT : 9'(s4_nlist - s4_reg_end - 1'b1);
          end

          if (s4_ar_push) begin
            rd_busy_q[c]                <= 1'b1;
            rd_line_q[c]                <= s4_rd_line_q;
            rd_index_q[c]               <= s4_rd_first_q[2:0];
            rd_drop_q[c]                <= 1'b0;
            wait_q[c]                   <= 1'b0;
            line_tag_q[c][s4_rd_line_q] <= {reg_page_q[c], s4_rd_first_q[8:3]};
            if (!s4_rd_keep_q) begin
              line_valid_q[c][s4_rd_line_q] <= '0;
            end
          end

          // A beat in this cycle means the read is still moving
          if (s4_wait_q && !(beat && (beat_ctx == CTX_W'(c)))) begin
            wait_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  // LIST READS
  logic           unused_ar_ready;
  logic [CTX_W:0] ar_count;

  sx_fifo #(
      .T    (sx_host_ax_t),
      .DEPTH(CONTEXTS)
  ) u_ar_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (s4_ar_push),
      .in_ready_o (unused_ar_ready),
      .in_data_i  (s4_ar),
      .out_valid_o(ar_valid_o),
      .out_ready_i(ar_ready_i),
      .out_data_o (ar_o),
      .count_o    (ar_count)
  );

  // SEGMENTS OUT
  logic unused_seg_ready;

  sx_fifo #(
      .T    (sx_seg_t),
      .DEPTH(SEG_DEPTH)
  ) u_seg_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (s4_push),
      .in_ready_o (unused_seg_ready),
      .in_data_i  (s4_seg),
      .out_valid_o(seg_valid_o),
      .out_ready_i(seg_ready_i),
      .out_data_o (seg_o),
      .count_o    (seg_count)
  );

  // IDLE
  always_comb begin
    idle_o = !load_busy && !s1_valid_q && !s2_valid_q && !s3_valid_q &&
        !s4_valid_q && (ar_count == '0) && (seg_count == '0);
    for (int c = 0; c < CONTEXTS; c++) begin
      idle_o = idle_o && (phase_q[c] == PH_IDLE) && !rd_busy_q[c];
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{r_i.id, s1_rel[ENT_W-1:9]};

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [15:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      if (seg_valid_o && seg_ready_i && seg_o.last) begin
        open_q[seg_o.xid] <= 1'b0;
      end
      if (req_accept) begin
        open_q[seg_req_i.xid] <= 1'b1;
      end
    end
  end

  a_req_xid_free :
  assert property (@(posedge clk) disable iff (!rst_n) req_accept |-> !open_q[seg_req_i.xid]);

  a_seg_for_open_request :
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid_o |-> open_q[seg_o.xid]);

  a_seg_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid_o && (seg_o.error == SX_SERR_NONE) |->
      (seg_o.length != '0) && ({1'b0, seg_o.addr[11:0]} + seg_o.length <= PAGE_BYTES));

  a_error_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid_o && (seg_o.error != SX_SERR_NONE) |-> seg_o.last);

  a_list_read_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid_o |-> ({1'b0, ar_o.addr[11:0]} + {2'b00, ar_o.len, 3'b000} + 13'd8 <= PAGE_BYTES));

  a_list_read_in_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid_o |-> (9'(ar_o.addr[5:3]) + 9'(ar_o.len) < 9'(LINE_ENTRIES)));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

  a_ar_room :
  assert property (@(posedge clk) disable iff (!rst_n) s4_ar_push |-> unused_ar_ready);

  a_seg_room :
  assert property (@(posedge clk) disable iff (!rst_n) s4_push |-> unused_seg_ready);

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat |-> rd_busy_q[beat_ctx] && (r_i.id[SX_HOST_ID_W-1:CTX_W] == SX_ID_LIST[SX_HOST_ID_W-1:CTX_W]));

  a_one_op_per_context :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !op_busy_q[issue_ctx]);
`endif

endmodule
