// Tracker age order proof
`include "kls_types.svh"

module kls_formal_tracker_order #(
    localparam int unsigned Trackers = 4,
    localparam int unsigned TrackerWidth = 2,
    localparam int unsigned Picks = 2
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  admit_valid_i,
    input logic [TrackerWidth-1:0]               admit_tracker_i,
    input logic [    Trackers-1:0]               active_i,
    input logic [    Trackers-1:0]               retire_ready_i,
    input logic [       Picks-1:0][Trackers-1:0] candidates_i,
    input logic [    Trackers-1:0]               ready_new_i,
    input logic [    Trackers-1:0]               ready_other_i,
    input logic [    Trackers-1:0][         3:0] passes_i,
    input logic                                  issue_ready_i
);

  // Shrink the slice to four trackers
  localparam kls_pkg::kls_cfg_t Cfg = '{
      slices: 1,
      ways: 4,
      sets: 16,
      cores: 4,
      cluster_cores: 2,
      partitions: 2,
      pool_entries: 8,
      trackers: Trackers,
      wb_entries: 4,
      wb_evict_reserved: 1,
      wb_delete_reserved: 1,
      pending_writes: 4,
      ingress_entries: 4,
      suspect_entries: 2,
      suspect_tick_shift: 16,
      addr_width: 16,
      txn_id_width: 2
  };

  logic                                  free_valid;
  logic [TrackerWidth-1:0]               free_tracker;
  logic [    Trackers-1:0]               retire_mask;
  logic                                  retire_valid;
  logic [TrackerWidth-1:0]               retire_trk;
  logic                                  retire_part;
  logic [       Picks-1:0][Trackers-1:0] oldest;
  logic [    Trackers-1:0][Trackers-1:0] older;
  logic                                  issue_valid;
  logic [             3:0]               issue;
  logic [    Trackers-1:0]               issue_mask;

  kls_tracker_order #(
      .Cfg         (Cfg),
      .Picks       (Picks),
      .issue_port_t(logic [3:0])
  ) u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .admit_valid_i  (admit_valid_i),
      .admit_tracker_i(admit_tracker_i),
      .active_i       (active_i),
      .free_valid_o   (free_valid),
      .free_tracker_o (free_tracker),
      .retire_ready_i (retire_ready_i),
      .parts_i        ('0),
      .retire_mask_o  (retire_mask),
      .retire_valid_o (retire_valid),
      .retire_trk_o   (retire_trk),
      .retire_part_o  (retire_part),
      .candidates_i   (candidates_i),
      .oldest_o       (oldest),
      .older_o        (older),
      .weight_i       ('0),
      .ready_new_i    (ready_new_i),
      .ready_other_i  (ready_other_i),
      .passes_i       (passes_i),
      .issue_valid_o  (issue_valid),
      .issue_o        (issue),
      .issue_ready_i  (issue_ready_i),
      .issue_mask_o   (issue_mask)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Follow one pair of trackers, any pair
  // Registers with no reset and no input keep their arbitrary start values.
  logic [TrackerWidth-1:0] first;
  logic [TrackerWidth-1:0] second;
  logic                    second_later_q;

  always_ff @(posedge clk_i) begin
    first  <= first;
    second <= second;
  end

  always_comb begin
    assume (first != second);
  end

  // Note which of the two was admitted last, starting from the index order of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_later_q <= first < second;
    end else if (admit_valid_i && admit_tracker_i == first) begin
      second_later_q <= 1'b0;
    end else if (admit_valid_i && admit_tracker_i == second) begin
      second_later_q <= 1'b1;
    end
  end

  // Check the age order and the pickers against the admission order
  always_comb begin
    if (rst_ni) begin
      assert (older[first][second] == second_later_q);
      assert (older[second][first] == !second_later_q);
      assert (!older[first][first]);
      for (int pick = 0; pick < Picks; pick++) begin
        assert ($countones(oldest[pick]) == (candidates_i[pick] != '0));
        assert ((oldest[pick] & ~candidates_i[pick]) == '0);
        if (candidates_i[pick][first] && candidates_i[pick][second]) begin
          assert (!oldest[pick][second_later_q?second : first]);
        end
      end
    end
  end

endmodule
