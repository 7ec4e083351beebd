// Sharer pool access of the tag pipeline
`include "kls_types.svh"

module kls_pool_port #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type entry_t = logic,
    localparam int unsigned IndexWidth = kls_pkg::pool_index_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // S1: look up the raw row of the set
    input logic                                 s1_valid_i,
    input logic   [kls_pkg::tag_width(Cfg)-1:0] s1_tag_i,
    input entry_t [               Cfg.ways-1:0] s1_raw_i,

    // S2: where the vector of the corrected entry comes from
    input  logic                  s2_pool_i,
    input  logic [IndexWidth-1:0] s2_index_i,
    output logic                  s2_known_o,
    output logic                  s2_from_ram_o,
    output logic [ Cfg.cores-1:0] s2_vector_o,

    // S3 for the read of S1, and the stage after S5 for a victim read at S4
    output logic [Cfg.cores-1:0] read_vector_o,
    output logic                 read_corrected_o,
    output logic                 read_uncorrectable_o,

    // Free list at the S3 commit
    output logic                  take_valid_o,
    output logic [IndexWidth-1:0] take_index_o,
    input  logic                  take_i,

    // S4: write, free and victim read
    input logic                  write_i,
    input logic [IndexWidth-1:0] write_index_i,
    input logic [ Cfg.cores-1:0] write_vector_i,
    input logic                  free_i,
    input logic [IndexWidth-1:0] free_index_i,
    input logic                  victim_read_i,
    input logic [IndexWidth-1:0] victim_index_i
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Ways = Cfg.ways;

  typedef struct packed {
    logic      valid;
    pool_idx_t index;
    core_vec_t vector;
  } pool_write_t;

  tag_entry_t  [Ways-1:0] raw;
  way_mask_t              raw_hits;
  pool_idx_t              raw_index;
  logic                   s1_read;
  logic                   read;
  pool_idx_t              read_index;
  logic                   s2_read_q;
  pool_idx_t              s2_read_index_q;
  pool_write_t            write_now;
  pool_write_t            w5_q;
  pool_write_t            w6_q;
  logic                   read_valid;

  assign raw = s1_raw_i;

  // Find the pool pointer of the line in the raw row
  // A raw entry can be stale or carry a bit error, so S2 checks the index against the corrected
  // and bypassed entry.
  always_comb begin
    raw_index = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      raw_hits[way] = raw[way].valid && raw[way].tag == s1_tag_i &&
          raw[way].dir_mode == kls_pkg::DirPool;
      raw_index |= pool_idx_t'(raw[way].dir) & {IndexWidth{raw_hits[way]}};
    end
  end

  // Give the read port to a victim at S4 before the lookup at S1
  assign s1_read = s1_valid_i && raw_hits != '0;
  assign read = victim_read_i || s1_read;
  assign read_index = victim_read_i ? victim_index_i : raw_index;

  kls_pool #(
      .Cfg(Cfg)
  ) u_pool (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .read_i              (read),
      .read_index_i        (read_index),
      .read_valid_o        (read_valid),
      .read_vector_o       (read_vector_o),
      .read_corrected_o    (read_corrected_o),
      .read_uncorrectable_o(read_uncorrectable_o),
      .write_i             (write_i),
      .write_index_i       (write_index_i),
      .write_vector_i      (write_vector_i),
      .take_valid_o        (take_valid_o),
      .take_index_o        (take_index_o),
      .take_i              (take_i),
      .free_i              (free_i),
      .free_index_i        (free_index_i),
      .free_count_o        ()
  );

  // Remember the read of the operation now in S2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_read_q <= 1'b0;
      s2_read_index_q <= '0;
    end else begin
      s2_read_q <= s1_read && !victim_read_i;
      s2_read_index_q <= raw_index;
    end
  end

  // Keep the writes that the read of S1 did not see
  // The RAM returns the old vector when a write meets the read, and the entry can change in the
  // two cycles after, so S2 takes the write of S4 and the two writes before it.
  assign write_now = '{valid: write_i, index: write_index_i, vector: write_vector_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w5_q <= '0;
      w6_q <= '0;
    end else begin
      w5_q <= write_now;
      w6_q <= w5_q;
    end
  end

  // Choose the source of the vector at S2
  logic hit_now;
  logic hit_w5;
  logic hit_w6;

  assign hit_now = write_now.valid && write_now.index == s2_index_i;
  assign hit_w5 = w5_q.valid && w5_q.index == s2_index_i;
  assign hit_w6 = w6_q.valid && w6_q.index == s2_index_i;

  assign s2_from_ram_o = !(hit_now || hit_w5 || hit_w6);
  assign s2_known_o = s2_pool_i &&
      (hit_now || hit_w5 || hit_w6 || (s2_read_q && s2_read_index_q == s2_index_i));
  assign s2_vector_o = hit_now ? write_now.vector : (hit_w5 ? w5_q.vector : w6_q.vector);

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({s1_valid_i, victim_read_i}))
  else $error("kls_pool_port: unknown read request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_read_q |=> read_valid)
  else $error("kls_pool_port: vector of the S1 read missing at S3");


  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i && free_i |-> write_index_i != free_index_i)
  else $error("kls_pool_port: entry %0d written and freed together", free_index_i);
`endif

endmodule
