// Stash unit testbench
`include "kls_types.svh"
`include "kls_unit.svh"

module tb_stash;

  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;
  localparam int unsigned Ways = Cfg.ways;
  localparam int unsigned Partitions = Cfg.partitions;
  localparam int unsigned RandomSteps = 20_000;

  `KLS_PORT_TYPES(Cfg)

  typedef logic [kls_pkg::part_width(Cfg)-1:0] part_t;

  // Device under test
  part_cfg_t            part_cfg    [Partitions];
  part_t                source_part;
  part_t                target_part;
  logic      [Ways-1:0] line_valid;
  logic      [Ways-1:0] line_stash;
  part_t     [Ways-1:0] line_part;
  logic      [Ways-1:0] hits;
  logic                 permit;
  logic                 room;
  logic      [Ways-1:0] place_ways;

  kls_stash #(
      .Cfg       (Cfg),
      .part_cfg_t(part_cfg_t)
  ) u_dut (
      .clk_i        (1'b0),
      .rst_ni       (1'b0),
      .valid_i      (1'b0),
      .init_done_i  (1'b0),
      .part_cfg_i   (part_cfg),
      .source_part_i(source_part),
      .target_part_i(target_part),
      .line_valid_i (line_valid),
      .line_stash_i (line_stash),
      .line_part_i  (line_part),
      .hits_i       (hits),
      .permit_o     (permit),
      .room_o       (room),
      .place_ways_o (place_ways)
  );

  // Check bookkeeping
  int unsigned compared = 0;
  `KLS_UNIT_CASES("tb_stash", 20, compared)

  // Expected results, worked out line by line from the stash rules
  // The permission matrix row of the source names the targets. The count takes every valid line
  // that the target owns and that carries the stash bit, except the line itself, and must stay
  // below the target's quota. An in-place update needs a valid line of the target inside the
  // target's way mask.
  task automatic expect_results(string what);
    int stashed;
    bit expected_permit;
    bit expected_room;
    logic [Ways-1:0] expected_place;

    stashed = 0;
    expected_place = '0;
    for (int way = 0; way < int'(Ways); way++) begin
      if (!line_valid[way] || line_part[way] != target_part) begin
        continue;
      end
      if (part_cfg[target_part].way_mask[way]) begin
        expected_place[way] = 1'b1;
      end
      if (line_stash[way] && !hits[way]) begin
        stashed++;
      end
    end
    expected_permit = part_cfg[source_part].stash_permit[target_part];
    expected_room   = stashed < int'(part_cfg[target_part].stash_quota);

    #1;
    compared++;
    check(permit === expected_permit, $sformatf(
          "%s: permit %b, expected %b (source %0d, target %0d)",
          what,
          permit,
          expected_permit,
          source_part,
          target_part
          ));
    check(room === expected_room, $sformatf(
          "%s: room %b, expected %b (%0d stashed, quota %0d)",
          what,
          room,
          expected_room,
          stashed,
          part_cfg[target_part].stash_quota
          ));
    check(place_ways === expected_place, $sformatf(
          "%s: place ways %b, expected %b", what, place_ways, expected_place));
  endtask

  task automatic clear_inputs();
    for (int part = 0; part < int'(Partitions); part++) begin
      part_cfg[part] = '0;
      part_cfg[part].way_mask = '1;
    end
    source_part = '0;
    target_part = '0;
    line_valid = '0;
    line_stash = '0;
    line_part = '0;
    hits = '0;
  endtask

  // Fill ways 0 to count-1 with stashed lines of the target
  task automatic stashed_lines(int count);
    for (int way = 0; way < int'(Ways); way++) begin
      line_valid[way] = way < count;
      line_stash[way] = way < count;
      line_part[way]  = target_part;
    end
  endtask

  // Cases
  task automatic case_permission_matrix();
    begin_case("permission_matrix");
    clear_inputs();
    part_cfg[1].stash_permit = 4'b0100;
    part_cfg[2].stash_permit = 4'b0001;
    for (int source = 0; source < int'(Partitions); source++) begin
      for (int target = 0; target < int'(Partitions); target++) begin
        source_part = part_t'(source);
        target_part = part_t'(target);
        expect_results($sformatf("source %0d target %0d", source, target));
      end
    end
    source_part = part_t'(1);
    target_part = part_t'(2);
    #1;
    check(permit === 1'b1, "partition 1 may stash into partition 2");
    target_part = part_t'(1);
    #1;
    check(permit === 1'b0, "partition 1 may not stash into itself");
    end_case();
  endtask

  task automatic case_quota_edges();
    begin_case("quota_edges");
    clear_inputs();
    target_part = part_t'(3);
    for (int quota = 0; quota <= int'(Ways); quota++) begin
      part_cfg[3].stash_quota = 5'(quota);
      for (int count = 0; count <= int'(Ways); count++) begin
        stashed_lines(count);
        hits = '0;
        expect_results($sformatf("quota %0d, %0d stashed", quota, count));
        #1;
        check(room === (count < quota), $sformatf("quota %0d with %0d stashed lines", quota, count
              ));
        // The line itself is not counted against its own update
        if (count > 0) begin
          hits = Ways'(1) << (count - 1);
          expect_results($sformatf("quota %0d, %0d stashed, one of them the hit", quota, count));
          #1;
          check(room === (count - 1 < quota), $sformatf("quota %0d, hit among %0d", quota, count));
        end
      end
    end
    end_case();
  endtask

  task automatic case_other_lines_not_counted();
    begin_case("other_lines_not_counted");
    clear_inputs();
    target_part = part_t'(2);
    part_cfg[2].stash_quota = 5'd1;
    stashed_lines(Ways);
    for (int way = 0; way < int'(Ways); way++) begin
      line_part[way] = part_t'(1);
    end
    expect_results("stashed lines of another partition");
    check(room === 1'b1, "stashed lines of another partition count against the target");
    line_part = '0;
    for (int way = 0; way < int'(Ways); way++) begin
      line_part[way] = part_t'(2);
    end
    line_valid = '0;
    expect_results("invalid lines with the stash bit");
    check(room === 1'b1, "invalid lines count against the quota");
    line_valid[0] = 1'b1;
    expect_results("one valid stashed line");
    check(room === 1'b0, "one stashed line leaves room under a quota of one");
    end_case();
  endtask

  task automatic case_place_ways();
    begin_case("place_ways");
    clear_inputs();
    target_part = part_t'(1);
    part_cfg[1].way_mask = Ways'(8'b0011_1100);
    for (int way = 0; way < int'(Ways); way++) begin
      line_valid[way] = 1'b1;
      line_part[way]  = (way % 2 == 0) ? part_t'(1) : part_t'(0);
    end
    expect_results("mask and owner");
    check(place_ways === Ways'(8'b0001_0100), $sformatf("place ways %b", place_ways));
    end_case();
  endtask

  task automatic case_random();
    begin_case("random");
    clear_inputs();
    for (int step = 0; step < int'(RandomSteps); step++) begin
      if (step % 64 == 0) begin
        for (int part = 0; part < int'(Partitions); part++) begin
          part_cfg[part].way_mask = Ways'($urandom);
          part_cfg[part].stash_quota = 5'($urandom_range(0, Ways + 1));
          part_cfg[part].stash_permit = Partitions'($urandom);
        end
      end
      source_part = part_t'($urandom);
      target_part = part_t'($urandom);
      line_valid  = Ways'($urandom);
      line_stash  = Ways'($urandom);
      for (int way = 0; way < int'(Ways); way++) begin
        line_part[way] = part_t'($urandom);
      end
      hits = '0;
      if ($urandom_range(0, 1) == 1) begin
        hits[$urandom_range(0, Ways-1)] = 1'b1;
      end
      expect_results($sformatf("random step %0d", step));
    end
    end_case();
  endtask

  // Run every case
  initial begin
    case_permission_matrix();
    case_quota_edges();
    case_other_lines_not_counted();
    case_place_ways();
    case_random();
    $display("tb_stash: %0d results compared", compared);
    if (compared == 0) begin
      $display("tb_stash: no result was compared");
      cases_failed++;
    end
    `KLS_UNIT_VERDICT("tb_stash")
  end

endmodule
