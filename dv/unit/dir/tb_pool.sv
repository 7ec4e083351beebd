// Sharer pool and pool credit testbench
`include "kls_unit.svh"

module tb_pool #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall
);

  localparam int unsigned Entries = Cfg.pool_entries;
  localparam int unsigned Partitions = Cfg.partitions;
  localparam int unsigned Cores = Cfg.cores;
  localparam int unsigned IndexWidth = kls_pkg::pool_index_width(Cfg);
  localparam int unsigned PartWidth = kls_pkg::part_width(Cfg);
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned QuotaWidth = 11;
  localparam int unsigned CodeWidth = Cores + kls_lib_pkg::kls_secded_check_width(Cores);
  localparam int unsigned MaxCredits = Cfg.trackers;
  localparam int unsigned MinCreditAge = 2;
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned WatchdogCycles = 400000;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [PartWidth-1:0] part_t;
  typedef logic [Cores-1:0] vector_t;
  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [QuotaWidth-1:0] quota_t;

  // Quota patterns
  typedef enum int unsigned {
    QuotaKeep,
    QuotaAll,
    QuotaHalf,
    QuotaSmall,
    QuotaRandom
  } quota_mode_e;

  // Percent chance of each event in a cycle, per mille for quota changes
  typedef struct {
    int unsigned request;
    int unsigned give_back;
    int unsigned convert;
    int unsigned release_entry;
    int unsigned read;
    int unsigned rewrite;
    int unsigned flip;
    int unsigned quota_change;
    quota_mode_e quota_mode;
    int unsigned first_part;
  } knobs_t;

  logic clk;
  logic rst_n;

  // Pool ports
  logic read;
  index_t read_index;
  logic read_valid;
  vector_t read_vector;
  logic read_corrected;
  logic read_uncorrectable;
  logic write;
  index_t write_index;
  vector_t write_vector;
  logic take_valid;
  index_t take_index;
  logic take;
  logic free;
  index_t free_index;
  logic [CountWidth-1:0] free_count;

  // Credit ports
  logic [Partitions-1:0][QuotaWidth-1:0] quota;
  logic [Partitions-1:0] available;
  logic request;
  part_t request_part;
  logic grant;
  logic give_back;
  part_t give_back_part;
  logic convert;
  part_t convert_part;
  part_t free_part;
  logic [Partitions-1:0][QuotaWidth-1:0] held;

  kls_pool #(
      .Cfg(Cfg)
  ) dut_pool (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .read_i              (read),
      .read_index_i        (read_index),
      .read_valid_o        (read_valid),
      .read_vector_o       (read_vector),
      .read_corrected_o    (read_corrected),
      .read_uncorrectable_o(read_uncorrectable),
      .write_i             (write),
      .write_index_i       (write_index),
      .write_vector_i      (write_vector),
      .take_valid_o        (take_valid),
      .take_index_o        (take_index),
      .take_i              (take),
      .free_i              (free),
      .free_index_i        (free_index),
      .free_count_o        (free_count)
  );

  kls_pool_credit #(
      .Cfg(Cfg)
  ) dut_credit (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .quota_i       (quota),
      .available_o   (available),
      .request_i     (request),
      .request_part_i(request_part),
      .grant_o       (grant),
      .return_i      (give_back),
      .return_part_i (give_back_part),
      .convert_i     (convert),
      .convert_part_i(convert_part),
      .free_i        (free),
      .free_part_i   (free_part),
      .held_o        (held)
  );

  // Clock and watchdog
  `KLS_UNIT_WATCHDOG("tb_pool", WatchdogCycles)

  // Random numbers from the simulator's seed
  int unsigned rng_state;

  function automatic int unsigned random_word();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return random_word() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return random_below(100) < percent;
  endfunction

  function automatic vector_t random_vector();
    vector_t vector;
    for (int unsigned bit_index = 0; bit_index < Cores; bit_index++) begin
      vector[bit_index] = random_word() [7];
    end
    return vector;
  endfunction

  // Reference model of the pool
  bit          model_free       [   Entries];
  bit          model_used_before[   Entries];
  bit          model_written    [   Entries];
  vector_t     model_vector     [   Entries];
  int unsigned model_flips      [   Entries];
  int unsigned model_owner      [   Entries];
  int unsigned model_free_count;
  bit          model_freed_last;
  int unsigned held_list        [         $];

  // Reference model of the credits
  int unsigned model_held       [Partitions];
  int unsigned model_outstanding[Partitions];
  quota_t      quota_seen_last  [Partitions];
  quota_t      quota_seen_before[Partitions];
  bit          quota_below_use  [Partitions];
  int unsigned credit_part      [         $];
  int unsigned credit_cycle     [         $];

  // Reads in flight, oldest first
  typedef struct {
    int unsigned due;
    int unsigned index;
    vector_t     vector;
    bit          corrected;
    bit          uncorrectable;
  } read_expect_t;

  read_expect_t reads_in_flight[$];

  // Write for the entry taken in the previous cycle
  bit pending_write;
  int unsigned pending_index;

  // Tallies
  int unsigned checks;
  int unsigned failures;
  int unsigned grants;
  int unsigned refused_quota;
  int unsigned refused_spare;
  int unsigned grants_oversubscribed;
  int unsigned takes;
  int unsigned takes_reused;
  int unsigned frees;
  int unsigned returns;
  int unsigned quota_drops;
  int unsigned clean_reads;
  int unsigned corrected_reads;
  int unsigned uncorrectable_reads;
  int unsigned empty_cycles;
  int unsigned spill_fetches;
  int unsigned spills_early;

  `KLS_UNIT_FAIL("tb_pool")

  function automatic int unsigned outstanding_total();
    int unsigned total;
    total = 0;
    for (int unsigned part = 0; part < Partitions; part++) begin
      total += model_outstanding[part];
    end
    return total;
  endfunction

  function automatic int unsigned quota_total();
    int unsigned total;
    total = 0;
    for (int unsigned part = 0; part < Partitions; part++) begin
      total += quota_seen_before[part];
    end
    return total;
  endfunction

  // Expect a credit where use is under the quota seen two cycles ago and an unclaimed entry exists
  function automatic bit quota_room(int unsigned part);
    return model_held[part] + model_outstanding[part] < quota_seen_before[part];
  endfunction

  function automatic bit spare_room();
    return model_free_count > outstanding_total();
  endfunction

  function automatic bit expect_available(int unsigned part);
    return quota_room(part) && spare_room();
  endfunction

  // Draw new quotas
  function automatic void draw_quotas(quota_mode_e mode);
    int unsigned kind;
    for (int unsigned part = 0; part < Partitions; part++) begin
      case (mode)
        QuotaAll: quota[part] = quota_t'(Entries);
        QuotaHalf: quota[part] = quota_t'(Entries / 2);
        QuotaSmall: quota[part] = quota_t'(random_below(6));
        QuotaRandom: begin
          kind = random_below(4);
          case (kind)
            0: quota[part] = quota_t'(random_below(4));
            1: quota[part] = quota_t'(random_below(Entries / Partitions + 1));
            2: quota[part] = quota_t'(random_below(Entries + 1));
            default: quota[part] = quota_t'(random_word());
          endcase
        end
        default: ;
      endcase
    end
  endfunction

  // Compare the registered outputs with the model at the start of a cycle
  task automatic check_state();
    checks++;
    if (free_count !== CountWidth'(model_free_count)) begin
      fail($sformatf("free count %0d, expected %0d", free_count, model_free_count));
    end
    for (int unsigned part = 0; part < Partitions; part++) begin
      checks++;
      if (held[part] !== QuotaWidth'(model_held[part])) begin
        fail($sformatf("partition %0d holds %0d, expected %0d", part, held[part], model_held[part]
             ));
      end
      checks++;
      if (available[part] !== expect_available(part)) begin
        fail($sformatf(
             "partition %0d credit bit %b, expected %b (held %0d, credits %0d, quota %0d, free %0d, all credits %0d)",
             part,
             available[part],
             expect_available(
                 part
             ),
             model_held[part],
             model_outstanding[part],
             quota_seen_before[part],
             model_free_count,
             outstanding_total()
             ));
      end
      checks++;
      if (32'(held[part]) + model_outstanding[part] > quota_seen_before[part] &&
          !quota_below_use[part]) begin
        fail($sformatf(
             "partition %0d holds %0d with %0d credits past its quota %0d",
             part,
             held[part],
             model_outstanding[part],
             quota_seen_before[part]
             ));
      end
    end

    // An index freed in the last cycle may still be on its way to the ready queue
    checks++;
    if (cycle >= 1 && model_free_count > 32'(model_freed_last) && take_valid !== 1'b1) begin
      fail($sformatf("no index ready with %0d free", model_free_count));
    end
    if (take_valid === 1'b1) begin
      checks++;
      if (!model_free[take_index]) begin
        fail($sformatf("ready index %0d is in use", take_index));
      end
    end else if (take_valid !== 1'b0) begin
      fail("take valid unknown");
    end

    // Read results
    checks++;
    if (reads_in_flight.size() != 0 && reads_in_flight[0].due == cycle) begin
      read_expect_t expected;
      expected = reads_in_flight.pop_front();
      if (read_valid !== 1'b1 || read_vector !== expected.vector ||
          read_corrected !== expected.corrected ||
          read_uncorrectable !== expected.uncorrectable) begin
        fail($sformatf(
             "read of %0d gave valid %b vector %h corrected %b uncorrectable %b, expected %h %b %b",
             expected.index,
             read_valid,
             read_vector,
             read_corrected,
             read_uncorrectable,
             expected.vector,
             expected.corrected,
             expected.uncorrectable
             ));
      end
    end else if (read_valid !== 1'b0 || read_corrected !== 1'b0 || read_uncorrectable !== 1'b0) begin
      fail($sformatf(
           "read outputs %b %b %b without a read", read_valid, read_corrected, read_uncorrectable));
    end
  endtask

  // Pick a credit old enough for the event, or return -1
  function automatic int pick_credit(int unsigned min_age, int skip);
    int candidates[$];
    for (int slot = 0; slot < credit_part.size(); slot++) begin
      if (slot != skip && cycle >= credit_cycle[slot] + min_age) begin
        candidates.push_back(slot);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[random_below(candidates.size())];
  endfunction

  // Pick an entry that is held and written, or return -1
  function automatic int pick_held(int unsigned avoid);
    int slot;
    if (held_list.size() == 0) begin
      return -1;
    end
    slot = int'(random_below(held_list.size()));
    if (!model_written[held_list[slot]] || (pending_write && held_list[slot] == avoid)) begin
      return -1;
    end
    return slot;
  endfunction

  // Flip one or two distinct bits of a code word
  function automatic code_t random_flips(int unsigned count);
    code_t flips;
    int unsigned first;
    int unsigned second;
    flips  = '0;
    first  = random_below(CodeWidth);
    second = (first + 1 + random_below(CodeWidth - 1)) % CodeWidth;
    if (count >= 1) flips[first] = 1'b1;
    if (count >= 2) flips[second] = 1'b1;
    return flips;
  endfunction

  // Run one cycle of random traffic
  code_t forced_word;

  task automatic step(knobs_t knobs, int directed_write = -1, code_t directed_flips = '0,
                      int directed_read = -1);
    int credit_slot;
    int return_slot;
    int held_slot;
    int unsigned part;
    int unsigned taken_index;
    int unsigned freed_index;
    int unsigned read_target;
    int unsigned now;
    int unsigned write_flip_count;
    vector_t new_vector;
    code_t flips;
    bit expect_grant;
    bit do_write;
    int unsigned write_target;
    quota_t quota_before_shift[Partitions];

    now = cycle;
    check_state();

    // Idle inputs
    request = 1'b0;
    request_part = '0;
    give_back = 1'b0;
    give_back_part = '0;
    convert = 1'b0;
    convert_part = '0;
    take = 1'b0;
    free = 1'b0;
    free_index = '0;
    free_part = '0;
    read = 1'b0;
    read_index = '0;
    write = 1'b0;
    write_index = '0;
    write_vector = '0;

    // Quota changes
    if (knobs.quota_mode != QuotaKeep && random_below(1000) < knobs.quota_change) begin
      draw_quotas(knobs.quota_mode);
    end

    // Credit request at admission
    if (credit_part.size() < MaxCredits && chance(knobs.request)) begin
      part = chance(knobs.first_part) ? 0 : random_below(Partitions);
      request = 1'b1;
      request_part = part_t'(part);
    end

    // Credit returned unused
    return_slot = -1;
    if (chance(knobs.give_back)) begin
      return_slot = pick_credit(1, -1);
      if (return_slot >= 0) begin
        give_back = 1'b1;
        give_back_part = part_t'(credit_part[return_slot]);
      end
    end

    // Credit converted with the ready index
    credit_slot = -1;
    if (chance(knobs.convert)) begin
      credit_slot = pick_credit(MinCreditAge, return_slot);
      if (credit_slot >= 0) begin
        if (take_valid !== 1'b1) begin
          fail($sformatf("credit of partition %0d finds no index ready", credit_part[credit_slot]));
          credit_slot = -1;
        end else begin
          convert = 1'b1;
          convert_part = part_t'(credit_part[credit_slot]);
          take = 1'b1;
          taken_index = take_index;
        end
      end
    end

    // Entry freed
    held_slot = -1;
    if (chance(knobs.release_entry)) begin
      held_slot = pick_held(pending_index);
      if (held_slot >= 0) begin
        free = 1'b1;
        free_index = index_t'(held_list[held_slot]);
        free_part = part_t'(model_owner[held_list[held_slot]]);
      end
    end

    // Vector read, mostly of held entries
    if (directed_read >= 0) begin
      read = 1'b1;
      read_index = index_t'(directed_read);
    end else if (chance(knobs.read)) begin
      if (held_list.size() != 0 && chance(70)) begin
        read_target = held_list[random_below(held_list.size())];
      end else begin
        read_target = random_below(Entries);
      end
      if (model_written[read_target]) begin
        read = 1'b1;
        read_index = index_t'(read_target);
      end
    end

    // Write of last cycle's entry, else a rewrite of a held entry
    do_write = 1'b0;
    write_target = 0;
    if (pending_write) begin
      do_write = 1'b1;
      write_target = pending_index;
    end else if (directed_write >= 0) begin
      do_write = 1'b1;
      write_target = directed_write;
    end else if (chance(knobs.rewrite) && held_list.size() != 0) begin
      do_write = 1'b1;
      write_target = held_list[random_below(held_list.size())];
    end
    write_flip_count = 0;
    flips = '0;
    new_vector = random_vector();
    if (do_write) begin
      write = 1'b1;
      write_index = index_t'(write_target);
      write_vector = new_vector;
      if (directed_write >= 0 && write_target == directed_write) begin
        flips = directed_flips;
        write_flip_count = $countones(directed_flips);
      end else if (chance(knobs.flip)) begin
        write_flip_count = 1 + random_below(2);
        flips = random_flips(write_flip_count);
      end
    end

    // Check the grant
    #1;
    expect_grant = request && expect_available(request_part);
    checks++;
    if (grant !== expect_grant) begin
      fail($sformatf("grant %b for partition %0d, expected %b", grant, request_part, expect_grant));
    end
    if (request && !expect_grant) begin
      if (!quota_room(request_part) && spare_room()) refused_quota++;
      if (quota_room(request_part) && !spare_room()) refused_spare++;
    end
    if (expect_grant && quota_total() > Entries) begin
      grants_oversubscribed++;
    end

    // Corrupt the stored word on its way into the array
    if (flips != '0) begin
      forced_word = dut_pool.ram_wdata ^ flips;
      force dut_pool.ram_wdata = forced_word;
    end

    // Expected read result, from the contents before this cycle's write
    if (read) begin
      read_expect_t expected;
      expected.due = now + ReadLatency;
      expected.index = read_index;
      expected.corrected = (model_flips[read_index] == 1);
      expected.uncorrectable = (model_flips[read_index] >= 2);
      expected.vector = expected.uncorrectable ? '1 : model_vector[read_index];
      reads_in_flight.push_back(expected);
      if (expected.uncorrectable) uncorrectable_reads++;
      else if (expected.corrected) corrected_reads++;
      else clean_reads++;
    end

    if (dut_pool.fetch_q === 1'b1) begin
      spill_fetches++;
    end
    if (dut_pool.spill_write === 1'b1 && dut_pool.fresh_left === 1'b1) begin
      spills_early++;
    end
    if (model_free_count == 0) begin
      empty_cycles++;
    end

    @(posedge clk);
    #1;
    if (flips != '0) begin
      release dut_pool.ram_wdata;
    end

    // Update the model with this cycle's events
    model_freed_last = free;
    for (int unsigned part_index = 0; part_index < Partitions; part_index++) begin
      quota_before_shift[part_index] = quota_seen_before[part_index];
      quota_seen_before[part_index]  = quota_seen_last[part_index];
    end
    if (expect_grant) begin
      grants++;
      model_outstanding[request_part]++;
      credit_part.push_back(request_part);
      credit_cycle.push_back(now);
    end
    if (give_back) begin
      returns++;
      model_outstanding[give_back_part]--;
    end
    pending_write = 1'b0;
    if (convert) begin
      takes++;
      if (model_used_before[taken_index]) takes_reused++;
      model_outstanding[convert_part]--;
      model_held[convert_part]++;
      model_free[taken_index] = 1'b0;
      model_used_before[taken_index] = 1'b1;
      model_written[taken_index] = 1'b0;
      model_owner[taken_index] = convert_part;
      model_free_count--;
      held_list.push_back(taken_index);
      pending_write = 1'b1;
      pending_index = taken_index;
    end
    if (free) begin
      frees++;
      freed_index = free_index;
      model_held[free_part]--;
      model_free[freed_index] = 1'b1;
      model_free_count++;
      held_list.delete(held_slot);
    end
    if (write) begin
      model_vector[write_index]  = write_vector;
      model_flips[write_index]   = write_flip_count;
      model_written[write_index] = 1'b1;
    end

    // Remove used credits, later slot first
    if (credit_slot >= 0 && return_slot >= 0 && credit_slot > return_slot) begin
      credit_part.delete(credit_slot);
      credit_cycle.delete(credit_slot);
      credit_slot = -1;
    end
    if (return_slot >= 0) begin
      credit_part.delete(return_slot);
      credit_cycle.delete(return_slot);
    end
    if (credit_slot >= 0) begin
      credit_part.delete(credit_slot);
      credit_cycle.delete(credit_slot);
    end

    // Note quotas lowered below use, which the unit lets run down
    for (int unsigned part_index = 0; part_index < Partitions; part_index++) begin
      if (model_held[part_index] + model_outstanding[part_index] <=
          quota_seen_before[part_index]) begin
        quota_below_use[part_index] = 1'b0;
      end else if (quota_seen_before[part_index] < quota_before_shift[part_index]) begin
        if (!quota_below_use[part_index]) quota_drops++;
        quota_below_use[part_index] = 1'b1;
      end
      quota_seen_last[part_index] = quota[part_index];
    end

    @(negedge clk);
  endtask

  task automatic run(knobs_t knobs, int unsigned cycles);
    for (int unsigned index = 0; index < cycles; index++) begin
      step(knobs);
    end
  endtask

  function automatic knobs_t knobs(int unsigned request_percent, int unsigned give_back_percent,
                                   int unsigned convert_percent, int unsigned release_percent,
                                   int unsigned read_percent, int unsigned flip_percent,
                                   int unsigned quota_permille, quota_mode_e mode);
    knobs_t result;
    result.request = request_percent;
    result.give_back = give_back_percent;
    result.convert = convert_percent;
    result.release_entry = release_percent;
    result.read = read_percent;
    result.rewrite = 20;
    result.flip = flip_percent;
    result.quota_change = quota_permille;
    result.quota_mode = mode;
    result.first_part = 0;
    return result;
  endfunction

  task automatic report(string phase);
    $display(
        "tb_pool: %s done at cycle %0d, free %0d, grants %0d, takes %0d, frees %0d, %0d failures",
        phase, cycle, model_free_count, grants, takes, frees, failures);
  endtask

  task automatic require(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endtask

  // Credit timing after a pass commits
  // The tag pipeline decides a free or a credit return at the S3 commit and drives it to the
  // units from S4, one cycle later. Expected grants come from the rule that such an entry or
  // credit counts for new credits from the second cycle after the commit.
  localparam int unsigned CommitToUnit = 1;
  localparam int unsigned CountFromCommit = 2;

  typedef enum int unsigned {
    PassNone,
    PassFree,
    PassReturn
  } pass_e;

  int unsigned timing_quota;
  int unsigned timing_use;
  int unsigned timing_spare;
  int unsigned timing_release_due[$];
  int unsigned timing_entries[$];
  int unsigned timing_credit_cycles[$];
  pass_e timing_pass_queue[$];
  int unsigned timing_pass_due[$];
  int unsigned timing_grant_cycle;
  int unsigned timing_grants;
  int unsigned timing_seen_cycle;
  int unsigned timing_seen;
  int unsigned timing_freed;

  function automatic bit timing_expect_grant();
    return timing_use < timing_quota && timing_spare != 0;
  endfunction

  // Drive one cycle of the phase and check its grant
  task automatic timing_cycle(bit want_credit, pass_e commit_pass, bit convert_credit);
    bit expect_grant;
    pass_e unit_pass;
    int unsigned taken_index;

    // Count the releases that are due from this cycle
    while (timing_release_due.size() != 0 && timing_release_due[0] <= cycle) begin
      void'(timing_release_due.pop_front());
      timing_use--;
      timing_spare++;
    end

    // Idle inputs
    request = 1'b0;
    request_part = '0;
    give_back = 1'b0;
    give_back_part = '0;
    convert = 1'b0;
    convert_part = '0;
    take = 1'b0;
    free = 1'b0;
    free_index = '0;
    free_part = '0;
    read = 1'b0;
    write = 1'b0;

    // A pass that committed earlier reaches the units at S4
    if (commit_pass != PassNone) begin
      timing_pass_queue.push_back(commit_pass);
      timing_pass_due.push_back(cycle + CommitToUnit);
      timing_release_due.push_back(cycle + CountFromCommit);
    end
    unit_pass = PassNone;
    if (timing_pass_due.size() != 0 && timing_pass_due[0] == cycle) begin
      void'(timing_pass_due.pop_front());
      unit_pass = timing_pass_queue.pop_front();
    end
    if (unit_pass == PassFree) begin
      free = 1'b1;
      free_index = index_t'(timing_entries.pop_front());
    end else if (unit_pass == PassReturn) begin
      give_back = 1'b1;
      void'(timing_credit_cycles.pop_front());
    end

    // Convert the oldest credit with the ready index
    if (convert_credit) begin
      if (timing_credit_cycles.size() == 0 || cycle < timing_credit_cycles[0] + MinCreditAge) begin
        fail("credit timing: no credit old enough to convert");
      end else if (take_valid !== 1'b1) begin
        fail($sformatf(
             "credit timing: no index ready for the credit granted at cycle %0d",
             timing_credit_cycles[0]
             ));
      end else begin
        void'(timing_credit_cycles.pop_front());
        convert = 1'b1;
        take = 1'b1;
        taken_index = take_index;
        timing_entries.push_back(taken_index);
      end
    end

    request = want_credit;
    #1;
    expect_grant = want_credit && timing_expect_grant();
    checks++;
    if (grant !== expect_grant) begin
      fail($sformatf(
           "credit timing: grant %b, expected %b (use %0d of quota %0d, spare %0d)",
           grant,
           expect_grant,
           timing_use,
           timing_quota,
           timing_spare
           ));
    end
    if (grant === 1'b1) begin
      timing_seen++;
      timing_seen_cycle = cycle;
    end
    if (expect_grant) begin
      timing_use++;
      timing_spare--;
      timing_grants++;
      timing_grant_cycle = cycle;
      timing_credit_cycles.push_back(cycle);
    end

    @(posedge clk);
    #1;
    @(negedge clk);
  endtask

  // Request in every cycle around one commit and expect the grant in exactly one of them
  // With convert_new set, the new credit is converted at its earliest cycle, where the index in
  // expect_index (if any) must be the one ready.
  task automatic timing_window(pass_e commit_pass, string what, bit convert_new = 1'b0,
                               int expect_index = -1);
    int unsigned commit_cycle;
    int unsigned grants_before;
    int unsigned seen_before;
    bit convert_now;

    grants_before = timing_grants;
    seen_before   = timing_seen;
    timing_cycle(1'b1, PassNone, 1'b0);
    commit_cycle = cycle;
    timing_cycle(1'b1, commit_pass, 1'b0);
    repeat (CountFromCommit + MinCreditAge) begin
      convert_now = convert_new && timing_grants != grants_before &&
          cycle == timing_grant_cycle + MinCreditAge;
      if (convert_now && expect_index >= 0) begin
        checks++;
        if (take_valid !== 1'b1 || take_index !== index_t'(expect_index)) begin
          fail($sformatf(
               "credit timing: ready index %0d (valid %b), expected the freed index %0d",
               take_index,
               take_valid,
               expect_index
               ));
        end
      end
      timing_cycle(1'b1, PassNone, convert_now);
    end
    require(timing_seen == seen_before + 1 && timing_seen_cycle == commit_cycle + CountFromCommit,
            $sformatf(
            "credit timing: %s committed at cycle %0d gave %0d grants, the last at cycle %0d",
            what,
            commit_cycle,
            timing_seen - seen_before,
            timing_seen_cycle
            ));
    $display("tb_pool: %s committed at cycle %0d, %0d new credit, at cycle %0d", what,
             commit_cycle, timing_seen - seen_before, timing_seen_cycle);
  endtask

  // Let the credits age and settle
  task automatic timing_idle(int unsigned cycles);
    repeat (cycles) timing_cycle(1'b0, PassNone, 1'b0);
  endtask

  task automatic timing_set_quota(int unsigned value);
    for (int unsigned part = 0; part < Partitions; part++) begin
      quota[part] = '0;
    end
    quota[0] = quota_t'(value);
    timing_quota = value;
    timing_idle(3);
  endtask

  initial begin
    int unsigned seed;
    knobs_t fill;
    knobs_t idle;
    bit seen_index[Entries];
    int unsigned distinct;
    int unsigned target;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = $urandom;
    end
    rng_state = (seed == 0) ? 32'h1 : seed;
    $display("tb_pool: seed %0d, %0d entries, %0d partitions, %0d cores", seed, Entries,
             Partitions, Cores);

    // Reset
    cycle = 0;
    rst_n = 1'b0;
    quota = '0;
    request = 1'b0;
    request_part = '0;
    give_back = 1'b0;
    give_back_part = '0;
    convert = 1'b0;
    convert_part = '0;
    take = 1'b0;
    free = 1'b0;
    free_index = '0;
    free_part = '0;
    read = 1'b0;
    read_index = '0;
    write = 1'b0;
    write_index = '0;
    write_vector = '0;
    for (int unsigned index = 0; index < Entries; index++) begin
      model_free[index] = 1'b1;
      model_used_before[index] = 1'b0;
      model_written[index] = 1'b0;
      model_flips[index] = 0;
      model_owner[index] = 0;
    end
    for (int unsigned part = 0; part < Partitions; part++) begin
      model_held[part] = 0;
      model_outstanding[part] = 0;
      quota_seen_last[part] = '0;
      quota_seen_before[part] = '0;
      quota_below_use[part] = 1'b0;
    end
    model_free_count = Entries;
    model_freed_last = 1'b0;
    pending_write = 1'b0;
    pending_index = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;

    // Free entries while never-used indices remain
    $display("tb_pool: churn before the pool was ever full");
    draw_quotas(QuotaAll);
    run(knobs(100, 10, 70, 60, 20, 0, 0, QuotaKeep), 400);
    report("early churn");

    // Fill the whole pool with quotas that add up to more than it
    $display("tb_pool: allocation until the pool is empty");
    draw_quotas(QuotaAll);
    fill = knobs(100, 0, 100, 0, 10, 0, 0, QuotaKeep);
    while (model_free_count != 0 && cycle < 20 * Entries) begin
      step(fill);
    end
    for (int unsigned index = 0; index < Entries; index++) begin
      seen_index[index] = 1'b0;
    end
    foreach (held_list[slot]) begin
      seen_index[held_list[slot]] = 1'b1;
    end
    distinct = 0;
    for (int unsigned index = 0; index < Entries; index++) begin
      distinct += seen_index[index];
    end
    require(distinct == Entries && held_list.size() == Entries, $sformatf(
            "%0d distinct indices handed out for %0d takes", distinct, held_list.size()));
    idle = knobs(100, 0, 0, 0, 20, 0, 0, QuotaKeep);
    run(idle, 20);
    require(take_valid === 1'b0 && available === '0 && free_count === '0,
            "empty pool still offers an index or a credit");
    report("fill");

    // Free part of the pool and reuse the freed entries
    $display("tb_pool: free and reuse");
    run(knobs(40, 10, 60, 70, 30, 0, 0, QuotaKeep), 4 * Entries);
    require(takes_reused != 0, "no freed index was handed out again");
    report("reuse");

    // Single flips over a whole code word of one entry, then double flips
    $display("tb_pool: vector errors");
    idle = knobs(0, 0, 0, 0, 0, 0, 0, QuotaKeep);
    while (held_list.size() == 0) begin
      step(knobs(100, 0, 100, 0, 0, 0, 0, QuotaKeep));
    end
    while (pending_write) begin
      step(idle);
    end
    target = held_list[0];
    for (int unsigned position = 0; position <= CodeWidth + 8; position++) begin
      code_t flips;
      flips = '0;
      if (position < CodeWidth) begin
        flips[position] = 1'b1;
      end else if (position < CodeWidth + 4) begin
        flips = random_flips(2);
      end
      step(idle, target, flips);
      step(idle, -1, '0, target);
      run(idle, ReadLatency);
    end
    run(knobs(50, 20, 50, 40, 60, 30, 0, QuotaKeep), 2000);
    report("errors");

    // One partition with a small quota, the others with none
    $display("tb_pool: quota limits and returned credits");
    while (credit_part.size() != 0 || model_free_count < 3) begin
      step(knobs(0, 100, 0, 100, 0, 0, 0, QuotaKeep));
    end
    for (int unsigned part = 0; part < Partitions; part++) begin
      quota[part] = '0;
    end
    quota[0] = quota_t'(model_held[0] + 3);
    begin
      knobs_t first_only;
      first_only = knobs(100, 0, 0, 0, 0, 0, 0, QuotaKeep);
      first_only.first_part = 100;
      run(first_only, 40);
    end
    require(model_outstanding[0] == 3, $sformatf(
            "partition 0 holds %0d credits under a quota of 3 above its use", model_outstanding[0]
            ));
    run(knobs(100, 50, 30, 30, 20, 0, 0, QuotaKeep), 400);
    run(knobs(100, 40, 40, 40, 20, 0, 30, QuotaSmall), 3000);
    report("quota limits");

    // Quota changes in the middle of traffic
    $display("tb_pool: quota changes in mid-traffic");
    run(knobs(80, 20, 50, 45, 20, 5, 20, QuotaRandom), 6000);
    report("quota changes");

    // Quotas that add up to more than the pool, with entries held long
    $display("tb_pool: quotas over the pool");
    draw_quotas(QuotaHalf);
    run(knobs(90, 10, 60, 5, 20, 0, 0, QuotaKeep), 3 * Entries);
    run(knobs(90, 20, 50, 45, 20, 5, 0, QuotaKeep), 3000);
    draw_quotas(QuotaAll);
    run(knobs(100, 5, 70, 30, 20, 5, 0, QuotaKeep), 3000);
    report("oversubscribed");

    // Churn at the empty pool, where every freed index is taken again at once
    $display("tb_pool: churn at the empty pool");
    draw_quotas(QuotaAll);
    run(knobs(100, 0, 100, 0, 10, 0, 0, QuotaKeep), Entries + 200);
    run(knobs(100, 10, 100, 100, 20, 0, 0, QuotaKeep), 4000);
    report("churn");

    // Long random traffic
    $display("tb_pool: random traffic");
    run(knobs(70, 25, 50, 48, 30, 10, 10, QuotaRandom), 20000);
    report("random");

    // Drain every credit and entry, then check the empty state
    $display("tb_pool: drain");
    while ((credit_part.size() != 0 || held_list.size() != 0) && cycle < WatchdogCycles - 10000) begin
      step(knobs(0, 100, 0, 100, 0, 0, 0, QuotaKeep));
    end
    run(knobs(0, 0, 0, 0, 0, 0, 0, QuotaKeep), 10);
    require(free_count === CountWidth'(Entries) && held === '0,
            "drained pool does not show every entry free");
    report("drain");

    // Credit timing at the quota, then at a full pool
    $display("tb_pool: credit timing after a pass commits");
    timing_use = 0;
    timing_spare = Entries;
    timing_grants = 0;
    timing_seen = 0;
    timing_set_quota(1);
    timing_cycle(1'b1, PassNone, 1'b0);
    timing_idle(MinCreditAge - 1);
    timing_cycle(1'b0, PassNone, 1'b1);
    timing_window(PassFree, "entry at the quota freed");
    timing_idle(2);
    timing_window(PassReturn, "credit at the quota returned");
    timing_cycle(1'b0, PassReturn, 1'b0);
    timing_idle(CountFromCommit + 1);
    require(timing_use == 0 && held === '0 && timing_entries.size() == 0,
            "credit timing: quota case did not drain");

    timing_set_quota(Entries);
    while (timing_entries.size() + timing_credit_cycles.size() < Entries) begin
      timing_cycle(
          1'b1, PassNone,
          timing_credit_cycles.size() != 0 && cycle >= timing_credit_cycles[0] + MinCreditAge);
    end
    while (timing_credit_cycles.size() != 0) begin
      timing_cycle(1'b0, PassNone, cycle >= timing_credit_cycles[0] + MinCreditAge);
    end
    require(free_count === '0 && take_valid === 1'b0 && available[0] === 1'b0,
            "credit timing: pool not full");
    timing_window(PassFree, "entry of a full pool freed", 1'b1, int'(timing_entries[0]));
    timing_freed = timing_entries[0];
    timing_cycle(1'b0, PassFree, 1'b0);
    timing_idle(CountFromCommit - 1);
    timing_cycle(1'b1, PassNone, 1'b0);
    timing_idle(1);
    timing_window(PassReturn, "credit of a full pool returned", 1'b1, int'(timing_freed));
    require(timing_seen == Entries + 6, $sformatf("credit timing: %0d grants", timing_seen));

    // Free every entry
    while (timing_entries.size() != 0) begin
      timing_cycle(1'b0, timing_entries.size() > timing_pass_queue.size() ? PassFree : PassNone,
                   1'b0);
    end
    timing_idle(CountFromCommit + 2);
    require(free_count === CountWidth'(Entries) && held === '0 && available[0] === 1'b1,
            "credit timing: pool not free after the phase");
    report("credit timing");

    // Every scenario must have been reached
    $display(
        "tb_pool: grants %0d, refused by quota %0d, refused for want of entries %0d, oversubscribed grants %0d",
        grants, refused_quota, refused_spare, grants_oversubscribed);
    $display(
        "tb_pool: takes %0d (reused %0d), frees %0d, returns %0d, quotas lowered below use %0d",
        takes, takes_reused, frees, returns, quota_drops);
    $display("tb_pool: reads clean %0d, corrected %0d, uncorrectable %0d", clean_reads,
             corrected_reads, uncorrectable_reads);
    $display(
        "tb_pool: cycles with the pool empty %0d, spilled indices fetched %0d (%0d spilled with never-used indices left)",
        empty_cycles, spill_fetches, spills_early);
    require(refused_quota != 0, "no request was refused by its quota");
    require(refused_spare != 0, "no request was refused for want of entries");
    require(grants_oversubscribed != 0, "no grant under quotas that add up past the pool");
    require(quota_drops != 0, "no quota was lowered below use");
    require(returns != 0 && takes_reused != 0, "no credit returned or no index reused");
    require(corrected_reads != 0 && uncorrectable_reads != 0, "error injection reached no read");
    require(empty_cycles != 0, "the pool was never empty");
    require(spill_fetches != 0, "no freed index went through the spill array");
    require(spills_early != 0, "no index was spilled while never-used indices remained");

    $display("tb_pool: %0d checks, %0d failures", checks, failures);
    if (failures != 0) begin
      $fatal(1, "tb_pool: FAILED");
    end
    $display("tb_pool: PASSED");
    $finish;
  end

endmodule
