// Unit testbench of qae_part with qae_axi, the shared AXI memory model and a
// spill encoder (the RTL with TB_PART_SPILL_RTL, the testbench model otherwise)

// Testbench state is updated in a fixed order within one edge, and its
// variables start from their declared values
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module tb_part;
  import qae_pkg::*;
  import qae_axi_tb_pkg::*;
  import qae_env_pkg::qae_mem_store;

  // ---------------------------------------------------------------------------
  // Clock, reset and the design
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b1;
  /* verilator lint_on SYNCASYNCNET */

  initial #1 rst_n = 1'b0;

  always #5 clk = ~clk;

  logic flush = 1'b0;
  logic abort = 1'b0;
  logic start = 1'b0;
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  part_cmd_t cmd = '0;
  logic done;
  err_code_e status;
  logic [AxiAddrW-1:0] alloc_end;
  logic in_valid = 1'b0;
  logic in_ready;
  key_beat_t in_beat = '0;
  logic enc_valid;
  logic enc_ready;
  spill_in_beat_t enc_beat;
  logic enc_idle;
  logic pack_valid;
  logic pack_ready;
  spill_out_beat_t pack_beat;
  logic dir_req = 1'b0;
  logic dir_side = 1'b0;
  logic dir_level = 1'b0;
  logic [PartDigitW-1:0] dir_part = '0;
  logic dir_valid;
  spill_src_t dir_src;
  logic [31:0] dir_bytes;
  logic [31:0] parts_spilled;

  logic part_req_valid;
  wr_req_t part_req;
  logic part_data_valid;
  wr_data_t part_data;
  logic [NumRdClients-1:0] rd_req_ready;
  rd_req_t [NumRdClients-1:0] rd_req;
  logic [NumRdClients-1:0] rd_data_valid;
  rd_data_t [NumRdClients-1:0] rd_data;
  logic [NumRdClients-1:0] rd_idle;
  logic [NumWrClients-1:0] wr_req_valid;
  logic [NumWrClients-1:0] wr_req_ready;
  wr_req_t [NumWrClients-1:0] wr_req;
  logic [NumWrClients-1:0] wr_data_valid;
  logic [NumWrClients-1:0] wr_data_ready;
  wr_data_t [NumWrClients-1:0] wr_data;
  logic [NumWrClients-1:0] wr_idle;
  logic rd_err_valid;
  logic [RdClientW-1:0] rd_err_client;
  axi_err_t rd_err;
  logic wr_err_valid;
  logic [WrClientW-1:0] wr_err_client;
  axi_err_t wr_err;
  logic [63:0] bytes_rd;
  logic [63:0] bytes_wr;

  logic [AxiIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AxiIdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AxiIdW-1:0] arid;
  logic [AxiAddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [AxiIdW-1:0] rid;
  logic [AxiDataW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  qae_part u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .start_i        (start),
      .cmd_valid_i    (cmd_valid),
      .cmd_ready_o    (cmd_ready),
      .cmd_i          (cmd),
      .done_o         (done),
      .status_o       (status),
      .alloc_end_o    (alloc_end),
      .in_valid_i     (in_valid),
      .in_ready_o     (in_ready),
      .in_i           (in_beat),
      .enc_valid_o    (enc_valid),
      .enc_ready_i    (enc_ready),
      .enc_o          (enc_beat),
      .enc_idle_i     (enc_idle),
      .pack_valid_i   (pack_valid),
      .pack_ready_o   (pack_ready),
      .pack_i         (pack_beat),
      .wr_req_valid_o (part_req_valid),
      .wr_req_ready_i (wr_req_ready[WrPart]),
      .wr_req_o       (part_req),
      .wr_data_valid_o(part_data_valid),
      .wr_data_ready_i(wr_data_ready[WrPart]),
      .wr_data_o      (part_data),
      .dir_req_i      (dir_req),
      .dir_level_i    (dir_level),
      .dir_side_i     (dir_side),
      .dir_part_i     (dir_part),
      .dir_valid_o    (dir_valid),
      .dir_src_o      (dir_src),
      .dir_bytes_o    (dir_bytes),
      .parts_spilled_o(parts_spilled)
  );

`ifdef TB_PART_SPILL_RTL
  qae_spill_enc u_enc (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (enc_valid),
      .in_ready_o (enc_ready),
      .in_i       (enc_beat),
      .out_valid_o(pack_valid),
      .out_ready_i(pack_ready),
      .out_o      (pack_beat),
      .idle_o     (enc_idle)
  );
`else
  tb_part_spill_model u_enc (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (enc_valid),
      .in_ready_o (enc_ready),
      .in_i       (enc_beat),
      .out_valid_o(pack_valid),
      .out_ready_i(pack_ready),
      .out_o      (pack_beat),
      .idle_o     (enc_idle)
  );
`endif

  // The other clients stay quiet
  always_comb begin
    wr_req_valid = '0;
    wr_req = '0;
    wr_data_valid = '0;
    wr_data = '0;
    wr_req_valid[WrPart] = part_req_valid;
    wr_req[WrPart] = part_req;
    wr_data_valid[WrPart] = part_data_valid;
    wr_data[WrPart] = part_data;
  end

  qae_axi u_axi (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .abort_i        (abort),
      .cnt_clear_i    (start),
      .bytes_rd_o     (bytes_rd),
      .bytes_wr_o     (bytes_wr),
      .bytes_out_o    (),
      .rd_req_valid_i ('0),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       ('0),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_ready_i('1),
      .rd_data_o      (rd_data),
      .rd_idle_o      (rd_idle),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i      (wr_data),
      .wr_idle_o      (wr_idle),
      .rd_err_valid_o (rd_err_valid),
      .rd_err_client_o(rd_err_client),
      .rd_err_o       (rd_err),
      .wr_err_valid_o (wr_err_valid),
      .wr_err_client_o(wr_err_client),
      .wr_err_o       (wr_err),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready)
  );

  qae_axi_mem mem (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .axi_awid_i   (awid),
      .axi_awaddr_i (awaddr),
      .axi_awlen_i  (awlen),
      .axi_awsize_i (awsize),
      .axi_awburst_i(awburst),
      .axi_awcache_i(awcache),
      .axi_awprot_i (awprot),
      .axi_awvalid_i(awvalid),
      .axi_awready_o(awready),
      .axi_wdata_i  (wdata),
      .axi_wstrb_i  (wstrb),
      .axi_wlast_i  (wlast),
      .axi_wvalid_i (wvalid),
      .axi_wready_o (wready),
      .axi_bid_o    (bid),
      .axi_bresp_o  (bresp),
      .axi_bvalid_o (bvalid),
      .axi_bready_i (bready),
      .axi_arid_i   (arid),
      .axi_araddr_i (araddr),
      .axi_arlen_i  (arlen),
      .axi_arsize_i (arsize),
      .axi_arburst_i(arburst),
      .axi_arcache_i(arcache),
      .axi_arprot_i (arprot),
      .axi_arvalid_i(arvalid),
      .axi_arready_o(arready),
      .axi_rid_o    (rid),
      .axi_rdata_o  (rdata),
      .axi_rresp_o  (rresp),
      .axi_rlast_o  (rlast),
      .axi_rvalid_o (rvalid),
      .axi_rready_i (rready)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [127:0] key;
    logic [31:0]  row_id;
    logic [63:0]  payload;
    logic [31:0]  hash;
    logic         key_null;
    logic         bloom_miss;
  } tb_rec_t;

  qae_mem_store store;
  string test_name;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 2000000;
  int unsigned checks = 0;
  int unsigned debug_every = 0;
  longint unsigned scatter_cycles = 0;
  longint unsigned scatter_taken = 0;
  longint unsigned scatter_enc = 0;
  longint unsigned scatter_pack = 0;
  bit full_beats = 1'b0;
  int unsigned gap_pct = 0;
  int unsigned skip_pct = 0;

  // Records of each side and where its passes end
  tb_rec_t side_recs[4][$];
  int unsigned pass_end[4][$];
  longint unsigned region_base[4];
  longint unsigned region_limit[4];
  int unsigned spilled_expected = 0;

  // Write beats and offered WREADY cycles over the scatter passes
  longint unsigned perf_beats = 0;
  longint unsigned perf_ready = 0;
  longint unsigned wr_err_seen = 0;
  axi_err_t wr_err_last;

  function automatic void fail(string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (u_dut.state_q inside {qae_part_pkg::PartScatter, qae_part_pkg::PartSettle}) begin
      scatter_cycles++;
      for (int l = 0; l < Lanes; l++) scatter_taken += u_dut.take[l];
      scatter_enc += enc_valid && enc_ready;
      scatter_pack += pack_valid && pack_ready;
    end
    if (debug_every != 0 && cycle % debug_every == 0) begin
      $display(
          "cycle %0d state %s window %0d credit %0d queue %0d drained %b enc_idle %b spares %0d drain %0d active %b wcb_idle %b wr_idle %b in %b/%b enc %b/%b pack %b/%b",
          cycle, u_dut.state_q.name(), u_dut.u_stage.count_q, u_dut.u_stage.credit_q,
          u_dut.u_stage.queue_count_q, u_dut.stage_drained, enc_idle, u_dut.u_wcb.spare_count_q,
          u_dut.u_wcb.drain_count, u_dut.u_wcb.active_q, u_dut.wcb_idle, wr_idle[WrPart], in_valid,
          in_ready, enc_valid, enc_ready, pack_valid, pack_ready);
    end
    if (cycle > max_cycles) fail($sformatf("watchdog: %0d cycles", max_cycles));
    if (wr_err_valid) begin
      check(wr_err_client == WrClientW'(WrPart), "write error reported for another client");
      wr_err_seen++;
      wr_err_last = wr_err;
    end
  end

  function automatic logic [PartDigitW-1:0] digit(logic [31:0] hash, bit level);
    return level ? hash[25:20] : hash[31:26];
  endfunction

  function automatic logic [31:0] mix32(logic [63:0] value);
    logic [63:0] z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return 32'(z ^ (z >> 31));
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic string rec_key(int part, logic [127:0] key, logic [31:0] row_id,
                                    logic [63:0] payload);
    return $sformatf("%0d:%h:%h:%h", part, key, row_id, payload);
  endfunction

  // Worst-case region of r records in 256-byte blocks: 28 bytes per record
  // and 12 bytes per group of 16
  function automatic longint unsigned region_blocks(longint unsigned records);
    longint unsigned groups = (records + 15) / 16;
    return (28 * records + 12 * groups + 255) / 256;
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  task automatic command(part_op_e op, bit level, bit side, longint unsigned base,
                         longint unsigned limit, output err_code_e result);
    cmd_valid <= 1'b1;
    cmd <= '{op: op, level: level, side: side, region_base: base, region_limit: limit};
    do @(posedge clk); while (!(cmd_valid && cmd_ready));
    cmd_valid <= 1'b0;
    do @(posedge clk); while (!done);
    result = status;
  endtask

  // Beats of one pass, with null-key and Bloom-miss records mixed in that the
  // unit must drop
  task automatic feed(int side, int unsigned first, int unsigned last, bit measure);
    int unsigned index = first;
    bit eos_sent = 1'b0;
    longint unsigned beats0 = store.w_beats;
    longint unsigned ready0 = store.wready_cycles;
    while (1) begin
      if (in_valid && in_ready) begin
        if (in_beat.eos) break;
      end
      if (!in_valid || in_ready) begin
        if (eos_sent || (gap_pct != 0 && $urandom_range(99) < gap_pct)) begin
          in_valid <= 1'b0;
        end else begin
          automatic key_beat_t   beat = '0;
          automatic int unsigned lanes = full_beats ? Lanes : $urandom_range(Lanes, 1);
          for (int l = 0; l < lanes; l++) begin
            automatic tb_rec_t r;
            if (skip_pct != 0 && $urandom_range(99) < skip_pct) begin
              r.key = {rand64(), rand64()};
              r.row_id = $urandom();
              r.payload = rand64();
              r.hash = $urandom();
              r.key_null = $urandom_range(1);
              r.bloom_miss = !r.key_null;
            end else if (index < last) begin
              r = side_recs[side][index];
              index++;
            end else begin
              break;
            end
            beat.rec[l] = '{
                key: r.key,
                key_null: r.key_null,
                hash: r.hash,
                bloom_miss: r.bloom_miss,
                row_id: r.row_id,
                payload: r.payload
            };
            beat.valid[l] = 1'b1;
          end
          beat.eos = index == last && $urandom_range(3) != 0;
          if (index == last && beat.valid == '0) beat.eos = 1'b1;
          eos_sent = beat.eos;
          in_beat  <= beat;
          in_valid <= 1'b1;
        end
      end
      @(posedge clk);
    end
    in_valid <= 1'b0;
    if (measure) begin
      perf_beats += store.w_beats - beats0;
      perf_ready += store.wready_cycles - ready0;
    end
  endtask

  task automatic pass(part_op_e op, int side, bit level, int unsigned first, int unsigned last,
                      bit measure);
    err_code_e result;
    fork
      command(op, level, side[0], 0, 0, result);
      feed(side, first, last, measure);
    join
    check(result == ErrNone, $sformatf("%s pass ended with %s", op.name(), result.name()));
  endtask

  task automatic wait_writes();
    int unsigned quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      quiet = wr_idle[WrPart] ? quiet + 1 : 0;
    end
  endtask

  // Clear, histogram passes, allocation, scatter passes and flush of one side
  task automatic run_side(int side, bit level, bit measure, output err_code_e alloc_status);
    err_code_e   result;
    int unsigned first = 0;
    command(PartOpClear, level, side[0], 0, 0, result);
    foreach (pass_end[side][i]) begin
      pass(PartOpHistogram, side, level, first, pass_end[side][i], 1'b0);
      first = pass_end[side][i];
    end
    command(PartOpAllocate, level, side[0], region_base[side], region_limit[side], alloc_status);
    if (alloc_status != ErrNone) return;
    first = 0;
    foreach (pass_end[side][i]) begin
      pass(PartOpScatter, side, level, first, pass_end[side][i], measure);
      first = pass_end[side][i];
    end
    command(PartOpFlush, level, side[0], 0, 0, result);
    check(result == ErrNone, "flush status");
    wait_writes();
  endtask

  task automatic read_dir(int side, bit level, int part, output spill_src_t src,
                          output logic [31:0] bytes);
    dir_req   <= 1'b1;
    dir_side  <= side[0];
    dir_level <= level;
    dir_part  <= PartDigitW'(part);
    @(posedge clk);
    dir_req <= 1'b0;
    @(posedge clk);
    check(dir_valid, "directory read without valid");
    src   = dir_src;
    bytes = dir_bytes;
  endtask

  // ---------------------------------------------------------------------------
  // Reference checks
  // ---------------------------------------------------------------------------

  function automatic logic [63:0] mem_word(longint unsigned addr);
    line_t line = store.read_line(addr);
    return line[64*((addr>>3)%8)+:64];
  endfunction

  function automatic logic [63:0] bits_at(ref logic [63:0] words[$], input int unsigned pos,
                                          input int unsigned width);
    logic [63:0] value = '0;
    for (int unsigned b = 0; b < width; b++) begin
      value[b] = words[(pos+b)/64][(pos+b)%64];
    end
    return value;
  endfunction

  function automatic logic [63:0] unzigzag(logic [63:0] m, int unsigned width);
    logic [63:0] d = (m >> 1) ^ (-(m & 64'd1));
    return width == 64 ? d : d & ((64'd1 << width) - 1);
  endfunction

  // One block by the block coding rules: bit-packed, constant or DPCM plus Rice
  function automatic void decode_block(ref logic [63:0] words[$], input int unsigned n,
                                       input int unsigned width, input logic [1:0] mode,
                                       input int unsigned param, ref logic [63:0] values[16],
                                       input string where);
    logic [63:0] mask = width == 64 ? '1 : (64'd1 << width) - 1;
    int unsigned pos = 0;
    int unsigned used;
    case (mode)
      BlkPacked: begin
        check(param <= width, {where, ": bit width above the field width"});
        for (int i = 0; i < n; i++) values[i] = param == 0 ? '0 : bits_at(words, i * param, param);
        used = n * param;
      end
      BlkConst: begin
        values[0] = bits_at(words, 0, width);
        for (int i = 1; i < n; i++) values[i] = values[0];
        used = width;
      end
      BlkRice: begin
        check(param < width, {where, ": Rice parameter out of range"});
        values[0] = bits_at(words, 0, width);
        pos = width;
        for (int i = 1; i < n; i++) begin
          int unsigned q = 0;
          logic [63:0] m;
          while (!bits_at(
              words, pos, 1
          ) [0]) begin
            q++;
            pos++;
            check(q <= 16 && pos < 64 * words.size(), {where, ": quotient above 16"});
          end
          pos++;
          m = (64'(q) << param) | (param == 0 ? 64'd0 : bits_at(words, pos, param));
          pos += param;
          values[i] = (values[i-1] + unzigzag(m, width)) & mask;
        end
        used = pos;
      end
      default: begin
        fail({where, ": invalid block mode"});
      end
    endcase
    check((used + 63) / 64 == words.size(), $sformatf(
          "%s: block of %0d words holds %0d payload bits", where, words.size(), used));
    for (int unsigned b = used; b < 64 * words.size(); b++) begin
      check(!bits_at(words, b, 1) [0], {where, ": padding bits not zero"});
    end
  endfunction

  // Region of one partition decoded group by group into a multiset
  task automatic decode_region(int part, longint unsigned base, longint unsigned words,
                               longint unsigned records, ref int got[string]);
    longint unsigned at = 0;
    longint unsigned decoded = 0;
    int unsigned widths[4] = '{64, 64, 32, 64};
    while (decoded < records) begin
      logic [63:0] header;
      int unsigned n;
      logic [63:0] values[4][16];
      string where = $sformatf("partition %0d group at word %0d", part, at);
      check(at < words, {where, ": region ends before its records"});
      header = mem_word(base + 8 * at);
      at++;
      n = header[3:0] + 1;
      check(decoded + n <= records, {where, ": more records than the directory"});
      check(n == 16 || decoded + n == records, {where, ": short group before the end"});
      for (int f = 0; f < 4; f++) begin
        logic [13:0] blk = header[4+14*f+:14];
        logic [63:0] block[$];
        logic [63:0] field_values[16];
        for (int w = 0; w < blk[13:9]; w++) block.push_back(mem_word(base + 8 * (at + w)));
        at += blk[13:9];
        decode_block(block, n, widths[f], blk[1:0], blk[8:2], field_values, $sformatf(
                     "%s field %0d", where, f));
        for (int i = 0; i < n; i++) values[f][i] = field_values[i];
      end
      check(header[63:60] == 0, {where, ": reserved header bits set"});
      for (int i = 0; i < n; i++) begin
        string k = rec_key(part, {values[0][i], values[1][i]}, 32'(values[2][i]), values[3][i]);
        if (got.exists(k)) got[k]++;
        else got[k] = 1;
      end
      decoded += n;
    end
    check(at == words, $sformatf(
          "partition %0d: %0d words decoded, directory says %0d", part, at, words));
  endtask

  // Directory, region placement, write footprint and contents of one side
  task automatic check_side(int side, bit level, bit count_spilled = 1'b1);
    longint unsigned count[64];
    int expect_set[string];
    int got[string];
    longint unsigned block = (region_base[side] + 255) / 256;
    longint unsigned region_lo[64];
    longint unsigned region_hi[64];
    int unsigned nonempty = 0;
    foreach (count[p]) count[p] = 0;
    foreach (side_recs[side][i]) begin
      automatic tb_rec_t r = side_recs[side][i];
      if (!r.key_null && !r.bloom_miss) begin
        automatic int p = digit(r.hash, level);
        automatic string k = rec_key(p, r.key, r.row_id, r.payload);
        count[p]++;
        if (expect_set.exists(k)) expect_set[k]++;
        else expect_set[k] = 1;
      end
    end
    for (int p = 0; p < 64; p++) begin
      spill_src_t src;
      logic [31:0] bytes;
      read_dir(side % 2, level, p, src, bytes);
      region_lo[p] = 256 * block;
      region_hi[p] = 256 * (block + region_blocks(count[p]));
      check(src.addr == region_lo[p], $sformatf(
            "partition %0d base %h, expected %h", p, src.addr, region_lo[p]));
      check(src.records == count[p], $sformatf(
            "partition %0d holds %0d records, expected %0d", p, src.records, count[p]));
      check(bytes % 8 == 0 && src.lines == (bytes + 63) / 64, $sformatf(
            "partition %0d: %0d bytes in %0d lines", p, bytes, src.lines));
      check(src.addr + bytes <= region_hi[p], $sformatf(
            "partition %0d: %0d coded bytes overrun its region", p, bytes));
      check((count[p] == 0) == (bytes == 0), $sformatf(
            "partition %0d: %0d bytes for %0d records", p, bytes, count[p]));
      if (count[p] != 0) begin
        nonempty++;
        decode_region(p, src.addr, bytes / 8, count[p], got);
        // The last line is written whole, with zero bytes past the coded end
        if (bytes % 64 != 0) begin
          automatic longint unsigned line = (src.addr + bytes) / 64;
          automatic line_t now = store.read_line(line << 6);
          for (int b = bytes % 64; b < 64; b++) begin
            check(now[8*b+:8] == 8'd0, $sformatf(
                  "partition %0d: byte %0d past the coded end is %0h, not zero", p, b,
                  now[8*b+:8]));
          end
        end
      end
      block += region_blocks(count[p]);
    end
    if (count_spilled) spilled_expected += nonempty;
    check(parts_spilled == spilled_expected, $sformatf(
          "%0d partitions spilled, expected %0d", parts_spilled, spilled_expected));

    // Multiset of every partition
    foreach (expect_set[k]) begin
      check(got.exists(k) && got[k] == expect_set[k], $sformatf("record %s lost", k));
    end
    foreach (got[k]) begin
      check(expect_set.exists(k), $sformatf("record %s invented", k));
    end

    // Every burst lies in its partition's region, and every line is written once
    foreach (store.aw_log[i]) begin
      automatic longint unsigned lo = store.aw_log[i].addr;
      automatic longint unsigned hi = lo + 64 * store.aw_log[i].beats;
      if (lo >= region_lo[0] && lo < region_hi[63]) begin
        automatic bit in_region = 1'b0;
        for (int p = 0; p < 64; p++) in_region |= lo >= region_lo[p] && hi <= region_hi[p];
        check(in_region, $sformatf(
              "burst at %h of %0d beats outside its region", lo, store.aw_log[i].beats));
        for (longint unsigned a = lo; a < hi; a += 64) begin
          check(store.line_stored.exists(a / 64) && store.line_stored[a/64] == 1, $sformatf(
                "line %h written %0d times",
                a,
                store.line_stored.exists(
                    a / 64
                ) ? store.line_stored[a/64] : 0
                ));
        end
      end
    end
    $display("side %0d: %0d records, %0d partitions, %0d checks", side, side_recs[side].size(),
             nonempty, checks);
  endtask

  // ---------------------------------------------------------------------------
  // Record sets
  // ---------------------------------------------------------------------------

  // Random 16-byte keys, or 8-byte keys left-aligned, with their hash
  function automatic tb_rec_t make_rec(int unsigned row, bit short_key, bit with_payload);
    tb_rec_t r;
    r.key = short_key ? {rand64(), 64'd0} : {rand64(), rand64()};
    r.row_id = row;
    r.payload = with_payload ? rand64() : 64'd0;
    r.hash = mix32(r.key[127:64] ^ r.key[63:0] ^ 64'(row) << 40);
    r.key_null = 1'b0;
    r.bloom_miss = 1'b0;
    return r;
  endfunction

  function automatic void add_random(int side, int unsigned n, bit short_key, bit with_payload);
    int unsigned row0 = side_recs[side].size();
    for (int unsigned i = 0; i < n; i++) begin
      side_recs[side].push_back(make_rec(row0 + i, short_key, with_payload));
    end
  endfunction

  // n records forced into partition part of the level
  function automatic void add_in_part(int side, int unsigned n, int part, bit level);
    int unsigned row0 = side_recs[side].size();
    for (int unsigned i = 0; i < n; i++) begin
      tb_rec_t r = make_rec(row0 + i, 1'b0, 1'b1);
      if (level) r.hash[25:20] = 6'(part);
      else r.hash[31:26] = 6'(part);
      side_recs[side].push_back(r);
    end
  endfunction

  function automatic void shuffle(int side);
    side_recs[side].shuffle();
    foreach (side_recs[side][i]) side_recs[side][i].row_id = i;
  endfunction

  task automatic reset_all();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic one_side(int side, bit level, bit measure);
    err_code_e result;
    run_side(side, level, measure, result);
    check(result == ErrNone, $sformatf("allocation ended with %s", result.name()));
    check_side(side, level);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_random();
    add_random(0, 20000, 1'b0, 1'b1);
    pass_end[0].push_back(20000);
    one_side(0, 1'b0, 1'b0);
  endtask

  task automatic test_one_partition();
    add_in_part(0, 5000, 37, 1'b0);
    pass_end[0].push_back(5000);
    one_side(0, 1'b0, 1'b0);
  endtask

  task automatic test_one_record();
    add_in_part(0, 1, 63, 1'b0);
    pass_end[0].push_back(1);
    one_side(0, 1'b0, 1'b0);
  endtask

  // Group and buffer edges, fed in mixed order
  task automatic test_group_edges();
    int unsigned sizes[] = '{15, 16, 17, 1, 31, 32, 33, 48, 64, 65};
    foreach (sizes[i]) add_in_part(0, sizes[i], 3 * i + 1, 1'b0);
    shuffle(0);
    pass_end[0].push_back(side_recs[0].size());
    one_side(0, 1'b0, 1'b0);
  endtask

  // Every partition of the second level, in two passes per side, beside a
  // level-0 side whose directory must survive
  task automatic test_every_partition();
    add_random(0, 2000, 1'b0, 1'b1);
    pass_end[0].push_back(2000);
    one_side(0, 1'b0, 1'b0);
    for (int p = 0; p < 64; p++) add_in_part(2, $urandom_range(60, 1), p, 1'b1);
    shuffle(2);
    pass_end[2].push_back(side_recs[2].size() / 3);
    pass_end[2].push_back(side_recs[2].size());
    region_base[2]  = alloc_end;
    region_limit[2] = region_base[2] + 64'h100_0000;
    one_side(2, 1'b1, 1'b0);
    for (int p = 0; p < 64; p++) add_in_part(3, $urandom_range(40, 1), p, 1'b1);
    add_random(3, 3000, 1'b1, 1'b0);
    shuffle(3);
    pass_end[3].push_back(1000);
    pass_end[3].push_back(side_recs[3].size());
    region_base[3]  = alloc_end + 64;
    region_limit[3] = region_base[3] + 64'h100_0000;
    one_side(3, 1'b1, 1'b0);
    check_side(0, 1'b0, 1'b0);
    check_side(2, 1'b1, 1'b0);
  endtask

  // A limit one block short fails, and the exact limit passes
  task automatic test_overflow();
    err_code_e result;
    longint unsigned need = 0;
    longint unsigned count[64];
    add_random(0, 3000, 1'b0, 1'b1);
    pass_end[0].push_back(3000);
    foreach (count[p]) count[p] = 0;
    foreach (side_recs[0][i]) count[digit(side_recs[0][i].hash, 1'b0)]++;
    foreach (count[p]) need += 256 * region_blocks(count[p]);
    need += (region_base[0] + 255) / 256 * 256;
    region_limit[0] = need - 1;
    run_side(0, 1'b0, 1'b0, result);
    check(result == ErrScratchOverflow, $sformatf("short region gave %s", result.name()));
    region_limit[0] = need;
    one_side(0, 1'b0, 1'b0);
    check(alloc_end == need, $sformatf("allocation ends at %h, expected %h", alloc_end, need));
  endtask

  // SLVERR on part of the scratch region is reported for the partition
  // client, and the unit still finishes its flush
  task automatic test_write_error();
    err_code_e result;
    add_random(0, 4000, 1'b0, 1'b1);
    pass_end[0].push_back(4000);
    store.add_error(region_base[0] + 4096, region_base[0] + 8192, 1'b1, AxiRespSlvErr);
    run_side(0, 1'b0, 1'b0, result);
    check(result == ErrNone, "allocation status");
    check(wr_err_seen != 0, "no write error reported");
    check(
        wr_err_last.resp == AxiRespSlvErr && wr_err_last.addr >= region_base[0] + 4096 &&
          wr_err_last.addr < region_base[0] + 8192,
        "write error report");
    for (int p = 0; p < 64; p++) begin
      spill_src_t src;
      logic [31:0] bytes;
      automatic longint unsigned n = 0;
      foreach (side_recs[0][i]) if (digit(side_recs[0][i].hash, 1'b0) == p) n++;
      read_dir(0, 1'b0, p, src, bytes);
      check(src.records == n, $sformatf("partition %0d record count after an error", p));
    end
  endtask

  // A flush or a reset in mid-scatter, then a clean job elsewhere
  task automatic test_abandon(bit by_reset);
    err_code_e result;
    add_random(0, 8000, 1'b0, 1'b1);
    pass_end[0].push_back(8000);
    fork
      begin
        run_side(0, 1'b0, 1'b0, result);
      end
      begin
        do
        @(posedge clk);
        while (!(u_dut.state_q == qae_part_pkg::PartScatter && in_valid && $urandom_range(
            999
        ) == 0));
        repeat ($urandom_range(200)) @(posedge clk);
        // End on a falling edge, where the drivers are waiting for the next
        // rising one. At a rising edge a killed driver may already have
        // assigned in_valid or cmd_valid in this time step, and a second
        // nonblocking assignment in the same step is not reliable.
        @(negedge clk);
      end
    join_any
    disable fork;
    in_valid  <= 1'b0;
    cmd_valid <= 1'b0;
    if (by_reset) begin
      reset_all();
    end else begin
      flush <= 1'b1;
      abort <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      abort <= 1'b0;
      wait_writes();
    end
    next_job();
  endtask

  // A clean side in a fresh region after a job was abandoned
  task automatic next_job();
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    spilled_expected = 0;
    side_recs[0].delete();
    pass_end[0].delete();
    store.aw_log.delete();
    region_base[0] += 64'h100_0000;
    region_limit[0] += 64'h100_0000;
    add_random(0, 3000, 1'b0, 1'b1);
    pass_end[0].push_back(1200);
    pass_end[0].push_back(3000);
    one_side(0, 1'b0, 1'b0);
  endtask

  // Handshakes that wait on their receiver: write data, write request,
  // packer beat, encoder beat, input beat and command from the top bit down
  function automatic logic [5:0] held_now();
    return {
      part_data_valid && !wr_data_ready[WrPart],
      part_req_valid && !wr_req_ready[WrPart],
      pack_valid && !pack_ready,
      enc_valid && !enc_ready,
      in_valid && !in_ready,
      cmd_valid && !cmd_ready
    };
  endfunction

  // Flushes side 0 once every handshake in want waits on its receiver. The
  // AXI write channels stall during the scatter, or from the start of Flush
  // when in_walk is set, and a command and in the walk an input beat are
  // offered. The flush lasts eight cycles with the abort in its first, as
  // qae_cmd drives them, and our producers drop valid a cycle after the flush
  // starts, as the route FIFO and qae_cmd_grace do.
  task automatic flush_held(bit in_walk, logic [5:0] want);
    err_code_e result;
    logic [5:0] held = '0;
    string names[6] = '{
        "command",
        "input beat",
        "encoder beat",
        "packer beat",
        "write request",
        "write data"
    };
    fork
      begin
        run_side(0, 1'b0, 1'b0, result);
      end
      begin
        automatic int unsigned waited = 0;
        if (in_walk) begin
          do @(posedge clk); while (u_dut.state_q != qae_part_pkg::PartGroups);
        end else begin
          do @(posedge clk); while (!(u_dut.state_q == qae_part_pkg::PartScatter && pack_valid));
        end
        store.aw_ready_pct = 0;
        store.w_ready_pct  = 0;
        cmd_valid <= 1'b1;
        cmd <= '{op: PartOpFlush, level: 1'b0, side: 1'b0, region_base: '0, region_limit: '0};
        if (in_walk) begin
          automatic tb_rec_t   r = make_rec(0, 1'b0, 1'b1);
          automatic key_beat_t beat = '0;
          beat.rec[0] = '{
              key: r.key,
              key_null: 1'b0,
              hash: r.hash,
              bloom_miss: 1'b0,
              row_id: r.row_id,
              payload: r.payload
          };
          beat.valid[0] = 1'b1;
          in_beat  <= beat;
          in_valid <= 1'b1;
        end
        do begin
          @(negedge clk);
          held = held_now();
          if (++waited > 100000) break;
        end while ((held & want) != want);
      end
    join_any
    disable fork;
    foreach (names[i]) begin
      if (want[i]) check(held[i], $sformatf("%s not held at the flush", names[i]));
    end

    flush <= 1'b1;
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    in_valid <= 1'b0;
    cmd_valid <= 1'b0;
    store.aw_ready_pct = 90;
    store.w_ready_pct  = 90;
    repeat (7) @(posedge clk);
    flush <= 1'b0;
    wait_writes();
    next_job();
  endtask

  // In the scatter the stall backs up from the empty buffer pool through the
  // encoder to the input, while qae_axi still takes the requests of the
  // four-line bursts. The walk of a side of two records per partition writes
  // one-line bursts, whose requests outrun their data.
  task automatic test_flush_held();
    add_random(0, 8000, 1'b0, 1'b1);
    pass_end[0].push_back(8000);
    flush_held(1'b0, 6'b101111);
    side_recs[0].delete();
    pass_end[0].delete();
    region_base[0] += 64'h100_0000;
    region_limit[0] += 64'h100_0000;
    add_random(0, 128, 1'b0, 1'b1);
    pass_end[0].push_back(128);
    flush_held(1'b1, 6'b110011);
  endtask

  task automatic test_perf();
    real rate;
    real rate_key;
    store.wr_latency = 200;
    full_beats = 1'b1;
    gap_pct = 0;
    skip_pct = 0;
    add_random(0, 65536, 1'b1, 1'b1);
    pass_end[0].push_back(65536);
    one_side(0, 1'b0, 1'b1);
    rate = real'(perf_beats) / real'(perf_ready);
    $display("scatter: %0.3f records, %0.3f encoder beats, %0.3f packed beats per cycle",
             real'(scatter_taken) / scatter_cycles, real'(scatter_enc) / scatter_cycles,
             real'(scatter_pack) / scatter_cycles);
    scatter_cycles = 0;
    scatter_taken = 0;
    scatter_enc = 0;
    scatter_pack = 0;

    // One key column alone, bounded by four records per cycle
    perf_beats = 0;
    perf_ready = 0;
    region_base[1] = alloc_end;
    region_limit[1] = region_base[1] + 64'h1000_0000;
    add_random(1, 65536, 1'b1, 1'b0);
    pass_end[1].push_back(65536);
    one_side(1, 1'b0, 1'b1);
    rate_key = real'(perf_beats) / real'(perf_ready);
    $display("scatter: %0.3f records, %0.3f encoder beats, %0.3f packed beats per cycle",
             real'(scatter_taken) / scatter_cycles, real'(scatter_enc) / scatter_cycles,
             real'(scatter_pack) / scatter_cycles);
    $display("PERF perf_part_scatter %0.3f target >= 0.90", rate);
    $display("PERF perf_part_scatter_key_only %0.3f (bounded by the four-row input path)",
             rate_key);
    check(rate >= 0.90, $sformatf("scatter write rate %0.3f below 0.90", rate));
  endtask

  initial begin
    automatic int unsigned seed = 1;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("debug=%d", debug_every));
    void'($urandom(seed));
    region_base[0]  = 48'h10_0000 + 64 * $urandom_range(7);
    region_limit[0] = region_base[0] + 64'h1000_0000;
    if (test_name != "perf_part_scatter") begin
      gap_pct  = 10;
      skip_pct = 5;
`ifndef TB_PART_SPILL_RTL
      u_enc.in_stall_pct  = 10;
      u_enc.random_counts = 1'b1;
`endif
    end
    // Model settings: 200-cycle read latency, 100-cycle write latency,
    // AWREADY, WREADY, ARREADY, RVALID and BVALID each dropped 10% of cycles,
    // one outstanding write burst per ID
    store = new();
    store.set_timing(200, 90, 90);
    store.wr_latency = 100;
    store.unique_write_ids = 1'b1;
    mem.store = store;
    @(posedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    case (test_name)
      "part_random": test_random();
      "part_one_partition": test_one_partition();
      "part_one_record": test_one_record();
      "part_group_edges": test_group_edges();
      "part_every_partition": test_every_partition();
      "part_overflow": test_overflow();
      "part_write_error": test_write_error();
      "part_flush": test_abandon(1'b0);
      "part_reset": test_abandon(1'b1);
      "part_flush_held": test_flush_held();
      "perf_part_scatter": test_perf();
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase
    check(checks > 0, "no checks ran");
    $display("%0d checks", checks);
    $display("TEST PASSED");
    $finish(0);
  end

endmodule
