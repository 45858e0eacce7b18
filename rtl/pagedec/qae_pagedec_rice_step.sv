// One Rice code word step: running quotient sum in, sum after the word out.
// The payload bits from the word's slot start are searched for a terminator at
// every offset the incoming sum allows, and each search result is moved by its
// offset. Sums are one-hot, so a step is an AND-OR plane with no carry chain.
`include "qae_assert.svh"

module qae_pagedec_rice_step
  import qae_pagedec_pkg::*;
#(
    parameter int unsigned InW = SpanW
) (
    // Only used for the assertion
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 clk_i,
    input  logic                 rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [      InW-1:0] sum_i,
    input  logic [InW+SpanW-2:0] taps_i,
    output logic [InW+SpanW-2:0] sum_o
);

  localparam int unsigned OutW = InW + SpanW - 1;

  // Lowest set bit of each 17-bit search window
  logic [InW-1:0][SpanW-1:0] found;

  always_comb begin
    for (int i = 0; i < InW; i++) begin
      for (int b = 0; b < SpanW; b++) begin
        found[i][b] = taps_i[i+b] && !(|(taps_i[i+:SpanW] & SpanW'((1 << b) - 1)));
      end
    end
  end

  // Sum out m is reached from sum in i when the quotient found at i is m - i
  always_comb begin
    for (int m = 0; m < OutW; m++) begin
      logic [InW-1:0] terms;
      terms = '0;
      for (int i = 0; i < InW; i++) begin
        if (m >= i && m - i < SpanW) terms[i] = sum_i[i] && found[i][m-i];
      end
      sum_o[m] = |terms;
    end
  end

  // Checks
  `QAE_ASSERT_ONEHOT0(sum_in_onehot_a, sum_i)
  `QAE_ASSERT_ONEHOT0(sum_out_onehot_a, sum_o)

endmodule
