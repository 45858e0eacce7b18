`include "qae_assert.svh"

// Clock gates of qae_sort and qae_spill. Each gate opens for its unit's phase
// or busy report and, whatever that says, for every command, input beat and
// output beat of the unit, so a gap in the busy report can never lose an
// edge. Both gates also stay open while the engine is held in reset.
module qae_top_gates (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic flush_i,
    // Sort unit
    input  logic sort_job_i,
    input  logic sort_busy_i,
    input  logic sort_start_i,
    input  logic sort_rd_req_valid_i,
    input  logic sort_rd_data_valid_i,
    input  logic sort_wr_req_valid_i,
    input  logic sort_wr_data_valid_i,
    input  logic sorted_valid_i,
    input  logic sort_done_i,
    output logic sort_need_o,
    output logic sort_clk_o,
    // Spill unit
    input  logic enc_idle_i,
    input  logic reload_busy_i,
    input  logic enc_valid_i,
    input  logic reload_start_i,
    input  logic reload_add_i,
    input  logic spill_rd_req_valid_i,
    input  logic spill_rd_data_valid_i,
    input  logic code_valid_i,
    input  logic reload_valid_i,
    output logic spill_need_o,
    output logic spill_clk_o
);

  // The enables are not registered again, because a copy one cycle late would
  // shut a gate on the edge that takes a start or a flush. The reset term is
  // there for the assertions: Verilator tests disable iff only on clock edges,
  // so an assertion that was waiting for its next edge when reset came would
  // otherwise be judged on the first edge after reset, against cleared state.
  logic sort_clk_en;
  logic spill_clk_en;

  // Sort gate
  assign sort_need_o = sort_job_i || sort_busy_i;
  assign sort_clk_en = !rst_ni || sort_need_o || flush_i || sort_start_i || sort_rd_data_valid_i
      || sort_rd_req_valid_i || sort_wr_req_valid_i || sort_wr_data_valid_i || sorted_valid_i
      || sort_done_i;

  qae_clk_gate u_sort_gate (
      .clk_i    (clk_i),
      .en_i     (sort_clk_en),
      // There is no scan chain, so the test enable stays low
      .test_en_i(1'b0),
      .clk_o    (sort_clk_o)
  );

  // Spill gate
  assign spill_need_o = !enc_idle_i || reload_busy_i;
  assign spill_clk_en = !rst_ni || spill_need_o || flush_i || enc_valid_i || reload_start_i
      || reload_add_i || spill_rd_data_valid_i || spill_rd_req_valid_i || code_valid_i
      || reload_valid_i;

  qae_clk_gate u_spill_gate (
      .clk_i    (clk_i),
      .en_i     (spill_clk_en),
      .test_en_i(1'b0),
      .clk_o    (spill_clk_o)
  );

  `QAE_ASSERT_KNOWN(GateEnablesKnown, {sort_clk_en, spill_clk_en}, clk_i, rst_ni)

endmodule
