// Page encoder against a separate decoder of the page format
module tb_qae_enc;
  import qae_pkg::*;
  import qae_tb_pkg::*;
  import qae_env_pkg::*;

  qae_mem_store mem;
  qae_page_enc enc;
  int unsigned checked_blocks;
  int unsigned mode_seen[4];
  int unsigned empty_blocks;
  int unsigned null_pages;
  int unsigned choice_checks;

  // Bit reader over host memory, one bit at a time from bit 0 of each word
  longint unsigned rd_addr;
  longint unsigned rd_bit;

  function automatic bit next_bit();
    byte unsigned b;
    b = mem.read8(rd_addr + (rd_bit >> 3));
    next_bit = b[rd_bit[2:0]];
    rd_bit++;
  endfunction

  function automatic bit [127:0] next_bits(int unsigned n);
    bit [127:0] v;
    v = '0;
    for (int unsigned i = 0; i < n; i++) v[i] = next_bit();
    return v;
  endfunction

  function automatic bit [127:0] low_mask(int unsigned w);
    bit [127:0] m;
    m = '0;
    for (int unsigned i = 0; i < w; i++) m[i] = 1'b1;
    return m;
  endfunction

  // Inverse of the sign mapping: even codes are non-negative
  function automatic bit [127:0] unmap(bit [127:0] m, int unsigned w);
    bit [127:0] half;
    half = m >> 1;
    if (m[0]) half = ~half;
    return half & low_mask(w);
  endfunction

  function automatic bit [127:0] map(bit [127:0] v, int unsigned w);
    bit [127:0] twice;
    v &= low_mask(w);
    twice = (v << 1) & low_mask(w);
    return v[w-1] ? (twice ^ low_mask(w)) : twice;
  endfunction

  function automatic int unsigned highest_bit(bit [127:0] v);
    int unsigned d;
    d = 0;
    for (int unsigned i = 0; i < 128; i++) if (v[i]) d = i + 1;
    return d;
  endfunction

  // Least-cost option of the values, lowest number on a tie, recomputed from
  // the rules of the format
  function automatic int unsigned best_option(bit [127:0] v[$], int unsigned w, bit signed_values,
                                              output longint unsigned best_cost);
    bit          [127:0] all_or;
    int unsigned         best;
    bit                  all_equal;
    all_or = '0;
    all_equal = 1'b1;
    for (int i = 0; i < v.size(); i++) begin
      all_or |= signed_values ? map(v[i], w) : v[i];
      if (v[i] != v[0]) all_equal = 1'b0;
    end
    best = 0;
    best_cost = longint'(v.size()) * longint'(highest_bit(all_or));
    if (w > 64) return best;
    if (all_equal && longint'(w) < best_cost) begin
      best = 1;
      best_cost = longint'(w);
    end
    for (int unsigned k = 0; k < w; k++) begin
      longint unsigned cost;
      bit              legal;
      cost  = longint'(w);
      legal = 1'b1;
      for (int i = 1; i < v.size(); i++) begin
        bit [127:0] m;
        m = map((v[i] + (~v[i-1] + 1'b1)) & low_mask(w), w);
        if ((m >> k) > 16) legal = 1'b0;
        else cost += longint'(m >> k) + longint'(k) + 1;
      end
      if (legal && cost < best_cost) begin
        best = 2 + k;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  // Decodes one column stream and compares it with the column
  function automatic void decode_check(qae_column col, bit check_choice, string what);
    longint unsigned       addr;
    longint unsigned       stream_end;
    int unsigned           row;
    int unsigned           w;
    bit              [3:0] expect_width_m1;
    bit                    signed_values;

    addr = col.stream_addr;
    stream_end = col.stream_addr + col.stream_bytes;
    row = 0;
    w = qae_ref_pkg::type_value_bits(col.col_type, col.width);
    expect_width_m1 = (col.col_type == TypeBytes) ? 4'(col.width - 1) : 4'd0;
    signed_values = qae_ref_pkg::type_is_signed(col.col_type);
    if (col.stream_addr[5:0] != 0) qae_fail($sformatf("%s: stream not line aligned", what));

    while (addr < stream_end) begin
      bit              [ 63:0] word0;
      bit              [ 63:0] word1;
      int unsigned             rows;
      int unsigned             values;
      int unsigned             page_bytes;
      bit                      has_nulls;
      bit                      nulls      [$];
      bit              [127:0] page_values[$];
      int unsigned             clear_bits;
      longint unsigned         at;

      word0 = mem.read64(addr);
      word1 = mem.read64(addr + 8);
      if (word0[15:0] != 16'h5150) qae_fail($sformatf("%s: page magic 0x%0x", what, word0[15:0]));
      if (word0[19:16] != 4'(col.col_type))
        qae_fail($sformatf("%s: page type %0d", what, word0[19:16]));
      if (word0[23:20] != expect_width_m1) qae_fail($sformatf("%s: page width_m1", what));
      if (word0[31:25] != 0 || word0[24] && !col.nullable)
        qae_fail($sformatf("%s: page flags 0x%0x", what, word0[31:24]));
      has_nulls = word0[24];
      rows = word0[47:32];
      values = word0[63:48];
      page_bytes = word1[31:0];
      if (rows == 0) qae_fail($sformatf("%s: empty page", what));
      if (word1[63:32] != row)
        qae_fail($sformatf("%s: first_row %0d, expected %0d", what, word1[63:32], row));
      if (page_bytes % 8 != 0 || addr + page_bytes > stream_end)
        qae_fail($sformatf("%s: page length %0d", what, page_bytes));
      at = addr + 16;

      // Null bitmap
      clear_bits = 0;
      for (int unsigned r = 0; r < rows; r++) begin
        bit is_null;
        is_null = 1'b0;
        if (has_nulls) begin
          byte unsigned b;
          b = mem.read8(at + r / 8);
          is_null = b[r%8];
        end
        nulls.push_back(is_null);
        if (!is_null) clear_bits++;
      end
      if (has_nulls) begin
        for (int unsigned r = rows; r < 64 * ((rows + 63) / 64); r++) begin
          byte unsigned b;
          b = mem.read8(at + r / 8);
          if (b[r%8]) qae_fail($sformatf("%s: bitmap bit set past the page rows", what));
        end
        at += 8 * ((rows + 63) / 64);
        null_pages++;
      end
      if (clear_bits != values)
        qae_fail($sformatf("%s: values %0d, bitmap says %0d", what, values, clear_bits));

      // Blocks
      for (int unsigned first = 0; first < values; first += 16) begin
        bit [63:0] header;
        int unsigned mode;
        int unsigned param;
        int unsigned count;
        int unsigned words;
        bit [127:0] block[$];
        longint unsigned used;

        header = mem.read64(at);
        mode   = header[1:0];
        param  = header[9:2];
        count  = header[13:10] + 1;
        words  = header[31:16];
        if (header[15:14] != 0 || header[63:32] != 0)
          qae_fail($sformatf("%s: block reserved bits", what));
        if (count != ((values - first < 16) ? values - first : 16))
          qae_fail($sformatf("%s: block count %0d at value %0d of %0d", what, count, first, values
                   ));
        rd_addr = at + 8;
        rd_bit  = 0;
        case (mode)
          0: begin
            if (param > w) qae_fail($sformatf("%s: packed width %0d", what, param));
            if (param == 0) empty_blocks++;
            for (int unsigned i = 0; i < count; i++) begin
              bit [127:0] m;
              m = next_bits(param);
              block.push_back(signed_values ? unmap(m, w) : m);
            end
          end
          1: begin
            bit [127:0] v;
            if (w > 64) qae_fail($sformatf("%s: constant block of width %0d", what, w));
            v = next_bits(w);
            for (int unsigned i = 0; i < count; i++) block.push_back(v);
          end
          2: begin
            if (w > 64 || param >= w)
              qae_fail($sformatf("%s: Rice k %0d at width %0d", what, param, w));
            block.push_back(next_bits(w));
            for (int unsigned i = 1; i < count; i++) begin
              int unsigned q;
              bit [127:0] m;
              q = 0;
              while (!next_bit()) begin
                q++;
                if (q > 16) qae_fail($sformatf("%s: Rice quotient above 16", what));
              end
              m = (128'(q) << param) | next_bits(param);
              block.push_back((block[i-1] + unmap(m, w)) & low_mask(w));
            end
          end
          default: qae_fail($sformatf("%s: block mode 3", what));
        endcase
        used = rd_bit;
        if (words != (used + 63) / 64)
          qae_fail($sformatf("%s: payload_words %0d for %0d bits", what, words, used));
        while (rd_bit < 64 * longint'(words))
        if (next_bit()) qae_fail($sformatf("%s: padding bit set", what));
        mode_seen[mode]++;
        checked_blocks++;

        if (check_choice) begin
          longint unsigned best_cost;
          int unsigned     best;
          int unsigned     got;
          best = best_option(block, w, signed_values, best_cost);
          got  = (mode == 0) ? 0 : (mode == 1) ? 1 : 2 + param;
          if (got != best)
            qae_fail($sformatf(
                     "%s: block at value %0d uses option %0d, exact choice is %0d",
                     what,
                     first,
                     got,
                     best
                     ));
          if (mode == 0 && longint'(param) * count != best_cost)
            qae_fail($sformatf("%s: packed width %0d is not the bit depth", what, param));
          choice_checks++;
        end
        foreach (block[i]) page_values.push_back(block[i]);
        at += 8 + 8 * longint'(words);
      end
      if (at != addr + page_bytes)
        qae_fail($sformatf("%s: page_bytes %0d, content %0d", what, page_bytes, at - addr));

      // Rows of the page
      begin
        int unsigned next_value;
        next_value = 0;
        for (int unsigned r = 0; r < rows; r++) begin
          if (row + r >= col.value.size())
            qae_fail($sformatf("%s: more rows than the column", what));
          if (nulls[r] != col.is_null[row+r])
            qae_fail($sformatf("%s: row %0d null flag %0d", what, row + r, nulls[r]));
          if (!nulls[r]) begin
            if (page_values[next_value] != (col.value[row+r] & low_mask(w)))
              qae_fail($sformatf(
                       "%s: row %0d decoded 0x%0x, expected 0x%0x",
                       what,
                       row + r,
                       page_values[next_value],
                       col.value[row+r]
                       ));
            next_value++;
          end
        end
      end
      row += rows;
      addr += page_bytes;
    end
    if (addr != stream_end) qae_fail($sformatf("%s: pages overrun the stream", what));
    if (row != col.value.size())
      qae_fail($sformatf("%s: %0d rows decoded of %0d", what, row, col.value.size()));
  endfunction

  // Random value of a column, drawn from one of several shapes
  function automatic bit [127:0] draw(int shape, int unsigned w, int unsigned r, bit [127:0] base);
    bit [127:0] v;
    case (shape)
      0: v = {$urandom, $urandom, $urandom, $urandom};
      1: v = base + 128'(r) * 3 + 128'($urandom_range(2, 0));
      2: v = base;
      3: v = 128'($urandom_range(15, 0));
      4: v = base - 128'(r) * 128'($urandom_range(40, 0));
      5: v = '0;
      default: v = base + 128'($urandom_range(1 << 12, 0)) - 128'(1 << 11);
    endcase
    return v & low_mask(w);
  endfunction

  task automatic run_case(int number, col_type_e col_type, int unsigned width, int shape,
                          int unsigned rows, int unsigned page_rows, int enc_mode, int null_pct);
    qae_column               col;
    int unsigned             w;
    bit              [127:0] base;
    longint unsigned         addr;
    string                   what;

    col = new(col_type, width, null_pct > 0);
    w = qae_ref_pkg::type_value_bits(col_type, width);
    base = {$urandom, $urandom, $urandom, $urandom};
    for (int unsigned r = 0; r < rows; r++) begin
      bit is_null;
      is_null = $urandom_range(99, 0) < null_pct;
      if (null_pct >= 100) is_null = 1'b1;
      col.push(draw(shape, w, r, base), is_null);
    end
    addr = 48'h3000_0000_0000 + 48'h10_0000 * longint'(number);
    enc.always_bitmap = $urandom_range(3, 0) == 0;
    enc.encode(col, mem, addr, page_rows, enc_mode);
    what = $sformatf(
        "case %0d (type %0d width %0d shape %0d rows %0d pages of %0d mode %0d)",
        number,
        col_type,
        width,
        shape,
        rows,
        page_rows,
        enc_mode
    );
    decode_check(col, enc_mode < 0, what);
  endtask

  // Worked example of the format description: four u32 values
  task automatic spec_example();
    bit              [127:0] v         [$];
    longint                  rice;
    longint unsigned         best_cost;
    v = '{128'd1000, 128'd1001, 128'd1003, 128'd1003};
    rice = qae_page_enc::rice_cost(v, 32, 1);
    if (rice != 41) qae_fail($sformatf("example: Rice k=1 costs %0d, expected 41", rice));
    if (qae_page_enc::choose(v, 32, 1'b0, -1) != 0) qae_fail("example: bit-packed not chosen");
    if (best_option(v, 32, 1'b0, best_cost) != 0 || best_cost != 40)
      qae_fail($sformatf("example: reference choice cost %0d", best_cost));
  endtask

  initial begin
    int unsigned seed;
    col_type_e   types  [10];
    int unsigned number;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    mem = new();
    enc = new();
    spec_example();

    types = '{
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
    number = 0;
    foreach (types[t]) begin
      for (int shape = 0; shape < 7; shape++) begin
        int unsigned width;
        int unsigned widths[7];
        widths = '{1, 2, 3, 5, 8, 9, 16};
        width  = (types[t] == TypeBytes) ? widths[shape] : 8;
        run_case(number, types[t], width, shape, $urandom_range(300, 1),
                 (shape == 2) ? 16 : $urandom_range(200, 1), -1, (shape % 3 == 1) ? 25 : 0);
        number++;
        run_case(number, types[t], width, $urandom_range(6, 0), $urandom_range(120, 1),
                 $urandom_range(70, 1), int'($urandom_range(2, 0)), 10);
        number++;
      end
    end

    // Edge shapes: a single row, all nulls, a page of exactly one bitmap word
    run_case(number++, TypeU32, 4, 1, 1, 1, -1, 0);
    run_case(number++, TypeI64, 8, 0, 64, 64, -1, 100);
    run_case(number++, TypeI16, 2, 4, 130, 65, -1, 50);
    run_case(number++, TypeBytes, 16, 0, 40, 1024, -1, 0);
    run_case(number++, TypeU64, 8, 1, 2000, 1024, -1, 0);

    if (mode_seen[0] == 0 || mode_seen[1] == 0 || mode_seen[2] == 0 || empty_blocks == 0 || null_pages == 0)
      qae_fail($sformatf(
               "coverage: modes %0d %0d %0d, width-zero blocks %0d, bitmap pages %0d",
               mode_seen[0],
               mode_seen[1],
               mode_seen[2],
               empty_blocks,
               null_pages
               ));
    $display(
        "enc self-test: %0d cases, %0d blocks (packed %0d, constant %0d, Rice %0d), %0d choices checked",
        number, checked_blocks, mode_seen[0], mode_seen[1], mode_seen[2], choice_checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
