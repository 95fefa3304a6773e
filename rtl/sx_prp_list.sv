// PRP walk of one context at a time: PRP1, PRP2 and the entries of chained list pages.
module sx_prp_list
  import sx_pkg::*;
#(
    parameter int unsigned CONTEXTS = 4,
    parameter int unsigned POS_W    = SX_XLEN_W + 1,
    parameter int unsigned IDX_W    = POS_W - 12
) (
    input logic clk,
    input logic rst_n,

    input logic                        load_valid_i,
    input logic [$clog2(CONTEXTS)-1:0] load_ctx_i,
    input logic                        load_keep_i,
    input logic [           IDX_W-1:0] load_nlist_i,

    // S1 operation
    input logic [$clog2(CONTEXTS)-1:0] s1_ctx_i,
    input logic [           POS_W-1:0] s1_pos_i,
    input logic [       SX_XLEN_W-1:0] s1_left_i,

    // S2 list lookup
    input  logic [$clog2(CONTEXTS)-1:0] s2_ctx_i,
    output logic                        s2_lookup_o,
    output logic [      SX_HADDR_W-7:0] s2_tag_o,
    output logic [                 2:0] s2_index_o,
    output logic [                 2:0] s2_rd_last_o,
    output logic                        s2_next_o,      // next line wanted
    output logic [                 2:0] s2_next_last_o,

    // S4 result
    input  logic                           s4_walk_i,
    input  logic    [$clog2(CONTEXTS)-1:0] s4_ctx_i,
    input  logic    [       SX_DPTR_W-1:0] s4_dptr_i,
    input  logic                           s4_hit_i,
    input  logic                           s4_bad_i,
    input  logic    [                63:0] s4_entry_i,
    output logic                           s4_push_o,
    output sx_seg_t                        s4_seg_o
);

  localparam int unsigned CTX_W = $clog2(CONTEXTS);
  localparam int unsigned PAGE_W = SX_HADDR_W - 12;
  localparam int unsigned ENT_W = IDX_W + 2;  // list entry numbers, room for a chain step
  localparam logic [8:0] LAST_SLOT = 9'd511;
  localparam logic [12:0] PAGE_BYTES = 13'd4096;

  typedef enum logic [2:0] {
    OP_PRP1,
    OP_PRP2,
    OP_RESTART,
    OP_CHAIN,
    OP_ENTRY
  } op_e;

  // LIST PAGE IN USE
  logic use_list_q[CONTEXTS];
  logic [IDX_W-1:0] nlist_q[CONTEXTS];  // list entries of the command
  logic reg_valid_q[CONTEXTS];
  logic [PAGE_W-1:0] reg_page_q[CONTEXTS];
  logic [8:0] reg_s0_q[CONTEXTS];  // slot of its first entry
  logic [ENT_W-1:0] reg_first_q[CONTEXTS];  // list entry held in that slot
  logic [ENT_W-1:0] reg_end_q[CONTEXTS];  // first list entry past this page
  logic [8:0] reg_need_q[CONTEXTS];  // last slot the command needs

  // STAGE S1: PAGE INDEX AND THE ENTRY THAT MAPS IT
  logic [IDX_W-1:0] s1_index;
  logic [12:0] s1_room;
  logic [12:0] s1_seg_len;
  logic s1_last;
  logic [ENT_W-1:0] s1_entry;
  logic [ENT_W-1:0] s1_rel;
  op_e s1_op;
  logic [8:0] s1_slot;

  assign s1_index = s1_pos_i[POS_W-1:12];
  assign s1_room = PAGE_BYTES - {1'b0, s1_pos_i[11:0]};
  assign s1_last = (s1_left_i <= SX_XLEN_W'(s1_room));
  assign s1_seg_len = s1_last ? s1_left_i[12:0] : s1_room;
  assign s1_entry = ENT_W'(s1_index) - 1'b1;
  assign s1_rel = s1_entry - reg_first_q[s1_ctx_i];

  always_comb begin
    s1_slot = reg_s0_q[s1_ctx_i] + s1_rel[8:0];
    if (s1_index == '0) begin
      s1_op = OP_PRP1;
    end else if (!use_list_q[s1_ctx_i]) begin
      s1_op = OP_PRP2;
    end else if (!reg_valid_q[s1_ctx_i] || (s1_entry < reg_first_q[s1_ctx_i])) begin
      s1_op = OP_RESTART;
    end else if (s1_entry >= reg_end_q[s1_ctx_i]) begin
      s1_op   = OP_CHAIN;
      s1_slot = LAST_SLOT;
    end else begin
      s1_op = OP_ENTRY;
    end
  end

  op_e         s2_op_q;
  logic [ 8:0] s2_slot_q;
  logic [11:0] s2_poff_q;
  logic [12:0] s2_seg_len_q;
  logic        s2_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_op_q      <= OP_PRP1;
      s2_slot_q    <= '0;
      s2_poff_q    <= '0;
      s2_seg_len_q <= '0;
      s2_last_q    <= 1'b0;
    end else begin
      s2_op_q      <= s1_op;
      s2_slot_q    <= s1_slot;
      s2_poff_q    <= s1_pos_i[11:0];
      s2_seg_len_q <= s1_seg_len;
      s2_last_q    <= s1_last;
    end
  end

  // STAGE S2: LOOKUP AND READ CLIPPING
  // A read stops at the line end, the list-page end and the last slot needed.
  logic [8:0] s2_need;
  logic [8:0] s2_line_end;
  logic [5:0] s2_next_line;
  logic [8:0] s2_next_first;
  logic [8:0] s2_next_end;

  assign s2_need = reg_need_q[s2_ctx_i];
  assign s2_line_end = {s2_slot_q[8:3], 3'b111};
  assign s2_next_line = s2_slot_q[8:3] + 1'b1;
  assign s2_next_first = {s2_next_line, 3'b000};
  assign s2_next_end = {s2_next_line, 3'b111};

  assign s2_lookup_o = (s2_op_q == OP_ENTRY) || (s2_op_q == OP_CHAIN);
  assign s2_tag_o = {reg_page_q[s2_ctx_i], s2_slot_q[8:3]};
  assign s2_index_o = s2_slot_q[2:0];
  assign s2_rd_last_o = (s2_line_end < s2_need) ? 3'b111 : s2_need[2:0];
  assign s2_next_o = (s2_op_q == OP_ENTRY) && (s2_slot_q[8:3] != 6'h3f) &&
      (s2_next_first <= s2_need);
  assign s2_next_last_o = (s2_next_end < s2_need) ? 3'b111 : s2_need[2:0];

  op_e         s3_op_q;
  logic [11:0] s3_poff_q;
  logic [12:0] s3_seg_len_q;
  logic        s3_last_q;
  op_e         s4_op_q;
  logic [11:0] s4_poff_q;
  logic [12:0] s4_seg_len_q;
  logic        s4_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_op_q      <= OP_PRP1;
      s3_poff_q    <= '0;
      s3_seg_len_q <= '0;
      s3_last_q    <= 1'b0;
      s4_op_q      <= OP_PRP1;
      s4_poff_q    <= '0;
      s4_seg_len_q <= '0;
      s4_last_q    <= 1'b0;
    end else begin
      s3_op_q      <= s2_op_q;
      s3_poff_q    <= s2_poff_q;
      s3_seg_len_q <= s2_seg_len_q;
      s3_last_q    <= s2_last_q;
      s4_op_q      <= s3_op_q;
      s4_poff_q    <= s3_poff_q;
      s4_seg_len_q <= s3_seg_len_q;
      s4_last_q    <= s3_last_q;
    end
  end

  // STAGE S4: ENTRY CHECKS AND SEGMENT
  logic    [    PAGE_W-1:0] s4_prp1_page;
  logic    [SX_HADDR_W-1:0] s4_prp2;
  logic                     s4_entry_high;
  logic                     s4_entry_offset;
  logic                     s4_prp2_offset;
  logic                     s4_list_offset;
  logic    [     ENT_W-1:0] s4_nlist;
  logic    [     ENT_W-1:0] s4_cap0;
  logic                     s4_chained0;
  logic                     s4_chained;
  logic    [     ENT_W-1:0] s4_reg_end;
  sx_seg_t                  s4_seg;

  assign s4_prp1_page = s4_dptr_i[SX_HADDR_W-3:10];
  assign s4_prp2 = {s4_dptr_i[SX_DPTR_W-1:SX_HADDR_W-2], 2'b00};
  assign s4_entry_high = |s4_entry_i[63:SX_HADDR_W];
  assign s4_entry_offset = |s4_entry_i[11:0];
  assign s4_prp2_offset = |s4_prp2[11:0];
  assign s4_list_offset = s4_prp2[2];
  assign s4_nlist = ENT_W'(nlist_q[s4_ctx_i]);
  assign s4_reg_end = reg_end_q[s4_ctx_i];
  assign s4_cap0 = ENT_W'(10'd512 - {1'b0, s4_prp2[11:3]});
  assign s4_chained0 = (s4_cap0 < s4_nlist);
  assign s4_chained = (s4_reg_end + ENT_W'(512) < s4_nlist);

  always_comb begin
    s4_seg        = '0;
    s4_seg.length = s4_seg_len_q;
    s4_seg.last   = s4_last_q;
    s4_seg.error  = SX_SERR_NONE;
    s4_seg.sc     = SX_SC_SUCCESS;
    s4_push_o     = 1'b0;

    case (s4_op_q)
      OP_PRP1: begin
        s4_push_o   = 1'b1;
        s4_seg.addr = {s4_prp1_page, s4_poff_q};
      end
      OP_PRP2: begin
        s4_push_o   = 1'b1;
        s4_seg.addr = {s4_prp2[SX_HADDR_W-1:12], s4_poff_q};
        if (s4_prp2_offset) begin
          s4_seg.error = SX_SERR_PRP_OFFSET;
          s4_seg.sc = SX_SC_PRP_OFFSET_INVALID;
        end
      end
      OP_RESTART: begin
        if (s4_list_offset) begin
          s4_push_o = 1'b1;
          s4_seg.error = SX_SERR_PRP_OFFSET;
          s4_seg.sc = SX_SC_PRP_OFFSET_INVALID;
        end
      end
      default: begin
        if (s4_hit_i) begin
          s4_seg.addr = {s4_entry_i[SX_HADDR_W-1:12], s4_poff_q};
          s4_push_o   = (s4_op_q == OP_ENTRY);
          if (s4_bad_i) begin
            s4_push_o = 1'b1;
            s4_seg.error = SX_SERR_DATA;
            s4_seg.sc = SX_SC_DATA_XFER_ERROR;
          end else if (s4_entry_high) begin
            s4_push_o = 1'b1;
            s4_seg.error = SX_SERR_CODE;
            s4_seg.sc = SX_SC_INVALID_FIELD;
          end else if (s4_entry_offset) begin
            s4_push_o = 1'b1;
            s4_seg.error = SX_SERR_PRP_OFFSET;
            s4_seg.sc = SX_SC_PRP_OFFSET_INVALID;
          end
        end
      end
    endcase

    if (s4_seg.error != SX_SERR_NONE) begin
      s4_seg.addr   = '0;
      s4_seg.length = '0;
      s4_seg.last   = 1'b1;
    end
    s4_seg_o = s4_seg;
  end

  // LIST PAGE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        use_list_q[c]  <= 1'b0;
        nlist_q[c]     <= '0;
        reg_valid_q[c] <= 1'b0;
        reg_page_q[c]  <= '0;
        reg_s0_q[c]    <= '0;
        reg_first_q[c] <= '0;
        reg_end_q[c]   <= '0;
        reg_need_q[c]  <= '0;
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (load_valid_i && (load_ctx_i == CTX_W'(c))) begin
          use_list_q[c] <= (load_nlist_i >= IDX_W'(2));
          nlist_q[c]    <= load_nlist_i;
          if (!load_keep_i) begin
            reg_valid_q[c] <= 1'b0;
          end
        end

        if (s4_walk_i && (s4_ctx_i == CTX_W'(c))) begin
          if ((s4_op_q == OP_RESTART) && !s4_list_offset) begin
            reg_valid_q[c] <= 1'b1;
            reg_page_q[c]  <= s4_prp2[SX_HADDR_W-1:12];
            reg_s0_q[c]    <= s4_prp2[11:3];
            reg_first_q[c] <= '0;
            reg_end_q[c]   <= s4_chained0 ? s4_cap0 - 1'b1 : s4_nlist;
            reg_need_q[c]  <= s4_chained0 ? LAST_SLOT : s4_prp2[11:3] + s4_nlist[8:0] - 1'b1;
          end

          if ((s4_op_q == OP_CHAIN) && s4_hit_i && !(s4_push_o && s4_seg.last)) begin
            reg_page_q[c]  <= s4_entry_i[SX_HADDR_W-1:12];
            reg_s0_q[c]    <= '0;
            reg_first_q[c] <= s4_reg_end;
            reg_end_q[c]   <= s4_chained ? s4_reg_end + ENT_W'(511) : s4_nlist;
            reg_need_q[c]  <= s4_chained ? LAST_SLOT : 9'(s4_nlist - s4_reg_end - 1'b1);
          end
        end
      end
    end
  end

  logic unused_bits;
  assign unused_bits = ^{s1_rel[ENT_W-1:9], s4_dptr_i[9:0]};

endmodule
