// Cache type definitions
`ifndef KLS_TYPES_SVH
`define KLS_TYPES_SVH

// Channel payloads of one slice, defined by the build tops and the testbench harness.
`define KLS_CHANNEL_TYPES(cfg) \
  typedef struct packed { \
    logic [cfg.txn_id_width-1:0] txn_id; \
    logic [kls_pkg::part_width(cfg)-1:0] part; \
    logic [kls_pkg::core_width(cfg)-1:0] core; \
    logic [cfg.addr_width-1:0] addr; \
    kls_pkg::core_op_e opcode; \
  } core_req_t; \
  typedef struct packed { \
    logic [kls_pkg::BeatsPerLine-1:0] poison; \
    logic [kls_pkg::LineWidth-1:0] data; \
    logic [kls_pkg::tracker_width(cfg)-1:0] tracker; \
  } core_wdata_t; \
  typedef struct packed { \
    logic [kls_pkg::tracker_width(cfg)-1:0] tracker; \
    logic [cfg.txn_id_width-1:0] txn_id; \
    logic [kls_pkg::core_width(cfg)-1:0] core; \
    kls_pkg::core_rsp_e rsp; \
  } core_rsp_t; \
  typedef struct packed { \
    logic [kls_pkg::BeatsPerLine-1:0] poison; \
    logic [kls_pkg::LineWidth-1:0] data; \
    logic [kls_pkg::tracker_width(cfg)-1:0] tracker; \
    logic [cfg.txn_id_width-1:0] txn_id; \
    logic [kls_pkg::core_width(cfg)-1:0] core; \
    logic no_alloc; \
    kls_pkg::core_data_e resp; \
  } core_data_t; \
  typedef struct packed { \
    logic [kls_pkg::tracker_width(cfg)-1:0] snoop_id; \
    logic [cfg.cores-1:0] targets; \
    logic [cfg.addr_width-1:0] addr; \
    kls_pkg::snp_op_e opcode; \
  } snp_req_t; \
  typedef struct packed { \
    logic [kls_pkg::BeatsPerLine-1:0] poison; \
    logic [kls_pkg::LineWidth-1:0] data; \
    logic [kls_pkg::tracker_width(cfg)-1:0] id; \
    logic [kls_pkg::core_width(cfg)-1:0] core; \
    kls_pkg::ack_e ack; \
  } snp_ack_t; \
  typedef struct packed { \
    logic [cfg.txn_id_width-1:0] txn_id; \
    logic [kls_pkg::core_width(cfg)-1:0] target_core; \
    logic target_core_valid; \
    logic [kls_pkg::part_width(cfg)-1:0] target_part; \
    logic [kls_pkg::part_width(cfg)-1:0] source_part; \
    logic [cfg.addr_width-1:0] addr; \
    kls_pkg::io_op_e opcode; \
  } io_req_t; \
  typedef struct packed { \
    logic last; \
    logic poison; \
    logic [kls_pkg::BeatWidth-1:0] data; \
    logic [1:0] beat; \
    logic [kls_pkg::tracker_width(cfg)-1:0] tracker; \
  } io_wdata_t; \
  typedef struct packed { \
    logic last; \
    logic poison; \
    logic [kls_pkg::BeatWidth-1:0] data; \
    logic [1:0] beat; \
    logic [kls_pkg::tracker_width(cfg)-1:0] tracker; \
    logic [cfg.txn_id_width-1:0] txn_id; \
    kls_pkg::io_rsp_e rsp; \
  } io_rsp_t; \
  typedef struct packed { \
    logic [kls_pkg::AxiIdWidth-1:0] id; \
    logic [cfg.addr_width-1:0] addr; \
    logic [7:0] len; \
    logic [2:0] size; \
    logic [1:0] burst; \
  } axi_aw_t; \
  typedef struct packed { \
    logic [kls_pkg::BeatWidth-1:0] data; \
    logic [kls_pkg::BeatWidth/8-1:0] strb; \
    logic last; \
    logic user; \
  } axi_w_t; \
  typedef struct packed { \
    logic [kls_pkg::AxiIdWidth-1:0] id; \
    logic [1:0] resp; \
  } axi_b_t; \
  typedef struct packed { \
    logic [kls_pkg::AxiIdWidth-1:0] id; \
    logic [cfg.addr_width-1:0] addr; \
    logic [7:0] len; \
    logic [2:0] size; \
    logic [1:0] burst; \
  } axi_ar_t; \
  typedef struct packed { \
    logic [kls_pkg::AxiIdWidth-1:0] id; \
    logic [kls_pkg::BeatWidth-1:0] data; \
    logic [1:0] resp; \
    logic last; \
  } axi_r_t; \
  typedef struct packed { \
    kls_pkg::err_e err; \
    logic [kls_pkg::set_width(cfg)-1:0] err_set; \
    logic [kls_pkg::way_width(cfg)-1:0] err_way; \
    kls_pkg::event_e kind; \
    logic hit; \
    logic alloc; \
    kls_pkg::req_op_e opcode; \
    logic [kls_pkg::part_width(cfg)-1:0] req_part; \
    logic [kls_pkg::tracker_width(cfg)-1:0] tracker; \
    logic [kls_pkg::set_width(cfg)-1:0] set; \
    logic [kls_pkg::way_width(cfg)-1:0] way; \
    logic line_valid; \
    logic [kls_pkg::line_addr_width(cfg)-1:0] line_addr; \
    logic [kls_pkg::part_width(cfg)-1:0] line_part; \
    logic line_dirty; \
    logic line_stash; \
    kls_pkg::dir_mode_e dir_mode; \
    logic [kls_pkg::dir_payload_width(cfg)-1:0] dir; \
  } event_t;

// Slice-internal types, declared inside every slice unit.
`define KLS_SLICE_TYPES(cfg) \
  typedef logic [kls_pkg::line_addr_width(cfg)-1:0] line_addr_t; \
  typedef logic [kls_pkg::set_width(cfg)-1:0] set_t; \
  typedef logic [kls_pkg::way_width(cfg)-1:0] way_t; \
  typedef logic [cfg.ways-1:0] way_mask_t; \
  typedef logic [kls_pkg::tag_width(cfg)-1:0] tag_t; \
  typedef logic [kls_pkg::core_width(cfg)-1:0] core_t; \
  typedef logic [cfg.cores-1:0] core_vec_t; \
  typedef logic [kls_pkg::cluster_count(cfg)-1:0] cluster_vec_t; \
  typedef logic [kls_pkg::part_width(cfg)-1:0] part_t; \
  typedef logic [cfg.partitions-1:0] part_vec_t; \
  typedef logic [kls_pkg::tracker_width(cfg)-1:0] trk_t; \
  typedef logic [cfg.trackers-1:0] trk_vec_t; \
  typedef logic [kls_pkg::pool_index_width(cfg)-1:0] pool_idx_t; \
  typedef logic [kls_pkg::dir_payload_width(cfg)-1:0] dir_payload_t; \
  typedef logic [kls_pkg::clog2_min1(cfg.wb_entries)-1:0] wb_idx_t; \
  typedef logic [kls_pkg::clog2_min1(cfg.pending_writes)-1:0] pw_idx_t; \
  typedef logic [cfg.pending_writes-1:0] pw_vec_t; \
  typedef logic [cfg.txn_id_width-1:0] txn_t; \
  typedef logic [kls_pkg::LineWidth-1:0] line_t; \
  typedef logic [kls_pkg::BeatsPerLine-1:0] poison_t; \
  typedef logic [kls_pkg::BeatWidth-1:0] beat_t; \
  typedef struct packed { \
    logic valid; \
    logic dirty; \
    logic stash; \
    poison_t poison; \
    part_t part; \
    tag_t tag; \
    kls_pkg::dir_mode_e dir_mode; \
    dir_payload_t dir; \
  } tag_entry_t;

// Slice structs on unit ports, declared once per build and passed down as type parameters.
`define KLS_PORT_TYPES(cfg) \
  typedef struct packed { \
    logic [kls_pkg::tracker_width(cfg)-1:0] tracker; \
    kls_pkg::req_op_e op; \
    logic [kls_pkg::line_addr_width(cfg)-1:0] addr; \
    logic [kls_pkg::core_width(cfg)-1:0] core; \
    logic [kls_pkg::part_width(cfg)-1:0] part; \
    logic [kls_pkg::part_width(cfg)-1:0] target_part; \
    logic target_core_valid; \
    logic [kls_pkg::core_width(cfg)-1:0] target_core; \
    logic [cfg.txn_id_width-1:0] txn_id; \
    logic pool_credit; \
  } admit_t; \
  typedef struct packed { \
    logic [cfg.ways-1:0] way_mask; \
    logic [15:0] min_lines; \
    logic [15:0] max_lines; \
    logic [5:0] reserved_trackers; \
    logic [5:0] max_trackers; \
    logic [6:0] reserved_entries; \
    logic [6:0] max_entries; \
    logic [3:0] weight; \
    logic [10:0] pool_quota; \
    logic [4:0] stash_quota; \
    logic [cfg.partitions-1:0] stash_permit; \
  } part_cfg_t;

`endif
