`include "qae_assert.svh"

// Run prefetch of the merge. Every run owns a 1 KB ring of 16 lines in one
// of two RAM banks (even and odd runs) and requests 256-byte bursts whenever
// its ring has room for the whole burst, tagged with the run number. Each bank
// reads one line per cycle for a leaf window that has room for it, so the
// banks together can feed four records per cycle.
module qae_merge_fetch
  import qae_pkg::*;
  import qae_merge_pkg::*;
#(
    parameter int unsigned Ways = MergeWays
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    // Run setup, one run per cycle
    input  logic                           setup_valid_i,
    input  logic        [$clog2(Ways)-1:0] setup_run_i,
    input  logic        [   LineAddrW-1:0] setup_line_i,
    input  logic        [            31:0] setup_records_i,
    input  logic                           stop_i,
    // RdMerge client
    output logic                           rd_req_valid_o,
    input  logic                           rd_req_ready_i,
    output rd_req_t                        rd_req_o,
    input  logic                           rd_data_valid_i,
    output logic                           rd_data_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // The tag names the run and every run reads whole lines, so last is not needed
    input  rd_data_t                       rd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Leaf windows
    output merge_link_t                    leaf_o         [Ways],
    input  logic        [      SpaceW-1:0] leaf_space_i   [Ways],
    output logic                           idle_o,
    output logic                           err_o
);

  localparam int unsigned RunW = $clog2(Ways);
  localparam int unsigned Half = Ways / 2;
  localparam int unsigned HalfW = $clog2(Half);
  localparam int unsigned BankDepth = Half * BufLines;
  localparam int unsigned BurstW = $clog2(BurstLines + 1);
  localparam int unsigned OutstandingW = $clog2(RdSlots * BurstLines + 1) + 1;

  if (Ways < 4 || (1 << RunW) != Ways) begin : g_bad_ways
    $error("qae_merge_fetch needs a power of two of at least four runs");
  end

  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-run state
  // ---------------------------------------------------------------------------

  logic [LineAddrW-1:0] line_q[Ways];
  logic [31:0] lines_q[Ways];
  logic [31:0] recs_q[Ways];
  logic [BufCountW-1:0] credit_q[Ways];
  logic [BufCountW-1:0] avail_q[Ways];
  logic [BufPtrW-1:0] wptr_q[Ways];
  logic [BufPtrW-1:0] rptr_q[Ways];
  logic [BurstW-1:0] burst[Ways];
  logic [Ways-1:0] eligible;

  // Issue
  logic req_valid_q;
  rd_req_t req_q;
  logic load;
  logic [Ways-1:0] issue_gnt;
  logic [RunW-1:0] issue_idx;

  // Data intake
  logic beat;
  logic [RunW-1:0] beat_run;

  // Feeders
  logic [1:0] feed;
  logic [1:0][RunW-1:0] feed_run;
  logic [1:0][1:0] feed_take;
  logic [Ways-1:0] feed_hit;

  for (genvar r = 0; r < Ways; r++) begin : g_run
    logic setup_hit;
    logic issue_hit;
    logic write_hit;
    logic [1:0] take;

    assign burst[r] = (lines_q[r] >= 32'(BurstLines)) ? BurstW'(BurstLines) : BurstW'(lines_q[r]);
    assign eligible[r] = lines_q[r] != '0 && credit_q[r] >= BufCountW'(burst[r]);

    assign setup_hit = setup_valid_i && setup_run_i == RunW'(r);
    assign issue_hit = load && issue_gnt[r];
    assign write_hit = beat && beat_run == RunW'(r);
    assign take = feed_take[r%2];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_q[r]   <= '0;
        lines_q[r]  <= '0;
        recs_q[r]   <= '0;
        credit_q[r] <= '0;
        avail_q[r]  <= '0;
        wptr_q[r]   <= '0;
        rptr_q[r]   <= '0;
      end else if (clear_i) begin
        lines_q[r] <= '0;
        recs_q[r]  <= '0;
        avail_q[r] <= '0;
      end else if (setup_hit) begin
        line_q[r]   <= setup_line_i;
        lines_q[r]  <= (setup_records_i >> 1) + 32'(setup_records_i[0]);
        recs_q[r]   <= setup_records_i;
        credit_q[r] <= BufCountW'(BufLines);
        avail_q[r]  <= '0;
        wptr_q[r]   <= '0;
        rptr_q[r]   <= '0;
      end else begin
        if (issue_hit) begin
          line_q[r]  <= line_q[r] + LineAddrW'(burst[r]);
          lines_q[r] <= lines_q[r] - 32'(burst[r]);
        end
        if (write_hit) begin
          wptr_q[r] <= wptr_q[r] + BufPtrW'(1);
        end
        if (feed_hit[r]) begin
          rptr_q[r] <= rptr_q[r] + BufPtrW'(1);
          recs_q[r] <= recs_q[r] - 32'(take);
        end
        credit_q[r] <= credit_q[r] - (issue_hit ? BufCountW'(burst[r]) : '0) +
            BufCountW'(feed_hit[r]);
        avail_q[r] <= avail_q[r] + BufCountW'(write_hit) - BufCountW'(feed_hit[r]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------

  logic [OutstandingW-1:0] outstanding_q;

  assign load = alive_q && !clear_i && !stop_i && (!req_valid_q || rd_req_ready_i) &&
      eligible != '0;

  qae_rr_arb #(
      .N(Ways)
  ) u_issue_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .advance_i(load),
      .gnt_o    (issue_gnt),
      .gnt_idx_o(issue_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (clear_i) begin
      req_valid_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      req_q.addr <= {line_q[issue_idx], LineLsb'(0)};
      req_q.len  <= 2'(burst[issue_idx] - BurstW'(1));
      req_q.tag  <= RdTagW'(issue_idx);
    end
  end

  assign rd_req_valid_o = req_valid_q && !clear_i;
  assign rd_req_o = req_q;

  // ---------------------------------------------------------------------------
  // Read data into the prefetch banks
  // ---------------------------------------------------------------------------

  logic err_q;

  assign rd_data_ready_o = alive_q;
  assign beat = rd_data_valid_i && rd_data_ready_o && !clear_i;
  assign beat_run = rd_data_i.tag[RunW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      err_q         <= 1'b0;
    end else if (clear_i) begin
      outstanding_q <= '0;
      err_q         <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q - OutstandingW'(beat) +
          ((rd_req_valid_o && rd_req_ready_i) ? OutstandingW'(rd_req_o.len) + OutstandingW'(1) : '0);
      if (beat && rd_data_i.err) begin
        err_q <= 1'b1;
      end
    end
  end

  assign idle_o = outstanding_q == '0 && !req_valid_q;
  assign err_o  = err_q;

  // ---------------------------------------------------------------------------
  // Feeders, one per bank: arbitration, RAM read, output register
  // ---------------------------------------------------------------------------

  logic [1:0] s1_valid_q;
  logic [1:0][RunW-1:0] s1_run_q;
  logic [1:0][1:0] s1_count_q;
  logic [1:0] s1_last_q;
  logic [1:0] s2_valid_q;
  logic [1:0][RunW-1:0] s2_run_q;
  logic [1:0][1:0] s2_count_q;
  logic [1:0] s2_last_q;
  logic [1:0][AxiDataW-1:0] s2_data_q;

  always_comb begin
    feed_hit = '0;
    for (int unsigned b = 0; b < 2; b++) begin
      feed_hit[feed_run[b]] = feed_hit[feed_run[b]] | feed[b];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic [Half-1:0] want;
    logic [Half-1:0] gnt;
    logic [HalfW-1:0] gnt_idx;
    logic [AxiDataW-1:0] rdata;

    // A run may have two lines on their way to its window
    for (genvar i = 0; i < Half; i++) begin : g_want
      localparam int unsigned Run = 2 * i + b;
      logic [SpaceW-1:0] need;
      assign need = SpaceW'(2) + SpaceW'(2 * (s1_valid_q[b] && s1_run_q[b] == RunW'(Run))) +
          SpaceW'(2 * (s2_valid_q[b] && s2_run_q[b] == RunW'(Run)));
      assign want[i] = avail_q[Run] != '0 && leaf_space_i[Run] >= need;
    end

    qae_rr_arb #(
        .N(Half)
    ) u_feed_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (want),
        .advance_i(feed[b]),
        .gnt_o    (gnt),
        .gnt_idx_o(gnt_idx)
    );

    assign feed[b] = alive_q && !clear_i && want != '0;
    assign feed_run[b] = {gnt_idx, 1'(b)};
    assign feed_take[b] = (recs_q[feed_run[b]] >= 32'd2) ? 2'd2 : 2'd1;

    qae_ram_1r1w #(
        .Width(AxiDataW),
        .Depth(BankDepth)
    ) u_buf (
        .clk_i  (clk_i),
        .re_i   (feed[b]),
        .raddr_i({gnt_idx, rptr_q[feed_run[b]]}),
        .rdata_o(rdata),
        .we_i   (beat && beat_run[0] == 1'(b)),
        .waddr_i({beat_run[RunW-1:1], wptr_q[beat_run]}),
        .wdata_i(rd_data_i.data)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        s1_valid_q[b] <= 1'b0;
        s2_valid_q[b] <= 1'b0;
      end else if (clear_i) begin
        s1_valid_q[b] <= 1'b0;
        s2_valid_q[b] <= 1'b0;
      end else begin
        s1_valid_q[b] <= feed[b];
        s2_valid_q[b] <= s1_valid_q[b];
      end
    end

    always_ff @(posedge clk_i) begin
      if (feed[b]) begin
        s1_run_q[b]   <= feed_run[b];
        s1_count_q[b] <= feed_take[b];
        s1_last_q[b]  <= (recs_q[feed_run[b]] <= 32'd2);
      end
      if (s1_valid_q[b]) begin
        s2_run_q[b]   <= s1_run_q[b];
        s2_count_q[b] <= s1_count_q[b];
        s2_last_q[b]  <= s1_last_q[b];
        s2_data_q[b]  <= rdata;
      end
    end

    `QAE_ASSERT(FeedOneRun, feed[b] |-> $onehot(gnt))
  end

  // Leaf links: lines from the feeders, and the end of an empty run at setup
  always_comb begin
    for (int unsigned r = 0; r < Ways; r++) begin
      logic hit;
      hit = s2_valid_q[r%2] && s2_run_q[r%2] == RunW'(r);
      leaf_o[r].rec = s2_data_q[r%2];
      leaf_o[r].count = hit ? s2_count_q[r%2] : 2'd0;
      leaf_o[r].last  = (hit && s2_last_q[r%2]) ||
          (setup_valid_i && setup_run_i == RunW'(r) && setup_records_i == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT_KNOWN(ReqValidKnown, rd_req_valid_o)
  `QAE_ASSERT(ReqHeld,
              (rd_req_valid_o && !rd_req_ready_i) |=> (clear_i || (rd_req_valid_o && $stable
              (rd_req_o))))
  `QAE_ASSERT(BeatTagIsRun, beat |-> rd_data_i.tag < RdTagW'(Ways))
  `QAE_ASSERT(BeatExpected, beat |-> outstanding_q != '0)
  `QAE_ASSERT(ReqAligned, rd_req_valid_o |-> rd_req_o.addr[LineLsb-1:0] == '0)
  for (genvar r = 0; r < Ways; r++) begin : g_run_checks
    `QAE_ASSERT(RingBound, 6'(credit_q[r]) + 6'(avail_q[r]) <= 6'(BufLines))
    `QAE_ASSERT(LinesMatchRecords,
                !clear_i |-> ((recs_q[r] + 32'd1) >> 1) >= 32'(avail_q[r]) + lines_q[r])
  end

endmodule
