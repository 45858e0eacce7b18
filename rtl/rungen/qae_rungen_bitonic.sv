`include "qae_assert.svh"

// Bitonic sorter for blocks of 16 records, folded onto four engines. An
// engine loads a block from the intake ring one word per cycle, runs the ten
// exchange stages of the network on its own register, one stage per cycle,
// and hands the sorted block to level 0 one word per cycle. Blocks take the
// engines in turn, so they leave in the order they came.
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

  localparam int unsigned Engines = 4;
  localparam int unsigned EngineW = $clog2(Engines);
  localparam int unsigned Pairs = BlockRecords / 2;
  localparam int unsigned Spans = $clog2(BlockRecords);
  localparam int unsigned Slices = 3;
  localparam int unsigned OrderW = qae_merge_pkg::OrderW + 1;
  localparam int unsigned StepW = $clog2(BitonicStages + 1);
  localparam int unsigned WordW = $clog2(Pairs);

  typedef logic [OrderW-1:0] net_order_t;
  typedef logic [Pairs-1:0][Slices-1:0] slice_bits_t;
  typedef net_rec_t [BlockRecords-1:0] net_block_t;

  typedef enum logic [1:0] {
    EngineIdle = 2'd0,
    EngineLoad = 2'd1,
    EngineSort = 2'd2,
    EngineDone = 2'd3
  } engine_state_e;

  function automatic net_order_t order_of(net_rec_t r);
    return {r.pad, qae_merge_pkg::order_of(r.rec)};
  endfunction

  // Lower record of pair p when partners are 2^k apart
  function automatic int unsigned low_of(int unsigned p, int unsigned k);
    return ((p >> k) << (k + 1)) | (p & ((1 << k) - 1));
  endfunction

  function automatic int unsigned log2_of(int unsigned v);
    return $clog2(v);
  endfunction

  // Slice compares of the pairs 2^k apart: pad and key bytes 0 to 7, key
  // bytes 8 to 15, row ID
  function automatic void compare(input net_block_t b, input logic [1:0] k, output slice_bits_t lt,
                                  output slice_bits_t gt);
    net_order_t x;
    net_order_t y;
    lt = '0;
    gt = '0;
    for (int unsigned p = 0; p < Pairs; p++) begin
      x = '0;
      y = '0;
      for (int unsigned o = 0; o < Spans; o++) begin
        if (k == 2'(o)) begin
          x = order_of(b[low_of(p, o)]);
          y = order_of(b[low_of(p, o)+(1<<o)]);
        end
      end
      lt[p][0] = x[OrderW-1:96] < y[OrderW-1:96];
      gt[p][0] = x[OrderW-1:96] > y[OrderW-1:96];
      lt[p][1] = x[95:32] < y[95:32];
      gt[p][1] = x[95:32] > y[95:32];
      lt[p][2] = x[31:0] < y[31:0];
      gt[p][2] = x[31:0] > y[31:0];
    end
  endfunction

  // Stage tables: partner distance as a power of two, and the size of the
  // sorted groups whose upper halves sort downwards
  function automatic logic [1:0] span_log(int unsigned s);
    return 2'(log2_of(stage_span(s)));
  endfunction

  function automatic logic [Spans:0] group_of(int unsigned s);
    return (Spans + 1)'(stage_group(s));
  endfunction

  // ---------------------------------------------------------------------------
  // Loading: one engine at a time, in turn
  // ---------------------------------------------------------------------------

  logic [EngineW-1:0] load_turn_q;
  logic [EngineW-1:0] load_engine_q;
  logic [WordW:0] load_word_q;
  logic [WordW:0] load_words_q;
  logic loading_q;
  logic arrive_q;
  logic [EngineW-1:0] arrive_engine_q;
  logic [WordW-1:0] arrive_word_q;
  logic arrive_last_q;

  engine_state_e [Engines-1:0] state_q;
  logic [EngineW-1:0] out_turn_q;
  logic [WordW-1:0] out_word_q;
  logic out_take;

  logic load_start;
  logic last_read;
  logic [WordW:0] block_words;

  // The next block starts loading in the cycle of the last read of the one
  // before, so the ring is read every cycle
  assign block_words = (WordW + 1)'((block_i.count + BlockW'(1)) >> 1);
  assign last_read = loading_q && load_word_q + 1'b1 == load_words_q;
  assign load_start = block_valid_i && state_q[load_turn_q] == EngineIdle && (!loading_q || last_read);
  assign block_pop_o = load_start;
  assign word_read_o = loading_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_turn_q <= '0;
      loading_q   <= 1'b0;
      load_word_q <= '0;
      arrive_q    <= 1'b0;
    end else if (clear_i) begin
      load_turn_q <= '0;
      loading_q   <= 1'b0;
      load_word_q <= '0;
      arrive_q    <= 1'b0;
    end else begin
      arrive_q <= word_read_o;
      if (load_start) begin
        loading_q   <= 1'b1;
        load_word_q <= '0;
        load_turn_q <= load_turn_q + 1'b1;
      end else if (last_read) begin
        loading_q <= 1'b0;
      end else if (loading_q) begin
        load_word_q <= load_word_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_start) begin
      load_words_q  <= block_words;
      load_engine_q <= load_turn_q;
    end
    if (word_read_o) begin
      arrive_engine_q <= load_engine_q;
      arrive_word_q   <= WordW'(load_word_q);
      arrive_last_q   <= last_read;
    end
  end

  // ---------------------------------------------------------------------------
  // Engines: a step compares the pairs of the next stage on the block as it
  // leaves this stage's exchange, so no cycle holds a compare wider than 65
  // bits. Step 0 only compares, steps 1 to 10 exchange.
  // ---------------------------------------------------------------------------

  net_block_t  [Engines-1:0] block_q;
  block_desc_t [Engines-1:0] desc_q;

  for (genvar e = 0; e < Engines; e++) begin : g_engine
    slice_bits_t lt_q;
    slice_bits_t gt_q;
    logic [StepW-1:0] step_q;
    net_block_t swapped;
    slice_bits_t next_lt;
    slice_bits_t next_gt;
    logic [1:0] this_span;
    logic [Spans:0] this_group;
    logic [1:0] next_span;

    // Stage of this step's exchange and of its compare
    always_comb begin
      this_span  = '0;
      this_group = '0;
      next_span  = '0;
      for (int unsigned s = 0; s < BitonicStages; s++) begin
        if (step_q == StepW'(s + 1)) begin
          this_span  = span_log(s);
          this_group = group_of(s);
        end
        if (step_q == StepW'(s)) begin
          next_span = span_log(s);
        end
      end
    end

    always_comb begin
      logic below;
      logic above;
      int unsigned lo;
      below   = 1'b0;
      above   = 1'b0;
      lo      = 0;
      swapped = block_q[e];
      next_lt = '0;
      next_gt = '0;
      if (step_q != '0) begin
        for (int unsigned p = 0; p < Pairs; p++) begin
          below = lt_q[p][0] || (!gt_q[p][0] && (lt_q[p][1] || (!gt_q[p][1] && lt_q[p][2])));
          above = gt_q[p][0] || (!lt_q[p][0] && (gt_q[p][1] || (!lt_q[p][1] && gt_q[p][2])));
          for (int unsigned o = 0; o < Spans; o++) begin
            lo = low_of(p, o);
            if (this_span == 2'(o) && ((((Spans + 1)'(lo) & this_group) == '0) ? above : below)) begin
              swapped[lo]        = block_q[e][lo+(1<<o)];
              swapped[lo+(1<<o)] = block_q[e][lo];
            end
          end
        end
      end
      compare(swapped, next_span, next_lt, next_gt);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[e] <= EngineIdle;
        step_q     <= '0;
      end else if (clear_i) begin
        state_q[e] <= EngineIdle;
        step_q     <= '0;
      end else begin
        unique case (state_q[e])
          EngineIdle: begin
            if (load_start && load_turn_q == EngineW'(e)) begin
              state_q[e] <= EngineLoad;
            end
          end
          EngineLoad: begin
            if (arrive_q && arrive_engine_q == EngineW'(e) && arrive_last_q) begin
              state_q[e] <= EngineSort;
              step_q     <= '0;
            end
          end
          EngineSort: begin
            step_q <= step_q + 1'b1;
            if (step_q == StepW'(BitonicStages)) begin
              state_q[e] <= EngineDone;
            end
          end
          default: begin
            if (out_take && out_turn_q == EngineW'(e) && out_o.last) begin
              state_q[e] <= EngineIdle;
            end
          end
        endcase
      end
    end

    always_ff @(posedge clk_i) begin
      if (state_q[e] == EngineSort) begin
        block_q[e] <= swapped;
        lt_q       <= next_lt;
        gt_q       <= next_gt;
      end else if (arrive_q && arrive_engine_q == EngineW'(e)) begin
        block_q[e][{arrive_word_q, 1'b0}].rec <= word_i[0];
        block_q[e][{arrive_word_q, 1'b1}].rec <= word_i[1];
      end
      if (load_start && load_turn_q == EngineW'(e)) begin
        desc_q[e] <= block_i;
        for (int unsigned i = 0; i < BlockRecords; i++) begin
          block_q[e][i].pad <= BlockW'(i) >= block_i.count;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output: the engines' sorted blocks in turn, a word per cycle, pads dropped
  // ---------------------------------------------------------------------------

  logic [BlockW-1:0] next_pair;
  block_desc_t out_desc;
  net_block_t out_block;

  assign out_desc = desc_q[out_turn_q];
  assign out_block = block_q[out_turn_q];
  assign next_pair = BlockW'({out_word_q, 1'b0}) + BlockW'(2);
  assign out_valid_o = state_q[out_turn_q] == EngineDone;
  assign out_take = out_valid_o && out_ready_i;

  always_comb begin
    out_o.rec[0]  = out_block[{out_word_q, 1'b0}].rec;
    out_o.rec[1]  = out_block[{out_word_q, 1'b1}].rec;
    out_o.second  = next_pair <= out_desc.count;
    out_o.last    = next_pair >= out_desc.count;
    out_o.run_end = out_o.last && out_desc.run_end;
    out_o.job_end = out_o.last && out_desc.job_end;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_turn_q <= '0;
      out_word_q <= '0;
    end else if (clear_i) begin
      out_turn_q <= '0;
      out_word_q <= '0;
    end else if (out_take) begin
      out_word_q <= out_o.last ? '0 : out_word_q + 1'b1;
      if (out_o.last) begin
        out_turn_q <= out_turn_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT(OutHeld, (out_valid_o && !out_ready_i && !clear_i) |=> (out_valid_o && $stable(out_o)
                       ))
  `QAE_ASSERT(BlockCountLegal,
              block_pop_o |-> (block_i.count != '0 && block_i.count <= BlockW'(BlockRecords)))
  `QAE_ASSERT(LoadIntoLoading, arrive_q |-> state_q[arrive_engine_q] == EngineLoad)

  for (genvar i = 0; i + 1 < BlockRecords; i++) begin : g_sorted
    `QAE_ASSERT(OutSorted,
                out_valid_o |-> (order_of(
                    out_block[i]
                ) < order_of(
                    out_block[i+1]
                )) || (out_block[i].pad && out_block[i+1].pad))
  end

endmodule
