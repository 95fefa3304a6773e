// MSI-X table, mask and pending bits, and the grant-or-pend decision.
module sx_regs_msix
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic clk,
    input logic rst_n,

    input sx_pcie_t pcie_i,
    input sx_ctl_t  ctl_i,

    // owner function of each vector, and a pulse for a vector that joins a range
    input logic [CFG.msix_vectors-1:0][SX_FN_W-1:0] vector_fn_i,
    input logic [CFG.msix_vectors-1:0]              vector_owned_i,
    input logic [CFG.msix_vectors-1:0]              vector_reset_i,

    // host table writes
    input logic                                host_we_i,
    input logic [$clog2(CFG.msix_vectors)-1:0] host_wvector_i,
    input logic                                host_wword_i,    // 0: address, 1: data and control
    input logic [                         1:0] host_wdword_i,   // dword enables
    input logic [                        63:0] host_wdata_i,

    // host table reads
    input  logic                                host_re_i,
    input  logic [$clog2(CFG.msix_vectors)-1:0] host_rvector_i,
    output logic [                        95:0] table_rdata_o,   // cycle after host_re_i
    output logic [        CFG.msix_vectors-1:0] mask_o,
    output logic [        CFG.msix_vectors-1:0] pba_o,

    // fires from sx_irq
    input logic                                fire_valid_i,
    input logic [$clog2(CFG.msix_vectors)-1:0] fire_vector_i,

    // granted messages to sx_irq
    output logic                                        msg_valid_o,
    input  logic                                        msg_ready_i,
    output sx_msix_msg_t                                msg_o,
    output logic         [$clog2(CFG.msix_vectors)-1:0] msg_vector_o,
    output logic         [        CFG.msix_vectors-1:0] grant_o,
    output logic         [        CFG.msix_vectors-1:0] queued_open_o, // open, message not issued

    // message writes accepted by the host mux, one cycle late
    input logic                                issued_valid_i,
    input logic [$clog2(CFG.msix_vectors)-1:0] issued_vector_i,

    output logic [CFG.functions-1:0] fn_active_o,
    output logic                     idle_o
);

  localparam int unsigned F = CFG.functions;
  localparam int unsigned VECTORS = CFG.msix_vectors;
  localparam int unsigned VEC_W = $clog2(VECTORS);
  localparam int unsigned MSG_DEPTH = 1;
  localparam int unsigned MSG_COUNT_W = $clog2(MSG_DEPTH + 1);
  localparam int unsigned FLAG_W = 4;

  // A table of 256 to 1,023 bits is grown to 32 entries, the size from which
  // the RAM wrappers place a macro. It costs less than the flops.
  function automatic int unsigned table_depth(input int unsigned width);
    return (width * VECTORS >= 256 && width * VECTORS < 1024 && VECTORS < 32) ? 32 : VECTORS;
  endfunction

  localparam int unsigned ADDRESS_DEPTH = table_depth(64);
  localparam int unsigned DATA_DEPTH = table_depth(32);
  localparam int unsigned ADDRESS_ADDR_W = (ADDRESS_DEPTH > 1) ? $clog2(ADDRESS_DEPTH) : 1;
  localparam int unsigned DATA_ADDR_W = (DATA_DEPTH > 1) ? $clog2(DATA_DEPTH) : 1;

  function automatic logic [VECTORS-1:0] lowest_set(input logic [VECTORS-1:0] bits);
    logic [VECTORS-1:0] below;
    below = bits;
    for (int shift = 1; shift < int'(VECTORS); shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~(below << 1);
  endfunction

  // Number of the lowest set bit, and whether any is set, from a tree of
  // pairs. It costs less than a prefix and a one-hot encoder.
  localparam int unsigned TREE = 1 << VEC_W;

  function automatic logic [VEC_W:0] lowest_index(input logic [VECTORS-1:0] bits);
    logic [ TREE-1:0] any;
    logic [VEC_W-1:0] index[TREE];
    any = TREE'(bits);
    for (int i = 0; i < int'(TREE); i++) begin
      index[i] = '0;
    end
    for (int level = 0; level < int'(VEC_W); level++) begin
      for (int i = 0; i < int'(TREE >> (level + 1)); i++) begin
        index[i] = any[2*i] ? index[2*i] : (index[2*i+1] | (VEC_W'(1) << level));
        any[i] = any[2*i] || any[2*i+1];
      end
    end
    return {any[0], index[0]};
  endfunction

  typedef struct packed {
    sx_msix_msg_t    msg;
    logic [VEC_W-1:0] vector;
  } queued_msg_t;

  // VECTOR STATE
  logic [VECTORS-1:0] mask_q;
  logic [VECTORS-1:0] pba_q;
  logic [VECTORS-1:0] granted_q;  // waiting for the table read
  logic [VECTORS-1:0] queued_q;  // granted and not yet issued on the host bus
  logic [VECTORS-1:0] valid_q;  // table entry written since reset, FLR or joining a range
  logic               write_pending;  // host table write on its way to the RAMs

  // OWNER FUNCTION
  // Each vector takes the MSI-X enable, function mask, run, clear and FLR of
  // its owner. A vector of no function is closed and never granted.
  logic [      F-1:0] fn_open;
  logic [      F-1:0] fn_flr;
  logic [ FLAG_W-1:0] fn_flags[F];  // open, run, clear, FLR
  logic [VECTORS-1:0] owner                                                               [F];
  logic [VECTORS-1:0] function_open;
  logic [VECTORS-1:0] vector_run;
  logic [VECTORS-1:0] vector_clear;
  logic [VECTORS-1:0] vector_flr;
  logic [VECTORS-1:0] wipe;  // FLR of the owner, or the vector joins a range

  // A PF FLR is a global drain and clears every function. The four flags of
  // a function are taken by each vector in one pick.
  always_comb begin
    for (int f = 0; f < int'(F); f++) begin
      fn_open[f] = pcie_i.msix_en[f] && !pcie_i.msix_fmask[f];
      fn_flr[f] = (ctl_i.clear[f] && ctl_i.flr[f]) ||
          (F > 1 && ctl_i.all && ((ctl_i.clear & ctl_i.flr) != '0));
      fn_flags[f] = {fn_flr[f], ctl_i.clear[f] || (F > 1 && ctl_i.all && ctl_i.clear != '0),
          ctl_i.run[f], fn_open[f]};
    end
    for (int v = 0; v < int'(VECTORS); v++) begin
      logic [FLAG_W-1:0] flags;
      flags = (vector_owned_i[v] && (F == 1 || 32'(vector_fn_i[v]) < F)) ?
          fn_flags[(F == 1) ? 0 : vector_fn_i[v]] : '0;
      function_open[v] = flags[0];
      vector_run[v] = flags[1];
      vector_clear[v] = flags[2];
      vector_flr[v] = flags[3];
      for (int f = 0; f < int'(F); f++) begin
        owner[f][v] = vector_owned_i[v] && (F == 1 || 32'(vector_fn_i[v]) == f);
      end
    end
  end

  assign wipe = vector_flr | vector_reset_i;

  // GRANT OR PEND
  logic               mask_write;
  logic [VECTORS-1:0] write_hit;  // host write vector decoded
  logic [VECTORS-1:0] mask_write_hit;
  logic [VECTORS-1:0] mask_next;
  logic [VECTORS-1:0] open;
  logic [VECTORS-1:0] fire_hit;
  logic [VECTORS-1:0] fire_merge;
  logic [VECTORS-1:0] issued_hit;
  logic [VECTORS-1:0] pending_open;
  logic [VECTORS-1:0] release_pick;
  logic [VECTORS-1:0] release_now;
  logic [VECTORS-1:0] stopped_drop;
  logic [VECTORS-1:0] grant;
  logic [VECTORS-1:0] pba_next;

  assign mask_write = host_we_i && host_wword_i && host_wdword_i[1];

  // A mask write lands before a fire in the same cycle, so the fire sees the new mask.
  always_comb begin
    for (int v = 0; v < int'(VECTORS); v++) begin
      write_hit[v] = (32'(host_wvector_i) == v);
      mask_write_hit[v] = mask_write && write_hit[v];
      fire_hit[v] = fire_valid_i && (32'(fire_vector_i) == v);
      issued_hit[v] = issued_valid_i && (32'(issued_vector_i) == v);
    end
  end

  assign mask_next = (mask_q & ~mask_write_hit) | (mask_write_hit & {VECTORS{host_wdata_i[32]}});
  assign open = ~mask_next & function_open;

  // Pending vectors leave one per cycle, lowest number first. An unmask write
  // or a fire on a pending open vector releases it at once as well.
  assign pending_open = pba_q & open & vector_run;
  assign release_pick = lowest_set(pending_open);
  assign release_now = pending_open & (release_pick | mask_write_hit | fire_hit);

  // While ctl.run is low a vector that opens loses its PBA bit and its message,
  // and a fire is dropped. A drain drops every message, and after SHST 10b or
  // a disable nothing may be posted before the next enable, which must not
  // start with a message of the old one.
  assign stopped_drop = pba_q & open & ~vector_run;

  // A fire on an open vector whose message is still queued rides on that message.
  // The issue report comes one cycle late, so a message taken by the host mux in
  // the cycle a CQE was reported still counts as queued and follows that CQE.
  assign fire_merge = fire_hit & open & queued_q;
  assign grant = (fire_hit & open & ~fire_merge & vector_run) | release_now;
  assign pba_next = (pba_q & ~release_now & ~stopped_drop) | (fire_hit & ~open & vector_run);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q   <= '1;
      pba_q    <= '0;
      queued_q <= '0;
    end else begin
      mask_q   <= mask_next | wipe;
      pba_q    <= pba_next & ~wipe;
      queued_q <= ((queued_q & ~issued_hit) | grant) & ~vector_clear & ~wipe;
    end
  end

  assign grant_o = grant;
  assign queued_open_o = queued_q & ~mask_q & function_open;

  assign mask_o = mask_q;
  assign pba_o = pba_q;

  // MESSAGE READ
  logic [    VECTORS-1:0] read_pick;
  logic [      VEC_W-1:0] read_vector;
  logic                   read_any;
  logic [      VEC_W-1:0] first_vector;
  logic                   masked_any;
  logic [      VEC_W-1:0] masked_vector;
  logic                   read_issue;
  logic                   read_in_flight_q;
  logic [      VEC_W-1:0] read_vector_q;
  logic [    SX_FN_W-1:0] read_fn;  // owner of the vector read
  logic                   read_fn_flr;
  logic                   read_owned;
  logic                   read_dropped;
  logic                   msg_push_ready;
  logic [MSG_COUNT_W-1:0] msg_count;
  logic [    VECTORS-1:0] read_mask;
  logic [    VECTORS-1:0] masked_granted;
  logic [      VEC_W-1:0] read_last_q;  // vector of the last read

  // Round robin over the granted vectors. The pick after vector p starts at
  // p + 1, so the last vector read is kept as a number and the mask above it
  // decoded from that, which costs less than a mask register and its prefix.
  always_comb begin
    for (int v = 0; v < int'(VECTORS); v++) begin
      read_mask[v] = (32'(v) > 32'(read_last_q));
    end
  end

  assign masked_granted = granted_q & read_mask;
  assign {masked_any, masked_vector} = lowest_index(masked_granted);
  assign {read_any, first_vector} = lowest_index(granted_q);
  assign read_vector = masked_any ? masked_vector : first_vector;

  always_comb begin
    for (int v = 0; v < int'(VECTORS); v++) begin
      read_pick[v] = read_any && (32'(read_vector) == v);
    end
  end

  // After reset the mask is empty and the lowest granted vector goes first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_last_q <= VEC_W'(VECTORS - 1);
    end else if (read_issue) begin
      read_last_q <= read_vector;
    end
  end

  // Host reads own the table port. A grant waits for a free cycle.
  assign read_issue = read_any && !host_re_i && !write_pending &&
      ((32'(msg_count) + 32'(read_in_flight_q)) < MSG_DEPTH);

  // Selects by vector number are and-or trees on a decoded number, which
  // cost less than index muxes.
  always_comb begin
    read_fn = '0;
    read_owned = 1'b0;
    for (int v = 0; v < int'(VECTORS); v++) begin
      if (read_vector_q == VEC_W'(v)) begin
        read_fn = read_fn | vector_fn_i[v];
        read_owned = read_owned | vector_owned_i[v];
      end
    end
  end

  always_comb begin
    read_fn_flr = 1'b0;
    for (int f = 0; f < int'(F); f++) begin
      if (F == 1 || 32'(read_fn) == f) read_fn_flr = fn_flr[f];
    end
  end

  // A new grant in the cycle its earlier grant is read keeps the bit set. An
  // FLR drops the reads and messages of its function.
  assign read_dropped = read_in_flight_q && read_owned && read_fn_flr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= '0;
      read_in_flight_q <= 1'b0;
    end else begin
      granted_q <= ((granted_q & ~(read_pick &{VECTORS{read_issue}})) | grant) & ~wipe;
      read_in_flight_q <= read_issue && ((read_pick & vector_flr) == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_vector_q <= read_vector;
    end
  end

  // TABLE RAMS
  // Message address and data sit in RAMs of their own, so a write of either
  // is a write enable and no write mask has to reach every macro. An entry
  // not written since reset, FLR or joining a range reads as zero. Its first
  // write stores zeros in the dwords it does not carry, so a wipe clears the
  // entry by clearing its valid bit.
  logic               table_we;
  logic               table_re;
  logic [  VEC_W-1:0] table_raddr;
  logic               read_valid_q;
  logic               write_first;
  logic [        1:0] address_dword;
  logic               data_dword;
  logic [       63:0] address_rdata;
  logic [       31:0] data_rdata;

  assign table_we = host_we_i && (host_wword_i ? host_wdword_i[0] : (host_wdword_i != '0));
  assign table_re = host_re_i || read_issue;
  assign table_raddr = host_re_i ? host_rvector_i : read_vector;
  assign write_first = ((write_hit & valid_q) == '0);
  assign address_dword = host_wword_i ? 2'b00 : host_wdword_i;
  assign data_dword = host_wword_i && host_wdword_i[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      read_valid_q <= 1'b0;
    end else begin
      for (int v = 0; v < int'(VECTORS); v++) begin
        if (wipe[v]) begin
          valid_q[v] <= 1'b0;
        end else if (table_we && write_hit[v]) begin
          valid_q[v] <= 1'b1;
        end
      end
      if (table_re) begin
        read_valid_q <= valid_q[table_raddr];
      end
    end
  end

  // WRITE REGISTER
  // On the client build the data RAM is folded in two, and its lane select,
  // the low bit of the vector, would load the mask bit decode with 64 macro
  // pins. There the host write reaches the RAMs a cycle after its valid bit,
  // from registers that drive nothing else. A message read waits while it
  // is pending, and sx_regs holds the BAR read issue in the cycle that would
  // meet it, so no read sees a valid entry with the old words. With one
  // function the write goes straight to the RAMs.
  logic             ram_write;
  logic [VEC_W-1:0] ram_vector;
  logic [     63:0] ram_data;
  logic [      1:0] address_write;  // dword written, or zeroed by a first write
  logic [      1:0] address_keep;  // dword carries host data
  logic             data_write;
  logic             data_keep;

  if (F > 1) begin : g_write_register
    logic             pending_q;
    logic [VEC_W-1:0] vector_q;
    logic [     63:0] data_q;
    logic [      1:0] address_write_q;
    logic [      1:0] address_keep_q;
    logic             data_write_q;
    logic             data_keep_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q <= 1'b0;
      end else begin
        pending_q <= table_we;
      end
    end

    always_ff @(posedge clk) begin
      if (table_we) begin
        vector_q        <= host_wvector_i;
        data_q          <= host_wdata_i;
        address_write_q <= address_dword | {2{write_first}};
        address_keep_q  <= address_dword;
        data_write_q    <= data_dword || write_first;
        data_keep_q     <= data_dword;
      end
    end

    assign write_pending = pending_q;
    assign ram_write = pending_q;
    assign ram_vector = vector_q;
    assign ram_data = data_q;
    assign address_write = address_write_q;
    assign address_keep = address_keep_q;
    assign data_write = data_write_q;
    assign data_keep = data_keep_q;
  end else begin : g_write_direct
    assign write_pending = 1'b0;
    assign ram_write = table_we;
    assign ram_vector = host_wvector_i;
    assign ram_data = host_wdata_i;
    assign address_write = address_dword | {2{write_first}};
    assign address_keep = address_dword;
    assign data_write = data_dword || write_first;
    assign data_keep = data_dword;
  end

  sx_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(ADDRESS_DEPTH)
  ) u_address (
      .clk    (clk),
      .we_i   (ram_write && (address_write != '0)),
      .waddr_i(ADDRESS_ADDR_W'(ram_vector)),
      .wdata_i({ram_data[63:32] & {32{address_keep[1]}}, ram_data[31:0] & {32{address_keep[0]}}}),
      .wmask_i({{32{address_write[1]}}, {32{address_write[0]}}}),
      .re_i   (table_re),
      .raddr_i(ADDRESS_ADDR_W'(table_raddr)),
      .rdata_o(address_rdata)
  );

  sx_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .clk    (clk),
      .we_i   (ram_write && data_write),
      .waddr_i(DATA_ADDR_W'(ram_vector)),
      .wdata_i(ram_data[31:0] & {32{data_keep}}),
      .wmask_i('1),
      .re_i   (table_re),
      .raddr_i(DATA_ADDR_W'(table_raddr)),
      .rdata_o(data_rdata)
  );

  assign table_rdata_o = read_valid_q ? {data_rdata, address_rdata} : '0;

  // MESSAGE QUEUE
  queued_msg_t msg_push;
  queued_msg_t msg_head;
  logic        msg_flush;

  assign msg_push.msg.fn   = read_fn;
  assign msg_push.msg.addr = table_rdata_o[63:0];
  assign msg_push.msg.data = table_rdata_o[95:64];
  assign msg_push.vector   = read_vector_q;

  sx_fifo #(
      .T    (queued_msg_t),
      .DEPTH(MSG_DEPTH)
  ) u_msg_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (msg_flush),
      .in_valid_i (read_in_flight_q && !read_dropped),
      .in_ready_o (msg_push_ready),
      .in_data_i  (msg_push),
      .out_valid_o(msg_valid_o),
      .out_ready_i(msg_ready_i),
      .out_data_o (msg_head),
      .count_o    (msg_count)
  );

  // The queue holds one message, so a flush never meets a push.
  always_comb begin
    msg_flush = 1'b0;
    for (int f = 0; f < int'(F); f++) begin
      if (fn_flr[f] && (F == 1 || 32'(msg_head.msg.fn) == f)) msg_flush = msg_valid_o;
    end
  end

  assign msg_o = msg_head.msg;
  assign msg_vector_o = msg_head.vector;

  // A release in this cycle's write already counts as busy.
  assign idle_o = (granted_q == '0) && !read_in_flight_q && !msg_valid_o && (pending_open == '0);

  always_comb begin
    for (int f = 0; f < int'(F); f++) begin
      fn_active_o[f] = ((owner[f] & (granted_q | pending_open)) != '0) ||
          (read_in_flight_q && read_owned && (F == 1 || 32'(read_fn) == f)) ||
          (msg_valid_o && (F == 1 || 32'(msg_head.msg.fn) == f));
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{pcie_i.bus_master_en, pcie_i.mps, pcie_i.mrrs, pcie_i.flr_req,
      ctl_i.start, ctl_i.fetch, ctl_i.drain, ctl_i.flush};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_no_grant_masked :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & mask_next) == '0);

  a_no_grant_closed :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~function_open) == '0);

  a_merge_sets_no_pba :
  assert property (@(posedge clk) disable iff (!rst_n) (pba_next & fire_merge & ~pba_q) == '0);

  a_no_pend_on_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & pba_next) == '0);

  a_release_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(release_pick));

  a_read_granted :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> granted_q[read_vector]);

  a_read_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_pick));

  a_read_pick_any :
  assert property (@(posedge clk) disable iff (!rst_n) read_any == (read_pick != '0));

  a_msg_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_in_flight_q |-> msg_push_ready);

  a_fire_vector_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_valid_i |-> 32'(fire_vector_i) < VECTORS);

  a_write_vector_range :
  assert property (@(posedge clk) disable iff (!rst_n) host_we_i |-> 32'(host_wvector_i) < VECTORS);

  a_read_vector_range :
  assert property (@(posedge clk) disable iff (!rst_n) host_re_i |-> 32'(host_rvector_i) < VECTORS);
`endif

endmodule
