// Small build types
`include "kls_types.svh"

package kls_llc_small_pkg;
  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;
  `KLS_CHANNEL_TYPES(Cfg)
  `KLS_PORT_TYPES(Cfg)
endpackage
