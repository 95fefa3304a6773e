// Per-function firmware registers, vector owners and fatal flags.
module sx_regs_fn
  import sx_pkg::*;
#(
    parameter sx_cfg_t     CFG     = SX_CFG,
    parameter int unsigned SOURCES = 8
) (
    input logic clk,
    input logic rst_n,

    // register access from the firmware slave, address and data held until write_i
    input  logic                    write_i,
    input  logic [SX_FW_ADDR_W-1:0] write_addr_i,
    input  logic [            31:0] write_data_i,
    input  logic [             3:0] write_strb_i,
    input  logic [SX_FW_ADDR_W-1:0] read_addr_i,
    output logic                    read_hit_o,
    output logic [            31:0] read_data_o,
    output logic                    write_slow_o,   // B waits for the range check
    output logic                    write_busy_o,   // range check or vector reset running
    output logic                    write_enable_o, // held write acknowledges an enable

    input  sx_ctl_t                      ctl_i,
    input  sx_cc_t   [CFG.functions-1:0] cc_i,
    input  sx_csts_t [CFG.functions-1:0] csts_i,
    input  logic     [CFG.functions-1:0] fw_flush_request_i,
    output logic     [CFG.functions-1:0] fw_enable_ack_o,
    output logic     [CFG.functions-1:0] fw_drain_ack_o,
    output logic     [CFG.functions-1:0] fw_flush_ack_o,
    output logic     [CFG.functions-1:0] cfs_o,
    output logic     [CFG.functions-1:0] fatal_o,

    input logic      [SOURCES-1:0] ev_valid_i,
    input sx_event_t [SOURCES-1:0] ev_i,

    output sx_fn_cfg_t [   CFG.functions-1:0]              fn_cfg_o,
    output logic       [CFG.msix_vectors-1:0][SX_FN_W-1:0] vector_fn_o,
    output logic       [CFG.msix_vectors-1:0]              vector_owned_o,
    output logic       [CFG.msix_vectors-1:0]              vector_reset_o,

    output logic pf_enable_request_o,
    output logic pf_shutdown_request_o,
    output logic pf_drain_request_o,
    output logic vf_pending_o  // FW_STATUS[7]
);

  localparam int unsigned F = CFG.functions;
  localparam int unsigned FN_W = SX_FN_W;
  localparam int unsigned VECTORS = CFG.msix_vectors;
  localparam int unsigned VEC_W = $clog2(VECTORS);
  localparam int unsigned NAMESPACES = CFG.namespaces;
  localparam int unsigned ADDR_W = SX_FW_ADDR_W;
  localparam int unsigned FIELD_W = 7;  // first and count fields of the resource registers
  localparam int unsigned SUM_W = FIELD_W + 1;

  // REGISTER MAP
  localparam logic [ADDR_W-1:0] FW_CTRL = 16'h008;
  localparam logic [ADDR_W-1:0] FW_CC = 16'h00C;
  localparam logic [ADDR_W-1:0] FW_FN_PENDING = 16'h018;
  localparam logic [ADDR_W-1:0] CFG_ARB = 16'h108;
  localparam logic [ADDR_W-1:0] CFG_COAL = 16'h10C;
  localparam logic [ADDR_W-1:8] FN_BLOCK = 8'h04;  // 0x400 + 0x20 f

  localparam int unsigned FN_STATUS = 0;
  localparam int unsigned FN_CTRL = 1;
  localparam int unsigned FN_QUEUES = 2;
  localparam int unsigned FN_VECTORS = 3;
  localparam int unsigned FN_ARB = 4;
  localparam int unsigned FN_COAL = 5;
  localparam int unsigned FN_NS = 6;
  localparam int unsigned FN_CC = 7;

  localparam logic [31:0] ARB_RESET = 32'h0000_0007;
  localparam logic [31:0] ARB_BITS = 32'hFFFF_FF07;
  localparam logic [31:0] COAL_BITS = 32'h00FF_FF01;
  localparam logic [31:0] RANGE_BITS = 32'h007F_007F;
  localparam logic [31:0] NS_BITS = 32'((1 << NAMESPACES) - 1);

  // After reset the PF owns every I/O queue and the vectors of release 1.0
  localparam int unsigned PF_VECTORS = (CFG.io_queues + 1 < VECTORS) ? CFG.io_queues + 1 : VECTORS;
  localparam logic [31:0] PF_QUEUES_RESET = {9'b0, 7'(CFG.io_queues), 9'b0, 7'd1};
  localparam logic [31:0] PF_VECTORS_RESET = {9'b0, 7'(PF_VECTORS), 9'b0, 7'd0};

  // FN_CTRL bits
  localparam int unsigned CTRL_ENABLE_ACK = 0;
  localparam int unsigned CTRL_DRAIN_ACK = 1;
  localparam int unsigned CTRL_FLUSH_ACK = 2;
  localparam int unsigned CTRL_SET_CFS = 3;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb, input logic [31:0] bits);
    logic [31:0] byte_mask;
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{strb[b]}};
    end
    return ((old & ~byte_mask) | (data & byte_mask)) & bits;
  endfunction

  function automatic logic [SUM_W-1:0] range_end(input logic [FIELD_W-1:0] first,
                                                 input logic [FIELD_W-1:0] count);
    return SUM_W'(first) + SUM_W'(count);
  endfunction

  // Two ranges overlap when both are non-empty and each starts before the other ends
  function automatic logic overlaps(
      input logic [FIELD_W-1:0] a_first, input logic [FIELD_W-1:0] a_count,
      input logic [FIELD_W-1:0] b_first, input logic [FIELD_W-1:0] b_count);
    return (a_count != '0) && (b_count != '0) && (SUM_W'(a_first) < range_end(b_first, b_count)) &&
        (SUM_W'(b_first) < range_end(a_first, a_count));
  endfunction

  // WRITE AND READ DECODE
  logic            block_write;
  logic [FN_W-1:0] write_fn;
  logic [     2:0] write_reg;
  logic [   F-1:0] ctrl_write;
  logic [   F-1:0] arb_write;
  logic [   F-1:0] coal_write;
  logic [   F-1:0] ns_write;
  logic [   F-1:0] queues_write;
  logic [   F-1:0] vectors_write;
  logic            ctrl_addr;

  assign block_write = (F > 1) && (write_addr_i[ADDR_W-1:8] == FN_BLOCK) &&
      (32'(write_addr_i[7:5]) < F);
  assign write_fn = FN_W'(write_addr_i[7:5]);
  assign write_reg = write_addr_i[4:2];

  always_comb begin
    for (int f = 0; f < int'(F); f++) begin
      logic block_fn;
      block_fn = block_write && (32'(write_fn) == f);
      ctrl_write[f] = write_i && ((block_fn && write_reg == 3'(FN_CTRL)) ||
          (f == 0 && {write_addr_i[ADDR_W-1:2], 2'b00} == FW_CTRL));
      arb_write[f] = write_i && ((block_fn && write_reg == 3'(FN_ARB)) ||
          (f == 0 && {write_addr_i[ADDR_W-1:2], 2'b00} == CFG_ARB));
      coal_write[f] = write_i && ((block_fn && write_reg == 3'(FN_COAL)) ||
          (f == 0 && {write_addr_i[ADDR_W-1:2], 2'b00} == CFG_COAL));
      ns_write[f] = write_i && block_fn && write_reg == 3'(FN_NS);
      queues_write[f] = write_i && block_fn && write_reg == 3'(FN_QUEUES);
      vectors_write[f] = write_i && block_fn && write_reg == 3'(FN_VECTORS);
    end
  end

  assign ctrl_addr = ({write_addr_i[ADDR_W-1:2], 2'b00} == FW_CTRL) ||
      (block_write && write_reg == 3'(FN_CTRL));
  assign write_enable_o = ctrl_addr && write_data_i[CTRL_ENABLE_ACK];
  // FN_QUEUES and FN_VECTORS differ in bit 0 alone
  assign write_slow_o = block_write && write_reg[2:1] == 2'(FN_QUEUES >> 1);

  // ENABLE, DRAIN AND SHUTDOWN HANDSHAKES
  // As for the controller of release 1.0, one set per function. The shutdown
  // request comes from sx_ctl, which sees the acknowledgement a cycle late, so
  // the pulse masks it in that cycle.
  logic [F-1:0] enable_ack_q;
  logic [F-1:0] enable_acked_q;
  logic [F-1:0] drain_ack_q;
  logic [F-1:0] drain_acked_q;
  logic [F-1:0] flush_ack_q;
  logic [F-1:0] enable_request;
  logic [F-1:0] drain_request;
  logic [F-1:0] shutdown_request;
  logic [F-1:0] pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_ack_q   <= '0;
      enable_acked_q <= '0;
      drain_ack_q    <= '0;
      drain_acked_q  <= '0;
      flush_ack_q    <= '0;
    end else begin
      for (int f = 0; f < int'(F); f++) begin
        enable_ack_q[f] <= ctrl_write[f] && write_data_i[CTRL_ENABLE_ACK];
        drain_ack_q[f]  <= ctrl_write[f] && write_data_i[CTRL_DRAIN_ACK];
        flush_ack_q[f]  <= ctrl_write[f] && write_data_i[CTRL_FLUSH_ACK];
        if (!cc_i[f].en) begin
          enable_acked_q[f] <= 1'b0;
        end else if (ctrl_write[f] && write_data_i[CTRL_ENABLE_ACK]) begin
          enable_acked_q[f] <= 1'b1;
        end
        if (!ctl_i.drain[f]) begin
          drain_acked_q[f] <= 1'b0;
        end else if (ctrl_write[f] && write_data_i[CTRL_DRAIN_ACK]) begin
          drain_acked_q[f] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int f = 0; f < int'(F); f++) begin
      enable_request[f] = cc_i[f].en && !csts_i[f].rdy && !enable_acked_q[f];
      drain_request[f] = ctl_i.drain[f] && !drain_acked_q[f];
      shutdown_request[f] = fw_flush_request_i[f] && !flush_ack_q[f];
    end
  end

  assign pending = enable_request | shutdown_request | drain_request;
  assign fw_enable_ack_o = enable_ack_q;
  assign fw_drain_ack_o = drain_ack_q;
  assign fw_flush_ack_o = flush_ack_q;
  assign pf_enable_request_o = enable_request[0];
  assign pf_shutdown_request_o = shutdown_request[0];
  assign pf_drain_request_o = drain_request[0];
  assign vf_pending_o = (F > 1) && (pending[F-1:(F>1?1 : 0)] != '0);

  // FATAL ERRORS
  // Host errors on SQE reads, CQE and MSI-X writes set CSTS.CFS of their
  // function and stop nothing. A host request under a low bus master enable
  // and FN_CTRL[3] also stop the function, which drains until CC.EN clears.
  // A function with CC.EN 0 that is neither ready nor draining has nothing
  // to stop, so its flags are dropped here without a clear of its state.
  logic [F-1:0] cfs_q;
  logic [F-1:0] fatal_q;
  logic [F-1:0] cfs_event;
  logic [F-1:0] fatal_event;
  logic [F-1:0] flag_clear;

  always_comb begin
    for (int f = 0; f < int'(F); f++) begin
      flag_clear[f] = ctl_i.clear[f] || (F > 1 && ctl_i.all && ctl_i.clear != '0) ||
          (!cc_i[f].en && !csts_i[f].rdy && !ctl_i.drain[f]);
    end
  end

  always_comb begin
    cfs_event = '0;
    fatal_event = '0;
    for (int s = 0; s < int'(SOURCES); s++) begin
      for (int f = 0; f < int'(F); f++) begin
        if (ev_valid_i[s] && (F == 1 || 32'(ev_i[s].fn) == f)) begin
          if (ev_i[s].code inside {SX_EV_SQE_FETCH, SX_EV_CQE_WRITE, SX_EV_MSIX_WRITE,
              SX_EV_BUS_MASTER}) begin
            cfs_event[f] = 1'b1;
          end
          if (ev_i[s].code == SX_EV_BUS_MASTER) fatal_event[f] = 1'b1;
        end
      end
    end
    for (int f = 0; f < int'(F); f++) begin
      if (F > 1 && ctrl_write[f] && write_data_i[CTRL_SET_CFS]) begin
        cfs_event[f] = 1'b1;
        fatal_event[f] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfs_q <= '0;
      fatal_q <= '0;
    end else begin
      for (int f = 0; f < int'(F); f++) begin
        if (flag_clear[f]) begin
          cfs_q[f] <= 1'b0;
          fatal_q[f] <= 1'b0;
        end else begin
          if (cfs_event[f]) cfs_q[f] <= 1'b1;
          if (fatal_event[f]) fatal_q[f] <= 1'b1;
        end
      end
    end
  end

  // RDY falls with the clear pulse and the flags a cycle later, so CFS reads
  // 0 in the pulse cycle already, and a read never sees RDY 0 with CFS 1.
  assign cfs_o = cfs_q & ~flag_clear;
  assign fatal_o = fatal_q;

  // ARBITRATION AND COALESCING
  logic [31:0] arb_q [F];
  logic [31:0] coal_q[F];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < int'(F); f++) begin
        arb_q[f]  <= ARB_RESET;
        coal_q[f] <= '0;
      end
    end else begin
      for (int f = 0; f < int'(F); f++) begin
        if (arb_write[f]) arb_q[f] <= merge(arb_q[f], write_data_i, write_strb_i, ARB_BITS);
        if (coal_write[f]) coal_q[f] <= merge(coal_q[f], write_data_i, write_strb_i, COAL_BITS);
      end
    end
  end

  // RESOURCES, NAMESPACES AND VECTOR OWNERS
  logic [31:0] queues[F];
  logic [31:0] vectors[F];
  logic [31:0] ns_attach[F];
  logic [F-1:0] refused;

  if (F > 1) begin : g_resources
    logic [       31:0] queues_q       [      F];
    logic [       31:0] vectors_q      [      F];
    logic [       31:0] ns_q           [      F];
    logic [      F-1:0] refused_q;
    logic [VECTORS-1:0] owned_q;
    logic [   FN_W-1:0] owner_q        [VECTORS];
    logic               vectors_taken;
    logic               sweep_q;
    logic [  VEC_W-1:0] sweep_vector_q;
    logic [   FN_W-1:0] sweep_fn_q;
    logic [FIELD_W-1:0] sweep_first_q;
    logic [  SUM_W-1:0] sweep_end_q;
    logic               sweep_inside;
    logic               sweep_mine;
    logic               sweep_last;

    // RANGE CHECK
    // A resource write walks the functions, one a cycle, from its own, whose
    // old register is merged with the write in the first step. Each later
    // step compares the new range with one other function, and the last one
    // decides and updates. B waits for the walk and only this path writes a
    // range, so the outcome is that of a check on the state of the last step.
    logic               range_write;
    logic               check_q;
    logic [   FN_W-1:0] check_step_q;
    logic [   FN_W-1:0] check_fn_q;  // function compared in this step
    logic [   FN_W-1:0] range_fn_q;  // function written
    logic               range_queues_q;  // FN_QUEUES, else FN_VECTORS
    logic [       31:0] range_data_q;
    logic [        3:0] range_strb_q;
    logic [       31:0] range_q;  // merged new range
    logic               overlap_q;
    logic [       31:0] check_range;
    logic               check_own;
    logic               check_last;
    logic               check_overlap;
    logic               range_enabled;
    logic               range_refused;
    logic               range_taken;
    logic               past_pool;

    assign range_write = (queues_write | vectors_write) != '0;
    assign check_own   = (check_step_q == '0);
    assign check_last  = (32'(check_step_q) == (1 << FN_W) - 1);

    // A number past the last function reads as an empty range
    always_comb begin
      check_range   = '0;
      range_enabled = 1'b0;
      for (int f = 0; f < int'(F); f++) begin
        if (32'(check_fn_q) == f) check_range = range_queues_q ? queues_q[f] : vectors_q[f];
        if (32'(range_fn_q) == f) range_enabled = cc_i[f].en || csts_i[f].rdy;
      end
    end

    assign check_overlap = !check_own && overlaps(
        range_q[FIELD_W-1:0],
        range_q[16+:FIELD_W],
        check_range[FIELD_W-1:0],
        check_range[16+:FIELD_W]
    );

    // A count of zero is an empty range whatever its first number
    always_comb begin
      if (range_queues_q) begin
        past_pool = (range_q[FIELD_W-1:0] == '0) ||
            (32'(range_end(range_q[FIELD_W-1:0], range_q[16+:FIELD_W])) > CFG.io_queues + 1);
      end else begin
        past_pool = (32'(range_end(range_q[FIELD_W-1:0], range_q[16+:FIELD_W])) > VECTORS);
      end
    end

    assign range_refused = range_enabled || ((range_q[16+:FIELD_W] != '0) && past_pool) ||
        overlap_q || check_overlap;
    assign range_taken = check_q && check_last && !range_refused;
    assign vectors_taken = range_taken && !range_queues_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        check_q <= 1'b0;
        check_step_q <= '0;
      end else if (range_write) begin
        check_q <= 1'b1;
        check_step_q <= '0;
      end else if (check_q) begin
        check_q <= !check_last;
        check_step_q <= check_step_q + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (range_write) begin
        check_fn_q <= write_fn;
        range_fn_q <= write_fn;
        range_queues_q <= (write_reg == 3'(FN_QUEUES));
        range_data_q <= write_data_i;
        range_strb_q <= write_strb_i;
      end else if (check_q) begin
        check_fn_q <= check_fn_q + 1'b1;
      end
      if (check_q && check_own) begin
        range_q <= merge(check_range, range_data_q, range_strb_q, RANGE_BITS);
      end
      if (check_q) begin
        overlap_q <= !check_own && (overlap_q || check_overlap);
      end
    end

    logic unused_range;
    assign unused_range = ^{range_q[31:16+FIELD_W], range_q[15:FIELD_W],
        check_range[31:16+FIELD_W], check_range[15:FIELD_W]};

    // OWNER SWEEP
    // A taken vector range write walks every vector, one a cycle, and its B
    // waits for the walk. A vector that joins the range is reset in its
    // cycle, and one that leaves has no owner. The walk needs one pair of
    // compares where a parallel update would need one per vector.
    assign sweep_inside = (SUM_W'(sweep_vector_q) >= SUM_W'(sweep_first_q)) &&
        (SUM_W'(sweep_vector_q) < sweep_end_q);
    // Decoded pick, which costs less than an index mux
    always_comb begin
      sweep_mine = 1'b0;
      for (int v = 0; v < int'(VECTORS); v++) begin
        sweep_mine = sweep_mine ||
            (sweep_vector_q == VEC_W'(v) && owned_q[v] && owner_q[v] == sweep_fn_q);
      end
    end
    assign sweep_last = (32'(sweep_vector_q) == VECTORS - 1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sweep_q <= 1'b0;
        sweep_vector_q <= '0;
      end else if (vectors_taken) begin
        sweep_q <= 1'b1;
        sweep_vector_q <= '0;
      end else if (sweep_q) begin
        sweep_q <= !sweep_last;
        sweep_vector_q <= sweep_vector_q + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (vectors_taken) begin
        sweep_fn_q <= range_fn_q;
        sweep_first_q <= range_q[FIELD_W-1:0];
        sweep_end_q <= range_end(range_q[FIELD_W-1:0], range_q[16+:FIELD_W]);
      end
    end

    always_comb begin
      for (int v = 0; v < int'(VECTORS); v++) begin
        vector_reset_o[v] = sweep_q && sweep_inside && !sweep_mine && sweep_vector_q == VEC_W'(v);
      end
    end

    assign write_busy_o = check_q || sweep_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int f = 0; f < int'(F); f++) begin
          queues_q[f]  <= (f == 0) ? PF_QUEUES_RESET : '0;
          vectors_q[f] <= (f == 0) ? PF_VECTORS_RESET : '0;
          ns_q[f]      <= (f == 0) ? NS_BITS : '0;
        end
        refused_q <= '0;
        for (int v = 0; v < int'(VECTORS); v++) begin
          owned_q[v] <= (v < int'(PF_VECTORS));
          owner_q[v] <= '0;
        end
      end else begin
        for (int f = 0; f < int'(F); f++) begin
          if (ns_write[f]) ns_q[f] <= merge(ns_q[f], write_data_i, write_strb_i, NS_BITS);
          if (check_q && check_last && 32'(range_fn_q) == f) begin
            refused_q[f] <= range_refused;
            if (range_taken && range_queues_q) queues_q[f] <= range_q;
            if (range_taken && !range_queues_q) vectors_q[f] <= range_q;
          end
        end
        if (sweep_q) begin
          for (int v = 0; v < int'(VECTORS); v++) begin
            if (sweep_vector_q == VEC_W'(v)) begin
              if (sweep_inside) begin
                owned_q[v] <= 1'b1;
                owner_q[v] <= sweep_fn_q;
              end else if (sweep_mine) begin
                owned_q[v] <= 1'b0;
              end
            end
          end
        end
      end
    end

    always_comb begin
      for (int f = 0; f < int'(F); f++) begin
        queues[f] = queues_q[f];
        vectors[f] = vectors_q[f];
        ns_attach[f] = ns_q[f];
      end
      for (int v = 0; v < int'(VECTORS); v++) begin
        vector_fn_o[v] = owner_q[v];
      end
    end

    assign refused = refused_q;
    assign vector_owned_o = owned_q;
  end else begin : g_single
    // One function owns every queue, vector and namespace
    always_comb begin
      queues[0] = {9'b0, 7'(CFG.io_queues), 9'b0, 7'd1};
      vectors[0] = {9'b0, 7'(VECTORS), 9'b0, 7'd0};
      ns_attach[0] = NS_BITS;
      for (int v = 0; v < int'(VECTORS); v++) begin
        vector_fn_o[v] = '0;
      end
    end
    assign refused = '0;
    assign vector_owned_o = '1;
    assign vector_reset_o = '0;
    assign write_busy_o = 1'b0;

    logic unused_writes;
    assign unused_writes = ^{ns_write, queues_write, vectors_write};
  end

  // CONFIGURATION OUT
  always_comb begin
    for (int f = 0; f < int'(F); f++) begin
      fn_cfg_o[f] = '0;
      fn_cfg_o[f].sq_base = SX_QID_W'(queues[f][FIELD_W-1:0]);
      fn_cfg_o[f].sq_count = SX_QCNT_W'(queues[f][16+:FIELD_W]);
      fn_cfg_o[f].vec_base = SX_VEC_W'(vectors[f][FIELD_W-1:0]);
      fn_cfg_o[f].vec_count = SX_VCNT_W'(vectors[f][16+:FIELD_W]);
      fn_cfg_o[f].arb_burst = arb_q[f][2:0];
      fn_cfg_o[f].wrr_low = arb_q[f][15:8];
      fn_cfg_o[f].wrr_medium = arb_q[f][23:16];
      fn_cfg_o[f].wrr_high = arb_q[f][31:24];
      fn_cfg_o[f].coal_enable = coal_q[f][0];
      fn_cfg_o[f].coal_threshold = coal_q[f][15:8];
      fn_cfg_o[f].coal_time = coal_q[f][23:16];
      fn_cfg_o[f].ns_attach = ns_attach[f][NAMESPACES-1:0];
    end
  end

  // READ DATA
  // The words of the function read are picked first and the register after,
  // so each register takes one pick by function. The PF aliases outside the
  // function blocks read through the same picks.
  logic [ADDR_W-1:0] read_word;
  logic              block_read;
  logic [  FN_W-1:0] read_fn;
  logic [       2:0] read_reg;
  logic              read_alias;
  logic [      31:0] read_status;
  logic [      31:0] read_queues;
  logic [      31:0] read_vectors;
  logic [      31:0] read_arb;
  logic [      31:0] read_coal;
  logic [      31:0] read_ns;
  logic [      31:0] read_cc;

  assign read_word = {read_addr_i[ADDR_W-1:2], 2'b00};
  assign block_read = (F > 1) && (read_addr_i[ADDR_W-1:8] == FN_BLOCK) &&
      (32'(read_addr_i[7:5]) < F);
  assign read_fn = block_read ? FN_W'(read_addr_i[7:5]) : '0;

  always_comb begin
    read_alias = 1'b1;
    read_reg = read_addr_i[4:2];
    if (!block_read) begin
      case (read_word)
        FW_CC: read_reg = 3'(FN_CC);
        CFG_ARB: read_reg = 3'(FN_ARB);
        CFG_COAL: read_reg = 3'(FN_COAL);
        default: read_alias = 1'b0;
      endcase
    end
  end

  always_comb begin
    read_status = '0;
    read_queues = '0;
    read_vectors = '0;
    read_arb = '0;
    read_coal = '0;
    read_ns = '0;
    read_cc = '0;
    for (int f = 0; f < int'(F); f++) begin
      if (F == 1 || 32'(read_fn) == f) begin
        read_status[0] = csts_i[f].rdy;
        read_status[1] = csts_i[f].cfs;
        read_status[3:2] = csts_i[f].shst;
        read_status[4] = enable_request[f];
        read_status[5] = shutdown_request[f];
        read_status[6] = drain_request[f];
        read_status[7] = refused[f];
        read_status[8] = cc_i[f].en;
        read_queues = queues[f];
        read_vectors = vectors[f];
        read_arb = arb_q[f];
        read_coal = coal_q[f];
        read_ns = ns_attach[f];
        read_cc = cc_i[f];
      end
    end
  end

  always_comb begin
    read_hit_o  = 1'b1;
    read_data_o = '0;
    if (block_read || read_alias) begin
      case (32'(read_reg))
        FN_STATUS: read_data_o = read_status;
        FN_QUEUES: read_data_o = read_queues;
        FN_VECTORS: read_data_o = read_vectors;
        FN_ARB: read_data_o = read_arb;
        FN_COAL: read_data_o = read_coal;
        FN_NS: read_data_o = read_ns;
        FN_CC: read_data_o = read_cc;
        default: ;
      endcase
    end else if (read_word == FW_FN_PENDING && F > 1) begin
      read_data_o = 32'(pending);
    end else begin
      read_hit_o = 1'b0;
    end
  end

  logic unused_ctl;
  assign unused_ctl = ^{ctl_i.start, ctl_i.fetch, ctl_i.run, ctl_i.flush, ctl_i.flr,
      write_addr_i[1:0], read_addr_i[1:0], csts_i};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_ctrl_single_function :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctrl_write));

  if (F > 1) begin : g_range_asserts
    a_range_write_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_resources.range_write |-> !g_resources.check_q && !g_resources.sweep_q);

    a_range_write_slow :
    assert property (@(posedge clk) disable iff (!rst_n) g_resources.range_write |-> write_slow_o);
  end

  a_fatal_set_by_event :
  assert property (@(posedge clk) disable iff (!rst_n) (fatal_q & ~$past(
      fatal_q
  ) & ~$past(
      fatal_event
  )) == '0);
`endif

endmodule
