// Small build harness with a short suspect window
`include "kls_types.svh"
`include "kls_tb_slice.svh"

module kls_tb_small_window;

  import kls_llc_small_pkg::*;

  // Shorten the suspect table's tick to 2^8 cycles
  // Its window of 16 ticks then passes in 4,096 cycles instead of 2^20. Every other field is the
  // small build's, so the channel types of its package still fit.
  function automatic kls_pkg::kls_cfg_t window_cfg();
    kls_pkg::kls_cfg_t cfg;
    cfg = kls_llc_small_pkg::Cfg;
    cfg.suspect_tick_shift = 8;
    return cfg;
  endfunction

  localparam kls_pkg::kls_cfg_t BuildCfg = window_cfg();

  `define KLS_TB_DUT \
  kls_llc #( \
      .Cfg         (BuildCfg), \
      .core_req_t  (core_req_t), \
      .core_wdata_t(core_wdata_t), \
      .core_rsp_t  (core_rsp_t), \
      .core_data_t (core_data_t), \
      .snp_req_t   (snp_req_t), \
      .snp_ack_t   (snp_ack_t), \
      .io_req_t    (io_req_t), \
      .io_wdata_t  (io_wdata_t), \
      .io_rsp_t    (io_rsp_t), \
      .axi_aw_t    (axi_aw_t), \
      .axi_w_t     (axi_w_t), \
      .axi_b_t     (axi_b_t), \
      .axi_ar_t    (axi_ar_t), \
      .axi_r_t     (axi_r_t), \
      .event_t     (event_t), \
      .part_cfg_t  (part_cfg_t), \
      .admit_t     (admit_t) \
  )
  `define KLS_TB_SLICES `KLS_TB_SLICE(0) `KLS_TB_SLICE(1)
  `include "kls_tb_top.svh"

  // Give the tick to the tests
  logic [7:0] suspect_tick_shift;
  assign suspect_tick_shift = 8'(BuildCfg.suspect_tick_shift);

endmodule
