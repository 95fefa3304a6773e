// Configuration, NVMe encodings and interface types shared by every unit.
package sx_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned axi_data_width;  // host and data-SRAM masters
    int unsigned io_queues;       // I/O queue pairs, admin pair extra
    int unsigned slots;           // command slots
    int unsigned rob_reads;       // reorder-buffer reads of 512 B
    int unsigned fetch_tags;      // SQE fetch tags
    bit          sgl_enable;
    bit          hmb_enable;
    int unsigned msix_vectors;
    int unsigned queue_entries;   // MQES + 1
    int unsigned namespaces;
    int unsigned mdts_bytes;
    int unsigned host_addr_bits;
    int unsigned walker_contexts;  // PRP and SGL walker contexts in sx_prp
    int unsigned functions;        // PCIe functions, the PF is function 0
  } sx_cfg_t;

  localparam sx_cfg_t SX_CFG_CLIENT = '{
      axi_data_width: 256,
      io_queues: 64,
      slots: 256,
      rob_reads: 32,
      fetch_tags: 16,
      sgl_enable: 1'b1,
      hmb_enable: 1'b1,
      msix_vectors: 72,
      queue_entries: 4096,
      namespaces: 4,
      mdts_bytes: 262144,
      host_addr_bits: 52,
      walker_contexts: 3,
      functions: 8
  };

  localparam sx_cfg_t SX_CFG_BOOT = '{
      axi_data_width: 128,
      io_queues: 8,
      slots: 64,
      rob_reads: 32,
      fetch_tags: 16,
      sgl_enable: 1'b0,
      hmb_enable: 1'b0,
      msix_vectors: 9,
      queue_entries: 4096,
      namespaces: 4,
      mdts_bytes: 262144,
      host_addr_bits: 52,
      walker_contexts: 2,
      functions: 1
  };

  // Proof size only. The data path stays wide enough for a whole CQE per beat.
  localparam sx_cfg_t SX_CFG_FORMAL = '{
      axi_data_width: 128,
      io_queues: 2,
      slots: 4,
      rob_reads: 4,
      fetch_tags: 4,
      sgl_enable: 1'b0,
      hmb_enable: 1'b0,
      msix_vectors: 4,
      queue_entries: 16,
      namespaces: 2,
      mdts_bytes: 262144,
      host_addr_bits: 52,
      walker_contexts: 2,
      functions: 2
  };

  // The file list of each build picks its configuration. Type widths below follow it, and
  // sx_nvme checks that its CFG parameter agrees.
`ifdef SX_FORMAL
  localparam sx_cfg_t SX_CFG = SX_CFG_FORMAL;
`elsif SX_BOOT
  localparam sx_cfg_t SX_CFG = SX_CFG_BOOT;
`else
  localparam sx_cfg_t SX_CFG = SX_CFG_CLIENT;
`endif

  // DERIVED WIDTHS
  localparam int unsigned SX_DW = SX_CFG.axi_data_width;
  localparam int unsigned SX_STRB_W = SX_DW / 8;
  localparam int unsigned SX_QUEUES = SX_CFG.io_queues + 1;
  localparam int unsigned SX_QID_W = $clog2(SX_QUEUES);
  localparam int unsigned SX_SLOT_W = $clog2(SX_CFG.slots);
  localparam int unsigned SX_TAG_W = $clog2(SX_CFG.fetch_tags);
  localparam int unsigned SX_ROB_W = $clog2(SX_CFG.rob_reads);
  localparam int unsigned SX_VEC_W = $clog2(SX_CFG.msix_vectors);
  localparam int unsigned SX_QIDX_W = $clog2(SX_CFG.queue_entries);
  localparam int unsigned SX_NS_W = $clog2(SX_CFG.namespaces);
  localparam int unsigned SX_HADDR_W = SX_CFG.host_addr_bits;
  localparam int unsigned SX_XOFF_W = $clog2(SX_CFG.mdts_bytes);
  localparam int unsigned SX_XLEN_W = SX_XOFF_W + 1;
  localparam int unsigned SX_SQE_BEATS = 512 / SX_DW;
  localparam int unsigned SX_SQE_BEAT_W = (SX_SQE_BEATS > 1) ? $clog2(SX_SQE_BEATS) : 1;
  localparam int unsigned SX_LBA_W = 40;
  localparam int unsigned SX_FN = SX_CFG.functions;
  localparam int unsigned SX_FN_W = (SX_FN > 1) ? $clog2(SX_FN) : 1;
  localparam int unsigned SX_QCNT_W = $clog2(SX_CFG.io_queues + 1);  // I/O queue count of a function
  localparam int unsigned SX_VCNT_W = $clog2(SX_CFG.msix_vectors + 1);  // vector count of a function

  // Abort entries and parked admin commands: 4 for the PF and 1 for each VF
  localparam int unsigned SX_ABORT_ENTRIES = 4 + (SX_FN - 1);
  localparam int unsigned SX_ABORT_INDEX_W = $clog2(SX_ABORT_ENTRIES);
  localparam int unsigned SX_PARK_LIMIT = 4 + (SX_FN - 1);
  localparam int unsigned SX_PARK_W = $clog2(SX_PARK_LIMIT + 1);

  // FIXED PORT WIDTHS
  localparam int unsigned SX_BAR_ADDR_W = 16;
  localparam int unsigned SX_BAR_ID_W = 8;
  localparam int unsigned SX_HOST_ADDR_W = 64;
  localparam int unsigned SX_HOST_ID_W = 6;
  localparam int unsigned SX_SRAM_ADDR_W = 32;
  localparam int unsigned SX_SRAM_ID_W = 4;
  localparam int unsigned SX_FW_ADDR_W = 16;

  // HOST READ ID CLASSES
  localparam logic [SX_HOST_ID_W-1:0] SX_ID_DATA = 6'd0;  // 0 to 31, one per reorder slot
  localparam logic [SX_HOST_ID_W-1:0] SX_ID_SQE = 6'd32;  // 32 to 47, one per SQ with reads out
  localparam logic [SX_HOST_ID_W-1:0] SX_ID_LIST = 6'd48;  // 48 up, one per walker context
  localparam logic [SX_HOST_ID_W-1:0] SX_ID_HMB = 6'd52;  // 52 and 53
  localparam logic [SX_HOST_ID_W-1:0] SX_ID_WRITE = 6'd0;  // every host write

  // BAR0 MAP
  localparam logic [SX_BAR_ADDR_W-1:0] SX_REG_CAP = 16'h0000;
  localparam logic [SX_BAR_ADDR_W-1:0] SX_REG_VS = 16'h0008;
  localparam logic [SX_BAR_ADDR_W-1:0] SX_REG_INTMS = 16'h000C;
  localparam logic [SX_BAR_ADDR_W-1:0] SX_REG_INTMC = 16'h0010;
  localparam logic [SX_BAR_ADDR_W-1:0] SX_REG_CC = 16'h0014;
  localparam logic [SX_BAR_ADDR_W-1:0] SX_REG_CSTS = 16'h001C;
  localparam logic [SX_BAR_ADDR_W-1:0] SX_REG_AQA = 16'h0024;
  localparam logic [SX_BAR_ADDR_W-1:0] SX_REG_ASQ = 16'h0028;
  localparam logic [SX_BAR_ADDR_W-1:0] SX_REG_ACQ = 16'h0030;
  localparam logic [SX_BAR_ADDR_W-1:0] SX_REG_DOORBELL = 16'h1000;
  localparam logic [SX_BAR_ADDR_W-1:0] SX_REG_MSIX_TABLE = 16'h4000;
  localparam logic [SX_BAR_ADDR_W-1:0] SX_REG_MSIX_PBA = 16'h6000;
  localparam logic [31:0] SX_VS_VALUE = 32'h0001_0400;

  // NVMe OPCODES
  localparam logic [7:0] SX_ADM_DELETE_SQ = 8'h00;
  localparam logic [7:0] SX_ADM_CREATE_SQ = 8'h01;
  localparam logic [7:0] SX_ADM_GET_LOG_PAGE = 8'h02;
  localparam logic [7:0] SX_ADM_DELETE_CQ = 8'h04;
  localparam logic [7:0] SX_ADM_CREATE_CQ = 8'h05;
  localparam logic [7:0] SX_ADM_IDENTIFY = 8'h06;
  localparam logic [7:0] SX_ADM_ABORT = 8'h08;
  localparam logic [7:0] SX_ADM_SET_FEATURES = 8'h09;
  localparam logic [7:0] SX_ADM_GET_FEATURES = 8'h0A;
  localparam logic [7:0] SX_ADM_ASYNC_EVENT = 8'h0C;
  localparam logic [7:0] SX_NVM_FLUSH = 8'h00;
  localparam logic [7:0] SX_NVM_WRITE = 8'h01;
  localparam logic [7:0] SX_NVM_READ = 8'h02;
  localparam logic [7:0] SX_NVM_WRITE_ZEROES = 8'h08;
  localparam logic [7:0] SX_NVM_DSM = 8'h09;

  // STATUS
  typedef struct packed {
    logic       dnr;
    logic       more;
    logic [1:0] crd;
    logic [2:0] sct;
    logic [7:0] sc;
  } sx_status_t;  // CQE DW3 bits 31:17

  localparam logic [2:0] SX_SCT_GENERIC = 3'd0;
  localparam logic [2:0] SX_SCT_CMD_SPECIFIC = 3'd1;

  localparam logic [7:0] SX_SC_SUCCESS = 8'h00;
  localparam logic [7:0] SX_SC_INVALID_OPCODE = 8'h01;
  localparam logic [7:0] SX_SC_INVALID_FIELD = 8'h02;
  localparam logic [7:0] SX_SC_DATA_XFER_ERROR = 8'h04;
  localparam logic [7:0] SX_SC_ABORT_REQUESTED = 8'h07;
  localparam logic [7:0] SX_SC_ABORT_SQ_DELETED = 8'h08;
  localparam logic [7:0] SX_SC_INVALID_NAMESPACE = 8'h0B;
  localparam logic [7:0] SX_SC_INVALID_SGL_SEGMENT = 8'h0D;
  localparam logic [7:0] SX_SC_INVALID_SGL_COUNT = 8'h0E;
  localparam logic [7:0] SX_SC_SGL_LENGTH_INVALID = 8'h0F;
  localparam logic [7:0] SX_SC_SGL_TYPE_INVALID = 8'h11;
  localparam logic [7:0] SX_SC_PRP_OFFSET_INVALID = 8'h13;
  localparam logic [7:0] SX_SC_LBA_OUT_OF_RANGE = 8'h80;

  localparam logic [7:0] SX_SC_CQ_INVALID = 8'h00;  // command specific
  localparam logic [7:0] SX_SC_INVALID_QID = 8'h01;
  localparam logic [7:0] SX_SC_INVALID_QSIZE = 8'h02;
  localparam logic [7:0] SX_SC_ABORT_LIMIT = 8'h03;
  localparam logic [7:0] SX_SC_INVALID_VECTOR = 8'h08;
  localparam logic [7:0] SX_SC_INVALID_QDELETE = 8'h0C;

  function automatic sx_status_t sx_status(logic [2:0] sct, logic [7:0] sc, logic dnr);
    sx_status_t status;
    status = '0;
    status.sct = sct;
    status.sc = sc;
    status.dnr = dnr;
    return status;
  endfunction

  // DNR of a generic status with which the block ends a command. Only a host
  // error and the two aborts can succeed when the host retries.
  function automatic logic sx_generic_dnr(logic [7:0] sc);
    return !(sc inside {SX_SC_DATA_XFER_ERROR, SX_SC_ABORT_REQUESTED, SX_SC_ABORT_SQ_DELETED});
  endfunction

  // CONTROLLER REGISTER FIELDS
  typedef struct packed {
    logic [7:0] reserved_31_24;
    logic [3:0] iocqes;
    logic [3:0] iosqes;
    logic [1:0] shn;
    logic [2:0] ams;
    logic [3:0] mps;
    logic [2:0] css;
    logic [2:0] reserved_3_1;
    logic       en;
  } sx_cc_t;

  typedef struct packed {
    logic [25:0] reserved_31_6;
    logic        pp;
    logic        nssro;
    logic [1:0]  shst;
    logic        cfs;
    logic        rdy;
  } sx_csts_t;

  // The CSTS fields that sx_ctl drives. The other bits of CSTS read as zero.
  typedef struct packed {
    logic [1:0] shst;
    logic       cfs;
    logic       rdy;
  } sx_csts_state_t;

  localparam logic [1:0] SX_SHN_NONE = 2'b00;
  localparam logic [1:0] SX_SHN_NORMAL = 2'b01;
  localparam logic [1:0] SX_SHN_ABRUPT = 2'b10;
  localparam logic [1:0] SX_SHST_NORMAL = 2'b00;
  localparam logic [1:0] SX_SHST_OCCURRING = 2'b01;
  localparam logic [1:0] SX_SHST_COMPLETE = 2'b10;

  // BAR0 AXI4 SLAVE
  typedef struct packed {
    logic [SX_FN_W-1:0]       user;  // function of the access
    logic [SX_BAR_ID_W-1:0]   id;
    logic [SX_BAR_ADDR_W-1:0] addr;
    logic [7:0]               len;
    logic [2:0]               size;
    logic [1:0]               burst;
  } sx_bar_ax_t;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } sx_bar_w_t;

  typedef struct packed {
    logic [SX_BAR_ID_W-1:0] id;
    logic [1:0]             resp;
  } sx_bar_b_t;

  typedef struct packed {
    logic [SX_BAR_ID_W-1:0] id;
    logic [63:0]            data;
    logic [1:0]             resp;
    logic                   last;
  } sx_bar_r_t;

  typedef struct packed {
    sx_bar_ax_t aw;
    logic       aw_valid;
    sx_bar_w_t  w;
    logic       w_valid;
    logic       b_ready;
    sx_bar_ax_t ar;
    logic       ar_valid;
    logic       r_ready;
  } sx_bar_req_t;

  typedef struct packed {
    logic      aw_ready;
    logic      w_ready;
    sx_bar_b_t b;
    logic      b_valid;
    logic      ar_ready;
    sx_bar_r_t r;
    logic      r_valid;
  } sx_bar_rsp_t;

  // HOST AXI4 MASTER
  typedef struct packed {
    logic [SX_FN_W-1:0]        user;  // function whose requester ID the endpoint uses
    logic [SX_HOST_ID_W-1:0]   id;
    logic [SX_HOST_ADDR_W-1:0] addr;
    logic [7:0]                len;
    logic [2:0]                size;
    logic [1:0]                burst;
  } sx_host_ax_t;

  typedef struct packed {
    logic [SX_DW-1:0]     data;
    logic [SX_STRB_W-1:0] strb;
    logic                 last;
  } sx_host_w_t;

  typedef struct packed {
    logic [SX_HOST_ID_W-1:0] id;
    logic [1:0]              resp;
  } sx_host_b_t;

  typedef struct packed {
    logic [SX_HOST_ID_W-1:0] id;
    logic [SX_DW-1:0]        data;
    logic [1:0]              resp;
    logic                    last;
  } sx_host_r_t;

  typedef struct packed {
    sx_host_ax_t aw;
    logic        aw_valid;
    sx_host_w_t  w;
    logic        w_valid;
    logic        b_ready;
    sx_host_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } sx_host_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    sx_host_b_t b;
    logic       b_valid;
    logic       ar_ready;
    sx_host_r_t r;
    logic       r_valid;
  } sx_host_rsp_t;

  // DATA-SRAM AXI4 MASTER
  typedef struct packed {
    logic [SX_SRAM_ID_W-1:0]   id;
    logic [SX_SRAM_ADDR_W-1:0] addr;
    logic [7:0]                len;
    logic [2:0]                size;
    logic [1:0]                burst;
  } sx_sram_ax_t;

  typedef struct packed {
    logic [SX_DW-1:0]     data;
    logic [SX_STRB_W-1:0] strb;
    logic                 last;
  } sx_sram_w_t;

  typedef struct packed {
    logic [SX_SRAM_ID_W-1:0] id;
    logic [1:0]              resp;
  } sx_sram_b_t;

  typedef struct packed {
    logic [SX_SRAM_ID_W-1:0] id;
    logic [SX_DW-1:0]        data;
    logic [1:0]              resp;
    logic                    last;
  } sx_sram_r_t;

  typedef struct packed {
    sx_sram_ax_t aw;
    logic        aw_valid;
    sx_sram_w_t  w;
    logic        w_valid;
    logic        b_ready;
    sx_sram_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } sx_sram_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    sx_sram_b_t b;
    logic       b_valid;
    logic       ar_ready;
    sx_sram_r_t r;
    logic       r_valid;
  } sx_sram_rsp_t;

  // FIRMWARE AXI4-LITE SLAVE
  typedef struct packed {
    logic [SX_FW_ADDR_W-1:0] aw_addr;
    logic                    aw_valid;
    logic [31:0]             w_data;
    logic [3:0]              w_strb;
    logic                    w_valid;
    logic                    b_ready;
    logic [SX_FW_ADDR_W-1:0] ar_addr;
    logic                    ar_valid;
    logic                    r_ready;
  } sx_fw_req_t;

  typedef struct packed {
    logic        aw_ready;
    logic        w_ready;
    logic [1:0]  b_resp;
    logic        b_valid;
    logic        ar_ready;
    logic [31:0] r_data;
    logic [1:0]  r_resp;
    logic        r_valid;
  } sx_fw_rsp_t;

  // PCIE FUNCTION STATE
  // One bit per function, bit 0 the PF. MPS and MRRS are the PF's.
  typedef struct packed {
    logic [SX_FN-1:0] bus_master_en;
    logic [SX_FN-1:0] msix_en;
    logic [SX_FN-1:0] msix_fmask;
    logic [2:0]       mps;      // 128 << mps bytes
    logic [2:0]       mrrs;     // 128 << mrrs bytes
    logic [SX_FN-1:0] flr_req;
  } sx_pcie_t;

  // FTL STREAMS
  typedef enum logic [1:0] {
    SX_FTL_CMD       = 2'd0,
    SX_FTL_ABORT_CMD = 2'd1,
    SX_FTL_ABORT_SQ  = 2'd2,
    SX_FTL_ABORT_ALL = 2'd3
  } sx_ftl_kind_e;

  typedef struct packed {
    sx_ftl_kind_e          kind;
    logic [SX_FN_W-1:0]    fn;     // function of the command; kind 3: the function reset
    logic                  all_fn; // kind 3 only: every function
    logic [SX_SLOT_W-1:0]  slot;
    logic [SX_QID_W-1:0]   sqid;
    logic [15:0]           cid;
    logic [7:0]            opcode;
    logic [SX_NS_W-1:0]    ns;     // NSID - 1
    logic [SX_LBA_W-1:0]   slba;
    logic [15:0]           nlb;    // zero based; NR for dataset management
    logic [2:0]            attr;   // {0, FUA, LR}, {DEAC, FUA, LR} or {AD, IDW, IDR}
  } sx_ftl_cmd_t;

  typedef struct packed {
    logic [7:0]           tag;
    logic [SX_SLOT_W-1:0] slot;
    logic                 to_host;    // 1: data SRAM to host memory
    logic                 hmb;        // host memory buffer access, slot unused
    logic [31:0]          sram_addr;
    logic [39:0]          offset;     // byte offset in the command data
    logic [SX_XLEN_W-1:0] length;     // bytes, 1 to MDTS
    logic [SX_XLEN_W-1:0] total;      // admin slots: data length of the command
  } sx_ftl_xfer_t;

  typedef enum logic [2:0] {
    SX_XFER_OK        = 3'd0,
    SX_XFER_HOST_ERR  = 3'd1,
    SX_XFER_PTR_ERR   = 3'd2,
    SX_XFER_ABORTED   = 3'd3,
    SX_XFER_PROTOCOL  = 3'd4
  } sx_xfer_status_e;

  typedef struct packed {
    logic [7:0]           tag;
    logic [SX_SLOT_W-1:0] slot;
    sx_xfer_status_e      status;
  } sx_ftl_done_t;

  typedef enum logic {
    SX_CPL_SLOT  = 1'b0,
    SX_CPL_ABORT = 1'b1
  } sx_cpl_kind_e;

  typedef struct packed {
    sx_cpl_kind_e         kind;
    logic [SX_SLOT_W-1:0] slot;
    sx_status_t           status;
    logic                 found;   // abort answer: the command was held
  } sx_ftl_cpl_t;

  // FIRMWARE CONFIGURATION
  typedef struct packed {
    logic                 active;
    logic [3:0]           lbads;   // log2 of the LBA size minus 9
    logic [SX_LBA_W-1:0]  nsze;
  } sx_ns_t;

  // Resources, arbitration, coalescing and namespaces of one function. Queue
  // and vector ranges are global numbers: I/O queues sq_base to
  // sq_base + sq_count - 1 (sq_base from 1) and vectors vec_base to
  // vec_base + vec_count - 1.
  typedef struct packed {
    logic [SX_QID_W-1:0]            sq_base;
    logic [SX_QCNT_W-1:0]           sq_count;
    logic [SX_VEC_W-1:0]            vec_base;
    logic [SX_VCNT_W-1:0]           vec_count;
    logic [2:0]                     arb_burst;   // 2^ab commands, 7 means no limit
    logic [7:0]                     wrr_high;
    logic [7:0]                     wrr_medium;
    logic [7:0]                     wrr_low;
    logic                           coal_enable;
    logic [7:0]                     coal_threshold;
    logic [7:0]                     coal_time;   // 100 us units
    logic [SX_CFG.namespaces-1:0]   ns_attach;   // bit n: namespace n + 1 attached
  } sx_fn_cfg_t;

  typedef struct packed {
    sx_ns_t [SX_CFG.namespaces-1:0] ns;
    sx_fn_cfg_t [SX_FN-1:0] fn;
    logic [3:0]  mdts;          // largest transfer 4 KiB << mdts, 0 means the build limit
    logic [7:0]  cap_to;        // CAP.TO, 500 ms units
    logic [1:0]  cap_dstrd;     // doorbell stride 4 << dstrd bytes
    logic [15:0] coal_tick;     // clocks per 100 us tick
    logic [SX_CFG.msix_vectors-1:0] coal_disable;  // per vector, Interrupt Vector Configuration CD
    logic [7:0]  sgl_zero_sc;    // status for a zero-length SGL data block, 0 accepts it
    logic [7:0]  sgl_bucket_sc;  // status for a bit bucket in data from the host
  } sx_fw_cfg_t;

  // FIRMWARE EVENTS
  typedef enum logic [3:0] {
    SX_EV_NONE         = 4'd0,
    SX_EV_SQ_DOORBELL  = 4'd1,   // missing queue or value at or past the size
    SX_EV_CQ_DOORBELL  = 4'd2,   // missing queue or head outside the posted range
    SX_EV_SQE_FETCH    = 4'd3,   // host error on an SQE read
    SX_EV_CQE_WRITE    = 4'd4,
    SX_EV_MSIX_WRITE   = 4'd5,
    SX_EV_FTL_PROTOCOL = 4'd6,
    SX_EV_BAR_ACCESS   = 4'd7,   // unsupported BAR0 access
    SX_EV_HMB          = 4'd8,   // HMB access fault, reason in the information
    SX_EV_CPL_HELD     = 4'd9,   // FTL completion with a transfer of its slot open
    SX_EV_BUS_MASTER   = 4'd10   // host request of a function with bus master enable low
  } sx_event_e;

  typedef struct packed {
    logic [SX_FN_W-1:0]  fn;
    sx_event_e           code;
    logic                detail;  // doorbells: 0 no such queue, 1 invalid value
    logic [SX_QID_W-1:0] qid;
    logic [15:0]         info;
  } sx_event_t;

  // Units that raise events to sx_regs, each on a port of its own
  localparam int unsigned SX_EVENT_SOURCES = 6;

  // QUEUE CONFIGURATION
  // Queues are named by global number inside the block, and queue 0 is the
  // admin queue of fn. Every structure that carries a queue number also
  // carries the function, so (fn, 0) names one admin queue.
  typedef struct packed {
    logic [SX_FN_W-1:0]        fn;
    logic [SX_QID_W-1:0]       qid;
    logic                      create;   // 0: delete
    logic [SX_HADDR_W-1:12]    base;
    logic [SX_QIDX_W-1:0]      size;     // entries minus one
    logic [SX_QID_W-1:0]       cqid;     // SQ only
    logic [1:0]                prio;     // SQ only
    logic [SX_VEC_W-1:0]       vector;   // CQ only, global vector
    logic                      ien;      // CQ only
  } sx_qcfg_t;

  typedef struct packed {
    logic [SX_FN_W-1:0]  fn;
    logic [SX_QID_W-1:0] qid;
    logic [15:0]         value;
  } sx_doorbell_t;

  // CONTROLLER STATE TO THE UNITS
  // One bit per function. At most one start bit is set in a cycle.
  typedef struct packed {
    logic [SX_FN-1:0] start;   // pulse: load the admin queues from AQA, ASQ and ACQ
    logic [SX_FN-1:0] fetch;   // SQE fetch grants allowed
    logic [SX_FN-1:0] run;     // doorbells, dispatch and CQE posting allowed
    logic [SX_FN-1:0] drain;   // drop unissued host requests, answer transfers as aborted, discard completions
    logic [SX_FN-1:0] flush;   // pulse: normal shutdown, send every coalesced vector now and disarm timers
    logic [SX_FN-1:0] clear;   // pulse: clear queue, vector and mailbox state
    logic [SX_FN-1:0] flr;     // with clear: also the function-level reset list
    logic             all;     // the drain is global (rst_n release excepted): PF FLR
  } sx_ctl_t;

  // SQ DELETION IN PROGRESS
  typedef struct packed {
    logic                active;
    logic [SX_QID_W-1:0] sqid;
  } sx_sq_del_t;

  // HOST MEMORY BUFFER, FROM FIRMWARE
  typedef struct packed {
    logic        enable;
    logic [63:4] list_addr;   // descriptor list, 16-byte aligned
    logic [15:0] count;       // descriptors in the list
    logic [3:0]  page_shift;  // buffer size unit is 4 KiB << page_shift
  } sx_hmb_cfg_t;

  // SQE FETCH
  typedef struct packed {
    logic [SX_FN_W-1:0]    fn;
    logic [SX_QID_W-1:0]   sqid;
    logic [SX_HADDR_W-1:0] addr;    // first entry
    logic [3:0]            count;   // 1 to 8 entries
    logic [SX_QIDX_W-1:0]  index;   // ring index of the first entry
  } sx_grant_t;

  typedef struct packed {
    logic [SX_DW-1:0]         data;
    logic [SX_FN_W-1:0]       fn;
    logic [SX_QID_W-1:0]      sqid;
    logic [SX_TAG_W-1:0]      tag;
    logic [SX_SLOT_W-1:0]     slot;
    logic [SX_SQE_BEAT_W-1:0] beat;    // beat within the entry
    logic                     error;   // host error on the fetch
  } sx_sqe_beat_t;

  typedef struct packed {
    logic [SX_FN_W-1:0]   fn;
    logic [SX_QID_W-1:0]  sqid;
    logic [SX_QIDX_W-1:0] head;
  } sx_sq_head_t;

  // COMMAND TABLE
  typedef enum logic [2:0] {
    SX_OP_FLUSH = 3'd0,
    SX_OP_WRITE = 3'd1,
    SX_OP_READ  = 3'd2,
    SX_OP_WZ    = 3'd3,
    SX_OP_DSM   = 3'd4,
    SX_OP_ADMIN = 3'd5
  } sx_opclass_e;

  // PRP: {PRP2[51:2], PRP1[51:2]}. SGL: {type[7:0], length[31:0], 8'b0, address[51:0]}.
  localparam int unsigned SX_DPTR_W = 2 * (SX_HADDR_W - 2);

  typedef struct packed {
    logic [15:0]          cid;
    logic [SX_FN_W-1:0]   fn;
    logic [SX_QID_W-1:0]  sqid;
    sx_opclass_e          opclass;
    logic [1:0]           psdt;
    logic [2:0]           attr;
    logic [SX_NS_W-1:0]   ns;
    logic [SX_LBA_W-1:0]  slba;
    logic [15:0]          nlb;
    logic [SX_DPTR_W-1:0] dptr;
  } sx_cmd_entry_t;

  // COMPLETION
  typedef struct packed {
    logic [SX_SLOT_W-1:0] slot;
    logic [15:0]          cid;
    logic [SX_FN_W-1:0]   fn;
    logic [SX_QID_W-1:0]  sqid;
    logic [SX_QID_W-1:0]  cqid;
  } sx_slot_info_t;  // written once the entry is parsed

  typedef struct packed {
    logic [SX_SLOT_W-1:0] slot;
    sx_status_t           status;
    logic [31:0]          dw0;
  } sx_slot_done_t;  // slot ready for its CQE

  typedef enum logic [1:0] {
    SX_SERR_NONE        = 2'd0,
    SX_SERR_DATA        = 2'd1,   // Data Transfer Error
    SX_SERR_PRP_OFFSET  = 2'd2,   // PRP Offset Invalid
    SX_SERR_CODE        = 2'd3    // generic status code in the report
  } sx_slot_err_e;

  typedef struct packed {
    logic [SX_SLOT_W-1:0] slot;
    sx_slot_err_e         kind;
    logic [7:0]           sc;     // generic status code for SX_SERR_CODE
  } sx_slot_err_t;  // sticky transfer fault, wins over the FTL status

  typedef struct packed {
    logic [SX_FN_W-1:0]   fn;
    logic [SX_QID_W-1:0]  cqid;
    logic [SX_QIDX_W:0]   count;   // entries freed by a head doorbell
  } sx_credit_t;

  typedef struct packed {
    logic [SX_FN_W-1:0]  fn;
    logic [SX_QID_W-1:0] cqid;
    logic [SX_VEC_W-1:0] vector;   // global
    logic                ien;
  } sx_cqe_posted_t;

  typedef struct packed {
    logic [SX_FN_W-1:0] fn;        // function of the vector
    logic [63:0]        addr;
    logic [31:0]        data;
  } sx_msix_msg_t;

  // PRP AND SGL SEGMENTS
  typedef struct packed {
    logic [3:0]           xid;      // requester context
    logic [SX_SLOT_W-1:0] slot;
    logic [SX_XOFF_W-1:0] offset;
    logic [SX_XLEN_W-1:0] length;
    logic [SX_XLEN_W-1:0] total;    // admin slots only
  } sx_seg_req_t;

  typedef struct packed {
    logic [3:0]            xid;
    logic [SX_FN_W-1:0]    fn;      // function of the command, the PF for HMB
    logic [SX_HADDR_W-1:0] addr;
    logic [12:0]           length;  // 1 to 4096, never crosses a 4 KiB page
    logic                  last;    // last segment of the request
    logic                  bucket;  // SGL bit bucket, no data moved
    logic                  aborted; // slot of a drained or deleted SQ, no data moved
    sx_slot_err_e          error;
    logic [7:0]            sc;
  } sx_seg_t;

  // MAILBOX
  typedef struct packed {
    logic [SX_SLOT_W-1:0] slot;
    sx_status_t           status;
    logic [31:0]          dw0;
  } sx_mbx_answer_t;

  // DATA PIECES BETWEEN SX_DMA AND SX_BUF
  localparam int unsigned SX_PIECE_LEN_W = 10;  // 1 to 512 bytes

  typedef struct packed {
    logic [SX_FN_W-1:0]        fn;
    logic [SX_ROB_W-1:0]       rob;        // reorder slot, also the read ID
    logic [SX_SRAM_ADDR_W-1:0] sram_addr;
    logic [5:0]                host_lane;  // host address bits 5:0
    logic [SX_PIECE_LEN_W-1:0] length;
  } sx_wpiece_t;  // host memory to data SRAM

  typedef struct packed {
    logic [SX_ROB_W-1:0] rob;
    logic                error;   // RRESP or SRAM BRESP error
  } sx_wpiece_done_t;

  typedef struct packed {
    logic [SX_FN_W-1:0]        fn;
    logic [SX_SRAM_ADDR_W-1:0] sram_addr;
    logic [SX_HOST_ADDR_W-1:0] host_addr;
    logic [SX_PIECE_LEN_W-1:0] length;
  } sx_rpiece_t;  // data SRAM to host memory, one host write burst

  // HELPERS
  function automatic int unsigned sx_pcie_size(logic [2:0] code);
    return 128 << code;
  endfunction

  // A table of 128 to 1,023 bits is grown to 32 entries and 1,024 bits, the
  // size from which the RAM wrappers place a macro. One fakeregfile_32x46
  // costs less than the flops and their read mux.
  function automatic int unsigned sx_ram_depth(input int unsigned width, input int unsigned depth);
    if (width * depth >= 128 && width * depth < 1024 && depth < 32) begin
      return 32;
    end
    return depth;
  endfunction

  function automatic int unsigned sx_ram_width(input int unsigned width, input int unsigned depth);
    if (width * depth >= 128 && width * depth < 1024) begin
      return (width * sx_ram_depth(width, depth) >= 1024) ? width : 1024 / sx_ram_depth(width, depth);
    end
    return width;
  endfunction

  // Out-of-range queue numbers read entry 0 and are rejected separately
  function automatic logic [SX_QID_W-1:0] sx_qid_clamp(input logic [SX_QID_W-1:0] qid);
    return (32'(qid) < SX_QUEUES) ? qid : '0;
  endfunction

  // One-hot queue select, built from two partial decodes so the many
  // per-queue enables share their gates
  localparam int unsigned SX_QID_LOW_W = SX_QID_W / 2;
  localparam int unsigned SX_QID_HIGH_W = SX_QID_W - SX_QID_LOW_W;

  function automatic logic [SX_QUEUES-1:0] sx_qid_decode(input logic [SX_QID_W-1:0] qid,
                                                         input logic enable);
    logic [2**SX_QID_LOW_W-1:0] low;
    logic [2**SX_QID_HIGH_W-1:0] high;
    logic [SX_QUEUES-1:0] result;
    for (int i = 0; i < 2 ** SX_QID_LOW_W; i++) begin
      low[i] = (qid[SX_QID_LOW_W-1:0] == SX_QID_LOW_W'(i));
    end
    for (int i = 0; i < 2 ** SX_QID_HIGH_W; i++) begin
      high[i] = enable && (qid[SX_QID_W-1:SX_QID_LOW_W] == SX_QID_HIGH_W'(i));
    end
    for (int q = 0; q < int'(SX_QUEUES); q++) begin
      result[q] = high[q>>SX_QID_LOW_W] && low[q%(2**SX_QID_LOW_W)];
    end
    return result;
  endfunction

  // HMB SEGMENT REQUESTS, SX_DMA TO SX_HMB
  localparam logic [SX_HOST_ID_W-1:0] SX_ID_HMB_LAST = 6'd53;

  typedef struct packed {
    logic [3:0]           xid;
    logic [7:0]           index;    // descriptor, transfer offset bits 39:32
    logic [31:0]          offset;   // byte offset in the descriptor's buffer
    logic [SX_XLEN_W-1:0] length;
  } sx_hmb_req_t;

  // HMB faults travel as segments with error set. sc gives the event
  // information: 1 disabled, 2 index past the count, 3 past the buffer end,
  // 4 host error on the descriptor read (error SX_SERR_DATA).
  localparam logic [7:0] SX_HMB_DISABLED = 8'd1;
  localparam logic [7:0] SX_HMB_INDEX = 8'd2;
  localparam logic [7:0] SX_HMB_BOUNDS = 8'd3;
  localparam logic [7:0] SX_HMB_READ = 8'd4;

endpackage
