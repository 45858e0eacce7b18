`include "qae_assert.svh"

// Bump allocator of the hash table
//
// Entries are handed out in index order to up to two requests per cycle, the
// second request placed after what the first one got. A request larger than
// what is left is cut to the rest, and a request that finds nothing left
// fails, which marks the capacity boundary.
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
    output logic                     second_fail_o
);

  logic [EntryIdxW:0] ptr_q;
  logic [EntryIdxW:0] avail_q;
  logic [EntryIdxW:0] avail_second;
  logic [EntryIdxW:0] used;

  function automatic logic [2:0] cut(logic [2:0] need, logic [EntryIdxW:0] avail);
    if (avail >= (EntryIdxW + 1)'(need)) return need;
    return avail[2:0];
  endfunction

  assign first_grant_o = cut(first_need_i, avail_q);
  assign first_fail_o = (first_need_i != '0) && (avail_q == '0);
  assign first_base_o = ptr_q[EntryIdxW-1:0];

  assign avail_second = avail_q - (EntryIdxW + 1)'(first_grant_o);
  assign second_grant_o = cut(second_need_i, avail_second);
  assign second_fail_o = (second_need_i != '0) && (avail_second == '0);
  assign second_base_o = ptr_q[EntryIdxW-1:0] + EntryIdxW'(first_grant_o);

  assign used = (first_take_i ? (EntryIdxW + 1)'(first_grant_o) : '0)
              + (second_take_i ? (EntryIdxW + 1)'(second_grant_o) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q   <= '0;
      avail_q <= '0;
    end else if (flush_i || clear_i) begin
      ptr_q   <= '0;
      avail_q <= '0;
    end else if (start_i) begin
      avail_q <= (capacity_i > ptr_q) ? capacity_i - ptr_q : '0;
    end else begin
      ptr_q   <= ptr_q + used;
      avail_q <= avail_q - used;
    end
  end

  `QAE_ASSERT(SecondAfterFirst, second_take_i |-> first_take_i)
  `QAE_ASSERT(NoTakeOnFail, !(first_take_i && first_fail_o) && !(second_take_i && second_fail_o))
  `QAE_ASSERT(PointerMonotonic, (!flush_i && !clear_i) |=> (ptr_q >= $past(ptr_q)))
  `QAE_ASSERT(WithinTable, (ptr_q + used) <= (EntryIdxW + 1)'(TableEntries))
  `QAE_ASSERT(WithinCapacity,
              (!start_i && !clear_i && !flush_i && used != '0) |-> ((ptr_q + used) <= capacity_i))
  `QAE_ASSERT(
      RestMatchesPointer,
      (!start_i && !clear_i && !flush_i && used != '0) |-> ((ptr_q + avail_q) == capacity_i))
  `QAE_COVER(CutStripe, first_take_i && first_grant_o != first_need_i)
  `QAE_COVER(BoundaryOnSecond, second_fail_o && !first_fail_o && first_take_i)

endmodule
