// Job sequencer
//
// A started job clears the hash table and the Bloom filter, reads the
// predicate block and both table descriptors, and then runs the data path
// phase by phase (build, probe and the outer scan), waiting for each unit's
// done pulse. The first error is
// latched. A hard error stops the job through the flush sequence, while an
// output overflow lets the data path finish so that every record that fits
// is written. The completion goes out once every job write has its response.
module qae_cmd_seq
  import qae_pkg::*;
  import qae_cmd_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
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
    // Tags of job client errors are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_err_t                        rd_err_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            wr_err_valid_i,
    input  logic         [   WrClientW-1:0] wr_err_client_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_err_t                        wr_err_i,
    /* verilator lint_on UNUSEDSIGNAL */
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
    // Only the slot and the page number are defined
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [            63:0] pd_err_detail_i,
    /* verilator lint_on UNUSEDSIGNAL */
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
    output logic                            cpl_valid_o,
    output cpl_req_t                        cpl_req_o,
    input  logic                            cpl_take_i,
    input  logic                            cpl_done_i,
    output logic                            sort_start_o,
    input  logic                            sort_done_i,
    // Grace join
    output logic                            grace_start_o,
    output logic                            grace_o,
    output logic                            out_idle_o,
    input  logic                            grace_done_i,
    input  logic                            grace_err_valid_i,
    input  job_err_t                        grace_err_i,
    input  logic                            grace_count_i,
    input  logic                            grace_phase_i,
    input  logic         [            31:0] grace_parts_i,
    input  logic                            grace_pd_start_i,
    input  logic                            grace_pd_side_i
);

  `include "qae_assert.svh"

  typedef enum logic [4:0] {
    SeqIdle,
    SeqInit,
    SeqPred,
    SeqTblBuild,
    SeqTblProbe,
    SeqClearWait,
    SeqBuildCfg,
    SeqBuild,
    SeqBuildEnd,
    SeqProbeCfg,
    SeqProbe,
    SeqScan,
    SeqGrace,
    SeqDrain,
    SeqFlush,
    SeqCplReq,
    SeqCplWait
  } seq_state_e;

  // A grace join runs up to three phases per partition pair
  localparam int unsigned PhaseCntW = 16;

  seq_state_e                 state_q;
  job_desc_t                  desc_q;
  logic       [   QueueW-1:0] queue_q;
  ring_idx_t                  index_q;
  logic                       err_q;
  logic                       hard_q;
  job_err_t                   err_info_q;
  logic       [         31:0] rows_in_low_q;
  logic       [         31:0] rows_in_high_q;
  logic                       rows_in_carry_q;
  logic       [          2:0] rec_shift_q;
  logic       [         63:0] rows_written;
  logic       [PhaseCntW-1:0] phases_q;
  logic       [PhaseCntW-1:0] out_dones_q;
  logic                       pd_done_q;
  logic                       hash_done_q;
  logic       [  SettleW-1:0] settle_q;
  logic       [          1:0] flush_step_q;
  logic                       probe_side_q;
  logic                       notin_empty_q;
  cpl_req_t                   cpl_req;

  // Job kind
  opcode_e                    opcode;
  logic                       outer_scan;
  logic                       notin;
  logic                       sort;

  assign opcode = opcode_e'(desc_q.opcode);
  assign outer_scan = (opcode == OpJoinRightOuter) || (opcode == OpJoinFullOuter);
  assign notin = (opcode == OpJoinNotIn);
  assign sort = (opcode == OpSort);

  // Hash table behaviour per join type
  hash_cfg_t hash_cfg;

  always_comb begin
    hash_cfg = '0;
    hash_cfg.capacity = (desc_q.capacity == '0) ? (EntryIdxW + 1)'(TableEntries)
                                                 : (EntryIdxW + 1)'(desc_q.capacity);
    unique case (opcode)
      OpJoinInner: hash_cfg.emit_match = 1'b1;
      OpJoinLeftOuter: begin
        hash_cfg.emit_match = 1'b1;
        hash_cfg.emit_unmatched_probe = 1'b1;
        hash_cfg.keep_null_probe = 1'b1;
      end
      OpJoinRightOuter: begin
        hash_cfg.emit_match = 1'b1;
        hash_cfg.set_match_bits = 1'b1;
        hash_cfg.emit_null_build = 1'b1;
        hash_cfg.scan_unmatched_only = 1'b1;
      end
      OpJoinFullOuter: begin
        hash_cfg.emit_match = 1'b1;
        hash_cfg.emit_unmatched_probe = 1'b1;
        hash_cfg.keep_null_probe = 1'b1;
        hash_cfg.set_match_bits = 1'b1;
        hash_cfg.emit_null_build = 1'b1;
        hash_cfg.scan_unmatched_only = 1'b1;
      end
      OpJoinSemi: hash_cfg.first_match_only = 1'b1;
      OpJoinAnti: begin
        hash_cfg.emit_unmatched_probe = 1'b1;
        hash_cfg.keep_null_probe = 1'b1;
      end
      OpJoinNotIn: begin
        hash_cfg.emit_unmatched_probe = 1'b1;
        hash_cfg.keep_null_probe = notin_empty_q;
      end
      default: ;
    endcase
  end

  // Key normalization of the side being read
  keynorm_cfg_t kn_cfg;
  // Row and column counts are not part of the key configuration
  /* verilator lint_off UNUSEDSIGNAL */
  scan_cfg_t    side_scan;
  /* verilator lint_on UNUSEDSIGNAL */

  assign side_scan = probe_side_q ? probe_scan_i : build_scan_i;

  always_comb begin
    kn_cfg = '0;
    kn_cfg.key_cols_m1 = desc_q.key_cols_m1;
    kn_cfg.desc = desc_q.desc;
    kn_cfg.nulls_last = desc_q.nulls_last;
    kn_cfg.sort_mode = sort;
    for (int k = 0; k < MaxKeyCols; k++) begin
      kn_cfg.key_type[k] = side_scan.col[k].col_type;
      kn_cfg.key_width_m1[k] = side_scan.col[k].width_m1;
      kn_cfg.nullable[k] = side_scan.col[k].nullable;
    end
    kn_cfg.payload_en = !probe_side_q && desc_q.payload_en;
    if (kn_cfg.payload_en) begin
      kn_cfg.payload_type = side_scan.col[{1'b0, desc_q.key_cols_m1}+3'd1].col_type;
      kn_cfg.payload_width_m1 = side_scan.col[{1'b0, desc_q.key_cols_m1}+3'd1].width_m1;
    end
  end

  // Error events of the running job
  logic           active;
  logic           data_phase;
  logic           abort_now;
  logic           rd_err_now;
  logic           wr_err_now;
  logic           pd_err_now;
  logic           out_err_now;
  logic           full_now;
  logic           tbl_err_now;
  logic           grace_err_now;
  logic           hard_now;
  job_err_t       err_now;
  logic     [3:0] pd_slot;
  logic     [3:0] pd_col;

  assign active = !(state_q inside {SeqIdle, SeqFlush, SeqCplWait});
  assign data_phase = state_q inside {SeqBuild, SeqProbe, SeqGrace};

  assign abort_now = active && abort_i[queue_q];
  assign rd_err_now = active && rd_err_valid_i && (rd_err_client_i != RdClientW'(RdCmd));
  assign wr_err_now = active && wr_err_valid_i
      && ((wr_err_client_i == WrClientW'(WrOut)) || (wr_err_client_i == WrClientW'(WrPart)));
  assign pd_err_now = data_phase && pd_err_i;
  assign out_err_now = active && !(state_q inside {SeqInit, SeqPred, SeqTblBuild, SeqTblProbe})
      && out_err_i;
  assign full_now = (state_q == SeqBuildEnd) && hash_full_i && (desc_q.scratch_lines == '0);
  assign grace_err_now = (state_q == SeqGrace) && grace_err_valid_i;
  assign tbl_err_now = (state_q inside {SeqPred, SeqTblBuild, SeqTblProbe}) && tbl_done_i
      && tbl_fail_i;

  // Page errors name the table column behind the slot
  assign pd_slot = pd_err_detail_i[3:0];
  assign pd_col = probe_side_q ? probe_slot_col_i[ColSlotW'(pd_slot)]
                               : build_slot_col_i[ColSlotW'(pd_slot)];

  // Same-cycle errors are taken in this order
  always_comb begin
    hard_now = 1'b1;
    err_now  = '{code: ErrNone, detail: '0};
    if (tbl_err_now) begin
      err_now = tbl_err_i;
    end else if (rd_err_now) begin
      err_now = '{code: ErrReadResp, detail: axi_detail(rd_err_i.addr, rd_err_i.resp)};
    end else if (wr_err_now) begin
      err_now = '{code: ErrWriteResp, detail: axi_detail(wr_err_i.addr, wr_err_i.resp)};
    end else if (pd_err_now) begin
      err_now.code   = ErrPageFormat;
      err_now.detail = {16'd0, pd_err_detail_i[47:16], 7'd0, probe_side_q, 4'd0, pd_col};
    end else if (full_now) begin
      err_now = '{code: ErrTableFull, detail: 64'(hash_full_row_i)};
    end else if (grace_err_now) begin
      err_now = grace_err_i;
    end else if (abort_now) begin
      err_now = '{code: ErrAborted, detail: '0};
    end else if (out_err_now) begin
      err_now  = '{code: ErrOutOverflow, detail: '0};
      hard_now = 1'b0;
    end else begin
      hard_now = 1'b0;
    end
  end

  // Wait for the job clients of qae_axi
  logic job_idle;
  logic all_out_done;

  assign job_idle = rd_idle_i[RdPagedec] && rd_idle_i[RdSpill] && rd_idle_i[RdMerge]
      && wr_idle_i[WrOut] && wr_idle_i[WrPart];
  assign all_out_done = (out_dones_q == phases_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= SeqIdle;
      desc_q          <= '0;
      queue_q         <= '0;
      index_q         <= '0;
      err_q           <= 1'b0;
      hard_q          <= 1'b0;
      err_info_q      <= '{code: ErrNone, detail: '0};
      rows_in_low_q   <= '0;
      rows_in_high_q  <= '0;
      rows_in_carry_q <= 1'b0;
      rec_shift_q     <= 3'd3;
      phases_q        <= '0;
      out_dones_q     <= '0;
      pd_done_q       <= 1'b0;
      hash_done_q     <= 1'b0;
      settle_q        <= '0;
      flush_step_q    <= '0;
      probe_side_q    <= 1'b0;
      notin_empty_q   <= 1'b0;
      tbl_start_o     <= 1'b0;
      tbl_side_o      <= 1'b0;
      tbl_pred_o      <= 1'b0;
      axi_abort_o     <= 1'b0;
      cnt_clear_o     <= 1'b0;
      flush_o         <= 1'b0;
      pd_start_o      <= 1'b0;
      pd_cfg_o        <= '0;
      filter_cfg_o    <= '0;
      kn_cfg_o        <= '0;
      bloom_clear_o   <= 1'b0;
      bloom_cfg_o     <= '0;
      hash_clear_o    <= 1'b0;
      hash_start_o    <= 1'b0;
      hash_phase_o    <= PhaseIdle;
      hash_cfg_o      <= '0;
      out_start_o     <= 1'b0;
      out_cfg_o       <= '0;
      sort_start_o    <= 1'b0;
      grace_start_o   <= 1'b0;
    end else begin
      tbl_start_o <= 1'b0;
      axi_abort_o <= 1'b0;
      cnt_clear_o <= 1'b0;
      pd_start_o <= 1'b0;
      hash_clear_o <= 1'b0;
      bloom_clear_o <= 1'b0;
      hash_start_o <= 1'b0;
      out_start_o <= 1'b0;
      sort_start_o <= 1'b0;
      grace_start_o <= 1'b0;

      // Job counters
      // The carry into the upper word lands a cycle late, long before the
      // completion reads the count
      rows_in_carry_q <= 1'b0;
      if (state_q != SeqIdle && state_q != SeqFlush && (state_q != SeqGrace || grace_count_i)) begin
        {rows_in_carry_q, rows_in_low_q} <= {1'b0, rows_in_low_q} + 33'(pd_rows_i);
      end
      if (rows_in_carry_q) rows_in_high_q <= rows_in_high_q + 1'b1;
      if (out_done_i && active) out_dones_q <= out_dones_q + 1'b1;
      if (grace_phase_i) phases_q <= phases_q + 1'b1;
      if (pd_done_i) pd_done_q <= 1'b1;
      if (hash_done_i || sort_done_i) hash_done_q <= 1'b1;

      // First error wins
      if (err_now.code != ErrNone && !err_q) begin
        err_q      <= 1'b1;
        err_info_q <= err_now;
      end
      if (hard_now && !hard_q) begin
        hard_q       <= 1'b1;
        flush_o      <= 1'b1;
        axi_abort_o  <= 1'b1;
        flush_step_q <= '0;
        settle_q     <= '0;
        state_q      <= SeqFlush;
      end

      unique case (state_q)
        SeqIdle: begin
          if (start_i) begin
            desc_q <= desc_i;
            queue_q <= queue_i;
            index_q <= ring_index_i;
            err_q <= 1'b0;
            hard_q <= 1'b0;
            err_info_q <= '{code: ErrNone, detail: '0};
            rows_in_low_q <= '0;
            rows_in_high_q <= '0;
            rows_in_carry_q <= 1'b0;
            rec_shift_q <= record_bytes_shift(desc_i.opcode, desc_i.fmt);
            phases_q <= '0;
            out_dones_q <= '0;
            probe_side_q <= 1'b0;
            notin_empty_q <= 1'b0;
            out_cfg_o.base <= desc_i.out_base;
            out_cfg_o.limit_bytes <= AxiAddrW'({desc_i.out_lines, LineShift'(0)});
            out_cfg_o.fmt   <= (desc_i.opcode inside {OpJoinSemi, OpJoinAnti, OpJoinNotIn})
                ? FmtRowId : out_fmt_e'(desc_i.fmt);
            out_cfg_o.sort_job <= desc_i.opcode == OpSort;
            out_cfg_o.sort_fmt <= sort_fmt_e'(desc_i.fmt);
            hash_clear_o <= 1'b1;
            bloom_clear_o <= 1'b1;
            bloom_cfg_o <= '0;
            out_start_o <= 1'b1;
            cnt_clear_o <= 1'b1;
            state_q <= SeqInit;
          end
        end

        // Predicates and table descriptors while the table and filter clear
        SeqInit: begin
          if (!hard_now) begin
            tbl_start_o <= 1'b1;
            tbl_side_o  <= 1'b0;
            if (desc_q.pred_count != '0) begin
              tbl_pred_o <= 1'b1;
              state_q    <= SeqPred;
            end else begin
              tbl_pred_o <= 1'b0;
              state_q    <= SeqTblBuild;
            end
          end
        end
        SeqPred: begin
          if (tbl_done_i && !hard_now) begin
            tbl_start_o <= 1'b1;
            tbl_side_o  <= 1'b0;
            tbl_pred_o  <= 1'b0;
            state_q     <= SeqTblBuild;
          end
        end
        SeqTblBuild: begin
          if (tbl_done_i && !hard_now) begin
            // A sort has no probe table
            tbl_start_o <= !sort;
            tbl_side_o  <= 1'b1;
            tbl_pred_o  <= 1'b0;
            state_q     <= sort ? SeqClearWait : SeqTblProbe;
          end
        end
        SeqTblProbe: begin
          if (tbl_done_i && !hard_now) state_q <= SeqClearWait;
        end
        SeqClearWait: begin
          if (hash_ready_i && bloom_ready_i && !hard_now) begin
            probe_side_q <= 1'b0;
            state_q      <= SeqBuildCfg;
          end
        end

        // Build
        SeqBuildCfg: begin
          if (!hard_now) begin
            pd_cfg_o     <= build_scan_i;
            filter_cfg_o <= build_filter_i;
            kn_cfg_o     <= kn_cfg;
            bloom_cfg_o  <= '{set: desc_q.bloom, test: 1'b0};
            hash_cfg_o   <= hash_cfg;
            hash_phase_o <= PhaseBuild;
            pd_start_o   <= 1'b1;
            hash_start_o <= !sort;
            sort_start_o <= sort;
            phases_q     <= phases_q + 1'b1;
            pd_done_q    <= 1'b0;
            hash_done_q  <= 1'b0;
            state_q      <= SeqBuild;
          end
        end
        SeqBuild: begin
          if (pd_done_q && hash_done_q && !hard_now) state_q <= SeqBuildEnd;
        end
        SeqBuildEnd: begin
          if (!hard_now) begin
            notin_empty_q <= (hash_build_rows_i == '0);
            if (sort || (notin && hash_build_null_i)) begin
              state_q <= SeqDrain;
            end else if (hash_full_i) begin
              grace_start_o <= 1'b1;
              state_q       <= SeqGrace;
            end else begin
              probe_side_q <= 1'b1;
              state_q      <= SeqProbeCfg;
            end
          end
        end

        // Probe
        SeqProbeCfg: begin
          if (!hard_now) begin
            pd_cfg_o     <= probe_scan_i;
            filter_cfg_o <= probe_filter_i;
            kn_cfg_o     <= kn_cfg;
            bloom_cfg_o  <= '{set: 1'b0, test: desc_q.bloom};
            hash_cfg_o   <= hash_cfg;
            hash_phase_o <= PhaseProbe;
            pd_start_o   <= 1'b1;
            hash_start_o <= 1'b1;
            phases_q     <= phases_q + 1'b1;
            pd_done_q    <= 1'b0;
            hash_done_q  <= 1'b0;
            state_q      <= SeqProbe;
          end
        end
        SeqProbe: begin
          if (pd_done_q && hash_done_q && !hard_now) begin
            if (outer_scan) begin
              hash_phase_o <= PhaseScan;
              hash_start_o <= 1'b1;
              phases_q     <= phases_q + 1'b1;
              hash_done_q  <= 1'b0;
              state_q      <= SeqScan;
            end else begin
              state_q <= SeqDrain;
            end
          end
        end

        // Right and full outer scan of unmatched build rows
        SeqScan: begin
          if (hash_done_q && !hard_now) state_q <= SeqDrain;
        end

        // Grace partitioning loads the configuration of the table it reads
        SeqGrace: begin
          probe_side_q <= grace_pd_side_i;
          if (grace_pd_start_i && !hard_now) begin
            pd_cfg_o <= probe_side_q ? probe_scan_i : build_scan_i;
            filter_cfg_o <= probe_side_q ? probe_filter_i : build_filter_i;
            kn_cfg_o <= kn_cfg;
            bloom_cfg_o <= '{
                set: desc_q.bloom && !probe_side_q,
                test: desc_q.bloom && probe_side_q
            };
            pd_start_o <= 1'b1;
            pd_done_q <= 1'b0;
          end
          if (grace_done_i && !hard_now) state_q <= SeqDrain;
        end

        // Every phase's output handed over and acknowledged
        SeqDrain: begin
          if (!hard_now) begin
            if (all_out_done && job_idle) begin
              settle_q <= settle_q + 1'b1;
              if (settle_q == SettleW'(SettleCycles - 1)) begin
                settle_q <= '0;
                state_q  <= SeqCplReq;
              end
            end else begin
              settle_q <= '0;
            end
          end
        end

        // Stop the job and wait until none of its transfers is left
        SeqFlush: begin
          if (flush_step_q != 2'd3) flush_step_q <= flush_step_q + 1'b1;
          if (flush_step_q == 2'd3) begin
            if (job_idle && !tbl_busy_i) begin
              settle_q <= settle_q + 1'b1;
              if (settle_q == SettleW'(SettleCycles - 1)) begin
                settle_q <= '0;
                flush_o  <= 1'b0;
                state_q  <= SeqCplReq;
              end
            end else begin
              settle_q <= '0;
            end
          end
        end

        SeqCplReq: begin
          if (cpl_take_i) state_q <= SeqCplWait;
        end
        SeqCplWait: begin
          if (cpl_done_i) state_q <= SeqIdle;
        end
        default: state_q <= SeqIdle;
      endcase
    end
  end

  // Records never straddle a line, so the result writer's W bytes give the
  // records written, including those of a stopped job whose unsent bursts
  // qae_axi dropped
  assign rows_written = bytes_out_i >> rec_shift_q;

  // Completion record
  always_comb begin
    cpl_req = '0;
    cpl_req.rec.tag = desc_q.tag;
    cpl_req.rec.queue_id = queue_q;
    cpl_req.rec.ring_index = index_q;
    cpl_req.rec.status = err_info_q.code;
    cpl_req.rec.err_detail = err_info_q.detail;
    cpl_req.rec.rows_in = {rows_in_high_q, rows_in_low_q};
    cpl_req.rec.rows_out = rows_written;
    cpl_req.rec.bytes_read = bytes_rd_i;
    cpl_req.rec.bytes_written = bytes_wr_i;
    cpl_req.rec.parts_spilled = grace_parts_i;
    cpl_req.rejected = 1'b0;
  end

  // Held back in a cycle that changes the record or starts a flush
  assign cpl_valid_o = (state_q == SeqCplReq) && !(hard_now && !hard_q)
      && !((err_now.code != ErrNone) && !err_q);
  assign cpl_req_o = cpl_req;

  assign idle_o = (state_q == SeqIdle);
  assign running_o = (state_q != SeqIdle);
  assign queue_o = queue_q;
  assign failing_o = running_o && err_q;
  assign tbl_desc_o = desc_q;
  assign grace_o = (state_q == SeqGrace);
  assign out_idle_o = all_out_done;

  // Assertions
  `QAE_ASSERT(seq_one_job, start_i |-> (state_q == SeqIdle))
  `QAE_ASSERT(seq_flush_ending, flush_o == (state_q == SeqFlush))
  `QAE_ASSERT(seq_abort_in_flush, axi_abort_o |-> flush_o)
  `QAE_ASSERT(seq_cpl_after_out_idle, cpl_take_i |-> (wr_idle_i[WrOut] && wr_idle_i[WrPart]))
  `QAE_ASSERT(seq_cpl_after_out_done, (cpl_take_i && !hard_q) |-> all_out_done)
  `QAE_ASSERT(seq_pd_start_idle, pd_start_o |-> !flush_o)
  // The phase counts wrap on a long chunked join, so they are compared modulo
  `QAE_ASSERT(seq_out_dones_bounded,
              PhaseCntW'(phases_q - out_dones_q) < PhaseCntW'(1 << (PhaseCntW - 1)))
  `QAE_ASSERT_KNOWN(seq_starts_known, {pd_start_o, hash_start_o, out_start_o, hash_clear_o, flush_o
                    })
  `QAE_ASSERT(seq_rows_in_settled, (state_q == SeqCplReq) |-> !rows_in_carry_q)
  `QAE_ASSERT(seq_rows_out_sent, (state_q == SeqCplReq && !hard_q) |-> (rows_written == out_rows_i))
  `QAE_ASSERT(seq_bloom_one_mode, !(bloom_cfg_o.set && bloom_cfg_o.test))
  `QAE_ASSERT(seq_clear_before_build, (state_q == SeqBuildCfg) |-> (hash_ready_i && bloom_ready_i))
  `QAE_COVER(seq_abort, abort_now && !err_q)
  `QAE_COVER(seq_pred_read, (state_q == SeqPred) && tbl_done_i && !tbl_fail_i)
  `QAE_COVER(seq_overflow_then_hard, hard_now && err_q && (err_info_q.code == ErrOutOverflow))
  `QAE_COVER(seq_notin_skip, (state_q == SeqBuildEnd) && notin && hash_build_null_i && !hash_full_i)

endmodule
