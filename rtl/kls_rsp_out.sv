// Core response and data outputs
`include "kls_types.svh"

module kls_rsp_out #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type core_rsp_t = logic,
    parameter type core_data_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot reservations at S3
    output logic data_avail_o,
    output logic rsp_avail_o,
    input  logic data_reserve_i,
    input  logic rsp_reserve_i,

    // Hit data from S5
    input logic                                                  hit_valid_i,
    input kls_pkg::core_data_e                                   hit_resp_i,
    input logic                                                  hit_no_alloc_i,
    input logic                [   kls_pkg::core_width(Cfg)-1:0] hit_core_i,
    input logic                [           Cfg.txn_id_width-1:0] hit_txn_i,
    input logic                [kls_pkg::tracker_width(Cfg)-1:0] hit_trk_i,
    input logic                [         kls_pkg::LineWidth-1:0] hit_data_i,
    input logic                [      kls_pkg::BeatsPerLine-1:0] hit_poison_i,

    // Dataless responses from S5
    input logic                                                 rsp_valid_i,
    input kls_pkg::core_rsp_e                                   rsp_type_i,
    input logic               [   kls_pkg::core_width(Cfg)-1:0] rsp_core_i,
    input logic               [           Cfg.txn_id_width-1:0] rsp_txn_i,
    input logic               [kls_pkg::tracker_width(Cfg)-1:0] rsp_trk_i,

    // Pulls from the trackers
    input  logic                                   pull_valid_i,
    input  logic [   kls_pkg::core_width(Cfg)-1:0] pull_core_i,
    input  logic [           Cfg.txn_id_width-1:0] pull_txn_i,
    input  logic [kls_pkg::tracker_width(Cfg)-1:0] pull_trk_i,
    output logic                                   pull_ready_o,

    // Miss lines from the trackers
    input  logic                                                  miss_valid_i,
    input  kls_pkg::core_data_e                                   miss_resp_i,
    input  logic                                                  miss_no_alloc_i,
    input  logic                [   kls_pkg::core_width(Cfg)-1:0] miss_core_i,
    input  logic                [           Cfg.txn_id_width-1:0] miss_txn_i,
    input  logic                [kls_pkg::tracker_width(Cfg)-1:0] miss_trk_i,
    output logic                                                  miss_ready_o,

    // Line buffer read port
    output logic [kls_pkg::tracker_width(Cfg)-1:0] lb_trk_o,
    input  logic [         kls_pkg::LineWidth-1:0] lb_data_i,
    input  logic [      kls_pkg::BeatsPerLine-1:0] lb_poison_i,

    // Core response channel
    output logic      core_rsp_valid_o,
    output core_rsp_t core_rsp_o,
    input  logic      core_rsp_ready_i,

    // Core data channel
    output logic       core_data_valid_o,
    output core_data_t core_data_o,
    input  logic       core_data_ready_i
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned HitSlots = 4;
  localparam int unsigned RspSlots = 4;
  localparam int unsigned PullSlots = 2;
  localparam int unsigned HitCountWidth = $clog2(HitSlots + 1);
  localparam int unsigned RspCountWidth = $clog2(RspSlots + 1);

  // Response fields of a hit, kept apart from its line
  typedef struct packed {
    poison_t             poison;
    trk_t                tracker;
    txn_t                txn_id;
    core_t               core;
    logic                no_alloc;
    kls_pkg::core_data_e resp;
  } hit_info_t;

  // Hit buffer
  hit_info_t                      hit_info_push;
  hit_info_t                      hit_info_head;
  line_t                          hit_line_head;
  logic                           hit_waiting;
  logic                           hit_push;
  logic                           hit_pop;
  logic                           hit_bypass;
  logic       [HitCountWidth-1:0] hit_used_q;
  logic       [HitCountWidth-1:0] hit_used_d;

  // Data channel register
  logic                           data_load;
  logic                           miss_take;
  logic                           prefer_miss_q;
  logic                           data_valid_q;
  core_data_t                     data_q;
  core_data_t                     data_d;

  // Dataless queues
  core_rsp_t                      rsp_push;
  core_rsp_t                      rsp_head;
  logic                           rsp_waiting;
  logic                           rsp_pop;
  logic       [RspCountWidth-1:0] rsp_used_q;
  logic       [RspCountWidth-1:0] rsp_used_d;
  core_rsp_t                      pull_push;
  core_rsp_t                      pull_head;
  logic                           pull_waiting;
  logic                           pull_pop;
  logic                           pull_full;

  // Response channel register
  logic                           rsp_load;
  logic                           prefer_pull_q;
  logic                           rsp_out_valid_q;
  core_rsp_t                      rsp_out_q;

  // Buffer hit data that cannot go straight out.
  // Lines and their response fields sit in two FIFOs pushed and popped together, because one FIFO
  // of whole transfers would pass the library's 4,096-bit flip-flop limit.
  assign hit_info_push = '{
          poison: hit_poison_i,
          tracker: hit_trk_i,
          txn_id: hit_txn_i,
          core: hit_core_i,
          no_alloc: hit_no_alloc_i,
          resp: hit_resp_i
      };
  assign hit_push = hit_valid_i && !hit_bypass;

  kls_fifo #(
      .T    (line_t),
      .Depth(HitSlots)
  ) u_hit_line_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(hit_push),
      .push_ready_o(),
      .push_data_i (hit_data_i),
      .pop_valid_o (),
      .pop_ready_i (hit_pop),
      .pop_data_o  (hit_line_head),
      .full_o      (),
      .empty_o     (),
      .count_o     ()
  );

  kls_fifo #(
      .T    (hit_info_t),
      .Depth(HitSlots)
  ) u_hit_info_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(hit_push),
      .push_ready_o(),
      .push_data_i (hit_info_push),
      .pop_valid_o (hit_waiting),
      .pop_ready_i (hit_pop),
      .pop_data_o  (hit_info_head),
      .full_o      (),
      .empty_o     (),
      .count_o     ()
  );

  // Count reserved and filled hit slots
  always_comb begin
    hit_used_d = hit_used_q;
    if (data_reserve_i) begin
      hit_used_d = hit_used_d + 1'b1;
    end
    if (hit_pop || hit_bypass) begin
      hit_used_d = hit_used_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_used_q   <= '0;
      data_avail_o <= 1'b1;
    end else begin
      hit_used_q   <= hit_used_d;
      data_avail_o <= hit_used_d < HitCountWidth'(HitSlots);
    end
  end

  // Pick the next data transfer.
  // A miss line wins when it was not served last or no hit is buffered. It ignores the hit arriving
  // from S5 in this cycle, so miss_ready_o does not depend on hit_valid_i, and that hit is buffered.
  assign data_load = !data_valid_q || core_data_ready_i;
  assign miss_ready_o = data_load && (prefer_miss_q || !hit_waiting);
  assign miss_take = miss_ready_o && miss_valid_i;
  assign hit_pop = data_load && hit_waiting && !miss_take;
  assign hit_bypass = data_load && !hit_waiting && hit_valid_i && !miss_take;
  assign lb_trk_o = miss_trk_i;

  always_comb begin
    data_d = data_q;
    if (miss_take) begin
      data_d = '{
          poison: lb_poison_i,
          data: lb_data_i,
          tracker: miss_trk_i,
          txn_id: miss_txn_i,
          core: miss_core_i,
          no_alloc: miss_no_alloc_i,
          resp: miss_resp_i
      };
    end else if (hit_pop) begin
      data_d = '{
          poison: hit_info_head.poison,
          data: hit_line_head,
          tracker: hit_info_head.tracker,
          txn_id: hit_info_head.txn_id,
          core: hit_info_head.core,
          no_alloc: hit_info_head.no_alloc,
          resp: hit_info_head.resp
      };
    end else if (hit_bypass) begin
      data_d = '{
          poison: hit_poison_i,
          data: hit_data_i,
          tracker: hit_trk_i,
          txn_id: hit_txn_i,
          core: hit_core_i,
          no_alloc: hit_no_alloc_i,
          resp: hit_resp_i
      };
    end
  end

  // Hold the data channel register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q  <= 1'b0;
      prefer_miss_q <= 1'b0;
    end else begin
      if (data_load) begin
        data_valid_q <= miss_take || hit_pop || hit_bypass;
      end
      if (miss_take) begin
        prefer_miss_q <= 1'b0;
      end else if (hit_pop || hit_bypass) begin
        prefer_miss_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_load) begin
      data_q <= data_d;
    end
  end

  assign core_data_valid_o = data_valid_q;
  assign core_data_o = data_q;

  // Queue completions from S5
  always_comb begin
    rsp_push         = '0;
    rsp_push.tracker = rsp_trk_i;
    rsp_push.txn_id  = rsp_txn_i;
    rsp_push.core    = rsp_core_i;
    rsp_push.rsp     = rsp_type_i;
  end

  kls_fifo #(
      .T    (core_rsp_t),
      .Depth(RspSlots)
  ) u_rsp_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rsp_valid_i),
      .push_ready_o(),
      .push_data_i (rsp_push),
      .pop_valid_o (rsp_waiting),
      .pop_ready_i (rsp_pop),
      .pop_data_o  (rsp_head),
      .full_o      (),
      .empty_o     (),
      .count_o     ()
  );

  // Count reserved and filled completion slots
  always_comb begin
    rsp_used_d = rsp_used_q;
    if (rsp_reserve_i) begin
      rsp_used_d = rsp_used_d + 1'b1;
    end
    if (rsp_pop) begin
      rsp_used_d = rsp_used_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_used_q  <= '0;
      rsp_avail_o <= 1'b1;
    end else begin
      rsp_used_q  <= rsp_used_d;
      rsp_avail_o <= rsp_used_d < RspCountWidth'(RspSlots);
    end
  end

  // Queue pulls from the trackers
  always_comb begin
    pull_push         = '0;
    pull_push.tracker = pull_trk_i;
    pull_push.txn_id  = pull_txn_i;
    pull_push.core    = pull_core_i;
    pull_push.rsp     = kls_pkg::RspPull;
  end

  kls_fifo #(
      .T    (core_rsp_t),
      .Depth(PullSlots)
  ) u_pull_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(pull_valid_i),
      .push_ready_o(),
      .push_data_i (pull_push),
      .pop_valid_o (pull_waiting),
      .pop_ready_i (pull_pop),
      .pop_data_o  (pull_head),
      .full_o      (pull_full),
      .empty_o     (),
      .count_o     ()
  );

  assign pull_ready_o = !pull_full;

  // Alternate completions and pulls on the response channel
  assign rsp_load = !rsp_out_valid_q || core_rsp_ready_i;
  assign pull_pop = rsp_load && pull_waiting && (prefer_pull_q || !rsp_waiting);
  assign rsp_pop = rsp_load && rsp_waiting && !pull_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_out_valid_q <= 1'b0;
      rsp_out_q       <= '0;
      prefer_pull_q   <= 1'b0;
    end else begin
      if (rsp_load) begin
        rsp_out_valid_q <= pull_pop || rsp_pop;
        rsp_out_q       <= pull_pop ? pull_head : rsp_head;
      end
      if (pull_pop) begin
        prefer_pull_q <= 1'b0;
      end else if (rsp_pop) begin
        prefer_pull_q <= 1'b1;
      end
    end
  end

  assign core_rsp_valid_o = rsp_out_valid_q;
  assign core_rsp_o = rsp_out_q;

`ifndef SYNTHESIS
  // Reservations not yet written, for the checks below
  logic [HitCountWidth-1:0] hit_reserved_q;
  logic [RspCountWidth-1:0] rsp_reserved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_reserved_q <= '0;
      rsp_reserved_q <= '0;
    end else begin
      hit_reserved_q <= hit_reserved_q + HitCountWidth'(data_reserve_i) -
          HitCountWidth'(hit_valid_i);
      rsp_reserved_q <= rsp_reserved_q + RspCountWidth'(rsp_reserve_i) -
          RspCountWidth'(rsp_valid_i);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) data_reserve_i |-> data_avail_o)
  else $error("kls_rsp_out: hit slot reserved while none is free");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_reserve_i |-> rsp_avail_o)
  else $error("kls_rsp_out: completion slot reserved while none is free");
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_valid_i |-> hit_reserved_q != '0)
  else $error("kls_rsp_out: hit data without a reservation");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> rsp_reserved_q != '0)
  else $error("kls_rsp_out: completion without a reservation");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> rsp_type_i != kls_pkg::RspPull)
  else $error("kls_rsp_out: pull on the completion port");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hit_used_q <= HitCountWidth'(HitSlots) && rsp_used_q <= RspCountWidth'(RspSlots))
  else $error("kls_rsp_out: slot count past its depth");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_data_valid_o && !core_data_ready_i |=> core_data_valid_o && $stable(
      core_data_o
  ))
  else $error("kls_rsp_out: data transfer changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_rsp_valid_o && !core_rsp_ready_i |=> core_rsp_valid_o && $stable(
      core_rsp_o
  ))
  else $error("kls_rsp_out: response changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      miss_valid_i && !miss_ready_o |=> miss_valid_i && $stable(
      miss_trk_i
  ))
  else $error("kls_rsp_out: miss line withdrawn before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pull_valid_i && !pull_ready_o |=> pull_valid_i && $stable(
      pull_trk_i
  ))
  else $error("kls_rsp_out: pull withdrawn before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_load && miss_valid_i && !miss_take |=> prefer_miss_q)
  else $error("kls_rsp_out: waiting miss line lost its turn");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        hit_valid_i,
        rsp_valid_i,
        pull_valid_i,
        miss_valid_i,
        data_reserve_i,
        rsp_reserve_i,
        core_data_ready_i,
        core_rsp_ready_i
      }
  ))
  else $error("kls_rsp_out: unknown handshake");
`endif

endmodule
