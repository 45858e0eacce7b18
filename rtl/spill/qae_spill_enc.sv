// Spill encoder: groups of up to 16 records of one partition in, dense coded
// words out, four records per cycle. Each beat goes both into the beat queue
// and into the four field cost pipelines. When a group's options are known,
// its header joins the header FIFO, and the code stage takes the group's
// beats back out of the beat queue, codes them and hands the words to the
// packer. The beat queue holds every beat whose group is still being costed.
`include "qae_assert.svh"

module qae_spill_enc
  import qae_pkg::*;
  import qae_spill_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            flush_i,
    // Staging groups
    input  logic            in_valid_i,
    output logic            in_ready_o,
    input  spill_in_beat_t  in_i,
    // Coded words
    output logic            out_valid_o,
    input  logic            out_ready_i,
    output spill_out_beat_t out_o,
    output logic            idle_o
);

  localparam int unsigned BeatDepth = 16;
  localparam int unsigned BeatCountW = $clog2(BeatDepth + 1);
  localparam int unsigned CostingW = $clog2(BeatDepth + 2);

  logic [CostingW-1:0] costing_q;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------

  logic in_fire;
  logic first_q;
  logic s0_valid_q;
  enc_stored_beat_t s0_q;
  logic [BeatCountW-1:0] beat_count;

  assign in_ready_o = (beat_count + BeatCountW'(s0_valid_q)) < BeatCountW'(BeatDepth);
  assign in_fire = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      first_q    <= 1'b1;
    end else if (flush_i) begin
      s0_valid_q <= 1'b0;
      first_q    <= 1'b1;
    end else begin
      s0_valid_q <= in_fire;
      if (in_fire) first_q <= in_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      s0_q.rec   <= in_i.rec;
      s0_q.valid <= in_i.valid;
      s0_q.part  <= in_i.part;
      s0_q.first <= first_q;
      s0_q.last  <= in_i.last;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat queue and cost pipelines
  // ---------------------------------------------------------------------------

  logic beat_valid;
  logic beat_ready;
  enc_stored_beat_t beat_stored;
  enc_beat_t beat_head;

  qae_spill_beat_queue #(
      .Depth(BeatDepth)
  ) u_beat_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .push_i     (s0_valid_q),
      .push_beat_i(s0_q),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_ready),
      .out_beat_o (beat_stored),
      .count_o    (beat_count)
  );

  assign beat_head = expand_beat(beat_stored);

  logic [SpillFields-1:0] blk_valid;
  spill_blk_t [SpillFields-1:0] blk;
  logic [SpillFields-1:0][GroupCountW-1:0] blk_count;

  for (genvar f = 0; f < SpillFields; f++) begin : g_cost
    qae_spill_cost #(
        .Width(FieldWidths[f])
    ) u_cost (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush_i),
        .valid_i     (s0_valid_q),
        .first_i     (s0_q.first),
        .last_i      (s0_q.last),
        .lane_valid_i(s0_q.valid),
        .value_i     (split_field(s0_q.rec, f)),
        .blk_valid_o (blk_valid[f]),
        .blk_o       (blk[f]),
        .count_o     (blk_count[f])
    );
  end

  // ---------------------------------------------------------------------------
  // Group headers
  // ---------------------------------------------------------------------------

  spill_hdr_t hdr;
  logic hdr_push_ready;
  logic hdr_valid;
  logic hdr_ready;
  spill_hdr_t hdr_head;

  always_comb begin
    hdr = '0;
    hdr.count_m1 = 4'(blk_count[0] - GroupCountW'(1));
    hdr.blk = blk;
  end

  qae_fifo #(
      .T    (spill_hdr_t),
      .Depth(BeatDepth)
  ) u_hdr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (blk_valid[0]),
      .in_ready_o (hdr_push_ready),
      .in_data_i  (hdr),
      .out_valid_o(hdr_valid),
      .out_ready_i(hdr_ready),
      .out_data_o (hdr_head),
      // Never full: every header in it has a beat still in the beat queue
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Code stage and packer
  // ---------------------------------------------------------------------------

  logic stall;
  logic info_valid;
  grp_info_t info;
  logic [SpillFields-1:0][FieldPushW-1:0] push_count;
  logic [SpillFields-1:0][FieldPushWords-1:0][63:0] push_word;
  logic code_busy;
  logic pack_idle;
  logic upstream_idle;

  assign upstream_idle = !s0_valid_q && first_q && costing_q == '0 && beat_count == '0 &&
                         !hdr_valid && !code_busy && !info_valid;

  qae_spill_code u_code (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .stall_i     (stall),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat_head),
      .hdr_valid_i (hdr_valid),
      .hdr_ready_o (hdr_ready),
      .hdr_i       (hdr_head),
      .info_valid_o(info_valid),
      .info_o      (info),
      .push_count_o(push_count),
      .push_word_o (push_word),
      .busy_o      (code_busy)
  );

  qae_spill_pack u_pack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .info_valid_i   (info_valid),
      .info_i         (info),
      .push_count_i   (push_count),
      .push_word_i    (push_word),
      .stall_o        (stall),
      .upstream_idle_i(upstream_idle),
      .out_valid_o    (out_valid_o),
      .out_ready_i    (out_ready_i),
      .out_o          (out_o),
      .idle_o         (pack_idle)
  );

  // ---------------------------------------------------------------------------
  // Groups still being costed
  // ---------------------------------------------------------------------------


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      costing_q <= '0;
    end else if (flush_i) begin
      costing_q <= '0;
    end else begin
      costing_q <= costing_q + CostingW'(s0_valid_q && s0_q.last) - CostingW'(blk_valid[0]);
    end
  end

  assign idle_o = upstream_idle && pack_idle;

  // Assertions
`ifndef SYNTHESIS
  logic [63:0] records_in_q;
  logic [63:0] records_coded_q;
  logic [2:0] group_beats_q;
  logic [PartDigitW-1:0] group_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_in_q    <= '0;
      records_coded_q <= '0;
      group_beats_q   <= '0;
      group_part_q    <= '0;
    end else if (flush_i) begin
      records_in_q    <= '0;
      records_coded_q <= '0;
      group_beats_q   <= '0;
    end else begin
      if (in_fire) begin
        records_in_q  <= records_in_q + 64'($countones(in_i.valid));
        group_beats_q <= in_i.last ? '0 : group_beats_q + 3'd1;
        group_part_q  <= in_i.part;
      end
      if (blk_valid[0]) records_coded_q <= records_coded_q + 64'(blk_count[0]);
    end
  end

  `QAE_ASSERT(RecordsKept, idle_o |-> records_in_q == records_coded_q)
  `QAE_ASSERT(GroupOfFour, in_fire |-> (group_beats_q < 3'd3 || in_i.last))
  `QAE_ASSERT(GroupOnePartition, (in_fire && !first_q) |-> in_i.part == group_part_q)
`endif

  `QAE_ASSERT_KNOWN(InValidKnown, in_valid_i)
  `QAE_ASSERT_HANDSHAKE(InBeat, in_valid_i, in_ready_o, in_i, clk_i, (rst_ni && !flush_i))
  `QAE_ASSERT(LanesPacked,
              in_valid_i |-> (in_i.valid != '0 && ((in_i.valid + 1'b1) & in_i.valid) == '0))
  `QAE_ASSERT(OnlyLastPartial, (in_valid_i && !in_i.last) |-> in_i.valid == '1)
  `QAE_ASSERT(BeatNeverLost, s0_valid_q |-> beat_count < BeatCountW'(BeatDepth))
  `QAE_ASSERT(HeaderNeverLost, blk_valid[0] |-> hdr_push_ready)
  `QAE_ASSERT(FieldsTogether, blk_valid == '0 || blk_valid == '1)
  `QAE_ASSERT(
      FieldsCountAlike,
      blk_valid[0] |-> (blk_count[1] == blk_count[0] && blk_count[2] == blk_count[0] && blk_count[3] == blk_count[0]))

endmodule
