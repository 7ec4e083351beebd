// Reduced build types
`include "kls_types.svh"

package kls_llc_reduced_pkg;
  // Each size is the smallest that leaves every unit its own logic. Two slices and two clusters
  // keep the slice and cluster steering. The 16 buffer slots (trackers plus writeback entries) and
  // 64 data rows keep the data buffer and data array in macros, and the sets must cover the slots
  // because an error report gives the buffer slot in its set field.
  localparam kls_pkg::kls_cfg_t Cfg = '{
      slices: 2,
      ways: 4,
      sets: 16,
      cores: 8,
      cluster_cores: 4,
      partitions: 2,
      pool_entries: 2,
      trackers: 8,
      wb_entries: 8,
      wb_evict_reserved: 4,
      wb_delete_reserved: 1,
      pending_writes: 2,
      ingress_entries: 4,
      suspect_entries: 2,
      suspect_tick_shift: 16,
      addr_width: 48,
      txn_id_width: 8
  };
  `KLS_CHANNEL_TYPES(Cfg)
  `KLS_PORT_TYPES(Cfg)
endpackage
