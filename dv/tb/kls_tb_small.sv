// Small build test harness
`include "kls_types.svh"
`include "kls_tb_slice.svh"

module kls_tb_small;

  import kls_llc_small_pkg::*;

  localparam kls_pkg::kls_cfg_t BuildCfg = kls_llc_small_pkg::Cfg;

  `define KLS_TB_DUT kls_llc_small
  `define KLS_TB_SLICES `KLS_TB_SLICE(0) `KLS_TB_SLICE(1)
  `include "kls_tb_top.svh"

endmodule
