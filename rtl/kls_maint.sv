// Maintenance command sequencer
`include "kls_types.svh"
`include "kls_core_types.svh"

module kls_maint #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type issue_port_t = logic,
    parameter type entry_t = logic,
    localparam int unsigned SetWidth = kls_pkg::set_width(Cfg),
    localparam int unsigned WayWidth = kls_pkg::way_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Register commands and their responses
    input  logic                       cmd_valid_i,
    input  kls_pkg::maint_cmd_t        cmd_i,
    output logic                       cmd_ready_o,
    output logic                       done_valid_o,
    output logic                [63:0] done_data_o,

    // Deletions requested inside the slice, answered by no response
    input  logic                del_valid_i,
    input  logic [SetWidth-1:0] del_set_i,
    input  logic [WayWidth-1:0] del_way_i,
    input  logic                del_suspect_i,
    output logic                del_ready_o,

    // Deletions of the suspect table, reported as they complete
    output logic                suspect_done_o,
    output logic [SetWidth-1:0] suspect_set_o,
    output logic [WayWidth-1:0] suspect_way_o,

    // Background eviction of own lines outside the mask, dropped while busy
    input logic                evict_valid_i,
    input logic [SetWidth-1:0] evict_set_i,
    input logic [Cfg.ways-1:0] evict_ways_i,

    // Map pass into S0 and its view of the entry at S4
    output logic                       pass_valid_o,
    output issue_port_t                pass_o,
    input  logic                       pass_ready_i,
    input  logic                       result_valid_i,
    input  entry_t                     result_entry_i,
    input  logic                       result_fatal_i,
    input  logic        [Cfg.ways-1:0] result_map_i,
    input  logic                       result_map_fatal_i,
    input  logic                       result_held_i,
    input  logic                       result_deleted_i,

    // Tracker that holds the way of the command
    output logic [                     SetWidth-1:0] holder_set_o,
    output logic [                     WayWidth-1:0] holder_way_o,
    input  logic                                     holder_valid_i,
    input  logic [kls_pkg::line_addr_width(Cfg)-1:0] holder_addr_i,
    input  logic [     kls_pkg::part_width(Cfg)-1:0] holder_part_i,

    // Maintenance tracker
    output logic                                     admit_valid_o,
    output logic [kls_pkg::line_addr_width(Cfg)-1:0] admit_addr_o,
    output logic [                     WayWidth-1:0] admit_way_o,
    output logic [     kls_pkg::part_width(Cfg)-1:0] admit_part_o,
    output logic                                     admit_evict_o,
    input  logic                                     admit_ready_i,
    input  logic                                     flushed_i,
    input  logic                                     retired_i,

    output logic busy_o
);

  `KLS_SLICE_TYPES(Cfg)
  `KLS_CORE_TYPES(Cfg)

  localparam int unsigned MaintTracker = Cfg.trackers - 1;
  localparam int unsigned DelDepth = 4;
  localparam int unsigned NotServedBit = 63;
  localparam int unsigned DoneBit = 62;
  localparam int unsigned CmdSetLsb = 0;
  localparam int unsigned CmdWayLsb = 16;
  localparam int unsigned CmdOpLsb = 24;
  localparam int unsigned MapFatalBit = 16;
  localparam int unsigned TagPoisonLsb = 3;
  localparam int unsigned TagPartLsb = 7;
  localparam int unsigned TagModeLsb = 11;
  localparam int unsigned TagDirLsb = 13;
  localparam int unsigned TagTagLsb = 23;
  localparam int unsigned TagFatalBit = 54;
  localparam int unsigned TagDeletedBit = 55;

  typedef enum logic [2:0] {
    MaintIdle,
    MaintPass,
    MaintResult,
    MaintAdmit,
    MaintEvict,
    MaintRespond
  } state_e;

  state_e                     state_q;
  kls_pkg::maint_cmd_t        cmd_q;
  logic                       answer_q;
  logic                       suspect_q;
  logic                       flushed_q;
  logic                       evict_q;
  way_t                       evict_way;
  line_addr_t                 line_q;
  part_t                      part_q;
  logic                [63:0] rsp_q;
  logic                [63:0] rsp_echo;
  logic                [63:0] rsp_refused;
  logic                [63:0] rsp_tag;
  logic                [63:0] rsp_map;
  tag_entry_t                 entry;
  set_t                       cmd_set;
  way_t                       cmd_way;

  assign entry   = tag_entry_t'(result_entry_i);
  assign cmd_set = set_t'(cmd_q.set);
  assign cmd_way = way_t'(cmd_q.way);

  // Queue deletions from inside the slice
  // A request that finds the queue full is dropped. Its entry stays out of allocation, as an
  // uncorrectable entry, and the next read of the set asks again.
  typedef struct packed {
    set_t set;
    way_t way;
    logic suspect;
  } del_t;

  logic del_pop_valid;
  logic del_pop;
  del_t del_head;
  logic del_push_ready;
  logic del_push;
  logic del_last_valid_q;
  del_t del_last_q;
  logic del_full;
  logic del_empty;
  logic [$clog2(DelDepth+1)-1:0] del_count;
  del_t del_request;

  assign del_request = '{set: del_set_i, way: del_way_i, suspect: del_suspect_i};

  kls_fifo #(
      .T    (del_t),
      .Depth(DelDepth)
  ) u_del_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(del_push),
      .push_ready_o(del_push_ready),
      .push_data_i (del_request),
      .pop_valid_o (del_pop_valid),
      .pop_ready_i (del_pop),
      .pop_data_o  (del_head),
      .full_o      (del_full),
      .empty_o     (del_empty),
      .count_o     (del_count)
  );

  logic unused_del;
  assign unused_del = ^{del_full, del_count};

  // Skip a request for the entry asked for last, which every read of its set repeats
  // The source takes part in the compare, so a suspect request behind an uncorrectable one for
  // the same entry still runs and is reported.
  assign del_push = del_valid_i && del_push_ready &&
      !(del_last_valid_q && del_last_q == del_request);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      del_last_valid_q <= 1'b0;
      del_last_q       <= '0;
    end else if (del_push) begin
      del_last_valid_q <= 1'b1;
      del_last_q       <= del_request;
    end else if (state_q == MaintRespond && !answer_q && del_empty) begin
      del_last_valid_q <= 1'b0;
    end
  end

  assign del_ready_o = del_push_ready;

  // Evict the lowest-numbered way of those offered
  always_comb begin
    evict_way = '0;
    for (int index = Cfg.ways - 1; index >= 0; index--) begin
      if (evict_ways_i[index]) begin
        evict_way = way_t'(index);
      end
    end
  end

  // Take register commands ahead of internal deletions
  assign cmd_ready_o = state_q == MaintIdle;
  assign del_pop = state_q == MaintIdle && !cmd_valid_i && del_pop_valid;

  // Offer the map pass
  always_comb begin
    issue_t pass;
    pass = '0;
    pass.tracker = trk_t'(MaintTracker);
    pass.pass = kls_pkg::PassMaint;
    pass.op = kls_pkg::ReqDelete;
    pass.addr = line_addr_t'(cmd_set);
    pass.way = cmd_way;
    pass.maint_op = cmd_q.op;
    pass_o = issue_port_t'(pass);
  end

  assign pass_valid_o = state_q == MaintPass;

  // Build the responses
  // A way past the build's ways names no entry, so the command is answered as not served.
  always_comb begin
    rsp_refused = '0;
    rsp_refused[NotServedBit] = 1'b1;
    rsp_refused[CmdSetLsb+:10] = cmd_i.set;
    rsp_refused[CmdWayLsb+:4] = cmd_i.way;
    rsp_refused[CmdOpLsb+:2] = cmd_i.op;

    rsp_echo = '0;
    rsp_echo[DoneBit] = 1'b1;
    rsp_echo[CmdSetLsb+:10] = cmd_q.set;
    rsp_echo[CmdWayLsb+:4] = cmd_q.way;
    rsp_echo[CmdOpLsb+:2] = cmd_q.op;

    rsp_tag = '0;
    rsp_tag[DoneBit] = 1'b1;
    rsp_tag[0] = entry.valid;
    rsp_tag[1] = entry.dirty;
    rsp_tag[2] = entry.stash;
    rsp_tag[TagPoisonLsb+:4] = entry.poison;
    rsp_tag[TagPartLsb+:kls_pkg::part_width(Cfg)] = entry.part;
    rsp_tag[TagModeLsb+:2] = entry.dir_mode;
    rsp_tag[TagDirLsb+:kls_pkg::dir_payload_width(Cfg)] = entry.dir;
    rsp_tag[TagTagLsb+:kls_pkg::tag_width(Cfg)] = entry.tag;
    if (result_fatal_i) begin
      rsp_tag[TagFatalBit-1:0] = '0;
      rsp_tag[TagFatalBit] = 1'b1;
    end
    rsp_tag[TagDeletedBit] = result_map_i[cmd_way] || result_map_fatal_i;

    // An uncorrectable row reads as every way deleted, which is how the slice treats it
    rsp_map = '0;
    rsp_map[DoneBit] = 1'b1;
    rsp_map[Cfg.ways-1:0] = result_map_fatal_i ? '1 : result_map_i;
    rsp_map[MapFatalBit] = result_map_fatal_i;
  end

  // Run one command at a time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= MaintIdle;
      cmd_q     <= '0;
      answer_q  <= 1'b0;
      suspect_q <= 1'b0;
      flushed_q <= 1'b0;
      evict_q   <= 1'b0;
      line_q    <= '0;
      part_q    <= '0;
      rsp_q     <= '0;
    end else begin
      case (state_q)
        MaintIdle: begin
          evict_q   <= 1'b0;
          suspect_q <= 1'b0;
          if (cmd_valid_i && 32'(cmd_i.way) >= Cfg.ways) begin
            cmd_q    <= cmd_i;
            answer_q <= 1'b1;
            rsp_q    <= rsp_refused;
            state_q  <= MaintRespond;
          end else if (cmd_valid_i) begin
            cmd_q    <= cmd_i;
            answer_q <= 1'b1;
            state_q  <= MaintPass;
          end else if (del_pop_valid) begin
            cmd_q     <= '{op: kls_pkg::MaintDelete, set: 10'(del_head.set), way: 4'(del_head.way)};
            answer_q  <= 1'b0;
            suspect_q <= del_head.suspect;
            state_q   <= MaintPass;
          end else if (evict_valid_i) begin
            cmd_q    <= '{op: kls_pkg::MaintReadTag, set: evict_set_i, way: 4'(evict_way)};
            answer_q <= 1'b0;
            evict_q  <= 1'b1;
            state_q  <= MaintPass;
          end
        end
        MaintPass: begin
          if (pass_ready_i) begin
            state_q <= MaintResult;
          end
        end
        MaintResult: begin
          if (result_valid_i) begin
            case (cmd_q.op)
              // An eviction runs only on a valid line that no request uses, else a later miss asks again
              kls_pkg::MaintReadTag: begin
                rsp_q   <= rsp_tag;
                state_q <= MaintRespond;
                if (evict_q && entry.valid && !result_fatal_i && !result_held_i) begin
                  line_q  <= {entry.tag, cmd_set};
                  part_q  <= entry.part;
                  state_q <= MaintAdmit;
                end
              end
              kls_pkg::MaintReadMap: begin
                rsp_q   <= rsp_map;
                state_q <= MaintRespond;
              end
              kls_pkg::MaintRestore: begin
                rsp_q   <= rsp_echo;
                state_q <= MaintRespond;
              end
              // Delete a held way behind its holder, on the line that the holder leaves there, so
              // later requests to that line wait for the deletion. A holder that retired in the
              // meantime leaves the way to another map pass.
              default: begin
                if (result_deleted_i) begin
                  rsp_q   <= rsp_echo;
                  state_q <= MaintRespond;
                end else if (result_held_i && holder_valid_i) begin
                  line_q  <= holder_addr_i;
                  part_q  <= holder_part_i;
                  state_q <= MaintAdmit;
                end else if (result_held_i) begin
                  state_q <= MaintPass;
                end else begin
                  line_q  <= {entry.tag, cmd_set};
                  part_q  <= entry.part;
                  state_q <= MaintAdmit;
                end
              end
            endcase
          end
        end

        MaintAdmit: begin
          flushed_q <= 1'b0;
          if (admit_ready_i) begin
            state_q <= MaintEvict;
          end
        end

        // Finish after the flush, or look again when the line left the way before it
        MaintEvict: begin
          if (flushed_i) begin
            flushed_q <= 1'b1;
          end
          if (retired_i) begin
            if (evict_q) begin
              state_q <= MaintIdle;
            end else if (flushed_q || flushed_i) begin
              rsp_q   <= rsp_echo;
              state_q <= MaintRespond;
            end else begin
              state_q <= MaintPass;
            end
          end
        end
        default: begin
          state_q <= MaintIdle;
        end
      endcase
    end
  end

  assign admit_valid_o = state_q == MaintAdmit;
  assign admit_addr_o = line_q;
  assign admit_way_o = cmd_way;
  assign admit_part_o = part_q;
  assign admit_evict_o = evict_q;

  assign done_valid_o = state_q == MaintRespond && answer_q;
  assign done_data_o = rsp_q;

  assign busy_o = state_q != MaintIdle;

  // Ask the trackers for the holder of the way while the map pass is out
  assign holder_set_o = cmd_set;
  assign holder_way_o = cmd_way;

  // Report a suspect deletion once its EvDeleted has been sent
  assign suspect_done_o = state_q == MaintRespond && suspect_q;
  assign suspect_set_o = cmd_set;
  assign suspect_way_o = cmd_way;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_i |-> state_q == MaintResult)
  else $error("kls_maint: map pass result while none is due");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (flushed_i || retired_i) |-> state_q == MaintEvict)
  else $error("kls_maint: maintenance tracker active outside a deletion");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {MaintPass, MaintResult, MaintAdmit} |-> 32'(cmd_q.way) < Cfg.ways)
  else $error("kls_maint: way %0d past %0d ways", cmd_q.way, Cfg.ways);

  assert property (@(posedge clk_i) disable iff (!rst_ni) suspect_q |-> !answer_q && !evict_q)
  else $error("kls_maint: suspect mark on a command that is not an internal deletion");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({cmd_valid_i, del_valid_i}))
  else $error("kls_maint: unknown command valid");
`endif

endmodule
