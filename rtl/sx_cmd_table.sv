// Command table, its read arbitration and dispatch to the FTL.
module sx_cmd_table
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG,
    parameter type ftl_cmd_t = sx_ftl_cmd_t
) (
    input logic clk,
    input logic rst_n,
    input logic run_i,
    input logic drain_i,

    // table write from the parser
    input logic write_valid_i,
    input logic [SX_SLOT_W-1:0] write_slot_i,
    input sx_cmd_entry_t write_entry_i,

    // slot queued for dispatch
    input logic queue_valid_i,
    input logic [SX_SLOT_W-1:0] queue_slot_i,

    // sx_prp reader
    input logic tbl_req_valid_i,
    output logic tbl_req_ready_o,
    input logic [SX_SLOT_W-1:0] tbl_req_slot_i,
    output logic tbl_rsp_valid_o,
    output sx_cmd_entry_t tbl_rsp_o,

    // FTL descriptors
    output logic ftl_cmd_valid_o,
    input logic ftl_cmd_ready_i,
    output ftl_cmd_t ftl_cmd_o,

    // queued slots released during a drain
    output logic drain_drop_valid_o,
    input logic drain_drop_ready_i,
    output logic [SX_SLOT_W-1:0] drain_drop_slot_o,

    output logic idle_o
);

  localparam int unsigned Slots = CFG.slots;
  localparam int unsigned SlotCountW = $clog2(Slots + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned EntryW = $bits(sx_cmd_entry_t);
  localparam int unsigned ReadPrp = 0;
  localparam int unsigned ReadDispatch = 1;

  typedef logic [SX_SLOT_W-1:0] slot_t;

  function automatic logic [7:0] opcode_of(input sx_opclass_e opclass);
    case (opclass)
      SX_OP_WRITE: return SX_NVM_WRITE;
      SX_OP_READ: return SX_NVM_READ;
      SX_OP_WZ: return SX_NVM_WRITE_ZEROES;
      SX_OP_DSM: return SX_NVM_DSM;
      default: return SX_NVM_FLUSH;
    endcase
  endfunction

  // DISPATCH QUEUE
  // Deep enough for every slot, because the parser has no backpressure.
  logic queue_in_ready;
  logic queue_out_valid;
  logic queue_pop;
  slot_t queue_head;
  logic [SlotCountW-1:0] queue_count;

  sx_fifo_ram #(
      .T    (slot_t),
      .DEPTH(Slots)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (queue_valid_i),
      .in_ready_o (queue_in_ready),
      .in_data_i  (queue_slot_i),
      .out_valid_o(queue_out_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  // READ ARBITRATION
  // Parser writes always win the single port. A write burst lasts at most one
  // entry per busy fetch tag, so a reader waits a bounded number of cycles.
  logic [1:0] read_req;
  logic [1:0] read_gnt;
  logic read_gnt_valid;
  logic [0:0] read_gnt_idx;
  logic read_go;
  logic dispatch_req;
  logic dispatch_go;
  logic [1:0] inflight;
  logic [OutCountW-1:0] out_count;
  logic out_in_ready;

  assign dispatch_req = queue_out_valid && run_i && !drain_i &&
      (32'(out_count) + 32'(inflight) < OutDepth);

  assign read_req[ReadPrp] = tbl_req_valid_i;
  assign read_req[ReadDispatch] = dispatch_req;

  sx_rr_arb #(
      .N(2)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (read_req),
      .advance_i  (read_go),
      .gnt_o      (read_gnt),
      .gnt_idx_o  (read_gnt_idx),
      .gnt_valid_o(read_gnt_valid)
  );

  assign read_go = read_gnt_valid && !write_valid_i;
  assign tbl_req_ready_o = read_gnt[ReadPrp] && !write_valid_i;
  assign dispatch_go = read_gnt[ReadDispatch] && !write_valid_i;

  assign drain_drop_valid_o = drain_i && queue_out_valid;
  assign drain_drop_slot_o = queue_head;
  assign queue_pop = dispatch_go || (drain_drop_valid_o && drain_drop_ready_i);

  // TABLE RAM
  logic ram_enable;
  slot_t ram_addr;
  logic [EntryW-1:0] ram_rdata;

  assign ram_enable = write_valid_i || read_go;
  assign ram_addr = write_valid_i ? write_slot_i : (read_gnt[ReadPrp] ? tbl_req_slot_i : queue_head);

  sx_ram_1p #(
      .WIDTH(EntryW),
      .DEPTH(Slots)
  ) u_ram (
      .clk    (clk),
      .en_i   (ram_enable),
      .we_i   (write_valid_i),
      .addr_i (ram_addr),
      .wdata_i(write_entry_i),
      .rdata_o(ram_rdata)
  );

  // READ PIPELINE
  logic read_valid_q;
  logic read_dispatch_q;
  slot_t read_slot_q;
  logic rsp_valid_q;
  logic rsp_dispatch_q;
  slot_t rsp_slot_q;
  sx_cmd_entry_t rsp_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_dispatch_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_dispatch_q <= 1'b0;
    end else begin
      read_valid_q <= read_go;
      read_dispatch_q <= dispatch_go;
      rsp_valid_q <= read_valid_q;
      rsp_dispatch_q <= read_valid_q && read_dispatch_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      read_slot_q <= queue_head;
    end
    if (read_valid_q) begin
      rsp_slot_q  <= read_slot_q;
      rsp_entry_q <= sx_cmd_entry_t'(ram_rdata);
    end
  end

  assign tbl_rsp_valid_o = rsp_valid_q && !rsp_dispatch_q;
  assign tbl_rsp_o = rsp_entry_q;
  assign inflight = 2'(read_valid_q && read_dispatch_q) + 2'(rsp_dispatch_q);

  // ABORT-ALL ON DRAIN
  // The FTL gets one abort-all when a drain starts, after every descriptor
  // already read from the table, so it returns a completion for every slot it
  // holds.
  logic drain_q;
  logic abort_pending_q;
  logic abort_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
      abort_pending_q <= 1'b0;
    end else begin
      drain_q <= drain_i;
      if (drain_i && !drain_q) begin
        abort_pending_q <= 1'b1;
      end else if (abort_push) begin
        abort_pending_q <= 1'b0;
      end
    end
  end

  assign abort_push = abort_pending_q && inflight == '0 && out_in_ready;

  // FTL DESCRIPTOR
  ftl_cmd_t out_cmd;
  logic out_push;
  logic out_valid;

  always_comb begin
    out_cmd = '0;
    if (abort_push) begin
      out_cmd.kind = SX_FTL_ABORT_ALL;
    end else begin
      out_cmd.kind = SX_FTL_CMD;
      out_cmd.slot = rsp_slot_q;
      out_cmd.sqid = rsp_entry_q.sqid;
      out_cmd.cid = rsp_entry_q.cid;
      out_cmd.opcode = opcode_of(rsp_entry_q.opclass);
      out_cmd.ns = rsp_entry_q.ns;
      out_cmd.slba = rsp_entry_q.slba;
      out_cmd.nlb = rsp_entry_q.nlb;
      out_cmd.attr = rsp_entry_q.attr;
    end
  end

  assign out_push = rsp_dispatch_q || abort_push;

  sx_fifo #(
      .T    (ftl_cmd_t),
      .DEPTH(OutDepth)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_cmd),
      .out_valid_o(out_valid),
      .out_ready_i(ftl_cmd_ready_i),
      .out_data_o (ftl_cmd_o),
      .count_o    (out_count)
  );

  assign ftl_cmd_valid_o = out_valid;

  // IDLE
  assign idle_o = !queue_out_valid && !read_valid_q && !rsp_valid_q && !out_valid &&
      !abort_pending_q;

  logic unused_signals;
  assign unused_signals = ^{read_gnt_idx, queue_count, rsp_entry_q.psdt, rsp_entry_q.dptr};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_valid_i |-> queue_in_ready);

  a_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_valid_i && read_go));

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_dispatch_q |-> out_in_ready);

  a_dispatch_opclass :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_dispatch_q |-> rsp_entry_q.opclass inside {SX_OP_FLUSH, SX_OP_WRITE, SX_OP_READ,
                                                     SX_OP_WZ, SX_OP_DSM});

  a_ftl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftl_cmd_valid_o && !ftl_cmd_ready_i |=> ftl_cmd_valid_o && $stable(
      ftl_cmd_o
  ));
`endif

endmodule
