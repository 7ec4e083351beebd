// Slice core internal types
`ifndef KLS_CORE_TYPES_SVH
`define KLS_CORE_TYPES_SVH

// Needs the slice types of the same configuration in scope.
`define KLS_CORE_TYPES(cfg) \
  typedef logic [cfg.partitions*(cfg.ways-1)-1:0] repl_row_t; \
  typedef struct packed { \
    tag_entry_t [cfg.ways-1:0] tags; \
    way_mask_t fatal; \
    repl_row_t repl; \
    way_mask_t deleted; \
    logic map_fatal; \
  } set_row_t; \
  typedef struct packed { \
    logic dirty; \
    logic stash; \
    poison_t poison; \
    part_t part; \
    kls_pkg::dir_mode_e dir_mode; \
    dir_payload_t dir; \
  } line_state_t; \
  typedef struct packed { \
    trk_t tracker; \
    kls_pkg::pass_e pass; \
    kls_pkg::req_op_e op; \
    line_addr_t addr; \
    core_t core; \
    part_t part; \
    part_t target_part; \
    txn_t txn; \
    kls_pkg::maint_op_e maint_op; \
    logic background_evict; \
    way_t way; \
    logic hit; \
    logic ack_data; \
    logic first; \
    logic hint; \
    logic isolated; \
    logic discard; \
    poison_t scrub_poison; \
    line_state_t line_state; \
  } issue_t; \
  typedef struct packed { \
    trk_t tracker; \
    kls_pkg::pass_e pass; \
    kls_core_pkg::outcome_e outcome; \
    kls_core_pkg::sleep_e sleep; \
    trk_t sleep_tracker; \
    pw_idx_t sleep_pending; \
    way_t way; \
    logic hit; \
    logic hold; \
    logic pull; \
    logic victim; \
    tag_t victim_tag; \
    logic victim_dirty; \
    logic victim_wb; \
    wb_idx_t victim_wb_idx; \
    logic snoop; \
    logic snoop_victim; \
    logic mem_read; \
    logic fill; \
    logic compack; \
    logic miss_send; \
    kls_pkg::core_data_e miss_resp; \
    logic no_alloc; \
    logic other_wb; \
    wb_idx_t other_wb_idx; \
    logic io_send; \
    logic io_comp; \
    logic io_redo; \
    logic io_stash; \
    line_state_t line_state; \
  } report_t;

`endif
