// Directory decision proof
`include "kls_types.svh"

module kls_formal_dir_decide #(
    localparam int unsigned Cores = 4,
    localparam int unsigned CoreWidth = 2
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input kls_pkg::req_op_e                 op_i,
    input logic             [CoreWidth-1:0] core_i,
    input logic                             ack_i,
    input logic                             ack_data_i,
    input logic                             pool_draw_i,
    input logic             [          1:0] pool_take_index_i,
    input logic             [    Cores-1:0] drop_i
);

  // Shrink the slice to four cores in two clusters and a pool of four vectors
  localparam kls_pkg::kls_cfg_t Cfg = '{
      slices: 1,
      ways: 4,
      sets: 16,
      cores: Cores,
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
      addr_width: 16,
      txn_id_width: 2
  };

  `KLS_SLICE_TYPES(Cfg)

  // Follow one line, present in the slice, with one request at a time
  // A request makes its lookup pass, and one that snoops or pulls waits for its acks or data
  // and then makes its completion pass.
  logic                waiting_q;
  kls_pkg::req_op_e    op_q;
  core_t               core_q;
  logic                snooped_q;
  kls_pkg::snp_op_e    snoop_op_q;
  core_vec_t           targets_q;
  tag_entry_t          entry_q;
  core_vec_t           pool_q;
  core_vec_t           holders_q;
  core_vec_t           unique_q;

  kls_pkg::pass_e      pass;
  kls_pkg::req_op_e    op;
  core_t               core;
  logic                data_rsp;
  kls_pkg::core_data_e data_type;
  logic                data_from_buffer;
  logic                comp_rsp;
  kls_pkg::core_rsp_e  comp_type;
  logic                compack;
  logic                entry_write;
  tag_entry_t          entry_next;
  logic                write_data;
  logic                pool_write;
  core_vec_t           pool_write_vector;
  logic                pool_free;
  logic                pull;
  logic                snoop;
  kls_pkg::snp_op_e    snoop_op;
  core_vec_t           snoop_targets;
  logic                drop;
  logic                io_stash;
  logic                io_send;
  logic                io_redo;
  logic                alloc;
  core_vec_t           victim_targets;
  logic                victim_held;
  logic                victim_wb;
  logic                passing;

  assign pass = waiting_q ? kls_pkg::PassComplete : kls_pkg::PassLookup;
  assign op = waiting_q ? op_q : op_i;
  assign core = waiting_q ? core_q : core_i;
  assign passing = !waiting_q || ack_i;

  kls_dir_decide #(
      .Cfg    (Cfg),
      .entry_t(tag_entry_t)
  ) u_decide (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .valid_i            (1'b1),
      .init_done_i        (1'b1),
      .pass_i             (pass),
      .op_i               (op),
      .core_i             (core),
      .hit_i              (1'b1),
      .entry_i            (entry_q),
      .ack_data_i         (waiting_q && snooped_q && ack_data_i),
      .lines_i            ('0),
      .victim_select_i    ('0),
      .pool_vector_i      (pool_q),
      .pool_good_i        (1'b1),
      .pool_draw_i        (pool_draw_i),
      .pool_take_index_i  (pool_take_index_i),
      .data_rsp_o         (data_rsp),
      .data_type_o        (data_type),
      .data_from_buffer_o (data_from_buffer),
      .comp_rsp_o         (comp_rsp),
      .comp_type_o        (comp_type),
      .compack_o          (compack),
      .entry_write_o      (entry_write),
      .entry_o            (entry_next),
      .write_data_o       (write_data),
      .pool_write_o       (pool_write),
      .pool_write_vector_o(pool_write_vector),
      .pool_free_o        (pool_free),
      .pull_o             (pull),
      .snoop_o            (snoop),
      .snoop_op_o         (snoop_op),
      .snoop_targets_o    (snoop_targets),
      .stash_place_i      (1'b0),
      .stash_alloc_i      (1'b0),
      .hint_i             (1'b0),
      .drop_o             (drop),
      .io_stash_o         (io_stash),
      .io_send_o          (io_send),
      .io_redo_o          (io_redo),
      .alloc_o            (alloc),
      .victim_targets_o   (victim_targets),
      .victim_held_o      (victim_held),
      .victim_wb_o        (victim_wb)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Let each core ask only what its own copy allows
  // A core asks for a line it does not hold, upgrades a shared copy, evicts a copy it holds and
  // writes back a unique copy. It may also drop a shared copy without a message.
  core_vec_t requester;

  assign requester = core_vec_t'(1) << core_i;

  always_comb begin
    if (rst_ni && !waiting_q) begin
      assume (op_i == kls_pkg::ReqReadShared || op_i == kls_pkg::ReqReadUnique ||
              op_i == kls_pkg::ReqCleanUnique || op_i == kls_pkg::ReqEvict ||
              op_i == kls_pkg::ReqWriteBack);
      if (op_i == kls_pkg::ReqReadShared || op_i == kls_pkg::ReqReadUnique) begin
        assume ((holders_q & requester) == '0);
      end
      if (op_i == kls_pkg::ReqCleanUnique) begin
        assume ((holders_q & requester) != '0 && (unique_q & requester) == '0);
      end
      if (op_i == kls_pkg::ReqEvict) begin
        assume ((holders_q & requester) != '0 && (unique_q & requester) == '0);
      end
      if (op_i == kls_pkg::ReqWriteBack) begin
        assume ((unique_q & requester) != '0);
      end
    end
    if (rst_ni) begin
      assume ((drop_i & unique_q) == '0);
    end
  end

  // Model the private copies, the entry and the pool vector
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      op_q <= kls_pkg::ReqReadShared;
      core_q <= '0;
      snooped_q <= 1'b0;
      snoop_op_q <= kls_pkg::SnpInvalidate;
      targets_q <= '0;
      entry_q <= '0;
      entry_q.valid <= 1'b1;
      entry_q.dir_mode <= kls_pkg::DirNone;
      pool_q <= '0;
      holders_q <= '0;
      unique_q <= '0;
    end else begin
      core_vec_t holders;
      core_vec_t exclusive;
      core_vec_t self;
      holders = holders_q & ~drop_i;
      exclusive = unique_q;
      self = core_vec_t'(1) << core;

      // Take the acks of the snooped cores
      if (waiting_q && ack_i && snooped_q) begin
        if (snoop_op_q == kls_pkg::SnpInvalidate) begin
          holders &= ~targets_q;
        end
        exclusive &= ~targets_q;
      end

      // Send Evict and WriteBack, which end the sender's copy
      if (!waiting_q && (op_i == kls_pkg::ReqEvict || op_i == kls_pkg::ReqWriteBack)) begin
        holders &= ~requester;
        exclusive &= ~requester;
      end

      // Apply the decision of a pass
      if (passing) begin
        if (data_rsp) begin
          holders |= self;
          if (data_type == kls_pkg::DataShared) begin
            exclusive &= ~self;
          end else begin
            exclusive |= self;
          end
        end
        if (comp_rsp && comp_type == kls_pkg::RspComp) begin
          holders |= self;
          exclusive |= self;
        end
        if (entry_write) begin
          entry_q <= entry_next;
        end
        if (pool_write) begin
          pool_q <= pool_write_vector;
        end
        if (!waiting_q && (snoop || pull)) begin
          waiting_q <= 1'b1;
          op_q <= op_i;
          core_q <= core_i;
          snooped_q <= snoop;
          snoop_op_q <= snoop_op;
          targets_q <= snoop_targets;
        end else begin
          waiting_q <= 1'b0;
        end
      end
      holders_q <= holders;
      unique_q  <= exclusive & holders;
    end
  end

  // Work out the cores that the entry names
  core_vec_t named;

  always_comb begin
    named = '0;
    case (entry_q.dir_mode)
      kls_pkg::DirOwner: named[core_t'(entry_q.dir)] = 1'b1;
      kls_pkg::DirCluster: begin
        for (int unsigned index = 0; index < Cores; index++) begin
          named[index] = entry_q.dir[index/2];
        end
      end
      kls_pkg::DirPool: named = pool_q;
      default: named = '0;
    endcase
  end

  // Check that the entry names every holder, so an owner pointer names the only one, and that a
  // unique copy has an owner pointer
  always_comb begin
    if (rst_ni) begin
      assert ((holders_q & ~named) == '0);
      if (unique_q != '0) begin
        assert (entry_q.dir_mode == kls_pkg::DirOwner && unique_q == named);
      end
      if (!waiting_q) begin
        assert (!alloc && !drop);
      end
    end
  end

endmodule
