// Drop of build rows before the overflow row on a grace re-read
`include "qae_assert.svh"

module qae_grace_skip
  import qae_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      flush_i,
    input  logic      skip_en_i,
    input  row_id_t   skip_row_i,
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  key_beat_t in_i,
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output key_beat_t out_o,
    output logic      null_seen_o
);

  key_beat_t             kept;
  logic      [Lanes-1:0] keep;
  logic      [Lanes-1:0] null_lane;
  logic                  push;
  logic                  fifo_ready;

  // Row IDs rise through a table, so one compare per lane finds the cut
  always_comb begin
    kept = in_i;
    for (int l = 0; l < Lanes; l++) begin
      keep[l] = in_i.valid[l] && (!skip_en_i || in_i.rec[l].row_id >= skip_row_i);
      null_lane[l] = keep[l] && in_i.rec[l].key_null;
    end
    kept.valid = keep;
  end

  // A beat left with no record and no eos is dropped here
  assign push = in_valid_i && (keep != '0 || in_i.eos);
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
      .in_data_i  (kept),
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

  `QAE_ASSERT_HANDSHAKE(SkipIn, in_valid_i, in_ready_o, in_i)
  `QAE_ASSERT(SkipOutLanes, out_valid_o |-> (out_o.valid != '0 || out_o.eos))

endmodule
