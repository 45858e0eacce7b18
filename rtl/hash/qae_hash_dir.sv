`include "qae_assert.svh"

// Bucket directory of the hash table
//
// Sixteen single-port banks hold the bucket heads, bucket b in bank b[3:0].
// Each bank serves one access per cycle: the clear sweep first, then a commit
// write, then a scan read of one row in every bank, then a walk lane picked
// round robin. Read data is registered and reaches the lanes two cycles after
// the grant. An occupancy bit per directory row is set when the commit plans
// a head write to the row and cleared when the sweep clears it, so the sweep
// and the scan visit only rows that can hold a head.
module qae_hash_dir
  import qae_pkg::*;
  import qae_hash_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    flush_i,
    input  logic                                    clear_i,
    output logic                                    busy_o,
    input  logic       [          1:0]              mark_i,
    input  logic       [          1:0][DirRowW-1:0] mark_row_i,
    output logic       [  DirRows-1:0]              occ_o,
    input  logic       [WalkLanes-1:0]              lane_req_i,
    input  bucket_t    [WalkLanes-1:0]              lane_bucket_i,
    output logic       [WalkLanes-1:0]              lane_gnt_o,
    input  logic                                    scan_req_i,
    input  logic       [  DirRowW-1:0]              scan_row_i,
    output logic                                    scan_gnt_o,
    input  logic       [HashBanks-1:0]              wr_en_i,
    input  logic       [HashBanks-1:0][DirRowW-1:0] wr_row_i,
    input  dir_entry_t [HashBanks-1:0]              wr_data_i,
    output dir_entry_t [HashBanks-1:0]              rd_data_o
);

  logic                     clearing_q;
  logic      [ DirRows-1:0] occ_q;
  logic      [OccWords-1:0] occ_busy;
  logic      [  OccWordW:0] sweep_next_q;
  logic      [OccWordW-1:0] sweep_word_q;
  occ_word_t                sweep_bits_q;
  logic                     sweep_we;
  logic      [ DirRowW-1:0] sweep_row;
  logic      [  OccWordW:0] sweep_found;
  occ_word_t                sweep_rest;

  always_comb begin
    for (int unsigned w = 0; w < OccWords; w++) begin
      occ_busy[w] = occ_q[w*OccWordBits+:OccWordBits] != '0;
    end
  end

  // Clear sweep over occupied rows, one row per cycle. The last row of a word
  // loads the next occupied word in the same cycle.
  assign sweep_we    = clearing_q && (sweep_bits_q != '0);
  assign sweep_row   = occ_row(sweep_word_q, occ_lowest(sweep_bits_q));
  assign sweep_found = occ_next_word(occ_busy, sweep_next_q);
  assign sweep_rest  = sweep_bits_q & (sweep_bits_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q   <= 1'b0;
      sweep_next_q <= '0;
      sweep_word_q <= '0;
      sweep_bits_q <= '0;
    end else if (flush_i) begin
      clearing_q   <= 1'b0;
      sweep_bits_q <= '0;
    end else if (clear_i) begin
      clearing_q   <= 1'b1;
      sweep_next_q <= '0;
      sweep_bits_q <= '0;
    end else if (clearing_q) begin
      if (sweep_we && sweep_rest != '0) begin
        sweep_bits_q <= sweep_rest;
      end else if (sweep_found[OccWordW]) begin
        sweep_word_q <= sweep_found[OccWordW-1:0];
        sweep_bits_q <= occ_q[sweep_found[OccWordW-1:0]*OccWordBits+:OccWordBits];
        sweep_next_q <= (OccWordW + 1)'(sweep_found[OccWordW-1:0]) + 1'b1;
      end else begin
        sweep_bits_q <= '0;
        clearing_q   <= 1'b0;
      end
    end
  end

  // Rows are marked before their heads are written, and a row leaves the
  // summary only when the sweep clears it. Reset marks every row because the
  // RAM contents are unknown then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q <= '1;
    end else begin
      if (sweep_we) occ_q[sweep_row] <= 1'b0;
      for (int unsigned k = 0; k < 2; k++) begin
        if (mark_i[k]) occ_q[mark_row_i[k]] <= 1'b1;
      end
    end
  end

  assign occ_o = occ_q;

  assign busy_o = clearing_q;
  assign scan_gnt_o = scan_req_i && !clearing_q && (wr_en_i == '0);

  logic [HashBanks-1:0][WalkLanes-1:0] bank_gnt;

  for (genvar b = 0; b < HashBanks; b++) begin : g_bank
    logic       [WalkLanes-1:0] req;
    logic                       lanes_allowed;
    logic                       ram_req;
    logic                       ram_we;
    logic       [  DirRowW-1:0] ram_addr;
    dir_entry_t                 ram_wdata;
    logic       [  DirBits-1:0] ram_rdata;
    logic       [    LaneW-1:0] gnt_idx;
    logic       [  DirRowW-1:0] lane_row;

    always_comb begin
      for (int unsigned l = 0; l < WalkLanes; l++) begin
        req[l] = lane_req_i[l] && (lane_bucket_i[l][BankSelW-1:0] == BankSelW'(b));
      end
    end

    assign lanes_allowed = !clearing_q && !wr_en_i[b] && !scan_req_i;

    qae_rr_arb #(
        .N(WalkLanes)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (req),
        .advance_i(lanes_allowed),
        .gnt_o    (bank_gnt[b]),
        .gnt_idx_o(gnt_idx)
    );

    assign lane_row = lane_bucket_i[gnt_idx][DirIdxW-1:BankSelW];

    // Port mux by priority
    always_comb begin
      ram_req   = 1'b0;
      ram_we    = 1'b0;
      ram_addr  = lane_row;
      ram_wdata = '0;
      if (clearing_q) begin
        ram_req  = sweep_we;
        ram_we   = 1'b1;
        ram_addr = sweep_row;
      end else if (wr_en_i[b]) begin
        ram_req   = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = wr_row_i[b];
        ram_wdata = wr_data_i[b];
      end else if (scan_req_i) begin
        ram_req  = 1'b1;
        ram_addr = scan_row_i;
      end else if (req != '0) begin
        ram_req = 1'b1;
      end
    end

    qae_ram_1p #(
        .Width(DirBits),
        .Depth(DirRows)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata)
    );

    always_ff @(posedge clk_i) begin
      rd_data_o[b] <= dir_entry_t'(ram_rdata);
    end

    `QAE_ASSERT_ONEHOT0(GrantOneHot, bank_gnt[b] & {WalkLanes{lanes_allowed}})
  end

  // A lane asks one bank at a time
  always_comb begin
    lane_gnt_o = '0;
    for (int unsigned b = 0; b < HashBanks; b++) begin
      if (!clearing_q && !wr_en_i[b] && !scan_req_i) lane_gnt_o |= bank_gnt[b];
    end
  end

  `QAE_ASSERT(NoWriteWhileClearing, clearing_q |-> (wr_en_i == '0))
  `QAE_ASSERT(NoMarkWhileClearing, clearing_q |-> (mark_i == '0))
  for (genvar b = 0; b < HashBanks; b++) begin : g_occ_checks
    `QAE_ASSERT(WriteToMarkedRow, wr_en_i[b] |-> occ_q[wr_row_i[b]])
  end
  `QAE_ASSERT(NoLaneGrantOnScan, scan_req_i |-> (lane_gnt_o == '0))
  `QAE_ASSERT(GrantIsRequested, (lane_gnt_o & ~lane_req_i) == '0)
  `QAE_COVER(ScanRead, scan_gnt_o)

endmodule
