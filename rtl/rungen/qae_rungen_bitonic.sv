`include "qae_assert.svh"

// Bitonic sorting network for one block of 16 records, ten exchange stages
// with one register each. A register holds the block and the slice results of
// its own stage's pairs, so a cycle combines those results, swaps, and then
// compares the next stage's pairs in three 64-bit slices side by side (pad and
// key bytes 0-7, key bytes 8-15, row ID). The stages form a valid/ready
// pipeline that closes bubbles.
module qae_rungen_bitonic
  import qae_pkg::*;
  import qae_rungen_pkg::*;
(
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   clear_i,
    input  logic   in_valid_i,
    output logic   in_ready_o,
    input  block_t in_i,
    output logic   out_valid_o,
    input  logic   out_ready_i,
    output block_t out_o
);

  localparam int unsigned Slices = 3;
  localparam int unsigned OrderW = qae_merge_pkg::OrderW + 1;

  typedef logic [OrderW-1:0] net_order_t;
  typedef logic [BlockRecords-1:0][Slices-1:0] slice_bits_t;

  function automatic net_order_t order_of(net_rec_t r);
    return {r.pad, qae_merge_pkg::order_of(r.rec)};
  endfunction

  // Slice compares of every pair of stage s, kept at the lower index
  function automatic void compare(input net_rec_t [BlockRecords-1:0] b, input int unsigned s,
                                  output slice_bits_t lt, output slice_bits_t gt);
    int unsigned span;
    net_order_t  x;
    net_order_t  y;
    span = stage_span(s);
    lt   = '0;
    gt   = '0;
    for (int unsigned i = 0; i < BlockRecords; i++) begin
      if ((i ^ span) > i) begin
        x = order_of(b[i]);
        y = order_of(b[i^span]);
        lt[i][0] = x[OrderW-1:96] < y[OrderW-1:96];
        gt[i][0] = x[OrderW-1:96] > y[OrderW-1:96];
        lt[i][1] = x[95:32] < y[95:32];
        gt[i][1] = x[95:32] > y[95:32];
        lt[i][2] = x[31:0] < y[31:0];
        gt[i][2] = x[31:0] > y[31:0];
      end
    end
  endfunction

  function automatic block_t exchange(block_t b, int unsigned s, slice_bits_t lt, slice_bits_t gt);
    int unsigned span;
    int unsigned group;
    logic below;
    logic above;
    block_t result;
    span   = stage_span(s);
    group  = stage_group(s);
    result = b;
    for (int unsigned i = 0; i < BlockRecords; i++) begin
      if ((i ^ span) > i) begin
        below = lt[i][0] || (!gt[i][0] && (lt[i][1] || (!gt[i][1] && lt[i][2])));
        above = gt[i][0] || (!lt[i][0] && (gt[i][1] || (!lt[i][1] && gt[i][2])));
        if (((i & group) == 0) ? above : below) begin
          result.rec[i]      = b.rec[i^span];
          result.rec[i^span] = b.rec[i];
        end
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage registers, the last one holds the sorted block
  // ---------------------------------------------------------------------------

  block_t stage_q[BitonicStages+1];
  slice_bits_t lt_q[BitonicStages];
  slice_bits_t gt_q[BitonicStages];
  logic [BitonicStages:0] valid_q;
  logic [BitonicStages:0] ready;

  always_comb begin
    ready[BitonicStages] = !valid_q[BitonicStages] || out_ready_i;
    for (int s = BitonicStages - 1; s >= 0; s--) begin
      ready[s] = !valid_q[s] || ready[s+1];
    end
  end

  assign in_ready_o  = ready[0];
  assign out_valid_o = valid_q[BitonicStages];
  assign out_o       = stage_q[BitonicStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      if (ready[0]) begin
        valid_q[0] <= in_valid_i;
      end
      for (int unsigned s = 1; s <= BitonicStages; s++) begin
        if (ready[s]) begin
          valid_q[s] <= valid_q[s-1];
        end
      end
    end
  end

  // Load
  always_ff @(posedge clk_i) begin
    if (ready[0] && in_valid_i) begin
      stage_q[0] <= in_i;
      compare(in_i.rec, 0, lt_q[0], gt_q[0]);
    end
  end

  // Exchange, then compare for the next stage
  for (genvar s = 0; s < BitonicStages; s++) begin : g_stage
    block_t swapped;

    assign swapped = exchange(stage_q[s], s, lt_q[s], gt_q[s]);

    if (s + 1 < BitonicStages) begin : g_compare
      slice_bits_t next_lt;
      slice_bits_t next_gt;

      always_comb begin
        compare(swapped.rec, s + 1, next_lt, next_gt);
      end
      always_ff @(posedge clk_i) begin
        if (ready[s+1] && valid_q[s]) begin
          lt_q[s+1] <= next_lt;
          gt_q[s+1] <= next_gt;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (ready[s+1] && valid_q[s]) begin
        stage_q[s+1] <= swapped;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT(OutHeld, (out_valid_o && !out_ready_i && !clear_i) |=> (out_valid_o && $stable(out_o)
                       ))
  `QAE_ASSERT(InCountLegal,
              in_valid_i |-> (in_i.count != '0 && in_i.count <= BlockW'(BlockRecords)))

  for (genvar i = 0; i + 1 < BlockRecords; i++) begin : g_sorted
    `QAE_ASSERT(OutSorted,
                out_valid_o |-> (order_of(
                    out_o.rec[i]
                ) < order_of(
                    out_o.rec[i+1]
                )) || (out_o.rec[i].pad && out_o.rec[i+1].pad))
  end

endmodule
