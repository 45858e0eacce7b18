`include "qae_assert.svh"

// Probe match bitmap of a chunked grace join. It sits on the result stream of
// qae_hash. In a bitmap pass every probe row gives exactly one result, in probe
// order, so the n-th result of the pass is probe row n of the partition. Only
// the rows of the current segment (BitmapRows rows from segment_row_i) are
// kept. Their bit records a match in any chunk of the round so far, and only
// the first match (semi) or, after the last chunk, a row that never matched is
// let through. In any other pass the results go through unchanged.
module qae_grace_chunk
  import qae_pkg::*;
#(
    parameter int unsigned BitmapRows = ChunkBitmapRows
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      flush_i,
    input  logic      bitmap_i,
    input  logic      first_i,
    input  logic      last_i,
    input  logic      emit_match_i,
    input  logic      emit_unmatched_i,
    input  row_id_t   segment_row_i,
    input  row_id_t   probe_rows_i,
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  res_beat_t in_i,
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output res_beat_t out_o
);

  localparam int unsigned BankRows = BitmapRows / Lanes;
  localparam int unsigned BankAddrW = $clog2(BankRows);
  localparam int unsigned PosW = $clog2(BitmapRows);
  localparam int unsigned FifoDepth = 4;

  if (BitmapRows < 8 || 2 ** PosW != BitmapRows) begin : g_bad_rows
    $error("qae_grace_chunk needs a power of two of at least eight bitmap rows");
  end

  typedef struct packed {
    logic bitmap;
    logic first;
    logic last;
    logic emit_match;
    logic emit_unmatched;
  } mode_t;

  // Intake. A beat is taken only when the FIFO has room for it and for the
  // beat in the stage, because the bitmap read data lasts a single cycle.
  logic      [      2:0] fifo_count;
  logic                  stage_valid_q;
  res_beat_t             stage_beat_q;
  mode_t                 stage_mode_q;
  logic      [ PosW-1:0] stage_pos_q;
  logic      [Lanes-1:0] stage_window_q;
  row_id_t               pos_q;
  logic                  take;
  mode_t                 mode;

  assign mode = '{
          bitmap: bitmap_i,
          first: first_i,
          last: last_i,
          emit_match: emit_match_i,
          emit_unmatched: emit_unmatched_i
      };
  assign in_ready_o = 32'(fifo_count) + 32'(stage_valid_q) < FifoDepth;
  assign take = in_valid_i && in_ready_o;

  // Lanes are packed from lane 0, so lane l holds position pos + l and a beat
  // touches each bank at most once. The segment starts on a multiple of
  // BitmapRows, so a lane is in it when the upper position bits agree.
  logic [Lanes-1:0]                read_en;
  logic [Lanes-1:0][BankAddrW-1:0] read_addr;
  logic [Lanes-1:0]                read_bit;
  logic [Lanes-1:0]                in_window;

  logic [Lanes-1:0][          1:0] bank_lane;
  logic [Lanes-1:0][     PosW-1:0] bank_pos;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      in_window[l] = ((pos_q + row_id_t'(l)) >> PosW) == (segment_row_i >> PosW);
    end
    for (int b = 0; b < Lanes; b++) begin
      bank_lane[b] = 2'(b) - pos_q[1:0];
      bank_pos[b]  = pos_q[PosW-1:0] + PosW'(bank_lane[b]);
      read_en[b]   = take && bitmap_i && in_i.valid[bank_lane[b]] && in_window[bank_lane[b]];
      read_addr[b] = bank_pos[b][PosW-1:2];
    end
  end

  logic [2:0] in_count;

  always_comb begin
    in_count = '0;
    for (int l = 0; l < Lanes; l++) in_count = in_count + 3'(in_i.valid[l]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_beat_q   <= '0;
      stage_mode_q   <= '0;
      stage_pos_q    <= '0;
      stage_window_q <= '0;
      pos_q          <= '0;
    end else if (flush_i) begin
      stage_valid_q <= 1'b0;
      pos_q         <= '0;
    end else begin
      stage_valid_q <= take;
      if (take) begin
        stage_beat_q   <= in_i;
        stage_mode_q   <= mode;
        stage_pos_q    <= pos_q[PosW-1:0];
        stage_window_q <= in_window;
        pos_q          <= in_i.eos ? '0 : pos_q + row_id_t'(in_count);
      end
    end
  end

  // Decision and bitmap update, one cycle after the read
  logic      [Lanes-1:0][     PosW-1:0] lane_pos;
  logic      [Lanes-1:0]                lane_old;
  logic      [Lanes-1:0]                lane_matched;
  logic      [Lanes-1:0]                write_en;
  logic      [Lanes-1:0][BankAddrW-1:0] write_addr;
  logic      [Lanes-1:0]                write_bit;
  logic      [Lanes-1:0]                pick;
  res_beat_t                            packed_beat;
  logic      [      1:0]                slot         [Lanes];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_pos[l] = stage_pos_q + PosW'(l);
      lane_old[l] = !stage_mode_q.first && read_bit[lane_pos[l][1:0]];
      lane_matched[l] = stage_beat_q.res[l].build_row != NullRowId;
    end
  end

  always_comb begin
    write_en   = '0;
    write_addr = '0;
    write_bit  = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (stage_mode_q.bitmap) begin
        pick[l] = stage_beat_q.valid[l] && stage_window_q[l] && !lane_old[l] && (lane_matched[l] ?
            stage_mode_q.emit_match : (stage_mode_q.last && stage_mode_q.emit_unmatched));
        write_en[lane_pos[l][1:0]] = stage_valid_q && stage_beat_q.valid[l] && stage_window_q[l];
        write_addr[lane_pos[l][1:0]] = lane_pos[l][PosW-1:2];
        write_bit[lane_pos[l][1:0]] = lane_old[l] || lane_matched[l];
      end else begin
        pick[l] = stage_beat_q.valid[l];
      end
    end
  end

  always_comb begin
    packed_beat = '0;
    packed_beat.eos = stage_beat_q.eos;
    slot[0] = 2'd0;
    for (int l = 1; l < Lanes; l++) slot[l] = slot[l-1] + 2'(pick[l-1]);
    for (int l = 0; l < Lanes; l++) begin
      if (pick[l]) begin
        packed_beat.res[slot[l]]   = stage_beat_q.res[l];
        packed_beat.valid[slot[l]] = 1'b1;
      end
    end
  end

  // The bit is written a cycle after the decision. The RAM wrapper copies the
  // write data to every bit of a folded macro row, so it must start at a flop.
  // A row is read once per pass, so the late write never meets its own read.
  logic [Lanes-1:0]                write_en_q;
  logic [Lanes-1:0][BankAddrW-1:0] write_addr_q;
  logic [Lanes-1:0]                write_bit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_en_q   <= '0;
      write_addr_q <= '0;
      write_bit_q  <= '0;
    end else begin
      write_en_q   <= flush_i ? '0 : write_en;
      write_addr_q <= write_addr;
      write_bit_q  <= write_bit;
    end
  end

  for (genvar b = 0; b < Lanes; b++) begin : g_bank
    qae_ram_1r1w #(
        .Width(1),
        .Depth(BankRows)
    ) u_bits (
        .clk_i  (clk_i),
        .re_i   (read_en[b]),
        .raddr_i(read_addr[b]),
        .rdata_o(read_bit[b]),
        .we_i   (write_en_q[b]),
        .waddr_i(write_addr_q[b]),
        .wdata_i(write_bit_q[b])
    );
  end

  // A beat left with no result and no eos is dropped
  logic push;
  logic push_ready;

  assign push = stage_valid_q && (pick != '0 || stage_beat_q.eos);

  qae_fifo #(
      .T    (res_beat_t),
      .Depth(FifoDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (packed_beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (fifo_count)
  );

  `QAE_ASSERT(ChunkFifoRoom, push |-> push_ready)
  `QAE_ASSERT(ChunkLanesPacked,
              (in_valid_i && bitmap_i) |-> ((in_i.valid & (in_i.valid + 4'd1)) == '0))
  `QAE_ASSERT(ChunkSegmentAligned, bitmap_i |-> (segment_row_i[PosW-1:0] == '0))
  // Every probe row of the partition gives one result in a bitmap pass, so the
  // segments cover exactly the partition
  `QAE_ASSERT(ChunkRowsWithinPartition,
              (take && bitmap_i) |-> (33'(pos_q) + 33'(in_count) <= 33'(probe_rows_i)))
  `QAE_ASSERT(ChunkRowsCounted,
              (take && bitmap_i && in_i.eos) |-> (pos_q + row_id_t'(in_count) == probe_rows_i))
  `QAE_ASSERT(ChunkPositionNoWrap,
              (take && bitmap_i) |-> (33'(pos_q) + 33'(in_count) <= 33'(NullRowId)))
  `QAE_COVER(ChunkBeatOnEdge,
             take && bitmap_i && in_window != '0 && (in_window & in_i.valid) != in_i.valid)
  // A flush drops the stream in mid-handshake
  `QAE_ASSERT_HANDSHAKE(ChunkIn, in_valid_i, in_ready_o, in_i, clk_i, (rst_ni && !flush_i))

endmodule
