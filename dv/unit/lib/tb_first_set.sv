// Priority encoder testbench
module tb_first_set;

  localparam int unsigned Configs = 4;
  localparam int unsigned WidthList[Configs] = '{1, 3, 8, 48};
  localparam int unsigned MaxWidth = 64;
  localparam int unsigned RandomVectors = 20_000;

  typedef logic [MaxWidth-1:0] vector_t;

  int unsigned errors = 0;
  int unsigned vectors = 0;

  // Report a failed check
  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors <= 10) begin
        $error("tb_first_set: %s", message);
      end
    end
  endfunction

  // Scan from bit 0 for the expected pick
  function automatic int lowest(vector_t vector, int unsigned width);
    for (int unsigned position = 0; position < width; position++) begin
      if (vector[position]) begin
        return int'(position);
      end
    end
    return -1;
  endfunction

  vector_t stimulus;
  vector_t found;
  vector_t onehot   [Configs];
  int      index    [Configs];

  for (genvar config_index = 0; config_index < Configs; config_index++) begin : gen_config
    localparam int unsigned Width = WidthList[config_index];
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1;

    logic [     Width-1:0] dut_onehot;
    logic [IndexWidth-1:0] dut_index;

    kls_first_set #(
        .Width(Width)
    ) u_dut (
        .vector_i(stimulus[Width-1:0]),
        .found_o (found[config_index]),
        .onehot_o(dut_onehot),
        .index_o (dut_index)
    );

    assign onehot[config_index] = vector_t'(dut_onehot);
    assign index[config_index]  = int'(dut_index);
  end

  // Apply one vector and compare every width with the scan
  task automatic apply(vector_t vector);
    int expected;
    stimulus = vector;
    #1;
    vectors++;
    for (int unsigned config_index = 0; config_index < Configs; config_index++) begin
      expected = lowest(vector, WidthList[config_index]);
      check(found[config_index] == (expected >= 0), $sformatf(
            "width %0d, vector %h: found %b", WidthList[config_index], vector, found[config_index]
            ));
      if (expected >= 0) begin
        check(onehot[config_index] == (vector_t'(1) << expected) && index[config_index] == expected,
              $sformatf(
              "width %0d, vector %h: picked %0d (one-hot %h), lowest is %0d",
              WidthList[config_index],
              vector,
              index[config_index],
              onehot[config_index],
              expected
              ));
      end else begin
        check(onehot[config_index] == '0, $sformatf(
              "width %0d, vector %h: one-hot %h without a set bit",
              WidthList[config_index],
              vector,
              onehot[config_index]
              ));
      end
    end
  endtask

  initial begin
    vector_t vector;

    // Cover every vector of the narrow widths
    $display("tb_first_set: all vectors of eight bits");
    for (int unsigned value = 0; value < 256; value++) begin
      apply(vector_t'(value));
    end

    // Walk single bits and their upper fills
    $display("tb_first_set: walking bits");
    for (int unsigned position = 0; position < MaxWidth; position++) begin
      apply(vector_t'(1) << position);
      apply(~vector_t'(0) << position);
    end

    // Try sparse and dense random vectors
    $display("tb_first_set: %0d random vectors", RandomVectors);
    for (int unsigned trial = 0; trial < RandomVectors; trial++) begin
      vector = {$urandom, $urandom};
      case (trial % 3)
        0: vector = vector & {$urandom, $urandom} & {$urandom, $urandom} & {$urandom, $urandom};
        1: vector = vector << $urandom_range(MaxWidth - 1);
        default: ;
      endcase
      apply(vector);
    end

    if (errors == 0) begin
      $display("tb_first_set: PASS, %0d vectors", vectors);
    end else begin
      $error("tb_first_set: FAIL, %0d checks failed", errors);
    end
    $finish;
  end

endmodule
