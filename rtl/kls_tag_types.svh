// Tag pipeline stage types
`ifndef KLS_TAG_TYPES_SVH
`define KLS_TAG_TYPES_SVH

// Needs the slice and core types of the same configuration in scope.
`define KLS_TAG_STAGE_TYPES(cfg) \
  typedef struct packed { \
    logic valid; \
    trk_t tracker; \
    set_t set; \
    logic hold; \
    way_t way; \
    logic victim; \
    line_addr_t victim_addr; \
    logic stash; \
    part_t part; \
  } hold_t; \
  typedef struct packed { \
    logic valid; \
    logic init; \
    issue_t op; \
    set_t set; \
    trk_vec_t victim_match; \
    logic later_victim; \
    trk_t later_owner; \
    way_mask_t held; \
    part_t alloc_part; \
    logic stash_permit; \
    logic stash_room; \
    way_mask_t place_ways; \
    logic wb_hit; \
    logic forward; \
    wb_idx_t wb_idx; \
    logic forward_busy; \
    pw_vec_t pending; \
    logic wb_freed; \
    set_row_t row; \
    way_mask_t hits; \
    logic same_set_ahead; \
    way_mask_t hits_ahead; \
    way_mask_t way_select; \
    way_mask_t corrected; \
    logic map_corrected; \
    logic credit; \
    logic pool_known; \
    logic pool_from_ram; \
    core_vec_t pool_vector; \
  } s3_t; \
  typedef struct packed { \
    logic valid; \
    logic init; \
    logic commit; \
    issue_t op; \
    set_t set; \
    logic write; \
    way_mask_t tag_we; \
    logic repl_we; \
    logic map_we; \
    set_row_t row; \
    logic da_req; \
    logic da_we; \
    way_t da_way; \
    logic mem_read; \
    logic forward; \
    wb_idx_t forward_idx; \
    logic snoop; \
    kls_pkg::snp_op_e snoop_op; \
    line_addr_t snoop_addr; \
    core_vec_t snoop_targets; \
    logic snoop_owner; \
    logic snoop_to_wb; \
    wb_idx_t snoop_wb_idx; \
    report_t report; \
    logic data_rsp; \
    kls_pkg::core_data_e data_type; \
    logic from_buffer; \
    poison_t entry_poison; \
    logic comp_rsp; \
    kls_pkg::core_rsp_e comp_type; \
    logic victim_wb; \
    wb_idx_t victim_wb_idx; \
    poison_t victim_poison; \
    hold_t hold; \
    logic event_valid; \
    logic event_written; \
    logic event_hit; \
    logic event_alloc; \
    logic event_deleted; \
    logic io_fill; \
    way_t event_way; \
    logic event_no_alloc; \
    part_t event_part; \
    logic tag_error; \
    kls_pkg::err_e tag_error_code; \
    way_t tag_error_way; \
    logic pool_write; \
    pool_idx_t pool_write_index; \
    core_vec_t pool_write_vector; \
    logic pool_free; \
    pool_idx_t pool_free_index; \
    part_t pool_free_part; \
    logic victim_pool; \
    pool_idx_t victim_pool_index; \
    logic credit_clear; \
    logic credit_return; \
    logic pool_error; \
    kls_pkg::err_e pool_error_code; \
    way_t pool_error_way; \
    logic maint; \
    logic maint_held; \
    logic maint_deleted; \
    logic scrub; \
    logic evict; \
    tag_t event_old_tag; \
    way_mask_t evict_ways; \
  } s4_t;

`endif
