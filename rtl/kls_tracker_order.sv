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
    input  logic        [Cfg.partitions-1:0][3:0] weight_i,
    input  logic        [  Cfg.trackers-1:0]      ready_new_i,
    input  logic        [  Cfg.trackers-1:0]      ready_other_i,
    input  issue_port_t [  Cfg.trackers-1:0]      passes_i,
    output logic                                  issue_valid_o,
    output issue_port_t                           issue_o,
    input  logic                                  issue_ready_i,
    output logic        [  Cfg.trackers-1:0]      issue_mask_o
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned TrackerSlots = 1 << kls_pkg::tracker_width(Cfg);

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

  // Pad the parts to a power of two, so an index past the last tracker reads a defined value
  part_t [TrackerSlots-1:0] part_view;

  for (genvar slot = 0; slot < TrackerSlots; slot++) begin : gen_part_view
    if (slot < Trackers) begin : gen_used
      assign part_view[slot] = parts_i[slot];
    end else begin : gen_padding
      assign part_view[slot] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q      <= 1'b0;
      retire_trk_q  <= '0;
      retire_part_q <= '0;
    end else begin
      retire_q      <= retire_found;
      retire_trk_q  <= retire_index;
      retire_part_q <= part_view[retire_index];
    end
  end

  assign retire_valid_o = retire_q;
  assign retire_trk_o   = retire_trk_q;
  assign retire_part_o  = retire_part_q;

  // Pick the next pass
  // Passes of partitions with more than a round's weight left go first, then those of partitions
  // with any deficit left, then any ready pass. The three groups are picked side by side and
  // selected at the end, to keep one select on the path. The age order is total, so every pick is
  // one-hot and selects its pass record with an AND-OR tree. A priority encoder and an indexed mux
  // here missed the clock.
  localparam int unsigned PassWidth = $bits(issue_port_t);
  localparam int unsigned Partitions = Cfg.partitions;

  typedef logic [4:0] credit_t;

  logic                              issue_valid_q;
  issue_port_t                       issue_q;
  logic                              prefer_new_q;
  logic                              issue_load;
  logic                              issue_any;
  trk_vec_t                          new_oldest;
  trk_vec_t                          other_oldest;
  trk_vec_t                          lag_new_oldest;
  trk_vec_t                          lag_other_oldest;
  trk_vec_t                          funded_new_oldest;
  trk_vec_t                          funded_other_oldest;
  trk_vec_t                          in_lagging;
  trk_vec_t                          in_funded;
  logic                              any_new;
  logic                              any_other;
  logic                              lag_any_new;
  logic                              lag_any_other;
  logic                              funded_any_new;
  logic                              funded_any_other;
  logic                              lag_any;
  logic                              funded_any;
  logic                              pick_new;
  logic                              pick_other;
  logic                              take_new;
  trk_vec_t                          issue_select;
  logic        [ PassWidth-1:0]      issue_pass;

  // Keep a pass deficit per partition
  logic        [Partitions-1:0][3:0] weight_q;
  credit_t     [Partitions-1:0]      credit_q;
  credit_t     [Partitions-1:0]      credit_d;
  credit_t     [Partitions-1:0]      quantum;
  part_vec_t                         lagging_q;
  part_vec_t                         funded_q;
  trk_vec_t                          charge_q;
  part_vec_t                         charged;

  // Register the weights
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q <= '0;
    end else begin
      weight_q <= weight_i;
    end
  end

  // Mark the trackers of lagging and funded partitions
  always_comb begin
    for (int unsigned index = 0; index < Trackers; index++) begin
      in_lagging[index] = lagging_q[parts_i[index]];
      in_funded[index]  = funded_q[parts_i[index]];
    end
  end

  assign issue_load = !issue_valid_q || issue_ready_i;
  assign any_new = ready_new_i != '0;
  assign any_other = ready_other_i != '0;
  assign issue_any = any_new || any_other;
  assign new_oldest = oldest(ready_new_i, older_q);
  assign other_oldest = oldest(ready_other_i, older_q);
  assign lag_new_oldest = oldest(ready_new_i & in_lagging, older_q);
  assign lag_other_oldest = oldest(ready_other_i & in_lagging, older_q);
  assign funded_new_oldest = oldest(ready_new_i & in_funded, older_q);
  assign funded_other_oldest = oldest(ready_other_i & in_funded, older_q);
  assign lag_any_new = (ready_new_i & in_lagging) != '0;
  assign lag_any_other = (ready_other_i & in_lagging) != '0;
  assign funded_any_new = (ready_new_i & in_funded) != '0;
  assign funded_any_other = (ready_other_i & in_funded) != '0;
  assign lag_any = lag_any_new || lag_any_other;
  assign funded_any = funded_any_new || funded_any_other;

  // Take the first group with a ready pass
  always_comb begin
    if (lag_any) begin
      pick_new   = lag_any_new;
      pick_other = lag_any_other;
    end else if (funded_any) begin
      pick_new   = funded_any_new;
      pick_other = funded_any_other;
    end else begin
      pick_new   = any_new;
      pick_other = any_other;
    end
  end

  assign take_new = pick_new && (prefer_new_q || !pick_other);

  always_comb begin
    if (lag_any) begin
      issue_select = take_new ? lag_new_oldest : lag_other_oldest;
    end else if (funded_any) begin
      issue_select = take_new ? funded_new_oldest : funded_other_oldest;
    end else begin
      issue_select = take_new ? new_oldest : other_oldest;
    end
  end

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
      issue_valid_q <= issue_any;
      issue_q       <= issue_port_t'(issue_pass);
      if (pick_new && pick_other) begin
        prefer_new_q <= !take_new;
      end
    end
  end

  assign issue_valid_o = issue_valid_q;
  assign issue_o = issue_q;
  assign issue_mask_o = issue_load ? issue_select : '0;

  // Charge each pass to its partition in the cycle after its pick
  // The partition of the pick is taken from the registered pick, to keep the pick's path short.
  // A partition can therefore take one pass beyond its deficit, which is not carried as a debt.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_q <= '0;
    end else begin
      charge_q <= issue_load ? issue_select : '0;
    end
  end

  always_comb begin
    charged = '0;
    for (int unsigned index = 0; index < Trackers; index++) begin
      if (charge_q[index]) begin
        charged[parts_i[index]] = 1'b1;
      end
    end
  end

  // Refill every deficit when a pass goes without one, up to two rounds' worth
  always_comb begin
    for (int unsigned part = 0; part < Partitions; part++) begin
      logic [5:0] refilled;
      logic [5:0] ceiling;
      quantum[part]  = weight_q[part] == '0 ? credit_t'(1) : credit_t'(weight_q[part]);
      refilled       = {1'b0, credit_q[part]} + {1'b0, quantum[part]};
      ceiling        = {quantum[part], 1'b0};
      credit_d[part] = credit_q[part];
      if (issue_load && issue_any && !funded_any) begin
        credit_d[part] = refilled > ceiling ? ceiling[4:0] : refilled[4:0];
      end
      if (charged[part] && credit_d[part] != '0) begin
        credit_d[part] = credit_d[part] - credit_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q  <= '0;
      lagging_q <= '0;
      funded_q  <= '0;
    end else begin
      credit_q <= credit_d;
      for (int unsigned part = 0; part < Partitions; part++) begin
        lagging_q[part] <= credit_d[part] > quantum[part];
        funded_q[part]  <= credit_d[part] != '0;
      end
    end
  end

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

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_select != '0 && funded_any |->
                   (issue_select & in_funded) == issue_select)
  else $error("kls_tracker_order: pass pick %b of a partition without deficit", issue_select);

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_select != '0 && lag_any |->
                   (issue_select & in_lagging) == issue_select)
  else $error("kls_tracker_order: pass pick %b ahead of a lagging partition", issue_select);

  for (genvar part = 0; part < Partitions; part++) begin : gen_credit_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q[part] <= 5'd30)
    else $error("kls_tracker_order: deficit %0d of partition %0d", credit_q[part], part);
  end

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
