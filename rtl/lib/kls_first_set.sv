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
  // The bits below each position are ORed in log2(Width) steps. An increment of the vector would
  // give the same pick, but synthesis may build it as a carry chain across the whole vector.
  logic [Width-1:0] below;

  always_comb begin
    below = vector_i << 1;
    for (int unsigned shift = 1; shift < Width; shift = shift * 2) begin
      below = below | (below << shift);
    end
  end

  assign onehot_o = vector_i & ~below;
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
