`include "qae_assert.svh"
`include "qae_fv.svh"

// Proof harness of the staging groups. The harness plays the key stream and
// the encoder, and follows one record, picked by track_i when its beat is
// taken, from the window to the encoder. Only that record carries a mark bit
// in its payload, so the beats that carry the mark show where it went.
module qae_fv_part_stage
  import qae_pkg::*;
  import qae_part_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        level_i,
    input  logic                        scatter_i,
    input  logic                        in_valid_i,
    input  key_rec_t [Lanes-1:0]        in_rec_i,
    input  logic     [Lanes-1:0]        in_lanes_i,
    input  logic                        track_i,
    input  logic     [$clog2(Lanes)-1:0] track_lane_i,
    input  logic                        flush_start_i,
    input  logic                        enc_ready_i,
    output logic                        in_ready_o,
    output logic                        enc_valid_o,
    output spill_in_beat_t              enc_o
);

  typedef logic [PartDigitW-1:0] part_t;

  // ---------------------------------------------------------------------------
  // Marked input
  // ---------------------------------------------------------------------------

  // Partition of the tracked record, picked by the solver and held
  part_t                  t_part_q;
  logic                   armed_q;
  logic                   push;
  logic                   arm;
  logic     [Lanes-1:0]   kept;
  part_t    [Lanes-1:0]   in_part;
  key_rec_t [Lanes-1:0]   in_rec;

  always_ff @(posedge clk_i) t_part_q <= t_part_q;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      kept[l] = in_lanes_i[l] && !in_rec_i[l].key_null && !in_rec_i[l].bloom_miss;
      in_part[l] = part_digit(in_rec_i[l].hash[31:20], level_i);
    end
  end

  assign push = in_valid_i && in_ready_o;
  assign arm = push && track_i && !armed_q && kept[track_lane_i]
      && (in_part[track_lane_i] == t_part_q);

  always_comb begin
    in_rec = in_rec_i;
    for (int unsigned l = 0; l < Lanes; l++) begin
      in_rec[l].payload[0] = arm && ($clog2(Lanes)'(l) == track_lane_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------

  logic flush_done;
  logic idle;
  logic drained;

  qae_part_stage u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (1'b0),
      .level_i      (level_i),
      .scatter_i    (scatter_i),
      .in_valid_i   (in_valid_i),
      .in_ready_o   (in_ready_o),
      .in_rec_i     (in_rec),
      .in_lanes_i   (in_lanes_i),
      .flush_start_i(flush_start_i),
      .flush_done_o (flush_done),
      .idle_o       (idle),
      .drained_o    (drained),
      .take_o       (),
      .take_part_o  (),
      .enc_valid_o  (enc_valid_o),
      .enc_ready_i  (enc_ready_i),
      .enc_o        (enc_o)
  );

  // ---------------------------------------------------------------------------
  // Tracked record
  // ---------------------------------------------------------------------------

  logic             enc_fire;
  logic [Lanes-1:0] enc_mark;
  logic [      1:0] t_out_q;
  logic             flushing_q;
  logic             walked_q;
  logic             flushed;

  assign enc_fire = enc_valid_o && enc_ready_i;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      enc_mark[l] = enc_o.valid[l] && enc_o.rec[l].payload[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q    <= 1'b0;
      t_out_q    <= '0;
      flushing_q <= 1'b0;
      walked_q   <= 1'b0;
    end else begin
      if (arm) armed_q <= 1'b1;
      if (enc_fire && (enc_o.part == t_part_q) && (enc_mark != '0) && (t_out_q != 2'd3)) begin
        t_out_q <= t_out_q + 2'($countones(enc_mark));
      end
      if (flush_start_i) flushing_q <= 1'b1;
      if (u_dut.walk_q) walked_q <= 1'b1;
    end
  end

  // The flush walk has run and ended
  assign flushed = walked_q && !u_dut.walk_q;

  // ---------------------------------------------------------------------------
  // Stimulus rules
  // ---------------------------------------------------------------------------

  // Flush starts once the window has emptied into the banks, and no record
  // follows it, as the partition sequencer orders them
  `QAE_FV_ASSUME(FlushIdle, flush_start_i, !flushing_q && idle && !in_valid_i)
  `QAE_FV_ASSUME(NoInputAfterFlush, flushing_q, !in_valid_i)
`ifdef QAE_FV_PARTS
  for (genvar l = 0; l < Lanes; l++) begin : g_few
    `QAE_FV_ASSUME(FewParts, in_valid_i && kept[l], in_part[l] < part_t'(`QAE_FV_PARTS))
  end
  `QAE_FV_ASSUME(FewPartsTracked, 1'b1, t_part_q < part_t'(`QAE_FV_PARTS))
`endif

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // The tracked record reaches the encoder once, in a group of its own
  // partition, and no other partition's staging row is written with it
  `QAE_FV_ASSERT(StageOnce, enc_fire && (enc_o.part == t_part_q) && (enc_mark != '0),
                 armed_q && (t_out_q == '0) && ($countones(enc_mark) == 1))
  for (genvar k = 0; k < SpillGroup; k++) begin : g_own_row
    `QAE_FV_ASSERT(StageOwnRow, u_dut.bank_we[k] && u_dut.bank_wdata[k].payload[0],
                   u_dut.bank_waddr[k] == t_part_q)
  end

  // Marked records in the window and in the write stage carry the tracked
  // partition, which makes the row property inductive
  for (genvar i = 0; i < WindowDepth; i++) begin : g_window
    `QAE_FV_ASSERT(StageInvWindow,
                   ({1'b0, WindowPtrW'(WindowPtrW'(i) - u_dut.head_q)} < u_dut.count_q)
                   && u_dut.window_q[i].rec.payload[0],
                   u_dut.window_q[i].part == t_part_q)
  end
  for (genvar l = 0; l < Lanes; l++) begin : g_write
    `QAE_FV_ASSERT(StageInvWrite, u_dut.write_take_q[l] && u_dut.write_rec_q[l].payload[0],
                   u_dut.write_part_q[l] == t_part_q)
  end
  `QAE_FV_ASSERT(StageInvCount, 1'b1, u_dut.count_q <= WindowCountW'(WindowDepth))

  // Flush leaves no partial group in the banks
  `QAE_FV_ASSERT(FlushEmpties, flushed, u_dut.fill_q == '0)

  // The walk has emptied every partition below its own, and nothing enters
  // the window once the flush has started
  `QAE_FV_ASSERT(InvFlushState, 1'b1,
                 flushing_q == (u_dut.walk_q || walked_q))
  `QAE_FV_ASSERT(InvFlushWindow, flushing_q, (u_dut.count_q == '0) && (u_dut.write_take_q == '0))
  for (genvar p = 0; p < PartFanout - 1; p++) begin : g_walked
    `QAE_FV_ASSERT(InvFlushWalked, u_dut.walk_q && (part_t'(p) < u_dut.walk_part_q),
                   u_dut.fill_q[p] == '0)
  end

  // Reachable: the tracked record in a group of 16, which is the only kind
  // that leaves before the flush, and in a group that the flush walk sent
  `QAE_FV_COVER(CoverFullGroup, enc_fire && (enc_o.part == t_part_q) && (enc_mark != '0)
                && !flushing_q)
  `QAE_FV_COVER(CoverFlushGroup, enc_fire && (enc_o.part == t_part_q) && (enc_mark != '0)
                && flushing_q && (enc_o.valid != '1))

`ifdef FORMAL
  // The one-row model of each staging bank keeps the tracked partition
  for (genvar k = 0; k < SpillGroup; k++) begin : g_track_row
    `QAE_FV_ASSUME(TrackRow, 1'b1, u_dut.g_bank[k].u_bank.g_one_row.track_q == t_part_q)
  end

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end
`endif

endmodule
