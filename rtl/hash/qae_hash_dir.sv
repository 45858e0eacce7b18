`include "qae_assert.svh"

// Bucket directory of the hash table
//
// Sixteen single-port banks hold the bucket heads, bucket b in bank b[3:0].
// Each bank serves one access per cycle: the clear sweep first, then a commit
// write, then a scan read of one row in every bank, then a walk lane picked
// round robin. Read data is registered and reaches the lanes two cycles after
// the grant.
module qae_hash_dir
  import qae_pkg::*;
  import qae_hash_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    flush_i,
    input  logic                                    clear_i,
    output logic                                    busy_o,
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

  logic               clearing_q;
  logic [DirRowW-1:0] sweep_row_q;

  // Clear sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q  <= 1'b0;
      sweep_row_q <= '0;
    end else if (flush_i) begin
      clearing_q  <= 1'b0;
      sweep_row_q <= '0;
    end else if (clear_i) begin
      clearing_q  <= 1'b1;
      sweep_row_q <= '0;
    end else if (clearing_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == DirRowW'(DirRows - 1)) clearing_q <= 1'b0;
    end
  end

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
        ram_req  = 1'b1;
        ram_we   = 1'b1;
        ram_addr = sweep_row_q;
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
  `QAE_ASSERT(NoLaneGrantOnScan, scan_req_i |-> (lane_gnt_o == '0))
  `QAE_ASSERT(GrantIsRequested, (lane_gnt_o & ~lane_req_i) == '0)
  `QAE_COVER(ScanRead, scan_gnt_o)

endmodule
