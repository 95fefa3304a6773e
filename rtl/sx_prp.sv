// PRP and SGL walker that turns a byte range of a command into host segments.
module sx_prp
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic       clk,
    input logic       rst_n,
    input sx_ctl_t    ctl_i,
    input sx_fw_cfg_t fw_cfg_i,
    input sx_sq_del_t sq_del_i,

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

    output logic del_busy_o,  // a list read of the SQ being deleted is out
    output logic idle_o
);

  // Three contexts on the client and two on boot carry every rate target. The
  // client keeps a third for SGL segment reads, which wait on the host.
  localparam int unsigned CONTEXTS = CFG.walker_contexts;
  localparam int unsigned CTX_W = $clog2(CONTEXTS);
  localparam int unsigned POS_W = SX_XLEN_W + 1;  // PRP1 offset plus byte offset
  localparam int unsigned IDX_W = POS_W - 12;  // page index
  localparam int unsigned TAG_W = SX_HADDR_W - 6;  // host address of a 64-byte line
  localparam int unsigned SEG_DEPTH = 32;  // fills two 32-row register files
  localparam int unsigned SEG_COUNT_W = $clog2(SEG_DEPTH + 1);
  localparam int unsigned PIPE_OPS = 5;  // ops that may still push a segment
  localparam int unsigned WORD_W = CFG.sgl_enable ? 128 : 64;  // list buffer word
  localparam logic [12:0] PAGE_BYTES = 13'd4096;

  typedef enum logic [1:0] {
    KIND_WALK,
    KIND_ERROR,
    KIND_ABORT
  } kind_e;

  typedef enum logic [1:0] {
    PH_IDLE,
    PH_TABLE,
    PH_WALK
  } phase_e;

  // CONTEXT STATE
  phase_e phase_q[CONTEXTS];
  logic [3:0] xid_q[CONTEXTS];
  logic [SX_DPTR_W-1:0] dptr_q[CONTEXTS];
  logic sgl_q[CONTEXTS];
  logic [POS_W-1:0] pos_q[CONTEXTS];
  logic [SX_XLEN_W-1:0] left_q[CONTEXTS];
  sx_slot_err_e err_q[CONTEXTS];
  logic [7:0] err_sc_q[CONTEXTS];
  logic abort_q[CONTEXTS];
  logic op_busy_q[CONTEXTS];
  logic [SX_FN_W-1:0] fn_q[CONTEXTS];  // function of the command

  // Drains are per function. A context whose command belongs to a draining
  // function answers aborted without walking.
  logic [SX_FN-1:0] drain;
  assign drain = ctl_i.drain;

  // REQUEST INTAKE
  logic [CONTEXTS-1:0] ctx_free;
  logic [CONTEXTS-1:0] alloc;
  logic req_accept;
  logic load_valid;
  logic [CTX_W-1:0] load_ctx;
  logic load_keep;
  logic load_sgl;
  logic load_from_host;
  logic load_abort;
  logic [SX_QID_W-1:0] load_sqid;
  logic [SX_FN_W-1:0] load_fn;
  logic [IDX_W-1:0] load_nlist;
  logic [POS_W-1:0] load_pos;
  sx_slot_err_e load_err;
  logic [7:0] load_sc;
  logic load_busy;
  logic [CTX_W-1:0] rsp_ctx;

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
      .sq_del_i         (sq_del_i),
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
      .load_keep_o      (load_keep),
      .load_sgl_o       (load_sgl),
      .load_from_host_o (load_from_host),
      .load_abort_o     (load_abort),
      .load_sqid_o      (load_sqid),
      .load_fn_o        (load_fn),
      .load_nlist_o     (load_nlist),
      .load_pos_o       (load_pos),
      .load_err_o       (load_err),
      .load_sc_o        (load_sc),
      .rsp_ctx_o        (rsp_ctx),
      .rsp_kept_dptr_i  (dptr_q[rsp_ctx]),
      .t2_offset_i      (SX_XOFF_W'(pos_q[load_ctx])),
      .t2_length_i      (left_q[load_ctx]),
      .busy_o           (load_busy)
  );

  // WALK ISSUE
  logic [   CONTEXTS-1:0] walk_ready;
  logic [   CONTEXTS-1:0] blocked;
  logic [   CONTEXTS-1:0] rd_busy;
  logic [   CONTEXTS-1:0] unused_walk_gnt;
  logic [      CTX_W-1:0] issue_ctx;
  logic                   issue;
  logic [SEG_COUNT_W-1:0] seg_count;
  logic                   seg_room;

  assign seg_room = (32'(seg_count) + PIPE_OPS <= SEG_DEPTH);

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      walk_ready[c] = (phase_q[c] == PH_WALK) && !op_busy_q[c] && !blocked[c] && seg_room;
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

  // PIPELINE CONTROL
  // Walk state of the context lives in sx_prp_list or sx_prp_sgl. An abort or
  // a load error answers without a walk.
  logic              s1_valid_q;
  logic  [CTX_W-1:0] s1_ctx_q;
  kind_e             s1_kind;
  logic              s2_valid_q;
  logic  [CTX_W-1:0] s2_ctx_q;
  kind_e             s2_kind_q;
  logic              s2_sgl_q;
  logic              s3_valid_q;
  logic  [CTX_W-1:0] s3_ctx_q;
  kind_e             s3_kind_q;
  logic              s3_sgl_q;
  logic              s4_valid_q;
  logic  [CTX_W-1:0] s4_ctx_q;
  kind_e             s4_kind_q;
  logic              s4_sgl_q;

  always_comb begin
    if (abort_q[s1_ctx_q] || drain[fn_q[s1_ctx_q]]) begin
      s1_kind = KIND_ABORT;
    end else if (err_q[s1_ctx_q] != SX_SERR_NONE) begin
      s1_kind = KIND_ERROR;
    end else begin
      s1_kind = KIND_WALK;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_ctx_q   <= '0;
      s2_valid_q <= 1'b0;
      s2_ctx_q   <= '0;
      s2_kind_q  <= KIND_WALK;
      s2_sgl_q   <= 1'b0;
      s3_valid_q <= 1'b0;
      s3_ctx_q   <= '0;
      s3_kind_q  <= KIND_WALK;
      s3_sgl_q   <= 1'b0;
      s4_valid_q <= 1'b0;
      s4_ctx_q   <= '0;
      s4_kind_q  <= KIND_WALK;
      s4_sgl_q   <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s1_ctx_q   <= issue_ctx;
      s2_valid_q <= s1_valid_q;
      s2_ctx_q   <= s1_ctx_q;
      s2_kind_q  <= s1_kind;
      s2_sgl_q   <= sgl_q[s1_ctx_q];
      s3_valid_q <= s2_valid_q;
      s3_ctx_q   <= s2_ctx_q;
      s3_kind_q  <= s2_kind_q;
      s3_sgl_q   <= s2_sgl_q;
      s4_valid_q <= s3_valid_q;
      s4_ctx_q   <= s3_ctx_q;
      s4_kind_q  <= s3_kind_q;
      s4_sgl_q   <= s3_sgl_q;
    end
  end

  // S4 results
  sx_seg_t                 s4_seg;
  logic                    s4_push;
  logic                    s4_done;
  logic    [SX_XLEN_W-1:0] s4_len;  // may span pages on an SGL data block
  logic                    s4_hit;
  logic                    s4_bad;
  logic    [         63:0] s4_entry;
  logic    [   WORD_W-1:0] s4_word;

  // PRP WALK
  logic                    prp_lookup;
  logic    [    TAG_W-1:0] prp_tag;
  logic    [          2:0] prp_index;
  logic    [          2:0] prp_rd_last;
  logic                    prp_next;
  logic    [          2:0] prp_next_last;
  logic                    prp_push;
  sx_seg_t                 prp_seg;

  sx_prp_list #(
      .CONTEXTS(CONTEXTS),
      .POS_W   (POS_W),
      .IDX_W   (IDX_W)
  ) u_list (
      .clk           (clk),
      .rst_n         (rst_n),
      .load_valid_i  (load_valid),
      .load_ctx_i    (load_ctx),
      .load_keep_i   (load_keep),
      .load_nlist_i  (load_nlist),
      .s1_ctx_i      (s1_ctx_q),
      .s1_pos_i      (pos_q[s1_ctx_q]),
      .s1_left_i     (left_q[s1_ctx_q]),
      .s2_ctx_i      (s2_ctx_q),
      .s2_lookup_o   (prp_lookup),
      .s2_tag_o      (prp_tag),
      .s2_index_o    (prp_index),
      .s2_rd_last_o  (prp_rd_last),
      .s2_next_o     (prp_next),
      .s2_next_last_o(prp_next_last),
      .s4_walk_i     (s4_valid_q && (s4_kind_q == KIND_WALK) && !s4_sgl_q),
      .s4_ctx_i      (s4_ctx_q),
      .s4_dptr_i     (dptr_q[s4_ctx_q]),
      .s4_hit_i      (s4_hit),
      .s4_bad_i      (s4_bad),
      .s4_entry_i    (s4_entry),
      .s4_push_o     (prp_push),
      .s4_seg_o      (prp_seg)
  );

  // SGL WALK
  logic                    sgl_lookup;
  logic    [    TAG_W-1:0] sgl_tag;
  logic    [          2:0] sgl_index;
  logic    [          2:0] sgl_rd_last;
  logic                    sgl_next;
  logic    [          2:0] sgl_next_last;
  logic                    sgl_push;
  sx_seg_t                 sgl_seg;
  logic    [SX_XLEN_W-1:0] sgl_run_len;

  if (CFG.sgl_enable) begin : g_sgl
    sx_prp_sgl #(
        .CONTEXTS(CONTEXTS),
        .POS_W   (POS_W)
    ) u_sgl (
        .clk             (clk),
        .rst_n           (rst_n),
        .zero_sc_i       (fw_cfg_i.sgl_zero_sc),
        .bucket_sc_i     (fw_cfg_i.sgl_bucket_sc),
        .load_valid_i    (load_valid),
        .load_ctx_i      (load_ctx),
        .load_keep_i     (load_keep),
        .load_from_host_i(load_from_host),
        .s1_ctx_i        (s1_ctx_q),
        .s1_pos_i        (pos_q[s1_ctx_q]),
        .s1_left_i       (left_q[s1_ctx_q]),
        .s1_sgl1_length_i(dptr_q[s1_ctx_q][SX_DPTR_W-9-:32]),
        .s2_ctx_i        (s2_ctx_q),
        .s2_lookup_o     (sgl_lookup),
        .s2_tag_o        (sgl_tag),
        .s2_index_o      (sgl_index),
        .s2_rd_last_o    (sgl_rd_last),
        .s2_next_o       (sgl_next),
        .s2_next_last_o  (sgl_next_last),
        .s3_ctx_i        (s3_ctx_q),
        .s3_sgl1_addr_i  (dptr_q[s3_ctx_q][SX_HADDR_W-1:0]),
        .s4_walk_i       (s4_valid_q && (s4_kind_q == KIND_WALK) && s4_sgl_q),
        .s4_ctx_i        (s4_ctx_q),
        .s4_dptr_i       (dptr_q[s4_ctx_q]),
        .s4_hit_i        (s4_hit),
        .s4_bad_i        (s4_bad),
        .s4_desc_i       (s4_word),
        .s4_push_o       (sgl_push),
        .s4_seg_o        (sgl_seg),
        .s4_run_len_o    (sgl_run_len)
    );
  end else begin : g_no_sgl
    logic unused_sgl;
    assign unused_sgl    = ^{load_from_host, s4_word};
    assign sgl_lookup    = 1'b0;
    assign sgl_tag       = '0;
    assign sgl_index     = '0;
    assign sgl_rd_last   = '0;
    assign sgl_next      = 1'b0;
    assign sgl_next_last = '0;
    assign sgl_push      = 1'b0;
    assign sgl_seg       = '0;
    assign sgl_run_len   = '0;
  end

  // LIST BUFFER AND READS
  logic lines_idle;

  sx_prp_lines #(
      .CFG     (CFG),
      .CONTEXTS(CONTEXTS)
  ) u_lines (
      .clk           (clk),
      .rst_n         (rst_n),
      .drain_i       (drain),
      .load_valid_i  (load_valid),
      .load_ctx_i    (load_ctx),
      .load_keep_i   (load_keep),
      .s2_valid_i    (s2_valid_q),
      .s2_ctx_i      (s2_ctx_q),
      .s2_lookup_i   ((s2_kind_q == KIND_WALK) && (s2_sgl_q ? sgl_lookup : prp_lookup)),
      .s2_pair_i     (s2_sgl_q),
      .s2_tag_i      (s2_sgl_q ? sgl_tag : prp_tag),
      .s2_index_i    (s2_sgl_q ? sgl_index : prp_index),
      .s2_rd_last_i  (s2_sgl_q ? sgl_rd_last : prp_rd_last),
      .s2_next_i     (s2_sgl_q ? sgl_next : prp_next),
      .s2_next_last_i(s2_sgl_q ? sgl_next_last : prp_next_last),
      .s4_valid_i    (s4_valid_q),
      .s4_ctx_i      (s4_ctx_q),
      .s4_done_i     (s4_done),
      .s4_fn_i       (fn_q[s4_ctx_q]),
      .s4_hit_o      (s4_hit),
      .s4_bad_o      (s4_bad),
      .s4_entry_o    (s4_entry),
      .s4_word_o     (s4_word),
      .blocked_o     (blocked),
      .rd_busy_o     (rd_busy),
      .ar_valid_o    (ar_valid_o),
      .ar_ready_i    (ar_ready_i),
      .ar_o          (ar_o),
      .r_valid_i     (r_valid_i),
      .r_i           (r_i),
      .idle_o        (lines_idle)
  );

  // STAGE S4: SEGMENT OUT

  always_comb begin
    s4_seg  = '0;
    s4_push = 1'b0;
    case (s4_kind_q)
      KIND_ABORT: begin
        s4_push = 1'b1;
        s4_seg.aborted = 1'b1;
        s4_seg.last = 1'b1;
      end
      KIND_ERROR: begin
        s4_push = 1'b1;
        s4_seg.error = err_q[s4_ctx_q];
        s4_seg.sc = err_sc_q[s4_ctx_q];
        s4_seg.last = 1'b1;
      end
      default: begin
        s4_push = s4_sgl_q ? sgl_push : prp_push;
        s4_seg  = s4_sgl_q ? sgl_seg : prp_seg;
      end
    endcase
    s4_seg.xid = xid_q[s4_ctx_q];
    s4_seg.fn = fn_q[s4_ctx_q];
    s4_len = (s4_sgl_q && (s4_kind_q == KIND_WALK)) ? sgl_run_len : SX_XLEN_W'(s4_seg.length);
    s4_push = s4_valid_q && s4_push;
    s4_done = s4_push && s4_seg.last;
  end

  // CONTEXT UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        phase_q[c]   <= PH_IDLE;
        xid_q[c]     <= '0;
        dptr_q[c]    <= '0;
        sgl_q[c]     <= 1'b0;
        pos_q[c]     <= '0;
        left_q[c]    <= '0;
        err_q[c]     <= SX_SERR_NONE;
        err_sc_q[c]  <= '0;
        abort_q[c]   <= 1'b0;
        op_busy_q[c] <= 1'b0;
        fn_q[c]      <= '0;
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        // Offset and length wait in pos_q and left_q for the table answer
        if (req_accept && alloc[c]) begin
          phase_q[c] <= PH_TABLE;
          xid_q[c]   <= seg_req_i.xid;
          pos_q[c]   <= POS_W'(seg_req_i.offset);
          left_q[c]  <= seg_req_i.length;
        end

        if (tbl_rsp_valid_i && (rsp_ctx == CTX_W'(c))) begin
          dptr_q[c] <= tbl_rsp_i.dptr;
        end

        if (load_valid && (load_ctx == CTX_W'(c))) begin
          phase_q[c]  <= PH_WALK;
          sgl_q[c]    <= load_sgl;
          pos_q[c]    <= load_pos;
          err_q[c]    <= load_err;
          err_sc_q[c] <= load_sc;
          abort_q[c]  <= load_abort;
          fn_q[c]     <= load_fn;
        end

        if (issue && (issue_ctx == CTX_W'(c))) begin
          op_busy_q[c] <= 1'b1;
        end

        if (s4_valid_q && (s4_ctx_q == CTX_W'(c))) begin
          op_busy_q[c] <= 1'b0;
          if (s4_done) begin
            phase_q[c] <= PH_IDLE;
          end
          if (s4_push && (s4_seg.error == SX_SERR_NONE)) begin
            pos_q[c]  <= pos_q[c] + POS_W'(s4_len);
            left_q[c] <= left_q[c] - s4_len;
          end
        end
      end
    end
  end

  // SEGMENTS OUT
  logic unused_seg_ready;
  logic split_idle;

  if (CFG.sgl_enable) begin : g_split
    // An SGL data block leaves as one run and is cut here at 4 KiB pages, one
    // segment per cycle.
    typedef struct packed {
      logic [3:0]            xid;
      logic [SX_FN_W-1:0]    fn;
      logic [SX_HADDR_W-1:0] addr;
      logic [SX_XLEN_W-1:0]  length;
      logic                  last;
      logic                  bucket;
      logic                  aborted;
      sx_slot_err_e          error;
      logic [7:0]            sc;
    } run_t;

    run_t run_in;
    run_t run_head;
    logic run_valid;
    logic run_pop;
    logic split_valid_q;
    run_t split_q;
    logic [12:0] room;
    logic piece_end;

    always_comb begin
      run_in.xid     = s4_seg.xid;
      run_in.fn      = s4_seg.fn;
      run_in.addr    = s4_seg.addr;
      run_in.length  = s4_len;
      run_in.last    = s4_seg.last;
      run_in.bucket  = s4_seg.bucket;
      run_in.aborted = s4_seg.aborted;
      run_in.error   = s4_seg.error;
      run_in.sc      = s4_seg.sc;
    end

    sx_fifo_ram #(
        .T    (run_t),
        .DEPTH(SEG_DEPTH)
    ) u_seg_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush_i    (1'b0),
        .in_valid_i (s4_push),
        .in_ready_o (unused_seg_ready),
        .in_data_i  (run_in),
        .out_valid_o(run_valid),
        .out_ready_i(run_pop),
        .out_data_o (run_head),
        .count_o    (seg_count)
    );

    assign room = split_q.bucket ? PAGE_BYTES : PAGE_BYTES - {1'b0, split_q.addr[11:0]};
    assign piece_end = (split_q.length <= SX_XLEN_W'(room));
    assign run_pop = !split_valid_q || (seg_ready_i && piece_end);

    always_comb begin
      seg_o.xid     = split_q.xid;
      seg_o.fn      = split_q.fn;
      seg_o.addr    = split_q.addr;
      seg_o.length  = piece_end ? split_q.length[12:0] : room;
      seg_o.last    = split_q.last && piece_end;
      seg_o.bucket  = split_q.bucket;
      seg_o.aborted = split_q.aborted;
      seg_o.error   = split_q.error;
      seg_o.sc      = split_q.sc;
    end

    assign seg_valid_o = split_valid_q;
    assign split_idle  = !split_valid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        split_valid_q <= 1'b0;
        split_q       <= '0;
      end else if (run_pop) begin
        split_valid_q <= run_valid;
        if (run_valid) begin
          split_q <= run_head;
        end
      end else if (seg_ready_i) begin
        split_q.length <= split_q.length - SX_XLEN_W'(room);
        if (!split_q.bucket) begin
          split_q.addr <= split_q.addr + SX_HADDR_W'(room);
        end
      end
    end
  end else begin : g_direct
    logic unused_len;
    assign unused_len = ^s4_len;
    assign split_idle = 1'b1;

    sx_fifo_ram #(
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
  end

  // LIST READS OF A DELETED SQ
  // A prefetch can still be out when the last transfer of its command has
  // been answered, so a Delete I/O SQ waits for the list reads of the SQ as
  // well as for its slots. The SQID of a read is taken when the read is
  // queued and kept until its last beat.
  logic [CONTEXTS-1:0][SX_QID_W-1:0] ctx_sqid_q;
  logic [CONTEXTS-1:0][SX_QID_W-1:0] read_sqid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_sqid_q  <= '0;
      read_sqid_q <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (load_valid && (load_ctx == CTX_W'(c))) begin
          ctx_sqid_q[c] <= load_sqid;
        end
        if (!rd_busy[c]) begin
          read_sqid_q[c] <= ctx_sqid_q[c];
        end
      end
    end
  end

  always_comb begin
    del_busy_o = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (rd_busy[c] && (read_sqid_q[c] == sq_del_i.sqid)) del_busy_o = sq_del_i.active;
    end
  end

  // IDLE
  always_comb begin
    idle_o = !load_busy && !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q &&
        lines_idle && (seg_count == '0) && split_idle;
    for (int c = 0; c < CONTEXTS; c++) begin
      idle_o = idle_o && (phase_q[c] == PH_IDLE) && !rd_busy[c];
    end
  end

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
      seg_valid_o && (seg_o.error == SX_SERR_NONE) && !seg_o.aborted |->
      (seg_o.length != '0) && ({1'b0, seg_o.addr[11:0]} + seg_o.length <= PAGE_BYTES));

  a_error_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid_o && ((seg_o.error != SX_SERR_NONE) || seg_o.aborted) |-> seg_o.last);

  a_bucket_no_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid_o && seg_o.bucket |-> (seg_o.addr == '0) && (seg_o.error == SX_SERR_NONE));

  a_seg_room :
  assert property (@(posedge clk) disable iff (!rst_n) s4_push |-> unused_seg_ready);

  a_one_op_per_context :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !op_busy_q[issue_ctx]);
`endif

endmodule
