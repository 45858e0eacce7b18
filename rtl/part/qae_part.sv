`include "qae_assert.svh"

// Radix partitioning of one join side into 64 scratch regions. Histogram
// passes count the records of every partition, Allocate places one region per
// partition at its worst-case coded size, and scatter passes stage the records
// in groups of 16 that go through the spill encoder into write-combining
// buffers. Flush writes the partial groups and buffers and records each
// partition's base, coded size and record count in the directory of the side.
module qae_part
  import qae_pkg::*;
  import qae_part_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             flush_i,
    input  logic                             start_i,
    input  logic                             cmd_valid_i,
    output logic                             cmd_ready_o,
    input  part_cmd_t                        cmd_i,
    output logic                             done_o,
    output err_code_e                        status_o,
    output logic            [  AxiAddrW-1:0] alloc_end_o,
    input  logic                             in_valid_i,
    output logic                             in_ready_o,
    input  key_beat_t                        in_i,
    output logic                             enc_valid_o,
    input  logic                             enc_ready_i,
    output spill_in_beat_t                   enc_o,
    input  logic                             enc_idle_i,
    input  logic                             pack_valid_i,
    output logic                             pack_ready_o,
    input  spill_out_beat_t                  pack_i,
    output logic                             wr_req_valid_o,
    input  logic                             wr_req_ready_i,
    output wr_req_t                          wr_req_o,
    output logic                             wr_data_valid_o,
    input  logic                             wr_data_ready_i,
    output wr_data_t                         wr_data_o,
    input  logic                             dir_req_i,
    input  logic                             dir_level_i,
    input  logic                             dir_side_i,
    input  logic            [PartDigitW-1:0] dir_part_i,
    output logic                             dir_valid_o,
    output spill_src_t                       dir_src_o,
    output logic            [          31:0] dir_bytes_o,
    output logic            [          31:0] parts_spilled_o
);

  typedef logic [PartDigitW-1:0] part_t;

  part_state_e state_q;
  part_op_e op_q;
  logic level_q;
  logic side_q;
  logic side_clear;
  logic job_clear;
  logic eos_taken;
  logic wait_q;
  logic status_overflow_q;

  assign job_clear   = flush_i || start_i;
  assign cmd_ready_o = state_q == PartIdle && !job_clear;

  // ---------------------------------------------------------------------------
  // Histogram
  // ---------------------------------------------------------------------------

  logic [Lanes-1:0] hist_valid;
  part_t [Lanes-1:0] hist_part;
  logic [PartFanout-1:0][CountW-1:0] hist_count;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      hist_valid[l] = state_q == PartHistogram && in_valid_i && in_i.valid[l] &&
          !in_i.rec[l].key_null && !in_i.rec[l].bloom_miss;
      hist_part[l] = part_digit(in_i.rec[l].hash[31:20], level_q);
    end
  end

  qae_part_count u_hist (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(side_clear),
      .valid_i(hist_valid),
      .part_i (hist_part),
      .count_o(hist_count)
  );

  // ---------------------------------------------------------------------------
  // Regions
  // ---------------------------------------------------------------------------

  logic alloc_start;
  logic base_valid;
  part_t base_part;
  logic [BlockAddrW-1:0] base;
  logic alloc_done;
  logic alloc_overflow;

  assign alloc_start = cmd_valid_i && cmd_ready_o && cmd_i.op == PartOpAllocate;

  qae_part_alloc u_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (job_clear),
      .start_i       (alloc_start),
      .region_base_i (cmd_i.region_base),
      .region_limit_i(cmd_i.region_limit),
      .count_i       (hist_count),
      .base_valid_o  (base_valid),
      .base_part_o   (base_part),
      .base_o        (base),
      .done_o        (alloc_done),
      .overflow_o    (alloc_overflow),
      .end_o         (alloc_end_o)
  );

  // ---------------------------------------------------------------------------
  // Staging and encoder
  // ---------------------------------------------------------------------------

  logic stage_ready;
  logic stage_flush_start;
  logic stage_flush_done;
  logic stage_idle;
  logic stage_drained;
  logic [Lanes-1:0] take;
  part_t [Lanes-1:0] take_part;
  logic [PartFanout-1:0][CountW-1:0] record_count;

  assign stage_flush_start = state_q == PartSettle && stage_idle && op_q == PartOpFlush && !wait_q;

  qae_part_stage u_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (side_clear),
      .level_i      (level_q),
      .scatter_i    (state_q == PartScatter),
      .in_valid_i   (in_valid_i),
      .in_ready_o   (stage_ready),
      .in_rec_i     (in_i.rec),
      .in_lanes_i   (in_i.valid),
      .flush_start_i(stage_flush_start),
      .flush_done_o (stage_flush_done),
      .idle_o       (stage_idle),
      .drained_o    (stage_drained),
      .take_o       (take),
      .take_part_o  (take_part),
      .enc_valid_o  (enc_valid_o),
      .enc_ready_i  (enc_ready_i),
      .enc_o        (enc_o)
  );

  qae_part_count u_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(side_clear),
      .valid_i(take),
      .part_i (take_part),
      .count_o(record_count)
  );

  // The encoder holds nothing once it is idle a cycle after our last beat
  logic drained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= 1'b0;
    end else begin
      drained_q <= state_q == PartEncode && stage_drained && !job_clear;
    end
  end

  // ---------------------------------------------------------------------------
  // Write-combining buffers
  // ---------------------------------------------------------------------------

  logic wcb_flush_start;
  logic wcb_idle;
  part_t copy_part_q;
  logic [BlockAddrW-1:0] copy_base;
  logic [WordPosW-1:0] copy_words;

  assign wcb_flush_start = drained_q && state_q == PartEncode && stage_drained && enc_idle_i;

  qae_part_wcb u_wcb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (side_clear),
      .base_valid_i   (base_valid),
      .base_part_i    (base_part),
      .base_i         (base),
      .pack_valid_i   (pack_valid_i),
      .pack_ready_o   (pack_ready_o),
      .pack_i         (pack_i),
      .flush_start_i  (wcb_flush_start),
      .idle_o         (wcb_idle),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .dir_part_i     (copy_part_q),
      .dir_base_o     (copy_base),
      .dir_words_o    (copy_words)
  );

  // ---------------------------------------------------------------------------
  // Command sequence
  // ---------------------------------------------------------------------------

  assign in_ready_o = state_q == PartHistogram || (state_q == PartScatter && stage_ready);
  assign eos_taken  = in_valid_i && in_ready_o && in_i.eos;
  assign side_clear = job_clear || (cmd_valid_i && cmd_ready_o && cmd_i.op == PartOpClear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PartIdle;
      op_q <= PartOpClear;
      level_q <= 1'b0;
      side_q <= 1'b0;
      wait_q <= 1'b0;
      copy_part_q <= '0;
      status_overflow_q <= 1'b0;
    end else if (job_clear) begin
      state_q <= PartIdle;
      wait_q <= 1'b0;
      copy_part_q <= '0;
      status_overflow_q <= 1'b0;
    end else begin
      unique case (state_q)
        PartIdle: begin
          if (cmd_valid_i) begin
            op_q <= cmd_i.op;
            level_q <= cmd_i.level;
            side_q <= cmd_i.side;
            status_overflow_q <= 1'b0;
            unique case (cmd_i.op)
              PartOpHistogram: state_q <= PartHistogram;
              PartOpAllocate: state_q <= PartAllocate;
              PartOpScatter: state_q <= PartScatter;
              PartOpFlush: state_q <= PartSettle;
              default: state_q <= PartDone;
            endcase
          end
        end
        PartHistogram: begin
          wait_q <= 1'b1;
          if (eos_taken) begin
            state_q <= PartCount;
          end
        end
        // The counters lag their input by two cycles
        PartCount: begin
          wait_q <= !wait_q;
          if (!wait_q) begin
            state_q <= PartDone;
          end
        end
        PartAllocate: begin
          if (alloc_done) begin
            status_overflow_q <= alloc_overflow;
            state_q <= PartDone;
          end
        end
        PartScatter: begin
          wait_q <= 1'b1;
          if (eos_taken) begin
            state_q <= PartSettle;
          end
        end
        // The window has emptied into the banks once the stage is idle
        PartSettle: begin
          wait_q <= 1'b0;
          if (stage_idle && !wait_q) begin
            state_q <= op_q == PartOpFlush ? PartGroups : PartDone;
          end
        end
        PartGroups: begin
          if (stage_flush_done) begin
            state_q <= PartEncode;
          end
        end
        PartEncode: begin
          if (wcb_flush_start) begin
            state_q <= PartBuffers;
            wait_q  <= 1'b1;
          end
        end
        PartBuffers: begin
          wait_q <= 1'b0;
          if (wcb_idle && !wait_q) begin
            state_q <= PartDirectory;
            copy_part_q <= '0;
          end
        end
        PartDirectory: begin
          copy_part_q <= copy_part_q + part_t'(1);
          if (copy_part_q == part_t'(PartFanout - 1)) begin
            state_q <= PartDone;
          end
        end
        default: begin
          state_q <= PartIdle;
        end
      endcase
    end
  end

  assign done_o   = state_q == PartDone;
  assign status_o = status_overflow_q ? ErrScratchOverflow : ErrNone;

  // ---------------------------------------------------------------------------
  // Directory
  // ---------------------------------------------------------------------------

  logic copy_valid_q;
  logic [PartDigitW+1:0] copy_addr_q;
  dir_entry_t copy_entry_q;
  dir_entry_t dir_rdata;
  logic [31:0] parts_spilled_q;
  logic dir_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= 1'b0;
      parts_spilled_q <= '0;
      dir_valid_q <= 1'b0;
    end else if (job_clear) begin
      copy_valid_q <= 1'b0;
      parts_spilled_q <= '0;
      dir_valid_q <= 1'b0;
    end else begin
      copy_valid_q <= state_q == PartDirectory;
      if (copy_valid_q && copy_entry_q.records != '0) begin
        parts_spilled_q <= parts_spilled_q + 32'd1;
      end
      dir_valid_q <= dir_req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    copy_addr_q <= {level_q, side_q, copy_part_q};
    copy_entry_q.base <= copy_base;
    copy_entry_q.words <= copy_words;
    copy_entry_q.records <= record_count[copy_part_q];
  end

  qae_ram_1r1w #(
      .Width($bits(dir_entry_t)),
      .Depth(PartLevels * 2 * PartFanout)
  ) u_dir (
      .clk_i  (clk_i),
      .re_i   (dir_req_i),
      .raddr_i({dir_level_i, dir_side_i, dir_part_i}),
      .rdata_o(dir_rdata),
      .we_i   (copy_valid_q),
      .waddr_i(copy_addr_q),
      .wdata_i(copy_entry_q)
  );

  assign dir_valid_o = dir_valid_q;
  assign dir_src_o.addr = {dir_rdata.base, BlockShift'(0)};
  assign dir_src_o.lines = 32'((33'(dir_rdata.words) + 33'd7) >> 3);
  assign dir_src_o.records = dir_rdata.records;
  assign dir_bytes_o = {dir_rdata.words, 3'b000};
  assign parts_spilled_o = parts_spilled_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT_KNOWN(StateKnown, state_q)
  `QAE_ASSERT_KNOWN(DoneKnown, done_o)
  // A flush ends a waiting handshake on every port. The command sequencer
  // also drops its command at a job start.
  `QAE_ASSERT_HANDSHAKE(Cmd, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, (rst_ni && !job_clear))
  `QAE_ASSERT_HANDSHAKE(InBeat, in_valid_i, in_ready_o, in_i, clk_i, (rst_ni && !flush_i))
  `QAE_ASSERT(ClearOnlyWhenEmpty,
              side_clear && !flush_i |-> stage_drained && wcb_idle && !pack_valid_i)
  `QAE_ASSERT(InputOnlyInPass,
              in_valid_i && in_ready_o |-> state_q inside {PartHistogram, PartScatter})
  `QAE_ASSERT(ScatterWithinHistogram,
              state_q == PartDirectory |-> record_count[copy_part_q] <= hist_count[copy_part_q])
  `QAE_ASSERT(DirectoryNotDuringPass, dir_req_i |-> state_q != PartDirectory)

endmodule
