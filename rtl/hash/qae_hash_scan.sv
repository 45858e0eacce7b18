`include "qae_assert.svh"

// Table scan
//
// Reads one row of every directory bank at a time, sixteen buckets, and
// hands each bucket with a valid head to the walk lanes as a scan walk with
// its own reorder-buffer slot. The walks do the rest: every key of the
// chain, its match bit and its stripes. Only rows marked in the directory
// occupancy are read, a word of 32 rows at a time, so an empty table scans
// in a few cycles.
module qae_hash_scan
  import qae_pkg::*;
  import qae_hash_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       start_i,
    input  logic       [  DirRows-1:0] occ_i,
    output logic                       dir_req_o,
    output logic       [  DirRowW-1:0] dir_row_o,
    input  logic                       dir_gnt_i,
    input  dir_entry_t [HashBanks-1:0] dir_data_i,
    input  logic       [      LaneW:0] lanes_ready_i,
    input  logic       [      SlotW:0] rob_free_i,
    output logic       [          3:0] walk_valid_o,
    output walk_new_t  [          3:0] walk_o,
    output logic                       done_o
);

  typedef enum logic [2:0] {
    ScanIdle = 3'd0,
    ScanSeek = 3'd1,
    ScanRead = 3'd2,
    ScanWait = 3'd3,
    ScanSend = 3'd4
  } scan_state_e;

  scan_state_e                             state_q;
  logic        [   OccWordW:0]             next_word_q;
  logic        [ OccWordW-1:0]             word_q;
  occ_word_t                               bits_q;
  logic        [ OccWords-1:0]             occ_busy;
  logic        [   OccWordW:0]             found;
  logic        [          1:0]             wait_q;
  logic        [HashBanks-1:0]             pending_q;
  entry_idx_t  [HashBanks-1:0]             head_q;

  logic        [          2:0]             limit;
  logic        [HashBanks-1:0]             sent;

  // The rank of each pending bucket comes from flops only, so the lane and
  // slot limits gate the valids at the end instead of running through a
  // chain of sixteen picks.
  logic        [HashBanks-1:0][BankSelW:0] rank;
  logic        [   BankSelW:0]             pending_count;

  always_comb begin
    pending_count = '0;
    for (int unsigned b = 0; b < HashBanks; b++) begin
      rank[b] = pending_count;
      pending_count = pending_count + (BankSelW + 1)'(pending_q[b]);
    end
  end

  always_comb begin
    limit = 3'd4;
    if (32'(lanes_ready_i) < 32'(limit)) limit = 3'(lanes_ready_i);
    if (32'(rob_free_i) < 32'(limit)) limit = 3'(rob_free_i);
    if (state_q != ScanSend) limit = 3'd0;

    for (int unsigned b = 0; b < HashBanks; b++) begin
      sent[b] = pending_q[b] && (32'(rank[b]) < 32'(limit));
    end

    walk_o = '0;
    for (int unsigned k = 0; k < 4; k++) begin
      walk_valid_o[k]  = (32'(k) < 32'(limit)) && (32'(k) < 32'(pending_count));
      walk_o[k].kind   = WalkScan;
      walk_o[k].at_key = 1'b1;
      for (int unsigned b = 0; b < HashBanks; b++) begin
        if (pending_q[b] && 32'(rank[b]) == 32'(k)) walk_o[k].head |= head_q[b];
      end
    end
  end

  // Occupied words and rows
  always_comb begin
    for (int unsigned w = 0; w < OccWords; w++) begin
      occ_busy[w] = occ_i[w*OccWordBits+:OccWordBits] != '0;
    end
  end

  assign found = occ_next_word(occ_busy, next_word_q);
  assign dir_req_o = state_q == ScanRead;
  assign dir_row_o = occ_row(word_q, occ_lowest(bits_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ScanIdle;
      next_word_q <= '0;
      word_q      <= '0;
      bits_q      <= '0;
      wait_q      <= '0;
      pending_q   <= '0;
    end else if (flush_i) begin
      state_q   <= ScanIdle;
      pending_q <= '0;
    end else if (start_i) begin
      state_q     <= ScanSeek;
      next_word_q <= '0;
    end else begin
      unique case (state_q)
        ScanSeek: begin
          if (found[OccWordW]) begin
            state_q     <= ScanRead;
            word_q      <= found[OccWordW-1:0];
            bits_q      <= occ_i[found[OccWordW-1:0]*OccWordBits+:OccWordBits];
            next_word_q <= (OccWordW + 1)'(found[OccWordW-1:0]) + 1'b1;
          end else begin
            state_q <= ScanIdle;
          end
        end
        ScanRead: begin
          if (dir_gnt_i) begin
            state_q <= ScanWait;
            wait_q <= 2'd0;
            bits_q[occ_lowest(bits_q)] <= 1'b0;
          end
        end
        ScanWait: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q == 2'd1) begin
            for (int unsigned b = 0; b < HashBanks; b++) begin
              pending_q[b] <= dir_data_i[b].valid;
              head_q[b]    <= dir_data_i[b].head;
            end
            state_q <= ScanSend;
          end
        end
        ScanSend: begin
          pending_q <= pending_q & ~sent;
          if ((pending_q & ~sent) == '0) begin
            if (bits_q != '0) begin
              state_q <= ScanRead;
            end else if (found[OccWordW]) begin
              state_q     <= ScanRead;
              word_q      <= found[OccWordW-1:0];
              bits_q      <= occ_i[found[OccWordW-1:0]*OccWordBits+:OccWordBits];
              next_word_q <= (OccWordW + 1)'(found[OccWordW-1:0]) + 1'b1;
            end else begin
              state_q <= ScanIdle;
            end
          end
        end
        default: ;
      endcase
    end
  end

  assign done_o = state_q == ScanIdle;

  `QAE_ASSERT(WalksPacked, ((walk_valid_o + 1'b1) & walk_valid_o) == '0)
  `QAE_ASSERT(WalksWithinLimit, 32'($countones(walk_valid_o)) <= 32'(limit))
  `QAE_ASSERT(ReadMarkedRow, dir_req_o |-> (bits_q != '0))
  `QAE_COVER(FullRow, state_q == ScanWait && wait_q == 2'd1 && dir_data_i[0].valid)

endmodule
