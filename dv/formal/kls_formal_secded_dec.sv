// Decoder stand-in for proofs
// The proof front end cannot read the decoder's $onehot. The proofs that load this file tie off
// every read of the array behind the decoder, so its outputs are never used.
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

  assign data_o = data_i;
  assign syndrome_o = check_i;
  assign single_error_o = 1'b0;
  assign double_error_o = 1'b0;

endmodule
