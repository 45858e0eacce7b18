// Job and grace sequencers joined as in qae_cmd, for the equivalence proof of M047
module qae_cmd_seq_grace
  import qae_pkg::*;
  import qae_cmd_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Job sequencer
    input  logic                            start_i,
    input  job_desc_t                       desc_i,
    input  logic         [      QueueW-1:0] queue_i,
    input  ring_idx_t                       ring_index_i,
    input  logic         [   NumQueues-1:0] abort_i,
    output logic                            idle_o,
    output logic                            running_o,
    output logic         [      QueueW-1:0] queue_o,
    output logic                            failing_o,
    output logic                            tbl_start_o,
    output logic                            tbl_side_o,
    output logic                            tbl_pred_o,
    output job_desc_t                       tbl_desc_o,
    input  logic                            tbl_busy_i,
    input  logic                            tbl_done_i,
    input  logic                            tbl_fail_i,
    input  job_err_t                        tbl_err_i,
    input  scan_cfg_t                       build_scan_i,
    input  scan_cfg_t                       probe_scan_i,
    input  filter_cfg_t                     build_filter_i,
    input  filter_cfg_t                     probe_filter_i,
    input  slot_cols_t                      build_slot_col_i,
    input  slot_cols_t                      probe_slot_col_i,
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
    input  logic                            sort_done_i,
    // Completion writer side
    output logic                            cpl_valid_o,
    output cpl_req_t                        cpl_req_o,
    input  logic                            cpl_ready_i,
    output logic                            cpl_take_o,
    input  logic                            cpl_done_i,
    // Grace sequencer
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

  logic       grace;
  logic       grace_start;
  logic       grace_done;
  logic       grace_err_valid;
  job_err_t   grace_err;
  logic       grace_count_rows;
  logic       grace_phase;
  logic [31:0] grace_parts;
  logic       grace_pd_start;
  logic       grace_pd_side;
  logic       grace_hash_clear;
  logic       grace_hash_start;
  phase_e     grace_hash_phase;
  logic       seq_hash_clear;
  logic       seq_hash_start;
  phase_e     seq_hash_phase;
  logic       seq_flush;
  logic       seq_cnt_clear;
  logic       out_idle;
  hash_cfg_t  seq_hash_cfg;

  // The completion writer takes a job record only while it is offered
  // (job_take_o of qae_cmd_cpl is CplIdle && !fault_i && job_valid_i, and
  // qae_cmd drives job_valid_i from cpl_valid_o), so cpl_ready_i stands for
  // the writer's idle state and fault input.
  assign cpl_take_o = cpl_ready_i && cpl_valid_o;

  qae_cmd_seq u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_i),
      .desc_i           (desc_i),
      .queue_i          (queue_i),
      .ring_index_i     (ring_index_i),
      .abort_i          (abort_i),
      .idle_o           (idle_o),
      .running_o        (running_o),
      .queue_o          (queue_o),
      .failing_o        (failing_o),
      .tbl_start_o      (tbl_start_o),
      .tbl_side_o       (tbl_side_o),
      .tbl_pred_o       (tbl_pred_o),
      .tbl_desc_o       (tbl_desc_o),
      .tbl_busy_i       (tbl_busy_i),
      .tbl_done_i       (tbl_done_i),
      .tbl_fail_i       (tbl_fail_i),
      .tbl_err_i        (tbl_err_i),
      .build_scan_i     (build_scan_i),
      .probe_scan_i     (probe_scan_i),
      .build_filter_i   (build_filter_i),
      .probe_filter_i   (probe_filter_i),
      .build_slot_col_i (build_slot_col_i),
      .probe_slot_col_i (probe_slot_col_i),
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
      .cpl_valid_o      (cpl_valid_o),
      .cpl_req_o        (cpl_req_o),
      .cpl_take_i       (cpl_take_o),
      .cpl_done_i       (cpl_done_i),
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

  qae_cmd_grace u_grace (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .flush_i               (seq_flush),
      .clear_i               (seq_cnt_clear),
      .start_i               (grace_start),
      .opcode_i              (opcode_e'(tbl_desc_o.opcode)),
      .scratch_base_i        (tbl_desc_o.scratch_base),
      .scratch_lines_i       (tbl_desc_o.scratch_lines),
      .hash_cfg_i            (seq_hash_cfg),
      .hash_cfg_o            (hash_cfg_o),
      .out_idle_i            (out_idle),
      .done_o                (grace_done),
      .err_valid_o           (grace_err_valid),
      .err_o                 (grace_err),
      .count_rows_o          (grace_count_rows),
      .phase_o               (grace_phase),
      .parts_spilled_o       (grace_parts),
      .pd_start_o            (grace_pd_start),
      .pd_side_o             (grace_pd_side),
      .pd_done_i             (pd_done_i),
      .hash_clear_o          (grace_hash_clear),
      .hash_ready_i          (hash_ready_i),
      .hash_start_o          (grace_hash_start),
      .hash_phase_o          (grace_hash_phase),
      .hash_done_i           (hash_done_i),
      .hash_full_i           (hash_full_i),
      .hash_full_row_i       (hash_full_row_i),
      .part_cmd_valid_o      (part_cmd_valid_o),
      .part_cmd_ready_i      (part_cmd_ready_i),
      .part_cmd_o            (part_cmd_o),
      .part_done_i           (part_done_i),
      .part_status_i         (part_status_i),
      .part_alloc_end_i      (part_alloc_end_i),
      .dir_req_o             (dir_req_o),
      .dir_level_o           (dir_level_o),
      .dir_side_o            (dir_side_o),
      .dir_part_o            (dir_part_o),
      .dir_valid_i           (dir_valid_i),
      .dir_src_i             (dir_src_i),
      .part_wr_idle_i        (wr_idle_i[WrPart]),
      .reload_start_o        (reload_start_o),
      .reload_add_o          (reload_add_o),
      .reload_more_o         (reload_more_o),
      .reload_src_o          (reload_src_o),
      .reload_add_ready_i    (reload_add_ready_i),
      .reload_done_i         (reload_done_i),
      .reload_busy_i         (reload_busy_i),
      .reload_err_i          (reload_err_i),
      .route_part_source_o   (route_part_source_o),
      .route_hash_reload_o   (route_hash_reload_o),
      .route_seek_o          (route_seek_o),
      .route_emit_o          (route_emit_o),
      .route_skip_o          (route_skip_o),
      .route_skip_row_o      (route_skip_row_o),
      .null_seen_i           (null_seen_i),
      .chunk_bitmap_o        (chunk_bitmap_o),
      .chunk_first_o         (chunk_first_o),
      .chunk_last_o          (chunk_last_o),
      .chunk_emit_match_o    (chunk_emit_match_o),
      .chunk_emit_unmatched_o(chunk_emit_unmatched_o),
      .chunk_segment_row_o   (chunk_segment_row_o),
      .chunk_probe_rows_o    (chunk_probe_rows_o)
  );

  assign flush_o = seq_flush;
  assign cnt_clear_o = seq_cnt_clear;
  assign route_side_o = grace_pd_side;
  assign hash_clear_o = seq_hash_clear || grace_hash_clear;
  assign hash_start_o = seq_hash_start || grace_hash_start;
  assign hash_phase_o = grace ? grace_hash_phase : seq_hash_phase;

  // Proof invariants
  //
  // The mutant differs only in the done pulse of the grace sequencer, and
  // the job sequencer reads that pulse only in its grace state, so the pulse
  // masked with grace_o is matched in its place. The masked pulse holds only
  // if the job sequencer is never in its grace state in the cycle after a
  // flush or a counter clear. That follows from proof_invariant, which the
  // proof script first proves on each copy alone and then assumes in the
  // equivalence. The numbers are the encoding of state_q in qae_cmd_seq
  // (SeqInit 1, SeqFlush 14, SeqCplWait 16).
  (* keep *) logic proof_grace_done;
  (* keep *) logic proof_invariant;

  assign proof_grace_done = grace_done && grace;
  assign proof_invariant = (u_seq.state_q <= 5'd16) && (seq_flush == (u_seq.state_q == 5'd14))
      && (!seq_cnt_clear || (u_seq.state_q == 5'd1));

  always_comb assume (proof_invariant);

endmodule
