`include "qae_assert.svh"

// Results of the rows that a grace scatter pass keeps out of the partitions.
// Null-key build rows leave as (null, row, payload), only from the overflow
// row on because the build emitted the earlier ones, and null-key or
// Bloom-rejected probe rows as (probe, null, 0), each when the hash
// configuration of the join would have emitted them, packed from lane 0. The
// pass's eos goes out as an empty beat, so qae_out counts the pass as a phase.
// While a pass runs, its stream replaces the result stream of qae_hash.
module qae_grace_emit
  import qae_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      flush_i,
    input  logic      select_i,
    input  logic      probe_side_i,
    input  logic      from_row_en_i,
    input  row_id_t   from_row_i,
    input  logic      emit_null_build_i,
    input  logic      keep_null_probe_i,
    input  logic      emit_unmatched_probe_i,
    input  logic      key_valid_i,
    output logic      key_ready_o,
    input  key_beat_t key_i,
    input  logic      hash_valid_i,
    output logic      hash_ready_o,
    input  res_beat_t hash_i,
    output logic      res_valid_o,
    input  logic      res_ready_i,
    output res_beat_t res_o,
    output logic      idle_o
);

  // Rows to emit
  logic      [Lanes-1:0] pick;
  join_res_t [Lanes-1:0] row_res;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      if (probe_side_i) begin
        pick[l] = key_i.rec[l].key_null ? keep_null_probe_i
                                        : (key_i.rec[l].bloom_miss && emit_unmatched_probe_i);
        row_res[l] = '{probe_row: key_i.rec[l].row_id, build_row: NullRowId, payload: '0};
      end else begin
        pick[l] = key_i.rec[l].key_null && emit_null_build_i &&
            (!from_row_en_i || key_i.rec[l].row_id >= from_row_i);
        row_res[l] = '{
            probe_row: NullRowId,
            build_row: key_i.rec[l].row_id,
            payload: key_i.rec[l].payload
        };
      end
      pick[l] = pick[l] && key_i.valid[l];
    end
  end

  // Pack from lane 0
  res_beat_t packed_beat;
  logic [1:0] slot[Lanes];

  always_comb begin
    packed_beat = '0;
    packed_beat.eos = key_i.eos;
    slot[0] = 2'd0;
    for (int l = 1; l < Lanes; l++) slot[l] = slot[l-1] + 2'(pick[l-1]);
    for (int l = 0; l < Lanes; l++) begin
      if (pick[l]) begin
        packed_beat.res[slot[l]]   = row_res[l];
        packed_beat.valid[slot[l]] = 1'b1;
      end
    end
  end

  logic            emit_push;
  logic            emit_ready;
  logic            emit_valid;
  logic            emit_take;
  res_beat_t       emit_beat;
  logic      [1:0] emit_count;

  assign emit_push   = key_valid_i && (pick != '0 || key_i.eos);
  assign key_ready_o = emit_ready;

  qae_fifo #(
      .T    (res_beat_t),
      .Depth(2)
  ) u_emit_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (emit_push),
      .in_ready_o (emit_ready),
      .in_data_i  (packed_beat),
      .out_valid_o(emit_valid),
      .out_ready_i(emit_take),
      .out_data_o (emit_beat),
      .count_o    (emit_count)
  );

  // Merge into the result stream
  logic            out_push;
  logic            out_ready;
  res_beat_t       out_beat;
  logic      [1:0] out_count;

  assign out_push = select_i ? emit_valid : hash_valid_i;
  assign out_beat = select_i ? emit_beat : hash_i;
  assign emit_take = select_i && out_ready;
  assign hash_ready_o = !select_i && out_ready;

  qae_fifo #(
      .T    (res_beat_t),
      .Depth(2)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_beat),
      .out_valid_o(res_valid_o),
      .out_ready_i(res_ready_i),
      .out_data_o (res_o),
      .count_o    (out_count)
  );

  assign idle_o = emit_count == '0 && out_count == '0;

  // A flush drops both streams in mid-handshake
  `QAE_ASSERT_HANDSHAKE(EmitKey, key_valid_i, key_ready_o, key_i, clk_i, (rst_ni && !flush_i))
  `QAE_ASSERT_HANDSHAKE(EmitHash, hash_valid_i, hash_ready_o, hash_i, clk_i, (rst_ni && !flush_i))
  `QAE_ASSERT(EmitOnlySelected, emit_valid |-> select_i)

endmodule
