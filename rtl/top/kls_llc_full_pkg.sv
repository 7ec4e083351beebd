// Full build types
`include "kls_types.svh"

package kls_llc_full_pkg;
  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgFull;
  `KLS_CHANNEL_TYPES(Cfg)
  `KLS_PORT_TYPES(Cfg)
endpackage
