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

  typedef logic [CountWidth-1:0] count_t;

  logic   [   Entries-1:0] held_q;
  logic   [   Entries-1:0] held_d;
  logic   [   Entries-1:0] release_entry;
  part_t  [   Entries-1:0] part_q;
  count_t [Partitions-1:0] count_q;
  count_t [Partitions-1:0] count_d;
  count_t                  total_q;
  count_t                  total_d;
  logic                    total_full;
  logic   [Partitions-1:0] freed_q;
  logic   [Partitions-1:0] freed_d;

  // Release the held entries that the buffer shows free
  // The buffer shows a taken entry as held from the next cycle, so an entry taken in this cycle is
  // still free in free_i and must not be released by it. Any freed entry wakes every partition
  // while all partitions together were at their limit.
  assign release_entry = held_q & free_i;
  assign total_full = total_q >= count_t'(TotalLimit);

  always_comb begin
    freed_d = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      held_d[entry] = held_q[entry] && !free_i[entry];
      if (release_entry[entry]) begin
        freed_d[part_q[entry]] = 1'b1;
        if (total_full) begin
          freed_d = '1;
        end
      end
      if (take_valid_i && take_idx_i == wb_idx_t'(entry)) begin
        held_d[entry] = 1'b1;
      end
    end
  end

  // Step the counters by the releases and the one take
  // The release counts come from registers alone, so the take from S3 adds only an increment
  // before the count register and the limits are compared on the registered counts.
  always_comb begin
    count_t released;
    released = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      released += count_t'(release_entry[entry]);
    end
    total_d = total_q - released + count_t'(take_valid_i);
  end

  always_comb begin
    for (int unsigned part = 0; part < Partitions; part++) begin
      count_t released;
      released = '0;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        released += count_t'(release_entry[entry] && part_q[entry] == part_t'(part));
      end
      count_d[part] = count_q[part] - released
          + count_t'(take_valid_i && take_part_i == part_t'(part));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= '0;
      part_q  <= '0;
      count_q <= '0;
      total_q <= '0;
      freed_q <= '0;
    end else begin
      held_q  <= held_d;
      count_q <= count_d;
      total_q <= total_d;
      freed_q <= freed_d;
      if (take_valid_i) begin
        part_q[take_idx_i] <= take_part_i;
      end
    end
  end

  // Compare the registered counts with the limits
  always_comb begin
    for (int unsigned part = 0; part < Partitions; part++) begin
      full_o[part] = count_q[part] >= count_t'(Limit) || total_full;
    end
  end

  assign freed_o = freed_q;

`ifndef SYNTHESIS
  // Recount the held entries for the checks
  int unsigned held_total;
  int unsigned held_count [Partitions];

  always_comb begin
    held_total = 0;
    for (int unsigned part = 0; part < Partitions; part++) begin
      held_count[part] = 0;
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (held_q[entry]) begin
        held_total++;
        held_count[part_q[entry]]++;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) take_valid_i |->
                   !full_o[take_part_i] && free_i[take_idx_i])
  else
    $error("kls_wb_bound: partition %0d takes entry %0d over its limit", take_part_i, take_idx_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(total_q) == held_total)
  else $error("kls_wb_bound: total count %0d, %0d entries held", total_q, held_total);

  for (genvar part = 0; part < Partitions; part++) begin : gen_count_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_q[part]) == held_count[part])
    else
      $error(
          "kls_wb_bound: partition %0d counts %0d, holds %0d", part, count_q[part], held_count[part]
      );
  end
`endif

endmodule
