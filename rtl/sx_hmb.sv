// Host memory buffer: descriptor cache and translation of buffer offsets to host segments.
module sx_hmb
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input  logic        clk,
    input  logic        rst_n,
    input  sx_ctl_t     ctl_i,
    input  sx_hmb_cfg_t cfg_i,
    output logic        busy_o,

    // requests from sx_dma
    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  sx_hmb_req_t req_i,

    // segments to sx_dma
    output logic    seg_valid_o,
    input  logic    seg_ready_i,
    output sx_seg_t seg_o,
    input  logic    done_i,       // sx_dma answered an HMB transfer

    // descriptor reads on the HMB class
    output logic        ar_valid_o,
    input  logic        ar_ready_i,
    output sx_host_ax_t ar_o,
    input  logic        r_valid_i,
    input  sx_host_r_t  r_i,

    output logic      ev_valid_o,
    output sx_event_t ev_o,
    output logic      idle_o
);

  localparam int unsigned WAYS = 8;
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned BUS_BYTES = CFG.axi_data_width / 8;
  localparam int unsigned LANE_W = $clog2(BUS_BYTES);
  localparam int unsigned SIZE_W = 35;  // buffer bytes, saturated
  localparam int unsigned END_W = 34;  // offset + length
  localparam int unsigned WAY_ROWS = 16;  // rows 8 to 15 unused, see below
  localparam int unsigned OPEN_W = 6;  // HMB transfers not yet answered
  localparam int unsigned DESC_BYTES = 16;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LOOKUP,
    ST_READ,
    ST_WAIT,
    ST_CHECK,
    ST_ADDR,
    ST_EMIT,
    ST_FAULT,
    ST_ABORT
  } state_e;

  // HMB traffic is the PF's, so only a PF drain or clear acts on it
  logic drain;
  logic clear;
  assign drain = ctl_i.drain[0];
  assign clear = ctl_i.clear[0];

  // ENABLE AND DISABLE
  // A disable takes effect once every HMB transfer handed out has its answer
  // and no descriptor read is in flight. It empties the cache, so a new list
  // is read from scratch after the next enable.
  // A clear of HMB_CTRL[0] is held in stopping_q until the disable has taken
  // effect. An enable written in the meantime waits for it, because taking it
  // at once would keep descriptors the host may have rewritten.
  logic                enabled_q;
  logic                stopping_q;
  logic   [OPEN_W-1:0] open_q;
  logic                req_take;
  logic                stop_request;
  logic                disable_now;
  state_e              state_q;

  assign stop_request = enabled_q && (stopping_q || !cfg_i.enable);
  assign disable_now = stop_request && (open_q == '0) && !req_valid_i && (state_q == ST_IDLE);
  assign busy_o = (enabled_q != cfg_i.enable) || stopping_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_q <= 1'b0;
      stopping_q <= 1'b0;
      open_q <= '0;
    end else begin
      open_q <= open_q + OPEN_W'(req_take) - OPEN_W'(done_i);
      if (clear || disable_now) begin
        enabled_q  <= 1'b0;
        stopping_q <= 1'b0;
      end else if (stop_request) begin
        stopping_q <= 1'b1;
      end else if (cfg_i.enable) begin
        enabled_q <= 1'b1;
      end
    end
  end

  // REQUEST QUEUE
  // Whether the HMB was on is decided when a request is taken. One taken
  // before HMB_CTRL[0] was cleared is in flight and translates normally,
  // although its lookup may come after the clear.
  typedef struct packed {
    logic        refused;  // taken while disabled or after the clear
    sx_hmb_req_t req;
  } queued_t;

  logic          queue_valid;
  logic          queue_pop;
  queued_t       queue_in;
  queued_t       queue_head;
  logic    [1:0] unused_queue_count;

  assign req_take = req_valid_i && req_ready_o;
  assign queue_in.refused = !cfg_i.enable || stopping_q;
  assign queue_in.req = req_i;

  sx_fifo #(
      .T    (queued_t),
      .DEPTH(2)
  ) u_requests (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (req_valid_i),
      .in_ready_o (req_ready_o),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (unused_queue_count)
  );

  // DESCRIPTOR CACHE
  // The indices stay in flops for the compare, and base and size of the hit
  // way are read from a register file. It has 16 rows so that it maps to a
  // macro instead of 600 flops.
  typedef struct packed {
    logic [SX_HADDR_W-1:12] base;
    logic [SIZE_W-1:0]      size;
  } way_t;

  logic        [      WAYS-1:0]      way_valid_q;
  logic        [      WAYS-1:0][7:0] way_index_q;
  logic        [     WAY_W-1:0]      victim_q;
  logic        [      WAYS-1:0]      hit;
  logic        [     WAY_W-1:0]      hit_way;
  logic                              hit_any;
  logic                              way_fill;
  way_t                              way_fill_data;
  way_t                              way;

  // CURRENT REQUEST
  sx_hmb_req_t                       cur_q;
  logic                              cur_refused_q;
  logic        [SX_HADDR_W-1:0]      addr_q;
  logic        [ SX_XLEN_W-1:0]      left_q;
  logic        [           7:0]      reason_q;
  logic                              ar_valid_q;

  always_comb begin
    hit = '0;
    hit_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      hit[w] = way_valid_q[w] && (way_index_q[w] == cur_q.index);
      if (hit[w]) hit_way = WAY_W'(w);
    end
  end
  assign hit_any = |hit;

  sx_ram_1r1w #(
      .WIDTH($bits(way_t)),
      .DEPTH(WAY_ROWS)
  ) u_ways (
      .clk    (clk),
      .we_i   (way_fill),
      .waddr_i($clog2(WAY_ROWS)'(victim_q)),
      .wdata_i(way_fill_data),
      .wmask_i('1),
      .re_i   (state_q == ST_LOOKUP),
      .raddr_i($clog2(WAY_ROWS)'(hit_way)),
      .rdata_o(way)
  );

  // DESCRIPTOR READ
  // The list registers cannot change while the HMB is enabled or busy, so
  // the address is formed from them and the current index. The index only
  // reaches the low 12 bits, so the page above takes an increment instead of
  // a full-width adder.
  logic [ 12:0] desc_low_sum;
  logic [63:12] desc_page;

  assign desc_low_sum = {1'b0, cfg_i.list_addr[11:4], 4'b0} + {1'b0, cur_q.index, 4'b0};
  assign desc_page = cfg_i.list_addr[63:12] + 52'(desc_low_sum[12]);

  always_comb begin
    ar_o       = '0;
    ar_o.user  = '0;
    ar_o.id    = SX_ID_HMB;
    ar_o.addr  = {desc_page, desc_low_sum[11:0]};
    ar_o.len   = '0;
    ar_o.size  = 3'($clog2(DESC_BYTES));
    ar_o.burst = BURST_INCR;
  end

  // Descriptor bytes sit at the lanes of the read address
  logic [DESC_BYTES*8-1:0] desc_line;
  assign desc_line = r_i.data[ar_o.addr[LANE_W-1:0]*8+:DESC_BYTES*8];

  // Buffer size in bytes, BSIZE x (4 KiB << page_shift), saturated well past
  // any offset plus length
  logic [63:0] size_wide;
  assign size_wide = {20'b0, desc_line[95:64], 12'b0} << cfg_i.page_shift;

  assign way_fill = (state_q == ST_WAIT) && r_valid_i && !drain && (r_i.resp == RESP_OKAY);
  assign way_fill_data.base = desc_line[SX_HADDR_W-1:12];
  assign way_fill_data.size = (size_wide[63:SIZE_W] != '0) ? '1 : size_wide[SIZE_W-1:0];

  // Bounds of the access
  logic [END_W-1:0] access_end;
  assign access_end = END_W'(cur_q.offset) + END_W'(cur_q.length);

  // SEGMENT OUT
  logic [12:0] page_room;
  logic [12:0] seg_len;
  logic        seg_fire;
  logic        seg_last;

  assign page_room = 13'd4096 - {1'b0, addr_q[11:0]};
  assign seg_len   = (SX_XLEN_W'(page_room) < left_q) ? page_room : 13'(left_q);
  assign seg_last  = SX_XLEN_W'(seg_len) == left_q;
  assign seg_fire  = seg_valid_o && seg_ready_i;

  always_comb begin
    seg_o = '0;
    seg_o.fn = '0;
    seg_o.xid = cur_q.xid;
    seg_o.last = 1'b1;
    seg_valid_o = 1'b0;
    case (state_q)
      ST_EMIT: begin
        seg_valid_o  = 1'b1;
        seg_o.addr   = addr_q;
        seg_o.length = seg_len;
        seg_o.last   = seg_last;
      end
      ST_FAULT: begin
        seg_valid_o = 1'b1;
        seg_o.error = (reason_q == SX_HMB_READ) ? SX_SERR_DATA : SX_SERR_CODE;
        seg_o.sc = reason_q;
      end
      ST_ABORT: begin
        seg_valid_o   = 1'b1;
        seg_o.aborted = 1'b1;
      end
      default: ;
    endcase
  end

  // TRANSLATION
  // One request at a time. HMB traffic has no throughput target, and a hit
  // costs five cycles before its first segment.
  assign queue_pop  = (state_q == ST_IDLE) && queue_valid;
  assign ar_valid_o = ar_valid_q && !drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      ar_valid_q <= 1'b0;
      way_valid_q <= '0;
      victim_q <= '0;
      reason_q <= '0;
    end else begin
      if (clear || disable_now) begin
        way_valid_q <= '0;
        victim_q <= '0;
      end
      case (state_q)
        ST_IDLE: begin
          if (queue_valid) begin
            state_q <= ST_LOOKUP;
          end
        end
        ST_LOOKUP: begin
          if (drain) begin
            state_q <= ST_ABORT;
          end else if (cur_refused_q || !enabled_q) begin
            reason_q <= SX_HMB_DISABLED;
            state_q  <= ST_FAULT;
          end else if (16'(cur_q.index) >= cfg_i.count) begin
            reason_q <= SX_HMB_INDEX;
            state_q  <= ST_FAULT;
          end else if (hit_any) begin
            state_q <= ST_CHECK;
          end else begin
            ar_valid_q <= 1'b1;
            state_q <= ST_READ;
          end
        end
        ST_READ: begin
          if (drain) begin
            ar_valid_q <= 1'b0;
            state_q <= ST_ABORT;
          end else if (ar_ready_i) begin
            ar_valid_q <= 1'b0;
            state_q <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (r_valid_i) begin
            if (drain) begin
              state_q <= ST_ABORT;
            end else if (r_i.resp != RESP_OKAY) begin
              reason_q <= SX_HMB_READ;
              state_q  <= ST_FAULT;
            end else begin
              // Looked up again, now as a hit
              way_valid_q[victim_q] <= 1'b1;
              victim_q <= victim_q + 1'b1;
              state_q <= ST_LOOKUP;
            end
          end
        end
        ST_CHECK: begin
          if (SIZE_W'(access_end) > way.size) begin
            reason_q <= SX_HMB_BOUNDS;
            state_q  <= ST_FAULT;
          end else begin
            state_q <= ST_ADDR;
          end
        end
        ST_ADDR: begin
          state_q <= ST_EMIT;
        end
        ST_EMIT: begin
          if (seg_fire && seg_last) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          if (seg_fire) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      cur_q <= queue_head.req;
      cur_refused_q <= queue_head.refused;
    end
    if (way_fill) begin
      way_index_q[victim_q] <= cur_q.index;
    end
    if (state_q == ST_ADDR) begin
      addr_q <= {way.base, 12'b0} + SX_HADDR_W'(cur_q.offset);
      left_q <= cur_q.length;
    end else if (seg_fire) begin
      addr_q <= addr_q + SX_HADDR_W'(seg_len);
      left_q <= left_q - SX_XLEN_W'(seg_len);
    end
  end

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_o <= 1'b0;
      ev_o <= '0;
    end else begin
      ev_valid_o <= seg_fire && (state_q == ST_FAULT);
      if (seg_fire && (state_q == ST_FAULT)) begin
        ev_o <= '0;
        ev_o.code <= SX_EV_HMB;
        ev_o.info <= 16'(reason_q);
      end
    end
  end

  // A descriptor read issued before a drain keeps the unit out of ST_IDLE
  // until its beat, so idle_o covers HMB reads in flight.
  assign idle_o = (state_q == ST_IDLE) && !queue_valid && !ev_valid_o;

  logic unused_fields;
  assign unused_fields = ^{ctl_i.start, ctl_i.fetch, ctl_i.run, ctl_i.flush, ctl_i.flr, ctl_i.all,
                           ctl_i.drain, ctl_i.clear,
                           unused_queue_count, r_i.id, r_i.last, desc_line[63:SX_HADDR_W],
                           desc_line[11:0], desc_line[127:96]};

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (LANE_W >= 4)
    else $fatal(1, "sx_hmb needs a bus of at least 16 bytes");
  end

  a_seg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid_o && !seg_ready_i |=> seg_valid_o && $stable(
      seg_o
  ));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || drain)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_i |-> state_q == ST_WAIT);

  a_one_descriptor_beat :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_i |-> r_i.last);

  a_open_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) done_i |-> open_q != '0 || req_take);

  a_segment_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid_o && state_q == ST_EMIT |-> 32'(addr_q[11:0]) + 32'(seg_len) <= 4096 &&
      seg_len != '0);

  a_enable_after_disable :
  assert property (@(posedge clk) disable iff (!rst_n)
      stopping_q && !clear && !disable_now |=> enabled_q && stopping_q);

  a_unique_hit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit));
`endif

endmodule
