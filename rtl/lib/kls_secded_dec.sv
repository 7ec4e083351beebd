// SECDED decoder
module kls_secded_dec #(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = kls_lib_pkg::kls_secded_check_width(DataWidth)
) (
    input  logic [ DataWidth-1:0] data_i,
    input  logic [CheckWidth-1:0] check_i,
    output logic [ DataWidth-1:0] data_o,
    output logic [CheckWidth-1:0] syndrome_o,
    output logic                  single_error_o,
    output logic                  double_error_o
);

  localparam kls_lib_pkg::secded_matrix_t Matrix = kls_lib_pkg::kls_secded_matrix(DataWidth);

  logic [CheckWidth-1:0] check_expected;
  logic [ DataWidth-1:0] data_flip;
  logic                  check_bit_error;

  // Recompute the check bits
  kls_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i (data_i),
      .check_o(check_expected)
  );

  assign syndrome_o = check_expected ^ check_i;

  // Locate a single data bit error
  always_comb begin
    for (int unsigned data_index = 0; data_index < DataWidth; data_index++) begin
      data_flip[data_index] = (syndrome_o == Matrix[data_index][CheckWidth-1:0]);
    end
  end

  assign check_bit_error = $onehot(syndrome_o);
  assign data_o = data_i ^ data_flip;

  // Classify the error
  // An odd syndrome that matches no column comes from three or more flips, so it is reported as
  // uncorrectable together with the even syndromes.
  assign single_error_o = check_bit_error | (|data_flip);
  assign double_error_o = (|syndrome_o) & ~single_error_o;

`ifndef SYNTHESIS
  // Check the outputs once they settle
  always_comb begin
    if (!$isunknown({data_i, check_i})) begin
      assert final (!(single_error_o && double_error_o))
      else $error("kls_secded_dec: single and double error together");
      assert final ($countones(data_flip) <= 1)
      else $error("kls_secded_dec: more than one bit corrected");
      assert final (single_error_o || double_error_o || data_o == data_i)
      else $error("kls_secded_dec: data changed without an error");
    end
  end
`endif

endmodule
