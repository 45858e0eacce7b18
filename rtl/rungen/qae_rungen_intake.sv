`include "qae_assert.svh"

// Gathers key records into blocks of 16 for the sorter. Beats of up to four
// records collect in a small stage and leave it as words of two records for
// a ring of two blocks in RAM. A block is announced once we know whether it
// ends the job, which a full block only learns from a later record or the
// end of the stream.
module qae_rungen_intake
  import qae_pkg::*;
  import qae_rungen_pkg::*;
#(
    parameter int unsigned RunLeftW = $clog2(RunRecords + 1)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       start_i,
    input  logic        [RunLeftW-1:0] run_records_i,
    input  logic                       key_valid_i,
    output logic                       key_ready_o,
    input  key_beat_t                  key_i,
    output logic                       block_valid_o,
    input  logic                       block_pop_i,
    output block_desc_t                block_o,
    input  logic                       word_read_i,
    output sort_rec_t   [         1:0] word_o,
    output logic                       empty_job_o,
    output logic        [        31:0] records_o
);

  localparam int unsigned StageRecords = 6;
  localparam int unsigned StageW = $clog2(StageRecords + 1);
  localparam int unsigned RingWords = BlockRecords;
  localparam int unsigned RingPtrW = $clog2(RingWords);
  localparam int unsigned RingCountW = $clog2(RingWords + 1);
  localparam int unsigned BlockWords = BlockRecords / 2;

  sort_rec_t [StageRecords-1:0] stage_q;
  logic [StageW-1:0] held_q;
  logic [RingPtrW-1:0] write_ptr_q;
  logic [RingPtrW-1:0] read_ptr_q;
  logic [RingCountW-1:0] ring_count_q;
  logic [$clog2(BlockWords+1)-1:0] block_words_q;
  logic [BlockW-1:0] block_records_q;
  logic pending_q;
  logic [RunLeftW-1:0] run_left_q;
  logic [RunLeftW-1:0] run_records_q;
  logic open_q;
  logic eos_q;
  logic [31:0] records_q;

  logic take;
  logic [2:0] lanes;
  logic write;
  logic [1:0] drain;
  logic [StageW-1:0] kept;
  logic final_word;
  logic block_full;
  logic announce;
  logic job_end;
  logic desc_ready;
  block_desc_t desc;

  always_comb begin
    lanes = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      lanes = lanes + 3'(key_i.valid[l]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage: two records leave per cycle, a beat of four enters when it fits
  // ---------------------------------------------------------------------------

  assign write = ring_count_q != RingCountW'(RingWords) && !pending_q &&
      (held_q >= StageW'(2) || (eos_q && held_q != '0));
  assign drain = !write ? 2'd0 : (held_q == StageW'(1)) ? 2'd1 : 2'd2;
  assign kept = held_q - StageW'(drain);

  assign key_ready_o = open_q && !eos_q && kept <= StageW'(StageRecords - Lanes);
  assign take = key_valid_i && key_ready_o;

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < StageRecords; i++) begin
      if (i + 2 < StageRecords) begin
        stage_q[i] <= (drain == 2'd2) ? stage_q[i+2] : (drain == 2'd1) ? stage_q[i+1] : stage_q[i];
      end else if (i + 1 < StageRecords) begin
        stage_q[i] <= (drain == 2'd1) ? stage_q[i+1] : stage_q[i];
      end
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (take && key_i.valid[l] && StageW'(i) == kept + StageW'(l)) begin
          stage_q[i].key_bytes <= {<<8{key_i.rec[l].key}};
          stage_q[i].row_id    <= key_i.rec[l].row_id;
          stage_q[i].rsvd      <= '0;
          stage_q[i].payload   <= key_i.rec[l].payload;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ring of words and block descriptors
  // ---------------------------------------------------------------------------

  qae_ram_1r1w #(
      .Width(2 * $bits(sort_rec_t)),
      .Depth(RingWords)
  ) u_ring (
      .clk_i  (clk_i),
      .re_i   (word_read_i),
      .raddr_i(read_ptr_q),
      .rdata_o(word_o),
      .we_i   (write),
      .waddr_i(write_ptr_q),
      .wdata_i(stage_q[1:0])
  );

  // A block ends after eight words or with the last word of the job. A full
  // block waits as pending until the stage shows a later record or the end of
  // the stream, so we know whether it ends the job.
  assign final_word = write && eos_q && held_q <= StageW'(2);
  assign block_full = write && !final_word && 32'(block_words_q) == BlockWords - 1;
  // An empty eos beat can follow the last record after its word has left the
  // stage, so the open block is closed then as well
  assign job_end = final_word || (eos_q && held_q == '0 && (pending_q || block_words_q != '0));
  assign announce = job_end || (block_full && kept != '0) || (pending_q && held_q != '0);

  always_comb begin
    desc.count   = write ? block_records_q + BlockW'(drain) : block_records_q;
    desc.job_end = job_end;
    desc.run_end = job_end || RunLeftW'(desc.count) == run_left_q;
  end

  qae_fifo #(
      .T    (block_desc_t),
      .Depth(2)
  ) u_blocks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (announce),
      .in_ready_o (desc_ready),
      .in_data_i  (desc),
      .out_valid_o(block_valid_o),
      .out_ready_i(block_pop_i),
      .out_data_o (block_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign empty_job_o = eos_q && held_q == '0 && records_q == '0 && open_q;
  assign records_o   = records_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q          <= '0;
      write_ptr_q     <= '0;
      read_ptr_q      <= '0;
      ring_count_q    <= '0;
      block_words_q   <= '0;
      block_records_q <= '0;
      pending_q       <= 1'b0;
      run_left_q      <= '0;
      run_records_q   <= '0;
      open_q          <= 1'b0;
      eos_q           <= 1'b0;
      records_q       <= '0;
    end else if (clear_i) begin
      held_q          <= '0;
      write_ptr_q     <= '0;
      read_ptr_q      <= '0;
      ring_count_q    <= '0;
      block_words_q   <= '0;
      block_records_q <= '0;
      pending_q       <= 1'b0;
      run_left_q      <= run_records_i;
      run_records_q   <= run_records_i;
      open_q          <= start_i;
      eos_q           <= 1'b0;
      records_q       <= '0;
    end else begin
      held_q <= kept + (take ? StageW'(lanes) : '0);
      if (take) begin
        records_q <= records_q + 32'(lanes);
        eos_q     <= key_i.eos;
      end
      if (write) begin
        write_ptr_q <= write_ptr_q + RingPtrW'(1);
      end
      if (word_read_i) begin
        read_ptr_q <= read_ptr_q + RingPtrW'(1);
      end
      ring_count_q <= ring_count_q + RingCountW'(write) - RingCountW'(word_read_i);
      if (announce) begin
        block_words_q   <= '0;
        block_records_q <= '0;
        pending_q       <= 1'b0;
        run_left_q      <= desc.run_end ? run_records_q : run_left_q - RunLeftW'(BlockRecords);
        if (job_end) begin
          open_q <= 1'b0;
        end
      end else if (write) begin
        pending_q       <= block_full;
        block_words_q   <= block_words_q + 1'b1;
        block_records_q <= block_records_q + BlockW'(drain);
      end
      if (empty_job_o) begin
        open_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT(LanesPacked, key_valid_i |-> (key_i.valid & (key_i.valid + 1'b1)) == '0)
  `QAE_ASSERT(EmptyBeatOnlyAtEos, key_valid_i |-> (key_i.valid != '0 || key_i.eos))
  `QAE_ASSERT(StageBound, held_q <= StageW'(StageRecords))
  `QAE_ASSERT(AnnounceFits, announce |-> desc_ready)
  `QAE_ASSERT(ReadOfWrittenWord, word_read_i |-> ring_count_q != '0)
  `QAE_ASSERT(RunBoundaryOnBlock, announce |-> RunLeftW'(desc.count) <= run_left_q)

endmodule
