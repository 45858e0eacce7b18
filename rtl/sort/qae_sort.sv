`include "qae_assert.svh"

// Sort unit. Run generation takes the key records of the input table and
// writes sorted runs to the first half of scratch, and the pass sequencer
// then merges them, through extra passes when there are more runs than the
// fan-in, into the stream of sorted records for qae_out. Run generation and
// the pass writer never write at the same time, so they share WrRun.
module qae_sort
  import qae_pkg::*;
  import qae_sort_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       flush_i,
    input  logic       start_i,
    // Sort, scratch and top-K fields of the job
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_desc_t  desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Key records from qae_keynorm
    input  logic       key_valid_i,
    output logic       key_ready_o,
    input  key_beat_t  key_i,
    // RdMerge client
    output logic       rd_req_valid_o,
    input  logic       rd_req_ready_i,
    output rd_req_t    rd_req_o,
    input  logic       rd_data_valid_i,
    output logic       rd_data_ready_o,
    input  rd_data_t   rd_data_i,
    // WrRun client
    output logic       wr_req_valid_o,
    input  logic       wr_req_ready_i,
    output wr_req_t    wr_req_o,
    output logic       wr_data_valid_o,
    input  logic       wr_data_ready_i,
    output wr_data_t   wr_data_o,
    input  logic       wr_idle_i,
    // Sorted records for qae_out
    output logic       out_valid_o,
    input  logic       out_ready_i,
    output sort_beat_t out_o,
    output logic       done_o,
    output logic       busy_o
);

  // Configuration from the descriptor
  sort_cfg_t   cfg;
  rungen_cfg_t gen_cfg;

  always_comb begin
    cfg.base = desc_i.scratch_base;
    cfg.half_lines = desc_i.scratch_lines >> 1;
    cfg.run_records = run_size(desc_i.capacity);
    cfg.fan_in = fan_in_of(desc_i.fan_in);
    cfg.topk_en = desc_i.topk != '0;
    cfg.topk = desc_i.topk;

    gen_cfg.base = desc_i.scratch_base;
    gen_cfg.run_records = cfg.run_records;
    gen_cfg.topk_en = cfg.topk_en;
    gen_cfg.topk = cfg.topk;
  end

  // Run generation
  logic gen_q;
  logic gen_done;
  logic gen_busy;
  logic [31:0] gen_records;
  logic [31:0] gen_runs;
  logic gen_wr_req_valid;
  logic gen_wr_req_ready;
  wr_req_t gen_wr_req;
  logic gen_wr_data_valid;
  logic gen_wr_data_ready;
  wr_data_t gen_wr_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= 1'b0;
    end else if (flush_i) begin
      gen_q <= 1'b0;
    end else if (start_i) begin
      gen_q <= 1'b1;
    end else if (gen_done) begin
      gen_q <= 1'b0;
    end
  end

  qae_rungen u_rungen (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .abort_i        (1'b0),
      .start_i        (start_i),
      .cfg_i          (gen_cfg),
      .key_valid_i    (key_valid_i),
      .key_ready_o    (key_ready_o),
      .key_i          (key_i),
      .wr_req_valid_o (gen_wr_req_valid),
      .wr_req_ready_i (gen_wr_req_ready),
      .wr_req_o       (gen_wr_req),
      .wr_data_valid_o(gen_wr_data_valid),
      .wr_data_ready_i(gen_wr_data_ready),
      .wr_data_o      (gen_wr_data),
      .done_o         (gen_done),
      .busy_o         (gen_busy),
      .records_o      (gen_records),
      .runs_o         (gen_runs)
  );

  // Merge passes
  logic pass_busy;
  logic pass_wr_req_valid;
  logic pass_wr_req_ready;
  wr_req_t pass_wr_req;
  logic pass_wr_data_valid;
  logic pass_wr_data_ready;
  wr_data_t pass_wr_data;

  qae_sort_pass u_pass (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .start_i        (start_i),
      .cfg_i          (cfg),
      .gen_done_i     (gen_done),
      .gen_runs_i     (gen_runs),
      .gen_records_i  (gen_records),
      .wr_idle_i      (wr_idle_i),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_ready_o(rd_data_ready_o),
      .rd_data_i      (rd_data_i),
      .wr_req_valid_o (pass_wr_req_valid),
      .wr_req_ready_i (pass_wr_req_ready),
      .wr_req_o       (pass_wr_req),
      .wr_data_valid_o(pass_wr_data_valid),
      .wr_data_ready_i(pass_wr_data_ready),
      .wr_data_o      (pass_wr_data),
      .out_valid_o    (out_valid_o),
      .out_ready_i    (out_ready_i),
      .out_o          (out_o),
      .done_o         (done_o),
      .busy_o         (pass_busy)
  );

  // WrRun belongs to run generation until it is done
  assign wr_req_valid_o = gen_q ? gen_wr_req_valid : pass_wr_req_valid;
  assign wr_req_o = gen_q ? gen_wr_req : pass_wr_req;
  assign wr_data_valid_o = gen_q ? gen_wr_data_valid : pass_wr_data_valid;
  assign wr_data_o = gen_q ? gen_wr_data : pass_wr_data;
  assign gen_wr_req_ready = gen_q && wr_req_ready_i;
  assign gen_wr_data_ready = gen_q && wr_data_ready_i;
  assign pass_wr_req_ready = !gen_q && wr_req_ready_i;
  assign pass_wr_data_ready = !gen_q && wr_data_ready_i;

  assign busy_o = gen_busy || pass_busy;

  `QAE_ASSERT(NoRunWriteAfterGen, !gen_q |-> !(gen_wr_req_valid || gen_wr_data_valid))
  `QAE_ASSERT(NoPassWriteInGen, gen_q |-> !(pass_wr_req_valid || pass_wr_data_valid))
  `QAE_ASSERT_KNOWN(DoneKnown, done_o)

endmodule
