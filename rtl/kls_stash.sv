// Stash permission and per-set stash count
`include "kls_types.svh"

module kls_stash #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type part_cfg_t = logic,
    localparam int unsigned PartWidth = kls_pkg::part_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass in S2 and the end of the initialization sweep
    input logic valid_i,
    input logic init_done_i,

    input part_cfg_t part_cfg_i[Cfg.partitions],

    // Partitions of the I/O write
    input logic [PartWidth-1:0] source_part_i,
    input logic [PartWidth-1:0] target_part_i,

    // Tag row and hit way of the line
    input logic [Cfg.ways-1:0]                line_valid_i,
    input logic [Cfg.ways-1:0]                line_stash_i,
    input logic [Cfg.ways-1:0][PartWidth-1:0] line_part_i,
    input logic [Cfg.ways-1:0]                hits_i,

    // Stash is permitted, the set has room for one more, and ways an in-place update may use
    output logic                permit_o,
    output logic                room_o,
    output logic [Cfg.ways-1:0] place_ways_o
);

  localparam int unsigned Ways = Cfg.ways;
  localparam int unsigned CountWidth = $clog2(Ways + 1);

  typedef logic [CountWidth-1:0] count_t;

  logic [Cfg.partitions-1:0] source_permit;
  logic [4:0] target_quota;
  logic [Ways-1:0] target_mask;
  logic [Ways-1:0] target_lines;
  logic [Ways-1:0] stashed_others;
  count_t stash_count;

  assign source_permit = part_cfg_i[source_part_i].stash_permit;
  assign target_quota  = part_cfg_i[target_part_i].stash_quota;
  assign target_mask   = part_cfg_i[target_part_i].way_mask;

  // Find the target's lines and count its stashed lines other than the hit
  always_comb begin
    stash_count = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      target_lines[way] = line_valid_i[way] && line_part_i[way] == target_part_i;
      stashed_others[way] = target_lines[way] && line_stash_i[way] && !hits_i[way];
      stash_count = stash_count + count_t'(stashed_others[way]);
    end
  end

  assign permit_o = source_permit[target_part_i];
  assign room_o = 32'(stash_count) < 32'(target_quota);
  assign place_ways_o = target_lines & target_mask;

`ifndef SYNTHESIS
  // Check only settled passes
  // The tag rows are not reset, so their contents mean nothing before the sweep has written them.
  logic checked;
  assign checked = valid_i && init_done_i;

  assert property (@(posedge clk_i) disable iff (!rst_ni) checked |-> $onehot0(hits_i))
  else $error("kls_stash: line hits ways %b", hits_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) checked |-> (hits_i & ~line_valid_i) == '0)
  else $error("kls_stash: hit ways %b include an invalid line", hits_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) checked && room_o |-> $countones(
      stashed_others
  ) < int'(target_quota))
  else $error("kls_stash: room given to a set at its stash quota");

  assert property (@(posedge clk_i) disable iff (!rst_ni) checked |-> (stashed_others & hits_i) == '0)
  else $error("kls_stash: the line itself counted against the quota");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checked |-> (place_ways_o & ~(line_valid_i & target_mask)) == '0)
  else $error("kls_stash: in-place way outside the target's valid lines and mask");
`endif

endmodule
