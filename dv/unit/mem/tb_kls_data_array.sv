// Data array testbench
`include "kls_unit.svh"
`include "kls_types.svh"

module tb;

`ifdef KLS_FULL_BUILD
  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgFull;
`else
  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;
`endif

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned RowWidth = kls_pkg::set_width(Cfg) + kls_pkg::way_width(Cfg);
  localparam int unsigned Rows = Cfg.sets * Cfg.ways;
  localparam int unsigned Banks = kls_pkg::BeatsPerLine;
  localparam int unsigned Words = kls_pkg::WordsPerBeat;
  localparam int unsigned CodeWidth = 72;
  localparam int unsigned BankWidth = Words * CodeWidth;
  localparam int unsigned PoolRows = 48;
  localparam int unsigned Operations = 6000;
  localparam int unsigned WatchdogCycles = 20000;

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [Banks-1:0][BankWidth-1:0] banks_t;

  // Injected flips per word of a stored row
  typedef logic [Banks-1:0][Words-1:0][1:0] flip_count_t;

  logic clk;
  logic rst_n;
  logic req;
  logic we;
  row_t row;
  line_t wdata;
  line_t rdata;
  logic corrected;
  poison_t uncorrectable;
  row_t error_row;

  kls_data_array #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_i          (req),
      .we_i           (we),
      .row_i          (row),
      .wdata_i        (wdata),
      .rdata_o        (rdata),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable),
      .error_row_o    (error_row)
  );

  // Clock and watchdog
  `KLS_UNIT_WATCHDOG("tb_kls_data_array", WatchdogCycles)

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

  function automatic line_t random_line();
    line_t line;
    for (int unsigned part = 0; part < kls_pkg::LineWidth / 32; part++) begin
      line[part*32+:32] = random_word();
    end
    return line;
  endfunction

  // Reference contents
  row_t        pool_rows       [PoolRows];
  line_t       model_data      [PoolRows];
  logic        model_valid     [PoolRows];
  flip_count_t model_flips     [PoolRows];

  int unsigned checks;
  int unsigned failed_checks;
  int unsigned failures;
  int unsigned corrected_reads;
  int unsigned poisoned_reads;
  int unsigned clean_reads;

  `KLS_UNIT_FAIL("tb_kls_data_array")

  // Write one line, with optional bit flips on the way into the banks
  banks_t forced_code;

  task automatic write_row(int unsigned slot, line_t line, banks_t flips);
    @(negedge clk);
    req   = 1'b1;
    we    = 1'b1;
    row   = pool_rows[slot];
    wdata = line;
    #1;
    if (flips != '0) begin
      forced_code = dut.bank_wdata ^ flips;
      force dut.bank_wdata = forced_code;
    end
    @(posedge clk);
    #1;
    release dut.bank_wdata;
    model_data[slot]  = line;
    model_valid[slot] = 1'b1;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      for (int unsigned word = 0; word < Words; word++) begin
        model_flips[slot][bank][word] = 2'($countones(flips[bank][word*CodeWidth+:CodeWidth]));
      end
    end
  endtask

  // Read one line and compare it with the reference one cycle later
  task automatic read_row(int unsigned slot);
    logic        expect_corrected;
    poison_t     expect_poison;
    int unsigned failures_before;
    @(negedge clk);
    req = 1'b1;
    we = 1'b0;
    row = pool_rows[slot];
    wdata = 'x;
    @(negedge clk);
    req = 1'b0;
    we = 1'b0;
    expect_corrected = 1'b0;
    expect_poison = '0;
    checks++;
    failures_before = failures;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      for (int unsigned word = 0; word < Words; word++) begin
        int unsigned lsb;
        lsb = (bank * Words + word) * 64;
        case (model_flips[slot][bank][word])
          2'd0, 2'd1: begin
            if (rdata[lsb+:64] !== model_data[slot][lsb+:64]) begin
              fail($sformatf(
                   "row %0d bank %0d word %0d read %h, expected %h",
                   row,
                   bank,
                   word,
                   rdata[lsb+:64],
                   model_data[slot][lsb+:64]
                   ));
            end
            if (model_flips[slot][bank][word] == 2'd1) begin
              expect_corrected = 1'b1;
            end
          end
          default: expect_poison[bank] = 1'b1;
        endcase
      end
    end
    if (corrected !== expect_corrected) begin
      fail($sformatf("row %0d corrected %b, expected %b", row, corrected, expect_corrected));
    end
    if (uncorrectable !== expect_poison) begin
      fail($sformatf("row %0d uncorrectable %b, expected %b", row, uncorrectable, expect_poison));
    end
    if (error_row !== pool_rows[slot]) begin
      fail($sformatf("error row %0d, expected %0d", error_row, pool_rows[slot]));
    end
    if (failures != failures_before) begin
      failed_checks++;
    end
    if (expect_poison != '0) begin
      poisoned_reads++;
    end else if (expect_corrected) begin
      corrected_reads++;
    end else begin
      clean_reads++;
    end
  endtask

  task automatic idle();
    @(negedge clk);
    req = 1'b0;
    we  = 1'b0;
  endtask

  // Check that error flags follow reads only
  logic read_last;
  int unsigned quiet_checks;

  always @(posedge clk) begin
    read_last <= rst_n && req && !we;
  end

  always @(negedge clk) begin
    if (rst_n && !read_last) begin
      quiet_checks++;
      checks++;
      if (corrected !== 1'b0 || uncorrectable !== '0) begin
        failed_checks++;
        fail($sformatf("error flags %b %b without a read", corrected, uncorrectable));
      end
    end
  end

  // Check that the error row holds the last read's row between reads
  row_t last_read_row;
  logic read_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_seen <= 1'b0;
    end else if (req && !we) begin
      read_seen     <= 1'b1;
      last_read_row <= row;
    end
  end

  always @(negedge clk) begin
    if (rst_n && read_seen && !read_last) begin
      checks++;
      if (error_row !== last_read_row) begin
        failed_checks++;
        fail($sformatf(
             "error row %0d changed without a read, last read %0d", error_row, last_read_row));
      end
    end
  end

  // Pick a flip pattern: none, single, double in one word, or singles in two words
  function automatic banks_t random_flips(int unsigned kind);
    banks_t flips;
    int unsigned bank;
    int unsigned word;
    int unsigned first;
    int unsigned second;
    flips  = '0;
    bank   = random_below(Banks);
    word   = random_below(Words);
    first  = random_below(CodeWidth);
    second = (first + 1 + random_below(CodeWidth - 1)) % CodeWidth;
    case (kind)
      1: flips[bank][word*CodeWidth+first] = 1'b1;
      2: begin
        flips[bank][word*CodeWidth+first]  = 1'b1;
        flips[bank][word*CodeWidth+second] = 1'b1;
      end
      3: begin
        flips[bank][word*CodeWidth+first] = 1'b1;
        bank = (bank + 1 + random_below(Banks - 1)) % Banks;
        flips[bank][word*CodeWidth+second] = 1'b1;
      end
      default: ;
    endcase
    return flips;
  endfunction

  initial begin
    int unsigned seed;
    int unsigned slot;
    int unsigned choice;
    banks_t zero_code;

    // Take +seed=N, or else a number drawn from the simulator's own seed
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = $urandom;
    end
    rng_state = (seed == 0) ? 32'h1 : seed;
    $display("tb_kls_data_array: seed %0d, %0d operations, %0d ways of %0d sets", seed, Operations,
             Cfg.ways, Cfg.sets);

    cycle = 0;
    req = 1'b0;
    we = 1'b0;
    row = '0;
    wdata = '0;
    rst_n = 1'b0;
    checks = 0;
    failures = 0;
    failed_checks = 0;
    quiet_checks = 0;
    corrected_reads = 0;
    poisoned_reads = 0;
    clean_reads = 0;

    // Choose rows, including both ends of the array
    pool_rows[0] = '0;
    pool_rows[1] = row_t'(Rows - 1);
    for (int unsigned index = 0; index < PoolRows; index++) begin
      logic taken;
      if (index >= 2) begin
        do begin
          pool_rows[index] = row_t'(random_below(Rows));
          taken = 1'b0;
          for (int unsigned other = 0; other < index; other++) begin
            if (pool_rows[other] == pool_rows[index]) begin
              taken = 1'b1;
            end
          end
        end while (taken);
      end
      model_valid[index] = 1'b0;
      model_flips[index] = '0;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Check that an all-zero line encodes to all-zero check bits
    @(negedge clk);
    wdata = '0;
    #1;
    zero_code = dut.bank_wdata;
    checks++;
    if (zero_code !== '0) begin
      failed_checks++;
      fail("all-zero line does not encode to all-zero code words");
    end

    // Fill every pool row cleanly and read it back
    $display("tb_kls_data_array: writing %0d rows", PoolRows);
    for (int unsigned index = 0; index < PoolRows; index++) begin
      write_row(index, random_line(), '0);
    end
    for (int unsigned index = 0; index < PoolRows; index++) begin
      read_row(index);
    end

    // Directed error cases on row 0 and the last row
    $display("tb_kls_data_array: directed single, double and split errors");
    for (int unsigned kind = 1; kind <= 3; kind++) begin
      for (int unsigned repeat_index = 0; repeat_index < 8; repeat_index++) begin
        slot = repeat_index % 2;
        write_row(slot, random_line(), random_flips(kind));
        read_row(slot);
        read_row(slot);
      end
    end

    // Flip every bit of one code word in turn, one at a time
    $display("tb_kls_data_array: single flips over a whole code word");
    for (int unsigned position = 0; position < CodeWidth; position++) begin
      banks_t flips;
      flips = '0;
      flips[position%Banks][(position%Words)*CodeWidth+position] = 1'b1;
      write_row(2, random_line(), flips);
      read_row(2);
    end

    // Random traffic
    $display("tb_kls_data_array: random traffic");
    for (int unsigned operation = 0; operation < Operations; operation++) begin
      slot   = random_below(PoolRows);
      choice = random_below(10);
      if (choice < 4) begin
        choice = random_below(8);
        write_row(slot, random_line(), random_flips(choice < 5 ? 0 : choice - 4));
      end else if (choice < 9) begin
        read_row(slot);
      end else begin
        idle();
      end
      if (operation % 2000 == 1999) begin
        $display("tb_kls_data_array: %0d operations, %0d checks, %0d failures", operation + 1,
                 checks, failures);
      end
    end

    // Back-to-back reads and writes without idle cycles
    $display("tb_kls_data_array: back-to-back accesses");
    for (int unsigned index = 0; index < 64; index++) begin
      slot = random_below(PoolRows);
      write_row(slot, random_line(), '0);
      read_row(slot);
    end

    idle();
    $display("tb_kls_data_array: %0d cycles without a read checked for quiet flags", quiet_checks);
    $display("tb_kls_data_array: reads clean %0d, corrected %0d, poisoned %0d", clean_reads,
             corrected_reads, poisoned_reads);
    checks++;
    if (corrected_reads == 0 || poisoned_reads == 0) begin
      failed_checks++;
      fail("error injection never reached a read");
    end
    $display("tb_kls_data_array: %0d passed, %0d failed", checks - failed_checks, failed_checks);
    if (failures != 0) begin
      $fatal(1, "tb_kls_data_array: FAILED");
    end
    $display("tb_kls_data_array: PASSED");
    $finish;
  end

endmodule
