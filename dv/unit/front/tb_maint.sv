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
  logic                       suspect_valid;
  set_t                       suspect_set_in;
  way_t                       suspect_way_in;
  logic                       suspect_ready;
  logic                       pending_valid;
  trk_t                       pending_trk;
  set_t                       pending_set;
  way_t                       pending_way;
  logic                       pending_take;
  logic                       keep_valid;
  trk_t                       keep_trk;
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
  logic                       result_retry;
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
      .suspect_valid_i   (suspect_valid),
      .suspect_set_i     (suspect_set_in),
      .suspect_way_i     (suspect_way_in),
      .suspect_ready_o   (suspect_ready),
      .pending_valid_i   (pending_valid),
      .pending_trk_i     (pending_trk),
      .pending_set_i     (pending_set),
      .pending_way_i     (pending_way),
      .pending_take_o    (pending_take),
      .keep_valid_o      (keep_valid),
      .keep_trk_o        (keep_trk),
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
      .result_retry_i    (result_retry),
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
  int unsigned isolated_runs = 0;
  int unsigned retried = 0;
  int unsigned discarded = 0;
  int unsigned rebuilt = 0;
  bit          expect_isolated = 1'b0;
  bit          expect_discard = 1'b0;
  bit          expect_first = 1'b1;
  part_t       expect_part = '0;
  int unsigned repassed = 0;
  int unsigned evictions_held = 0;
  int unsigned evictions_rescanned = 0;
  bit          keep_open = 1'b0;
  trk_t        keep_expected;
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
                            way_mask_t map, bit map_fatal, bit held, bit deleted, bit retry = 1'b0);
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
        )-1:0] == set_t'(command.set) && pass.way == way_t'(command.way) && pass.maint_op ==
            command.op && pass.txn == '0 && pass.isolated == expect_isolated && pass.discard ==
            expect_discard && pass.first == expect_first && pass.part == expect_part,
        $sformatf(
        "map pass %p for command %p, isolated %b discard %b first %b part %0d expected",
        pass,
        command,
        expect_isolated,
        expect_discard,
        expect_first,
        expect_part
        ));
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
    result_retry = retry;
    #1;
    if (expect_isolated) begin
      check(keep_valid && keep_trk == keep_expected, $sformatf(
            "slot of tracker %0d not kept during the deletion of its entry", keep_expected));
    end
    check(holder_set == set_t'(command.set) && holder_way == way_t'(command.way), $sformatf(
          "holder asked for set %0d way %0d during the pass of set %0d way %0d",
          holder_set,
          holder_way,
          command.set,
          command.way
          ));
    @(negedge clk);
    result_valid = 1'b0;
    result_retry = 1'b0;
    holder_valid = 1'b0;
  endtask

  // Answer a map pass as one that only isolated another entry of its set, so it comes again
  task automatic serve_retry(kls_pkg::maint_cmd_t command);
    serve_pass(command, random_entry(), 1'b0, '0, 1'b0, 1'b0, 1'b0, 1'b1);
    retried++;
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
    expect_first = 1'b1;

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

    // Let some passes only isolate another entry of their set first
    if ($urandom_range(3, 0) == 0) begin
      serve_retry(command);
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

  // Wait up to 20 cycles for an admission
  task automatic wait_admission();
    int unsigned waited;
    waited = 0;
    #1;
    while (!admit_valid && waited < 20) begin
      @(negedge clk);
      #1;
      waited++;
    end
  endtask

  // Admit the deletion's line to the modelled tracker and retire it, flushed or not
  task automatic admit_and_retire(kls_pkg::maint_cmd_t command, line_addr_t line, part_t part,
                                  bit flush);
    wait_admission();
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
    retired = 1'b0;
  endtask

  // A deletion: a valid line, or the line of the tracker that holds the way, goes to the tracker
  // until it is flushed, and a way whose holder has gone is looked at again. The deletion of an
  // isolated entry may also find it uncorrectable, and then takes the line of its retired holder,
  // or discards the entry with one more pass when no holder is named.
  task automatic run_delete(kls_pkg::maint_cmd_t command, bit answer);
    bit finished;
    int unsigned rounds;
    finished = 1'b0;
    rounds = 0;
    expect_discard = 1'b0;
    expect_first = 1'b1;
    while (!finished && rounds < 8) begin
      tag_entry_t  entry;
      int unsigned kind;
      entry = random_entry();
      kind  = $urandom_range(expect_isolated ? 6 : 4, 0);
      rounds++;
      if (rounds >= 6) begin
        kind = 0;
      end
      case (kind)
        0: begin
          serve_pass(command, entry, 1'b0, '0, 1'b0, 1'b0, 1'b1);
          finished = 1'b1;
        end
        1: begin
          serve_pass(command, entry, 1'b0, '0, 1'b0, 1'b1, 1'b0);
          expect_first = 1'b0;
          repassed++;
        end
        2: serve_retry(command);
        5: begin
          bit flush;
          flush = rounds >= 6 || $urandom_range(1, 0) == 1;
          entry.valid = 1'b0;
          holder_valid = 1'b1;
          holder_addr = line_addr_t'({$urandom, $urandom});
          holder_addr[kls_pkg::set_width(Cfg)-1:0] = set_t'(command.set);
          holder_part = part_t'($urandom);
          rebuilt++;
          serve_pass(command, entry, 1'b1, '0, 1'b0, 1'b0, 1'b0);
          expect_first = 1'b0;
          admit_and_retire(command, holder_addr, holder_part, flush);
          finished = flush;
          repassed += !flush;
        end
        6: begin
          entry.valid = 1'b0;
          serve_pass(command, entry, 1'b1, '0, 1'b0, 1'b0, 1'b0);
          expect_first   = 1'b0;
          expect_discard = 1'b1;
          discarded++;
        end
        default: begin
          bit flush;
          bit held;
          line_addr_t line;
          part_t part;
          flush = kind == 3 || rounds >= 6;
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
          expect_first = 1'b0;
          admit_and_retire(command, line, part, flush);
          finished = flush;
          repassed += !flush;
        end
      endcase
    end
    if (answer) begin
      expect_answer(echo(command, 1'b1), "deletion");
    end else begin
      repeat (3) @(negedge clk);
      check(!busy, "internal deletion left the sequencer busy");
    end
    expect_discard = 1'b0;
    expect_first   = 1'b1;
  endtask

  // A deletion from the suspect table, held there until taken
  task automatic run_suspect();
    kls_pkg::maint_cmd_t command;
    int unsigned waited;
    command = '{
        op: kls_pkg::MaintDelete,
        set: 10'($urandom),
        way: 4'($urandom_range(Ways - 1, 0))
    };
    @(negedge clk);
    suspect_valid = 1'b1;
    suspect_set_in = set_t'(command.set);
    suspect_way_in = way_t'(command.way);
    waited = 0;
    #1;
    while (!suspect_ready && waited < 20) begin
      @(negedge clk);
      #1;
      waited++;
    end
    check(suspect_ready, "suspect deletion not taken by an idle sequencer");
    @(negedge clk);
    suspect_valid = 1'b0;
    suspect_open = 1'b1;
    suspect_place_set = set_t'(command.set);
    suspect_place_way = way_t'(command.way);
    suspect_expected++;
    internal++;
    run_delete(command, 1'b0);
    suspect_open = 1'b0;
  endtask

  // The deletion of an entry isolated while held, offered by its retired holder
  // The holder's slot must stay kept until the deletion ends, and nothing is answered or reported
  // to the suspect table.
  task automatic run_isolated();
    kls_pkg::maint_cmd_t command;
    int unsigned waited;
    command = '{
        op: kls_pkg::MaintDelete,
        set: 10'($urandom),
        way: 4'($urandom_range(Ways - 1, 0))
    };
    keep_expected = trk_t'($urandom_range(MaintTracker - 1, 0));
    @(negedge clk);
    pending_valid = 1'b1;
    pending_trk = keep_expected;
    pending_set = set_t'(command.set);
    pending_way = way_t'(command.way);
    waited = 0;
    #1;
    while (!pending_take && waited < 20) begin
      @(negedge clk);
      #1;
      waited++;
    end
    check(pending_take, "isolated entry's deletion not taken by an idle sequencer");
    @(negedge clk);
    pending_valid = 1'b0;
    keep_open = 1'b1;
    expect_isolated = 1'b1;
    isolated_runs++;
    internal++;
    run_delete(command, 1'b0);
    expect_isolated = 1'b0;
    keep_open = 1'b0;
  endtask

  // Keep a holder's slot only for the deletion that uses it
  always @(posedge clk) begin
    if (rst_n && keep_valid) begin
      check(keep_open && keep_trk == keep_expected, $sformatf(
            "slot of tracker %0d kept, open %b for tracker %0d", keep_trk, keep_open, keep_expected
            ));
    end
  end

  // Drop each request of the priority case in the cycle after it is taken
  bit auto_drop = 1'b0;
  bit cmd_taken = 1'b0;
  bit suspect_taken = 1'b0;
  bit pending_taken = 1'b0;

  always @(posedge clk) begin
    if (rst_n && auto_drop) begin
      cmd_taken <= cmd_taken || (cmd_valid && cmd_ready);
      suspect_taken <= suspect_taken || (suspect_valid && suspect_ready);
      pending_taken <= pending_taken || (pending_valid && pending_take);
    end
  end

  always @(negedge clk) begin
    if (auto_drop) begin
      if (cmd_taken) cmd_valid = 1'b0;
      if (suspect_taken) suspect_valid = 1'b0;
      if (pending_taken) pending_valid = 1'b0;
    end
  end

  // Take every source in turn when all wait together: isolated entries, the suspect table, then
  // register commands
  task automatic run_priority();
    kls_pkg::maint_cmd_t command;
    kls_pkg::maint_cmd_t suspect_command;
    kls_pkg::maint_cmd_t isolated_command;
    int unsigned waited;
    command = '{op: kls_pkg::MaintDelete, set: 10'(11), way: 4'(1)};
    suspect_command = '{op: kls_pkg::MaintDelete, set: 10'(22), way: 4'(2)};
    isolated_command = '{op: kls_pkg::MaintDelete, set: 10'(33), way: 4'(3)};
    @(negedge clk);
    auto_drop = 1'b1;
    cmd_taken = 1'b0;
    suspect_taken = 1'b0;
    pending_taken = 1'b0;
    cmd_valid = 1'b1;
    cmd = command;
    suspect_valid = 1'b1;
    suspect_set_in = set_t'(suspect_command.set);
    suspect_way_in = way_t'(suspect_command.way);
    pending_valid = 1'b1;
    pending_trk = trk_t'(5);
    pending_set = set_t'(isolated_command.set);
    pending_way = way_t'(isolated_command.way);
    keep_expected = trk_t'(5);
    keep_open = 1'b1;
    expect_isolated = 1'b1;
    serve_pass(isolated_command, random_entry(), 1'b0, '0, 1'b0, 1'b0, 1'b1);
    expect_isolated = 1'b0;
    waited = 0;
    while (keep_valid && waited < 10) begin
      @(negedge clk);
      waited++;
    end
    keep_open = 1'b0;
    suspect_open = 1'b1;
    suspect_place_set = set_t'(suspect_command.set);
    suspect_place_way = way_t'(suspect_command.way);
    suspect_expected++;
    serve_pass(suspect_command, random_entry(), 1'b0, '0, 1'b0, 1'b0, 1'b1);
    serve_pass(command, random_entry(), 1'b0, '0, 1'b0, 1'b0, 1'b1);
    expect_answer(echo(command, 1'b1), "command behind internal deletions");
    check(cmd_taken && suspect_taken && pending_taken, "a request of the priority case not taken");
    auto_drop = 1'b0;
  endtask

  // Wait for the eviction's admission and check its line, way and partition
  task automatic expect_evict_admission(way_t way, line_addr_t line, part_t part);
    wait_admission();
    check(
        admit_valid && admit_evict && admit_way == way && admit_addr == line && admit_part == part,
        $sformatf(
        "eviction admission %b of line %h way %0d part %0d, expected line %h way %0d part %0d",
        admit_valid,
        admit_addr,
        admit_way,
        admit_part,
        line,
        way,
        part
        ));
    if (!admit_valid) return;
    admit_ready = 1'b1;
    @(negedge clk);
    admit_ready = 1'b0;
  endtask

  // Retire the eviction's tracker, flushed or after its line left the way
  task automatic retire_eviction(bit flush);
    repeat ($urandom_range(4, 1)) @(negedge clk);
    check(!done_valid, "eviction answered");
    if (flush) begin
      flushed = 1'b1;
      @(negedge clk);
      flushed = 1'b0;
    end
    retired = 1'b1;
    @(negedge clk);
    retired = 1'b0;
  endtask

  // An eviction offer is taken while idle and ends with the tracker, without an answer
  // A way held at the tag read still goes to the tracker, which waits there behind the holder. A
  // tracker that retires without a flush makes the sequencer read the set again for the line's
  // partition and evict the lowest way that this read offers, if any.
  task automatic run_eviction();
    kls_pkg::maint_cmd_t command;
    tag_entry_t entry;
    int unsigned lowest;
    way_mask_t ways;
    bit held;
    bit left;
    ways   = way_mask_t'($urandom_range((1 << Ways) - 1, 1));
    lowest = 0;
    while (!ways[lowest]) lowest++;
    command = '{op: kls_pkg::MaintReadTag, set: 10'($urandom), way: 4'(lowest)};
    held = $urandom_range(1, 0) == 1;
    left = $urandom_range(1, 0) == 1;
    expect_first = 1'b1;
    expect_part = '0;
    @(negedge clk);
    evict_valid = 1'b1;
    evict_set   = set_t'(command.set);
    evict_ways  = ways;
    @(negedge clk);
    evict_valid = 1'b0;
    entry = random_entry();
    entry.valid = 1'b1;
    serve_pass(command, entry, 1'b0, '0, 1'b0, held, 1'b0);
    evictions_held += held;
    expect_evict_admission(way_t'(lowest), {entry.tag, set_t'(command.set)}, entry.part);
    retire_eviction(!left);

    // Read the set again when the line left the way
    if (left) begin
      way_mask_t  stale;
      tag_entry_t next;
      stale = $urandom_range(2, 0) != 0 ? way_mask_t'($urandom) : '0;
      evictions_rescanned++;
      expect_part = entry.part;
      evict_ways  = stale;
      serve_pass(command, random_entry(), 1'b0, '0, 1'b0, 1'b0, 1'b0);
      expect_part = '0;
      if (stale != '0) begin
        lowest = 0;
        while (!stale[lowest]) lowest++;
        command.way = 4'(lowest);
        next = random_entry();
        next.valid = 1'b1;
        serve_pass(command, next, 1'b0, '0, 1'b0, 1'b0, 1'b0);
        expect_evict_admission(way_t'(lowest), {next.tag, set_t'(command.set)}, next.part);
        retire_eviction(1'b1);
      end
    end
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
    suspect_valid = 1'b0;
    suspect_set_in = '0;
    suspect_way_in = '0;
    pending_valid = 1'b0;
    pending_trk = '0;
    pending_set = '0;
    pending_way = '0;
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
    result_retry = 1'b0;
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
      if (command % 5 == 0) begin
        run_eviction();
      end
      if (command % 4 == 0) begin
        run_suspect();
      end
      if (command % 4 == 2) begin
        run_isolated();
      end
      if (command == Commands / 2) begin
        run_priority();
      end
    end
    $display("tb_maint: %0d commands answered, %0d map passes, %0d admissions, %0d refused",
             answered, passes, admissions, refused);
    $display("tb_maint: %0d internal deletions, %0d suspect reports of %0d expected", internal,
             suspect_seen, suspect_expected);
    $display("tb_maint: %0d deletions placed behind the holder of their way", behind_holder);
    $display("tb_maint: %0d isolated entries' deletions, %0d rebuilt from a holder, %0d discarded",
             isolated_runs, rebuilt, discarded);
    $display("tb_maint: %0d passes retried after an isolation", retried);
    $display("tb_maint: %0d deletions passed again after their first pass", repassed);
    $display("tb_maint: %0d evictions of a held way, %0d read again after the line left",
             evictions_held, evictions_rescanned);
    check(repassed > 20, $sformatf("too few deletions passed again (%0d)", repassed));
    check(evictions_held > 10 && evictions_rescanned > 10, $sformatf(
          "too few evictions of held ways (%0d) or read again (%0d)",
          evictions_held,
          evictions_rescanned
          ));
    check(behind_holder > 10, "too few deletions behind a holder");
    check(isolated_runs > 50 && rebuilt > 10 && discarded > 10 && retried > 50, $sformatf(
          "too few isolated deletions (%0d), rebuilds (%0d), discards (%0d) or retries (%0d)",
          isolated_runs,
          rebuilt,
          discarded,
          retried
          ));
    check(suspect_seen == suspect_expected && suspect_expected > 10, $sformatf(
          "%0d suspect reports for %0d suspect deletions", suspect_seen, suspect_expected));
    check(answered == Commands + 1 && answers_seen == Commands + 1, $sformatf(
          "%0d of %0d commands answered, %0d answers seen", answered, Commands + 1, answers_seen));
    if (errors == 0) begin
      $display("tb_maint: PASS");
    end else begin
      $error("tb_maint: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
