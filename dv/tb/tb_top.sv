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
    output logic [31:0]  cfg_functions,
    output logic         cfg_sgl,
    output logic         cfg_hmb,

    // BAR0
    input  logic         bar_aw_valid,
    output logic         bar_aw_ready,
    input  logic [7:0]   bar_aw_id,
    input  logic [7:0]   bar_aw_user,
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
    input  logic [7:0]   bar_ar_user,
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
    output logic [7:0]   host_aw_user,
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
    output logic [7:0]   host_ar_user,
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
    input  logic [7:0]   pcie_bus_master_en,  // one bit per function
    input  logic [7:0]   pcie_msix_en,
    input  logic [7:0]   pcie_msix_fmask,
    input  logic [2:0]   pcie_mps,
    input  logic [2:0]   pcie_mrrs,
    input  logic [7:0]   pcie_flr_req,
    output logic [7:0]   flr_done,

    // FTL COMMAND
    output logic         cmd_valid,
    input  logic         cmd_ready,
    output logic [1:0]   cmd_kind,
    output logic [7:0]   cmd_fn,
    output logic         cmd_all_fn,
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
  logic [SX_FN-1:0] flr_done_fn;

  // BUILD SHAPE
  assign cfg_data_width    = SX_CFG.axi_data_width;
  assign cfg_io_queues     = SX_CFG.io_queues;
  assign cfg_slots         = SX_CFG.slots;
  assign cfg_vectors       = SX_CFG.msix_vectors;
  assign cfg_namespaces    = SX_CFG.namespaces;
  assign cfg_mdts_bytes    = SX_CFG.mdts_bytes;
  assign cfg_queue_entries = SX_CFG.queue_entries;
  assign cfg_functions     = SX_CFG.functions;
  assign cfg_sgl           = SX_CFG.sgl_enable;
  assign cfg_hmb           = SX_CFG.hmb_enable;

  // BAR0
  assign bar_req.aw_valid   = bar_aw_valid;
  assign bar_req.aw.id      = bar_aw_id;
  assign bar_req.aw.user    = bar_aw_user[SX_FN_W-1:0];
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
  assign bar_req.ar.user    = bar_ar_user[SX_FN_W-1:0];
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
  assign host_aw_user       = 8'(host_req.aw.user);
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
  assign host_ar_user       = 8'(host_req.ar.user);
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
  assign pcie.bus_master_en = pcie_bus_master_en[SX_FN-1:0];
  assign pcie.msix_en       = pcie_msix_en[SX_FN-1:0];
  assign pcie.msix_fmask    = pcie_msix_fmask[SX_FN-1:0];
  assign pcie.mps           = pcie_mps;
  assign pcie.mrrs          = pcie_mrrs;
  assign pcie.flr_req       = pcie_flr_req[SX_FN-1:0];
  assign flr_done           = 8'(flr_done_fn);

  // FTL STREAMS
  assign cmd_kind           = ftl_cmd.kind;
  assign cmd_fn             = 8'(ftl_cmd.fn);
  assign cmd_all_fn         = ftl_cmd.all_fn;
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
      .flr_done_o      (flr_done_fn),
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

  // COVER POINTS
  // The monitors below rebuild what the cover points need from the ports
  // alone: BAR0 and firmware writes, SQEs as they return on the host R
  // channel, CQE and MSI-X writes on the host write channels, and the FTL
  // streams. Queue tables are taken from admin SQEs and committed only when
  // the admin CQE of that CID reports success.
  localparam int QUEUES = SX_QUEUES;
  localparam int VECTORS = SX_CFG.msix_vectors;
  localparam int BEAT_BYTES = SX_DW / 8;
  localparam int BeatShift = $clog2(BEAT_BYTES);
  localparam int AdminOps = 8;
  localparam int Recent = 4;

  typedef struct packed {
    logic        valid;
    logic [15:0] cid;
    logic [7:0]  opcode;
    logic [15:0] qid;
    logic [15:0] qsize;
    logic [15:0] link;  // CQID of an SQ, vector of a CQ
    logic        ien;
    logic [63:0] base;
  } admin_op_t;

  function automatic logic [63:0] qword_at(input logic [255:0] data, input logic [63:0] addr);
    return data[64 * int'(addr[BeatShift-1:3]) +: 64];
  endfunction

  function automatic logic in_ring(input logic [63:0] addr, input logic [63:0] base,
                                   input logic [16:0] entries, input int entry_bytes);
    return addr >= base && addr < base + 64'(entries) * 64'(entry_bytes);
  endfunction

  // Handshakes
  wire bar_aw_fire  = bar_aw_valid && bar_aw_ready;
  wire bar_w_fire   = bar_w_valid && bar_w_ready;
  wire bar_ar_fire  = bar_ar_valid && bar_ar_ready;
  wire bar_r_fire   = bar_r_valid && bar_r_ready;
  wire fw_aw_fire   = fw_aw_valid && fw_aw_ready;
  wire fw_w_fire    = fw_w_valid && fw_w_ready;
  wire host_aw_fire = host_aw_valid && host_aw_ready;
  wire host_w_fire  = host_w_valid && host_w_ready;
  wire host_ar_fire = host_ar_valid && host_ar_ready;
  wire host_r_fire  = host_r_valid && host_r_ready;
  wire host_b_fire  = host_b_valid && host_b_ready;
  wire cmd_fire     = cmd_valid && cmd_ready;
  wire cpl_fire     = cpl_valid && cpl_ready;
  wire done_fire    = done_valid && done_ready;
  wire xfer_fire    = xfer_valid && xfer_ready;
  wire any_request  = bar_aw_valid || bar_ar_valid || fw_aw_valid || fw_ar_valid || xfer_valid || cpl_valid;

  // BAR0 write beats, split into dwords
  logic [15:0] bar_wq_addr[4];
  logic [2:0]  bar_wq_size[4];
  logic [7:0]  bar_wq_user[4];
  logic [2:0]  bar_wq_count;
  logic [7:0]  bar_w_beat;
  logic [15:0] bar_w_addr;
  logic [15:0] bar_dw_addr[2];
  logic        bar_dw_valid[2];
  logic        bar_partial;
  logic [7:0]  bar_w_user;

  always_comb begin
    logic [15:0] start;
    logic [2:0]  size;
    logic [7:0]  user;
    start = bar_wq_count != 0 ? bar_wq_addr[0] : bar_aw_addr;
    size  = bar_wq_count != 0 ? bar_wq_size[0] : bar_aw_size;
    user  = bar_wq_count != 0 ? bar_wq_user[0] : bar_aw_user;
    bar_w_addr = start + (16'(bar_w_beat) << size);
    bar_w_user = user;
    bar_partial = 1'b0;
    for (int half = 0; half < 2; half++) begin
      bar_dw_addr[half]  = {bar_w_addr[15:3], 3'b000} + 16'(4 * half);
      bar_dw_valid[half] = bar_w_fire && bar_w_strb[4*half+:4] == 4'hf && user == 8'd0;
      if (bar_w_fire && bar_w_strb[4*half+:4] != 4'hf && bar_w_strb[4*half+:4] != 4'h0) bar_partial = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_wq_count <= '0;
      bar_w_beat   <= '0;
    end else begin
      logic [2:0] count;
      count = bar_wq_count;
      if (bar_w_fire && bar_w_last && count != 0) begin
        for (int i = 0; i < 3; i++) begin
          bar_wq_addr[i] <= bar_wq_addr[i+1];
          bar_wq_size[i] <= bar_wq_size[i+1];
          bar_wq_user[i] <= bar_wq_user[i+1];
        end
        count = count - 1;
      end
      if (bar_aw_fire && !(bar_w_fire && bar_w_last && bar_wq_count == 0) && count < 4) begin
        bar_wq_addr[count[1:0]] <= bar_aw_addr;
        bar_wq_size[count[1:0]] <= bar_aw_size;
        bar_wq_user[count[1:0]] <= bar_aw_user;
        count = count + 1;
      end
      bar_wq_count <= count;
      if (bar_w_fire) bar_w_beat <= bar_w_last ? '0 : bar_w_beat + 1;
    end
  end

  // BAR0 reads of CSTS
  logic [15:0] bar_rq_addr[4];
  logic [2:0]  bar_rq_size[4];
  logic [7:0]  bar_rq_user[4];
  logic [31:0] bar_rq_cycle[4];
  logic [2:0]  bar_rq_count;
  logic [7:0]  bar_r_beat;
  logic        csts_valid;
  logic [31:0] csts;
  logic        csts_any;       // a CSTS read of any function
  logic [7:0]  csts_user;
  logic [31:0] csts_ar_cycle;  // AR handshake of that read
  logic [31:0] now;

  always_comb begin
    logic [15:0] start;
    logic [2:0]  size;
    logic [15:0] addr;
    logic [7:0]  user;
    start = bar_rq_count != 0 ? bar_rq_addr[0] : bar_ar_addr;
    size  = bar_rq_count != 0 ? bar_rq_size[0] : bar_ar_size;
    user  = bar_rq_count != 0 ? bar_rq_user[0] : bar_ar_user;
    addr  = start + (16'(bar_r_beat) << size);
    csts_any = bar_r_fire && addr[15:3] == 13'h3 && (size == 3 || addr[2]);
    csts_valid = csts_any && user == 8'd0;
    csts_user = user;
    csts_ar_cycle = bar_rq_count != 0 ? bar_rq_cycle[0] : now;
    csts = bar_r_data[63:32];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_rq_count <= '0;
      bar_r_beat   <= '0;
    end else begin
      logic [2:0] count;
      count = bar_rq_count;
      if (bar_r_fire && bar_r_last && count != 0) begin
        for (int i = 0; i < 3; i++) begin
          bar_rq_addr[i] <= bar_rq_addr[i+1];
          bar_rq_size[i] <= bar_rq_size[i+1];
          bar_rq_user[i] <= bar_rq_user[i+1];
          bar_rq_cycle[i] <= bar_rq_cycle[i+1];
        end
        count = count - 1;
      end
      if (bar_ar_fire && count < 4) begin
        bar_rq_addr[count[1:0]] <= bar_ar_addr;
        bar_rq_size[count[1:0]] <= bar_ar_size;
        bar_rq_user[count[1:0]] <= bar_ar_user;
        bar_rq_cycle[count[1:0]] <= now;
        count = count + 1;
      end
      bar_rq_count <= count;
      if (bar_r_fire) bar_r_beat <= bar_r_last ? '0 : bar_r_beat + 1;
    end
  end

  // Firmware writes of the doorbell stride
  logic [15:0] fw_wq_addr[2];
  logic [1:0]  fw_wq_count;
  logic [1:0]  dstrd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_wq_count <= '0;
      dstrd       <= '0;
    end else begin
      logic [1:0]  count;
      logic [15:0] addr;
      count = fw_wq_count;
      addr = count != 0 ? fw_wq_addr[0] : fw_aw_addr;
      if (fw_w_fire && addr == 16'h100 && fw_w_strb[1]) dstrd <= fw_w_data[9:8];
      if (fw_w_fire && count != 0) begin
        fw_wq_addr[0] <= fw_wq_addr[1];
        count = count - 1;
      end
      if (fw_aw_fire && !(fw_w_fire && fw_wq_count == 0) && count < 2) begin
        fw_wq_addr[count[0]] <= fw_aw_addr;
        count = count + 1;
      end
      fw_wq_count <= count;
    end
  end

  // Host state seen at the ports
  logic [31:0]   aqa;
  logic [63:0]   asq, acq;
  logic          cc_en;
  logic [1:0]    cc_shn;
  logic          mask[VECTORS];
  logic          sq_valid[QUEUES];
  logic [63:0]   sq_base[QUEUES];
  logic [16:0]   sq_size[QUEUES];
  logic [15:0]   sq_cq[QUEUES];
  logic          cq_valid[QUEUES];
  logic [63:0]   cq_base[QUEUES];
  logic [16:0]   cq_size[QUEUES];
  logic [15:0]   cq_vector[QUEUES];
  logic          cq_ien[QUEUES];
  logic [16:0]   cq_tail[QUEUES];
  logic [16:0]   cq_head[QUEUES];
  logic          cq_full[QUEUES];
  logic          cq_filled_masked[QUEUES];
  admin_op_t     admin_ops[AdminOps];

  always_comb
    for (int q = 0; q < QUEUES; q++)
      cq_full[q] = cq_valid[q] && cq_size[q] > 1 &&
                   (cq_tail[q] + cq_size[q] - cq_head[q]) % cq_size[q] == cq_size[q] - 1;

  // SQE reads by read ID (ARID - 32), oldest first, with the entry being assembled. AXI returns the reads of one
  // ID in order, so every beat on an ID belongs to its oldest open read. An ID passes to another SQ once its
  // reads have ended, so the SQ is kept per read and never per ID.
  localparam int SqeIds = 16;
  localparam int SqeReads = 16;  // fetch tags, so SQE reads in flight

  logic [3:0]   sqe_oldest[SqeIds];
  logic [4:0]   sqe_open[SqeIds];
  logic [7:0]   sqe_beat[SqeIds];               // beats of the oldest read so far
  logic [7:0]   sqe_read_sq[SqeIds][SqeReads];  // PF queue, or 255
  logic [511:0] sqe_entry[SqeIds];

  wire       sqe_ar_fire = host_ar_fire && host_ar_id >= 32 && host_ar_id < 48;
  wire [3:0] sqe_ar_id   = host_ar_id[3:0];
  wire [3:0] sqe_ar_at   = sqe_oldest[sqe_ar_id] + sqe_open[sqe_ar_id][3:0];
  wire       sqe_r_fire  = host_r_fire && host_r_id >= 32 && host_r_id < 48;
  wire [3:0] sqe_r_id    = host_r_id[3:0];
  wire [3:0] sqe_r_at    = sqe_oldest[sqe_r_id];

  // Entry with this beat written in, and whether the beat completes it without error
  logic [511:0] sqe_r_entry;
  logic         sqe_r_done;

  always_comb begin
    int offset;
    offset = (int'(sqe_beat[sqe_r_id]) * BEAT_BYTES) % 64;
    sqe_r_entry = sqe_entry[sqe_r_id];
    sqe_r_entry[8*offset+:SX_DW] = host_r_data[SX_DW-1:0];
    sqe_r_done = sqe_r_fire && offset + BEAT_BYTES == 64 && host_r_resp == 2'b00 && sqe_open[sqe_r_id] != 0;
  end

  // List reads: address, beat and the low qword of the descriptor in progress
  logic [63:0] list_addr[4];
  logic [7:0]  list_beat[4];
  logic [2:0]  list_size[4];
  logic [63:0] list_low[4];

  // Host write channel: what each accepted AW is
  typedef enum logic [1:0] {
    WrData,
    WrCqe,
    WrMsix
  } write_kind_e;

  write_kind_e wq_kind[16];
  logic [7:0]  wq_cq[16];
  logic [63:0] wq_addr[16];
  logic [4:0]  wq_count;

  // Counters and recent values
  logic [7:0]  data_reads;
  logic [15:0] ftl_held;
  logic [15:0] ftl_held_sq[QUEUES];
  logic [15:0] slot_sq[SX_CFG.slots];
  logic [7:0]  reads_q;
  logic [51:0] chain_page[Recent];
  logic [1:0]  chain_next;
  logic        chain_armed;
  logic [51:0] chain_target;
  logic [63:0] last_segment_addr[Recent];
  logic [31:0] last_segment_len[Recent];
  logic [1:0]  last_segment_next;
  logic        unmask_release;
  logic        rst_q;
  logic        rdy_seen;
  logic        rdy_fell;
  logic        flr_done_q;
  logic        flr_done_qq;
  logic        flr_q;
  logic        bme_q;
  logic        fmask_q;
  logic [6:0]  fmask_window;
  logic [1:0]  fmask_messages;
  logic        shutdown_asked;

  // Events of this cycle, each one cover point
  logic ev_prp_chain, ev_bucket_last, ev_masked_fill_release, ev_sq_db_past_size, ev_cq_db_outside;
  logic ev_db_missing, ev_sq_wrap_fetch, ev_cq_phase_wrap, ev_cq_full_other_sq, ev_db_pair;
  logic ev_cq_db_with_cqe, ev_partial_write, ev_drain_loaded, ev_delete_sq_busy, ev_shutdown_done;
  logic ev_abort_sq_cmd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aqa <= '0;
      asq <= '0;
      acq <= '0;
      cc_en <= 1'b0;
      cc_shn <= '0;
      for (int v = 0; v < VECTORS; v++) mask[v] <= 1'b1;
      for (int q = 0; q < QUEUES; q++) begin
        sq_valid[q] <= 1'b0;
        cq_valid[q] <= 1'b0;
        cq_filled_masked[q] <= 1'b0;
        ftl_held_sq[q] <= '0;
      end
      for (int i = 0; i < AdminOps; i++) admin_ops[i].valid <= 1'b0;
      for (int id = 0; id < SqeIds; id++) begin
        sqe_oldest[id] <= '0;
        sqe_open[id] <= '0;
        sqe_beat[id] <= '0;
      end
      wq_count <= '0;
      data_reads <= '0;
      ftl_held <= '0;
      chain_next <= '0;
      chain_armed <= 1'b0;
      last_segment_next <= '0;
      for (int i = 0; i < Recent; i++) begin
        chain_page[i] <= '1;
        last_segment_len[i] <= '0;
      end
      unmask_release <= 1'b0;
      rdy_seen <= 1'b0;
      rdy_fell <= 1'b0;
      fmask_window <= '0;
      fmask_messages <= '0;
      shutdown_asked <= 1'b0;
      {ev_prp_chain, ev_bucket_last, ev_masked_fill_release, ev_sq_db_past_size, ev_cq_db_outside} <= '0;
      {ev_db_missing, ev_sq_wrap_fetch, ev_cq_phase_wrap, ev_cq_full_other_sq, ev_db_pair} <= '0;
      {ev_cq_db_with_cqe, ev_partial_write, ev_drain_loaded, ev_delete_sq_busy, ev_shutdown_done} <= '0;
      ev_abort_sq_cmd <= 1'b0;
    end else begin
      logic [4:0]  wcount;
      logic        cqe_aw;
      logic [7:0]  cqe_aw_cq;
      write_kind_e head_kind;
      logic [7:0]  head_cq;
      logic [63:0] head_addr;
      logic        taken;

      {ev_prp_chain, ev_bucket_last, ev_masked_fill_release, ev_sq_db_past_size, ev_cq_db_outside} <= '0;
      {ev_db_missing, ev_sq_wrap_fetch, ev_cq_phase_wrap, ev_cq_full_other_sq, ev_db_pair} <= '0;
      {ev_cq_db_with_cqe, ev_partial_write, ev_drain_loaded, ev_delete_sq_busy, ev_shutdown_done} <= '0;
      ev_abort_sq_cmd <= 1'b0;
      rdy_fell <= 1'b0;

      // Admin queues follow their registers
      sq_valid[0] <= cc_en;
      cq_valid[0] <= cc_en;
      sq_base[0] <= {asq[63:12], 12'h0};
      sq_size[0] <= 17'(aqa[11:0]) + 1;
      sq_cq[0] <= '0;
      cq_base[0] <= {acq[63:12], 12'h0};
      cq_size[0] <= 17'(aqa[27:16]) + 1;
      cq_vector[0] <= '0;
      cq_ien[0] <= 1'b1;

      // FLR clears CC, the admin registers and the MSI-X masks
      if (flr_done[0] && !flr_done_q) begin
        cc_en <= 1'b0;
        cc_shn <= '0;
        aqa <= '0;
        asq <= '0;
        acq <= '0;
        for (int v = 0; v < VECTORS; v++) mask[v] <= 1'b1;
        for (int q = 1; q < QUEUES; q++) begin
          sq_valid[q] <= 1'b0;
          cq_valid[q] <= 1'b0;
        end
      end

      // BAR0 dword writes
      ev_partial_write <= bar_partial;
      for (int half = 0; half < 2; half++) begin
        if (bar_dw_valid[half]) begin
          logic [15:0] addr;
          logic [31:0] data;
          addr = bar_dw_addr[half];
          data = bar_w_data[32*half+:32];
          case (addr)
            16'h0014: begin
              if (!data[0] && cc_en) begin
                ev_drain_loaded <= ftl_held + 4 >= 16'(SX_CFG.slots);
                for (int q = 1; q < QUEUES; q++) begin
                  sq_valid[q] <= 1'b0;
                  cq_valid[q] <= 1'b0;
                end
              end
              if (data[0] && !cc_en) begin
                cq_tail[0] <= '0;
                cq_head[0] <= '0;
              end
              if (cc_shn == 2'b00 && data[15:14] == 2'b01 && cc_en) shutdown_asked <= 1'b1;
              cc_en <= data[0];
              cc_shn <= data[15:14];
            end
            16'h0024: aqa <= data;
            16'h0028: asq[31:0] <= data;
            16'h002c: asq[63:32] <= data;
            16'h0030: acq[31:0] <= data;
            16'h0034: acq[63:32] <= data;
            default: ;
          endcase
          if (addr >= 16'h4000 && addr < 16'h4000 + 16'(16 * VECTORS) && addr[3:0] == 4'hc) begin
            int v;
            v = int'(addr[15:4]) - 16'h400;
            if (mask[v] && !data[0])
              for (int q = 0; q < QUEUES; q++)
                if (cq_valid[q] && cq_vector[q] == 16'(v) && cq_filled_masked[q]) begin
                  unmask_release <= 1'b1;
                  cq_filled_masked[q] <= 1'b0;
                end
            mask[v] <= data[0];
          end
          if (addr >= 16'h1000 && addr < 16'h4000) begin
            logic [15:0] offset;
            int index;
            int q;
            offset = addr - 16'h1000;
            index = int'(offset >> (2 + dstrd));
            q = index / 2;
            if ((offset & ((16'h4 << dstrd) - 1)) == 0 && cc_en) begin
              if (q >= QUEUES || (index % 2 == 0 && !sq_valid[q]) || (index % 2 == 1 && !cq_valid[q])) begin
                ev_db_missing <= 1'b1;
              end else if (index % 2 == 0) begin
                if (17'(data[15:0]) >= sq_size[q]) ev_sq_db_past_size <= 1'b1;
              end else begin
                logic [16:0] value;
                logic        posted;
                value = 17'(data[15:0]);
                if (cq_head[q] <= cq_tail[q]) posted = value >= cq_head[q] && value <= cq_tail[q];
                else posted = value >= cq_head[q] || value <= cq_tail[q];
                if (value >= cq_size[q] || !posted) ev_cq_db_outside <= 1'b1;
                else cq_head[q] <= value;
                if (host_aw_fire && host_aw_size == 3'(BeatShift) && host_aw_len == 0 &&
                    in_ring(host_aw_addr, cq_base[q], cq_size[q], 16))
                  ev_cq_db_with_cqe <= 1'b1;
              end
            end
          end
        end
      end
      if (bar_w_fire && dstrd == 0 && bar_w_strb == 8'hff && bar_w_addr >= 16'h1000 && bar_w_addr < 16'h4000)
        ev_db_pair <= 1'b1;

      // CSTS as read by the host
      if (csts_valid) begin
        rdy_seen <= csts[0];
        rdy_fell <= rdy_seen && !csts[0];
        if (shutdown_asked && csts[3:2] == 2'b10) begin
          ev_shutdown_done <= 1'b1;
          shutdown_asked <= 1'b0;
        end
      end

      // Host reads in flight
      if (host_ar_fire && host_ar_id < 32) begin
        if (!(host_r_fire && host_r_last && host_r_id < 32)) data_reads <= data_reads + 1;
      end else if (host_r_fire && host_r_last && host_r_id < 32) begin
        data_reads <= data_reads - 1;
      end

      // SQE fetch issued
      if (sqe_ar_fire) begin
        int sq;
        sq = 255;
        if (host_ar_user == 8'd0)
          for (int q = 0; q < QUEUES; q++)
            if (sq_valid[q] && in_ring(host_ar_addr, sq_base[q], sq_size[q], 64)) sq = q;
        sqe_read_sq[sqe_ar_id][sqe_ar_at] <= 8'(sq);
        if (sq != 255) begin
          if (host_ar_addr == sq_base[sq])
            for (int id = 0; id < SqeIds; id++)
              for (int n = 0; n < SqeReads; n++)
                if (n < int'(sqe_open[id]) && sqe_read_sq[id][4'(int'(sqe_oldest[id]) + n)] == 8'(sq) &&
                    !(n == 0 && sqe_r_fire && host_r_last && sqe_r_id == 4'(id)))
                  ev_sq_wrap_fetch <= 1'b1;
          for (int c = 0; c < QUEUES; c++)
            if (cq_full[c] && sq_cq[sq] != 16'(c)) ev_cq_full_other_sq <= 1'b1;
        end
      end

      // SQE data: assemble each entry and act on admin commands
      if (sqe_r_fire) begin
        sqe_entry[sqe_r_id] <= sqe_r_entry;
        sqe_beat[sqe_r_id] <= host_r_last ? '0 : sqe_beat[sqe_r_id] + 1;
        if (sqe_r_done) begin
          logic [7:0]  opcode;
          logic [15:0] cid;
          logic [1:0]  psdt;
          logic [63:0] prp1, prp2;
          logic [31:0] cdw10, cdw11;
          opcode = sqe_r_entry[7:0];
          psdt = sqe_r_entry[15:14];
          cid = sqe_r_entry[31:16];
          prp1 = sqe_r_entry[255:192];
          prp2 = sqe_r_entry[319:256];
          cdw10 = sqe_r_entry[351:320];
          cdw11 = sqe_r_entry[383:352];
          if (sqe_read_sq[sqe_r_id][sqe_r_at] == 8'd0) begin
            if (opcode == 8'h00 || opcode == 8'h01 || opcode == 8'h04 || opcode == 8'h05) begin
              int free;
              free = -1;
              for (int i = AdminOps - 1; i >= 0; i--) if (!admin_ops[i].valid) free = i;
              if (free >= 0)
                admin_ops[free] <= '{valid: 1'b1, cid: cid, opcode: opcode, qid: cdw10[15:0],
                                     qsize: cdw10[31:16], link: cdw11[31:16], ien: cdw11[1], base: prp1};
            end
            if (opcode == 8'h00 && cdw10[15:0] < 16'(QUEUES) && ftl_held_sq[cdw10[15:0]] != 0)
              ev_delete_sq_busy <= 1'b1;
          end else if (psdt == 2'b00 && prp1[11:0] == 12'hffc) begin
            chain_page[chain_next] <= prp2[63:12];
            chain_next <= chain_next + 1;
          end else if (psdt == 2'b01 && sqe_r_entry[319:316] == 4'h3) begin
            last_segment_addr[last_segment_next] <= prp1;
            last_segment_len[last_segment_next] <= prp2[31:0];
            last_segment_next <= last_segment_next + 1;
          end
        end
      end

      // SQE reads not yet ended, by ID
      for (int id = 0; id < SqeIds; id++) begin
        logic issued, ended;
        issued = sqe_ar_fire && sqe_ar_id == 4'(id);
        ended = sqe_r_fire && host_r_last && sqe_r_id == 4'(id) && sqe_open[id] != 0;
        if (issued && !ended) sqe_open[id] <= sqe_open[id] + 1;
        if (ended && !issued) sqe_open[id] <= sqe_open[id] - 1;
        if (ended) sqe_oldest[id] <= sqe_oldest[id] + 1;
      end

      // List reads: PRP chain pointers and SGL descriptors
      if (host_ar_fire && host_ar_id >= 48 && host_ar_id < 52) begin
        int id;
        id = int'(host_ar_id) - 48;
        list_addr[id] <= host_ar_addr;
        list_beat[id] <= '0;
        list_size[id] <= host_ar_size;
        if (chain_armed && host_ar_addr[63:12] == chain_target) begin
          ev_prp_chain <= 1'b1;
          chain_armed <= 1'b0;
        end
      end
      if (host_r_fire && host_r_id >= 48 && host_r_id < 52) begin
        int id;
        logic [63:0] addr;
        logic [63:0] qword;
        id = int'(host_r_id) - 48;
        addr = list_addr[id] + (64'(list_beat[id]) << list_size[id]);
        qword = qword_at(256'(host_r_data[SX_DW-1:0]), addr);
        list_beat[id] <= list_beat[id] + 1;
        if (host_r_resp == 2'b00) begin
          if (addr[11:0] == 12'hff8)
            for (int i = 0; i < Recent; i++)
              if (chain_page[i] == addr[63:12]) begin
                chain_armed <= 1'b1;
                chain_target <= qword[63:12];
              end
          if (!addr[3]) begin
            list_low[id] <= qword;
          end else begin
            if (qword[63:60] == 4'h3) begin
              last_segment_addr[last_segment_next] <= list_low[id];
              last_segment_len[last_segment_next] <= qword[31:0];
              last_segment_next <= last_segment_next + 1;
            end
            if (qword[63:60] == 4'h1)
              for (int i = 0; i < Recent; i++)
                if (last_segment_len[i] != 0 && addr >= last_segment_addr[i] &&
                    addr < last_segment_addr[i] + 64'(last_segment_len[i]))
                  ev_bucket_last <= 1'b1;
          end
        end
      end

      // Host writes: classify each AW, then read the CQE from its beat
      wcount = wq_count;
      cqe_aw = 1'b0;
      cqe_aw_cq = '0;
      if (host_aw_fire && host_aw_size == 3'(BeatShift) && host_aw_len == 0)
        for (int c = 0; c < QUEUES; c++)
          if (cq_valid[c] && in_ring(host_aw_addr, cq_base[c], cq_size[c], 16)) begin
            cqe_aw = 1'b1;
            cqe_aw_cq = 8'(c);
          end
      head_kind = wcount != 0 ? wq_kind[0] : cqe_aw ? WrCqe : host_aw_size == 3'd2 ? WrMsix : WrData;
      head_cq = wcount != 0 ? wq_cq[0] : cqe_aw_cq;
      head_addr = wcount != 0 ? wq_addr[0] : host_aw_addr;
      taken = 1'b0;
      if (host_w_fire && host_w_last && (wcount != 0 || host_aw_fire)) begin
        if (head_kind == WrCqe) begin
          logic [63:0] addr;
          logic [63:0] high;
          logic [16:0] next;
          int first;
          int c;

          // The AW may name the beat, so the entry is found from the strobes
          first = 0;
          for (int b = BEAT_BYTES - 1; b >= 0; b--) if (host_w_strb[b]) first = b;
          addr = {head_addr[63:BeatShift], BeatShift'(0)} + 64'(first);
          high = qword_at(host_w_data, addr + 8);
          c = int'(head_cq);
          next = 17'((addr - cq_base[c]) >> 4) + 1;
          cq_tail[c] <= next == cq_size[c] ? '0 : next;
          if (!high[48]) ev_cq_phase_wrap <= 1'b1;
          if (head_cq == 0)
            for (int i = 0; i < AdminOps; i++)
              if (admin_ops[i].valid && admin_ops[i].cid == high[47:32]) begin
                admin_op_t op;
                int q;
                op = admin_ops[i];
                q = int'(op.qid);
                admin_ops[i].valid <= 1'b0;
                if (high[63:49] == '0 && q > 0 && q < QUEUES)
                  case (op.opcode)
                    8'h01: begin
                      sq_valid[q] <= 1'b1;
                      sq_base[q] <= op.base;
                      sq_size[q] <= 17'(op.qsize) + 1;
                      sq_cq[q] <= op.link;
                    end
                    8'h05: begin
                      cq_valid[q] <= 1'b1;
                      cq_base[q] <= op.base;
                      cq_size[q] <= 17'(op.qsize) + 1;
                      cq_vector[q] <= op.link;
                      cq_ien[q] <= op.ien;
                      cq_tail[q] <= '0;
                      cq_head[q] <= '0;
                      cq_filled_masked[q] <= 1'b0;
                    end
                    8'h00: sq_valid[q] <= 1'b0;
                    8'h04: cq_valid[q] <= 1'b0;
                    default: ;
                  endcase
              end
        end
        if (wcount != 0) begin
          for (int i = 0; i < 15; i++) begin
            wq_kind[i] <= wq_kind[i+1];
            wq_cq[i] <= wq_cq[i+1];
            wq_addr[i] <= wq_addr[i+1];
          end
          wcount = wcount - 1;
        end else begin
          taken = 1'b1;
        end
      end
      if (host_aw_fire && !taken && wcount < 16) begin
        wq_kind[wcount[3:0]] <= cqe_aw ? WrCqe : host_aw_size == 3'd2 ? WrMsix : WrData;
        wq_cq[wcount[3:0]] <= cqe_aw_cq;
        wq_addr[wcount[3:0]] <= host_aw_addr;
        wcount = wcount + 1;
      end
      wq_count <= wcount;

      // CQ filling with its vector masked, then released by an unmask
      for (int q = 0; q < QUEUES; q++)
        if (cq_full[q] && cq_ien[q] && int'(cq_vector[q]) < VECTORS && mask[cq_vector[q]])
          cq_filled_masked[q] <= 1'b1;
      if (unmask_release && host_aw_fire && host_aw_size == 3'd2) begin
        ev_masked_fill_release <= 1'b1;
        unmask_release <= 1'b0;
      end

      // FTL ownership, per SQ through the slot a completion names
      if (cmd_fire && cmd_kind == 2'd0) begin
        if (!(cpl_fire && !cpl_kind)) ftl_held <= ftl_held + 1;
      end else if (cpl_fire && !cpl_kind && ftl_held != 0) begin
        ftl_held <= ftl_held - 1;
      end
      if (cmd_fire && cmd_kind == 2'd0 && int'(cmd_slot) < int'(SX_CFG.slots)) slot_sq[cmd_slot] <= cmd_sqid;
      for (int q = 0; q < QUEUES; q++) begin
        logic up, down;
        up = cmd_fire && cmd_kind == 2'd0 && cmd_sqid == 16'(q);
        down = cpl_fire && !cpl_kind && int'(cpl_slot) < int'(SX_CFG.slots) && slot_sq[cpl_slot] == 16'(q) &&
               ftl_held_sq[q] != 0;
        if (up && !down) ftl_held_sq[q] <= ftl_held_sq[q] + 1;
        if (down && !up) ftl_held_sq[q] <= ftl_held_sq[q] - 1;
      end
      if (cmd_fire && cmd_kind == 2'd2 && int'(cmd_sqid) < QUEUES && ftl_held_sq[cmd_sqid] != 0)
        ev_abort_sq_cmd <= 1'b1;

      // Function mask released with more than one vector pending
      if (fmask_q && !pcie_msix_fmask[0]) begin
        fmask_window <= 7'd64;
        fmask_messages <= '0;
      end else if (fmask_window != 0) begin
        fmask_window <= fmask_window - 1;
        if (host_aw_fire && host_aw_size == 3'd2 && fmask_messages != 2'd3) fmask_messages <= fmask_messages + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    rst_q      <= rst_n;
    reads_q    <= data_reads;
    flr_done_q <= flr_done[0];
    flr_done_qq <= flr_done_q;
    flr_q      <= pcie_flr_req[0];
    bme_q      <= pcie_bus_master_en[0];
    fmask_q    <= pcie_msix_fmask[0];
  end

  // FUNCTION MONITORS
  // A drain counts from the B response of its CC write (or the rise of
  // flr_req), and it is taken to run at a cycle only once a CSTS read sent
  // after that cycle still shows it, or flr_done_o is still low. A poll
  // answers late, so this keeps two drains that merely follow each other
  // from counting as overlapping.
  localparam int FUNCTIONS = SX_FN;
  localparam int SLOTS = SX_CFG.slots;
  localparam int AdminRecent = 8;

  typedef enum logic [1:0] {
    DrainDisable,
    DrainAbrupt,
    DrainFlr
  } drain_kind_e;

  typedef struct packed {
    logic        valid;
    logic [15:0] cid;
    logic [7:0]  opcode;
    logic        iv_past;  // Create I/O CQ with an IV at or past the vector count
  } admin_sqe_t;

  function automatic int park_limit(input int fn);
    return fn == 0 ? 4 : 1;
  endfunction

  function automatic logic joins_range(input logic [31:0] old_range, input logic [31:0] new_range);
    int old_first, old_count, new_first, new_count;
    old_first = int'(old_range[6:0]);
    old_count = int'(old_range[22:16]);
    new_first = int'(new_range[6:0]);
    new_count = int'(new_range[22:16]);
    return new_count != 0 &&
           (old_count == 0 || new_first < old_first || new_first + new_count > old_first + old_count);
  endfunction

  // Firmware port decode
  logic [15:0] fw_w_addr;
  logic [15:0] fw_rq_addr[4];
  logic [31:0] fw_rq_cycle[4];
  logic [2:0]  fw_rq_count;
  logic [15:0] fw_bq_addr[4];
  logic [2:0]  fw_bq_count;
  logic [15:0] fw_r_addr;
  logic [31:0] fw_r_ar_cycle;
  wire         fw_ar_fire = fw_ar_valid && fw_ar_ready;
  wire         fw_r_fire = fw_r_valid && fw_r_ready;
  wire         fw_b_fire = fw_b_valid && fw_b_ready;
  wire         bar_b_fire = bar_b_valid && bar_b_ready;

  always_comb begin
    fw_w_addr = fw_wq_count != 0 ? fw_wq_addr[0] : fw_aw_addr;
    fw_r_addr = fw_rq_count != 0 ? fw_rq_addr[0] : fw_ar_addr;
    fw_r_ar_cycle = fw_rq_count != 0 ? fw_rq_cycle[0] : now;
  end

  // Host state per function
  logic         fn_cc_en[FUNCTIONS];
  logic [1:0]   fn_cc_shn[FUNCTIONS];
  logic [31:0]  fn_aqa[FUNCTIONS];
  logic [63:0]  fn_asq[FUNCTIONS];
  logic [63:0]  fn_acq[FUNCTIONS];
  logic         fn_flr_q[FUNCTIONS];
  logic         fn_flr_done_q[FUNCTIONS];

  // Drains
  logic         drain_wait_b[FUNCTIONS];  // CC write taken, its B not yet
  drain_kind_e  drain_wait_kind[FUNCTIONS];
  logic         drain_valid[FUNCTIONS];
  logic         drain_open[FUNCTIONS];
  drain_kind_e  drain_kind[FUNCTIONS];
  logic [31:0]  drain_start[FUNCTIONS];
  logic [31:0]  drain_seen[FUNCTIONS];    // latest cycle seen running

  // Admin work of each function
  logic         admin_valid[FUNCTIONS];
  logic [31:0]  admin_from[FUNCTIONS];
  logic [31:0]  admin_until[FUNCTIONS];
  admin_sqe_t   admin_sqe[FUNCTIONS][AdminRecent];
  logic [2:0]   admin_next[FUNCTIONS];
  logic [7:0]   sqe_read_admin_fn[SqeIds][SqeReads];  // function whose admin SQ the read is of, or all ones
  logic [7:0]   acq_fn_q[16];      // function whose admin CQ an accepted AW writes, or all ones
  logic [4:0]   acq_count;

  // Resource registers
  logic [31:0]  fn_queues[FUNCTIONS];
  logic [31:0]  fn_vectors[FUNCTIONS];
  logic         fn_queues_known[FUNCTIONS];
  logic         fn_vectors_known[FUNCTIONS];
  logic         resource_wait_b[FUNCTIONS];
  logic         resource_done[FUNCTIONS];
  logic [31:0]  resource_b_cycle[FUNCTIONS];
  logic         vector_wait_b[FUNCTIONS];
  logic         vector_check[FUNCTIONS];
  logic [31:0]  vector_b_cycle[FUNCTIONS];
  logic [31:0]  vector_old[FUNCTIONS];
  logic [31:0]  vector_new[FUNCTIONS];

  // Mailbox slots and parks
  logic [2:0]   slot_fn[SLOTS];
  logic         slot_known[SLOTS];
  logic         slot_parked[SLOTS];
  logic [3:0]   parked_count[FUNCTIONS];

  logic two_drains, drain_beside_admin, two_drains_q, drain_beside_admin_q;
  logic ev_two_drains, ev_drain_beside_admin, ev_resource_refused, ev_vector_join, ev_bme_fatal;
  logic ev_abort_limit_pf, ev_abort_limit_vf, ev_park_limit_pf, ev_park_limit_vf, ev_event_merged;
  logic ev_vf_doorbell_past_count, ev_vf_iv_past_count;

  always_comb begin
    two_drains = 1'b0;
    drain_beside_admin = 1'b0;
    for (int f = 0; f < FUNCTIONS; f++)
      for (int g = 0; g < FUNCTIONS; g++)
        if (f != g && drain_valid[f]) begin
          if (drain_valid[g] && drain_seen[f] > drain_start[f] && drain_seen[g] > drain_start[g] &&
              drain_seen[f] > drain_start[g] && drain_seen[g] > drain_start[f])
            two_drains = 1'b1;
          if (admin_valid[g] && admin_from[g] > drain_start[f] && drain_seen[f] > admin_until[g])
            drain_beside_admin = 1'b1;
        end
    ev_two_drains = two_drains && !two_drains_q;
    ev_drain_beside_admin = drain_beside_admin && !drain_beside_admin_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
      fw_rq_count <= '0;
      fw_bq_count <= '0;
      acq_count <= '0;
      for (int f = 0; f < FUNCTIONS; f++) begin
        fn_cc_en[f] <= 1'b0;
        fn_cc_shn[f] <= '0;
        fn_aqa[f] <= '0;
        fn_asq[f] <= '0;
        fn_acq[f] <= '0;
        drain_wait_b[f] <= 1'b0;
        drain_valid[f] <= 1'b0;
        drain_open[f] <= 1'b0;
        admin_valid[f] <= 1'b0;
        admin_next[f] <= '0;
        for (int i = 0; i < AdminRecent; i++) admin_sqe[f][i].valid <= 1'b0;
        fn_queues[f] <= f == 0 ? 32'h0040_0001 : '0;
        fn_vectors[f] <= f == 0 ? 32'h0041_0000 : '0;
        fn_queues_known[f] <= 1'b1;
        fn_vectors_known[f] <= 1'b1;
        resource_wait_b[f] <= 1'b0;
        resource_done[f] <= 1'b0;
        vector_wait_b[f] <= 1'b0;
        vector_check[f] <= 1'b0;
        parked_count[f] <= '0;
      end
      for (int s = 0; s < SLOTS; s++) begin
        slot_known[s] <= 1'b0;
        slot_parked[s] <= 1'b0;
      end
      {ev_resource_refused, ev_vector_join, ev_bme_fatal, ev_abort_limit_pf, ev_abort_limit_vf} <= '0;
      {ev_park_limit_pf, ev_park_limit_vf, ev_event_merged, ev_vf_doorbell_past_count, ev_vf_iv_past_count} <= '0;
    end else begin
      logic [2:0] count;
      logic [4:0] acount;
      logic       popped;

      now <= now + 1;
      {ev_resource_refused, ev_vector_join, ev_bme_fatal, ev_abort_limit_pf, ev_abort_limit_vf} <= '0;
      {ev_park_limit_pf, ev_park_limit_vf, ev_event_merged, ev_vf_doorbell_past_count, ev_vf_iv_past_count} <= '0;

      // BAR0 writes of each function
      for (int half = 0; half < 2; half++) begin
        if (bar_w_fire && bar_w_strb[4*half+:4] == 4'hf && int'(bar_w_user) < FUNCTIONS) begin
          int          f;
          logic [15:0] addr;
          logic [31:0] data;
          f = int'(bar_w_user);
          addr = {bar_w_addr[15:3], 3'b000} + 16'(4 * half);
          data = bar_w_data[32*half+:32];
          case (addr)
            16'h0014: begin
              if (fn_cc_en[f] && !data[0]) begin
                drain_wait_b[f] <= 1'b1;
                drain_wait_kind[f] <= DrainDisable;
              end else if (fn_cc_en[f] && data[0] && fn_cc_shn[f] == 2'b00 && data[15]) begin
                drain_wait_b[f] <= 1'b1;
                drain_wait_kind[f] <= DrainAbrupt;
              end
              fn_cc_en[f] <= data[0];
              fn_cc_shn[f] <= data[15:14];
            end
            16'h0024: fn_aqa[f] <= data;
            16'h0028: fn_asq[f][31:0] <= data;
            16'h002c: fn_asq[f][63:32] <= data;
            16'h0030: fn_acq[f][31:0] <= data;
            16'h0034: fn_acq[f][63:32] <= data;
            default: ;
          endcase

          // Doorbells past the function's own queue count
          if (addr >= 16'h1000 && addr < 16'h4000 && f != 0 && fn_cc_en[f] && fn_queues_known[f]) begin
            logic [15:0] offset;
            int index;
            offset = addr - 16'h1000;
            index = int'(offset >> (2 + dstrd));
            if ((offset & ((16'h4 << dstrd) - 1)) == 0 && index / 2 > int'(fn_queues[f][22:16]))
              ev_vf_doorbell_past_count <= 1'b1;
          end
        end
      end

      // Drain starts: the B of the CC write, or an FLR request
      for (int f = 0; f < FUNCTIONS; f++) begin
        logic        start;
        drain_kind_e kind;
        start = 1'b0;
        kind = DrainFlr;
        if (bar_b_fire && drain_wait_b[f]) begin
          drain_wait_b[f] <= 1'b0;
          start = 1'b1;
          kind = drain_wait_kind[f];
        end
        if (pcie_flr_req[f] && !fn_flr_q[f]) begin
          start = 1'b1;
          kind = DrainFlr;
        end
        if (start) begin
          if (!drain_open[f]) begin
            drain_valid[f] <= 1'b1;
            drain_open[f] <= 1'b1;
            drain_start[f] <= now;
            drain_seen[f] <= '0;
            drain_kind[f] <= kind;
          end else if (kind == DrainFlr) begin
            drain_kind[f] <= DrainFlr;
          end
        end
      end

      // Drains seen running or ended
      if (csts_any && int'(csts_user) < FUNCTIONS) begin
        int f;
        f = int'(csts_user);
        if (drain_open[f] && drain_kind[f] != DrainFlr && csts_ar_cycle > drain_start[f]) begin
          if (!csts[0] || (drain_kind[f] == DrainAbrupt && csts[3:2] == 2'b10)) drain_open[f] <= 1'b0;
          else drain_seen[f] <= csts_ar_cycle;
        end
      end
      for (int f = 0; f < FUNCTIONS; f++) begin
        if (drain_open[f] && drain_kind[f] == DrainFlr && !flr_done[f]) drain_seen[f] <= now;
        if ((flr_done[f] && !fn_flr_done_q[f]) || (flr_done[0] && !fn_flr_done_q[0])) begin
          drain_open[f] <= 1'b0;
          fn_cc_en[f] <= 1'b0;
          fn_cc_shn[f] <= '0;
          fn_aqa[f] <= '0;
          fn_asq[f] <= '0;
          fn_acq[f] <= '0;
        end
      end

      // SQE reads of an admin SQ
      if (sqe_ar_fire) begin
        sqe_read_admin_fn[sqe_ar_id][sqe_ar_at] <= '1;
        if (int'(host_ar_user) < FUNCTIONS) begin
          int f;
          f = int'(host_ar_user);
          if (fn_cc_en[f] && in_ring(host_ar_addr, {fn_asq[f][63:12], 12'h0}, 17'(fn_aqa[f][11:0]) + 1, 64)) begin
            sqe_read_admin_fn[sqe_ar_id][sqe_ar_at] <= 8'(f);
            admin_valid[f] <= 1'b1;
            admin_from[f] <= now;
            admin_until[f] <= now;
          end
        end
      end

      // Admin SQEs as they arrive
      if (sqe_r_done) begin
        logic [7:0] admin_fn;
        admin_fn = sqe_read_admin_fn[sqe_r_id][sqe_r_at];
        if (int'(admin_fn) < FUNCTIONS) begin
          int f;
          logic [31:0] cdw11;
          f = int'(admin_fn);
          cdw11 = sqe_r_entry[383:352];
          admin_sqe[f][admin_next[f]] <= '{valid: 1'b1, cid: sqe_r_entry[31:16], opcode: sqe_r_entry[7:0],
                                           iv_past: sqe_r_entry[7:0] == 8'h05 && fn_vectors_known[f] &&
                                                    int'(cdw11[31:16]) >= int'(fn_vectors[f][22:16])};
          admin_next[f] <= admin_next[f] + 1;
        end
      end

      // Admin CQEs of each function
      acount = acq_count;
      popped = 1'b0;
      if (host_w_fire && host_w_last && (acount != 0 || host_aw_fire)) begin
        logic [7:0] head;
        head = acount != 0 ? acq_fn_q[0] : '1;
        if (acount == 0 && host_aw_fire && int'(host_aw_user) < FUNCTIONS && host_aw_size == 3'(BeatShift) &&
            host_aw_len == 0 && in_ring(host_aw_addr, {fn_acq[host_aw_user][63:12], 12'h0},
                                        17'(fn_aqa[host_aw_user][27:16]) + 1, 16))
          head = host_aw_user;
        if (int'(head) < FUNCTIONS) begin
          int          f;
          int          first;
          logic [63:0] addr;
          logic [63:0] high;
          logic [15:0] cid;
          logic [2:0]  sct;
          logic [7:0]  sc;
          f = int'(head);
          first = 0;
          for (int b = BEAT_BYTES - 1; b >= 0; b--) if (host_w_strb[b]) first = b;
          addr = 64'(first);
          high = qword_at(host_w_data, addr + 8);
          cid = high[47:32];
          sct = high[59:57];
          sc = high[56:49];
          for (int i = 0; i < AdminRecent; i++)
            if (admin_sqe[f][i].valid && admin_sqe[f][i].cid == cid) begin
              if (admin_sqe[f][i].opcode == 8'h08 && sct == 3'd1 && sc == 8'h03) begin
                if (f == 0) ev_abort_limit_pf <= 1'b1;
                else ev_abort_limit_vf <= 1'b1;
              end
              if (admin_sqe[f][i].iv_past && f != 0 && sct == 3'd1 && sc == 8'h08) ev_vf_iv_past_count <= 1'b1;
            end
        end
        if (acount != 0) begin
          for (int i = 0; i < 15; i++) acq_fn_q[i] <= acq_fn_q[i+1];
          acount = acount - 1;
        end else begin
          popped = 1'b1;
        end
      end
      if (host_aw_fire && !popped && acount < 16) begin
        acq_fn_q[acount[3:0]] <= '1;
        if (int'(host_aw_user) < FUNCTIONS && host_aw_size == 3'(BeatShift) && host_aw_len == 0 &&
            in_ring(host_aw_addr, {fn_acq[host_aw_user][63:12], 12'h0}, 17'(fn_aqa[host_aw_user][27:16]) + 1, 16))
          acq_fn_q[acount[3:0]] <= host_aw_user;
        acount = acount + 1;
      end
      acq_count <= acount;

      // Firmware writes
      if (fw_w_fire && fw_w_strb == 4'hf) begin
        if (fw_w_addr >= 16'h400 && fw_w_addr < 16'h400 + 16'(32 * FUNCTIONS)) begin
          int f;
          f = int'(fw_w_addr - 16'h400) / 32;
          case (fw_w_addr[4:0])
            5'h04:
            if (fw_w_data[1]) begin
              for (int s = 0; s < SLOTS; s++)
                if (slot_known[s] && int'(slot_fn[s]) == f) slot_parked[s] <= 1'b0;
              parked_count[f] <= '0;
            end
            5'h08: begin
              resource_wait_b[f] <= 1'b1;
              fn_queues_known[f] <= 1'b0;
            end
            5'h0c: begin
              resource_wait_b[f] <= 1'b1;
              vector_wait_b[f] <= fn_vectors_known[f];
              vector_old[f] <= fn_vectors[f];
              vector_new[f] <= fw_w_data;
              fn_vectors_known[f] <= 1'b0;
            end
            default: ;
          endcase
        end
        if (fw_w_addr == 16'h008 && fw_w_data[1]) begin
          for (int s = 0; s < SLOTS; s++) if (slot_known[s] && slot_fn[s] == 3'd0) slot_parked[s] <= 1'b0;
          parked_count[0] <= '0;
        end
        if (fw_w_addr == 16'h02c && int'(fw_w_data[23:16]) < SLOTS && slot_parked[fw_w_data[23:16]]) begin
          slot_parked[fw_w_data[23:16]] <= 1'b0;
          if (int'(slot_fn[fw_w_data[23:16]]) < FUNCTIONS)
            parked_count[slot_fn[fw_w_data[23:16]]] <= parked_count[slot_fn[fw_w_data[23:16]]] - 1;
        end
        if (fw_w_addr == 16'h030 && int'(fw_w_data[23:16]) < SLOTS) begin
          int s;
          int f;
          s = int'(fw_w_data[23:16]);
          f = int'(slot_fn[s]);
          if (slot_known[s] && !slot_parked[s] && f < FUNCTIONS) begin
            if (int'(parked_count[f]) >= park_limit(f)) begin
              if (f == 0) ev_park_limit_pf <= 1'b1;
              else ev_park_limit_vf <= 1'b1;
            end else begin
              slot_parked[s] <= 1'b1;
              parked_count[f] <= parked_count[f] + 1;
            end
          end
        end
      end
      // Firmware write responses, in order
      count = fw_bq_count;
      if (fw_b_fire && count != 0) begin
        logic [15:0] addr;
        addr = fw_bq_addr[0];
        if (addr >= 16'h400 && addr < 16'h400 + 16'(32 * FUNCTIONS) && (addr[4:0] == 5'h08 || addr[4:0] == 5'h0c)) begin
          int f;
          f = int'(addr - 16'h400) / 32;
          if (resource_wait_b[f]) begin
            resource_wait_b[f] <= 1'b0;
            resource_done[f] <= 1'b1;
            resource_b_cycle[f] <= now;
          end
          if (addr[4:0] == 5'h0c && vector_wait_b[f]) begin
            vector_wait_b[f] <= 1'b0;
            vector_check[f] <= 1'b1;
            vector_b_cycle[f] <= now;
          end
        end
        for (int i = 0; i < 3; i++) fw_bq_addr[i] <= fw_bq_addr[i+1];
        count = count - 1;
      end
      if (fw_w_fire && count < 4) begin
        fw_bq_addr[count[1:0]] <= fw_w_addr;
        count = count + 1;
      end
      fw_bq_count <= count;

      // Firmware reads, in order
      if (fw_r_fire) begin
        logic [31:0] data;
        data = fw_r_data;
        case (fw_r_addr)
          16'h010: if (data[31] && data[27:24] == 4'd10) ev_bme_fatal <= 1'b1;
          16'h01c: if (data[3:0] != 0) ev_event_merged <= 1'b1;
          16'h020:
          if (data[31] && int'(data[23:16]) < SLOTS) begin
            int f;
            f = int'(data[26:24]);
            slot_fn[data[23:16]] <= data[26:24];
            slot_known[data[23:16]] <= 1'b1;
            if (f < FUNCTIONS) begin
              admin_valid[f] <= 1'b1;
              admin_from[f] <= fw_r_ar_cycle;
              admin_until[f] <= now;
            end
          end
          default: ;
        endcase
        if (fw_r_addr >= 16'h400 && fw_r_addr < 16'h400 + 16'(32 * FUNCTIONS)) begin
          int f;
          f = int'(fw_r_addr - 16'h400) / 32;
          case (fw_r_addr[4:0])
            5'h00:
            if (resource_done[f] && fw_r_ar_cycle > resource_b_cycle[f]) begin
              resource_done[f] <= 1'b0;
              if (data[7]) ev_resource_refused <= 1'b1;
            end
            5'h08:
            if (!resource_wait_b[f]) begin
              fn_queues[f] <= data;
              fn_queues_known[f] <= 1'b1;
            end
            5'h0c:
            if (!resource_wait_b[f]) begin
              fn_vectors[f] <= data;
              fn_vectors_known[f] <= 1'b1;
              if (vector_check[f] && fw_r_ar_cycle > vector_b_cycle[f]) begin
                vector_check[f] <= 1'b0;
                if ({data[22:16], data[6:0]} == {vector_new[f][22:16], vector_new[f][6:0]} &&
                    joins_range(vector_old[f], vector_new[f]))
                  ev_vector_join <= 1'b1;
              end
            end
            default: ;
          endcase
        end
      end
      count = fw_rq_count;
      if (fw_r_fire && count != 0) begin
        for (int i = 0; i < 3; i++) begin
          fw_rq_addr[i] <= fw_rq_addr[i+1];
          fw_rq_cycle[i] <= fw_rq_cycle[i+1];
        end
        count = count - 1;
      end
      if (fw_ar_fire && !(fw_r_fire && fw_rq_count == 0) && count < 4) begin
        fw_rq_addr[count[1:0]] <= fw_ar_addr;
        fw_rq_cycle[count[1:0]] <= now;
        count = count + 1;
      end
      fw_rq_count <= count;
    end
  end

  always_ff @(posedge clk) begin
    two_drains_q <= two_drains;
    drain_beside_admin_q <= drain_beside_admin;
    for (int f = 0; f < FUNCTIONS; f++) begin
      fn_flr_q[f] <= pcie_flr_req[f];
      fn_flr_done_q[f] <= flr_done[f];
    end
  end

  // Corner cases of the requirements
  cover_prp_chain_prp1_last_dword:
    cover property (@(posedge clk) disable iff (!rst_n) ev_prp_chain);
  cover_sgl_bit_bucket_in_last_segment:
    cover property (@(posedge clk) disable iff (!rst_n) ev_bucket_last);
  cover_cq_filled_masked_then_unmasked:
    cover property (@(posedge clk) disable iff (!rst_n) ev_masked_fill_release);
  cover_sq_doorbell_past_size:
    cover property (@(posedge clk) disable iff (!rst_n) ev_sq_db_past_size);
  cover_sq_wrap_with_fetch_outstanding:
    cover property (@(posedge clk) disable iff (!rst_n) ev_sq_wrap_fetch);

  // Use cases
  cover_cq_phase_wrap:
    cover property (@(posedge clk) disable iff (!rst_n) ev_cq_phase_wrap);
  cover_32_data_reads_in_flight:
    cover property (@(posedge clk) disable iff (!rst_n) data_reads == 8'd32);
  cover_full_cq_other_sq_fetched:
    cover property (@(posedge clk) disable iff (!rst_n) ev_cq_full_other_sq);
  cover_drain_with_slots_held:
    cover property (@(posedge clk) disable iff (!rst_n) ev_drain_loaded);
  cover_delete_sq_with_commands_at_ftl:
    cover property (@(posedge clk) disable iff (!rst_n) ev_delete_sq_busy);
  cover_abort_sq_request_with_commands_held:
    cover property (@(posedge clk) disable iff (!rst_n) ev_abort_sq_cmd);
  cover_normal_shutdown_complete:
    cover property (@(posedge clk) disable iff (!rst_n) ev_shutdown_done);

  // Resets
  cover_reset_in_mid_traffic:
    cover property (@(posedge clk) rst_q && !rst_n && reads_q != 0);
  cover_access_first_cycle_after_reset:
    cover property (@(posedge clk) rst_n && !rst_q && any_request);
  cover_access_first_cycle_after_ready_falls:
    cover property (@(posedge clk) disable iff (!rst_n) rdy_fell && any_request);
  cover_access_first_cycle_after_flr:
    cover property (@(posedge clk) disable iff (!rst_n) flr_done[0] && !flr_done_qq && any_request);
  cover_flr_in_mid_traffic:
    cover property (@(posedge clk) disable iff (!rst_n) pcie_flr_req[0] && !flr_q && data_reads != 0);
  cover_bus_master_off_in_mid_traffic:
    cover property (@(posedge clk) disable iff (!rst_n) !pcie_bus_master_en[0] && bme_q && data_reads != 0);

  // Doorbells and BAR0
  cover_doorbell_missing_queue:
    cover property (@(posedge clk) disable iff (!rst_n) ev_db_missing);
  cover_cq_head_doorbell_outside_posted:
    cover property (@(posedge clk) disable iff (!rst_n) ev_cq_db_outside);
  cover_doorbell_pair_in_one_beat:
    cover property (@(posedge clk) disable iff (!rst_n) ev_db_pair);
  cover_cq_head_doorbell_with_cqe_of_that_cq:
    cover property (@(posedge clk) disable iff (!rst_n) ev_cq_db_with_cqe);
  cover_bar_partial_dword_write:
    cover property (@(posedge clk) disable iff (!rst_n) ev_partial_write);

  // Interrupts
  cover_function_mask_release_two_messages:
    cover property (@(posedge clk) disable iff (!rst_n) fmask_window != 0 && fmask_messages == 2'd2);

  // Host errors and bus settings
  cover_data_read_error:
    cover property (@(posedge clk) disable iff (!rst_n) host_r_fire && host_r_id < 32 && host_r_resp != 0);
  cover_sqe_read_error:
    cover property (@(posedge clk) disable iff (!rst_n)
                    host_r_fire && host_r_id >= 32 && host_r_id < 48 && host_r_resp != 0);
  cover_list_read_error:
    cover property (@(posedge clk) disable iff (!rst_n)
                    host_r_fire && host_r_id >= 48 && host_r_id < 52 && host_r_resp != 0);
  cover_write_response_error:
    cover property (@(posedge clk) disable iff (!rst_n) host_b_fire && host_b_resp != 0);
  cover_hmb_descriptor_read:
    cover property (@(posedge clk) disable iff (!rst_n) host_ar_fire && host_ar_id >= 52 && host_ar_id < 54);
  cover_data_read_at_mrrs_128:
    cover property (@(posedge clk) disable iff (!rst_n) host_ar_fire && host_ar_id < 32 && pcie_mrrs == 0);
  cover_data_write_at_mps_128:
    cover property (@(posedge clk) disable iff (!rst_n)
                    host_aw_fire && host_aw_size == 3'(BeatShift) && host_aw_len != 0 && pcie_mps == 0);

  // FTL streams
  cover_ftl_abort_one:
    cover property (@(posedge clk) disable iff (!rst_n) cmd_fire && cmd_kind == 2'd1);
  cover_ftl_abort_sq:
    cover property (@(posedge clk) disable iff (!rst_n) cmd_fire && cmd_kind == 2'd2);
  cover_ftl_abort_all:
    cover property (@(posedge clk) disable iff (!rst_n) cmd_fire && cmd_kind == 2'd3);
  cover_done_host_error:
    cover property (@(posedge clk) disable iff (!rst_n) done_fire && done_status == 3'd1);
  cover_done_pointer_error:
    cover property (@(posedge clk) disable iff (!rst_n) done_fire && done_status == 3'd2);
  cover_done_aborted:
    cover property (@(posedge clk) disable iff (!rst_n) done_fire && done_status == 3'd3);
  cover_done_protocol_error:
    cover property (@(posedge clk) disable iff (!rst_n) done_fire && done_status == 3'd4);
  cover_transfer_backpressure:
    cover property (@(posedge clk) disable iff (!rst_n) xfer_valid && !xfer_ready);

  // Functions
  cover_vf_sqe_read:
    cover property (@(posedge clk) disable iff (!rst_n)
                    host_ar_fire && host_ar_id >= 32 && host_ar_id < 48 && host_ar_user != 0);
  cover_vf_data_write:
    cover property (@(posedge clk) disable iff (!rst_n)
                    host_aw_fire && host_aw_size == 3'(BeatShift) && host_aw_len != 0 && host_aw_user != 0);
  cover_vf_msix_write:
    cover property (@(posedge clk) disable iff (!rst_n) host_aw_fire && host_aw_size == 3'd2 && host_aw_user != 0);
  cover_ftl_abort_all_one_vf:
    cover property (@(posedge clk) disable iff (!rst_n) cmd_fire && cmd_kind == 2'd3 && !cmd_all_fn && cmd_fn != 0);
  cover_ftl_abort_all_functions:
    cover property (@(posedge clk) disable iff (!rst_n) cmd_fire && cmd_kind == 2'd3 && cmd_all_fn);
  cover_vf_flr_done:
    cover property (@(posedge clk) disable iff (!rst_n) flr_done[7:1] != '0);

  // Functions beside each other and their limits
  cover_two_function_drains:
    cover property (@(posedge clk) disable iff (!rst_n) ev_two_drains);
  cover_drain_beside_admin_of_other_function:
    cover property (@(posedge clk) disable iff (!rst_n) ev_drain_beside_admin);
  cover_resource_write_refused:
    cover property (@(posedge clk) disable iff (!rst_n) ev_resource_refused);
  cover_vector_joins_range:
    cover property (@(posedge clk) disable iff (!rst_n) ev_vector_join);
  cover_bus_master_fatal_error:
    cover property (@(posedge clk) disable iff (!rst_n) ev_bme_fatal);
  cover_abort_limit_pf:
    cover property (@(posedge clk) disable iff (!rst_n) ev_abort_limit_pf);
  cover_abort_limit_vf:
    cover property (@(posedge clk) disable iff (!rst_n) ev_abort_limit_vf);
  cover_park_limit_pf:
    cover property (@(posedge clk) disable iff (!rst_n) ev_park_limit_pf);
  cover_park_limit_vf:
    cover property (@(posedge clk) disable iff (!rst_n) ev_park_limit_vf);
  cover_event_merged_count:
    cover property (@(posedge clk) disable iff (!rst_n) ev_event_merged);
  cover_vf_doorbell_past_queue_count:
    cover property (@(posedge clk) disable iff (!rst_n) ev_vf_doorbell_past_count);
  cover_vf_create_cq_iv_past_vector_count:
    cover property (@(posedge clk) disable iff (!rst_n) ev_vf_iv_past_count);

endmodule
