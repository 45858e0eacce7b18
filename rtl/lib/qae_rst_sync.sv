// Reset synchronizer, asynchronous assert and two-flop release
`include "qae_assert.svh"

module qae_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // Release takes two edges, assertion is immediate
  `QAE_ASSERT(ReleaseDelayed, $rose(rst_no) |-> ($past(rst_ni, 1) && $past(rst_ni, 2)), clk_i, 1'b1)
  `QAE_ASSERT(HeldInReset, !rst_ni |-> !rst_no, clk_i, 1'b1)

endmodule
