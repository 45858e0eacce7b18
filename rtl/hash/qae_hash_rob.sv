`include "qae_assert.svh"

// Reorder buffer of the hash table
//
// Every probe or scan bucket owns a slot from dispatch until its last result
// has left. A slot has eight result columns used as a ring, so a walk with
// more results than that stalls until its slot is the oldest and then streams
// through it, with two stripes in flight. Results sit in one small RAM per
// slot bank and column, with the column rotated by slot group so that
// neighbouring slots spread their writes. Release takes up to four results
// per cycle from the oldest slots in order and one cycle later reads them
// out as a beat. The oldest slot may also write into a stream buffer shared
// by whichever slot is the head, which lets one walk keep four stripes in
// flight while its results leave.
module qae_hash_rob
  import qae_pkg::*;
  import qae_hash_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     flush_i,
    input  logic       [    Lanes-1:0]               alloc_valid_i,
    input  row_id_t    [    Lanes-1:0]               alloc_row_i,
    input  logic       [    Lanes-1:0]               alloc_done_i,
    input  logic       [    Lanes-1:0]               alloc_synth_i,
    output logic       [    SlotW-1:0]               tail_o,
    output logic       [      SlotW:0]               free_o,
    input  logic       [WalkLanes-1:0]               group_valid_i,
    output logic       [WalkLanes-1:0]               group_ready_o,
    input  rob_group_t [WalkLanes-1:0]               group_i,
    output logic       [HashBanks-1:0]               side_we_o,
    output logic       [HashBanks-1:0][BankRowW-1:0] side_row_o,
    output side_t      [HashBanks-1:0]               side_data_o,
    output logic       [    SlotW-1:0]               head_o,
    output logic       [  RobPosW-1:0]               head_rel_o,
    output logic       [    StreamW:0]               stream_free_o,
    output logic                                     empty_o,
    input  logic                                     out_space_i,
    output logic                                     beat_valid_o,
    output res_beat_t                                beat_o
);

  localparam int unsigned NumRams = RobBanks * RobCols;
  localparam int unsigned RamSelW = $clog2(NumRams);
  localparam int unsigned ResBits = $bits(build_res_t);

  logic [    SlotW:0] head_q;
  logic [    SlotW:0] tail_q;
  logic [RobPosW-1:0] written_q    [RobSlots];
  logic [RobPosW-1:0] head_rel_q;
  logic               done_q       [RobSlots];
  logic               synth_q      [RobSlots];

  logic [    SlotW:0] occupied;
  logic [  StreamW:0] stream_wr_q;
  logic [  StreamW:0] stream_rd_q;
  logic [  StreamW:0] stream_count;

  assign stream_count = stream_wr_q - stream_rd_q;
  assign stream_free_o = (StreamW + 1)'(StreamDepth) - stream_count;

  assign occupied = tail_q - head_q;
  assign free_o = (SlotW + 1)'(RobSlots) - occupied;
  assign tail_o = tail_q[SlotW-1:0];
  assign head_o = head_q[SlotW-1:0];
  assign head_rel_o = head_rel_q;

  // ---------------------------------------------------------------------------
  // Group writes
  // ---------------------------------------------------------------------------

  logic [WalkLanes-1:0][  NumRams-1:0] group_rams;
  logic [WalkLanes-1:0][HashBanks-1:0] group_side;
  logic [    LaneW-1:0]                rr_q;
  logic [WalkLanes-1:0]                gnt;

  always_comb begin
    for (int unsigned l = 0; l < WalkLanes; l++) begin
      logic [4:0] slot;
      slot = group_i[l].slot[4:0];
      group_rams[l] = '0;
      for (int unsigned i = 0; i < GroupRes; i++) begin
        logic [RobColW-1:0] col;
        col = RobColW'(group_i[l].pos) + RobColW'(i) + slot[4:2];
        if (3'(i) < group_i[l].count && !group_i[l].synth && !group_i[l].stream) begin
          group_rams[l][{slot[1:0], col}] = 1'b1;
        end
      end
      group_side[l] = '0;
      if (group_i[l].match_we) group_side[l][group_i[l].match_idx[BankSelW-1:0]] = 1'b1;
    end
  end

  // Greedy pick in rotating order, a lane whose RAMs or side bank are taken waits
  always_comb begin
    logic [  NumRams-1:0] used_rams;
    logic [HashBanks-1:0] used_side;
    logic                 used_stream;
    used_rams = '0;
    used_side = '0;
    used_stream = 1'b0;
    gnt = '0;
    for (int unsigned s = 0; s < WalkLanes; s++) begin
      logic [LaneW-1:0] l;
      l = rr_q + LaneW'(s);
      if (group_valid_i[l] && ((group_rams[l] & used_rams) == '0)
          && ((group_side[l] & used_side) == '0) && !(group_i[l].stream && used_stream)) begin
        gnt[l] = 1'b1;
        used_rams |= group_rams[l];
        used_side |= group_side[l];
        used_stream |= group_i[l].stream;
      end
    end
  end

  assign group_ready_o = gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (group_valid_i != '0) begin
      rr_q <= rr_q + 1'b1;
    end
  end

  // Result RAM write ports
  logic       [NumRams-1:0]              we;
  logic       [NumRams-1:0][RobRowW-1:0] waddr;
  build_res_t [NumRams-1:0]              wdata;

  always_comb begin
    we = '0;
    waddr = '0;
    wdata = '0;
    for (int unsigned l = 0; l < WalkLanes; l++) begin
      logic [SlotW-1:0] slot;
      slot = group_i[l].slot;
      for (int unsigned i = 0; i < GroupRes; i++) begin
        logic [RobColW-1:0] col;
        logic [RamSelW-1:0] ram;
        col = RobColW'(group_i[l].pos) + RobColW'(i) + slot[4:2];
        ram = {slot[1:0], col};
        if (gnt[l] && 3'(i) < group_i[l].count && !group_i[l].synth && !group_i[l].stream) begin
          we[ram] = 1'b1;
          waddr[ram] = slot[SlotW-1:2];
          wdata[ram] = group_i[l].res[i];
        end
      end
    end
  end

  // Stream buffer write ports, one bank per result of the head group
  localparam int unsigned StreamRows = StreamDepth / GroupRes;

  logic       [GroupRes-1:0]                         stream_we;
  logic       [GroupRes-1:0][$clog2(StreamRows)-1:0] stream_waddr;
  build_res_t [GroupRes-1:0]                         stream_wdata;
  logic       [         2:0]                         stream_added;

  always_comb begin
    stream_we = '0;
    stream_waddr = '0;
    stream_wdata = '0;
    stream_added = '0;
    for (int unsigned l = 0; l < WalkLanes; l++) begin
      for (int unsigned i = 0; i < GroupRes; i++) begin
        logic [StreamW-1:0] pos;
        pos = stream_wr_q[StreamW-1:0] + StreamW'(i);
        if (gnt[l] && group_i[l].stream) begin
          stream_added = group_i[l].count;
          if (3'(i) < group_i[l].count) begin
            stream_we[pos[1:0]] = 1'b1;
            stream_waddr[pos[1:0]] = pos[StreamW-1:2];
            stream_wdata[pos[1:0]] = group_i[l].res[i];
          end
        end
      end
    end
  end

  // Match bits
  always_comb begin
    side_we_o   = '0;
    side_row_o  = '0;
    side_data_o = '0;
    for (int unsigned l = 0; l < WalkLanes; l++) begin
      logic [BankSelW-1:0] bank;
      bank = group_i[l].match_idx[BankSelW-1:0];
      if (gnt[l] && group_i[l].match_we) begin
        side_we_o[bank]   = 1'b1;
        side_row_o[bank]  = group_i[l].match_idx[EntryIdxW-1:BankSelW];
        side_data_o[bank] = group_i[l].match_side;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Release decision
  // ---------------------------------------------------------------------------

  logic [3:0][  SlotW-1:0] rel_slot;
  logic [3:0]              rel_take_valid;
  logic [3:0][        1:0] rel_src;  // which of the four oldest slots
  logic [3:0][RobPosW-1:0] rel_pos;
  logic [3:0]              rel_stream;  // taken from the stream buffer
  logic [3:0][StreamW-1:0] rel_spos;
  logic [2:0]              stream_taken;
  logic [3:0][        2:0] rel_taken;  // results taken per slot
  logic [2:0]              rel_retire;  // slots finished, counted from head
  logic                    release_any;

  always_comb begin
    logic [2:0] room;
    logic       go_on;
    logic [2:0] out;
    room = 3'd4;
    go_on = out_space_i;
    out = '0;
    rel_take_valid = '0;
    rel_src = '0;
    rel_pos = '0;
    rel_stream = '0;
    rel_spos = '0;
    stream_taken = '0;
    rel_taken = '0;
    rel_retire = '0;
    for (int unsigned i = 0; i < 4; i++) begin
      logic [SlotW-1:0] slot;
      logic [RobPosW-1:0] avail;
      logic [2:0] take;
      logic [StreamW:0] stream_avail;
      logic [2:0] stream_take;
      slot = head_q[SlotW-1:0] + SlotW'(i);
      rel_slot[i] = slot;
      avail = written_q[slot] - ((i == 0) ? head_rel_q : '0);
      take = (avail < RobPosW'(room)) ? 3'(avail) : room;
      // Only the head slot owns the stream buffer
      stream_avail = (i == 0) ? stream_count : '0;
      stream_take = (stream_avail < (StreamW + 1)'(room - take)) ? 3'(stream_avail) : room - take;
      if (go_on && ((SlotW + 1)'(i) < occupied)) begin
        rel_taken[i] = take;
        for (int unsigned t = 0; t < 4; t++) begin
          if (3'(t) < take) begin
            rel_take_valid[out[1:0]] = 1'b1;
            rel_src[out[1:0]] = 2'(i);
            rel_pos[out[1:0]] = ((i == 0) ? head_rel_q : '0) + RobPosW'(t);
            out = out + 3'd1;
          end
        end
        if (i == 0) begin
          stream_taken = stream_take;
          for (int unsigned t = 0; t < 4; t++) begin
            if (3'(t) < stream_take) begin
              rel_take_valid[out[1:0]] = 1'b1;
              rel_src[out[1:0]] = 2'(i);
              rel_stream[out[1:0]] = 1'b1;
              rel_spos[out[1:0]] = stream_rd_q[StreamW-1:0] + StreamW'(t);
              out = out + 3'd1;
            end
          end
        end
        room = room - take - stream_take;
        if (done_q[slot] && RobPosW'(take) == avail
            && (StreamW + 1)'(stream_take) == stream_avail) begin
          rel_retire = rel_retire + 3'd1;
        end else begin
          go_on = 1'b0;
        end
      end else begin
        go_on = 1'b0;
      end
    end
    release_any = rel_take_valid != '0;
  end

  // Result RAMs, read for the four oldest slots every cycle
  logic [NumRams-1:0][ResBits-1:0] rdata;

  for (genvar r = 0; r < NumRams; r++) begin : g_ram
    logic [RobRowW-1:0] raddr;
    always_comb begin
      raddr = '0;
      for (int unsigned i = 0; i < 4; i++) begin
        if (rel_slot[i][1:0] == 2'(r / RobCols)) raddr = rel_slot[i][SlotW-1:2];
      end
    end

    qae_ram_1r1w #(
        .Width(ResBits),
        .Depth(RobRows)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (release_any),
        .raddr_i(raddr),
        .rdata_o(rdata[r]),
        .we_i   (we[r]),
        .waddr_i(waddr[r]),
        .wdata_i(wdata[r])
    );
  end

  logic [GroupRes-1:0][ResBits-1:0] stream_rdata;

  for (genvar b = 0; b < GroupRes; b++) begin : g_stream
    logic [$clog2(StreamRows)-1:0] raddr;
    always_comb begin
      raddr = '0;
      for (int unsigned o = 0; o < 4; o++) begin
        if (rel_stream[o] && rel_spos[o][1:0] == 2'(b)) raddr = rel_spos[o][StreamW-1:2];
      end
    end

    qae_ram_1r1w #(
        .Width(ResBits),
        .Depth(StreamRows)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (release_any),
        .raddr_i(raddr),
        .rdata_o(stream_rdata[b]),
        .we_i   (stream_we[b]),
        .waddr_i(stream_waddr[b]),
        .wdata_i(stream_wdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      head_rel_q <= '0;
      stream_wr_q <= '0;
      stream_rd_q <= '0;
      for (int unsigned s = 0; s < RobSlots; s++) begin
        written_q[s] <= '0;
        done_q[s]    <= 1'b0;
        synth_q[s]    <= 1'b0;
      end
    end else if (flush_i) begin
      head_q <= '0;
      tail_q <= '0;
      head_rel_q <= '0;
      stream_wr_q <= '0;
      stream_rd_q <= '0;
    end else begin
      stream_wr_q <= stream_wr_q + (StreamW + 1)'(stream_added);
      stream_rd_q <= stream_rd_q + (StreamW + 1)'(stream_taken);

      // Allocation at the tail
      for (int unsigned i = 0; i < Lanes; i++) begin
        if (alloc_valid_i[i]) begin
          logic [SlotW-1:0] slot;
          slot = tail_q[SlotW-1:0] + SlotW'(i);
          written_q[slot] <= RobPosW'(alloc_synth_i[i]);
          done_q[slot]    <= alloc_done_i[i];
          synth_q[slot]   <= alloc_synth_i[i];
        end
      end
      tail_q <= tail_q + (SlotW + 1)'($countones(alloc_valid_i));

      // Groups landing
      for (int unsigned l = 0; l < WalkLanes; l++) begin
        // A group starts where its slot's last group ended, so the new count
        // is a plain write and needs no read of the slot
        if (gnt[l] && !group_i[l].stream) begin
          written_q[group_i[l].slot] <= group_i[l].pos + RobPosW'(group_i[l].count);
        end
        if (gnt[l]) begin
          if (group_i[l].done) done_q[group_i[l].slot] <= 1'b1;
          if (group_i[l].synth) synth_q[group_i[l].slot] <= 1'b1;
        end
      end

      // Release. Only the head slot can be partly released, because release
      // moves to the next slot only when every slot before it retires in
      // the same cycle, so one count serves all 256 slots.
      unique case (rel_retire)
        3'd0: head_rel_q <= head_rel_q + RobPosW'(rel_taken[0]);
        3'd1: head_rel_q <= RobPosW'(rel_taken[1]);
        3'd2: head_rel_q <= RobPosW'(rel_taken[2]);
        3'd3: head_rel_q <= RobPosW'(rel_taken[3]);
        default: head_rel_q <= '0;
      endcase
      head_q <= head_q + (SlotW + 1)'(rel_retire);
    end
  end

  // Probe rows, one RAM per slot bank: four consecutive slots are written at
  // allocation and read at release without sharing a port.
  row_id_t [RobBanks-1:0] probe_row;

  for (genvar k = 0; k < RobBanks; k++) begin : g_probe_row
    logic                  row_we;
    logic    [RobRowW-1:0] row_waddr;
    row_id_t               row_wdata;
    logic    [RobRowW-1:0] row_raddr;

    always_comb begin
      row_we = 1'b0;
      row_waddr = '0;
      row_wdata = '0;
      row_raddr = '0;
      for (int unsigned i = 0; i < Lanes; i++) begin
        logic [SlotW-1:0] slot;
        slot = tail_q[SlotW-1:0] + SlotW'(i);
        if (alloc_valid_i[i] && slot[1:0] == 2'(k)) begin
          row_we = 1'b1;
          row_waddr = slot[SlotW-1:2];
          row_wdata = alloc_row_i[i];
        end
        if (rel_slot[i][1:0] == 2'(k)) row_raddr = rel_slot[i][SlotW-1:2];
      end
    end

    qae_ram_1r1w #(
        .Width(32),
        .Depth(RobRows)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (release_any),
        .raddr_i(row_raddr),
        .rdata_o(probe_row[k]),
        .we_i   (row_we),
        .waddr_i(row_waddr),
        .wdata_i(row_wdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Beat assembly one cycle after the decision
  // ---------------------------------------------------------------------------

  logic                    r1_valid_q;
  logic [3:0]              r1_lane_q;
  logic [3:0][        1:0] r1_bank_q;
  logic [3:0][RobColW-1:0] r1_col_q;
  logic [3:0]              r1_synth_q;
  logic [3:0]              r1_stream_q;
  logic [3:0][        1:0] r1_sbank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
    end else if (flush_i) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= release_any;
    end
  end

  always_ff @(posedge clk_i) begin
    r1_lane_q <= rel_take_valid;
    for (int unsigned o = 0; o < 4; o++) begin
      logic [SlotW-1:0] slot;
      slot = rel_slot[rel_src[o]];
      r1_bank_q[o] <= slot[1:0];
      r1_col_q[o] <= RobColW'(rel_pos[o]) + slot[4:2];
      r1_synth_q[o] <= synth_q[slot];
      r1_stream_q[o] <= rel_stream[o];
      r1_sbank_q[o] <= rel_spos[o][1:0];
    end
  end

  always_comb begin
    beat_o = '0;
    beat_o.valid = r1_lane_q;
    for (int unsigned o = 0; o < 4; o++) begin
      build_res_t res;
      res = r1_stream_q[o] ? build_res_t'(stream_rdata[r1_sbank_q[o]])
                           : build_res_t'(rdata[{r1_bank_q[o], r1_col_q[o]}]);
      beat_o.res[o].probe_row = probe_row[r1_bank_q[o]];
      if (r1_synth_q[o]) begin
        beat_o.res[o].build_row = NullRowId;
        beat_o.res[o].payload   = '0;
      end else begin
        beat_o.res[o].build_row = res.row;
        beat_o.res[o].payload   = res.payload;
      end
    end
  end

  assign beat_valid_o = r1_valid_q;
  assign empty_o = (occupied == '0) && !r1_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT(AllocPacked, ((alloc_valid_i + 1'b1) & alloc_valid_i) == '0)
  `QAE_ASSERT(AllocFits, 32'($countones(alloc_valid_i)) <= 32'(free_o))
  `QAE_ASSERT(BeatPacked, beat_valid_o |-> (((beat_o.valid + 1'b1) & beat_o.valid) == '0))
  `QAE_ASSERT(AtMostFour, $countones(rel_take_valid) <= 4)
  `QAE_ASSERT(RetireInOrder, 32'(rel_retire) <= 32'(occupied))
  `QAE_ASSERT(HeadNeverPassesTail, occupied <= (SlotW + 1)'(RobSlots))
  for (genvar l = 0; l < WalkLanes; l++) begin : g_group_checks
    // Groups of a slot land in ring order and never overfill its columns
    `QAE_ASSERT(GroupToLiveSlot,
                gnt[l] |-> ({1'b0, SlotW'(group_i[l].slot - head_q[SlotW-1:0])} < occupied))
    `QAE_ASSERT(GroupInOrder,
                (gnt[l] && !group_i[l].stream) |-> (group_i[l].pos == written_q[group_i[l].slot]))
    `QAE_ASSERT(StreamOnlyForHead,
                (gnt[l] && group_i[l].stream) |-> (group_i[l].slot == head_q[SlotW-1:0]))
    `QAE_ASSERT(StreamWithinDepth,
                (gnt[l] && group_i[l].stream) |->
                ((StreamW + 1)'(stream_count) + (StreamW + 1)'(group_i[l].count)
                 <= (StreamW + 1)'(StreamDepth)))
    `QAE_ASSERT(GroupWithinShare,
                (gnt[l] && !group_i[l].stream) |->
                ((group_i[l].pos + RobPosW'(group_i[l].count)
                  - ((group_i[l].slot == head_q[SlotW-1:0]) ? head_rel_q : '0))
                 <= RobPosW'(RobCols)))
    `QAE_ASSERT(NoGroupAfterDone, gnt[l] |-> !done_q[group_i[l].slot])
  end
  `QAE_COVER(FourResults, release_any && rel_take_valid == 4'b1111)
  `QAE_COVER(FourRetired, rel_retire == 3'd4)
  `QAE_COVER(StreamingHead, release_any && !done_q[head_q[SlotW-1:0]])
  `QAE_COVER(StreamRelease, release_any && rel_stream == 4'b1111)
  `QAE_ASSERT(StreamBound, stream_count <= (StreamW + 1)'(StreamDepth))

endmodule
