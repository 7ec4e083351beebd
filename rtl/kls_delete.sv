// Tag initialization and maintenance commands
`include "kls_types.svh"

module kls_delete #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    localparam int unsigned SetWidth = kls_pkg::set_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Initialization sweep into S0
    output logic                init_valid_o,
    output logic [SetWidth-1:0] init_set_o,
    input  logic                init_ready_i,
    output logic                init_done_o,

    // Maintenance commands from the registers
    input  logic                       maint_valid_i,
    input  kls_pkg::maint_cmd_t        maint_cmd_i,
    output logic                       maint_ready_o,
    output logic                       maint_rsp_valid_o,
    output logic                [63:0] maint_rsp_data_o,

    // Commands to the maintenance sequencer, one at a time
    output logic                       run_valid_o,
    output kls_pkg::maint_cmd_t        run_cmd_o,
    input  logic                       run_ready_i,
    input  logic                       run_done_valid_i,
    input  logic                [63:0] run_done_data_i
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Sets = Cfg.sets;
  localparam int unsigned DrainCycles = 6;
  localparam int unsigned DrainWidth = $clog2(DrainCycles + 1);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  typedef enum logic [1:0] {
    InitStart,
    InitSweep,
    InitDrain,
    InitDone
  } init_state_e;

  init_state_e                               state_q;
  set_t                                      set_q;
  logic                [     DrainWidth-1:0] drain_q;
  logic                                      rsp_valid_q;
  logic                [               63:0] rsp_data_q;
  logic                                      running_q;

  logic                                      accepting;

  logic                                      queue_push;
  logic                                      queue_ready;
  logic                                      queue_valid;
  logic                                      queue_pop;
  kls_pkg::maint_cmd_t                       queue_cmd;
  logic                                      queue_full;
  logic                                      queue_empty;
  logic                [QueueCountWidth-1:0] queue_count;

  // Sweep every set once after reset
  // The sweep starts one cycle after reset, so no op is offered while S0 is still in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= InitStart;
      set_q   <= '0;
      drain_q <= '0;
    end else begin
      case (state_q)
        InitStart: begin
          state_q <= InitSweep;
        end
        InitSweep: begin
          if (init_ready_i) begin
            set_q <= set_q + 1'b1;
            if (set_q == set_t'(Sets - 1)) begin
              state_q <= InitDrain;
              drain_q <= DrainWidth'(DrainCycles);
            end
          end
        end
        InitDrain: begin
          drain_q <= drain_q - 1'b1;
          if (drain_q == DrainWidth'(1)) begin
            state_q <= InitDone;
          end
        end
        default: ;
      endcase
    end
  end

  assign init_valid_o = (state_q == InitSweep);
  assign init_set_o = set_q;
  assign init_done_o = (state_q == InitDone);

  // Queue commands until the sweep is over
  // No command is taken in reset or in the first cycle after it.
  assign accepting = (state_q != InitStart);
  assign maint_ready_o = accepting && queue_ready;
  assign queue_push = maint_valid_i && accepting;

  kls_fifo #(
      .T    (kls_pkg::maint_cmd_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(queue_push),
      .push_ready_o(queue_ready),
      .push_data_i (maint_cmd_i),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_cmd),
      .full_o      (queue_full),
      .empty_o     (queue_empty),
      .count_o     (queue_count)
  );

  // Run each command after the sweep, the next one once the last is answered
  assign run_valid_o = queue_valid && init_done_o && !running_q;
  assign run_cmd_o   = queue_cmd;
  assign queue_pop   = run_valid_o && run_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q   <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_data_q  <= '0;
    end else begin
      if (queue_pop) begin
        running_q <= 1'b1;
      end else if (run_done_valid_i) begin
        running_q <= 1'b0;
      end
      rsp_valid_q <= run_done_valid_i;
      if (run_done_valid_i) begin
        rsp_data_q <= run_done_data_i;
      end
    end
  end

  assign maint_rsp_valid_o = rsp_valid_q;
  assign maint_rsp_data_o  = rsp_data_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_valid_o |-> init_ready_i)
  else $error("kls_delete: initialization op refused by S0");
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_o |=> init_done_o)
  else $error("kls_delete: init done fell without reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_pop |-> init_done_o)
  else $error("kls_delete: command run during the sweep");
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_full |-> !queue_empty)
  else $error("kls_delete: queue both full and empty");
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count <= QueueCountWidth'(QueueDepth)
                   )
  else $error("kls_delete: queue count %0d", queue_count);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(maint_valid_i))
  else $error("kls_delete: unknown command valid");
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_done_valid_i |-> running_q)
  else $error("kls_delete: response without a command running");
`endif

endmodule
