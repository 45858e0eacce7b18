`include "qae_assert.svh"

// Merge pass sequencer of a sort job. Once the runs are written, a pass that
// finds more runs than the fan-in merges each group of fan_in consecutive
// runs into one run in the other half of scratch, and the next pass reads
// that half. The last pass merges at most fan_in runs into the output stream.
// Before each merge we fill the run table one run every two cycles, because
// run bases are 42-bit line addresses that we add in two halves.
module qae_sort_pass
  import qae_pkg::*;
  import qae_sort_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              start_i,
    input  sort_cfg_t         cfg_i,
    // Run generation finished
    input  logic              gen_done_i,
    input  logic       [31:0] gen_runs_i,
    input  logic       [31:0] gen_records_i,
    // WrRun has no write outstanding
    input  logic              wr_idle_i,
    // RdMerge client
    output logic              rd_req_valid_o,
    input  logic              rd_req_ready_i,
    output rd_req_t           rd_req_o,
    input  logic              rd_data_valid_i,
    output logic              rd_data_ready_o,
    input  rd_data_t          rd_data_i,
    // WrRun client of the intermediate passes
    output logic              wr_req_valid_o,
    input  logic              wr_req_ready_i,
    output wr_req_t           wr_req_o,
    output logic              wr_data_valid_o,
    input  logic              wr_data_ready_i,
    output wr_data_t          wr_data_o,
    // Sorted output of the last pass
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output sort_beat_t        out_o,
    output logic              done_o,
    output logic              busy_o
);

  localparam int unsigned LineLsb = $clog2(AxiStrbW);
  localparam int unsigned LineW = AxiAddrW - LineLsb;
  localparam int unsigned LowW = 21;
  localparam int unsigned HighW = LineW - LowW;
  localparam int unsigned RunW = $clog2(MergeWays);
  localparam int unsigned SettleCycles = 4;

  typedef enum logic [3:0] {
    PassIdle,
    PassHalf,
    PassGen,
    PassSettle,
    PassPlan,
    PassFillA,
    PassFillB,
    PassStart,
    PassMerge
  } pass_state_e;

  // Line address kept as two halves with the carry between them registered
  typedef struct packed {
    logic [HighW-1:0] high;
    logic [LowW-1:0]  low;
  } line_addr_t;

  pass_state_e state_q;
  sort_cfg_t cfg_q;
  logic gen_done_q;
  line_addr_t half_a_q;
  line_addr_t half_b_q;
  logic half_carry_q;
  logic in_b_q;
  logic final_q;
  logic [1:0] settle_q;

  logic [31:0] total_q;
  logic [31:0] runs_q;
  logic [31:0] stride_q;
  logic [31:0] next_stride_q;
  logic [31:0] left_q;
  logic [31:0] runs_left_q;
  logic [31:0] groups_q;
  logic first_group_q;
  logic [FanInW-1:0] count_q;

  // Read and write pointers of the run being entered
  line_addr_t src_q;
  line_addr_t dst_q;
  logic src_carry_q;
  logic dst_carry_q;
  line_addr_t entry_base_q;
  line_addr_t group_dst_q;
  logic [31:0] entry_len_q;

  merge_run_t [MergeWays-1:0] table_q;

  logic merge_start;
  merge_cfg_t merge_cfg;
  logic merge_busy;
  logic merge_err;
  logic merge_valid;
  logic merge_ready;
  sort_beat_t merge_out;
  logic write_start;
  logic write_busy;

  // ---------------------------------------------------------------------------
  // Run entry arithmetic
  // ---------------------------------------------------------------------------

  logic [32:0] left_diff;
  logic [31:0] run_len;
  logic [31:0] left_next;
  logic [31:0] stride_lines;
  logic [LowW:0] src_low_sum;
  logic [LowW:0] dst_low_sum;
  logic [31:0] entry_records;
  logic group_full;

  assign stride_lines = stride_q >> 1;
  assign left_diff = {1'b0, left_q} - {1'b0, stride_q};
  assign run_len = left_diff[32] ? left_q : stride_q;
  assign left_next = left_diff[32] ? '0 : left_diff[31:0];
  assign src_low_sum = {1'b0, src_q.low} + {1'b0, stride_lines[LowW-1:0]};
  assign dst_low_sum = {1'b0, dst_q.low} + {1'b0, stride_lines[LowW-1:0]};
  assign entry_records = (cfg_q.topk_en && cfg_q.topk < entry_len_q) ? cfg_q.topk : entry_len_q;
  assign group_full = (count_q == cfg_q.fan_in) || (runs_left_q == '0);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic [32:0] half_low_sum;
  assign half_low_sum = 33'(cfg_q.base[LineLsb+:LowW]) + 33'(cfg_q.half_lines);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PassIdle;
      cfg_q         <= '0;
      gen_done_q    <= 1'b0;
      half_a_q      <= '0;
      half_b_q      <= '0;
      half_carry_q  <= 1'b0;
      in_b_q        <= 1'b0;
      final_q       <= 1'b0;
      settle_q      <= '0;
      total_q       <= '0;
      runs_q        <= '0;
      stride_q      <= '0;
      next_stride_q <= '0;
      left_q        <= '0;
      runs_left_q   <= '0;
      groups_q      <= '0;
      first_group_q <= 1'b0;
      count_q       <= '0;
      src_q         <= '0;
      dst_q         <= '0;
      src_carry_q   <= 1'b0;
      dst_carry_q   <= 1'b0;
      entry_base_q  <= '0;
      group_dst_q   <= '0;
      entry_len_q   <= '0;
      table_q       <= '0;
      done_o        <= 1'b0;
    end else if (flush_i) begin
      state_q    <= PassIdle;
      gen_done_q <= 1'b0;
      count_q    <= '0;
      done_o     <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (gen_done_i && state_q != PassIdle && !gen_done_q) begin
        gen_done_q <= 1'b1;
        total_q    <= gen_records_i;
        runs_q     <= gen_runs_i;
      end

      unique case (state_q)
        PassIdle: begin
          if (start_i) begin
            cfg_q      <= cfg_i;
            gen_done_q <= 1'b0;
            count_q    <= '0;
            in_b_q     <= 1'b0;
            state_q    <= PassHalf;
          end
        end

        // Base of the second half, in two steps
        PassHalf: begin
          half_a_q     <= cfg_q.base[AxiAddrW-1:LineLsb];
          half_b_q     <= {cfg_q.base[AxiAddrW-1-:HighW], half_low_sum[LowW-1:0]};
          half_carry_q <= half_low_sum[32:LowW] != '0;
          state_q      <= PassGen;
        end
        PassGen: begin
          if (half_carry_q) begin
            half_b_q.high <= half_b_q.high + HighW'(half_low_sum[32:LowW]);
            half_carry_q  <= 1'b0;
          end
          if (gen_done_q && !half_carry_q) begin
            stride_q <= cfg_q.run_records;
            settle_q <= '0;
            state_q  <= PassSettle;
          end
        end

        // The runs just written are read only after their last response
        PassSettle: begin
          settle_q <= wr_idle_i ? settle_q + 1'b1 : '0;
          if (wr_idle_i && settle_q == 2'(SettleCycles - 1)) state_q <= PassPlan;
        end

        PassPlan: begin
          final_q       <= (runs_q <= 32'(cfg_q.fan_in)) || (cfg_q.topk_en && cfg_q.topk == '0);
          left_q        <= total_q;
          runs_left_q   <= (cfg_q.topk_en && cfg_q.topk == '0) ? '0 : runs_q;
          groups_q      <= '0;
          next_stride_q <= '0;
          first_group_q <= 1'b1;
          count_q       <= '0;
          src_q         <= in_b_q ? half_b_q : half_a_q;
          dst_q         <= in_b_q ? half_a_q : half_b_q;
          state_q       <= PassFillA;
        end

        // Run entries of one group
        PassFillA: begin
          if (count_q == '0) group_dst_q <= dst_q;
          if (group_full) begin
            state_q <= PassStart;
          end else begin
            entry_base_q <= src_q;
            entry_len_q  <= run_len;
            left_q       <= left_next;
            runs_left_q  <= runs_left_q - 1'b1;
            src_q.low    <= src_low_sum[LowW-1:0];
            src_carry_q  <= src_low_sum[LowW];
            dst_q.low    <= dst_low_sum[LowW-1:0];
            dst_carry_q  <= dst_low_sum[LowW];
            if (first_group_q) next_stride_q <= next_stride_q + stride_q;
            state_q <= PassFillB;
          end
        end
        PassFillB: begin
          src_q.high <= src_q.high + HighW'(stride_lines[31:LowW]) + HighW'(src_carry_q);
          dst_q.high <= dst_q.high + HighW'(stride_lines[31:LowW]) + HighW'(dst_carry_q);
          table_q[count_q[RunW-1:0]] <= '{
              base: {entry_base_q, LineLsb'(0)},
              records: entry_records
          };
          count_q <= count_q + 1'b1;
          state_q <= PassFillA;
        end

        PassStart: begin
          state_q <= PassMerge;
        end

        PassMerge: begin
          if (!merge_busy && (final_q || !write_busy)) begin
            groups_q      <= groups_q + 1'b1;
            count_q       <= '0;
            first_group_q <= 1'b0;
            if (runs_left_q != '0) begin
              state_q <= PassFillA;
            end else if (final_q) begin
              done_o  <= 1'b1;
              state_q <= PassIdle;
            end else begin
              runs_q   <= groups_q + 1'b1;
              stride_q <= next_stride_q;
              in_b_q   <= !in_b_q;
              settle_q <= '0;
              state_q  <= PassSettle;
            end
          end
        end
        default: state_q <= PassIdle;
      endcase
    end
  end

  assign busy_o = state_q != PassIdle;

  // ---------------------------------------------------------------------------
  // Merge and the run writer
  // ---------------------------------------------------------------------------

  assign merge_start = state_q == PassStart;
  assign write_start = merge_start && !final_q;

  always_comb begin
    merge_cfg = '0;
    merge_cfg.use_table = 1'b1;
    merge_cfg.run_count = count_q;
    merge_cfg.topk_en = cfg_q.topk_en;
    merge_cfg.topk = cfg_q.topk;
  end

  qae_merge u_merge (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .abort_i        (1'b0),
      .start_i        (merge_start),
      .cfg_i          (merge_cfg),
      .run_table_i    (table_q),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_ready_o(rd_data_ready_o),
      .rd_data_i      (rd_data_i),
      .out_valid_o    (merge_valid),
      .out_ready_i    (merge_ready),
      .out_o          (merge_out),
      .busy_o         (merge_busy),
      .err_o          (merge_err)
  );

  logic write_ready;

  qae_sort_write u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .start_i        (write_start),
      .base_i         ({group_dst_q, LineLsb'(0)}),
      .in_valid_i     (merge_valid && !final_q),
      .in_ready_o     (write_ready),
      .in_i           (merge_out),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .busy_o         (write_busy)
  );

  assign out_valid_o = merge_valid && final_q;
  assign out_o = merge_out;
  assign merge_ready = final_q ? out_ready_i : write_ready;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT_KNOWN(StateKnown, state_q)
  `QAE_ASSERT_KNOWN(DoneKnown, done_o)
  `QAE_ASSERT(StartIdle, start_i |-> state_q == PassIdle)
  `QAE_ASSERT(GroupFits, count_q <= cfg_q.fan_in)
  `QAE_ASSERT(EvenStride, (state_q == PassFillA) |-> !stride_q[0])
  `QAE_ASSERT(TableHeldInMerge, (state_q == PassMerge) |-> $stable(table_q))
  `QAE_ASSERT(NoOutputBetweenPasses, out_valid_o |-> state_q == PassMerge)

  // The merge orders equal keys by run, which is row order only while every
  // run holds higher rows than the runs before it. Run generation and the
  // extra passes keep it so, and we check it on every pass.
  logic merge_fire;
  logic merge_seen_q;
  qae_merge_pkg::order_t merge_last_q;
  qae_merge_pkg::order_t merge_first;
  qae_merge_pkg::order_t merge_second;

  assign merge_fire   = merge_valid && merge_ready;
  assign merge_first  = qae_merge_pkg::order_of(merge_out.rec[0]);
  assign merge_second = qae_merge_pkg::order_of(merge_out.rec[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_seen_q <= 1'b0;
    end else if (flush_i || merge_start) begin
      merge_seen_q <= 1'b0;
    end else if (merge_fire && merge_out.valid[0]) begin
      merge_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_fire && merge_out.valid[0]) begin
      merge_last_q <= merge_out.valid[1] ? merge_second : merge_first;
    end
  end

  `QAE_ASSERT(RowOrderInBeat, (merge_fire && merge_out.valid[1]) |-> merge_second > merge_first)
  `QAE_ASSERT(RowOrderAcrossBeats,
              (merge_fire && merge_out.valid[0] && merge_seen_q) |-> merge_first > merge_last_q)
  `QAE_COVER(ExtraPass, state_q == PassMerge && !final_q)
  `QAE_COVER(SecondExtraPass, state_q == PassPlan && in_b_q)
  `QAE_COVER(ReadErrorInPass, merge_err && !final_q)

endmodule
