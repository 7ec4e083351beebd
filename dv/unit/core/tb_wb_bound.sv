// Writeback entry bound testbench
`include "kls_unit.svh"
`include "kls_types.svh"

module tb_wb_bound;

  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;
  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Entries = Cfg.wb_entries;
  localparam int unsigned Partitions = Cfg.partitions;
  localparam int unsigned Limit = 4;
  localparam int unsigned TotalLimit = 7;
  localparam int unsigned RandomCycles = 20_000;
  localparam longint unsigned WatchdogCycles = 100_000;

  // Clock, reset and cycle count
  `KLS_UNIT_CLOCK("tb_wb_bound", 5, WatchdogCycles)

  // Device under test
  logic                    take_valid;
  wb_idx_t                 take_idx;
  part_t                   take_part;
  logic      [Entries-1:0] free;
  part_vec_t               full;
  part_vec_t               freed;

  kls_wb_bound #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .take_valid_i(take_valid),
      .take_idx_i  (take_idx),
      .take_part_i (take_part),
      .free_i      (free),
      .full_o      (full),
      .freed_o     (freed)
  );

  // Reference state
  // The buffer entries are busy or free. A marked entry belongs to a no-allocate unique read of
  // its owner partition and counts against the limits until the buffer shows it free.
  bit          busy        [   Entries];
  bit          marked      [   Entries];
  int unsigned owner       [   Entries];
  bit          total_full;
  bit          expect_full [Partitions];
  bit          expect_freed[Partitions];
  int unsigned takes;
  int unsigned refusals;
  int unsigned peak_total;
  int unsigned peak_part;

  `KLS_UNIT_CASES("tb_wb_bound", 20, cycle)

  // Count marked entries
  function automatic int unsigned marked_of(int part);
    int unsigned count;
    count = 0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (marked[entry] && (part < 0 || owner[entry] == part)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Reset, clearing the reference
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    take_valid = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      busy[entry]   = 1'b0;
      marked[entry] = 1'b0;
      owner[entry]  = 0;
    end
    for (int part = 0; part < Partitions; part++) begin
      expect_full[part]  = 1'b0;
      expect_freed[part] = 1'b0;
    end
    total_full = 1'b0;
    drive_free();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic void drive_free();
    for (int entry = 0; entry < Entries; entry++) begin
      free[entry] = !busy[entry];
    end
  endfunction

  // Advance one cycle
  // Inputs are driven after the falling edge. At the rising edge the reference releases the marked
  // entries that the buffer shows free, takes the marked entry, and applies the buffer's frees and
  // other reservations, which the buffer shows from the next cycle.
  task automatic step(bit do_take, int unsigned entry_taken, int unsigned part,
                      bit [Entries-1:0] frees, bit [Entries-1:0] others);
    bit released;
    take_valid = do_take;
    take_idx   = wb_idx_t'(entry_taken);
    take_part  = part_t'(part);
    drive_free();
    @(posedge clk);

    // Release and take marks
    released = 1'b0;
    for (int index = 0; index < Partitions; index++) begin
      expect_freed[index] = 1'b0;
    end
    for (int entry = 0; entry < Entries; entry++) begin
      if (marked[entry] && !busy[entry]) begin
        marked[entry] = 1'b0;
        released = 1'b1;
        expect_freed[owner[entry]] = 1'b1;
      end
    end
    if (released && total_full) begin
      for (int index = 0; index < Partitions; index++) begin
        expect_freed[index] = 1'b1;
      end
    end
    if (do_take) begin
      marked[entry_taken] = 1'b1;
      owner[entry_taken]  = part;
      busy[entry_taken]   = 1'b1;
    end

    // Step the buffer
    for (int entry = 0; entry < Entries; entry++) begin
      if (frees[entry] && !(do_take && entry == entry_taken)) begin
        busy[entry] = 1'b0;
      end
      if (others[entry] && !busy[entry]) begin
        busy[entry] = 1'b1;
      end
    end

    // Expected flags
    total_full = marked_of(-1) >= TotalLimit;
    for (int index = 0; index < Partitions; index++) begin
      expect_full[index] = marked_of(index) >= Limit || total_full;
      peak_part = (marked_of(index) > peak_part) ? marked_of(index) : peak_part;
    end
    peak_total = (marked_of(-1) > peak_total) ? marked_of(-1) : peak_total;
    check(marked_of(-1) <= TotalLimit, $sformatf("%0d entries marked in all", marked_of(-1)));

    #1;
    for (int index = 0; index < Partitions; index++) begin
      check(full[index] == expect_full[index], $sformatf(
            "partition %0d full %0d, expected %0d (%0d marked, %0d in all)",
            index,
            full[index],
            expect_full[index],
            marked_of(
                index
            ),
            marked_of(
                -1
            )
            ));
      check(freed[index] == expect_freed[index], $sformatf(
            "partition %0d freed %0d, expected %0d", index, freed[index], expect_freed[index]));
      check(marked_of(index) <= Limit, $sformatf(
            "partition %0d has %0d entries marked", index, marked_of(index)));
    end
    @(negedge clk);
  endtask

  // Take a marked entry for a partition in a free entry
  task automatic take(int unsigned part);
    int unsigned entry;
    entry = 0;
    while (busy[entry]) begin
      entry++;
    end
    check(!full[part], $sformatf("partition %0d full before its take", part));
    step(1'b1, entry, part, '0, '0);
  endtask

  // Free the first busy marked entry of a partition
  task automatic free_of(int unsigned part);
    bit [Entries-1:0] frees;
    frees = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (marked[entry] && busy[entry] && owner[entry] == part && frees == '0) begin
        frees[entry] = 1'b1;
      end
    end
    step(1'b0, 0, 0, frees, '0);
  endtask

  // Directed limits
  task automatic case_limits();
    begin_case("limits");
    reset_dut();
    for (int count = 0; count < Limit; count++) begin
      take(0);
    end
    step(1'b0, 0, 0, '0, '0);
    check(full[0] && !full[1], "partition 0 not alone at its limit after four takes");
    free_of(0);
    step(1'b0, 0, 0, '0, '0);
    check(!full[0], "partition 0 still full after one of its entries freed");
    take(0);
    for (int count = 0; count < TotalLimit - Limit; count++) begin
      take(1);
    end
    step(1'b0, 0, 0, '0, '0);
    check(full == '1, "not every partition full with seven entries marked");
    free_of(1);
    step(1'b0, 0, 0, '0, '0);
    check(!full[2] && !full[1] && full[0], "total limit not lifted after a free");
    end_case();
  endtask

  // Random takes, frees and other reservations
  task automatic case_random();
    begin_case("random");
    reset_dut();
    takes = 0;
    refusals = 0;
    peak_total = 0;
    peak_part = 0;
    for (int count = 0; count < RandomCycles; count++) begin
      bit                        do_take;
      int unsigned               part;
      int unsigned               entry;
      bit          [Entries-1:0] frees;
      bit          [Entries-1:0] others;
      part = $urandom_range(Partitions - 1);
      entry = $urandom_range(Entries - 1);
      do_take = ($urandom_range(3) != 0) && !busy[entry];
      if (do_take && full[part]) begin
        do_take = 1'b0;
        refusals++;
      end
      takes += do_take;
      for (int index = 0; index < Entries; index++) begin
        frees[index]  = busy[index] && ($urandom_range(15) == 0);
        others[index] = $urandom_range(63) == 0;
      end
      step(do_take, entry, part, frees, others);
    end
    $display(
        "tb_wb_bound:   %0d takes, %0d refused at a limit, at most %0d marked for one partition, %0d in all",
        takes, refusals, peak_part, peak_total);
    check(peak_part == Limit && peak_total == TotalLimit,
          "the random case never reached both limits");
    end_case();
  endtask

  // Run every case
  initial begin
    take_valid = 1'b0;
    take_idx   = '0;
    take_part  = '0;
    case_limits();
    case_random();
    `KLS_UNIT_VERDICT("tb_wb_bound")
  end

endmodule
