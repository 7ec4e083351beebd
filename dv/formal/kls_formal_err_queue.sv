// Error queue proof
module kls_formal_err_queue #(
    localparam int unsigned Sources = 3
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [Sources-1:0]      report_valid_i,
    input logic [Sources-1:0][1:0] report_i
);

  localparam int unsigned Depth = 4;
  localparam int unsigned DropWidth = $clog2(Sources + 1);
  localparam int unsigned CountWidth = 4;

  typedef logic [CountWidth-1:0] count_t;

  logic                 valid;
  logic [          1:0] report;
  logic [DropWidth-1:0] dropped;

  kls_err_queue #(
      .report_t(logic [1:0]),
      .Sources (Sources),
      .Depth   (Depth)
  ) u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .report_valid_i(report_valid_i),
      .report_i      (report_i),
      .valid_o       (valid),
      .report_o      (report),
      .dropped_o     (dropped)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Count the reports of a cycle and the ones with the followed value
  // The followed value is any value, offered at most once, so every report is followed in some
  // run. A register with no reset and no input keeps its arbitrary start value. The queue never
  // looks at report bits, so two bits are enough to tell the followed report from the others.
  logic [1:0] followed;

  always_ff @(posedge clk_i) followed <= followed;
  count_t offered;
  count_t followed_offers;

  always_comb begin
    offered = '0;
    followed_offers = '0;
    for (int source = 0; source < Sources; source++) begin
      offered += count_t'(report_valid_i[source]);
      followed_offers += count_t'(report_valid_i[source] && report_i[source] == followed);
    end
  end

  // Model the occupancy: the queue takes as many reports as it has free slots
  logic   held_q;
  count_t held_offered_q;
  logic   held_followed_q;
  count_t inside_q;
  count_t dropped_q;
  count_t free;
  count_t accepted;
  logic   offered_q;
  logic   out_q;
  count_t lowest_q;
  count_t highest_q;
  count_t passed_q;
  logic   pop;

  assign pop = inside_q != '0;
  assign free = count_t'(Depth) - inside_q + count_t'(pop);
  assign accepted = (held_offered_q < free) ? held_offered_q : free;

  always_comb begin
    if (rst_ni) begin
      assume (followed_offers <= count_t'(1));
      assume (!(offered_q || held_followed_q) || followed_offers == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_offered_q <= '0;
      held_followed_q <= 1'b0;
      inside_q <= '0;
      dropped_q <= '0;
      offered_q <= 1'b0;
      out_q <= 1'b0;
      lowest_q <= '0;
      highest_q <= '0;
      passed_q <= '0;
    end else begin
      held_offered_q <= offered;
      held_followed_q <= followed_offers != '0;
      inside_q <= inside_q - count_t'(pop) + accepted;
      dropped_q <= held_offered_q - accepted;
      if (held_followed_q) begin
        offered_q <= 1'b1;
        lowest_q  <= inside_q - count_t'(pop);
        highest_q <= inside_q - count_t'(pop) + accepted;
        passed_q  <= '0;
      end else if (offered_q && pop && passed_q != 4'hf) begin
        passed_q <= passed_q + 1'b1;
      end
      if (valid && report == followed) begin
        out_q <= 1'b1;
      end
    end
  end

  // Check the count, the drops, and the place of the followed report
  // The followed report leaves after the reports of earlier cycles and before those of later
  // cycles, and only once.
  always_comb begin
    if (rst_ni) begin
      assert (inside_q <= count_t'(Depth));
      assert (valid == (inside_q != '0));
      assert (32'(dropped) == 32'(dropped_q));
      if (valid && report == followed) begin
        assert (offered_q && !out_q);
        assert (passed_q >= lowest_q && passed_q < highest_q);
      end
    end
  end

endmodule
