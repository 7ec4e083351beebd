// Inline directory decision
`include "kls_types.svh"

module kls_dir_decide #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type entry_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass in S3 and the end of the initialization sweep
    input logic valid_i,
    input logic init_done_i,

    input kls_pkg::pass_e                                  pass_i,
    input kls_pkg::req_op_e                                op_i,
    input logic             [kls_pkg::core_width(Cfg)-1:0] core_i,
    input logic                                            hit_i,
    input entry_t                                          entry_i,
    input logic                                            ack_data_i,
    input entry_t           [                Cfg.ways-1:0] lines_i,
    input logic             [                Cfg.ways-1:0] victim_select_i,

    // Sharer pool vector of the entry, every core when uncorrectable
    input logic [                     Cfg.cores-1:0] pool_vector_i,
    input logic                                      pool_good_i,
    input logic                                      pool_draw_i,
    input logic [kls_pkg::pool_index_width(Cfg)-1:0] pool_take_index_i,

    // Responses
    output logic                data_rsp_o,
    output kls_pkg::core_data_e data_type_o,
    output logic                data_from_buffer_o,
    output logic                comp_rsp_o,
    output kls_pkg::core_rsp_e  comp_type_o,
    output logic                compack_o,

    // Entry update of the hit way
    output logic   entry_write_o,
    output entry_t entry_o,
    output logic   write_data_o,

    // Pool entry of the hit way
    output logic                 pool_write_o,
    output logic [Cfg.cores-1:0] pool_write_vector_o,
    output logic                 pool_free_o,

    // Pull of WriteBack data after the lookup
    output logic pull_o,

    // Snoop of the requested line
    output logic                             snoop_o,
    output kls_pkg::snp_op_e                 snoop_op_o,
    output logic             [Cfg.cores-1:0] snoop_targets_o,

    // Stash decision of an I/O write, made in the target partition
    input logic stash_place_i,
    input logic stash_alloc_i,
    input logic hint_i,

    // I/O requests: drop the line, stash it, send it to the I/O channel, look up again
    output logic drop_o,
    output logic io_stash_o,
    output logic io_send_o,
    output logic io_redo_o,

    // Allocation on a read miss
    output logic                 alloc_o,
    output logic [Cfg.cores-1:0] victim_targets_o,
    output logic                 victim_held_o,
    output logic                 victim_wb_o
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Ways = Cfg.ways;
  localparam int unsigned Cores = Cfg.cores;
  localparam int unsigned ClusterCores = Cfg.cluster_cores;
  localparam int unsigned ClusterShift = $clog2(ClusterCores);

  // Cores that an entry may place in private caches
  function automatic core_vec_t holders(logic valid, kls_pkg::dir_mode_e mode, dir_payload_t dir);
    core_vec_t cores;
    cores = '0;
    if (valid) begin
      case (mode)
        kls_pkg::DirOwner: cores[core_t'(dir)] = 1'b1;
        kls_pkg::DirCluster: begin
          for (int unsigned core = 0; core < Cores; core++) begin
            cores[core] = dir[core>>ClusterShift];
          end
        end
        kls_pkg::DirPool: cores = '1;
        default: cores = '0;
      endcase
    end
    return cores;
  endfunction

  // Clusters of a core vector
  function automatic cluster_vec_t clusters_of(core_vec_t cores);
    cluster_vec_t clusters;
    clusters = '0;
    for (int unsigned core = 0; core < Cores; core++) begin
      clusters[core>>ClusterShift] |= cores[core];
    end
    return clusters;
  endfunction

  logic       io_op;
  core_vec_t  line_holders;
  core_vec_t  requester;
  core_vec_t  others;
  logic       owned_by_requester;
  logic       entry_pool;
  logic       pool_named;
  logic       pool_last;
  tag_entry_t entry;
  tag_entry_t updated;

  assign entry = tag_entry_t'(entry_i);
  assign entry_pool = entry.valid && entry.dir_mode == kls_pkg::DirPool;
  assign line_holders = entry_pool ? pool_vector_i : holders(
      entry.valid, entry.dir_mode, entry.dir
  );
  // An I/O request holds no private copy, so it is never its own snoop target
  assign io_op = op_i == kls_pkg::ReqIoWrite || op_i == kls_pkg::ReqIoRead;
  assign requester = io_op ? '0 : core_vec_t'(1) << core_i;
  assign others = line_holders & ~requester;
  assign owned_by_requester = entry.valid && entry.dir_mode == kls_pkg::DirOwner &&
      core_t'(entry.dir) == core_i;

  // Requester's bit in a good pool vector, and whether it is the last
  assign pool_named = pool_good_i && (pool_vector_i & requester) != '0;
  assign pool_last = others == '0;

  // Decide the responses and the new directory state
  always_comb begin
    data_rsp_o = 1'b0;
    data_type_o = kls_pkg::DataShared;
    data_from_buffer_o = 1'b0;
    comp_rsp_o = 1'b0;
    comp_type_o = kls_pkg::RspComp;
    compack_o = 1'b0;
    entry_write_o = 1'b0;
    updated = entry;
    write_data_o = 1'b0;
    pull_o = 1'b0;
    snoop_o = 1'b0;
    snoop_op_o = kls_pkg::SnpInvalidate;
    snoop_targets_o = '0;
    alloc_o = 1'b0;
    pool_write_o = 1'b0;
    pool_write_vector_o = line_holders | requester;
    pool_free_o = 1'b0;
    drop_o = 1'b0;
    io_stash_o = 1'b0;
    io_send_o = 1'b0;
    io_redo_o = 1'b0;

    if (op_i == kls_pkg::ReqIoWrite) begin
      if (pass_i == kls_pkg::PassComplete && hint_i) begin
        // Tell the target core that its stashed line is in place
        snoop_o = 1'b1;
        snoop_op_o = kls_pkg::SnpStashHint;
        snoop_targets_o = core_vec_t'(1) << core_i;
      end else if (hit_i && stash_place_i &&
                   (pass_i == kls_pkg::PassComplete || line_holders == '0)) begin
        // Update in place once no private copy is left
        entry_write_o = 1'b1;
        write_data_o = 1'b1;
        io_stash_o = 1'b1;
        pool_free_o = entry_pool;
        updated.valid = 1'b1;
        updated.dirty = 1'b1;
        updated.stash = 1'b1;
        updated.dir_mode = kls_pkg::DirNone;
        updated.dir = '0;
      end else if (hit_i && (pass_i == kls_pkg::PassComplete || line_holders == '0)) begin
        // Drop the slice copy once no private copy is left, then look up again
        // Keep the tag, so the commit record names the dropped line
        entry_write_o = 1'b1;
        updated.valid = 1'b0;
        updated.dirty = 1'b0;
        updated.stash = 1'b0;
        updated.poison = '0;
        updated.dir_mode = kls_pkg::DirNone;
        updated.dir = '0;
        drop_o = 1'b1;
        io_redo_o = 1'b1;
        pool_free_o = entry_pool;
      end else if (hit_i) begin
        snoop_o = 1'b1;
        snoop_op_o = kls_pkg::SnpInvalidate;
        snoop_targets_o = line_holders;
      end else begin
        alloc_o = stash_alloc_i;
      end
    end else if (op_i == kls_pkg::ReqIoRead) begin
      // Keep the owner's dirty data in the slice, and leave the directory as it is
      if (pass_i == kls_pkg::PassComplete) begin
        io_send_o = 1'b1;
        data_from_buffer_o = ack_data_i;
        entry_write_o = ack_data_i;
        write_data_o = ack_data_i;
        updated.dirty = entry.dirty || ack_data_i;
      end else if (hit_i && entry.dir_mode == kls_pkg::DirOwner) begin
        snoop_o = 1'b1;
        snoop_op_o = kls_pkg::SnpShared;
        snoop_targets_o = line_holders;
      end else if (hit_i) begin
        io_send_o = 1'b1;
      end
    end else if (pass_i == kls_pkg::PassComplete && op_i == kls_pkg::ReqWriteBack) begin
      // Write the pulled data if the sender still owns the line
      comp_rsp_o  = 1'b1;
      comp_type_o = kls_pkg::RspWbComp;
      if (hit_i && owned_by_requester) begin
        entry_write_o = 1'b1;
        write_data_o = 1'b1;
        updated.dirty = 1'b1;
        updated.dir_mode = kls_pkg::DirNone;
        updated.dir = '0;
      end else if (hit_i && entry_pool && pool_named) begin
        // Drop the sender from the pool vector as an Evict does
        entry_write_o = 1'b1;
        pool_write_vector_o = others;
        pool_write_o = !pool_last;
        pool_free_o = pool_last;
        if (pool_last) begin
          updated.dir_mode = kls_pkg::DirNone;
          updated.dir = '0;
        end
      end
    end else if (pass_i == kls_pkg::PassComplete && entry_pool && op_i != kls_pkg::ReqReadShared) begin
      // Finish an invalidation under a pool pointer
      // Acks from pool holders bring no data that the slice keeps, because a pool vector names no
      // owner.
      compack_o = 1'b1;
      entry_write_o = 1'b1;
      pool_free_o = 1'b1;
      updated.dir_mode = kls_pkg::DirOwner;
      updated.dir = dir_payload_t'(core_i);
      if (op_i == kls_pkg::ReqCleanUnique && pool_named) begin
        comp_rsp_o  = 1'b1;
        comp_type_o = kls_pkg::RspComp;
      end else begin
        data_rsp_o  = 1'b1;
        data_type_o = kls_pkg::DataUnique;
      end
    end else if (pass_i == kls_pkg::PassComplete) begin
      // Finish after the snoop acks
      data_rsp_o = 1'b1;
      compack_o = 1'b1;
      entry_write_o = 1'b1;
      data_from_buffer_o = ack_data_i;
      write_data_o = ack_data_i;
      if (ack_data_i) begin
        updated.dirty = 1'b1;
      end
      if (op_i == kls_pkg::ReqReadShared && pool_draw_i) begin
        data_type_o = kls_pkg::DataShared;
        updated.dir_mode = kls_pkg::DirPool;
        updated.dir = dir_payload_t'(pool_take_index_i);
        pool_write_o = 1'b1;
      end else if (op_i == kls_pkg::ReqReadShared) begin
        data_type_o = kls_pkg::DataShared;
        updated.dir_mode = kls_pkg::DirCluster;
        updated.dir = dir_payload_t'(clusters_of(line_holders | requester));
      end else begin
        data_type_o = kls_pkg::DataUnique;
        updated.dir_mode = kls_pkg::DirOwner;
        updated.dir = dir_payload_t'(core_i);
      end
    end else begin
      case (op_i)
        kls_pkg::ReqReadShared: begin
          if (!hit_i) begin
            alloc_o = 1'b1;
          end else if (entry.dir_mode == kls_pkg::DirOwner && !owned_by_requester) begin
            snoop_o = 1'b1;
            snoop_op_o = kls_pkg::SnpShared;
            snoop_targets_o = line_holders;
          end else begin
            data_rsp_o = 1'b1;
            compack_o = 1'b1;
            entry_write_o = 1'b1;
            case (entry.dir_mode)
              kls_pkg::DirNone: begin
                data_type_o = kls_pkg::DataExclusive;
                updated.dir_mode = kls_pkg::DirOwner;
                updated.dir = dir_payload_t'(core_i);
              end
              kls_pkg::DirOwner: data_type_o = kls_pkg::DataExclusive;
              kls_pkg::DirPool: begin
                data_type_o  = kls_pkg::DataShared;
                pool_write_o = pool_good_i;
              end
              default: begin
                data_type_o = kls_pkg::DataShared;
                updated.dir_mode = kls_pkg::DirCluster;
                updated.dir = dir_payload_t'(clusters_of(line_holders | requester));
              end
            endcase
          end
        end
        kls_pkg::ReqReadUnique, kls_pkg::ReqCleanUnique: begin
          if (!hit_i) begin
            alloc_o = 1'b1;
          end else if (op_i == kls_pkg::ReqCleanUnique && owned_by_requester) begin
            comp_rsp_o  = 1'b1;
            comp_type_o = kls_pkg::RspComp;
            compack_o   = 1'b1;
          end else if (others != '0) begin
            snoop_o = 1'b1;
            snoop_op_o = kls_pkg::SnpInvalidate;
            snoop_targets_o = others;
          end else if (entry_pool) begin
            compack_o = 1'b1;
            entry_write_o = 1'b1;
            pool_free_o = 1'b1;
            updated.dir_mode = kls_pkg::DirOwner;
            updated.dir = dir_payload_t'(core_i);
            if (op_i == kls_pkg::ReqCleanUnique && pool_named) begin
              comp_rsp_o  = 1'b1;
              comp_type_o = kls_pkg::RspComp;
            end else begin
              data_rsp_o  = 1'b1;
              data_type_o = kls_pkg::DataUnique;
            end
          end else begin
            data_rsp_o = 1'b1;
            data_type_o = kls_pkg::DataUnique;
            compack_o = 1'b1;
            entry_write_o = 1'b1;
            updated.dir_mode = kls_pkg::DirOwner;
            updated.dir = dir_payload_t'(core_i);
          end
        end
        // Pull only once the lookup holds the way, because a core that answered the pull can no
        // longer give the data to a snoop of an earlier request or of an eviction.
        kls_pkg::ReqWriteBack: pull_o = 1'b1;
        kls_pkg::ReqEvict: begin
          comp_rsp_o  = 1'b1;
          comp_type_o = kls_pkg::RspWbComp;
          if (hit_i && owned_by_requester) begin
            entry_write_o = 1'b1;
            updated.dir_mode = kls_pkg::DirNone;
            updated.dir = '0;
          end else if (hit_i && entry_pool && pool_named) begin
            entry_write_o = 1'b1;
            pool_write_vector_o = others;
            pool_write_o = !pool_last;
            pool_free_o = pool_last;
            if (pool_last) begin
              updated.dir_mode = kls_pkg::DirNone;
              updated.dir = '0;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // A core read clears the stash bit in its commit
  tag_entry_t updated_read;

  always_comb begin
    updated_read = updated;
    if (op_i == kls_pkg::ReqReadShared || op_i == kls_pkg::ReqReadUnique ||
        op_i == kls_pkg::ReqCleanUnique) begin
      updated_read.stash = 1'b0;
    end
  end

  assign entry_o = entry_t'(updated_read);

  // Back-invalidate and write back the victim
  // Every way is decoded before the victim is known, so the choice only selects the results.
  tag_entry_t [Ways-1:0] lines;
  core_vec_t  [Ways-1:0] way_targets;
  way_mask_t             way_held;
  way_mask_t             way_wb;

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      lines[way] = tag_entry_t'(lines_i[way]);
      way_targets[way] = holders(lines[way].valid, lines[way].dir_mode, lines[way].dir);
      way_held[way] = way_targets[way] != '0;
      way_wb[way] = lines[way].valid &&
          (lines[way].dirty || lines[way].dir_mode == kls_pkg::DirOwner);
    end
  end

  always_comb begin
    victim_targets_o = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      victim_targets_o |= way_targets[way] & {Cores{victim_select_i[way]}};
    end
  end

  assign victim_held_o = (way_held & victim_select_i) != '0;
  assign victim_wb_o   = (way_wb & victim_select_i) != '0;

  logic unused_fields;
  always_comb begin
    unused_fields = 1'b0;
    for (int unsigned way = 0; way < Ways; way++) begin
      unused_fields ^= ^{lines[way].stash, lines[way].poison, lines[way].part, lines[way].tag};
    end
  end

`ifndef SYNTHESIS
  // Check only settled passes
  // The tag rows are not reset, so their contents mean nothing before the sweep has written them.
  logic checked;
  logic line_pass;
  assign checked   = valid_i && init_done_i;
  assign line_pass = checked && (pass_i == kls_pkg::PassLookup || pass_i == kls_pkg::PassComplete);

  assert property (@(posedge clk_i) disable iff (!rst_ni) checked |-> $onehot0(victim_select_i))
  else $error("kls_dir_decide: victim ways %b", victim_select_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) line_pass && hit_i |-> entry.valid)
  else $error("kls_dir_decide: hit on an invalid entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) checked |-> !(data_rsp_o && comp_rsp_o))
  else $error("kls_dir_decide: data and dataless response in one pass");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checked |-> !(snoop_o && (data_rsp_o || comp_rsp_o)))
  else $error("kls_dir_decide: snoop and response in one pass");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checked && snoop_o && entry.valid |-> snoop_targets_o != '0)
  else $error("kls_dir_decide: snoop of a valid line without a target");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checked && snoop_o && snoop_op_o != kls_pkg::SnpStashHint |->
      (snoop_targets_o & requester) == '0)
  else $error("kls_dir_decide: requester snooped for its own request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) checked |-> !(pool_write_o && pool_free_o))
  else $error("kls_dir_decide: pool entry written and freed together");

  assert property (@(posedge clk_i) disable iff (!rst_ni) checked && alloc_o |-> !hit_i)
  else $error("kls_dir_decide: allocation on a hit");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checked && (drop_o || io_stash_o || io_redo_o) |-> op_i == kls_pkg::ReqIoWrite)
  else $error("kls_dir_decide: stash outcome of a request other than an I/O write");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checked && io_send_o |-> op_i == kls_pkg::ReqIoRead)
  else $error("kls_dir_decide: I/O line sent for a request other than an I/O read");
`endif

endmodule
