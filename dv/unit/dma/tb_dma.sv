// Random transfers on sx_dma with segment, buffer and host models and a piece scoreboard.
module tb_dma;
  import sx_pkg::*;

  localparam int unsigned TRANSFERS = 3000;
  localparam int unsigned DRAIN_TRANSFERS = 300;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned BUS_BYTES = SX_DW / 8;
  localparam int unsigned SLOTS = 1 << SX_SLOT_W;
  localparam longint unsigned PAGE = 4096;
  localparam int unsigned NO_TAG = 32'hffff_ffff;
  localparam logic [63:0] CQE_ADDR = 64'h000f_0000_0000_0000;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // DUT
  sx_ctl_t  ctl;
  sx_pcie_t pcie;
  logic xfer_valid, xfer_ready;
  sx_ftl_xfer_t xfer;
  logic done_valid, done_ready;
  sx_ftl_done_t done;
  logic seg_req_valid, seg_req_ready;
  sx_seg_req_t seg_req;
  logic seg_valid, seg_ready;
  logic hmb_req_valid, hmb_req_ready;
  sx_hmb_req_t hmb_req;
  logic hmb_seg_valid, hmb_seg_ready;
  sx_seg_t hmb_seg;
  logic hmb_done;
  logic hmb_ar_valid, hmb_ar_ready;
  sx_host_ax_t hmb_ar;
  logic hmb_r_valid;
  sx_seg_t seg;
  logic slot_err_valid;
  sx_slot_err_t slot_err;
  logic wpiece_valid, wpiece_ready;
  sx_wpiece_t wpiece;
  logic wdone_valid;
  sx_wpiece_done_t wdone;
  logic rpiece_valid, rpiece_ready;
  sx_rpiece_t   rpiece;
  sx_host_req_t host_req;
  sx_host_rsp_t host_rsp;
  logic sqe_ar_valid, sqe_ar_ready;
  sx_host_ax_t sqe_ar;
  logic list_ar_valid, list_ar_ready;
  sx_host_ax_t list_ar;
  sx_host_r_t  r;
  logic sqe_r_valid, list_r_valid, data_r_valid;
  logic data_aw_valid, data_aw_ready;
  sx_host_ax_t data_aw;
  logic data_w_valid, data_w_ready;
  sx_host_w_t data_w;
  logic cqe_aw_valid, cqe_aw_ready;
  sx_host_ax_t cqe_aw;
  logic cqe_w_valid, cqe_w_ready;
  sx_host_w_t cqe_w;
  logic cqe_b_valid;
  logic [1:0] cqe_b_resp;
  logic msix_aw_valid, msix_aw_ready;
  sx_host_ax_t msix_aw;
  logic msix_w_valid, msix_w_ready;
  sx_host_w_t msix_w;
  logic msix_b_valid;
  logic [1:0] msix_b_resp;
  logic ev_valid;
  logic own_cmd_valid, own_cpl_valid, own_enter_valid, own_answer_valid, own_release_valid;
  logic [SX_SLOT_W-1:0] own_cmd_slot, own_cpl_slot, own_enter_slot, own_answer_slot;
  logic [SX_SLOT_W-1:0] own_release_slot;
  logic [SX_FN_W-1:0] own_cmd_fn, own_enter_fn;
  logic [SX_FN-1:0] fn_active;
  logic ftl_cpl_valid, ftl_cpl_ready;
  sx_ftl_cpl_t ftl_cpl;
  logic gated_valid, gated_ready;
  sx_ftl_cpl_t gated;
  sx_event_t ev;
  logic [SX_SLOT_W-1:0] fw_answer_slot;
  logic fw_answer_open;
  logic idle;

  sx_dma #(
      .CFG(SX_CFG)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_i                 (ctl),
      .pcie_i                (pcie),
      .xfer_valid_i          (xfer_valid),
      .xfer_ready_o          (xfer_ready),
      .xfer_i                (xfer),
      .own_cmd_valid_i       (own_cmd_valid),
      .own_cmd_slot_i        (own_cmd_slot),
      .own_cmd_fn_i          (own_cmd_fn),
      .cpl_valid_i           (ftl_cpl_valid),
      .cpl_ready_o           (ftl_cpl_ready),
      .cpl_i                 (ftl_cpl),
      .cpl_valid_o           (gated_valid),
      .cpl_ready_i           (gated_ready),
      .cpl_o                 (gated),
      .own_mbx_enter_valid_i (own_enter_valid),
      .own_mbx_enter_slot_i  (own_enter_slot),
      .held_set_fn_i         (own_enter_fn),
      .own_mbx_answer_valid_i(own_answer_valid),
      .own_mbx_answer_slot_i (own_answer_slot),
      .own_mbx_release_valid_i(own_release_valid),
      .own_mbx_release_slot_i(own_release_slot),
      .fw_answer_slot_i      (fw_answer_slot),
      .fw_answer_open_o      (fw_answer_open),
      .done_valid_o          (done_valid),
      .done_ready_i          (done_ready),
      .done_o                (done),
      .seg_req_valid_o       (seg_req_valid),
      .seg_req_ready_i       (seg_req_ready),
      .seg_req_o             (seg_req),
      .seg_valid_i           (seg_valid),
      .seg_ready_o           (seg_ready),
      .seg_i                 (seg),
      .hmb_req_valid_o       (hmb_req_valid),
      .hmb_req_ready_i       (hmb_req_ready),
      .hmb_req_o             (hmb_req),
      .hmb_seg_valid_i       (hmb_seg_valid),
      .hmb_seg_ready_o       (hmb_seg_ready),
      .hmb_seg_i             (hmb_seg),
      .hmb_done_o            (hmb_done),
      .hmb_ar_valid_i        (hmb_ar_valid),
      .hmb_ar_ready_o        (hmb_ar_ready),
      .hmb_ar_i              (hmb_ar),
      .hmb_r_valid_o         (hmb_r_valid),
      .slot_err_valid_o      (slot_err_valid),
      .slot_err_o            (slot_err),
      .wpiece_valid_o        (wpiece_valid),
      .wpiece_ready_i        (wpiece_ready),
      .wpiece_o              (wpiece),
      .wdone_valid_i         (wdone_valid),
      .wdone_i               (wdone),
      .rpiece_valid_o        (rpiece_valid),
      .rpiece_ready_i        (rpiece_ready),
      .rpiece_o              (rpiece),
      .host_req_o            (host_req),
      .host_rsp_i            (host_rsp),
      .sqe_ar_valid_i        (sqe_ar_valid),
      .sqe_ar_ready_o        (sqe_ar_ready),
      .sqe_ar_i              (sqe_ar),
      .list_ar_valid_i       (list_ar_valid),
      .list_ar_ready_o       (list_ar_ready),
      .list_ar_i             (list_ar),
      .r_o                   (r),
      .sqe_r_valid_o         (sqe_r_valid),
      .list_r_valid_o        (list_r_valid),
      .data_r_valid_o        (data_r_valid),
      .data_aw_valid_i       (data_aw_valid),
      .data_aw_ready_o       (data_aw_ready),
      .data_aw_i             (data_aw),
      .data_w_valid_i        (data_w_valid),
      .data_w_ready_o        (data_w_ready),
      .data_w_i              (data_w),
      .cqe_aw_valid_i        (cqe_aw_valid),
      .cqe_aw_ready_o        (cqe_aw_ready),
      .cqe_aw_i              (cqe_aw),
      .cqe_w_valid_i         (cqe_w_valid),
      .cqe_w_ready_o         (cqe_w_ready),
      .cqe_w_i               (cqe_w),
      .cqe_b_valid_o         (cqe_b_valid),
      .cqe_b_resp_o          (cqe_b_resp),
      .msix_aw_valid_i       (msix_aw_valid),
      .msix_aw_ready_o       (msix_aw_ready),
      .msix_aw_i             (msix_aw),
      .msix_w_valid_i        (msix_w_valid),
      .msix_w_ready_o        (msix_w_ready),
      .msix_w_i              (msix_w),
      .msix_b_valid_o        (msix_b_valid),
      .msix_b_resp_o         (msix_b_resp),
      .ev_valid_o            (ev_valid),
      .ev_o                  (ev),
      .fn_active_o           (fn_active),
      .idle_o                (idle)
  );

  // MODEL STATE
  typedef struct packed {
    logic [63:0] host;
    logic [31:0] sram;
    logic [9:0]  length;
  } piece_t;

  int unsigned cycle;
  int unsigned made;
  int unsigned answered;
  int unsigned n_pieces;
  int unsigned n_narrow_reads;  // data reads of one narrow beat
  int unsigned n_host_err;
  int unsigned n_ptr_err;
  int unsigned n_protocol;
  int unsigned n_slot_err;
  int unsigned n_abort_err;  // aborted answers that left their status in the slot
  int unsigned n_code_fault[4];  // code faults answered, sc 0x04, 0x07, 0x08 and any other
  int unsigned n_cqe_b;
  int unsigned n_cqe_sent;
  int unsigned n_answer_held;  // firmware answer cycles with a request of its slot open
  int unsigned n_answer_free;
  int unsigned n_answer_same_take;  // free, with a request of the slot taken in that cycle
  int unsigned n_answer_last;  // held only by requests whose answers are taken in that cycle
  int unsigned n_answer_kept;  // random answer releases dropped, as the gate held that slot
  bit answer_blocked[SLOTS];  // slots whose answer the gate holds in this cycle
  logic [31:0] answer_draw;
  int unsigned sqe_latency_max;
  longint unsigned slot_base[SLOTS];
  sx_xfer_status_e want_status[256];  // by tag
  sx_xfer_status_e got_status[256];
  bit tag_open[256];
  bit tag_slot_err[256];
  bit tag_to_host[256];
  bit tag_asked[256];
  int unsigned tag_slot[256];
  int unsigned tag_offset[256];
  int unsigned tag_length[256];
  piece_t want_piece[256][$];  // by tag
  int unsigned xid_tag[16];
  int unsigned next_tag;
  int unsigned err_at[256];  // segment index that carries a pointer error
  sx_slot_err_e err_kind[256];  // kind and code of that fault segment
  logic [7:0] err_sc[256];
  longint unsigned tag_host[256];  // host address of the first byte
  bit tag_hmb[256];
  int unsigned hmb_fault[256];  // 0 none, else the fault segment sx_hmb answers with
  longint unsigned hmb_base[256];  // buffer of each HMB descriptor index, from the HMB model
  int unsigned n_hmb;
  int unsigned n_hmb_host_err;
  int unsigned n_hmb_done;
  int unsigned n_hmb_taken;
  int unsigned n_both_waiting;
  int last_contested;  // source taken at the last handshake with both waiting, -1 none
  int unsigned bucket_at[256];  // segment index that is a bit bucket
  int unsigned n_aborted;
  int unsigned n_bucket;
  int unsigned n_drain_aborted;
  int unsigned n_drain_dropped;
  int unsigned n_drain_unread;
  int unsigned n_drain_issued;
  int unsigned n_drain_beats;
  int unsigned n_drain_lost;
  int unsigned made_limit;

  // Slot ownership model. A request sees the descriptor, completion,
  // mailbox and drain release handshakes of its own cycle, and the end of a
  // drain of every function frees every slot.
  bit owned[SLOTS];
  bit ever_owned[SLOTS];  // since reset or the last drain end
  int unsigned released_at[SLOTS];  // cycle of the last completion or answer taken
  bit own_random;  // random ownership events from drive()
  bit tag_unowned[256];
  bit ev_expected[256];  // by tag: an FTL protocol event is due
  int unsigned ev_slot[256];
  int unsigned n_unowned;
  int unsigned n_unowned_idle;  // slot never owned
  int unsigned n_unowned_recent;  // released at most 8 cycles before
  int unsigned n_same_set;  // taken with the set of its slot in the same cycle
  int unsigned n_same_clear;
  int unsigned n_same_enter;
  int unsigned n_same_answer;
  int unsigned n_next_clear;  // completion the cycle after it was taken, so served
  int unsigned n_next_answer;  // answer taken in its cycle, reported the cycle after
  int unsigned n_events;
  int unsigned taken_slot_q;  // slot of the request taken in the last cycle
  int unsigned taken_tag_q;
  bit cpl_taken;  // FTL completion handshake of this cycle
  bit cpl_own;  // and it was kind 0
  logic [SX_SLOT_W-1:0] cpl_own_slot;
  bit taken_owned_q;
  bit taken_checked_q;
  bit tag_in_drain[256];  // accepted while the drain was on
  bit tag_open_at_drain[256];
  bit tag_wdone_drain[256];  // a piece was answered in a drain of the function
  int unsigned n_wdone_fn_drain;  // such answers in the drain of one function
  int unsigned n_other_wpiece;  // pieces of other functions taken in the drain of one
  int read_hold_fn = -1;  // data reads of this function get no beats
  bit tag_dropped[256];  // a data burst was taken and dropped by the write mux
  int tag_unread[256];  // reads announced to the buffer and not issued
  bit ar_held;
  bit aw_held;
  bit issue_allowed_before;  // the master's AR and AW stages are registered, one cycle late
  bit ar_shown_before;
  bit aw_shown_before;

  // FUNCTION MODEL
  // Each slot takes the function of its last descriptor or mailbox entry,
  // and keeps it after it is released. A transfer belongs to the function
  // of its slot, an HMB transfer to the PF.
  bit fn_mode;  // descriptors and mailbox entries name random functions
  int unsigned set_fn[SLOTS];
  int unsigned tag_fn[256];
  bit tag_counted[256];  // passed the intake without a direct answer, so it counts as active
  bit allowed_before[SX_FN];  // enable set and no drain in the cycle before
  bit bme_low_seen[SX_FN];  // the enable was low since the function was last cleared
  bit drain_seen[SX_FN];
  int unsigned ev10_count[SX_FN];  // bus master events since the function was last cleared
  bit ev10_write[SX_FN];
  int unsigned quiet[SX_FN];  // cycles with nothing of the function in the model
  int unsigned sqe_user;
  bit sqe_on_host;  // SQE read taken by the host, its beats not yet returned
  int unsigned cqe_user;
  int unsigned cqe_user_q[$];  // functions of CQE bursts offered whose B is not yet seen
  bit sqe_force;  // offer an SQE read of sqe_force_fn at the next chance
  int unsigned sqe_force_fn;
  bit intake_hold;  // offer no new transfer
  bit sqe_stop;  // offer no new SQE read
  int unsigned n_fn_sound;  // cycles in which a pending function was checked active
  int unsigned n_fn_quiet;  // function checks with the function quiet and inactive
  int unsigned n_user_checked;
  int unsigned n_other_done;  // answers of other functions during a function drain or enable stop
  int unsigned n_fn_local;  // reads of a draining function answered locally
  int unsigned n_fn_aborted;  // transfers of a stopped function answered aborted
  int unsigned n_ev10_pass;  // bus master events in the drain pass with every enable off
  int unsigned n_fn_pass;  // reads of other functions issued while one waits for its enable
  bit tag_fn_stopped[256];  // the function drained or lost its enable while the tag was open
  bit rob_freed[32];  // its read was never issued and its function drains, so the slot may be reused

  function automatic int unsigned rand_fn();
    return fn_mode ? $urandom_range(0, SX_FN - 1) : 0;
  endfunction

  // COMPLETION GATE MODEL
  // Every completion carries a serial number in its status field. A kind-0
  // completion taken while a request of its slot is open (taken in an earlier
  // cycle, past the intake checks, not yet answered) is held until those
  // requests have answered and is reported with event 9. Any other
  // completion passes in order.
  localparam int unsigned SERIALS = 1 << 15;
  typedef enum int {
    CPL_NONE,
    CPL_PASS,
    CPL_HELD,
    CPL_DROPPED,
    CPL_DONE
  } cpl_state_e;

  cpl_state_e cpl_state[SERIALS];
  sx_ftl_cpl_t cpl_sent[SERIALS];
  bit cpl_event_seen[SERIALS];
  bit cpl_was_held[SERIALS];  // the model held it when it was taken
  bit cpl_dup_allowed[SERIALS];  // an earlier completion of the slot was held when it was taken
  int unsigned cpl_wait_tag[SERIALS][$];
  int unsigned cpl_wait_gen[SERIALS][$];
  int unsigned cpl_serial;
  int unsigned pass_q[$];  // serials passed straight on, in order
  int unsigned event_q[$];  // held serials whose event is due, in order
  int unsigned in_flight[SLOTS];  // kind-0 completions taken, not yet at sx_cpl or dropped
  int unsigned held_count[SLOTS];
  int unsigned last_held_slot;
  int unsigned tag_gen[256];
  bit tag_taken[256];
  int unsigned tag_taken_cycle[256];
  bit tag_checked[256];  // passed the intake checks, so it can hold a completion
  int unsigned tag_answered_at[256];
  int unsigned n_cpl_pass;
  int unsigned n_cpl_held;
  int unsigned n_cpl_dup;
  int unsigned n_cpl_abort;
  int unsigned n_held_events;
  int unsigned n_sink;
  int unsigned last_sink_serial;
  int unsigned last_sink_cycle;
  int unsigned cpl_done_at[SERIALS];  // cycle it reached sx_cpl
  int sink_mode;  // 0 random ready towards sx_cpl, 1 always ready
  int done_mode;  // 0 random answer ready, 1 answers withheld, 2 always ready

  function automatic void offer_completion(int unsigned slot, sx_cpl_kind_e kind);
    if (ftl_cpl_valid) $fatal(1, "completion offered over one not yet taken");
    cpl_serial = (cpl_serial % (SERIALS - 1)) + 1;
    if (cpl_state[cpl_serial] == CPL_PASS || cpl_state[cpl_serial] == CPL_HELD)
      $fatal(1, "completion serial %0d still in use", cpl_serial);
    ftl_cpl = '0;
    ftl_cpl.kind = kind;
    ftl_cpl.slot = SX_SLOT_W'(slot);
    ftl_cpl.status = sx_status_t'(cpl_serial);
    ftl_cpl.found = (kind == SX_CPL_ABORT) && 1'($urandom);
    ftl_cpl_valid = 1'b1;
  endfunction

  // A firmware answer waits while a request of its slot is open, counting
  // one whose answer is taken in this cycle. A request taken in this cycle
  // does not hold it yet. Judged before the requests and answers of the same
  // cycle are recorded.
  task automatic answer_gate();
    bit same_take;
    bit open_before;
    bit open_after;
    same_take = xfer_valid && xfer_ready && !xfer.hmb && xfer.length != 0 && !ctl.drain &&
        xfer.slot == fw_answer_slot;
    open_before = 1'b0;
    open_after = 1'b0;
    for (int unsigned s = 0; s < SLOTS; s++) answer_blocked[s] = 1'b0;
    for (int unsigned t = 0; t < 256; t++) begin
      if (tag_open[t] && tag_taken[t] && tag_taken_cycle[t] < cycle && tag_checked[t]) begin
        answer_blocked[tag_slot[t]] = 1'b1;
        if (tag_slot[t] == int'(fw_answer_slot)) begin
          open_before = 1'b1;
          if (!(done_valid && done_ready && done.tag == 8'(t))) open_after = 1'b1;
        end
      end
    end
    if (fw_answer_open !== open_before)
      $error("firmware answer of slot %0d: open %b, expected %b", fw_answer_slot, fw_answer_open,
             open_before);
    if (open_before) n_answer_held++;
    else n_answer_free++;
    if (same_take && !open_before) n_answer_same_take++;
    if (open_before && !open_after) n_answer_last++;
  endtask

  // Judged before the requests and answers of the same cycle are recorded
  task automatic cpl_take();
    int unsigned serial;
    int unsigned slot;
    cpl_taken = ftl_cpl_valid && ftl_cpl_ready;
    cpl_own = cpl_taken && ftl_cpl.kind == SX_CPL_SLOT;
    cpl_own_slot = ftl_cpl.slot;
    if (!cpl_taken) return;
    serial = int'(ftl_cpl.status);
    slot = int'(ftl_cpl.slot);
    cpl_sent[serial] = ftl_cpl;
    cpl_event_seen[serial] = 1'b0;
    cpl_dup_allowed[serial] = 1'b0;
    cpl_wait_tag[serial].delete();
    cpl_wait_gen[serial].delete();
    if (ftl_cpl.kind != SX_CPL_SLOT) begin
      cpl_state[serial] = CPL_PASS;
      pass_q.push_back(serial);
      n_cpl_abort++;
      return;
    end
    for (int unsigned t = 0; t < 256; t++) begin
      if (tag_open[t] && tag_taken[t] && tag_taken_cycle[t] < cycle && tag_checked[t] &&
          tag_slot[t] == slot) begin
        cpl_wait_tag[serial].push_back(t);
        cpl_wait_gen[serial].push_back(tag_gen[t]);
      end
    end
    cpl_dup_allowed[serial] = held_count[slot] > 0;
    in_flight[slot]++;
    cpl_was_held[serial] = cpl_wait_tag[serial].size() > 0;
    if (cpl_wait_tag[serial].size() > 0) begin
      cpl_state[serial] = CPL_HELD;
      event_q.push_back(serial);
      held_count[slot]++;
      last_held_slot = slot;
      n_cpl_held++;
    end else begin
      cpl_state[serial] = CPL_PASS;
      pass_q.push_back(serial);
      n_cpl_pass++;
    end
  endtask

  task automatic cpl_event();
    int unsigned serial;
    int unsigned slot;
    n_held_events++;
    if (event_q.size() == 0) begin
      $error("event %p with no completion held", ev);
      return;
    end
    serial = event_q.pop_front();
    slot = int'(cpl_sent[serial].slot);
    if (int'(ev.info[7:0]) != slot || ev.info[14:8] != '0 || ev.qid != '0 || ev.detail)
      $error("event %p for completion %0d of slot %0d", ev, serial, slot);
    cpl_event_seen[serial] = 1'b1;
    if (ev.info[15]) begin
      if (!cpl_dup_allowed[serial])
        $error("completion %0d of slot %0d dropped with no earlier one held", serial, slot);
      cpl_state[serial] = CPL_DROPPED;
      in_flight[slot]--;
      held_count[slot]--;
      n_cpl_dup++;
    end
  endtask

  // Completions leaving towards sx_cpl, judged before the answers of the
  // same cycle are recorded
  task automatic cpl_sink();
    int unsigned serial;
    int unsigned slot;
    if (!(gated_valid && gated_ready)) return;
    serial = int'(gated.status);
    slot = int'(gated.slot);
    n_sink++;
    if (gated !== cpl_sent[serial]) $error("completion %p at sx_cpl, sent as %p", gated, cpl_sent[serial]);
    if (cpl_state[serial] == CPL_PASS) begin
      if (pass_q.size() == 0 || pass_q[0] != serial) $error("completion %0d passed out of order", serial);
      else void'(pass_q.pop_front());
    end else if (cpl_state[serial] == CPL_HELD) begin
      if (!cpl_event_seen[serial]) $error("held completion %0d passed before its event", serial);
      for (int i = 0; i < cpl_wait_tag[serial].size(); i++) begin
        if (tag_gen[cpl_wait_tag[serial][i]] == cpl_wait_gen[serial][i] &&
            tag_open[cpl_wait_tag[serial][i]])
          $error("held completion %0d of slot %0d passed with tag %0d unanswered", serial, slot,
                 cpl_wait_tag[serial][i]);
      end
      held_count[slot]--;
    end else begin
      $error("completion %p at sx_cpl was not expected there", gated);
    end

    // No owned request of the slot may still be open
    if (gated.kind == SX_CPL_SLOT) begin
      for (int unsigned t = 0; t < 256; t++) begin
        if (tag_open[t] && tag_taken[t] && tag_checked[t] && !tag_unowned[t] && tag_slot[t] == slot)
          $error("completion of slot %0d reached sx_cpl with tag %0d open", slot, t);
      end
      in_flight[slot]--;
    end
    cpl_state[serial] = CPL_DONE;
    cpl_done_at[serial] = cycle;
    last_sink_serial = serial;
    last_sink_cycle = cycle;
  endtask

  // Expected pieces: split at host pages, at the host block and at SRAM 4 KiB
  function automatic void expect_pieces(int unsigned tag, sx_ftl_xfer_t t);
    longint unsigned host;
    longint unsigned sram;
    longint unsigned left;
    longint unsigned n;
    longint unsigned block;
    longint unsigned width;
    int unsigned code;
    piece_t p;
    code  = t.to_host ? int'(pcie.mps) : int'(pcie.mrrs);
    block = (code >= 2) ? 512 : (128 << code);
    host  = tag_host[tag];
    sram  = longint'(t.sram_addr);
    left  = longint'(t.length);
    want_piece[tag].delete();
    while (left > 0) begin
      n = left;
      if (PAGE - host % PAGE < n) n = PAGE - host % PAGE;
      if (block - host % block < n) n = block - host % block;
      if (PAGE - sram % PAGE < n) n = PAGE - sram % PAGE;
      // A data read ends on a beat boundary, and what is left is read as
      // single narrow beats, largest aligned size first
      if (!t.to_host) begin
        if (host % BUS_BYTES + n >= BUS_BYTES) begin
          n = n - (host + n) % BUS_BYTES;
        end else begin
          width = BUS_BYTES / 2;
          while (width > 1 && (host % width != 0 || width > n)) width = width / 2;
          n = width;
        end
      end
      p.host   = host;
      p.sram   = 32'(sram);
      p.length = 10'(n);
      want_piece[tag].push_back(p);
      host += n;
      sram += n;
      left -= n;
    end
  endfunction

  function automatic int unsigned find_piece(logic [31:0] sram, logic [9:0] length, bit to_host);
    for (int unsigned tag = 0; tag < 256; tag++) begin
      if (tag_open[tag] && tag_to_host[tag] == to_host && want_piece[tag].size() > 0 &&
          want_piece[tag][0].sram == sram && want_piece[tag][0].length == length) begin
        return tag;
      end
    end
    return NO_TAG;
  endfunction

  function automatic void check_piece(int unsigned tag, piece_t got);
    piece_t want;
    if (want_piece[tag].size() == 0) begin
      $error("tag %0d: unexpected piece host %h sram %h len %0d", tag, got.host, got.sram,
             got.length);
      return;
    end
    want = want_piece[tag].pop_front();
    if (got !== want) begin
      $error("tag %0d: piece host %h sram %h len %0d, expected host %h sram %h len %0d", tag,
             got.host, got.sram, got.length, want.host, want.sram, want.length);
    end
    n_pieces++;
  endfunction

  // SEGMENT SOURCE
  sx_seg_t seg_q[$];
  sx_seg_t hmb_seg_q[$];

  // Stands in for sx_hmb: page segments from the descriptor's buffer, or one
  // fault segment
  function automatic void make_hmb_segments(sx_hmb_req_t q);
    longint unsigned host;
    longint unsigned left;
    longint unsigned n;
    int unsigned tag;
    sx_seg_t s;
    tag = NO_TAG;
    for (int unsigned i = 0; i < 256; i++) begin
      if (tag == NO_TAG && tag_open[i] && tag_hmb[i] && !tag_asked[i] &&
          tag_offset[i] == int'(q.offset) && tag_length[i] == int'(q.length) &&
          tag_slot[i] == int'(q.index)) begin
        tag = i;
      end
    end
    if (tag == NO_TAG) begin
      $error("HMB request %p matches no open transfer", q);
      return;
    end
    tag_asked[tag] = 1'b1;
    n_hmb_taken++;
    if (tag_in_drain[tag]) $error("tag %0d: HMB request for a transfer taken in a drain of the PF", tag);
    if (hmb_fault[tag] != 0) begin
      s = '0;
      s.xid = q.xid;
      s.fn = SX_FN_W'($urandom);  // sx_dma moves HMB data under the PF whatever this says
      s.last = 1'b1;
      s.error = (hmb_fault[tag] == 4) ? SX_SERR_DATA : SX_SERR_CODE;
      s.sc = 8'(hmb_fault[tag]);
      hmb_seg_q.push_back(s);
      want_piece[tag].delete();
      return;
    end
    host = hmb_base[q.index] + longint'(q.offset);
    left = longint'(q.length);
    while (left > 0) begin
      s = '0;
      s.xid = q.xid;
      s.fn = SX_FN_W'($urandom);  // sx_dma moves HMB data under the PF whatever this says
      n = PAGE - host % PAGE;
      if (n > left) n = left;
      s.addr   = SX_HADDR_W'(host);
      s.length = 13'(n);
      s.last   = (n == left);
      hmb_seg_q.push_back(s);
      host += n;
      left -= n;
    end
  endfunction

  // An SGL walker ends a request with the CFG_SGL code that firmware chose,
  // so any generic code can come back. The three codes that other sources
  // also record in the slot (0x04, 0x07, 0x08) are drawn often.
  function automatic logic [7:0] code_fault_sc();
    case ($urandom_range(0, 5))
      0: return SX_SC_DATA_XFER_ERROR;
      1: return SX_SC_ABORT_REQUESTED;
      2: return SX_SC_ABORT_SQ_DELETED;
      default: return 8'($urandom_range(1, 255));
    endcase
  endfunction

  function automatic void make_segments(sx_seg_req_t q);
    longint unsigned host;
    longint unsigned left;
    longint unsigned n;
    int unsigned index;
    int unsigned tag;
    sx_seg_t s;
    tag = NO_TAG;
    for (int pass = 0; pass < 2 && tag == NO_TAG; pass++) begin
      for (int unsigned i = 0; i < 256; i++) begin
        if (tag == NO_TAG && tag_open[i] && !tag_hmb[i] && !tag_asked[i] &&
            (pass == 1 || !tag_unowned[i]) && tag_slot[i] == int'(q.slot) &&
            tag_offset[i] == int'(q.offset) && tag_length[i] == int'(q.length)) begin
          tag = i;
        end
      end
    end
    if (tag == NO_TAG) begin
      $error("segment request %p matches no open transfer", q);
      return;
    end
    if (tag_unowned[tag]) $error("tag %0d: segment request for slot %0d, not owned", tag, q.slot);
    tag_asked[tag] = 1'b1;
    xid_tag[q.xid] = tag;
    if (tag_in_drain[tag]) $error("tag %0d: segment request for a transfer taken in a drain", tag);

    // Deleted SQ or drain of the command's function: one aborted segment, no data
    if (want_status[tag] == SX_XFER_ABORTED || ctl.drain[tag_fn[tag]]) begin
      s = '0;
      s.xid = q.xid;
      s.fn = SX_FN_W'(tag_fn[tag]);
      s.aborted = 1'b1;
      s.last = 1'b1;
      seg_q.push_back(s);
      want_piece[tag].delete();
      return;
    end

    host  = slot_base[q.slot] + q.offset;
    left  = longint'(q.length);
    index = 0;
    while (left > 0) begin
      s = '0;
      s.xid = q.xid;
      s.fn = SX_FN_W'(tag_fn[tag]);
      if (index == err_at[tag]) begin
        s.error = err_kind[tag];
        s.sc = err_sc[tag];
        s.last = 1'b1;
        seg_q.push_back(s);
        // Pieces past the error are never made
        while (want_piece[tag].size() > 0 && want_piece[tag][$].host >= 64'(host)) begin
          void'(want_piece[tag].pop_back());
        end
        return;
      end
      n = PAGE - host % PAGE;
      if (n > left) n = left;
      s.addr   = SX_HADDR_W'(host);
      s.length = 13'(n);
      s.last   = (n == left);
      // A bit bucket moves nothing, and the pieces after it keep their SRAM addresses
      if (index == bucket_at[tag]) begin
        s.bucket = 1'b1;
        s.addr   = SX_HADDR_W'(64'hdead_0000_0000);
        for (int i = want_piece[tag].size() - 1; i >= 0; i--) begin
          if (want_piece[tag][i].host >= 64'(host) && want_piece[tag][i].host < 64'(host + n))
            want_piece[tag].delete(i);
        end
      end
      seg_q.push_back(s);
      host += n;
      left -= n;
      index++;
    end
  endfunction

  // SLOT OWNERSHIP
  // Called at each clock edge: judges the request taken in this cycle
  // against the model with the handshakes of the same cycle, then applies
  // those handshakes.
  task automatic check_ownership();
    int unsigned slot;
    int unsigned tag;
    bit set_cmd;
    bit set_enter;
    bit clear_cpl;
    bit clear_answer;
    bit clear_release;
    bit now;
    slot = int'(xfer.slot);
    tag = int'(xfer.tag);
    set_cmd = own_cmd_valid && int'(own_cmd_slot) == slot;
    set_enter = own_enter_valid && int'(own_enter_slot) == slot;
    clear_cpl = cpl_own && int'(cpl_own_slot) == slot;
    clear_answer = own_answer_valid && int'(own_answer_slot) == slot;
    clear_release = own_release_valid && int'(own_release_slot) == slot;

    // A completion in the cycle after the request does not reach back. An
    // answer release in that cycle does, because it reports an answer taken
    // in the request cycle.
    if (taken_checked_q && taken_owned_q && cpl_own && int'(cpl_own_slot) == taken_slot_q &&
        !(own_answer_valid && int'(own_answer_slot) == taken_slot_q))
      n_next_clear++;
    if (taken_checked_q && taken_owned_q && own_answer_valid &&
        int'(own_answer_slot) == taken_slot_q) begin
      n_next_answer++;
      n_unowned++;
      tag_unowned[taken_tag_q] = 1'b1;
      want_status[taken_tag_q] = SX_XFER_PROTOCOL;
      want_piece[taken_tag_q].delete();
      ev_expected[taken_tag_q] = 1'b1;
    end
    taken_checked_q = 1'b0;

    // The slot's function follows its sets of this cycle, mailbox last
    if (own_cmd_valid) set_fn[own_cmd_slot] = own_cmd_fn;
    if (own_enter_valid) set_fn[own_enter_slot] = own_enter_fn;
    if (xfer_taken) begin
      tag_fn[tag] = xfer.hmb ? 0 : set_fn[slot];
      tag_counted[tag] = xfer.length != 0 &&
          (xfer.hmb ? (SX_CFG.hmb_enable && !ctl.drain[0]) : !(&ctl.drain));
      // Taken in a drain of its function: aborted, no walk and no event
      if (tag_counted[tag] ? ctl.drain[tag_fn[tag]] : (xfer.length != 0 && &ctl.drain)) begin
        tag_in_drain[tag] = 1'b1;
        want_piece[tag].delete();
      end
      if (xfer.hmb && SX_CFG.hmb_enable && xfer.length != 0 && ctl.drain[0]) begin
        tag_in_drain[tag] = 1'b1;
        want_piece[tag].delete();
      end
    end

    if (xfer_taken && !xfer.hmb && xfer.length != 0 && !ctl.drain[tag_fn[tag]]) begin
      now = (set_cmd || set_enter || (owned[slot] && !clear_cpl && !clear_answer)) && !clear_release;
      if (!owned[slot] && set_cmd) n_same_set++;
      if (!owned[slot] && set_enter && !set_cmd) n_same_enter++;
      if (owned[slot] && clear_cpl && !set_cmd && !set_enter) n_same_clear++;
      if (owned[slot] && clear_answer && !clear_cpl && !set_cmd && !set_enter) n_same_answer++;
      if (!now) begin
        n_unowned++;
        if (!ever_owned[slot]) n_unowned_idle++;
        else if (!owned[slot] && cycle - released_at[slot] <= 8) n_unowned_recent++;
        tag_unowned[tag] = 1'b1;
        want_status[tag] = SX_XFER_PROTOCOL;
        want_piece[tag].delete();
        ev_expected[tag] = 1'b1;
      end
      taken_checked_q = 1'b1;
      taken_slot_q = slot;
      taken_tag_q = tag;
      taken_owned_q = now;
    end else if (xfer_taken && tag_counted[tag] && !xfer.hmb) begin
      // Answered aborted for the drain of its function. A slot not owned in
      // this cycle still keeps the request from holding its completion.
      now = (set_cmd || set_enter || (owned[slot] && !clear_cpl && !clear_answer)) && !clear_release;
      if (!now) tag_unowned[tag] = 1'b1;
    end

    // A drain of one function frees its slots through the handshakes of
    // their owners and the drain releases. A drain release gives the slot
    // back to the free list, so it wins over a set in its cycle.
    if (&ctl.clear) begin
      for (int unsigned i = 0; i < SLOTS; i++) begin
        owned[i] = 1'b0;
        ever_owned[i] = 1'b0;
      end
    end else begin
      if (cpl_own) begin
        owned[cpl_own_slot] = 1'b0;
        released_at[cpl_own_slot] = cycle;
      end
      if (own_answer_valid) begin
        owned[own_answer_slot] = 1'b0;
        released_at[own_answer_slot] = cycle;
      end
    end
    if (own_cmd_valid && !(&ctl.clear)) begin
      owned[own_cmd_slot] = 1'b1;
      ever_owned[own_cmd_slot] = 1'b1;
    end
    if (own_enter_valid && !(&ctl.clear)) begin
      owned[own_enter_slot] = 1'b1;
      ever_owned[own_enter_slot] = 1'b1;
    end
    if (own_release_valid && !(&ctl.clear)) begin
      owned[own_release_slot] = 1'b0;
      released_at[own_release_slot] = cycle;
    end
  endtask

  // Sets outnumber releases about ten to one, so most slots are owned
  task automatic drive_ownership();
    own_cmd_fn = SX_FN_W'(rand_fn());
    own_enter_fn = SX_FN_W'(rand_fn());
    own_cmd_valid = ($urandom_range(0, 3) == 0);
    own_cmd_slot = SX_SLOT_W'($urandom_range(0, SLOTS - 1));
    own_enter_valid = ($urandom_range(0, 9) == 0);
    own_enter_slot = SX_SLOT_W'($urandom_range(0, SLOTS - 1));
    own_cpl_valid = ($urandom_range(0, 39) == 0);
    own_cpl_slot = SX_SLOT_W'($urandom_range(0, SLOTS - 1));
    own_answer_valid = ($urandom_range(0, 99) == 0);
    own_answer_slot = SX_SLOT_W'($urandom_range(0, SLOTS - 1));
    if (xfer_taken && !xfer.hmb && $urandom_range(0, 7) == 0) begin
      own_cpl_valid = 1'b1;
      own_cpl_slot  = xfer.slot;
    end else if (xfer_taken && !xfer.hmb && $urandom_range(0, 15) == 0) begin
      own_answer_valid = 1'b1;
      own_answer_slot  = xfer.slot;
    end else if (xfer_valid && !xfer_taken && $urandom_range(0, 39) == 0) begin
      case ($urandom_range(
          0, 3
      ))
        0: begin
          own_cmd_valid = 1'b1;
          own_cmd_slot  = xfer.slot;
        end
        1: begin
          own_enter_valid = 1'b1;
          own_enter_slot  = xfer.slot;
        end
        2: begin
          own_cpl_valid = 1'b1;
          own_cpl_slot  = xfer.slot;
        end
        default: begin
          own_answer_valid = 1'b1;
          own_answer_slot  = xfer.slot;
        end
      endcase
    end
  endtask

  // A slot is not given out again while its completion is on its way to
  // sx_cpl, as in the block, where sx_cpl frees it
  task automatic own_filter();
    if (own_cmd_valid && (in_flight[own_cmd_slot] != 0 ||
                          (ftl_cpl_valid && ftl_cpl.kind == SX_CPL_SLOT && ftl_cpl.slot == own_cmd_slot)))
      own_cmd_valid = 1'b0;
    if (own_enter_valid && (in_flight[own_enter_slot] != 0 ||
                            (ftl_cpl_valid && ftl_cpl.kind == SX_CPL_SLOT && ftl_cpl.slot == own_enter_slot)))
      own_enter_valid = 1'b0;

    // The release reports an answer that the gate of sx_nvme let through in
    // the cycle before, so none comes while the last cycle had a request of
    // the slot open. A request taken in that cycle did not hold it.
    if (own_answer_valid && answer_blocked[own_answer_slot]) begin
      own_answer_valid = 1'b0;
      n_answer_kept++;
    end
  endtask

  task automatic own_quiet();
    own_cmd_valid = 1'b0;
    own_enter_valid = 1'b0;
    own_cpl_valid = 1'b0;
    own_answer_valid = 1'b0;
    own_release_valid = 1'b0;
  endtask

  // A clean request for the directed cases, 4 KiB unless given
  function automatic sx_ftl_xfer_t directed_request(int unsigned slot, int unsigned offset,
                                                    int unsigned length = 4096);
    sx_ftl_xfer_t t;
    int unsigned  tag;
    tag = next_tag;
    next_tag = (next_tag + 1) % 256;
    t = '0;
    t.tag = 8'(tag);
    t.slot = SX_SLOT_W'(slot);
    t.to_host = 1'(slot % 2);
    t.sram_addr = 32'h0002_0000 + 32'(64 * slot);
    t.offset = 40'(offset);
    t.length = SX_XLEN_W'(length);
    want_status[tag] = SX_XFER_OK;
    err_at[tag] = 32'hffff_ffff;
    err_kind[tag] = SX_SERR_NONE;
    err_sc[tag] = '0;
    hmb_fault[tag] = 0;
    bucket_at[tag] = 32'hffff_ffff;
    tag_in_drain[tag] = 1'b0;
    tag_open_at_drain[tag] = 1'b0;
    tag_wdone_drain[tag] = 1'b0;
    tag_dropped[tag] = 1'b0;
    tag_unread[tag] = 0;
    tag_hmb[tag] = 1'b0;
    tag_host[tag] = slot_base[slot] + longint'(offset);
    tag_open[tag] = 1'b1;
    tag_gen[tag]++;
    tag_taken[tag] = 1'b0;
    tag_slot_err[tag] = 1'b0;
    tag_to_host[tag] = t.to_host;
    tag_asked[tag] = 1'b0;
    tag_slot[tag] = slot;
    tag_offset[tag] = offset;
    tag_length[tag] = length;
    tag_unowned[tag] = 1'b0;
    ev_expected[tag] = 1'b0;
    ev_slot[tag] = slot;
    expect_pieces(tag, t);
    made++;
    made_limit = made;
    return t;
  endfunction

  // HOST AND BUFFER MODELS
  typedef struct packed {
    logic [4:0]  rob;
    logic [63:0] host;
    logic [9:0]  length;
    int unsigned tag;
  } rob_t;

  typedef struct {
    int unsigned rob;
    int unsigned beats;
    int unsigned due;
    bit error;
  } read_t;

  rob_t rob_info[32];
  bit rob_busy[32];
  read_t reads[$];
  int unsigned wdone_due[$];
  int unsigned wdone_rob[$];
  bit wdone_err[$];
  sx_rpiece_t rp_q[$];
  int unsigned rp_tag_q[$];
  int unsigned bus_tag_q[$];  // data burst owners in bus order, NO_TAG for a CQE
  int unsigned b_tag_q[$];
  int unsigned data_tag_q[$];  // owners of data bursts offered to the mux
  int unsigned n_enable_dropped;  // bursts dropped by the mux after their enable fell
  int unsigned burst_beats_left;
  bit burst_aw_sent;
  sx_rpiece_t burst;
  int unsigned b_due[$];
  int unsigned n_owner_full;  // cycles with all 32 write owners in use
  bit b_err[$];
  int unsigned aw_seen;
  int unsigned w_last_seen;
  bit cqe_pending;
  bit cqe_aw_sent;
  int unsigned sqe_wait;
  bit sqe_live;
  bit rob_on_host[32];  // data read taken by the host and not yet answered through the mux
  int unsigned n_local_drop;  // reads dropped by the mux in a drain and answered locally
  bit xfer_taken;
  bit sqe_taken;

  // ACTIVE FUNCTIONS
  // Judged at the start of each sample, on the model state of the cycle
  // before and the requests offered in this cycle. A function with a
  // transfer open past the intake, an SQE read not ended or a CQE without
  // its B must be active. One with nothing of its own in the model for four
  // cycles, while no transfer of any function is in its first cycles or
  // unowned, must not be.
  int unsigned last_take_cycle;

  task automatic fn_check();
    bit strict[SX_FN];
    bit loose[SX_FN];
    bit young;
    young = (cycle - last_take_cycle) <= 3;
    for (int f = 0; f < SX_FN; f++) begin
      strict[f] = 1'b0;
      loose[f] = young;
    end
    for (int unsigned t = 0; t < 256; t++) begin
      if (tag_open[t] && tag_taken[t]) begin
        if (tag_counted[t] && !tag_unowned[t] && tag_taken_cycle[t] < cycle) strict[tag_fn[t]] = 1'b1;
        loose[tag_fn[t]] = 1'b1;
        if (tag_unowned[t]) for (int f = 0; f < SX_FN; f++) loose[f] = 1'b1;
      end
    end
    if (sqe_live) begin
      strict[sqe_user] = 1'b1;
      loose[sqe_user] = 1'b1;
    end
    foreach (cqe_user_q[i]) begin
      strict[cqe_user_q[i]] = 1'b1;
      loose[cqe_user_q[i]] = 1'b1;
    end
    if (hmb_ar_valid) loose[0] = 1'b1;
    for (int f = 0; f < SX_FN; f++) begin
      if (strict[f] && !fn_active[f]) begin
        for (int unsigned t = 0; t < 256; t++)
          if (tag_open[t] && tag_taken[t] && tag_fn[t] == f)
            $display("  tag %0d taken at %0d (now %0d) counted %b slot %0d", t, tag_taken_cycle[t], cycle,
                     tag_counted[t], tag_slot[t]);
        $display("  sqe live %b user %0d, cqe %p", sqe_live, sqe_user, cqe_user_q);
        $error("function %0d has a request or transfer open but is not active", f);
      end
      if (strict[f]) n_fn_sound++;
      quiet[f] = loose[f] ? 0 : quiet[f] + 1;
      if (quiet[f] >= 4) begin
        if (fn_active[f]) $error("function %0d active with nothing of its own for %0d cycles", f,
                                 quiet[f]);
        n_fn_quiet++;
      end
    end
  endtask

  function automatic int unsigned data_reads();
    int unsigned n;
    n = 0;
    foreach (reads[i]) if (reads[i].rob < 32) n++;
    return n;
  endfunction

  task automatic sample ();
    sx_ftl_xfer_t t;
    piece_t p;
    read_t rd;
    int unsigned tag;
    int unsigned rob;
    longint unsigned read_width;
    longint unsigned read_end;
    cycle++;

    xfer_taken = xfer_valid && xfer_ready;
    sqe_taken  = sqe_ar_valid && sqe_ar_ready;
    fn_check();
    if (xfer_taken) last_take_cycle = cycle;
    answer_gate();
    cpl_take();
    cpl_sink();
    check_ownership();
    if (xfer_taken) begin
      tag_taken[xfer.tag] = 1'b1;
      tag_taken_cycle[xfer.tag] = cycle;
      tag_checked[xfer.tag] = !xfer.hmb && xfer.length != 0 && !(&ctl.drain);
    end

    if (seg_req_valid && seg_req_ready) make_segments(seg_req);
    if (seg_valid && seg_ready) void'(seg_q.pop_front());
    if (hmb_req_valid && hmb_req_ready) make_hmb_segments(hmb_req);

    // With segments from both sources waiting, the sources take turns
    if (seg_valid && hmb_seg_valid && (seg_ready || hmb_seg_ready)) begin
      n_both_waiting++;
      if (last_contested == int'(hmb_seg_ready)) $error("one segment source taken twice in a row");
      last_contested = int'(hmb_seg_ready);
    end else if (seg_valid && seg_ready) begin
      last_contested = 0;
    end else if (hmb_seg_valid && hmb_seg_ready) begin
      last_contested = 1;
    end
    if (hmb_seg_valid && hmb_seg_ready) void'(hmb_seg_q.pop_front());
    if (hmb_done) n_hmb_done++;

    // Pieces, matched to the open transfer whose next expected piece they are
    if (wpiece_valid && wpiece_ready) begin
      rob = int'(wpiece.rob);
      if (rob_busy[rob] && !rob_freed[rob]) $error("wpiece on busy reorder slot %0d", rob);
      rob_freed[rob] = 1'b0;
      tag = find_piece(wpiece.sram_addr, wpiece.length, 1'b0);
      if (tag == NO_TAG) begin
        $error("wpiece %p matches no expected piece", wpiece);
      end else begin
        p = want_piece[tag][0];
        p.host[5:0] = wpiece.host_lane;
        if (int'(wpiece.fn) != tag_fn[tag])
          $error("wpiece %p of tag %0d carries function %0d, expected %0d", wpiece, tag,
                 wpiece.fn, tag_fn[tag]);
        if (ctl.drain != '0 && !(&ctl.drain) && !ctl.drain[tag_fn[tag]]) n_other_wpiece++;
        check_piece(tag, p);
        tag_unread[tag]++;
        rob_busy[rob] = 1'b1;
        rob_info[rob] = '{rob: 5'(rob), host: p.host, length: p.length, tag: tag};
      end
    end
    // sx_buf skips the SRAM write of a piece whose function drains, so a
    // transfer with a piece answered in the drain must end aborted
    if (wdone_valid && ctl.drain[tag_fn[rob_info[wdone.rob].tag]]) begin
      tag_wdone_drain[rob_info[wdone.rob].tag] = 1'b1;
      if (!(&ctl.drain)) n_wdone_fn_drain++;
    end
    if (rpiece_valid && rpiece_ready) begin
      tag = find_piece(rpiece.sram_addr, rpiece.length, 1'b1);
      if (tag == NO_TAG) begin
        $error("rpiece %p matches no expected piece", rpiece);
      end else begin
        if (int'(rpiece.fn) != tag_fn[tag])
          $error("rpiece %p of tag %0d carries function %0d, expected %0d", rpiece, tag,
                 rpiece.fn, tag_fn[tag]);
        p.host   = rpiece.host_addr;
        p.sram   = rpiece.sram_addr;
        p.length = rpiece.length;
        check_piece(tag, p);
        rp_q.push_back(rpiece);
        rp_tag_q.push_back(tag);
      end
    end

    // A request may reach the bus only while its function has bus mastering
    // on. In a drain of its function only requests already shown, or taken
    // by the master in the cycle before, may complete their handshake.
    if (host_req.ar_valid && host_rsp.ar_ready && ctl.drain[host_req.ar.user]) n_drain_issued++;
    if (ctl.drain != '0 && host_rsp.r_valid && host_rsp.r.id < SX_ID_SQE) n_drain_beats++;
    if (host_req.aw_valid && host_rsp.aw_ready && ctl.drain[host_req.aw.user]) n_drain_issued++;
    if ((ctl.drain[host_req.ar.user] || !pcie.bus_master_en[host_req.ar.user]) && !ar_held &&
        !allowed_before[host_req.ar.user] && host_req.ar_valid && host_rsp.ar_ready)
      $error("host read %p issued in a drain or with bus mastering off", host_req.ar);
    if ((ctl.drain[host_req.aw.user] || !pcie.bus_master_en[host_req.aw.user]) && !aw_held &&
        !allowed_before[host_req.aw.user] && host_req.aw_valid && host_rsp.aw_ready)
      $error("host write %p issued in a drain or with bus mastering off", host_req.aw);
    ar_held = host_req.ar_valid && !host_rsp.ar_ready &&
        (ar_held || allowed_before[host_req.ar.user] ||
         (!ctl.drain[host_req.ar.user] && pcie.bus_master_en[host_req.ar.user]));
    aw_held = host_req.aw_valid && !host_rsp.aw_ready &&
        (aw_held || allowed_before[host_req.aw.user] ||
         (!ctl.drain[host_req.aw.user] && pcie.bus_master_en[host_req.aw.user]));
    // A data read not yet on the bus when its function drains is dropped
    // with its reorder slot, unless the mux had taken it
    for (int unsigned b = 0; b < 32; b++) begin
      if (rob_busy[b] && !rob_on_host[b] && ctl.drain[tag_fn[rob_info[b].tag]]) rob_freed[b] = 1'b1;
    end
    for (int f = 0; f < SX_FN; f++) begin
      allowed_before[f] = !ctl.drain[f] && pcie.bus_master_en[f];
      if (!pcie.bus_master_en[f]) bme_low_seen[f] = 1'b1;
      if (ctl.drain[f]) drain_seen[f] = 1'b1;
    end

    // With bus mastering off no request may appear on the bus, not even in a
    // drain. One shown before stays until it is taken.
    if (!pcie.bus_master_en[host_req.ar.user] && host_req.ar_valid && !ar_shown_before)
      $error("host read %p shown with bus mastering off", host_req.ar);
    if (!pcie.bus_master_en[host_req.aw.user] && host_req.aw_valid && !aw_shown_before)
      $error("host write %p shown with bus mastering off", host_req.aw);
    ar_shown_before = host_req.ar_valid && !host_rsp.ar_ready;
    aw_shown_before = host_req.aw_valid && !host_rsp.aw_ready;

    // Local answers
    // A data read dropped by the mux before it was shown, because its
    // function's enable fell, ends with SLVERR, which the buffer answers as
    // an error.
    if (data_r_valid && r.last) begin
      rob = int'(r.id);
      if (rob_on_host[rob]) begin
        rob_on_host[rob] = 1'b0;
      end else begin
        if (!bme_low_seen[tag_fn[rob_info[rob].tag]] || r.resp != 2'b10 || !rob_busy[rob])
          $error("local answer %p for reorder slot %0d without its enable dropped", r, rob);
        n_local_drop++;
        wdone_due.push_back(cycle + $urandom_range(3, 30));
        wdone_rob.push_back(rob);
        wdone_err.push_back(1'b1);
      end
    end
    // An SQE read of a draining function, or one dropped as its enable fell,
    // is answered locally
    if (sqe_r_valid && r.last) begin
      if (sqe_on_host) begin
        sqe_on_host = 1'b0;
        sqe_live = 1'b0;
      end else begin
        if (!(drain_seen[sqe_user] || bme_low_seen[sqe_user]) || r.resp != 2'b10)
          $error("SQE beat %p with no SQE read on the host", r);
        if (ctl.drain[sqe_user]) n_fn_local++;
        sqe_live = 1'b0;
        n_local_drop++;
      end
    end

    // Host reads, each with the function of its request in user
    if (host_req.ar_valid && host_rsp.ar_ready && sqe_live && !sqe_on_host &&
        !pcie.bus_master_en[sqe_user] && !ctl.drain[sqe_user] && int'(host_req.ar.user) != sqe_user)
      n_fn_pass++;
    if (host_req.ar_valid && host_rsp.ar_ready) begin
      if (host_req.ar.id < SX_ID_SQE) begin
        rob = int'(host_req.ar.id);
        if (!rob_busy[rob]) $error("data read for free reorder slot %0d", rob);
        // The read asks for exactly the bytes of its piece
        read_width = 64'(1) << host_req.ar.size;
        read_end = (host_req.ar.addr & ~(read_width - 1)) + (64'(host_req.ar.len) + 1) * read_width;
        if (host_req.ar.addr != rob_info[rob].host || host_req.ar.burst != 2'b01 ||
            read_end != rob_info[rob].host + 64'(rob_info[rob].length) ||
            (read_width != BUS_BYTES && (host_req.ar.len != 0 || host_req.ar.addr % read_width != 0)))
        begin
          $error("data read %p does not match its piece %p", host_req.ar, rob_info[rob]);
        end
        if (read_width != BUS_BYTES) n_narrow_reads++;
        if (int'(host_req.ar.user) != tag_fn[rob_info[rob].tag])
          $error("data read %p of tag %0d carries function %0d, expected %0d", host_req.ar,
                 rob_info[rob].tag, host_req.ar.user, tag_fn[rob_info[rob].tag]);
        n_user_checked++;
        tag_unread[rob_info[rob].tag]--;
        rob_on_host[rob] = 1'b1;
        rd.rob = rob;
        rd.beats = int'(host_req.ar.len) + 1;
        rd.due = cycle + $urandom_range(20, 300);
        rd.error = ($urandom_range(0, 199) == 0);
        reads.push_back(rd);
      end else if (host_req.ar.id >= SX_ID_SQE && host_req.ar.id < SX_ID_LIST) begin
        if (int'(host_req.ar.user) != sqe_user)
          $error("SQE read %p carries function %0d, expected %0d", host_req.ar, host_req.ar.user,
                 sqe_user);
        n_user_checked++;
        if (sqe_wait > sqe_latency_max) sqe_latency_max = sqe_wait;
        sqe_on_host = 1'b1;
        rd.rob = int'(host_req.ar.id);
        rd.beats = int'(host_req.ar.len) + 1;
        rd.due = cycle + $urandom_range(5, 60);
        rd.error = 1'b0;
        reads.push_back(rd);
      end
    end

    // Host writes
    if (host_req.aw_valid && host_rsp.aw_ready) begin
      aw_seen++;
      tag = (host_req.aw.addr == CQE_ADDR) ? NO_TAG : data_tag_q.pop_front();
      if (int'(host_req.aw.user) != ((tag == NO_TAG) ? cqe_user : tag_fn[tag]))
        $error("host write %p carries function %0d, expected %0d", host_req.aw, host_req.aw.user,
               (tag == NO_TAG) ? cqe_user : tag_fn[tag]);
      n_user_checked++;
      bus_tag_q.push_back(tag);
    end
    if (host_req.w_valid && host_rsp.w_ready && host_req.w.last) begin
      w_last_seen++;
      // Slow write responses for a stretch of transfers, so that the write
      // owner queue fills and one transfer can hold 32 open pieces
      b_due.push_back(cycle + ((made >= 1000 && made < 1400) ? $urandom_range(300, 600
                      ) : $urandom_range(2, 40)));
      b_err.push_back($urandom_range(0, 149) == 0);
      b_tag_q.push_back(bus_tag_q.pop_front());
    end
    if (data_aw_valid && data_aw_ready) begin
      burst_aw_sent = 1'b1;
      if (ctl.drain[data_aw.user]) begin
        tag_dropped[rp_tag_q[0]] = 1'b1;
        n_drain_dropped++;
      end else begin
        data_tag_q.push_back(rp_tag_q[0]);
      end
    end
    if (data_w_valid && data_w_ready) begin
      burst_beats_left--;
      if (burst_beats_left == 0) begin
        // The mux holds one burst at a time and passes its W beats only
        // after the host took its AW. A burst still waiting for its AW at
        // its last beat was dropped unseen, because its enable fell after
        // the pick.
        if (data_tag_q.size() != 0) begin
          tag_dropped[data_tag_q.pop_front()] = 1'b1;
          n_enable_dropped++;
        end
        void'(rp_q.pop_front());
        void'(rp_tag_q.pop_front());
      end
    end
    if (cqe_aw_valid && cqe_aw_ready) cqe_aw_sent = 1'b1;
    if (cqe_w_valid && cqe_w_ready) begin
      cqe_pending = 1'b0;
      cqe_aw_sent = 1'b0;
    end
    if (cqe_b_valid) begin
      n_cqe_b++;
      if (cqe_user_q.size() == 0) $error("CQE write response with no CQE offered");
      else void'(cqe_user_q.pop_front());
    end

    // Protocol events, each for a request answered without a walk
    if (ev_valid && ev.code == SX_EV_CPL_HELD) begin
      cpl_event();
    end else if (ev_valid && ev.code == SX_EV_BUS_MASTER) begin
      // Bus master enable: once per function until its drain, only after
      // its enable was low
      if (!bme_low_seen[ev.fn] || ev.info[15:1] != '0 || ev.qid != '0 || ev.detail)
        $error("bus master event %p for a function whose enable stayed on", ev);
      if (ev10_count[ev.fn] != 0) $error("second bus master event %p before a drain", ev);
      ev10_count[ev.fn]++;
      ev10_write[ev.fn] = ev.info[0];
    end else if (ev_valid) begin
      tag = int'(ev.info[15:8]);
      n_events++;
      if (ev.code != SX_EV_FTL_PROTOCOL || !ev_expected[tag] || ev_slot[tag] != int'(ev.info[7:0]))
        $error("unexpected event %p", ev);
      ev_expected[tag] = 1'b0;
    end

    // Answers
    if (u_dut.u_piece.wb_count == 6'd32) n_owner_full++;
    slot_err_check();
    if (done_valid && done_ready) begin
      tag = int'(done.tag);
      if (!tag_open[tag]) $error("answer for tag %0d that is not open", tag);
      if (tag_in_drain[tag] && done.status != SX_XFER_ABORTED && done.status != SX_XFER_PROTOCOL)
        $error("tag %0d taken in a drain answered %s", tag, done.status.name());
      if (tag_wdone_drain[tag] && done.status != SX_XFER_ABORTED &&
          done.status != SX_XFER_PROTOCOL)
        $error("tag %0d with a piece answered in the drain of its function answered %s", tag,
               done.status.name());
      if ((tag_dropped[tag] || tag_unread[tag] != 0) && done.status != SX_XFER_ABORTED)
        $error("tag %0d lost data in the drain and answered %s", tag, done.status.name());
      if (tag_unread[tag] != 0) n_drain_unread++;
      if (tag_open_at_drain[tag] && done.status == SX_XFER_ABORTED && want_piece[tag].size() != 0)
        n_drain_lost++;
      if (done.status == SX_XFER_ABORTED) n_aborted++;
      if (done.status == SX_XFER_ABORTED && tag_in_drain[tag]) n_drain_aborted++;
      // Another function answers normally while one drains or has its enable off
      if (done.status == SX_XFER_OK && !bme_low_seen[tag_fn[tag]] && !drain_seen[tag_fn[tag]] &&
          (ctl.drain != '0 || pcie.bus_master_en != '1))
        n_other_done++;
      if (done.status == SX_XFER_ABORTED && tag_fn_stopped[tag]) n_fn_aborted++;
      if (tag_open_at_drain[tag] || tag_in_drain[tag] ||
          (tag_counted[tag] && (bme_low_seen[tag_fn[tag]] || drain_seen[tag_fn[tag]]))) begin
        // Status depends on how far the transfer got when the drain began
      end else if (done.status != want_status[tag]) begin
        if (!(want_status[tag] == SX_XFER_OK && done.status == SX_XFER_HOST_ERR &&
              tag_slot_err[tag])) begin
          $error("tag %0d: status %s, expected %s", tag, done.status.name(),
                 want_status[tag].name());
        end
      end
      if (done.status == SX_XFER_HOST_ERR) n_host_err++;
      if (done.status == SX_XFER_HOST_ERR && tag_hmb[tag]) n_hmb_host_err++;
      if (done.status == SX_XFER_PTR_ERR) n_ptr_err++;
      if (done.status == SX_XFER_PROTOCOL) n_protocol++;
      if (ev_expected[tag]) $error("tag %0d answered before its protocol event", tag);
      if (done.status == SX_XFER_OK && want_piece[tag].size() != 0) begin
        $error("tag %0d answered with %0d pieces missing", tag, want_piece[tag].size());
      end
      tag_open[tag] = 1'b0;
      tag_answered_at[tag] = cycle;
      got_status[tag] = done.status;
      answered++;
    end
  endtask

  // SLOT ERRORS
  // Judged by the answer that is first offered in the same cycle, never by
  // the code. An HMB transfer and a direct answer (no segment request)
  // record nothing.
  logic done_waiting_q;  // an answer was offered and not taken in the cycle before

  always @(posedge clk) done_waiting_q <= rst_n && done_valid && !done_ready;

  task automatic slot_err_check();
    bit fresh;
    bit want;
    int unsigned tag;
    sx_slot_err_t expected;
    fresh = done_valid && !done_waiting_q;
    if (slot_err_valid) n_slot_err++;
    if (slot_err_valid && !fresh) begin
      $error("slot error of slot %0d (%s, sc %h) with no answer first offered", slot_err.slot,
             slot_err.kind.name(), slot_err.sc);
      return;
    end
    if (!fresh) return;

    tag = int'(done.tag);
    want = 1'b0;
    expected = '0;
    expected.slot = SX_SLOT_W'(tag_slot[tag]);
    if (!tag_hmb[tag]) begin
      case (done.status)
        SX_XFER_PTR_ERR: begin
          want = 1'b1;
          expected.kind = err_kind[tag];
          expected.sc = err_sc[tag];
        end
        SX_XFER_HOST_ERR: begin
          want = 1'b1;
          expected.kind = SX_SERR_DATA;
          expected.sc = SX_SC_DATA_XFER_ERROR;
        end
        SX_XFER_ABORTED: begin
          want = tag_asked[tag];
          expected.kind = SX_SERR_CODE;
          expected.sc = SX_SC_ABORT_SQ_DELETED;
        end
        default: ;
      endcase
    end
    if (slot_err_valid !== want || (want && slot_err !== expected)) begin
      $error("tag %0d answered %s with slot error %b (slot %0d, %s, sc %h), expected %b (slot %0d, %s, sc %h)",
             tag, done.status.name(), slot_err_valid, slot_err.slot, slot_err.kind.name(),
             slot_err.sc, want, expected.slot, expected.kind.name(), expected.sc);
      return;
    end

    if (want && done.status == SX_XFER_ABORTED) n_abort_err++;
    if (want && done.status == SX_XFER_PTR_ERR && err_kind[tag] == SX_SERR_CODE) begin
      case (err_sc[tag])
        SX_SC_DATA_XFER_ERROR: n_code_fault[0]++;
        SX_SC_ABORT_REQUESTED: n_code_fault[1]++;
        SX_SC_ABORT_SQ_DELETED: n_code_fault[2]++;
        default: n_code_fault[3]++;
      endcase
    end
  endtask

  task automatic drive();
    bit           cpl_quiet;
    sx_ftl_xfer_t t;
    sx_host_r_t   beat;
    int unsigned  tag;
    int unsigned  pick;

    // New transfer
    if (xfer_taken) xfer_valid = 1'b0;
    if (!xfer_valid && !intake_hold && made < made_limit && $urandom_range(0, 3) == 0) begin
      tag = next_tag;
      if (!tag_open[tag]) begin
        next_tag = (next_tag + 1) % 256;
        t = '0;
        t.tag = 8'(tag);
        t.slot = SX_SLOT_W'($urandom_range(0, SLOTS - 1));
        t.to_host = 1'($urandom);
        t.sram_addr = {$urandom_range(0, 65535), 16'h0} | 32'($urandom_range(0, 4095));
        t.offset = 40'($urandom_range(0, 200000));
        case ($urandom_range(
            0, 3
        ))
          0: t.length = 4096;
          1: t.length = SX_XLEN_W'($urandom_range(1, 600));
          default: t.length = SX_XLEN_W'($urandom_range(1, 20000));
        endcase
        want_status[tag] = SX_XFER_OK;
        err_at[tag] = 32'hffff_ffff;
        err_kind[tag] = SX_SERR_NONE;
        err_sc[tag] = '0;
        hmb_fault[tag] = 0;
        bucket_at[tag] = 32'hffff_ffff;
        tag_in_drain[tag] = 1'b0;
        tag_open_at_drain[tag] = 1'b0;
        tag_wdone_drain[tag] = 1'b0;
        tag_dropped[tag] = 1'b0;
        tag_unread[tag] = 0;
        pick = $urandom_range(0, 49);
        case (pick)
          0: begin
            t.length = 0;
            want_status[tag] = SX_XFER_PROTOCOL;
          end
          1, 8, 9: begin
            t.hmb = 1'b1;
            if (!SX_CFG.hmb_enable) begin
              want_status[tag] = SX_XFER_PROTOCOL;
            end else begin
              n_hmb++;
              t.offset = {8'($urandom_range(0, 255)), 32'($urandom_range(0, 1 << 24))};
              case ($urandom_range(
                  0, 9
              ))
                0: begin
                  hmb_fault[tag]   = $urandom_range(1, 3);
                  want_status[tag] = SX_XFER_PROTOCOL;
                end
                1: begin
                  hmb_fault[tag]   = 4;
                  want_status[tag] = SX_XFER_HOST_ERR;
                end
                default: ;
              endcase
            end
          end
          2, 3, 10, 11: begin
            err_at[tag] = $urandom_range(
                0, int'(((slot_base[t.slot] + t.offset) % PAGE + t.length + PAGE - 1) / PAGE) - 1);
            err_kind[tag] = SX_SERR_PRP_OFFSET;
            err_sc[tag] = SX_SC_PRP_OFFSET_INVALID;
            if (pick >= 10) begin
              err_kind[tag] = SX_SERR_CODE;
              err_sc[tag] = code_fault_sc();
            end
            want_status[tag] = SX_XFER_PTR_ERR;
          end
          4: want_status[tag] = SX_XFER_ABORTED;
          5, 6, 7: begin
            if (t.to_host) begin
              bucket_at[tag] = $urandom_range(0, int'(((slot_base[t.slot] + t.offset) % PAGE +
                                                       t.length + PAGE - 1) / PAGE) - 1);
              n_bucket++;
            end
          end
          default: ;
        endcase
        tag_hmb[tag] = t.hmb && SX_CFG.hmb_enable;
        tag_host[tag] = tag_hmb[tag] ? hmb_base[t.offset[39:32]] + longint'(t.offset[31:0]) :
            slot_base[t.slot] + t.offset;
        tag_open[tag] = 1'b1;
        tag_gen[tag]++;
        tag_taken[tag] = 1'b0;
        tag_slot_err[tag] = 1'b0;
        tag_to_host[tag] = t.to_host;
        tag_asked[tag] = 1'b0;
        tag_slot[tag] = tag_hmb[tag] ? int'(t.offset[39:32]) : int'(t.slot);
        tag_offset[tag] = tag_hmb[tag] ? int'(t.offset[31:0]) : int'(t.offset);
        tag_length[tag] = int'(t.length);
        expect_pieces(tag, t);
        if (want_status[tag] == SX_XFER_PROTOCOL) want_piece[tag].delete();
        tag_unowned[tag] = 1'b0;
        ev_expected[tag] = (t.length == 0) || (t.hmb && !SX_CFG.hmb_enable);
        ev_slot[tag] = int'(t.slot);
        xfer = t;
        xfer_valid = 1'b1;
        made++;
      end
    end

    // Ownership events, now and then for the slot of the request on offer.
    // A completion on offer stays until it is taken, and none is offered
    // once the transfers of a phase are all answered, so the block can go
    // idle.
    if (cpl_taken) ftl_cpl_valid = 1'b0;
    if (own_random) begin
      drive_ownership();
      cpl_quiet = ftl_cpl_valid || (answered == made && made >= made_limit);
      if (!cpl_quiet && own_cpl_valid) begin
        offer_completion(own_cpl_slot, SX_CPL_SLOT);
      end else if (!cpl_quiet && held_count[last_held_slot] != 0 && $urandom_range(0, 399) == 0) begin
        offer_completion(last_held_slot, SX_CPL_SLOT);
      end else if (!cpl_quiet && $urandom_range(0, 199) == 0) begin
        offer_completion($urandom_range(0, SLOTS - 1), SX_CPL_ABORT);
      end
      own_filter();
    end else begin
      own_quiet();
    end

    // Segment source with gaps
    seg_valid = seg_q.size() > 0 && $urandom_range(0, 3) != 0;
    seg = (seg_q.size() > 0) ? seg_q[0] : '0;
    seg_req_ready = ($urandom_range(0, 2) != 0);
    hmb_seg_valid = hmb_seg_q.size() > 0 && $urandom_range(0, 3) != 0;
    hmb_seg = (hmb_seg_q.size() > 0) ? hmb_seg_q[0] : '0;
    hmb_req_ready = ($urandom_range(0, 3) != 0);

    // Buffer side
    wpiece_ready = ($urandom_range(0, 3) != 0);
    rpiece_ready = ($urandom_range(0, 3) != 0) && rp_q.size() < 4;

    // Read beats, one per cycle, of the first due read
    host_rsp.r_valid = 1'b0;
    host_rsp.r = '0;
    for (int unsigned i = 0; i < reads.size(); i++) begin
      if (reads[i].due <= cycle && !host_rsp.r_valid &&
          !(reads[i].rob < 32 && read_hold_fn >= 0 &&
            tag_fn[rob_info[reads[i].rob].tag] == read_hold_fn)) begin
        host_rsp.r_valid = 1'b1;
        host_rsp.r.id = SX_HOST_ID_W'(reads[i].rob);
        host_rsp.r.resp = reads[i].error ? 2'b10 : 2'b00;
        reads[i].beats--;
        host_rsp.r.last = (reads[i].beats == 0);
        if (reads[i].beats == 0) begin
          if (reads[i].rob < 32) begin
            wdone_due.push_back(cycle + $urandom_range(3, 30));
            wdone_rob.push_back(reads[i].rob);
            wdone_err.push_back(reads[i].error);
          end
          reads.delete(i);
        end
      end
    end

    // Write answers from the buffer, in read completion order
    wdone_valid = 1'b0;
    wdone = '0;
    if (wdone_due.size() > 0 && wdone_due[0] <= cycle) begin
      void'(wdone_due.pop_front());
      wdone.rob   = SX_ROB_W'(wdone_rob.pop_front());
      wdone.error = wdone_err.pop_front();
      if (wdone.error) tag_slot_err[rob_info[wdone.rob].tag] = 1'b1;
      rob_busy[wdone.rob] = 1'b0;
      wdone_valid = 1'b1;
    end

    // Buffer write bursts, one per rpiece in order
    if (burst_beats_left == 0 && rp_q.size() > 0 && !burst_aw_sent) begin
      burst = rp_q[0];
      burst_beats_left = (32'(burst.host_addr % BUS_BYTES) + 32'(burst.length) + BUS_BYTES - 1) /
          BUS_BYTES;
    end
    data_aw_valid = burst_beats_left > 0 && !burst_aw_sent;
    data_aw = '0;
    data_aw.addr = burst.host_addr & ~64'(BUS_BYTES - 1);
    data_aw.len = 8'(burst_beats_left - 1);
    data_aw.size = 3'($clog2(BUS_BYTES));
    data_aw.burst = 2'b01;
    data_aw.user = burst.fn;
    data_w_valid = burst_beats_left > 0 && burst_aw_sent;
    data_w = '0;
    data_w.last = (burst_beats_left == 1);
    if (burst_aw_sent && burst_beats_left == 0) burst_aw_sent = 1'b0;

    // Occasional CQE write
    if (!cqe_pending && answered < made_limit && $urandom_range(0, 99) == 0) begin
      cqe_pending = 1'b1;
      cqe_user = rand_fn();
      cqe_user_q.push_back(cqe_user);
      n_cqe_sent++;
    end
    cqe_aw_valid = cqe_pending && !cqe_aw_sent;
    cqe_aw = '0;
    cqe_aw.addr = CQE_ADDR;
    cqe_aw.size = 3'($clog2(BUS_BYTES));
    cqe_aw.burst = 2'b01;
    cqe_aw.user = SX_FN_W'(cqe_user);
    cqe_w_valid = cqe_pending && cqe_aw_sent;
    cqe_w = '0;
    cqe_w.last = 1'b1;
    msix_aw_valid = 1'b0;
    msix_w_valid = 1'b0;

    // Host write responses in order
    host_rsp.b_valid = 1'b0;
    host_rsp.b = '0;
    if (b_due.size() > 0 && b_due[0] <= cycle && host_req.b_ready) begin
      void'(b_due.pop_front());
      host_rsp.b_valid = 1'b1;
      host_rsp.b.resp = b_err.pop_front() ? 2'b10 : 2'b00;
      tag = b_tag_q.pop_front();
      if (host_rsp.b.resp != 2'b00 && tag != NO_TAG) tag_slot_err[tag] = 1'b1;
    end

    // SQE read now and then; latency counted while the bus has no AR
    if (sqe_taken) sqe_ar_valid = 1'b0;
    if (!sqe_live && !(&ctl.drain) && !sqe_stop && (sqe_force || $urandom_range(0, 199) == 0)) begin
      sqe_live = 1'b1;
      sqe_wait = 0;
      sqe_user = sqe_force ? sqe_force_fn : rand_fn();
      sqe_force = 1'b0;
      sqe_ar_valid = 1'b1;
      sqe_ar = '0;
      sqe_ar.user = SX_FN_W'(sqe_user);
      sqe_ar.id = SX_ID_SQE;
      sqe_ar.addr = 64'h2000_0000;
      sqe_ar.size = 3'($clog2(BUS_BYTES));
      sqe_ar.burst = 2'b01;
    end else if (sqe_live && !sqe_on_host && pcie.bus_master_en[sqe_user]) begin
      sqe_wait++;
    end

    host_rsp.ar_ready = ($urandom_range(0, 4) != 0);
    host_rsp.aw_ready = ($urandom_range(0, 3) != 0);
    host_rsp.w_ready = ($urandom_range(0, 5) != 0);
    case (done_mode)
      1: done_ready = 1'b0;
      2: done_ready = 1'b1;
      default: done_ready = ($urandom_range(0, 2) != 0);
    endcase
    gated_ready = sink_mode == 1 || $urandom_range(0, 3) != 0;

    // Firmware answer at the head of its queue, often for the slot of the
    // request or the transfer answer of this cycle. It draws from a generator
    // of its own, so the other stimulus of a seed stays as it was.
    answer_draw = answer_draw * 32'd1664525 + 32'd1013904223;
    case (answer_draw[31:30])
      2'd0: fw_answer_slot = xfer.slot;
      2'd1: fw_answer_slot = done.slot;
      default: fw_answer_slot = SX_SLOT_W'(answer_draw[23:8] % SLOTS);
    endcase
  endtask

  // READ CAUGHT BY THE ENABLE
  // A read taken by the mux in the cycle before its function's bus master
  // enable falls must not reach the bus. It is dropped at once and answered
  // with len + 1 SLVERR beats on its own ID, and the function gets one bus
  // master event for a read. A drain of the function then clears the event
  // state without a second event.
  task automatic held_read(input bit hmb, input logic [7:0] len, input int unsigned fn);
    int unsigned beats;
    int unsigned events;
    bit taken;
    host_rsp = '0;
    xfer_valid = 1'b0;
    hmb_seg_valid = 1'b0;
    seg_valid = 1'b0;
    if (hmb) begin
      hmb_ar_valid = 1'b1;
      hmb_ar = '0;
      hmb_ar.id = SX_ID_HMB;
      hmb_ar.addr = 64'h3000_0040;
      hmb_ar.size = 3'd4;
      hmb_ar.burst = 2'b01;
    end else begin
      sqe_ar_valid = 1'b1;
      sqe_ar = '0;
      sqe_ar.user = SX_FN_W'(fn);
      sqe_ar.id = SX_ID_SQE + 1;
      sqe_ar.addr = 64'h2000_0000;
      sqe_ar.len = len;
      sqe_ar.size = 3'($clog2(BUS_BYTES));
      sqe_ar.burst = 2'b01;
    end
    @(posedge clk);
    taken = hmb ? hmb_ar_ready : sqe_ar_ready;
    if (!taken) $error("held read: the mux did not take the read");
    @(negedge clk);
    hmb_ar_valid = 1'b0;
    sqe_ar_valid = 1'b0;
    pcie.bus_master_en[fn] = 1'b0;
    beats = 0;
    events = 0;
    repeat (40) begin
      @(posedge clk);
      if (host_req.ar_valid) $error("held read shown with bus mastering off");
      if (ev_valid) begin
        events++;
        if (ev.code != SX_EV_BUS_MASTER || int'(ev.fn) != fn || ev.info != 16'h0000)
          $error("held read: event %p, expected a bus master event of function %0d for a read",
                 ev, fn);
      end
      if (sqe_r_valid || hmb_r_valid || list_r_valid || data_r_valid) begin
        beats++;
        if ((hmb ? !hmb_r_valid : !sqe_r_valid) || r.id != (hmb ? SX_ID_HMB : SX_ID_SQE + 1) ||
            r.resp != 2'b10 || r.last != (beats == 32'(len) + 1))
          $error("held read: local beat %0d is %p", beats, r);
      end
    end
    if (beats != 32'(len) + 1) $error("held read: %0d local beats for len %0d", beats, len);
    if (events != 1) $error("held read: %0d bus master events, expected 1", events);
    if (!idle) $error("held read: not idle after the local answer");
    @(negedge clk);
    ctl.drain[fn] = 1'b1;
    repeat (5) begin
      @(posedge clk);
      if (ev_valid) $error("held read: event %p in the drain", ev);
    end
    @(negedge clk);
    ctl.clear[fn] = 1'b1;
    @(negedge clk);
    ctl.clear = '0;
    ctl.drain = '0;
    pcie.bus_master_en = '1;
    n_local_drop++;
  endtask

  // OWNERSHIP CASES
  // Each case starts with the block idle, so a request is taken at the first
  // clock edge after it is offered, together with any handshake driven
  // beside it.
  task automatic step();
    @(posedge clk);
    sample ();
    @(negedge clk);
    drive();
  endtask

  task automatic settle_all();
    for (int w = 0; w < 20000 && (answered < made || !idle); w++) step();
    if (answered < made || !idle) $fatal(1, "ownership cases: transfers left open");
  endtask

  // Kind 1 descriptor, 2 completion, 3 mailbox entry, 4 answer release,
  // which reports an answer taken in the cycle before
  task automatic own_event(int kind, int unsigned slot);
    case (kind)
      1: begin
        own_cmd_valid = 1'b1;
        own_cmd_slot  = SX_SLOT_W'(slot);
      end
      2: offer_completion(slot, SX_CPL_SLOT);
      3: begin
        own_enter_valid = 1'b1;
        own_enter_slot  = SX_SLOT_W'(slot);
      end
      4: begin
        own_answer_valid = 1'b1;
        own_answer_slot  = SX_SLOT_W'(slot);
      end
      default: ;
    endcase
  endtask

  // Offers a request with a handshake of its slot in the same cycle (delay
  // 0) or in the cycle after the request is taken (delay 1)
  task automatic offer(int unsigned slot, int unsigned offset, int kind, int delay);
    if (!xfer_ready) $fatal(1, "ownership cases: intake not ready");
    xfer = directed_request(slot, offset);
    xfer_valid = 1'b1;
    if (delay == 0) own_event(kind, slot);
    step();
    if (!xfer_taken) $fatal(1, "ownership cases: request not taken at once");
    if (delay == 1) begin
      own_event(kind, slot);
      step();
    end
    settle_all();
  endtask

  // The request does not hold the answer in its own cycle. An answer taken
  // then is released in the next cycle and the request is not owned. An
  // answer left waiting is held from the next cycle by the open request.
  task automatic offer_at_answer(int unsigned slot, bit answer_taken);
    if (!xfer_ready) $fatal(1, "ownership cases: intake not ready");
    xfer = directed_request(slot, 0);
    xfer_valid = 1'b1;
    fw_answer_slot = SX_SLOT_W'(slot);
    #1;
    if (fw_answer_open) $error("answer of slot %0d held by a request of its own cycle", slot);
    step();
    if (!xfer_taken) $fatal(1, "ownership cases: request not taken at once");
    fw_answer_slot = SX_SLOT_W'(slot);
    if (answer_taken) own_event(4, slot);
    #1;
    if (!answer_taken && !fw_answer_open)
      $error("answer of slot %0d not held by the request of the cycle before", slot);
    step();
    settle_all();
  endtask

  task automatic ownership_cases();
    // Slot never owned
    offer(1, 0, 0, 0);

    // Completed three cycles before, asked for the same range again
    own_event(1, 2);
    step();
    offer(2, 8192, 0, 0);
    own_event(2, 2);
    repeat (3) step();
    offer(2, 8192, 0, 0);

    // Descriptor taken in the same cycle
    offer(3, 0, 1, 0);

    // Completion taken in the same cycle
    own_event(1, 4);
    step();
    offer(4, 0, 2, 0);

    // Mailbox entry in the same cycle, answer taken in the cycle before
    offer(5, 0, 3, 0);
    own_event(3, 6);
    step();
    offer(6, 0, 4, 0);

    // Completion in the cycle after, descriptor in the cycle after
    own_event(1, 7);
    step();
    offer(7, 0, 2, 1);
    offer(8, 0, 1, 1);

    // Answer of the slot at the head of the queue in the request cycle,
    // taken in that cycle or left waiting
    own_event(3, 9);
    step();
    offer_at_answer(9, 1'b1);
    own_event(3, 10);
    step();
    offer_at_answer(10, 1'b0);
    step();
    own_event(4, 10);
    step();

    if (n_unowned != 6 || n_unowned_idle != 2 || n_unowned_recent != 1 || n_same_set != 1 ||
        n_same_clear != 1 || n_same_enter != 1 || n_same_answer != 1 || n_next_clear != 1 ||
        n_next_answer != 1)
      $fatal(1, "ownership cases: the model did not see the planned cases");
    if (n_protocol != 6 || n_events != 6)
      $fatal(
          1, "ownership cases: %0d protocol answers, %0d events, expected 6", n_protocol, n_events
      );
  endtask

  // DRAIN RELEASE
  // Function f holds an admin slot and a descriptor slot, and the PF holds
  // an admin slot. In the drain of f the FTL completes the descriptor and
  // firmware gives up the admin slot. After the drain both slots of f are
  // not owned (status 4, event 6, no walk), and the PF slot is served. With
  // one function the PF is the drained function.
  localparam int unsigned ADMIN_SLOT = 60;
  localparam int unsigned COMMAND_SLOT = 61;
  localparam int unsigned OTHER_SLOT = 62;

  task automatic release_cases();
    int unsigned f;
    int unsigned tag_drain;
    int unsigned tag_admin;
    int unsigned tag_command;
    int unsigned tag_other;
    int unsigned protocol_before;
    int unsigned events_before;
    f = SX_FN - 1;
    sqe_stop = 1'b1;
    for (int w = 0; w < 2000 && sqe_live; w++) step();

    own_cmd_fn = SX_FN_W'(f);
    own_enter_fn = SX_FN_W'(f);
    own_event(1, COMMAND_SLOT);
    own_event(3, ADMIN_SLOT);
    step();
    if (SX_FN > 1) begin
      own_enter_fn = '0;
      own_event(3, OTHER_SLOT);
      step();
    end

    // Drain of f, with a request of the admin slot while it is still held
    ctl.drain[f] = 1'b1;
    repeat (3) step();
    tag_drain = next_tag;
    offer(ADMIN_SLOT, 0, 0, 0);
    if (got_status[tag_drain] != SX_XFER_ABORTED)
      $error("release cases: admin slot in the drain answered %s, expected aborted",
             got_status[tag_drain].name());

    // Owners give up their slots
    own_event(2, COMMAND_SLOT);
    for (int w = 0; w < 20 && !cpl_taken; w++) step();
    if (!cpl_taken) $fatal(1, "release cases: completion not taken");
    own_release_valid = 1'b1;
    own_release_slot  = SX_SLOT_W'(ADMIN_SLOT);
    step();
    settle_all();

    ctl.clear[f] = 1'b1;
    step();
    ctl.clear[f] = 1'b0;
    ctl.drain[f] = 1'b0;
    forget_stop(f);
    repeat (3) step();

    // Requests after the drain
    protocol_before = n_protocol;
    events_before = n_events;
    tag_admin = next_tag;
    offer(ADMIN_SLOT, 0, 0, 0);
    tag_command = next_tag;
    offer(COMMAND_SLOT, 4096, 0, 0);
    if (got_status[tag_admin] != SX_XFER_PROTOCOL || tag_asked[tag_admin])
      $error("release cases: released admin slot answered %s, walked %b",
             got_status[tag_admin].name(), tag_asked[tag_admin]);
    if (got_status[tag_command] != SX_XFER_PROTOCOL || tag_asked[tag_command])
      $error("release cases: completed descriptor slot answered %s, walked %b",
             got_status[tag_command].name(), tag_asked[tag_command]);
    if (n_protocol - protocol_before != 2 || n_events - events_before != 2)
      $error("release cases: %0d protocol answers and %0d events, expected 2 each",
             n_protocol - protocol_before, n_events - events_before);
    if (SX_FN > 1) begin
      tag_other = next_tag;
      offer(OTHER_SLOT, 0, 0, 0);
      // The host models still inject read and write errors here
      if (!(got_status[tag_other] == SX_XFER_OK ||
            (got_status[tag_other] == SX_XFER_HOST_ERR && tag_slot_err[tag_other])) ||
          !tag_asked[tag_other])
        $error("release cases: admin slot of the PF answered %s, walked %b",
               got_status[tag_other].name(), tag_asked[tag_other]);
    end
    own_cmd_fn = '0;
    own_enter_fn = '0;
    sqe_stop = 1'b0;
  endtask

  // HELD COMPLETIONS
  // These cases step through one clocked process, so that Verilator builds
  // the model tasks once and not at every wait below.
  bit   engine_on;
  event stepped;

  always begin
    @(posedge clk);
    if (engine_on) begin
      sample ();
      @(negedge clk);
      drive();
      ->stepped;
    end
  end

  task automatic hstep();
    @(stepped);
  endtask

  task automatic hsettle();
    for (int w = 0; w < 20000 && (answered < made || !idle); w++) hstep();
    if (answered < made || !idle) $fatal(1, "hold cases: transfers left open");
  endtask

  // The FTL withholds its answers (done_mode 1) so that a request stays open
  // as long as a case needs, and sx_cpl takes every completion at once.
  task automatic take_completion(int unsigned slot, output int unsigned serial,
                                 output int unsigned at);
    offer_completion(slot, SX_CPL_SLOT);
    serial = cpl_serial;
    for (int w = 0; w < 20; w++) begin
      hstep();
      if (cpl_taken) break;
    end
    if (!cpl_taken) $fatal(1, "hold cases: completion of slot %0d not taken", slot);
    at = cycle;
  endtask

  // Dispatches the slot and has one request of it taken
  task automatic open_request(int unsigned slot, int unsigned length, output int unsigned tag);
    own_event(1, slot);
    hstep();
    done_mode = 1;
    xfer = directed_request(slot, 0, length);
    tag = int'(xfer.tag);
    xfer_valid = 1'b1;
    hstep();
    if (!xfer_taken) $fatal(1, "hold cases: request not taken at once");
  endtask

  task automatic wait_answer_offered(int unsigned tag);
    for (int w = 0; w < 20000 && !(done_valid && done.tag == 8'(tag)); w++) hstep();
    if (!(done_valid && done.tag == 8'(tag))) $fatal(1, "hold cases: tag %0d never answered", tag);
  endtask

  task automatic wait_done(int unsigned serial);
    for (int w = 0; w < 20000 && cpl_state[serial] != CPL_DONE; w++) hstep();
    if (cpl_state[serial] != CPL_DONE) $fatal(1, "hold cases: completion %0d never reached sx_cpl", serial);
  endtask

  // Takes the answer and checks the cycles from it to the completion at sx_cpl
  task automatic answer_and_release(int unsigned serial, int unsigned tag, int unsigned latency);
    wait_answer_offered(tag);
    if (cpl_state[serial] == CPL_DONE)
      $error("hold cases: completion %0d passed before its answer", serial);
    done_mode = 2;
    done_ready = 1'b1;
    hstep();
    if (tag_open[tag]) $fatal(1, "hold cases: answer of tag %0d not taken", tag);
    wait_done(serial);
    if (cpl_done_at[serial] - tag_answered_at[tag] != latency)
      $error("hold cases: completion %0d reached sx_cpl %0d cycles after the answer, expected %0d",
             serial, cpl_done_at[serial] - tag_answered_at[tag], latency);
    done_mode = 0;
    hsettle();
  endtask

  task automatic hold_cases();
    int unsigned tag;
    int unsigned tag2;
    int unsigned serial;
    int unsigned serial2;
    int unsigned at;
    int unsigned held_before;
    int unsigned events_before;
    int unsigned slot;
    int unsigned delays[4] = '{1, 2, 5, 200};
    int unsigned lengths[2] = '{512, 16384};
    held_before = n_cpl_held;
    events_before = n_events;

    // Completion 1, 2, 5 and 200 cycles after its slot's request is taken.
    // The first two meet the request in its ownership check.
    slot = 20;
    foreach (delays[d]) begin
      foreach (lengths[l]) begin
        open_request(slot, lengths[l], tag);
        repeat (delays[d] - 1) hstep();
        take_completion(slot, serial, at);
        if (at - tag_taken_cycle[tag] != delays[d]) $fatal(1, "hold cases: completion at the wrong cycle");
        if (!cpl_was_held[serial]) $fatal(1, "hold cases: the model did not hold %0d", serial);
        answer_and_release(serial, tag, 3);
        slot++;
      end
    end

    // Request and completion in the same cycle: the request is not owned and
    // the completion passes in the next cycle
    own_event(1, 40);
    hstep();
    xfer = directed_request(40, 0);
    xfer_valid = 1'b1;
    offer_completion(40, SX_CPL_SLOT);
    serial = cpl_serial;
    hstep();
    if (!xfer_taken || !cpl_taken || cpl_was_held[serial])
      $fatal(1, "hold cases: same-cycle request and completion not taken as planned");
    at = cycle;
    wait_done(serial);
    if (cpl_done_at[serial] != at + 1) $error("hold cases: passing completion took %0d cycles",
                                             cpl_done_at[serial] - at);
    hsettle();

    // Answer taken in the cycle the completion is taken: still held
    open_request(41, 4096, tag);
    wait_answer_offered(tag);
    offer_completion(41, SX_CPL_SLOT);
    serial = cpl_serial;
    done_mode = 2;
    done_ready = 1'b1;
    hstep();
    if (!cpl_taken || tag_open[tag] || !cpl_was_held[serial])
      $fatal(1, "hold cases: completion and answer not taken together");
    wait_done(serial);
    if (cpl_done_at[serial] - tag_answered_at[tag] != 4)
      $error("hold cases: completion with its answer in the same cycle took %0d cycles",
             cpl_done_at[serial] - tag_answered_at[tag]);
    done_mode = 0;
    hsettle();

    // Two held slots at once
    open_request(42, 16384, tag);
    open_request(43, 512, tag2);
    take_completion(42, serial, at);
    take_completion(43, serial2, at);
    if (!cpl_was_held[serial] || !cpl_was_held[serial2]) $fatal(1, "hold cases: two slots not held");
    done_mode = 2;
    wait_done(serial);
    wait_done(serial2);
    done_mode = 0;
    hsettle();

    // The FTL takes no answer until its completions are taken, and the next
    // completion passes while the first one is held
    own_event(1, 45);
    hstep();
    open_request(44, 16384, tag);
    take_completion(44, serial, at);
    take_completion(45, serial2, at);
    for (int w = 0; w < 10 && cpl_state[serial2] != CPL_DONE; w++) hstep();
    if (cpl_state[serial2] != CPL_DONE) $fatal(1, "hold cases: completion stream blocked by a held one");
    if (cpl_state[serial] == CPL_DONE) $error("hold cases: held completion left with its answer withheld");
    done_mode = 2;
    wait_done(serial);
    done_mode = 0;
    hsettle();

    // Drain with a held slot: the answer is aborted, then the completion
    // goes on, as sx_cpl discards completions in a drain
    open_request(46, 16384, tag);
    take_completion(46, serial, at);
    for (int unsigned t = 0; t < 256; t++) tag_open_at_drain[t] = tag_open[t];
    ctl.drain = '1;
    done_mode = 2;
    wait_done(serial);
    for (int w = 0; w < 20000 && (answered < made || !idle); w++) hstep();
    if (answered < made || !idle) $fatal(1, "hold cases: drain did not finish");
    ctl.clear = '1;
    hstep();
    ctl.clear = '0;
    ctl.drain = '0;
    for (int unsigned r = 0; r < 32; r++) rob_busy[r] = 1'b0;
    for (int unsigned t = 0; t < 256; t++) tag_open_at_drain[t] = 1'b0;
    for (int f = 0; f < SX_FN; f++) forget_stop(f);
    done_mode = 0;
    hsettle();

    if (n_cpl_held - held_before != 13 || n_cpl_dup != 0 || n_events - events_before != 1)
      $fatal(1, "hold cases: %0d held, %0d dropped, %0d protocol events, expected 13, 0 and 1",
             n_cpl_held - held_before, n_cpl_dup, n_events - events_before);
    if (event_q.size() != 0 || pass_q.size() != 0) $fatal(1, "hold cases: completions left over");
  endtask

  // FUNCTION CASES
  // The drain and the enable of one function change only after the intake
  // has taken nothing for three cycles, because the block learns the
  // function of a request two cycles after taking it.
  task automatic forget_stop(int unsigned f);
    bme_low_seen[f] = 1'b0;
    drain_seen[f] = 1'b0;
    ev10_count[f] = 0;
  endtask

  task automatic quiesce();
    intake_hold = 1'b1;
    for (int w = 0; w < 200 && xfer_valid; w++) hstep();
    repeat (3) hstep();
  endtask

  function automatic bit fn_open(int unsigned f);
    for (int unsigned t = 0; t < 256; t++) begin
      if (tag_open[t] && tag_taken[t] && tag_fn[t] == f) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic mark_stopped(int unsigned f);
    for (int unsigned t = 0; t < 256; t++) begin
      if (tag_open[t] && tag_fn[t] == f) tag_fn_stopped[t] = 1'b1;
    end
  endtask

  // Ends the drain of f once nothing of it is left, while the others run
  task automatic end_stop(int unsigned f, string what);
    int unsigned w;
    for (w = 0; w < 40000; w++) begin
      hstep();
      if (!fn_open(f) && !(sqe_live && sqe_user == f) && !fn_active[f]) break;
    end
    if (fn_open(f) || fn_active[f]) $fatal(1, "%s of function %0d: not finished", what, f);
    quiesce();
    ctl.clear[f] = 1'b1;
    hstep();
    ctl.clear[f] = 1'b0;
    ctl.drain[f] = 1'b0;
    pcie.bus_master_en[f] = 1'b1;
    quiesce();
    for (int unsigned t = 0; t < 256; t++) begin
      if (tag_fn[t] == f) begin
        tag_open_at_drain[t] = 1'b0;
        tag_fn_stopped[t] = 1'b0;
      end
    end
    forget_stop(f);
    intake_hold = 1'b0;
  endtask

  function automatic int unsigned held_reads(int unsigned f);
    int unsigned n;
    n = 0;
    foreach (reads[i]) if (reads[i].rob < 32 && tag_fn[rob_info[reads[i].rob].tag] == f) n++;
    return n;
  endfunction

  // Drain of function f with traffic of every function. Its transfers are
  // answered aborted once their data stops, its SQE read is answered
  // locally, and the other functions keep being served. Its data reads get
  // no beats for a while around the start, so pieces of it finish in the
  // drain.
  task automatic function_drain(int unsigned f);
    int unsigned other_before;
    int unsigned aborted_before;
    int unsigned local_before;
    made_limit += 500;
    repeat (1200) hstep();
    read_hold_fn = int'(f);
    for (int w = 0; w < 20000 && held_reads(f) == 0; w++) hstep();
    repeat (100) hstep();
    quiesce();
    mark_stopped(f);
    for (int unsigned t = 0; t < 256; t++) tag_open_at_drain[t] = tag_open[t] && tag_fn[t] == f;
    other_before = n_other_done;
    aborted_before = n_fn_aborted;
    local_before = n_fn_local;
    ctl.drain[f] = 1'b1;
    sqe_force = 1'b1;
    sqe_force_fn = f;
    intake_hold = 1'b0;
    made_limit += 300;
    repeat (20) hstep();
    read_hold_fn = -1;
    repeat (2980) begin
      hstep();
      if (sqe_live && sqe_user != f && !sqe_force && n_fn_local == local_before) begin
        sqe_force = 1'b1;
        sqe_force_fn = f;
      end
    end
    end_stop(f, "drain");
    $display("drain of function %0d: %0d answers of other functions, %0d aborted, %0d local SQE answers, made %0d of %0d, answered %0d, cycle %0d",
             f, n_other_done - other_before, n_fn_aborted - aborted_before,
             n_fn_local - local_before, made, made_limit, answered, cycle);
    if (n_other_done == other_before) $error("drain of function %0d: other functions stalled", f);
    if (n_fn_aborted == aborted_before) $error("drain of function %0d: no transfer aborted", f);
    if (n_fn_local == local_before) $error("drain of function %0d: no SQE read answered locally", f);
  endtask

  // Bus master enable of f falls with traffic of every function. One event,
  // no request of f on the bus, other functions' reads pass its waiting SQE
  // read, and after the drain that the event starts its requests are gone.
  task automatic function_enable_stop(int unsigned f);
    int unsigned other_before;
    int unsigned pass_before;
    int unsigned w;
    made_limit += 400;
    repeat (1500) hstep();
    quiesce();
    mark_stopped(f);
    for (int unsigned t = 0; t < 256; t++) tag_open_at_drain[t] = tag_open[t] && tag_fn[t] == f;
    other_before = n_other_done;
    pass_before = n_fn_pass;
    pcie.bus_master_en[f] = 1'b0;
    sqe_force = 1'b1;
    sqe_force_fn = f;
    intake_hold = 1'b0;
    for (w = 0; w < 5000 && ev10_count[f] == 0; w++) hstep();
    if (ev10_count[f] != 1) $error("enable of function %0d off: %0d events", f, ev10_count[f]);
    repeat (20) hstep();
    quiesce();
    mark_stopped(f);
    ctl.drain[f] = 1'b1;
    intake_hold = 1'b0;
    repeat (1500) hstep();
    end_stop(f, "enable stop");
    $display("enable of function %0d off: %0d answers of other functions, %0d reads of others issued past its waiting SQE read",
             f, n_other_done - other_before, n_fn_pass - pass_before);
    if (n_other_done == other_before) $error("enable of function %0d off: others stalled", f);
  endtask

  // WRITE WAITING FOR ITS ENABLE
  // A CQE write of function fw waits while fw has its enable low, with one
  // event for a write and never on the bus, while an MSI-X write and an SQE
  // read of another function go out. A function with its enable low and
  // nothing to issue raises nothing. The drain of fw then drops the CQE
  // with a local OKAY response and no second event.
  task automatic write_event();
    int unsigned fw;
    int unsigned fo;
    int unsigned fi;
    int unsigned events;
    int unsigned msix_b;
    int unsigned cqe_b;
    int unsigned sqe_beats;
    bit b_due_now;
    bit sqe_due;
    logic [4:0] taken;
    fw = $urandom_range(0, SX_FN - 1);
    fo = (fw + 1) % SX_FN;
    fi = (fw + 2) % SX_FN;
    host_rsp = '0;
    xfer_valid = 1'b0;
    seg_valid = 1'b0;
    hmb_seg_valid = 1'b0;
    pcie.bus_master_en[fw] = 1'b0;
    if (SX_FN > 2) pcie.bus_master_en[fi] = 1'b0;
    cqe_aw_valid = 1'b1;
    cqe_aw = '0;
    cqe_aw.user = SX_FN_W'(fw);
    cqe_aw.addr = CQE_ADDR;
    cqe_aw.size = 3'($clog2(BUS_BYTES));
    cqe_aw.burst = 2'b01;
    cqe_w_valid = 1'b1;
    cqe_w = '0;
    cqe_w.last = 1'b1;
    if (SX_FN > 1) begin
      msix_aw_valid = 1'b1;
      msix_aw = '0;
      msix_aw.user = SX_FN_W'(fo);
      msix_aw.addr = 64'hfee0_0000;
      msix_aw.size = 3'd2;
      msix_aw.burst = 2'b01;
      msix_w_valid = 1'b1;
      msix_w = '0;
      msix_w.last = 1'b1;
      sqe_ar_valid = 1'b1;
      sqe_ar = '0;
      sqe_ar.user = SX_FN_W'(fo);
      sqe_ar.id = SX_ID_SQE + 2;
      sqe_ar.size = 3'($clog2(BUS_BYTES));
      sqe_ar.burst = 2'b01;
    end
    host_rsp.ar_ready = 1'b1;
    host_rsp.aw_ready = 1'b1;
    host_rsp.w_ready = 1'b1;
    events = 0;
    msix_b = 0;
    cqe_b = 0;
    sqe_beats = 0;
    b_due_now = 1'b0;
    sqe_due = 1'b0;
    for (int c = 0; c < 60; c++) begin
      @(posedge clk);
      if (host_req.aw_valid && int'(host_req.aw.user) == fw)
        $error("write event: write %p of function %0d shown with its enable low", host_req.aw, fw);
      if (cqe_aw_ready && c < 40) $error("write event: CQE taken before the drain");
      if (ev_valid) begin
        events++;
        if (ev.code != SX_EV_BUS_MASTER || int'(ev.fn) != fw || ev.info != 16'h0001)
          $error("write event: event %p, expected a bus master event of function %0d for a write",
                 ev, fw);
      end
      if (msix_b_valid) msix_b++;
      if (cqe_b_valid) begin
        cqe_b++;
        if (cqe_b_resp != 2'b00) $error("write event: dropped CQE answered %b", cqe_b_resp);
      end
      if (sqe_r_valid) sqe_beats++;
      if (host_req.ar_valid && host_rsp.ar_ready && int'(host_req.ar.user) != fo)
        $error("write event: read id %0d user %0d of the wrong function, expected %0d", host_req.ar.id, host_req.ar.user, fo);
      b_due_now = host_req.w_valid && host_rsp.w_ready && host_req.w.last;
      sqe_due = host_req.ar_valid && host_rsp.ar_ready;
      taken = {msix_aw_ready, msix_w_ready, sqe_ar_ready, cqe_aw_ready, cqe_w_ready};
      @(negedge clk);
      if (taken[4]) msix_aw_valid = 1'b0;
      if (taken[3]) msix_w_valid = 1'b0;
      if (taken[2]) sqe_ar_valid = 1'b0;
      if (taken[1]) cqe_aw_valid = 1'b0;
      if (taken[0]) cqe_w_valid = 1'b0;
      host_rsp.b_valid = b_due_now;
      host_rsp.b = '0;
      host_rsp.r_valid = sqe_due;
      host_rsp.r = '0;
      host_rsp.r.id = SX_ID_SQE + 2;
      host_rsp.r.last = 1'b1;
      if (c == 39) begin
        if (events != 1) $error("write event: %0d events before the drain, expected 1", events);
        if (SX_FN > 1 && (msix_b != 1 || sqe_beats != 1))
          $error("write event: MSI-X of function %0d answered %0d times, SQE read %0d beats", fo,
                 msix_b, sqe_beats);
        if (!fn_active[fw]) $error("write event: function %0d not active with its CQE waiting", fw);
        ctl.drain[fw] = 1'b1;
      end
    end
    if (events != 1 || cqe_b != 1) $error("write event: %0d events, %0d CQE answers", events, cqe_b);
    if (cqe_aw_valid || cqe_w_valid) $error("write event: CQE not dropped in the drain");
    if (fn_active != '0 || !idle) $error("write event: active %b, idle %b at the end", fn_active, idle);
    ctl.clear[fw] = 1'b1;
    @(negedge clk);
    ctl.clear = '0;
    ctl.drain = '0;
    pcie.bus_master_en = '1;
    host_rsp = '0;
  endtask

  // A read of a draining function is taken and answered with len + 1 local
  // SLVERR beats, never shown and with no event, whatever its enable. HMB
  // descriptor reads belong to the PF.
  task automatic drain_read(input bit hmb);
    int unsigned f;
    int unsigned beats;
    logic [7:0] len;
    f = hmb ? 0 : $urandom_range(0, SX_FN - 1);
    len = hmb ? 8'd0 : 8'd2;
    host_rsp = '0;
    host_rsp.ar_ready = 1'b1;
    ctl.drain[f] = 1'b1;
    if (hmb) begin
      hmb_ar_valid = 1'b1;
      hmb_ar = '0;
      hmb_ar.id = SX_ID_HMB + 1;
      hmb_ar.addr = 64'h3000_0080;
      hmb_ar.size = 3'd4;
      hmb_ar.burst = 2'b01;
    end else begin
      sqe_ar_valid = 1'b1;
      sqe_ar = '0;
      sqe_ar.user = SX_FN_W'(f);
      sqe_ar.id = SX_ID_SQE + 3;
      sqe_ar.addr = 64'h2000_1000;
      sqe_ar.len = len;
      sqe_ar.size = 3'($clog2(BUS_BYTES));
      sqe_ar.burst = 2'b01;
    end
    beats = 0;
    for (int c = 0; c < 30; c++) begin
      @(posedge clk);
      if (host_req.ar_valid) $error("drain read: read %p shown in the drain", host_req.ar);
      if (ev_valid) $error("drain read: event %p", ev);
      if (c == 0 && !(hmb ? hmb_ar_ready : sqe_ar_ready)) $error("drain read: read not taken");
      if (sqe_r_valid || hmb_r_valid || list_r_valid || data_r_valid) begin
        beats++;
        if ((hmb ? !hmb_r_valid : !sqe_r_valid) || r.id != (hmb ? SX_ID_HMB + 1 : SX_ID_SQE + 3) ||
            r.resp != 2'b10 || r.last != (beats == 32'(len) + 1))
          $error("drain read: local beat %0d is %p", beats, r);
      end
      @(negedge clk);
      hmb_ar_valid = 1'b0;
      sqe_ar_valid = 1'b0;
    end
    if (beats != 32'(len) + 1) $error("drain read: %0d local beats for len %0d", beats, len);
    if (fn_active != '0 || !idle) $error("drain read: active %b, idle %b at the end", fn_active, idle);
    ctl.clear[f] = 1'b1;
    @(negedge clk);
    ctl.clear = '0;
    ctl.drain = '0;
    n_local_drop++;
  endtask

  // RUN
  initial begin
    int unsigned settle;
    ctl = '0;
    ctl.run = '1;
    pcie = '0;
    pcie.bus_master_en = '1;
    pcie.mps = 3'($urandom_range(0, 2));
    pcie.mrrs = 3'($urandom_range(0, 5));
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_base[s] = (64'($urandom) << 12) | 64'(4 * $urandom_range(0, 1023));
    end
    xfer_valid = 1'b0;
    xfer = '0;
    seg_valid = 1'b0;
    seg = '0;
    seg_req_ready = 1'b0;
    hmb_seg_valid = 1'b0;
    hmb_seg = '0;
    last_contested = -1;
    hmb_req_ready = 1'b0;
    hmb_ar_valid = 1'b0;
    hmb_ar = '0;
    for (int unsigned i = 0; i < 256; i++) begin
      hmb_base[i] = (64'($urandom) << 12) & 64'h000f_ffff_ffff_f000;
    end
    wpiece_ready = 1'b0;
    wdone_valid = 1'b0;
    wdone = '0;
    rpiece_ready = 1'b0;
    host_rsp = '0;
    sqe_ar_valid = 1'b0;
    sqe_ar = '0;
    list_ar_valid = 1'b0;
    list_ar = '0;
    data_aw_valid = 1'b0;
    data_aw = '0;
    data_w_valid = 1'b0;
    data_w = '0;
    cqe_aw_valid = 1'b0;
    cqe_aw = '0;
    cqe_w_valid = 1'b0;
    cqe_w = '0;
    msix_aw_valid = 1'b0;
    msix_aw = '0;
    msix_w_valid = 1'b0;
    msix_w = '0;
    done_ready = 1'b0;
    own_random = 1'b0;
    engine_on = 1'b0;
    own_quiet();
    ftl_cpl_valid = 1'b0;
    ftl_cpl = '0;
    gated_ready = 1'b1;
    fw_answer_slot = '0;
    answer_draw = 32'h2f6b_1d09;
    sink_mode = 1;
    done_mode = 0;
    cpl_serial = 0;
    cpl_taken = 1'b0;
    own_cmd_slot = '0;
    own_cmd_fn = '0;
    own_enter_fn = '0;
    fn_mode = SX_FN > 1;
    intake_hold = 1'b0;
    sqe_stop = 1'b0;
    sqe_force = 1'b0;
    own_cpl_slot = '0;
    own_enter_slot = '0;
    own_answer_slot = '0;
    own_release_slot = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    fork
      begin
        @(negedge clk);
        ownership_cases();
        engine_on = 1'b1;
        hold_cases();
        engine_on = 1'b0;
        own_random = 1'b1;
        sink_mode = 0;

        // On boot the SQE reads stop before the idle check, as after the
        // drains, so that none is left on the host port at the check
        settle = 0;
        made_limit = TRANSFERS;
        while (answered < TRANSFERS || settle < 2000 || (SX_FN == 1 && sqe_live)) begin
          sqe_stop = SX_FN == 1 && settle >= 1000;
          @(posedge clk);
          sample ();
          @(negedge clk);
          drive();
          if (answered == TRANSFERS) settle++;
        end
        sqe_stop = 1'b0;
        if (!idle) $fatal(1, "sx_dma not idle after the random run");

        // Drain with bus mastering on, then with it turned off first. Staged
        // pieces and held reads are dropped, issued requests finish, and
        // transfers taken in the drain are answered aborted.
        for (int pass = 0; pass < 2; pass++) begin
          made_limit += DRAIN_TRANSFERS;
          repeat (1500 + $urandom_range(
              0, 500
          )) begin
            @(posedge clk);
            sample ();
            @(negedge clk);
            drive();
          end
          if (pass == 1) begin
            // Turn bus mastering off while a data read waits for the read mux
            // (white-box wait, for coverage of the held-read case only)
            for (int w = 0; w < 5000 && !u_dut.u_piece.hold_valid_q; w++) begin
              @(posedge clk);
              sample ();
              @(negedge clk);
              drive();
            end
            pcie.bus_master_en = '0;
            repeat (200) begin
              @(posedge clk);
              sample ();
              @(negedge clk);
              drive();
            end
            // Every function with a read waiting to issue has had its event
            for (int unsigned t = 0; t < 256; t++) begin
              if (tag_open[t] && tag_unread[t] != 0 && ev10_count[tag_fn[t]] != 1)
                $error("function %0d has a data read waiting without its enable but %0d events",
                       tag_fn[t], ev10_count[tag_fn[t]]);
            end
            if (sqe_live && !sqe_on_host && ev10_count[sqe_user] != 1)
              $error("function %0d has an SQE read waiting without its enable but %0d events",
                     sqe_user, ev10_count[sqe_user]);
            n_ev10_pass += ev10_count.sum();
          end
          // Begin with host reads outstanding, so issued reads finish in the
          // drain, and with a data burst queued behind another, so the mux
          // takes it in the drain and drops it
          for (
              int w = 0; w < 5000 && pass == 0 && (data_reads() == 0 || rp_q.size() < 2); w++
          ) begin
            @(posedge clk);
            sample ();
            @(negedge clk);
            drive();
          end
          if (idle) $fatal(1, "no traffic when the drain begins");
          for (int unsigned t = 0; t < 256; t++) tag_open_at_drain[t] = tag_open[t];
          ctl.drain = '1;
          settle = 0;
          while (made < made_limit || answered < made || settle < 500) begin
            @(posedge clk);
            sample ();
            @(negedge clk);
            drive();
            settle = (answered == made && idle) ? settle + 1 : 0;
          end
          if (!idle) $fatal(1, "sx_dma not idle after the drain");
          if (made < made_limit) $fatal(1, "transfers were not offered during the drain");
          ctl.clear = '1;
          @(posedge clk);
          sample ();
          @(negedge clk);
          ctl.clear = '0;
          ctl.drain = '0;
          pcie.bus_master_en = '1;
          for (int unsigned r = 0; r < 32; r++) rob_busy[r] = 1'b0;
          for (int unsigned t = 0; t < 256; t++) tag_open_at_drain[t] = 1'b0;
          for (int f = 0; f < SX_FN; f++) forget_stop(f);
        end

        // Traffic again after the drains
        made_limit += 500;
        settle = 0;
        while (answered < made_limit || settle < 2000 || (SX_FN == 1 && sqe_live)) begin
          sqe_stop = SX_FN == 1 && settle >= 1000;
          @(posedge clk);
          sample ();
          @(negedge clk);
          drive();
          if (answered == made_limit) settle++;
        end

        // Functions: a drain of one VF and of the PF while the others run, and
        // a VF whose enable falls
        if (SX_FN > 1) begin
          own_random = 1'b1;
          engine_on = 1'b1;
          function_drain($urandom_range(1, SX_FN - 1));
          function_drain(0);
          function_enable_stop($urandom_range(1, SX_FN - 1));
          made_limit = made;
          sqe_stop = 1'b1;
          for (int w = 0; w < 200000 && (answered < made || !idle || sqe_live || fn_active != '0); w++)
            hstep();
          if (answered < made || !idle || sqe_live || fn_active != '0)
            $fatal(1, "function cases: transfers or reads left open");
          engine_on = 1'b0;
          @(negedge clk);
        end
        if (fn_active != '0) $fatal(1, "functions active %b before the write event case", fn_active);
        write_event();
        drain_read(1'b0);
        drain_read(1'b1);

        if (!idle) $fatal(1, "sx_dma not idle before the held read cases");
        held_read(1'b0, 8'd3, $urandom_range(0, SX_FN - 1));
        held_read(1'b1, 8'd0, 0);

        // Last, so that the random phases keep their stimulus
        own_random = 1'b0;
        sink_mode = 1;
        own_quiet();
        if (!idle) $fatal(1, "sx_dma not idle before the release cases");
        release_cases();
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "watchdog: %0d of %0d transfers answered", answered, made);
      end
    join_any

    $display(
        "MPS code %0d, MRRS code %0d: %0d transfers, %0d pieces, %0d host errors, %0d pointer errors, %0d protocol",
        pcie.mps, pcie.mrrs, answered, n_pieces, n_host_err, n_ptr_err, n_protocol);
    $display("slot errors %0d, CQE bursts %0d of %0d answered, longest SQE wait %0d", n_slot_err,
             n_cqe_b, n_cqe_sent, sqe_latency_max);
    $display("%0d narrow data reads", n_narrow_reads);
    if (n_narrow_reads == 0) $fatal(1, "no narrow data read was issued");
    if (!idle) begin
      $display("mux idle %0d piece idle %0d burst %0d owner %0d hostb %0d aw %0d w %0d",
               u_dut.u_mux.idle_o, u_dut.u_piece.idle_o, u_dut.u_mux.burst_q,
               u_dut.u_mux.b_owner_valid, u_dut.u_mux.host_b_valid, u_dut.u_mux.aw_valid_q,
               host_req.w_valid);
      $fatal(1, "sx_dma not idle at the end");
    end
    $display(
        "HMB transfers %0d, %0d handed to the HMB model, %0d done pulses, %0d host errors, %0d segments taken with both sources waiting",
        n_hmb, n_hmb_taken, n_hmb_done, n_hmb_host_err, n_both_waiting);
    if (n_slot_err != n_host_err - n_hmb_host_err + n_ptr_err + n_abort_err)
      $fatal(1, "slot errors do not match error answers");
    $display("code faults answered: %0d with sc 0x04, %0d with 0x07, %0d with 0x08, %0d other",
             n_code_fault[0], n_code_fault[1], n_code_fault[2], n_code_fault[3]);
    if (n_code_fault[0] == 0 || n_code_fault[1] == 0 || n_code_fault[2] == 0 || n_code_fault[3] == 0)
      $fatal(1, "a code fault class was not answered");
    if (n_hmb_done != n_hmb_taken) $fatal(1, "HMB done pulses do not match HMB requests");
    if (SX_CFG.hmb_enable && (n_hmb_taken == 0 || n_hmb_host_err == 0 || n_both_waiting == 0))
      $fatal(1, "no HMB transfer or HMB host error reached");
    if (aw_seen != w_last_seen) $fatal(1, "%0d AW and %0d bursts on the bus", aw_seen, w_last_seen);
    $display("%0d cycles with every write owner in use", n_owner_full);
    if (n_owner_full == 0) $fatal(1, "the write owner queue never filled");
    $display("aborted %0d (%0d taken in a drain), bucket transfers %0d", n_aborted,
             n_drain_aborted, n_bucket);
    $display("%0d reads dropped by the mux in a drain and answered locally", n_local_drop);
    $display(
        "drain: %0d bursts dropped (%0d more as their enable fell), %0d transfers cut short, %0d with an announced read dropped, %0d requests on the bus finished, %0d read beats taken",
        n_drain_dropped, n_enable_dropped, n_drain_lost, n_drain_unread, n_drain_issued,
        n_drain_beats);
    $display(
        "functions: %0d requests checked for their function, %0d active and %0d quiet checks, %0d bus master events with every enable off",
        n_user_checked, n_fn_sound, n_fn_quiet, n_ev10_pass);
    if (n_user_checked < 1000 || n_fn_sound < 1000 || n_fn_quiet < 1000 ||
        n_ev10_pass == 0)
      $fatal(1, "too few function checks");
    if (n_host_err == 0 || n_ptr_err == 0 || n_protocol == 0 || n_cqe_b == 0) begin
      $fatal(1, "a required case was not reached");
    end
    $display(
        "ownership: %0d requests for slots not owned (%0d never owned, %0d released within 8 cycles), %0d events",
        n_unowned, n_unowned_idle, n_unowned_recent, n_events);
    $display(
        "ownership: same cycle %0d descriptor, %0d completion, %0d mailbox entry, %0d answer; the cycle after %0d completion, %0d answer",
        n_same_set, n_same_clear, n_same_enter, n_same_answer, n_next_clear, n_next_answer);
    for (int unsigned t = 0; t < 256; t++) begin
      if (ev_expected[t]) $fatal(1, "tag %0d: no protocol event", t);
    end
    $display("completions: %0d passed, %0d held (%0d of them dropped as second completions), %0d kind 1, %0d events",
             n_cpl_pass, n_cpl_held, n_cpl_dup, n_cpl_abort, n_held_events);
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (in_flight[s] != 0) $fatal(1, "slot %0d: completion never reached sx_cpl", s);
    end
    if (event_q.size() != 0 || pass_q.size() != 0) $fatal(1, "completions left over at the end");
    if (n_cpl_held < 50 || n_cpl_dup < 3 || n_cpl_abort < 3 || n_cpl_pass < 50)
      $fatal(1, "too few completion gate cases");
    $display("firmware answers: %0d cycles held (%0d by answers taken then), %0d free (%0d with a request taken then), %0d releases kept back",
             n_answer_held, n_answer_last, n_answer_free, n_answer_same_take, n_answer_kept);
    if (n_answer_held < 100 || n_answer_free < 100 || n_answer_same_take < 3 || n_answer_last < 3)
      $fatal(1, "too few firmware answer gate cases");
    if (n_unowned < 20 || n_same_set < 3 || n_same_clear < 3 || n_same_enter < 3 ||
        n_same_answer < 3 || n_next_clear < 3 || n_next_answer < 3)
      $fatal(1, "too few random ownership cases");
    $display("drain of one function: %0d pieces of it answered, %0d pieces of others taken",
             n_wdone_fn_drain, n_other_wpiece);
    if (SX_FN > 1 && (n_wdone_fn_drain == 0 || n_other_wpiece == 0))
      $fatal(1, "no piece answered in the drain of one function or none of another taken");
    if (n_aborted == 0 || n_drain_aborted == 0 || n_bucket == 0 || n_drain_dropped == 0 ||
        n_drain_lost == 0 || n_drain_beats == 0 || n_drain_unread == 0) begin
      $fatal(1, "a required drain, abort or bucket case was not reached");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
