`include "qae_assert.svh"

// Key normalization and hashing for four rows per beat. The first stage turns
// each key column into its order-preserving bytes and shifts them to the
// column's place in the 16-byte key. The places come from layout registers
// that are loaded from cfg_i, so no row waits on a prefix sum. The next two
// stages compute the CRC-32C hashes, and beats close up bubbles on the way.
module qae_keynorm
  import qae_pkg::*;
  import qae_keynorm_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         flush_i,
    input  keynorm_cfg_t cfg_i,
    input  logic         row_valid_i,
    output logic         row_ready_o,
    input  row_beat_t    row_i,
    output logic         key_valid_o,
    input  logic         key_ready_i,
    output key_beat_t    key_o
);

  localparam logic [63:0] CanonicalNan = 64'h7FF8_0000_0000_0000;
  localparam logic [63:0] NegativeZero = 64'h8000_0000_0000_0000;

  // ---------------------------------------------------------------------------
  // Column layout
  // ---------------------------------------------------------------------------

  col_layout_t [MaxKeyCols-1:0] layout_d;
  col_layout_t [MaxKeyCols-1:0] layout_q;
  logic [MaxKeyCols-1:0] key_active_d;
  logic [MaxKeyCols-1:0] key_active_q;
  logic [ColSlotW-1:0] payload_slot_q;
  logic payload_en_q;
  logic sort_mode_q;

  always_comb begin
    logic [5:0] offset;
    logic [5:0] value_offset;
    logic [5:0] value_end;
    logic [4:0] bytes;
    logic active;
    offset = '0;
    for (int unsigned k = 0; k < MaxKeyCols; k++) begin
      active = 2'(k) <= cfg_i.key_cols_m1;
      bytes = key_col_bytes(cfg_i.key_type[k], cfg_i.key_width_m1[k]);
      key_active_d[k] = active;

      layout_d[k].is_f64 = cfg_i.key_type[k] == TypeF64;
      layout_d[k].sign_sel = '0;
      if (is_signed_type(cfg_i.key_type[k])) begin
        layout_d[k].sign_sel = {bytes == 5'd8, bytes == 5'd4, bytes == 5'd2, bytes == 5'd1};
      end
      layout_d[k].byte_mask = 16'((17'd1 << bytes) - 17'd1);
      layout_d[k].invert = cfg_i.sort_mode && cfg_i.desc[k];
      layout_d[k].null_code = cfg_i.nulls_last[k];

      // Null byte ahead of the value
      layout_d[k].null_byte = cfg_i.sort_mode && cfg_i.nullable[k] && active;
      layout_d[k].null_pos = '0;
      if (layout_d[k].null_byte && offset < 6'd16) begin
        layout_d[k].null_pos = 16'd1 << offset[3:0];
      end

      value_offset = offset + 6'(layout_d[k].null_byte);
      value_end = value_offset + 6'(bytes);
      layout_d[k].fits = active && bytes != '0 && value_end <= 6'd16;
      layout_d[k].shift = 4'(6'd16 - value_end);
      if (active) begin
        offset = value_end;
      end
    end
  end

  // The configuration is stable through a phase, so the layout registers
  // simply follow it one cycle behind
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layout_q       <= '0;
      key_active_q   <= '0;
      payload_slot_q <= '0;
      payload_en_q   <= 1'b0;
      sort_mode_q    <= 1'b0;
    end else begin
      layout_q       <= layout_d;
      key_active_q   <= key_active_d;
      payload_slot_q <= ColSlotW'(cfg_i.key_cols_m1) + ColSlotW'(1);
      payload_en_q   <= cfg_i.payload_en;
      sort_mode_q    <= cfg_i.sort_mode;
    end
  end

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------

  function automatic logic [63:0] f64_order(logic [63:0] value);
    logic [63:0] canonical;
    if (&value[62:52] && |value[51:0]) begin
      canonical = CanonicalNan;
    end else if (value == NegativeZero) begin
      canonical = '0;
    end else begin
      canonical = value;
    end
    return canonical[63] ? ~canonical : {1'b1, canonical[62:0]};
  endfunction

  // Bytes of one column, null byte included, moved to their place in the key.
  // Null byte codes are 0x00 or 0x01, so only the low bit of that byte is set.
  function automatic logic [KeyW-1:0] place_column(col_layout_t layout, logic [ValueW-1:0] value,
                                                   logic is_null);
    logic [ValueW-1:0] bits;
    logic [ValueW-1:0] mask;
    logic [KeyW-1:0] placed;
    logic code;
    if (layout.is_f64) begin
      bits = {64'd0, f64_order(value[63:0])};
    end else begin
      bits = value;
      bits[7] ^= layout.sign_sel[0];
      bits[15] ^= layout.sign_sel[1];
      bits[31] ^= layout.sign_sel[2];
      bits[63] ^= layout.sign_sel[3];
    end
    for (int unsigned b = 0; b < KeyBytes; b++) begin
      mask[8*b+:8] = {8{layout.byte_mask[b]}};
    end
    bits &= mask;
    if (is_null) begin
      bits = '0;
    end
    if (layout.invert) begin
      bits ^= mask;
    end
    if (!layout.fits) begin
      bits = '0;
    end
    placed = bits << {layout.shift, 3'd0};

    code   = is_null ? layout.null_code : !layout.null_code;
    for (int unsigned b = 0; b < KeyBytes; b++) begin
      placed[KeyW-8-8*b] |= layout.null_byte && layout.null_pos[b] && code;
    end
    return placed;
  endfunction

  norm_rec_t [Lanes-1:0] norm;

  always_comb begin
    logic any_null;
    for (int unsigned l = 0; l < Lanes; l++) begin
      norm[l].key = '0;
      any_null = 1'b0;
      for (int unsigned k = 0; k < MaxKeyCols; k++) begin
        norm[l].key |= place_column(layout_q[k], row_i.row[l].value[k], row_i.row[l].is_null[k]);
        any_null |= key_active_q[k] && row_i.row[l].is_null[k];
      end

      // Join keys with a null compare equal to nothing
      if (!sort_mode_q && any_null) begin
        norm[l].key = '0;
      end
      norm[l].key_null = any_null;
      norm[l].row_id   = row_i.row[l].row_id;
      norm[l].payload  = '0;
      if (payload_en_q && !row_i.row[l].is_null[payload_slot_q]) begin
        norm[l].payload = row_i.row[l].value[payload_slot_q][PayloadW-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------

  logic alive_q;
  logic norm_valid_q;
  logic chunk_valid_q;
  logic out_valid_q;
  logic norm_ready;
  logic chunk_ready;
  logic out_ready;
  logic norm_load;
  logic chunk_load;
  logic out_load;

  assign out_ready   = !out_valid_q || key_ready_i;
  assign chunk_ready = !chunk_valid_q || out_ready;
  assign norm_ready  = !norm_valid_q || chunk_ready;

  assign norm_load   = row_valid_i && norm_ready && alive_q && !flush_i;
  assign chunk_load  = norm_valid_q && chunk_ready;
  assign out_load    = chunk_valid_q && out_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q       <= 1'b0;
      norm_valid_q  <= 1'b0;
      chunk_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else if (flush_i) begin
      alive_q       <= 1'b1;
      norm_valid_q  <= 1'b0;
      chunk_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      if (norm_ready) begin
        norm_valid_q <= row_valid_i && alive_q;
      end
      if (chunk_ready) begin
        chunk_valid_q <= norm_valid_q;
      end
      if (out_ready) begin
        out_valid_q <= chunk_valid_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage registers and hashes
  // ---------------------------------------------------------------------------

  norm_rec_t [Lanes-1:0] norm_q;
  norm_rec_t [Lanes-1:0] chunk_q;
  norm_rec_t [Lanes-1:0] out_q;
  logic [Lanes-1:0] norm_lanes_q;
  logic [Lanes-1:0] chunk_lanes_q;
  logic [Lanes-1:0] out_lanes_q;
  logic norm_eos_q;
  logic chunk_eos_q;
  logic out_eos_q;
  logic [Lanes-1:0][31:0] hash;

  always_ff @(posedge clk_i) begin
    if (norm_load) begin
      norm_q       <= norm;
      norm_lanes_q <= row_i.valid;
      norm_eos_q   <= row_i.eos;
    end
    if (chunk_load) begin
      chunk_q       <= norm_q;
      chunk_lanes_q <= norm_lanes_q;
      chunk_eos_q   <= norm_eos_q;
    end
    if (out_load) begin
      out_q       <= chunk_q;
      out_lanes_q <= chunk_lanes_q;
      out_eos_q   <= chunk_eos_q;
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    qae_keynorm_crc #(
        .Bytes(KeyBytes),
        .Seed (HashSeed)
    ) u_crc (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .chunk_en_i(chunk_load),
        .sum_en_i  (out_load),
        .data_i    (norm_q[l].key),
        .hash_o    (hash[l])
    );

    assign key_o.rec[l].key        = out_q[l].key;
    assign key_o.rec[l].key_null   = out_q[l].key_null;
    assign key_o.rec[l].hash       = hash[l];
    assign key_o.rec[l].bloom_miss = 1'b0;
    assign key_o.rec[l].row_id     = out_q[l].row_id;
    assign key_o.rec[l].payload    = out_q[l].payload;
  end

  assign key_o.valid = out_lanes_q;
  assign key_o.eos   = out_eos_q;
  assign key_valid_o = out_valid_q && !flush_i;
  // Nothing is taken in the first cycle out of reset
  assign row_ready_o = alive_q && (norm_ready || flush_i);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  function automatic logic lanes_packed(logic [Lanes-1:0] valid, logic eos);
    return ((valid & (valid + Lanes'(1))) == '0) && (valid != '0 || eos);
  endfunction

  `QAE_ASSERT_KNOWN(RowReadyKnown, row_ready_o)
  `QAE_ASSERT_KNOWN(KeyValidKnown, key_valid_o)

  // Handshakes, released by a flush
  logic row_stall;
  logic key_stall;
  assign row_stall = row_valid_i && !row_ready_o;
  assign key_stall = key_valid_o && !key_ready_i;
  `QAE_ASSERT(RowInHeld, row_stall |=> (flush_i || (row_valid_i && $stable(row_i))))
  `QAE_ASSERT(KeyOutHeld, key_stall |=> (flush_i || (key_valid_o && $stable(key_o))))
  `QAE_ASSERT(RowLanesPacked, row_valid_i |-> lanes_packed(row_i.valid, row_i.eos))
  `QAE_ASSERT(KeyLanesPacked, key_valid_o |-> lanes_packed(key_o.valid, key_o.eos))
  logic [MaxKeyCols-1:0] key_fits;
  always_comb begin
    for (int unsigned k = 0; k < MaxKeyCols; k++) begin
      key_fits[k] = layout_q[k].fits || !key_active_q[k];
    end
  end

  // Rows must not meet a layout that is still catching up with cfg_i
  `QAE_ASSERT(KeyFits, norm_load |-> (key_fits == '1))
  `QAE_ASSERT(LayoutCurrent, norm_load |-> $stable(cfg_i))
  `QAE_COVER(StallFull, norm_valid_q && chunk_valid_q && out_valid_q && !key_ready_i)
  `QAE_COVER(EmptyEos, key_valid_o && key_ready_i && key_o.eos && key_o.valid == '0)

endmodule
