`include "qae_assert.svh"

// Bump allocator of the hash table
//
// Entries are handed out in index order to up to two requests per cycle, the
// second request placed after what the first one got. A request larger than
// what is left is cut to the rest, and a request that finds nothing left
// fails, which marks the capacity boundary. Two requests come together only
// while pair_ok_o says that both fit whole, so the second one is never cut
// and its base follows from the first request alone.
module qae_hash_alloc
  import qae_pkg::*;
  import qae_hash_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  logic                     clear_i,
    input  logic                     start_i,
    input  logic       [EntryIdxW:0] capacity_i,
    input  logic       [        2:0] first_need_i,
    input  logic                     first_take_i,
    output entry_idx_t               first_base_o,
    output logic       [        2:0] first_grant_o,
    output logic                     first_fail_o,
    input  logic       [        2:0] second_need_i,
    input  logic                     second_take_i,
    output entry_idx_t               second_base_o,
    output logic       [        2:0] second_grant_o,
    output logic                     pair_ok_o
);

  localparam int unsigned SmallW = 4;
  localparam int unsigned CountW = EntryIdxW + 1;

  // A pair taken from the window reaches the allocator behind at most two
  // pairs, which use up to 16 entries, and both its rows must then fit whole
  localparam int unsigned PairRoom = 24;

  logic       [CountW-1:0] ptr_q;
  logic       [CountW-1:0] avail_q;
  logic       [SmallW-1:0] small_q;
  entry_idx_t [       4:1] step_q;
  logic       [       3:0] used;
  logic       [CountW-1:0] avail_d;
  entry_idx_t [       4:1] step_d;
  logic                    pair_ok_q;

  // Grants are decided on the entries left, saturated at 15. A request is at
  // most four entries, so the saturated count decides exactly as the full one.
  function automatic logic [2:0] cut(logic [2:0] need, logic [SmallW-1:0] avail);
    if (avail >= SmallW'(need)) return need;
    return avail[2:0];
  endfunction

  function automatic logic [SmallW-1:0] saturate(logic [CountW-1:0] count);
    if (count > CountW'({SmallW{1'b1}})) return '1;
    return count[SmallW-1:0];
  endfunction

  assign first_grant_o  = cut(first_need_i, small_q);
  assign first_fail_o   = (first_need_i != '0) && (small_q == '0);
  assign first_base_o   = ptr_q[EntryIdxW-1:0];

  assign second_grant_o = second_need_i;
  assign pair_ok_o      = pair_ok_q;

  // The second base is one of the pointer steps kept ready
  always_comb begin
    unique case (first_need_i)
      3'd1: second_base_o = step_q[1];
      3'd2: second_base_o = step_q[2];
      3'd3: second_base_o = step_q[3];
      3'd4: second_base_o = step_q[4];
      default: second_base_o = ptr_q[EntryIdxW-1:0];
    endcase
  end

  assign used = (first_take_i ? 4'(first_grant_o) : 4'd0)
              + (second_take_i ? 4'(second_need_i) : 4'd0);

  always_comb begin
    for (int unsigned k = 1; k <= 4; k++) begin
      logic [SmallW:0] offset;
      offset = (SmallW + 1)'(used) + (SmallW + 1)'(k);
      step_d[k] = ptr_q[EntryIdxW-1:0] + entry_idx_t'(offset);
    end
  end

  always_comb begin
    if (start_i) avail_d = (capacity_i > ptr_q) ? capacity_i - ptr_q : '0;
    else avail_d = avail_q - CountW'(used);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
      avail_q <= '0;
      small_q <= '0;
      pair_ok_q <= 1'b0;
      for (int unsigned k = 1; k <= 4; k++) step_q[k] <= entry_idx_t'(k);
    end else if (flush_i || clear_i) begin
      ptr_q <= '0;
      avail_q <= '0;
      small_q <= '0;
      pair_ok_q <= 1'b0;
      for (int unsigned k = 1; k <= 4; k++) step_q[k] <= entry_idx_t'(k);
    end else begin
      avail_q   <= avail_d;
      small_q   <= saturate(avail_d);
      pair_ok_q <= avail_d >= CountW'(PairRoom);
      if (!start_i) begin
        ptr_q <= ptr_q + CountW'(used);
        for (int unsigned k = 1; k <= 4; k++) step_q[k] <= step_d[k];
      end
    end
  end

  `QAE_ASSERT(SecondAfterFirst, second_take_i |-> first_take_i)
  `QAE_ASSERT(NoTakeOnFail, !(first_take_i && first_fail_o))
  `QAE_ASSERT(PointerMonotonic, (!flush_i && !clear_i) |=> (ptr_q >= $past(ptr_q)))
  `QAE_ASSERT(WithinTable, (ptr_q + CountW'(used)) <= CountW'(TableEntries))
  `QAE_ASSERT(
      WithinCapacity,
      (!start_i && !clear_i && !flush_i && used != '0) |-> ((ptr_q + CountW'(used)) <= capacity_i))
  `QAE_ASSERT(SmallMatchesRest, small_q == saturate(avail_q))
  `QAE_ASSERT(StepsFollowPointer, step_q[1] == ptr_q[EntryIdxW-1:0] + 1'b1)
  `QAE_ASSERT(
      RestMatchesPointer,
      (!start_i && !clear_i && !flush_i && used != '0) |-> ((ptr_q + avail_q) == capacity_i))
  `QAE_COVER(CutStripe, first_take_i && first_grant_o != first_need_i)
  `QAE_ASSERT(
      PairFitsWhole,
      second_take_i |-> ((first_grant_o == first_need_i) && (small_q >= SmallW'(first_need_i) + SmallW'(second_need_i))))
  `QAE_COVER(PairNearEnd, second_take_i && !pair_ok_q)

endmodule
