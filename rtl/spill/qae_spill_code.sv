// Code word generation and per-field bit packing of spill groups.
// A beat waits here until the option of its group is known, then each field
// forms four code words, compacts them into one dense chunk at the running
// offsets, and appends the chunk to its held bits in the same stage. Whole 64-bit words go to
// the field's word queue in the packer, and the last beat of a group pads the
// held bits to a whole word. The whole pipeline stalls together on stall_i.
`include "qae_assert.svh"

module qae_spill_code
  import qae_pkg::*;
  import qae_spill_pkg::*;
(
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   flush_i,
    input  logic                                                   stall_i,
    // Beats and group headers
    input  logic                                                   beat_valid_i,
    output logic                                                   beat_ready_o,
    input  enc_beat_t                                              beat_i,
    input  logic                                                   hdr_valid_i,
    output logic                                                   hdr_ready_o,
    input  spill_hdr_t                                             hdr_i,
    // Group info and field words to the packer
    output logic                                                   info_valid_o,
    output grp_info_t                                              info_o,
    output logic       [SpillFields-1:0][    FieldPushW-1:0]       push_count_o,
    output logic       [SpillFields-1:0][FieldPushWords-1:0][63:0] push_word_o,
    output logic                                                   busy_o
);

  typedef struct packed {
    logic [PartDigitW-1:0] part;
    logic                  first;
    logic                  last;
    spill_hdr_t            hdr;
  } tag_t;

  logic en;
  logic take;

  assign en = !stall_i;
  assign take = en && beat_valid_i && hdr_valid_i;
  assign beat_ready_o = take;
  assign hdr_ready_o = take && beat_i.last;

  // ---------------------------------------------------------------------------
  // Stage 1: the value each lane codes
  // ---------------------------------------------------------------------------

  // Bit-packed blocks and the first value of a group code the raw value, Rice
  // codes the mapped difference, so only one of the two is kept
  logic s1_valid_q;
  tag_t s1_tag_q;
  logic [Lanes-1:0] s1_lane_q;
  field_vals_t [SpillFields-1:0] s1_source_q;
  logic [SpillFields-1:0][MaxFieldW-1:0] prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
    end else if (en) begin
      s1_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      s1_tag_q  <= '{part: beat_i.part, first: beat_i.first, last: beat_i.last, hdr: hdr_i};
      s1_lane_q <= beat_i.valid;
      for (int f = 0; f < SpillFields; f++) begin
        for (int l = 0; l < Lanes; l++) begin
          logic [MaxFieldW-1:0] pred;
          logic head;
          pred = (l == 0) ? prev_q[f] : beat_i.value[f][l-1];
          head = beat_i.first && l == 0;
          if (hdr_i.blk[f].mode == BlkRice && !head) begin
            s1_source_q[f][l] <= zigzag(beat_i.value[f][l] - pred, FieldWidths[f]);
          end else begin
            s1_source_q[f][l] <= beat_i.value[f][l];
          end
        end
        prev_q[f] <= beat_i.value[f][Lanes-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: code words and their lengths
  // ---------------------------------------------------------------------------

  logic s2_valid_q;
  tag_t s2_tag_q;
  logic [SpillFields-1:0][Lanes-1:0][CodeW-1:0] s2_code_q;
  logic [SpillFields-1:0][Lanes-1:0][CodeLenW-1:0] s2_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (flush_i) begin
      s2_valid_q <= 1'b0;
    end else if (en) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en && s1_valid_q) begin
      s2_tag_q <= s1_tag_q;
      for (int f = 0; f < SpillFields; f++) begin
        for (int l = 0; l < Lanes; l++) begin
          logic [CodeW-1:0] code;
          logic [CodeLenW-1:0] len;
          logic [MaxFieldW-1:0] source;
          logic [4:0] quotient;
          logic [MaxFieldW:0] tail;
          logic [5:0] k;
          logic head;

          head = s1_tag_q.first && l == 0;
          source = s1_source_q[f][l];
          k = s1_tag_q.hdr.blk[f].param[5:0];
          code = CodeW'(source);
          len = '0;
          unique case (s1_tag_q.hdr.blk[f].mode)
            BlkPacked: len = CodeLenW'(s1_tag_q.hdr.blk[f].param);
            BlkConst:  len = head ? CodeLenW'(FieldWidths[f]) : '0;
            default: begin
              if (head) begin
                len = CodeLenW'(FieldWidths[f]);
              end else begin
                quotient = 5'(source >> k);
                tail = {source & ((MaxFieldW'(1) << k) - MaxFieldW'(1)), 1'b1};
                code = CodeW'(tail) << quotient;
                len = CodeLenW'(quotient) + CodeLenW'(k) + CodeLenW'(1);
              end
            end
          endcase
          if (!s1_lane_q[l]) len = '0;
          s2_code_q[f][l] <= code & ((CodeW'(1) << len) - CodeW'(1));
          s2_len_q[f][l]  <= len;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Four code words compacted into one chunk per field
  // ---------------------------------------------------------------------------

  logic [SpillFields-1:0][ChunkW-1:0] chunk;
  logic [SpillFields-1:0][ChunkLenW-1:0] chunk_bits;

  always_comb begin
    for (int f = 0; f < SpillFields; f++) begin
      logic [ChunkLenW-1:0] offset;
      chunk[f] = '0;
      offset   = '0;
      for (int l = 0; l < Lanes; l++) begin
        chunk[f] = chunk[f] | (ChunkW'(s2_code_q[f][l]) << offset);
        offset   = offset + ChunkLenW'(s2_len_q[f][l]);
      end
      chunk_bits[f] = offset;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: held bits and whole words per field
  // ---------------------------------------------------------------------------

  localparam int unsigned JoinW = 64 * FieldPushWords;

  logic [SpillFields-1:0][62:0] held_q, held_d;
  logic [SpillFields-1:0][5:0] held_len_q, held_len_d;
  logic push_valid_q;
  logic [SpillFields-1:0][FieldPushW-1:0] push_count_q, push_count_d;
  logic [SpillFields-1:0][FieldPushWords-1:0][63:0] push_word_q, push_word_d;
  logic info_valid_q;
  grp_info_t info_q, info_d;

  always_comb begin
    for (int f = 0; f < SpillFields; f++) begin
      logic [JoinW-1:0] joined;
      logic [ChunkLenW:0] total;
      logic [FieldPushW-1:0] full;
      joined = JoinW'(held_q[f]) | (JoinW'(chunk[f]) << held_len_q[f]);
      total = (ChunkLenW + 1)'(held_len_q[f]) + (ChunkLenW + 1)'(chunk_bits[f]);
      full = FieldPushW'(total >> 6);
      push_word_d[f] = joined;
      if (s2_tag_q.last) begin
        push_count_d[f] = FieldPushW'((total + (ChunkLenW + 1)'(63)) >> 6);
        held_d[f] = '0;
        held_len_d[f] = '0;
      end else begin
        push_count_d[f] = full;
        held_d[f] = 63'(joined >> {full, 6'd0});
        held_len_d[f] = total[5:0];
      end
    end

    info_d = '0;
    info_d.hdr = s2_tag_q.hdr;
    info_d.part = s2_tag_q.part;
    for (int f = 0; f < SpillFields; f++) info_d.words[f] = s2_tag_q.hdr.blk[f].words;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      held_len_q   <= '0;
      push_valid_q <= 1'b0;
      info_valid_q <= 1'b0;
    end else if (flush_i) begin
      held_q       <= '0;
      held_len_q   <= '0;
      push_valid_q <= 1'b0;
      info_valid_q <= 1'b0;
    end else begin
      push_valid_q <= en && s2_valid_q;
      info_valid_q <= en && s2_valid_q && s2_tag_q.first;
      if (en && s2_valid_q) begin
        held_q     <= held_d;
        held_len_q <= held_len_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en && s2_valid_q) begin
      push_count_q <= push_count_d;
      push_word_q  <= push_word_d;
      info_q       <= info_d;
    end
  end

  assign busy_o = s1_valid_q || s2_valid_q || push_valid_q || held_len_q != '0;
  assign info_valid_o = info_valid_q;
  assign info_o = info_q;
  for (genvar f = 0; f < SpillFields; f++) begin : g_push
    assign push_count_o[f] = push_valid_q ? push_count_q[f] : '0;
    assign push_word_o[f]  = push_word_q[f];
  end

  // Assertions
`ifndef SYNTHESIS
  logic [SpillFields-1:0][BlockWordsW:0] group_words_q;
  logic push_last_q;
  logic [SpillFields-1:0][BlockWordsW-1:0] info_words_q;

  always_ff @(posedge clk_i) begin
    if (en && s2_valid_q) info_words_q <= info_d.words;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_words_q <= '0;
      push_last_q   <= 1'b0;
    end else if (flush_i) begin
      group_words_q <= '0;
      push_last_q   <= 1'b0;
    end else begin
      if (en && s2_valid_q) push_last_q <= s2_tag_q.last;
      if (push_valid_q) begin
        for (int f = 0; f < SpillFields; f++) begin
          group_words_q[f] <= push_last_q ? '0 : group_words_q[f] + (BlockWordsW + 1)'(push_count_q[f]);
        end
      end
    end
  end

  for (genvar f = 0; f < SpillFields; f++) begin : g_check
    `QAE_ASSERT(BlockLength,
                (push_valid_q && push_last_q) |->
                group_words_q[f] + (BlockWordsW + 1)'(push_count_q[f]) ==
                (BlockWordsW + 1)'(info_words_q[f]))
  end
`endif

  `QAE_ASSERT_KNOWN(BeatValidKnown, beat_valid_i)
  `QAE_ASSERT_KNOWN(StallKnown, stall_i)
  `QAE_ASSERT(CountBound, push_valid_q |-> push_count_q[0] <= FieldPushW'(FieldPushWords))

endmodule
