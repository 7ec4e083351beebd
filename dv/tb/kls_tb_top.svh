// Build testbench body

// Include this inside a top's module, after it imports its build package and defines
// KLS_TB_DUT (the build top) and KLS_TB_SLICES (one KLS_TB_SLICE call a slice).

  localparam int unsigned Slices = BuildCfg.slices;
  localparam int unsigned Partitions = BuildCfg.partitions;
  localparam int unsigned Cores = BuildCfg.cores;
  localparam int unsigned AddrWidth = BuildCfg.addr_width;
  localparam int unsigned TxnWidth = BuildCfg.txn_id_width;
  localparam int unsigned PartWidth = kls_pkg::part_width(BuildCfg);
  localparam int unsigned CoreWidth = kls_pkg::core_width(BuildCfg);
  localparam int unsigned TrackerWidth = kls_pkg::tracker_width(BuildCfg);
  localparam int unsigned SetWidth = kls_pkg::set_width(BuildCfg);
  localparam int unsigned WayWidth = kls_pkg::way_width(BuildCfg);
  localparam int unsigned LineAddrWidth = kls_pkg::line_addr_width(BuildCfg);
  localparam int unsigned DirWidth = kls_pkg::dir_payload_width(BuildCfg);
  localparam int unsigned Beats = kls_pkg::BeatsPerLine;
  localparam int unsigned BeatWidth = kls_pkg::BeatWidth;
  localparam int unsigned LineWidth = kls_pkg::LineWidth;
  localparam int unsigned AxiIdWidth = kls_pkg::AxiIdWidth;

  // Clock and reset, driven by the testbench
  logic                                     clk;
  logic                                     rst_n;

  // Packed ports of the build top
  logic        [Slices-1:0]                 core_req_valid;
  core_req_t   [Slices-1:0]                 core_req;
  logic        [Slices-1:0][Partitions-1:0] core_req_ready;
  logic        [Slices-1:0]                 core_wdata_valid;
  core_wdata_t [Slices-1:0]                 core_wdata;
  logic        [Slices-1:0]                 core_wdata_ready;
  logic        [Slices-1:0]                 core_rsp_valid;
  core_rsp_t   [Slices-1:0]                 core_rsp;
  logic        [Slices-1:0]                 core_rsp_ready;
  logic        [Slices-1:0]                 core_data_valid;
  core_data_t  [Slices-1:0]                 core_data;
  logic        [Slices-1:0]                 core_data_ready;
  logic        [Slices-1:0]                 snp_valid;
  snp_req_t    [Slices-1:0]                 snp;
  logic        [Slices-1:0]                 snp_ready;
  logic        [Slices-1:0]                 snp_ack_valid;
  snp_ack_t    [Slices-1:0]                 snp_ack;
  logic        [Slices-1:0]                 io_req_valid;
  io_req_t     [Slices-1:0]                 io_req;
  logic        [Slices-1:0][Partitions-1:0] io_req_ready;
  logic        [Slices-1:0]                 io_wdata_valid;
  io_wdata_t   [Slices-1:0]                 io_wdata;
  logic        [Slices-1:0]                 io_wdata_ready;
  logic        [Slices-1:0]                 io_rsp_valid;
  io_rsp_t     [Slices-1:0]                 io_rsp;
  logic        [Slices-1:0]                 io_rsp_ready;
  logic        [Slices-1:0]                 axi_aw_valid;
  axi_aw_t     [Slices-1:0]                 axi_aw;
  logic        [Slices-1:0]                 axi_aw_ready;
  logic        [Slices-1:0]                 axi_w_valid;
  axi_w_t      [Slices-1:0]                 axi_w;
  logic        [Slices-1:0]                 axi_w_ready;
  logic        [Slices-1:0]                 axi_b_valid;
  axi_b_t      [Slices-1:0]                 axi_b;
  logic        [Slices-1:0]                 axi_b_ready;
  logic        [Slices-1:0]                 axi_ar_valid;
  axi_ar_t     [Slices-1:0]                 axi_ar;
  logic        [Slices-1:0]                 axi_ar_ready;
  logic        [Slices-1:0]                 axi_r_valid;
  axi_r_t      [Slices-1:0]                 axi_r;
  logic        [Slices-1:0]                 axi_r_ready;
  logic        [Slices-1:0]                 event_valid;
  event_t      [Slices-1:0]                 event_data;

  // Register port
  logic                                     apb_psel;
  logic                                     apb_penable;
  logic                                     apb_pwrite;
  logic        [      15:0]                 apb_paddr;
  logic        [      31:0]                 apb_pwdata;
  logic        [       3:0]                 apb_pstrb;
  logic        [       2:0]                 apb_pprot;
  logic                                     apb_pready;
  logic        [      31:0]                 apb_prdata;
  logic                                     apb_pslverr;
  logic                                     irq;

  // Flat signals per slice
  `KLS_TB_SLICES

  `KLS_TB_DUT u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .core_req_valid_i  (core_req_valid),
      .core_req_i        (core_req),
      .core_req_ready_o  (core_req_ready),
      .core_wdata_valid_i(core_wdata_valid),
      .core_wdata_i      (core_wdata),
      .core_wdata_ready_o(core_wdata_ready),
      .core_rsp_valid_o  (core_rsp_valid),
      .core_rsp_o        (core_rsp),
      .core_rsp_ready_i  (core_rsp_ready),
      .core_data_valid_o (core_data_valid),
      .core_data_o       (core_data),
      .core_data_ready_i (core_data_ready),
      .snp_valid_o       (snp_valid),
      .snp_o             (snp),
      .snp_ready_i       (snp_ready),
      .snp_ack_valid_i   (snp_ack_valid),
      .snp_ack_i         (snp_ack),
      .io_req_valid_i    (io_req_valid),
      .io_req_i          (io_req),
      .io_req_ready_o    (io_req_ready),
      .io_wdata_valid_i  (io_wdata_valid),
      .io_wdata_i        (io_wdata),
      .io_wdata_ready_o  (io_wdata_ready),
      .io_rsp_valid_o    (io_rsp_valid),
      .io_rsp_o          (io_rsp),
      .io_rsp_ready_i    (io_rsp_ready),
      .axi_aw_valid_o    (axi_aw_valid),
      .axi_aw_o          (axi_aw),
      .axi_aw_ready_i    (axi_aw_ready),
      .axi_w_valid_o     (axi_w_valid),
      .axi_w_o           (axi_w),
      .axi_w_ready_i     (axi_w_ready),
      .axi_b_valid_i     (axi_b_valid),
      .axi_b_i           (axi_b),
      .axi_b_ready_o     (axi_b_ready),
      .axi_ar_valid_o    (axi_ar_valid),
      .axi_ar_o          (axi_ar),
      .axi_ar_ready_i    (axi_ar_ready),
      .axi_r_valid_i     (axi_r_valid),
      .axi_r_i           (axi_r),
      .axi_r_ready_o     (axi_r_ready),
      .event_valid_o     (event_valid),
      .event_o           (event_data),
      .apb_psel_i        (apb_psel),
      .apb_penable_i     (apb_penable),
      .apb_pwrite_i      (apb_pwrite),
      .apb_paddr_i       (apb_paddr),
      .apb_pwdata_i      (apb_pwdata),
      .apb_pstrb_i       (apb_pstrb),
      .apb_pprot_i       (apb_pprot),
      .apb_pready_o      (apb_pready),
      .apb_prdata_o      (apb_prdata),
      .apb_pslverr_o     (apb_pslverr),
      .irq_o             (irq)
  );

`undef KLS_TB_DUT
`undef KLS_TB_SLICES
