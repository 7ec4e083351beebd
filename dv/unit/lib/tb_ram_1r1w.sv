// One-read one-write RAM testbench
module tb_ram_1r1w;

  localparam int unsigned Configs = 10;
  localparam int unsigned DepthList[Configs] = '{
      1024,
      1024,
      1024,
      1024,
      1024,
      1024,
      256,
      48,
      32,
      64
  };
  localparam int unsigned WidthList[Configs] = '{64, 240, 28, 22, 13, 39, 13, 1024, 200, 46};
  localparam int unsigned Operations = 6000;
  localparam int unsigned PoolSize = 64;
  localparam int unsigned MaxWidth = 1024;

  logic        clk = 1'b0;
  int unsigned errors = 0;
  bit          finished   [Configs];

  always #5 clk = ~clk;

  // Report a failed check
  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors <= 10) begin
        $error("tb_ram_1r1w: %s", message);
      end
    end
  endfunction

  // Draw random data of any width
  function automatic logic [MaxWidth-1:0] random_word();
    logic [MaxWidth-1:0] word;
    for (int unsigned chunk = 0; chunk < MaxWidth / 32; chunk++) begin
      word[chunk*32+:32] = $urandom;
    end
    return word;
  endfunction

  for (genvar config_index = 0; config_index < Configs; config_index++) begin : gen_config
    localparam int unsigned Depth = DepthList[config_index];
    localparam int unsigned Width = WidthList[config_index];
    localparam int unsigned AddrWidth = kls_lib_pkg::kls_index_width(Depth);
    localparam bit Tiled = Depth * Width > kls_lib_pkg::RamFlopMaxBits;
    localparam kls_lib_pkg::ram_macro_e Macro = kls_lib_pkg::kls_ram_1r1w_macro(Depth, Width);
    localparam int unsigned MacroDepth = Tiled ? kls_lib_pkg::kls_ram_macro_depth(Macro) : Depth;
    localparam int unsigned Rows = Tiled ? kls_lib_pkg::kls_ram_rows(Macro, Depth) : 1;
    localparam int unsigned Columns = Tiled ? kls_lib_pkg::kls_ram_columns(Macro, Width) : 1;

    logic                 re;
    logic [AddrWidth-1:0] raddr;
    logic [    Width-1:0] rdata;
    logic                 we;
    logic [AddrWidth-1:0] waddr;
    logic [    Width-1:0] wdata;

    kls_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i  (clk),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata)
    );

    // Drive at the falling edge and check the read of the edge before
    initial begin
      logic [Width-1:0] model[int unsigned];
      int unsigned pool[PoolSize];
      int unsigned row_reads[Rows];
      int unsigned row_words;
      logic [Width-1:0] expected;
      bit expected_known;
      int unsigned checked_reads;
      int unsigned collisions;
      int unsigned held_cycles;
      re = 1'b0;
      we = 1'b0;
      raddr = '0;
      waddr = '0;
      wdata = '0;
      expected = '0;
      expected_known = 1'b0;
      checked_reads = 0;
      collisions = 0;
      held_cycles = 0;
      foreach (row_reads[row]) row_reads[row] = 0;

      // Pick addresses in every row, with both ends of the array
      foreach (pool[slot]) begin
        pool[slot] = $urandom_range(Depth - 1);
      end
      pool[0] = 0;
      pool[1] = Depth - 1;
      for (int unsigned row = 0; row < Rows && row + 2 < PoolSize; row++) begin
        row_words = (Depth - row * MacroDepth < MacroDepth) ? Depth - row * MacroDepth : MacroDepth;
        pool[row+2] = row * MacroDepth + $urandom_range(row_words - 1);
      end

      for (int unsigned operation = 0; operation < Operations; operation++) begin
        @(negedge clk);
        if (expected_known) begin
          check(rdata == expected, $sformatf(
                "%0dx%0d operation %0d: read %h, expected %h",
                Depth,
                Width,
                operation,
                rdata,
                expected
                ));
          held_cycles += int'(!re);
        end

        // Read and write, often the same address
        re = ($urandom_range(9) < 6);
        we = ($urandom_range(9) < 6);
        raddr = AddrWidth'(pool[$urandom_range(PoolSize-1)]);
        waddr = ($urandom_range(3) == 0) ? raddr : AddrWidth'(pool[$urandom_range(PoolSize-1)]);
        wdata = random_word() [Width-1:0];

        // A read takes the data from before this edge's write
        if (re) begin
          expected_known = model.exists(raddr);
          if (expected_known) begin
            expected = model[raddr];
            checked_reads++;
            collisions += int'(we && waddr == raddr);
            row_reads[raddr/MacroDepth]++;
          end
        end
        if (we) begin
          model[waddr] = wdata;
        end
      end

      @(negedge clk);
      re = 1'b0;
      we = 1'b0;
      foreach (row_reads[row]) begin
        check(row_reads[row] > 0, $sformatf("%0dx%0d: no checked read in row %0d", Depth, Width, row
              ));
      end
      check(collisions > 0 && held_cycles > 0, $sformatf(
            "%0dx%0d: %0d collisions and %0d held cycles checked",
            Depth,
            Width,
            collisions,
            held_cycles
            ));
      if (Tiled) begin
        $display(
            "tb_ram_1r1w: %0dx%0d on %s, %0d rows x %0d columns, %0d reads checked, %0d with a write to the same address",
            Depth, Width, Macro.name(), Rows, Columns, checked_reads, collisions);
      end else begin
        $display(
            "tb_ram_1r1w: %0dx%0d in flip-flops, %0d reads checked, %0d with a write to the same address",
            Depth, Width, checked_reads, collisions);
      end
      finished[config_index] = 1'b1;
    end
  end

  // Wait for every size, with a watchdog
  initial begin
    repeat (Operations + 10) @(posedge clk);
    check(finished.sum() with (int'(item)) == Configs, "watchdog expired");
    if (errors == 0) begin
      $display("tb_ram_1r1w: PASS");
    end else begin
      $error("tb_ram_1r1w: FAIL, %0d checks failed", errors);
    end
    $finish;
  end

endmodule
