// FIFO order proof
module kls_formal_fifo (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       push_valid_i,
    input logic [7:0] push_data_i,
    input logic       pop_ready_i,
    input logic       watch_i
);

  localparam int unsigned Depth = 3;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic                  push_ready;
  logic                  pop_valid;
  logic [           7:0] pop_data;
  logic                  full;
  logic                  empty;
  logic [CountWidth-1:0] count;

  kls_fifo #(
      .T(logic [7:0]),
      .Depth(Depth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .full_o      (full),
      .empty_o     (empty),
      .count_o     (count)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Follow one entry, chosen freely among the pushes
  logic                  push;
  logic                  pop;
  logic                  inside_q;
  logic                  left_q;
  logic [           7:0] data_q;
  logic [CountWidth-1:0] ahead_q;
  logic [CountWidth-1:0] model_count_q;

  assign push = push_valid_i && push_ready;
  assign pop  = pop_valid && pop_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= 1'b0;
      left_q <= 1'b0;
      data_q <= '0;
      ahead_q <= '0;
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + CountWidth'(push) - CountWidth'(pop);
      if (inside_q && pop) begin
        if (ahead_q == '0) begin
          inside_q <= 1'b0;
          left_q   <= 1'b1;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
      if (!inside_q && !left_q && push && watch_i) begin
        inside_q <= 1'b1;
        data_q   <= push_data_i;
        ahead_q  <= count - CountWidth'(pop);
      end
    end
  end

  // Check the count and the followed entry
  always_comb begin
    if (rst_ni) begin
      assert (count == model_count_q);
      assert (32'(count) <= Depth);
      assert (!inside_q || ahead_q < count);
      assert (!(inside_q && ahead_q == '0) || pop_data == data_q);
    end
  end

endmodule
