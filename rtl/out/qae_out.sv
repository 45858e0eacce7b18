`include "qae_assert.svh"

// Result writer of joins and sorts. Each beat of up to four join results or
// two sort records is packed into 32-bit words at fixed lane offsets, rotated
// to the write position and merged into the open 64-byte line. Full lines go
// to a line queue, and every group of four lines from the base leaves as one
// burst once its last line is in. An eos writes the open line with word
// strobes and closes the burst early.
module qae_out
  import qae_pkg::*;
  import qae_out_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              start_i,
    input  out_cfg_t          cfg_i,
    input  logic              res_valid_i,
    output logic              res_ready_o,
    input  res_beat_t         res_i,
    input  logic              sort_valid_i,
    output logic              sort_ready_o,
    input  sort_beat_t        sort_i,
    output logic              wr_req_valid_o,
    input  logic              wr_req_ready_i,
    output wr_req_t           wr_req_o,
    output logic              wr_data_valid_o,
    input  logic              wr_data_ready_i,
    output wr_data_t          wr_data_o,
    output logic              done_o,
    output logic              err_o,
    output logic       [63:0] rows_o
);

  typedef logic [LineWords-1:0][WordW-1:0] words_t;

  // log2 of the words in a record
  function automatic logic [1:0] record_shift(logic sort, sort_fmt_e sort_fmt, out_fmt_e fmt);
    if (sort) begin
      unique case (sort_fmt)
        SortFmtRowId:  return 2'd0;
        SortFmtRowPay: return 2'd2;
        default:       return 2'd3;
      endcase
    end
    unique case (fmt)
      FmtRowId:   return 2'd0;
      FmtPairPay: return 2'd2;
      default:    return 2'd1;
    endcase
  endfunction

  // Lane l of a beat always starts at word l times the record size
  function automatic words_t pack_records(out_fmt_e fmt, join_res_t [Lanes-1:0] res);
    words_t words;
    words = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      unique case (fmt)
        FmtRowId: begin
          words[l] = res[l].probe_row;
        end
        FmtPairPay: begin
          words[4*l]   = res[l].probe_row;
          words[4*l+1] = res[l].build_row;
          words[4*l+2] = res[l].payload[31:0];
          words[4*l+3] = res[l].payload[63:32];
        end
        default: begin
          words[2*l]   = res[l].probe_row;
          words[2*l+1] = res[l].build_row;
        end
      endcase
    end
    return words;
  endfunction

  // Sort records: whole, (row ID, reserved, payload) or row ID alone
  function automatic words_t pack_sort(sort_fmt_e fmt, sort_rec_t [SortLanes-1:0] rec);
    words_t words;
    words = '0;
    for (int unsigned l = 0; l < SortLanes; l++) begin
      unique case (fmt)
        SortFmtRowId: begin
          words[l] = rec[l].row_id;
        end
        SortFmtRowPay: begin
          words[4*l]   = rec[l].row_id;
          words[4*l+2] = rec[l].payload[31:0];
          words[4*l+3] = rec[l].payload[63:32];
        end
        default: begin
          words[8*l+:8] = rec[l];
        end
      endcase
    end
    return words;
  endfunction

  logic clear;
  logic alive_q;

  assign clear = flush_i || start_i;

  // ---------------------------------------------------------------------------
  // Intake and region limit
  // ---------------------------------------------------------------------------

  out_fmt_e fmt_q;
  logic sort_q;
  sort_fmt_e sort_fmt_q;
  logic [1:0] shift_q;
  logic [RoomW-1:0] room_q;
  logic err_q;
  logic eos_wait_q;
  logic credit_ok;
  logic take;
  logic in_valid;
  logic in_ready;
  logic [Lanes-1:0] in_lanes;
  logic in_eos;
  logic [Lanes-1:0] fits;
  logic [Lanes-1:0] keep;
  logic [2:0] kept;

  always_comb begin
    kept = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      fits[l] = room_q > RoomW'(l);
      kept += 3'(keep[l]);
    end
  end

  // One intake for both streams, the job's kind choosing
  assign in_valid = sort_q ? sort_valid_i : res_valid_i;
  assign in_lanes = sort_q ? Lanes'(sort_i.valid) : res_i.valid;
  assign in_eos = sort_q ? sort_i.eos : res_i.eos;
  assign in_ready = alive_q && (flush_i || (!start_i && !eos_wait_q && credit_ok));
  assign res_ready_o = in_ready && !sort_q;
  assign sort_ready_o = in_ready && sort_q;

  assign keep = in_lanes & fits;
  assign take = in_valid && in_ready && !flush_i;

  // Job configuration, and the number of records that still fit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fmt_q      <= FmtPair;
      sort_q     <= 1'b0;
      sort_fmt_q <= SortFmtRecord;
      shift_q    <= 2'd1;
      room_q     <= '0;
      err_q      <= 1'b0;
    end else if (start_i) begin
      fmt_q <= cfg_i.fmt;
      sort_q <= cfg_i.sort_job;
      sort_fmt_q <= cfg_i.sort_fmt;
      shift_q <= record_shift(cfg_i.sort_job, cfg_i.sort_fmt, cfg_i.fmt);
      room_q <= RoomW'(cfg_i.limit_bytes >> (2 + record_shift(
          cfg_i.sort_job, cfg_i.sort_fmt, cfg_i.fmt
      )));
      err_q <= 1'b0;
    end else if (take) begin
      room_q <= room_q - RoomW'(kept);
      if ((in_lanes & ~fits) != '0) begin
        err_q <= 1'b1;
      end
    end
  end

  // Packed beat
  logic beat_valid_q;
  logic beat_eos_q;
  logic [WordIdxW:0] beat_words_q;
  words_t beat_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (clear) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= take && (kept != '0 || in_eos);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      beat_eos_q   <= in_eos;
      beat_words_q <= (WordIdxW + 1)'(kept) << shift_q;
      beat_data_q  <= sort_q ? pack_sort(sort_fmt_q, sort_i.rec) : pack_records(fmt_q, res_i.res);
    end
  end

  // ---------------------------------------------------------------------------
  // Line assembly
  // ---------------------------------------------------------------------------

  logic [LineAddrW-1:0] line_q;
  logic [GroupW-1:0] group_q;
  logic [WordIdxW-1:0] pos_q;
  logic [LineWords-1:0] open_words_q;
  words_t open_data_q;
  logic eos_step_q;
  logic drain_q;

  logic [2*LineWords-1:0] span;
  logic [LineWords-1:0] here;
  logic [LineWords-1:0] spill;
  words_t rotated;
  words_t merged_data;
  logic [LineWords-1:0] merged_words;
  logic [WordIdxW:0] end_pos;
  logic line_full;

  // Words of the beat in this line and in the next one
  assign span = (2 * LineWords)'((LineWords + 1)'((1 << beat_words_q) - 1)) << pos_q;
  assign here = span[LineWords-1:0];
  assign spill = span[2*LineWords-1:LineWords];
  assign end_pos = (WordIdxW + 1)'(pos_q) + beat_words_q;
  assign line_full = beat_valid_q && end_pos[WordIdxW];

  always_comb begin
    for (int unsigned w = 0; w < LineWords; w++) begin
      rotated[w] = beat_data_q[WordIdxW'(w)-pos_q];
      merged_data[w] = here[w] ? rotated[w] : open_data_q[w];
    end
  end
  assign merged_words = open_words_q | here;

  // One line per cycle: a full line, or the open line at an eos
  logic  push;
  line_t push_line;
  logic  eos_push;

  assign eos_push = eos_step_q && open_words_q != '0;
  assign push = line_full || eos_push;
  assign push_line.words = line_full ? merged_words : open_words_q;
  assign push_line.data = line_full ? merged_data : open_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q       <= '0;
      group_q      <= '0;
      pos_q        <= '0;
      open_words_q <= '0;
      eos_step_q   <= 1'b0;
    end else if (clear) begin
      line_q       <= cfg_i.base[AxiAddrW-1:LineLsb];
      group_q      <= '0;
      pos_q        <= '0;
      open_words_q <= '0;
      eos_step_q   <= 1'b0;
    end else begin
      eos_step_q <= beat_valid_q && beat_eos_q;
      if (beat_valid_q) begin
        pos_q <= end_pos[WordIdxW-1:0];
        if (line_full) begin
          line_q       <= line_q + LineAddrW'(1);
          group_q      <= group_q + GroupW'(1);
          open_words_q <= spill;
        end else begin
          open_words_q <= merged_words;
        end
      end
      // Later records go on in the same line, under their own strobes
      if (eos_step_q) begin
        open_words_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q) begin
      open_data_q <= line_full ? rotated : merged_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Bursts
  // ---------------------------------------------------------------------------

  logic [2:0] burst_lines_q;
  logic [LineAddrW-1:0] burst_line_q;
  logic [2:0] burst_lines;
  logic [LineAddrW-1:0] burst_start;
  logic close;
  wr_req_t close_req;

  assign burst_lines = burst_lines_q + 3'(push);
  assign burst_start = (burst_lines_q == '0) ? line_q : burst_line_q;
  assign close = (line_full && group_q == '1) || (eos_step_q && burst_lines != '0) || (push && room_q == '0);
  assign close_req.addr = {burst_start, LineLsb'(0)};
  assign close_req.len = 2'(burst_lines - 3'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_lines_q <= '0;
      burst_line_q  <= '0;
    end else if (clear) begin
      burst_lines_q <= '0;
    end else if (close) begin
      burst_lines_q <= '0;
    end else if (push) begin
      burst_lines_q <= burst_lines;
      burst_line_q  <= burst_start;
    end
  end

  // Requests for qae_axi, and burst lengths for the data side
  logic req_in_ready;
  logic req_valid;
  wr_req_t req_head;
  logic [BurstCountW-1:0] req_count;
  logic len_in_ready;
  logic len_valid;
  logic [1:0] len_head;
  logic [BurstCountW-1:0] len_count;
  logic data_fire;
  logic data_last;

  qae_fifo #(
      .T    (wr_req_t),
      .Depth(BurstQueueDepth)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (close),
      .in_ready_o (req_in_ready),
      .in_data_i  (close_req),
      .out_valid_o(req_valid),
      .out_ready_i(wr_req_ready_i && !flush_i),
      .out_data_o (req_head),
      .count_o    (req_count)
  );

  qae_fifo #(
      .T    (logic [1:0]),
      .Depth(BurstQueueDepth)
  ) u_len_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (close),
      .in_ready_o (len_in_ready),
      .in_data_i  (close_req.len),
      .out_valid_o(len_valid),
      .out_ready_i(data_fire && data_last),
      .out_data_o (len_head),
      .count_o    (len_count)
  );

  assign wr_req_valid_o = req_valid && !flush_i;
  assign wr_req_o = req_head;

  // ---------------------------------------------------------------------------
  // Line queue and write data
  // ---------------------------------------------------------------------------

  logic [BufIdxW:0] line_count;
  logic lines_empty;
  logic line_valid;
  line_t line_head;
  logic [1:0] beat_idx_q;

  qae_out_lineq u_lineq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .push_i     (push),
      .push_line_i(push_line),
      .count_o    (line_count),
      .empty_o    (lines_empty),
      .out_valid_o(line_valid),
      .out_ready_i(data_fire),
      .out_line_o (line_head)
  );

  // A line leaves once the burst it belongs to has been closed
  assign wr_data_valid_o = line_valid && len_valid && !flush_i;
  assign data_last = beat_idx_q == len_head;
  assign data_fire = wr_data_valid_o && wr_data_ready_i;

  assign wr_data_o.data = line_head.data;
  assign wr_data_o.last = data_last;
  always_comb begin
    for (int unsigned w = 0; w < LineWords; w++) begin
      wr_data_o.strb[4*w+:4] = {4{line_head.words[w]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_idx_q <= '0;
    end else if (clear) begin
      beat_idx_q <= '0;
    end else if (data_fire) begin
      beat_idx_q <= data_last ? 2'd0 : beat_idx_q + 2'd1;
    end
  end

  // Whole input beats are only taken when every line and burst they can
  // produce has room
  assign credit_ok = line_count <= (BufIdxW + 1)'(BufLines - InFlight) &&
      req_count <= BurstCountW'(BurstQueueDepth - InFlight) &&
      len_count <= BurstCountW'(BurstQueueDepth - InFlight);

  // ---------------------------------------------------------------------------
  // Record count and done
  // ---------------------------------------------------------------------------

  logic handed_valid_q;
  logic [WordIdxW:0] handed_q;
  logic [63:0] rows_q;
  logic [WordIdxW:0] line_words;
  logic done_q;
  logic settled;

  always_comb begin
    line_words = '0;
    for (int unsigned w = 0; w < LineWords; w++) begin
      line_words += (WordIdxW + 1)'(line_head.words[w]);
    end
  end

  // Records never straddle a line, so each line carries whole records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_valid_q <= 1'b0;
      handed_q       <= '0;
      rows_q         <= '0;
    end else begin
      handed_valid_q <= data_fire;
      handed_q       <= line_words >> shift_q;
      if (start_i) begin
        rows_q <= '0;
      end else if (handed_valid_q) begin
        rows_q <= rows_q + 64'(handed_q);
      end
    end
  end

  assign settled = drain_q && !beat_valid_q && !eos_step_q && lines_empty && req_count == '0 &&
      len_count == '0 && !handed_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q    <= 1'b0;
      eos_wait_q <= 1'b0;
      drain_q    <= 1'b0;
      done_q     <= 1'b0;
    end else if (clear) begin
      alive_q    <= 1'b1;
      eos_wait_q <= 1'b0;
      drain_q    <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      done_q  <= settled;
      if (take && in_eos) begin
        eos_wait_q <= 1'b1;
      end else if (settled) begin
        eos_wait_q <= 1'b0;
      end
      if (eos_step_q) begin
        drain_q <= 1'b1;
      end else if (settled) begin
        drain_q <= 1'b0;
      end
    end
  end

  assign done_o = done_q;
  assign err_o  = err_q;
  assign rows_o = rows_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic [LineAddrW-1:0] base_line_q;
  logic [LineAddrW-1:0] end_line_q;
  logic [LineAddrW-1:0] req_line;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      base_line_q <= cfg_i.base[AxiAddrW-1:LineLsb];
      end_line_q <= cfg_i.base[AxiAddrW-1:LineLsb] +
          LineAddrW'((cfg_i.limit_bytes + AxiAddrW'(AxiStrbW - 1)) >> LineLsb);
    end
  end

  function automatic logic lanes_packed(logic [Lanes-1:0] valid, logic eos);
    return ((valid & (valid + Lanes'(1))) == '0) && (valid != '0 || eos);
  endfunction

  assign req_line = wr_req_o.addr[AxiAddrW-1:LineLsb];

  `QAE_ASSERT_KNOWN(ResReadyKnown, res_ready_o)
  `QAE_ASSERT_KNOWN(SortReadyKnown, sort_ready_o)
  `QAE_ASSERT_KNOWN(ReqValidKnown, wr_req_valid_o)
  `QAE_ASSERT_KNOWN(DataValidKnown, wr_data_valid_o)
  `QAE_ASSERT_KNOWN(DoneKnown, done_o)
  `QAE_ASSERT(ResLanesPacked, (res_valid_i && !sort_q) |-> lanes_packed(res_i.valid, res_i.eos))
  `QAE_ASSERT(SortLanesPacked, (sort_valid_i && sort_q) |-> lanes_packed(Lanes'(sort_i.valid),
                                                                         sort_i.eos))

  // Handshakes, released by a flush
  logic res_stall;
  logic sort_stall;
  logic req_stall;
  logic data_stall;
  assign res_stall  = res_valid_i && !res_ready_o;
  assign sort_stall = sort_valid_i && !sort_ready_o;
  assign req_stall  = wr_req_valid_o && !wr_req_ready_i;
  assign data_stall = wr_data_valid_o && !wr_data_ready_i;
  `QAE_ASSERT(ResInHeld, res_stall |=> (flush_i || (res_valid_i && $stable(res_i))))
  `QAE_ASSERT(SortInHeld, sort_stall |=> (flush_i || (sort_valid_i && $stable(sort_i))))
  `QAE_ASSERT(ReqOutHeld, req_stall |=> (flush_i || (wr_req_valid_o && $stable(wr_req_o))))
  `QAE_ASSERT(DataOutHeld, data_stall |=> (flush_i || (wr_data_valid_o && $stable(wr_data_o))))

  // Bursts stay inside their group of four lines and inside the region
  logic req_in_region;
  logic [GroupW:0] req_group_end;
  assign req_in_region = req_line >= base_line_q &&
      req_line + LineAddrW'(wr_req_o.len) < end_line_q;
  assign req_group_end = (GroupW + 1)'(GroupW'(req_line - base_line_q)) +
      (GroupW + 1)'(wr_req_o.len);
  `QAE_ASSERT(ReqInRegion, wr_req_valid_o |-> req_in_region)
  `QAE_ASSERT(ReqInGroup, wr_req_valid_o |-> req_group_end < (GroupW + 1)'(AxiMaxBeats))
  `QAE_ASSERT(BeatInBurst, wr_data_valid_o |-> beat_idx_q <= len_head)
  `QAE_ASSERT(LinesHaveStrobes, wr_data_valid_o |-> line_head.words != '0)
  `QAE_ASSERT(BurstFits, push |-> burst_lines <= 3'(AxiMaxBeats))
  `QAE_ASSERT(CloseHasRoom, close |-> (req_in_ready && len_in_ready))
  `QAE_ASSERT(EosStepAlone, eos_step_q |-> !beat_valid_q)
  `QAE_ASSERT(WholeRecords,
              data_fire |-> ((line_words & (((WordIdxW + 1)'(1) << shift_q) - 1'b1)) == '0))
  `QAE_COVER(Overflow, take && (in_lanes & ~fits) != '0)
  `QAE_COVER(SortRecords, take && sort_q && in_lanes == Lanes'(2'b11))
  `QAE_COVER(EosMidLine, eos_push && !line_full)
  `QAE_COVER(ShortBurst, close && burst_lines != 3'(AxiMaxBeats))

endmodule
