`include "qae_assert.svh"

// Run generator of the sort path. Key records are gathered into blocks of 16,
// sorted by a bitonic network and then merged level by level, each level
// doubling the sequence length, until a sequence is a whole run. The level
// buffers are the scratchpad. Finished runs go to scratch memory through the
// WrRun client as 32-byte sort records, with top-K applied per run.
module qae_rungen
  import qae_pkg::*;
  import qae_rungen_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,
    input  logic               abort_i,
    input  logic               start_i,
    input  rungen_cfg_t        cfg_i,
    input  logic               key_valid_i,
    output logic               key_ready_o,
    input  key_beat_t          key_i,
    output logic               wr_req_valid_o,
    input  logic               wr_req_ready_i,
    output wr_req_t            wr_req_o,
    output logic               wr_data_valid_o,
    input  logic               wr_data_ready_i,
    output wr_data_t           wr_data_o,
    output logic               done_o,
    output logic               busy_o,
    output logic        [31:0] records_o,
    output logic        [31:0] runs_o
);

  logic clear;
  assign clear = flush_i || abort_i || start_i;

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------

  logic busy_q;
  logic [Levels-1:0] bypass_q;
  logic empty_job;
  logic write_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      bypass_q <= '0;
    end else if (clear) begin
      busy_q <= start_i && !flush_i && !abort_i;
      for (int unsigned l = 0; l < Levels; l++) begin
        bypass_q[l] <= (cfg_i.run_records >> (l + $clog2(BlockRecords))) <= 32'd1;
      end
    end else if (done_o) begin
      busy_q <= 1'b0;
    end
  end

  assign done_o = busy_q && (empty_job || write_done);
  assign busy_o = busy_q;

  // ---------------------------------------------------------------------------
  // Blocks and the bitonic network
  // ---------------------------------------------------------------------------

  logic block_valid;
  logic block_pop;
  block_desc_t block;
  logic word_read;
  sort_rec_t [1:0] ring_word;
  logic [Levels:0] word_valid;
  logic [Levels:0] word_ready;
  // The levels pass words straight through when bypassed, and Verilator sees
  // the array as one signal, which it reports as a loop
  /* verilator lint_off UNOPTFLAT */
  run_word_t word[Levels+1];
  /* verilator lint_on UNOPTFLAT */

  qae_rungen_intake u_intake (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .start_i      (start_i && !flush_i && !abort_i),
      .run_records_i($clog2(RunRecords + 1)'(cfg_i.run_records)),
      .key_valid_i  (key_valid_i),
      .key_ready_o  (key_ready_o),
      .key_i        (key_i),
      .block_valid_o(block_valid),
      .block_pop_i  (block_pop),
      .block_o      (block),
      .word_read_i  (word_read),
      .word_o       (ring_word),
      .empty_job_o  (empty_job),
      .records_o    (records_o)
  );

  qae_rungen_bitonic u_bitonic (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .block_valid_i(block_valid),
      .block_pop_o  (block_pop),
      .block_i      (block),
      .word_read_o  (word_read),
      .word_i       (ring_word),
      .out_valid_o  (word_valid[0]),
      .out_ready_i  (word_ready[0]),
      .out_o        (word[0])
  );

  // ---------------------------------------------------------------------------
  // Merge levels
  // ---------------------------------------------------------------------------

  for (genvar l = 0; l < Levels; l++) begin : g_level
    qae_rungen_level #(
        .Depth((BlockRecords / 2) << l)
    ) u_level (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear),
        .bypass_i   (bypass_q[l]),
        .in_valid_i (word_valid[l]),
        .in_ready_o (word_ready[l]),
        .in_i       (word[l]),
        .out_valid_o(word_valid[l+1]),
        .out_ready_i(word_ready[l+1]),
        .out_o      (word[l+1])
    );
  end

  // ---------------------------------------------------------------------------
  // Run writer
  // ---------------------------------------------------------------------------

  qae_rungen_write u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .cfg_i          (cfg_i),
      .in_valid_i     (word_valid[Levels]),
      .in_ready_o     (word_ready[Levels]),
      .in_i           (word[Levels]),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .done_o         (write_done),
      .runs_o         (runs_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT(StartWhenIdle, start_i |-> !busy_q)
  `QAE_ASSERT(
      RunSizeLegal,
      start_i |-> (cfg_i.run_records >= 32'(BlockRecords) && cfg_i.run_records <= 32'(RunRecords) && $onehot
      (cfg_i.run_records)))
  `QAE_ASSERT(NoWriteWhenIdle, !busy_q |-> (!wr_req_valid_o && !wr_data_valid_o))
  `QAE_ASSERT(WholeRunsOut, (word_valid[Levels] && word[Levels].last) |-> word[Levels].run_end)
  `QAE_ASSERT_KNOWN(DoneKnown, done_o)

endmodule
