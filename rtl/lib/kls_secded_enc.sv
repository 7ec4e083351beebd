// SECDED encoder
module kls_secded_enc #(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = kls_lib_pkg::kls_secded_check_width(DataWidth)
) (
    input  logic [ DataWidth-1:0] data_i,
    output logic [CheckWidth-1:0] check_o
);

  localparam kls_lib_pkg::secded_matrix_t Matrix = kls_lib_pkg::kls_secded_matrix(DataWidth);

  // Refuse unsupported widths
  if (DataWidth < 4 || DataWidth > kls_lib_pkg::SecdedMaxDataWidth) begin : gen_width_check
    $error(
        "kls_secded_enc: DataWidth %0d is outside 4 to %0d",
        DataWidth,
        kls_lib_pkg::SecdedMaxDataWidth
    );
  end

  // Fold each check bit over its data bits
  always_comb begin
    check_o = '0;
    for (int unsigned data_index = 0; data_index < DataWidth; data_index++) begin
      for (int unsigned check_index = 0; check_index < CheckWidth; check_index++) begin
        check_o[check_index] ^= Matrix[data_index][check_index] & data_i[data_index];
      end
    end
  end

endmodule
