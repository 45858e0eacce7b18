`include "qae_assert.svh"

// One entry bank of the hash table with its side RAM
//
// A lane request names a base entry and a mask of up to four consecutive
// entries, so a stripe read asks four banks at once and each bank decides on
// its own entry. A commit write takes the bank ahead of every lane. The side
// word of the entry is read with it and written on its own port, and a side
// write to the row being read is forwarded into the read data.
module qae_hash_bank
  import qae_pkg::*;
  import qae_hash_pkg::*;
#(
    parameter int unsigned Bank = 0
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic       [WalkLanes-1:0]      lane_req_i,
    input  entry_idx_t [WalkLanes-1:0]      lane_base_i,
    input  logic       [WalkLanes-1:0][3:0] lane_mask_i,
    output logic       [WalkLanes-1:0]      lane_gnt_o,
    input  logic                            wr_en_i,
    input  logic       [ BankRowW-1:0]      wr_row_i,
    input  logic       [EntryBits-1:0]      wr_data_i,
    input  logic                            side_we_i,
    input  logic       [ BankRowW-1:0]      side_row_i,
    input  side_t                           side_data_i,
    output logic       [EntryBits-1:0]      rd_data_o,
    output side_t                           rd_side_o
);

  logic  [WalkLanes-1:0]               req;
  logic  [WalkLanes-1:0][BankRowW-1:0] row;
  logic  [WalkLanes-1:0]               gnt;
  logic  [    LaneW-1:0]               gnt_idx;
  logic                                read;
  logic  [ BankRowW-1:0]               read_row;
  logic  [EntryBits-1:0]               ram_rdata;
  logic  [ SideBits-1:0]               side_rdata;
  logic                                side_fwd_q;
  side_t                               side_fwd_data_q;

  // Which lane wants this bank, and at which row
  always_comb begin
    for (int unsigned l = 0; l < WalkLanes; l++) begin
      logic [BankSelW-1:0] offset;
      offset = BankSelW'(Bank) - lane_base_i[l][BankSelW-1:0];
      req[l] = lane_req_i[l] && (offset < BankSelW'(4)) && lane_mask_i[l][offset[1:0]];
      row[l] = BankRowW'((lane_base_i[l] + EntryIdxW'(offset)) >> BankSelW);
    end
  end

  qae_rr_arb #(
      .N(WalkLanes)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .advance_i(!wr_en_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  assign lane_gnt_o = wr_en_i ? '0 : gnt;
  assign read = !wr_en_i && (req != '0);
  assign read_row = row[gnt_idx];

  qae_ram_1p #(
      .Width(EntryBits),
      .Depth(BankEntries)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (wr_en_i || read),
      .we_i   (wr_en_i),
      .addr_i (wr_en_i ? wr_row_i : read_row),
      .wdata_i(wr_data_i),
      .rdata_o(ram_rdata)
  );

  qae_ram_1r1w #(
      .Width(SideBits),
      .Depth(BankEntries)
  ) u_side (
      .clk_i  (clk_i),
      .re_i   (read),
      .raddr_i(read_row),
      .rdata_o(side_rdata),
      .we_i   (side_we_i),
      .waddr_i(side_row_i),
      .wdata_i(side_data_i)
  );

  // Side write to the row being read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_fwd_q <= 1'b0;
    end else begin
      side_fwd_q <= read && side_we_i && (side_row_i == read_row);
    end
  end

  always_ff @(posedge clk_i) begin
    side_fwd_data_q <= side_data_i;
  end

  // Output registers
  always_ff @(posedge clk_i) begin
    rd_data_o <= ram_rdata;
    rd_side_o <= side_fwd_q ? side_fwd_data_q : side_t'(side_rdata);
  end

  `QAE_ASSERT_ONEHOT0(OneLaneGrant, lane_gnt_o)
  `QAE_ASSERT(GrantIsRequested, (lane_gnt_o & ~lane_req_i) == '0)
  `QAE_COVER(LaneConflict, $countones(req) > 1)
  `QAE_COVER(SideForward, side_fwd_q)

endmodule
