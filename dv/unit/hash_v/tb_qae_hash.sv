`include "qae_assert.svh"

// Unit testbench of qae_hash against its own table model
module tb_qae_hash;
  import qae_pkg::*;
  import qae_hash_env_pkg::*;

  logic clk;
  logic check_en;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_qae_hash_if bus (.clk(clk));

  qae_hash u_dut (
      .clk_i       (clk),
      .rst_ni      (bus.rst_n),
      .flush_i     (bus.flush),
      .clear_i     (bus.clear),
      .ready_o     (bus.ready),
      .start_i     (bus.start),
      .phase_i     (bus.phase),
      .cfg_i       (bus.cfg),
      .key_valid_i (bus.key_valid),
      .key_ready_o (bus.key_ready),
      .key_i       (bus.key),
      .res_valid_o (bus.res_valid),
      .res_ready_i (bus.res_ready),
      .res_o       (bus.res),
      .done_o      (bus.done),
      .full_o      (bus.full),
      .full_row_o  (bus.full_row),
      .build_rows_o(bus.build_rows),
      .build_null_o(bus.build_null)
  );

  // Stream checks, off while flushing because a flush may drop a held beat
  assign check_en = bus.rst_n && !bus.flush;

  `QAE_ASSERT_HANDSHAKE(key_stream, bus.key_valid, bus.key_ready, bus.key, clk, check_en)
  `QAE_ASSERT_HANDSHAKE(res_stream, bus.res_valid, bus.res_ready, bus.res, clk, check_en)
  `QAE_ASSERT(
      res_lanes_packed,
      bus.res_valid |-> (bus.res.valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111}), clk,
      check_en)
  `QAE_ASSERT(res_empty_needs_eos, (bus.res_valid && bus.res.valid == '0) |-> bus.res.eos, clk,
              check_en)

  initial begin
    hash_env_c env;
    env = new(bus);
    env.run();
    if (env.errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", env.first_error, env.errors);
      $fatal(1, "test failed");
    end
  end

endmodule
