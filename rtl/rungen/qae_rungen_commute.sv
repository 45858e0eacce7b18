`include "qae_assert.svh"

// Commutator of the streaming bitonic network. Lane 1 is delayed by Delay
// words, the lanes of every word whose block index has bit log2(Delay) set are
// swapped, and lane 0 is then delayed by Delay words. Records 2 x Delay apart
// in natural order come out in one word, and the same unit puts them back.
module qae_rungen_commute #(
    parameter int unsigned Width  = 8,
    parameter int unsigned Delay  = 1,
    parameter int unsigned IndexW = 3
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic                         advance_i,
    input  logic                         valid_i,
    input  logic [IndexW-1:0]            index_i,
    input  logic [       1:0][Width-1:0] word_i,
    output logic                         valid_o,
    output logic [IndexW-1:0]            index_o,
    output logic [       1:0][Width-1:0] word_o
);

  localparam int unsigned SwapBit = $clog2(Delay);

  logic [Delay-1:0][Width-1:0] lane1_q;
  logic [Delay-1:0][Width-1:0] lane0_q;
  logic [Delay-1:0] valid_q;
  logic [Delay-1:0][IndexW-1:0] index_q;

  logic swap;
  logic [Width-1:0] lane0;
  logic [Width-1:0] lane1;

  // Bubbles never swap, so a block's tail leaves unchanged past a gap
  assign swap = valid_i && index_i[SwapBit];
  assign lane0 = swap ? lane1_q[Delay-1] : word_i[0];
  assign lane1 = swap ? word_i[0] : lane1_q[Delay-1];

  assign word_o[0] = lane0_q[Delay-1];
  assign word_o[1] = lane1;
  assign valid_o = valid_q[Delay-1];
  assign index_o = index_q[Delay-1];

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int unsigned d = Delay - 1; d > 0; d--) begin
        lane1_q[d] <= lane1_q[d-1];
        lane0_q[d] <= lane0_q[d-1];
        index_q[d] <= index_q[d-1];
      end
      lane1_q[0] <= word_i[1];
      lane0_q[0] <= lane0;
      index_q[0] <= index_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (advance_i) begin
      for (int unsigned d = Delay - 1; d > 0; d--) begin
        valid_q[d] <= valid_q[d-1];
      end
      valid_q[0] <= valid_i;
    end
  end

  // A block never has a gap inside, so a swapping word always meets a word of
  // its own block in the delayed lane
  `QAE_ASSERT(SwapMeetsWord, swap |-> valid_q[Delay-1])

  if (Delay < 1 || 2 ** SwapBit != Delay) begin : g_bad_delay
    $error("qae_rungen_commute needs a power-of-two Delay");
  end

endmodule
