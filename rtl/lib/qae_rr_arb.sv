// Round-robin arbiter
//
// The grant goes to the lowest requester at or above the priority pointer, or
// to the lowest requester when none is there. The pointer is kept as a mask of
// the positions above the last taken grant and moves only on advance_i.
`include "qae_assert.svh"

module qae_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [        N-1:0] req_i,
    input  logic                 advance_i,
    output logic [        N-1:0] gnt_o,
    output logic [$clog2(N)-1:0] gnt_idx_o
);

  localparam int unsigned IdxW = $clog2(N);

  if (N < 2) begin : g_bad_size
    $error("qae_rr_arb needs N >= 2");
  end

  logic [N-1:0] prio_mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  // Lowest set bit of each request vector
  assign masked_req = req_i & prio_mask_q;
  assign masked_gnt = masked_req & (~masked_req + N'(1));
  assign plain_gnt = req_i & (~req_i + N'(1));
  assign gnt_o = (masked_req != '0) ? masked_gnt : plain_gnt;

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      gnt_idx_o |= IdxW'(i) & {IdxW{gnt_o[i]}};
    end
  end

  // Priority moves past the taken grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_mask_q <= '1;
    end else if (advance_i && gnt_o != '0) begin
      prio_mask_q <= ~(gnt_o | (gnt_o - N'(1)));
    end
  end

  // Assertions
  `QAE_ASSERT_KNOWN(GrantKnown, gnt_o)
  `QAE_ASSERT_ONEHOT0(GrantOneHot, gnt_o)
  `QAE_ASSERT(GrantIsRequested, (gnt_o & ~req_i) == '0)
  `QAE_ASSERT(GrantWhenRequested, (req_i != '0) |-> (gnt_o != '0))
  `QAE_ASSERT(GrantIndex, (gnt_o != '0) |-> gnt_o[gnt_idx_o])
  `QAE_COVER(WrapAround, advance_i && gnt_o[N-1] && req_i[0])

endmodule
