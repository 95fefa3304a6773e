// Firmware register file with the event queue and the mailbox answer queue.
module sx_regs_fw
  import sx_pkg::*;
#(
    parameter sx_cfg_t     CFG      = SX_CFG,
    parameter type         fw_req_t = sx_fw_req_t,
    parameter type         fw_rsp_t = sx_fw_rsp_t,
    parameter int unsigned SOURCES  = 6
) (
    input logic clk,
    input logic rst_n,

    input  fw_req_t fw_req_i,
    output fw_rsp_t fw_rsp_o,
    output logic    fw_irq_o,

    input  sx_ctl_t                        ctl_i,
    input  sx_cc_t     [CFG.functions-1:0] cc_i,
    input  sx_csts_t   [CFG.functions-1:0] csts_i,
    output sx_fw_cfg_t                     fw_cfg_o,
    output logic       [CFG.functions-1:0] fw_enable_ack_o,
    output logic       [CFG.functions-1:0] fw_drain_ack_o,
    output logic       [CFG.functions-1:0] fw_flush_ack_o,
    input  logic       [CFG.functions-1:0] fw_flush_request_i,
    output logic                           enable_write_o,      // enable acknowledgement waiting
    input  logic                           enable_hold_i,       // and held back this cycle
    output logic       [      SX_FN_W-1:0] enable_fn_o,

    output logic [CFG.msix_vectors-1:0][SX_FN_W-1:0] vector_fn_o,
    output logic [CFG.msix_vectors-1:0]              vector_owned_o,
    output logic [CFG.msix_vectors-1:0]              vector_reset_o,

    output sx_hmb_cfg_t hmb_cfg_o,
    input  logic        hmb_busy_i,

    // events, lower source first within a cycle
    input logic      [SOURCES-1:0] ev_valid_i,
    input sx_event_t [SOURCES-1:0] ev_i,
    input logic                    ev_lost_i,   // dropped by a source before reaching the queue

    // mailbox
    input  logic           [                  1:0] mbx_count_i,
    input  logic           [$clog2(CFG.slots)-1:0] mbx_slot_i,
    input  logic           [          SX_FN_W-1:0] mbx_fn_i,
    output logic           [                  3:0] mbx_rd_index_o,
    input  logic           [                 31:0] mbx_rd_data_i,
    output logic                                   mbx_pop_o,
    output logic                                   mbx_answer_valid_o,
    input  logic                                   mbx_answer_ready_i,
    output sx_mbx_answer_t                         mbx_answer_o,
    output logic                                   park_valid_o,
    output logic           [$clog2(CFG.slots)-1:0] park_slot_o,

    output logic [CFG.functions-1:0] cfs_o,
    output logic [CFG.functions-1:0] fatal_o
);

  localparam int unsigned F = CFG.functions;
  localparam int unsigned SLOT_W = $clog2(CFG.slots);
  localparam int unsigned VECTORS = CFG.msix_vectors;
  localparam int unsigned CD_WORDS = (VECTORS + 31) / 32;
  localparam int unsigned NAMESPACES = CFG.namespaces;
  localparam int unsigned ADDR_W = SX_FW_ADDR_W;
  localparam int unsigned EV_DEPTH = (F > 1) ? 16 : 8;
  localparam int unsigned ANSWER_DEPTH = 2;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // REGISTER MAP
  localparam logic [ADDR_W-1:0] FW_STATUS = 16'h000;
  localparam logic [ADDR_W-1:0] FW_IRQ_EN = 16'h004;
  localparam logic [ADDR_W-1:0] FW_EVENT = 16'h010;
  localparam logic [ADDR_W-1:0] FW_EVENT_LOST = 16'h014;
  localparam logic [ADDR_W-1:0] FW_EVENT_COUNT = 16'h01C;
  localparam logic [ADDR_W-1:0] MBX_HEAD = 16'h020;
  localparam logic [ADDR_W-1:0] MBX_POP = 16'h024;
  localparam logic [ADDR_W-1:0] MBX_DW0 = 16'h028;
  localparam logic [ADDR_W-1:0] MBX_ANSWER = 16'h02C;
  localparam logic [ADDR_W-1:0] MBX_PARK = 16'h030;
  localparam logic [ADDR_W-1:0] MBX_SQE = 16'h040;  // 16 dwords
  localparam logic [ADDR_W-1:0] CFG_CAP = 16'h100;
  localparam logic [ADDR_W-1:0] CFG_MDTS = 16'h104;
  localparam logic [ADDR_W-1:0] CFG_TICK = 16'h110;
  localparam logic [ADDR_W-1:0] CFG_SGL = 16'h114;
  localparam logic [ADDR_W-1:0] CFG_IV_CD = 16'h120;  // one word per 32 vectors
  localparam logic [ADDR_W-1:0] HMB_CTRL = 16'h180;
  localparam logic [ADDR_W-1:0] HMB_LIST_LO = 16'h184;
  localparam logic [ADDR_W-1:0] HMB_LIST_HI = 16'h188;
  localparam logic [ADDR_W-1:0] HMB_COUNT = 16'h18C;
  localparam logic [ADDR_W-1:0] HMB_PAGE = 16'h190;
  localparam logic [ADDR_W-1:0] NS_TABLE = 16'h200;  // 16 bytes per namespace

  localparam logic [31:0] CFG_CAP_RESET = 32'h0000_0014;
  localparam logic [31:0] CFG_TICK_RESET = 32'd36000;
  localparam logic [31:0] CFG_SGL_RESET = 32'h0000_1100;

  // Writable bits of each configuration register
  localparam logic [31:0] CFG_CAP_BITS = 32'h0000_03FF;
  localparam logic [31:0] CFG_MDTS_BITS = 32'h0000_000F;
  localparam logic [31:0] CFG_TICK_BITS = 32'h0000_FFFF;
  localparam logic [31:0] CFG_SGL_BITS = 32'h0000_FFFF;
  localparam logic [31:0] IRQ_EN_BITS = (F > 1) ? 32'h0000_00CF : 32'h0000_004F;
  localparam logic [31:0] HMB_LIST_LO_BITS = 32'hFFFF_FFF0;
  localparam logic [31:0] HMB_COUNT_BITS = 32'h0000_FFFF;
  localparam logic [31:0] HMB_PAGE_BITS = 32'h0000_000F;

  localparam logic [31:0] NS_SIZE_HI_BITS = 32'h0000_00FF;
  localparam logic [31:0] NS_FORMAT_BITS = 32'h0000_00F1;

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
      bits[b] = (32 * k + b < int'(VECTORS));
    end
    return bits;
  endfunction

  // WRITE CHANNELS
  logic              aw_held_q;
  logic [ADDR_W-1:0] aw_addr_q;
  logic              w_held_q;
  logic [      31:0] w_data_q;
  logic [       3:0] w_strb_q;
  logic              b_valid_q;
  logic              b_wait_q;
  logic              answer_push_ready;
  logic              write_to_answer;
  logic              write_fire;
  logic              write_slow;
  logic              write_busy;
  logic              write_enable;

  assign write_to_answer = ({aw_addr_q[ADDR_W-1:2], 2'b00} == MBX_ANSWER);

  // An answer write waits for room in the answer queue, which delays B. An
  // enable acknowledgement waits while the BAR side holds the admin queue
  // RAM, and B of a resource write waits for the range check and sweep.
  assign write_fire = aw_held_q && w_held_q && !b_valid_q && !b_wait_q &&
      (!write_to_answer || answer_push_ready) && !(write_enable && enable_hold_i);
  assign enable_write_o = aw_held_q && w_held_q && !b_valid_q && !b_wait_q && write_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_wait_q  <= 1'b0;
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

      b_wait_q <= (write_fire && write_slow) || (b_wait_q && write_busy);
      if ((write_fire && !write_slow) || (b_wait_q && !write_busy)) begin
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
  logic [    ADDR_W-1:0] write_addr;
  logic                  write_irq_en;
  logic                  write_pop;
  logic                  write_park;
  logic                  write_dw0;
  logic                  write_cfg_cap;
  logic                  write_cfg_mdts;
  logic                  write_cfg_tick;
  logic                  write_cfg_sgl;
  logic [  CD_WORDS-1:0] write_iv_cd;
  logic [NAMESPACES-1:0] write_ns_lo;
  logic [NAMESPACES-1:0] write_ns_hi;
  logic [NAMESPACES-1:0] write_ns_format;

  assign write_addr = {aw_addr_q[ADDR_W-1:2], 2'b00};
  assign write_irq_en = write_fire && (write_addr == FW_IRQ_EN);
  assign write_pop = write_fire && (write_addr == MBX_POP);
  assign write_park = write_fire && (write_addr == MBX_PARK);
  assign write_dw0 = write_fire && (write_addr == MBX_DW0);
  assign write_cfg_cap = write_fire && (write_addr == CFG_CAP);
  assign write_cfg_mdts = write_fire && (write_addr == CFG_MDTS);
  assign write_cfg_tick = write_fire && (write_addr == CFG_TICK);
  assign write_cfg_sgl = write_fire && (write_addr == CFG_SGL);

  always_comb begin
    for (int k = 0; k < int'(CD_WORDS); k++) begin
      write_iv_cd[k] = write_fire && (write_addr == CFG_IV_CD + ADDR_W'(4 * k));
    end
  end

  always_comb begin
    for (int n = 0; n < int'(NAMESPACES); n++) begin
      write_ns_lo[n] = write_fire && (write_addr == NS_TABLE + ADDR_W'(16 * n));
      write_ns_hi[n] = write_fire && (write_addr == NS_TABLE + ADDR_W'(16 * n + 4));
      write_ns_format[n] = write_fire && (write_addr == NS_TABLE + ADDR_W'(16 * n + 8));
    end
  end

  // CONFIGURATION REGISTERS
  sx_fn_cfg_t [F-1:0] fn_cfg;
  logic [31:0] irq_en_q;
  logic [31:0] dw0_q;
  logic [31:0] cfg_cap_q;
  logic [31:0] cfg_mdts_q;
  logic [31:0] cfg_tick_q;
  logic [31:0] cfg_sgl_q;
  logic [31:0] iv_cd_q[CD_WORDS];
  logic [31:0] ns_lo_q[NAMESPACES];
  logic [31:0] ns_hi_q[NAMESPACES];
  logic [31:0] ns_format_q[NAMESPACES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_en_q <= '0;
      dw0_q <= '0;
      cfg_cap_q <= CFG_CAP_RESET;
      cfg_mdts_q <= '0;
      cfg_tick_q <= CFG_TICK_RESET;
      cfg_sgl_q <= CFG_SGL_RESET;
      for (int k = 0; k < int'(CD_WORDS); k++) begin
        iv_cd_q[k] <= '0;
      end
      for (int n = 0; n < int'(NAMESPACES); n++) begin
        ns_lo_q[n] <= '0;
        ns_hi_q[n] <= '0;
        ns_format_q[n] <= '0;
      end
    end else begin
      if (write_irq_en) irq_en_q <= merge(irq_en_q, w_data_q, w_strb_q, IRQ_EN_BITS);
      if (write_dw0) dw0_q <= merge(dw0_q, w_data_q, w_strb_q, '1);
      if (write_cfg_cap) cfg_cap_q <= merge(cfg_cap_q, w_data_q, w_strb_q, CFG_CAP_BITS);
      if (write_cfg_mdts) cfg_mdts_q <= merge(cfg_mdts_q, w_data_q, w_strb_q, CFG_MDTS_BITS);
      if (write_cfg_tick) cfg_tick_q <= merge(cfg_tick_q, w_data_q, w_strb_q, CFG_TICK_BITS);
      if (write_cfg_sgl) cfg_sgl_q <= merge(cfg_sgl_q, w_data_q, w_strb_q, CFG_SGL_BITS);
      for (int k = 0; k < int'(CD_WORDS); k++) begin
        if (write_iv_cd[k]) iv_cd_q[k] <= merge(iv_cd_q[k], w_data_q, w_strb_q, cd_bits(k));
      end
      for (int n = 0; n < int'(NAMESPACES); n++) begin
        if (write_ns_lo[n]) ns_lo_q[n] <= merge(ns_lo_q[n], w_data_q, w_strb_q, '1);
        if (write_ns_hi[n]) ns_hi_q[n] <= merge(ns_hi_q[n], w_data_q, w_strb_q, NS_SIZE_HI_BITS);
        if (write_ns_format[n]) begin
          ns_format_q[n] <= merge(ns_format_q[n], w_data_q, w_strb_q, NS_FORMAT_BITS);
        end
      end
    end
  end

  always_comb begin
    fw_cfg_o = '0;
    for (int n = 0; n < int'(NAMESPACES); n++) begin
      fw_cfg_o.ns[n].active = ns_format_q[n][0];
      fw_cfg_o.ns[n].lbads  = ns_format_q[n][7:4];
      fw_cfg_o.ns[n].nsze   = {ns_hi_q[n][7:0], ns_lo_q[n]};
    end
    fw_cfg_o.mdts = cfg_mdts_q[3:0];
    fw_cfg_o.cap_to = cfg_cap_q[7:0];
    fw_cfg_o.cap_dstrd = cfg_cap_q[9:8];
    fw_cfg_o.fn = fn_cfg;
    fw_cfg_o.coal_tick = cfg_tick_q[15:0];
    for (int v = 0; v < int'(VECTORS); v++) begin
      fw_cfg_o.coal_disable[v] = iv_cd_q[v/32][v%32];
    end
    fw_cfg_o.sgl_zero_sc   = cfg_sgl_q[7:0];
    fw_cfg_o.sgl_bucket_sc = cfg_sgl_q[15:8];
  end

  // FUNCTIONS
  logic              fn_read_hit;
  logic [      31:0] fn_read_data;
  logic              pf_enable_request;
  logic              pf_shutdown_request;
  logic              pf_drain_request;
  logic              vf_pending;
  logic [ADDR_W-1:0] read_addr;

  sx_regs_fn #(
      .CFG    (CFG),
      .SOURCES(SOURCES)
  ) u_fn (
      .clk                  (clk),
      .rst_n                (rst_n),
      .write_i              (write_fire),
      .write_addr_i         (aw_addr_q),
      .write_data_i         (w_data_q),
      .write_strb_i         (w_strb_q),
      .read_addr_i          (read_addr),
      .read_hit_o           (fn_read_hit),
      .read_data_o          (fn_read_data),
      .write_slow_o         (write_slow),
      .write_busy_o         (write_busy),
      .write_enable_o       (write_enable),
      .ctl_i                (ctl_i),
      .cc_i                 (cc_i),
      .csts_i               (csts_i),
      .fw_flush_request_i   (fw_flush_request_i),
      .fw_enable_ack_o      (fw_enable_ack_o),
      .fw_drain_ack_o       (fw_drain_ack_o),
      .fw_flush_ack_o       (fw_flush_ack_o),
      .cfs_o                (cfs_o),
      .fatal_o              (fatal_o),
      .ev_valid_i           (ev_valid_i),
      .ev_i                 (ev_i),
      .fn_cfg_o             (fn_cfg),
      .vector_fn_o          (vector_fn_o),
      .vector_owned_o       (vector_owned_o),
      .vector_reset_o       (vector_reset_o),
      .pf_enable_request_o  (pf_enable_request),
      .pf_shutdown_request_o(pf_shutdown_request),
      .pf_drain_request_o   (pf_drain_request),
      .vf_pending_o         (vf_pending)
  );

  assign enable_fn_o = (F > 1 && aw_addr_q[ADDR_W-1:8] == 8'h04) ? SX_FN_W'(aw_addr_q[7:5]) : '0;

  // A clear of every function empties the queues shared by all of them. With
  // one function that is every clear.
  logic global_clear;

  assign global_clear = (F == 1) ? ctl_i.clear[0] : ((&ctl_i.clear) || (ctl_i.all && (|ctl_i.clear)));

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
  logic [SLOT_W-1:0] park_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_q <= 1'b0;
    end else begin
      park_valid_q <= write_park;
    end
  end

  always_ff @(posedge clk) begin
    if (write_park) begin
      park_slot_q <= w_data_q[16+:SLOT_W];
    end
  end

  assign park_valid_o = park_valid_q;
  assign park_slot_o  = park_slot_q;

  // ANSWER QUEUE
  sx_mbx_answer_t answer_push;
  logic [$clog2(ANSWER_DEPTH+1)-1:0] unused_answer_count;

  assign answer_push.slot = w_data_q[16+:SLOT_W];
  assign answer_push.status = w_data_q[14:0];
  assign answer_push.dw0 = dw0_q;

  sx_fifo #(
      .T    (sx_mbx_answer_t),
      .DEPTH(ANSWER_DEPTH)
  ) u_answer_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (global_clear),
      .in_valid_i (write_fire && write_to_answer),
      .in_ready_o (answer_push_ready),
      .in_data_i  (answer_push),
      .out_valid_o(mbx_answer_valid_o),
      .out_ready_i(mbx_answer_ready_i),
      .out_data_o (mbx_answer_o),
      .count_o    (unused_answer_count)
  );

  // READ CHANNELS
  logic              ar_held_q;
  logic [ADDR_W-1:0] ar_addr_q;
  logic              r_valid_q;
  logic [      31:0] r_data_q;
  logic              read_fire;
  logic              ar_mailbox_q;
  logic              ar_waited_q;
  logic [      31:0] read_data;
  logic              read_event;
  logic              read_lost;

  // Mailbox entry dwords come from a RAM one cycle after their index, so
  // those reads answer after the address has been held for a cycle.
  assign read_addr = {ar_addr_q[ADDR_W-1:2], 2'b00};
  assign read_fire = ar_held_q && !r_valid_q && (!ar_mailbox_q || ar_waited_q);
  assign read_event = read_fire && (read_addr == FW_EVENT);
  assign read_lost = read_fire && (read_addr == FW_EVENT_LOST);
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
      ar_mailbox_q <= fw_req_i.ar_addr[ADDR_W-1:6] == MBX_SQE[ADDR_W-1:6];
    end
    if (read_fire) begin
      r_data_q <= read_data;
    end
  end

  // EVENT QUEUE
  logic            ev_pending;
  sx_event_t       ev_head;
  logic      [3:0] ev_head_count;
  logic      [3:0] ev_popped_count;
  logic            ev_lost;

  sx_regs_event #(
      .SOURCES(SOURCES),
      .DEPTH  (EV_DEPTH),
      .MERGE  (F > 1)
  ) u_event (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_i       (global_clear),
      .ev_valid_i    (ev_valid_i),
      .ev_i          (ev_i),
      .ev_lost_i     (ev_lost_i),
      .pop_i         (read_event),
      .lost_read_i   (read_lost),
      .pending_o     (ev_pending),
      .head_o        (ev_head),
      .head_count_o  (ev_head_count),
      .popped_count_o(ev_popped_count),
      .lost_o        (ev_lost)
  );

  // STATUS AND INTERRUPT
  logic [31:0] status;
  logic        fw_irq_q;

  always_comb begin
    status = '0;
    status[0] = ev_pending;
    status[1] = (mbx_count_i != '0);
    status[2] = pf_enable_request;
    status[3] = pf_shutdown_request;
    status[5:4] = mbx_count_i;
    status[6] = pf_drain_request;
    status[7] = vf_pending;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_irq_q <= 1'b0;
    end else begin
      fw_irq_q <= |(status & irq_en_q & IRQ_EN_BITS);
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
    assign write_ctrl_hmb = write_fire && (write_addr == HMB_CTRL) && w_strb_q[0];
    assign write_list_lo = write_fire && (write_addr == HMB_LIST_LO) && setup_open;
    assign write_list_hi = write_fire && (write_addr == HMB_LIST_HI) && setup_open;
    assign write_count = write_fire && (write_addr == HMB_COUNT) && setup_open;
    assign write_page = write_fire && (write_addr == HMB_PAGE) && setup_open;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q  <= 1'b0;
        list_lo_q <= '0;
        list_hi_q <= '0;
        count_q   <= '0;
        page_q    <= '0;
      end else begin
        if (ctl_i.clear[0] || global_clear) begin
          enable_q <= 1'b0;
        end else if (write_ctrl_hmb) begin
          enable_q <= w_data_q[0];
        end
        if (write_list_lo) list_lo_q <= merge(list_lo_q, w_data_q, w_strb_q, HMB_LIST_LO_BITS);
        if (write_list_hi) list_hi_q <= merge(list_hi_q, w_data_q, w_strb_q, '1);
        if (write_count) count_q <= merge(count_q, w_data_q, w_strb_q, HMB_COUNT_BITS);
        if (write_page) page_q <= merge(page_q, w_data_q, w_strb_q, HMB_PAGE_BITS);
      end
    end

    assign hmb_cfg_o.enable = enable_q;
    assign hmb_cfg_o.list_addr = {list_hi_q, list_lo_q[31:4]};
    assign hmb_cfg_o.count = count_q[15:0];
    assign hmb_cfg_o.page_shift = page_q[3:0];

    always_comb begin
      case (read_addr)
        HMB_CTRL: hmb_read_data = {30'b0, hmb_busy_i, enable_q};
        HMB_LIST_LO: hmb_read_data = list_lo_q;
        HMB_LIST_HI: hmb_read_data = list_hi_q;
        HMB_COUNT: hmb_read_data = count_q;
        HMB_PAGE: hmb_read_data = page_q;
        default: hmb_read_data = '0;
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
    if (ev_pending) begin
      event_word[31] = 1'b1;
      if (F > 1) event_word[28+:SX_FN_W] = ev_head.fn;
      event_word[27:24] = ev_head.code;
      event_word[23] = ev_head.detail;
      event_word[16+:SX_QID_W] = ev_head.qid;
      event_word[15:0] = ev_head.info;
    end
  end

  // Namespace words are picked by namespace first, like the function blocks
  logic [31:0] ns_word;
  logic [31:0] cd_word;

  always_comb begin
    ns_word = '0;
    for (int n = 0; n < int'(NAMESPACES); n++) begin
      if (32'(read_addr[ADDR_W-1:4]) == 32'(NS_TABLE[ADDR_W-1:4]) + n) begin
        case (read_addr[3:2])
          2'd0: ns_word = ns_lo_q[n];
          2'd1: ns_word = ns_hi_q[n];
          2'd2: ns_word = ns_format_q[n];
          default: ;
        endcase
      end
    end
    cd_word = '0;
    for (int k = 0; k < int'(CD_WORDS); k++) begin
      if (read_addr == CFG_IV_CD + ADDR_W'(4 * k)) cd_word = iv_cd_q[k];
    end
  end

  always_comb begin
    read_data = (fn_read_hit ? fn_read_data : hmb_read_data) | ns_word | cd_word;
    if (read_addr >= MBX_SQE && read_addr < MBX_SQE + 16'h40) begin
      read_data = mbx_rd_data_i;
    end
    case (read_addr)
      FW_STATUS: read_data = status;
      FW_IRQ_EN: read_data = irq_en_q;
      FW_EVENT: read_data = event_word;
      FW_EVENT_LOST: read_data = {31'b0, ev_lost};
      FW_EVENT_COUNT: read_data = (F > 1) ? {28'b0, ev_popped_count} : '0;
      MBX_HEAD: begin
        read_data = '0;
        read_data[31] = (mbx_count_i != '0);
        if (F > 1) read_data[24+:SX_FN_W] = mbx_fn_i;
        read_data[16+:SLOT_W] = mbx_slot_i;
        read_data[1:0] = mbx_count_i;
      end
      MBX_DW0: read_data = dw0_q;
      CFG_CAP: read_data = cfg_cap_q;
      CFG_MDTS: read_data = cfg_mdts_q;
      CFG_TICK: read_data = cfg_tick_q;
      CFG_SGL: read_data = cfg_sgl_q;
      default: ;
    endcase
  end

  // RESPONSES
  always_comb begin
    fw_rsp_o = '0;
    fw_rsp_o.aw_ready = !aw_held_q;
    fw_rsp_o.w_ready = !w_held_q;
    fw_rsp_o.b_valid = b_valid_q;
    fw_rsp_o.b_resp = RESP_OKAY;
    fw_rsp_o.ar_ready = !ar_held_q;
    fw_rsp_o.r_valid = r_valid_q;
    fw_rsp_o.r_data = r_data_q;
    fw_rsp_o.r_resp = RESP_OKAY;
  end

  logic unused_ctl;
  assign unused_ctl = ^{ar_addr_q[1:0], aw_addr_q[1:0], w_data_q[31:16+SLOT_W], w_data_q[15],
      ev_head_count, (F == 1) ? mbx_fn_i : '0};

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

  a_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_fire && write_to_answer |-> answer_push_ready);

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) mbx_pop_o |-> mbx_count_i != '0);
`endif

endmodule
