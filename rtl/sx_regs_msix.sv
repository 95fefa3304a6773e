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

    output logic idle_o
);

  localparam int unsigned VECTORS = CFG.msix_vectors;
  localparam int unsigned VEC_W = $clog2(VECTORS);
  localparam int unsigned TABLE_W = 96;  // address low, address high, data
  localparam int unsigned MSG_DEPTH = 1;
  localparam int unsigned MSG_COUNT_W = $clog2(MSG_DEPTH + 1);

  // Vectors past 64 sit in flops beside the RAM, so the client's 65th vector
  // does not double the macro depth.
  localparam int unsigned RAM_VECTORS = (VECTORS > 64) ? 64 : VECTORS;
  localparam int unsigned EXTRA_VECTORS = VECTORS - RAM_VECTORS;

  // A table of 256 to 1,023 bits is grown to 32 entries, the size from which
  // the RAM wrappers place a macro. It costs less than the flops.
  localparam int unsigned TABLE_BITS = TABLE_W * RAM_VECTORS;
  localparam int unsigned TABLE_DEPTH =
      (TABLE_BITS >= 256 && TABLE_BITS < 1024 && RAM_VECTORS < 32) ? 32 : RAM_VECTORS;
  localparam int unsigned TABLE_ADDR_W = (TABLE_DEPTH > 1) ? $clog2(TABLE_DEPTH) : 1;

  function automatic logic [VECTORS-1:0] lowest_set(input logic [VECTORS-1:0] bits);
    logic [VECTORS-1:0] below;
    below = bits;
    for (int shift = 1; shift < int'(VECTORS); shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~(below << 1);
  endfunction

  typedef struct packed {
    sx_msix_msg_t    msg;
    logic [VEC_W-1:0] vector;
  } queued_msg_t;

  // FUNCTION STATE
  logic [VECTORS-1:0] mask_q;
  logic [VECTORS-1:0] pba_q;
  logic [VECTORS-1:0] granted_q;  // waiting for the table read
  logic [VECTORS-1:0] queued_q;  // granted and not yet issued on the host bus
  logic [VECTORS-1:0] valid_q;  // table entry written since reset or FLR
  logic               flr_clear;

  // GRANT OR PEND
  logic               mask_write;
  logic [VECTORS-1:0] mask_write_hit;
  logic [VECTORS-1:0] mask_next;
  logic               function_open;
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
  assign function_open = pcie_i.msix_en && !pcie_i.msix_fmask;
  assign flr_clear = ctl_i.clear && ctl_i.flr;

  // A mask write lands before a fire in the same cycle, so the fire sees the new mask.
  always_comb begin
    for (int v = 0; v < int'(VECTORS); v++) begin
      mask_write_hit[v] = mask_write && (32'(host_wvector_i) == v);
      fire_hit[v] = fire_valid_i && (32'(fire_vector_i) == v);
      issued_hit[v] = issued_valid_i && (32'(issued_vector_i) == v);
    end
  end

  assign mask_next = (mask_q & ~mask_write_hit) | (mask_write_hit & {VECTORS{host_wdata_i[32]}});
  assign open = ~mask_next & {VECTORS{function_open}};

  // Pending vectors leave one per cycle, lowest number first. An unmask write
  // or a fire on a pending open vector releases it at once as well.
  assign pending_open = pba_q & open & {VECTORS{ctl_i.run}};
  assign release_pick = lowest_set(pending_open);
  assign release_now = pending_open & (release_pick | mask_write_hit | fire_hit);

  // While ctl.run is low a vector that opens loses its PBA bit and its message,
  // and a fire is dropped. A drain drops every message, and after SHST 10b or
  // a disable nothing may be posted before the next enable, which must not
  // start with a message of the old one.
  assign stopped_drop = pba_q & open & {VECTORS{!ctl_i.run}};

  // A fire on an open vector whose message is still queued rides on that message.
  // The issue report comes one cycle late, so a message taken by the host mux in
  // the cycle a CQE was reported still counts as queued and follows that CQE.
  assign fire_merge = fire_hit & open & queued_q;
  assign grant = (fire_hit & open & ~fire_merge & {VECTORS{ctl_i.run}}) | release_now;
  assign pba_next = (pba_q & ~release_now & ~stopped_drop) |
      (fire_hit & ~open & {VECTORS{ctl_i.run}});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q   <= '1;
      pba_q    <= '0;
      queued_q <= '0;
    end else if (flr_clear) begin
      mask_q   <= '1;
      pba_q    <= '0;
      queued_q <= '0;
    end else begin
      mask_q   <= mask_next;
      pba_q    <= pba_next;
      queued_q <= ctl_i.clear ? '0 : ((queued_q & ~issued_hit) | grant);
    end
  end

  assign grant_o = grant;
  assign queued_open_o = queued_q & ~mask_q & {VECTORS{function_open}};

  assign mask_o = mask_q;
  assign pba_o = pba_q;

  // MESSAGE READ
  logic [    VECTORS-1:0] read_pick;
  logic [      VEC_W-1:0] read_vector;
  logic                   read_any;
  logic                   read_issue;
  logic                   read_in_flight_q;
  logic                   msg_push_ready;
  logic [MSG_COUNT_W-1:0] msg_count;

  sx_rr_arb #(
      .N(VECTORS)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (granted_q),
      .advance_i  (read_issue),
      .gnt_o      (read_pick),
      .gnt_idx_o  (read_vector),
      .gnt_valid_o(read_any)
  );

  // Host reads own the table port. A grant waits for a free cycle.
  assign read_issue = read_any && !host_re_i &&
      ((32'(msg_count) + 32'(read_in_flight_q)) < MSG_DEPTH);

  // A new grant in the cycle its earlier grant is read keeps the bit set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= '0;
      read_in_flight_q <= 1'b0;
    end else if (flr_clear) begin
      granted_q <= '0;
      read_in_flight_q <= 1'b0;
    end else begin
      granted_q <= (granted_q & ~(read_pick &{VECTORS{read_issue}})) | grant;
      read_in_flight_q <= read_issue;
    end
  end

  logic [VEC_W-1:0] read_vector_q;

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_vector_q <= read_vector;
    end
  end

  // TABLE RAM
  logic [TABLE_W-1:0] table_wdata;
  logic [TABLE_W-1:0] table_wmask;
  logic               table_we;
  logic               table_re;
  logic [  VEC_W-1:0] table_raddr;
  logic [TABLE_W-1:0] table_rdata;

  // An entry not written since reset or FLR reads as zero. Its first write
  // stores every word, with zeros in the dwords it does not carry, so FLR
  // clears the whole table by clearing the valid bits.
  logic               write_first;
  logic               read_valid_q;

  assign write_first = !valid_q[host_wvector_i];

  always_comb begin
    table_wdata = '0;
    table_wmask = '0;
    if (host_wword_i) begin
      table_wdata[95:64] = host_wdata_i[31:0] & {32{host_wdword_i[0]}};
      table_wmask[95:64] = {32{host_wdword_i[0]}};
    end else begin
      table_wdata[31:0]  = host_wdata_i[31:0] & {32{host_wdword_i[0]}};
      table_wdata[63:32] = host_wdata_i[63:32] & {32{host_wdword_i[1]}};
      table_wmask[31:0]  = {32{host_wdword_i[0]}};
      table_wmask[63:32] = {32{host_wdword_i[1]}};
    end
    if (write_first) begin
      table_wmask = '1;
    end
  end

  assign table_we = host_we_i && (host_wword_i ? host_wdword_i[0] : (host_wdword_i != '0));
  assign table_re = host_re_i || read_issue;
  assign table_raddr = host_re_i ? host_rvector_i : read_vector;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      read_valid_q <= 1'b0;
    end else begin
      if (flr_clear) begin
        valid_q <= '0;
      end else if (table_we) begin
        valid_q[host_wvector_i] <= 1'b1;
      end
      if (table_re) begin
        read_valid_q <= valid_q[table_raddr];
      end
    end
  end

  // A message read in the same cycle as a host write of that entry returns the old words.
  logic [TABLE_W-1:0] ram_rdata;
  logic ram_we;
  logic ram_re;

  assign ram_we = table_we && (32'(host_wvector_i) < RAM_VECTORS);
  assign ram_re = table_re && (32'(table_raddr) < RAM_VECTORS);

  sx_ram_1r1w #(
      .WIDTH(TABLE_W),
      .DEPTH(TABLE_DEPTH)
  ) u_table (
      .clk    (clk),
      .we_i   (ram_we),
      .waddr_i(TABLE_ADDR_W'(host_wvector_i)),
      .wdata_i(table_wdata),
      .wmask_i(table_wmask),
      .re_i   (ram_re),
      .raddr_i(TABLE_ADDR_W'(table_raddr)),
      .rdata_o(ram_rdata)
  );

  // VECTORS IN FLOPS
  // The read is registered like the RAM's, so these vectors keep the same
  // latency and the same old-words rule.
  if (EXTRA_VECTORS > 0) begin : g_extra
    logic [TABLE_W-1:0] extra_q[EXTRA_VECTORS];
    logic [TABLE_W-1:0] extra_rdata_q;
    logic extra_read_q;  // last read went to these flops

    always_ff @(posedge clk) begin
      for (int e = 0; e < int'(EXTRA_VECTORS); e++) begin
        if (table_we && 32'(host_wvector_i) == RAM_VECTORS + e) begin
          extra_q[e] <= (extra_q[e] & ~table_wmask) | (table_wdata & table_wmask);
        end
      end
      for (int e = 0; e < int'(EXTRA_VECTORS); e++) begin
        if (table_re && 32'(table_raddr) == RAM_VECTORS + e) begin
          extra_rdata_q <= extra_q[e];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        extra_read_q <= 1'b0;
      end else if (table_re) begin
        extra_read_q <= !ram_re;
      end
    end

    assign table_rdata = extra_read_q ? extra_rdata_q : ram_rdata;
  end else begin : g_no_extra
    assign table_rdata = ram_rdata;
  end

  assign table_rdata_o = read_valid_q ? table_rdata : '0;

  // MESSAGE QUEUE
  queued_msg_t msg_push;
  queued_msg_t msg_head;

  assign msg_push.msg.addr = table_rdata_o[63:0];
  assign msg_push.msg.data = table_rdata_o[95:64];
  assign msg_push.vector   = read_vector_q;

  sx_fifo #(
      .T    (queued_msg_t),
      .DEPTH(MSG_DEPTH)
  ) u_msg_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (flr_clear),
      .in_valid_i (read_in_flight_q),
      .in_ready_o (msg_push_ready),
      .in_data_i  (msg_push),
      .out_valid_o(msg_valid_o),
      .out_ready_i(msg_ready_i),
      .out_data_o (msg_head),
      .count_o    (msg_count)
  );

  assign msg_o = msg_head.msg;
  assign msg_vector_o = msg_head.vector;

  // A release in this cycle's write already counts as busy.
  assign idle_o = (granted_q == '0) && !read_in_flight_q && !msg_valid_o && (pending_open == '0);

  logic unused_inputs;
  assign unused_inputs = ^{pcie_i.bus_master_en, pcie_i.mps, pcie_i.mrrs, pcie_i.flr_req,
      ctl_i.start, ctl_i.fetch, ctl_i.drain, ctl_i.flush};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_no_grant_masked :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & mask_next) == '0);

  a_no_grant_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !function_open |-> grant == '0);

  a_merge_sets_no_pba :
  assert property (@(posedge clk) disable iff (!rst_n) (pba_next & fire_merge & ~pba_q) == '0);

  a_no_pend_on_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & pba_next) == '0);

  a_release_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(release_pick));

  a_read_granted :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> granted_q[read_vector]);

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
