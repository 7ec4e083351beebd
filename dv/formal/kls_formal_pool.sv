// Pool credit proof
module kls_formal_pool #(
    localparam int unsigned Partitions = 2,
    localparam int unsigned Entries = 4,
    localparam int unsigned PartWidth = 1,
    localparam int unsigned IndexWidth = 2,
    localparam int unsigned QuotaWidth = 11
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [Partitions-1:0][QuotaWidth-1:0] quota_i,
    input logic                                  request_i,
    input logic [ PartWidth-1:0]                 request_part_i,
    input logic                                  return_i,
    input logic [ PartWidth-1:0]                 return_part_i,
    input logic                                  convert_i,
    input logic [ PartWidth-1:0]                 convert_part_i,
    input logic                                  free_i,
    input logic [ PartWidth-1:0]                 free_part_i,
    input logic [IndexWidth-1:0]                 free_index_i
);

  // Shrink the pool to four entries in two partitions
  localparam kls_pkg::kls_cfg_t Cfg = '{
      slices: 1,
      ways: 4,
      sets: 16,
      cores: 4,
      cluster_cores: 2,
      partitions: Partitions,
      pool_entries: Entries,
      trackers: 4,
      wb_entries: 4,
      wb_evict_reserved: 1,
      wb_delete_reserved: 1,
      pending_writes: 4,
      ingress_entries: 4,
      suspect_entries: 2,
      suspect_tick_shift: 16,
      addr_width: 16,
      txn_id_width: 2
  };

  typedef logic [QuotaWidth-1:0] count_t;

  logic   [Partitions-1:0] available;
  logic                    grant;
  count_t [Partitions-1:0] held;
  logic                    take_valid;
  logic   [IndexWidth-1:0] take_index;
  logic   [  IndexWidth:0] free_count;
  logic                    read_valid;
  logic   [ Cfg.cores-1:0] read_vector;
  logic                    read_corrected;
  logic                    read_uncorrectable;

  kls_pool_credit #(
      .Cfg(Cfg)
  ) u_credit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .quota_i       (quota_i),
      .available_o   (available),
      .request_i     (request_i),
      .request_part_i(request_part_i),
      .grant_o       (grant),
      .return_i      (return_i),
      .return_part_i (return_part_i),
      .convert_i     (convert_i),
      .convert_part_i(convert_part_i),
      .free_i        (free_i),
      .free_part_i   (free_part_i),
      .held_o        (held)
  );

  // A conversion takes the entry that the pool offers
  kls_pool #(
      .Cfg(Cfg)
  ) u_pool (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .read_i              (1'b0),
      .read_index_i        ('0),
      .read_valid_o        (read_valid),
      .read_vector_o       (read_vector),
      .read_corrected_o    (read_corrected),
      .read_uncorrectable_o(read_uncorrectable),
      .write_i             (1'b0),
      .write_index_i       ('0),
      .write_vector_i      ('0),
      .take_valid_o        (take_valid),
      .take_index_o        (take_index),
      .take_i              (convert_i),
      .free_i              (free_i),
      .free_index_i        (free_index_i),
      .free_count_o        (free_count)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Model the credits and entries that each partition holds
  count_t [Partitions-1:0] credits_q;
  count_t [Partitions-1:0] entries_q;
  logic   [   Entries-1:0] in_use_q;
  logic   [   Entries-1:0] owner_q;
  count_t                  credit_total;

  always_comb begin
    credit_total = '0;
    for (int part = 0; part < Partitions; part++) begin
      credit_total += credits_q[part];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
      entries_q <= '0;
      in_use_q  <= '0;
      owner_q   <= '0;
    end else begin
      for (int part = 0; part < Partitions; part++) begin
        credits_q[part] <= credits_q[part] +
            count_t'(grant && request_part_i == PartWidth'(part)) -
            count_t'(return_i && return_part_i == PartWidth'(part)) -
            count_t'(convert_i && convert_part_i == PartWidth'(part));
        entries_q[part] <= entries_q[part] +
            count_t'(convert_i && convert_part_i == PartWidth'(part)) -
            count_t'(free_i && free_part_i == PartWidth'(part));
      end
      if (free_i) begin
        in_use_q[free_index_i] <= 1'b0;
      end
      if (convert_i) begin
        in_use_q[take_index] <= 1'b1;
        owner_q[take_index]  <= convert_part_i;
      end
    end
  end

  // Let the environment end only credits and entries that it holds
  always_comb begin
    if (rst_ni) begin
      if (return_i) begin
        assume (credits_q[return_part_i] > count_t'(convert_i && convert_part_i == return_part_i));
      end
      if (convert_i) begin
        assume (credits_q[convert_part_i] != '0);
      end
      if (free_i) begin
        assume (in_use_q[free_index_i] && owner_q[free_index_i] == free_part_i);
      end
    end
  end

  // Check that the credits fit the free entries and that a conversion finds a free one
  always_comb begin
    if (rst_ni) begin
      assert (32'(credit_total) <= 32'(free_count));
      assert (!convert_i || take_valid);
      assert (!convert_i || !in_use_q[take_index]);
      for (int part = 0; part < Partitions; part++) begin
        assert (held[part] == entries_q[part]);
      end
    end
  end

endmodule
