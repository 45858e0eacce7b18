`include "qae_assert.svh"

// Record counters of the 64 partitions, up to four increments per cycle
module qae_part_count
  import qae_pkg::*;
  import qae_part_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    input  logic [     Lanes-1:0]                 valid_i,
    input  logic [     Lanes-1:0][PartDigitW-1:0] part_i,
    output logic [PartFanout-1:0][    CountW-1:0] count_o
);

  logic [Lanes-1:0] valid_q;
  logic [Lanes-1:0][PartDigitW-1:0] part_q;
  logic [PartFanout-1:0][CountW-1:0] count_q;
  logic [PartFanout-1:0][2:0] increment;

  // Lane register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      part_q  <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_i;
      part_q  <= part_i;
    end
  end

  // Increment of every counter
  always_comb begin
    for (int unsigned p = 0; p < PartFanout; p++) begin
      increment[p] = '0;
      for (int unsigned l = 0; l < Lanes; l++) begin
        increment[p] += 3'(valid_q[l] && part_q[l] == PartDigitW'(p));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else begin
      for (int unsigned p = 0; p < PartFanout; p++) begin
        count_q[p] <= count_q[p] + CountW'(increment[p]);
      end
    end
  end

  assign count_o = count_q;

  `QAE_ASSERT_KNOWN(ValidKnown, valid_i)

endmodule
