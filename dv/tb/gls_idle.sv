// Synthesized sx_nvme with every input idle, giving its handshake and status outputs as one vector.
module gls_idle
  import sx_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic [25:0] control
);

  sx_bar_req_t  bar_req;
  sx_bar_rsp_t  bar_rsp;
  sx_host_req_t host_req;
  sx_host_rsp_t host_rsp;
  sx_sram_req_t sram_req;
  sx_sram_rsp_t sram_rsp;
  sx_fw_req_t   fw_req;
  sx_fw_rsp_t   fw_rsp;
  sx_pcie_t     pcie;
  sx_ftl_cmd_t  ftl_cmd;
  sx_ftl_xfer_t ftl_xfer;
  sx_ftl_done_t ftl_done;
  sx_ftl_cpl_t  ftl_cpl;
  logic [SX_FN-1:0] flr_done;
  logic         cmd_valid;
  logic         xfer_ready;
  logic         done_valid;
  logic         cpl_ready;
  logic         fw_irq;

  assign bar_req  = '0;
  assign host_rsp = '0;
  assign sram_rsp = '0;
  assign fw_req   = '0;
  assign pcie     = '0;
  assign ftl_xfer = '0;
  assign ftl_cpl  = '0;

  sx_nvme u_nvme (
      .clk             (clk),
      .rst_n           (rst_n),
      .bar_req_i       (bar_req),
      .bar_rsp_o       (bar_rsp),
      .host_req_o      (host_req),
      .host_rsp_i      (host_rsp),
      .pcie_i          (pcie),
      .flr_done_o      (flr_done),
      .ftl_cmd_valid_o (cmd_valid),
      .ftl_cmd_ready_i (1'b0),
      .ftl_cmd_o       (ftl_cmd),
      .ftl_xfer_valid_i(1'b0),
      .ftl_xfer_ready_o(xfer_ready),
      .ftl_xfer_i      (ftl_xfer),
      .ftl_done_valid_o(done_valid),
      .ftl_done_ready_i(1'b0),
      .ftl_done_o      (ftl_done),
      .ftl_cpl_valid_i (1'b0),
      .ftl_cpl_ready_o (cpl_ready),
      .ftl_cpl_i       (ftl_cpl),
      .sram_req_o      (sram_req),
      .sram_rsp_i      (sram_rsp),
      .fw_req_i        (fw_req),
      .fw_rsp_o        (fw_rsp),
      .fw_irq_o        (fw_irq)
  );

  // CONTROL OUTPUTS
  // Bit 25 down to bit 0, in the order gls_xcheck.v names them.
  assign control = {
    bar_rsp.aw_ready,
    bar_rsp.w_ready,
    bar_rsp.b_valid,
    bar_rsp.ar_ready,
    bar_rsp.r_valid,
    host_req.aw_valid,
    host_req.w_valid,
    host_req.b_ready,
    host_req.ar_valid,
    host_req.r_ready,
    sram_req.aw_valid,
    sram_req.w_valid,
    sram_req.b_ready,
    sram_req.ar_valid,
    sram_req.r_ready,
    fw_rsp.aw_ready,
    fw_rsp.w_ready,
    fw_rsp.b_valid,
    fw_rsp.ar_ready,
    fw_rsp.r_valid,
    cmd_valid,
    xfer_ready,
    done_valid,
    cpl_ready,
    fw_irq,
    ^flr_done  // one bit per function, X while any of them is
  };

endmodule
