// Function drain proof harness: sx_ctl deciding drain ends from the slot counts of sx_sqf.
module sqf_drain
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic clk,
    input logic rst_n,

    // controller inputs
    input sx_cc_t [SX_FN-1:0] cc_i,
    input sx_pcie_t pcie_i,
    input logic [SX_FN-1:0] fw_enable_ack_i,
    input logic [SX_FN-1:0] fw_flush_ack_i,
    input logic [SX_FN-1:0] cfs_i,
    input logic [SX_FN-1:0] fatal_i,
    input logic rest_idle_i,  // every unit but sx_sqf is idle
    input logic [SX_FN-1:0] rest_active_i,  // activity of each function outside sx_sqf
    input logic [SX_PARK_W-1:0] parked_slots_i,
    input logic [SX_FN-1:0][SX_PARK_W-1:0] fn_parked_i,

    // fetch side
    input sx_sq_del_t                 sq_del_i,
    input logic                       grant_valid_i,
    input sx_grant_t                  grant_i,
    input logic                       ar_ready_i,
    input logic                       r_valid_i,
    input sx_host_r_t                 r_i,
    input logic                       cpl_free_valid_i,
    input logic       [SX_SLOT_W-1:0] cpl_free_i,
    input logic       [  SX_FN_W-1:0] cpl_free_fn_i,
    input logic                       drop_valid_i,
    input logic       [SX_SLOT_W-1:0] drop_i,
    input logic       [  SX_FN_W-1:0] drop_fn_i,
    input logic                       release_valid_i,
    input logic       [SX_SLOT_W-1:0] release_i,
    input logic       [  SX_FN_W-1:0] release_fn_i,
    input logic                       mark_i
);

  localparam int unsigned FNS = SX_FN;
  localparam int unsigned IDLE_UNITS = 2;
  localparam int unsigned FETCH_UNIT = 1;

  // CONTROLLER
  sx_ctl_t ctl;
  logic [IDLE_UNITS-1:0] unit_idle;
  logic fetch_quiet;
  logic [SX_SLOT_W:0] free_slots;
  logic [FNS-1:0][SX_SLOT_W:0] fn_held;
  logic [FNS-1:0] fetch_active;
  sx_csts_state_t [FNS-1:0] csts;
  logic [FNS-1:0] flr_done;
  logic [FNS-1:0] flush_request;

  assign unit_idle[0] = rest_idle_i;

  sx_ctl #(
      .CFG       (CFG),
      .IDLE_UNITS(IDLE_UNITS),
      .FETCH_UNIT(FETCH_UNIT),
      .PARK_W    (SX_PARK_W)
  ) u_ctl (
      .clk               (clk),
      .rst_n             (rst_n),
      .cc_i              (cc_i),
      .pcie_i            (pcie_i),
      .fw_enable_ack_i   (fw_enable_ack_i),
      .fw_flush_ack_i    (fw_flush_ack_i),
      .cfs_i             (cfs_i),
      .fatal_i           (fatal_i),
      .unit_idle_i       (unit_idle),
      .fetch_quiet_i     (fetch_quiet),
      .free_slots_i      (free_slots),
      .parked_slots_i    (parked_slots_i),
      .fn_held_i         (fn_held),
      .fn_parked_i       (fn_parked_i),
      .fn_active_i       (fetch_active | rest_active_i),
      .ctl_o             (ctl),
      .csts_o            (csts),
      .flr_done_o        (flr_done),
      .fw_flush_request_o(flush_request)
  );

  // FETCH UNIT
  logic grant_ready;
  logic ar_valid;
  sx_host_ax_t ar;
  logic sqe_valid;
  sx_sqe_beat_t sqe;
  logic [SX_TAG_W:0] tag_free;
  logic sq_head_valid;
  sx_sq_head_t sq_head;
  logic release_ready;
  logic [1:0] slot_free;
  logic [3:0] unbound_slots;
  logic [3:0] unbound_room;
  logic marked_busy;
  logic del_fetch_busy;
  logic ev_valid;
  sx_event_t ev;

  sx_sqf #(
      .CFG(CFG)
  ) u_sqf (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_i           (ctl),
      .sq_del_i        (sq_del_i),
      .grant_valid_i   (grant_valid_i),
      .grant_ready_o   (grant_ready),
      .grant_i         (grant_i),
      .ar_valid_o      (ar_valid),
      .ar_ready_i      (ar_ready_i),
      .ar_o            (ar),
      .r_valid_i       (r_valid_i),
      .r_i             (r_i),
      .sqe_valid_o     (sqe_valid),
      .sqe_o           (sqe),
      .tag_free_o      (tag_free),
      .sq_head_valid_o (sq_head_valid),
      .sq_head_o       (sq_head),
      .cpl_free_valid_i(cpl_free_valid_i),
      .cpl_free_i      (cpl_free_i),
      .cpl_free_fn_i   (cpl_free_fn_i),
      .drop_valid_i    (drop_valid_i),
      .drop_i          (drop_i),
      .drop_fn_i       (drop_fn_i),
      .release_valid_i (release_valid_i),
      .release_ready_o (release_ready),
      .release_i       (release_i),
      .release_fn_i    (release_fn_i),
      .slot_free_o     (slot_free),
      .unbound_slots_o (unbound_slots),
      .unbound_room_o  (unbound_room),
      .free_slots_o    (free_slots),
      .fn_held_o       (fn_held),
      .fn_active_o     (fetch_active),
      .mark_i          (mark_i),
      .marked_busy_o   (marked_busy),
      .del_fetch_busy_o(del_fetch_busy),
      .quiet_o         (fetch_quiet),
      .ev_valid_o      (ev_valid),
      .ev_o            (ev),
      .idle_o          (unit_idle[FETCH_UNIT])
  );

  logic unused_outputs;
  assign unused_outputs = ^{grant_ready, ar_valid, ar, sqe_valid, sqe, tag_free, sq_head_valid,
      sq_head, release_ready, slot_free, unbound_slots, unbound_room, marked_busy, del_fetch_busy,
      ev_valid, ev, csts, flr_done, flush_request};

  // DRAIN ENDS
  // The slot checker bound into sx_sqf keeps the owner of every slot. A drain
  // of f ends on the cycle its drain bit falls.
  logic [FNS-1:0] drain_was_q;
  logic [FNS-1:0] drain_end;
  logic [FNS-1:0] drain_ends_empty;
  logic [FNS-1:0] holds_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_was_q <= '0;
    end else begin
      drain_was_q <= ctl.drain;
    end
  end

  always_comb begin
    for (int f = 0; f < int'(FNS); f++) begin
      drain_end[f] = drain_was_q[f] && !ctl.drain[f];
      holds_slot[f] = u_sqf.u_slot_check.owned[f] != '0;
      drain_ends_empty[f] = !drain_end[f] || (!holds_slot[f] && !u_sqf.u_slot_check.fn_has_tag[f]);
    end
  end

  // sx_arb is idle only without a grant on offer
  logic grant_when_busy;

  assign grant_when_busy = !rest_idle_i || !grant_valid_i;

  // Cover a drain that had a slot to wait for, ending while the other
  // function holds one
  logic [FNS-1:0] held_in_drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_in_drain_q <= '0;
    end else begin
      held_in_drain_q <= ctl.drain & (held_in_drain_q | holds_slot);
    end
  end

  // The harness is built for the proof only. Simulation checks its two
  // halves in the sx_sqf and sx_ctl testbenches.
  always_comb begin
    assume (grant_when_busy);
    if (rst_n) begin
      assert (drain_ends_empty == '1);
      cover (drain_end[0] && held_in_drain_q[0] && holds_slot[1]);
      cover (drain_end[1] && held_in_drain_q[1] && holds_slot[0]);
    end
  end

endmodule
