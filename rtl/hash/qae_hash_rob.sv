`include "qae_assert.svh"

// Reorder buffer of the hash table
//
// Every probe or scan bucket owns a slot from dispatch until its last result
// has left. Results sit in one small RAM per slot bank and result column, with
// the column rotated by slot group, so every RAM takes at most one write and
// one read per cycle, and only a few control bits per slot stay in flops.
// Release takes up to four results per cycle from the four oldest slots in
// order and sends them out as a beat one cycle later. The head slot may also
// write past its columns into a stream buffer, which lets one walk keep four
// stripes in flight. Slot s walks in lane s[1:0] or lane s[1:0] + 4, so the
// RAMs and slot control of a slot bank hear from two lanes only.
module qae_hash_rob
  import qae_pkg::*;
  import qae_hash_pkg::*;
#(
    // At least 32, because the column turn of a slot takes its bits 2 to 4
    parameter  int unsigned Slots    = RobSlots,
    localparam int unsigned SlotNumW = $clog2(Slots),
    localparam int unsigned SlotRows = Slots / RobBanks,
    localparam int unsigned SlotRowW = $clog2(SlotRows)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     flush_i,
    input  logic       [    Lanes-1:0]               alloc_valid_i,
    input  row_id_t    [    Lanes-1:0]               alloc_row_i,
    input  logic       [    Lanes-1:0]               alloc_done_i,
    input  logic       [    Lanes-1:0]               alloc_synth_i,
    output logic       [ SlotNumW-1:0]               tail_o,
    output logic       [   SlotNumW:0]               free_o,
    input  logic       [WalkLanes-1:0]               group_valid_i,
    output logic       [WalkLanes-1:0]               group_ready_o,
    input  rob_group_t [WalkLanes-1:0]               group_i,
    output logic       [HashBanks-1:0]               side_we_o,
    output logic       [HashBanks-1:0][BankRowW-1:0] side_row_o,
    output side_t      [HashBanks-1:0]               side_data_o,
    output logic       [ SlotNumW-1:0]               head_o,
    output logic       [  RobPosW-1:0]               head_rel_o,
    output logic       [    StreamW:0]               stream_free_o,
    output logic                                     empty_o,
    input  logic                                     out_space_i,
    output logic                                     beat_valid_o,
    output res_beat_t                                beat_o
);

  localparam int unsigned NumRams = RobBanks * RobCols;
  localparam int unsigned ResBits = $bits(build_res_t);
  localparam int unsigned StreamRows = StreamDepth / GroupRes;
  localparam int unsigned StreamRowW = $clog2(StreamRows);
  localparam int unsigned BankW = $clog2(RobBanks);
  localparam int unsigned LanePairs = WalkLanes / RobBanks;

  logic [ SlotNumW:0]              head_q;
  logic [ SlotNumW:0]              tail_q;
  logic [RobPosW-1:0]              head_rel_q;
  logic [  StreamW:0]              stream_wr_q;
  logic [  StreamW:0]              stream_rd_q;

  // Slot control
  logic [  Slots-1:0][RobPosW-1:0] written_q;
  logic [  Slots-1:0]              done_q;
  logic [  Slots-1:0]              synth_q;

  logic [ SlotNumW:0]              occupied;
  logic [  StreamW:0]              stream_count;

  assign stream_count = stream_wr_q - stream_rd_q;
  assign stream_free_o = (StreamW + 1)'(StreamDepth) - stream_count;

  assign occupied = tail_q - head_q;
  assign free_o = (SlotNumW + 1)'(Slots) - occupied;
  assign tail_o = tail_q[SlotNumW-1:0];
  assign head_o = head_q[SlotNumW-1:0];
  assign head_rel_o = head_rel_q;

  // ---------------------------------------------------------------------------
  // Groups in RAM order
  // ---------------------------------------------------------------------------

  // Each lane turns its four results so that result i sits at the position of
  // its RAM's column (or stream bank) modulo four. The RAM write ports then
  // pick among lanes only, never among the results of a lane.
  logic       [WalkLanes-1:0][  NumRams-1:0] lane_rams;
  logic       [WalkLanes-1:0][HashBanks-1:0] lane_side;
  build_res_t [WalkLanes-1:0][ GroupRes-1:0] lane_res;
  logic       [WalkLanes-1:0][  RobPosW-1:0] lane_end;

  always_comb begin
    for (int unsigned l = 0; l < WalkLanes; l++) begin
      logic [RobColW-1:0] turn_group;
      logic [RobColW-1:0] base;
      logic [        1:0] turn;
      logic [RobCols-1:0] cols;
      turn_group = group_i[l].slot[BankW+:RobColW];
      base = RobColW'(group_i[l].pos) + turn_group;
      turn = group_i[l].stream ? stream_wr_q[1:0] : base[1:0];

      for (int unsigned j = 0; j < GroupRes; j++) begin
        lane_res[l][j] = group_i[l].res[2'(j)-turn];
      end

      for (int unsigned c = 0; c < RobCols; c++) begin
        logic [RobColW-1:0] offset;
        offset  = RobColW'(c) - base;
        cols[c] = (3'(offset) < group_i[l].count) && !group_i[l].synth && !group_i[l].stream;
      end

      lane_rams[l] = '0;
      lane_rams[l][(l%RobBanks)*RobCols+:RobCols] = cols;

      lane_side[l] = '0;
      if (group_i[l].match_we) lane_side[l][group_i[l].match_idx[BankSelW-1:0]] = 1'b1;

      lane_end[l] = group_i[l].pos + RobPosW'(group_i[l].count);
    end
  end

  // ---------------------------------------------------------------------------
  // Group grant
  // ---------------------------------------------------------------------------

  logic [    LaneW-1:0] rr_q;
  logic [WalkLanes-1:0] gnt;
  logic [WalkLanes-1:0] gnt_stream;

  // A lane yields to every valid lane ahead of it in rotating order that would
  // meet it on a RAM, a side bank or the stream, granted or not. That loses a
  // grant now and then, but a greedy pick took a chain of eight decisions and
  // missed the clock by far.
  always_comb begin
    for (int unsigned l = 0; l < WalkLanes; l++) begin
      logic [LaneW-1:0] rank;
      logic             blocked;
      rank = LaneW'(l) - rr_q;
      blocked = 1'b0;
      for (int unsigned m = 0; m < WalkLanes; m++) begin
        logic clash;
        clash = ((lane_rams[l] & lane_rams[m]) != '0) || ((lane_side[l] & lane_side[m]) != '0)
            || (group_i[l].stream && group_i[m].stream);
        if (m != l && group_valid_i[m] && clash && (LaneW'(LaneW'(m) - rr_q) < rank)) begin
          blocked = 1'b1;
        end
      end
      gnt[l] = group_valid_i[l] && !blocked;
    end
  end

  assign group_ready_o = gnt;

  always_comb begin
    for (int unsigned l = 0; l < WalkLanes; l++) gnt_stream[l] = gnt[l] && group_i[l].stream;
  end

  // Only the first valid lane in rotating order that uses a RAM can be
  // granted it, since every later user yields to it. The write data are
  // therefore picked by that order alone, off the path through the grant.
  logic [WalkLanes-1:0][WalkLanes-1:0] lane_ahead;
  logic [WalkLanes-1:0]                first_stream;

  always_comb begin
    for (int unsigned l = 0; l < WalkLanes; l++) begin
      for (int unsigned m = 0; m < WalkLanes; m++) begin
        lane_ahead[l][m] = LaneW'(LaneW'(m) - rr_q) < LaneW'(LaneW'(l) - rr_q);
      end
    end
    for (int unsigned l = 0; l < WalkLanes; l++) begin
      first_stream[l] = group_valid_i[l] && group_i[l].stream;
      for (int unsigned m = 0; m < WalkLanes; m++) begin
        if (lane_ahead[l][m] && group_valid_i[m] && group_i[m].stream) first_stream[l] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (group_valid_i != '0) begin
      rr_q <= rr_q + 1'b1;
    end
  end

  // Match bits, one granted lane per side bank at most. The writes go out
  // a cycle late from registers, because the grant ends late in the cycle
  // and the side RAM ports are shared with the commit. A probe that reads
  // the entry in between sees the bit clear and sets it again, which is
  // harmless.
  logic  [HashBanks-1:0]               side_we_d;
  logic  [HashBanks-1:0][BankRowW-1:0] side_row_d;
  side_t [HashBanks-1:0]               side_data_d;
  logic  [HashBanks-1:0]               side_we_q;
  logic  [HashBanks-1:0][BankRowW-1:0] side_row_q;
  side_t [HashBanks-1:0]               side_data_q;

  always_comb begin
    side_we_d   = '0;
    side_row_d  = '0;
    side_data_d = '0;
    for (int unsigned k = 0; k < HashBanks; k++) begin
      for (int unsigned l = 0; l < WalkLanes; l++) begin
        logic pick;
        pick = gnt[l] && lane_side[l][k];
        side_we_d[k] |= pick;
        side_row_d[k] |= pick ? group_i[l].match_idx[EntryIdxW-1:BankSelW] : '0;
        side_data_d[k] |= pick ? group_i[l].match_side : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_we_q <= '0;
    end else if (flush_i) begin
      side_we_q <= '0;
    end else begin
      side_we_q <= side_we_d;
    end
  end

  always_ff @(posedge clk_i) begin
    side_row_q  <= side_row_d;
    side_data_q <= side_data_d;
  end

  assign side_we_o   = side_we_q;
  assign side_row_o  = side_row_q;
  assign side_data_o = side_data_q;

  // ---------------------------------------------------------------------------
  // Release decision
  // ---------------------------------------------------------------------------

  // Each slot bank holds exactly one of the four oldest slots, so the slot
  // control is read once per bank and then put in age order. The row of each
  // bank's old slot is kept in its own register, because the row derived
  // from head_q drove every RAM read address and cost 500 ps.
  logic [RobBanks-1:0][SlotRows-1:0][RobPosW-1:0] written_bank;
  logic [RobBanks-1:0][SlotRows-1:0]              done_bank;
  logic [RobBanks-1:0][SlotRows-1:0]              synth_bank;
  logic [RobBanks-1:0][SlotRowW-1:0]              bank_row_q;
  logic [RobBanks-1:0][ RobPosW-1:0]              bank_written;
  logic [RobBanks-1:0]                            bank_done;
  logic [RobBanks-1:0]                            bank_synth;
  logic [RobBanks-1:0][ RobPosW-1:0]              old_written;
  logic [RobBanks-1:0]                            old_done;
  logic [RobBanks-1:0]                            old_synth;

  always_comb begin
    for (int unsigned b = 0; b < RobBanks; b++) begin
      for (int unsigned r = 0; r < SlotRows; r++) begin
        written_bank[b][r] = written_q[r*RobBanks+b];
        done_bank[b][r] = done_q[r*RobBanks+b];
        synth_bank[b][r] = synth_q[r*RobBanks+b];
      end
    end
    for (int unsigned b = 0; b < RobBanks; b++) begin
      bank_written[b] = written_bank[b][bank_row_q[b]];
      bank_done[b] = done_bank[b][bank_row_q[b]];
      bank_synth[b] = synth_bank[b][bank_row_q[b]];
    end
    for (int unsigned i = 0; i < RobBanks; i++) begin
      logic [BankW-1:0] bank;
      bank = head_q[BankW-1:0] + BankW'(i);
      old_written[i] = bank_written[bank];
      old_done[i] = bank_done[bank];
      old_synth[i] = bank_synth[bank];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The slots of the decision, kept for the proof harness
  logic [3:0][SlotNumW-1:0] rel_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0]               rel_take_valid;
  logic [3:0][         1:0] rel_src;  // which of the four oldest slots
  logic [3:0][ RobPosW-1:0] rel_pos;
  logic [3:0]               rel_stream;  // taken from the stream buffer
  logic [3:0][ StreamW-1:0] rel_spos;
  logic [2:0]               stream_taken;
  logic [3:0][         2:0] rel_taken;  // results taken per slot
  logic [2:0]               rel_retire;  // slots finished, counted from head
  logic                     release_any;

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
      logic [SlotNumW-1:0] slot;
      logic [RobPosW-1:0] avail;
      logic [2:0] take;
      logic [StreamW:0] stream_avail;
      logic [2:0] stream_take;
      slot = head_q[SlotNumW-1:0] + SlotNumW'(i);
      rel_slot[i] = slot;
      avail = old_written[i] - ((i == 0) ? head_rel_q : '0);
      take = (avail < RobPosW'(room)) ? 3'(avail) : room;
      // Only the head slot owns the stream buffer
      stream_avail = (i == 0) ? stream_count : '0;
      stream_take = (stream_avail < (StreamW + 1)'(room - take)) ? 3'(stream_avail) : room - take;
      if (go_on && ((SlotNumW + 1)'(i) < occupied)) begin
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
        if (old_done[i] && RobPosW'(take) == avail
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

  // ---------------------------------------------------------------------------
  // Result RAMs
  // ---------------------------------------------------------------------------

  // Every RAM is read at the row of its bank's old slot whenever a release can
  // happen, so the read enable does not wait for the release decision
  logic read_any;
  logic [NumRams-1:0][ResBits-1:0] rdata;

  assign read_any = out_space_i && (occupied != '0);

  for (genvar r = 0; r < NumRams; r++) begin : g_ram
    localparam int unsigned Bank = r / RobCols;
    localparam int unsigned Part = (r % RobCols) % GroupRes;

    logic       [WalkLanes-1:0] pick;
    logic       [WalkLanes-1:0] first;
    logic                       we;
    logic       [ SlotRowW-1:0] waddr;
    build_res_t                 wdata;

    // The grant gives a RAM to one lane at most, and only the two lanes of
    // its slot bank can ask for it
    always_comb begin
      we = 1'b0;
      waddr = '0;
      wdata = '0;
      first = '0;
      pick = '0;
      for (int unsigned h = 0; h < LanePairs; h++) begin
        int unsigned l;
        l = Bank + h * RobBanks;
        first[l] = group_valid_i[l] && lane_rams[l][r];
        for (int unsigned g = 0; g < LanePairs; g++) begin
          int unsigned m;
          m = Bank + g * RobBanks;
          if (lane_ahead[l][m] && group_valid_i[m] && lane_rams[m][r]) first[l] = 1'b0;
        end
      end
      for (int unsigned h = 0; h < LanePairs; h++) begin
        int unsigned l;
        l = Bank + h * RobBanks;
        pick[l] = gnt[l] && lane_rams[l][r];
        we |= pick[l];
        waddr |= first[l] ? group_i[l].slot[SlotNumW-1:BankW] : '0;
        wdata |= first[l] ? lane_res[l][Part] : '0;
      end
    end

    qae_ram_1r1w #(
        .Width(ResBits),
        .Depth(SlotRows)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (read_any),
        .raddr_i(bank_row_q[Bank]),
        .rdata_o(rdata[r]),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata)
    );

    `QAE_ASSERT_ONEHOT0(OneLanePerRam, pick)
    `QAE_ASSERT(RamGrantFirst, (pick & ~first) == '0)
  end

  // ---------------------------------------------------------------------------
  // Stream buffer
  // ---------------------------------------------------------------------------

  // Four banks written at consecutive positions, so a group of four lands in
  // four banks, and only one lane may write the stream in a cycle
  logic [         2:0]              stream_added;
  logic [GroupRes-1:0][ResBits-1:0] stream_rdata;

  always_comb begin
    stream_added = '0;
    for (int unsigned l = 0; l < WalkLanes; l++) begin
      stream_added |= gnt_stream[l] ? group_i[l].count : '0;
    end
  end

  // A bank below the pointer's own bank is one row further on
  logic [GroupRes-1:0] wr_before;
  logic [GroupRes-1:0] rd_before;

  assign wr_before = (GroupRes'(1) << stream_wr_q[1:0]) - GroupRes'(1);
  assign rd_before = (GroupRes'(1) << stream_rd_q[1:0]) - GroupRes'(1);

  for (genvar b = 0; b < GroupRes; b++) begin : g_stream
    logic       [           1:0] offset;
    logic                        we;
    logic       [StreamRowW-1:0] waddr;
    build_res_t                  wdata;
    logic       [StreamRowW-1:0] raddr;

    assign offset = 2'(b) - stream_wr_q[1:0];
    assign we = 3'(offset) < stream_added;
    assign waddr = stream_wr_q[StreamW-1:2] + StreamRowW'(wr_before[b]);
    assign raddr = stream_rd_q[StreamW-1:2] + StreamRowW'(rd_before[b]);

    always_comb begin
      wdata = '0;
      for (int unsigned l = 0; l < WalkLanes; l++) begin
        wdata |= first_stream[l] ? lane_res[l][b] : '0;
      end
    end

    qae_ram_1r1w #(
        .Width(ResBits),
        .Depth(StreamRows)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (read_any),
        .raddr_i(raddr),
        .rdata_o(stream_rdata[b]),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------

  logic [Slots-1:0][RobPosW-1:0] written_d;
  logic [Slots-1:0]              done_d;
  logic [Slots-1:0]              synth_d;

  always_comb begin
    written_d = written_q;
    done_d = done_q;
    synth_d = synth_q;

    // Groups landing. A group starts where its slot's last group ended, so
    // the new count is a plain write and needs no read of the slot. The bank
    // of the slot is the lane's own.
    for (int unsigned l = 0; l < WalkLanes; l++) begin
      logic [SlotNumW-1:0] slot;
      slot = {group_i[l].slot[SlotNumW-1:BankW], BankW'(l % RobBanks)};
      if (gnt[l] && !group_i[l].stream) begin
        written_d[slot] = lane_end[l];
      end
      if (gnt[l] && group_i[l].done) done_d[slot] = 1'b1;
      if (gnt[l] && group_i[l].synth) synth_d[slot] = 1'b1;
    end

    // Allocation at the tail, one slot per bank at most
    for (int unsigned b = 0; b < RobBanks; b++) begin
      logic [   BankW-1:0] index;
      logic [SlotNumW-1:0] slot;
      index = BankW'(b) - tail_q[BankW-1:0];
      slot  = tail_q[SlotNumW-1:0] + SlotNumW'(index);
      slot  = {slot[SlotNumW-1:BankW], BankW'(b)};
      if (alloc_valid_i[index]) begin
        written_d[slot] = RobPosW'(alloc_synth_i[index]);
        done_d[slot] = alloc_done_i[index];
        synth_d[slot] = alloc_synth_i[index];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      done_q <= '0;
      synth_q <= '0;
    end else if (!flush_i) begin
      written_q <= written_d;
      done_q <= done_d;
      synth_q <= synth_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      bank_row_q <= '0;
      tail_q <= '0;
      head_rel_q <= '0;
      stream_wr_q <= '0;
      stream_rd_q <= '0;
    end else if (flush_i) begin
      head_q <= '0;
      bank_row_q <= '0;
      tail_q <= '0;
      head_rel_q <= '0;
      stream_wr_q <= '0;
      stream_rd_q <= '0;
    end else begin
      stream_wr_q <= stream_wr_q + (StreamW + 1)'(stream_added);
      stream_rd_q <= stream_rd_q + (StreamW + 1)'(stream_taken);
      tail_q <= tail_q + (SlotNumW + 1)'($countones(alloc_valid_i));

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
      head_q <= head_q + (SlotNumW + 1)'(rel_retire);
      for (int unsigned b = 0; b < RobBanks; b++) begin
        logic [BankW-1:0] age;
        age = BankW'(b) - head_q[BankW-1:0];
        if (3'(age) < rel_retire) bank_row_q[b] <= bank_row_q[b] + 1'b1;
      end
    end
  end

  // Probe rows, one RAM per slot bank: four consecutive slots are written at
  // allocation and read at release without sharing a port.
  row_id_t [RobBanks-1:0] probe_row;

  for (genvar k = 0; k < RobBanks; k++) begin : g_probe_row
    logic                   row_we;
    logic    [SlotRowW-1:0] row_waddr;
    row_id_t                row_wdata;

    always_comb begin
      row_we = 1'b0;
      row_waddr = '0;
      row_wdata = '0;
      for (int unsigned i = 0; i < Lanes; i++) begin
        logic [SlotNumW-1:0] slot;
        slot = tail_q[SlotNumW-1:0] + SlotNumW'(i);
        if (alloc_valid_i[i] && slot[BankW-1:0] == BankW'(k)) begin
          row_we = 1'b1;
          row_waddr = slot[SlotNumW-1:BankW];
          row_wdata = alloc_row_i[i];
        end
      end
    end

    qae_ram_1r1w #(
        .Width(32),
        .Depth(SlotRows)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (read_any),
        .raddr_i(bank_row_q[k]),
        .rdata_o(probe_row[k]),
        .we_i   (row_we),
        .waddr_i(row_waddr),
        .wdata_i(row_wdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Beat assembly one cycle after the decision
  // ---------------------------------------------------------------------------

  // The decision ends late in its cycle, so only its raw outcome is
  // registered, and the RAM and column of each output lane are worked out
  // after the register.
  logic                                  r1_valid_q;
  logic [              3:0]              r1_lane_q;
  logic [BankW+RobColW-1:0]              r1_head_q;
  logic [              3:0][        1:0] r1_src_q;
  logic [              3:0][RobColW-1:0] r1_pos_q;
  logic [              3:0]              r1_old_synth_q;
  logic [              3:0]              r1_stream_q;
  logic [              3:0][        1:0] r1_sbank_q;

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
    r1_head_q <= head_q[BankW+RobColW-1:0];
    r1_old_synth_q <= old_synth;
    for (int unsigned o = 0; o < 4; o++) begin
      r1_src_q[o] <= rel_src[o];
      r1_pos_q[o] <= RobColW'(rel_pos[o]);
      r1_stream_q[o] <= rel_stream[o];
      r1_sbank_q[o] <= rel_spos[o][1:0];
    end
  end

  // Every output lane may take any result RAM, because the four results of a
  // beat can come from four slots at any columns
  always_comb begin
    beat_o = '0;
    beat_o.valid = r1_lane_q;
    for (int unsigned o = 0; o < 4; o++) begin
      logic       [BankW+RobColW-1:0] slot;
      logic       [        BankW-1:0] bank;
      logic       [      RobColW-1:0] col;
      build_res_t                     res;
      slot = r1_head_q + (BankW + RobColW)'(r1_src_q[o]);
      bank = slot[BankW-1:0];
      col = r1_pos_q[o] + slot[BankW+RobColW-1:BankW];
      res = r1_stream_q[o] ? build_res_t'(stream_rdata[r1_sbank_q[o]])
                           : build_res_t'(rdata[{bank, col}]);
      beat_o.res[o].probe_row = probe_row[bank];
      if (r1_old_synth_q[r1_src_q[o]]) begin
        beat_o.res[o].build_row = NullRowId;
        beat_o.res[o].payload   = '0;
      end else begin
        beat_o.res[o].build_row = res.row;
        beat_o.res[o].payload   = res.payload;
      end
    end
  end

  assign beat_valid_o = r1_valid_q;
  assign empty_o = (occupied == '0) && !r1_valid_q && (side_we_q == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT(AllocPacked, ((alloc_valid_i + 1'b1) & alloc_valid_i) == '0)
  `QAE_ASSERT(AllocFits, 32'($countones(alloc_valid_i)) <= 32'(free_o))
  `QAE_ASSERT(BeatPacked, beat_valid_o |-> (((beat_o.valid + 1'b1) & beat_o.valid) == '0))
  `QAE_ASSERT(AtMostFour, $countones(rel_take_valid) <= 4)
  `QAE_ASSERT(RetireInOrder, 32'(rel_retire) <= 32'(occupied))
  `QAE_ASSERT(HeadNeverPassesTail, occupied <= (SlotNumW + 1)'(Slots))
  for (genvar b = 0; b < RobBanks; b++) begin : g_bank_checks
    `QAE_ASSERT(
        BankRowFollowsHead,
        bank_row_q[b] == SlotRowW'((head_q[SlotNumW-1:0] + SlotNumW'(RobBanks - 1 - b)) >> BankW))
  end
  `QAE_ASSERT_ONEHOT0(OneStreamLane, gnt_stream)
  `QAE_ASSERT(StreamGrantFirst, (gnt_stream & ~first_stream) == '0)
  for (genvar l = 0; l < WalkLanes; l++) begin : g_group_checks
    logic [SlotNumW-1:0] slot;
    assign slot = SlotNumW'(group_i[l].slot);

    `QAE_ASSERT(GroupInOwnBank, group_valid_i[l] |-> (slot[BankW-1:0] == BankW'(l % RobBanks)))

    // Groups of a slot land in ring order and never overfill its columns
    `QAE_ASSERT(GroupToLiveSlot,
                gnt[l] |-> ({1'b0, SlotNumW'(slot - head_q[SlotNumW-1:0])} < occupied))
    `QAE_ASSERT(GroupInOrder,
                (gnt[l] && !group_i[l].stream) |-> (group_i[l].pos == written_q[slot]))
    `QAE_ASSERT(StreamOnlyForHead, (gnt[l] && group_i[l].stream) |-> (slot == head_q[SlotNumW-1:0]))
    `QAE_ASSERT(StreamWithinDepth,
                (gnt[l] && group_i[l].stream) |->
                ((StreamW + 1)'(stream_count) + (StreamW + 1)'(group_i[l].count)
                 <= (StreamW + 1)'(StreamDepth)))
    `QAE_ASSERT(GroupWithinShare,
                (gnt[l] && !group_i[l].stream) |->
                ((group_i[l].pos + RobPosW'(group_i[l].count)
                  - ((slot == head_q[SlotNumW-1:0]) ? head_rel_q : '0))
                 <= RobPosW'(RobCols)))
    `QAE_ASSERT(NoGroupAfterDone, gnt[l] |-> !done_q[slot])
    // A slot's walk runs in one lane, so two groups never meet on one slot
    for (genvar m = l + 1; m < WalkLanes; m++) begin : g_pair
      `QAE_ASSERT(OneGroupPerSlot, !(gnt[l] && gnt[m] && SlotNumW'(group_i[m].slot) == slot))
    end
  end
  `QAE_COVER(FourResults, release_any && rel_take_valid == 4'b1111)
  `QAE_COVER(FourRetired, rel_retire == 3'd4)
  `QAE_COVER(StreamingHead, release_any && !done_q[head_q[SlotNumW-1:0]])
  `QAE_COVER(StreamRelease, release_any && rel_stream == 4'b1111)
  `QAE_ASSERT(StreamBound, stream_count <= (StreamW + 1)'(StreamDepth))

endmodule
