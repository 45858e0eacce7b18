// Table rows towards qae_part, with the null build key check of NOT IN
`include "qae_assert.svh"

module qae_grace_skip
  import qae_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      flush_i,
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  key_beat_t in_i,
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output key_beat_t out_o,
    output logic      null_seen_o
);

  logic [Lanes-1:0] null_lane;
  logic             push;
  logic             fifo_ready;

  always_comb begin
    for (int l = 0; l < Lanes; l++) null_lane[l] = in_i.valid[l] && in_i.rec[l].key_null;
  end

  // A beat with no record and no eos is dropped here
  assign push = in_valid_i && (in_i.valid != '0 || in_i.eos);
  assign in_ready_o = fifo_ready;

  qae_fifo #(
      .T    (key_beat_t),
      .Depth(2)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_data_i  (in_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      null_seen_o <= 1'b0;
    end else begin
      null_seen_o <= !flush_i && in_valid_i && fifo_ready && (null_lane != '0);
    end
  end

  // A flush drops the stream in mid-handshake
  `QAE_ASSERT_HANDSHAKE(SkipIn, in_valid_i, in_ready_o, in_i, clk_i, (rst_ni && !flush_i))
  `QAE_ASSERT(SkipOutLanes, out_valid_o |-> (out_o.valid != '0 || out_o.eos))

endmodule
