// Firmware register file with the event queue and the mailbox answer queue.
module sx_regs_fw
  import sx_pkg::*;
#(
    parameter sx_cfg_t     CFG      = SX_CFG,
    parameter type         fw_req_t = sx_fw_req_t,
    parameter type         fw_rsp_t = sx_fw_rsp_t,
    parameter int unsigned Sources  = 6
) (
    input logic clk,
    input logic rst_n,

    input  fw_req_t fw_req_i,
    output fw_rsp_t fw_rsp_o,
    output logic    fw_irq_o,

    input  sx_ctl_t    ctl_i,
    input  sx_cc_t     cc_i,
    input  sx_csts_t   csts_i,
    output sx_fw_cfg_t fw_cfg_o,
    output logic       fw_enable_ack_o,
    output logic       fw_drain_ack_o,
    output logic       fw_flush_ack_o,

    output sx_hmb_cfg_t hmb_cfg_o,
    input  logic        hmb_busy_i,

    // events, lower source first within a cycle
    input logic      [Sources-1:0] ev_valid_i,
    input sx_event_t [Sources-1:0] ev_i,
    input logic                    ev_lost_i,  // dropped by a source before reaching the queue

    // mailbox
    input  logic           [                  1:0] mbx_count_i,
    input  logic           [$clog2(CFG.slots)-1:0] mbx_slot_i,
    output logic           [                  3:0] mbx_rd_index_o,
    input  logic           [                 31:0] mbx_rd_data_i,
    output logic                                   mbx_pop_o,
    output logic                                   mbx_answer_valid_o,
    input  logic                                   mbx_answer_ready_i,
    output sx_mbx_answer_t                         mbx_answer_o,
    output logic                                   park_valid_o,
    output logic           [$clog2(CFG.slots)-1:0] park_slot_o,

    output logic fatal_o
);

  localparam int unsigned SlotW = $clog2(CFG.slots);
  localparam int unsigned Vectors = CFG.msix_vectors;
  localparam int unsigned CdWords = (Vectors + 31) / 32;
  localparam int unsigned Namespaces = CFG.namespaces;
  localparam int unsigned AddrW = SX_FW_ADDR_W;
  localparam int unsigned EvDepth = 8;
  localparam int unsigned EvPtrW = $clog2(EvDepth);
  localparam int unsigned EvCountW = $clog2(EvDepth + 1);
  localparam int unsigned AnswerDepth = 2;
  localparam logic [1:0] RespOkay = 2'b00;

  // REGISTER MAP
  localparam logic [AddrW-1:0] FwStatus = 16'h000;
  localparam logic [AddrW-1:0] FwIrqEn = 16'h004;
  localparam logic [AddrW-1:0] FwCtrl = 16'h008;
  localparam logic [AddrW-1:0] FwCc = 16'h00C;
  localparam logic [AddrW-1:0] FwEvent = 16'h010;
  localparam logic [AddrW-1:0] FwEventLost = 16'h014;
  localparam logic [AddrW-1:0] MbxHead = 16'h020;
  localparam logic [AddrW-1:0] MbxPop = 16'h024;
  localparam logic [AddrW-1:0] MbxDw0 = 16'h028;
  localparam logic [AddrW-1:0] MbxAnswer = 16'h02C;
  localparam logic [AddrW-1:0] MbxPark = 16'h030;
  localparam logic [AddrW-1:0] MbxSqe = 16'h040;  // 16 dwords
  localparam logic [AddrW-1:0] CfgCap = 16'h100;
  localparam logic [AddrW-1:0] CfgMdts = 16'h104;
  localparam logic [AddrW-1:0] CfgArb = 16'h108;
  localparam logic [AddrW-1:0] CfgCoal = 16'h10C;
  localparam logic [AddrW-1:0] CfgTick = 16'h110;
  localparam logic [AddrW-1:0] CfgSgl = 16'h114;
  localparam logic [AddrW-1:0] CfgIvCd = 16'h120;  // one word per 32 vectors
  localparam logic [AddrW-1:0] HmbCtrl = 16'h180;
  localparam logic [AddrW-1:0] HmbListLo = 16'h184;
  localparam logic [AddrW-1:0] HmbListHi = 16'h188;
  localparam logic [AddrW-1:0] HmbCount = 16'h18C;
  localparam logic [AddrW-1:0] HmbPage = 16'h190;
  localparam logic [AddrW-1:0] NsTable = 16'h200;  // 16 bytes per namespace

  localparam logic [31:0] CfgCapReset = 32'h0000_0014;
  localparam logic [31:0] CfgArbReset = 32'h0000_0007;
  localparam logic [31:0] CfgTickReset = 32'd36000;
  localparam logic [31:0] CfgSglReset = 32'h0000_1100;

  // Writable bits of each configuration register
  localparam logic [31:0] CfgCapBits = 32'h0000_03FF;
  localparam logic [31:0] CfgMdtsBits = 32'h0000_000F;
  localparam logic [31:0] CfgArbBits = 32'hFFFF_FF07;
  localparam logic [31:0] CfgCoalBits = 32'h00FF_FF01;
  localparam logic [31:0] CfgTickBits = 32'h0000_FFFF;
  localparam logic [31:0] CfgSglBits = 32'h0000_FFFF;
  localparam logic [31:0] IrqEnBits = 32'h0000_004F;
  localparam logic [31:0] HmbListLoBits = 32'hFFFF_FFF0;
  localparam logic [31:0] HmbCountBits = 32'h0000_FFFF;
  localparam logic [31:0] HmbPageBits = 32'h0000_000F;

  // FW_CTRL bits
  localparam int unsigned CtrlEnableAck = 0;
  localparam int unsigned CtrlDrainAck = 1;
  localparam int unsigned CtrlFlushAck = 2;
  localparam logic [31:0] NsSizeHiBits = 32'h0000_00FF;
  localparam logic [31:0] NsFormatBits = 32'h0000_00F1;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb, input logic [31:0] bits);
    logic [31:0] byte_mask;
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{strb[b]}};
    end
    return ((old & ~byte_mask) | (data & byte_mask)) & bits;
  endfunction

  // Vector bits that exist in coalescing-disable word k
  function automatic logic [31:0] cd_bits(input int k);
    logic [31:0] bits;
    for (int b = 0; b < 32; b++) begin
      bits[b] = (32 * k + b < int'(Vectors));
    end
    return bits;
  endfunction

  // WRITE CHANNELS
  logic             aw_held_q;
  logic [AddrW-1:0] aw_addr_q;
  logic             w_held_q;
  logic [     31:0] w_data_q;
  logic [      3:0] w_strb_q;
  logic             b_valid_q;
  logic             answer_push_ready;
  logic             write_to_answer;
  logic             write_fire;

  assign write_to_answer = ({aw_addr_q[AddrW-1:2], 2'b00} == MbxAnswer);

  // An answer write waits for room in the answer queue, which delays B.
  assign write_fire = aw_held_q && w_held_q && !b_valid_q &&
      (!write_to_answer || answer_push_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      if (fw_req_i.aw_valid && !aw_held_q) begin
        aw_held_q <= 1'b1;
      end else if (write_fire) begin
        aw_held_q <= 1'b0;
      end

      if (fw_req_i.w_valid && !w_held_q) begin
        w_held_q <= 1'b1;
      end else if (write_fire) begin
        w_held_q <= 1'b0;
      end

      if (write_fire) begin
        b_valid_q <= 1'b1;
      end else if (fw_req_i.b_ready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fw_req_i.aw_valid && !aw_held_q) begin
      aw_addr_q <= fw_req_i.aw_addr;
    end
    if (fw_req_i.w_valid && !w_held_q) begin
      w_data_q <= fw_req_i.w_data;
      w_strb_q <= fw_req_i.w_strb;
    end
  end

  // WRITE DECODE
  logic [     AddrW-1:0] write_addr;
  logic                  write_irq_en;
  logic                  write_ctrl;
  logic                  write_pop;
  logic                  write_park;
  logic                  write_dw0;
  logic                  write_cfg_cap;
  logic                  write_cfg_mdts;
  logic                  write_cfg_arb;
  logic                  write_cfg_coal;
  logic                  write_cfg_tick;
  logic                  write_cfg_sgl;
  logic [   CdWords-1:0] write_iv_cd;
  logic [Namespaces-1:0] write_ns_lo;
  logic [Namespaces-1:0] write_ns_hi;
  logic [Namespaces-1:0] write_ns_format;

  assign write_addr = {aw_addr_q[AddrW-1:2], 2'b00};
  assign write_irq_en = write_fire && (write_addr == FwIrqEn);
  assign write_ctrl = write_fire && (write_addr == FwCtrl);
  assign write_pop = write_fire && (write_addr == MbxPop);
  assign write_park = write_fire && (write_addr == MbxPark);
  assign write_dw0 = write_fire && (write_addr == MbxDw0);
  assign write_cfg_cap = write_fire && (write_addr == CfgCap);
  assign write_cfg_mdts = write_fire && (write_addr == CfgMdts);
  assign write_cfg_arb = write_fire && (write_addr == CfgArb);
  assign write_cfg_coal = write_fire && (write_addr == CfgCoal);
  assign write_cfg_tick = write_fire && (write_addr == CfgTick);
  assign write_cfg_sgl = write_fire && (write_addr == CfgSgl);

  always_comb begin
    for (int k = 0; k < int'(CdWords); k++) begin
      write_iv_cd[k] = write_fire && (write_addr == CfgIvCd + AddrW'(4 * k));
    end
  end

  always_comb begin
    for (int n = 0; n < int'(Namespaces); n++) begin
      write_ns_lo[n] = write_fire && (write_addr == NsTable + AddrW'(16 * n));
      write_ns_hi[n] = write_fire && (write_addr == NsTable + AddrW'(16 * n + 4));
      write_ns_format[n] = write_fire && (write_addr == NsTable + AddrW'(16 * n + 8));
    end
  end

  // CONFIGURATION REGISTERS
  logic [31:0] irq_en_q;
  logic [31:0] dw0_q;
  logic [31:0] cfg_cap_q;
  logic [31:0] cfg_mdts_q;
  logic [31:0] cfg_arb_q;
  logic [31:0] cfg_coal_q;
  logic [31:0] cfg_tick_q;
  logic [31:0] cfg_sgl_q;
  logic [31:0] iv_cd_q[CdWords];
  logic [31:0] ns_lo_q[Namespaces];
  logic [31:0] ns_hi_q[Namespaces];
  logic [31:0] ns_format_q[Namespaces];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_en_q <= '0;
      dw0_q <= '0;
      cfg_cap_q <= CfgCapReset;
      cfg_mdts_q <= '0;
      cfg_arb_q <= CfgArbReset;
      cfg_coal_q <= '0;
      cfg_tick_q <= CfgTickReset;
      cfg_sgl_q <= CfgSglReset;
      for (int k = 0; k < int'(CdWords); k++) begin
        iv_cd_q[k] <= '0;
      end
      for (int n = 0; n < int'(Namespaces); n++) begin
        ns_lo_q[n] <= '0;
        ns_hi_q[n] <= '0;
        ns_format_q[n] <= '0;
      end
    end else begin
      if (write_irq_en) irq_en_q <= merge(irq_en_q, w_data_q, w_strb_q, IrqEnBits);
      if (write_dw0) dw0_q <= merge(dw0_q, w_data_q, w_strb_q, '1);
      if (write_cfg_cap) cfg_cap_q <= merge(cfg_cap_q, w_data_q, w_strb_q, CfgCapBits);
      if (write_cfg_mdts) cfg_mdts_q <= merge(cfg_mdts_q, w_data_q, w_strb_q, CfgMdtsBits);
      if (write_cfg_arb) cfg_arb_q <= merge(cfg_arb_q, w_data_q, w_strb_q, CfgArbBits);
      if (write_cfg_coal) cfg_coal_q <= merge(cfg_coal_q, w_data_q, w_strb_q, CfgCoalBits);
      if (write_cfg_tick) cfg_tick_q <= merge(cfg_tick_q, w_data_q, w_strb_q, CfgTickBits);
      if (write_cfg_sgl) cfg_sgl_q <= merge(cfg_sgl_q, w_data_q, w_strb_q, CfgSglBits);
      for (int k = 0; k < int'(CdWords); k++) begin
        if (write_iv_cd[k]) iv_cd_q[k] <= merge(iv_cd_q[k], w_data_q, w_strb_q, cd_bits(k));
      end
      for (int n = 0; n < int'(Namespaces); n++) begin
        if (write_ns_lo[n]) ns_lo_q[n] <= merge(ns_lo_q[n], w_data_q, w_strb_q, '1);
        if (write_ns_hi[n]) ns_hi_q[n] <= merge(ns_hi_q[n], w_data_q, w_strb_q, NsSizeHiBits);
        if (write_ns_format[n]) begin
          ns_format_q[n] <= merge(ns_format_q[n], w_data_q, w_strb_q, NsFormatBits);
        end
      end
    end
  end

  always_comb begin
    fw_cfg_o = '0;
    for (int n = 0; n < int'(Namespaces); n++) begin
      fw_cfg_o.ns[n].active = ns_format_q[n][0];
      fw_cfg_o.ns[n].lbads  = ns_format_q[n][7:4];
      fw_cfg_o.ns[n].nsze   = {ns_hi_q[n][7:0], ns_lo_q[n]};
    end
    fw_cfg_o.mdts = cfg_mdts_q[3:0];
    fw_cfg_o.cap_to = cfg_cap_q[7:0];
    fw_cfg_o.cap_dstrd = cfg_cap_q[9:8];
    fw_cfg_o.arb_burst = cfg_arb_q[2:0];
    fw_cfg_o.wrr_low = cfg_arb_q[15:8];
    fw_cfg_o.wrr_medium = cfg_arb_q[23:16];
    fw_cfg_o.wrr_high = cfg_arb_q[31:24];
    fw_cfg_o.coal_enable = cfg_coal_q[0];
    fw_cfg_o.coal_threshold = cfg_coal_q[15:8];
    fw_cfg_o.coal_time = cfg_coal_q[23:16];
    fw_cfg_o.coal_tick = cfg_tick_q[15:0];
    for (int v = 0; v < int'(Vectors); v++) begin
      fw_cfg_o.coal_disable[v] = iv_cd_q[v/32][v%32];
    end
    fw_cfg_o.sgl_zero_sc   = cfg_sgl_q[7:0];
    fw_cfg_o.sgl_bucket_sc = cfg_sgl_q[15:8];
  end

  // ENABLE HANDSHAKE
  logic enable_acked_q;
  logic enable_ack_q;
  logic enable_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_acked_q <= 1'b0;
      enable_ack_q   <= 1'b0;
    end else begin
      enable_ack_q <= write_ctrl && w_data_q[CtrlEnableAck];
      if (!cc_i.en) begin
        enable_acked_q <= 1'b0;
      end else if (write_ctrl && w_data_q[CtrlEnableAck]) begin
        enable_acked_q <= 1'b1;
      end
    end
  end

  assign enable_request  = cc_i.en && !csts_i.rdy && !enable_acked_q;
  assign fw_enable_ack_o = enable_ack_q;

  // DRAIN AND SHUTDOWN HANDSHAKES
  // A drain request lasts from the rise of ctl.drain to the first FW_CTRL[1].
  // A shutdown request lasts from a CC write that changes SHN to non-zero to
  // the first FW_CTRL[2].
  logic       drain_ack_q;
  logic       flush_ack_q;
  logic       drain_acked_q;
  logic       flush_acked_q;
  logic       drain_request;
  logic       shutdown_request;
  logic [1:0] shn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_ack_q   <= 1'b0;
      flush_ack_q   <= 1'b0;
      drain_acked_q <= 1'b0;
      flush_acked_q <= 1'b0;
      shn_q         <= SX_SHN_NONE;
    end else begin
      drain_ack_q <= write_ctrl && w_data_q[CtrlDrainAck];
      flush_ack_q <= write_ctrl && w_data_q[CtrlFlushAck];
      shn_q <= cc_i.shn;

      if (!ctl_i.drain) begin
        drain_acked_q <= 1'b0;
      end else if (write_ctrl && w_data_q[CtrlDrainAck]) begin
        drain_acked_q <= 1'b1;
      end

      if (cc_i.shn != shn_q) begin
        flush_acked_q <= 1'b0;
      end else if (write_ctrl && w_data_q[CtrlFlushAck]) begin
        flush_acked_q <= 1'b1;
      end
    end
  end

  assign drain_request = ctl_i.drain && !drain_acked_q;
  assign shutdown_request = (cc_i.shn != SX_SHN_NONE) && !flush_acked_q;
  assign fw_drain_ack_o = drain_ack_q;
  assign fw_flush_ack_o = flush_ack_q;

  // MAILBOX POP
  logic mbx_pop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbx_pop_q <= 1'b0;
    end else begin
      mbx_pop_q <= write_pop && (mbx_count_i != '0);
    end
  end

  assign mbx_pop_o = mbx_pop_q;

  // MAILBOX PARK
  logic park_valid_q;
  logic [SlotW-1:0] park_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_q <= 1'b0;
    end else begin
      park_valid_q <= write_park;
    end
  end

  always_ff @(posedge clk) begin
    if (write_park) begin
      park_slot_q <= w_data_q[16+:SlotW];
    end
  end

  assign park_valid_o = park_valid_q;
  assign park_slot_o  = park_slot_q;

  // ANSWER QUEUE
  sx_mbx_answer_t answer_push;
  logic [$clog2(AnswerDepth+1)-1:0] unused_answer_count;

  assign answer_push.slot = w_data_q[16+:SlotW];
  assign answer_push.status = w_data_q[14:0];
  assign answer_push.dw0 = dw0_q;

  sx_fifo #(
      .T    (sx_mbx_answer_t),
      .DEPTH(AnswerDepth)
  ) u_answer_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (ctl_i.clear),
      .in_valid_i (write_fire && write_to_answer),
      .in_ready_o (answer_push_ready),
      .in_data_i  (answer_push),
      .out_valid_o(mbx_answer_valid_o),
      .out_ready_i(mbx_answer_ready_i),
      .out_data_o (mbx_answer_o),
      .count_o    (unused_answer_count)
  );

  // READ CHANNELS
  logic             ar_held_q;
  logic [AddrW-1:0] ar_addr_q;
  logic             r_valid_q;
  logic [     31:0] r_data_q;
  logic             read_fire;
  logic             ar_mailbox_q;
  logic             ar_waited_q;
  logic [AddrW-1:0] read_addr;
  logic [     31:0] read_data;
  logic             read_event;
  logic             read_lost;

  // Mailbox entry dwords come from a RAM one cycle after their index, so
  // those reads answer after the address has been held for a cycle.
  assign read_addr = {ar_addr_q[AddrW-1:2], 2'b00};
  assign read_fire = ar_held_q && !r_valid_q && (!ar_mailbox_q || ar_waited_q);
  assign read_event = read_fire && (read_addr == FwEvent);
  assign read_lost = read_fire && (read_addr == FwEventLost);
  assign mbx_rd_index_o = ar_addr_q[5:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q   <= 1'b0;
      ar_waited_q <= 1'b0;
      r_valid_q   <= 1'b0;
    end else begin
      ar_waited_q <= ar_held_q && !read_fire;
      if (fw_req_i.ar_valid && !ar_held_q) begin
        ar_held_q <= 1'b1;
      end else if (read_fire) begin
        ar_held_q <= 1'b0;
      end

      if (read_fire) begin
        r_valid_q <= 1'b1;
      end else if (fw_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fw_req_i.ar_valid && !ar_held_q) begin
      ar_addr_q <= fw_req_i.ar_addr;
      ar_mailbox_q <= fw_req_i.ar_addr[AddrW-1:6] == MbxSqe[AddrW-1:6];
    end
    if (read_fire) begin
      r_data_q <= read_data;
    end
  end

  // EVENT QUEUE
  // Every event of a cycle is taken while there is room, lower source first.
  // Room is counted before a pop in the same cycle.
  sx_event_t                ev_mem_q   [EvDepth];
  logic      [  EvPtrW-1:0] ev_wptr_q;
  logic      [  EvPtrW-1:0] ev_rptr_q;
  logic      [EvCountW-1:0] ev_count_q;
  logic                     ev_lost_q;
  logic      [ Sources-1:0] ev_accept;
  logic      [EvCountW-1:0] ev_rank    [Sources];
  logic      [EvCountW-1:0] ev_room;
  logic      [EvCountW-1:0] ev_pushed;
  logic                     ev_dropped;
  logic                     ev_pop;
  sx_event_t                ev_head;

  assign ev_room = ctl_i.clear ? EvCountW'(EvDepth) : EvCountW'(EvDepth) - ev_count_q;
  assign ev_pop  = read_event && (ev_count_q != '0);
  assign ev_head = ev_mem_q[ev_rptr_q];

  always_comb begin
    ev_pushed  = '0;
    ev_dropped = 1'b0;
    for (int s = 0; s < int'(Sources); s++) begin
      ev_rank[s] = ev_pushed;
      ev_accept[s] = ev_valid_i[s] && (ev_pushed < ev_room);
      ev_dropped = ev_dropped || (ev_valid_i[s] && !ev_accept[s]);
      ev_pushed = ev_pushed + EvCountW'(ev_accept[s]);
    end
  end

  // A clear empties the queue before the events of its own cycle, which are
  // kept, so no event is lost to a clear.
  logic [EvPtrW-1:0] ev_base;

  assign ev_base = ctl_i.clear ? '0 : ev_wptr_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < int'(Sources); s++) begin
      if (ev_accept[s]) begin
        ev_mem_q[ev_base+EvPtrW'(ev_rank[s])] <= ev_i[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_wptr_q  <= '0;
      ev_rptr_q  <= '0;
      ev_count_q <= '0;
      ev_lost_q  <= 1'b0;
    end else if (ctl_i.clear) begin
      ev_wptr_q  <= EvPtrW'(ev_pushed);
      ev_rptr_q  <= '0;
      ev_count_q <= ev_pushed;
      ev_lost_q  <= ev_lost_i;
    end else begin
      ev_wptr_q  <= ev_wptr_q + EvPtrW'(ev_pushed);
      ev_rptr_q  <= ev_rptr_q + EvPtrW'(ev_pop);
      ev_count_q <= ev_count_q + ev_pushed - EvCountW'(ev_pop);
      ev_lost_q  <= (ev_lost_q && !read_lost) || ev_dropped || ev_lost_i;
    end
  end

  // FATAL ERRORS
  logic fatal_q;
  logic fatal_event;

  always_comb begin
    fatal_event = 1'b0;
    for (int s = 0; s < int'(Sources); s++) begin
      fatal_event = fatal_event || (ev_valid_i[s] && (ev_i[s].code inside {SX_EV_SQE_FETCH,
          SX_EV_CQE_WRITE, SX_EV_MSIX_WRITE}));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_q <= 1'b0;
    end else if (ctl_i.clear) begin
      fatal_q <= 1'b0;
    end else if (fatal_event) begin
      fatal_q <= 1'b1;
    end
  end

  assign fatal_o = fatal_q;

  // STATUS AND INTERRUPT
  logic [31:0] status;
  logic        fw_irq_q;

  always_comb begin
    status = '0;
    status[0] = (ev_count_q != '0);
    status[1] = (mbx_count_i != '0);
    status[2] = enable_request;
    status[3] = shutdown_request;
    status[5:4] = mbx_count_i;
    status[6] = drain_request;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_irq_q <= 1'b0;
    end else begin
      fw_irq_q <= |(status & irq_en_q & IrqEnBits);
    end
  end

  assign fw_irq_o = fw_irq_q;

  // HOST MEMORY BUFFER
  // The boot build has no HMB, so its registers read zero and hold no state.
  logic [31:0] hmb_read_data;

  if (CFG.hmb_enable) begin : g_hmb
    logic        write_ctrl_hmb;
    logic        write_list_lo;
    logic        write_list_hi;
    logic        write_count;
    logic        write_page;
    logic        setup_open;
    logic        enable_q;
    logic [31:0] list_lo_q;
    logic [31:0] list_hi_q;
    logic [31:0] count_q;
    logic [31:0] page_q;

    // The list registers take writes only while the HMB is off and settled.
    assign setup_open = !enable_q && !hmb_busy_i;
    assign write_ctrl_hmb = write_fire && (write_addr == HmbCtrl) && w_strb_q[0];
    assign write_list_lo = write_fire && (write_addr == HmbListLo) && setup_open;
    assign write_list_hi = write_fire && (write_addr == HmbListHi) && setup_open;
    assign write_count = write_fire && (write_addr == HmbCount) && setup_open;
    assign write_page = write_fire && (write_addr == HmbPage) && setup_open;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q  <= 1'b0;
        list_lo_q <= '0;
        list_hi_q <= '0;
        count_q   <= '0;
        page_q    <= '0;
      end else begin
        if (ctl_i.clear) begin
          enable_q <= 1'b0;
        end else if (write_ctrl_hmb) begin
          enable_q <= w_data_q[0];
        end
        if (write_list_lo) list_lo_q <= merge(list_lo_q, w_data_q, w_strb_q, HmbListLoBits);
        if (write_list_hi) list_hi_q <= merge(list_hi_q, w_data_q, w_strb_q, '1);
        if (write_count) count_q <= merge(count_q, w_data_q, w_strb_q, HmbCountBits);
        if (write_page) page_q <= merge(page_q, w_data_q, w_strb_q, HmbPageBits);
      end
    end

    assign hmb_cfg_o.enable = enable_q;
    assign hmb_cfg_o.list_addr = {list_hi_q, list_lo_q[31:4]};
    assign hmb_cfg_o.count = count_q[15:0];
    assign hmb_cfg_o.page_shift = page_q[3:0];

    always_comb begin
      case (read_addr)
        HmbCtrl:   hmb_read_data = {30'b0, hmb_busy_i, enable_q};
        HmbListLo: hmb_read_data = list_lo_q;
        HmbListHi: hmb_read_data = list_hi_q;
        HmbCount:  hmb_read_data = count_q;
        HmbPage:   hmb_read_data = page_q;
        default:   hmb_read_data = '0;
      endcase
    end
  end else begin : g_no_hmb
    logic unused_hmb;
    assign unused_hmb = hmb_busy_i;
    assign hmb_cfg_o = '0;
    assign hmb_read_data = '0;
  end

  // READ DATA
  logic [31:0] event_word;

  always_comb begin
    event_word = '0;
    if (ev_count_q != '0) begin
      event_word[31] = 1'b1;
      event_word[27:24] = ev_head.code;
      event_word[23] = ev_head.detail;
      event_word[16+:SX_QID_W] = ev_head.qid;
      event_word[15:0] = ev_head.info;
    end
  end

  always_comb begin
    read_data = hmb_read_data;
    if (read_addr >= MbxSqe && read_addr < MbxSqe + 16'h40) begin
      read_data = mbx_rd_data_i;
    end
    for (int k = 0; k < int'(CdWords); k++) begin
      if (read_addr == CfgIvCd + AddrW'(4 * k)) read_data = iv_cd_q[k];
    end
    for (int n = 0; n < int'(Namespaces); n++) begin
      if (read_addr == NsTable + AddrW'(16 * n)) read_data = ns_lo_q[n];
      if (read_addr == NsTable + AddrW'(16 * n + 4)) read_data = ns_hi_q[n];
      if (read_addr == NsTable + AddrW'(16 * n + 8)) read_data = ns_format_q[n];
    end
    case (read_addr)
      FwStatus: read_data = status;
      FwIrqEn: read_data = irq_en_q;
      FwCc: read_data = cc_i;
      FwEvent: read_data = event_word;
      FwEventLost: read_data = {31'b0, ev_lost_q};
      MbxHead: begin
        read_data[31] = (mbx_count_i != '0);
        read_data[16+:SlotW] = mbx_slot_i;
        read_data[1:0] = mbx_count_i;
      end
      MbxDw0: read_data = dw0_q;
      CfgCap: read_data = cfg_cap_q;
      CfgMdts: read_data = cfg_mdts_q;
      CfgArb: read_data = cfg_arb_q;
      CfgCoal: read_data = cfg_coal_q;
      CfgTick: read_data = cfg_tick_q;
      CfgSgl: read_data = cfg_sgl_q;
      default: ;
    endcase
  end

  // RESPONSES
  always_comb begin
    fw_rsp_o = '0;
    fw_rsp_o.aw_ready = !aw_held_q;
    fw_rsp_o.w_ready = !w_held_q;
    fw_rsp_o.b_valid = b_valid_q;
    fw_rsp_o.b_resp = RespOkay;
    fw_rsp_o.ar_ready = !ar_held_q;
    fw_rsp_o.r_valid = r_valid_q;
    fw_rsp_o.r_data = r_data_q;
    fw_rsp_o.r_resp = RespOkay;
  end

  logic unused_ctl;
  assign unused_ctl = ^{ctl_i.start, ctl_i.fetch, ctl_i.flush, ctl_i.flr, ctl_i.run, csts_i, ar_addr_q[1:0], aw_addr_q[1:0],
      w_data_q[31:16+SlotW], w_data_q[15]};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fw_req_i.aw_valid && aw_held_q |=> fw_req_i.aw_valid && $stable(
      fw_req_i.aw_addr
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fw_req_i.w_valid && w_held_q |=> fw_req_i.w_valid && $stable(
      fw_req_i.w_data
  ));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fw_req_i.ar_valid && ar_held_q |=> fw_req_i.ar_valid && $stable(
      fw_req_i.ar_addr
  ));

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_q && !fw_req_i.b_ready |=> b_valid_q);

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_q && !fw_req_i.r_ready |=> r_valid_q && $stable(
      r_data_q
  ));

  a_event_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ev_count_q) <= EvDepth);

  a_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_fire && write_to_answer |-> answer_push_ready);

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) mbx_pop_o |-> mbx_count_i != '0);
`endif

endmodule
