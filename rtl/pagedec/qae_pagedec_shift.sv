// Right shift with a narrow result, built from the largest step down.
// Taking the largest step first lets every later stage keep only the bits the
// result still needs, where a shift operator would build every stage at the
// full input width.
module qae_pagedec_shift #(
    parameter int unsigned InW  = 64,
    parameter int unsigned OutW = 64,
    parameter int unsigned AmtW = 6
) (
    input  logic [ InW-1:0] data_i,
    input  logic [AmtW-1:0] amount_i,
    output logic [OutW-1:0] data_o
);

  always_comb begin
    logic [InW-1:0] stage;
    stage = data_i;
    for (int k = AmtW - 1; k >= 0; k--) begin
      if (amount_i[k]) stage = stage >> (1 << k);
    end
    data_o = OutW'(stage);
  end

endmodule
