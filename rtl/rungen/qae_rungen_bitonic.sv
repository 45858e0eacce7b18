`include "qae_assert.svh"

// Bitonic sorter for blocks of 16 records, built as one streaming pipeline of
// the ten compare-exchange stages with a word of two records per cycle in and
// out. A stage whose partners lie in different words pairs them with a
// commutator and puts them back with another. The pipeline moves as a whole,
// so a block never has a gap inside it, and pads fill a short block.
module qae_rungen_bitonic
  import qae_pkg::*;
  import qae_rungen_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              block_valid_i,
    output logic              block_pop_o,
    input  block_desc_t       block_i,
    output logic              word_read_o,
    input  sort_rec_t   [1:0] word_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output run_word_t         out_o
);

  localparam int unsigned BlockWords = BlockRecords / 2;
  localparam int unsigned IndexW = $clog2(BlockWords);
  localparam int unsigned DescDepth = 8;

  // Record inside the network, key as a number so the order is a slice of it
  typedef struct packed {
    logic                pad;
    logic [KeyW-1:0]     key;
    row_id_t             row_id;
    logic [PayloadW-1:0] payload;
  } elem_t;

  localparam int unsigned ElemW = $bits(elem_t);
  localparam int unsigned OrderW = 1 + KeyW + $bits(row_id_t);

  typedef logic [OrderW-1:0] order_t;

  // The payload is carried, not compared
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic order_t order_of(elem_t e);
    return {e.pad, e.key, e.row_id};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Reader: eight slots per block, from the ring or made up as pads
  // ---------------------------------------------------------------------------

  logic advance;
  logic desc_ready;
  logic reading_q;
  logic [IndexW-1:0] slot_q;
  logic [BlockW-1:0] count_q;
  logic read_slot;
  logic last_slot;
  logic start;
  logic [1:0] real_lane;

  assign read_slot = reading_q && advance;
  assign last_slot = slot_q == IndexW'(BlockWords - 1);
  assign start = block_valid_i && desc_ready && advance && (!reading_q || last_slot);
  assign block_pop_o = start;

  always_comb begin
    for (int unsigned l = 0; l < 2; l++) begin
      real_lane[l] = BlockW'({slot_q, 1'(l)}) < count_q;
    end
  end

  assign word_read_o = read_slot && real_lane[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= 1'b0;
      slot_q    <= '0;
    end else if (clear_i) begin
      reading_q <= 1'b0;
      slot_q    <= '0;
    end else if (start) begin
      reading_q <= 1'b1;
      slot_q    <= '0;
    end else if (read_slot) begin
      reading_q <= !last_slot;
      slot_q    <= slot_q + IndexW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      count_q <= block_i.count;
    end
  end

  // ---------------------------------------------------------------------------
  // Arrival and hold: a word that comes back in a cycle without an advance
  // waits in the hold register
  // ---------------------------------------------------------------------------

  logic arrive_q;
  logic [1:0] arrive_pad_q;
  logic [IndexW-1:0] arrive_index_q;
  logic hold_q;
  logic [IndexW-1:0] hold_index_q;
  elem_t [1:0] hold_word_q;
  elem_t [1:0] arrive_word;

  logic in_valid_q;
  logic [IndexW-1:0] in_index_q;
  elem_t [1:0] in_word_q;
  logic load_valid;
  logic [IndexW-1:0] load_index;
  elem_t [1:0] load_word;

  always_comb begin
    for (int unsigned l = 0; l < 2; l++) begin
      arrive_word[l].pad = arrive_pad_q[l];
      arrive_word[l].key = arrive_pad_q[l] ? '0 : qae_merge_pkg::key_value(word_i[l].key_bytes);
      arrive_word[l].row_id = arrive_pad_q[l] ? '0 : word_i[l].row_id;
      arrive_word[l].payload = arrive_pad_q[l] ? '0 : word_i[l].payload;
    end
  end

  assign load_valid = arrive_q || hold_q;
  assign load_index = hold_q ? hold_index_q : arrive_index_q;
  assign load_word  = hold_q ? hold_word_q : arrive_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_q   <= 1'b0;
      hold_q     <= 1'b0;
      in_valid_q <= 1'b0;
    end else if (clear_i) begin
      arrive_q   <= 1'b0;
      hold_q     <= 1'b0;
      in_valid_q <= 1'b0;
    end else begin
      arrive_q <= read_slot;
      if (advance) begin
        hold_q     <= 1'b0;
        in_valid_q <= load_valid;
      end else if (arrive_q) begin
        hold_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_slot) begin
      arrive_pad_q   <= ~real_lane;
      arrive_index_q <= slot_q;
    end
    if (arrive_q && !advance) begin
      hold_word_q  <= arrive_word;
      hold_index_q <= arrive_index_q;
    end
    if (advance) begin
      in_word_q  <= load_word;
      in_index_q <= load_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Compare-exchange stages
  // ---------------------------------------------------------------------------

  logic [BitonicStages:0] stage_valid;
  logic [IndexW-1:0] stage_index[BitonicStages+1];
  elem_t [1:0] stage_word[BitonicStages+1];

  assign stage_valid[0] = in_valid_q;
  assign stage_index[0] = in_index_q;
  assign stage_word[0]  = in_word_q;

  for (genvar s = 0; s < BitonicStages; s++) begin : g_stage
    localparam int unsigned Span = stage_span(s);
    localparam int unsigned GroupBit = $clog2(stage_group(s));

    logic down_in;
    logic pair_valid;
    logic pair_down;
    logic [IndexW-1:0] pair_index;
    elem_t [1:0] pair_word;

    // A pair sorts downwards in the upper half of its group, found from the
    // position of its records before the stage
    if (GroupBit > IndexW) begin : g_up
      assign down_in = 1'b0;
    end else begin : g_dir
      assign down_in = stage_index[s][GroupBit-1];
    end

    if (Span > 1) begin : g_pair
      logic [1:0][ElemW:0] in_word;
      logic [1:0][ElemW:0] out_word;

      assign in_word[0] = {down_in, stage_word[s][0]};
      assign in_word[1] = {down_in, stage_word[s][1]};

      qae_rungen_commute #(
          .Width (ElemW + 1),
          .Delay (Span / 2),
          .IndexW(IndexW)
      ) u_pair (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .clear_i  (clear_i),
          .advance_i(advance),
          .valid_i  (stage_valid[s]),
          .index_i  (stage_index[s]),
          .word_i   (in_word),
          .valid_o  (pair_valid),
          .index_o  (pair_index),
          .word_o   (out_word)
      );

      assign pair_down = out_word[0][ElemW];
      assign pair_word[0] = out_word[0][ElemW-1:0];
      assign pair_word[1] = out_word[1][ElemW-1:0];
    end else begin : g_adjacent
      assign pair_valid = stage_valid[s];
      assign pair_index = stage_index[s];
      assign pair_down  = down_in;
      assign pair_word  = stage_word[s];
    end

    // Slice compares: pad and the upper key half, the lower key half, row ID
    logic cmp_valid_q;
    logic cmp_down_q;
    logic [IndexW-1:0] cmp_index_q;
    elem_t [1:0] cmp_word_q;
    logic [2:0] lt_q;
    logic [2:0] gt_q;
    order_t x;
    order_t y;

    assign x = order_of(pair_word[0]);
    assign y = order_of(pair_word[1]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmp_valid_q <= 1'b0;
      end else if (clear_i) begin
        cmp_valid_q <= 1'b0;
      end else if (advance) begin
        cmp_valid_q <= pair_valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (advance) begin
        cmp_down_q  <= pair_down;
        cmp_index_q <= pair_index;
        cmp_word_q  <= pair_word;
        lt_q[0]     <= x[OrderW-1:96] < y[OrderW-1:96];
        gt_q[0]     <= x[OrderW-1:96] > y[OrderW-1:96];
        lt_q[1]     <= x[95:32] < y[95:32];
        gt_q[1]     <= x[95:32] > y[95:32];
        lt_q[2]     <= x[31:0] < y[31:0];
        gt_q[2]     <= x[31:0] > y[31:0];
      end
    end

    // Exchange
    logic below;
    logic above;
    logic exchange;
    elem_t [1:0] done_word;

    assign below = lt_q[0] || (!gt_q[0] && (lt_q[1] || (!gt_q[1] && lt_q[2])));
    assign above = gt_q[0] || (!lt_q[0] && (gt_q[1] || (!lt_q[1] && gt_q[2])));
    assign exchange = cmp_down_q ? below : above;
    assign done_word[0] = exchange ? cmp_word_q[1] : cmp_word_q[0];
    assign done_word[1] = exchange ? cmp_word_q[0] : cmp_word_q[1];

    if (Span > 1) begin : g_back
      qae_rungen_commute #(
          .Width (ElemW),
          .Delay (Span / 2),
          .IndexW(IndexW)
      ) u_back (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .clear_i  (clear_i),
          .advance_i(advance),
          .valid_i  (cmp_valid_q),
          .index_i  (cmp_index_q),
          .word_i   (done_word),
          .valid_o  (stage_valid[s+1]),
          .index_o  (stage_index[s+1]),
          .word_o   (stage_word[s+1])
      );
    end else begin : g_direct
      assign stage_valid[s+1] = cmp_valid_q;
      assign stage_index[s+1] = cmp_index_q;
      assign stage_word[s+1]  = done_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Output: pads dropped, words queued two deep, block descriptors in order
  // ---------------------------------------------------------------------------

  logic last_valid;
  logic [IndexW-1:0] last_index;
  elem_t [1:0] last_word;
  logic desc_valid;
  block_desc_t desc;
  logic desc_pop;
  logic [BlockW-1:0] first_record;
  logic [BlockW-1:0] next_pair;
  logic push;
  run_word_t out_word;

  assign last_valid = stage_valid[BitonicStages];
  assign last_index = stage_index[BitonicStages];
  assign last_word = stage_word[BitonicStages];

  assign first_record = BlockW'({last_index, 1'b0});
  assign next_pair = first_record + BlockW'(2);
  assign push = advance && last_valid && first_record < desc.count;
  assign desc_pop = advance && last_valid && last_index == IndexW'(BlockWords - 1);

  always_comb begin
    for (int unsigned l = 0; l < 2; l++) begin
      out_word.rec[l].key_bytes = qae_merge_pkg::key_value(last_word[l].key);
      out_word.rec[l].row_id    = last_word[l].row_id;
      out_word.rec[l].rsvd      = '0;
      out_word.rec[l].payload   = last_word[l].payload;
    end
    out_word.second  = next_pair <= desc.count;
    out_word.last    = next_pair >= desc.count;
    out_word.run_end = out_word.last && desc.run_end;
    out_word.job_end = out_word.last && desc.job_end;
  end

  qae_fifo #(
      .T    (block_desc_t),
      .Depth(DescDepth)
  ) u_desc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (start),
      .in_ready_o (desc_ready),
      .in_data_i  (block_i),
      .out_valid_o(desc_valid),
      .out_ready_i(desc_pop),
      .out_data_o (desc),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  qae_fifo #(
      .T    (run_word_t),
      .Depth(2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (push),
      .in_ready_o (advance),
      .in_data_i  (out_word),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT(OutHeld, (out_valid_o && !out_ready_i && !clear_i) |=> (out_valid_o && $stable(out_o)
                       ))
  `QAE_ASSERT(BlockCountLegal,
              block_pop_o |-> (block_i.count != '0 && block_i.count <= BlockW'(BlockRecords)))
  `QAE_ASSERT(DescRoom, block_pop_o |-> desc_ready)
  `QAE_ASSERT(NoHoldAtArrival, !(arrive_q && hold_q))
  `QAE_ASSERT(
      NoGapInBlock,
      (advance && in_valid_q && in_index_q != IndexW'(BlockWords - 1) && !clear_i) |-> (load_valid && load_index == in_index_q + IndexW'(1)))
  `QAE_ASSERT(DescAtOutput, last_valid |-> desc_valid)

`ifndef SYNTHESIS
`ifndef YOSYS
  // Sorted blocks, pads last: within each word and from word to word
  order_t prev_order_q;

  always_ff @(posedge clk_i) begin
    if (advance && last_valid) begin
      prev_order_q <= order_of(last_word[1]);
    end
  end

  `QAE_ASSERT(OutSorted, last_valid |-> ((order_of(last_word[0]) < order_of(last_word[1]
                         ) || last_word[1].pad) && (last_index == '0 || prev_order_q < order_of(
                         last_word[0]) || last_word[0].pad)))
`endif
`endif

endmodule
