// Last-level cache top
module kls_llc #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type core_req_t = logic,
    parameter type core_wdata_t = logic,
    parameter type core_rsp_t = logic,
    parameter type core_data_t = logic,
    parameter type snp_req_t = logic,
    parameter type snp_ack_t = logic,
    parameter type io_req_t = logic,
    parameter type io_wdata_t = logic,
    parameter type io_rsp_t = logic,
    parameter type axi_aw_t = logic,
    parameter type axi_w_t = logic,
    parameter type axi_b_t = logic,
    parameter type axi_ar_t = logic,
    parameter type axi_r_t = logic,
    parameter type event_t = logic,
    parameter type part_cfg_t = logic,
    parameter type admit_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Core requests
    input  logic        [Cfg.slices-1:0]                     core_req_valid_i,
    input  core_req_t   [Cfg.slices-1:0]                     core_req_i,
    output logic        [Cfg.slices-1:0][Cfg.partitions-1:0] core_req_ready_o,
    input  logic        [Cfg.slices-1:0]                     core_wdata_valid_i,
    input  core_wdata_t [Cfg.slices-1:0]                     core_wdata_i,
    output logic        [Cfg.slices-1:0]                     core_wdata_ready_o,
    output logic        [Cfg.slices-1:0]                     core_rsp_valid_o,
    output core_rsp_t   [Cfg.slices-1:0]                     core_rsp_o,
    input  logic        [Cfg.slices-1:0]                     core_rsp_ready_i,
    output logic        [Cfg.slices-1:0]                     core_data_valid_o,
    output core_data_t  [Cfg.slices-1:0]                     core_data_o,
    input  logic        [Cfg.slices-1:0]                     core_data_ready_i,

    // Snoops
    output logic     [Cfg.slices-1:0] snp_valid_o,
    output snp_req_t [Cfg.slices-1:0] snp_o,
    input  logic     [Cfg.slices-1:0] snp_ready_i,
    input  logic     [Cfg.slices-1:0] snp_ack_valid_i,
    input  snp_ack_t [Cfg.slices-1:0] snp_ack_i,

    // I/O requests
    input  logic      [Cfg.slices-1:0]                     io_req_valid_i,
    input  io_req_t   [Cfg.slices-1:0]                     io_req_i,
    output logic      [Cfg.slices-1:0][Cfg.partitions-1:0] io_req_ready_o,
    input  logic      [Cfg.slices-1:0]                     io_wdata_valid_i,
    input  io_wdata_t [Cfg.slices-1:0]                     io_wdata_i,
    output logic      [Cfg.slices-1:0]                     io_wdata_ready_o,
    output logic      [Cfg.slices-1:0]                     io_rsp_valid_o,
    output io_rsp_t   [Cfg.slices-1:0]                     io_rsp_o,
    input  logic      [Cfg.slices-1:0]                     io_rsp_ready_i,

    // Memory
    output logic    [Cfg.slices-1:0] axi_aw_valid_o,
    output axi_aw_t [Cfg.slices-1:0] axi_aw_o,
    input  logic    [Cfg.slices-1:0] axi_aw_ready_i,
    output logic    [Cfg.slices-1:0] axi_w_valid_o,
    output axi_w_t  [Cfg.slices-1:0] axi_w_o,
    input  logic    [Cfg.slices-1:0] axi_w_ready_i,
    input  logic    [Cfg.slices-1:0] axi_b_valid_i,
    input  axi_b_t  [Cfg.slices-1:0] axi_b_i,
    output logic    [Cfg.slices-1:0] axi_b_ready_o,
    output logic    [Cfg.slices-1:0] axi_ar_valid_o,
    output axi_ar_t [Cfg.slices-1:0] axi_ar_o,
    input  logic    [Cfg.slices-1:0] axi_ar_ready_i,
    input  logic    [Cfg.slices-1:0] axi_r_valid_i,
    input  axi_r_t  [Cfg.slices-1:0] axi_r_i,
    output logic    [Cfg.slices-1:0] axi_r_ready_o,

    // Events
    output logic   [Cfg.slices-1:0] event_valid_o,
    output event_t [Cfg.slices-1:0] event_o,

    // Registers
    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [15:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    input  logic [ 3:0] apb_pstrb_i,
    input  logic [ 2:0] apb_pprot_i,
    output logic        apb_pready_o,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pslverr_o,
    output logic        irq_o
);

  localparam int unsigned Slices = Cfg.slices;

  logic rst_sync_n;
  logic enable;
  part_cfg_t part_cfg[Cfg.partitions];
  logic [Slices-1:0] init_done;
  logic [Slices-1:0][Cfg.partitions-1:0][15:0] occupancy;
  logic [Slices-1:0][Cfg.partitions-1:0][10:0] pool_used;
  logic [Slices-1:0] maint_valid;
  kls_pkg::maint_cmd_t maint_cmd;
  logic [Slices-1:0] maint_ready;
  logic [Slices-1:0] maint_rsp_valid;
  logic [Slices-1:0][63:0] maint_rsp_data;
  logic [3:0] suspect_index;
  logic [Slices-1:0][31:0] suspect_entry;
  logic [Slices-1:0][15:0] suspect_drops;
  logic [Slices-1:0][kls_pkg::ErrDropWidth-1:0] error_dropped;

  // Synchronize reset release
  kls_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // Registers
  kls_regs #(
      .Cfg       (Cfg),
      .event_t   (event_t),
      .part_cfg_t(part_cfg_t)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .apb_psel_i       (apb_psel_i),
      .apb_penable_i    (apb_penable_i),
      .apb_pwrite_i     (apb_pwrite_i),
      .apb_paddr_i      (apb_paddr_i),
      .apb_pwdata_i     (apb_pwdata_i),
      .apb_pstrb_i      (apb_pstrb_i),
      .apb_pprot_i      (apb_pprot_i),
      .apb_pready_o     (apb_pready_o),
      .apb_prdata_o     (apb_prdata_o),
      .apb_pslverr_o    (apb_pslverr_o),
      .irq_o            (irq_o),
      .enable_o         (enable),
      .part_cfg_o       (part_cfg),
      .init_done_i      (init_done),
      .occupancy_i      (occupancy),
      .pool_used_i      (pool_used),
      .event_valid_i    (event_valid_o),
      .event_i          (event_o),
      .error_dropped_i  (error_dropped),
      .maint_valid_o    (maint_valid),
      .maint_cmd_o      (maint_cmd),
      .maint_ready_i    (maint_ready),
      .maint_rsp_valid_i(maint_rsp_valid),
      .maint_rsp_data_i (maint_rsp_data),
      .suspect_index_o  (suspect_index),
      .suspect_entry_i  (suspect_entry),
      .suspect_drops_i  (suspect_drops)
  );

  // Slices
  for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
    kls_slice #(
        .Cfg         (Cfg),
        .core_req_t  (core_req_t),
        .core_wdata_t(core_wdata_t),
        .core_rsp_t  (core_rsp_t),
        .core_data_t (core_data_t),
        .snp_req_t   (snp_req_t),
        .snp_ack_t   (snp_ack_t),
        .io_req_t    (io_req_t),
        .io_wdata_t  (io_wdata_t),
        .io_rsp_t    (io_rsp_t),
        .axi_aw_t    (axi_aw_t),
        .axi_w_t     (axi_w_t),
        .axi_b_t     (axi_b_t),
        .axi_ar_t    (axi_ar_t),
        .axi_r_t     (axi_r_t),
        .event_t     (event_t),
        .part_cfg_t  (part_cfg_t),
        .admit_t     (admit_t)
    ) u_slice (
        .clk_i             (clk_i),
        .rst_ni            (rst_sync_n),
        .enable_i          (enable),
        .part_cfg_i        (part_cfg),
        .init_done_o       (init_done[slice]),
        .occupancy_o       (occupancy[slice]),
        .pool_used_o       (pool_used[slice]),
        .maint_valid_i     (maint_valid[slice]),
        .maint_cmd_i       (maint_cmd),
        .maint_ready_o     (maint_ready[slice]),
        .maint_rsp_valid_o (maint_rsp_valid[slice]),
        .maint_rsp_data_o  (maint_rsp_data[slice]),
        .suspect_index_i   (suspect_index),
        .suspect_entry_o   (suspect_entry[slice]),
        .suspect_drops_o   (suspect_drops[slice]),
        .core_req_valid_i  (core_req_valid_i[slice]),
        .core_req_i        (core_req_i[slice]),
        .core_req_ready_o  (core_req_ready_o[slice]),
        .core_wdata_valid_i(core_wdata_valid_i[slice]),
        .core_wdata_i      (core_wdata_i[slice]),
        .core_wdata_ready_o(core_wdata_ready_o[slice]),
        .core_rsp_valid_o  (core_rsp_valid_o[slice]),
        .core_rsp_o        (core_rsp_o[slice]),
        .core_rsp_ready_i  (core_rsp_ready_i[slice]),
        .core_data_valid_o (core_data_valid_o[slice]),
        .core_data_o       (core_data_o[slice]),
        .core_data_ready_i (core_data_ready_i[slice]),
        .snp_valid_o       (snp_valid_o[slice]),
        .snp_o             (snp_o[slice]),
        .snp_ready_i       (snp_ready_i[slice]),
        .snp_ack_valid_i   (snp_ack_valid_i[slice]),
        .snp_ack_i         (snp_ack_i[slice]),
        .io_req_valid_i    (io_req_valid_i[slice]),
        .io_req_i          (io_req_i[slice]),
        .io_req_ready_o    (io_req_ready_o[slice]),
        .io_wdata_valid_i  (io_wdata_valid_i[slice]),
        .io_wdata_i        (io_wdata_i[slice]),
        .io_wdata_ready_o  (io_wdata_ready_o[slice]),
        .io_rsp_valid_o    (io_rsp_valid_o[slice]),
        .io_rsp_o          (io_rsp_o[slice]),
        .io_rsp_ready_i    (io_rsp_ready_i[slice]),
        .axi_aw_valid_o    (axi_aw_valid_o[slice]),
        .axi_aw_o          (axi_aw_o[slice]),
        .axi_aw_ready_i    (axi_aw_ready_i[slice]),
        .axi_w_valid_o     (axi_w_valid_o[slice]),
        .axi_w_o           (axi_w_o[slice]),
        .axi_w_ready_i     (axi_w_ready_i[slice]),
        .axi_b_valid_i     (axi_b_valid_i[slice]),
        .axi_b_i           (axi_b_i[slice]),
        .axi_b_ready_o     (axi_b_ready_o[slice]),
        .axi_ar_valid_o    (axi_ar_valid_o[slice]),
        .axi_ar_o          (axi_ar_o[slice]),
        .axi_ar_ready_i    (axi_ar_ready_i[slice]),
        .axi_r_valid_i     (axi_r_valid_i[slice]),
        .axi_r_i           (axi_r_i[slice]),
        .axi_r_ready_o     (axi_r_ready_o[slice]),
        .event_valid_o     (event_valid_o[slice]),
        .event_o           (event_o[slice]),
        .error_dropped_o   (error_dropped[slice])
    );
  end

endmodule
