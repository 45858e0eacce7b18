`include "qae_assert.svh"

// 64-bit byte counter with the carry into the upper half registered
module qae_axi_bytecnt #(
    parameter int unsigned IncW = 7
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            clear_i,
    input  logic            inc_valid_i,
    input  logic [IncW-1:0] inc_i,
    output logic [    63:0] count_o
);

  logic [31:0] low_q;
  logic [31:0] high_q;
  logic carry_q;
  logic [32:0] low_sum;

  assign low_sum = {1'b0, low_q} + {{(33 - IncW) {1'b0}}, inc_i};

  // The upper half can trail the lower one by a cycle after a wrap. The
  // counters are only read once the traffic has drained.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q   <= '0;
      high_q  <= '0;
      carry_q <= 1'b0;
    end else if (clear_i) begin
      low_q   <= '0;
      high_q  <= '0;
      carry_q <= 1'b0;
    end else begin
      carry_q <= inc_valid_i && low_sum[32];
      if (inc_valid_i) low_q <= low_sum[31:0];
      if (carry_q) high_q <= high_q + 1'b1;
    end
  end

  assign count_o = {high_q, low_q};

  `QAE_ASSERT_KNOWN(ByteCntKnown, count_o)

endmodule
