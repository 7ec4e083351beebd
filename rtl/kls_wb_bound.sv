// Writeback entries of no-allocate unique reads
`include "kls_types.svh"

module kls_wb_bound #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter int unsigned Limit = 4,
    parameter int unsigned TotalLimit = 7
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries taken at S3 and entries free in the buffer
    input logic                                           take_valid_i,
    input logic [kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] take_idx_i,
    input logic [           kls_pkg::part_width(Cfg)-1:0] take_part_i,
    input logic [                     Cfg.wb_entries-1:0] free_i,

    // Partitions at a limit, and partitions whose sleepers may try again
    output logic [Cfg.partitions-1:0] full_o,
    output logic [Cfg.partitions-1:0] freed_o
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Entries = Cfg.wb_entries;
  localparam int unsigned Partitions = Cfg.partitions;
  localparam int unsigned CountWidth = $clog2(Entries + 1);

  logic  [   Entries-1:0] held_q;
  logic  [   Entries-1:0] held_d;
  part_t [   Entries-1:0] part_q;
  logic  [Partitions-1:0] full_q;
  logic                   total_full_q;
  logic                   total_full_d;
  logic  [Partitions-1:0] freed_q;
  logic  [Partitions-1:0] full_d;
  logic  [Partitions-1:0] freed_d;

  // Follow the entries of each partition
  // The buffer shows a taken entry as held from the next cycle, so an entry taken in this cycle is
  // still free in free_i and must not be released by it. Any freed entry wakes every partition
  // while all partitions together were at their limit.
  always_comb begin
    freed_d = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      held_d[entry] = held_q[entry] && !free_i[entry];
      if (held_q[entry] && free_i[entry]) begin
        freed_d[part_q[entry]] = 1'b1;
        if (total_full_q) begin
          freed_d = '1;
        end
      end
      if (take_valid_i && take_idx_i == wb_idx_t'(entry)) begin
        held_d[entry] = 1'b1;
      end
    end
  end

  // Count the entries that all partitions hold after this cycle
  always_comb begin
    logic [CountWidth-1:0] total;
    total = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      total += CountWidth'(held_d[entry]);
    end
    total_full_d = total >= CountWidth'(TotalLimit);
  end

  // Count the entries that each partition holds after this cycle
  always_comb begin
    for (int unsigned part = 0; part < Partitions; part++) begin
      logic [CountWidth-1:0] count;
      count = '0;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        part_t owner;
        owner = (take_valid_i && take_idx_i == wb_idx_t'(entry)) ? take_part_i : part_q[entry];
        count += CountWidth'(held_d[entry] && owner == part_t'(part));
      end
      full_d[part] = count >= CountWidth'(Limit) || total_full_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      part_q       <= '0;
      full_q       <= '0;
      total_full_q <= 1'b0;
      freed_q      <= '0;
    end else begin
      held_q       <= held_d;
      full_q       <= full_d;
      total_full_q <= total_full_d;
      freed_q      <= freed_d;
      if (take_valid_i) begin
        part_q[take_idx_i] <= take_part_i;
      end
    end
  end

  assign full_o  = full_q;
  assign freed_o = freed_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_valid_i |->
                   !full_q[take_part_i] && free_i[take_idx_i])
  else
    $error("kls_wb_bound: partition %0d takes entry %0d over its limit", take_part_i, take_idx_i);
`endif

endmodule
