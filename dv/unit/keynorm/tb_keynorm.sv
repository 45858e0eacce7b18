// Unit testbench of qae_keynorm and its CRC-32C pipeline
module tb_keynorm;
  import qae_pkg::*;
  import qae_keynorm_model_pkg::*;

  // The testbench samples and drives on the clock edge, and only the mid-cycle
  // reset of the flush test uses rst_n asynchronously
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic clk;
  logic flush;
  keynorm_cfg_t cfg;
  logic row_valid;
  logic row_ready;
  row_beat_t row;
  logic key_valid;
  logic key_ready;
  key_beat_t key;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  qae_keynorm u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .cfg_i      (cfg),
      .row_valid_i(row_valid),
      .row_ready_o(row_ready),
      .row_i      (row),
      .key_valid_o(key_valid),
      .key_ready_i(key_ready),
      .key_o      (key)
  );

  // ---------------------------------------------------------------------------
  // CRC pipelines on their own, at 9, 16 and 32 bytes
  // ---------------------------------------------------------------------------

  logic crc_chunk_en;
  logic crc_sum_en;
  logic [8*9-1:0] crc9_data;
  logic [8*16-1:0] crc16_data;
  logic [8*32-1:0] crc32_data;
  logic [31:0] crc9_hash;
  logic [31:0] crc16_hash;
  logic [31:0] crc32_hash;

  qae_keynorm_crc #(
      .Bytes(9)
  ) u_crc9 (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .chunk_en_i(crc_chunk_en),
      .sum_en_i  (crc_sum_en),
      .data_i    (crc9_data),
      .hash_o    (crc9_hash)
  );

  qae_keynorm_crc #(
      .Bytes(16)
  ) u_crc16 (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .chunk_en_i(crc_chunk_en),
      .sum_en_i  (crc_sum_en),
      .data_i    (crc16_data),
      .hash_o    (crc16_hash)
  );

  qae_keynorm_crc #(
      .Bytes(32)
  ) u_crc32 (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .chunk_en_i(crc_chunk_en),
      .sum_en_i  (crc_sum_en),
      .data_i    (crc32_data),
      .hash_o    (crc32_hash)
  );

  // ---------------------------------------------------------------------------
  // Checks and watchdog
  // ---------------------------------------------------------------------------

  longint unsigned cycle;
  longint unsigned max_cycles;
  int unsigned checks;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endtask


  // ---------------------------------------------------------------------------
  // Stream driver and scoreboard
  // ---------------------------------------------------------------------------

  key_spec_t spec;
  row_beat_t send_q[$];
  key_beat_t expect_q[$];
  int unsigned valid_pct;
  int unsigned ready_pct;
  int unsigned beats_out;
  bit [127:0] seen_key[int unsigned];

  function automatic key_beat_t expected_beat(row_beat_t beat);
    key_beat_t result;
    bit [127:0] value[MaxCols];
    bit is_null[MaxCols];
    norm_t norm;
    result = '0;
    result.valid = beat.valid;
    result.eos = beat.eos;
    for (int l = 0; l < Lanes; l++) begin
      for (int c = 0; c < MaxCols; c++) begin
        value[c]   = beat.row[l].value[c];
        is_null[c] = beat.row[l].is_null[c];
      end
      norm = normalize(spec, value, is_null);
      result.rec[l].key = norm.key;
      result.rec[l].key_null = norm.key_null;
      result.rec[l].hash = crc32c(key_bytes(norm.key), HashSeed);
      result.rec[l].row_id = beat.row[l].row_id;
      result.rec[l].payload = norm.payload;
    end
    return result;
  endfunction

  // Driver, scoreboard and watchdog. Every input beat taken outside a flush
  // yields one output beat, in order.
  logic row_taken;
  assign row_taken = row_valid && row_ready;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail($sformatf("watchdog at %0d cycles", cycle));

    if (!rst_n) begin
      row_valid <= 1'b0;
      key_ready <= 1'b0;
      expect_q.delete();
    end else begin
      if (row_taken && !flush) expect_q.push_back(expected_beat(row));
      if (row_taken || !row_valid) begin
        if (send_q.size() != 0 && coin(valid_pct)) begin
          row <= send_q.pop_front();
          row_valid <= 1'b1;
        end else begin
          row_valid <= 1'b0;
        end
      end

      if (flush) begin
        if (key_valid) fail("key_valid_o during flush");
        expect_q.delete();
      end else if (key_valid && key_ready) begin
        if (expect_q.size() == 0) fail("output beat without an input beat");
        compare_beat(key, expect_q.pop_front());
        beats_out <= beats_out + 1;
      end
      key_ready <= coin(ready_pct);
    end
  end

  task automatic compare_beat(key_beat_t got, key_beat_t want);
    if (got.valid !== want.valid || got.eos !== want.eos)
      fail($sformatf(
           "beat %0d lanes %b eos %b, expected %b %b",
           beats_out,
           got.valid,
           got.eos,
           want.valid,
           want.eos
           ));
    for (int l = 0; l < Lanes; l++) begin
      if (want.valid[l]) begin
        if (got.rec[l] !== want.rec[l]) begin
          $display("row %0d lane %0d", want.rec[l].row_id, l);
          $display("  key      %h / %h", got.rec[l].key, want.rec[l].key);
          $display("  key_null %b / %b", got.rec[l].key_null, want.rec[l].key_null);
          $display("  hash     %h / %h", got.rec[l].hash, want.rec[l].hash);
          $display("  row_id   %h / %h", got.rec[l].row_id, want.rec[l].row_id);
          $display("  payload  %h / %h", got.rec[l].payload, want.rec[l].payload);
          fail("record differs from the model");
        end
        seen_key[got.rec[l].row_id] = got.rec[l].key;
        checks++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  localparam bit [63:0] F64Special[22] = '{
      64'h0000_0000_0000_0000,  // +0.0
      64'h8000_0000_0000_0000,  // -0.0
      64'h7FF0_0000_0000_0000,  // +inf
      64'hFFF0_0000_0000_0000,  // -inf
      64'h7FF8_0000_0000_0000,  // quiet NaN
      64'h7FF0_0000_0000_0001,  // signalling NaN
      64'hFFF8_0000_0000_0000,  // negative quiet NaN
      64'hFFF0_0000_0000_0001,  // negative signalling NaN
      64'h7FFF_FFFF_FFFF_FFFF,  // NaN with a full payload
      64'h7FF4_0000_0000_0000,  // signalling NaN, high payload bit
      64'h0000_0000_0000_0001,  // smallest denormal
      64'h000F_FFFF_FFFF_FFFF,  // largest denormal
      64'h8000_0000_0000_0001,
      64'h800F_FFFF_FFFF_FFFF,
      64'h0010_0000_0000_0000,  // smallest normal
      64'h8010_0000_0000_0000,
      64'h7FEF_FFFF_FFFF_FFFF,  // largest finite
      64'hFFEF_FFFF_FFFF_FFFF,
      64'h3FF0_0000_0000_0000,  // 1.0
      64'hBFF0_0000_0000_0000,  // -1.0
      64'h3FF0_0000_0000_0001,
      64'hBFF0_0000_0000_0001
  };

  function automatic bit coin(int unsigned pct = 50);
    return $urandom_range(99) < pct;
  endfunction

  function automatic bit [127:0] random_bits(int unsigned bytes);
    bit [127:0] v;
    for (int i = 0; i < 4; i++) v[32*i+:32] = $urandom();
    if (bytes < 16) v &= (128'd1 << (8 * bytes)) - 1;
    return v;
  endfunction

  // Extremes of a W-bit integer: 0, 1, all ones, the top bit alone, all but it
  function automatic bit [127:0] integer_extreme(int unsigned bytes, int unsigned which);
    bit [127:0] ones;
    ones = (128'd1 << (8 * bytes)) - 1;
    case (which)
      0: return 0;
      1: return 1;
      2: return ones;
      3: return 128'd1 << (8 * bytes - 1);
      default: return ones >> 1;
    endcase
  endfunction

  // A raw value of a key column, with extremes, special values and repeats
  function automatic bit [127:0] random_value(key_col_t col);
    int unsigned bytes;
    int unsigned pick;
    bytes = type_bytes(col);
    pick  = $urandom_range(99);
    if (col.col_type == TypeF64) begin
      if (pick < 40) return 128'(F64Special[$urandom_range(21)]);
      if (pick < 60) return 128'($realtobits(real'(int'($urandom_range(20))) - 10.0));
      if (pick < 70) return 128'($realtobits((real'($urandom_range(2000)) - 1000.0) / 8.0));
      return random_bits(8);
    end
    if (pick < 25) return integer_extreme(bytes, $urandom_range(4));
    if (pick < 45) begin
      // small values near zero and near the sign boundary give repeats
      bit [127:0] v;
      v = 128'($urandom_range(7));
      if (coin()) v = ((128'd1 << (8 * bytes)) - 1) - v;
      return v;
    end
    if (col.col_type == TypeBytes && pick < 60) begin
      // shared prefixes with one differing byte
      bit [127:0] v;
      v = 128'h0102_0304_0506_0708_090A_0B0C_0D0E_0F10;
      v[8*$urandom_range(bytes-1)+:8] = 8'($urandom());
      if (bytes < 16) v &= (128'd1 << (8 * bytes)) - 1;
      return v;
    end
    return random_bits(bytes);
  endfunction

  int unsigned next_row_id = 0;
  int unsigned null_pct = 15;

  function automatic row_t random_row();
    row_t r;
    for (int c = 0; c < MaxCols; c++) begin
      r.value[c]   = random_bits(16);
      r.is_null[c] = coin();
    end
    for (int unsigned k = 0; k < spec.cols; k++) begin
      r.value[k]   = random_value(spec.col[k]);
      r.is_null[k] = spec.col[k].nullable && ($urandom_range(99) < null_pct);
      if (r.is_null[k] && coin()) r.value[k] = 0;
    end
    // payload column of up to eight bytes
    r.value[spec.cols] = random_bits(8);
    r.is_null[spec.cols] = $urandom_range(9) == 0;
    r.row_id = next_row_id++;
    return r;
  endfunction

  function automatic void apply_spec();
    keynorm_cfg_t c;
    c = '0;
    c.key_cols_m1 = 2'(spec.cols - 1);
    for (int unsigned k = 0; k < MaxKeyCols; k++) begin
      c.key_type[k] = TypeU8;
      if (k < spec.cols) begin
        c.key_type[k] = spec.col[k].col_type;
        c.key_width_m1[k] = 4'(spec.col[k].width - 1);
        c.nullable[k] = spec.col[k].nullable;
        c.desc[k] = spec.col[k].desc;
        c.nulls_last[k] = spec.col[k].nulls_last;
      end
    end
    c.sort_mode = spec.sort_mode;
    c.payload_en = spec.payload_en;
    c.payload_type = TypeU64;
    c.payload_width_m1 = 4'd7;
    cfg <= c;
  endfunction

  // Queue beats that carry the given rows, with random lane counts
  task automatic queue_rows(row_t rows[$], bit random_eos);
    row_beat_t   beat;
    int unsigned lanes;
    while (rows.size() != 0) begin
      beat = '0;
      for (int l = 0; l < Lanes; l++) beat.row[l] = random_row();
      lanes = $urandom_range(Lanes, 1);
      if (lanes > rows.size()) lanes = rows.size();
      for (int unsigned l = 0; l < lanes; l++) begin
        beat.row[l]   = rows.pop_front();
        beat.valid[l] = 1'b1;
      end
      beat.eos = (rows.size() == 0) ? coin() : (random_eos && coin(2));
      send_q.push_back(beat);
    end
    // the phase ends with an eos beat, here often one without rows
    if (send_q[$].eos == 1'b0) begin
      beat = '0;
      for (int l = 0; l < Lanes; l++) beat.row[l] = random_row();
      beat.eos = 1'b1;
      send_q.push_back(beat);
    end
  endtask

  task automatic wait_idle();
    while (send_q.size() != 0 || row_valid || expect_q.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic set_spec(key_spec_t s);
    wait_idle();
    spec = s;
    @(posedge clk);
    apply_spec();
    repeat (2) @(posedge clk);
  endtask

  task automatic run_rows(int unsigned count);
    row_t rows[$];
    for (int unsigned i = 0; i < count; i++) rows.push_back(random_row());
    queue_rows(rows, 1'b1);
    wait_idle();
  endtask

  function automatic key_col_t make_col(col_type_e t, int unsigned width = 1, bit nullable = 0,
                                        bit desc = 0, bit nulls_last = 0);
    key_col_t c;
    c.col_type = t;
    c.width = (t == TypeBytes) ? width : 1;
    c.nullable = nullable;
    c.desc = desc;
    c.nulls_last = nulls_last;
    return c;
  endfunction

  function automatic int unsigned spec_bytes(key_spec_t s);
    int unsigned n = 0;
    for (int unsigned k = 0; k < s.cols; k++) begin
      n += type_bytes(s.col[k]);
      if (s.sort_mode && s.col[k].nullable) n++;
    end
    return n;
  endfunction

  localparam col_type_e AllTypes[10] = '{
      TypeI8,
      TypeI16,
      TypeI32,
      TypeI64,
      TypeU8,
      TypeU16,
      TypeU32,
      TypeU64,
      TypeF64,
      TypeBytes
  };

  function automatic key_spec_t random_spec(bit sort_mode);
    key_spec_t s;
    do begin
      s.cols = $urandom_range(MaxKeyCols, 1);
      s.sort_mode = sort_mode;
      s.payload_en = coin();
      for (int unsigned k = 0; k < MaxKeyCols; k++) begin
        s.col[k] =
            make_col(AllTypes[$urandom_range(9)], $urandom_range(16, 1), coin(), coin(), coin());
      end
    end while (spec_bytes(
        s
    ) > KeyBytes);
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic crc_run();
    @(posedge clk);
    crc_chunk_en <= 1'b1;
    @(posedge clk);
    crc_chunk_en <= 1'b0;
    crc_sum_en   <= 1'b1;
    @(posedge clk);
    crc_sum_en <= 1'b0;
    @(posedge clk);
  endtask

  function automatic bit [8*32-1:0] pack32(byte_q_t data);
    bit [8*32-1:0] v;
    foreach (data[i]) v[8*(31-i)+:8] = data[i];
    return v;
  endfunction

  task automatic check_crc(string name, bit [31:0] got, bit [31:0] want);
    if (got !== want) fail($sformatf("%s: CRC %h, expected %h", name, got, want));
    checks++;
  endtask

  task automatic test_crc();
    byte_q_t data;

    // Model against the published check values
    check_crc("model 123456789", crc32c(string_bytes("123456789"), 32'hFFFFFFFF), 32'hE3069283);
    data.delete();
    for (int i = 0; i < 32; i++) data.push_back(8'h00);
    check_crc("model 32 zeros", crc32c(data, 32'hFFFFFFFF), 32'h8A9136AA);
    foreach (data[i]) data[i] = 8'hFF;
    check_crc("model 32 ones", crc32c(data, 32'hFFFFFFFF), 32'h62A8AB43);
    foreach (data[i]) data[i] = 8'(i);
    check_crc("model ascending", crc32c(data, 32'hFFFFFFFF), 32'h46DD794E);
    foreach (data[i]) data[i] = 8'(31 - i);
    check_crc("model descending", crc32c(data, 32'hFFFFFFFF), 32'h113FDB5C);

    // Pipelines against the same values
    data = string_bytes("123456789");
    foreach (data[i]) crc9_data[8*(8-i)+:8] = data[i];
    crc_run();
    check_crc("rtl 123456789", crc9_hash, 32'hE3069283);

    data.delete();
    for (int i = 0; i < 32; i++) data.push_back(8'h00);
    crc32_data = pack32(data);
    crc_run();
    check_crc("rtl 32 zeros", crc32_hash, 32'h8A9136AA);
    foreach (data[i]) data[i] = 8'hFF;
    crc32_data = pack32(data);
    crc_run();
    check_crc("rtl 32 ones", crc32_hash, 32'h62A8AB43);
    foreach (data[i]) data[i] = 8'(i);
    crc32_data = pack32(data);
    crc_run();
    check_crc("rtl ascending", crc32_hash, 32'h46DD794E);
    foreach (data[i]) data[i] = 8'(31 - i);
    crc32_data = pack32(data);
    crc_run();
    check_crc("rtl descending", crc32_hash, 32'h113FDB5C);

    // Random 16-byte keys and single bits
    for (int n = 0; n < 400; n++) begin
      data.delete();
      if (n < 128) begin
        for (int i = 0; i < 16; i++) data.push_back(8'h00);
        data[n/8][n%8] = 1'b1;
      end else begin
        for (int i = 0; i < 16; i++) data.push_back(8'($urandom()));
      end
      foreach (data[i]) crc16_data[8*(15-i)+:8] = data[i];
      crc_run();
      check_crc("rtl 16 bytes", crc16_hash, crc32c(data, HashSeed));
    end
  endtask

  // Every special value of each type alone, in join and sort modes
  task automatic test_directed();
    key_spec_t s;
    row_t rows[$];
    row_t r;
    bit [127:0] values[$];
    int unsigned bytes;

    valid_pct = 100;
    ready_pct = 100;
    null_pct  = 20;
    foreach (AllTypes[t]) begin
      for (int unsigned width = 1; width <= ((AllTypes[t] == TypeBytes) ? 16 : 1); width++) begin
        for (int mode = 0; mode < 6; mode++) begin
          s = '{default: '0};
          s.cols = 1;
          s.sort_mode = mode != 0;
          s.payload_en = mode != 5;
          s.col[0] = make_col(AllTypes[t], width, mode != 1, mode == 3 || mode == 4, mode >= 4);
          if (spec_bytes(s) > KeyBytes) continue;
          set_spec(s);

          values.delete();
          bytes = type_bytes(s.col[0]);
          if (AllTypes[t] == TypeF64) begin
            foreach (F64Special[i]) values.push_back(128'(F64Special[i]));
          end else begin
            for (int i = 0; i < 5; i++) values.push_back(integer_extreme(bytes, i));
            values.push_back(
                128'h0102_0304_0506_0708_090A_0B0C_0D0E_0F10 &
                             ((bytes < 16) ? ((128'd1 << (8 * bytes)) - 1) : '1));
          end
          rows.delete();
          foreach (values[i]) begin
            r = random_row();
            r.value[0] = values[i];
            r.is_null[0] = 1'b0;
            rows.push_back(r);
            if (s.col[0].nullable) begin
              r = random_row();
              r.value[0] = values[i];
              r.is_null[0] = 1'b1;
              rows.push_back(r);
            end
          end
          queue_rows(rows, 1'b0);
          wait_idle();
        end
      end
    end

    // Multi-column keys that fill all 16 bytes
    s = '{default: '0};
    s.cols = 2;
    s.col[0] = make_col(TypeI64);
    s.col[1] = make_col(TypeF64, 1, 1);
    set_spec(s);
    run_rows(200);
    s.sort_mode = 1;
    s.col[0] = make_col(TypeI32, 1, 1, 1, 1);
    s.col[1] = make_col(TypeBytes, 11, 0, 1);
    set_spec(s);
    run_rows(200);
    s.cols   = 4;
    s.col[0] = make_col(TypeI8, 1, 1, 0, 1);
    s.col[1] = make_col(TypeU16, 1, 1, 1, 0);
    s.col[2] = make_col(TypeBytes, 3, 1, 1, 1);
    s.col[3] = make_col(TypeU32, 1, 1, 0, 0);
    set_spec(s);
    run_rows(200);
    s.sort_mode = 0;
    set_spec(s);
    run_rows(200);
    s.cols = 4;
    s.sort_mode = 1;
    s.col[0] = make_col(TypeU8, 1, 1, 1, 0);
    s.col[1] = make_col(TypeI16, 1, 1, 0, 1);
    s.col[2] = make_col(TypeI32, 1, 1, 1, 1);
    s.col[3] = make_col(TypeBytes, 5, 0, 1, 0);
    set_spec(s);
    run_rows(200);
  endtask

  task automatic test_random();
    for (int phase = 0; phase < 200; phase++) begin
      set_spec(random_spec(coin()));
      valid_pct = $urandom_range(100, 30);
      ready_pct = $urandom_range(100, 20);
      null_pct  = $urandom_range(40);
      run_rows($urandom_range(300, 1));
    end
  endtask

  // Keys of random rows must sort as the rows' SQL order
  task automatic check_order(int unsigned count);
    row_t rows[$];
    row_t sorted[$];
    bit [127:0] value_a[MaxCols];
    bit [127:0] value_b[MaxCols];
    bit null_a[MaxCols];
    bit null_b[MaxCols];
    int c;
    int pos;
    bit [127:0] key_a;
    bit [127:0] key_b;

    seen_key.delete();
    for (int unsigned i = 0; i < count; i++) rows.push_back(random_row());
    sorted = rows;
    queue_rows(rows, 1'b0);
    wait_idle();

    // insertion sort by the model's comparison of the raw values
    for (int i = 1; i < sorted.size(); i++) begin
      row_t item;
      item = sorted[i];
      pos  = i;
      while (pos > 0) begin
        for (int k = 0; k < MaxCols; k++) begin
          value_a[k] = sorted[pos-1].value[k];
          null_a[k]  = sorted[pos-1].is_null[k];
          value_b[k] = item.value[k];
          null_b[k]  = item.is_null[k];
        end
        if (compare_rows(spec, value_a, null_a, value_b, null_b) <= 0) break;
        sorted[pos] = sorted[pos-1];
        pos--;
      end
      sorted[pos] = item;
    end

    for (int i = 0; i + 1 < sorted.size(); i++) begin
      if (!seen_key.exists(sorted[i].row_id) || !seen_key.exists(sorted[i+1].row_id))
        fail("row missing from the output");
      for (int k = 0; k < MaxCols; k++) begin
        value_a[k] = sorted[i].value[k];
        null_a[k]  = sorted[i].is_null[k];
        value_b[k] = sorted[i+1].value[k];
        null_b[k]  = sorted[i+1].is_null[k];
      end
      c = compare_rows(spec, value_a, null_a, value_b, null_b);
      key_a = seen_key[sorted[i].row_id];
      key_b = seen_key[sorted[i+1].row_id];
      if ((c == 0 && key_a != key_b) || (c < 0 && !(key_a < key_b))) begin
        $display("rows %0d and %0d compare %0d, keys %h %h", sorted[i].row_id, sorted[i+1].row_id,
                 c, key_a, key_b);
        fail("normalized keys do not follow the SQL order");
      end
      checks++;
    end
  endtask

  task automatic test_order();
    key_spec_t s;
    valid_pct = 70;
    ready_pct = 70;
    null_pct  = 15;
    foreach (AllTypes[t]) begin
      for (int mode = 0; mode < 4; mode++) begin
        s = '{default: '0};
        s.cols = 1;
        s.sort_mode = 1;
        s.col[0] = make_col(AllTypes[t], $urandom_range(mode != 0 ? 15 : 16, 1), mode != 0, mode[0],
                            mode[1]);
        set_spec(s);
        check_order(150);
      end
    end
    for (int n = 0; n < 30; n++) begin
      set_spec(random_spec(1'b1));
      check_order(150);
    end
  endtask

  // Flush and reset in mid-traffic, then clean phases
  task automatic test_flush();
    for (int n = 0; n < 40; n++) begin
      row_t rows[$];
      set_spec(random_spec(coin()));
      valid_pct = 90;
      ready_pct = $urandom_range(100, 30);
      for (int i = 0; i < 200; i++) rows.push_back(random_row());
      queue_rows(rows, 1'b1);
      repeat ($urandom_range(30, 2)) @(posedge clk);
      if (n % 2 == 0) begin
        flush <= 1'b1;
        repeat ($urandom_range(4, 1)) @(posedge clk);
        flush <= 1'b0;
      end else begin
        #2 rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(posedge clk);
        if (key_valid || row_ready) fail("ports active in reset");
        rst_n <= 1'b1;
      end
      // traffic after the flush or reset continues with the queued rows
      wait_idle();
      run_rows(100);
    end
  endtask

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "keynorm_random";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    flush = 1'b0;
    crc_chunk_en = 1'b0;
    crc_sum_en = 1'b0;
    crc9_data = '0;
    crc16_data = '0;
    crc32_data = '0;
    cycle = 0;
    checks = 0;
    beats_out = 0;
    valid_pct = 100;
    ready_pct = 100;

    spec = '{default: '0};
    spec.cols = 1;
    spec.col[0] = make_col(TypeU64);
    apply_spec();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test)
      "keynorm_crc": test_crc();
      "keynorm_directed": test_directed();
      "keynorm_random": test_random();
      "keynorm_order": test_order();
      "keynorm_flush": test_flush();
      default: fail($sformatf("unknown test %s", test));
    endcase
    wait_idle();
    if (checks == 0) fail("no checks ran");
    $display("%s: %0d checks, %0d cycles", test, checks, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
