// Grace join sequencer
//
// Takes over from the job sequencer when the build has filled the table. The
// table is cleared, and the build table, read again in whole, and the probe
// table are partitioned into 64 level-0 pairs, which qae_cmd_grace_pairs then
// joins. When it hands back a pair that fills the table on its own, both of
// its partitions are reloaded and partitioned again at level 1.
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
    output row_id_t                     chunk_segment_row_o,
    output row_id_t                     chunk_probe_rows_o,
    output logic                        chunk_emit_match_o,
    output logic                        chunk_emit_unmatched_o
);

  `include "qae_assert.svh"

  localparam logic [1:0] FromNone = 2'd0;
  localparam logic [1:0] FromTable = 2'd1;
  localparam logic [1:0] FromReload = 2'd3;

  typedef enum logic [3:0] {
    GrIdle,
    GrSettle,
    GrTableClear,
    GrPartClear,
    GrPassStart,
    GrPassWait,
    GrAlloc,
    GrFlush,
    GrWrites,
    GrPairs,
    GrReloadErr,
    GrDone
  } grace_state_e;

  grace_state_e                state_q;
  logic                        side_q;
  logic                        scatter_q;
  logic                        null_seen_q;
  logic                        pd_done_q;
  logic                        part_done_q;
  logic                        reload_done_q;
  logic                        reload_err_q;
  logic                        reload_probe_q;
  logic                        issued_q;
  logic                        emit_wait_q;
  logic         [         2:0] wait_q;
  row_id_t                     full_row_q;
  logic         [AxiAddrW-1:0] limit_q;
  logic         [        24:0] limit_low_q;
  logic                        side_hash_clear_q;
  logic                        side_phase_q;
  logic                        side_reload_start_q;
  logic                        side_reload_more_q;
  spill_src_t                  side_reload_src_q;
  logic                        pairs_start_q;

  // Pair walk
  logic                        job_start;
  logic                        level;
  logic                        pairs_done;
  logic                        pairs_split;
  logic                        pairs_fail;
  logic                        pairs_phase;
  logic                        pairs_hash_clear;
  logic                        pairs_reload_start;
  logic                        pairs_reload_more;
  spill_src_t                  pairs_reload_src;
  logic                        pairs_reload_probe;
  spill_src_t                  outer_build_src;
  spill_src_t                  outer_probe_src;
  logic                        chunk;
  row_id_t                     chunk_row;
  logic                        notin;

  assign notin = opcode_i == OpJoinNotIn;
  assign job_start = start_i && state_q == GrIdle;

  qae_cmd_grace_pairs u_pairs (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .flush_i               (flush_i),
      .clear_i               (clear_i),
      .job_start_i           (job_start),
      .start_i               (pairs_start_q),
      .opcode_i              (opcode_i),
      .hash_cfg_i            (hash_cfg_i),
      .hash_cfg_o            (hash_cfg_o),
      .reload_failed_i       (reload_err_q),
      .done_o                (pairs_done),
      .split_o               (pairs_split),
      .fail_o                (pairs_fail),
      .phase_o               (pairs_phase),
      .parts_spilled_o       (parts_spilled_o),
      .level_o               (level),
      .outer_build_src_o     (outer_build_src),
      .outer_probe_src_o     (outer_probe_src),
      .hash_clear_o          (pairs_hash_clear),
      .hash_ready_i          (hash_ready_i),
      .hash_start_o          (hash_start_o),
      .hash_phase_o          (hash_phase_o),
      .hash_done_i           (hash_done_i),
      .hash_full_i           (hash_full_i),
      .hash_full_row_i       (hash_full_row_i),
      .dir_req_o             (dir_req_o),
      .dir_side_o            (dir_side_o),
      .dir_part_o            (dir_part_o),
      .dir_valid_i           (dir_valid_i),
      .dir_src_i             (dir_src_i),
      .reload_start_o        (pairs_reload_start),
      .reload_add_o          (reload_add_o),
      .reload_more_o         (pairs_reload_more),
      .reload_src_o          (pairs_reload_src),
      .reload_probe_o        (pairs_reload_probe),
      .reload_add_ready_i    (reload_add_ready_i),
      .reload_busy_i         (reload_busy_i),
      .route_seek_o          (route_seek_o),
      .chunk_o               (chunk),
      .chunk_row_o           (chunk_row),
      .chunk_segment_row_o   (chunk_segment_row_o),
      .chunk_probe_rows_o    (chunk_probe_rows_o),
      .chunk_bitmap_o        (chunk_bitmap_o),
      .chunk_first_o         (chunk_first_o),
      .chunk_last_o          (chunk_last_o),
      .chunk_emit_match_o    (chunk_emit_match_o),
      .chunk_emit_unmatched_o(chunk_emit_unmatched_o)
  );

  // Shared outputs. The pair walk drives the reload only while we wait in
  // GrPairs, and every reload of a side pass starts from another state.
  assign hash_clear_o = side_hash_clear_q || pairs_hash_clear;
  assign phase_o = side_phase_q || pairs_phase;
  assign reload_start_o = side_reload_start_q || pairs_reload_start;
  assign reload_more_o = (state_q == GrPairs) ? pairs_reload_more : side_reload_more_q;
  assign reload_src_o = (state_q == GrPairs) ? pairs_reload_src : side_reload_src_q;
  assign dir_level_o = level;
  assign pd_side_o = side_q;
  assign route_skip_row_o = chunk ? chunk_row : full_row_q;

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

  assign table_pass = !level;
  assign emit_pass  = table_pass && scatter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= GrIdle;
      side_q              <= 1'b0;
      scatter_q           <= 1'b0;
      null_seen_q         <= 1'b0;
      pd_done_q           <= 1'b0;
      part_done_q         <= 1'b0;
      reload_done_q       <= 1'b0;
      reload_err_q        <= 1'b0;
      reload_probe_q      <= 1'b0;
      issued_q            <= 1'b0;
      emit_wait_q         <= 1'b0;
      wait_q              <= '0;
      full_row_q          <= '0;
      side_hash_clear_q   <= 1'b0;
      side_phase_q        <= 1'b0;
      side_reload_start_q <= 1'b0;
      side_reload_more_q  <= 1'b0;
      side_reload_src_q   <= '0;
      pairs_start_q       <= 1'b0;
      done_o              <= 1'b0;
      err_valid_o         <= 1'b0;
      err_o               <= '{code: ErrNone, detail: '0};
      count_rows_o        <= 1'b0;
      pd_start_o          <= 1'b0;
      part_cmd_valid_o    <= 1'b0;
      part_cmd_o          <= '0;
      route_part_source_o <= FromNone;
      route_hash_reload_o <= 1'b0;
      route_emit_o        <= 1'b0;
      route_skip_o        <= 1'b0;
    end else if (flush_i || clear_i) begin
      state_q             <= GrIdle;
      issued_q            <= 1'b0;
      done_o              <= 1'b0;
      err_valid_o         <= 1'b0;
      count_rows_o        <= 1'b0;
      side_phase_q        <= 1'b0;
      pd_start_o          <= 1'b0;
      side_hash_clear_q   <= 1'b0;
      pairs_start_q       <= 1'b0;
      part_cmd_valid_o    <= 1'b0;
      side_reload_start_q <= 1'b0;
      route_part_source_o <= FromNone;
      route_hash_reload_o <= 1'b0;
      route_emit_o        <= 1'b0;
      route_skip_o        <= 1'b0;
    end else begin
      done_o              <= 1'b0;
      side_phase_q        <= 1'b0;
      pd_start_o          <= 1'b0;
      side_hash_clear_q   <= 1'b0;
      side_reload_start_q <= 1'b0;
      pairs_start_q       <= 1'b0;

      if (pd_done_i) pd_done_q <= 1'b1;
      if (part_done_i) part_done_q <= 1'b1;
      if (reload_done_i) begin
        reload_done_q <= 1'b1;
        if (reload_err_i) reload_err_q <= 1'b1;
      end
      if (null_seen_i) null_seen_q <= 1'b1;
      if (part_cmd_valid_o && part_cmd_ready_i) part_cmd_valid_o <= 1'b0;

      unique case (state_q)
        GrIdle: begin
          if (start_i) begin
            side_q       <= 1'b0;
            null_seen_q  <= 1'b0;
            reload_err_q <= 1'b0;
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
            side_hash_clear_q <= 1'b1;
            issued_q <= 1'b0;
            state_q <= GrPartClear;
          end
        end

        // The clear sweep drops ready a cycle after the pulse
        GrTableClear: begin
          if (!issued_q) begin
            side_hash_clear_q <= 1'b1;
            issued_q          <= 1'b1;
            wait_q            <= '0;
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
                level: level,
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
                level: level,
                side: side_q,
                region_base: '0,
                region_limit: '0
            };
            part_done_q <= 1'b0;
            pd_done_q <= 1'b0;
            reload_done_q <= 1'b0;
            emit_wait_q <= emit_pass;
            route_skip_o <= !side_q;
            route_emit_o <= emit_pass;
            if (table_pass) begin
              route_part_source_o <= FromTable;
              pd_start_o <= 1'b1;
              count_rows_o <= side_q && !scatter_q;
              side_phase_q <= emit_pass;
            end else begin
              route_part_source_o <= FromReload;
              side_reload_src_q <= side_q ? outer_probe_src : outer_build_src;
              reload_probe_q <= side_q;
              side_reload_more_q <= 1'b0;
              side_reload_start_q <= 1'b1;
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
            end else if (!level && !side_q && notin && null_seen_q) begin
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
                level: level,
                side: side_q,
                region_base: (!level && !side_q) ? scratch_base_i : part_alloc_end_i,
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
                level: level,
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
            pairs_start_q <= 1'b1;
            state_q <= GrPairs;
          end
        end

        // The pair walk runs until it is done, fails or hands back a pair
        // to split at level 1
        GrPairs: begin
          if (pairs_split) begin
            route_hash_reload_o <= 1'b0;
            side_q <= 1'b0;
            issued_q <= 1'b0;
            state_q <= GrTableClear;
          end else if (pairs_fail) begin
            reload_probe_q <= pairs_reload_probe;
            wait_q <= '0;
            state_q <= GrReloadErr;
          end else if (pairs_done) begin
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
          done_o <= 1'b1;
          state_q <= GrIdle;
        end
        default: state_q <= GrIdle;
      endcase
    end
  end

  `QAE_ASSERT(GraceOneCommand,
              part_cmd_valid_o |-> state_q inside {GrPartClear, GrPassWait, GrAlloc, GrFlush})
  `QAE_ASSERT(GraceReloadIdle, reload_start_o |-> !reload_busy_i)
  `QAE_ASSERT(GraceOneReloadOwner, !(side_reload_start_q && state_q == GrPairs))
  `QAE_ASSERT(GracePairsQuiet, (pairs_done || pairs_split || pairs_fail) |-> state_q == GrPairs)
  `QAE_ASSERT_KNOWN(GraceStateKnown, state_q)

endmodule
