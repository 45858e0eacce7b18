`include "qae_assert.svh"

// Writes finished runs through the WrRun client. Each word is one line at the
// run's next line address. Lines collect into bursts of up to four that never
// cross 4 KB, and a burst request is queued only after its last line, so the
// request never waits for data. Top-K drops the words of a run past its first
// K records.
module qae_rungen_write
  import qae_pkg::*;
  import qae_rungen_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  rungen_cfg_t        cfg_i,
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  run_word_t          in_i,
    output logic               wr_req_valid_o,
    input  logic               wr_req_ready_i,
    output wr_req_t            wr_req_o,
    output logic               wr_data_valid_o,
    input  logic               wr_data_ready_i,
    output wr_data_t           wr_data_o,
    output logic               done_o,
    output logic        [31:0] runs_o
);

  localparam int unsigned LineDepth = 8;
  localparam int unsigned ReqDepth = 4;
  localparam int unsigned PageLines = 4096 / AxiStrbW;

  // Line address as {hi, lo} with a carry into hi taken one cycle late: the
  // value is {hi + carry, lo}, so every add stays within 30 bits
  typedef struct packed {
    logic [AddrHiW-1:0] hi;
    logic               carry;
    logic [AddrLoW-1:0] lo;
  } split_addr_t;

  function automatic split_addr_t advance(split_addr_t a, logic [AddrLoW-1:0] step);
    logic [AddrLoW:0] sum;
    split_addr_t r;
    sum     = {1'b0, a.lo} + {1'b0, step};
    r.lo    = sum[AddrLoW-1:0];
    r.carry = sum[AddrLoW];
    r.hi    = a.hi + AddrHiW'(a.carry);
    return r;
  endfunction

  function automatic logic [LineAddrW-1:0] value_of(split_addr_t a);
    return {a.hi + AddrHiW'(a.carry), a.lo};
  endfunction

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------

  logic topk_en_q;
  logic [31:0] topk_q;
  logic [AddrLoW-1:0] stride_q;
  split_addr_t line_q;
  split_addr_t next_run_q;
  logic [31:0] keep_q;
  logic [2:0] beats_q;
  logic [LineAddrW-1:0] burst_line_q;
  logic ending_q;
  logic [31:0] runs_q;

  logic line_ready;
  logic req_ready;
  logic take;
  logic keep_first;
  logic keep_second;
  logic cut;
  logic page_end;
  logic burst_end;
  logic line_push;
  wr_data_t line;
  wr_req_t req;
  logic [$clog2(LineDepth+1)-1:0] line_count;
  logic [$clog2(ReqDepth+1)-1:0] req_count;

  assign in_ready_o = line_ready && req_ready && !ending_q;
  assign take = in_valid_i && in_ready_o;

  assign keep_first = keep_q != '0;
  assign keep_second = in_i.second && keep_q > 32'd1;
  assign cut = keep_q <= (in_i.second ? 32'd2 : 32'd1);
  assign page_end = line_q.lo[$clog2(PageLines)-1:0] == '1;
  assign line_push = take && keep_first;
  assign burst_end = beats_q == 3'd3 || page_end || in_i.last || cut;

  always_comb begin
    line.data = in_i.rec;
    line.strb = keep_second ? '1 : {{(AxiStrbW / 2) {1'b0}}, {(AxiStrbW / 2) {1'b1}}};
    line.last = burst_end;
    if (!keep_second) begin
      line.data[AxiDataW-1:AxiDataW/2] = '0;
    end
    req.addr = {(beats_q == '0 ? value_of(line_q) : burst_line_q), LineLsb'(0)};
    req.len  = 2'(beats_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      topk_en_q  <= 1'b0;
      topk_q     <= '0;
      stride_q   <= '0;
      line_q     <= '0;
      next_run_q <= '0;
      keep_q     <= '0;
      beats_q    <= '0;
      ending_q   <= 1'b0;
      runs_q     <= '0;
    end else if (clear_i) begin
      topk_en_q <= cfg_i.topk_en;
      topk_q <= cfg_i.topk;
      stride_q <= AddrLoW'(cfg_i.run_records >> 1);
      line_q <= '{
          hi: cfg_i.base[AxiAddrW-1-:AddrHiW],
          carry: 1'b0,
          lo: cfg_i.base[LineLsb+:AddrLoW]
      };
      next_run_q <= advance(
          '{hi: cfg_i.base[AxiAddrW-1-:AddrHiW], carry: 1'b0, lo: cfg_i.base[LineLsb+:AddrLoW]},
          AddrLoW'(cfg_i.run_records >> 1)
      );
      keep_q <= cfg_i.topk_en ? cfg_i.topk : '1;
      beats_q <= '0;
      ending_q <= 1'b0;
      runs_q <= '0;
    end else begin
      if (take) begin
        if (in_i.last) begin
          runs_q     <= runs_q + 32'd1;
          line_q     <= next_run_q;
          next_run_q <= advance(next_run_q, stride_q);
          keep_q     <= topk_en_q ? topk_q : '1;
          beats_q    <= '0;
          ending_q   <= in_i.job_end;
        end else begin
          if (keep_first) begin
            line_q  <= advance(line_q, AddrLoW'(1));
            beats_q <= burst_end ? '0 : beats_q + 3'd1;
          end
          keep_q <= cut ? '0 : keep_q - (in_i.second ? 32'd2 : 32'd1);
        end
      end
      if (done_o) begin
        ending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_push && beats_q == '0) begin
      burst_line_q <= value_of(line_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Line and request queues
  // ---------------------------------------------------------------------------

  qae_fifo #(
      .T    (wr_data_t),
      .Depth(LineDepth)
  ) u_lines (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (line_push),
      .in_ready_o (line_ready),
      .in_data_i  (line),
      .out_valid_o(wr_data_valid_o),
      .out_ready_i(wr_data_ready_i),
      .out_data_o (wr_data_o),
      .count_o    (line_count)
  );

  qae_fifo #(
      .T    (wr_req_t),
      .Depth(ReqDepth)
  ) u_reqs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (line_push && burst_end),
      .in_ready_o (req_ready),
      .in_data_i  (req),
      .out_valid_o(wr_req_valid_o),
      .out_ready_i(wr_req_ready_i),
      .out_data_o (wr_req_o),
      .count_o    (req_count)
  );

  // The last run is handed over once both queues are empty
  assign done_o = ending_q && line_count == '0 && req_count == '0;
  assign runs_o = runs_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT(ReqHeld,
              (wr_req_valid_o && !wr_req_ready_i && !clear_i) |=> (wr_req_valid_o && $stable
              (wr_req_o)))
  `QAE_ASSERT(DataHeld,
              (wr_data_valid_o && !wr_data_ready_i && !clear_i) |=> (wr_data_valid_o && $stable
              (wr_data_o)))
  `QAE_ASSERT(NoPageCross,
              (line_push && burst_end) |-> ((32'(req.addr[11:LineLsb]) + 32'(req.len)) < PageLines))
  `QAE_ASSERT(LastEndsBurst, (take && in_i.last && keep_first) |-> burst_end)
  `QAE_ASSERT(RunEndsWithLast, (take && in_i.run_end) |-> in_i.last)

endmodule
