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

  localparam int unsigned HalfW = 32;

  logic [HalfW-1:0] low_q;
  logic [HalfW-1:0] high_q;
  logic [HalfW-1:0] high_next_q;
  logic             carry_q;
  logic [  HalfW:0] low_sum;

  assign low_sum = {1'b0, low_q} + {{(HalfW + 1 - IncW) {1'b0}}, inc_i};

  // The carry out of the lower half is applied a cycle late to keep the
  // 64-bit add out of one cycle. We keep high_q + 1 ready beside high_q and
  // pick it while the carry is pending, so the output never tears.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q       <= '0;
      high_q      <= '0;
      high_next_q <= HalfW'(1);
      carry_q     <= 1'b0;
    end else if (clear_i) begin
      low_q       <= '0;
      high_q      <= '0;
      high_next_q <= HalfW'(1);
      carry_q     <= 1'b0;
    end else begin
      carry_q <= inc_valid_i && low_sum[HalfW];
      if (inc_valid_i) low_q <= low_sum[HalfW-1:0];
      if (carry_q) begin
        high_q      <= high_next_q;
        high_next_q <= high_next_q + 1'b1;
      end
    end
  end

  assign count_o = {carry_q ? high_next_q : high_q, low_q};

  `QAE_ASSERT_KNOWN(ByteCntKnown, count_o)
  `QAE_ASSERT(ByteCntNextAhead, high_next_q == high_q + 1'b1)

endmodule
