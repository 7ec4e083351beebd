// Ingress order proof
`include "kls_types.svh"

localparam kls_pkg::kls_cfg_t KlsFormalIngressCfg = '{
    slices: 1,
    ways: 4,
    sets: 2,
    cores: 4,
    cluster_cores: 2,
    partitions: 2,
    pool_entries: 4,
    trackers: 4,
    wb_entries: 4,
    wb_evict_reserved: 1,
    wb_delete_reserved: 1,
    pending_writes: 4,
    ingress_entries: 4,
    suspect_entries: 2,
    suspect_tick_shift: 16,
    addr_width: 10,
    txn_id_width: 2
};

module kls_formal_ingress #(
    localparam kls_pkg::kls_cfg_t Cfg = KlsFormalIngressCfg,
    localparam int unsigned Partitions = Cfg.partitions,
    localparam int unsigned CountWidth = 4
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       core_req_valid_i,
    input logic [1:0] core_txn_i,
    input logic       core_part_i,
    input logic [1:0] core_core_i,
    input logic [2:0] core_line_i,
    input logic [2:0] core_opcode_i,
    input logic       io_req_valid_i,
    input logic [1:0] io_txn_i,
    input logic       io_part_i,
    input logic [2:0] io_line_i,
    input logic       io_opcode_i,
    input logic       free_valid_i,
    input logic [1:0] free_tracker_i,
    input logic [1:0] pool_available_i,
    input logic       retire_valid_i,
    input logic       retire_part_i
);

  `KLS_CHANNEL_TYPES(Cfg)
  `KLS_PORT_TYPES(Cfg)

  typedef logic [CountWidth-1:0] count_t;

  // Hold the partition limits at any values
  // Registers with no reset and no input keep their arbitrary start values.
  part_cfg_t part_cfg[Partitions];

  always_ff @(posedge clk_i) begin
    for (int part = 0; part < Partitions; part++) begin
      part_cfg[part] <= part_cfg[part];
    end
  end

  // Build the requests from free fields
  core_req_t                      core_req;
  io_req_t                        io_req;
  logic          [Partitions-1:0] core_ready;
  logic          [Partitions-1:0] io_ready;
  logic                           admit_valid;
  admit_t                         admit;
  logic                           error_valid;
  kls_pkg::err_e                  error;

  always_comb begin
    core_req = '0;
    core_req.txn_id = core_txn_i;
    core_req.part = core_part_i;
    core_req.core = core_core_i;
    core_req.addr = {core_line_i, 7'd0};
    core_req.opcode = kls_pkg::core_op_e'(core_opcode_i);
    io_req = '0;
    io_req.txn_id = io_txn_i;
    io_req.source_part = io_part_i;
    io_req.target_part = io_part_i;
    io_req.addr = {io_line_i, 7'd0};
    io_req.opcode = kls_pkg::io_op_e'({1'b0, io_opcode_i});
  end

  kls_ingress #(
      .Cfg       (Cfg),
      .core_req_t(core_req_t),
      .io_req_t  (io_req_t),
      .part_cfg_t(part_cfg_t),
      .admit_t   (admit_t)
  ) u_ingress (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .core_req_valid_i(core_req_valid_i),
      .core_req_i      (core_req),
      .core_req_ready_o(core_ready),
      .io_req_valid_i  (io_req_valid_i),
      .io_req_i        (io_req),
      .io_req_ready_o  (io_ready),
      .enable_i        (1'b1),
      .init_done_i     (1'b1),
      .part_cfg_i      (part_cfg),
      .free_valid_i    (free_valid_i),
      .free_tracker_i  (free_tracker_i),
      .maint_busy_i    (1'b0),
      .pool_available_i(pool_available_i),
      .admit_valid_o   (admit_valid),
      .admit_o         (admit),
      .retire_valid_i  (retire_valid_i),
      .retire_part_i   (retire_part_i),
      .error_valid_o   (error_valid),
      .error_o         (error)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Accept only known opcodes, which are the ones buffered
  logic core_take;
  logic io_take;

  assign core_take = core_req_valid_i && core_ready[core_part_i];
  assign io_take   = io_req_valid_i && io_ready[io_part_i];

  always_comb begin
    assume (core_opcode_i <= 3'd4);
  end

  // Count requests in flight and trackers held per partition
  count_t [Partitions-1:0] flight_q;
  count_t [Partitions-1:0] trackers_q;
  count_t                  flight_total;

  always_comb begin
    flight_total = '0;
    for (int part = 0; part < Partitions; part++) begin
      flight_total += flight_q[part];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q   <= '0;
      trackers_q <= '0;
    end else begin
      for (int part = 0; part < Partitions; part++) begin
        flight_q[part] <= flight_q[part] + count_t'(core_take && core_part_i == part) +
            count_t'(io_take && io_part_i == part) -
            count_t'(admit_valid && admit.part == part);
        trackers_q[part] <= trackers_q[part] + count_t'(admit_valid && admit.part == part) -
            count_t'(retire_valid_i && retire_part_i == part);
      end
    end
  end

  // Retire only trackers that a partition holds
  always_comb begin
    if (rst_ni && retire_valid_i) begin
      assume (trackers_q[retire_part_i] != '0);
    end
  end

  // Follow the one request, on either port, that carries the followed line
  logic   [2:0] followed;
  logic         core_followed;
  logic         io_followed;
  logic         inside_q;
  logic         left_q;
  logic         part_q;
  logic   [1:0] txn_q;
  logic         io_q;
  count_t       ahead_q;
  logic         admit_followed;
  logic         admit_mine;

  always_ff @(posedge clk_i) followed <= followed;

  assign core_followed = core_req_valid_i && core_line_i == followed;
  assign io_followed = io_req_valid_i && io_line_i == followed;
  assign admit_followed = admit_valid && admit.addr == 3'(followed);
  assign admit_mine = admit_valid && admit.part == part_q;

  always_comb begin
    if (rst_ni) begin
      assume (!(core_followed && io_followed));
      if (inside_q || left_q) begin
        assume (!core_followed && !io_followed);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= 1'b0;
      left_q   <= 1'b0;
      part_q   <= 1'b0;
      txn_q    <= '0;
      io_q     <= 1'b0;
      ahead_q  <= '0;
    end else if (!inside_q && !left_q && (core_followed && core_take || io_followed && io_take)) begin
      // Count the requests of its partition ahead of it, a core request of the same cycle first
      inside_q <= 1'b1;
      part_q <= core_followed ? core_part_i : io_part_i;
      txn_q <= core_followed ? core_txn_i : io_txn_i;
      io_q <= io_followed;
      ahead_q <= flight_q[core_followed ? core_part_i : io_part_i] -
          count_t'(admit_valid && admit.part == (core_followed ? core_part_i : io_part_i)) +
          count_t'(io_followed && core_take && core_part_i == io_part_i);
    end else if (inside_q && admit_mine) begin
      if (ahead_q == '0) begin
        inside_q <= 1'b0;
        left_q   <= 1'b1;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Check the occupancy and the place of the followed request
  // It leaves after the requests of its partition taken before it and before those taken after
  // it, once, with its own fields.
  always_comb begin
    if (rst_ni) begin
      assert (32'(flight_total) <= Cfg.ingress_entries + 1);
      if (admit_followed) begin
        assert (inside_q && ahead_q == '0 && admit.part == part_q && admit.txn_id == txn_q);
        assert ((admit.op >= kls_pkg::ReqIoWrite) == io_q);
      end
      if (inside_q && admit_mine && ahead_q == '0) begin
        assert (admit_followed);
      end
    end
  end

endmodule
