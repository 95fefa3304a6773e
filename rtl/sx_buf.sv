// Data buffers between the host master and data SRAM, with byte-lane alignment both ways.
module sx_buf
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG        = SX_CFG,
    parameter type     sram_req_t = sx_sram_req_t,
    parameter type     sram_rsp_t = sx_sram_rsp_t
) (
    input logic    clk,
    input logic    rst_n,
    input sx_ctl_t ctl_i,

    // host read data, data class only
    input logic       r_valid_i,
    input sx_host_r_t r_i,

    // host to data SRAM
    input  logic            wpiece_valid_i,
    output logic            wpiece_ready_o,
    input  sx_wpiece_t      wpiece_i,
    output logic            wdone_valid_o,
    output sx_wpiece_done_t wdone_o,

    // data SRAM to host
    input  logic        rpiece_valid_i,
    output logic        rpiece_ready_o,
    input  sx_rpiece_t  rpiece_i,
    output logic        aw_valid_o,
    input  logic        aw_ready_i,
    output sx_host_ax_t aw_o,
    output logic        w_valid_o,
    input  logic        w_ready_i,
    output sx_host_w_t  w_o,

    // data SRAM master
    output sram_req_t sram_req_o,
    input  sram_rsp_t sram_rsp_i,

    output logic idle_o
);

  logic        rob_idle;
  logic        stage_idle;
  logic        all_clear;
  sx_sram_ax_t sram_aw;
  logic        sram_aw_valid;
  sx_sram_w_t  sram_w;
  logic        sram_w_valid;
  logic        sram_b_ready;
  sx_sram_ax_t sram_ar;
  logic        sram_ar_valid;
  logic        sram_r_ready;

  // The busy count covers the slots of every function, so it is cleared only
  // when every function clears at once.
  assign all_clear = (CFG.functions == 1) ? ctl_i.clear[0] :
      ((&ctl_i.clear) || (ctl_i.all && (|ctl_i.clear)));

  // HOST TO DATA SRAM
  sx_buf_rob #(
      .CFG(CFG)
  ) u_rob (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_i       (all_clear),
      .drain_i       (ctl_i.drain),
      .r_valid_i     (r_valid_i),
      .r_i           (r_i),
      .wpiece_valid_i(wpiece_valid_i),
      .wpiece_ready_o(wpiece_ready_o),
      .wpiece_i      (wpiece_i),
      .wdone_valid_o (wdone_valid_o),
      .wdone_o       (wdone_o),
      .aw_valid_o    (sram_aw_valid),
      .aw_ready_i    (sram_rsp_i.aw_ready),
      .aw_o          (sram_aw),
      .w_valid_o     (sram_w_valid),
      .w_ready_i     (sram_rsp_i.w_ready),
      .w_o           (sram_w),
      .b_valid_i     (sram_rsp_i.b_valid),
      .b_ready_o     (sram_b_ready),
      .b_i           (sram_rsp_i.b),
      .idle_o        (rob_idle)
  );

  // DATA SRAM TO HOST
  sx_buf_stage #(
      .CFG(CFG)
  ) u_stage (
      .clk           (clk),
      .rst_n         (rst_n),
      .drain_i       (ctl_i.drain),
      .rpiece_valid_i(rpiece_valid_i),
      .rpiece_ready_o(rpiece_ready_o),
      .rpiece_i      (rpiece_i),
      .ar_valid_o    (sram_ar_valid),
      .ar_ready_i    (sram_rsp_i.ar_ready),
      .ar_o          (sram_ar),
      .r_valid_i     (sram_rsp_i.r_valid),
      .r_ready_o     (sram_r_ready),
      .r_i           (sram_rsp_i.r),
      .aw_valid_o    (aw_valid_o),
      .aw_ready_i    (aw_ready_i),
      .aw_o          (aw_o),
      .w_valid_o     (w_valid_o),
      .w_ready_i     (w_ready_i),
      .w_o           (w_o),
      .idle_o        (stage_idle)
  );

  // DATA SRAM MASTER
  always_comb begin
    sram_req_o          = '0;
    sram_req_o.aw       = sram_aw;
    sram_req_o.aw_valid = sram_aw_valid;
    sram_req_o.w        = sram_w;
    sram_req_o.w_valid  = sram_w_valid;
    sram_req_o.b_ready  = sram_b_ready;
    sram_req_o.ar       = sram_ar;
    sram_req_o.ar_valid = sram_ar_valid;
    sram_req_o.r_ready  = sram_r_ready;
  end

  assign idle_o = rob_idle && stage_idle;

  logic unused_ctl;
  assign unused_ctl = ^{ctl_i.start, ctl_i.fetch, ctl_i.flush, ctl_i.flr, ctl_i.run};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_data_class_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_i |-> 32'(r_i.id - SX_ID_DATA) < CFG.rob_reads);

  a_sram_no_write_id :
  assert property (@(posedge clk) disable iff (!rst_n) sram_aw_valid |-> sram_aw.id == '0);
`endif

endmodule
