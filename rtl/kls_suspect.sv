// Suspect table for line deletion
`include "kls_types.svh"

module kls_suspect #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    localparam int unsigned SetWidth = kls_pkg::set_width(Cfg),
    localparam int unsigned WayWidth = kls_pkg::way_width(Cfg),
    localparam int unsigned IndexWidth = kls_pkg::clog2_min1(Cfg.suspect_entries),
    localparam int unsigned StampWidth = 5,
    localparam int unsigned OverflowWidth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Correctable tag, data and pool errors
    input logic                err_valid_i,
    input logic [SetWidth-1:0] err_set_i,
    input logic [WayWidth-1:0] err_way_i,

    // Deletion requests
    output logic                del_valid_o,
    output logic [SetWidth-1:0] del_set_o,
    output logic [WayWidth-1:0] del_way_o,
    input  logic                del_ready_i,

    // Dropped errors
    output logic                     overflow_o,
    output logic [OverflowWidth-1:0] overflow_count_o,

    // Read port
    input  logic [IndexWidth-1:0] read_index_i,
    output logic                  read_valid_o,
    output logic [  SetWidth-1:0] read_set_o,
    output logic [  WayWidth-1:0] read_way_o,
    output logic [           1:0] read_count_o,
    output logic                  read_requested_o,
    output logic [StampWidth-1:0] read_stamp_o
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Entries = Cfg.suspect_entries;
  localparam int unsigned TickShift = 16;
  localparam int unsigned WindowTicks = 16;
  localparam int unsigned TimeWidth = TickShift + StampWidth;
  localparam logic [1:0] DeleteCount = 2'd3;

  typedef logic [StampWidth-1:0] stamp_t;
  typedef logic [IndexWidth-1:0] index_t;

  // Entry state
  logic   [      Entries-1:0] valid_q;
  logic   [      Entries-1:0] requested_q;
  set_t                       set_q            [Entries];
  way_t                       way_q            [Entries];
  logic   [              1:0] count_q          [Entries];
  stamp_t                     stamp_q          [Entries];

  logic   [    TimeWidth-1:0] time_q;
  logic                       hold_q;
  index_t                     hold_index_q;
  logic                       overflow_q;
  logic   [OverflowWidth-1:0] overflow_count_q;

  stamp_t                     now;
  stamp_t                     age              [Entries];
  logic   [      Entries-1:0] live;
  logic   [      Entries-1:0] hit;
  logic   [      Entries-1:0] free;
  logic                       any_hit;
  logic                       any_free;
  index_t                     free_index;
  logic                       allocate;
  logic                       bump;
  logic                       drop;
  logic                       any_requested;
  index_t                     requested_index;
  index_t                     del_index;
  logic                       del_take;

  // Count time in ticks of 2^16 cycles
  // A tick counter of 5 bits is enough because an entry is cleared one cycle after its age
  // passes 16 ticks, long before the counter wraps back to its stamp.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
    end
  end

  assign now = time_q[TimeWidth-1:TickShift];

  // Find live, matching and free entries
  // An entry waiting for its deletion never expires.
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      age[entry]  = now - stamp_q[entry];
      live[entry] = valid_q[entry] && (requested_q[entry] || age[entry] <= stamp_t'(WindowTicks));
      hit[entry]  = live[entry] && set_q[entry] == err_set_i && way_q[entry] == err_way_i;
      free[entry] = !live[entry];
    end
  end

  // Pick the lowest free and waiting entries
  always_comb begin
    free_index      = '0;
    requested_index = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (free[entry]) begin
        free_index = index_t'(entry);
      end
      if (live[entry] && requested_q[entry]) begin
        requested_index = index_t'(entry);
      end
    end
  end

  assign any_hit = |hit;
  assign any_free = |free;
  assign any_requested = |(live & requested_q);

  // Count, allocate or drop the reported error
  // At most one live entry holds a set and way, so the matching entry counts by its own enable
  assign bump = err_valid_i && any_hit && !(|(hit & requested_q));
  assign allocate = err_valid_i && !any_hit && any_free;
  assign drop = err_valid_i && !any_hit && !any_free;

  // Offer the lowest waiting entry and hold it until taken
  assign del_index = hold_q ? hold_index_q : requested_index;
  assign del_valid_o = hold_q || any_requested;
  assign del_set_o = set_q[del_index];
  assign del_way_o = way_q[del_index];
  assign del_take = del_valid_o && del_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q       <= 1'b0;
      hold_index_q <= '0;
    end else begin
      hold_q <= del_valid_o && !del_ready_i;
      if (del_valid_o) begin
        hold_index_q <= del_index;
      end
    end
  end

  // Update the entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      requested_q <= '0;
      for (int entry = 0; entry < Entries; entry++) begin
        set_q[entry]   <= '0;
        way_q[entry]   <= '0;
        count_q[entry] <= '0;
        stamp_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (!live[entry]) begin
          valid_q[entry] <= 1'b0;
        end
      end
      if (del_take) begin
        valid_q[del_index]     <= 1'b0;
        requested_q[del_index] <= 1'b0;
      end
      for (int entry = 0; entry < Entries; entry++) begin
        if (bump && hit[entry]) begin
          count_q[entry] <= count_q[entry] + 1'b1;
          if (count_q[entry] + 1'b1 == DeleteCount) begin
            requested_q[entry] <= 1'b1;
          end
        end
      end
      if (allocate) begin
        valid_q[free_index]     <= 1'b1;
        requested_q[free_index] <= 1'b0;
        set_q[free_index]       <= err_set_i;
        way_q[free_index]       <= err_way_i;
        count_q[free_index]     <= 2'd1;
        stamp_q[free_index]     <= now;
      end
    end
  end

  // Count dropped errors, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q       <= 1'b0;
      overflow_count_q <= '0;
    end else begin
      overflow_q <= drop;
      if (drop && overflow_count_q != '1) begin
        overflow_count_q <= overflow_count_q + 1'b1;
      end
    end
  end

  assign overflow_o = overflow_q;
  assign overflow_count_o = overflow_count_q;

  // Read one entry
  assign read_valid_o = valid_q[read_index_i];
  assign read_set_o = set_q[read_index_i];
  assign read_way_o = way_q[read_index_i];
  assign read_count_o = count_q[read_index_i];
  assign read_requested_o = requested_q[read_index_i];
  assign read_stamp_o = stamp_q[read_index_i];

  // Check the parameters
  if (Entries < 1 || Entries > 2 ** IndexWidth) begin : gen_entries_check
    $error("kls_suspect: %0d entries do not fit an index of %0d bits", Entries, IndexWidth);
  end
  if (WindowTicks + 2 > 2 ** StampWidth) begin : gen_stamp_check
    $error("kls_suspect: stamps of %0d bits are too narrow", StampWidth);
  end

`ifndef SYNTHESIS
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int first = 0; first < Entries; first++) begin
      for (int second = first + 1; second < Entries; second++) begin
        duplicate |= valid_q[first] && valid_q[second] && set_q[first] == set_q[second] &&
            way_q[first] == way_q[second];
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate)
  else $error("kls_suspect: two valid entries hold one set and way");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   del_valid_o && !del_ready_i |=> del_valid_o && $stable(
      {del_set_o, del_way_o}
  ))
  else $error("kls_suspect: deletion request changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) del_valid_o |-> requested_q[del_index])
  else $error("kls_suspect: deletion request for an entry that did not ask for one");
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop |-> &valid_q)
  else $error("kls_suspect: error dropped while an entry was free");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_q & requested_q) == requested_q)
  else $error("kls_suspect: deletion pending on an invalid entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(err_valid_i))
  else $error("kls_suspect: unknown error valid");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(del_ready_i))
  else $error("kls_suspect: unknown deletion ready");
`endif

endmodule
