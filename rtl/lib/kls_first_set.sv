// Lowest set bit
module kls_first_set #(
    parameter int unsigned Width = 8,
    localparam int unsigned IndexWidth = kls_lib_pkg::kls_index_width(Width)
) (
    input  logic [     Width-1:0] vector_i,
    output logic                  found_o,
    output logic [     Width-1:0] onehot_o,
    output logic [IndexWidth-1:0] index_o
);

  // Isolate the lowest set bit
  assign onehot_o = vector_i & (~vector_i + Width'(1));
  assign found_o  = |vector_i;

  // Encode its position
  always_comb begin
    index_o = '0;
    for (int unsigned position = 0; position < Width; position++) begin
      if (onehot_o[position]) begin
        index_o = index_o | IndexWidth'(position);
      end
    end
  end

`ifndef SYNTHESIS
  if (Width < 1) begin : gen_width_check
    $error("kls_first_set: the vector needs at least one bit");
  end

  // Check the outputs once they settle
  always_comb begin
    if (!$isunknown(vector_i)) begin
      assert final ($onehot0(onehot_o))
      else $error("kls_first_set: pick is not one-hot");
      assert final (found_o == (onehot_o != '0))
      else $error("kls_first_set: found flag disagrees with the pick");
      assert final (!found_o || (onehot_o == (Width'(1) << index_o) &&
                                 (vector_i & (onehot_o - Width'(1))) == '0))
      else $error("kls_first_set: index %0d is not the lowest set bit", index_o);
    end
  end
`endif

endmodule
