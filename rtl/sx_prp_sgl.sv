// SGL walk of one context at a time: SGL1, then descriptors read through the list buffer.
module sx_prp_sgl
  import sx_pkg::*;
#(
    parameter int unsigned CONTEXTS = 4,
    parameter int unsigned POS_W    = SX_XLEN_W + 1
) (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] zero_sc_i,   // zero-length data block, 0 accepts it
    input logic [7:0] bucket_sc_i, // bit bucket in data from the host

    input logic                        load_valid_i,
    input logic [$clog2(CONTEXTS)-1:0] load_ctx_i,
    input logic                        load_keep_i,
    input logic                        load_from_host_i,

    // S1 operation
    input logic [$clog2(CONTEXTS)-1:0] s1_ctx_i,
    input logic [           POS_W-1:0] s1_pos_i,
    input logic [       SX_XLEN_W-1:0] s1_left_i,
    input logic [                31:0] s1_sgl1_length_i,

    // S2 descriptor lookup
    input  logic [$clog2(CONTEXTS)-1:0] s2_ctx_i,
    output logic                        s2_lookup_o,
    output logic [      SX_HADDR_W-7:0] s2_tag_o,
    output logic [                 2:0] s2_index_o,
    output logic [                 2:0] s2_rd_last_o,
    output logic                        s2_next_o,      // next line wanted
    output logic [                 2:0] s2_next_last_o,

    // S3 host address
    input logic [$clog2(CONTEXTS)-1:0] s3_ctx_i,
    input logic [      SX_HADDR_W-1:0] s3_sgl1_addr_i,

    // S4 result
    input  logic                           s4_walk_i,
    input  logic    [$clog2(CONTEXTS)-1:0] s4_ctx_i,
    input  logic    [       SX_DPTR_W-1:0] s4_dptr_i,
    input  logic                           s4_hit_i,
    input  logic                           s4_bad_i,
    input  logic    [               127:0] s4_desc_i,
    output logic                           s4_push_o,
    output sx_seg_t                        s4_seg_o,
    output logic    [       SX_XLEN_W-1:0] s4_run_len_o  // data operation, may span pages
);

  localparam int unsigned CTX_W = $clog2(CONTEXTS);
  localparam int unsigned NEXT_W = SX_HADDR_W - 4;  // descriptor address in 16-byte units
  localparam logic [POS_W-1:0] POS_MAX = '1;
  localparam logic [3:0] TYPE_DATA = 4'h0;
  localparam logic [3:0] TYPE_BUCKET = 4'h1;
  localparam logic [3:0] TYPE_SEGMENT = 4'h2;
  localparam logic [3:0] TYPE_LAST = 4'h3;

  typedef enum logic [1:0] {
    OP_RESTART,
    OP_DATA,
    OP_FETCH,
    OP_SHORT
  } op_e;

  typedef struct packed {
    sx_slot_err_e error;
    logic [7:0]   sc;
  } fault_t;

  // CURSOR
  logic cur_valid_q[CONTEXTS];
  logic [1:0] type_q[CONTEXTS];  // data, bucket, segment or last segment
  logic [SX_HADDR_W-1:0] addr_q[CONTEXTS];
  logic [POS_W-1:0] base_q[CONTEXTS];  // data offset of the descriptor
  logic [POS_W-1:0] end_q[CONTEXTS];  // saturates past any request
  logic [NEXT_W-1:0] next_addr_q[CONTEXTS];
  logic [8:0] next_left_q[CONTEXTS];  // descriptors left in the segment
  logic last_seg_q[CONTEXTS];
  logic from_host_q[CONTEXTS];

  // Descriptor faults in the order they are checked
  function automatic fault_t check(input logic [7:0] kind, input logic [31:0] length,
                                   input logic [3:0] addr_low, input logic addr_high,
                                   input logic in_list, input logic last_in_segment,
                                   input logic in_last_segment, input logic from_host,
                                   input logic [7:0] zero_sc, input logic [7:0] bucket_sc);
    fault_t fault;
    logic   pointer;
    fault   = '{error: SX_SERR_NONE, sc: SX_SC_SUCCESS};
    pointer = (kind[7:4] == TYPE_SEGMENT) || (kind[7:4] == TYPE_LAST);
    if ((kind[3:0] != 4'h0) || (kind[7:4] > TYPE_LAST)) begin
      fault = '{error: SX_SERR_CODE, sc: SX_SC_SGL_TYPE_INVALID};
    end else if (pointer) begin
      if ((in_list && (!last_in_segment || in_last_segment)) || (length == '0) ||
          (length[3:0] != '0) || (addr_low != '0)) begin
        fault = '{error: SX_SERR_CODE, sc: SX_SC_INVALID_SGL_SEGMENT};
      end else if (length > 32'd4096) begin
        fault = '{error: SX_SERR_CODE, sc: SX_SC_INVALID_SGL_COUNT};
      end else if (addr_high) begin
        fault = '{error: SX_SERR_CODE, sc: SX_SC_INVALID_FIELD};
      end
    end else if (kind[7:4] == TYPE_BUCKET) begin
      if (from_host) begin
        fault = '{error: SX_SERR_CODE, sc: bucket_sc};
      end
    end else if ((length == '0) && (zero_sc != '0)) begin
      fault = '{error: SX_SERR_CODE, sc: zero_sc};
    end else if (addr_high) begin
      fault = '{error: SX_SERR_CODE, sc: SX_SC_INVALID_FIELD};
    end
    return fault;
  endfunction

  function automatic logic [POS_W-1:0] end_of(input logic [POS_W-1:0] base,
                                              input logic [31:0] length);
    logic [POS_W:0] sum;
    sum = {1'b0, base} + {1'b0, length[POS_W-1:0]};
    return ((|length[31:POS_W]) || sum[POS_W]) ? POS_MAX : sum[POS_W-1:0];
  endfunction

  // STAGE S1: POSITION AGAINST THE CURRENT DESCRIPTOR
  op_e s1_op;
  logic s1_data;
  logic s1_restart;
  logic [POS_W-1:0] s1_sgl1_end;
  logic [POS_W-1:0] s1_rel;
  logic [POS_W-1:0] s1_remain;
  logic s1_in_data;

  // A restart on an SGL1 data block also sends the first segment. Both
  // positions are worked out side by side and picked at the end.
  assign s1_restart = !cur_valid_q[s1_ctx_i] || (s1_pos_i < base_q[s1_ctx_i]);
  assign s1_sgl1_end = end_of('0, s1_sgl1_length_i);
  assign s1_data = (type_q[s1_ctx_i] == TYPE_DATA[1:0]) || (type_q[s1_ctx_i] == TYPE_BUCKET[1:0]);
  assign s1_rel = s1_restart ? s1_pos_i : s1_pos_i - base_q[s1_ctx_i];
  assign s1_remain = s1_restart ? s1_sgl1_end - s1_pos_i : end_q[s1_ctx_i] - s1_pos_i;
  assign s1_in_data = s1_restart ? (s1_pos_i < s1_sgl1_end) : (s1_pos_i < end_q[s1_ctx_i]);

  always_comb begin
    if (s1_restart) begin
      s1_op = OP_RESTART;
    end else if (!s1_data) begin
      s1_op = OP_FETCH;
    end else if (s1_pos_i < end_q[s1_ctx_i]) begin
      s1_op = OP_DATA;
    end else if (next_left_q[s1_ctx_i] == '0) begin
      s1_op = OP_SHORT;
    end else begin
      s1_op = OP_FETCH;
    end
  end

  op_e                  s2_op_q;
  logic                 s2_in_data_q;
  logic [    POS_W-1:0] s2_rel_q;
  logic [    POS_W-1:0] s2_remain_q;
  logic [SX_XLEN_W-1:0] s2_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_op_q      <= OP_RESTART;
      s2_in_data_q <= 1'b0;
      s2_rel_q     <= '0;
      s2_remain_q  <= '0;
      s2_left_q    <= '0;
    end else begin
      s2_op_q      <= s1_op;
      s2_in_data_q <= s1_in_data;
      s2_rel_q     <= s1_rel;
      s2_remain_q  <= s1_remain;
      s2_left_q    <= s1_left_i;
    end
  end

  // STAGE S2: RUN LENGTH AND DESCRIPTOR LOOKUP
  // A descriptor read stops at the line end and at the end of its segment.
  logic                 s2_fit_left;
  logic [SX_XLEN_W-1:0] s2_len;
  logic [          2:0] s2_in_line;
  logic [          8:0] s2_next_left;
  logic [          8:0] s2_rest;
  logic [          2:0] s2_count;
  logic [          2:0] s2_next_count;

  assign s2_fit_left = (POS_W'(s2_left_q) <= s2_remain_q);
  assign s2_len = s2_fit_left ? s2_left_q : SX_XLEN_W'(s2_remain_q);

  assign s2_next_left = next_left_q[s2_ctx_i];
  assign s2_in_line = 3'd4 - {1'b0, next_addr_q[s2_ctx_i][1:0]};
  assign s2_rest = s2_next_left - 9'(s2_in_line);
  assign s2_count = (s2_next_left < 9'(s2_in_line)) ? s2_next_left[2:0] : s2_in_line;
  assign s2_next_count = (s2_rest > 9'd4) ? 3'd4 : s2_rest[2:0];

  assign s2_lookup_o = (s2_op_q == OP_FETCH);
  assign s2_tag_o = next_addr_q[s2_ctx_i][NEXT_W-1:2];
  assign s2_index_o = {next_addr_q[s2_ctx_i][1:0], 1'b0};
  assign s2_rd_last_o = s2_index_o + 3'({s2_count, 1'b0} - 4'd1);
  assign s2_next_o = (s2_next_left > 9'(s2_in_line));
  assign s2_next_last_o = 3'({s2_next_count, 1'b0} - 4'd1);

  op_e                  s3_op_q;
  logic [    POS_W-1:0] s3_rel_q;
  logic [SX_XLEN_W-1:0] s3_len_q;
  logic                 s3_fit_left_q;
  logic                 s3_in_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_op_q       <= OP_RESTART;
      s3_rel_q      <= '0;
      s3_len_q      <= '0;
      s3_fit_left_q <= 1'b0;
      s3_in_data_q  <= 1'b0;
    end else begin
      s3_op_q       <= s2_op_q;
      s3_rel_q      <= s2_rel_q;
      s3_len_q      <= s2_len;
      s3_fit_left_q <= s2_fit_left;
      s3_in_data_q  <= s2_in_data_q;
    end
  end

  // STAGE S3: HOST ADDRESS
  // A data operation covers the request and the descriptor as far as both
  // go, and sx_prp cuts it at 4 KiB pages on the way out.
  logic [SX_HADDR_W-1:0] s3_addr;

  assign s3_addr = ((s3_op_q == OP_RESTART) ? s3_sgl1_addr_i : addr_q[s3_ctx_i]) +
      SX_HADDR_W'(s3_rel_q);

  op_e                   s4_op_q;
  logic [SX_HADDR_W-1:0] s4_addr_q;
  logic [ SX_XLEN_W-1:0] s4_len_q;
  logic                  s4_last_q;
  logic                  s4_in_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_op_q <= OP_RESTART;
      s4_addr_q <= '0;
      s4_len_q <= '0;
      s4_last_q <= 1'b0;
      s4_in_data_q <= 1'b0;
    end else begin
      s4_op_q <= s3_op_q;
      s4_addr_q <= s3_addr;
      s4_len_q <= s3_len_q;
      s4_last_q <= s3_fit_left_q;
      s4_in_data_q <= s3_in_data_q;
    end
  end

  // STAGE S4: DESCRIPTOR CHECKS, SEGMENT AND CURSOR UPDATE
  logic    [ 7:0] s4_sgl1_kind;
  logic    [31:0] s4_sgl1_length;
  logic    [63:0] s4_sgl1_addr;
  logic    [ 7:0] s4_kind;
  logic    [31:0] s4_length;
  logic    [63:0] s4_addr;
  logic           s4_restart;
  logic           s4_load;
  logic           s4_pointer;
  logic           s4_covers;
  logic           s4_bucket;
  logic           s4_run;
  fault_t         s4_fault;
  sx_seg_t        s4_seg;

  assign s4_sgl1_kind = s4_dptr_i[SX_DPTR_W-1-:8];
  assign s4_sgl1_length = s4_dptr_i[SX_DPTR_W-9-:32];
  assign s4_sgl1_addr = 64'(s4_dptr_i[SX_HADDR_W-1:0]);
  assign s4_restart = (s4_op_q == OP_RESTART);
  assign s4_kind = s4_restart ? s4_sgl1_kind : s4_desc_i[127:120];
  assign s4_length = s4_restart ? s4_sgl1_length : s4_desc_i[95:64];
  assign s4_addr = s4_restart ? s4_sgl1_addr : s4_desc_i[63:0];
  assign s4_pointer = (s4_kind[7:4] == TYPE_SEGMENT) || (s4_kind[7:4] == TYPE_LAST);
  assign s4_covers = (s4_kind[7:4] == TYPE_DATA) || (s4_kind[7:4] == TYPE_BUCKET);
  assign s4_bucket = s4_restart ? (s4_kind[7:4] == TYPE_BUCKET) :
      (type_q[s4_ctx_i] == TYPE_BUCKET[1:0]);

  assign s4_fault = check(
      s4_kind,
      s4_length,
      s4_addr[3:0],
      |s4_addr[63:SX_HADDR_W],
      !s4_restart,
      next_left_q[s4_ctx_i] == 9'd1,
      last_seg_q[s4_ctx_i],
      from_host_q[s4_ctx_i],
      zero_sc_i,
      bucket_sc_i
  );

  always_comb begin
    s4_seg = '0;
    s4_push_o = 1'b0;
    s4_load = 1'b0;
    s4_run = 1'b0;
    case (s4_op_q)
      OP_DATA: begin
        s4_run = 1'b1;
      end
      OP_SHORT: begin
        s4_push_o = 1'b1;
        s4_seg.error = SX_SERR_CODE;
        s4_seg.sc = SX_SC_SGL_LENGTH_INVALID;
      end
      default: begin
        if (s4_restart || s4_hit_i) begin
          if (!s4_restart && s4_bad_i) begin
            s4_push_o = 1'b1;
            s4_seg.error = SX_SERR_DATA;
            s4_seg.sc = SX_SC_DATA_XFER_ERROR;
          end else if (s4_fault.error != SX_SERR_NONE) begin
            s4_push_o = 1'b1;
            s4_seg.error = s4_fault.error;
            s4_seg.sc = s4_fault.sc;
          end else begin
            s4_load = 1'b1;
            s4_run  = s4_restart && s4_covers && s4_in_data_q;
          end
        end
      end
    endcase
    if (s4_run) begin
      s4_push_o = 1'b1;
      s4_seg.addr = s4_bucket ? '0 : s4_addr_q;
      s4_seg.last = s4_last_q;
      s4_seg.bucket = s4_bucket;
    end
    if (s4_seg.error != SX_SERR_NONE) begin
      s4_seg.last = 1'b1;
    end
    s4_seg_o = s4_seg;
  end

  assign s4_run_len_o = s4_run ? s4_len_q : '0;

  // CURSOR UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        cur_valid_q[c] <= 1'b0;
        type_q[c]      <= '0;
        addr_q[c]      <= '0;
        base_q[c]      <= '0;
        end_q[c]       <= '0;
        next_addr_q[c] <= '0;
        next_left_q[c] <= '0;
        last_seg_q[c]  <= 1'b0;
        from_host_q[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (load_valid_i && (load_ctx_i == CTX_W'(c))) begin
          from_host_q[c] <= load_from_host_i;
          if (!load_keep_i) begin
            cur_valid_q[c] <= 1'b0;
          end
        end

        if (s4_walk_i && s4_load && (s4_ctx_i == CTX_W'(c))) begin
          cur_valid_q[c] <= 1'b1;
          type_q[c] <= s4_kind[5:4];
          addr_q[c] <= s4_addr[SX_HADDR_W-1:0];
          if (s4_restart) begin
            base_q[c] <= '0;
            end_q[c]  <= s4_covers ? end_of('0, s4_length) : '0;
          end else begin
            base_q[c] <= end_q[c];
            end_q[c]  <= s4_covers ? end_of(end_q[c], s4_length) : end_q[c];
          end
          if (s4_pointer) begin
            next_addr_q[c] <= s4_addr[SX_HADDR_W-1:4];
            next_left_q[c] <= s4_length[12:4];
            last_seg_q[c]  <= (s4_kind[7:4] == TYPE_LAST);
          end else if (s4_restart) begin
            next_left_q[c] <= '0;
          end else begin
            next_addr_q[c] <= next_addr_q[c] + 1'b1;
            next_left_q[c] <= next_left_q[c] - 1'b1;
          end
        end
      end
    end
  end

  logic unused_bits;
  assign unused_bits = ^{s4_dptr_i[SX_DPTR_W-41:SX_HADDR_W], s4_desc_i[119:96]};

endmodule
