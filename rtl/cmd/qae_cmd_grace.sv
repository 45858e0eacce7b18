// Grace join sequencer
//
// Takes over from the job sequencer when the build has filled the table. The
// build side (the table dump, then the build table again from the overflow
// row) and the probe table are partitioned into 64 level-0 pairs, and every
// pair is reloaded, built, probed and, for right and full outer joins,
// scanned. A build partition that fills the table again is split at level 1
// and its 64 pairs are joined before the walk goes on at level 0.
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
    output spill_src_t                  reload_src_o,
    input  logic                        reload_done_i,
    input  logic                        reload_busy_i,
    input  logic                        reload_err_i,
    // Stream routing
    output logic       [           1:0] route_part_source_o,
    output logic                        route_hash_reload_o,
    output logic                        route_emit_o,
    output logic                        route_skip_o,
    output row_id_t                     route_skip_row_o,
    input  logic                        null_seen_i
);

  `include "qae_assert.svh"

  localparam logic [1:0] FromNone = 2'd0;
  localparam logic [1:0] FromTable = 2'd1;
  localparam logic [1:0] FromDump = 2'd2;
  localparam logic [1:0] FromReload = 2'd3;
  localparam logic [PartDigitW-1:0] LastPart = PartDigitW'(PartFanout - 1);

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
    GrDirBuild,
    GrDirProbe,
    GrPairCheck,
    GrBuild,
    GrProbe,
    GrScan,
    GrPhaseWait,
    GrNextPair,
    GrReloadErr,
    GrDone
  } grace_state_e;

  grace_state_e                  state_q;
  logic                          level_q;
  logic                          side_q;
  logic                          scatter_q;
  logic                          dump_first_q;
  logic                          pairing_q;
  logic         [PartDigitW-1:0] pair_q;
  logic         [PartDigitW-1:0] outer_pair_q;
  spill_src_t                    build_src_q;
  spill_src_t                    probe_src_q;
  spill_src_t                    outer_build_src_q;
  spill_src_t                    outer_probe_src_q;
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

  assign outer_scan = opcode_i inside {OpJoinRightOuter, OpJoinFullOuter};
  assign notin = opcode_i == OpJoinNotIn;
  assign build_only_matches = opcode_i inside {OpJoinInner, OpJoinSemi, OpJoinRightOuter};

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
  logic dump_pass;
  logic emit_pass;

  assign dump_pass  = !level_q && !side_q && dump_first_q;
  assign table_pass = !level_q && !dump_pass;
  assign emit_pass  = table_pass && scatter_q;

  // Pair that can give no result
  logic pair_empty;

  assign pair_empty = (build_src_q.records == '0 && (probe_src_q.records == '0 || build_only_matches))
      || (probe_src_q.records == '0 && !outer_scan);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= GrIdle;
      level_q             <= 1'b0;
      side_q              <= 1'b0;
      scatter_q           <= 1'b0;
      dump_first_q        <= 1'b0;
      pairing_q           <= 1'b0;
      pair_q              <= '0;
      outer_pair_q        <= '0;
      build_src_q         <= '0;
      probe_src_q         <= '0;
      outer_build_src_q   <= '0;
      outer_probe_src_q   <= '0;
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
      reload_src_o        <= '0;
      route_part_source_o <= FromNone;
      route_hash_reload_o <= 1'b0;
      route_emit_o        <= 1'b0;
      route_skip_o        <= 1'b0;
    end else if (flush_i || clear_i) begin
      state_q <= GrIdle;
      if (clear_i) parts_q <= '0;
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
      route_part_source_o <= FromNone;
      route_hash_reload_o <= 1'b0;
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

      if (pd_done_i) pd_done_q <= 1'b1;
      if (hash_done_i) hash_done_q <= 1'b1;
      if (part_done_i) part_done_q <= 1'b1;
      if (reload_done_i) begin
        reload_done_q <= 1'b1;
        reload_err_q  <= reload_err_i;
      end
      if (null_seen_i) null_seen_q <= 1'b1;
      if (part_cmd_valid_o && part_cmd_ready_i) part_cmd_valid_o <= 1'b0;

      unique case (state_q)
        GrIdle: begin
          if (start_i) begin
            level_q      <= 1'b0;
            side_q       <= 1'b0;
            pairing_q    <= 1'b0;
            null_seen_q  <= 1'b0;
            full_row_q   <= hash_full_row_i;
            err_valid_o  <= 1'b0;
            count_rows_o <= 1'b0;
            wait_q       <= '0;
            state_q      <= GrSettle;
          end
        end

        // Results of the overflowing build out, scratch limit formed
        GrSettle: begin
          if (wait_q != 3'd7) wait_q <= wait_q + 3'd1;
          if (wait_q == 3'd7 && out_idle_i) begin
            issued_q <= 1'b0;
            state_q  <= GrPartClear;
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
              state_q  <= pairing_q ? GrNextPair : GrPartClear;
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
            issued_q     <= 1'b0;
            scatter_q    <= 1'b0;
            dump_first_q <= !level_q && !side_q;
            state_q      <= GrPassStart;
          end
        end

        GrPassStart: begin
          if (!(dump_pass || table_pass) && reload_busy_i) begin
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
            if (dump_pass) begin
              route_part_source_o <= FromDump;
              hash_phase_o <= PhaseDump;
              hash_start_o <= 1'b1;
            end else if (table_pass) begin
              route_part_source_o <= FromTable;
              pd_start_o <= 1'b1;
              count_rows_o <= side_q && !scatter_q;
              phase_o <= emit_pass;
            end else begin
              route_part_source_o <= FromReload;
              reload_src_o <= side_q ? outer_probe_src_q : outer_build_src_q;
              reload_probe_q <= side_q;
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
              (dump_pass ? hash_done_q : table_pass ? pd_done_q : reload_done_q)) begin
            route_part_source_o <= FromNone;
            route_emit_o <= 1'b0;
            route_skip_o <= 1'b0;
            if (dump_pass) begin
              dump_first_q <= 1'b0;
              state_q <= GrPassStart;
            end else if (!table_pass && reload_err_q) begin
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
              dump_first_q <= !level_q && !side_q;
              state_q <= GrPassStart;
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
              state_q <= level_q ? GrPartClear : GrTableClear;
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
            pairing_q <= 1'b1;
            pair_q <= '0;
            state_q <= GrDirBuild;
          end
        end

        // Pairs
        GrDirBuild: begin
          if (!issued_q) begin
            dir_req_o  <= 1'b1;
            dir_side_o <= 1'b0;
            issued_q   <= 1'b1;
          end else if (dir_valid_i) begin
            build_src_q <= dir_src_i;
            if (dir_src_i.records != '0) parts_q <= parts_q + 32'd1;
            issued_q <= 1'b0;
            state_q  <= GrDirProbe;
          end
        end
        GrDirProbe: begin
          if (!issued_q) begin
            dir_req_o  <= 1'b1;
            dir_side_o <= 1'b1;
            issued_q   <= 1'b1;
          end else if (dir_valid_i) begin
            probe_src_q <= dir_src_i;
            issued_q    <= 1'b0;
            state_q     <= GrPairCheck;
          end
        end
        GrPairCheck: begin
          if (pair_empty) begin
            state_q <= GrNextPair;
          end else if (!reload_busy_i) begin
            route_hash_reload_o <= 1'b1;
            reload_src_o <= build_src_q;
            reload_probe_q <= 1'b0;
            reload_start_o <= 1'b1;
            hash_phase_o <= PhaseBuild;
            hash_start_o <= 1'b1;
            phase_o <= 1'b1;
            hash_done_q <= 1'b0;
            reload_done_q <= 1'b0;
            wait_q <= '0;
            state_q <= GrBuild;
          end
        end
        GrBuild: begin
          if (wait_q != 3'd7) wait_q <= wait_q + 3'd1;
          if (hash_done_q && reload_done_q && !reload_busy_i && wait_q == 3'd7 && out_idle_i) begin
            if (reload_err_q) begin
              wait_q  <= '0;
              state_q <= GrReloadErr;
            end else if (hash_full_i && level_q) begin
              err_valid_o <= 1'b1;
              err_o <= '{code: ErrTableFull, detail: 64'(hash_full_row_i)};
              state_q <= GrIdle;
            end else if (hash_full_i) begin
              // Split this pair at level 1, then go on with the next one
              route_hash_reload_o <= 1'b0;
              outer_pair_q <= pair_q;
              outer_build_src_q <= build_src_q;
              outer_probe_src_q <= probe_src_q;
              level_q <= 1'b1;
              side_q <= 1'b0;
              pairing_q <= 1'b0;
              state_q <= GrTableClear;
            end else begin
              reload_src_o <= probe_src_q;
              reload_probe_q <= 1'b1;
              reload_start_o <= 1'b1;
              hash_phase_o <= PhaseProbe;
              hash_start_o <= 1'b1;
              phase_o <= 1'b1;
              hash_done_q <= 1'b0;
              reload_done_q <= 1'b0;
              wait_q <= '0;
              state_q <= GrProbe;
            end
          end
        end
        GrProbe: begin
          if (wait_q != 3'd7) wait_q <= wait_q + 3'd1;
          if (hash_done_q && reload_done_q && !reload_busy_i && wait_q == 3'd7) begin
            route_hash_reload_o <= 1'b0;
            if (reload_err_q) begin
              wait_q  <= '0;
              state_q <= GrReloadErr;
            end else if (outer_scan) begin
              hash_phase_o <= PhaseScan;
              hash_start_o <= 1'b1;
              phase_o <= 1'b1;
              hash_done_q <= 1'b0;
              state_q <= GrScan;
            end else begin
              wait_q  <= '0;
              state_q <= GrPhaseWait;
            end
          end
        end
        GrScan: begin
          if (hash_done_q) begin
            wait_q  <= '0;
            state_q <= GrPhaseWait;
          end
        end
        GrPhaseWait: begin
          if (wait_q != 3'd7) wait_q <= wait_q + 3'd1;
          if (wait_q == 3'd7 && out_idle_i) state_q <= GrTableClear;
        end

        GrNextPair: begin
          if (pair_q != LastPart) begin
            pair_q  <= pair_q + 1'b1;
            state_q <= GrDirBuild;
          end else if (level_q) begin
            level_q <= 1'b0;
            if (outer_pair_q == LastPart) begin
              state_q <= GrDone;
            end else begin
              pair_q  <= outer_pair_q + 1'b1;
              state_q <= GrDirBuild;
            end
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
          done_o  <= 1'b1;
          state_q <= GrIdle;
        end
        default: state_q <= GrIdle;
      endcase
    end
  end

  assign dir_level_o = level_q;
  assign dir_part_o = pair_q;
  assign pd_side_o = side_q;
  assign parts_spilled_o = parts_q;
  assign route_skip_row_o = full_row_q;

  `QAE_ASSERT(GraceOneCommand,
              part_cmd_valid_o |-> state_q inside {GrPartClear, GrPassWait, GrAlloc, GrFlush})
  `QAE_ASSERT(GraceReloadIdle, reload_start_o |-> !reload_busy_i)
  `QAE_ASSERT_KNOWN(GraceStateKnown, state_q)
  `QAE_COVER(GraceLevelOne, state_q == GrBuild && level_q)

endmodule
