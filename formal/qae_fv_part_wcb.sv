`include "qae_assert.svh"
`include "qae_fv.svh"

// Proof harness of the write-combining buffers. The harness plays the packer
// and the write port, and follows one coded word, picked by track_i when its
// beat is taken, from the packer to its W beat. Only that word carries a mark
// bit, so where the mark leaves shows where the word was written. One buffer
// ID, picked by the solver, is followed through the spare pool.
module qae_fv_part_wcb
  import qae_pkg::*;
  import qae_part_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             base_valid_i,
    input  logic            [PartDigitW-1:0] base_part_i,
    input  logic            [BlockAddrW-1:0] base_i,
    input  logic                             pack_valid_i,
    input  spill_out_beat_t                  pack_i,
    input  logic                             track_i,
    input  logic            [ LineWordW-1:0] track_word_i,
    input  logic                             flush_start_i,
    input  logic                             wr_req_ready_i,
    input  logic                             wr_data_ready_i,
    output logic                             pack_ready_o,
    output logic                             idle_o,
    output logic                             wr_req_valid_o,
    output wr_req_t                          wr_req_o,
    output logic                             wr_data_valid_o,
    output wr_data_t                         wr_data_o
);

  typedef logic [PartDigitW-1:0] part_t;
  typedef logic [BufIdW-1:0] buf_id_t;

  localparam int unsigned BurstW = 4;

  // ---------------------------------------------------------------------------
  // Marked packer beats
  // ---------------------------------------------------------------------------

  // Partition of the tracked word, picked by the solver and held
  part_t           t_part_q;
  logic            armed_q;
  logic            take;
  logic            arm;
  spill_out_beat_t pack;

  assign take = pack_valid_i && pack_ready_o;
  assign arm  = take && track_i && !armed_q && (pack_i.part == t_part_q)
      && (SpillCountW'(track_word_i) < pack_i.count);

  always_ff @(posedge clk_i) t_part_q <= t_part_q;

  always_comb begin
    pack = pack_i;
    for (int unsigned w = 0; w < SpillWords; w++) begin
      pack.word[w][0] = arm && (LineWordW'(w) == track_word_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------

  qae_part_wcb u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (1'b0),
      .base_valid_i   (base_valid_i),
      .base_part_i    (base_part_i),
      .base_i         (base_i),
      .pack_valid_i   (pack_valid_i),
      .pack_ready_o   (pack_ready_o),
      .pack_i         (pack),
      .flush_start_i  (flush_start_i),
      .idle_o         (idle_o),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .dir_part_i     ('0),
      .dir_base_o     (),
      .dir_words_o    ()
  );

  // ---------------------------------------------------------------------------
  // Tracked word
  // ---------------------------------------------------------------------------

  logic [BlockAddrW-1:0] t_base_q;
  logic [  WordPosW-1:0] t_pos_q;
  buf_id_t               t_buf_q;
  logic                  t_popped_q;
  logic [    BurstW-1:0] t_burst_q;
  logic                  t_sent_q;
  logic                  t_write_q;
  logic                  t_read_q;
  logic                  t_requested_q;
  logic                  started_q;
  logic                  flushing_q;
  logic                  walked_q;
  logic                  flushed;

  logic [  BufWordW:0]   arm_slot;
  logic [BlockAddrW-1:0] t_block;
  logic [  BufLineW-1:0] t_line;
  logic [ LineWordW-1:0] t_word;
  logic                  t_pop;
  logic                  t_issue;

  assign arm_slot = {1'b0, u_dut.fill} + (BufWordW + 1)'(track_word_i);
  assign t_block  = t_base_q + BlockAddrW'(t_pos_q >> BufWordW);
  assign t_line   = t_pos_q[BufWordW-1:LineWordW];
  assign t_word   = t_pos_q[LineWordW-1:0];
  assign t_pop    = armed_q && !t_popped_q && u_dut.drain_pop && (u_dut.drain_head.buffer == t_buf_q);
  assign t_issue  = t_popped_q && !t_read_q && u_dut.line_issue && (u_dut.line_q == t_line);

  // Port counters: bursts queued, requests taken, bursts written and the beat
  logic [BurstW-1:0] pushed_q;
  logic [BurstW-1:0] requested_q;
  logic [BurstW-1:0] written_q;
  logic [BufLineW-1:0] beat_q;
  logic [1:0] burst_len_q[2**BurstW];
  logic req_fire;
  logic data_fire;

  assign req_fire  = wr_req_valid_o && wr_req_ready_i;
  assign data_fire = wr_data_valid_o && wr_data_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q     <= 1'b0;
      t_base_q    <= '0;
      t_pos_q     <= '0;
      t_buf_q     <= '0;
      t_popped_q  <= 1'b0;
      t_burst_q   <= '0;
      t_sent_q    <= 1'b0;
      t_write_q   <= 1'b0;
      t_read_q    <= 1'b0;
      t_requested_q <= 1'b0;
      started_q   <= 1'b0;
      flushing_q  <= 1'b0;
      walked_q    <= 1'b0;
      pushed_q    <= '0;
      requested_q <= '0;
      written_q   <= '0;
      beat_q      <= '0;
      for (int unsigned b = 0; b < 2 ** BurstW; b++) burst_len_q[b] <= '0;
    end else begin
      if (base_valid_i && (base_part_i == t_part_q)) t_base_q <= base_i;
      if (take) started_q <= 1'b1;
      if (flush_start_i) flushing_q <= 1'b1;
      if (u_dut.walk_q) walked_q <= 1'b1;

      t_write_q <= arm;
      if (t_issue) t_read_q <= 1'b1;
      if (req_fire && t_popped_q && (requested_q == t_burst_q)) t_requested_q <= 1'b1;

      if (arm) begin
        armed_q <= 1'b1;
        t_pos_q <= u_dut.words_q[t_part_q] + WordPosW'(track_word_i);
        t_buf_q <= arm_slot[BufWordW] ? u_dut.spare_q[u_dut.spare_head_q]
            : u_dut.buffer_q[t_part_q];
      end
      if (t_pop) begin
        t_popped_q <= 1'b1;
        t_burst_q  <= pushed_q;
      end
      if (data_fire && t_read_q && (written_q == t_burst_q) && (beat_q == t_line)) begin
        t_sent_q <= 1'b1;
      end

      if (u_dut.drain_pop) begin
        pushed_q <= pushed_q + 1'b1;
        burst_len_q[pushed_q] <= 2'(u_dut.drain_head.last_line);
      end
      if (req_fire) requested_q <= requested_q + 1'b1;
      if (data_fire) begin
        beat_q <= wr_data_o.last ? '0 : beat_q + 1'b1;
        if (wr_data_o.last) written_q <= written_q + 1'b1;
      end
    end
  end

  // The one-row model of the buffer RAM keeps the tracked word's row
`ifdef FORMAL
  for (genvar b = 0; b < SpillWords; b++) begin : g_track_row
    `QAE_FV_ASSUME(TrackRow, armed_q,
                   u_dut.g_bank[b].u_bank.g_one_row.track_q == {t_buf_q, t_line})
  end
`endif

  // The flush walk has run and ended
  assign flushed = walked_q && !u_dut.walk_q;

  // ---------------------------------------------------------------------------
  // Stimulus rules
  // ---------------------------------------------------------------------------

  // Regions are placed before the scatter, the flush comes once after it, and
  // a packer beat carries one to eight words
  `QAE_FV_ASSUME(BaseBeforeScatter, base_valid_i, !started_q)
  `QAE_FV_ASSUME(FlushOnce, flush_start_i, !flushing_q && !pack_valid_i)
  `QAE_FV_ASSUME(NoBeatAfterFlush, flushing_q, !pack_valid_i)
  `QAE_FV_ASSUME(CountInRange, pack_valid_i,
                 (pack_i.count != '0) && (pack_i.count <= SpillCountW'(SpillWords)))
`ifdef QAE_FV_PARTS
  `QAE_FV_ASSUME(FewParts, 1'b1,
                 (pack_i.part < part_t'(`QAE_FV_PARTS)) && (t_part_q < part_t'(`QAE_FV_PARTS)))
`endif

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Bursts are whole 256-byte blocks at most, so none crosses 4 KB, and each
  // has as many W beats as its request says
  `QAE_FV_ASSERT(BurstBlock, wr_req_valid_o, wr_req_o.addr[BlockShift-1:0] == '0)
  `QAE_FV_ASSERT(BurstBeats, data_fire, wr_data_o.last == (beat_q == burst_len_q[written_q]))
  `QAE_FV_ASSERT(BurstStrobes, wr_data_valid_o, wr_data_o.strb == '1)

  // Requests waiting in their queue are block aligned
  `QAE_FV_ASSERT(InvBurstQueued, 1'b1,
                 (!u_dut.u_req.out_valid_q || (u_dut.u_req.out_data_q.addr[BlockShift-1:0] == '0))
                 && ((u_dut.u_req.buf_count_q == '0)
                 || (u_dut.u_req.buffer_q[0].addr[BlockShift-1:0] == '0))
                 && (u_dut.u_req.count_q == u_dut.u_req.buf_count_q + 2'(u_dut.u_req.out_valid_q))
                 && (u_dut.u_req.buf_count_q <= 2'd1)
                 && ((u_dut.u_req.buf_count_q == '0) || u_dut.u_req.out_valid_q)
                 && (u_dut.u_req.full_q == (u_dut.u_req.count_q == 2'd2))
                 && (u_dut.u_req.read_ptr_q == '0) && (u_dut.u_req.write_ptr_q == '0))

  // The tracked word is written once, at its partition's base plus its
  // position among the partition's coded words
  `QAE_FV_ASSERT(PlaceAddress, req_fire && t_popped_q && !t_requested_q && (requested_q == t_burst_q),
                 wr_req_o.addr == {t_block, BlockShift'(0)}
                 && (2'(t_line) <= wr_req_o.len))
  `QAE_FV_ASSERT(PlaceWord, data_fire && t_popped_q && !t_sent_q && (written_q == t_burst_q)
                 && (beat_q == t_line), t_read_q && wr_data_o.data[64*t_word])

  // The flush walk queues every buffer that holds words of its partition.
  // A partition's buffer holds words from its first write until the buffer
  // is queued, and a full buffer leaves the rest of its beat in the spare.
  logic [PartFanout-1:0] holds_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holds_q <= '0;
    end else begin
      if (take) holds_q[pack_i.part] <= u_dut.fill_end[BufWordW-1:0] != '0;
      if (u_dut.walk_issue) holds_q[u_dut.walk_part_q] <= 1'b0;
    end
  end

  `QAE_FV_ASSERT(FlushQueues, flushed, holds_q == '0)

  `QAE_FV_ASSERT(InvFlushState, 1'b1,
                 flushing_q == (u_dut.walk_q || walked_q))
  for (genvar p = 0; p < PartFanout; p++) begin : g_holds
    logic walked;

    if (p < PartFanout - 1) begin : g_below
      assign walked = flushed || (u_dut.walk_q && (part_t'(p) < u_dut.walk_part_q));
    end else begin : g_last
      assign walked = flushed;
    end

    `QAE_FV_ASSERT(InvFlushHolds, 1'b1,
                   walked ? !holds_q[p] : (holds_q[p] == (u_dut.words_q[p][BufWordW-1:0] != '0)))
  end

  // Every buffer ID sits in exactly one place: a partition, the spare pool,
  // the queue register, the drain queue or the burst being read. The harness
  // follows one ID, picked by the solver, through its moves.
  typedef enum logic [2:0] {
    AtPart   = 3'd0,
    AtSpare  = 3'd1,
    AtQueue  = 3'd2,
    AtDrain  = 3'd3,
    AtActive = 3'd4
  } place_e;

  localparam int unsigned SparePtrW = $clog2(SpareBuffers);
  localparam int unsigned DrainBuf = SpareBuffers - 1;
  localparam int unsigned DrainPtrW = $clog2(DrainBuf);
  localparam int unsigned IndexW = PartDigitW;

  buf_id_t any_id_q;
  place_e id_at_q;
  logic [IndexW-1:0] id_index_q;

  always_ff @(posedge clk_i) any_id_q <= any_id_q;

  // Where the picked ID starts after reset, and where its moves take it
  function automatic place_e reset_place(buf_id_t id);
    return (id < buf_id_t'(PartFanout)) ? AtPart : AtSpare;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_at_q <= reset_place(any_id_q);
      id_index_q <= (any_id_q < buf_id_t'(PartFanout)) ? IndexW'(any_id_q)
          : IndexW'(any_id_q - buf_id_t'(PartFanout));
    end else begin
      unique case (id_at_q)
        AtPart: begin
          if (u_dut.spare_pop && (u_dut.part == part_t'(id_index_q))) id_at_q <= AtQueue;
        end
        AtSpare: begin
          if (u_dut.spare_pop && (u_dut.spare_head_q == SparePtrW'(id_index_q))) begin
            id_at_q <= AtPart;
            id_index_q <= IndexW'(u_dut.part);
          end
        end
        AtQueue: begin
          id_at_q <= AtDrain;
          id_index_q <= IndexW'(u_dut.drain_count) - IndexW'(u_dut.drain_pop);
        end
        AtDrain: begin
          if (u_dut.drain_pop) begin
            if (id_index_q == '0) id_at_q <= AtActive;
            else id_index_q <= id_index_q - 1'b1;
          end
        end
        AtActive: begin
          if (u_dut.spare_push) begin
            id_at_q <= AtSpare;
            id_index_q <= IndexW'(u_dut.spare_tail_q);
          end
        end
        default: ;
      endcase
    end
  end

  // Drain queue entry at a position from its head
  function automatic buf_id_t drain_id(logic [IndexW-1:0] pos);
    logic [DrainPtrW:0] slot;
    if (pos == '0) return u_dut.u_drain.out_data_q.buffer;
    slot = (DrainPtrW + 1)'(u_dut.u_drain.read_ptr_q) + (DrainPtrW + 1)'(pos - 1'b1);
    if (slot >= (DrainPtrW + 1)'(DrainBuf)) slot -= (DrainPtrW + 1)'(DrainBuf);
    return u_dut.u_drain.buffer_q[DrainPtrW'(slot)].buffer;
  endfunction

  localparam int unsigned Places = PartFanout + SpareBuffers + 2 + SpareBuffers;

  logic id_there;
  logic [Places-1:0] id_else;
  logic [SpareCountW-1:0] pool_used;

  always_comb begin
    unique case (id_at_q)
      AtPart: id_there = u_dut.buffer_q[id_index_q] == any_id_q;
      AtSpare: id_there = ({1'b0, SparePtrW'(SparePtrW'(id_index_q) - u_dut.spare_head_q)}
                           < u_dut.spare_count_q) && (u_dut.spare_q[SparePtrW'(id_index_q)] == any_id_q);
      AtQueue: id_there = u_dut.queue_valid_q && (u_dut.queue_buffer_q == any_id_q);
      AtDrain: id_there = (id_index_q < IndexW'(u_dut.drain_count))
                          && (drain_id(id_index_q) == any_id_q);
      AtActive: id_there = u_dut.active_q && (u_dut.current_buffer_q == any_id_q);
      default: id_there = 1'b0;
    endcase

    // Every other live place holds another ID
    for (int unsigned p = 0; p < PartFanout; p++) begin
      id_else[p] = !((id_at_q == AtPart) && (id_index_q == IndexW'(p)))
          && (u_dut.buffer_q[p] == any_id_q);
    end
    for (int unsigned i = 0; i < SpareBuffers; i++) begin
      logic [SparePtrW-1:0] slot;
      slot = SparePtrW'(u_dut.spare_head_q + SparePtrW'(i));
      id_else[PartFanout+i] = (SpareCountW'(i) < u_dut.spare_count_q)
          && !((id_at_q == AtSpare) && (SparePtrW'(id_index_q) == slot))
          && (u_dut.spare_q[slot] == any_id_q);
    end
    id_else[PartFanout+SpareBuffers] = (id_at_q != AtQueue) && u_dut.queue_valid_q
        && (u_dut.queue_buffer_q == any_id_q);
    id_else[PartFanout+SpareBuffers+1] = (id_at_q != AtActive) && u_dut.active_q
        && (u_dut.current_buffer_q == any_id_q);
    for (int unsigned i = 0; i < SpareBuffers; i++) begin
      id_else[PartFanout+SpareBuffers+2+i] = ((DrainPtrW + 1)'(i) < u_dut.drain_count)
          && !((id_at_q == AtDrain) && (id_index_q == IndexW'(i)))
          && (drain_id(IndexW'(i)) == any_id_q);
    end

    pool_used = SpareCountW'(u_dut.spare_count_q + SpareCountW'(u_dut.drain_count)
        + SpareCountW'(u_dut.active_q) + SpareCountW'(u_dut.queue_valid_q));
  end

  `QAE_FV_ASSERT(PoolOnce, any_id_q < buf_id_t'(NumBuffers), id_there && (id_else == '0))
  `QAE_FV_ASSERT(PoolCount, 1'b1, pool_used == SpareCountW'(SpareBuffers))
  `QAE_FV_ASSERT(InvPlace, any_id_q < buf_id_t'(NumBuffers),
                 (id_at_q <= AtActive) && ((id_at_q != AtSpare) || (id_index_q < IndexW'(SpareBuffers)))
                 && ((id_at_q != AtDrain) || (id_index_q < IndexW'(SpareBuffers))))


  // Drain queue and spare pool pointers
  `QAE_FV_ASSERT(InvDrainCount, 1'b1,
                 (u_dut.u_drain.count_q == u_dut.u_drain.buf_count_q
                  + (DrainPtrW + 1)'(u_dut.u_drain.out_valid_q))
                 && (u_dut.u_drain.buf_count_q <= (DrainPtrW + 1)'(DrainBuf))
                 && (u_dut.u_drain.read_ptr_q < DrainPtrW'(DrainBuf))
                 && (u_dut.u_drain.write_ptr_q < DrainPtrW'(DrainBuf))
                 && (u_dut.u_drain.full_q == (u_dut.u_drain.count_q == (DrainPtrW + 1)'(SpareBuffers)))
                 && ((u_dut.u_drain.buf_count_q == '0) || u_dut.u_drain.out_valid_q))
  `QAE_FV_ASSERT(InvDrainPtr, 1'b1,
                 ((DrainPtrW + 1)'(u_dut.u_drain.read_ptr_q) + u_dut.u_drain.buf_count_q
                  == (DrainPtrW + 1)'(u_dut.u_drain.write_ptr_q))
                 || ((DrainPtrW + 1)'(u_dut.u_drain.read_ptr_q) + u_dut.u_drain.buf_count_q
                  == (DrainPtrW + 1)'(u_dut.u_drain.write_ptr_q) + (DrainPtrW + 1)'(DrainBuf)))
  `QAE_FV_ASSERT(InvSparePtr, 1'b1,
                 (u_dut.spare_count_q <= SpareCountW'(SpareBuffers))
                 && (u_dut.spare_tail_q == SparePtrW'(u_dut.spare_head_q + SparePtrW'(u_dut.spare_count_q))))

  // Every buffer ID in use names a buffer
  logic ids_in_range;

  always_comb begin
    ids_in_range = !u_dut.queue_valid_q || (u_dut.queue_buffer_q < buf_id_t'(NumBuffers));
    if (u_dut.active_q && (u_dut.current_buffer_q >= buf_id_t'(NumBuffers))) ids_in_range = 1'b0;
    for (int unsigned p = 0; p < PartFanout; p++) begin
      if (u_dut.buffer_q[p] >= buf_id_t'(NumBuffers)) ids_in_range = 1'b0;
    end
    for (int unsigned i = 0; i < SpareBuffers; i++) begin
      if ((SpareCountW'(i) < u_dut.spare_count_q)
          && (u_dut.spare_q[SparePtrW'(u_dut.spare_head_q + SparePtrW'(i))] >= buf_id_t'(NumBuffers)))
        ids_in_range = 1'b0;
      if (((DrainPtrW + 1)'(i) < u_dut.drain_count) && (drain_id(IndexW'(i)) >= buf_id_t'(NumBuffers)))
        ids_in_range = 1'b0;
    end
  end

  `QAE_FV_ASSERT(InvIdRange, 1'b1, ids_in_range)

  // ---------------------------------------------------------------------------
  // Invariants of the write path
  // ---------------------------------------------------------------------------

  // Bursts whose last line has been read from the buffers
  logic [BurstW-1:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) issued_q <= '0;
    else if (u_dut.line_final) issued_q <= issued_q + 1'b1;
  end

  // Beats between the buffer read and the W port, named by burst and line.
  // The oldest one is the beat that the port counters expect, and each later
  // one follows it in burst order.
  typedef struct packed {
    logic [BurstW-1:0]   burst;
    logic [BufLineW-1:0] line;
  } beat_id_t;

  localparam int unsigned DataDepth = 3;
  localparam int unsigned DataPtrW = 1;

  function automatic beat_id_t next_beat(beat_id_t id);
    if (2'(id.line) == burst_len_q[id.burst]) return '{burst: id.burst + 1'b1, line: '0};
    return '{burst: id.burst, line: id.line + 1'b1};
  endfunction

  function automatic wr_data_t data_entry(logic [1:0] pos);
    if (pos == '0) return u_dut.u_data.out_data_q;
    return u_dut.u_data.buffer_q[DataPtrW'(u_dut.u_data.read_ptr_q + DataPtrW'(pos - 1'b1))];
  endfunction

  beat_id_t beat_id[DataDepth+1];
  beat_id_t issue_id;
  logic [2:0] in_flight;

  always_comb begin
    beat_id[0] = '{burst: written_q, line: beat_q};
    for (int unsigned j = 1; j <= DataDepth; j++) beat_id[j] = next_beat(beat_id[j-1]);
    issue_id = '{burst: issued_q, line: u_dut.active_q ? u_dut.line_q : '0};
    in_flight = 3'(u_dut.u_data.count_q) + 3'(u_dut.read_valid_q);
  end

  `QAE_FV_ASSERT(InvDataQueue, 1'b1,
                 (u_dut.u_data.count_q == u_dut.u_data.buf_count_q + 2'(u_dut.u_data.out_valid_q))
                 && (u_dut.u_data.buf_count_q <= 2'd2)
                 && ((u_dut.u_data.buf_count_q == '0) || u_dut.u_data.out_valid_q)
                 && (u_dut.u_data.full_q == (u_dut.u_data.count_q == 2'(DataDepth)))
                 && (u_dut.u_data.write_ptr_q
                 == DataPtrW'(u_dut.u_data.read_ptr_q + DataPtrW'(u_dut.u_data.buf_count_q)))
                 && (in_flight <= 3'(DataDepth)))
  `QAE_FV_ASSERT(InvPortCount, 1'b1,
                 (pushed_q == issued_q + BurstW'(u_dut.active_q))
                 && (pushed_q == requested_q + BurstW'(u_dut.u_req.count_q))
                 && (2'(beat_q) <= burst_len_q[written_q])
                 && (!u_dut.active_q || ((u_dut.current_last_line_q == BufLineW'(burst_len_q[issued_q]))
                 && (u_dut.line_q <= u_dut.current_last_line_q))))
  `QAE_FV_ASSERT(InvBeatNext, 1'b1, beat_id[2'(in_flight)] == issue_id)

  for (genvar j = 0; j < DataDepth; j++) begin : g_inv_beat
    wr_data_t entry;
    logic last;

    assign entry = data_entry(2'(j));
    assign last  = 2'(beat_id[j].line) == burst_len_q[beat_id[j].burst];

    `QAE_FV_ASSERT(InvBeatQueued, 2'(j) < u_dut.u_data.count_q,
                   (entry.last == last) && (entry.strb == '1))
    `QAE_FV_ASSERT(InvBeatRead, u_dut.read_valid_q && (2'(j) == u_dut.u_data.count_q),
                   u_dut.read_last_q == last)
  end

  // Tracked word on its way: written into its buffer, held there until its
  // line is read, then a beat in flight until the port takes it
  function automatic logic covers(logic [BufLineW-1:0] last_line, logic [LineWordW:0] last_words);
    return (last_line > t_line) || ((last_line == t_line) && (last_words > (LineWordW + 1)'(t_word)));
  endfunction

  function automatic drain_t drain_entry(logic [IndexW-1:0] pos);
    logic [DrainPtrW:0] slot;
    if (pos == '0) return u_dut.u_drain.out_data_q;
    slot = (DrainPtrW + 1)'(u_dut.u_drain.read_ptr_q) + (DrainPtrW + 1)'(pos - 1'b1);
    if (slot >= (DrainPtrW + 1)'(DrainBuf)) slot -= (DrainPtrW + 1)'(DrainBuf);
    return u_dut.u_drain.buffer_q[DrainPtrW'(slot)];
  endfunction

  function automatic wr_req_t req_entry(logic [BurstW-1:0] pos);
    if (pos == '0) return u_dut.u_req.out_data_q;
    return u_dut.u_req.buffer_q[0];
  endfunction

  logic t_owned;
  logic t_held;
  drain_t t_drain;
  wr_req_t t_req;
  logic [BurstW-1:0] t_req_pos;
  logic [DataDepth-1:0] t_found;

  assign t_owned   = armed_q && (any_id_q == t_buf_q);
  assign t_held    = t_owned && !t_write_q && !t_read_q;
  assign t_drain   = drain_entry(id_index_q);
  assign t_req_pos = t_burst_q - requested_q;
  assign t_req     = req_entry(t_req_pos);

  `QAE_FV_ASSERT(InvTrackFlags, 1'b1,
                 (!armed_q || (t_buf_q < buf_id_t'(NumBuffers)))
                 && (!t_write_q || (armed_q && !t_popped_q)) && (!t_popped_q || armed_q)
                 && (!t_read_q || t_popped_q) && (!t_sent_q || t_read_q)
                 && (!t_requested_q || t_popped_q) && (!armed_q || started_q)
                 && (started_q || (u_dut.words_q[t_part_q] == '0))
                 && (u_dut.base_q[t_part_q] == t_base_q))

  // The beat that carries the tracked word is written to its row and bank
  `QAE_FV_ASSERT(InvTrackWrite, t_write_q,
                 u_dut.bank_we[t_word] && (u_dut.bank_waddr[t_word] == {t_buf_q, t_line})
                 && u_dut.bank_wdata[t_word][0])
  `QAE_FV_ASSERT(InvTrackKept, t_held,
                 !(u_dut.bank_we[t_word] && (u_dut.bank_waddr[t_word] == {t_buf_q, t_line})))

  // Until its burst leaves the drain queue, the tracked buffer is its
  // partition's or waits with the block and length that cover the word
  `QAE_FV_ASSERT(InvTrackOwner, t_owned && !t_popped_q,
                 ((id_at_q == AtPart) && (id_index_q == IndexW'(t_part_q))
                 && (u_dut.words_q[t_part_q][WordPosW-1:BufWordW] == t_pos_q[WordPosW-1:BufWordW])
                 && (u_dut.words_q[t_part_q][BufWordW-1:0] > t_pos_q[BufWordW-1:0]))
                 || ((id_at_q == AtQueue) && (u_dut.queue_in.block == t_block)
                 && covers(u_dut.queue_last_line_q, u_dut.queue_last_words_q))
                 || ((id_at_q == AtDrain) && (t_drain.block == t_block)
                 && covers(t_drain.last_line, t_drain.last_words)))
  `QAE_FV_ASSERT(InvTrackActive, t_owned && t_popped_q && !t_read_q,
                 (id_at_q == AtActive) && (issued_q == t_burst_q) && (u_dut.line_q <= t_line)
                 && covers(u_dut.current_last_line_q, u_dut.current_last_words_q))
  `QAE_FV_ASSERT(InvTrackRequest, t_popped_q && !t_requested_q,
                 ({1'b0, t_req_pos} < (BurstW + 1)'(u_dut.u_req.count_q))
                 && (t_req.addr == {t_block, BlockShift'(0)}) && (2'(t_line) <= t_req.len)
                 && (2'(t_req.len) == burst_len_q[t_burst_q]))

  // Once read, the tracked word is in exactly one beat in flight
  for (genvar j = 0; j < DataDepth; j++) begin : g_found
    assign t_found[j] = (3'(j) < in_flight) && (beat_id[j] == beat_id_t'{burst: t_burst_q, line: t_line});
  end

  `QAE_FV_ASSERT(InvTrackFlight, t_read_q && !t_sent_q, t_found != '0)

`ifdef FORMAL
  // The solver's picked ID is the tracked buffer, so the pool invariants
  // hold for it
  `QAE_FV_ASSUME(TrackPicksId, armed_q, any_id_q == t_buf_q)

  for (genvar j = 0; j < DataDepth; j++) begin : g_inv_mark
    wr_data_t entry;

    assign entry = data_entry(2'(j));

    `QAE_FV_ASSERT(InvTrackBeat, t_read_q && !t_sent_q && t_found[j] && (2'(j) < u_dut.u_data.count_q),
                   entry.data[64*t_word])
    `QAE_FV_ASSERT(InvTrackBeatRead, t_read_q && !t_sent_q && t_found[j]
                   && (2'(j) == u_dut.u_data.count_q), u_dut.data_in.data[64*t_word])
  end

  // The kept row of the tracked bank holds the word until its line is read
  for (genvar b = 0; b < SpillWords; b++) begin : g_inv_row
    `QAE_FV_ASSERT(InvTrackRow, t_held && (t_word == LineWordW'(b)),
                   u_dut.g_bank[b].u_bank.g_one_row.word_q[0])
  end
`endif

  // Reachable: a tracked word written after a buffer swap, and one written
  // by a burst that the flush walk queued
  `QAE_FV_COVER(CoverPlaced, data_fire && t_popped_q && (written_q == t_burst_q) && (beat_q == t_line)
                && (t_pos_q[BufWordW+1:BufWordW] != '0))
  `QAE_FV_COVER(CoverFlushBurst, data_fire && t_popped_q && (written_q == t_burst_q)
                && (beat_q == t_line) && flushing_q)

`ifdef FORMAL
  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end
`endif

endmodule
