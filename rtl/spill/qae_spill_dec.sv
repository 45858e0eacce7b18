// Spill decoder: reloads partition regions as key records, four per beat.
// A reload starts with one region, and more regions can be added while it
// runs. Their records form one stream whose eos follows the region that came
// without more_i.
// The reader streams the region's lines, the parser splits each group into
// its four blocks and hands those with payload words to three page decoder
// lanes in turn, which decode them into value stores indexed by quad. A beat
// is formed when all four fields of the next quad are in, and the two hashes
// are computed again on the way out.
`include "qae_assert.svh"

module qae_spill_dec
  import qae_pkg::*;
  import qae_pagedec_pkg::*;
  import qae_spill_pkg::*;
#(
    parameter int unsigned BufferLines = 256
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       flush_i,
    input  logic       start_i,
    input  logic       add_i,
    output logic       add_ready_o,
    input  logic       more_i,
    input  spill_src_t src_i,
    // Read client
    output logic       rd_req_valid_o,
    input  logic       rd_req_ready_i,
    output rd_req_t    rd_req_o,
    input  logic       rd_data_valid_i,
    output logic       rd_data_ready_o,
    input  rd_data_t   rd_data_i,
    // Key records
    output logic       out_valid_o,
    input  logic       out_ready_i,
    output key_beat_t  out_o,
    output logic       done_o,
    output logic       busy_o,
    output logic       err_o
);

  logic clear;

  assign clear = flush_i || start_i;

  // ---------------------------------------------------------------------------
  // Reader and parser
  // ---------------------------------------------------------------------------

  logic line_valid;
  logic line_ready;
  logic [AxiDataW-1:0] line;
  logic fetch_err;
  logic fetch_idle;
  logic fetch_add_ready;
  logic parse_add_ready;
  logic more_q;

  qae_spill_fetch #(
      .BufferLines(BufferLines)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .start_i        (start_i),
      .add_i          (add_i),
      .add_ready_o    (fetch_add_ready),
      .addr_i         (src_i.addr),
      .lines_i        (src_i.lines),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_ready_o(rd_data_ready_o),
      .rd_data_i      (rd_data_i),
      .line_valid_o   (line_valid),
      .line_ready_i   (line_ready),
      .line_o         (line),
      .err_o          (fetch_err),
      .idle_o         (fetch_idle)
  );

  logic [DecodeLanes-1:0] desc_push;
  lane_desc_t [DecodeLanes-1:0] desc;
  logic [DecodeLanes-1:0] desc_space;
  logic [DecodeLanes-1:0] line_push;
  logic [DecodeLanes-1:0] line_push2;
  logic [DecodeLanes-1:0] line_space;
  logic [DecodeLanes-1:0] line_space2;
  logic [ReloadQuadW:0] quad_room;
  logic [ReloadQuadW-1:0] quad_wr_q;
  logic [ReloadQuadW:0] quad_used_q;
  logic [2:0] quad_alloc;
  logic [GroupCountW-1:0] quad_count;
  logic [SpillFields-1:0] quad_zero;
  logic parse_err;
  logic parse_idle;

  qae_spill_parse u_parse (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .start_i      (start_i),
      .add_i        (add_i),
      .add_ready_o  (parse_add_ready),
      .records_i    (src_i.records),
      .lines_i      (src_i.lines),
      .line_valid_i (line_valid),
      .line_ready_o (line_ready),
      .line_i       (line),
      .desc_push_o  (desc_push),
      .desc_o       (desc),
      .desc_space_i (desc_space),
      .line_push_o  (line_push),
      .line_push2_o (line_push2),
      .line_space_i (line_space),
      .line_space2_i(line_space2),
      .quad_room_i  (quad_room),
      .quad_base_i  (quad_wr_q),
      .quad_alloc_o (quad_alloc),
      .quad_count_o (quad_count),
      .quad_zero_o  (quad_zero),
      .err_o        (parse_err),
      .idle_o       (parse_idle)
  );

  // ---------------------------------------------------------------------------
  // Decode lanes and value stores
  // ---------------------------------------------------------------------------

  logic [DecodeLanes-1:0] lane_err;
  logic [DecodeLanes-1:0] wr_valid;
  logic [DecodeLanes-1:0] wr_ready;
  quad_wr_t [DecodeLanes-1:0] wr;
  logic [DecodeLanes-1:0][ReloadQuadW-1:0] wr_quad;

  logic [SpillFields-1:0][ReloadQuads-1:0][Lanes-1:0][MaxFieldW-1:0] store_q;
  logic [SpillFields-1:0][ReloadQuads-1:0] filled_q;
  logic [SpillFields-1:0][ReloadQuads-1:0] zero_q;
  logic [ReloadQuads-1:0][2:0] store_count_q;

  for (genvar n = 0; n < DecodeLanes; n++) begin : g_lane
    qae_pagedec_lane u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (clear),
        .run_i        (1'b1),
        .desc_push_i  (desc_push[n]),
        .desc_i       (desc[n]),
        .desc_space_o (desc_space[n]),
        .line_push_i  (line_push[n]),
        .line_push2_i (line_push2[n]),
        .line_i       (line),
        .line_space_o (line_space[n]),
        .line_space2_o(line_space2[n]),
        .wr_valid_o   (wr_valid[n]),
        .wr_o         (wr[n]),
        .wr_ready_i   (wr_ready[n]),
        .err_o        (lane_err[n]),
        /* verilator lint_off PINCONNECTEMPTY */
        .err_loc_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // Store quad of each lane
  always_comb begin
    for (int n = 0; n < DecodeLanes; n++) wr_quad[n] = ReloadQuadW'(wr[n].quad);
  end

  // A store takes one quad per cycle, and the lowest lane that has one wins
  logic [SpillFields-1:0] store_wr;
  logic [SpillFields-1:0][DecodeLaneW-1:0] store_lane;

  always_comb begin
    store_wr   = '0;
    store_lane = '0;
    wr_ready   = '0;
    for (int n = 0; n < DecodeLanes; n++) begin
      if (wr_valid[n] && !store_wr[wr[n].slot[1:0]]) begin
        store_wr[wr[n].slot[1:0]]   = 1'b1;
        store_lane[wr[n].slot[1:0]] = DecodeLaneW'(n);
        wr_ready[n]                 = 1'b1;
      end
    end
  end

  for (genvar f = 0; f < SpillFields; f++) begin : g_store
    always_ff @(posedge clk_i) begin
      if (store_wr[f]) begin
        for (int l = 0; l < Lanes; l++) begin
          store_q[f][wr_quad[store_lane[f]]][l] <= MaxFieldW'(wr[store_lane[f]].value[l]);
        end
      end
    end
  end

  // Quad counts of a group, written as it is reserved
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SpillGroup / Lanes; i++) begin
      if (3'(i) < quad_alloc) begin
        store_count_q[quad_wr_q+ReloadQuadW'(i)] <=
            (quad_count > GroupCountW'(Lanes * (i + 1))) ? 3'(Lanes) : 3'(quad_count - GroupCountW'(Lanes * i));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------

  logic [ReloadQuadW-1:0] quad_rd_q;
  logic [31:0] records_q;
  logic [31:0] emitted_q;
  logic eos_sent_q;
  logic running_q;
  logic failed;
  logic quad_ready;
  logic en;
  logic a_load;
  logic a_valid_q, b_valid_q;
  key_beat_t a_d, a_q, b_q;
  logic [Lanes-1:0][31:0] hash;

  assign failed = fetch_err || parse_err || lane_err != '0;
  assign quad_room = (ReloadQuadW + 1)'(ReloadQuads) - quad_used_q;
  assign en = !b_valid_q || out_ready_i;

  always_comb begin
    quad_ready = 1'b1;
    for (int f = 0; f < SpillFields; f++) begin
      if (!filled_q[f][quad_rd_q]) quad_ready = 1'b0;
    end
  end

  function automatic logic [MaxFieldW-1:0] field_value(int unsigned f, int unsigned l);
    return zero_q[f][quad_rd_q] ? '0 : store_q[f][quad_rd_q][l];
  endfunction

  always_comb begin
    logic [2:0] count;
    count = store_count_q[quad_rd_q];
    a_d   = '0;
    for (int l = 0; l < Lanes; l++) begin
      a_d.rec[l].key = {field_value(FieldKeyHigh, l), field_value(FieldKeyLow, l)};
      a_d.rec[l].row_id = row_id_t'(field_value(FieldRowId, l));
      a_d.rec[l].payload = field_value(FieldPayload, l);
      a_d.valid[l] = 3'(l) < count;
    end
    if (failed || !quad_ready) a_d.valid = '0;
    a_d.eos = failed || !quad_ready || (!more_q && emitted_q + 32'(count) == records_q);
  end

  assign a_load = en && running_q && !eos_sent_q &&
                  (failed || quad_ready || (!more_q && records_q == emitted_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_wr_q   <= '0;
      quad_rd_q   <= '0;
      quad_used_q <= '0;
      filled_q    <= '0;
      zero_q      <= '0;
      records_q   <= '0;
      more_q      <= 1'b0;
      emitted_q   <= '0;
      eos_sent_q  <= 1'b0;
      running_q   <= 1'b0;
      a_valid_q   <= 1'b0;
      b_valid_q   <= 1'b0;
    end else if (clear) begin
      quad_wr_q   <= '0;
      quad_rd_q   <= '0;
      quad_used_q <= '0;
      filled_q    <= '0;
      records_q   <= src_i.records;
      more_q      <= more_i;
      emitted_q   <= '0;
      eos_sent_q  <= 1'b0;
      running_q   <= start_i && !flush_i;
      a_valid_q   <= 1'b0;
      b_valid_q   <= 1'b0;
    end else begin
      logic take_quad;
      take_quad = a_load && !failed && quad_ready;
      quad_wr_q   <= quad_wr_q + ReloadQuadW'(quad_alloc);
      quad_used_q <= quad_used_q + (ReloadQuadW + 1)'(quad_alloc) - (ReloadQuadW + 1)'(take_quad);
      for (int f = 0; f < SpillFields; f++) begin
        for (int q = 0; q < ReloadQuads; q++) begin
          logic reserved;
          reserved = ReloadQuadW'(q - int'(quad_wr_q)) < ReloadQuadW'(quad_alloc);
          if (reserved) begin
            filled_q[f][q] <= quad_zero[f];
            zero_q[f][q]   <= quad_zero[f];
          end
          if (store_wr[f] && wr_quad[store_lane[f]] == ReloadQuadW'(q)) filled_q[f][q] <= 1'b1;
          if (take_quad && quad_rd_q == ReloadQuadW'(q)) filled_q[f][q] <= 1'b0;
        end
      end
      if (take_quad) begin
        quad_rd_q <= quad_rd_q + 1'b1;
        emitted_q <= emitted_q + 32'(store_count_q[quad_rd_q]);
      end
      if (a_load && a_d.eos) eos_sent_q <= 1'b1;
      if (add_i) begin
        records_q <= records_q + src_i.records;
        more_q    <= more_i;
      end
      if (en) begin
        a_valid_q <= a_load;
        b_valid_q <= a_valid_q;
      end
      if (done_o) running_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      a_q <= a_d;
      b_q <= a_q;
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_hash
    qae_keynorm_crc #(
        .Bytes(KeyBytes),
        .Seed (HashSeed)
    ) u_crc (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .chunk_en_i(en),
        .sum_en_i  (en),
        .data_i    (a_d.rec[l].key),
        .hash_o    (hash[l])
    );
  end

  always_comb begin
    out_o = b_q;
    for (int l = 0; l < Lanes; l++) begin
      out_o.rec[l].hash = hash[l];
      out_o.rec[l].key_null = 1'b0;
      out_o.rec[l].bloom_miss = 1'b0;
    end
  end

  assign out_valid_o = b_valid_q;
  assign done_o = out_valid_o && out_ready_i && out_o.eos;
  assign busy_o = running_q || !fetch_idle || !parse_idle;
  assign add_ready_o = running_q && more_q && fetch_add_ready && parse_add_ready;
  assign err_o = failed;

  // Assertions
  `QAE_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `QAE_ASSERT_HANDSHAKE(OutBeat, out_valid_o, out_ready_i, out_o, clk_i, (rst_ni && !clear))
  `QAE_ASSERT(QuadsReserved, quad_used_q <= (ReloadQuadW + 1)'(ReloadQuads))
  `QAE_ASSERT(RecordsNotExceeded, emitted_q <= records_q)
  `QAE_ASSERT(EosCountsAll, (done_o && !failed) |-> emitted_q == records_q)
  `QAE_ASSERT(LanesPacked, out_valid_o |-> ((out_o.valid + 1'b1) & out_o.valid) == '0)
  `QAE_ASSERT(StartWhenIdle, start_i |-> !busy_o)
  `QAE_ASSERT(AddWhenReady, add_i |-> add_ready_o)
  for (genvar n = 0; n < DecodeLanes; n++) begin : g_checks
    `QAE_ASSERT(FieldInRange, wr_valid[n] |-> 32'(wr[n].slot) < SpillFields)
    `QAE_ASSERT(StoreFree, wr_valid[n] |-> !filled_q[wr[n].slot[1:0]][wr_quad[n]])
    `QAE_ASSERT(QuadCountAgrees, wr_valid[n] |-> wr[n].count == store_count_q[wr_quad[n]])
  end
  `QAE_COVER(StoreWriteStalled, wr_valid != (wr_valid & wr_ready))
  `QAE_COVER(FullStores, quad_used_q == (ReloadQuadW + 1)'(ReloadQuads))

endmodule
