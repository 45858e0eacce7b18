`include "qae_assert.svh"

// Staging groups of the scatter. Records wait in a 16-entry window, and
// each cycle the oldest ones that fit are given the next slots of their
// partition's group. Slot k of every group lives in bank k, so the four records
// of one partition never collide, and two partitions collide only on equal
// slots, which ends the cycle's take. A group that fills is read from all 16
// banks in the cycle of its last write, with that cycle's writes forwarded,
// and is queued for the encoder as four beats.
module qae_part_stage
  import qae_pkg::*;
  import qae_part_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       clear_i,
    input  logic                                       level_i,
    input  logic                                       scatter_i,
    input  logic                                       in_valid_i,
    output logic                                       in_ready_o,
    input  key_rec_t       [Lanes-1:0]                 in_rec_i,
    input  logic           [Lanes-1:0]                 in_lanes_i,
    input  logic                                       flush_start_i,
    output logic                                       flush_done_o,
    output logic                                       idle_o,
    output logic                                       drained_o,
    output logic           [Lanes-1:0]                 take_o,
    output logic           [Lanes-1:0][PartDigitW-1:0] take_part_o,
    output logic                                       enc_valid_o,
    input  logic                                       enc_ready_i,
    output spill_in_beat_t                             enc_o
);

  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned CreditW = $clog2(GroupSlots + 1);

  typedef logic [PartDigitW-1:0] part_t;

  // ---------------------------------------------------------------------------
  // Record window
  // ---------------------------------------------------------------------------

  stage_rec_t window_q[WindowDepth];
  logic [WindowPtrW-1:0] head_q;
  logic [WindowCountW-1:0] count_q;
  logic [Lanes-1:0] keep;
  logic [Lanes-1:0][2:0] keep_pos;
  logic [2:0] kept;
  logic push;
  logic [2:0] taken;

  assign in_ready_o = scatter_i && count_q <= WindowCountW'(WindowDepth - Lanes);
  assign push = in_valid_i && in_ready_o;

  // Null keys and Bloom misses are never partitioned
  always_comb begin
    kept = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      keep[l] = in_lanes_i[l] && !in_rec_i[l].key_null && !in_rec_i[l].bloom_miss;
      keep_pos[l] = kept;
      kept += 3'(keep[l]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + WindowPtrW'(taken);
      count_q <= count_q + WindowCountW'(push ? kept : 3'd0) - WindowCountW'(taken);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (keep[l]) begin
          window_q[head_q+WindowPtrW'(count_q)+WindowPtrW'(keep_pos[l])] <= '{
              rec: '{
                  key: in_rec_i[l].key,
                  row_id: in_rec_i[l].row_id,
                  payload: in_rec_i[l].payload
              },
              part: part_digit(in_rec_i[l].hash[31:20], level_i)
          };
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot assignment
  // ---------------------------------------------------------------------------

  logic [PartFanout-1:0][SlotW-1:0] fill_q;
  logic [CreditW-1:0] credit_q;
  logic walk_q;
  part_t walk_part_q;
  logic walk_issue;

  stage_rec_t [Lanes-1:0] head_rec;
  logic [Lanes-1:0] present;
  logic [Lanes-1:0][SlotW:0] slot;
  logic [Lanes-1:0] complete;
  logic [Lanes-1:0] take;
  logic [Lanes-1:0][Lanes-1:0] same;
  logic group_taken;
  part_t group_part;

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      head_rec[i] = window_q[head_q+WindowPtrW'(i)];
      present[i]  = WindowCountW'(i) < count_q;
    end
  end

  always_comb begin
    logic run;
    logic any_complete;
    run = !walk_q;
    any_complete = 1'b0;
    taken = '0;
    group_taken = 1'b0;
    group_part = head_rec[0].part;
    for (int unsigned i = 0; i < Lanes; i++) begin
      logic [1:0] offset;
      logic conflict;
      offset   = '0;
      conflict = 1'b0;
      for (int unsigned j = 0; j < Lanes; j++) begin
        same[i][j] = head_rec[i].part == head_rec[j].part;
      end
      for (int unsigned j = 0; j < i; j++) begin
        offset += 2'(same[i][j]);
      end
      slot[i] = {1'b0, fill_q[head_rec[i].part]} + (SlotW + 1)'(offset);
      for (int unsigned j = 0; j < i; j++) begin
        conflict |= !same[i][j] && slot[j][SlotW-1:0] == slot[i][SlotW-1:0];
      end
      complete[i] = slot[i] == (SlotW + 1)'(SpillGroup - 1);

      // A group read needs a credit, and one group is read per cycle
      run = run && present[i] && !conflict && !slot[i][SlotW] &&
          !(complete[i] && (any_complete || credit_q == '0));
      take[i] = run;
      if (run) begin
        taken += 3'd1;
        if (complete[i]) begin
          group_taken = 1'b1;
          group_part  = head_rec[i].part;
        end
      end
      any_complete |= complete[i];
    end
  end

  // Fill counters, and the walk that flushes partial groups
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      walk_q <= 1'b0;
      walk_part_q <= '0;
    end else if (clear_i) begin
      fill_q <= '0;
      walk_q <= 1'b0;
      walk_part_q <= '0;
    end else begin
      for (int unsigned p = 0; p < PartFanout; p++) begin
        logic [SlotW-1:0] added;
        added = '0;
        for (int unsigned i = 0; i < Lanes; i++) begin
          added += SlotW'(take[i] && head_rec[i].part == part_t'(p));
        end
        fill_q[p] <= fill_q[p] + added;
      end
      if (flush_start_i) begin
        walk_q <= 1'b1;
        walk_part_q <= '0;
      end else if (walk_q && (fill_q[walk_part_q] == '0 || walk_issue)) begin
        walk_part_q <= walk_part_q + part_t'(1);
        if (walk_part_q == part_t'(PartFanout - 1)) begin
          walk_q <= 1'b0;
        end
        if (walk_issue) begin
          fill_q[walk_part_q] <= '0;
        end
      end
    end
  end

  assign walk_issue = walk_q && fill_q[walk_part_q] != '0 && credit_q != '0;
  assign flush_done_o = walk_q && walk_part_q == part_t'(PartFanout - 1) &&
      (fill_q[walk_part_q] == '0 || walk_issue);

  assign take_o = take;
  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      take_part_o[i] = head_rec[i].part;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank writes and group reads
  // ---------------------------------------------------------------------------

  logic [Lanes-1:0] write_take_q;
  logic [Lanes-1:0][SlotW-1:0] write_slot_q;
  part_t [Lanes-1:0] write_part_q;
  spill_rec_t [Lanes-1:0] write_rec_q;
  logic write_group_q;
  part_t write_group_part_q;
  logic [GroupCountW-1:0] write_group_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_take_q <= '0;
      write_group_q <= 1'b0;
      write_group_part_q <= '0;
      write_group_count_q <= '0;
    end else if (clear_i) begin
      write_take_q  <= '0;
      write_group_q <= 1'b0;
    end else begin
      write_take_q  <= take;
      write_group_q <= group_taken || walk_issue;
      if (walk_issue) begin
        write_group_part_q  <= walk_part_q;
        write_group_count_q <= GroupCountW'(fill_q[walk_part_q]);
      end else begin
        write_group_part_q  <= group_part;
        write_group_count_q <= GroupCountW'(SpillGroup);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      write_slot_q[i] <= slot[i][SlotW-1:0];
      write_part_q[i] <= head_rec[i].part;
      write_rec_q[i]  <= head_rec[i].rec;
    end
  end

  logic [SpillGroup-1:0] bank_we;
  logic [SpillGroup-1:0][1:0] bank_lane;
  part_t [SpillGroup-1:0] bank_waddr;
  spill_rec_t [SpillGroup-1:0] bank_wdata;
  spill_rec_t [SpillGroup-1:0] bank_rdata;
  logic [SpillGroup-1:0] forward;

  always_comb begin
    for (int unsigned k = 0; k < SpillGroup; k++) begin
      bank_we[k]   = 1'b0;
      bank_lane[k] = '0;
      for (int unsigned i = 0; i < Lanes; i++) begin
        if (write_take_q[i] && write_slot_q[i] == SlotW'(k)) begin
          bank_we[k]   = 1'b1;
          bank_lane[k] = 2'(i);
        end
      end
      bank_waddr[k] = write_part_q[bank_lane[k]];
      bank_wdata[k] = write_rec_q[bank_lane[k]];
      forward[k] = bank_we[k] && bank_waddr[k] == write_group_part_q;
    end
  end

  for (genvar k = 0; k < SpillGroup; k++) begin : g_bank
    qae_ram_1r1w #(
        .Width($bits(spill_rec_t)),
        .Depth(PartFanout)
    ) u_bank (
        .clk_i  (clk_i),
        .re_i   (write_group_q),
        .raddr_i(write_group_part_q),
        .rdata_o(bank_rdata[k]),
        .we_i   (bank_we[k]),
        .waddr_i(bank_waddr[k]),
        .wdata_i(bank_wdata[k])
    );
  end

  // The group's own writes of this cycle bypass the banks
  logic read_group_q;
  part_t read_part_q;
  logic [GroupCountW-1:0] read_count_q;
  logic [SpillGroup-1:0] read_forward_q;
  logic [SpillGroup-1:0][1:0] read_lane_q;
  spill_rec_t [Lanes-1:0] read_rec_q;
  spill_rec_t [SpillGroup-1:0] group_rec;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_group_q <= 1'b0;
    end else if (clear_i) begin
      read_group_q <= 1'b0;
    end else begin
      read_group_q <= write_group_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_part_q <= write_group_part_q;
    read_count_q <= write_group_count_q;
    read_forward_q <= forward & {SpillGroup{write_group_q}};
    read_lane_q <= bank_lane;
    read_rec_q <= write_rec_q;
  end

  always_comb begin
    for (int unsigned k = 0; k < SpillGroup; k++) begin
      group_rec[k] = read_forward_q[k] ? read_rec_q[read_lane_q[k]] : bank_rdata[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Group queue, one RAM per beat of four records
  // ---------------------------------------------------------------------------

  typedef logic [Lanes*$bits(spill_rec_t)-1:0] beat_bits_t;

  logic [GroupPtrW-1:0] queue_wptr_q;
  logic [GroupPtrW-1:0] queue_rptr_q;
  logic [CreditW-1:0] queue_count_q;
  part_t queue_part_q[GroupSlots];
  logic [GroupCountW-1:0] queue_count_of_q[GroupSlots];
  logic [BeatIdxW-1:0] beat_q;
  logic [GroupCountW-1:0] head_count;
  logic [BeatIdxW-1:0] head_last_beat;
  logic issue;
  logic issue_last;
  logic [OutCountW-1:0] out_count;
  logic out_ready;
  logic read_valid_q;
  logic [BeatIdxW-1:0] read_beat_q;
  logic read_beat_last_q;
  part_t read_beat_part_q;
  logic [GroupCountW-1:0] read_beat_count_q;
  beat_bits_t [SpillGroup/Lanes-1:0] queue_rdata;

  assign head_count = queue_count_of_q[queue_rptr_q];
  assign head_last_beat = BeatIdxW'((head_count - GroupCountW'(1)) >> 2);
  assign issue = queue_count_q != '0 && 32'(out_count) + 32'(read_valid_q) < OutDepth;
  assign issue_last = issue && beat_q == head_last_beat;

  for (genvar b = 0; b < SpillGroup / Lanes; b++) begin : g_queue
    qae_ram_1r1w #(
        .Width($bits(beat_bits_t)),
        .Depth(GroupSlots)
    ) u_queue (
        .clk_i  (clk_i),
        .re_i   (issue && beat_q == BeatIdxW'(b)),
        .raddr_i(queue_rptr_q),
        .rdata_o(queue_rdata[b]),
        .we_i   (read_group_q),
        .waddr_i(queue_wptr_q),
        .wdata_i(beat_bits_t'(group_rec[Lanes*b+:Lanes]))
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wptr_q <= '0;
      queue_rptr_q <= '0;
      queue_count_q <= '0;
      credit_q <= CreditW'(GroupSlots);
      beat_q <= '0;
      read_valid_q <= 1'b0;
    end else if (clear_i) begin
      queue_wptr_q <= '0;
      queue_rptr_q <= '0;
      queue_count_q <= '0;
      credit_q <= CreditW'(GroupSlots);
      beat_q <= '0;
      read_valid_q <= 1'b0;
    end else begin
      if (read_group_q) begin
        queue_wptr_q <= queue_wptr_q + GroupPtrW'(1);
      end
      queue_count_q <= queue_count_q + CreditW'(read_group_q) - CreditW'(issue_last);
      credit_q <= credit_q - CreditW'(group_taken || walk_issue) + CreditW'(issue_last);
      if (issue_last) begin
        beat_q <= '0;
        queue_rptr_q <= queue_rptr_q + GroupPtrW'(1);
      end else if (issue) begin
        beat_q <= beat_q + BeatIdxW'(1);
      end
      read_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_group_q) begin
      queue_part_q[queue_wptr_q] <= read_part_q;
      queue_count_of_q[queue_wptr_q] <= read_count_q;
    end
    read_beat_q <= beat_q;
    read_beat_last_q <= issue_last;
    read_beat_part_q <= queue_part_q[queue_rptr_q];
    read_beat_count_q <= head_count;
  end

  // Beat to the encoder
  spill_in_beat_t out_beat;

  always_comb begin
    out_beat.rec  = queue_rdata[read_beat_q];
    out_beat.part = read_beat_part_q;
    out_beat.last = read_beat_last_q;
    for (int unsigned l = 0; l < Lanes; l++) begin
      out_beat.valid[l] = GroupCountW'(Lanes * read_beat_q + l) < read_beat_count_q;
    end
  end

  qae_fifo #(
      .T    (spill_in_beat_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (read_valid_q),
      .in_ready_o (out_ready),
      .in_data_i  (out_beat),
      .out_valid_o(enc_valid_o),
      .out_ready_i(enc_ready_i),
      .out_data_o (enc_o),
      .count_o    (out_count)
  );

  assign idle_o = count_q == '0 && write_take_q == '0 && !write_group_q && !read_group_q;
  assign drained_o = idle_o && queue_count_q == '0 && !read_valid_q && out_count == '0 && !walk_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic [CountW-1:0] records_in_q;
  logic [CountW-1:0] records_out_q;
  logic enc_fire;
  logic [2:0] enc_records;

  assign enc_fire = enc_valid_o && enc_ready_i;

  always_comb begin
    enc_records = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      enc_records += 3'(enc_o.valid[l]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_in_q  <= '0;
      records_out_q <= '0;
    end else if (clear_i) begin
      records_in_q  <= '0;
      records_out_q <= '0;
    end else begin
      records_in_q  <= records_in_q + CountW'(taken);
      records_out_q <= records_out_q + (enc_fire ? CountW'(enc_records) : '0);
    end
  end

  `QAE_ASSERT_HANDSHAKE(EncBeat, enc_valid_o, enc_ready_i, enc_o, clk_i, (rst_ni && !clear_i))
  `QAE_ASSERT(WindowBound, count_q <= WindowCountW'(WindowDepth))
  `QAE_ASSERT(CreditBound, credit_q + queue_count_q <= CreditW'(GroupSlots))
  `QAE_ASSERT(QueueNotOverrun, read_group_q |-> queue_count_q < CreditW'(GroupSlots))
  `QAE_ASSERT(OutNotOverrun, read_valid_q |-> out_ready)
  `QAE_ASSERT(TakeIsPrefix, (take & ~(take << 1) & ~Lanes'(1)) == '0)
  `QAE_ASSERT(NoGroupBeatEmpty, enc_valid_o |-> enc_o.valid[0])
  `QAE_ASSERT(RecordsConserved, (drained_o && fill_q == '0) |-> records_in_q == records_out_q)
  `QAE_ASSERT(RecordsNotInvented, records_out_q <= records_in_q)
  `QAE_ASSERT(WalkOnlyIdle, walk_q |-> take == '0)
  for (genvar k = 0; k < SpillGroup; k++) begin : g_bank_check
    logic [Lanes-1:0] writers;
    always_comb begin
      for (int unsigned i = 0; i < Lanes; i++) begin
        writers[i] = write_take_q[i] && write_slot_q[i] == SlotW'(k);
      end
    end
    `QAE_ASSERT_ONEHOT0(OneWriterPerBank, writers)
  end
  `QAE_COVER(FourInOnePartition, take == '1 && same[0] == '1)
  `QAE_COVER(BankConflictCut, present[1] && take[0] && !take[1] && !same[1][0])
  `QAE_COVER(GroupWithForwarding, read_group_q && read_forward_q != '0)

endmodule
