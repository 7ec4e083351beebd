// SECDED encoder and decoder testbench
module tb_secded;

  localparam int unsigned MinWidth = 8;
  localparam int unsigned MaxWidth = 64;
  localparam int unsigned Samples = 3;
  localparam int unsigned Widths = MaxWidth - MinWidth + 1;

  int unsigned errors = 0;
  int unsigned checks = 0;
  bit          finished   [Widths];

  // Report a failed check
  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 10) begin
        $error("tb_secded: %s", message);
      end
    end
  endfunction

  // Check widths against the Hamming bound
  initial begin
    int unsigned expected[int unsigned];
    expected = '{
        8: 5,
        11: 5,
        12: 6,
        16: 6,
        26: 6,
        27: 7,
        32: 7,
        57: 7,
        58: 8,
        64: 8,
        120: 8,
        121: 9
    };
    foreach (expected[width]) begin
      check(kls_lib_pkg::kls_secded_check_width(width) == expected[width], $sformatf(
            "check width of %0d data bits is %0d, expected %0d",
            width,
            kls_lib_pkg::kls_secded_check_width(
                width
            ),
            expected[width]
            ));
    end
  end

  for (genvar width = MinWidth; width <= MaxWidth; width++) begin : gen_width
    localparam int unsigned CheckWidth = kls_lib_pkg::kls_secded_check_width(width);
    localparam int unsigned CodeWidth = width + CheckWidth;

    logic [     width-1:0] data;
    logic [CheckWidth-1:0] check_bits;
    logic [ CodeWidth-1:0] received;
    logic [     width-1:0] corrected;
    logic [CheckWidth-1:0] syndrome;
    logic                  single_error;
    logic                  double_error;

    kls_secded_enc #(
        .DataWidth(width)
    ) u_enc (
        .data_i (data),
        .check_o(check_bits)
    );

    kls_secded_dec #(
        .DataWidth(width)
    ) u_dec (
        .data_i        (received[width-1:0]),
        .check_i       (received[CodeWidth-1:width]),
        .data_o        (corrected),
        .syndrome_o    (syndrome),
        .single_error_o(single_error),
        .double_error_o(double_error)
    );

    // Corrupt every bit and every pair of bits
    initial begin
      logic [CodeWidth-1:0] codeword;
      int unsigned singles;
      int unsigned doubles;
      singles = 0;
      doubles = 0;
      for (int unsigned sample = 0; sample < Samples; sample ++) begin
        for (int unsigned bit_index = 0; bit_index < width; bit_index++) begin
          data[bit_index] = 1'($urandom);
        end
        #1;
        codeword = {check_bits, data};

        received = codeword;
        #1;
        check(corrected == data && !single_error && !double_error && syndrome == '0, $sformatf(
              "width %0d: clean word %h flagged or changed", width, codeword));

        for (int unsigned first = 0; first < CodeWidth; first++) begin
          received = codeword ^ (CodeWidth'(1) << first);
          #1;
          singles++;
          check(corrected == data && single_error && !double_error && syndrome != '0, $sformatf(
                "width %0d: flip of bit %0d in %h not corrected", width, first, codeword));

          for (int unsigned second = first + 1; second < CodeWidth; second++) begin
            received = codeword ^ (CodeWidth'(1) << first) ^ (CodeWidth'(1) << second);
            #1;
            doubles++;
            check(!single_error && double_error, $sformatf(
                  "width %0d: flips of bits %0d and %0d in %h not detected",
                  width,
                  first,
                  second,
                  codeword
                  ));
          end
        end
      end
      $display("tb_secded: width %0d, %0d check bits, %0d single and %0d double errors tried",
               width, CheckWidth, singles, doubles);
      finished[width-MinWidth] = 1'b1;
    end
  end

  // Wait for every width, with a watchdog
  initial begin
    automatic int unsigned waited = 0;
    while (finished.sum() with (int'(item)) != Widths) begin
      #100;
      waited += 100;
      if (waited > 10_000_000) begin
        $fatal(1, "tb_secded: watchdog expired");
      end
    end
    if (errors == 0) begin
      $display("tb_secded: PASS, %0d checks", checks);
    end else begin
      $error("tb_secded: FAIL, %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
