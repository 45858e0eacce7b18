// Grace join sequencer
//
// Takes over from the job sequencer when the build has filled the table. The
// table is cleared, and the build table, read again in whole, and the probe
// table are partitioned into 64 level-0 pairs. Runs of
// neighbouring pairs whose build rows surely fit are joined together as one
// batch: their build partitions are reloaded into the table as one build
// phase, their probe partitions streamed as one probe phase, and right and
// full outer joins then scan. A single pair that fills the table is split at
// level 1, and a level-1 pair that fills it again is joined in chunks.
module qae_cmd_grace
  import qae_pkg::*;
  import qae_cmd_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        clear_i,
    input  logic                        start_i,
    input  opcode_e                     opcode_i,
    input  logic       [  AxiAddrW-1:0] scratch_base_i,
    input  logic       [          31:0] scratch_lines_i,
    input  hash_cfg_t                   hash_cfg_i,
    output hash_cfg_t                   hash_cfg_o,
    input  logic                        out_idle_i,
    output logic                        done_o,
    output logic                        err_valid_o,
    output job_err_t                    err_o,
    output logic                        count_rows_o,
    output logic                        phase_o,
    output logic       [          31:0] parts_spilled_o,
    // Table reads
    output logic                        pd_start_o,
    output logic                        pd_side_o,
    input  logic                        pd_done_i,
    // Hash table
    output logic                        hash_clear_o,
    input  logic                        hash_ready_i,
    output logic                        hash_start_o,
    output phase_e                      hash_phase_o,
    input  logic                        hash_done_i,
    input  logic                        hash_full_i,
    input  row_id_t                     hash_full_row_i,
    // Partitioning
    output logic                        part_cmd_valid_o,
    input  logic                        part_cmd_ready_i,
    output part_cmd_t                   part_cmd_o,
    input  logic                        part_done_i,
    input  err_code_e                   part_status_i,
    input  logic       [  AxiAddrW-1:0] part_alloc_end_i,
    output logic                        dir_req_o,
    output logic                        dir_level_o,
    output logic                        dir_side_o,
    output logic       [PartDigitW-1:0] dir_part_o,
    input  logic                        dir_valid_i,
    input  spill_src_t                  dir_src_i,
    input  logic                        part_wr_idle_i,
    // Partition reload
    output logic                        reload_start_o,
    output logic                        reload_add_o,
    output logic                        reload_more_o,
    output spill_src_t                  reload_src_o,
    input  logic                        reload_add_ready_i,
    input  logic                        reload_done_i,
    input  logic                        reload_busy_i,
    input  logic                        reload_err_i,
    // Stream routing
    output logic       [           1:0] route_part_source_o,
    output logic                        route_hash_reload_o,
    output logic                        route_seek_o,
    output logic                        route_emit_o,
    output logic                        route_skip_o,
    output row_id_t                     route_skip_row_o,
    input  logic                        null_seen_i,
    // Probe match bitmap of a chunked join
    output logic                        chunk_bitmap_o,
    output logic                        chunk_first_o,
    output logic                        chunk_last_o,
    output logic                        chunk_emit_match_o,
    output logic                        chunk_emit_unmatched_o
);

  `include "qae_assert.svh"

  localparam logic [1:0] FromNone = 2'd0;
  localparam logic [1:0] FromTable = 2'd1;
  localparam logic [1:0] FromReload = 2'd3;
  localparam logic [PartDigitW-1:0] LastPart = PartDigitW'(PartFanout - 1);
  // Probe rows of a chunked pair that the match bitmap can hold
  localparam int unsigned BitmapRows = 32768;

  typedef enum logic [4:0] {
    GrIdle,
    GrSettle,
    GrTableClear,
    GrPartClear,
    GrPassStart,
    GrPassWait,
    GrAlloc,
    GrFlush,
    GrWrites,
    GrPlanBuild,
    GrPlanProbe,
    GrPlanCheck,
    GrPlanDone,
    GrLoadDir,
    GrLoadStart,
    GrLoadWait,
    GrScan,
    GrBatchEnd,
    GrChunkNext,
    GrBatchNext,
    GrReloadErr,
    GrDone
  } grace_state_e;

  // Probe passes of a batch. A chunk runs a match pass for the pairs and a
  // bitmap pass that gives one result per probe row.
  typedef enum logic [1:0] {
    PassJob,
    PassMatch,
    PassBitmap
  } probe_pass_e;

  grace_state_e                  state_q;
  logic                          level_q;
  logic                          side_q;
  logic                          scatter_q;
  logic         [PartDigitW-1:0] first_q;
  logic         [PartDigitW-1:0] last_q;
  logic         [PartDigitW-1:0] plan_q;
  logic                          plan_end_q;
  logic         [          33:0] bound_sum_q;
  logic                          batch_build_q;
  logic                          batch_probe_q;
  logic         [PartDigitW-1:0] load_q;
  logic                          load_probe_q;
  logic                          load_started_q;
  logic         [PartDigitW-1:0] dir_part_q;
  logic         [PartDigitW-1:0] outer_pair_q;
  spill_src_t                    load_src_q;
  spill_src_t                    plan_build_src_q;
  spill_src_t                    plan_probe_src_q;
  spill_src_t                    first_build_src_q;
  spill_src_t                    first_probe_src_q;
  spill_src_t                    outer_build_src_q;
  spill_src_t                    outer_probe_src_q;
  logic                          chunk_q;
  logic                          chunk_first_q;
  logic                          chunk_last_q;
  row_id_t                       chunk_row_q;
  probe_pass_e                   pass_q;
  logic         [           2:0] clear_wait_q;
  logic                          null_seen_q;
  logic                          pd_done_q;
  logic                          hash_done_q;
  logic                          part_done_q;
  logic                          reload_done_q;
  logic                          reload_err_q;
  logic                          reload_probe_q;
  logic                          issued_q;
  logic                          emit_wait_q;
  logic         [           2:0] wait_q;
  logic         [          31:0] parts_q;
  row_id_t                       full_row_q;
  logic         [  AxiAddrW-1:0] limit_q;
  logic         [          24:0] limit_low_q;

  // Join kind
  logic                          outer_scan;
  logic                          notin;
  logic                          build_only_matches;
  logic                          chunk_matches;
  logic                          chunk_bitmap;

  assign outer_scan = opcode_i inside {OpJoinRightOuter, OpJoinFullOuter};
  assign notin = opcode_i == OpJoinNotIn;
  assign build_only_matches = opcode_i inside {OpJoinInner, OpJoinSemi, OpJoinRightOuter};
  assign chunk_matches = opcode_i inside {
      OpJoinInner, OpJoinLeftOuter, OpJoinRightOuter, OpJoinFullOuter
  };
  assign chunk_bitmap = opcode_i inside {
      OpJoinLeftOuter, OpJoinFullOuter, OpJoinSemi, OpJoinAnti, OpJoinNotIn
  };

  // Table configuration of the probe passes of a chunk
  always_comb begin
    hash_cfg_o = hash_cfg_i;
    if (pass_q == PassMatch) begin
      hash_cfg_o.emit_match = 1'b1;
      hash_cfg_o.first_match_only = 1'b0;
      hash_cfg_o.emit_unmatched_probe = 1'b0;
      hash_cfg_o.keep_null_probe = 1'b0;
    end else if (pass_q == PassBitmap) begin
      hash_cfg_o.emit_match = 1'b0;
      hash_cfg_o.first_match_only = 1'b1;
      hash_cfg_o.emit_unmatched_probe = 1'b1;
      hash_cfg_o.keep_null_probe = 1'b0;
      hash_cfg_o.set_match_bits = 1'b0;
    end
  end

  // Scratch limit, added in two halves
  logic [37:0] scratch_bytes;

  assign scratch_bytes = {scratch_lines_i, 6'd0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_low_q <= '0;
      limit_q     <= '0;
    end else begin
      limit_low_q <= {1'b0, scratch_base_i[23:0]} + {1'b0, scratch_bytes[23:0]};
      limit_q <= {
        scratch_base_i[47:24] + {10'd0, scratch_bytes[37:24]} + 24'(limit_low_q[24]),
        limit_low_q[23:0]
      };
    end
  end

  // Source of the current pass
  logic table_pass;
  logic emit_pass;

  assign table_pass = !level_q;
  assign emit_pass  = table_pass && scatter_q;

  // Batch planning. A key of n rows takes at most 1.6 n entries (five rows
  // take a key entry and stripes of one, two and four), so r rows never need
  // more than r + ceil(r / 2) + ceil(r / 8) entries. A batch of more than one
  // pair therefore never fills the table.
  logic [33:0] plan_bound;
  logic [33:0] plan_sum;
  logic        plan_fits;
  logic        batch_empty;

  assign plan_bound = {2'd0, plan_build_src_q.records}
      + {3'd0, plan_build_src_q.records[31:1]} + 34'(plan_build_src_q.records[0])
      + {5'd0, plan_build_src_q.records[31:3]} + 34'(plan_build_src_q.records[2:0] != '0);
  assign plan_sum = bound_sum_q + plan_bound;
  assign plan_fits = (plan_q == first_q) || (plan_sum <= 34'(hash_cfg_i.capacity));
  assign batch_empty = (!batch_build_q && (!batch_probe_q || build_only_matches))
      || (!batch_probe_q && !outer_scan);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= GrIdle;
      level_q             <= 1'b0;
      side_q              <= 1'b0;
      scatter_q           <= 1'b0;
      first_q             <= '0;
      last_q              <= '0;
      plan_q              <= '0;
      plan_end_q          <= 1'b0;
      bound_sum_q         <= '0;
      batch_build_q       <= 1'b0;
      batch_probe_q       <= 1'b0;
      load_q              <= '0;
      load_probe_q        <= 1'b0;
      load_started_q      <= 1'b0;
      dir_part_q          <= '0;
      outer_pair_q        <= '0;
      load_src_q          <= '0;
      plan_build_src_q    <= '0;
      plan_probe_src_q    <= '0;
      first_build_src_q   <= '0;
      first_probe_src_q   <= '0;
      outer_build_src_q   <= '0;
      outer_probe_src_q   <= '0;
      chunk_q             <= 1'b0;
      chunk_first_q       <= 1'b0;
      chunk_last_q        <= 1'b0;
      chunk_row_q         <= '0;
      pass_q              <= PassJob;
      clear_wait_q        <= '0;
      null_seen_q         <= 1'b0;
      pd_done_q           <= 1'b0;
      hash_done_q         <= 1'b0;
      part_done_q         <= 1'b0;
      reload_done_q       <= 1'b0;
      reload_err_q        <= 1'b0;
      reload_probe_q      <= 1'b0;
      issued_q            <= 1'b0;
      emit_wait_q         <= 1'b0;
      wait_q              <= '0;
      parts_q             <= '0;
      full_row_q          <= '0;
      done_o              <= 1'b0;
      err_valid_o         <= 1'b0;
      err_o               <= '{code: ErrNone, detail: '0};
      count_rows_o        <= 1'b0;
      phase_o             <= 1'b0;
      pd_start_o          <= 1'b0;
      hash_clear_o        <= 1'b0;
      hash_start_o        <= 1'b0;
      hash_phase_o        <= PhaseIdle;
      part_cmd_valid_o    <= 1'b0;
      part_cmd_o          <= '0;
      dir_req_o           <= 1'b0;
      dir_side_o          <= 1'b0;
      reload_start_o      <= 1'b0;
      reload_add_o        <= 1'b0;
      reload_more_o       <= 1'b0;
      reload_src_o        <= '0;
      route_part_source_o <= FromNone;
      route_hash_reload_o <= 1'b0;
      route_seek_o        <= 1'b0;
      route_emit_o        <= 1'b0;
      route_skip_o        <= 1'b0;
    end else if (flush_i || clear_i) begin
      state_q <= GrIdle;
      if (clear_i) parts_q <= '0;
      chunk_q             <= 1'b0;
      pass_q              <= PassJob;
      done_o              <= 1'b0;
      err_valid_o         <= 1'b0;
      count_rows_o        <= 1'b0;
      phase_o             <= 1'b0;
      pd_start_o          <= 1'b0;
      hash_clear_o        <= 1'b0;
      hash_start_o        <= 1'b0;
      part_cmd_valid_o    <= 1'b0;
      dir_req_o           <= 1'b0;
      reload_start_o      <= 1'b0;
      reload_add_o        <= 1'b0;
      route_part_source_o <= FromNone;
      route_hash_reload_o <= 1'b0;
      route_seek_o        <= 1'b0;
      route_emit_o        <= 1'b0;
      route_skip_o        <= 1'b0;
    end else begin
      done_o         <= 1'b0;
      phase_o        <= 1'b0;
      pd_start_o     <= 1'b0;
      hash_clear_o   <= 1'b0;
      hash_start_o   <= 1'b0;
      dir_req_o      <= 1'b0;
      reload_start_o <= 1'b0;
      reload_add_o   <= 1'b0;

      if (pd_done_i) pd_done_q <= 1'b1;
      if (hash_done_i) hash_done_q <= 1'b1;
      if (part_done_i) part_done_q <= 1'b1;
      if (reload_done_i) begin
        reload_done_q <= 1'b1;
        if (reload_err_i) reload_err_q <= 1'b1;
      end
      if (null_seen_i) null_seen_q <= 1'b1;
      if (part_cmd_valid_o && part_cmd_ready_i) part_cmd_valid_o <= 1'b0;
      if (clear_wait_q != '0) clear_wait_q <= clear_wait_q - 3'd1;

      unique case (state_q)
        GrIdle: begin
          if (start_i) begin
            level_q      <= 1'b0;
            side_q       <= 1'b0;
            null_seen_q  <= 1'b0;
            reload_err_q <= 1'b0;
            chunk_q      <= 1'b0;
            pass_q       <= PassJob;
            full_row_q   <= hash_full_row_i;
            err_valid_o  <= 1'b0;
            count_rows_o <= 1'b0;
            wait_q       <= '0;
            state_q      <= GrSettle;
          end
        end

        // Results of the overflowing build out, scratch limit formed. The
        // table contents are the build rows before the overflow row, which
        // the build side reads again, so the table is cleared at once.
        GrSettle: begin
          if (wait_q != 3'd7) wait_q <= wait_q + 3'd1;
          if (wait_q == 3'd7 && out_idle_i) begin
            hash_clear_o <= 1'b1;
            clear_wait_q <= 3'd4;
            issued_q <= 1'b0;
            state_q <= GrPartClear;
          end
        end

        // The clear sweep drops ready a cycle after the pulse
        GrTableClear: begin
          if (!issued_q) begin
            hash_clear_o <= 1'b1;
            issued_q     <= 1'b1;
            wait_q       <= '0;
          end else begin
            if (wait_q != 3'd3) wait_q <= wait_q + 3'd1;
            if (wait_q == 3'd3 && hash_ready_i) begin
              issued_q <= 1'b0;
              state_q  <= GrPartClear;
            end
          end
        end

        // One side: clear, histogram, allocate, scatter, flush
        GrPartClear: begin
          if (!issued_q) begin
            part_cmd_valid_o <= 1'b1;
            part_cmd_o <= '{
                op: PartOpClear,
                level: level_q,
                side: side_q,
                region_base: '0,
                region_limit: '0
            };
            part_done_q <= 1'b0;
            issued_q <= 1'b1;
          end else if (part_done_q) begin
            issued_q  <= 1'b0;
            scatter_q <= 1'b0;
            state_q   <= GrPassStart;
          end
        end

        GrPassStart: begin
          if (!table_pass && reload_busy_i) begin
            state_q <= GrPassStart;
          end else begin
            part_cmd_valid_o <= 1'b1;
            part_cmd_o <= '{
                op: scatter_q ? PartOpScatter : PartOpHistogram,
                level: level_q,
                side: side_q,
                region_base: '0,
                region_limit: '0
            };
            part_done_q <= 1'b0;
            pd_done_q <= 1'b0;
            hash_done_q <= 1'b0;
            reload_done_q <= 1'b0;
            emit_wait_q <= emit_pass;
            route_skip_o <= !side_q;
            route_emit_o <= emit_pass;
            if (table_pass) begin
              route_part_source_o <= FromTable;
              pd_start_o <= 1'b1;
              count_rows_o <= side_q && !scatter_q;
              phase_o <= emit_pass;
            end else begin
              route_part_source_o <= FromReload;
              reload_src_o <= side_q ? outer_probe_src_q : outer_build_src_q;
              reload_probe_q <= side_q;
              reload_more_o <= 1'b0;
              reload_start_o <= 1'b1;
            end
            wait_q  <= '0;
            state_q <= GrPassWait;
          end
        end

        // The emitter's eos must have reached qae_out before the route turns
        GrPassWait: begin
          if (wait_q != 3'd7) wait_q <= wait_q + 3'd1;
          if (part_done_q && wait_q == 3'd7 && (!emit_wait_q || out_idle_i) &&
              (table_pass ? pd_done_q : reload_done_q)) begin
            route_part_source_o <= FromNone;
            route_emit_o <= 1'b0;
            route_skip_o <= 1'b0;
            if (!table_pass && reload_err_q) begin
              wait_q  <= '0;
              state_q <= GrReloadErr;
            end else if (scatter_q) begin
              state_q <= GrFlush;
            end else if (!level_q && !side_q && notin && null_seen_q) begin
              // NOT IN with a null build key after the overflow row: no result
              state_q <= GrDone;
            end else begin
              state_q <= GrAlloc;
            end
          end
        end

        GrAlloc: begin
          if (!issued_q) begin
            part_cmd_valid_o <= 1'b1;
            part_cmd_o <= '{
                op: PartOpAllocate,
                level: level_q,
                side: side_q,
                region_base: (!level_q && !side_q) ? scratch_base_i : part_alloc_end_i,
                region_limit: limit_q
            };
            part_done_q <= 1'b0;
            issued_q <= 1'b1;
          end else if (part_done_q) begin
            issued_q <= 1'b0;
            if (part_status_i == ErrScratchOverflow) begin
              err_valid_o <= 1'b1;
              err_o <= '{code: ErrScratchOverflow, detail: '0};
              state_q <= GrIdle;
            end else begin
              scatter_q <= 1'b1;
              state_q   <= GrPassStart;
            end
          end
        end

        GrFlush: begin
          if (!issued_q) begin
            part_cmd_valid_o <= 1'b1;
            part_cmd_o <= '{
                op: PartOpFlush,
                level: level_q,
                side: side_q,
                region_base: '0,
                region_limit: '0
            };
            part_done_q <= 1'b0;
            issued_q <= 1'b1;
          end else if (part_done_q) begin
            issued_q <= 1'b0;
            if (!side_q) begin
              side_q  <= 1'b1;
              state_q <= GrPartClear;
            end else begin
              wait_q  <= '0;
              state_q <= GrWrites;
            end
          end
        end

        // Every scratch write answered before a region is read back
        GrWrites: begin
          if (part_wr_idle_i) begin
            if (wait_q != 3'd7) wait_q <= wait_q + 3'd1;
          end else begin
            wait_q <= '0;
          end
          if (part_wr_idle_i && wait_q == 3'd7) begin
            route_hash_reload_o <= 1'b1;
            first_q <= '0;
            plan_q <= '0;
            bound_sum_q <= '0;
            batch_build_q <= 1'b0;
            batch_probe_q <= 1'b0;
            state_q <= GrPlanBuild;
          end
        end

        // Batch planning, one pair per directory read of each side
        GrPlanBuild: begin
          if (!issued_q) begin
            dir_req_o  <= 1'b1;
            dir_side_o <= 1'b0;
            dir_part_q <= plan_q;
            issued_q   <= 1'b1;
          end else if (dir_valid_i) begin
            plan_build_src_q <= dir_src_i;
            issued_q <= 1'b0;
            state_q <= GrPlanProbe;
          end
        end
        GrPlanProbe: begin
          if (!issued_q) begin
            dir_req_o  <= 1'b1;
            dir_side_o <= 1'b1;
            issued_q   <= 1'b1;
          end else if (dir_valid_i) begin
            plan_probe_src_q <= dir_src_i;
            issued_q <= 1'b0;
            state_q <= GrPlanCheck;
          end
        end
        GrPlanCheck: begin
          if (plan_fits) begin
            bound_sum_q <= plan_sum;
            last_q <= plan_q;
            if (plan_build_src_q.records != '0) begin
              batch_build_q <= 1'b1;
              parts_q <= parts_q + 32'd1;
            end
            if (plan_probe_src_q.records != '0) batch_probe_q <= 1'b1;
            if (plan_q == first_q) begin
              first_build_src_q <= plan_build_src_q;
              first_probe_src_q <= plan_probe_src_q;
            end
            if (plan_q == LastPart) begin
              plan_end_q <= 1'b1;
              state_q <= GrPlanDone;
            end else begin
              plan_q  <= plan_q + 1'b1;
              state_q <= GrPlanBuild;
            end
          end else begin
            plan_end_q <= 1'b0;
            state_q <= GrPlanDone;
          end
        end

        // A batch that can give no result is passed over
        GrPlanDone: begin
          if (batch_empty) begin
            state_q <= GrBatchNext;
          end else if (clear_wait_q == '0 && hash_ready_i) begin
            load_q <= first_q;
            load_probe_q <= 1'b0;
            load_started_q <= 1'b0;
            state_q <= GrLoadDir;
          end
        end

        // Partitions of a batch, reloaded as one stream into one phase. The
        // first starts the decoder and the others are added while it runs. A
        // partition without rows is passed over, but the last one is always
        // given, because the eos follows it.
        GrLoadDir: begin
          if (!issued_q) begin
            dir_req_o  <= 1'b1;
            dir_side_o <= load_probe_q;
            dir_part_q <= load_q;
            issued_q   <= 1'b1;
          end else if (dir_valid_i) begin
            load_src_q <= dir_src_i;
            issued_q   <= 1'b0;
            if (dir_src_i.records != '0 || load_q == last_q) begin
              state_q <= GrLoadStart;
            end else begin
              load_q <= load_q + 1'b1;
            end
          end
        end
        GrLoadStart: begin
          if (load_started_q ? reload_add_ready_i : !reload_busy_i) begin
            reload_start_o <= !load_started_q;
            reload_add_o   <= load_started_q;
            reload_more_o  <= load_q != last_q;
            reload_src_o   <= load_src_q;
            reload_probe_q <= load_probe_q;
            route_seek_o   <= chunk_q && !chunk_first_q && !load_probe_q;
            if (!load_started_q) begin
              load_started_q <= 1'b1;
              hash_phase_o <= load_probe_q ? PhaseProbe : PhaseBuild;
              hash_start_o <= 1'b1;
              phase_o <= 1'b1;
              hash_done_q <= 1'b0;
            end
            if (load_q != last_q) begin
              load_q  <= load_q + 1'b1;
              state_q <= GrLoadDir;
            end else begin
              state_q <= GrLoadWait;
            end
          end
        end

        GrLoadWait: begin
          if (hash_done_q && !reload_busy_i) begin
            if (reload_err_q) begin
              wait_q  <= '0;
              state_q <= GrReloadErr;
            end else if (!load_probe_q) begin
              load_q <= first_q;
              load_probe_q <= 1'b1;
              load_started_q <= 1'b0;
              pass_q <= PassJob;
              state_q <= GrLoadDir;
              if (chunk_q) begin
                chunk_row_q <= hash_full_row_i;
                chunk_last_q <= !hash_full_i;
                pass_q <= chunk_matches ? PassMatch : PassBitmap;
              end else if (hash_full_i && !level_q) begin
                // Split this pair at level 1, then go on with the next one
                route_hash_reload_o <= 1'b0;
                outer_pair_q <= first_q;
                outer_build_src_q <= first_build_src_q;
                outer_probe_src_q <= first_probe_src_q;
                level_q <= 1'b1;
                side_q <= 1'b0;
                issued_q <= 1'b0;
                state_q <= GrTableClear;
              end else if (hash_full_i && chunk_bitmap &&
                           first_probe_src_q.records > 32'(BitmapRows)) begin
                err_valid_o <= 1'b1;
                err_o <= '{code: ErrTableFull, detail: 64'(hash_full_row_i)};
                state_q <= GrIdle;
              end else if (hash_full_i) begin
                // The table holds the first chunk of this level-1 pair
                chunk_q <= 1'b1;
                chunk_first_q <= 1'b1;
                chunk_last_q <= 1'b0;
                chunk_row_q <= hash_full_row_i;
                pass_q <= chunk_matches ? PassMatch : PassBitmap;
              end
            end else if (pass_q == PassMatch && chunk_bitmap) begin
              load_q <= first_q;
              load_started_q <= 1'b0;
              pass_q <= PassBitmap;
              state_q <= GrLoadDir;
            end else begin
              pass_q <= PassJob;
              if (outer_scan) begin
                hash_phase_o <= PhaseScan;
                hash_start_o <= 1'b1;
                phase_o <= 1'b1;
                hash_done_q <= 1'b0;
                state_q <= GrScan;
              end else begin
                state_q <= GrBatchEnd;
              end
            end
          end
        end

        GrScan: begin
          if (hash_done_q) state_q <= GrBatchEnd;
        end

        // The table is cleared while the next batch is planned
        GrBatchEnd: begin
          hash_clear_o <= 1'b1;
          clear_wait_q <= 3'd4;
          if (chunk_q && !chunk_last_q) begin
            chunk_first_q <= 1'b0;
            state_q <= GrChunkNext;
          end else begin
            chunk_q <= 1'b0;
            state_q <= GrBatchNext;
          end
        end
        GrChunkNext: begin
          if (clear_wait_q == '0 && hash_ready_i) begin
            load_q <= first_q;
            load_probe_q <= 1'b0;
            load_started_q <= 1'b0;
            state_q <= GrLoadDir;
          end
        end

        GrBatchNext: begin
          bound_sum_q   <= '0;
          batch_build_q <= 1'b0;
          batch_probe_q <= 1'b0;
          if (!plan_end_q) begin
            first_q <= plan_q;
            state_q <= GrPlanBuild;
          end else if (level_q && outer_pair_q != LastPart) begin
            level_q <= 1'b0;
            first_q <= outer_pair_q + 1'b1;
            plan_q  <= outer_pair_q + 1'b1;
            state_q <= GrPlanBuild;
          end else begin
            state_q <= GrDone;
          end
        end

        // A broken group without a read error; a read error is reported
        // first by qae_axi and flushes us before we get here
        GrReloadErr: begin
          if (wait_q != 3'd7) wait_q <= wait_q + 3'd1;
          if (wait_q == 3'd7 && !reload_busy_i) begin
            err_valid_o <= 1'b1;
            err_o <= '{code: ErrPageFormat, detail: {55'd0, reload_probe_q, 8'd0}};
            state_q <= GrIdle;
          end
        end

        GrDone: begin
          route_hash_reload_o <= 1'b0;
          route_seek_o <= 1'b0;
          done_o <= 1'b1;
          state_q <= GrIdle;
        end
        default: state_q <= GrIdle;
      endcase
    end
  end

  assign dir_level_o = level_q;
  assign dir_part_o = dir_part_q;
  assign pd_side_o = side_q;
  assign parts_spilled_o = parts_q;
  assign route_skip_row_o = chunk_q ? chunk_row_q : full_row_q;
  assign chunk_bitmap_o = pass_q == PassBitmap;
  assign chunk_first_o = chunk_first_q;
  assign chunk_last_o = chunk_last_q;
  assign chunk_emit_match_o = opcode_i == OpJoinSemi;
  assign chunk_emit_unmatched_o = opcode_i inside {
      OpJoinLeftOuter, OpJoinFullOuter, OpJoinAnti, OpJoinNotIn
  };

  `QAE_ASSERT(GraceOneCommand,
              part_cmd_valid_o |-> state_q inside {GrPartClear, GrPassWait, GrAlloc, GrFlush})
  `QAE_ASSERT(GraceReloadIdle, reload_start_o |-> !reload_busy_i)
  `QAE_ASSERT(GraceAddReady, reload_add_o |-> reload_add_ready_i)
  `QAE_ASSERT(
      GraceBatchFits,
      (state_q == GrLoadWait && hash_done_q && !load_probe_q && hash_full_i) |-> (first_q == last_q))
  `QAE_ASSERT(GraceClearIdle, hash_clear_o |-> !hash_start_o)
  `QAE_ASSERT_KNOWN(GraceStateKnown, state_q)
  `QAE_COVER(GraceLevelOne, state_q == GrLoadWait && level_q)
  `QAE_COVER(GraceChunk, state_q == GrChunkNext)

endmodule
