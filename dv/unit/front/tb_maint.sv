// Maintenance sequencer testbench
`include "kls_unit.svh"
`include "kls_types.svh"
`include "kls_core_types.svh"

module tb_maint;

  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;
  `KLS_SLICE_TYPES(Cfg)
  `KLS_CORE_TYPES(Cfg)

  localparam int unsigned Ways = Cfg.ways;
  localparam int unsigned MaintTracker = Cfg.trackers - 1;
  localparam int unsigned PassToResult = 4;
  localparam int unsigned Commands = 400;
  localparam longint unsigned WatchdogCycles = 200_000;

  // Clock, reset and cycle count
  `KLS_UNIT_CLOCK("tb_maint", 5, WatchdogCycles)

  // Device under test
  logic                       cmd_valid;
  kls_pkg::maint_cmd_t        cmd;
  logic                       cmd_ready;
  logic                       done_valid;
  logic                [63:0] done_data;
  logic                       del_valid;
  set_t                       del_set;
  way_t                       del_way;
  logic                       del_suspect;
  logic                       del_ready;
  logic                       suspect_done;
  set_t                       suspect_set;
  way_t                       suspect_way;
  logic                       evict_valid;
  set_t                       evict_set;
  way_mask_t                  evict_ways;
  logic                       pass_valid;
  issue_t                     pass;
  logic                       pass_ready;
  logic                       result_valid;
  tag_entry_t                 result_entry;
  logic                       result_fatal;
  way_mask_t                  result_map;
  logic                       result_map_fatal;
  logic                       result_held;
  logic                       result_deleted;
  set_t                       holder_set;
  way_t                       holder_way;
  logic                       holder_valid;
  line_addr_t                 holder_addr;
  part_t                      holder_part;
  logic                       admit_valid;
  line_addr_t                 admit_addr;
  way_t                       admit_way;
  part_t                      admit_part;
  logic                       admit_evict;
  logic                       admit_ready;
  logic                       flushed;
  logic                       retired;
  logic                       busy;

  kls_maint #(
      .Cfg         (Cfg),
      .issue_port_t(issue_t),
      .entry_t     (tag_entry_t)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cmd_valid_i       (cmd_valid),
      .cmd_i             (cmd),
      .cmd_ready_o       (cmd_ready),
      .done_valid_o      (done_valid),
      .done_data_o       (done_data),
      .del_valid_i       (del_valid),
      .del_set_i         (del_set),
      .del_way_i         (del_way),
      .del_suspect_i     (del_suspect),
      .del_ready_o       (del_ready),
      .suspect_done_o    (suspect_done),
      .suspect_set_o     (suspect_set),
      .suspect_way_o     (suspect_way),
      .evict_valid_i     (evict_valid),
      .evict_set_i       (evict_set),
      .evict_ways_i      (evict_ways),
      .pass_valid_o      (pass_valid),
      .pass_o            (pass),
      .pass_ready_i      (pass_ready),
      .result_valid_i    (result_valid),
      .result_entry_i    (result_entry),
      .result_fatal_i    (result_fatal),
      .result_map_i      (result_map),
      .result_map_fatal_i(result_map_fatal),
      .result_held_i     (result_held),
      .result_deleted_i  (result_deleted),
      .holder_set_o      (holder_set),
      .holder_way_o      (holder_way),
      .holder_valid_i    (holder_valid),
      .holder_addr_i     (holder_addr),
      .holder_part_i     (holder_part),
      .admit_valid_o     (admit_valid),
      .admit_addr_o      (admit_addr),
      .admit_way_o       (admit_way),
      .admit_part_o      (admit_part),
      .admit_evict_o     (admit_evict),
      .admit_ready_i     (admit_ready),
      .flushed_i         (flushed),
      .retired_i         (retired),
      .busy_o            (busy)
  );

  // Check bookkeeping
  int unsigned errors = 0;
  int unsigned passes = 0;
  int unsigned admissions = 0;
  int unsigned behind_holder = 0;
  int unsigned answered = 0;
  int unsigned refused = 0;
  int unsigned internal = 0;
  int unsigned suspect_expected = 0;
  int unsigned suspect_seen = 0;
  set_t        suspect_place_set;
  way_t        suspect_place_way;
  bit          suspect_open = 1'b0;

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $display("tb_maint: ERROR at cycle %0d: %s", cycle, message);
      end
    end
  endfunction

  // Response layouts of the register map, built field by field
  function automatic logic [63:0] echo(kls_pkg::maint_cmd_t command, bit served);
    logic [63:0] word;
    word = '0;
    word[63] = !served;
    word[62] = served;
    word[9:0] = command.set;
    word[19:16] = command.way;
    word[25:24] = command.op;
    return word;
  endfunction

  function automatic logic [63:0] tag_word(kls_pkg::maint_cmd_t command, tag_entry_t entry,
                                           bit fatal, way_mask_t map, bit map_fatal);
    logic [63:0] word;
    word = '0;
    word[62] = 1'b1;
    if (fatal) begin
      word[54] = 1'b1;
    end else begin
      word[0] = entry.valid;
      word[1] = entry.dirty;
      word[2] = entry.stash;
      word[6:3] = entry.poison;
      word[10:7] = 4'(entry.part);
      word[12:11] = entry.dir_mode;
      word[22:13] = 10'(entry.dir);
      word[53:23] = 31'(entry.tag);
    end
    word[55] = map[command.way] || map_fatal;
    return word;
  endfunction

  function automatic logic [63:0] map_word(way_mask_t map, bit map_fatal);
    logic [63:0] word;
    word = '0;
    word[62] = 1'b1;
    word[15:0] = map_fatal ? 16'((1 << Ways) - 1) : 16'(map);
    word[16] = map_fatal;
    return word;
  endfunction

  // Wait for a map pass of the command, and answer it after the pipeline delay
  task automatic serve_pass(kls_pkg::maint_cmd_t command, tag_entry_t entry, bit fatal,
                            way_mask_t map, bit map_fatal, bit held, bit deleted);
    int unsigned waited;
    waited = 0;
    while (!(pass_valid && pass_ready)) begin
      @(negedge clk);
      pass_ready = $urandom_range(3, 0) != 0;
      #1;
      waited++;
      check(waited < 100, "no map pass offered");
      if (waited >= 100) return;
    end
    check(
        pass.pass == kls_pkg::PassMaint && pass.tracker == trk_t'(MaintTracker) &&
          pass.addr[kls_pkg::set_width(
        Cfg
        )-1:0] == set_t'(command.set) && pass.way == way_t'(command.way) &&
            pass.maint_op == command.op && pass.txn == '0,
        $sformatf("map pass %p for command %p", pass, command));
    passes++;
    @(negedge clk);
    pass_ready = 1'b0;
    repeat (PassToResult - 1) @(negedge clk);
    result_valid = 1'b1;
    result_entry = entry;
    result_fatal = fatal;
    result_map = map;
    result_map_fatal = map_fatal;
    result_held = held;
    result_deleted = deleted;
    #1;
    check(holder_set == set_t'(command.set) && holder_way == way_t'(command.way), $sformatf(
          "holder asked for set %0d way %0d during the pass of set %0d way %0d",
          holder_set,
          holder_way,
          command.set,
          command.way
          ));
    @(negedge clk);
    result_valid = 1'b0;
    holder_valid = 1'b0;
  endtask

  // Wait for the answer to a command
  task automatic expect_answer(logic [63:0] expected, string what);
    int unsigned waited;
    waited = 0;
    #1;
    while (!done_valid && waited < 50) begin
      @(negedge clk);
      #1;
      waited++;
    end
    check(done_valid, {what, ": no answer"});
    if (done_valid) begin
      check(done_data == expected, $sformatf("%s: answer %h, expected %h", what, done_data, expected
            ));
      answered++;
    end
    @(negedge clk);
  endtask

  function automatic tag_entry_t random_entry();
    tag_entry_t entry;
    entry = tag_entry_t'({$urandom, $urandom, $urandom});
    entry.dir_mode = kls_pkg::dir_mode_e'($urandom_range(3, 0));
    return entry;
  endfunction

  // Run one register command against the modelled pipeline and tracker
  task automatic run_command();
    kls_pkg::maint_cmd_t command;
    tag_entry_t          entry;
    bit                  fatal;
    way_mask_t           map;
    bit                  map_fatal;
    command.op = kls_pkg::maint_op_e'($urandom_range(3, 0));
    command.set = 10'($urandom);
    command.way = 4'($urandom_range(Ways + 1, 0));
    entry = random_entry();
    fatal = $urandom_range(7, 0) == 0;
    map = way_mask_t'($urandom);
    map_fatal = $urandom_range(7, 0) == 0;

    // Offer the command until it is taken
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd = command;
    #1;
    while (!cmd_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    cmd_valid = 1'b0;

    if (32'(command.way) >= Ways) begin
      refused++;
      expect_answer(echo(command, 1'b0), "command for a way past the build");
      return;
    end

    case (command.op)
      kls_pkg::MaintReadTag: begin
        serve_pass(command, entry, fatal, map, map_fatal, 1'b0, 1'b0);
        expect_answer(tag_word(command, entry, fatal, map, map_fatal), "tag read");
      end
      kls_pkg::MaintReadMap: begin
        serve_pass(command, entry, fatal, map, map_fatal, 1'b0, 1'b0);
        expect_answer(map_word(map, map_fatal), "map read");
      end
      kls_pkg::MaintRestore: begin
        serve_pass(command, entry, fatal, map, map_fatal, 1'b0, 1'b0);
        expect_answer(echo(command, 1'b1), "restore");
      end
      default: begin
        run_delete(command, 1'b1);
      end
    endcase
  endtask

  // A deletion: a valid line, or the line of the tracker that holds the way, goes to the tracker
  // until it is flushed, and a way whose holder has gone is looked at again
  task automatic run_delete(kls_pkg::maint_cmd_t command, bit answer);
    bit finished;
    int unsigned rounds;
    finished = 1'b0;
    rounds   = 0;
    while (!finished && rounds < 8) begin
      tag_entry_t  entry;
      int unsigned kind;
      entry = random_entry();
      kind  = $urandom_range(3, 0);
      rounds++;
      case (kind)
        0: begin
          serve_pass(command, entry, 1'b0, '0, 1'b0, 1'b0, 1'b1);
          finished = 1'b1;
        end
        1: serve_pass(command, entry, 1'b0, '0, 1'b0, 1'b1, 1'b0);
        default: begin
          bit flush;
          bit held;
          line_addr_t line;
          part_t part;
          int unsigned waited;
          flush = kind == 2 || rounds >= 6;
          held = $urandom_range(2, 0) == 0;
          entry.valid = !held || $urandom_range(1, 0) == 1;
          line = {entry.tag, set_t'(command.set)};
          part = entry.part;
          if (held) begin
            holder_valid = 1'b1;
            holder_addr = line_addr_t'({$urandom, $urandom});
            holder_addr[kls_pkg::set_width(Cfg)-1:0] = set_t'(command.set);
            holder_part = part_t'($urandom);
            line = holder_addr;
            part = holder_part;
            behind_holder++;
          end
          serve_pass(command, entry, 1'b0, '0, 1'b0, held, 1'b0);
          waited = 0;
          #1;
          while (!admit_valid && waited < 20) begin
            @(negedge clk);
            #1;
            waited++;
          end
          check(
              admit_valid && admit_addr == line && admit_way == way_t'(command.way) &&
                admit_part == part && !admit_evict,
              $sformatf(
              "admission %b of line %h way %0d part %0d, expected line %h way %0d",
              admit_valid,
              admit_addr,
              admit_way,
              admit_part,
              line,
              command.way
              ));
          repeat ($urandom_range(3, 0)) @(negedge clk);
          admit_ready = 1'b1;
          @(negedge clk);
          admit_ready = 1'b0;
          admissions++;
          repeat ($urandom_range(6, 1)) @(negedge clk);
          check(!done_valid, "answer before the tracker retired");
          if (flush) begin
            flushed = 1'b1;
            @(negedge clk);
            flushed = 1'b0;
            repeat ($urandom_range(4, 0)) @(negedge clk);
          end
          retired = 1'b1;
          @(negedge clk);
          retired  = 1'b0;
          finished = flush;
        end
      endcase
    end
    if (answer) begin
      expect_answer(echo(command, 1'b1), "deletion");
    end else begin
      repeat (3) @(negedge clk);
      check(!busy, "internal deletion left the sequencer busy");
    end
  endtask

  // A deletion from the internal queue, from the suspect table or an uncorrectable entry
  task automatic run_internal();
    kls_pkg::maint_cmd_t command;
    bit                  suspect;
    command = '{
        op: kls_pkg::MaintDelete,
        set: 10'($urandom),
        way: 4'($urandom_range(Ways - 1, 0))
    };
    suspect = $urandom_range(1, 0) == 1;
    @(negedge clk);
    del_valid = 1'b1;
    del_set = set_t'(command.set);
    del_way = way_t'(command.way);
    del_suspect = suspect;
    #1;
    check(del_ready, "internal deletion refused by an empty queue");
    @(negedge clk);
    del_valid = 1'b0;
    suspect_open = suspect;
    suspect_place_set = set_t'(command.set);
    suspect_place_way = way_t'(command.way);
    suspect_expected += int'(suspect);
    internal++;
    run_delete(command, 1'b0);
    suspect_open = 1'b0;
  endtask

  // An eviction offer is taken while idle and ends with the tracker, without an answer
  task automatic run_eviction();
    kls_pkg::maint_cmd_t command;
    tag_entry_t entry;
    int unsigned lowest;
    int unsigned waited;
    way_mask_t ways;
    ways   = way_mask_t'($urandom_range((1 << Ways) - 1, 1));
    lowest = 0;
    while (!ways[lowest]) lowest++;
    command = '{op: kls_pkg::MaintReadTag, set: 10'($urandom), way: 4'(lowest)};
    @(negedge clk);
    evict_valid = 1'b1;
    evict_set   = set_t'(command.set);
    evict_ways  = ways;
    @(negedge clk);
    evict_valid = 1'b0;
    entry = random_entry();
    entry.valid = 1'b1;
    serve_pass(command, entry, 1'b0, '0, 1'b0, 1'b0, 1'b0);
    waited = 0;
    #1;
    while (!admit_valid && waited < 20) begin
      @(negedge clk);
      #1;
      waited++;
    end
    check(
        admit_valid && admit_evict && admit_way == way_t'(lowest) &&
          admit_addr == {entry.tag, set_t'(command.set)},
        "eviction not handed to the tracker with its lowest way");
    admit_ready = 1'b1;
    @(negedge clk);
    admit_ready = 1'b0;
    flushed = 1'b1;
    @(negedge clk);
    flushed = 1'b0;
    retired = 1'b1;
    @(negedge clk);
    retired = 1'b0;
    repeat (3) @(negedge clk);
    check(!busy && !done_valid, "eviction left the sequencer busy or answered it");
  endtask

  // Count every answer, so none comes unasked
  int unsigned answers_seen = 0;

  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      answers_seen++;
    end
  end

  // Expect exactly one suspect report, naming its entry, per suspect deletion
  always @(posedge clk) begin
    if (rst_n && suspect_done) begin
      suspect_seen++;
      check(suspect_open && suspect_set == suspect_place_set && suspect_way == suspect_place_way,
            $sformatf(
            "suspect report for set %0d way %0d, open %b for set %0d way %0d",
            suspect_set,
            suspect_way,
            suspect_open,
            suspect_place_set,
            suspect_place_way
            ));
      suspect_open = 1'b0;
    end
  end

  initial begin
    cmd_valid = 1'b0;
    cmd = '0;
    del_valid = 1'b0;
    del_set = '0;
    del_way = '0;
    del_suspect = 1'b0;
    evict_valid = 1'b0;
    evict_set = '0;
    evict_ways = '0;
    pass_ready = 1'b0;
    result_valid = 1'b0;
    result_entry = '0;
    result_fatal = 1'b0;
    result_map = '0;
    result_map_fatal = 1'b0;
    result_held = 1'b0;
    result_deleted = 1'b0;
    holder_valid = 1'b0;
    holder_addr = '0;
    holder_part = '0;
    admit_ready = 1'b0;
    flushed = 1'b0;
    retired = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int command = 0; command < Commands; command++) begin
      run_command();
      if (command % 25 == 0) begin
        run_eviction();
      end
      if (command % 4 == 0) begin
        run_internal();
      end
    end
    $display("tb_maint: %0d commands answered, %0d map passes, %0d admissions, %0d refused",
             answered, passes, admissions, refused);
    $display("tb_maint: %0d internal deletions, %0d suspect reports of %0d expected", internal,
             suspect_seen, suspect_expected);
    $display("tb_maint: %0d deletions placed behind the holder of their way", behind_holder);
    check(behind_holder > 10, "too few deletions behind a holder");
    check(suspect_seen == suspect_expected && suspect_expected > 10, $sformatf(
          "%0d suspect reports for %0d suspect deletions", suspect_seen, suspect_expected));
    check(answered == Commands && answers_seen == Commands, $sformatf(
          "%0d of %0d commands answered, %0d answers seen", answered, Commands, answers_seen));
    if (errors == 0) begin
      $display("tb_maint: PASS");
    end else begin
      $error("tb_maint: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
