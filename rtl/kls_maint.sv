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

    // Deletions of the suspect table, held there until taken
    input  logic                suspect_valid_i,
    input  logic [SetWidth-1:0] suspect_set_i,
    input  logic [WayWidth-1:0] suspect_way_i,
    output logic                suspect_ready_o,

    // Retired holders of isolated entries, and the one whose record a deletion uses
    input  logic                                   pending_valid_i,
    input  logic [kls_pkg::tracker_width(Cfg)-1:0] pending_trk_i,
    input  logic [                   SetWidth-1:0] pending_set_i,
    input  logic [                   WayWidth-1:0] pending_way_i,
    output logic                                   pending_take_o,
    output logic                                   keep_valid_o,
    output logic [kls_pkg::tracker_width(Cfg)-1:0] keep_trk_o,

    // Deletions of the suspect table, reported as they complete
    output logic                suspect_done_o,
    output logic [SetWidth-1:0] suspect_set_o,
    output logic [WayWidth-1:0] suspect_way_o,

    // Background eviction of own lines outside the mask, dropped while busy
    // The ways also come with the result of each map pass, for the partition that the pass names.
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
    input  logic                       result_retry_i,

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
  logic                       isolated_q;
  logic                       discard_q;
  trk_t                       keep_trk_q;
  logic                       flushed_q;
  logic                       evict_q;
  logic                       rescan_q;
  logic                       first_q;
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

  // Evict the lowest-numbered way of those offered
  always_comb begin
    evict_way = '0;
    for (int index = Cfg.ways - 1; index >= 0; index--) begin
      if (evict_ways_i[index]) begin
        evict_way = way_t'(index);
      end
    end
  end

  // Take the deletions of isolated entries first, then the suspect table, then register commands
  // Each source holds its request until it is taken here, so none is ever dropped.
  assign pending_take_o = state_q == MaintIdle && pending_valid_i;
  assign suspect_ready_o = state_q == MaintIdle && !pending_valid_i;
  assign cmd_ready_o = state_q == MaintIdle && !pending_valid_i && !suspect_valid_i;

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
    pass.isolated = isolated_q;
    pass.discard = discard_q;
    pass.first = first_q;
    pass.part = rescan_q ? part_q : '0;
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

  function automatic kls_pkg::maint_cmd_t command(kls_pkg::maint_op_e op, set_t set, way_t way);
    return '{op: op, set: 10'(set), way: 4'(way)};
  endfunction

  // Run one command at a time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= MaintIdle;
      cmd_q      <= '0;
      answer_q   <= 1'b0;
      suspect_q  <= 1'b0;
      isolated_q <= 1'b0;
      discard_q  <= 1'b0;
      keep_trk_q <= '0;
      flushed_q  <= 1'b0;
      evict_q    <= 1'b0;
      rescan_q   <= 1'b0;
      first_q    <= 1'b1;
      line_q     <= '0;
      part_q     <= '0;
      rsp_q      <= '0;
    end else begin
      case (state_q)
        MaintIdle: begin
          evict_q    <= 1'b0;
          rescan_q   <= 1'b0;
          first_q    <= 1'b1;
          suspect_q  <= 1'b0;
          isolated_q <= 1'b0;
          discard_q  <= 1'b0;
          if (pending_valid_i) begin
            cmd_q      <= command(kls_pkg::MaintDelete, pending_set_i, pending_way_i);
            answer_q   <= 1'b0;
            isolated_q <= 1'b1;
            keep_trk_q <= pending_trk_i;
            state_q    <= MaintPass;
          end else if (suspect_valid_i) begin
            cmd_q     <= command(kls_pkg::MaintDelete, suspect_set_i, suspect_way_i);
            answer_q  <= 1'b0;
            suspect_q <= 1'b1;
            state_q   <= MaintPass;
          end else if (cmd_valid_i && 32'(cmd_i.way) >= Cfg.ways) begin
            cmd_q    <= cmd_i;
            answer_q <= 1'b1;
            rsp_q    <= rsp_refused;
            state_q  <= MaintRespond;
          end else if (cmd_valid_i) begin
            cmd_q    <= cmd_i;
            answer_q <= 1'b1;
            state_q  <= MaintPass;
          end else if (evict_valid_i) begin
            cmd_q    <= command(kls_pkg::MaintReadTag, evict_set_i, evict_way);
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
        // Offer the pass again when it only isolated an uncorrectable entry of its set
        MaintResult: begin
          if (result_valid_i && result_retry_i) begin
            state_q <= MaintPass;
          end else if (result_valid_i) begin
            case (cmd_q.op)
              // Evict a valid line behind the requests to it, else leave it to a later miss
              // A read of the set after the line left picks the lowest way still offered.
              kls_pkg::MaintReadTag: begin
                rsp_q   <= rsp_tag;
                state_q <= MaintRespond;
                if (rescan_q && evict_ways_i != '0) begin
                  cmd_q.way <= 4'(evict_way);
                  rescan_q  <= 1'b0;
                  state_q   <= MaintPass;
                end else if (evict_q && !rescan_q && entry.valid && !result_fatal_i) begin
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
              // meantime leaves the way to another map pass. An uncorrectable entry is rebuilt
              // from the record of its retired holder, or discarded by one more pass without one.
              // Every later pass finds the map bit that this one set, so it is not a first pass.
              default: begin
                first_q <= 1'b0;
                if (result_deleted_i) begin
                  rsp_q   <= rsp_echo;
                  state_q <= MaintRespond;
                end else if ((result_held_i || result_fatal_i) && holder_valid_i) begin
                  line_q  <= holder_addr_i;
                  part_q  <= holder_part_i;
                  state_q <= MaintAdmit;
                end else if (result_held_i) begin
                  state_q <= MaintPass;
                end else if (result_fatal_i) begin
                  discard_q <= 1'b1;
                  state_q   <= MaintPass;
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
            if (flushed_q || flushed_i) begin
              rsp_q   <= rsp_echo;
              state_q <= evict_q ? MaintIdle : MaintRespond;
            end else begin
              rescan_q <= evict_q;
              state_q  <= MaintPass;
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

  // Keep the slot and record of the retired holder while its deletion runs
  assign keep_valid_o = isolated_q && state_q != MaintIdle;
  assign keep_trk_o = keep_trk_q;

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

  assert property (@(posedge clk_i) disable iff (!rst_ni) isolated_q |-> !answer_q && !suspect_q)
  else $error("kls_maint: isolated entry's deletion marked as a command or a suspect deletion");

  assert property (@(posedge clk_i) disable iff (!rst_ni) discard_q |-> isolated_q)
  else $error("kls_maint: discard pass outside an isolated entry's deletion");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rescan_q |-> evict_q && cmd_q.op == kls_pkg::MaintReadTag)
  else $error("kls_maint: set read again outside a background eviction");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q != MaintIdle && !first_q |-> cmd_q.op == kls_pkg::MaintDelete)
  else $error("kls_maint: later map pass of a command that is not a deletion");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {cmd_valid_i, suspect_valid_i, pending_valid_i}
  ))
  else $error("kls_maint: unknown command valid");
`endif

endmodule
