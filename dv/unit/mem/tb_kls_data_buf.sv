// Data buffer testbench
`include "kls_unit.svh"
`include "kls_types.svh"

module tb;

  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Slots = Cfg.trackers + Cfg.wb_entries;
  localparam int unsigned SlotWidth = kls_pkg::clog2_min1(Slots);
  localparam int unsigned Beats = kls_pkg::BeatsPerLine;
  localparam int unsigned BeatWidth = kls_pkg::BeatWidth;
  localparam int unsigned LineSlots = 4;
  localparam int unsigned RandomCycles = 20000;
  localparam int unsigned RequestLimit = 400;

  typedef logic [SlotWidth-1:0] slot_t;

  // Writers and readers, as numbered in the model
  localparam int Memory = 1;
  localparam int Io = 2;
  localparam int Queue = 3;
  localparam int Skid = 4;
  localparam int CoreReader = 0;
  localparam int WReader = 1;
  localparam int IoReader = 2;

  typedef struct {
    int    slot;
    beat_t data;
    logic  poison;
  } beat_entry_t;

  typedef struct {
    int     slot;
    int     reader;
    bit     uncorrectable;
    longint due;
  } report_t;

  typedef struct {
    int         slot;
    line_t      data;
    poison_t    poison;
    logic [3:0] done;
  } line_entry_t;

  typedef struct {
    int         slot;
    line_t      data;
    poison_t    poison;
    logic [3:0] known;
    logic [3:0] broken;
    logic [3:0] flipped;
    longint     cycle;
  } request_t;

  // Clock, reset and the watchdog
  `KLS_UNIT_CLOCK("tb_kls_data_buf", 5, 400000)
  `KLS_UNIT_CASES("tb_kls_data_buf", 40, cycle)

  // Inputs
  logic rbeat_valid, iobeat_valid, cline_valid, pline_valid, fline_valid, aline_valid, line_release;
  logic pipe_rd_valid, pipe_rd_used;
  slot_t rbeat_slot, iobeat_slot, cline_slot, pline_slot, fline_slot, aline_slot, pipe_rd_slot;
  logic [1:0] rbeat_index, iobeat_index, line_reserve;
  beat_t rbeat_data, iobeat_data;
  logic rbeat_poison, iobeat_poison;
  line_t cline_data, pline_data, fline_data, aline_data;
  poison_t cline_poison, pline_poison, fline_poison, aline_poison;
  logic core_rd_valid, w_rd_valid, io_rd_valid;
  slot_t core_rd_slot, w_rd_slot, io_rd_slot;
  logic core_out_ready, w_out_ready, io_out_ready;

  // Outputs
  logic [Beats-1:0] rbeat_ready, iobeat_ready;
  logic cline_ready, line_avail, line_avail2;
  logic [Slots-1:0] slot_busy;
  line_t pipe_rd_data, core_out_data;
  poison_t pipe_rd_poison, pipe_rd_stored, core_out_poison;
  logic core_rd_ready, core_out_valid, w_rd_ready, w_out_valid, w_out_poison, w_out_last;
  beat_t w_out_data, io_out_data;
  logic io_rd_ready, io_out_valid, io_out_poison, io_out_last;
  logic [1:0] io_out_index, error_reader;
  logic error_valid, error_uncorrectable;
  slot_t error_slot;

  kls_data_buf #(
      .Cfg(Cfg)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .rbeat_valid_i        (rbeat_valid),
      .rbeat_slot_i         (rbeat_slot),
      .rbeat_index_i        (rbeat_index),
      .rbeat_data_i         (rbeat_data),
      .rbeat_poison_i       (rbeat_poison),
      .rbeat_ready_o        (rbeat_ready),
      .iobeat_valid_i       (iobeat_valid),
      .iobeat_slot_i        (iobeat_slot),
      .iobeat_index_i       (iobeat_index),
      .iobeat_data_i        (iobeat_data),
      .iobeat_poison_i      (iobeat_poison),
      .iobeat_ready_o       (iobeat_ready),
      .cline_valid_i        (cline_valid),
      .cline_slot_i         (cline_slot),
      .cline_data_i         (cline_data),
      .cline_poison_i       (cline_poison),
      .cline_ready_o        (cline_ready),
      .line_avail_o         (line_avail),
      .line_avail2_o        (line_avail2),
      .line_reserve_i       (line_reserve),
      .line_release_i       (line_release),
      .pline_valid_i        (pline_valid),
      .pline_slot_i         (pline_slot),
      .pline_data_i         (pline_data),
      .pline_poison_i       (pline_poison),
      .fline_valid_i        (fline_valid),
      .fline_slot_i         (fline_slot),
      .fline_data_i         (fline_data),
      .fline_poison_i       (fline_poison),
      .aline_valid_i        (aline_valid),
      .aline_slot_i         (aline_slot),
      .aline_data_i         (aline_data),
      .aline_poison_i       (aline_poison),
      .slot_busy_o          (slot_busy),
      .pipe_rd_valid_i      (pipe_rd_valid),
      .pipe_rd_slot_i       (pipe_rd_slot),
      .pipe_rd_stored_o     (pipe_rd_stored),
      .pipe_rd_data_o       (pipe_rd_data),
      .pipe_rd_poison_o     (pipe_rd_poison),
      .pipe_rd_used_i       (pipe_rd_used),
      .core_rd_valid_i      (core_rd_valid),
      .core_rd_slot_i       (core_rd_slot),
      .core_rd_ready_o      (core_rd_ready),
      .core_out_valid_o     (core_out_valid),
      .core_out_data_o      (core_out_data),
      .core_out_poison_o    (core_out_poison),
      .core_out_ready_i     (core_out_ready),
      .w_rd_valid_i         (w_rd_valid),
      .w_rd_slot_i          (w_rd_slot),
      .w_rd_ready_o         (w_rd_ready),
      .w_out_valid_o        (w_out_valid),
      .w_out_data_o         (w_out_data),
      .w_out_poison_o       (w_out_poison),
      .w_out_last_o         (w_out_last),
      .w_out_ready_i        (w_out_ready),
      .io_rd_valid_i        (io_rd_valid),
      .io_rd_slot_i         (io_rd_slot),
      .io_rd_ready_o        (io_rd_ready),
      .io_out_valid_o       (io_out_valid),
      .io_out_data_o        (io_out_data),
      .io_out_index_o       (io_out_index),
      .io_out_poison_o      (io_out_poison),
      .io_out_last_o        (io_out_last),
      .io_out_ready_i       (io_out_ready),
      .error_valid_o        (error_valid),
      .error_uncorrectable_o(error_uncorrectable),
      .error_slot_o         (error_slot),
      .error_reader_o       (error_reader)
  );

  // Random numbers, the same sequence in every simulator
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

  function automatic beat_t random_beat();
    beat_t beat;
    for (int unsigned part = 0; part < BeatWidth / 32; part++) begin
      beat[part*32+:32] = random_word();
    end
    return beat;
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int unsigned beat = 0; beat < Beats; beat++) begin
      line[beat*BeatWidth+:BeatWidth] = random_beat();
    end
    return line;
  endfunction

  // Model: bank contents, the content each slot has once its writes land, queues and counters
  beat_t       bank_data     [Beats] [Slots];
  logic        bank_poison   [Beats] [Slots];
  bit          bank_known    [Beats] [Slots];
  beat_t       final_data    [Slots] [Beats];
  logic        final_poison  [Slots] [Beats];
  bit          final_known   [Slots] [Beats];
  int          pending       [Slots];
  beat_entry_t memory_queue  [Beats] [    $];
  beat_entry_t io_queue      [Beats] [    $];
  line_entry_t line_queue    [    $];
  line_entry_t skid;
  bit          skid_valid;
  int          reserved;

  // Words flipped in the banks (1 correctable, 2 uncorrectable) and the error reports they owe
  int          corrupt       [Slots] [Beats];
  report_t     reports       [    $];

  // Read expectations
  request_t    expected      [    3] [    $];
  int          out_beat      [    3];
  bit          pipe_expected;
  request_t    pipe_request;

  // Stimulus bookkeeping: which source may write a slot, and which slots readers hold
  int          owner         [Slots];
  int          presented     [Slots];
  int          locks         [Slots];

  // Presentations held until they transfer
  bit hold_rbeat, hold_iobeat, hold_cline, hold_core_rd, hold_w_rd, hold_io_rd;

  // Stimulus knobs
  int unsigned rate_rbeat, rate_iobeat, rate_cline, rate_line, rate_pipe, rate_read, rate_out;
  int          bank_focus;
  int unsigned focus_percent;
  bit          overload;
  int          slot_focus;

  // Transfers and modelled bank writes are printed with +trace
  bit          tracing;

  // Coverage of the stimulus
  int unsigned all_sources_cycles, bank_conflict_cycles, io_full_cycles, line_full_cycles;
  int unsigned skid_full_cycles, request_full_cycles, last_write_reads, pipe_reads, out_transfers;

  function automatic void model_reset();
    for (int unsigned bank = 0; bank < Beats; bank++) begin
      memory_queue[bank].delete();
      io_queue[bank].delete();
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        bank_known[bank][slot] = 1'b0;
      end
    end
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      pending[slot] = 0;
      owner[slot] = 0;
      presented[slot] = 0;
      locks[slot] = 0;
      for (int unsigned beat = 0; beat < Beats; beat++) begin
        final_known[slot][beat] = 1'b0;
        corrupt[slot][beat] = 0;
      end
    end
    for (int reader = 0; reader < 3; reader++) begin
      expected[reader].delete();
      out_beat[reader] = 0;
    end
    line_queue.delete();
    reports.delete();
    skid_valid = 1'b0;
    reserved = 0;
    pipe_expected = 1'b0;
    hold_rbeat = 1'b0;
    hold_iobeat = 1'b0;
    hold_cline = 1'b0;
    hold_core_rd = 1'b0;
    hold_w_rd = 1'b0;
    hold_io_rd = 1'b0;
  endfunction

  function automatic void drive_idle();
    rbeat_valid = 1'b0;
    iobeat_valid = 1'b0;
    cline_valid = 1'b0;
    pline_valid = 1'b0;
    fline_valid = 1'b0;
    aline_valid = 1'b0;
    pipe_rd_used = 1'b0;
    line_reserve = '0;
    line_release = 1'b0;
    pipe_rd_valid = 1'b0;
    core_rd_valid = 1'b0;
    w_rd_valid = 1'b0;
    io_rd_valid = 1'b0;
    core_out_ready = 1'b0;
    w_out_ready = 1'b0;
    io_out_ready = 1'b0;
  endfunction

  // Slot choice

  function automatic int pick_slot();
    if (slot_focus >= 0 && chance(60)) begin
      return slot_focus + int'(random_below(4));
    end
    return int'(random_below(Slots));
  endfunction

  // A read request must see no write that transfers after it, so it keeps off held writes
  function automatic int readable_slot();
    for (int attempt = 0; attempt < 8; attempt++) begin
      int slot;
      slot = pick_slot();
      if (presented[slot] == 0) begin
        return slot;
      end
    end
    return -1;
  endfunction

  function automatic bit writable(int slot, int source);
    return locks[slot] == 0 && (owner[slot] == 0 || owner[slot] == source);
  endfunction

  function automatic int writable_slot(int source);
    for (int attempt = 0; attempt < 8; attempt++) begin
      int slot;
      slot = pick_slot();
      if (writable(slot, source)) begin
        return slot;
      end
    end
    return -1;
  endfunction

  function automatic void claim(int slot, int source);
    owner[slot] = source;
    presented[slot]++;
  endfunction

  function automatic int pick_index();
    if (bank_focus >= 0 && chance(focus_percent)) begin
      return bank_focus;
    end
    return int'(random_below(Beats));
  endfunction

  // Model of one cycle's bank writes, in the documented order of sources

  function automatic void write_bank(int bank, int slot, beat_t data, logic poison);
    if (tracing) $display("tb_kls_data_buf: cycle %0d bank %0d writes slot %0d", cycle, bank, slot);
    bank_data[bank][slot]   = data;
    bank_poison[bank][slot] = poison;
    bank_known[bank][slot]  = 1'b1;
    corrupt[slot][bank]     = 0;
    pending[slot]--;
    if (pending[slot] < 0) begin
      check(1'b0, $sformatf("model: slot %0d written more often than it was sent", slot));
    end
  endfunction

  function automatic void land_writes(output int written_last[$]);
    written_last.delete();
    for (int bank = 0; bank < Beats; bank++) begin
      int candidates;
      bit done;
      candidates = (memory_queue[bank].size() != 0) + (io_queue[bank].size() != 0) + (skid_valid && !skid.done[bank]);
      foreach (line_queue[entry]) begin
        if (!line_queue[entry].done[bank]) begin
          candidates++;
          break;
        end
      end
      if (candidates > 1) begin
        bank_conflict_cycles++;
      end
      done = 1'b0;
      foreach (line_queue[entry]) begin
        if (!line_queue[entry].done[bank]) begin
          write_bank(bank, line_queue[entry].slot,
                     line_queue[entry].data[bank*BeatWidth+:BeatWidth],
                     line_queue[entry].poison[bank]);
          if (pending[line_queue[entry].slot] == 0) written_last.push_back(line_queue[entry].slot);
          line_queue[entry].done[bank] = 1'b1;
          done = 1'b1;
          break;
        end
      end
      if (!done && memory_queue[bank].size() != 0) begin
        beat_entry_t item;
        item = memory_queue[bank].pop_front();
        write_bank(bank, item.slot, item.data, item.poison);
        if (pending[item.slot] == 0) written_last.push_back(item.slot);
        done = 1'b1;
      end else if (!done && io_queue[bank].size() != 0) begin
        beat_entry_t item;
        item = io_queue[bank].pop_front();
        write_bank(bank, item.slot, item.data, item.poison);
        if (pending[item.slot] == 0) written_last.push_back(item.slot);
        done = 1'b1;
      end
      if (!done && skid_valid && !skid.done[bank]) begin
        write_bank(bank, skid.slot, skid.data[bank*BeatWidth+:BeatWidth], skid.poison[bank]);
        if (pending[skid.slot] == 0) written_last.push_back(skid.slot);
        skid.done[bank] = 1'b1;
      end
    end
    while (line_queue.size() != 0 && line_queue[0].done == 4'hF) begin
      void'(line_queue.pop_front());
    end
    if (skid_valid && skid.done == 4'hF) begin
      skid_valid = 1'b0;
    end
  endfunction

  // Sent writes, with the content each slot will have once they land

  function automatic void send_beat(int source, int slot, int index, beat_t data, logic poison);
    beat_entry_t item;
    item.slot   = slot;
    item.data   = data;
    item.poison = poison;
    if (source == Memory) memory_queue[index].push_back(item);
    else io_queue[index].push_back(item);
    pending[slot]++;
    presented[slot]--;
    final_data[slot][index]   = data;
    final_poison[slot][index] = poison;
    final_known[slot][index]  = 1'b1;
  endfunction

  function automatic line_entry_t send_line(int slot, line_t data, poison_t poison);
    line_entry_t item;
    item.slot   = slot;
    item.data   = data;
    item.poison = poison;
    item.done   = '0;
    pending[slot] += Beats;
    presented[slot]--;
    for (int beat = 0; beat < Beats; beat++) begin
      final_data[slot][beat]   = data[beat*BeatWidth+:BeatWidth];
      final_poison[slot][beat] = poison[beat];
      final_known[slot][beat]  = 1'b1;
    end
    return item;
  endfunction

  function automatic request_t snapshot(int slot);
    request_t request;
    request.slot  = slot;
    request.cycle = cycle;
    for (int beat = 0; beat < Beats; beat++) begin
      request.data[beat*BeatWidth+:BeatWidth] = final_data[slot][beat];
      request.poison[beat] = final_poison[slot][beat];
      request.known[beat] = final_known[slot][beat];
      request.broken[beat] = corrupt[slot][beat] == 2;
      request.flipped[beat] = corrupt[slot][beat] != 0;
    end
    return request;
  endfunction

  function automatic request_t bank_snapshot(int slot);
    request_t request;
    request.slot  = slot;
    request.cycle = cycle;
    for (int beat = 0; beat < Beats; beat++) begin
      request.data[beat*BeatWidth+:BeatWidth] = bank_data[beat][slot];
      request.poison[beat] = bank_poison[beat][slot];
      request.known[beat] = bank_known[beat][slot];
      request.broken[beat] = corrupt[slot][beat] == 2;
      request.flipped[beat] = corrupt[slot][beat] != 0;
    end
    return request;
  endfunction

  // Checks of the outputs against the model, at the start of a cycle

  function automatic void check_beat(string name, request_t request, int beat, beat_t data,
                                     logic poison);
    if (!request.known[beat]) return;
    if (request.broken[beat]) begin
      check(poison === 1'b1, $sformatf(
            "%s: slot %0d beat %0d has an uncorrectable word but poison %b",
            name,
            request.slot,
            beat,
            poison
            ));
      return;
    end
    check(data === request.data[beat*BeatWidth+:BeatWidth] && poison === request.poison[beat],
          $sformatf(
          "%s: slot %0d beat %0d read %h poison %b, expected %h poison %b (requested at cycle %0d)",
          name,
          request.slot,
          beat,
          data,
          poison,
          request.data[beat*BeatWidth+:BeatWidth],
          request.poison[beat],
          request.cycle
          ));
  endfunction

  function automatic void check_outputs();
    logic [Slots-1:0] busy;
    logic avail;
    for (int slot = 0; slot < Slots; slot++) busy[slot] = pending[slot] != 0;
    avail = int'(LineSlots) - int'(line_queue.size()) - reserved >= 2;
    for (int bank = 0; bank < Beats; bank++) begin
      check(rbeat_ready[bank] === (memory_queue[bank].size() < 2), $sformatf(
            "rbeat_ready_o[%0d] is %b with %0d beats queued",
            bank,
            rbeat_ready[bank],
            memory_queue[bank].size()
            ));
      check(iobeat_ready[bank] === (io_queue[bank].size() < 2), $sformatf(
            "iobeat_ready_o[%0d] is %b with %0d beats queued",
            bank,
            iobeat_ready[bank],
            io_queue[bank].size()
            ));
      if (io_queue[bank].size() == 2) io_full_cycles++;
    end
    check(cline_ready === !skid_valid, $sformatf(
          "cline_ready_o is %b, skid register %s", cline_ready, skid_valid ? "full" : "empty"));
    check(line_avail === avail, $sformatf(
          "line_avail_o is %b with %0d lines queued and %0d reserved",
          line_avail,
          line_queue.size(),
          reserved
          ));
    check(line_avail2 === (int'(LineSlots) - int'(line_queue.size()) - reserved >= 3), $sformatf(
          "line_avail2_o is %b with %0d lines queued and %0d reserved",
          line_avail2,
          line_queue.size(),
          reserved
          ));
    check(slot_busy === busy, $sformatf("slot_busy_o is %h, expected %h", slot_busy, busy));
    check_report();
    if (skid_valid) skid_full_cycles++;
    if (!avail) line_full_cycles++;
    if (pipe_expected) begin
      for (int beat = 0; beat < Beats; beat++) begin
        check_beat("S3 read", pipe_request, beat, pipe_rd_data[beat*BeatWidth+:BeatWidth],
                   pipe_rd_poison[beat]);
      end
      pipe_reads++;
    end
    check(!core_out_valid || expected[CoreReader].size() != 0,
          "core_out_valid_o with no request open");
    check(!w_out_valid || expected[WReader].size() != 0, "w_out_valid_o with no request open");
    check(!io_out_valid || expected[IoReader].size() != 0, "io_out_valid_o with no request open");
    for (int reader = 0; reader < 3; reader++) begin
      if (expected[reader].size() != 0 && !overload) begin
        check(cycle - expected[reader][0].cycle < RequestLimit, $sformatf(
              "reader %0d: request of slot %0d from cycle %0d not served",
              reader,
              expected[reader][0].slot,
              expected[reader][0].cycle
              ));
      end
    end
  endfunction

  // An error report must match one that a flipped word owes, at its cycle if that is known
  function automatic void check_report();
    int found;
    if (error_valid !== 1'b1) begin
      check(error_valid === 1'b0, "error_valid_o is unknown");
      foreach (reports[item]) begin
        check(reports[item].due < 0 || reports[item].due > longint'(cycle), $sformatf(
              "no error report for slot %0d reader %0d at cycle %0d",
              reports[item].slot,
              reports[item].reader,
              reports[item].due
              ));
      end
      return;
    end
    found = -1;
    foreach (reports[item]) begin
      if (found < 0 && reports[item].slot == int'(error_slot) && reports[item].reader == int'(error_reader) &&
          reports[item].uncorrectable == error_uncorrectable &&
          (reports[item].due < 0 || reports[item].due == longint'(cycle))) begin
        found = item;
      end
    end
    check(found >= 0, $sformatf(
          "error report for slot %0d reader %0d uncorrectable %b that no flip owes",
          error_slot,
          error_reader,
          error_uncorrectable
          ));
    if (found >= 0) reports.delete(found);
  endfunction

  function automatic void owe_report(request_t request, int reader, longint due);
    report_t report;
    if (request.flipped == 0) return;
    report.slot = request.slot;
    report.reader = reader;
    report.uncorrectable = request.broken != 0;
    report.due = due;
    reports.push_back(report);
  endfunction

  // Stimulus of one cycle

  function automatic void choose_inputs();
    // Readers first, so that writes keep off the slots they hold
    if (!hold_core_rd && chance(rate_read)) begin
      int slot;
      slot = readable_slot();
      if (slot >= 0) begin
        core_rd_slot = slot_t'(slot);
        locks[slot]++;
        hold_core_rd = 1'b1;
      end
    end
    if (!hold_w_rd && chance(rate_read)) begin
      int slot;
      slot = readable_slot();
      if (slot >= 0) begin
        w_rd_slot = slot_t'(slot);
        locks[slot]++;
        hold_w_rd = 1'b1;
      end
    end
    if (!hold_io_rd && chance(rate_read)) begin
      int slot;
      slot = readable_slot();
      if (slot >= 0) begin
        io_rd_slot = slot_t'(slot);
        locks[slot]++;
        hold_io_rd = 1'b1;
      end
    end
    core_rd_valid = hold_core_rd;
    w_rd_valid = hold_w_rd;
    io_rd_valid = hold_io_rd;
    core_out_ready = chance(rate_out);
    w_out_ready = chance(rate_out);
    io_out_ready = chance(rate_out);

    // S3 read of a slot with nothing on its way
    pipe_rd_valid = 1'b0;
    if (chance(rate_pipe)) begin
      int slot;
      slot = pick_slot();
      if (pending[slot] == 0) begin
        pipe_rd_valid = 1'b1;
        pipe_rd_slot  = slot_t'(slot);
      end
    end

    // Beats and the pulled line, held until they transfer
    if (!hold_rbeat && chance(rate_rbeat)) begin
      int slot;
      slot = writable_slot(Memory);
      if (slot >= 0) begin
        claim(slot, Memory);
        rbeat_slot   = slot_t'(slot);
        rbeat_index  = 2'(pick_index());
        rbeat_data   = random_beat();
        rbeat_poison = chance(10);
        hold_rbeat   = 1'b1;
      end
    end
    if (!hold_iobeat && chance(rate_iobeat)) begin
      int slot;
      slot = writable_slot(Io);
      if (slot >= 0) begin
        claim(slot, Io);
        iobeat_slot   = slot_t'(slot);
        iobeat_index  = 2'(pick_index());
        iobeat_data   = random_beat();
        iobeat_poison = chance(10);
        hold_iobeat   = 1'b1;
      end
    end
    if (!hold_cline && chance(rate_cline)) begin
      int slot;
      slot = writable_slot(Skid);
      if (slot >= 0) begin
        claim(slot, Skid);
        cline_slot   = slot_t'(slot);
        cline_data   = random_line();
        cline_poison = poison_t'(random_below(16) == 0 ? random_below(16) : 0);
        hold_cline   = 1'b1;
      end
    end
    rbeat_valid  = hold_rbeat;
    iobeat_valid = hold_iobeat;
    cline_valid  = hold_cline;

    // S5 lines on reservations of earlier cycles, then an ack line into a free entry
    pline_valid  = 1'b0;
    fline_valid  = 1'b0;
    aline_valid  = 1'b0;
    line_release = 1'b0;
    if (reserved >= 1 && chance(rate_line)) begin
      int slot;
      slot = writable_slot(Queue);
      if (slot >= 0) begin
        claim(slot, Queue);
        pline_valid  = 1'b1;
        pline_slot   = slot_t'(slot);
        pline_data   = random_line();
        pline_poison = poison_t'(random_below(16) == 0 ? random_below(16) : 0);
      end
    end
    if (reserved >= 1 + pline_valid && chance(rate_line / 2)) begin
      int slot;
      slot = writable_slot(Queue);
      if (slot >= 0) begin
        claim(slot, Queue);
        fline_valid  = 1'b1;
        fline_slot   = slot_t'(slot);
        fline_data   = random_line();
        fline_poison = poison_t'(random_below(16) == 0 ? random_below(16) : 0);
      end
    end
    if (reserved > pline_valid + fline_valid && (rate_line == 0 || chance(3))) begin
      line_release = 1'b1;
    end
    line_reserve = '0;
    if (chance(rate_line)) begin
      if (line_avail2 && chance(50)) line_reserve = 2'd2;
      else if (line_avail) line_reserve = 2'd1;
    end
    if (int'(LineSlots) - int'(line_queue.size()) - reserved >= 1 + int'(line_reserve) && chance(
            rate_line / 2
        )) begin
      int slot;
      slot = writable_slot(Queue);
      if (slot >= 0) begin
        claim(slot, Queue);
        aline_valid  = 1'b1;
        aline_slot   = slot_t'(slot);
        aline_data   = random_line();
        aline_poison = poison_t'(random_below(16) == 0 ? random_below(16) : 0);
      end
    end
    pipe_rd_used = chance(50);
  endfunction

  // Model update at the clock edge: bank writes, then this cycle's transfers

  function automatic void take_edge();
    int written_last[$];
    bit all_sources;

    all_sources = rbeat_valid && iobeat_valid && cline_valid && pline_valid && fline_valid && aline_valid &&
        pipe_rd_valid && core_rd_valid && w_rd_valid && io_rd_valid;
    if (all_sources) all_sources_cycles++;

    // An S3 read of the cycle before reports its error two cycles after the read when it is used
    if (pipe_expected && pipe_rd_used) owe_report(pipe_request, 0, longint'(cycle) + 1);

    // S3 read data of the next cycle, and the stored poison bits at once
    pipe_expected = pipe_rd_valid;
    if (pipe_rd_valid) begin
      pipe_request = bank_snapshot(int'(pipe_rd_slot));
      for (int beat = 0; beat < Beats; beat++) begin
        if (pipe_request.known[beat]) begin
          check(pipe_rd_stored[beat] === pipe_request.poison[beat], $sformatf(
                "S3 read: slot %0d beat %0d stored poison %b, expected %b",
                pipe_request.slot,
                beat,
                pipe_rd_stored[beat],
                pipe_request.poison[beat]
                ));
        end
      end
    end

    // Reader outputs
    if (core_out_valid && core_out_ready && expected[CoreReader].size() != 0) begin
      request_t request;
      request = expected[CoreReader].pop_front();
      for (int beat = 0; beat < Beats; beat++) begin
        check_beat("core reader", request, beat, core_out_data[beat*BeatWidth+:BeatWidth],
                   core_out_poison[beat]);
      end
      locks[request.slot]--;
      out_transfers++;
    end
    if (w_out_valid && w_out_ready && expected[WReader].size() != 0) begin
      check_beat("W reader", expected[WReader][0], out_beat[WReader], w_out_data, w_out_poison);
      check(w_out_last === (out_beat[WReader] == Beats - 1), $sformatf(
            "W reader: last is %b on beat %0d", w_out_last, out_beat[WReader]));
      out_beat[WReader]++;
      out_transfers++;
      if (out_beat[WReader] == Beats) begin
        locks[expected[WReader][0].slot]--;
        void'(expected[WReader].pop_front());
        out_beat[WReader] = 0;
      end
    end
    if (io_out_valid && io_out_ready && expected[IoReader].size() != 0) begin
      check_beat("I/O reader", expected[IoReader][0], out_beat[IoReader], io_out_data,
                 io_out_poison);
      check(
          io_out_index === 2'(out_beat[IoReader]) && io_out_last === (out_beat[IoReader] == Beats - 1),
          $sformatf(
          "I/O reader: index %0d last %b on beat %0d", io_out_index, io_out_last, out_beat[IoReader]
          ));
      out_beat[IoReader]++;
      out_transfers++;
      if (out_beat[IoReader] == Beats) begin
        locks[expected[IoReader][0].slot]--;
        void'(expected[IoReader].pop_front());
        out_beat[IoReader] = 0;
      end
    end

    // Bank writes of the cycle, from what was queued at its start
    land_writes(written_last);

    // Read requests see every write sent before them
    if (core_rd_valid && core_rd_ready) begin
      expected[CoreReader].push_back(snapshot(int'(core_rd_slot)));
      owe_report(expected[CoreReader][$], CoreReader + 1, -1);
      hold_core_rd = 1'b0;
      foreach (written_last[item]) if (written_last[item] == int'(core_rd_slot)) last_write_reads++;
    end
    if (w_rd_valid && w_rd_ready) begin
      expected[WReader].push_back(snapshot(int'(w_rd_slot)));
      owe_report(expected[WReader][$], WReader + 1, -1);
      hold_w_rd = 1'b0;
      foreach (written_last[item]) if (written_last[item] == int'(w_rd_slot)) last_write_reads++;
    end
    if (io_rd_valid && io_rd_ready) begin
      expected[IoReader].push_back(snapshot(int'(io_rd_slot)));
      owe_report(expected[IoReader][$], IoReader + 1, -1);
      hold_io_rd = 1'b0;
      foreach (written_last[item]) if (written_last[item] == int'(io_rd_slot)) last_write_reads++;
    end
    if ((core_rd_valid && !core_rd_ready) || (w_rd_valid && !w_rd_ready) || (io_rd_valid && !io_rd_ready)) begin
      request_full_cycles++;
    end

    // Writes sent in the cycle
    if (tracing) begin
      $display(
          "tb_kls_data_buf: cycle %0d sends rbeat %b slot %0d index %0d, iobeat %b slot %0d index %0d, cline %b slot %0d",
          cycle, rbeat_valid && rbeat_ready[rbeat_index], rbeat_slot, rbeat_index,
          iobeat_valid && iobeat_ready[iobeat_index], iobeat_slot, iobeat_index,
          cline_valid && cline_ready, cline_slot);
      $display(
          "tb_kls_data_buf: cycle %0d sends pline %b slot %0d, fline %b slot %0d, aline %b slot %0d, reserve %0d, release %b",
          cycle, pline_valid, pline_slot, fline_valid, fline_slot, aline_valid, aline_slot,
          line_reserve, line_release);
    end
    if (rbeat_valid && rbeat_ready[rbeat_index]) begin
      send_beat(Memory, int'(rbeat_slot), int'(rbeat_index), rbeat_data, rbeat_poison);
      hold_rbeat = 1'b0;
    end
    if (iobeat_valid && iobeat_ready[iobeat_index]) begin
      send_beat(Io, int'(iobeat_slot), int'(iobeat_index), iobeat_data, iobeat_poison);
      hold_iobeat = 1'b0;
    end
    if (cline_valid && cline_ready) begin
      skid = send_line(int'(cline_slot), cline_data, cline_poison);
      skid_valid = 1'b1;
      hold_cline = 1'b0;
    end
    if (pline_valid) begin
      line_queue.push_back(send_line(int'(pline_slot), pline_data, pline_poison));
      reserved--;
    end
    if (fline_valid) begin
      line_queue.push_back(send_line(int'(fline_slot), fline_data, fline_poison));
      reserved--;
    end
    if (aline_valid) begin
      line_queue.push_back(send_line(int'(aline_slot), aline_data, aline_poison));
    end
    if (line_release) reserved--;
    reserved += int'(line_reserve);
    check(line_queue.size() <= LineSlots, "model: more lines queued than the queue holds");

    // A slot leaves its writer once nothing is presented or on its way
    for (int slot = 0; slot < Slots; slot++) begin
      if (pending[slot] == 0 && presented[slot] == 0) owner[slot] = 0;
    end
  endfunction

  // One cycle: check the outputs, drive the inputs, follow the edge
  task automatic step();
    @(negedge clk);
    if (errors > 500) begin
      $fatal(1, "tb_kls_data_buf: stopped after %0d errors", errors);
    end
    if (rst_n) begin
      check_outputs();
      choose_inputs();
      #1;
      take_edge();
    end else begin
      drive_idle();
    end

    // Return after the edge, so a caller that changes inputs next does not change this cycle's
    @(posedge clk);
    #1;
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) step();
  endtask

  task automatic drain();
    int unsigned waited;
    rate_rbeat = 0;
    rate_iobeat = 0;
    rate_cline = 0;
    rate_line = 0;
    rate_read = 0;
    rate_out = 100;
    waited = 0;
    while (waited < 200 && (hold_rbeat || hold_iobeat || hold_cline || hold_core_rd || hold_w_rd || hold_io_rd ||
                            expected[0].size() != 0 || expected[1].size() != 0 || expected[2].size() != 0 ||
                            line_queue.size() != 0 || skid_valid || reserved != 0)) begin
      step();
      waited++;
    end
    run(8);
    check(waited < 200, $sformatf(
          "the buffer did not drain within 200 cycles: held %b%b%b%b%b%b, requests %0d %0d %0d, %0d lines queued, skid %b, %0d reserved",
          hold_rbeat,
          hold_iobeat,
          hold_cline,
          hold_core_rd,
          hold_w_rd,
          hold_io_rd,
          expected[0].size(),
          expected[1].size(),
          expected[2].size(),
          line_queue.size(),
          skid_valid,
          reserved
          ));
  endtask

  function automatic void knobs(int unsigned beats, int unsigned lines, int unsigned reads,
                                int unsigned outs);
    rate_rbeat = beats;
    rate_iobeat = beats;
    rate_cline = lines;
    rate_line = lines;
    rate_pipe = reads;
    rate_read = reads;
    rate_out = outs;
    bank_focus = -1;
    focus_percent = 50;
    slot_focus = -1;
    overload = load_percent() >= 90;
  endfunction

  // Writes a bank must take per hundred cycles at the most loaded bank. Above about one per cycle the
  // skid register and the beat queues below the line queue may starve, as the write order allows, so
  // a waiting read is not held to RequestLimit then.
  function automatic int unsigned load_percent();
    int unsigned focus;
    focus = bank_focus >= 0 ? focus_percent + (100 - focus_percent) / 4 : 25;
    return (2 * rate_rbeat * focus) / 100 + rate_line + rate_line + rate_cline;
  endfunction

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    model_reset();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Fill every slot through the skid register, so that reads compare known data
  task automatic fill_slots();
    for (int slot = 0; slot < Slots; slot++) begin
      cline_slot   = slot_t'(slot);
      cline_data   = random_line();
      cline_poison = '0;
      claim(slot, Skid);
      hold_cline = 1'b1;
      knobs(0, 0, 0, 100);
      for (int wait_cycles = 0; hold_cline && wait_cycles < 50; wait_cycles++) step();
      check(!hold_cline, $sformatf(
            "the pulled line of slot %0d was not taken within 50 cycles", slot));
      hold_cline = 1'b0;
    end
    drain();
  endtask

  // Directed: a read request of each kind and an S3 read with no conflict, with their latencies
  task automatic reader_latency();
    for (int reader = 0; reader < 3; reader++) begin
      int unsigned offered, beats;
      knobs(0, 0, 0, 100);
      rate_pipe = 0;
      @(negedge clk);
      check_outputs();
      drive_idle();
      core_out_ready = 1'b1;
      w_out_ready = 1'b1;
      io_out_ready = 1'b1;
      core_rd_valid = reader == CoreReader;
      w_rd_valid = reader == WReader;
      io_rd_valid = reader == IoReader;
      core_rd_slot = 5;
      w_rd_slot = 5;
      io_rd_slot = 5;
      locks[5]++;
      hold_core_rd = core_rd_valid;
      hold_w_rd = w_rd_valid;
      hold_io_rd = io_rd_valid;
      #1;
      check(core_rd_ready && w_rd_ready && io_rd_ready,
            "a reader refused a request with its queue empty");
      take_edge();
      offered = 0;
      beats   = 0;
      for (int unsigned wait_cycles = 1; wait_cycles <= 12; wait_cycles++) begin
        @(negedge clk);
        check_outputs();
        drive_idle();
        core_out_ready = 1'b1;
        w_out_ready = 1'b1;
        io_out_ready = 1'b1;
        if ((core_out_valid || w_out_valid || io_out_valid) && offered == 0) offered = wait_cycles;
        if (core_out_valid || w_out_valid || io_out_valid) beats++;
        #1;
        take_edge();
      end
      $display(
          "tb_kls_data_buf: reader %0d offered its first transfer %0d cycles after the request, %0d transfers",
          reader, offered, beats);
      if (reader == CoreReader) begin
        check(offered == 3 && beats == 1,
              "the core reader did not offer its line three cycles after the request");
      end else begin
        check(offered == 3 && beats == Beats,
              "a beat reader did not offer its first beat three cycles after the request and one beat a cycle");
      end
      drain();
    end
  endtask

  // Directed: every writer and reader in one cycle, on different slots
  task automatic every_source_one_cycle();
    for (int round = 0; round < 32; round++) begin
      knobs(0, 0, 0, 100);
      while (reserved < 2) begin
        @(negedge clk);
        check_outputs();
        drive_idle();
        core_out_ready = 1'b1;
        w_out_ready = 1'b1;
        io_out_ready = 1'b1;
        line_reserve = line_avail ? 2'd1 : 2'd0;
        #1;
        take_edge();
      end
      @(negedge clk);
      check_outputs();
      drive_idle();
      rbeat_valid = 1'b1;
      rbeat_slot = slot_t'(8 * (round % 8));
      rbeat_index = 2'(round % 4);
      rbeat_data = random_beat();
      rbeat_poison = round[0];
      iobeat_valid = 1'b1;
      iobeat_slot = slot_t'(8 * (round % 8) + 1);
      iobeat_index = 2'((round + 1) % 4);
      iobeat_data = random_beat();
      iobeat_poison = round[1];
      cline_valid = 1'b1;
      cline_slot = slot_t'(8 * (round % 8) + 2);
      cline_data = random_line();
      cline_poison = poison_t'(round % 16);
      pline_valid = 1'b1;
      pline_slot = slot_t'(8 * (round % 8) + 3);
      pline_data = random_line();
      pline_poison = poison_t'(round % 3);
      fline_valid = 1'b1;
      fline_slot = slot_t'(8 * ((round + 1) % 8) + 5);
      fline_data = random_line();
      fline_poison = poison_t'(round % 7);
      aline_valid = 1'b1;
      aline_slot = slot_t'(8 * (round % 8) + 4);
      aline_data = random_line();
      aline_poison = poison_t'(round % 5);
      pipe_rd_valid = pending[8*(round%8)+5] == 0;
      pipe_rd_slot = slot_t'(8 * (round % 8) + 5);
      core_rd_valid = 1'b1;
      core_rd_slot = slot_t'(8 * (round % 8) + 6);
      w_rd_valid = 1'b1;
      w_rd_slot = slot_t'(8 * (round % 8) + 7);
      io_rd_valid = 1'b1;
      io_rd_slot = slot_t'(8 * ((round + 1) % 8) + 7);
      claim(8 * (round % 8), Memory);
      claim(8 * (round % 8) + 1, Io);
      claim(8 * (round % 8) + 2, Skid);
      claim(8 * (round % 8) + 3, Queue);
      claim(8 * (round % 8) + 4, Queue);
      claim(8 * ((round + 1) % 8) + 5, Queue);
      locks[8*(round%8)+6]++;
      locks[8*(round%8)+7]++;
      locks[8*((round+1)%8)+7]++;
      hold_core_rd = 1'b1;
      hold_w_rd = 1'b1;
      hold_io_rd = 1'b1;
      core_out_ready = 1'b1;
      w_out_ready = 1'b1;
      io_out_ready = 1'b1;
      #1;
      check(rbeat_ready[rbeat_index] && iobeat_ready[iobeat_index] && cline_ready,
            "a write source was refused on an idle buffer");
      hold_rbeat  = !rbeat_ready[rbeat_index];
      hold_iobeat = !iobeat_ready[iobeat_index];
      hold_cline  = !cline_ready;
      take_edge();
      drain();
    end
  endtask

  // Flip stored bits of one code word through the bank's macro models. A bank word holds four 72-bit
  // code words from bit 0 and the poison bit above them, in 64-bit macro columns.
  `define KLS_BANK_CELL(BANK,
                        COLUMN) \
  dut.gen_bank[BANK].u_ram.gen_macros.gen_row[0].gen_column[COLUMN].gen_fakeregfile_64x64.u_macro.u_model.mem

  task automatic flip(int slot, int bank, int word, int bits);
    int positions[$];
    positions.push_back(word * 72);
    if (bits == 2) positions.push_back(word * 72 + 36);
    foreach (positions[item]) begin
      int column, position;
      column   = positions[item] / 64;
      position = positions[item] % 64;
      case (bank * 4 + column)
        0: `KLS_BANK_CELL(0, 0) [slot][position] = ~`KLS_BANK_CELL(0, 0) [slot][position];
        1: `KLS_BANK_CELL(0, 1) [slot][position] = ~`KLS_BANK_CELL(0, 1) [slot][position];
        2: `KLS_BANK_CELL(0, 2) [slot][position] = ~`KLS_BANK_CELL(0, 2) [slot][position];
        3: `KLS_BANK_CELL(0, 3) [slot][position] = ~`KLS_BANK_CELL(0, 3) [slot][position];
        4: `KLS_BANK_CELL(1, 0) [slot][position] = ~`KLS_BANK_CELL(1, 0) [slot][position];
        5: `KLS_BANK_CELL(1, 1) [slot][position] = ~`KLS_BANK_CELL(1, 1) [slot][position];
        6: `KLS_BANK_CELL(1, 2) [slot][position] = ~`KLS_BANK_CELL(1, 2) [slot][position];
        7: `KLS_BANK_CELL(1, 3) [slot][position] = ~`KLS_BANK_CELL(1, 3) [slot][position];
        8: `KLS_BANK_CELL(2, 0) [slot][position] = ~`KLS_BANK_CELL(2, 0) [slot][position];
        9: `KLS_BANK_CELL(2, 1) [slot][position] = ~`KLS_BANK_CELL(2, 1) [slot][position];
        10: `KLS_BANK_CELL(2, 2) [slot][position] = ~`KLS_BANK_CELL(2, 2) [slot][position];
        11: `KLS_BANK_CELL(2, 3) [slot][position] = ~`KLS_BANK_CELL(2, 3) [slot][position];
        12: `KLS_BANK_CELL(3, 0) [slot][position] = ~`KLS_BANK_CELL(3, 0) [slot][position];
        13: `KLS_BANK_CELL(3, 1) [slot][position] = ~`KLS_BANK_CELL(3, 1) [slot][position];
        14: `KLS_BANK_CELL(3, 2) [slot][position] = ~`KLS_BANK_CELL(3, 2) [slot][position];
        default: `KLS_BANK_CELL(3, 3) [slot][position] = ~`KLS_BANK_CELL(3, 3) [slot][position];
      endcase
    end
    corrupt[slot][bank] = bits;
  endtask

  // Directed: a flipped word read by the S3 read, used and unused, and by each bank reader
  task automatic ecc_errors();
    for (int bits = 1; bits <= 2; bits++) begin
      for (int reader = 0; reader < 4; reader++) begin
        int slot, beat;
        slot = 24 + 4 * (bits - 1) + reader;
        beat = (reader + bits) % Beats;
        knobs(0, 0, 0, 100);
        rate_pipe = 0;
        drain();
        @(negedge clk);
        flip(slot, beat, bits, bits);
        $display("tb_kls_data_buf: %0d flipped bit(s) in slot %0d beat %0d, read by reader %0d",
                 bits, slot, beat, reader);
        check_outputs();
        drive_idle();
        core_out_ready = 1'b1;
        w_out_ready = 1'b1;
        io_out_ready = 1'b1;
        if (reader == 0) begin
          pipe_rd_valid = 1'b1;
          pipe_rd_slot  = slot_t'(slot);
        end else begin
          core_rd_valid = reader == 1;
          w_rd_valid = reader == 2;
          io_rd_valid = reader == 3;
          core_rd_slot = slot_t'(slot);
          w_rd_slot = slot_t'(slot);
          io_rd_slot = slot_t'(slot);
          locks[slot]++;
          hold_core_rd = core_rd_valid;
          hold_w_rd = w_rd_valid;
          hold_io_rd = io_rd_valid;
        end
        #1;
        take_edge();
        @(posedge clk);
        #1;

        // Use the S3 read, then read the slot again without using it, which must not report
        for (int wait_cycles = 0; wait_cycles < 30; wait_cycles++) begin
          @(negedge clk);
          check_outputs();
          drive_idle();
          core_out_ready = 1'b1;
          w_out_ready = 1'b1;
          io_out_ready = 1'b1;
          pipe_rd_used = reader == 0 && wait_cycles == 0;
          if (reader == 0 && wait_cycles == 4) begin
            pipe_rd_valid = 1'b1;
            pipe_rd_slot  = slot_t'(slot);
          end
          #1;
          take_edge();
          @(posedge clk);
          #1;
        end
        check(reports.size() == 0, $sformatf(
              "%0d error report(s) of slot %0d missing", reports.size(), slot));
        reports.delete();

        // Write the slot again, which removes the flip
        cline_slot   = slot_t'(slot);
        cline_data   = random_line();
        cline_poison = '0;
        claim(slot, Skid);
        hold_cline = 1'b1;
        for (int wait_cycles = 0; hold_cline && wait_cycles < 50; wait_cycles++) step();
        drain();
      end
    end
  endtask

  // Directed: a read of a slot requested in the cycle its last write lands
  task automatic read_at_last_write();
    for (int round = 0; round < 24; round++) begin
      int slot;
      slot = 40 + round % 16;
      knobs(0, 0, 0, 100);
      // Keep the bank busy with memory beats so the pulled line lands late
      bank_focus = round % 4;
      for (int beat = 0; beat < 3; beat++) begin
        @(negedge clk);
        check_outputs();
        drive_idle();
        rbeat_valid  = 1'b1;
        rbeat_slot   = slot_t'(round % 8);
        rbeat_index  = 2'(round % 4);
        rbeat_data   = random_beat();
        rbeat_poison = 1'b0;
        claim(round % 8, Memory);
        if (beat == 0) begin
          cline_valid  = 1'b1;
          cline_slot   = slot_t'(slot);
          cline_data   = random_line();
          cline_poison = poison_t'(round % 16);
          claim(slot, Skid);
        end
        #1;
        hold_rbeat = !rbeat_ready[rbeat_index];
        hold_cline = cline_valid && !cline_ready;
        take_edge();
      end
      // Request every reader in the cycle the slot's last beat is written
      for (int wait_cycles = 0; wait_cycles < 20 && pending[slot] != 0; wait_cycles++) begin
        @(negedge clk);
        check_outputs();
        drive_idle();
        core_out_ready = 1'b1;
        w_out_ready = 1'b1;
        io_out_ready = 1'b1;
        if (pending[slot] == 1 && memory_queue[round % 4].size() == 0 && io_queue[round % 4].size() == 0 &&
            line_queue.size() == 0) begin
          core_rd_valid = round % 3 == 0;
          w_rd_valid = round % 3 == 1;
          io_rd_valid = round % 3 == 2;
          core_rd_slot = slot_t'(slot);
          w_rd_slot = slot_t'(slot);
          io_rd_slot = slot_t'(slot);
          locks[slot]++;
          hold_core_rd = core_rd_valid;
          hold_w_rd = w_rd_valid;
          hold_io_rd = io_rd_valid;
        end
        #1;
        take_edge();
      end
      // The S3 read in the first cycle the slot is not busy
      @(negedge clk);
      check_outputs();
      drive_idle();
      core_out_ready = 1'b1;
      w_out_ready = 1'b1;
      io_out_ready = 1'b1;
      pipe_rd_valid = 1'b1;
      pipe_rd_slot = slot_t'(slot);
      check(pending[slot] == 0, "model: the slot is still busy");
      #1;
      take_edge();
      drain();
    end
  endtask

  initial begin
    int unsigned seed;

    tracing = $test$plusargs("trace");
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = (seed == 0) ? 32'h1 : seed;
    $display("tb_kls_data_buf: seed %0d", seed);
    all_sources_cycles = 0;
    bank_conflict_cycles = 0;
    io_full_cycles = 0;
    line_full_cycles = 0;
    skid_full_cycles = 0;
    request_full_cycles = 0;
    last_write_reads = 0;
    pipe_reads = 0;
    out_transfers = 0;
    drive_idle();
    model_reset();
    knobs(0, 0, 0, 100);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    begin_case("state after reset");
    run(2);
    end_case();

    begin_case("fill every slot");
    fill_slots();
    end_case();

    begin_case("reader latency without conflicts");
    reader_latency();
    end_case();

    begin_case("every source and reader in one cycle");
    every_source_one_cycle();
    end_case();

    begin_case("conflicts on one bank");
    knobs(25, 15, 40, 80);
    bank_focus = 2;
    focus_percent = 70;
    overload = load_percent() >= 90;
    $display("tb_kls_data_buf: bank 2 takes about %0d writes in 100 cycles", load_percent());
    run(3000);
    drain();
    end_case();

    // Overload one bank in bursts, so the writers below the memory queue starve only for a while
    begin_case("full queues");
    for (int burst = 0; burst < 30; burst++) begin
      knobs(100, 100, 60, 15);
      bank_focus = 1;
      focus_percent = 70;
      slot_focus = 16;
      overload = 1'b1;
      run(60);
      knobs(10, 10, 20, 100);
      run(80);
    end
    drain();
    end_case();

    begin_case("read in the cycle the last write lands");
    read_at_last_write();
    end_case();

    begin_case("ECC errors on every reader");
    ecc_errors();
    end_case();

    begin_case("reset in mid-traffic");
    knobs(80, 60, 50, 60);
    run(500);
    apply_reset(3);
    knobs(0, 0, 0, 100);
    run(2);
    fill_slots();
    knobs(80, 60, 50, 60);
    run(1000);
    drain();
    end_case();

    begin_case("random traffic");
    for (int unsigned block = 0; block < RandomCycles / 1000; block++) begin
      knobs(10 + random_below(50), 10 + random_below(60), 10 + random_below(80), 20 + random_below(
            80));
      if (chance(50)) bank_focus = int'(random_below(Beats));
      if (chance(50)) slot_focus = int'(random_below(Slots - 4));
      overload = load_percent() >= 90;
      run(1000);
      if (block % 5 == 4) begin
        $display("tb_kls_data_buf: %0d random cycles, %0d errors", (block + 1) * 1000, errors);
      end
    end
    drain();
    end_case();

    begin_case("stimulus reached every corner");
    $display(
        "tb_kls_data_buf: %0d cycles with every port active, %0d bank conflicts, %0d with an I/O queue full",
        all_sources_cycles, bank_conflict_cycles, io_full_cycles);
    $display(
        "tb_kls_data_buf: %0d with the line queue full, %0d with the skid register full, %0d refused requests",
        line_full_cycles, skid_full_cycles, request_full_cycles);
    $display("tb_kls_data_buf: %0d reads at a last write, %0d S3 reads, %0d reader transfers",
             last_write_reads, pipe_reads, out_transfers);
    check(
        all_sources_cycles != 0 && bank_conflict_cycles != 0 && io_full_cycles != 0 && line_full_cycles != 0,
        "the stimulus missed a corner of the write side");
    check(
        skid_full_cycles != 0 && request_full_cycles != 0 && last_write_reads != 0 && pipe_reads != 0 &&
          out_transfers != 0,
        "the stimulus missed a corner of the read side");
    end_case();

    `KLS_UNIT_VERDICT("tb_kls_data_buf")
  end

endmodule
