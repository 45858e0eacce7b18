// Marias-QAE engine: command unit, AXI engines and the join and sort data paths
`include "qae_assert.svh"

module qae_top
  import qae_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // AXI4-Lite slave
  input  logic [AxilAddrW-1:0] s_axil_awaddr_i,
  input  logic                 s_axil_awvalid_i,
  output logic                 s_axil_awready_o,
  input  logic [AxilDataW-1:0] s_axil_wdata_i,
  input  logic [3:0]           s_axil_wstrb_i,
  input  logic                 s_axil_wvalid_i,
  output logic                 s_axil_wready_o,
  output logic [1:0]           s_axil_bresp_o,
  output logic                 s_axil_bvalid_o,
  input  logic                 s_axil_bready_i,
  input  logic [AxilAddrW-1:0] s_axil_araddr_i,
  input  logic                 s_axil_arvalid_i,
  output logic                 s_axil_arready_o,
  output logic [AxilDataW-1:0] s_axil_rdata_o,
  output logic [1:0]           s_axil_rresp_o,
  output logic                 s_axil_rvalid_o,
  input  logic                 s_axil_rready_i,

  // AXI4 master
  output logic [AxiIdW-1:0]    m_axi_awid_o,
  output logic [AxiAddrW-1:0]  m_axi_awaddr_o,
  output logic [7:0]           m_axi_awlen_o,
  output logic [2:0]           m_axi_awsize_o,
  output logic [1:0]           m_axi_awburst_o,
  output logic [3:0]           m_axi_awcache_o,
  output logic [2:0]           m_axi_awprot_o,
  output logic                 m_axi_awvalid_o,
  input  logic                 m_axi_awready_i,
  output logic [AxiDataW-1:0]  m_axi_wdata_o,
  output logic [AxiStrbW-1:0]  m_axi_wstrb_o,
  output logic                 m_axi_wlast_o,
  output logic                 m_axi_wvalid_o,
  input  logic                 m_axi_wready_i,
  input  logic [AxiIdW-1:0]    m_axi_bid_i,
  input  logic [1:0]           m_axi_bresp_i,
  input  logic                 m_axi_bvalid_i,
  output logic                 m_axi_bready_o,
  output logic [AxiIdW-1:0]    m_axi_arid_o,
  output logic [AxiAddrW-1:0]  m_axi_araddr_o,
  output logic [7:0]           m_axi_arlen_o,
  output logic [2:0]           m_axi_arsize_o,
  output logic [1:0]           m_axi_arburst_o,
  output logic [3:0]           m_axi_arcache_o,
  output logic [2:0]           m_axi_arprot_o,
  output logic                 m_axi_arvalid_o,
  input  logic                 m_axi_arready_i,
  input  logic [AxiIdW-1:0]    m_axi_rid_i,
  input  logic [AxiDataW-1:0]  m_axi_rdata_i,
  input  logic [1:0]           m_axi_rresp_i,
  input  logic                 m_axi_rlast_i,
  input  logic                 m_axi_rvalid_i,
  output logic                 m_axi_rready_o,

  output logic                 irq_o
);

  logic rst_n;

  // AXI client ports
  logic     [NumRdClients-1:0] rd_req_valid;
  logic     [NumRdClients-1:0] rd_req_ready;
  rd_req_t  [NumRdClients-1:0] rd_req;
  logic     [NumRdClients-1:0] rd_data_valid;
  logic     [NumRdClients-1:0] rd_data_ready;
  rd_data_t [NumRdClients-1:0] rd_data;
  logic     [NumRdClients-1:0] rd_idle;
  logic     [NumWrClients-1:0] wr_req_valid;
  logic     [NumWrClients-1:0] wr_req_ready;
  wr_req_t  [NumWrClients-1:0] wr_req;
  logic     [NumWrClients-1:0] wr_data_valid;
  logic     [NumWrClients-1:0] wr_data_ready;
  wr_data_t [NumWrClients-1:0] wr_data;
  logic     [NumWrClients-1:0] wr_idle;
  logic                        rd_err_valid;
  logic     [RdClientW-1:0]    rd_err_client;
  axi_err_t                    rd_err;
  logic                        wr_err_valid;
  logic     [WrClientW-1:0]    wr_err_client;
  axi_err_t                    wr_err;
  logic                        axi_abort;
  logic                        cnt_clear;
  logic     [63:0]             bytes_rd;
  logic     [63:0]             bytes_wr;
  logic     [63:0]             bytes_out;

  // Data path control
  logic         flush;
  logic         pd_start;
  scan_cfg_t    pd_cfg;
  logic         pd_done;
  logic         pd_err;
  logic [63:0]  pd_err_detail;
  logic [2:0]   pd_rows;
  filter_cfg_t  filter_cfg;
  keynorm_cfg_t kn_cfg;
  logic         bloom_clear;
  logic         bloom_ready;
  bloom_cfg_t   bloom_cfg;
  logic         hash_clear;
  logic         hash_ready;
  logic         hash_start;
  phase_e       hash_phase;
  hash_cfg_t    hash_cfg;
  logic         hash_done;
  logic         hash_full;
  row_id_t      hash_full_row;
  logic [31:0]  hash_build_rows;
  logic         hash_build_null;
  logic         out_start;
  out_cfg_t     out_cfg;
  logic         out_done;
  logic         out_err;
  logic [63:0]  out_rows;
  logic         sort_start;
  job_desc_t    sort_desc;
  logic         sort_done;
  logic         sort_job;

  // Grace join control
  logic                  part_cmd_valid;
  logic                  part_cmd_ready;
  part_cmd_t             part_cmd;
  logic                  part_done;
  err_code_e             part_status;
  logic [AxiAddrW-1:0]   part_alloc_end;
  logic                  dir_req;
  logic                  dir_level;
  logic                  dir_side;
  logic [PartDigitW-1:0] dir_part;
  logic                  dir_valid;
  spill_src_t            dir_src;
  logic                  reload_start;
  spill_src_t            reload_src;
  logic                  reload_done;
  logic                  reload_busy;
  logic                  reload_err;
  logic [1:0]            route_part_source;
  logic                  route_hash_reload;
  logic                  reload_add;
  logic                  reload_add_ready;
  logic                  reload_more;
  logic                  route_seek;
  logic                  chunk_bitmap;
  logic                  chunk_first;
  logic                  chunk_last;
  logic                  chunk_emit_match;
  logic                  chunk_emit_unmatched;
  row_id_t               chunk_segment_row;
  row_id_t               chunk_probe_rows;
  logic                  route_emit;
  logic                  route_side;
  logic                  route_skip;
  row_id_t               route_skip_row;
  logic                  null_seen;

  // Streams
  logic      row_valid;
  logic      row_ready;
  row_beat_t row;
  logic      kept_valid;
  logic      kept_ready;
  row_beat_t kept;
  logic      norm_valid;
  logic      norm_ready;
  key_beat_t norm;
  logic      key_valid;
  logic      key_ready;
  key_beat_t key;
  logic      hash_key_valid;
  logic      hash_key_ready;
  key_beat_t hash_key;
  logic      reload_valid;
  logic      reload_ready;
  key_beat_t reload;
  logic      part_in_valid;
  logic      part_in_ready;
  key_beat_t part_in;
  logic      emit_valid;
  logic      emit_ready;
  key_beat_t emit;
  logic      hash_res_valid;
  logic      hash_res_ready;
  res_beat_t hash_res;
  logic      chunk_res_valid;
  logic      chunk_res_ready;
  res_beat_t chunk_res;
  logic      res_valid;
  logic      res_ready;
  res_beat_t res;
  logic      bloom_in_ready;
  logic      sort_key_ready;
  logic       sorted_valid;
  logic       sorted_ready;
  sort_beat_t sorted;

  // Partition writer, sharing write client WrPart with the sort unit
  logic            part_wr_req_valid;
  logic            part_wr_req_ready;
  wr_req_t         part_wr_req;
  logic            part_wr_data_valid;
  logic            part_wr_data_ready;
  wr_data_t        part_wr_data;
  // Spill coding between qae_part and qae_spill
  logic            enc_valid;
  logic            enc_ready;
  spill_in_beat_t  enc;
  logic            enc_idle;
  logic            code_valid;
  logic            code_ready;
  spill_out_beat_t code;

  qae_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  qae_cmd u_cmd (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .s_axil_awaddr_i  (s_axil_awaddr_i),
    .s_axil_awvalid_i (s_axil_awvalid_i),
    .s_axil_awready_o (s_axil_awready_o),
    .s_axil_wdata_i   (s_axil_wdata_i),
    .s_axil_wstrb_i   (s_axil_wstrb_i),
    .s_axil_wvalid_i  (s_axil_wvalid_i),
    .s_axil_wready_o  (s_axil_wready_o),
    .s_axil_bresp_o   (s_axil_bresp_o),
    .s_axil_bvalid_o  (s_axil_bvalid_o),
    .s_axil_bready_i  (s_axil_bready_i),
    .s_axil_araddr_i  (s_axil_araddr_i),
    .s_axil_arvalid_i (s_axil_arvalid_i),
    .s_axil_arready_o (s_axil_arready_o),
    .s_axil_rdata_o   (s_axil_rdata_o),
    .s_axil_rresp_o   (s_axil_rresp_o),
    .s_axil_rvalid_o  (s_axil_rvalid_o),
    .s_axil_rready_i  (s_axil_rready_i),
    .irq_o            (irq_o),
    .rd_req_valid_o   (rd_req_valid[RdCmd]),
    .rd_req_ready_i   (rd_req_ready[RdCmd]),
    .rd_req_o         (rd_req[RdCmd]),
    .rd_data_valid_i  (rd_data_valid[RdCmd]),
    .rd_data_ready_o  (rd_data_ready[RdCmd]),
    .rd_data_i        (rd_data[RdCmd]),
    .wr_req_valid_o   (wr_req_valid[WrCmd]),
    .wr_req_ready_i   (wr_req_ready[WrCmd]),
    .wr_req_o         (wr_req[WrCmd]),
    .wr_data_valid_o  (wr_data_valid[WrCmd]),
    .wr_data_ready_i  (wr_data_ready[WrCmd]),
    .wr_data_o        (wr_data[WrCmd]),
    .rd_idle_i        (rd_idle),
    .wr_idle_i        (wr_idle),
    .rd_err_valid_i   (rd_err_valid),
    .rd_err_client_i  (rd_err_client),
    .rd_err_i         (rd_err),
    .wr_err_valid_i   (wr_err_valid),
    .wr_err_client_i  (wr_err_client),
    .wr_err_i         (wr_err),
    .axi_abort_o      (axi_abort),
    .cnt_clear_o      (cnt_clear),
    .bytes_rd_i       (bytes_rd),
    .bytes_wr_i       (bytes_wr),
    .bytes_out_i      (bytes_out),
    .flush_o          (flush),
    .pd_start_o       (pd_start),
    .pd_cfg_o         (pd_cfg),
    .pd_done_i        (pd_done),
    .pd_err_i         (pd_err),
    .pd_err_detail_i  (pd_err_detail),
    .pd_rows_i        (pd_rows),
    .filter_cfg_o     (filter_cfg),
    .kn_cfg_o         (kn_cfg),
    .bloom_clear_o    (bloom_clear),
    .bloom_ready_i    (bloom_ready),
    .bloom_cfg_o      (bloom_cfg),
    .hash_clear_o     (hash_clear),
    .hash_ready_i     (hash_ready),
    .hash_start_o     (hash_start),
    .hash_phase_o     (hash_phase),
    .hash_cfg_o       (hash_cfg),
    .hash_done_i      (hash_done),
    .hash_full_i      (hash_full),
    .hash_full_row_i  (hash_full_row),
    .hash_build_rows_i(hash_build_rows),
    .hash_build_null_i(hash_build_null),
    .out_start_o      (out_start),
    .out_cfg_o        (out_cfg),
    .out_done_i       (out_done),
    .out_err_i        (out_err),
    .out_rows_i       (out_rows),
    .sort_start_o     (sort_start),
    .sort_desc_o      (sort_desc),
    .sort_done_i      (sort_done),
    .part_cmd_valid_o (part_cmd_valid),
    .part_cmd_ready_i (part_cmd_ready),
    .part_cmd_o       (part_cmd),
    .part_done_i      (part_done),
    .part_status_i    (part_status),
    .part_alloc_end_i (part_alloc_end),
    .dir_req_o        (dir_req),
    .dir_level_o      (dir_level),
    .dir_side_o       (dir_side),
    .dir_part_o       (dir_part),
    .dir_valid_i      (dir_valid),
    .dir_src_i        (dir_src),
    .reload_start_o   (reload_start),
    .reload_add_o     (reload_add),
    .reload_more_o    (reload_more),
    .reload_src_o     (reload_src),
    .reload_add_ready_i(reload_add_ready),
    .reload_done_i    (reload_done),
    .reload_busy_i    (reload_busy),
    .reload_err_i     (reload_err),
    .route_part_source_o(route_part_source),
    .route_hash_reload_o(route_hash_reload),
    .route_seek_o     (route_seek),
    .route_emit_o     (route_emit),
    .route_side_o     (route_side),
    .route_skip_o     (route_skip),
    .route_skip_row_o (route_skip_row),
    .null_seen_i      (null_seen),
    .chunk_bitmap_o   (chunk_bitmap),
    .chunk_first_o    (chunk_first),
    .chunk_last_o     (chunk_last),
    .chunk_emit_match_o(chunk_emit_match),
    .chunk_emit_unmatched_o(chunk_emit_unmatched),
    .chunk_segment_row_o(chunk_segment_row),
    .chunk_probe_rows_o(chunk_probe_rows)
  );

  // Sort jobs take the key records past the Bloom filter and the hash table
  assign sort_job = out_cfg.sort_job;

  qae_axi u_axi (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .abort_i        (axi_abort),
    .cnt_clear_i    (cnt_clear),
    .bytes_rd_o     (bytes_rd),
    .bytes_wr_o     (bytes_wr),
    .bytes_out_o    (bytes_out),
    .rd_req_valid_i (rd_req_valid),
    .rd_req_ready_o (rd_req_ready),
    .rd_req_i       (rd_req),
    .rd_data_valid_o(rd_data_valid),
    .rd_data_ready_i(rd_data_ready),
    .rd_data_o      (rd_data),
    .rd_idle_o      (rd_idle),
    .wr_req_valid_i (wr_req_valid),
    .wr_req_ready_o (wr_req_ready),
    .wr_req_i       (wr_req),
    .wr_data_valid_i(wr_data_valid),
    .wr_data_ready_o(wr_data_ready),
    .wr_data_i      (wr_data),
    .wr_idle_o      (wr_idle),
    .rd_err_valid_o (rd_err_valid),
    .rd_err_client_o(rd_err_client),
    .rd_err_o       (rd_err),
    .wr_err_valid_o (wr_err_valid),
    .wr_err_client_o(wr_err_client),
    .wr_err_o       (wr_err),
    .m_axi_awid_o   (m_axi_awid_o),
    .m_axi_awaddr_o (m_axi_awaddr_o),
    .m_axi_awlen_o  (m_axi_awlen_o),
    .m_axi_awsize_o (m_axi_awsize_o),
    .m_axi_awburst_o(m_axi_awburst_o),
    .m_axi_awcache_o(m_axi_awcache_o),
    .m_axi_awprot_o (m_axi_awprot_o),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_wdata_o  (m_axi_wdata_o),
    .m_axi_wstrb_o  (m_axi_wstrb_o),
    .m_axi_wlast_o  (m_axi_wlast_o),
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_bid_i    (m_axi_bid_i),
    .m_axi_bresp_i  (m_axi_bresp_i),
    .m_axi_bvalid_i (m_axi_bvalid_i),
    .m_axi_bready_o (m_axi_bready_o),
    .m_axi_arid_o   (m_axi_arid_o),
    .m_axi_araddr_o (m_axi_araddr_o),
    .m_axi_arlen_o  (m_axi_arlen_o),
    .m_axi_arsize_o (m_axi_arsize_o),
    .m_axi_arburst_o(m_axi_arburst_o),
    .m_axi_arcache_o(m_axi_arcache_o),
    .m_axi_arprot_o (m_axi_arprot_o),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_rid_i    (m_axi_rid_i),
    .m_axi_rdata_i  (m_axi_rdata_i),
    .m_axi_rresp_i  (m_axi_rresp_i),
    .m_axi_rlast_i  (m_axi_rlast_i),
    .m_axi_rvalid_i (m_axi_rvalid_i),
    .m_axi_rready_o (m_axi_rready_o)
  );

  qae_pagedec u_pagedec (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .flush_i        (flush),
    .start_i        (pd_start),
    .cfg_i          (pd_cfg),
    .rd_req_valid_o (rd_req_valid[RdPagedec]),
    .rd_req_ready_i (rd_req_ready[RdPagedec]),
    .rd_req_o       (rd_req[RdPagedec]),
    .rd_data_valid_i(rd_data_valid[RdPagedec]),
    .rd_data_ready_o(rd_data_ready[RdPagedec]),
    .rd_data_i      (rd_data[RdPagedec]),
    .row_valid_o    (row_valid),
    .row_ready_i    (row_ready),
    .row_o          (row),
    .rows_o         (pd_rows),
    .done_o         (pd_done),
    .err_o          (pd_err),
    .err_detail_o   (pd_err_detail)
  );

  qae_filter u_filter (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .flush_i    (flush),
    .cfg_i      (filter_cfg),
    .row_valid_i(row_valid),
    .row_ready_o(row_ready),
    .row_i      (row),
    .row_valid_o(kept_valid),
    .row_ready_i(kept_ready),
    .row_o      (kept)
  );

  qae_keynorm u_keynorm (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .flush_i    (flush),
    .cfg_i      (kn_cfg),
    .row_valid_i(kept_valid),
    .row_ready_o(kept_ready),
    .row_i      (kept),
    .key_valid_o(norm_valid),
    .key_ready_i(norm_ready),
    .key_o      (norm)
  );

  qae_bloom u_bloom (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .flush_i    (flush),
    .clear_i    (bloom_clear),
    .ready_o    (bloom_ready),
    .cfg_i      (bloom_cfg),
    .key_valid_i(norm_valid && !sort_job),
    .key_ready_o(bloom_in_ready),
    .key_i      (norm),
    .key_valid_o(key_valid),
    .key_ready_i(key_ready),
    .key_o      (key)
  );

  qae_grace_route u_route (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .flush_i       (flush),
    .part_source_i (route_part_source),
    .hash_reload_i (route_hash_reload),
    .reload_start_i(reload_start),
    .seek_i        (route_seek),
    .emit_en_i     (route_emit),
    .seek_row_i    (route_skip_row),
    .key_valid_i   (key_valid),
    .key_ready_o   (key_ready),
    .key_i         (key),
    .reload_valid_i(reload_valid),
    .reload_ready_o(reload_ready),
    .reload_i      (reload),
    .hash_valid_o  (hash_key_valid),
    .hash_ready_i  (hash_key_ready),
    .hash_o        (hash_key),
    .part_valid_o  (part_in_valid),
    .part_ready_i  (part_in_ready),
    .part_o        (part_in),
    .emit_valid_o  (emit_valid),
    .emit_ready_i  (emit_ready),
    .emit_o        (emit),
    .null_seen_o   (null_seen)
  );

  qae_hash u_hash (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .flush_i     (flush),
    .clear_i     (hash_clear),
    .ready_o     (hash_ready),
    .start_i     (hash_start),
    .phase_i     (hash_phase),
    .cfg_i       (hash_cfg),
    .key_valid_i (hash_key_valid),
    .key_ready_o (hash_key_ready),
    .key_i       (hash_key),
    .res_valid_o (hash_res_valid),
    .res_ready_i (hash_res_ready),
    .res_o       (hash_res),
    .done_o      (hash_done),
    .full_o      (hash_full),
    .full_row_o  (hash_full_row),
    .build_rows_o(hash_build_rows),
    .build_null_o(hash_build_null)
  );

  qae_grace_chunk u_chunk (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .flush_i         (flush),
    .bitmap_i        (chunk_bitmap),
    .first_i         (chunk_first),
    .last_i          (chunk_last),
    .emit_match_i    (chunk_emit_match),
    .emit_unmatched_i(chunk_emit_unmatched),
    .segment_row_i   (chunk_segment_row),
    .probe_rows_i    (chunk_probe_rows),
    .in_valid_i      (hash_res_valid),
    .in_ready_o      (hash_res_ready),
    .in_i            (hash_res),
    .out_valid_o     (chunk_res_valid),
    .out_ready_i     (chunk_res_ready),
    .out_o           (chunk_res)
  );

  qae_grace_emit u_emit (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .flush_i       (flush),
    .select_i      (route_emit),
    .probe_side_i  (route_side),
    .from_row_en_i (route_skip),
    .from_row_i    (route_skip_row),
    .emit_null_build_i     (hash_cfg.emit_null_build),
    .keep_null_probe_i     (hash_cfg.keep_null_probe),
    .emit_unmatched_probe_i(hash_cfg.emit_unmatched_probe),
    .key_valid_i   (emit_valid),
    .key_ready_o   (emit_ready),
    .key_i         (emit),
    .hash_valid_i  (chunk_res_valid),
    .hash_ready_o  (chunk_res_ready),
    .hash_i        (chunk_res),
    .res_valid_o   (res_valid),
    .res_ready_i   (res_ready),
    .res_o         (res),
    /* verilator lint_off PINCONNECTEMPTY */
    .idle_o        ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  qae_part u_part (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .flush_i        (flush),
    .start_i        (cnt_clear),
    .cmd_valid_i    (part_cmd_valid),
    .cmd_ready_o    (part_cmd_ready),
    .cmd_i          (part_cmd),
    .done_o         (part_done),
    .status_o       (part_status),
    .alloc_end_o    (part_alloc_end),
    .in_valid_i     (part_in_valid),
    .in_ready_o     (part_in_ready),
    .in_i           (part_in),
    .enc_valid_o    (enc_valid),
    .enc_ready_i    (enc_ready),
    .enc_o          (enc),
    .enc_idle_i     (enc_idle),
    .pack_valid_i   (code_valid),
    .pack_ready_o   (code_ready),
    .pack_i         (code),
    .wr_req_valid_o (part_wr_req_valid),
    .wr_req_ready_i (part_wr_req_ready),
    .wr_req_o       (part_wr_req),
    .wr_data_valid_o(part_wr_data_valid),
    .wr_data_ready_i(part_wr_data_ready),
    .wr_data_o      (part_wr_data),
    .dir_req_i      (dir_req),
    .dir_level_i    (dir_level),
    .dir_side_i     (dir_side),
    .dir_part_i     (dir_part),
    .dir_valid_o    (dir_valid),
    .dir_src_o      (dir_src),
    /* verilator lint_off PINCONNECTEMPTY */
    .dir_bytes_o    (),
    .parts_spilled_o()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Spill clock, gated in u_gates
  logic spill_need;
  logic spill_clk;

  qae_spill u_spill (
    .clk_i          (spill_clk),
    .rst_ni         (rst_n),
    .flush_i        (flush),
    .enc_valid_i    (enc_valid),
    .enc_ready_o    (enc_ready),
    .enc_i          (enc),
    .code_valid_o   (code_valid),
    .code_ready_i   (code_ready),
    .code_o         (code),
    .enc_idle_o     (enc_idle),
    .start_i        (reload_start),
    .add_i          (reload_add),
    .add_ready_o    (reload_add_ready),
    .more_i         (reload_more),
    .src_i          (reload_src),
    .rd_req_valid_o (rd_req_valid[RdSpill]),
    .rd_req_ready_i (rd_req_ready[RdSpill]),
    .rd_req_o       (rd_req[RdSpill]),
    .rd_data_valid_i(rd_data_valid[RdSpill]),
    .rd_data_ready_o(rd_data_ready[RdSpill]),
    .rd_data_i      (rd_data[RdSpill]),
    .key_valid_o    (reload_valid),
    .key_ready_i    (reload_ready),
    .key_o          (reload),
    .done_o         (reload_done),
    .busy_o         (reload_busy),
    .err_o          (reload_err)
  );

  qae_out u_out (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .flush_i        (flush),
    .start_i        (out_start),
    .cfg_i          (out_cfg),
    .res_valid_i    (res_valid),
    .res_ready_o    (res_ready),
    .res_i          (res),
    .sort_valid_i   (sorted_valid),
    .sort_ready_o   (sorted_ready),
    .sort_i         (sorted),
    .wr_req_valid_o (wr_req_valid[WrOut]),
    .wr_req_ready_i (wr_req_ready[WrOut]),
    .wr_req_o       (wr_req[WrOut]),
    .wr_data_valid_o(wr_data_valid[WrOut]),
    .wr_data_ready_i(wr_data_ready[WrOut]),
    .wr_data_o      (wr_data[WrOut]),
    .done_o         (out_done),
    .err_o          (out_err),
    .rows_o         (out_rows)
  );

  assign norm_ready = sort_job ? sort_key_ready : bloom_in_ready;

  // Write client WrRun of the sort unit
  logic     sort_wr_req_valid;
  logic     sort_wr_req_ready;
  wr_req_t  sort_wr_req;
  logic     sort_wr_data_valid;
  logic     sort_wr_data_ready;
  wr_data_t sort_wr_data;

  // Clock gates of qae_sort and qae_spill
  // Sort jobs keep the sort gate open from their start to the next job
  logic sort_busy;
  logic sort_need;
  logic sort_clk;

  qae_top_gates u_gates (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .flush_i              (flush),
    .sort_job_i           (sort_job),
    .sort_busy_i          (sort_busy),
    .sort_start_i         (sort_start),
    .sort_rd_req_valid_i  (rd_req_valid[RdMerge]),
    .sort_rd_data_valid_i (rd_data_valid[RdMerge]),
    .sort_wr_req_valid_i  (sort_wr_req_valid),
    .sort_wr_data_valid_i (sort_wr_data_valid),
    .sorted_valid_i       (sorted_valid),
    .sort_done_i          (sort_done),
    .sort_need_o          (sort_need),
    .sort_clk_o           (sort_clk),
    .enc_idle_i           (enc_idle),
    .reload_busy_i        (reload_busy),
    .enc_valid_i          (enc_valid),
    .reload_start_i       (reload_start),
    .reload_add_i         (reload_add),
    .spill_rd_req_valid_i (rd_req_valid[RdSpill]),
    .spill_rd_data_valid_i(rd_data_valid[RdSpill]),
    .code_valid_i         (code_valid),
    .reload_valid_i       (reload_valid),
    .spill_need_o         (spill_need),
    .spill_clk_o          (spill_clk)
  );

  qae_sort u_sort (
    .clk_i          (sort_clk),
    .rst_ni         (rst_n),
    .flush_i        (flush),
    .start_i        (sort_start),
    .desc_i         (sort_desc),
    .key_valid_i    (norm_valid && sort_job),
    .key_ready_o    (sort_key_ready),
    .key_i          (norm),
    .rd_req_valid_o (rd_req_valid[RdMerge]),
    .rd_req_ready_i (rd_req_ready[RdMerge]),
    .rd_req_o       (rd_req[RdMerge]),
    .rd_data_valid_i(rd_data_valid[RdMerge]),
    .rd_data_ready_o(rd_data_ready[RdMerge]),
    .rd_data_i      (rd_data[RdMerge]),
    .wr_req_valid_o (sort_wr_req_valid),
    .wr_req_ready_i (sort_wr_req_ready),
    .wr_req_o       (sort_wr_req),
    .wr_data_valid_o(sort_wr_data_valid),
    .wr_data_ready_i(sort_wr_data_ready),
    .wr_data_o      (sort_wr_data),
    .wr_idle_i      (wr_idle[WrRun]),
    .out_valid_o    (sorted_valid),
    .out_ready_i    (sorted_ready),
    .out_o          (sorted),
    .done_o         (sort_done),
    .busy_o         (sort_busy)
  );

  // WrPart and WrRun are one client, driven by the sort unit in sort jobs
  assign wr_req_valid[WrRun]  = sort_job ? sort_wr_req_valid : part_wr_req_valid;
  assign wr_req[WrRun]        = sort_job ? sort_wr_req : part_wr_req;
  assign wr_data_valid[WrRun] = sort_job ? sort_wr_data_valid : part_wr_data_valid;
  assign wr_data[WrRun]       = sort_job ? sort_wr_data : part_wr_data;
  assign sort_wr_req_ready    = sort_job && wr_req_ready[WrRun];
  assign sort_wr_data_ready   = sort_job && wr_data_ready[WrRun];
  assign part_wr_req_ready    = !sort_job && wr_req_ready[WrPart];
  assign part_wr_data_ready   = !sort_job && wr_data_ready[WrPart];

  // Gated units
  // Outside its phase and busy report, a unit takes only a start, a flush or
  // the first beat of a scatter, and offers nothing
  `QAE_ASSERT(sort_idle_quiet_a, !sort_need |-> !(sorted_valid || sort_done || rd_req_valid[RdMerge]
      || rd_data_valid[RdMerge] || sort_wr_req_valid || sort_wr_data_valid), clk_i, rst_n)
  `QAE_ASSERT(sort_start_in_job_a, sort_start |-> sort_job, clk_i, rst_n)
  `QAE_ASSERT(spill_idle_quiet_a, !spill_need |-> !(code_valid || reload_valid || reload_add
      || rd_req_valid[RdSpill] || rd_data_valid[RdSpill]), clk_i, rst_n)

  `QAE_ASSERT_KNOWN(irq_known_a, irq_o, clk_i, rst_n)
  `QAE_ASSERT(burst_len_a, !m_axi_awvalid_o || m_axi_awlen_o < 8'(AxiMaxBeats), clk_i, rst_n)

endmodule
