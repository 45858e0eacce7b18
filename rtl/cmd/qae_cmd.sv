// Command unit: registers, rings, scheduling, job sequencing and completions
//
// Firmware programs the rings through the AXI4-Lite slave. The scheduler
// grants one queue at a time into the fetch slot, which reads and checks the
// next descriptor while the current job runs. The sequencer runs one job at
// a time through the data path, and the completion writer puts one record
// per descriptor into the shared completion ring.
module qae_cmd
  import qae_pkg::*;
  import qae_cmd_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic         [   AxilAddrW-1:0] s_axil_awaddr_i,
    input  logic                            s_axil_awvalid_i,
    output logic                            s_axil_awready_o,
    input  logic         [   AxilDataW-1:0] s_axil_wdata_i,
    input  logic         [             3:0] s_axil_wstrb_i,
    input  logic                            s_axil_wvalid_i,
    output logic                            s_axil_wready_o,
    output logic         [             1:0] s_axil_bresp_o,
    output logic                            s_axil_bvalid_o,
    input  logic                            s_axil_bready_i,
    input  logic         [   AxilAddrW-1:0] s_axil_araddr_i,
    input  logic                            s_axil_arvalid_i,
    output logic                            s_axil_arready_o,
    output logic         [   AxilDataW-1:0] s_axil_rdata_o,
    output logic         [             1:0] s_axil_rresp_o,
    output logic                            s_axil_rvalid_o,
    input  logic                            s_axil_rready_i,
    output logic                            irq_o,
    output logic                            rd_req_valid_o,
    input  logic                            rd_req_ready_i,
    output rd_req_t                         rd_req_o,
    input  logic                            rd_data_valid_i,
    output logic                            rd_data_ready_o,
    input  rd_data_t                        rd_data_i,
    output logic                            wr_req_valid_o,
    input  logic                            wr_req_ready_i,
    output wr_req_t                         wr_req_o,
    output logic                            wr_data_valid_o,
    input  logic                            wr_data_ready_i,
    output wr_data_t                        wr_data_o,
    input  logic         [NumRdClients-1:0] rd_idle_i,
    input  logic         [NumWrClients-1:0] wr_idle_i,
    input  logic                            rd_err_valid_i,
    input  logic         [   RdClientW-1:0] rd_err_client_i,
    input  axi_err_t                        rd_err_i,
    input  logic                            wr_err_valid_i,
    input  logic         [   WrClientW-1:0] wr_err_client_i,
    input  axi_err_t                        wr_err_i,
    output logic                            axi_abort_o,
    output logic                            cnt_clear_o,
    input  logic         [            63:0] bytes_rd_i,
    input  logic         [            63:0] bytes_wr_i,
    input  logic         [            63:0] bytes_out_i,
    output logic                            flush_o,
    output logic                            pd_start_o,
    output scan_cfg_t                       pd_cfg_o,
    input  logic                            pd_done_i,
    input  logic                            pd_err_i,
    input  logic         [            63:0] pd_err_detail_i,
    input  logic         [             2:0] pd_rows_i,
    output filter_cfg_t                     filter_cfg_o,
    output keynorm_cfg_t                    kn_cfg_o,
    output logic                            bloom_clear_o,
    input  logic                            bloom_ready_i,
    output bloom_cfg_t                      bloom_cfg_o,
    output logic                            hash_clear_o,
    input  logic                            hash_ready_i,
    output logic                            hash_start_o,
    output phase_e                          hash_phase_o,
    output hash_cfg_t                       hash_cfg_o,
    input  logic                            hash_done_i,
    input  logic                            hash_full_i,
    input  row_id_t                         hash_full_row_i,
    input  logic         [            31:0] hash_build_rows_i,
    input  logic                            hash_build_null_i,
    output logic                            out_start_o,
    output out_cfg_t                        out_cfg_o,
    input  logic                            out_done_i,
    input  logic                            out_err_i,
    input  logic         [            63:0] out_rows_i,
    output logic                            sort_start_o,
    output job_desc_t                       sort_desc_o,
    input  logic                            sort_done_i,
    // Grace join
    output logic                            part_cmd_valid_o,
    input  logic                            part_cmd_ready_i,
    output part_cmd_t                       part_cmd_o,
    input  logic                            part_done_i,
    input  err_code_e                       part_status_i,
    input  logic         [    AxiAddrW-1:0] part_alloc_end_i,
    output logic                            dir_req_o,
    output logic                            dir_level_o,
    output logic                            dir_side_o,
    output logic         [  PartDigitW-1:0] dir_part_o,
    input  logic                            dir_valid_i,
    input  spill_src_t                      dir_src_i,
    output logic                            reload_start_o,
    output logic                            reload_add_o,
    output logic                            reload_more_o,
    output spill_src_t                      reload_src_o,
    input  logic                            reload_add_ready_i,
    input  logic                            reload_done_i,
    input  logic                            reload_busy_i,
    input  logic                            reload_err_i,
    output logic         [             1:0] route_part_source_o,
    output logic                            route_hash_reload_o,
    output logic                            route_seek_o,
    output logic                            route_emit_o,
    output logic                            route_side_o,
    output logic                            route_skip_o,
    output row_id_t                         route_skip_row_o,
    input  logic                            null_seen_i,
    output logic                            chunk_bitmap_o,
    output logic                            chunk_first_o,
    output logic                            chunk_last_o,
    output logic                            chunk_emit_match_o,
    output logic                            chunk_emit_unmatched_o,
    output row_id_t                         chunk_segment_row_o,
    output row_id_t                         chunk_probe_rows_o
);

  `include "qae_assert.svh"

  localparam int unsigned PortUsers = 2;
  localparam int unsigned UserTbl = 0;
  localparam int unsigned UserFetch = 1;
  localparam logic [1:0] DescBeatsM1 = 2'd0;

  // Register file
  logic                              reg_wr_en;
  logic         [AxilAddrW-1:0]      reg_wr_addr;
  logic         [AxilDataW-1:0]      reg_wr_data;
  logic                              reg_rd_en;
  logic         [AxilAddrW-1:0]      reg_rd_addr;
  logic         [AxilDataW-1:0]      reg_rd_data;
  logic                              ctrl_en;
  queue_state_t [NumQueues-1:0]      queue;
  logic         [NumQueues-1:0]      abort;
  line_addr_t                        cpl_base;
  ring_idx_t                         cpl_mask;
  ring_idx_t                         cpl_tail;
  ring_idx_t                         cpl_head;
  logic                              fault;

  // Scheduler and fetch slot
  logic         [NumQueues-1:0]      blocked;
  logic         [NumQueues-1:0]      has_work;
  logic                              grant_en;
  logic                              grant;
  logic         [   QueueW-1:0]      grant_queue;
  logic                              start_ok;
  logic                              start;
  job_desc_t                         start_desc;
  logic         [   QueueW-1:0]      start_queue;
  ring_idx_t                         start_index;
  logic                              rej_valid;
  cpl_req_t                          rej_req;
  logic                              rej_take;

  // RdCmd users
  logic         [PortUsers-1:0]      port_req_valid;
  logic         [PortUsers-1:0]      port_req_ready;
  line_addr_t   [PortUsers-1:0]      port_req_addr;
  logic         [PortUsers-1:0][1:0] port_req_len;
  logic         [PortUsers-1:0]      port_beat_valid;
  logic         [ AxiDataW-1:0]      port_beat_data;
  logic         [PortUsers-1:0]      port_done;
  logic                              port_err;
  logic         [         63:0]      port_err_detail;
  logic                              port_busy;

  // Sequencer, table reader, completion writer
  logic                              seq_idle;
  logic                              seq_running;
  logic         [   QueueW-1:0]      seq_queue;
  logic                              seq_failing;
  logic                              tbl_start;
  logic                              tbl_side;
  logic                              tbl_pred;
  logic         [          1:0]      tbl_len;
  filter_cfg_t                       build_filter;
  filter_cfg_t                       probe_filter;
  slot_cols_t                        build_slot_col;
  slot_cols_t                        probe_slot_col;
  job_desc_t                         tbl_desc;
  logic                              tbl_busy;
  logic                              tbl_done;
  logic                              tbl_fail;
  job_err_t                          tbl_err;
  scan_cfg_t                         build_scan;
  scan_cfg_t                         probe_scan;
  logic                              job_cpl_valid;
  cpl_req_t                          job_cpl_req;
  logic                              job_cpl_take;
  logic                              can_reserve;
  logic                              cpl_busy;
  logic         [   QueueW-1:0]      cpl_queue;
  logic                              cpl_done;
  cpl_res_t                          cpl_res;

  // Grace sequencer
  logic                              grace;
  logic                              grace_start;
  logic                              grace_done;
  logic                              grace_err_valid;
  job_err_t                          grace_err;
  logic                              grace_count_rows;
  logic                              grace_phase;
  logic         [         31:0]      grace_parts;
  logic                              grace_pd_start;
  logic                              grace_pd_side;
  logic                              grace_hash_clear;
  logic                              grace_hash_start;
  phase_e                            grace_hash_phase;
  logic                              seq_hash_clear;
  logic                              seq_hash_start;
  phase_e                            seq_hash_phase;
  logic                              seq_flush;
  logic                              seq_cnt_clear;
  logic                              out_idle;
  hash_cfg_t                         seq_hash_cfg;

  qae_cmd_axil u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .wr_en_o         (reg_wr_en),
      .wr_addr_o       (reg_wr_addr),
      .wr_data_o       (reg_wr_data),
      .rd_en_o         (reg_rd_en),
      .rd_addr_o       (reg_rd_addr),
      .rd_data_i       (reg_rd_data)
  );

  qae_cmd_regs u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_en_i      (reg_wr_en),
      .wr_addr_i    (reg_wr_addr),
      .wr_data_i    (reg_wr_data),
      .rd_en_i      (reg_rd_en),
      .rd_addr_i    (reg_rd_addr),
      .rd_data_o    (reg_rd_data),
      .ctrl_en_o    (ctrl_en),
      .queue_o      (queue),
      .abort_o      (abort),
      .cpl_base_o   (cpl_base),
      .cpl_mask_o   (cpl_mask),
      .cpl_tail_o   (cpl_tail),
      .cpl_head_o   (cpl_head),
      .fault_o      (fault),
      .irq_o        (irq_o),
      .start_i      (start),
      .start_queue_i(start_queue),
      .start_tag_i  (start_desc.tag),
      .cpl_done_i   (cpl_done),
      .cpl_res_i    (cpl_res),
      .job_running_i(seq_running),
      .job_queue_i  (seq_queue),
      .cpl_busy_i   (cpl_busy),
      .cpl_queue_i  (cpl_queue)
  );

  // A queue whose running job has failed will halt, so it gets no grant
  always_comb begin
    blocked = '0;
    blocked[seq_queue] = seq_failing;
  end

  qae_cmd_sched u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .queue_i      (queue),
      .blocked_i    (blocked),
      .grant_en_i   (grant_en),
      .grant_o      (grant),
      .grant_queue_o(grant_queue),
      .has_work_o   (has_work)
  );

  assign start_ok = seq_idle && ctrl_en && !fault && can_reserve;

  qae_cmd_fetch u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .queue_i        (queue),
      .ctrl_en_i      (ctrl_en),
      .fault_i        (fault),
      .grant_en_o     (grant_en),
      .grant_i        (grant),
      .grant_queue_i  (grant_queue),
      .rd_valid_o     (port_req_valid[UserFetch]),
      .rd_ready_i     (port_req_ready[UserFetch]),
      .rd_addr_o      (port_req_addr[UserFetch]),
      .beat_valid_i   (port_beat_valid[UserFetch]),
      .beat_data_i    (port_beat_data),
      .rd_done_i      (port_done[UserFetch]),
      .rd_err_i       (port_err),
      .rd_err_detail_i(port_err_detail),
      .start_ok_i     (start_ok),
      .start_o        (start),
      .desc_o         (start_desc),
      .queue_o        (start_queue),
      .ring_index_o   (start_index),
      .rej_valid_o    (rej_valid),
      .rej_req_o      (rej_req),
      .rej_take_i     (rej_take),
      .rej_done_i     (cpl_done && cpl_res.req.rejected)
  );

  assign port_req_len[UserFetch] = DescBeatsM1;
  assign port_req_len[UserTbl]   = tbl_len;

  qae_cmd_rdport #(
      .Users(PortUsers)
  ) u_rdport (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (port_req_valid),
      .req_ready_o    (port_req_ready),
      .req_addr_i     (port_req_addr),
      .req_len_i      (port_req_len),
      .beat_valid_o   (port_beat_valid),
      .beat_data_o    (port_beat_data),
      .done_o         (port_done),
      .err_o          (port_err),
      .err_detail_o   (port_err_detail),
      .busy_o         (port_busy),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_ready_o(rd_data_ready_o),
      .rd_data_i      (rd_data_i),
      .rd_err_valid_i (rd_err_valid_i),
      .rd_err_client_i(rd_err_client_i),
      .rd_err_i       (rd_err_i)
  );

  qae_cmd_tbl u_tbl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (tbl_start),
      .side_i          (tbl_side),
      .pred_i          (tbl_pred),
      .desc_i          (tbl_desc),
      .busy_o          (tbl_busy),
      .done_o          (tbl_done),
      .fail_o          (tbl_fail),
      .err_o           (tbl_err),
      .build_scan_o    (build_scan),
      .probe_scan_o    (probe_scan),
      .build_filter_o  (build_filter),
      .probe_filter_o  (probe_filter),
      .build_slot_col_o(build_slot_col),
      .probe_slot_col_o(probe_slot_col),
      .rd_valid_o      (port_req_valid[UserTbl]),
      .rd_ready_i      (port_req_ready[UserTbl]),
      .rd_addr_o       (port_req_addr[UserTbl]),
      .rd_len_o        (tbl_len),
      .beat_valid_i    (port_beat_valid[UserTbl]),
      .beat_data_i     (port_beat_data),
      .rd_done_i       (port_done[UserTbl]),
      .rd_err_i        (port_err),
      .rd_err_detail_i (port_err_detail)
  );

  qae_cmd_seq u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start),
      .desc_i           (start_desc),
      .queue_i          (start_queue),
      .ring_index_i     (start_index),
      .abort_i          (abort),
      .idle_o           (seq_idle),
      .running_o        (seq_running),
      .queue_o          (seq_queue),
      .failing_o        (seq_failing),
      .tbl_start_o      (tbl_start),
      .tbl_side_o       (tbl_side),
      .tbl_pred_o       (tbl_pred),
      .tbl_desc_o       (tbl_desc),
      .tbl_busy_i       (tbl_busy),
      .tbl_done_i       (tbl_done),
      .tbl_fail_i       (tbl_fail),
      .tbl_err_i        (tbl_err),
      .build_scan_i     (build_scan),
      .probe_scan_i     (probe_scan),
      .build_filter_i   (build_filter),
      .probe_filter_i   (probe_filter),
      .build_slot_col_i (build_slot_col),
      .probe_slot_col_i (probe_slot_col),
      .rd_idle_i        (rd_idle_i),
      .wr_idle_i        (wr_idle_i),
      .rd_err_valid_i   (rd_err_valid_i),
      .rd_err_client_i  (rd_err_client_i),
      .rd_err_i         (rd_err_i),
      .wr_err_valid_i   (wr_err_valid_i),
      .wr_err_client_i  (wr_err_client_i),
      .wr_err_i         (wr_err_i),
      .axi_abort_o      (axi_abort_o),
      .cnt_clear_o      (seq_cnt_clear),
      .bytes_rd_i       (bytes_rd_i),
      .bytes_wr_i       (bytes_wr_i),
      .bytes_out_i      (bytes_out_i),
      .flush_o          (seq_flush),
      .pd_start_o       (pd_start_o),
      .pd_cfg_o         (pd_cfg_o),
      .pd_done_i        (pd_done_i),
      .pd_err_i         (pd_err_i),
      .pd_err_detail_i  (pd_err_detail_i),
      .pd_rows_i        (pd_rows_i),
      .filter_cfg_o     (filter_cfg_o),
      .kn_cfg_o         (kn_cfg_o),
      .bloom_clear_o    (bloom_clear_o),
      .bloom_ready_i    (bloom_ready_i),
      .bloom_cfg_o      (bloom_cfg_o),
      .hash_clear_o     (seq_hash_clear),
      .hash_ready_i     (hash_ready_i),
      .hash_start_o     (seq_hash_start),
      .hash_phase_o     (seq_hash_phase),
      .hash_cfg_o       (seq_hash_cfg),
      .hash_done_i      (hash_done_i),
      .hash_full_i      (hash_full_i),
      .hash_full_row_i  (hash_full_row_i),
      .hash_build_rows_i(hash_build_rows_i),
      .hash_build_null_i(hash_build_null_i),
      .out_start_o      (out_start_o),
      .out_cfg_o        (out_cfg_o),
      .out_done_i       (out_done_i),
      .out_err_i        (out_err_i),
      .out_rows_i       (out_rows_i),
      .cpl_valid_o      (job_cpl_valid),
      .cpl_req_o        (job_cpl_req),
      .cpl_take_i       (job_cpl_take),
      .cpl_done_i       (cpl_done && !cpl_res.req.rejected),
      .sort_start_o     (sort_start_o),
      .sort_done_i      (sort_done_i),
      .grace_start_o    (grace_start),
      .grace_o          (grace),
      .out_idle_o       (out_idle),
      .grace_done_i     (grace_done),
      .grace_err_valid_i(grace_err_valid),
      .grace_err_i      (grace_err),
      .grace_count_i    (grace_count_rows),
      .grace_phase_i    (grace_phase),
      .grace_parts_i    (grace_parts),
      .grace_pd_start_i (grace_pd_start),
      .grace_pd_side_i  (grace_pd_side)
  );

  // The sort unit reads its fields from the running job's descriptor
  assign sort_desc_o = tbl_desc;

  qae_cmd_grace u_grace (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (seq_flush),
      .clear_i            (seq_cnt_clear),
      .start_i            (grace_start),
      .opcode_i           (opcode_e'(tbl_desc.opcode)),
      .scratch_base_i     (tbl_desc.scratch_base),
      .scratch_lines_i    (tbl_desc.scratch_lines),
      .hash_cfg_i         (seq_hash_cfg),
      .hash_cfg_o         (hash_cfg_o),
      .out_idle_i         (out_idle),
      .done_o             (grace_done),
      .err_valid_o        (grace_err_valid),
      .err_o              (grace_err),
      .count_rows_o       (grace_count_rows),
      .phase_o            (grace_phase),
      .parts_spilled_o    (grace_parts),
      .pd_start_o         (grace_pd_start),
      .pd_side_o          (grace_pd_side),
      .pd_done_i          (pd_done_i),
      .hash_clear_o       (grace_hash_clear),
      .hash_ready_i       (hash_ready_i),
      .hash_start_o       (grace_hash_start),
      .hash_phase_o       (grace_hash_phase),
      .hash_done_i        (hash_done_i),
      .hash_full_i        (hash_full_i),
      .hash_full_row_i    (hash_full_row_i),
      .part_cmd_valid_o   (part_cmd_valid_o),
      .part_cmd_ready_i   (part_cmd_ready_i),
      .part_cmd_o         (part_cmd_o),
      .part_done_i        (part_done_i),
      .part_status_i      (part_status_i),
      .part_alloc_end_i   (part_alloc_end_i),
      .dir_req_o          (dir_req_o),
      .dir_level_o        (dir_level_o),
      .dir_side_o         (dir_side_o),
      .dir_part_o         (dir_part_o),
      .dir_valid_i        (dir_valid_i),
      .dir_src_i          (dir_src_i),
      .part_wr_idle_i     (wr_idle_i[WrPart]),
      .reload_start_o     (reload_start_o),
      .reload_add_o       (reload_add_o),
      .reload_more_o      (reload_more_o),
      .reload_src_o       (reload_src_o),
      .reload_add_ready_i (reload_add_ready_i),
      .reload_done_i      (reload_done_i),
      .reload_busy_i      (reload_busy_i),
      .reload_err_i       (reload_err_i),
      .route_part_source_o(route_part_source_o),
      .route_hash_reload_o(route_hash_reload_o),
      .route_seek_o       (route_seek_o),
      .route_emit_o       (route_emit_o),
      .route_skip_o       (route_skip_o),
      .route_skip_row_o   (route_skip_row_o),
      .null_seen_i        (null_seen_i),
      .chunk_bitmap_o     (chunk_bitmap_o),
      .chunk_first_o      (chunk_first_o),
      .chunk_last_o       (chunk_last_o),
      .chunk_emit_match_o (chunk_emit_match_o),
      .chunk_emit_unmatched_o(chunk_emit_unmatched_o),
      .chunk_segment_row_o(chunk_segment_row_o),
      .chunk_probe_rows_o(chunk_probe_rows_o)
  );

  // Both sequencers' registers meet here. The grace sequencer drives qae_hash
  // only while the job sequencer waits in its grace state.
  assign flush_o = seq_flush;
  assign route_side_o = grace_pd_side;
  assign cnt_clear_o = seq_cnt_clear;
  assign hash_clear_o = seq_hash_clear || grace_hash_clear;
  assign hash_start_o = seq_hash_start || grace_hash_start;
  assign hash_phase_o = grace ? grace_hash_phase : seq_hash_phase;

  qae_cmd_cpl u_cpl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .base_i         (cpl_base),
      .mask_i         (cpl_mask),
      .tail_i         (cpl_tail),
      .head_i         (cpl_head),
      .fault_i        (fault),
      .reserve_i      (start),
      .can_reserve_o  (can_reserve),
      .job_valid_i    (job_cpl_valid),
      .job_req_i      (job_cpl_req),
      .job_take_o     (job_cpl_take),
      .rej_valid_i    (rej_valid),
      .rej_req_i      (rej_req),
      .rej_take_o     (rej_take),
      .busy_o         (cpl_busy),
      .busy_queue_o   (cpl_queue),
      .done_o         (cpl_done),
      .done_res_o     (cpl_res),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .wr_idle_i      (wr_idle_i[WrCmd]),
      .wr_err_valid_i (wr_err_valid_i),
      .wr_err_client_i(wr_err_client_i),
      .wr_err_i       (wr_err_i)
  );

  // Assertions
  `QAE_ASSERT(cmd_one_job, start |-> seq_idle)
  `QAE_ASSERT(cmd_grant_only_work, grant |-> has_work[grant_queue])
  `QAE_ASSERT(
      cmd_start_enabled,
      start |-> (ctrl_en && !fault && queue[start_queue].enable && !queue[start_queue].halted))
  `QAE_ASSERT(cmd_job_cpl_after_out, job_cpl_take |-> wr_idle_i[WrOut])
  `QAE_ASSERT(cmd_rd_data_ready, rd_data_ready_o)
  `QAE_ASSERT(cmd_fetch_while_enabled, grant |-> (ctrl_en && !fault))
  `QAE_ASSERT(cmd_port_owner, port_busy || !(rd_data_valid_i))
  `QAE_ASSERT_KNOWN(cmd_outputs_known, {rd_req_valid_o, wr_req_valid_o, wr_data_valid_o, flush_o,
                                        axi_abort_o, pd_start_o, hash_start_o, out_start_o, irq_o})
  `QAE_COVER(cmd_prefetch_while_running, grant && seq_running)

endmodule
