// Directed same-cycle cases of the sx_dma completion gate, against the FTL transfer stream rules.
module tb_dma_hold;
  import sx_pkg::*;

  localparam int XFERS = 16;
  localparam int XID_W = $clog2(XFERS);
  localparam int WATCHDOG_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic                        cpl_valid;
  logic                        cpl_ready;
  sx_ftl_cpl_t                 cpl;
  logic                        out_valid;
  logic                        out_ready;
  sx_ftl_cpl_t                 out;
  logic                        accept;
  logic        [    XID_W-1:0] accept_xid;
  logic                        accept_open;
  logic        [SX_SLOT_W-1:0] accept_slot;
  logic                        done_fire;
  logic        [    XID_W-1:0] done_xid;
  logic        [SX_SLOT_W-1:0] answer_slot;
  logic                        answer_open;
  logic                        ev_busy;
  logic                        ev_valid;
  sx_event_t                   ev;
  logic                        idle;

  sx_dma_hold #(
      .XFERS(XFERS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cpl_valid_i  (cpl_valid),
      .cpl_ready_o  (cpl_ready),
      .cpl_i        (cpl),
      .out_valid_o  (out_valid),
      .out_ready_i  (out_ready),
      .out_o        (out),
      .accept_i     (accept),
      .accept_xid_i (accept_xid),
      .accept_open_i(accept_open),
      .accept_slot_i(accept_slot),
      .done_fire_i  (done_fire),
      .done_xid_i   (done_xid),
      .answer_slot_i(answer_slot),
      .answer_open_o(answer_open),
      .ev_busy_i    (ev_busy),
      .ev_valid_o   (ev_valid),
      .ev_o         (ev),
      .idle_o       (idle)
  );

  // MONITOR
  int cycle;
  int errors;
  int take_cycle;
  int out_cycle[$];
  int out_slot[$];
  int out_status[$];
  int ev_info[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (cpl_valid && cpl_ready) take_cycle <= cycle;
      if (out_valid && out_ready) begin
        out_cycle.push_back(cycle);
        out_slot.push_back(int'(out.slot));
        out_status.push_back(int'(out.status));
      end
      if (ev_valid) ev_info.push_back(int'(ev.info));
    end
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // STIMULUS
  task automatic quiet();
    cpl_valid   = 1'b0;
    cpl         = '0;
    accept      = 1'b0;
    accept_xid  = '0;
    accept_open = 1'b0;
    accept_slot = '0;
    done_fire   = 1'b0;
    done_xid    = '0;
    answer_slot = '0;
    ev_busy     = 1'b0;
    out_ready   = !out_stall;
  endtask

  // Inputs change after the falling edge and are taken at the next rising edge
  task automatic step();
    @(negedge clk);
    quiet();
  endtask

  task automatic drive_request(input int xid, input int slot);
    accept      = 1'b1;
    accept_xid  = XID_W'(xid);
    accept_open = 1'b1;
    accept_slot = SX_SLOT_W'(slot);
  endtask

  task automatic drive_answer(input int xid);
    done_fire = 1'b1;
    done_xid  = XID_W'(xid);
  endtask

  task automatic drive_completion(input int slot, input int status);
    cpl_valid  = 1'b1;
    cpl.kind   = SX_CPL_SLOT;
    cpl.slot   = SX_SLOT_W'(slot);
    cpl.status = sx_status_t'(status);
  endtask

  task automatic settle();
    repeat (20) step();
    if (!idle) fail("gate not idle after a case");
  endtask

  task automatic clear_log();
    out_cycle.delete();
    out_slot.delete();
    out_status.delete();
    ev_info.delete();
  endtask

  // The cycle of the next rising edge, in the numbering of the monitor
  function automatic int now();
    return cycle;
  endfunction

  // CHECKS
  task automatic expect_outs(input string name, input int count);
    if (out_cycle.size() != count) begin
      fail($sformatf(
           "%s: %0d completions reached sx_cpl, expected %0d", name, out_cycle.size(), count));
    end
  endtask

  task automatic expect_out_at(input string name, input int index, input int slot, input int at);
    if (out_cycle.size() <= index) return;
    if (out_slot[index] != slot || out_cycle[index] != at) begin
      fail($sformatf(
           "%s: completion %0d reached sx_cpl for slot %0d in cycle %0d, expected slot %0d in cycle %0d",
           name,
           index,
           out_slot[index],
           out_cycle[index],
           slot,
           at
           ));
    end
  endtask

  task automatic expect_events(input string name, input int count, input int slot,
                               input bit dropped);
    int seen;
    seen = 0;
    foreach (ev_info[i]) begin
      if ((ev_info[i] & 'hff) == slot && ev_info[i][15] == dropped) seen++;
    end
    if (ev_info.size() != count || seen != count) begin
      fail($sformatf(
           "%s: %0d events (%0d for slot %0d with bit 15 = %0d), expected %0d",
           name,
           ev_info.size(),
           seen,
           slot,
           dropped,
           count
           ));
    end
  endtask

  // CASES
  int pass_latency;
  bit out_stall;

  // A completion with no open request of its slot gives the latency every
  // other outcome is measured against.
  task automatic case_pass();
    int taken;
    clear_log();
    drive_completion(3, 1);
    taken = now();
    step();
    settle();
    expect_outs("pass", 1);
    expect_events("pass", 0, 3, 1'b0);
    pass_latency = (out_cycle.size() == 1) ? out_cycle[0] - taken : 1;
    $display("pass: completion to sx_cpl in %0d cycles", pass_latency);
  endtask

  // A request of the slot taken in the cycle of the completion is not open
  task automatic case_request_same_cycle();
    int taken;
    clear_log();
    drive_request(1, 6);
    drive_completion(6, 2);
    taken = now();
    step();
    repeat (3) step();
    drive_answer(1);
    step();
    settle();
    expect_outs("request in the completion cycle", 1);
    expect_out_at("request in the completion cycle", 0, 6, taken + pass_latency);
    expect_events("request in the completion cycle", 0, 6, 1'b0);
  endtask

  // A request taken 1 or 2 cycles before the completion holds it, and the
  // completion follows as one taken 2 cycles after the answer.
  task automatic case_request_before(input int gap);
    int answered;
    string name;
    name = $sformatf("request %0d cycles before", gap);
    clear_log();
    drive_request(2, 7);
    step();
    repeat (gap - 1) step();
    drive_completion(7, 3);
    step();
    repeat (4) step();
    drive_answer(2);
    answered = now();
    step();
    settle();
    expect_outs(name, 1);
    expect_out_at(name, 0, 7, answered + 2 + pass_latency);
    expect_events(name, 1, 7, 1'b0);
  endtask

  // An answer taken in the completion cycle still holds it, for 3 cycles
  task automatic case_answer_same_cycle();
    int taken;
    clear_log();
    drive_request(3, 8);
    step();
    repeat (3) step();
    drive_answer(3);
    drive_completion(8, 4);
    taken = now();
    step();
    settle();
    expect_outs("answer in the completion cycle", 1);
    expect_out_at("answer in the completion cycle", 0, 8, taken + 3 + pass_latency);
    expect_events("answer in the completion cycle", 1, 8, 1'b0);
  endtask

  // A second completion of a held slot, with the one request the first waits
  // for answered `lag` cycles after the second is taken. The second reaches
  // the hold check 1 cycle after it is taken. Answered before that, both
  // completions reach sx_cpl. Answered in that cycle or later, the request
  // still counts as open there and the second is dropped with bit 15.
  task automatic case_second(input int lag);
    string name;
    bit both;
    name = $sformatf("second completion, answer %0d cycles after it", lag);
    both = (lag < 1);
    clear_log();
    drive_request(4, 9);
    step();
    step();
    drive_completion(9, 5);
    step();
    repeat (3) step();
    drive_completion(9, 6);
    if (lag == 0) drive_answer(4);
    step();
    for (int c = 1; c <= 4; c++) begin
      if (c == lag) drive_answer(4);
      step();
    end
    settle();
    if (both) begin
      expect_outs(name, 2);
      expect_events(name, 2, 9, 1'b0);
    end else begin
      expect_outs(name, 1);
      if (ev_info.size() != 2 || ev_info[0][15] || !ev_info[1][15]) begin
        fail($sformatf(
             "%s: events %p, expected one for the held and one with bit 15 for the dropped",
             name,
             ev_info
             ));
      end
    end
  endtask

  // Two held slots answered in consecutive cycles leave one every 3 cycles,
  // and completions that pass meanwhile keep their order.
  task automatic case_two_held();
    int answered;
    clear_log();
    drive_request(6, 11);
    step();
    drive_request(7, 12);
    step();
    step();
    drive_completion(11, 1);
    step();
    drive_completion(12, 2);
    step();
    repeat (2) step();
    drive_answer(6);
    answered = now();
    step();
    drive_answer(7);
    step();
    drive_completion(13, 3);
    step();
    drive_completion(14, 4);
    #1;
    while (!cpl_ready) begin
      @(negedge clk);
      #1;
    end
    step();
    settle();
    expect_outs("two held", 4);
    if (ev_info.size() != 2 || ev_info[0] != 11 || ev_info[1] != 12) begin
      fail($sformatf("two held: events %p, expected one for slot 11 and one for slot 12", ev_info));
    end
    if (out_slot.size() == 4) begin
      expect_out_at("two held", 0, 11, answered + 2 + pass_latency);
      if (out_slot[3] != 12 || out_cycle[3] != out_cycle[0] + 3) begin
        fail($sformatf(
             "two held: slot 12 reached sx_cpl in cycle %0d as completion %0d, expected cycle %0d",
             out_cycle[3],
             3,
             out_cycle[0] + 3
             ));
      end
      if (out_slot[1] != 13 || out_slot[2] != 14)
        fail("two held: passing completions out of order");
    end
  endtask

  // A passing completion that is offered and not taken keeps the output when
  // a held one is released behind it.
  task automatic case_release_behind_offer();
    clear_log();
    drive_request(8, 15);
    step();
    step();
    drive_completion(15, 5);
    step();
    repeat (2) step();
    out_stall = 1'b1;
    drive_completion(16, 6);
    out_ready = 1'b0;
    step();
    drive_answer(8);
    step();
    repeat (6) step();
    out_stall = 1'b0;
    step();
    settle();
    expect_outs("release behind an offer", 2);
    if (out_slot.size() == 2 && (out_slot[0] != 16 || out_slot[1] != 15)) begin
      fail($sformatf(
           "release behind an offer: slots %0d then %0d, expected 16 then 15",
           out_slot[0],
           out_slot[1]
           ));
    end
  endtask

  // A firmware answer waits while a request of its slot is open, counting
  // one whose transfer answer is taken in that cycle. A request taken in the
  // answer's cycle does not hold it then, only from the next cycle on.
  task automatic expect_answer_open(input string name, input bit want);
    #1;
    if (answer_open !== want)
      fail($sformatf("%s: answer open %b, expected %b", name, answer_open, want));
  endtask

  task automatic case_firmware_answer();
    answer_slot = SX_SLOT_W'(20);
    expect_answer_open("firmware answer, nothing open", 1'b0);
    drive_request(13, 20);
    answer_slot = SX_SLOT_W'(20);
    expect_answer_open("firmware answer, request in its cycle", 1'b0);
    step();
    answer_slot = SX_SLOT_W'(20);
    expect_answer_open("firmware answer, request in the cycle before", 1'b1);
    answer_slot = SX_SLOT_W'(21);
    expect_answer_open("firmware answer of another slot", 1'b0);
    step();
    answer_slot = SX_SLOT_W'(20);
    drive_answer(13);
    expect_answer_open("firmware answer, request answered in its cycle", 1'b1);
    step();
    answer_slot = SX_SLOT_W'(20);
    expect_answer_open("firmware answer after the request answered", 1'b0);
    accept      = 1'b1;
    accept_xid  = XID_W'(14);
    accept_open = 1'b0;
    accept_slot = SX_SLOT_W'(20);
    expect_answer_open("firmware answer, request not open", 1'b0);
    step();
    answer_slot = SX_SLOT_W'(20);
    expect_answer_open("firmware answer, request not open, next cycle", 1'b0);
    step();
    settle();
  endtask

  // A new request of the slot taken in the cycle the last open one answers:
  // the answer stays held in that cycle by the old request and from the next
  // cycle by the new one. A completion of the slot taken in the first cycle
  // waits only for the old request, whose answer is taken with it, and one
  // taken in the second cycle waits for the new request.
  task automatic case_firmware_answer_handover(input int completion_at);
    int taken;
    int answered;
    clear_log();
    drive_request(3, 22);
    step();
    answer_slot = SX_SLOT_W'(22);
    expect_answer_open("handover, first request open", 1'b1);
    step();
    drive_answer(3);
    drive_request(4, 22);
    if (completion_at == 0) begin
      drive_completion(22, 5);
      taken = now();
    end
    answer_slot = SX_SLOT_W'(22);
    expect_answer_open("handover, first answered, second taken", 1'b1);
    step();
    if (completion_at == 1) drive_completion(22, 5);
    answer_slot = SX_SLOT_W'(22);
    expect_answer_open("handover, second open", 1'b1);
    step();
    answer_slot = SX_SLOT_W'(22);
    expect_answer_open("handover, second still open", 1'b1);
    repeat (5) step();
    if (completion_at == 1) expect_outs("handover, completion held", 0);
    drive_answer(4);
    answered = now();
    answer_slot = SX_SLOT_W'(22);
    expect_answer_open("handover, second answered in its cycle", 1'b1);
    step();
    answer_slot = SX_SLOT_W'(22);
    expect_answer_open("handover, nothing open", 1'b0);
    step();
    settle();
    expect_outs("handover", 1);
    expect_out_at("handover", 0, 22,
                  (completion_at == 0) ? taken + 3 + pass_latency : answered + 2 + pass_latency);
    expect_events("handover", 1, 22, 1'b0);
  endtask

  // Reset while a completion is held leaves nothing open
  task automatic case_reset_mid_hold();
    int taken;
    clear_log();
    drive_request(5, 10);
    step();
    step();
    drive_completion(10, 7);
    step();
    repeat (2) step();
    rst_n = 1'b0;
    repeat (2) step();
    rst_n = 1'b1;
    step();
    clear_log();
    drive_completion(10, 8);
    taken = now();
    step();
    settle();
    expect_outs("after reset", 1);
    expect_out_at("after reset", 0, 10, taken + pass_latency);
    expect_events("after reset", 0, 10, 1'b0);
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    out_stall = 1'b0;
    quiet();
    repeat (3) step();
    rst_n = 1'b1;
    step();

    case_pass();
    case_request_same_cycle();
    case_request_before(1);
    case_request_before(2);
    case_answer_same_cycle();
    case_second(0);
    case_second(1);
    case_second(3);
    case_two_held();
    case_release_behind_offer();
    case_firmware_answer();
    case_firmware_answer_handover(0);
    case_firmware_answer_handover(1);
    case_reset_mid_hold();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
