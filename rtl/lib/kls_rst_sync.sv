// Reset synchronizer
module kls_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [Stages-1:0] sync_q;

  // Assert at once, release after the stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

`ifndef SYNTHESIS
  if (Stages < 2) begin : gen_stage_check
    $error("kls_rst_sync: at least two stages are needed");
  end

  // Check one edge later, because a reset held low from time zero has no falling edge and is only
  // taken at the first clock edge.
  assert property (@(posedge clk_i) !rst_ni |=> !rst_no)
  else $error("kls_rst_sync: output released during reset");
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni, Stages))
  else $error("kls_rst_sync: released too early");
`endif

endmodule
