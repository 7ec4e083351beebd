// Error log and event counters of one slice
`include "kls_types.svh"

module kls_regs_events #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type event_t = logic,
    parameter int unsigned ErrCountWidth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Events
    input logic   event_valid_i,
    // Only the error fields and the fields that the counters decode are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input event_t event_i,
    /* verilator lint_on UNUSEDSIGNAL */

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
    output logic          [         Cfg.partitions-1:0][31:0] hits_o,
    output logic          [         Cfg.partitions-1:0][31:0] misses_o,
    output logic          [         Cfg.partitions-1:0][31:0] stashes_o,
    output logic          [         Cfg.partitions-1:0][31:0] stash_memory_o
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Partitions = Cfg.partitions;

  // Counter kinds of one event
  typedef enum logic [1:0] {
    CountHit,
    CountMiss,
    CountStash,
    CountStashMemory
  } count_e;

  logic                                    commit;
  logic                                    no_alloc;
  logic                                    core_read;
  logic                                    keep_log;
  logic                                    ev_error_q;
  kls_pkg::err_e                           ev_code_q;
  set_t                                    ev_set_q;
  way_t                                    ev_way_q;
  logic                                    ev_count_q;
  count_e                                  ev_kind_q;
  part_t                                   ev_part_q;
  logic                                    err_valid_q;
  kls_pkg::err_e                           err_code_q;
  set_t                                    err_set_q;
  way_t                                    err_way_q;
  logic          [ErrCountWidth-1:0]       err_count_q;
  logic          [   Partitions-1:0][31:0] hits_q;
  logic          [   Partitions-1:0][31:0] misses_q;
  logic          [   Partitions-1:0][31:0] stashes_q;
  logic          [   Partitions-1:0][31:0] stash_memory_q;

  // Classify the event
  // An error can ride on any event. Hits and misses are counted for core reads in the
  // requesting partition, stashes in the partition that owns the stashed line, and I/O writes
  // that went to memory in their target partition. A core read served without allocation counts
  // as a miss.
  assign commit = event_valid_i && (event_i.kind == kls_pkg::EvCommit);
  assign no_alloc = event_valid_i && (event_i.kind == kls_pkg::EvNoAlloc);
  assign core_read = (event_i.opcode == kls_pkg::ReqReadShared) ||
      (event_i.opcode == kls_pkg::ReqReadUnique) ||
      (event_i.opcode == kls_pkg::ReqCleanUnique);

  // Register the event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_error_q <= 1'b0;
      ev_code_q  <= kls_pkg::ErrNone;
      ev_set_q   <= '0;
      ev_way_q   <= '0;
      ev_count_q <= 1'b0;
      ev_kind_q  <= CountHit;
      ev_part_q  <= '0;
    end else begin
      ev_error_q <= event_valid_i && (event_i.err != kls_pkg::ErrNone);
      ev_code_q  <= event_i.err;
      ev_set_q   <= event_i.err_set;
      ev_way_q   <= event_i.err_way;
      ev_count_q <= 1'b0;
      ev_kind_q  <= CountHit;
      ev_part_q  <= event_i.req_part;
      if (commit && core_read && event_i.hit) begin
        ev_count_q <= 1'b1;
      end else if ((commit && core_read && event_i.alloc) || (no_alloc && core_read)) begin
        ev_count_q <= 1'b1;
        ev_kind_q  <= CountMiss;
      end else if (commit && (event_i.opcode == kls_pkg::ReqIoWrite) && event_i.line_valid &&
                   event_i.line_stash) begin
        ev_count_q <= 1'b1;
        ev_kind_q  <= CountStash;
        ev_part_q  <= event_i.line_part;
      end else if (no_alloc && (event_i.opcode == kls_pkg::ReqIoWrite)) begin
        ev_count_q <= 1'b1;
        ev_kind_q  <= CountStashMemory;
        ev_part_q  <= event_i.line_part;
      end
    end
  end

  // Keep the first error and count them all
  // Clearing the log in the cycle of a new error leaves that error as the first one.
  assign keep_log = err_valid_q && !clear_log_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_code_q  <= kls_pkg::ErrNone;
      err_set_q   <= '0;
      err_way_q   <= '0;
      err_count_q <= '0;
    end else begin
      if (clear_log_i) begin
        err_valid_q <= 1'b0;
        err_code_q  <= kls_pkg::ErrNone;
        err_set_q   <= '0;
        err_way_q   <= '0;
        err_count_q <= '0;
      end
      if (ev_error_q) begin
        if (!keep_log) begin
          err_valid_q <= 1'b1;
          err_code_q  <= ev_code_q;
          err_set_q   <= ev_set_q;
          err_way_q   <= ev_way_q;
        end
        if (clear_log_i) begin
          err_count_q <= ErrCountWidth'(1);
        end else if (err_count_q != '1) begin
          err_count_q <= err_count_q + 1'b1;
        end
      end
    end
  end

  // Count hits, misses, stashes and stash memory writes
  // A software write to a counter wins over an event in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hits_q <= '0;
      misses_q <= '0;
      stashes_q <= '0;
      stash_memory_q <= '0;
    end else begin
      if (ev_count_q) begin
        case (ev_kind_q)
          CountHit: hits_q[ev_part_q] <= hits_q[ev_part_q] + 1'b1;
          CountMiss: misses_q[ev_part_q] <= misses_q[ev_part_q] + 1'b1;
          CountStash: stashes_q[ev_part_q] <= stashes_q[ev_part_q] + 1'b1;
          default: stash_memory_q[ev_part_q] <= stash_memory_q[ev_part_q] + 1'b1;
        endcase
      end
      if (hits_write_i) begin
        hits_q[write_part_i] <= write_data_i;
      end
      if (misses_write_i) begin
        misses_q[write_part_i] <= write_data_i;
      end
      if (stashes_write_i) begin
        stashes_q[write_part_i] <= write_data_i;
      end
      if (stash_memory_write_i) begin
        stash_memory_q[write_part_i] <= write_data_i;
      end
    end
  end

  // Drive the outputs
  assign error_o = ev_error_q;
  assign err_valid_o = err_valid_q;
  assign err_code_o = err_code_q;
  assign err_set_o = err_set_q;
  assign err_way_o = err_way_q;
  assign err_count_o = err_count_q;
  assign hits_o = hits_q;
  assign misses_o = misses_q;
  assign stashes_o = stashes_q;
  assign stash_memory_o = stash_memory_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {hits_write_i, misses_write_i, stashes_write_i, stash_memory_write_i}
  ))
  else $error("kls_regs_events: more than one counter written in a cycle");
`endif

endmodule
