// Partition pairs of a grace join
//
// Walks the pairs of the current level once both sides are in scratch
// memory. Runs of neighbouring pairs whose build rows surely fit are planned
// into one batch, whose build partitions are reloaded as one build phase and
// whose probe partitions are then streamed as one probe phase. A single pair
// that fills the table is handed back for a split at level 1, and a level-1
// pair that fills it again is joined in chunks, one round of chunks for every
// segment of probe rows that the probe match bitmap can hold.
module qae_cmd_grace_pairs
  import qae_pkg::*;
  import qae_cmd_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        clear_i,
    input  logic                        job_start_i,
    input  logic                        start_i,
    input  opcode_e                     opcode_i,
    input  hash_cfg_t                   hash_cfg_i,
    output hash_cfg_t                   hash_cfg_o,
    input  logic                        reload_failed_i,
    output logic                        done_o,
    output logic                        split_o,
    output logic                        fail_o,
    output logic                        phase_o,
    output logic       [          31:0] parts_spilled_o,
    output logic                        level_o,
    output spill_src_t                  outer_build_src_o,
    output spill_src_t                  outer_probe_src_o,
    // Hash table
    output logic                        hash_clear_o,
    input  logic                        hash_ready_i,
    output logic                        hash_start_o,
    output phase_e                      hash_phase_o,
    input  logic                        hash_done_i,
    input  logic                        hash_full_i,
    input  row_id_t                     hash_full_row_i,
    // Partition directory
    output logic                        dir_req_o,
    output logic                        dir_side_o,
    output logic       [PartDigitW-1:0] dir_part_o,
    input  logic                        dir_valid_i,
    input  spill_src_t                  dir_src_i,
    // Partition reload
    output logic                        reload_start_o,
    output logic                        reload_add_o,
    output logic                        reload_more_o,
    output spill_src_t                  reload_src_o,
    output logic                        reload_probe_o,
    input  logic                        reload_add_ready_i,
    input  logic                        reload_busy_i,
    output logic                        route_seek_o,
    // Chunked join
    output logic                        chunk_o,
    output row_id_t                     chunk_row_o,
    output row_id_t                     chunk_segment_row_o,
    output row_id_t                     chunk_probe_rows_o,
    output logic                        chunk_bitmap_o,
    output logic                        chunk_first_o,
    output logic                        chunk_last_o,
    output logic                        chunk_emit_match_o,
    output logic                        chunk_emit_unmatched_o
);

  `include "qae_assert.svh"

  localparam logic [PartDigitW-1:0] LastPart = PartDigitW'(PartFanout - 1);

  typedef enum logic [3:0] {
    PrIdle,
    PrPlanBuild,
    PrPlanProbe,
    PrPlanCheck,
    PrPlanDone,
    PrLoadDir,
    PrLoadStart,
    PrLoadWait,
    PrScan,
    PrBatchEnd,
    PrChunkNext,
    PrBatchNext
  } pairs_state_e;

  // Probe passes of a batch. A chunk runs a match pass for the pairs and a
  // bitmap pass that gives one result per probe row. Only the first round of
  // chunks runs match passes and scans.
  typedef enum logic [1:0] {
    PassJob,
    PassMatch,
    PassBitmap
  } probe_pass_e;

  pairs_state_e                  state_q;
  logic                          level_q;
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
  logic                          chunk_q;
  logic                          chunk_first_q;
  logic                          chunk_last_q;
  row_id_t                       chunk_row_q;
  row_id_t                       segment_row_q;
  logic         [          32:0] segment_end_q;
  probe_pass_e                   pass_q;
  logic         [           2:0] clear_wait_q;
  logic                          hash_done_q;
  logic                          issued_q;
  logic         [          31:0] parts_q;

  // Join kind
  logic                          outer_scan;
  logic                          build_only_matches;
  logic                          chunk_matches;
  logic                          chunk_bitmap;
  logic                          first_round;
  logic                          last_round;

  assign outer_scan = opcode_i inside {OpJoinRightOuter, OpJoinFullOuter};
  assign build_only_matches = opcode_i inside {OpJoinInner, OpJoinSemi, OpJoinRightOuter};
  assign chunk_matches = opcode_i inside {
      OpJoinInner, OpJoinLeftOuter, OpJoinRightOuter, OpJoinFullOuter
  };
  assign chunk_bitmap = opcode_i inside {
      OpJoinLeftOuter, OpJoinFullOuter, OpJoinSemi, OpJoinAnti, OpJoinNotIn
  };

  // Probe segments of a chunked pair, each named by its first probe row. A
  // round ends with the last chunk, and it is the last round once the
  // segment reaches the end of the probe partition.
  assign first_round = segment_row_q == '0;
  assign last_round = !chunk_bitmap || (33'(first_probe_src_q.records) <= segment_end_q);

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
      state_q           <= PrIdle;
      level_q           <= 1'b0;
      first_q           <= '0;
      last_q            <= '0;
      plan_q            <= '0;
      plan_end_q        <= 1'b0;
      bound_sum_q       <= '0;
      batch_build_q     <= 1'b0;
      batch_probe_q     <= 1'b0;
      load_q            <= '0;
      load_probe_q      <= 1'b0;
      load_started_q    <= 1'b0;
      dir_part_q        <= '0;
      outer_pair_q      <= '0;
      load_src_q        <= '0;
      plan_build_src_q  <= '0;
      plan_probe_src_q  <= '0;
      first_build_src_q <= '0;
      first_probe_src_q <= '0;
      outer_build_src_o <= '0;
      outer_probe_src_o <= '0;
      chunk_q           <= 1'b0;
      chunk_first_q     <= 1'b0;
      chunk_last_q      <= 1'b0;
      chunk_row_q       <= '0;
      segment_row_q     <= '0;
      segment_end_q     <= '0;
      pass_q            <= PassJob;
      clear_wait_q      <= '0;
      hash_done_q       <= 1'b0;
      issued_q          <= 1'b0;
      parts_q           <= '0;
      done_o            <= 1'b0;
      split_o           <= 1'b0;
      fail_o            <= 1'b0;
      phase_o           <= 1'b0;
      hash_clear_o      <= 1'b0;
      hash_start_o      <= 1'b0;
      hash_phase_o      <= PhaseIdle;
      dir_req_o         <= 1'b0;
      dir_side_o        <= 1'b0;
      reload_start_o    <= 1'b0;
      reload_add_o      <= 1'b0;
      reload_more_o     <= 1'b0;
      reload_src_o      <= '0;
      reload_probe_o    <= 1'b0;
      route_seek_o      <= 1'b0;
    end else begin
      done_o         <= 1'b0;
      split_o        <= 1'b0;
      fail_o         <= 1'b0;
      phase_o        <= 1'b0;
      hash_clear_o   <= 1'b0;
      hash_start_o   <= 1'b0;
      dir_req_o      <= 1'b0;
      reload_start_o <= 1'b0;
      reload_add_o   <= 1'b0;

      if (flush_i || clear_i) begin
        state_q <= PrIdle;
        if (clear_i) parts_q <= '0;
        chunk_q       <= 1'b0;
        segment_row_q <= '0;
        pass_q        <= PassJob;
        issued_q      <= 1'b0;
        route_seek_o  <= 1'b0;
      end else begin
        if (hash_done_i) hash_done_q <= 1'b1;
        if (clear_wait_q != '0) clear_wait_q <= clear_wait_q - 3'd1;

        if (job_start_i) begin
          level_q   <= 1'b0;
          chunk_q   <= 1'b0;
          segment_row_q <= '0;
          pass_q    <= PassJob;
        end

        unique case (state_q)
          PrIdle: begin
            if (start_i) begin
              first_q       <= '0;
              plan_q        <= '0;
              bound_sum_q   <= '0;
              batch_build_q <= 1'b0;
              batch_probe_q <= 1'b0;
              state_q       <= PrPlanBuild;
            end
          end

          // Batch planning, one pair per directory read of each side
          PrPlanBuild: begin
            if (!issued_q) begin
              dir_req_o  <= 1'b1;
              dir_side_o <= 1'b0;
              dir_part_q <= plan_q;
              issued_q   <= 1'b1;
            end else if (dir_valid_i) begin
              plan_build_src_q <= dir_src_i;
              issued_q <= 1'b0;
              state_q <= PrPlanProbe;
            end
          end
          PrPlanProbe: begin
            if (!issued_q) begin
              dir_req_o  <= 1'b1;
              dir_side_o <= 1'b1;
              issued_q   <= 1'b1;
            end else if (dir_valid_i) begin
              plan_probe_src_q <= dir_src_i;
              issued_q <= 1'b0;
              state_q <= PrPlanCheck;
            end
          end
          PrPlanCheck: begin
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
                state_q <= PrPlanDone;
              end else begin
                plan_q  <= plan_q + 1'b1;
                state_q <= PrPlanBuild;
              end
            end else begin
              plan_end_q <= 1'b0;
              state_q <= PrPlanDone;
            end
          end

          // A batch that can give no result is passed over
          PrPlanDone: begin
            if (batch_empty) begin
              state_q <= PrBatchNext;
            end else if (clear_wait_q == '0 && hash_ready_i) begin
              load_q <= first_q;
              load_probe_q <= 1'b0;
              load_started_q <= 1'b0;
              state_q <= PrLoadDir;
            end
          end

          // Partitions of a batch, reloaded as one stream into one phase. The
          // first starts the decoder and the others are added while it runs. A
          // partition without rows is passed over, but the last one is always
          // given, because the eos follows it.
          PrLoadDir: begin
            if (!issued_q) begin
              dir_req_o  <= 1'b1;
              dir_side_o <= load_probe_q;
              dir_part_q <= load_q;
              issued_q   <= 1'b1;
            end else if (dir_valid_i) begin
              load_src_q <= dir_src_i;
              issued_q   <= 1'b0;
              if (dir_src_i.records != '0 || load_q == last_q) begin
                state_q <= PrLoadStart;
              end else begin
                load_q <= load_q + 1'b1;
              end
            end
          end
          PrLoadStart: begin
            if (load_started_q ? reload_add_ready_i : !reload_busy_i) begin
              reload_start_o <= !load_started_q;
              reload_add_o   <= load_started_q;
              reload_more_o  <= load_q != last_q;
              reload_src_o   <= load_src_q;
              reload_probe_o <= load_probe_q;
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
                state_q <= PrLoadDir;
              end else begin
                state_q <= PrLoadWait;
              end
            end
          end

          PrLoadWait: begin
            if (hash_done_q && !reload_busy_i) begin
              if (reload_failed_i) begin
                fail_o  <= 1'b1;
                state_q <= PrIdle;
              end else if (!load_probe_q) begin
                load_q <= first_q;
                load_probe_q <= 1'b1;
                load_started_q <= 1'b0;
                pass_q <= PassJob;
                state_q <= PrLoadDir;
                if (chunk_q) begin
                  chunk_row_q <= hash_full_row_i;
                  chunk_last_q <= !hash_full_i;
                  pass_q <= (chunk_matches && first_round) ? PassMatch : PassBitmap;
                end else if (hash_full_i && !level_q) begin
                  // Split this pair at level 1, then go on with the next one
                  outer_pair_q <= first_q;
                  outer_build_src_o <= first_build_src_q;
                  outer_probe_src_o <= first_probe_src_q;
                  level_q <= 1'b1;
                  split_o <= 1'b1;
                  state_q <= PrIdle;
                end else if (hash_full_i) begin
                  // The table holds the first chunk of this level-1 pair
                  chunk_q <= 1'b1;
                  chunk_first_q <= 1'b1;
                  chunk_last_q <= 1'b0;
                  chunk_row_q <= hash_full_row_i;
                  segment_row_q <= '0;
                  segment_end_q <= 33'(ChunkBitmapRows);
                  pass_q <= chunk_matches ? PassMatch : PassBitmap;
                end
              end else if (pass_q == PassMatch && chunk_bitmap) begin
                load_q <= first_q;
                load_started_q <= 1'b0;
                pass_q <= PassBitmap;
                state_q <= PrLoadDir;
              end else begin
                pass_q <= PassJob;
                if (outer_scan && first_round) begin
                  hash_phase_o <= PhaseScan;
                  hash_start_o <= 1'b1;
                  phase_o <= 1'b1;
                  hash_done_q <= 1'b0;
                  state_q <= PrScan;
                end else begin
                  state_q <= PrBatchEnd;
                end
              end
            end
          end

          PrScan: begin
            if (hash_done_q) state_q <= PrBatchEnd;
          end

          // The table is cleared while the next batch is planned
          PrBatchEnd: begin
            hash_clear_o <= 1'b1;
            clear_wait_q <= 3'd4;
            if (chunk_q && !chunk_last_q) begin
              chunk_first_q <= 1'b0;
              state_q <= PrChunkNext;
            end else if (chunk_q && !last_round) begin
              // Next segment, chunks again from the first
              segment_row_q <= segment_row_q + row_id_t'(ChunkBitmapRows);
              segment_end_q <= segment_end_q + 33'(ChunkBitmapRows);
              chunk_first_q <= 1'b1;
              chunk_last_q <= 1'b0;
              state_q <= PrChunkNext;
            end else begin
              chunk_q <= 1'b0;
              segment_row_q <= '0;
              state_q <= PrBatchNext;
            end
          end
          PrChunkNext: begin
            if (clear_wait_q == '0 && hash_ready_i) begin
              load_q <= first_q;
              load_probe_q <= 1'b0;
              load_started_q <= 1'b0;
              state_q <= PrLoadDir;
            end
          end

          PrBatchNext: begin
            bound_sum_q   <= '0;
            batch_build_q <= 1'b0;
            batch_probe_q <= 1'b0;
            if (!plan_end_q) begin
              first_q <= plan_q;
              state_q <= PrPlanBuild;
            end else if (level_q && outer_pair_q != LastPart) begin
              level_q <= 1'b0;
              first_q <= outer_pair_q + 1'b1;
              plan_q  <= outer_pair_q + 1'b1;
              state_q <= PrPlanBuild;
            end else begin
              route_seek_o <= 1'b0;
              done_o <= 1'b1;
              state_q <= PrIdle;
            end
          end
          default: state_q <= PrIdle;
        endcase
      end
    end
  end

  assign level_o = level_q;
  assign dir_part_o = dir_part_q;
  assign parts_spilled_o = parts_q;
  assign chunk_o = chunk_q;
  assign chunk_row_o = chunk_row_q;
  assign chunk_segment_row_o = segment_row_q;
  assign chunk_probe_rows_o = first_probe_src_q.records;
  assign chunk_bitmap_o = pass_q == PassBitmap;
  assign chunk_first_o = chunk_first_q;
  assign chunk_last_o = chunk_last_q;
  assign chunk_emit_match_o = opcode_i == OpJoinSemi;
  assign chunk_emit_unmatched_o = opcode_i inside {
      OpJoinLeftOuter, OpJoinFullOuter, OpJoinAnti, OpJoinNotIn
  };

  `QAE_ASSERT(PairsAddReady, reload_add_o |-> reload_add_ready_i)
  `QAE_ASSERT(
      PairsBatchFits,
      (state_q == PrLoadWait && hash_done_q && !load_probe_q && hash_full_i) |-> (first_q == last_q))
  `QAE_ASSERT(PairsClearIdle, hash_clear_o |-> !hash_start_o)
  `QAE_ASSERT(PairsStartIdle, start_i |-> state_q == PrIdle)
  `QAE_ASSERT_KNOWN(PairsStateKnown, state_q)
  `QAE_COVER(PairsLevelOne, state_q == PrLoadWait && level_q)
  `QAE_ASSERT(PairsRoundInChunk, !chunk_q |-> first_round)
  `QAE_ASSERT(PairsBitmapKeepsMatchBits, (pass_q == PassBitmap) |-> !hash_cfg_o.set_match_bits)
  `QAE_ASSERT(PairsScanOnce, (hash_start_o && hash_phase_o == PhaseScan) |-> first_round)
  `QAE_COVER(PairsChunk, state_q == PrChunkNext)
  `QAE_COVER(PairsSegment, state_q == PrChunkNext && !first_round)

`ifndef SYNTHESIS
`ifndef YOSYS
  // Every round must cut its chunks where round 0 did, or later rounds would
  // lose or repeat build rows. We keep the chunk count and the sum of the cut
  // rows of round 0 and compare each later round with them at its end.
  logic    [31:0] cuts_first_q;
  row_id_t        cut_sum_first_q;
  logic    [31:0] cuts_q;
  row_id_t        cut_sum_q;
  logic           round_end;

  assign round_end = state_q == PrBatchEnd && chunk_q && chunk_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cuts_first_q    <= '0;
      cut_sum_first_q <= '0;
      cuts_q          <= '0;
      cut_sum_q       <= '0;
    end else if (state_q == PrLoadWait && hash_done_q && !reload_busy_i && !load_probe_q &&
                 hash_full_i && (chunk_q || level_q)) begin
      cuts_q    <= (chunk_q && !chunk_first_q) ? cuts_q + 32'd1 : 32'd1;
      cut_sum_q <= (chunk_q && !chunk_first_q) ? cut_sum_q + hash_full_row_i : hash_full_row_i;
    end else if (round_end && first_round) begin
      cuts_first_q    <= cuts_q;
      cut_sum_first_q <= cut_sum_q;
    end
  end

  `QAE_ASSERT(
      PairsSameCuts,
      (round_end && !first_round) |-> (cuts_q == cuts_first_q && cut_sum_q == cut_sum_first_q))
`endif
`endif

endmodule
