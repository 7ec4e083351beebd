// Tracker pulls, pulled write data and miss lines
`include "kls_types.svh"

module kls_tracker_send #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type core_wdata_t = logic,
    localparam int unsigned TrackerWidth = kls_pkg::tracker_width(Cfg),
    localparam int unsigned CoreWidth = kls_pkg::core_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Trackers with a pull to send, the oldest with a miss line, trackers awaiting data
    input logic                [Cfg.trackers-1:0]                       pull_open_i,
    input logic                [Cfg.trackers-1:0]                       miss_open_i,
    input logic                [Cfg.trackers-1:0]                       wdata_open_i,
    input logic                [Cfg.trackers-1:0][       CoreWidth-1:0] core_i,
    input logic                [Cfg.trackers-1:0][Cfg.txn_id_width-1:0] txn_i,
    input kls_pkg::core_data_e [Cfg.trackers-1:0]                       miss_resp_i,
    input logic                [Cfg.trackers-1:0]                       no_alloc_i,

    // Trackers served this cycle
    output logic [Cfg.trackers-1:0] pull_mask_o,
    output logic [Cfg.trackers-1:0] miss_mask_o,
    output logic [Cfg.trackers-1:0] wdata_mask_o,

    // Pulls
    output logic                        pull_valid_o,
    output logic [       CoreWidth-1:0] pull_core_o,
    output logic [Cfg.txn_id_width-1:0] pull_txn_o,
    output logic [    TrackerWidth-1:0] pull_trk_o,
    input  logic                        pull_ready_i,

    // Core write data into the line buffer
    input  logic                                      core_wdata_valid_i,
    input  core_wdata_t                               core_wdata_i,
    output logic                                      core_wdata_ready_o,
    output logic                                      lb_wdata_valid_o,
    output logic          [         TrackerWidth-1:0] lb_wdata_trk_o,
    output logic          [   kls_pkg::LineWidth-1:0] lb_wdata_o,
    output logic          [kls_pkg::BeatsPerLine-1:0] lb_wpoison_o,
    output logic                                      error_valid_o,
    output kls_pkg::err_e                             error_o,

    // Miss lines
    output logic                                       miss_valid_o,
    output kls_pkg::core_data_e                        miss_resp_o,
    output logic                                       miss_no_alloc_o,
    output logic                [       CoreWidth-1:0] miss_core_o,
    output logic                [Cfg.txn_id_width-1:0] miss_txn_o,
    output logic                [    TrackerWidth-1:0] miss_trk_o,
    input  logic                                       miss_ready_i
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned TrackerSlots = 1 << TrackerWidth;

  // Pad the tracker fields to a power of two, so an index past the last tracker reads a defined
  // value in every tool
  core_t [TrackerSlots-1:0] core_view;
  txn_t [TrackerSlots-1:0] txn_view;
  kls_pkg::core_data_e [TrackerSlots-1:0] miss_resp_view;
  logic [TrackerSlots-1:0] no_alloc_view;

  for (genvar slot = 0; slot < TrackerSlots; slot++) begin : gen_view
    if (slot < Trackers) begin : gen_used
      assign core_view[slot] = core_i[slot];
      assign txn_view[slot] = txn_i[slot];
      assign miss_resp_view[slot] = miss_resp_i[slot];
      assign no_alloc_view[slot] = no_alloc_i[slot];
    end else begin : gen_padding
      assign core_view[slot] = '0;
      assign txn_view[slot] = '0;
      assign miss_resp_view[slot] = kls_pkg::DataShared;
      assign no_alloc_view[slot] = 1'b0;
    end
  end

  // Send pulls for WriteBack data
  logic                      pull_valid_q;
  trk_t                      pull_trk_q;
  logic                      pull_load;
  logic                      pull_found;
  trk_vec_t                  pull_onehot;
  trk_t                      pull_index;
  logic     [TrackerWidth:0] pull_pick;

  kls_first_set #(
      .Width(Trackers)
  ) u_pull_pick (
      .vector_i(pull_open_i),
      .found_o (pull_found),
      .onehot_o(pull_onehot),
      .index_o (pull_index)
  );

  assign pull_load   = !pull_valid_q || pull_ready_i;
  assign pull_pick   = {pull_found, pull_index};
  assign pull_mask_o = pull_load ? pull_onehot : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pull_valid_q <= 1'b0;
      pull_trk_q   <= '0;
    end else if (pull_load) begin
      pull_valid_q <= pull_pick[TrackerWidth];
      pull_trk_q   <= pull_pick[TrackerWidth-1:0];
    end
  end

  assign pull_valid_o = pull_valid_q;
  assign pull_trk_o   = pull_trk_q;
  assign pull_core_o  = core_view[pull_trk_q];
  assign pull_txn_o   = txn_view[pull_trk_q];

  // Send miss lines from the line buffer
  logic                      miss_valid_q;
  trk_t                      miss_trk_q;
  logic                      miss_load;
  logic                      miss_found;
  trk_vec_t                  miss_onehot;
  trk_t                      miss_index;
  logic     [TrackerWidth:0] miss_pick;

  kls_first_set #(
      .Width(Trackers)
  ) u_miss_pick (
      .vector_i(miss_open_i),
      .found_o (miss_found),
      .onehot_o(miss_onehot),
      .index_o (miss_index)
  );

  assign miss_load   = !miss_valid_q || miss_ready_i;
  assign miss_pick   = {miss_found, miss_index};
  assign miss_mask_o = miss_load ? miss_onehot : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_valid_q <= 1'b0;
      miss_trk_q   <= '0;
    end else if (miss_load) begin
      miss_valid_q <= miss_pick[TrackerWidth];
      miss_trk_q   <= miss_pick[TrackerWidth-1:0];
    end
  end

  assign miss_valid_o = miss_valid_q;
  assign miss_trk_o = miss_trk_q;
  assign miss_resp_o = miss_resp_view[miss_trk_q];
  assign miss_no_alloc_o = no_alloc_view[miss_trk_q];
  assign miss_core_o = core_view[miss_trk_q];
  assign miss_txn_o = txn_view[miss_trk_q];

  // Take pulled write data
  core_wdata_t wdata;
  logic        wdata_valid_q;
  trk_t        wdata_trk_q;
  line_t       wdata_line_q;
  poison_t     wdata_poison_q;
  logic        wdata_known;
  trk_t        wdata_index;
  logic        wdata_expected;
  logic        wdata_accept;
  logic        error_q;

  assign wdata = core_wdata_i;
  assign core_wdata_ready_o = 1'b1;

  // Check the tracker number first, because a bad one may point past the last tracker
  assign wdata_known = 32'(wdata.tracker) < Trackers;
  assign wdata_index = wdata_known ? wdata.tracker : '0;
  assign wdata_expected = wdata_known && wdata_open_i[wdata_index];
  assign wdata_accept = core_wdata_valid_i && wdata_expected;
  assign wdata_mask_o = wdata_accept ? (trk_vec_t'(1) << wdata_index) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_valid_q <= 1'b0;
      wdata_trk_q   <= '0;
      error_q       <= 1'b0;
    end else begin
      wdata_valid_q <= wdata_accept;
      wdata_trk_q   <= wdata.tracker;
      error_q       <= core_wdata_valid_i && !wdata_expected;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wdata_accept) begin
      wdata_line_q   <= wdata.data;
      wdata_poison_q <= wdata.poison;
    end
  end

  assign lb_wdata_valid_o = wdata_valid_q;
  assign lb_wdata_trk_o = wdata_trk_q;
  assign lb_wdata_o = wdata_line_q;
  assign lb_wpoison_o = wdata_poison_q;
  assign error_valid_o = error_q;
  assign error_o = kls_pkg::ErrBadWriteData;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) pull_valid_o && !pull_ready_i |=>
                   pull_valid_o && $stable(
      pull_trk_o
  ))
  else $error("kls_tracker_send: pull dropped before ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni) miss_valid_o && !miss_ready_i |=>
                   miss_valid_o && $stable(
      miss_trk_o
  ))
  else $error("kls_tracker_send: miss line dropped before ready");
`endif

endmodule
