// Register state of one slice
`include "kls_types.svh"

module kls_regs_slice #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type event_t = logic,
    parameter int unsigned ErrCountWidth = 16,
    parameter int unsigned RspDepth = 4,
    localparam int unsigned DropWidth = kls_pkg::ErrDropWidth,
    localparam int unsigned RspCountWidth = $clog2(RspDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Events and dropped error reports
    input logic                   event_valid_i,
    input event_t                 event_i,
    input logic   [DropWidth-1:0] error_dropped_i,

    // Register writes
    input logic                                clear_log_i,
    input logic                                hits_write_i,
    input logic                                misses_write_i,
    input logic                                stashes_write_i,
    input logic                                stash_memory_write_i,
    input logic [kls_pkg::part_width(Cfg)-1:0] write_part_i,
    input logic [                        31:0] write_data_i,

    // Log and counters
    output logic                                              error_o,
    output logic                                              err_valid_o,
    output kls_pkg::err_e                                     err_code_o,
    output logic          [kls_pkg::set_width(Cfg)-1:0]       err_set_o,
    output logic          [kls_pkg::way_width(Cfg)-1:0]       err_way_o,
    output logic          [          ErrCountWidth-1:0]       err_count_o,
    output logic          [          ErrCountWidth-1:0]       err_dropped_o,
    output logic          [         Cfg.partitions-1:0][31:0] hits_o,
    output logic          [         Cfg.partitions-1:0][31:0] misses_o,
    output logic          [         Cfg.partitions-1:0][31:0] stashes_o,
    output logic          [         Cfg.partitions-1:0][31:0] stash_memory_o,

    // Maintenance commands and responses
    input  logic                     cmd_taken_i,
    input  logic                     rsp_valid_i,
    input  logic [             63:0] rsp_data_i,
    input  logic                     rsp_pop_i,
    output logic                     rsp_valid_o,
    output logic [             63:0] rsp_data_o,
    output logic [RspCountWidth-1:0] rsp_count_o,
    output logic [RspCountWidth-1:0] outstanding_o
);

  typedef logic [RspCountWidth-1:0] rsp_count_t;

  rsp_count_t outstanding_q;
  logic       rsp_push_ready;
  logic       rsp_full;
  logic       rsp_empty;

  kls_regs_events #(
      .Cfg          (Cfg),
      .event_t      (event_t),
      .ErrCountWidth(ErrCountWidth)
  ) u_events (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .event_valid_i       (event_valid_i),
      .event_i             (event_i),
      .clear_log_i         (clear_log_i),
      .hits_write_i        (hits_write_i),
      .misses_write_i      (misses_write_i),
      .stashes_write_i     (stashes_write_i),
      .stash_memory_write_i(stash_memory_write_i),
      .write_part_i        (write_part_i),
      .write_data_i        (write_data_i),
      .error_o             (error_o),
      .err_valid_o         (err_valid_o),
      .err_code_o          (err_code_o),
      .err_set_o           (err_set_o),
      .err_way_o           (err_way_o),
      .err_count_o         (err_count_o),
      .hits_o              (hits_o),
      .misses_o            (misses_o),
      .stashes_o           (stashes_o),
      .stash_memory_o      (stash_memory_o)
  );

  // Count the error reports that the slice dropped
  // The count is cleared with the log, and the drops of the clearing cycle count after it.
  logic [DropWidth-1:0] dropped_q;
  logic [ErrCountWidth:0] dropped_sum;
  logic [ErrCountWidth-1:0] dropped_count_q;

  assign dropped_sum = {1'b0, dropped_count_q} + (ErrCountWidth + 1)'(dropped_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
      dropped_count_q <= '0;
    end else begin
      dropped_q <= error_dropped_i;
      if (clear_log_i) begin
        dropped_count_q <= ErrCountWidth'(dropped_q);
      end else if (dropped_sum[ErrCountWidth]) begin
        dropped_count_q <= '1;
      end else begin
        dropped_count_q <= dropped_sum[ErrCountWidth-1:0];
      end
    end
  end

  assign err_dropped_o = dropped_count_q;

  // Queue maintenance responses
  kls_fifo #(
      .T    (logic [63:0]),
      .Depth(RspDepth)
  ) u_rsp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rsp_valid_i),
      .push_ready_o(rsp_push_ready),
      .push_data_i (rsp_data_i),
      .pop_valid_o (rsp_valid_o),
      .pop_ready_i (rsp_pop_i),
      .pop_data_o  (rsp_data_o),
      .full_o      (rsp_full),
      .empty_o     (rsp_empty),
      .count_o     (rsp_count_o)
  );

  // Count commands that the slice holds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + rsp_count_t'(cmd_taken_i) - rsp_count_t'(rsp_valid_i);
    end
  end

  assign outstanding_o = outstanding_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> rsp_push_ready)
  else $error("kls_regs_slice: maintenance response lost");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> outstanding_q != '0)
  else $error("kls_regs_slice: maintenance response with no command");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(outstanding_q) + 32'(rsp_count_o) <= RspDepth)
  else $error("kls_regs_slice: slice holds more commands than responses fit");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_full |-> !rsp_empty)
  else $error("kls_regs_slice: response queue both full and empty");
`endif

endmodule
