`include "qae_assert.svh"

// Write engine. The data beats of the request at the head of the request
// queue are collected into a ring of eight burst slots. A full slot goes out
// on AW with a free ID, cut in two where it crosses 4 KB, and its W beats
// follow without gaps. An abort discards the job-client writes that have not
// reached AW.
module qae_axi_wr
  import qae_pkg::*;
  import qae_axi_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        enable_i,
    input  logic                        abort_i,
    // Clients
    input  logic     [NumWrClients-1:0] wr_req_valid_i,
    output logic     [NumWrClients-1:0] wr_req_ready_o,
    input  wr_req_t  [NumWrClients-1:0] wr_req_i,
    input  logic     [NumWrClients-1:0] wr_data_valid_i,
    output logic     [NumWrClients-1:0] wr_data_ready_o,
    input  wr_data_t [NumWrClients-1:0] wr_data_i,
    output logic     [NumWrClients-1:0] wr_idle_o,
    output logic                        job_bytes_valid_o,
    output logic                        job_bytes_out_o,
    output logic     [  BeatBytesW-1:0] job_bytes_o,
    // Error report
    output logic                        wr_err_valid_o,
    output logic     [   WrClientW-1:0] wr_err_client_o,
    output axi_err_t                    wr_err_o,
    // AXI AW, W and B
    output logic     [      AxiIdW-1:0] m_axi_awid_o,
    output logic     [    AxiAddrW-1:0] m_axi_awaddr_o,
    output logic     [             7:0] m_axi_awlen_o,
    output logic                        m_axi_awvalid_o,
    input  logic                        m_axi_awready_i,
    output logic     [    AxiDataW-1:0] m_axi_wdata_o,
    output logic     [    AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                        m_axi_wlast_o,
    output logic                        m_axi_wvalid_o,
    input  logic                        m_axi_wready_i,
    input  logic     [      AxiIdW-1:0] m_axi_bid_i,
    input  logic     [             1:0] m_axi_bresp_i,
    input  logic                        m_axi_bvalid_i,
    output logic                        m_axi_bready_o
);

  // ---------------------------------------------------------------------------
  // Client arbitration and request queue
  // ---------------------------------------------------------------------------

  logic [NumWrClients-1:0] arb_req;
  logic [NumWrClients-1:0] arb_gnt;
  logic [WrClientW-1:0] arb_idx;
  logic queue_ready;
  logic req_accept;
  logic req_job;
  logic req_push;
  wr_queued_t req_in;

  assign arb_req = enable_i ? wr_req_valid_i : '0;
  assign wr_req_ready_o = (enable_i && queue_ready) ? arb_gnt : '0;
  assign req_accept = (arb_req != '0) && enable_i && queue_ready;
  assign req_job = (arb_idx != WrClientW'(WrCmd));
  assign req_push = req_accept && !(abort_i && req_job);
  assign req_in.client = arb_idx;
  assign req_in.req = wr_req_i[arb_idx];

  qae_rr_arb #(
      .N(NumWrClients)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .advance_i(req_accept),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx)
  );

  logic head_valid;
  wr_queued_t head;
  logic head_pop;
  logic [NumWrClients-1:0] queue_busy;

  qae_axi_dropq #(
      .T     (wr_queued_t),
      .Depth (WrReqDepth),
      .Owners(NumWrClients)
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
  // Data intake into the slot at the tail
  // ---------------------------------------------------------------------------

  logic [WrBufW:0] tail_q;
  logic [WrBufW:0] issue_ptr_q;
  logic [WrBufW:0] free_ptr_q;
  beat_t in_beat_q;
  logic buf_room;
  logic head_killed;
  logic data_accept;
  logic data_commit;
  wr_data_t data_in;

  assign buf_room = (tail_q != {~free_ptr_q[WrBufW], free_ptr_q[WrBufW-1:0]});
  assign head_killed = abort_i && (head.client != WrClientW'(WrCmd));

  always_comb begin
    wr_data_ready_o = '0;
    wr_data_ready_o[head.client] = enable_i && head_valid && buf_room;
  end

  assign data_in = wr_data_i[head.client];
  assign data_accept = enable_i && head_valid && buf_room && wr_data_valid_i[head.client];
  assign data_commit = data_accept && (in_beat_q == head.req.len) && !head_killed;
  assign head_pop = data_commit;

  // The partial burst of an aborted client is forgotten, and the client
  // starts over with a new request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_beat_q <= '0;
      tail_q    <= '0;
    end else begin
      if (head_killed || data_commit) begin
        in_beat_q <= '0;
      end else if (data_accept) begin
        in_beat_q <= in_beat_q + 1'b1;
      end
      if (data_commit) tail_q <= tail_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------

  wr_slot_e slot_state_q[WrBufBursts];
  logic [WrBufBursts-1:0] slot_drop_q;
  logic [WrClientW-1:0] slot_client_q[WrBufBursts];
  logic [AxiAddrW-1:0] slot_addr_q[WrBufBursts];
  beat_t slot_len_q[WrBufBursts];

  logic [WrBufW-1:0] tail_slot;
  logic [WrBufW-1:0] issue_slot;
  logic [WrBufW-1:0] read_slot;
  logic issue_advance;
  logic read_done;
  logic second_q;

  assign tail_slot  = tail_q[WrBufW-1:0];
  assign issue_slot = issue_ptr_q[WrBufW-1:0];
  assign read_slot  = free_ptr_q[WrBufW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_drop_q <= '0;
      for (int unsigned s = 0; s < WrBufBursts; s++) begin
        slot_state_q[s]  <= WrSlotFree;
        slot_client_q[s] <= '0;
        slot_addr_q[s]   <= '0;
        slot_len_q[s]    <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < WrBufBursts; s++) begin
        if (data_commit && (tail_slot == WrBufW'(s))) begin
          slot_state_q[s]  <= WrSlotFull;
          slot_drop_q[s]   <= 1'b0;
          slot_client_q[s] <= head.client;
          slot_addr_q[s]   <= head.req.addr;
          slot_len_q[s]    <= head.req.len;
        end else begin
          if (issue_advance && (issue_slot == WrBufW'(s))) slot_state_q[s] <= WrSlotIssued;
          if (read_done && (read_slot == WrBufW'(s))) slot_state_q[s] <= WrSlotFree;

          // A slot whose first AW piece is out is committed
          if (abort_i && (slot_state_q[s] == WrSlotFull)
              && (slot_client_q[s] != WrClientW'(WrCmd))
              && !(second_q && (issue_slot == WrBufW'(s)))) begin
            slot_drop_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write IDs
  // ---------------------------------------------------------------------------

  logic [WrIds-1:0] id_busy_q;
  logic [WrClientW-1:0] id_client_q[WrIds];
  logic id_found;
  logic [WrIdW-1:0] id_free;
  logic id_take;
  logic id_release;
  logic [WrIdW-1:0] id_release_idx;

  // Lowest free ID, found per group of eight and then across the groups so
  // the priority logic stays two short levels deep
  localparam int unsigned IdGroup = 8;
  localparam int unsigned IdGroups = WrIds / IdGroup;
  localparam int unsigned IdGroupW = $clog2(IdGroup);

  logic [IdGroups-1:0] group_free;
  logic [IdGroupW-1:0] group_pick [IdGroups];

  always_comb begin
    for (int unsigned g = 0; g < IdGroups; g++) begin
      group_free[g] = 1'b0;
      group_pick[g] = '0;
      for (int i = IdGroup - 1; i >= 0; i--) begin
        if (!id_busy_q[g*IdGroup+i]) begin
          group_free[g] = 1'b1;
          group_pick[g] = IdGroupW'(i);
        end
      end
    end
  end

  always_comb begin
    id_found = 1'b0;
    id_free  = '0;
    for (int g = IdGroups - 1; g >= 0; g--) begin
      if (group_free[g]) begin
        id_found = 1'b1;
        id_free  = WrIdW'({g[WrIdW-IdGroupW-1:0], group_pick[g]});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AW issue
  // ---------------------------------------------------------------------------

  logic issue_pending;
  logic issue_split;
  logic issue_job;
  logic aw_free;
  logic aw_load;
  logic [AxiAddrW-1:0] piece_addr;
  beat_t piece_len;

  assign issue_pending = (issue_ptr_q != tail_q);
  assign issue_split = crosses_page(
      slot_addr_q[issue_slot][PageLsb-1:LineLsb], slot_len_q[issue_slot]
  );
  assign issue_job = (slot_client_q[issue_slot] != WrClientW'(WrCmd));
  assign aw_free = !m_axi_awvalid_o || m_axi_awready_i;

  always_comb begin
    if (second_q) begin
      piece_addr = next_page(slot_addr_q[issue_slot][AxiAddrW-1:PageLsb]);
      piece_len =
          second_piece_len(slot_addr_q[issue_slot][PageLsb-1:LineLsb], slot_len_q[issue_slot]);
    end else begin
      piece_addr = slot_addr_q[issue_slot];
      piece_len = issue_split ? first_piece_len(slot_addr_q[issue_slot][PageLsb-1:LineLsb]) :
          slot_len_q[issue_slot];
    end
  end

  // Slots dropped by an abort pass through without an AW. A slot that is
  // dropped in this very cycle is not issued either.
  logic issue_drop;

  assign issue_drop = issue_pending && !second_q
      && (slot_drop_q[issue_slot] || (abort_i && issue_job));
  assign aw_load = issue_pending && !issue_drop && aw_free && id_found;
  assign issue_advance = issue_drop || (aw_load && (second_q || !issue_split));
  assign id_take = aw_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_ptr_q <= '0;
      second_q    <= 1'b0;
    end else begin
      if (issue_advance) begin
        issue_ptr_q <= issue_ptr_q + 1'b1;
        second_q    <= 1'b0;
      end else if (aw_load) begin
        second_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_awvalid_o <= 1'b0;
      m_axi_awid_o    <= '0;
      m_axi_awaddr_o  <= '0;
      m_axi_awlen_o   <= '0;
    end else if (aw_free) begin
      m_axi_awvalid_o <= aw_load;
      if (aw_load) begin
        m_axi_awid_o   <= AxiIdW'(id_free);
        m_axi_awaddr_o <= piece_addr;
        m_axi_awlen_o  <= 8'(piece_len);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q <= '0;
      for (int unsigned i = 0; i < WrIds; i++) id_client_q[i] <= '0;
    end else begin
      for (int unsigned i = 0; i < WrIds; i++) begin
        if (id_take && (id_free == WrIdW'(i))) begin
          id_busy_q[i]   <= 1'b1;
          id_client_q[i] <= slot_client_q[issue_slot];
        end else if (id_release && (id_release_idx == WrIdW'(i))) begin
          id_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data buffer and W stream
  // ---------------------------------------------------------------------------

  beat_t read_beat_q;
  logic read_pending;
  logic read_drop;
  logic read_fire;
  logic read_split;
  logic read_last;
  logic w_credit;
  logic [$clog2(WrOutDepth+1)-1:0] w_count;
  logic w_in_ready;
  wr_word_t buf_rdata;

  logic wr_word_valid_q;
  logic wr_word_last_q;
  logic wr_word_job_q;
  logic wr_word_out_q;
  wr_beat_t w_push_data;
  wr_beat_t w_head;

  assign read_pending = (free_ptr_q != issue_ptr_q);
  assign read_drop = read_pending && slot_drop_q[read_slot];
  assign read_split = crosses_page(
      slot_addr_q[read_slot][PageLsb-1:LineLsb], slot_len_q[read_slot]
  );
  assign w_credit = (int'(w_count) + int'(wr_word_valid_q)) < WrOutDepth;
  assign read_fire = read_pending && !slot_drop_q[read_slot] && w_credit;
  assign read_last = (read_beat_q == slot_len_q[read_slot]);
  assign read_done = read_drop || (read_fire && read_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_ptr_q      <= '0;
      read_beat_q     <= '0;
      wr_word_valid_q <= 1'b0;
      wr_word_last_q  <= 1'b0;
      wr_word_job_q   <= 1'b0;
      wr_word_out_q   <= 1'b0;
    end else begin
      if (read_done) begin
        free_ptr_q  <= free_ptr_q + 1'b1;
        read_beat_q <= '0;
      end else if (read_fire) begin
        read_beat_q <= read_beat_q + 1'b1;
      end

      wr_word_valid_q <= read_fire;
      if (read_fire) begin
        wr_word_last_q <= read_last || (read_split && (read_beat_q == first_piece_len(
            slot_addr_q[read_slot][PageLsb-1:LineLsb]
        )));
        wr_word_job_q <= (slot_client_q[read_slot] != WrClientW'(WrCmd));
        wr_word_out_q <= (slot_client_q[read_slot] == WrClientW'(WrOut));
      end
    end
  end

  qae_ram_1r1w #(
      .Width($bits(wr_word_t)),
      .Depth(WrBufDepth)
  ) u_buf_ram (
      .clk_i  (clk_i),
      .re_i   (read_fire),
      .raddr_i({read_slot, read_beat_q}),
      .rdata_o(buf_rdata),
      .we_i   (data_accept),
      .waddr_i({tail_slot, in_beat_q}),
      .wdata_i({data_in.strb, data_in.data})
  );

  assign w_push_data.job  = wr_word_job_q;
  assign w_push_data.out  = wr_word_out_q;
  assign w_push_data.last = wr_word_last_q;
  assign w_push_data.strb = buf_rdata.strb;
  assign w_push_data.data = buf_rdata.data;

  qae_fifo #(
      .T    (wr_beat_t),
      .Depth(WrOutDepth)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wr_word_valid_q),
      .in_ready_o (w_in_ready),
      .in_data_i  (w_push_data),
      .out_valid_o(m_axi_wvalid_o),
      .out_ready_i(m_axi_wready_i),
      .out_data_o (w_head),
      .count_o    (w_count)
  );

  assign m_axi_wdata_o = w_head.data;
  assign m_axi_wstrb_o = w_head.strb;
  assign m_axi_wlast_o = w_head.last;

  // Strobed bytes of job writes, counted one cycle after the handshake
  logic w_job_q;
  logic w_out_q;
  logic [AxiStrbW-1:0] w_strb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_job_q           <= 1'b0;
      w_out_q           <= 1'b0;
      w_strb_q          <= '0;
      job_bytes_valid_o <= 1'b0;
      job_bytes_out_o   <= 1'b0;
      job_bytes_o       <= '0;
    end else begin
      w_job_q <= m_axi_wvalid_o && m_axi_wready_i && w_head.job;
      w_out_q <= m_axi_wvalid_o && m_axi_wready_i && w_head.out;
      if (m_axi_wvalid_o && m_axi_wready_i) w_strb_q <= w_head.strb;
      job_bytes_valid_o <= w_job_q;
      job_bytes_out_o   <= w_out_q;
      if (w_job_q) job_bytes_o <= BeatBytesW'($countones(w_strb_q));
    end
  end

  // ---------------------------------------------------------------------------
  // B responses and error report
  // ---------------------------------------------------------------------------

  logic b_ready_q;
  logic resp_valid_q;
  logic [WrIdW-1:0] resp_id_q;
  logic [1:0] resp_q;
  logic err_pend_q;
  logic [WrClientW-1:0] err_pend_client_q;
  logic [1:0] err_pend_resp_q;
  logic [AxiAddrW-1:0] err_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q    <= 1'b0;
      resp_valid_q <= 1'b0;
      resp_id_q    <= '0;
      resp_q       <= '0;
    end else begin
      b_ready_q    <= enable_i;
      resp_valid_q <= m_axi_bvalid_i && b_ready_q;
      if (m_axi_bvalid_i && b_ready_q) begin
        resp_id_q <= m_axi_bid_i[WrIdW-1:0];
        resp_q    <= m_axi_bresp_i;
      end
    end
  end

  assign m_axi_bready_o = b_ready_q;
  assign id_release = resp_valid_q;
  assign id_release_idx = resp_id_q;

  // Piece addresses, read when the response arrives
  qae_ram_1r1w #(
      .Width(AxiAddrW),
      .Depth(WrIds)
  ) u_addr_ram (
      .clk_i  (clk_i),
      .re_i   (resp_valid_q),
      .raddr_i(id_release_idx),
      .rdata_o(err_addr),
      .we_i   (id_take),
      .waddr_i(id_free),
      .wdata_i(piece_addr)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pend_q        <= 1'b0;
      err_pend_client_q <= '0;
      err_pend_resp_q   <= '0;
      wr_err_valid_o    <= 1'b0;
      wr_err_client_o   <= '0;
      wr_err_o          <= '0;
    end else begin
      err_pend_q <= resp_valid_q && resp_q[1];
      if (resp_valid_q) begin
        err_pend_client_q <= id_client_q[id_release_idx];
        err_pend_resp_q   <= resp_q;
      end

      wr_err_valid_o <= err_pend_q;
      if (err_pend_q) begin
        wr_err_client_o <= err_pend_client_q;
        wr_err_o.addr   <= err_addr;
        wr_err_o.resp   <= err_pend_resp_q;
        wr_err_o.tag    <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Idle per client
  // ---------------------------------------------------------------------------

  // A response or report on its way keeps the client busy, so the report is
  // never later than idle
  always_comb begin
    logic [NumWrClients-1:0] busy;
    busy = queue_busy;
    if (err_pend_q) busy[err_pend_client_q] = 1'b1;
    for (int unsigned s = 0; s < WrBufBursts; s++) begin
      if ((slot_state_q[s] == WrSlotFull) && !slot_drop_q[s]) busy[slot_client_q[s]] = 1'b1;
    end
    for (int unsigned i = 0; i < WrIds; i++) begin
      if (id_busy_q[i]) busy[id_client_q[i]] = 1'b1;
    end
    wr_idle_o = ~busy;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < NumWrClients; c++) begin : gen_client_checks
    `QAE_ASSERT(WrReqHeld,
                (wr_req_valid_i[c] && !wr_req_ready_o[c] && !abort_i) |=>
        (abort_i || (wr_req_valid_i[c] && $stable(
                    wr_req_i[c]
                ))))
    `QAE_ASSERT(WrReqAligned, !wr_req_valid_i[c] || (wr_req_i[c].addr[LineLsb-1:0] == '0))
    `QAE_ASSERT(WrDataHeld,
                (wr_data_valid_i[c] && !wr_data_ready_o[c] && !abort_i) |=>
        (abort_i || (wr_data_valid_i[c] && $stable(
                    wr_data_i[c]
                ))))
  end

  `QAE_ASSERT(WrDataLast,
              !data_accept || head_killed || (data_in.last == (in_beat_q == head.req.len)))
  `QAE_ASSERT(WrTailSlotFree, !data_accept || (slot_state_q[tail_slot] == WrSlotFree))
  `QAE_ASSERT(WrIssueFull, !issue_pending || (slot_state_q[issue_slot] == WrSlotFull))
  `QAE_ASSERT(WrReadIssued, !read_pending || (slot_state_q[read_slot] == WrSlotIssued))
  `QAE_ASSERT(WrFifoCredit, !wr_word_valid_q || w_in_ready)
  `QAE_ASSERT(
      WrBOutstanding,
      !(m_axi_bvalid_i && m_axi_bready_o) || (({1'b0, m_axi_bid_i} < (AxiIdW + 1)'(WrIds)) && id_busy_q[m_axi_bid_i[WrIdW-1:0]]))
  `QAE_ASSERT_HANDSHAKE(WrB, m_axi_bvalid_i, m_axi_bready_o, {m_axi_bid_i, m_axi_bresp_i})
  `QAE_ASSERT(WrIdTakeFree, !id_take || !id_busy_q[id_free])
  `QAE_ASSERT_HANDSHAKE(WrAw, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o, m_axi_awaddr_o,
                                                                 m_axi_awlen_o})
  `QAE_ASSERT_HANDSHAKE(WrW, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                              m_axi_wlast_o})
  `QAE_ASSERT(WrAwNoCross, !m_axi_awvalid_o || !crosses_page(m_axi_awaddr_o[PageLsb-1:LineLsb],
                                                             m_axi_awlen_o[BeatW-1:0]))
  `QAE_ASSERT_KNOWN(WrValidKnown, {m_axi_awvalid_o, m_axi_wvalid_o})
  `QAE_ASSERT_KNOWN(WrReadyKnown, {wr_req_ready_o, wr_data_ready_o})

`ifndef SYNTHESIS
`ifndef YOSYS
  // W beats of every AW piece equal awlen + 1. Pieces enter this list when AW
  // is loaded because W may be accepted before AW.
  int unsigned aw_len_list[$];
  int unsigned w_beats_q;
  logic w_count_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_len_list.delete();
      w_beats_q <= 0;
      w_count_err_q <= 1'b0;
    end else begin
      w_count_err_q <= 1'b0;
      if (m_axi_wvalid_o && m_axi_wready_i) begin
        if (aw_len_list.size() == 0) begin
          w_count_err_q <= 1'b1;
        end else if (m_axi_wlast_o != (w_beats_q == aw_len_list[0])) begin
          w_count_err_q <= 1'b1;
        end
        if (m_axi_wlast_o) begin
          w_beats_q <= 0;
          if (aw_len_list.size() != 0) void'(aw_len_list.pop_front());
        end else begin
          w_beats_q <= w_beats_q + 1;
        end
      end
      if (aw_load) aw_len_list.push_back(int'(piece_len));
    end
  end

  `QAE_ASSERT(WrBeatsPerBurst, !w_count_err_q)
`endif
`endif

endmodule
