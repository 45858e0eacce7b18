// Clock gate with the enable latched while the clock is low
`include "qae_assert.svh"

module qae_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef QAE_SYNTH_MACROS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic enable_latch;

  always_latch begin
    if (!clk_i) begin
      enable_latch = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && enable_latch;
`endif

  // An edge passes only with the enable set before it
  `QAE_ASSERT(EdgeOnlyWhenEnabled, en_i || test_en_i, clk_o, 1'b1)

endmodule
