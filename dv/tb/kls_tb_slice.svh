// Flat signals of one slice
`ifndef KLS_TB_SLICE_SVH
`define KLS_TB_SLICE_SVH

// Name the fields of one slice's channels. Cocotb and the bus drivers bind to
// flat signals only, so every packed payload is split here into plain wires.
`define KLS_TB_SLICE(S) \
  logic                  s``S``_core_req_valid; \
  logic [TxnWidth-1:0]   s``S``_core_req_txn_id; \
  logic [PartWidth-1:0]  s``S``_core_req_part; \
  logic [CoreWidth-1:0]  s``S``_core_req_core; \
  logic [AddrWidth-1:0]  s``S``_core_req_addr; \
  logic [2:0]            s``S``_core_req_opcode; \
  logic [Partitions-1:0] s``S``_core_req_ready; \
  assign core_req_valid[S]        = s``S``_core_req_valid; \
  assign core_req[S].txn_id       = s``S``_core_req_txn_id; \
  assign core_req[S].part         = s``S``_core_req_part; \
  assign core_req[S].core         = s``S``_core_req_core; \
  assign core_req[S].addr         = s``S``_core_req_addr; \
  assign core_req[S].opcode       = kls_pkg::core_op_e'(s``S``_core_req_opcode); \
  assign s``S``_core_req_ready    = core_req_ready[S]; \
  \
  logic                    s``S``_core_wdata_valid; \
  logic [Beats-1:0]        s``S``_core_wdata_poison; \
  logic [LineWidth-1:0]    s``S``_core_wdata_data; \
  logic [TrackerWidth-1:0] s``S``_core_wdata_tracker; \
  logic                    s``S``_core_wdata_ready; \
  assign core_wdata_valid[S]      = s``S``_core_wdata_valid; \
  assign core_wdata[S].poison     = s``S``_core_wdata_poison; \
  assign core_wdata[S].data       = s``S``_core_wdata_data; \
  assign core_wdata[S].tracker    = s``S``_core_wdata_tracker; \
  assign s``S``_core_wdata_ready  = core_wdata_ready[S]; \
  \
  logic                    s``S``_core_rsp_valid; \
  logic [TrackerWidth-1:0] s``S``_core_rsp_tracker; \
  logic [TxnWidth-1:0]     s``S``_core_rsp_txn_id; \
  logic [CoreWidth-1:0]    s``S``_core_rsp_core; \
  logic [1:0]              s``S``_core_rsp_rsp; \
  logic                    s``S``_core_rsp_ready; \
  assign s``S``_core_rsp_valid    = core_rsp_valid[S]; \
  assign s``S``_core_rsp_tracker  = core_rsp[S].tracker; \
  assign s``S``_core_rsp_txn_id   = core_rsp[S].txn_id; \
  assign s``S``_core_rsp_core     = core_rsp[S].core; \
  assign s``S``_core_rsp_rsp      = core_rsp[S].rsp; \
  assign core_rsp_ready[S]        = s``S``_core_rsp_ready; \
  \
  logic                    s``S``_core_data_valid; \
  logic [Beats-1:0]        s``S``_core_data_poison; \
  logic [LineWidth-1:0]    s``S``_core_data_data; \
  logic [TrackerWidth-1:0] s``S``_core_data_tracker; \
  logic [TxnWidth-1:0]     s``S``_core_data_txn_id; \
  logic [CoreWidth-1:0]    s``S``_core_data_core; \
  logic                    s``S``_core_data_no_alloc; \
  logic [1:0]              s``S``_core_data_resp; \
  logic                    s``S``_core_data_ready; \
  assign s``S``_core_data_valid    = core_data_valid[S]; \
  assign s``S``_core_data_poison   = core_data[S].poison; \
  assign s``S``_core_data_data     = core_data[S].data; \
  assign s``S``_core_data_tracker  = core_data[S].tracker; \
  assign s``S``_core_data_txn_id   = core_data[S].txn_id; \
  assign s``S``_core_data_core     = core_data[S].core; \
  assign s``S``_core_data_no_alloc = core_data[S].no_alloc; \
  assign s``S``_core_data_resp     = core_data[S].resp; \
  assign core_data_ready[S]        = s``S``_core_data_ready; \
  \
  logic                    s``S``_snp_valid; \
  logic [TrackerWidth-1:0] s``S``_snp_snoop_id; \
  logic [Cores-1:0]        s``S``_snp_targets; \
  logic [AddrWidth-1:0]    s``S``_snp_addr; \
  logic [1:0]              s``S``_snp_opcode; \
  logic                    s``S``_snp_ready; \
  assign s``S``_snp_valid    = snp_valid[S]; \
  assign s``S``_snp_snoop_id = snp[S].snoop_id; \
  assign s``S``_snp_targets  = snp[S].targets; \
  assign s``S``_snp_addr     = snp[S].addr; \
  assign s``S``_snp_opcode   = snp[S].opcode; \
  assign snp_ready[S]        = s``S``_snp_ready; \
  \
  logic                    s``S``_snp_ack_valid; \
  logic [Beats-1:0]        s``S``_snp_ack_poison; \
  logic [LineWidth-1:0]    s``S``_snp_ack_data; \
  logic [TrackerWidth-1:0] s``S``_snp_ack_id; \
  logic [CoreWidth-1:0]    s``S``_snp_ack_core; \
  logic [1:0]              s``S``_snp_ack_ack; \
  assign snp_ack_valid[S]   = s``S``_snp_ack_valid; \
  assign snp_ack[S].poison  = s``S``_snp_ack_poison; \
  assign snp_ack[S].data    = s``S``_snp_ack_data; \
  assign snp_ack[S].id      = s``S``_snp_ack_id; \
  assign snp_ack[S].core    = s``S``_snp_ack_core; \
  assign snp_ack[S].ack     = kls_pkg::ack_e'(s``S``_snp_ack_ack); \
  \
  logic                  s``S``_io_req_valid; \
  logic [TxnWidth-1:0]   s``S``_io_req_txn_id; \
  logic [CoreWidth-1:0]  s``S``_io_req_target_core; \
  logic                  s``S``_io_req_target_core_valid; \
  logic [PartWidth-1:0]  s``S``_io_req_target_part; \
  logic [PartWidth-1:0]  s``S``_io_req_source_part; \
  logic [AddrWidth-1:0]  s``S``_io_req_addr; \
  logic [1:0]            s``S``_io_req_opcode; \
  logic [Partitions-1:0] s``S``_io_req_ready; \
  assign io_req_valid[S]             = s``S``_io_req_valid; \
  assign io_req[S].txn_id            = s``S``_io_req_txn_id; \
  assign io_req[S].target_core       = s``S``_io_req_target_core; \
  assign io_req[S].target_core_valid = s``S``_io_req_target_core_valid; \
  assign io_req[S].target_part       = s``S``_io_req_target_part; \
  assign io_req[S].source_part       = s``S``_io_req_source_part; \
  assign io_req[S].addr              = s``S``_io_req_addr; \
  assign io_req[S].opcode            = kls_pkg::io_op_e'(s``S``_io_req_opcode); \
  assign s``S``_io_req_ready         = io_req_ready[S]; \
  \
  logic                    s``S``_io_wdata_valid; \
  logic                    s``S``_io_wdata_last; \
  logic                    s``S``_io_wdata_poison; \
  logic [BeatWidth-1:0]    s``S``_io_wdata_data; \
  logic [1:0]              s``S``_io_wdata_beat; \
  logic [TrackerWidth-1:0] s``S``_io_wdata_tracker; \
  logic                    s``S``_io_wdata_ready; \
  assign io_wdata_valid[S]      = s``S``_io_wdata_valid; \
  assign io_wdata[S].last       = s``S``_io_wdata_last; \
  assign io_wdata[S].poison     = s``S``_io_wdata_poison; \
  assign io_wdata[S].data       = s``S``_io_wdata_data; \
  assign io_wdata[S].beat       = s``S``_io_wdata_beat; \
  assign io_wdata[S].tracker    = s``S``_io_wdata_tracker; \
  assign s``S``_io_wdata_ready  = io_wdata_ready[S]; \
  \
  logic                    s``S``_io_rsp_valid; \
  logic                    s``S``_io_rsp_last; \
  logic                    s``S``_io_rsp_poison; \
  logic [BeatWidth-1:0]    s``S``_io_rsp_data; \
  logic [1:0]              s``S``_io_rsp_beat; \
  logic [TrackerWidth-1:0] s``S``_io_rsp_tracker; \
  logic [TxnWidth-1:0]     s``S``_io_rsp_txn_id; \
  logic [1:0]              s``S``_io_rsp_rsp; \
  logic                    s``S``_io_rsp_ready; \
  assign s``S``_io_rsp_valid   = io_rsp_valid[S]; \
  assign s``S``_io_rsp_last    = io_rsp[S].last; \
  assign s``S``_io_rsp_poison  = io_rsp[S].poison; \
  assign s``S``_io_rsp_data    = io_rsp[S].data; \
  assign s``S``_io_rsp_beat    = io_rsp[S].beat; \
  assign s``S``_io_rsp_tracker = io_rsp[S].tracker; \
  assign s``S``_io_rsp_txn_id  = io_rsp[S].txn_id; \
  assign s``S``_io_rsp_rsp     = io_rsp[S].rsp; \
  assign io_rsp_ready[S]       = s``S``_io_rsp_ready; \
  \
  logic                   s``S``_axi_awvalid; \
  logic [AxiIdWidth-1:0]  s``S``_axi_awid; \
  logic [AddrWidth-1:0]   s``S``_axi_awaddr; \
  logic [7:0]             s``S``_axi_awlen; \
  logic [2:0]             s``S``_axi_awsize; \
  logic [1:0]             s``S``_axi_awburst; \
  logic                   s``S``_axi_awready; \
  assign s``S``_axi_awvalid = axi_aw_valid[S]; \
  assign s``S``_axi_awid    = axi_aw[S].id; \
  assign s``S``_axi_awaddr  = axi_aw[S].addr; \
  assign s``S``_axi_awlen   = axi_aw[S].len; \
  assign s``S``_axi_awsize  = axi_aw[S].size; \
  assign s``S``_axi_awburst = axi_aw[S].burst; \
  assign axi_aw_ready[S]    = s``S``_axi_awready; \
  \
  logic                   s``S``_axi_wvalid; \
  logic [BeatWidth-1:0]   s``S``_axi_wdata; \
  logic [BeatWidth/8-1:0] s``S``_axi_wstrb; \
  logic                   s``S``_axi_wlast; \
  logic                   s``S``_axi_wuser; \
  logic                   s``S``_axi_wready; \
  assign s``S``_axi_wvalid = axi_w_valid[S]; \
  assign s``S``_axi_wdata  = axi_w[S].data; \
  assign s``S``_axi_wstrb  = axi_w[S].strb; \
  assign s``S``_axi_wlast  = axi_w[S].last; \
  assign s``S``_axi_wuser  = axi_w[S].user; \
  assign axi_w_ready[S]    = s``S``_axi_wready; \
  \
  logic                  s``S``_axi_bvalid; \
  logic [AxiIdWidth-1:0] s``S``_axi_bid; \
  logic [1:0]            s``S``_axi_bresp; \
  logic                  s``S``_axi_bready; \
  assign axi_b_valid[S]    = s``S``_axi_bvalid; \
  assign axi_b[S].id       = s``S``_axi_bid; \
  assign axi_b[S].resp     = s``S``_axi_bresp; \
  assign s``S``_axi_bready = axi_b_ready[S]; \
  \
  logic                  s``S``_axi_arvalid; \
  logic [AxiIdWidth-1:0] s``S``_axi_arid; \
  logic [AddrWidth-1:0]  s``S``_axi_araddr; \
  logic [7:0]            s``S``_axi_arlen; \
  logic [2:0]            s``S``_axi_arsize; \
  logic [1:0]            s``S``_axi_arburst; \
  logic                  s``S``_axi_arready; \
  assign s``S``_axi_arvalid = axi_ar_valid[S]; \
  assign s``S``_axi_arid    = axi_ar[S].id; \
  assign s``S``_axi_araddr  = axi_ar[S].addr; \
  assign s``S``_axi_arlen   = axi_ar[S].len; \
  assign s``S``_axi_arsize  = axi_ar[S].size; \
  assign s``S``_axi_arburst = axi_ar[S].burst; \
  assign axi_ar_ready[S]    = s``S``_axi_arready; \
  \
  logic                  s``S``_axi_rvalid; \
  logic [AxiIdWidth-1:0] s``S``_axi_rid; \
  logic [BeatWidth-1:0]  s``S``_axi_rdata; \
  logic [1:0]            s``S``_axi_rresp; \
  logic                  s``S``_axi_rlast; \
  logic                  s``S``_axi_rready; \
  assign axi_r_valid[S]    = s``S``_axi_rvalid; \
  assign axi_r[S].id       = s``S``_axi_rid; \
  assign axi_r[S].data     = s``S``_axi_rdata; \
  assign axi_r[S].resp     = s``S``_axi_rresp; \
  assign axi_r[S].last     = s``S``_axi_rlast; \
  assign s``S``_axi_rready = axi_r_ready[S]; \
  \
  logic                    s``S``_event_valid; \
  logic [4:0]              s``S``_event_err; \
  logic [SetWidth-1:0]     s``S``_event_err_set; \
  logic [WayWidth-1:0]     s``S``_event_err_way; \
  logic [2:0]              s``S``_event_kind; \
  logic                    s``S``_event_hit; \
  logic                    s``S``_event_alloc; \
  logic [3:0]              s``S``_event_opcode; \
  logic [PartWidth-1:0]    s``S``_event_req_part; \
  logic [TrackerWidth-1:0] s``S``_event_tracker; \
  logic [SetWidth-1:0]     s``S``_event_set; \
  logic [WayWidth-1:0]     s``S``_event_way; \
  logic                    s``S``_event_line_valid; \
  logic [LineAddrWidth-1:0] s``S``_event_line_addr; \
  logic [PartWidth-1:0]    s``S``_event_line_part; \
  logic                    s``S``_event_line_dirty; \
  logic                    s``S``_event_line_stash; \
  logic [1:0]              s``S``_event_dir_mode; \
  logic [DirWidth-1:0]     s``S``_event_dir; \
  assign s``S``_event_valid      = event_valid[S]; \
  assign s``S``_event_err        = event_data[S].err; \
  assign s``S``_event_err_set    = event_data[S].err_set; \
  assign s``S``_event_err_way    = event_data[S].err_way; \
  assign s``S``_event_kind       = event_data[S].kind; \
  assign s``S``_event_hit        = event_data[S].hit; \
  assign s``S``_event_alloc      = event_data[S].alloc; \
  assign s``S``_event_opcode     = event_data[S].opcode; \
  assign s``S``_event_req_part   = event_data[S].req_part; \
  assign s``S``_event_tracker    = event_data[S].tracker; \
  assign s``S``_event_set        = event_data[S].set; \
  assign s``S``_event_way        = event_data[S].way; \
  assign s``S``_event_line_valid = event_data[S].line_valid; \
  assign s``S``_event_line_addr  = event_data[S].line_addr; \
  assign s``S``_event_line_part  = event_data[S].line_part; \
  assign s``S``_event_line_dirty = event_data[S].line_dirty; \
  assign s``S``_event_line_stash = event_data[S].line_stash; \
  assign s``S``_event_dir_mode   = event_data[S].dir_mode; \
  assign s``S``_event_dir        = event_data[S].dir;

`endif
