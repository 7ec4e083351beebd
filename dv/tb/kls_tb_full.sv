// Full build test harness
`include "kls_types.svh"
`include "kls_tb_slice.svh"

module kls_tb_full;

  import kls_llc_full_pkg::*;

  localparam kls_pkg::kls_cfg_t BuildCfg = kls_llc_full_pkg::Cfg;

  `define KLS_TB_DUT kls_llc_full
  `define KLS_TB_SLICES \
  `KLS_TB_SLICE(0) `KLS_TB_SLICE(1) `KLS_TB_SLICE(2) `KLS_TB_SLICE(3) \
  `KLS_TB_SLICE(4) `KLS_TB_SLICE(5) `KLS_TB_SLICE(6) `KLS_TB_SLICE(7)
  `include "kls_tb_top.svh"

endmodule
