// Tracker age order and pickers
`include "kls_types.svh"
`include "kls_core_types.svh"

module kls_tracker_order #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter int unsigned Picks = 1,
    parameter type issue_port_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Admission
    input logic                                   admit_valid_i,
    input logic [kls_pkg::tracker_width(Cfg)-1:0] admit_tracker_i,

    // Free tracker for the ingress
    input  logic [               Cfg.trackers-1:0] active_i,
    output logic                                   free_valid_o,
    output logic [kls_pkg::tracker_width(Cfg)-1:0] free_tracker_o,

    // Retirement
    input  logic [               Cfg.trackers-1:0]                               retire_ready_i,
    input  logic [               Cfg.trackers-1:0][kls_pkg::part_width(Cfg)-1:0] parts_i,
    output logic [               Cfg.trackers-1:0]                               retire_mask_o,
    output logic                                                                 retire_valid_o,
    output logic [kls_pkg::tracker_width(Cfg)-1:0]                               retire_trk_o,
    output logic [   kls_pkg::part_width(Cfg)-1:0]                               retire_part_o,

    // Oldest tracker of each candidate set
    input  logic [       Picks-1:0][Cfg.trackers-1:0] candidates_i,
    output logic [       Picks-1:0][Cfg.trackers-1:0] oldest_o,
    output logic [Cfg.trackers-1:0][Cfg.trackers-1:0] older_o,

    // Passes to the tag pipeline
    input  logic        [Cfg.trackers-1:0] ready_new_i,
    input  logic        [Cfg.trackers-1:0] ready_other_i,
    input  issue_port_t [Cfg.trackers-1:0] passes_i,
    output logic                           issue_valid_o,
    output issue_port_t                    issue_o,
    input  logic                           issue_ready_i,
    output logic        [Cfg.trackers-1:0] issue_mask_o
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Trackers = Cfg.trackers;

  typedef logic [Trackers-1:0][Trackers-1:0] age_t;

  // Admission age order
  age_t older_q;

  function automatic trk_vec_t oldest(trk_vec_t candidates, age_t older);
    trk_vec_t picked;
    for (int unsigned index = 0; index < Trackers; index++) begin
      logic younger;
      younger = 1'b0;
      for (int unsigned other = 0; other < Trackers; other++) begin
        if (other != index && candidates[other] && older[other][index]) begin
          younger = 1'b1;
        end
      end
      picked[index] = candidates[index] && !younger;
    end
    return picked;
  endfunction

  // Start from the index order, so that every tracker, admitted or not, has a place in it
  function automatic age_t index_order();
    age_t order;
    for (int unsigned row = 0; row < Trackers; row++) begin
      for (int unsigned column = 0; column < Trackers; column++) begin
        order[row][column] = row < column;
      end
    end
    return order;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= index_order();
    end else if (admit_valid_i) begin
      for (int unsigned index = 0; index < Trackers; index++) begin
        older_q[index][admit_tracker_i] <= trk_t'(index) != admit_tracker_i;
        older_q[admit_tracker_i][index] <= 1'b0;
      end
    end
  end

  assign older_o = older_q;

  for (genvar pick = 0; pick < Picks; pick++) begin : gen_oldest
    assign oldest_o[pick] = oldest(candidates_i[pick], older_q);
  end

  // Offer a free tracker to the ingress
  // The last tracker is kept for maintenance operations.
  logic     free_valid_q;
  trk_t     free_tracker_q;
  trk_vec_t free_candidates;
  logic     free_found;
  trk_t     free_index;
  trk_vec_t free_onehot;

  always_comb begin
    free_candidates = ~active_i;
    if (admit_valid_i) begin
      free_candidates[admit_tracker_i] = 1'b0;
    end
    free_candidates[Trackers-1] = 1'b0;
  end

  kls_first_set #(
      .Width(Trackers)
  ) u_free_pick (
      .vector_i(free_candidates),
      .found_o (free_found),
      .onehot_o(free_onehot),
      .index_o (free_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q   <= 1'b0;
      free_tracker_q <= '0;
    end else begin
      free_valid_q   <= free_found;
      free_tracker_q <= free_index;
    end
  end

  logic unused_free_onehot;
  assign unused_free_onehot = ^free_onehot;

  assign free_valid_o = free_valid_q;
  assign free_tracker_o = free_tracker_q;

  // Retire one tracker a cycle
  logic  retire_found;
  trk_t  retire_index;
  logic  retire_q;
  trk_t  retire_trk_q;
  part_t retire_part_q;

  kls_first_set #(
      .Width(Trackers)
  ) u_retire_pick (
      .vector_i(retire_ready_i),
      .found_o (retire_found),
      .onehot_o(retire_mask_o),
      .index_o (retire_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q      <= 1'b0;
      retire_trk_q  <= '0;
      retire_part_q <= '0;
    end else begin
      retire_q      <= retire_found;
      retire_trk_q  <= retire_index;
      retire_part_q <= parts_i[retire_index];
    end
  end

  assign retire_valid_o = retire_q;
  assign retire_trk_o   = retire_trk_q;
  assign retire_part_o  = retire_part_q;

  // Pick the next pass, alternating new requests with other passes
  // The age order is total, so the oldest ready tracker is one-hot and selects its pass record
  // with an AND-OR tree. A priority encoder and an indexed mux here missed the clock.
  localparam int unsigned PassWidth = $bits(issue_port_t);

  logic                        issue_valid_q;
  issue_port_t                 issue_q;
  logic                        prefer_new_q;
  logic                        issue_load;
  trk_vec_t                    new_oldest;
  trk_vec_t                    other_oldest;
  logic                        any_new;
  logic                        any_other;
  logic                        take_new;
  trk_vec_t                    issue_select;
  logic        [PassWidth-1:0] issue_pass;

  assign issue_load = !issue_valid_q || issue_ready_i;
  assign new_oldest = oldest(ready_new_i, older_q);
  assign other_oldest = oldest(ready_other_i, older_q);
  assign any_new = ready_new_i != '0;
  assign any_other = ready_other_i != '0;
  assign take_new = any_new && (prefer_new_q || !any_other);
  assign issue_select = take_new ? new_oldest : other_oldest;

  // Select the pass record
  always_comb begin
    issue_pass = '0;
    for (int unsigned index = 0; index < Trackers; index++) begin
      issue_pass |= {PassWidth{issue_select[index]}} & PassWidth'(passes_i[index]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_q       <= '0;
      prefer_new_q  <= 1'b1;
    end else if (issue_load) begin
      issue_valid_q <= any_new || any_other;
      issue_q       <= issue_port_t'(issue_pass);
      if (any_new && any_other) begin
        prefer_new_q <= !take_new;
      end
    end
  end

  assign issue_valid_o = issue_valid_q;
  assign issue_o = issue_q;
  assign issue_mask_o = issue_load ? issue_select : '0;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_o && !issue_ready_i |=>
                   issue_valid_o && $stable(
      issue_o
  ))
  else $error("kls_tracker_order: issue changed before S0 took it");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      issue_select
  ) && ((ready_new_i | ready_other_i) == '0 || issue_select != '0))
  else $error("kls_tracker_order: pass pick %b of %b", issue_select, ready_new_i | ready_other_i);

  for (genvar pick = 0; pick < Picks; pick++) begin : gen_pick_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        oldest_o[pick]
    ) && (candidates_i[pick] == '0 || oldest_o[pick] != '0))
    else
      $error(
          "kls_tracker_order: pick %0d names %b of %b", pick, oldest_o[pick], candidates_i[pick]
      );
  end

  // Stamp every admission, starting from the index order of reset
  int unsigned             stamp_q        [Trackers];
  int unsigned             next_stamp_q;
  logic                    age_matches;
  trk_vec_t    [Picks-1:0] first_admitted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < Trackers; index++) begin
        stamp_q[index] <= index;
      end
      next_stamp_q <= Trackers;
    end else if (admit_valid_i) begin
      stamp_q[admit_tracker_i] <= next_stamp_q;
      next_stamp_q <= next_stamp_q + 1;
    end
  end

  // Compare the age order and the picks with the stamps
  always_comb begin
    age_matches = 1'b1;
    for (int unsigned row = 0; row < Trackers; row++) begin
      for (int unsigned column = 0; column < Trackers; column++) begin
        if (older_q[row][column] != (stamp_q[row] < stamp_q[column])) begin
          age_matches = 1'b0;
        end
      end
    end
    for (int unsigned pick = 0; pick < Picks; pick++) begin
      int unsigned best;
      first_admitted[pick] = '0;
      best = Trackers;
      for (int unsigned index = 0; index < Trackers; index++) begin
        if (candidates_i[pick][index] && (best == Trackers || stamp_q[index] < stamp_q[best])) begin
          best = index;
        end
      end
      if (best != Trackers) begin
        first_admitted[pick][best] = 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) age_matches)
  else $error("kls_tracker_order: age order differs from the admission order");

  for (genvar pick = 0; pick < Picks; pick++) begin : gen_first_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) oldest_o[pick] == first_admitted[pick])
    else
      $error(
          "kls_tracker_order: pick %0d names %b, first admitted is %b",
          pick,
          oldest_o[pick],
          first_admitted[pick]
      );
  end
`endif

endmodule
