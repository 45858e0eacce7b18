`include "qae_assert.svh"

// Read engine. Client requests are taken in round robin into a short queue,
// cut at 4 KB boundaries into one or two bursts, and issued on AR with the
// reorder buffer slot as their ID. The reorder buffer returns the data in
// request order, or burst by burst in completion order to the clients of
// RdUnordered. An abort drops every queued or outstanding read of the job
// clients, and queued ones are never issued.
module qae_axi_rd
  import qae_pkg::*;
  import qae_axi_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        enable_i,
    input  logic                        abort_i,
    // Clients
    input  logic     [NumRdClients-1:0] rd_req_valid_i,
    output logic     [NumRdClients-1:0] rd_req_ready_o,
    input  rd_req_t  [NumRdClients-1:0] rd_req_i,
    output logic     [NumRdClients-1:0] rd_data_valid_o,
    input  logic     [NumRdClients-1:0] rd_data_ready_i,
    output rd_data_t [NumRdClients-1:0] rd_data_o,
    output logic     [NumRdClients-1:0] rd_idle_o,
    output logic                        job_beat_o,
    // Error report
    output logic                        rd_err_valid_o,
    output logic     [   RdClientW-1:0] rd_err_client_o,
    output axi_err_t                    rd_err_o,
    // AXI AR and R
    output logic     [      AxiIdW-1:0] m_axi_arid_o,
    output logic     [    AxiAddrW-1:0] m_axi_araddr_o,
    output logic     [             7:0] m_axi_arlen_o,
    output logic                        m_axi_arvalid_o,
    input  logic                        m_axi_arready_i,
    input  logic     [      AxiIdW-1:0] m_axi_rid_i,
    input  logic     [    AxiDataW-1:0] m_axi_rdata_i,
    input  logic     [             1:0] m_axi_rresp_i,
    input  logic                        m_axi_rlast_i,
    input  logic                        m_axi_rvalid_i,
    output logic                        m_axi_rready_o
);

  // ---------------------------------------------------------------------------
  // Client arbitration
  // ---------------------------------------------------------------------------

  logic [NumRdClients-1:0] arb_req;
  logic [NumRdClients-1:0] arb_gnt;
  logic [RdClientW-1:0] arb_idx;
  logic queue_ready;
  logic req_accept;
  rd_queued_t req_in;

  assign arb_req = enable_i ? rd_req_valid_i : '0;
  assign rd_req_ready_o = (enable_i && queue_ready) ? arb_gnt : '0;
  assign req_accept = (arb_req != '0) && enable_i && queue_ready;
  assign req_in.client = arb_idx;
  assign req_in.req = rd_req_i[arb_idx];

  qae_rr_arb #(
      .N(NumRdClients)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .advance_i(req_accept),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx)
  );

  // A job-client request taken in the abort cycle is dropped at once
  logic req_push;
  logic req_job;

  assign req_job  = (arb_idx != RdClientW'(RdCmd));
  assign req_push = req_accept && !(abort_i && req_job);

  // ---------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------

  logic head_valid;
  rd_queued_t head;
  logic head_pop;
  logic [NumRdClients-1:0] queue_busy;

  qae_axi_dropq #(
      .T     (rd_queued_t),
      .Depth (RdReqDepth),
      .Owners(NumRdClients)
  ) u_req_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (abort_i),
      .in_valid_i  (req_push),
      .in_ready_o  (queue_ready),
      .in_data_i   (req_in),
      .in_owner_i  (arb_idx),
      .in_keep_i   (!req_job),
      .out_valid_o (head_valid),
      .out_ready_i (head_pop),
      .out_data_o  (head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Neither the head owner nor the fill level is needed here
      .out_owner_o (),
      .count_o     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .owner_busy_o(queue_busy)
  );

  // ---------------------------------------------------------------------------
  // 4 KB split and AR issue
  // ---------------------------------------------------------------------------

  logic second_q;
  logic head_split;
  logic head_killed;
  rd_piece_t piece;
  logic ar_free;
  logic alloc_ok;
  logic [SlotW-1:0] alloc_slot;
  logic issue;

  assign head_split  = crosses_page(head.req.addr[PageLsb-1:LineLsb], head.req.len);
  assign head_killed = abort_i && (head.client != RdClientW'(RdCmd));

  always_comb begin
    piece.client = head.client;
    piece.tag = head.req.tag;
    if (second_q) begin
      piece.addr = next_page(head.req.addr[AxiAddrW-1:PageLsb]);
      piece.len = second_piece_len(head.req.addr[PageLsb-1:LineLsb], head.req.len);
      piece.req_last = 1'b1;
    end else begin
      piece.addr = head.req.addr;
      piece.len = head_split ? first_piece_len(head.req.addr[PageLsb-1:LineLsb]) : head.req.len;
      piece.req_last = !head_split;
    end
  end

  assign ar_free = !m_axi_arvalid_o || m_axi_arready_i;
  assign issue = head_valid && !head_killed && alloc_ok && ar_free;
  assign head_pop = issue && (second_q || !head_split);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else if (head_killed || head_pop) begin
      second_q <= 1'b0;
    end else if (issue) begin
      second_q <= 1'b1;
    end
  end

  // AR register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_arvalid_o <= 1'b0;
      m_axi_arid_o    <= '0;
      m_axi_araddr_o  <= '0;
      m_axi_arlen_o   <= '0;
    end else if (ar_free) begin
      m_axi_arvalid_o <= issue;
      if (issue) begin
        m_axi_arid_o   <= AxiIdW'(alloc_slot);
        m_axi_araddr_o <= piece.addr;
        m_axi_arlen_o  <= 8'(piece.len);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reorder buffer
  // ---------------------------------------------------------------------------

  rd_data_t rob_data;
  logic [NumRdClients-1:0] rob_busy;

  qae_axi_rob #(
      .Unordered(RdUnordered)
  ) u_rob (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .abort_i      (abort_i),
      .alloc_i      (issue),
      .alloc_piece_i(piece),
      .alloc_ok_o   (alloc_ok),
      .alloc_slot_o (alloc_slot),
      .r_id_i       (m_axi_rid_i),
      .r_data_i     (m_axi_rdata_i),
      .r_resp_i     (m_axi_rresp_i),
      .r_last_i     (m_axi_rlast_i),
      .r_valid_i    (m_axi_rvalid_i),
      .r_ready_o    (m_axi_rready_o),
      .data_valid_o (rd_data_valid_o),
      .data_ready_i (rd_data_ready_i),
      .data_o       (rob_data),
      .client_busy_o(rob_busy),
      .job_beat_o   (job_beat_o),
      .err_valid_o  (rd_err_valid_o),
      .err_client_o (rd_err_client_o),
      .err_o        (rd_err_o)
  );

  assign rd_data_o = {NumRdClients{rob_data}};
  assign rd_idle_o = ~(queue_busy | rob_busy);

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < NumRdClients; c++) begin : gen_client_checks
    // Clients hold a request until it is taken, except across an abort. A
    // flushed client drops its request in the cycle the abort arrives.
    `QAE_ASSERT(RdReqHeld,
                (rd_req_valid_i[c] && !rd_req_ready_o[c] && !abort_i) |=>
        (abort_i || (rd_req_valid_i[c] && $stable(
                    rd_req_i[c]
                ))))
    `QAE_ASSERT(RdReqAligned, !rd_req_valid_i[c] || (rd_req_i[c].addr[LineLsb-1:0] == '0))
    `QAE_ASSERT(RdDataHeld,
                (rd_data_valid_o[c] && !rd_data_ready_i[c] && !abort_i) |=>
        (rd_data_valid_o[c] && $stable(
                    rd_data_o[c]
                )))
  end

  `QAE_ASSERT_HANDSHAKE(RdAr, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o,
                                                                 m_axi_arlen_o})
  `QAE_ASSERT(RdArNoCross, !m_axi_arvalid_o || !crosses_page(m_axi_araddr_o[PageLsb-1:LineLsb],
                                                             m_axi_arlen_o[BeatW-1:0]))
  `QAE_ASSERT(RdUnorderedNoSplit, !(head_valid && RdUnordered[head.client] && head_split))
  `QAE_ASSERT(RdArLen, !m_axi_arvalid_o || (m_axi_arlen_o < 8'(AxiMaxBeats)))
  `QAE_ASSERT(RdNoValidWhileDisabled, enable_i || !m_axi_arvalid_o)
  `QAE_ASSERT_KNOWN(RdArValidKnown, m_axi_arvalid_o)
  `QAE_ASSERT_KNOWN(RdReqReadyKnown, rd_req_ready_o)

endmodule
