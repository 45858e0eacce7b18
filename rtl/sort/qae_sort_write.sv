`include "qae_assert.svh"

// Run writer of the intermediate merge passes. It packs the merge output, up
// to two records per beat, into 64-byte lines of two records each and writes
// them from the run's base upward in bursts of up to four lines. Only the
// last line of a run can hold a single record, and then only its low half is
// strobed.
module qae_sort_write
  import qae_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  logic                      start_i,
    // Line aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [AxiAddrW-1:0] base_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Merge output
    input  logic                      in_valid_i,
    output logic                      in_ready_o,
    input  sort_beat_t                in_i,
    // WrRun client
    output logic                      wr_req_valid_o,
    input  logic                      wr_req_ready_i,
    output wr_req_t                   wr_req_o,
    output logic                      wr_data_valid_o,
    input  logic                      wr_data_ready_i,
    output wr_data_t                  wr_data_o,
    output logic                      busy_o
);

  localparam int unsigned LineLsb = $clog2(AxiStrbW);
  localparam int unsigned LowW = 20;
  localparam int unsigned HighW = AxiAddrW - LineLsb - LowW;
  localparam int unsigned LineDepth = 8;
  localparam int unsigned BurstDepth = 4;
  localparam int unsigned PendW = $clog2(LineDepth + 1);
  localparam int unsigned RecBytes = $bits(sort_rec_t) / 8;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic                half;
  } line_t;

  logic active_q;
  logic done;
  logic ended_q;
  logic tail_q;
  logic held_valid_q;
  sort_rec_t held_q;

  // ---------------------------------------------------------------------------
  // Pair records into lines
  // ---------------------------------------------------------------------------

  logic line_ready;
  logic line_push;
  line_t line_in;
  logic take;
  logic [1:0] in_count;
  logic held_valid_d;
  sort_rec_t held_d;

  assign in_ready_o = active_q && !ended_q && !tail_q && line_ready;
  assign take = in_valid_i && in_ready_o;
  assign in_count = {1'b0, in_i.valid[0]} + {1'b0, in_i.valid[1]};

  always_comb begin
    line_push = 1'b0;
    line_in = '0;
    held_valid_d = held_valid_q;
    held_d = held_q;
    if (tail_q) begin
      line_push = line_ready;
      line_in.data = {{RecBytes * 8{1'b0}}, held_q};
      line_in.half = 1'b1;
      if (line_ready) held_valid_d = 1'b0;
    end else if (take) begin
      unique case ({
        held_valid_q, in_count
      })
        {
          1'b0, 2'd1
        } : begin
          held_valid_d = 1'b1;
          held_d = in_i.rec[0];
        end
        {
          1'b0, 2'd2
        } : begin
          line_push = 1'b1;
          line_in.data = {in_i.rec[1], in_i.rec[0]};
        end
        {
          1'b1, 2'd1
        } : begin
          line_push = 1'b1;
          line_in.data = {in_i.rec[0], held_q};
          held_valid_d = 1'b0;
        end
        {
          1'b1, 2'd2
        } : begin
          line_push = 1'b1;
          line_in.data = {in_i.rec[0], held_q};
          held_d = in_i.rec[1];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      ended_q      <= 1'b0;
      tail_q       <= 1'b0;
      held_valid_q <= 1'b0;
      held_q       <= '0;
    end else if (flush_i) begin
      active_q     <= 1'b0;
      ended_q      <= 1'b0;
      tail_q       <= 1'b0;
      held_valid_q <= 1'b0;
    end else if (start_i) begin
      active_q     <= 1'b1;
      ended_q      <= 1'b0;
      tail_q       <= 1'b0;
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= held_valid_d;
      held_q <= held_d;

      // An odd record count leaves a half line behind the eos beat
      if (take && in_i.eos) begin
        if (held_valid_d) tail_q <= 1'b1;
        else ended_q <= 1'b1;
      end
      if (tail_q && line_ready) begin
        tail_q  <= 1'b0;
        ended_q <= 1'b1;
      end
      if (done) active_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Lines waiting for their burst
  // ---------------------------------------------------------------------------

  logic  line_valid;
  logic  line_pop;
  line_t line_out;

  qae_fifo #(
      .T    (line_t),
      .Depth(LineDepth)
  ) u_lines (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i || start_i),
      .in_valid_i (line_push),
      .in_ready_o (line_ready),
      .in_data_i  (line_in),
      .out_valid_o(line_valid),
      .out_ready_i(line_pop),
      .out_data_o (line_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Burst requests
  // ---------------------------------------------------------------------------

  // Lines not yet covered by a request
  logic [PendW-1:0] pending_q;
  logic [1:0] len;
  logic want;
  logic load;
  logic len_ready;
  logic req_free;

  // The line address is split so that no adder is wider than 22 bits. The
  // upper part takes its next value from a register that already holds it
  // plus one, which is ready long before the lower part can wrap again.
  logic [LowW-1:0] low_q;
  logic [HighW-1:0] high_q;
  logic [HighW-1:0] high_next_q;
  logic [LowW:0] low_sum;

  assign want = (pending_q >= PendW'(AxiMaxBeats)) || (ended_q && pending_q != '0);
  assign len = (pending_q >= PendW'(AxiMaxBeats)) ? 2'(AxiMaxBeats - 1) : 2'(pending_q - 1'b1);
  assign req_free = !wr_req_valid_o || wr_req_ready_i;
  assign load = active_q && want && req_free && len_ready;
  assign low_sum = {1'b0, low_q} + (LowW + 1)'(len) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= '0;
      low_q          <= '0;
      high_q         <= '0;
      high_next_q    <= '0;
      wr_req_valid_o <= 1'b0;
      wr_req_o       <= '0;
    end else if (flush_i || start_i) begin
      pending_q      <= '0;
      wr_req_valid_o <= 1'b0;
      low_q          <= base_i[LineLsb+:LowW];
      high_q         <= base_i[AxiAddrW-1-:HighW];
      high_next_q    <= base_i[AxiAddrW-1-:HighW] + 1'b1;
    end else begin
      pending_q <= pending_q + PendW'(line_push) - (load ? PendW'(len) + 1'b1 : '0);
      if (wr_req_ready_i) wr_req_valid_o <= 1'b0;
      if (load) begin
        wr_req_valid_o <= 1'b1;
        wr_req_o.addr  <= {high_q, low_q, LineLsb'(0)};
        wr_req_o.len   <= len;
        low_q          <= low_sum[LowW-1:0];
        if (low_sum[LowW]) begin
          high_q      <= high_next_q;
          high_next_q <= high_next_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data beats, burst by burst
  // ---------------------------------------------------------------------------

  logic [1:0] burst_len;
  logic burst_valid;
  logic [1:0] beat_q;
  logic beat_last;
  logic beat_fire;

  qae_fifo #(
      .T    (logic [1:0]),
      .Depth(BurstDepth)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i || start_i),
      .in_valid_i (load),
      .in_ready_o (len_ready),
      .in_data_i  (len),
      .out_valid_o(burst_valid),
      .out_ready_i(beat_fire && beat_last),
      .out_data_o (burst_len),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign beat_last = beat_q == burst_len;
  assign wr_data_valid_o = line_valid && burst_valid;
  assign beat_fire = wr_data_valid_o && wr_data_ready_i;
  assign line_pop = beat_fire;

  always_comb begin
    wr_data_o.data = line_out.data;
    wr_data_o.strb = line_out.half ? AxiStrbW'({RecBytes{1'b1}}) : '1;
    wr_data_o.last = beat_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (flush_i || start_i) begin
      beat_q <= '0;
    end else if (beat_fire) begin
      beat_q <= beat_last ? '0 : beat_q + 1'b1;
    end
  end

  // Every line handed over once the stream has ended
  assign done = active_q && ended_q && !line_valid && pending_q == '0 && !wr_req_valid_o
      && !burst_valid;
  assign busy_o = active_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT_KNOWN(ReqValidKnown, wr_req_valid_o)
  `QAE_ASSERT_KNOWN(DataValidKnown, wr_data_valid_o)
  `QAE_ASSERT_HANDSHAKE(ReqHeld, wr_req_valid_o, wr_req_ready_i, wr_req_o, clk_i,
                        (rst_ni && !flush_i))
  `QAE_ASSERT(InLanesPacked, in_valid_i |-> in_i.valid != 2'b10)
  `QAE_ASSERT(NoInputAfterEnd, (in_valid_i && active_q) |-> !ended_q || flush_i)
  `QAE_ASSERT(PendingFits, pending_q <= PendW'(LineDepth))
  `QAE_ASSERT(HalfLineIsLast, (wr_data_valid_o && line_out.half) |-> wr_data_o.last)
  `QAE_COVER(TailLine, tail_q && line_ready)
  `QAE_COVER(ShortBurst, load && len != 2'(AxiMaxBeats - 1))

endmodule
