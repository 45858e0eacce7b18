// Noise generator of one RAM model, simulation only
`ifndef SYNTHESIS
`ifndef YOSYS

module qae_ram_noise (
    input  logic        clk_i,
    output bit          own_o,
    output logic [63:0] state_o
);

  import qae_lib_pkg::*;

  // With +ram_noise_own every RAM model scrambles its read data from a
  // generator of its own instead of $urandom, so a RAM on a gated clock
  // leaves the testbench's random stream the same whether the gate works or
  // not.
  initial begin
    own_o   = $test$plusargs("ram_noise_own");
    state_o = 64'h9E37_79B9_7F4A_7C15;
  end

  always @(posedge clk_i) begin
    if (own_o) state_o <= noise_step(state_o);
  end

endmodule

`endif
`endif
