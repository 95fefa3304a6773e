// Completion gate: holds an FTL completion until the open transfer requests of its slot answer.
module sx_dma_hold
  import sx_pkg::*;
#(
    parameter type         ftl_cpl_t = sx_ftl_cpl_t,
    parameter int unsigned XFERS     = 16
) (
    input logic clk,
    input logic rst_n,

    // FTL completion stream
    input  logic     cpl_valid_i,
    output logic     cpl_ready_o,
    input  ftl_cpl_t cpl_i,

    // to sx_cpl
    output logic     out_valid_o,
    input  logic     out_ready_i,
    output ftl_cpl_t out_o,

    // transfer contexts
    input logic                     accept_i,
    input logic [$clog2(XFERS)-1:0] accept_xid_i,
    input logic                     accept_open_i,  // passed the intake checks, names a slot
    input logic [    SX_SLOT_W-1:0] accept_slot_i,
    input logic                     done_fire_i,
    input logic [$clog2(XFERS)-1:0] done_xid_i,

    // firmware answer at the head of the mailbox answer queue
    input  logic [SX_SLOT_W-1:0] answer_slot_i,
    output logic                 answer_open_o,

    input  logic      ev_busy_i,   // the answer event leaves in this cycle
    output logic      ev_valid_o,
    output sx_event_t ev_o,
    output logic      idle_o
);

  localparam int unsigned XID_W = $clog2(XFERS);
  localparam int unsigned ENTRIES = XFERS;  // one held completion per open request at most
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned PARK_W = SX_SLOT_W + $bits(sx_status_t);
  localparam int unsigned PARK_RAM_W = sx_ram_width(PARK_W, ENTRIES);
  localparam int unsigned PARK_RAM_DEPTH = sx_ram_depth(PARK_W, ENTRIES);
  localparam int unsigned PARK_ADDR_W = $clog2(PARK_RAM_DEPTH);

  typedef struct packed {
    logic [SX_SLOT_W-1:0] slot;
    sx_status_t           status;
  } park_t;

  logic [XFERS-1:0] done_hit;

  always_comb begin
    done_hit = '0;
    if (done_fire_i) done_hit[done_xid_i] = 1'b1;
  end

  // OPEN REQUESTS
  // A request is open from the cycle after it is taken until its answer is
  // taken. The answer counts after a completion taken in the same cycle.
  logic [XFERS-1:0]                open_q;
  logic [XFERS-1:0][SX_SLOT_W-1:0] slot_q;
  logic [XFERS-1:0]                waited_q;  // a held completion waits for it
  logic [XFERS-1:0][  ENTRY_W-1:0] entry_q;  // and this is its entry
  logic [XFERS-1:0]                match;

  always_comb begin
    for (int x = 0; x < XFERS; x++) begin
      match[x] = open_q[x] && (slot_q[x] == cpl_i.slot);
    end
  end

  // INPUT STAGE
  // The compare happens in the cycle the completion is taken, and the stage
  // keeps the requests it still waits for.
  logic                 stage_valid_q;
  ftl_cpl_t             stage_q;
  logic                 stage_held_q;
  logic     [XFERS-1:0] stage_wait_q;
  logic                 take;
  logic                 leave;
  logic     [XFERS-1:0] wait_now;
  logic                 duplicate;
  logic                 pass;
  logic                 park;
  logic                 drop;

  assign cpl_ready_o = !stage_valid_q || leave;
  assign take = cpl_valid_i && cpl_ready_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_q       <= '0;
      stage_held_q  <= 1'b0;
      stage_wait_q  <= '0;
    end else begin
      if (take) begin
        stage_valid_q <= 1'b1;
        stage_q       <= cpl_i;
        stage_held_q  <= (cpl_i.kind == SX_CPL_SLOT) && (match != '0);
        stage_wait_q  <= (cpl_i.kind == SX_CPL_SLOT) ? (match & ~done_hit) : '0;
      end else if (leave) begin
        stage_valid_q <= 1'b0;
      end else begin
        stage_wait_q <= wait_now;
      end
    end
  end

  // A completion that meets a request another held completion of the slot
  // already waits for is a second completion of that slot. It is dropped,
  // because holding it would need a second entry per request. An answer
  // taken in the cycle of the check still counts, as the request was open
  // when the check began.
  assign wait_now  = stage_wait_q & ~done_hit;
  assign duplicate = (stage_wait_q & waited_q) != '0;

  // FIRMWARE ANSWER
  // Only open requests hold the answer. A request taken in the cycle the
  // answer is taken is not owned, and one taken while the answer waits
  // holds it from the next cycle, so no FTL input reaches the answer queue
  // in the same cycle.
  always_comb begin
    answer_open_o = 1'b0;
    for (int x = 0; x < XFERS; x++) begin
      if (open_q[x] && (slot_q[x] == answer_slot_i)) answer_open_o = 1'b1;
    end
  end

  // PARK TABLE
  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0] ready_q;  // every request it waited for has answered
  logic [ENTRY_W-1:0] free_entry;
  logic               free_any;
  logic               ev_room;

  always_comb begin
    free_entry = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!valid_q[e]) free_entry = ENTRY_W'(e);
    end
  end

  assign free_any = !(&valid_q);

  logic out_busy_q;  // a released completion waits for the output
  logic stage_shown_q;  // the stage was offered and not taken, so it keeps the output
  logic show_release;

  assign show_release = out_busy_q && !stage_shown_q;
  assign pass = stage_valid_q && !stage_held_q;
  assign drop = stage_valid_q && stage_held_q && duplicate;
  assign park = stage_valid_q && stage_held_q && !duplicate && free_any && ev_room;
  assign leave = (pass && !show_release && out_ready_i) || (drop && ev_room) || park;

  // RELEASE
  // The last open request of an entry answers, and the entry goes to the
  // release pick in the next cycle.
  logic [ENTRY_W-1:0] done_entry;
  logic               done_last;

  assign done_entry = entry_q[done_xid_i];

  always_comb begin
    done_last = done_fire_i && waited_q[done_xid_i];
    for (int x = 0; x < XFERS; x++) begin
      if (x != int'(done_xid_i) && waited_q[x] && (entry_q[x] == done_entry)) done_last = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= '0;
      slot_q   <= '0;
      waited_q <= '0;
      entry_q  <= '0;
    end else begin
      for (int x = 0; x < XFERS; x++) begin
        if (accept_i && (accept_xid_i == XID_W'(x))) begin
          open_q[x] <= accept_open_i;
          slot_q[x] <= accept_slot_i;
        end
        if (park && wait_now[x]) begin
          waited_q[x] <= 1'b1;
          entry_q[x]  <= free_entry;
        end
        if (done_hit[x]) begin
          open_q[x]   <= 1'b0;
          waited_q[x] <= 1'b0;
        end
      end
    end
  end

  // RELEASE PICK AND READ
  logic  [   ENTRIES-1:0] release_gnt;
  logic  [   ENTRY_W-1:0] release_idx;
  logic                   release_any;
  logic                   release_read;
  logic                   read_q;
  logic  [PARK_RAM_W-1:0] park_rdata;
  park_t                  park_wdata;
  park_t                  out_park_q;

  sx_rr_arb #(
      .N(ENTRIES)
  ) u_release_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (ready_q),
      .advance_i  (release_read),
      .gnt_o      (release_gnt),
      .gnt_idx_o  (release_idx),
      .gnt_valid_o(release_any)
  );

  assign release_read = release_any && !read_q && !out_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      ready_q <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (park && (free_entry == ENTRY_W'(e))) begin
          valid_q[e] <= 1'b1;
          ready_q[e] <= (wait_now == '0);
        end
        if (done_last && (done_entry == ENTRY_W'(e))) begin
          ready_q[e] <= 1'b1;
        end
        if (release_read && release_gnt[e]) begin
          valid_q[e] <= 1'b0;
          ready_q[e] <= 1'b0;
        end
      end
    end
  end

  assign park_wdata = '{slot: stage_q.slot, status: stage_q.status};

  sx_ram_1r1w #(
      .WIDTH(PARK_RAM_W),
      .DEPTH(PARK_RAM_DEPTH)
  ) u_park (
      .clk    (clk),
      .we_i   (park),
      .waddr_i(PARK_ADDR_W'(free_entry)),
      .wdata_i(PARK_RAM_W'(park_wdata)),
      .wmask_i('1),
      .re_i   (release_read),
      .raddr_i(PARK_ADDR_W'(release_idx)),
      .rdata_o(park_rdata)
  );

  if (PARK_RAM_W > PARK_W) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^park_rdata[PARK_RAM_W-1:PARK_W];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q        <= 1'b0;
      out_busy_q    <= 1'b0;
      out_park_q    <= '0;
      stage_shown_q <= 1'b0;
    end else begin
      read_q        <= release_read;
      stage_shown_q <= pass && !show_release && !out_ready_i;
      if (read_q) begin
        out_busy_q <= 1'b1;
        out_park_q <= park_t'(park_rdata[PARK_W-1:0]);
      end else if (show_release && out_ready_i) begin
        out_busy_q <= 1'b0;
      end
    end
  end

  // OUTPUT
  // A released completion goes first, except over a passing completion that
  // is already offered, which keeps the output until it is taken.
  always_comb begin
    out_valid_o = show_release || pass;
    out_o = stage_q;
    if (show_release) begin
      out_o        = '0;
      out_o.kind   = SX_CPL_SLOT;
      out_o.slot   = out_park_q.slot;
      out_o.status = out_park_q.status;
    end
  end

  // EVENT
  // The answer event of sx_dma goes first, and a held or dropped completion
  // waits in the stage while its event cannot be queued.
  logic                 ev_pending_q;
  logic                 ev_duplicate_q;
  logic [SX_SLOT_W-1:0] ev_slot_q;

  assign ev_valid_o = ev_pending_q && !ev_busy_i;
  assign ev_room = !ev_pending_q || !ev_busy_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_pending_q   <= 1'b0;
      ev_duplicate_q <= 1'b0;
      ev_slot_q      <= '0;
    end else begin
      if (park || (drop && ev_room)) begin
        ev_pending_q   <= 1'b1;
        ev_duplicate_q <= drop;
        ev_slot_q      <= stage_q.slot;
      end else if (ev_valid_o) begin
        ev_pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    ev_o      = '0;
    ev_o.code = SX_EV_CPL_HELD;
    ev_o.info = {ev_duplicate_q, 7'd0, 8'(ev_slot_q)};
  end

  assign idle_o = !stage_valid_q && (valid_q == '0) && !read_q && !out_busy_q && !ev_pending_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_stage_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid_i && !cpl_ready_o |=> cpl_valid_i && $stable(
      cpl_i
  ));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ));

  // Every waiting entry has a request that will release it
  logic [ENTRIES-1:0] has_waiter;

  always_comb begin
    has_waiter = '0;
    for (int x = 0; x < XFERS; x++) begin
      if (waited_q[x]) has_waiter[entry_q[x]] = 1'b1;
    end
  end

  a_entry_has_waiter :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_q & ~ready_q & ~has_waiter) == '0);

  a_wait_open :
  assert property (@(posedge clk) disable iff (!rst_n) (waited_q & ~open_q) == '0);

  a_entry_waited :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_fire_i && waited_q[done_xid_i] |-> valid_q[done_entry] && !ready_q[done_entry]);

  a_accept_free :
  assert property (@(posedge clk) disable iff (!rst_n) accept_i |-> !open_q[accept_xid_i]);
`endif

endmodule
