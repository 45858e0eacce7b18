`include "qae_assert.svh"

// Key stream routing of a grace join. The table key stream (out of the Bloom
// filter) goes either to qae_hash or, through the null check, to qae_part with
// a copy for the result emitter. qae_part can also take a reloaded partition,
// and qae_hash takes a reloaded partition during the partition pairs. Every
// sink is fed through a two-entry FIFO, so the muxes end in registers and no
// ready crosses a mux. On the way into qae_hash a chunk reload can drop every
// record before a given row.
module qae_grace_route
  import qae_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            flush_i,
    input  logic      [1:0] part_source_i,
    input  logic            hash_reload_i,
    input  logic            reload_start_i,
    input  logic            seek_i,
    input  logic            emit_en_i,
    input  row_id_t         seek_row_i,
    input  logic            key_valid_i,
    output logic            key_ready_o,
    input  key_beat_t       key_i,
    input  logic            reload_valid_i,
    output logic            reload_ready_o,
    input  key_beat_t       reload_i,
    output logic            hash_valid_o,
    input  logic            hash_ready_i,
    output key_beat_t       hash_o,
    output logic            part_valid_o,
    input  logic            part_ready_i,
    output key_beat_t       part_o,
    output logic            emit_valid_o,
    input  logic            emit_ready_i,
    output key_beat_t       emit_o,
    output logic            null_seen_o
);

  localparam logic [1:0] FromNone = 2'd0;
  localparam logic [1:0] FromTable = 2'd1;
  localparam logic [1:0] FromReload = 2'd3;

  logic      table_to_part;
  logic      hash_in_valid;
  logic      hash_in_ready;
  key_beat_t hash_in;
  logic      skip_in_valid;
  logic      skip_in_ready;
  logic      skip_valid;
  logic      skip_ready;
  key_beat_t skip_out;
  logic      part_in_valid;
  logic      part_in_ready;
  key_beat_t part_in;
  logic      emit_in_valid;
  logic      emit_in_ready;

  assign table_to_part = part_source_i == FromTable;

  // Reloaded rows into qae_hash. While seeking, every record before the one
  // with row ID seek_row_i is dropped and the rest is shifted down to lane 0.
  // Row IDs are unique within a partition, so the match is exact.
  logic                  seek_found_q;
  logic      [Lanes-1:0] seek_hit;
  logic                  seek_any;
  logic      [      1:0] seek_shift;
  key_beat_t             reload_kept;
  logic                  reload_push;

  always_comb begin
    seek_any   = 1'b0;
    seek_shift = '0;
    for (int l = Lanes - 1; l >= 0; l--) begin
      seek_hit[l] = reload_i.valid[l] && reload_i.rec[l].row_id == seek_row_i;
      if (seek_hit[l]) begin
        seek_any   = 1'b1;
        seek_shift = 2'(l);
      end
    end

    reload_kept = reload_i;
    if (seek_i && !seek_found_q) begin
      reload_kept.valid = '0;
      if (seek_any) begin
        for (int l = 0; l < Lanes; l++) begin
          if (l + int'(seek_shift) < Lanes) begin
            reload_kept.rec[l]   = reload_i.rec[l+int'(seek_shift)];
            reload_kept.valid[l] = reload_i.valid[l+int'(seek_shift)];
          end
        end
      end
    end
  end

  assign reload_push = reload_valid_i && (reload_kept.valid != '0 || reload_kept.eos);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seek_found_q <= 1'b0;
    end else if (flush_i || reload_start_i) begin
      seek_found_q <= 1'b0;
    end else if (hash_reload_i && reload_valid_i && reload_ready_o && seek_any) begin
      seek_found_q <= 1'b1;
    end
  end

  // Into qae_hash
  assign hash_in_valid = hash_reload_i ? reload_push : (key_valid_i && !table_to_part);
  assign hash_in = hash_reload_i ? reload_kept : key_i;

  qae_fifo #(
      .T    (key_beat_t),
      .Depth(2)
  ) u_hash_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (hash_in_valid),
      .in_ready_o (hash_in_ready),
      .in_data_i  (hash_in),
      .out_valid_o(hash_valid_o),
      .out_ready_i(hash_ready_i),
      .out_data_o (hash_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Table rows towards qae_part
  assign skip_in_valid = key_valid_i && table_to_part;
  assign key_ready_o   = table_to_part ? skip_in_ready : hash_in_ready;

  qae_grace_skip u_skip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (skip_in_valid),
      .in_ready_o (skip_in_ready),
      .in_i       (key_i),
      .out_valid_o(skip_valid),
      .out_ready_i(skip_ready),
      .out_o      (skip_out),
      .null_seen_o(null_seen_o)
  );

  // Fork to qae_part and the emitter, taken when both have room
  assign emit_in_valid = skip_valid && emit_en_i && table_to_part && part_in_ready;
  assign skip_ready = table_to_part && part_in_ready && (emit_in_ready || !emit_en_i);

  // Into qae_part
  always_comb begin
    part_in_valid = 1'b0;
    part_in = skip_out;
    unique case (part_source_i)
      FromTable: part_in_valid = skip_valid && (emit_in_ready || !emit_en_i);
      FromReload: begin
        part_in_valid = reload_valid_i && !hash_reload_i;
        part_in = reload_i;
      end
      default:   ;
    endcase
  end

  assign reload_ready_o = hash_reload_i ? hash_in_ready
                                        : ((part_source_i == FromReload) && part_in_ready);

  qae_fifo #(
      .T    (key_beat_t),
      .Depth(2)
  ) u_part_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (part_in_valid),
      .in_ready_o (part_in_ready),
      .in_data_i  (part_in),
      .out_valid_o(part_valid_o),
      .out_ready_i(part_ready_i),
      .out_data_o (part_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  qae_fifo #(
      .T    (key_beat_t),
      .Depth(2)
  ) u_emit_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (emit_in_valid),
      .in_ready_o (emit_in_ready),
      .in_data_i  (skip_out),
      .out_valid_o(emit_valid_o),
      .out_ready_i(emit_ready_i),
      .out_data_o (emit_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  `QAE_ASSERT(RouteNoNone, part_source_i == FromNone |-> !part_in_valid)
  `QAE_ASSERT(RouteReloadOneSink,
              reload_valid_i |-> !(hash_reload_i && part_source_i == FromReload))
  // A flush drops the stream in mid-handshake, as qae_bloom drops its valid
  `QAE_ASSERT_HANDSHAKE(RouteKey, key_valid_i, key_ready_o, key_i, clk_i, (rst_ni && !flush_i))

endmodule
