// Testbench wrapper that flattens the sx_nvme port structs into plain ports.
module tb_top
  import sx_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,

    // BUILD SHAPE
    output logic [31:0]  cfg_data_width,
    output logic [31:0]  cfg_io_queues,
    output logic [31:0]  cfg_slots,
    output logic [31:0]  cfg_vectors,
    output logic [31:0]  cfg_namespaces,
    output logic [31:0]  cfg_mdts_bytes,
    output logic [31:0]  cfg_queue_entries,
    output logic         cfg_sgl,
    output logic         cfg_hmb,

    // BAR0
    input  logic         bar_aw_valid,
    output logic         bar_aw_ready,
    input  logic [7:0]   bar_aw_id,
    input  logic [15:0]  bar_aw_addr,
    input  logic [7:0]   bar_aw_len,
    input  logic [2:0]   bar_aw_size,
    input  logic [1:0]   bar_aw_burst,
    input  logic         bar_w_valid,
    output logic         bar_w_ready,
    input  logic [63:0]  bar_w_data,
    input  logic [7:0]   bar_w_strb,
    input  logic         bar_w_last,
    output logic         bar_b_valid,
    input  logic         bar_b_ready,
    output logic [7:0]   bar_b_id,
    output logic [1:0]   bar_b_resp,
    input  logic         bar_ar_valid,
    output logic         bar_ar_ready,
    input  logic [7:0]   bar_ar_id,
    input  logic [15:0]  bar_ar_addr,
    input  logic [7:0]   bar_ar_len,
    input  logic [2:0]   bar_ar_size,
    input  logic [1:0]   bar_ar_burst,
    output logic         bar_r_valid,
    input  logic         bar_r_ready,
    output logic [7:0]   bar_r_id,
    output logic [63:0]  bar_r_data,
    output logic [1:0]   bar_r_resp,
    output logic         bar_r_last,

    // HOST MASTER
    output logic         host_aw_valid,
    input  logic         host_aw_ready,
    output logic [7:0]   host_aw_id,
    output logic [63:0]  host_aw_addr,
    output logic [7:0]   host_aw_len,
    output logic [2:0]   host_aw_size,
    output logic [1:0]   host_aw_burst,
    output logic         host_w_valid,
    input  logic         host_w_ready,
    output logic [255:0] host_w_data,
    output logic [31:0]  host_w_strb,
    output logic         host_w_last,
    input  logic         host_b_valid,
    output logic         host_b_ready,
    input  logic [7:0]   host_b_id,
    input  logic [1:0]   host_b_resp,
    output logic         host_ar_valid,
    input  logic         host_ar_ready,
    output logic [7:0]   host_ar_id,
    output logic [63:0]  host_ar_addr,
    output logic [7:0]   host_ar_len,
    output logic [2:0]   host_ar_size,
    output logic [1:0]   host_ar_burst,
    input  logic         host_r_valid,
    output logic         host_r_ready,
    input  logic [7:0]   host_r_id,
    input  logic [255:0] host_r_data,
    input  logic [1:0]   host_r_resp,
    input  logic         host_r_last,

    // PCIE FUNCTION STATE
    input  logic         pcie_bus_master_en,
    input  logic         pcie_msix_en,
    input  logic         pcie_msix_fmask,
    input  logic [2:0]   pcie_mps,
    input  logic [2:0]   pcie_mrrs,
    input  logic         pcie_flr_req,
    output logic         flr_done,

    // FTL COMMAND
    output logic         cmd_valid,
    input  logic         cmd_ready,
    output logic [1:0]   cmd_kind,
    output logic [15:0]  cmd_slot,
    output logic [15:0]  cmd_sqid,
    output logic [15:0]  cmd_cid,
    output logic [7:0]   cmd_opcode,
    output logic [7:0]   cmd_ns,
    output logic [63:0]  cmd_slba,
    output logic [15:0]  cmd_nlb,
    output logic [2:0]   cmd_attr,

    // FTL TRANSFER
    input  logic         xfer_valid,
    output logic         xfer_ready,
    input  logic [7:0]   xfer_tag,
    input  logic [15:0]  xfer_slot,
    input  logic         xfer_to_host,
    input  logic         xfer_hmb,
    input  logic [31:0]  xfer_sram_addr,
    input  logic [63:0]  xfer_offset,
    input  logic [31:0]  xfer_length,
    input  logic [31:0]  xfer_total,

    // FTL TRANSFER DONE
    output logic         done_valid,
    input  logic         done_ready,
    output logic [7:0]   done_tag,
    output logic [15:0]  done_slot,
    output logic [2:0]   done_status,

    // FTL COMPLETION
    input  logic         cpl_valid,
    output logic         cpl_ready,
    input  logic         cpl_kind,
    input  logic [15:0]  cpl_slot,
    input  logic [14:0]  cpl_status,
    input  logic         cpl_found,

    // DATA SRAM MASTER
    output logic         sram_aw_valid,
    input  logic         sram_aw_ready,
    output logic [7:0]   sram_aw_id,
    output logic [31:0]  sram_aw_addr,
    output logic [7:0]   sram_aw_len,
    output logic [2:0]   sram_aw_size,
    output logic [1:0]   sram_aw_burst,
    output logic         sram_w_valid,
    input  logic         sram_w_ready,
    output logic [255:0] sram_w_data,
    output logic [31:0]  sram_w_strb,
    output logic         sram_w_last,
    input  logic         sram_b_valid,
    output logic         sram_b_ready,
    input  logic [7:0]   sram_b_id,
    input  logic [1:0]   sram_b_resp,
    output logic         sram_ar_valid,
    input  logic         sram_ar_ready,
    output logic [7:0]   sram_ar_id,
    output logic [31:0]  sram_ar_addr,
    output logic [7:0]   sram_ar_len,
    output logic [2:0]   sram_ar_size,
    output logic [1:0]   sram_ar_burst,
    input  logic         sram_r_valid,
    output logic         sram_r_ready,
    input  logic [7:0]   sram_r_id,
    input  logic [255:0] sram_r_data,
    input  logic [1:0]   sram_r_resp,
    input  logic         sram_r_last,

    // FIRMWARE
    input  logic         fw_aw_valid,
    output logic         fw_aw_ready,
    input  logic [15:0]  fw_aw_addr,
    input  logic         fw_w_valid,
    output logic         fw_w_ready,
    input  logic [31:0]  fw_w_data,
    input  logic [3:0]   fw_w_strb,
    output logic         fw_b_valid,
    input  logic         fw_b_ready,
    output logic [1:0]   fw_b_resp,
    input  logic         fw_ar_valid,
    output logic         fw_ar_ready,
    input  logic [15:0]  fw_ar_addr,
    output logic         fw_r_valid,
    input  logic         fw_r_ready,
    output logic [31:0]  fw_r_data,
    output logic [1:0]   fw_r_resp,
    output logic         fw_irq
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

  // BUILD SHAPE
  assign cfg_data_width    = SX_CFG.axi_data_width;
  assign cfg_io_queues     = SX_CFG.io_queues;
  assign cfg_slots         = SX_CFG.slots;
  assign cfg_vectors       = SX_CFG.msix_vectors;
  assign cfg_namespaces    = SX_CFG.namespaces;
  assign cfg_mdts_bytes    = SX_CFG.mdts_bytes;
  assign cfg_queue_entries = SX_CFG.queue_entries;
  assign cfg_sgl           = SX_CFG.sgl_enable;
  assign cfg_hmb           = SX_CFG.hmb_enable;

  // BAR0
  assign bar_req.aw_valid   = bar_aw_valid;
  assign bar_req.aw.id      = bar_aw_id;
  assign bar_req.aw.addr    = bar_aw_addr;
  assign bar_req.aw.len     = bar_aw_len;
  assign bar_req.aw.size    = bar_aw_size;
  assign bar_req.aw.burst   = bar_aw_burst;
  assign bar_req.w_valid    = bar_w_valid;
  assign bar_req.w.data     = bar_w_data;
  assign bar_req.w.strb     = bar_w_strb;
  assign bar_req.w.last     = bar_w_last;
  assign bar_req.b_ready    = bar_b_ready;
  assign bar_req.ar_valid   = bar_ar_valid;
  assign bar_req.ar.id      = bar_ar_id;
  assign bar_req.ar.addr    = bar_ar_addr;
  assign bar_req.ar.len     = bar_ar_len;
  assign bar_req.ar.size    = bar_ar_size;
  assign bar_req.ar.burst   = bar_ar_burst;
  assign bar_req.r_ready    = bar_r_ready;
  assign bar_aw_ready       = bar_rsp.aw_ready;
  assign bar_w_ready        = bar_rsp.w_ready;
  assign bar_b_valid        = bar_rsp.b_valid;
  assign bar_b_id           = bar_rsp.b.id;
  assign bar_b_resp         = bar_rsp.b.resp;
  assign bar_ar_ready       = bar_rsp.ar_ready;
  assign bar_r_valid        = bar_rsp.r_valid;
  assign bar_r_id           = bar_rsp.r.id;
  assign bar_r_data         = bar_rsp.r.data;
  assign bar_r_resp         = bar_rsp.r.resp;
  assign bar_r_last         = bar_rsp.r.last;

  // HOST MASTER
  assign host_aw_valid      = host_req.aw_valid;
  assign host_aw_id         = 8'(host_req.aw.id);
  assign host_aw_addr       = host_req.aw.addr;
  assign host_aw_len        = host_req.aw.len;
  assign host_aw_size       = host_req.aw.size;
  assign host_aw_burst      = host_req.aw.burst;
  assign host_w_valid       = host_req.w_valid;
  assign host_w_data        = 256'(host_req.w.data);
  assign host_w_strb        = 32'(host_req.w.strb);
  assign host_w_last        = host_req.w.last;
  assign host_b_ready       = host_req.b_ready;
  assign host_ar_valid      = host_req.ar_valid;
  assign host_ar_id         = 8'(host_req.ar.id);
  assign host_ar_addr       = host_req.ar.addr;
  assign host_ar_len        = host_req.ar.len;
  assign host_ar_size       = host_req.ar.size;
  assign host_ar_burst      = host_req.ar.burst;
  assign host_r_ready       = host_req.r_ready;
  assign host_rsp.aw_ready  = host_aw_ready;
  assign host_rsp.w_ready   = host_w_ready;
  assign host_rsp.b_valid   = host_b_valid;
  assign host_rsp.b.id      = host_b_id[SX_HOST_ID_W-1:0];
  assign host_rsp.b.resp    = host_b_resp;
  assign host_rsp.ar_ready  = host_ar_ready;
  assign host_rsp.r_valid   = host_r_valid;
  assign host_rsp.r.id      = host_r_id[SX_HOST_ID_W-1:0];
  assign host_rsp.r.data    = host_r_data[SX_DW-1:0];
  assign host_rsp.r.resp    = host_r_resp;
  assign host_rsp.r.last    = host_r_last;

  // PCIE FUNCTION STATE
  assign pcie.bus_master_en = pcie_bus_master_en;
  assign pcie.msix_en       = pcie_msix_en;
  assign pcie.msix_fmask    = pcie_msix_fmask;
  assign pcie.mps           = pcie_mps;
  assign pcie.mrrs          = pcie_mrrs;
  assign pcie.flr_req       = pcie_flr_req;

  // FTL STREAMS
  assign cmd_kind           = ftl_cmd.kind;
  assign cmd_slot           = 16'(ftl_cmd.slot);
  assign cmd_sqid           = 16'(ftl_cmd.sqid);
  assign cmd_cid            = ftl_cmd.cid;
  assign cmd_opcode         = ftl_cmd.opcode;
  assign cmd_ns             = 8'(ftl_cmd.ns);
  assign cmd_slba           = 64'(ftl_cmd.slba);
  assign cmd_nlb            = ftl_cmd.nlb;
  assign cmd_attr           = ftl_cmd.attr;

  assign ftl_xfer.tag       = xfer_tag;
  assign ftl_xfer.slot      = xfer_slot[SX_SLOT_W-1:0];
  assign ftl_xfer.to_host   = xfer_to_host;
  assign ftl_xfer.hmb       = xfer_hmb;
  assign ftl_xfer.sram_addr = xfer_sram_addr;
  assign ftl_xfer.offset    = xfer_offset[39:0];
  assign ftl_xfer.length    = xfer_length[SX_XLEN_W-1:0];
  assign ftl_xfer.total     = xfer_total[SX_XLEN_W-1:0];

  assign done_tag           = ftl_done.tag;
  assign done_slot          = 16'(ftl_done.slot);
  assign done_status        = ftl_done.status;

  assign ftl_cpl.kind       = sx_cpl_kind_e'(cpl_kind);
  assign ftl_cpl.slot       = cpl_slot[SX_SLOT_W-1:0];
  assign ftl_cpl.status     = sx_status_t'(cpl_status);
  assign ftl_cpl.found      = cpl_found;

  // DATA SRAM MASTER
  assign sram_aw_valid      = sram_req.aw_valid;
  assign sram_aw_id         = 8'(sram_req.aw.id);
  assign sram_aw_addr       = sram_req.aw.addr;
  assign sram_aw_len        = sram_req.aw.len;
  assign sram_aw_size       = sram_req.aw.size;
  assign sram_aw_burst      = sram_req.aw.burst;
  assign sram_w_valid       = sram_req.w_valid;
  assign sram_w_data        = 256'(sram_req.w.data);
  assign sram_w_strb        = 32'(sram_req.w.strb);
  assign sram_w_last        = sram_req.w.last;
  assign sram_b_ready       = sram_req.b_ready;
  assign sram_ar_valid      = sram_req.ar_valid;
  assign sram_ar_id         = 8'(sram_req.ar.id);
  assign sram_ar_addr       = sram_req.ar.addr;
  assign sram_ar_len        = sram_req.ar.len;
  assign sram_ar_size       = sram_req.ar.size;
  assign sram_ar_burst      = sram_req.ar.burst;
  assign sram_r_ready       = sram_req.r_ready;
  assign sram_rsp.aw_ready  = sram_aw_ready;
  assign sram_rsp.w_ready   = sram_w_ready;
  assign sram_rsp.b_valid   = sram_b_valid;
  assign sram_rsp.b.id      = sram_b_id[SX_SRAM_ID_W-1:0];
  assign sram_rsp.b.resp    = sram_b_resp;
  assign sram_rsp.ar_ready  = sram_ar_ready;
  assign sram_rsp.r_valid   = sram_r_valid;
  assign sram_rsp.r.id      = sram_r_id[SX_SRAM_ID_W-1:0];
  assign sram_rsp.r.data    = sram_r_data[SX_DW-1:0];
  assign sram_rsp.r.resp    = sram_r_resp;
  assign sram_rsp.r.last    = sram_r_last;

  // FIRMWARE
  assign fw_req.aw_addr     = fw_aw_addr;
  assign fw_req.aw_valid    = fw_aw_valid;
  assign fw_req.w_data      = fw_w_data;
  assign fw_req.w_strb      = fw_w_strb;
  assign fw_req.w_valid     = fw_w_valid;
  assign fw_req.b_ready     = fw_b_ready;
  assign fw_req.ar_addr     = fw_ar_addr;
  assign fw_req.ar_valid    = fw_ar_valid;
  assign fw_req.r_ready     = fw_r_ready;
  assign fw_aw_ready        = fw_rsp.aw_ready;
  assign fw_w_ready         = fw_rsp.w_ready;
  assign fw_b_valid         = fw_rsp.b_valid;
  assign fw_b_resp          = fw_rsp.b_resp;
  assign fw_ar_ready        = fw_rsp.ar_ready;
  assign fw_r_valid         = fw_rsp.r_valid;
  assign fw_r_data          = fw_rsp.r_data;
  assign fw_r_resp          = fw_rsp.r_resp;

  // DESIGN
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
      .ftl_cmd_ready_i (cmd_ready),
      .ftl_cmd_o       (ftl_cmd),
      .ftl_xfer_valid_i(xfer_valid),
      .ftl_xfer_ready_o(xfer_ready),
      .ftl_xfer_i      (ftl_xfer),
      .ftl_done_valid_o(done_valid),
      .ftl_done_ready_i(done_ready),
      .ftl_done_o      (ftl_done),
      .ftl_cpl_valid_i (cpl_valid),
      .ftl_cpl_ready_o (cpl_ready),
      .ftl_cpl_i       (ftl_cpl),
      .sram_req_o      (sram_req),
      .sram_rsp_i      (sram_rsp),
      .fw_req_i        (fw_req),
      .fw_rsp_o        (fw_rsp),
      .fw_irq_o        (fw_irq)
  );

endmodule
