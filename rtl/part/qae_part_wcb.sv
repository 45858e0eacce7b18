`include "qae_assert.svh"

// Write-combining buffers of the scatter. Every partition owns one 256-byte
// buffer, and coded words from the packer are rotated into it at the
// partition's fill. The beat that fills a buffer spills its remainder into a
// spare taken from a pool of 16, and the full buffer is queued to leave as one
// four-beat burst and then returns to the pool. The buffers sit in eight banks
// of 64-bit words, so the eight words of a beat always land in different banks.
module qae_part_wcb
  import qae_pkg::*;
  import qae_part_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    input  logic                             base_valid_i,
    input  logic            [PartDigitW-1:0] base_part_i,
    input  logic            [BlockAddrW-1:0] base_i,
    input  logic                             pack_valid_i,
    output logic                             pack_ready_o,
    input  spill_out_beat_t                  pack_i,
    input  logic                             flush_start_i,
    output logic                             idle_o,
    output logic                             wr_req_valid_o,
    input  logic                             wr_req_ready_i,
    output wr_req_t                          wr_req_o,
    output logic                             wr_data_valid_o,
    input  logic                             wr_data_ready_i,
    output wr_data_t                         wr_data_o,
    input  logic            [PartDigitW-1:0] dir_part_i,
    output logic            [BlockAddrW-1:0] dir_base_o,
    output logic            [  WordPosW-1:0] dir_words_o
);

  localparam int unsigned DataDepth = 3;
  localparam int unsigned DataCountW = $clog2(DataDepth + 1);
  localparam int unsigned DrainDepth = SpareBuffers;
  localparam int unsigned DrainCountW = $clog2(DrainDepth + 1);
  localparam int unsigned SparePtrW = $clog2(SpareBuffers);

  typedef logic [PartDigitW-1:0] part_t;
  typedef logic [BufIdW-1:0] buf_id_t;

  // ---------------------------------------------------------------------------
  // Partition state and the spare pool
  // ---------------------------------------------------------------------------

  logic [PartFanout-1:0][BlockAddrW-1:0] base_q;
  logic [PartFanout-1:0][WordPosW-1:0] words_q;
  buf_id_t [PartFanout-1:0] buffer_q;
  buf_id_t spare_q[SpareBuffers];
  logic [SparePtrW-1:0] spare_head_q;
  logic [SparePtrW-1:0] spare_tail_q;
  logic [SpareCountW-1:0] spare_count_q;
  logic spare_pop;
  logic spare_push;
  buf_id_t spare_push_id;

  logic walk_q;
  part_t walk_part_q;
  logic walk_step;
  logic walk_issue;

  logic take;
  part_t part;
  logic [BufWordW-1:0] fill;
  logic [BufWordW:0] fill_end;
  logic crosses;

  // A beat may fill one buffer, so it waits only while the pool is empty
  assign pack_ready_o = !walk_q && spare_count_q != '0;
  assign take = pack_valid_i && pack_ready_o;
  assign part = walk_q ? walk_part_q : pack_i.part;
  assign fill = words_q[part][BufWordW-1:0];
  assign fill_end = {1'b0, fill} + (BufWordW + 1)'(pack_i.count);
  assign crosses = take && fill_end[BufWordW];

  // The walk queues every partial buffer and gives its partition a spare
  assign walk_step = walk_q && (fill == '0 || spare_count_q != '0);
  assign walk_issue = walk_step && fill != '0;
  assign spare_pop = crosses || walk_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
    end else if (base_valid_i) begin
      base_q[base_part_i] <= base_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q <= '0;
      walk_q <= 1'b0;
      walk_part_q <= '0;
      for (int unsigned p = 0; p < PartFanout; p++) begin
        buffer_q[p] <= buf_id_t'(p);
      end
      for (int unsigned s = 0; s < SpareBuffers; s++) begin
        spare_q[s] <= buf_id_t'(PartFanout + s);
      end
      spare_head_q  <= '0;
      spare_tail_q  <= '0;
      spare_count_q <= SpareCountW'(SpareBuffers);
    end else if (clear_i) begin
      words_q <= '0;
      walk_q <= 1'b0;
      walk_part_q <= '0;
      for (int unsigned p = 0; p < PartFanout; p++) begin
        buffer_q[p] <= buf_id_t'(p);
      end
      for (int unsigned s = 0; s < SpareBuffers; s++) begin
        spare_q[s] <= buf_id_t'(PartFanout + s);
      end
      spare_head_q  <= '0;
      spare_tail_q  <= '0;
      spare_count_q <= SpareCountW'(SpareBuffers);
    end else begin
      if (take) begin
        words_q[part] <= words_q[part] + WordPosW'(pack_i.count);
      end
      if (spare_pop) begin
        buffer_q[part] <= spare_q[spare_head_q];
        spare_head_q   <= spare_head_q + SparePtrW'(1);
      end
      if (spare_push) begin
        spare_q[spare_tail_q] <= spare_push_id;
        spare_tail_q <= spare_tail_q + SparePtrW'(1);
      end
      spare_count_q <= spare_count_q - SpareCountW'(spare_pop) + SpareCountW'(spare_push);
      if (flush_start_i) begin
        walk_q <= 1'b1;
        walk_part_q <= '0;
      end else if (walk_step) begin
        walk_part_q <= walk_part_q + part_t'(1);
        if (walk_part_q == part_t'(PartFanout - 1)) begin
          walk_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Word writes
  // ---------------------------------------------------------------------------

  logic write_valid_q;
  logic [SpillWords-1:0][63:0] write_word_q;
  logic [SpillCountW-1:0] write_count_q;
  logic [BufWordW-1:0] write_fill_q;
  buf_id_t write_buffer_q;
  buf_id_t write_spare_q;
  logic queue_valid_q;
  buf_id_t queue_buffer_q;
  logic [BufLineW-1:0] queue_last_line_q;
  logic [LineWordW:0] queue_last_words_q;
  logic [BlockAddrW-1:0] queue_base_q;
  logic [WordPosW-BufWordW-1:0] queue_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      queue_valid_q <= 1'b0;
    end else if (clear_i) begin
      write_valid_q <= 1'b0;
      queue_valid_q <= 1'b0;
    end else begin
      write_valid_q <= take;
      queue_valid_q <= crosses || walk_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    write_word_q <= pack_i.word;
    write_count_q <= pack_i.count;
    write_fill_q <= fill;
    write_buffer_q <= buffer_q[part];
    write_spare_q <= spare_q[spare_head_q];
    queue_buffer_q <= buffer_q[part];
    queue_last_line_q <= walk_q ? BufLineW'((fill - BufWordW'(1)) >> LineWordW) :
        BufLineW'(BufLines - 1);
    queue_last_words_q <= walk_q && fill[LineWordW-1:0] != '0 ?
        (LineWordW + 1)'(fill[LineWordW-1:0]) : (LineWordW + 1)'(SpillWords);
    queue_base_q <= base_q[part];
    queue_block_q <= words_q[part][WordPosW-1:BufWordW];
  end

  // Bank b takes word (b - fill) mod 8, on the fill's line or the next one
  logic [SpillWords-1:0] bank_we;
  logic [SpillWords-1:0][BufRamAddrW-1:0] bank_waddr;
  logic [SpillWords-1:0][63:0] bank_wdata;
  logic [SpillWords-1:0][63:0] bank_rdata;
  logic bank_re;
  logic [BufRamAddrW-1:0] bank_raddr;

  always_comb begin
    for (int unsigned b = 0; b < SpillWords; b++) begin
      logic [LineWordW-1:0] index;
      logic [BufWordW:0] position;
      index = LineWordW'(b) - write_fill_q[LineWordW-1:0];
      position = {1'b0, write_fill_q} + (BufWordW + 1)'(index);
      bank_we[b] = write_valid_q && SpillCountW'(index) < write_count_q;
      bank_wdata[b] = write_word_q[index];
      bank_waddr[b] = {
        position[BufWordW] ? write_spare_q : write_buffer_q, position[BufWordW-1:LineWordW]
      };
    end
  end

  for (genvar b = 0; b < SpillWords; b++) begin : g_bank
    qae_ram_1r1w #(
        .Width(64),
        .Depth(BufRamDepth)
    ) u_bank (
        .clk_i  (clk_i),
        .re_i   (bank_re),
        .raddr_i(bank_raddr),
        .rdata_o(bank_rdata[b]),
        .we_i   (bank_we[b]),
        .waddr_i(bank_waddr[b]),
        .wdata_i(bank_wdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Drain queue and bursts
  // ---------------------------------------------------------------------------

  drain_t queue_in;
  logic drain_valid;
  logic drain_pop;
  drain_t drain_head;
  logic [DrainCountW-1:0] drain_count;
  logic drain_ready;

  always_comb begin
    queue_in.buffer = queue_buffer_q;
    queue_in.block = queue_base_q + BlockAddrW'(queue_block_q);
    queue_in.last_line = queue_last_line_q;
    queue_in.last_words = queue_last_words_q;
  end

  qae_fifo #(
      .T    (drain_t),
      .Depth(DrainDepth)
  ) u_drain (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (queue_valid_q),
      .in_ready_o (drain_ready),
      .in_data_i  (queue_in),
      .out_valid_o(drain_valid),
      .out_ready_i(drain_pop),
      .out_data_o (drain_head),
      .count_o    (drain_count)
  );

  logic active_q;
  buf_id_t current_buffer_q;
  logic [BufLineW-1:0] current_last_line_q;
  logic [LineWordW:0] current_last_words_q;
  logic [BufLineW-1:0] line_q;
  logic req_ready;
  logic [1:0] req_count;
  logic data_ready;
  logic [DataCountW-1:0] data_count;
  logic read_valid_q;
  logic read_last_q;
  logic [LineWordW:0] read_words_q;
  logic line_issue;
  logic line_final;

  assign line_issue = active_q && 32'(data_count) + 32'(read_valid_q) < DataDepth;
  assign line_final = line_issue && line_q == current_last_line_q;
  assign drain_pop = drain_valid && req_ready && (!active_q || line_final);
  assign bank_re = line_issue;
  assign bank_raddr = {current_buffer_q, line_q};
  assign spare_push = line_final;
  assign spare_push_id = current_buffer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      current_buffer_q <= '0;
      current_last_line_q <= '0;
      current_last_words_q <= '0;
      line_q <= '0;
      read_valid_q <= 1'b0;
    end else if (clear_i) begin
      active_q <= 1'b0;
      line_q <= '0;
      read_valid_q <= 1'b0;
    end else begin
      if (drain_pop) begin
        active_q  <= 1'b1;
        current_buffer_q <= drain_head.buffer;
        current_last_line_q <= drain_head.last_line;
        current_last_words_q <= drain_head.last_words;
        line_q    <= '0;
      end else if (line_final) begin
        active_q <= 1'b0;
      end else if (line_issue) begin
        line_q <= line_q + BufLineW'(1);
      end
      read_valid_q <= line_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    read_last_q  <= line_final;
    read_words_q <= line_final ? current_last_words_q : (LineWordW + 1)'(SpillWords);
  end

  wr_req_t  req_in;
  wr_data_t data_in;

  assign req_in.addr = {drain_head.block, BlockShift'(0)};
  assign req_in.len  = 2'(drain_head.last_line);

  qae_fifo #(
      .T    (wr_req_t),
      .Depth(2)
  ) u_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (drain_pop),
      .in_ready_o (req_ready),
      .in_data_i  (req_in),
      .out_valid_o(wr_req_valid_o),
      .out_ready_i(wr_req_ready_i),
      .out_data_o (wr_req_o),
      .count_o    (req_count)
  );

  // The last line of a flush is written whole, with zero words after the
  // coded end, so scratch writes always count as whole lines
  always_comb begin
    data_in.data = bank_rdata;
    data_in.last = read_last_q;
    data_in.strb = '1;
    for (int unsigned w = 0; w < SpillWords; w++) begin
      if ((LineWordW + 1)'(w) >= read_words_q) data_in.data[64*w+:64] = '0;
    end
  end

  qae_fifo #(
      .T    (wr_data_t),
      .Depth(DataDepth)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (read_valid_q),
      .in_ready_o (data_ready),
      .in_data_i  (data_in),
      .out_valid_o(wr_data_valid_o),
      .out_ready_i(wr_data_ready_i),
      .out_data_o (wr_data_o),
      .count_o    (data_count)
  );

  assign idle_o = !walk_q && !write_valid_q && !queue_valid_q && !drain_valid && !active_q &&
      !read_valid_q && data_count == '0 && req_count == '0;

  assign dir_base_o = base_q[dir_part_i];
  assign dir_words_o = words_q[dir_part_i];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // Buffers are conserved: the spares, the queued and draining ones, and the
  // one whose queue entry is being written always make 16
  `QAE_ASSERT(
      PoolConserved,
      SpareCountW'(spare_count_q + SpareCountW'(drain_count) + SpareCountW'(active_q) + SpareCountW'(queue_valid_q)) == SpareCountW'(SpareBuffers))
  `QAE_ASSERT(DrainNotOverrun, queue_valid_q |-> drain_ready)
  `QAE_ASSERT(DataNotOverrun, read_valid_q |-> data_ready)
  `QAE_ASSERT(SpareOnPop, spare_pop |-> spare_count_q != '0)
  `QAE_ASSERT(CountInRange, pack_valid_i |-> pack_i.count <= SpillCountW'(SpillWords))
  `QAE_ASSERT(BurstAligned, wr_req_valid_o |-> wr_req_o.addr[BlockShift-1:0] == '0)
  `QAE_ASSERT(
      BurstInPage,
      wr_req_valid_o |-> 13'(wr_req_o.addr[11:0]) + 13'({wr_req_o.len, 6'd0}) + 13'd64 <= 13'd4096)
  `QAE_ASSERT_HANDSHAKE(PackBeat, pack_valid_i, pack_ready_o, pack_i, clk_i, (rst_ni && !clear_i))
  `QAE_ASSERT_HANDSHAKE(WrReq, wr_req_valid_o, wr_req_ready_i, wr_req_o, clk_i,
                        (rst_ni && !clear_i))
  `QAE_ASSERT_HANDSHAKE(WrData, wr_data_valid_o, wr_data_ready_i, wr_data_o, clk_i,
                        (rst_ni && !clear_i))
  `QAE_ASSERT(WalkAlone, walk_q |-> !take)
  `QAE_COVER(BeatCrossesBuffer, crosses && fill_end != (BufWordW + 1)'(BufWords))
  `QAE_COVER(PoolEmpty, spare_count_q == '0)

endmodule
