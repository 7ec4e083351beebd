// Suspect table for line deletion
`include "kls_types.svh"

module kls_suspect #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    localparam int unsigned SetWidth = kls_pkg::set_width(Cfg),
    localparam int unsigned WayWidth = kls_pkg::way_width(Cfg),
    localparam int unsigned IndexWidth = kls_pkg::clog2_min1(Cfg.suspect_entries),
    parameter int unsigned Ports = 1,
    localparam int unsigned StampWidth = 5,
    localparam int unsigned OverflowWidth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Correctable tag, data and pool errors, taken in port order
    input logic [Ports-1:0]               err_valid_i,
    input logic [Ports-1:0][SetWidth-1:0] err_set_i,
    input logic [Ports-1:0][WayWidth-1:0] err_way_i,

    // Deletion requests
    output logic                del_valid_o,
    output logic [SetWidth-1:0] del_set_o,
    output logic [WayWidth-1:0] del_way_o,
    input  logic                del_ready_i,

    // Dropped errors, with the first one of the cycle
    output logic                     overflow_o,
    output logic [     SetWidth-1:0] overflow_set_o,
    output logic [     WayWidth-1:0] overflow_way_o,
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
  localparam int unsigned TickShift = Cfg.suspect_tick_shift;
  localparam int unsigned WindowTicks = 16;
  localparam int unsigned TimeWidth = TickShift + StampWidth;
  localparam logic [1:0] DeleteCount = 2'd3;

  typedef logic [StampWidth-1:0] stamp_t;
  typedef logic [IndexWidth-1:0] index_t;

  localparam int unsigned DropWidth = $clog2(Ports + 1);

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
  set_t                       overflow_set_q;
  way_t                       overflow_way_q;
  logic   [OverflowWidth-1:0] overflow_count_q;

  stamp_t                     now;
  stamp_t                     now_next;
  logic   [      Entries-1:0] old_q;
  logic   [      Entries-1:0] old_next;
  logic   [      Entries-1:0] live;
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
  assign now_next = now + stamp_t'(&time_q[TickShift-1:0]);

  // Find the entries that are older than the window in the next cycle
  // The age is compared a cycle ahead and kept in a flag, so the error chain below starts from
  // registers rather than from the tick counter and a subtraction per entry.
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      old_next[entry] = old_q[entry] || now_next - stamp_q[entry] > stamp_t'(WindowTicks);
    end
  end

  // Find live entries
  // An entry waiting for its deletion never expires.
  assign live = valid_q & (requested_q | ~old_q);

  // Pick the lowest waiting entry
  always_comb begin
    requested_index = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (live[entry] && requested_q[entry]) begin
        requested_index = index_t'(entry);
      end
    end
  end

  assign any_requested = |(live & requested_q);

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

  // Compare each error with the live entries and with the errors of the other ports
  // The ports of one cycle are resolved side by side rather than one after the other: errors on
  // one line form a group led by its lowest port, and the leaders of new lines take the free
  // entries in port order.
  localparam int unsigned RankWidth = $clog2(Ports + 1);

  typedef logic [RankWidth-1:0] rank_t;

  logic  [Ports-1:0][Entries-1:0] entry_hit;
  logic  [Ports-1:0]              entry_found;
  logic  [Ports-1:0][  Ports-1:0] same_line;
  logic  [Ports-1:0][Entries-1:0] free_pick;
  logic  [Ports-1:0]              leader;
  rank_t [Ports-1:0]              rank;
  rank_t [Ports-1:0]              members;
  logic  [Ports-1:0]              allocates;
  logic  [Ports-1:0]              dropped;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      for (int entry = 0; entry < Entries; entry++) begin
        entry_hit[port][entry] = err_valid_i[port] && live[entry] &&
            set_q[entry] == err_set_i[port] && way_q[entry] == err_way_i[port];
      end
      entry_found[port] = entry_hit[port] != '0;
      for (int other = 0; other < Ports; other++) begin
        same_line[other][port] = err_valid_i[other] && err_valid_i[port] &&
            err_set_i[other] == err_set_i[port] && err_way_i[other] == err_way_i[port];
      end
    end
  end

  // Find the lowest free entries, one for each port at most
  always_comb begin
    logic [Entries-1:0] remaining;
    remaining = ~live;
    for (int pick = 0; pick < Ports; pick++) begin
      free_pick[pick] = remaining & (~remaining + 1'b1);
      remaining       = remaining & ~free_pick[pick];
    end
  end

  // Pick the leader of each new line, its rank among the leaders and its group size
  always_comb begin
    rank_t leaders;
    leaders = '0;
    for (int port = 0; port < Ports; port++) begin
      leader[port] = err_valid_i[port] && !entry_found[port];
      for (int other = 0; other < port; other++) begin
        if (same_line[other][port]) begin
          leader[port] = 1'b0;
        end
      end
      rank[port] = leaders;
      members[port] = rank_t'(1);
      for (int other = port + 1; other < Ports; other++) begin
        members[port] = members[port] + rank_t'(same_line[port][other]);
      end
      allocates[port] = leader[port] && free_pick[leaders] != '0;
      leaders = leaders + rank_t'(leader[port]);
    end
  end

  // Drop the errors whose group found no free entry
  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      dropped[port] = err_valid_i[port] && !entry_found[port];
      for (int other = 0; other <= port; other++) begin
        if (allocates[other] && (other == port || same_line[other][port])) begin
          dropped[port] = 1'b0;
        end
      end
    end
  end

  // Count the errors on live entries, and fill the entries of new lines
  // An error on an entry that waits for its deletion is neither counted nor dropped.
  logic   [  Entries-1:0] valid_d;
  logic   [  Entries-1:0] requested_d;
  set_t                   set_d       [Entries];
  way_t                   way_d       [Entries];
  logic   [          1:0] count_d     [Entries];
  stamp_t                 stamp_d     [Entries];
  logic   [  Entries-1:0] allocated;
  logic   [DropWidth-1:0] drops;
  set_t                   drop_set;
  way_t                   drop_way;

  always_comb begin
    valid_d     = live;
    requested_d = requested_q;
    set_d       = set_q;
    way_d       = way_q;
    count_d     = count_q;
    stamp_d     = stamp_q;
    allocated   = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      logic [2:0] total;
      total = 3'(count_q[entry]);
      for (int port = 0; port < Ports; port++) begin
        total = total + 3'(entry_hit[port][entry]);
      end
      if (live[entry] && !requested_q[entry] && total != 3'(count_q[entry])) begin
        count_d[entry]     = total >= 3'(DeleteCount) ? DeleteCount : total[1:0];
        requested_d[entry] = total >= 3'(DeleteCount);
      end
    end
    for (int port = 0; port < Ports; port++) begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (allocates[port] && free_pick[rank[port]][entry]) begin
          valid_d[entry] = 1'b1;
          requested_d[entry] = int'(members[port]) >= int'(DeleteCount);
          set_d[entry] = err_set_i[port];
          way_d[entry] = err_way_i[port];
          count_d[entry] = int'(members[port]) >= int'(DeleteCount) ? DeleteCount : 2'(members[port]);
          stamp_d[entry] = now;
          allocated[entry] = 1'b1;
        end
      end
    end
  end

  // Report the first dropped error and the number dropped
  always_comb begin
    drops    = '0;
    drop_set = '0;
    drop_way = '0;
    for (int port = Ports - 1; port >= 0; port--) begin
      if (dropped[port]) begin
        drop_set = err_set_i[port];
        drop_way = err_way_i[port];
      end
      drops = drops + DropWidth'(dropped[port]);
    end
  end

  // Update the entries, and free the one whose deletion is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      requested_q <= '0;
      old_q       <= '0;
      for (int entry = 0; entry < Entries; entry++) begin
        set_q[entry]   <= '0;
        way_q[entry]   <= '0;
        count_q[entry] <= '0;
        stamp_q[entry] <= '0;
      end
    end else begin
      valid_q     <= valid_d;
      requested_q <= requested_d;
      set_q       <= set_d;
      way_q       <= way_d;
      count_q     <= count_d;
      stamp_q     <= stamp_d;
      old_q       <= old_next & ~allocated;
      if (del_take) begin
        valid_q[del_index]     <= 1'b0;
        requested_q[del_index] <= 1'b0;
      end
    end
  end

  // Count dropped errors, saturating
  logic [OverflowWidth:0] overflow_sum;

  assign overflow_sum = {1'b0, overflow_count_q} + (OverflowWidth + 1)'(drops);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q       <= 1'b0;
      overflow_set_q   <= '0;
      overflow_way_q   <= '0;
      overflow_count_q <= '0;
    end else begin
      overflow_q <= drops != '0;
      if (drops != '0) begin
        overflow_set_q <= drop_set;
        overflow_way_q <= drop_way;
      end
      overflow_count_q <= overflow_sum[OverflowWidth] ? '1 : overflow_sum[OverflowWidth-1:0];
    end
  end

  assign overflow_o = overflow_q;
  assign overflow_set_o = overflow_set_q;
  assign overflow_way_o = overflow_way_q;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) drops != '0 |-> &valid_d)
  else $error("kls_suspect: error dropped while an entry was free");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_q & requested_q) == requested_q)
  else $error("kls_suspect: deletion pending on an invalid entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(err_valid_i))
  else $error("kls_suspect: unknown error valid");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(del_ready_i))
  else $error("kls_suspect: unknown deletion ready");
`endif

endmodule
