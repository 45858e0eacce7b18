`include "qae_assert.svh"

// Table dump output
//
// During a dump the scan walks hand their groups here instead of to the
// reorder buffer. Each cycle we take whole groups from the lanes, round robin,
// as long as their records fit in one beat of four, and pack them from lane 0.
// The key hashes are then computed again in two stages with the same CRC
// block that qae_keynorm uses, so a dumped record looks exactly like a fresh
// one. The three stages stall together on dump_ready_i.
module qae_hash_dump
  import qae_pkg::*;
  import qae_hash_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 flush_i,
    input  logic                                 active_i,
    input  logic       [WalkLanes-1:0]           group_valid_i,
    output logic       [WalkLanes-1:0]           group_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the count and the results of a group matter here
    input  rob_group_t [WalkLanes-1:0]           group_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [WalkLanes-1:0][KeyW-1:0] group_key_i,
    input  logic                                 eos_i,
    output logic                                 eos_taken_o,
    output logic                                 empty_o,
    output logic                                 dump_valid_o,
    input  logic                                 dump_ready_i,
    output key_beat_t                            dump_o
);

  typedef struct packed {
    logic [Lanes-1:0][KeyW-1:0] key;
    build_res_t [Lanes-1:0]     res;
    logic [Lanes-1:0]           valid;
    logic                       eos;
  } pack_t;

  logic  pack_valid_q;
  logic  chunk_valid_q;
  logic  out_valid_q;
  pack_t pack_q;
  pack_t chunk_q;
  pack_t out_q;

  logic  out_ready;
  logic  chunk_ready;
  logic  pack_ready;

  assign out_ready   = !out_valid_q || dump_ready_i;
  assign chunk_ready = !chunk_valid_q || out_ready;
  assign pack_ready  = !pack_valid_q || chunk_ready;

  // ---------------------------------------------------------------------------
  // Group pick and packing
  // ---------------------------------------------------------------------------

  logic  [    LaneW-1:0]      start_q;
  logic  [    LaneW-1:0]      start_d;
  pack_t                      pack;
  logic                       take;

  // Groups are taken in lane order from start_q, and the first one that does
  // not fit ends the pick, so a full stripe is never passed over for ever.
  // Each output lane then picks its record with an AND-OR select over every
  // lane and result, which keeps the packing free of indexed writes.
  logic  [WalkLanes-1:0]      taken;
  logic  [WalkLanes-1:0][2:0] offset;

  always_comb begin
    logic [2:0] used;
    logic       blocked;
    used = '0;
    blocked = 1'b0;
    taken = '0;
    offset = '0;
    start_d = start_q;
    take = active_i && pack_ready;
    for (int unsigned s = 0; s < WalkLanes; s++) begin
      logic [LaneW-1:0] l;
      l = start_q + LaneW'(s);
      offset[l] = used;
      if (take && !blocked && group_valid_i[l]) begin
        if (32'(used) + 32'(group_i[l].count) <= Lanes) begin
          taken[l] = 1'b1;
          start_d = l + 1'b1;
          used = used + group_i[l].count;
        end else begin
          blocked = 1'b1;
          start_d = l;
        end
      end
    end
  end

  assign group_ready_o = taken;

  always_comb begin
    pack = '0;
    for (int unsigned o = 0; o < Lanes; o++) begin
      for (int unsigned l = 0; l < WalkLanes; l++) begin
        for (int unsigned r = 0; r < GroupRes; r++) begin
          if (taken[l] && 3'(r) < group_i[l].count && offset[l] + 3'(r) == 3'(o)) begin
            pack.key[o] |= group_key_i[l];
            pack.res[o] |= group_i[l].res[r];
            pack.valid[o] = 1'b1;
          end
        end
      end
    end
    eos_taken_o = take && eos_i && (group_valid_i == '0);
    pack.eos = eos_taken_o;
  end

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------

  logic pack_load;
  logic chunk_load;
  logic out_load;

  // A pick of empty groups only (the end of a walk) loads nothing
  assign pack_load  = pack_ready && (pack.valid != '0 || eos_taken_o);
  assign chunk_load = chunk_ready && pack_valid_q;
  assign out_load   = out_ready && chunk_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q       <= '0;
      pack_valid_q  <= 1'b0;
      chunk_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else if (flush_i) begin
      pack_valid_q  <= 1'b0;
      chunk_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      start_q <= start_d;
      if (pack_ready) pack_valid_q <= pack_load;
      if (chunk_ready) chunk_valid_q <= pack_valid_q;
      if (out_ready) out_valid_q <= chunk_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_load) pack_q <= pack;
    if (chunk_load) chunk_q <= pack_q;
    if (out_load) out_q <= chunk_q;
  end

  // ---------------------------------------------------------------------------
  // Hashes and output
  // ---------------------------------------------------------------------------

  logic [Lanes-1:0][31:0] hash;
  logic [Lanes-1:0][31:0] hash2;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    qae_keynorm_crc #(
        .Bytes(KeyBytes),
        .Seed (HashSeed),
        .Seed2(Hash2Seed)
    ) u_crc (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .chunk_en_i(chunk_load),
        .sum_en_i  (out_load),
        .data_i    (pack_q.key[l]),
        .hash_o    (hash[l]),
        .hash2_o   (hash2[l])
    );

    assign dump_o.rec[l].key        = out_q.key[l];
    assign dump_o.rec[l].key_null   = 1'b0;
    assign dump_o.rec[l].hash       = hash[l];
    assign dump_o.rec[l].hash2      = hash2[l];
    assign dump_o.rec[l].bloom_miss = 1'b0;
    assign dump_o.rec[l].row_id     = out_q.res[l].row;
    assign dump_o.rec[l].payload    = out_q.res[l].payload;
  end

  assign dump_o.valid = out_q.valid;
  assign dump_o.eos   = out_q.eos;
  assign dump_valid_o = out_valid_q && !flush_i;
  assign empty_o      = !pack_valid_q && !chunk_valid_q && !out_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT(DumpOutStable,
              (dump_valid_o && !dump_ready_i && !flush_i) |=> (flush_i || (dump_valid_o && $stable
              (dump_o))))
  `QAE_ASSERT(DumpLanesPacked, dump_valid_o |-> (((dump_o.valid + 1'b1) & dump_o.valid) == '0))
  `QAE_ASSERT(DumpEmptyOnlyWithEos, (dump_valid_o && dump_o.valid == '0) |-> dump_o.eos)
  `QAE_ASSERT(GroupsOnlyWhenActive, (group_ready_o != '0) |-> active_i)
  `QAE_COVER(FourRecords, pack_load && pack.valid == '1)
  `QAE_COVER(TwoGroups, $countones(group_ready_o) >= 2)
  `QAE_COVER(DumpStall, dump_valid_o && !dump_ready_i)

endmodule
