`include "qae_fv.svh"

// Port checker of one merge node. It counts the records that enter on each
// side and the picks that leave from each side, and keeps one record per
// side, picked by track_i, to compare against. With the index free, every
// record of a side is the tracked one in some run of the proof, which is how
// the properties below reach the whole stream.
module qae_fv_merge_check
  import qae_pkg::*;
  import qae_merge_pkg::*;
#(
    parameter int unsigned Picks        = 2,
    parameter bit          CompareRow   = 1'b0,
    parameter bit          CarryPayload = 1'b0,
    parameter int unsigned TagBits      = 0,
    parameter int unsigned CountW       = 5
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     clear_i,
    input merge_link_t              in_i       [2],
    input merge_link_t              out_i,
    input logic        [SpaceW-1:0] out_space_i,
    input logic        [CountW-1:0] track_i    [2]
);

  localparam int unsigned CmpW = KeyW + (CompareRow ? 32 : 0);
  localparam int unsigned TagKeepW = TagBits > 0 ? TagBits : 1;
  localparam int unsigned OrderW = CmpW + TagBits + 1;

  typedef logic [CmpW-1:0] cmp_t;
  typedef logic [OrderW-1:0] order_t;

  // What the node compares
  function automatic cmp_t cmp_of(merge_cand_t c);
    return CompareRow ? cmp_t'({key_value(c.key), c.row_id}) : cmp_t'(key_value(c.key));
  endfunction

  // Output order: the compared fields, then the side bit and the run bits
  // below it, because equal keys leave the lower runs first
  function automatic order_t order_of(merge_cand_t c);
    return {cmp_of(c), c.run[TagBits:0]};
  endfunction

  // The fields of a record that the node keeps
  function automatic logic same_record(merge_cand_t a, merge_cand_t b);
    logic same;
    same = (a.key == b.key);
    if (CompareRow) same = same && (a.row_id == b.row_id);
    if (CarryPayload) same = same && (a.payload == b.payload);
    if (TagBits > 0) same = same && (a.run[TagKeepW-1:0] == b.run[TagKeepW-1:0]);
    return same;
  endfunction

  // ---------------------------------------------------------------------------
  // Records in and picks out, per side
  // ---------------------------------------------------------------------------

  logic        [      1:0][CountW-1:0] fed_q;
  logic        [      1:0][CountW-1:0] taken_q;
  logic        [      1:0]             ended_q;
  logic        [      1:0]             have_q;
  merge_cand_t [1:0]                   track_rec_q;
  logic                                done_q;
  order_t                              last_q;
  logic                                last_valid_q;

  logic        [Picks-1:0]             pick_valid;
  logic        [Picks-1:0]             pick_side;
  logic        [Picks-1:0][CountW-1:0] pick_pos;
  logic        [Picks-1:0][CountW-1:0] other_pos;
  logic        [      1:0][CountW-1:0] picked;

  always_comb begin
    picked = '0;
    for (int unsigned j = 0; j < Picks; j++) begin
      pick_valid[j] = 2'(j) < out_i.count;
      pick_side[j]  = out_i.cand[j].run[TagBits];
      pick_pos[j]   = taken_q[pick_side[j]] + picked[pick_side[j]];
      other_pos[j]  = taken_q[!pick_side[j]] + picked[!pick_side[j]];
      if (pick_valid[j]) picked[pick_side[j]] = picked[pick_side[j]] + CountW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fed_q        <= '0;
      taken_q      <= '0;
      ended_q      <= '0;
      have_q       <= '0;
      done_q       <= 1'b0;
      last_valid_q <= 1'b0;
    end else if (clear_i) begin
      fed_q        <= '0;
      taken_q      <= '0;
      ended_q      <= '0;
      have_q       <= '0;
      done_q       <= 1'b0;
      last_valid_q <= 1'b0;
    end else begin
      for (int unsigned s = 0; s < 2; s++) begin
        fed_q[s]   <= fed_q[s] + CountW'(in_i[s].count);
        taken_q[s] <= taken_q[s] + picked[s];
        if (in_i[s].last) ended_q[s] <= 1'b1;
        for (int unsigned p = 0; p < MaxPicks; p++) begin
          if (2'(p) < in_i[s].count && fed_q[s] + CountW'(p) == track_i[s]) have_q[s] <= 1'b1;
        end
      end
      if (out_i.last) done_q <= 1'b1;
      if (out_i.count != '0) last_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned p = 0; p < MaxPicks; p++) begin
        if (!clear_i && 2'(p) < in_i[s].count && fed_q[s] + CountW'(p) == track_i[s]) begin
          track_rec_q[s] <= in_i[s].cand[p];
        end
      end
    end
    if (out_i.count == 2'd2) begin
      last_q <= order_of(out_i.cand[1]);
    end else if (out_i.count == 2'd1) begin
      last_q <= order_of(out_i.cand[0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  `QAE_FV_ASSERT(MergeOutFits, !clear_i,
                 out_i.count <= 2'(Picks) && SpaceW'(out_i.count) <= out_space_i)
  `QAE_FV_ASSERT(MergeEndOnce, !clear_i && done_q, out_i.count == '0 && !out_i.last)

  // Nothing lost: the end comes after every record of both inputs
  for (genvar s = 0; s < 2; s++) begin : g_end
    `QAE_FV_ASSERT(MergeEndAll, !clear_i && out_i.last,
                   ended_q[s] && taken_q[s] + picked[s] == fed_q[s])
  end

  for (genvar j = 0; j < Picks; j++) begin : g_pick
    logic   side;
    logic   other;
    order_t prior;
    logic   prior_valid;

    assign side  = pick_side[j];
    assign other = !pick_side[j];

    // Nothing invented or repeated: a pick is a record that has arrived and
    // has not left, and each side leaves in arrival order
    `QAE_FV_ASSERT(MergePickFed, !clear_i && pick_valid[j], pick_pos[j] < fed_q[side])
    `QAE_FV_ASSERT(MergePickSame, !clear_i && pick_valid[j] && pick_pos[j] == track_i[side],
                   have_q[side] && same_record(out_i.cand[j], track_rec_q[side]))

    // Correct pick: the other side has ended and is empty, or its next record
    // is not smaller (ties go to side A). With two picks from one side, the
    // second one is checked against the same head of the other side.
    `QAE_FV_ASSERT(MergePickWaits, !clear_i && pick_valid[j] && other_pos[j] >= fed_q[other],
                   ended_q[other])
    logic beats;

    assign beats = side ? cmp_of(out_i.cand[j]) < cmp_of(track_rec_q[other])
                        : cmp_of(out_i.cand[j]) <= cmp_of(track_rec_q[other]);

    `QAE_FV_ASSERT(MergePickBeats,
                   !clear_i && pick_valid[j] && other_pos[j] == track_i[other]
                   && other_pos[j] < fed_q[other], beats)

    // Ordered output
    if (j == 0) begin : g_first
      assign prior = last_q;
      assign prior_valid = last_valid_q;
    end else begin : g_next
      assign prior = order_of(out_i.cand[j-1]);
      assign prior_valid = 1'b1;
    end
    `QAE_FV_ASSERT(MergeOrdered, !clear_i && pick_valid[j] && prior_valid, order_of(out_i.cand[j]
                   ) >= prior)
  end

endmodule
