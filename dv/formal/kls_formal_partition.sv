// Victim choice proof
`include "kls_types.svh"

module kls_formal_partition #(
    localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    localparam int unsigned Ways = Cfg.ways,
    localparam int unsigned Partitions = Cfg.partitions,
    localparam int unsigned PartWidth = kls_pkg::part_width(Cfg),
    localparam int unsigned WayWidth = kls_pkg::way_width(Cfg)
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic [         Partitions-1:0][     Ways-1:0] way_mask_i,
    input logic [         Partitions-1:0][         15:0] min_lines_i,
    input logic [         Partitions-1:0][         15:0] max_lines_i,
    input logic [          PartWidth-1:0]                next_part_i,
    input logic [               Ways-1:0]                line_valid_i,
    input logic [               Ways-1:0][PartWidth-1:0] line_part_i,
    input logic [               Ways-1:0]                held_i,
    input logic [               Ways-1:0]                fatal_i,
    input logic [               Ways-1:0]                deleted_i,
    input logic [Partitions*(Ways-1)-1:0]                repl_i,
    input logic                                          touch_valid_i,
    input logic [           WayWidth-1:0]                touch_way_i,
    input logic                                          alloc_valid_i,
    input logic [          PartWidth-1:0]                alloc_part_i,
    input logic                                          release_valid_i,
    input logic [          PartWidth-1:0]                release_part_i
);

  `KLS_PORT_TYPES(Cfg)

  part_cfg_t                                 part_cfg      [Partitions];
  logic                                      victim_valid;
  logic      [           WayWidth-1:0]       victim_way;
  logic      [               Ways-1:0]       victim_onehot;
  logic      [               Ways-1:0]       stale;
  logic                                      at_max;
  logic      [Partitions*(Ways-1)-1:0]       repl;
  logic      [         Partitions-1:0][15:0] occupancy;

  // Take the requesting partition one cycle after it is announced, as the tag pipeline does
  logic      [          PartWidth-1:0]       req_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_part_q <= '0;
    end else begin
      req_part_q <= next_part_i;
    end
  end

  // Drive the limits from free inputs
  always_comb begin
    for (int part = 0; part < Partitions; part++) begin
      part_cfg[part] = '0;
      part_cfg[part].way_mask = way_mask_i[part];
      part_cfg[part].min_lines = min_lines_i[part];
      part_cfg[part].max_lines = max_lines_i[part];
    end
  end

  kls_partition #(
      .Cfg       (Cfg),
      .part_cfg_t(part_cfg_t)
  ) u_partition (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .part_cfg_i     (part_cfg),
      .req_part_i     (req_part_q),
      .next_part_i    (next_part_i),
      .line_valid_i   (line_valid_i),
      .line_part_i    (line_part_i),
      .blocked_i      (held_i | fatal_i | deleted_i),
      .repl_i         (repl_i),
      .victim_valid_o (victim_valid),
      .victim_way_o   (victim_way),
      .victim_onehot_o(victim_onehot),
      .stale_o        (stale),
      .at_max_o       (at_max),
      .touch_valid_i  (touch_valid_i),
      .touch_way_i    (touch_way_i),
      .repl_o         (repl),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_part_i   (alloc_part_i),
      .release_valid_i(release_valid_i),
      .release_part_i (release_part_i),
      .occupancy_o    (occupancy)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Keep the way masks that the victim choice uses, one cycle old
  logic [Partitions-1:0][Ways-1:0] way_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_mask_q <= '0;
    end else begin
      way_mask_q <= way_mask_i;
    end
  end

  // Check that the victim is one way, in the mask, and neither deleted, fatal nor held
  always_comb begin
    if (rst_ni && victim_valid) begin
      assert (victim_onehot == (Ways'(1) << victim_way));
      assert (!deleted_i[victim_way]);
      assert (!fatal_i[victim_way]);
      assert (!held_i[victim_way]);
      assert (way_mask_q[req_part_q][victim_way]);
    end
  end

endmodule
