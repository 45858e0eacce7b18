// Host memory, page encoder and firmware model of the top-level testbench
// Classes keep fields that only some tests read, and constructors name their
// arguments after the fields they set.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off DECLFILENAME */
package qae_env_pkg;
  import qae_pkg::*;
  import qae_tb_pkg::*;

  function automatic void qae_fail(string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "%s", msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Sparse host memory seen by the AXI4 memory model and the firmware model
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit              is_write;
    bit [1:0]        resp;
    int              count;
  } mem_err_rule_t;

  typedef struct {
    longint unsigned addr;
    bit              is_write;
    bit [1:0]        resp;
    longint unsigned cycle;
  } mem_err_hit_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } mem_window_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit              is_write;
    bit              hit;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned bursts;
    bit              data_seen;
    longint unsigned data_cycle;
    // Write watches: the cycle of every W beat into the range, and the
    // count of cycles with WREADY offered up to that beat
    longint unsigned w_cycle[$];
    longint unsigned w_offered[$];
    longint unsigned w_bytes;
  } mem_watch_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    bit [1:0]        resp;
    longint unsigned cycle;
  } mem_burst_log_t;

  class qae_mem_store;
    bit              [511:0] line_data[longint unsigned];
    int unsigned             line_reads[longint unsigned];
    int unsigned             line_writes[longint unsigned];
    longint unsigned         line_aw_cycle[longint unsigned];
    longint unsigned         line_b_cycle[longint unsigned];

    // Timing of the memory model. Ready and valid figures are the
    // percentage of cycles in which the model offers the signal.
    int unsigned             rd_latency                           = 200;
    int unsigned             wr_latency                           = 200;
    int unsigned             ar_ready_pct                         = 90;
    int unsigned             aw_ready_pct                         = 90;
    int unsigned             w_ready_pct                          = 90;
    int unsigned             r_valid_pct                          = 90;
    int unsigned             b_valid_pct                          = 90;
    bit                      reorder                              = 1'b1;
    bit                      interleave                           = 1'b1;
    longint unsigned         cycle                                = 0;

    // The unit testbench of qae_axi also holds the engine to one
    // outstanding write burst per ID, and fails read beats by their own
    // address, so that a range can end inside a burst
    bit                      unique_write_ids                     = 1'b0;
    bit                      beat_errors                          = 1'b0;

    // Burst logs: every AR and AW, failed bursts, B responses
    mem_burst_log_t          ar_log                          [$];
    mem_burst_log_t          aw_log                          [$];
    mem_burst_log_t          rd_err_log                      [$];
    mem_burst_log_t          wr_err_log                      [$];
    mem_burst_log_t          b_log                           [$];
    bit              [1:0]   rd_resp_sent[longint unsigned];
    longint unsigned         rd_done_cycle[longint unsigned];
    int unsigned             line_stored[longint unsigned];

    // Fault injection, write windows and address watches
    mem_err_rule_t           err_rules                       [$];
    mem_err_hit_t            err_hits                        [$];
    mem_window_t             allowed                         [$];
    longint unsigned         writes_outside                  [$];
    mem_watch_t              watches                         [$];

    // Protocol errors are fatal unless a self-test expects them
    bit                      expect_protocol_errors               = 1'b0;
    int unsigned             protocol_errors                      = 0;
    string                   last_protocol_error                  = "";

    // Traffic counters
    longint unsigned         rd_bursts                            = 0;
    longint unsigned         wr_bursts                            = 0;
    longint unsigned         r_beats                              = 0;
    longint unsigned         w_beats                              = 0;
    longint unsigned         wready_cycles                        = 0;

    // One latency for both directions and one figure for every ready and
    // for the response valids
    function void set_timing(int unsigned latency, int unsigned ready_pct,
                             int unsigned valid_pct = 90);
      rd_latency   = latency;
      wr_latency   = latency;
      ar_ready_pct = ready_pct;
      aw_ready_pct = ready_pct;
      w_ready_pct  = ready_pct;
      r_valid_pct  = valid_pct;
      b_valid_pct  = valid_pct;
    endfunction

    function void clear_logs();
      ar_log.delete();
      aw_log.delete();
      rd_err_log.delete();
      wr_err_log.delete();
      b_log.delete();
      rd_resp_sent.delete();
      rd_done_cycle.delete();
      line_stored.delete();
    endfunction

    // Unwritten memory reads as a fixed pattern of its address, so that a
    // consumer that relies on zero padding or stale bytes shows up.
    function byte unsigned background(longint unsigned addr);
      longint unsigned h;
      h = addr * 64'h9E37_79B9_7F4A_7C15;
      return byte'(h[47:40] ^ h[23:16]);
    endfunction

    function bit [511:0] background_line(longint unsigned line_addr);
      bit [511:0] v;
      for (int i = 0; i < 64; i++) v[8*i+:8] = background(line_addr + longint'(i));
      return v;
    endfunction

    function bit [511:0] read_line(longint unsigned addr);
      longint unsigned line;
      line = addr >> 6;
      if (line_data.exists(line)) return line_data[line];
      return background_line(line << 6);
    endfunction

    function void write_line(longint unsigned addr, bit [511:0] v);
      line_data[addr>>6] = v;
    endfunction

    function void write_strb(longint unsigned addr, bit [511:0] v, bit [63:0] strb);
      bit [511:0] old;
      old = read_line(addr);
      for (int i = 0; i < 64; i++) if (strb[i]) old[8*i+:8] = v[8*i+:8];
      line_data[addr>>6] = old;
    endfunction

    function void write8(longint unsigned addr, byte unsigned b);
      bit [511:0] v;
      v = read_line(addr);
      v[8*addr[5:0]+:8] = b;
      line_data[addr>>6] = v;
    endfunction

    function byte unsigned read8(longint unsigned addr);
      bit [511:0] v;
      v = read_line(addr);
      return v[8*addr[5:0]+:8];
    endfunction

    function void write64(longint unsigned addr, bit [63:0] v);
      if (addr[2:0] == 3'd0) begin
        bit [511:0] line;
        line = read_line(addr);
        line[8*addr[5:0]+:64] = v;
        line_data[addr>>6] = line;
      end else begin
        for (int i = 0; i < 8; i++) write8(addr + longint'(i), v[8*i+:8]);
      end
    endfunction

    function bit [63:0] read64(longint unsigned addr);
      bit [63:0] v;
      if (addr[2:0] == 3'd0) begin
        bit [511:0] line;
        line = read_line(addr);
        return line[8*addr[5:0]+:64];
      end
      for (int i = 0; i < 8; i++) v[8*i+:8] = read8(addr + longint'(i));
      return v;
    endfunction

    // Error rules cover [lo, hi). A count of -1 keeps the rule forever.
    function void add_error(longint unsigned lo, longint unsigned hi, bit is_write, bit [1:0] resp,
                            int count = -1);
      mem_err_rule_t rule;
      rule.lo = lo;
      rule.hi = hi;
      rule.is_write = is_write;
      rule.resp = resp;
      rule.count = count;
      err_rules.push_back(rule);
    endfunction

    function void clear_errors();
      err_rules.delete();
    endfunction

    // Response of one read beat under the rules without a count
    function bit [1:0] beat_resp(longint unsigned line_addr);
      foreach (err_rules[i])
        if (!err_rules[i].is_write && err_rules[i].count < 0 && line_addr < err_rules[i].hi &&
            line_addr + 64 > err_rules[i].lo)
          return err_rules[i].resp;
      return AxiRespOkay;
    endfunction

    // Bursts a counted rule may still fail
    function int err_rule_left(int index);
      return err_rules[index].count;
    endfunction

    // Response of a burst over [addr, addr + bytes), charging the first rule
    // that matches
    function bit [1:0] burst_resp(longint unsigned addr, int unsigned bytes, bit is_write);
      foreach (err_rules[i]) begin
        if (err_rules[i].is_write == is_write && err_rules[i].count != 0 &&
            addr < err_rules[i].hi && addr + longint'(bytes) > err_rules[i].lo) begin
          mem_err_hit_t hit;
          if (err_rules[i].count > 0) err_rules[i].count--;
          hit.addr = addr;
          hit.is_write = is_write;
          hit.resp = err_rules[i].resp;
          hit.cycle = cycle;
          err_hits.push_back(hit);
          return err_rules[i].resp;
        end
      end
      return AxiRespOkay;
    endfunction

    function void allow_write(longint unsigned lo, longint unsigned hi);
      mem_window_t window;
      window.lo = lo;
      window.hi = hi;
      allowed.push_back(window);
    endfunction

    function void clear_allowed();
      allowed.delete();
    endfunction

    function void check_write_beat(longint unsigned line_addr);
      foreach (allowed[i])
      if (line_addr >= allowed[i].lo && line_addr + 64 <= allowed[i].hi) return;
      writes_outside.push_back(line_addr);
    endfunction

    function int add_watch(longint unsigned lo, longint unsigned hi, bit is_write);
      mem_watch_t watch;
      watch.lo = lo;
      watch.hi = hi;
      watch.is_write = is_write;
      watch.hit = 1'b0;
      watch.first_cycle = 0;
      watch.last_cycle = 0;
      watch.bursts = 0;
      watch.data_seen = 1'b0;
      watch.data_cycle = 0;
      watch.w_bytes = 0;
      watches.push_back(watch);
      return watches.size() - 1;
    endfunction

    function void note_burst(longint unsigned addr, int unsigned bytes, bit is_write);
      foreach (watches[i]) begin
        if (watches[i].is_write == is_write && addr < watches[i].hi &&
            addr + longint'(bytes) > watches[i].lo) begin
          if (!watches[i].hit) watches[i].first_cycle = cycle;
          watches[i].hit = 1'b1;
          watches[i].last_cycle = cycle;
          watches[i].bursts++;
        end
      end
    endfunction

    // W beat of a line, known once its burst is paired with its address
    function void note_w_beat(longint unsigned line_addr, longint unsigned beat_cycle,
                              longint unsigned offered, int unsigned strobed = 0);
      foreach (watches[i]) begin
        if (watches[i].is_write && line_addr < watches[i].hi && line_addr + 64 > watches[i].lo)
        begin
          watches[i].w_cycle.push_back(beat_cycle);
          watches[i].w_offered.push_back(offered);
          watches[i].w_bytes += longint'(strobed);
        end
      end
    endfunction

    // First R beat or B response that touches a watched range
    function void note_data(longint unsigned line_addr, bit is_write);
      foreach (watches[i]) begin
        if (watches[i].is_write == is_write && !watches[i].data_seen && line_addr < watches[i].hi &&
            line_addr + 64 > watches[i].lo) begin
          watches[i].data_seen  = 1'b1;
          watches[i].data_cycle = cycle;
        end
      end
    endfunction

    function void protocol_error(string msg);
      protocol_errors++;
      last_protocol_error = msg;
      if (!expect_protocol_errors) qae_fail($sformatf("AXI4 protocol: %s", msg));
    endfunction

    // Lines of [lo, hi) that the engine wrote
    function int unsigned lines_written(longint unsigned lo, longint unsigned hi);
      int unsigned count = 0;
      for (longint unsigned line = lo >> 6; line < (hi + 63) >> 6; line++)
      if (line_writes.exists(line)) count++;
      return count;
    endfunction

    function int unsigned lines_read(longint unsigned lo, longint unsigned hi);
      int unsigned count = 0;
      for (longint unsigned line = lo >> 6; line < (hi + 63) >> 6; line++)
      if (line_reads.exists(line)) count += line_reads[line];
      return count;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Page encoder
  // ---------------------------------------------------------------------------

  class qae_page_enc;
    // Write a bitmap in every page of a nullable column, not only where a
    // page holds nulls
    bit                 always_bitmap     = 1'b0;
    // Blocks written per mode, for coverage reports
    int unsigned        mode_count   [3];

    bit          [63:0] words        [$];
    int unsigned        bit_pos;

    static function int unsigned width_bits(col_type_e col_type, int unsigned width);
      return qae_ref_pkg::type_value_bits(col_type, width);
    endfunction

    static function bit [127:0] mask(int unsigned w);
      return (w >= 128) ? '1 : ((128'd1 << w) - 128'd1);
    endfunction

    static function bit [127:0] zigzag(bit [127:0] v, int unsigned w);
      bit [127:0] m;
      m = mask(w);
      v &= m;
      return ((v << 1) & m) ^ (v[w-1] ? m : '0);
    endfunction

    static function int unsigned depth(bit [127:0] v);
      for (int i = 127; i >= 0; i--) if (v[i]) return i + 1;
      return 0;
    endfunction

    // Append n bits (n <= 64) to the payload stream
    function void put(bit [63:0] v, int unsigned n);
      int unsigned offset;
      if (n == 0) return;
      if (n < 64) v &= (64'd1 << n) - 64'd1;
      offset = bit_pos % 64;
      if (offset == 0) words.push_back(64'd0);
      words[words.size()-1] |= v << offset;
      if (offset + n > 64) words.push_back(v >> (64 - offset));
      bit_pos += n;
    endfunction

    function void put_wide(bit [127:0] v, int unsigned n);
      if (n > 64) begin
        put(v[63:0], 64);
        put(v[127:64], n - 64);
      end else begin
        put(v[63:0], n);
      end
    endfunction

    // Cost in bits of Rice parameter k, or -1 when a quotient exceeds the bound
    static function longint rice_cost(bit [127:0] v[$], int unsigned w, int unsigned k);
      longint cost;
      cost = longint'(w);
      for (int i = 1; i < v.size(); i++) begin
        bit [127:0] m;
        bit [127:0] q;
        m = zigzag((v[i] - v[i-1]) & mask(w), w);
        q = m >> k;
        if (q > 128'(RiceMaxQuotient)) return -1;
        cost += longint'(q) + 1 + longint'(k);
      end
      return cost;
    endfunction

    // Option number of the exact choice: 0 bit-packed, 1 constant, 2 + k Rice.
    // enc_mode 0, 1 or 2 forces that mode where it is legal.
    static function int unsigned choose(bit [127:0] v[$], int unsigned w, bit is_signed,
                                        int enc_mode);
      bit     [127:0] all_or;
      bit             same;
      longint         best_cost;
      int             best;
      longint         best_rice_cost;
      int             best_rice;

      all_or = '0;
      same   = 1'b1;
      foreach (v[i]) begin
        all_or |= is_signed ? zigzag(v[i], w) : (v[i] & mask(w));
        if ((v[i] & mask(w)) != (v[0] & mask(w))) same = 1'b0;
      end
      best = 0;
      best_cost = longint'(v.size()) * longint'(depth(all_or));
      best_rice = -1;
      best_rice_cost = -1;
      if (w <= 64) begin
        if (same && longint'(w) < best_cost) begin
          best = 1;
          best_cost = longint'(w);
        end
        for (int unsigned k = 0; k < w; k++) begin
          longint cost;
          cost = rice_cost(v, w, k);
          if (cost < 0) continue;
          if (best_rice < 0 || cost < best_rice_cost) begin
            best_rice = 2 + int'(k);
            best_rice_cost = cost;
          end
          if (cost < best_cost) begin
            best = 2 + int'(k);
            best_cost = cost;
          end
        end
      end
      if (enc_mode == 0) return 0;
      if (enc_mode == 1 && w <= 64 && same) return 1;
      if (enc_mode == 2 && best_rice >= 0) return unsigned'(best_rice);
      return unsigned'(best);
    endfunction

    function void encode_block(bit [127:0] v[$], int unsigned w, bit is_signed, int enc_mode);
      int unsigned option;
      int unsigned header_at;
      blk_hdr_t    header;
      int unsigned param;

      option = choose(v, w, is_signed, enc_mode);
      header_at = words.size();
      words.push_back(64'd0);
      bit_pos = 0;
      header = '0;
      header.count_m1 = 4'(v.size() - 1);
      if (option == 0) begin
        bit [127:0] all_or;
        all_or = '0;
        foreach (v[i]) all_or |= is_signed ? zigzag(v[i], w) : (v[i] & mask(w));
        param = depth(all_or);
        header.mode = BlkPacked;
        foreach (v[i]) put_wide(is_signed ? zigzag(v[i], w) : (v[i] & mask(w)), param);
      end else if (option == 1) begin
        param = 0;
        header.mode = BlkConst;
        put_wide(v[0] & mask(w), w);
      end else begin
        param = option - 2;
        header.mode = BlkRice;
        put_wide(v[0] & mask(w), w);
        for (int i = 1; i < v.size(); i++) begin
          bit [127:0] m;
          int unsigned q;
          m = zigzag((v[i] - v[i-1]) & mask(w), w);
          q = int'(m >> param);
          put(64'd0, q);
          put(64'd1, 1);
          put_wide(m, param);
        end
      end
      mode_count[header.mode]++;
      header.param = 8'(param);
      header.payload_words = 16'(words.size() - header_at - 1);
      words[header_at] = 64'(header);
    endfunction

    // Lays the column out as pages from addr and sets its stream address and
    // length. Pages hold page_rows rows except the last, or with random_rows
    // a count drawn for each page from 1 to page_rows.
    function void encode(qae_column col, qae_mem_store mem, longint unsigned addr,
                         int unsigned page_rows, int enc_mode, bit random_rows = 1'b0);
      int unsigned rows;
      int unsigned w;
      bit          is_signed;
      int unsigned stream_words;
      int unsigned page_n;

      rows = col.value.size();
      w = width_bits(col.col_type, col.width);
      is_signed = qae_ref_pkg::type_is_signed(col.col_type);
      stream_words = 0;
      col.reread_first.delete();
      col.reread_last.delete();
      if (page_rows == 0 || page_rows > 65535) qae_fail($sformatf("page_rows %0d", page_rows));

      for (int unsigned first = 0; first < rows; first += page_n) begin
        bit                  any_null;
        bit                  has_nulls;
        bit          [127:0] vals      [$];
        bit          [127:0] block     [$];
        page_hdr_t           header;

        page_n = random_rows ? $urandom_range(page_rows, 1) : page_rows;
        if (page_n > rows - first) page_n = rows - first;
        any_null = 1'b0;
        for (int unsigned r = first; r < first + page_n; r++) begin
          if (col.is_null[r]) any_null = 1'b1;
          else vals.push_back(col.value[r]);
        end
        if (any_null && !col.nullable) qae_fail("null value in a column that is not nullable");
        has_nulls = col.nullable && (any_null || always_bitmap);

        words.delete();
        words.push_back(64'd0);
        words.push_back(64'd0);
        if (has_nulls) begin
          for (int unsigned b = 0; b < (page_n + 63) / 64; b++) begin
            bit [63:0] bitmap;
            bitmap = '0;
            for (int unsigned i = 0; i < 64 && b * 64 + i < page_n; i++)
            bitmap[i] = col.is_null[first+b*64+i];
            words.push_back(bitmap);
          end
        end
        for (int unsigned i = 0; i < vals.size(); i += BlockValues) begin
          block.delete();
          for (int unsigned j = i; j < i + BlockValues && j < vals.size(); j++)
          block.push_back(vals[j]);
          encode_block(block, w, is_signed, enc_mode);
        end

        header = '0;
        header.magic = PageMagic;
        header.col_type = col.col_type;
        header.width_m1 = (col.col_type == TypeBytes) ? 4'(col.width - 1) : col.width_field;
        header.has_nulls = has_nulls;
        header.rows = 16'(page_n);
        header.values = 16'(vals.size());
        header.page_bytes = 32'(8 * words.size());
        header.first_row = 32'(first);
        words[0] = header[63:0];
        words[1] = header[127:64];
        foreach (words[i]) mem.write64(addr + 8 * longint'(stream_words + i), words[i]);
        if (has_nulls && page_n > 64 * 64) begin
          longint unsigned late;
          late = addr + 8 * longint'(stream_words + 2 + 64);
          col.reread_first.push_back(late >> 6);
          col.reread_last.push_back((addr + 8 * longint'(stream_words + 2 + (page_n + 63) / 64) - 1)
                                    >> 6);
        end
        stream_words += words.size();
      end
      col.stream_addr  = addr;
      col.stream_bytes = 8 * stream_words;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Firmware model
  // ---------------------------------------------------------------------------

  // One descriptor placed on a ring, and what came back for it
  class qae_sub;
    int              q         = -1;
    int unsigned     idx       = 0;
    qae_job          job;
    job_desc_t       desc;
    longint unsigned build_td  = 0;
    longint unsigned probe_td  = 0;
    longint unsigned out_base  = 0;
    int unsigned     out_lines = 0;
    longint unsigned scratch_base = 0;
    int unsigned     scratch_lines = 0;
    longint unsigned pred_addr = 0;
    int              out_watch = -1;
    int              scratch_watch = -1;
    int unsigned     rec_bytes = 0;
    int unsigned     ncpl      = 0;
    bit              done      = 1'b0;
    bit              lost      = 1'b0;
    cpl_rec_t        cpl;
    longint unsigned cpl_cycle = 0;
  endclass

  function automatic int unsigned record_bytes(opcode_e op, int unsigned fmt);
    if (op == OpSort) return (fmt == 0) ? 32 : (fmt == 1) ? 16 : 4;
    if (op inside {OpJoinSemi, OpJoinAnti, OpJoinNotIn}) return 4;
    return (fmt == 1) ? 16 : 8;
  endfunction

  class qae_fw;
    virtual qae_axil_if        axil;
    qae_mem_store              mem;
    qae_page_enc               enc;

    // Host memory plan: completion ring, one ring region per queue, then a heap
    longint unsigned           region_base;
    longint unsigned           cpl_base;
    longint unsigned           ring_base        [NumQueues];
    longint unsigned           heap_next;
    int unsigned               cpl_log2                      = 6;
    int unsigned               ring_log2        [NumQueues];
    int unsigned               ring_log2_default             = 6;

    // Firmware copies of the pointers it owns
    int unsigned               cpl_head                      = 0;
    int unsigned               tail             [NumQueues];
    bit                 [31:0] irq_enable                    = 32'h3;

    // Read the completion ring while waiting. Tests that fill the ring on
    // purpose turn this off and call drain() themselves.
    bit                        auto_drain                    = 1'b1;
    bit                        verbose                       = 1'b0;
    bit                        draining                      = 1'b0;
    int unsigned               poll_cycles                   = 32;
    // Performance tests watch the W beats into the regions of each job
    bit                        watch_writes                  = 1'b0;
    int unsigned               tag_next                      = 32'h100;

    qae_sub                    by_key[int];
    qae_sub                    subs             [        $];
    cpl_rec_t                  cpl_log          [        $];

    function new(virtual qae_axil_if axil, qae_mem_store mem,
                 longint unsigned region_base = 48'h7A00_0000_0000);
      this.axil = axil;
      this.mem = mem;
      this.region_base = region_base;
      enc = new();
      reset_state();
    endfunction

    // Forget everything the engine held, as after a reset
    function void reset_state();
      cpl_base = region_base;
      for (int q = 0; q < NumQueues; q++) begin
        ring_base[q] = region_base + 64'h40_0000 * longint'(q + 1);
        ring_log2[q] = ring_log2_default;
        tail[q] = 0;
      end
      if (heap_next < region_base + 64'h1000_0000) heap_next = region_base + 64'h1000_0000;
      cpl_head = 0;
      by_key.delete();
      mem.clear_allowed();
    endfunction

    static function int key_of(int q, int unsigned idx);
      return q * 65536 + int'(idx);
    endfunction

    function int unsigned queue_reg(int q, logic [6:0] offset);
      return int'(RegQueueBase) + QueueStride * unsigned'(q) + int'(offset);
    endfunction

    // Heap space, line aligned, with a random gap so that streams start at
    // varying places relative to 4 KB boundaries
    function longint unsigned alloc(longint unsigned bytes, int unsigned align = 64);
      longint unsigned addr;
      heap_next += 64 * longint'($urandom_range(3, 0));
      addr = (heap_next + longint'(align) - 1) & ~(longint'(align) - 1);
      heap_next = addr + ((bytes + 63) & ~64'd63);
      return addr;
    endfunction

    // -------------------------------------------------------------------------
    // Registers
    // -------------------------------------------------------------------------

    task reg_write(int unsigned addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit ok;
      axil.write(addr, data, strb, ok);
      if (!ok) qae_fail($sformatf("register write 0x%03x failed", addr));
    endtask

    task reg_read(int unsigned addr, output bit [31:0] data);
      bit ok;
      axil.read(addr, data, ok);
      if (!ok) qae_fail($sformatf("register read 0x%03x failed", addr));
    endtask

    // High, low and high again, so a completion landing between the halves
    // is seen
    task reg_read64(int unsigned addr_lo, output bit [63:0] data);
      bit [31:0] high;
      bit [31:0] low;
      bit [31:0] high_again;
      reg_read(addr_lo + 4, high);
      reg_read(addr_lo, low);
      reg_read(addr_lo + 4, high_again);
      if (high != high_again) reg_read(addr_lo, low);
      data = {high_again, low};
    endtask

    task wait_cycles(int unsigned n);
      repeat (n) @(posedge axil.clk_i);
    endtask

    task init(int cpl_log2 = 6);
      bit [31:0] value;
      this.cpl_log2 = cpl_log2;
      reg_write(RegCtrl, 32'd0);
      do begin
        reg_read(RegStatus, value);
      end while (value[0]);
      reg_write(RegCplBaseLo, cpl_base[31:0]);
      reg_write(RegCplBaseHi, {16'd0, cpl_base[47:32]});
      reg_write(RegCplSize, cpl_log2);
      cpl_head = 0;
      mem.allow_write(cpl_base, cpl_base + 64 * (longint'(1) << cpl_log2));
      for (int q = 0; q < NumQueues; q++) setup_queue(q, ring_log2[q]);
      reg_write(RegIrqEnable, irq_enable);
      reg_write(RegCtrl, 32'd1 << CtrlEnableBit);
    endtask

    task setup_queue(int q, int unsigned log2_size, int unsigned weight = 1);
      bit [31:0] value;
      reg_write(queue_reg(q, QRegCtrl), 32'd0);
      do begin
        reg_read(queue_reg(q, QRegStatus), value);
      end while (value[1]);
      ring_log2[q] = log2_size;
      reg_write(queue_reg(q, QRegBaseLo), ring_base[q][31:0]);
      reg_write(queue_reg(q, QRegBaseHi), {16'd0, ring_base[q][47:32]});
      reg_write(queue_reg(q, QRegSize), log2_size);
      tail[q] = 0;
      reg_write(queue_reg(q, QRegWeight), weight);
      reg_write(queue_reg(q, QRegCtrl), 32'd1 << QCtrlEnableBit);
    endtask

    // -------------------------------------------------------------------------
    // Descriptors
    // -------------------------------------------------------------------------

    function longint unsigned encode_column(qae_column col, int unsigned page_rows, int enc_mode,
                                            bit random_rows = 1'b0);
      longint unsigned addr;
      addr = alloc(0);
      enc.encode(col, mem, addr, page_rows, enc_mode, random_rows);
      heap_next = addr + ((longint'(col.stream_bytes) + 63) & ~64'd63);
      return addr;
    endfunction

    function void write_table_desc(longint unsigned addr, table_desc_t td);
      bit [2047:0] bits;
      bits = td;
      for (int i = 0; i < 4; i++) mem.write_line(addr + 64 * longint'(i), bits[512*i+:512]);
    endfunction

    function table_desc_t read_table_desc(longint unsigned addr);
      bit [2047:0] bits;
      for (int i = 0; i < 4; i++) bits[512*i+:512] = mem.read_line(addr + 64 * longint'(i));
      return table_desc_t'(bits);
    endfunction

    // Encodes every column of the table and writes its table descriptor
    function longint unsigned place_table(qae_table t, int unsigned page_rows, int enc_mode,
                                          bit random_rows = 1'b0);
      table_desc_t     td;
      longint unsigned addr;
      td = '0;
      td.rows = t.rows();
      td.num_cols = 4'(t.cols.size());
      foreach (t.cols[c]) begin
        if (t.cols[c].value.size() != t.rows())
          qae_fail($sformatf("table %s column %0d rows", t.name, c));
        void'(encode_column(t.cols[c], page_rows, enc_mode, random_rows));
        td.col[c].addr = t.cols[c].stream_addr;
        td.col[c].col_type = t.cols[c].col_type;
        td.col[c].width_m1 = (t.cols[c].col_type == TypeBytes) ? 4'(t.cols[c].width - 1) :
            t.cols[c].width_field;
        td.col[c].nullable = t.cols[c].nullable;
        td.col[c].bytes = t.cols[c].stream_bytes;
        td.col[c].rows = t.rows();
      end
      addr = alloc(256, 256);
      write_table_desc(addr, td);
      return addr;
    endfunction

    // Worst-case result count of a job
    static function longint unsigned max_results(qae_job job);
      longint unsigned b;
      longint unsigned p;
      b = (job.build == null) ? 0 : job.build.rows();
      p = (job.probe == null) ? 0 : job.probe.rows();
      case (job.op)
        OpJoinInner:                         return p * b;
        OpJoinLeftOuter:                     return p * b + p;
        OpJoinRightOuter:                    return p * b + b;
        OpJoinFullOuter:                     return p * b + p + b;
        OpJoinSemi, OpJoinAnti, OpJoinNotIn: return p;
        default:                             return b;
      endcase
    endfunction

    // Lays out tables, output region and descriptor of a job without placing
    // it on a ring, so a test can still change the descriptor
    function qae_sub prepare(qae_job job);
      qae_sub          sub;
      job_desc_t       d;
      longint unsigned results;

      sub = new();
      sub.job = job;
      if (job.tag == 0) begin
        job.tag = tag_next;
        tag_next++;
      end
      sub.build_td = place_table(job.build, job.page_rows, job.enc_mode, job.page_rows_random);
      if (job.probe == null) sub.probe_td = 0;
      else if (job.probe == job.build) sub.probe_td = sub.build_td;
      else
        sub.probe_td = place_table(job.probe, job.page_rows, job.enc_mode, job.page_rows_random);

      sub.rec_bytes = record_bytes(job.op, job.fmt);
      results = max_results(job);
      sub.out_lines = job.out_lines;
      if (sub.out_lines == 0) sub.out_lines = int'((results * sub.rec_bytes + 63) / 64) + 1;
      sub.out_base = alloc(64 * longint'(sub.out_lines));
      mem.allow_write(sub.out_base, sub.out_base + 64 * longint'(sub.out_lines));

      // Scratch for runs of a sort or partitions of a join, when asked for
      sub.scratch_lines = job.scratch_lines;
      if (sub.scratch_lines == 0 && job.op == OpSort) sub.scratch_lines = job.build.rows() + 256;
      if (sub.scratch_lines != 0) begin
        sub.scratch_base = alloc(64 * longint'(sub.scratch_lines), 4096);
        mem.allow_write(sub.scratch_base, sub.scratch_base + 64 * longint'(sub.scratch_lines));
      end

      // Scratch writes are always watched, because bytes_written of a job
      // that spills must equal its records plus the bytes strobed into scratch
      if (watch_writes)
        sub.out_watch = mem.add_watch(sub.out_base, sub.out_base + 64 * longint'(sub.out_lines),
                                      1'b1);
      if (sub.scratch_lines != 0)
        sub.scratch_watch = mem.add_watch(
            sub.scratch_base, sub.scratch_base + 64 * longint'(sub.scratch_lines), 1'b1);

      // Predicate block, four 16-byte entries
      if (job.pred.size() != 0) begin
        sub.pred_addr = alloc(64);
        for (int i = 0; i < MaxPreds; i++) begin
          pred_entry_t entry;
          entry = '0;
          if (i < job.pred.size()) begin
            entry.col = 4'(job.pred[i].col);
            entry.side = job.pred[i].side;
            entry.op = job.pred[i].op;
            entry.constant = job.pred[i].constant;
          end
          mem.write64(sub.pred_addr + 16 * longint'(i), entry[63:0]);
          mem.write64(sub.pred_addr + 16 * longint'(i) + 8, entry[127:64]);
        end
      end

      d = '0;
      d.opcode = job.op;
      d.fmt = 2'(job.fmt);
      d.bloom = job.bloom;
      d.capacity = 16'(job.capacity);
      d.fan_in = 8'(job.fan_in);
      d.tag = job.tag;
      d.build_table = sub.build_td;
      d.probe_table = sub.probe_td;
      d.out_base = sub.out_base;
      d.out_lines = sub.out_lines;
      d.key_cols_m1 = 2'(job.key_cols - 1);
      for (int k = 0; k < MaxKeyCols; k++) begin
        if (k < job.key_cols) begin
          d.build_key_col[k] = 4'(job.build_key_col[k]);
          d.probe_key_col[k] = 4'(job.probe_key_col[k]);
          d.key_type[k] = job.key_type[k];
          d.key_width_m1[k] = (job.key_type[k] == TypeBytes) ? 4'(job.key_width[k] - 1) :
              job.key_width_field[k];
          d.desc[k] = job.desc[k];
          d.nulls_last[k] = job.nulls_last[k];
        end
      end
      d.payload_en = job.payload_en;
      d.payload_col = 4'(job.payload_col);
      d.topk = job.topk;
      d.scratch_base = sub.scratch_base;
      d.scratch_lines = sub.scratch_lines;
      d.pred_addr = sub.pred_addr;
      d.pred_count = 3'(job.pred.size());
      sub.desc = d;
      return sub;
    endfunction

    // Writes the descriptor at the queue's tail and rings the doorbell
    task place(int q, qae_sub sub, output int ring_index, input bit doorbell = 1'b1);
      int unsigned size;
      bit [31:0] head;
      size = 1 << ring_log2[q];
      forever begin
        reg_read(queue_reg(q, QRegHead), head);
        if ((tail[q] + 1) % size != head[15:0] % size) break;
        if (auto_drain) drain();
        wait_cycles(poll_cycles);
      end
      sub.q = q;
      sub.idx = tail[q];
      sub.done = 1'b0;
      sub.ncpl = 0;
      mem.write_line(ring_base[q] + 64 * longint'(sub.idx), sub.desc);
      by_key[key_of(q, sub.idx)] = sub;
      subs.push_back(sub);
      tail[q] = (tail[q] + 1) % size;
      ring_index = int'(sub.idx);
      if (verbose) log_place(sub);
      if (doorbell) ring_doorbell(q);
    endtask

    // One line per job, with the keys of small tables, for failure reports
    function void log_place(qae_sub sub);
      string keys;
      $display("[%0d] place queue %0d index %0d tag 0x%0x opcode %0d fmt %0d", mem.cycle, sub.q,
               sub.idx, sub.desc.tag, sub.desc.opcode, sub.desc.fmt);
      for (int side = 0; side < 2; side++) begin
        qae_table t;
        t = (side == 0) ? sub.job.build : sub.job.probe;
        if (t == null || t.cols.size() == 0) continue;
        keys = "";
        for (int r = 0; r < t.rows() && r < 32; r++) begin
          int c;
          c = int'((side == 0) ? sub.job.build_key_col[0] : sub.job.probe_key_col[0]);
          if (c >= t.cols.size()) break;
          keys = {keys, t.cols[c].is_null[r] ? " null" : $sformatf(" %0d", t.cols[c].value[r])};
        end
        $display("    %s %0d rows, first keys:%s", (side == 0) ? "build" : "probe", t.rows(), keys);
      end
    endfunction

    task ring_doorbell(int q);
      reg_write(queue_reg(q, QRegTail), tail[q]);
    endtask

    task submit(int q, qae_job job, output int ring_index);
      qae_sub sub;
      sub = prepare(job);
      place(q, sub, ring_index);
    endtask

    function qae_sub find(int q, int unsigned idx);
      if (!by_key.exists(key_of(q, idx))) return null;
      return by_key[key_of(q, idx)];
    endfunction

    function qae_sub find_job(qae_job job);
      for (int i = subs.size() - 1; i >= 0; i--) if (subs[i].job == job) return subs[i];
      return null;
    endfunction

    // -------------------------------------------------------------------------
    // Completions
    // -------------------------------------------------------------------------

    function cpl_rec_t read_cpl(int unsigned index);
      return cpl_rec_t'(mem.read_line(cpl_base + 64 * longint'(index)));
    endfunction

    // Checks one record against the submission it names
    function void take_cpl(int unsigned index, cpl_rec_t cpl);
      qae_sub          sub;
      longint unsigned slot;
      longint unsigned out_end;
      string           where;

      where = $sformatf("completion slot %0d (queue %0d, ring index %0d)", index, cpl.queue_id,
                        cpl.ring_index);
      sub = find(cpl.queue_id, cpl.ring_index);
      if (sub == null) qae_fail($sformatf("%s names no submitted descriptor", where));
      if (sub.lost) qae_fail($sformatf("%s belongs to a job whose completion write failed", where));
      if (sub.done) qae_fail($sformatf("%s is a second completion of one descriptor", where));
      if (cpl.rsvd7 != 0 || cpl.rsvd0 != 0 || cpl.rsvd4 != 0)
        qae_fail($sformatf("%s has reserved bits set", where));
      if (cpl.status == ErrDescFetch) begin
        if (cpl.tag != 0) qae_fail($sformatf("%s: tag 0x%0x after a failed fetch", where, cpl.tag));
      end else if (cpl.tag != sub.desc.tag) begin
        qae_fail($sformatf("%s: tag 0x%0x, expected 0x%0x", where, cpl.tag, sub.desc.tag));
      end

      // Every output write must have been acknowledged before the record
      // was issued
      slot = (cpl_base >> 6) + index;
      out_end = sub.out_base + cpl.rows_out * sub.rec_bytes;
      if (sub.rec_bytes != 0 && mem.line_aw_cycle.exists(slot)) begin
        for (longint unsigned line = sub.out_base >> 6; line < (out_end + 63) >> 6; line++) begin
          if (mem.line_b_cycle.exists(line) && mem.line_b_cycle[line] > mem.line_aw_cycle[slot])
            qae_fail($sformatf(
                     "%s written before output line 0x%0x was acknowledged", where, line << 6));
        end
      end

      if (verbose)
        $display(
            "[%0d] completion slot %0d queue %0d index %0d status %0d detail 0x%0x rows in %0d out %0d",
            mem.cycle,
            index,
            cpl.queue_id,
            cpl.ring_index,
            cpl.status,
            cpl.err_detail,
            cpl.rows_in,
            cpl.rows_out
        );
      sub.cpl  = cpl;
      sub.done = 1'b1;
      sub.ncpl++;
      sub.cpl_cycle = mem.cycle;
      cpl_log.push_back(cpl);
    endfunction

    // Reads every new completion record and moves CPL_HEAD past them
    task drain();
      bit [31:0] tail_reg;
      int unsigned size;
      if (draining) return;
      draining = 1'b1;
      size = 1 << cpl_log2;
      reg_read(RegCplTail, tail_reg);
      if (tail_reg[15:0] % size != cpl_head) begin
        bit [31:0] irq_status;
        // The interrupt follows CPL_TAIL and CPL_HEAD as a level
        reg_read(RegIrqStatus, irq_status);
        if (!irq_status[IrqCplBit]) qae_fail("IRQ_STATUS[0] clear while the ring holds records");
        if (irq_enable[IrqCplBit] && axil.irq_i !== 1'b1)
          qae_fail("irq_o low while the ring holds records and the interrupt is enabled");
        while (cpl_head != tail_reg[15:0] % size) begin
          take_cpl(cpl_head, read_cpl(cpl_head));
          cpl_head = (cpl_head + 1) % size;
        end
        reg_write(RegCplHead, cpl_head);
      end
      draining = 1'b0;
    endtask

    task wait_completion(int q, int ring_index, output cpl_rec_t cpl,
                         input int max_cycles = 2_000_000);
      qae_sub          sub;
      longint unsigned start;
      sub = find(q, ring_index);
      if (sub == null)
        qae_fail($sformatf("wait for queue %0d index %0d, never submitted", q, ring_index));
      start = mem.cycle;
      while (!sub.done) begin
        if (mem.cycle - start > longint'(max_cycles))
          qae_fail($sformatf(
                   "no completion for queue %0d index %0d (tag 0x%0x) in %0d cycles",
                   q,
                   ring_index,
                   sub.desc.tag,
                   max_cycles
                   ));
        if (auto_drain) drain();
        if (!sub.done) wait_cycles(poll_cycles);
      end
      cpl = sub.cpl;
    endtask

    task wait_sub(qae_sub sub, input int max_cycles = 2_000_000);
      cpl_rec_t cpl;
      wait_completion(sub.q, sub.idx, cpl, max_cycles);
    endtask

    // Records are widened to tb_res_t. A 4-byte record carries the probe row
    // and reads as build row NullRowId with a zero payload.
    function void read_records(qae_sub sub, longint unsigned count, qae_result res);
      longint unsigned room;
      room = 64 * longint'(sub.out_lines) / sub.rec_bytes;
      if (count > room)
        qae_fail($sformatf("rows_out %0d above the %0d records of the region", count, room));
      for (longint unsigned i = 0; i < count; i++) begin
        tb_res_t         r;
        longint unsigned addr;
        addr = sub.out_base + i * sub.rec_bytes;
        r = '0;
        if (sub.job.op == OpSort) begin
          res.srt.push_back(read_sort_record(addr, sub.rec_bytes));
          continue;
        end
        if (sub.rec_bytes == 4) begin
          for (int b = 0; b < 4; b++) r.probe_row[8*b+:8] = mem.read8(addr + longint'(b));
          r.build_row = NullRowId;
        end else begin
          bit [63:0] word;
          word = mem.read64(addr);
          r.probe_row = word[31:0];
          r.build_row = word[63:32];
          if (sub.rec_bytes == 16) r.payload = mem.read64(addr + 8);
        end
        res.rec.push_back(r);
      end
    endfunction

    // Sort records: 32 bytes of key (byte 0 most significant), row ID,
    // reserved word and payload, 16 bytes of row ID, reserved word and
    // payload, or 4-byte row IDs. A reserved word that is not zero is kept
    // in the key field of a short record, so that it shows as a mismatch.
    function tb_sort_t read_sort_record(longint unsigned addr, int unsigned bytes);
      tb_sort_t  r;
      bit [63:0] word;
      r = '0;
      if (bytes == 32) begin
        for (int b = 0; b < 16; b++) r.key[127-8*b-:8] = mem.read8(addr + longint'(b));
        word = mem.read64(addr + 16);
        r.row_id = word[31:0];
        if (word[63:32] != 0) r.key = ~r.key;
        r.payload = mem.read64(addr + 24);
      end else if (bytes == 16) begin
        word = mem.read64(addr);
        r.row_id = word[31:0];
        r.key = 128'(word[63:32]);
        r.payload = mem.read64(addr + 8);
      end else begin
        for (int b = 0; b < 4; b++) r.row_id[8*b+:8] = mem.read8(addr + longint'(b));
      end
      return r;
    endfunction

    // No byte past the last record is written, and nothing outside the
    // regions the engine was given
    function void check_writes(qae_sub sub, longint unsigned count);
      longint unsigned first;
      longint unsigned last;
      first = sub.out_base + count * sub.rec_bytes;
      last  = sub.out_base + 64 * longint'(sub.out_lines);
      for (longint unsigned addr = first; addr < last; addr++) begin
        if (addr[5:0] == 0 && !mem.line_data.exists(addr >> 6)) begin
          addr += 63;
          continue;
        end
        if (mem.read8(addr) != mem.background(addr))
          qae_fail($sformatf(
                   "queue %0d index %0d: byte 0x%0x after the last record was written",
                   sub.q,
                   sub.idx,
                   addr
                   ));
      end
      if (mem.writes_outside.size() != 0)
        qae_fail($sformatf("write outside every region at 0x%0x", mem.writes_outside[0]));
    endfunction

    function void fill_result(qae_sub sub, qae_result res);
      res.status = sub.cpl.status;
      res.err_detail = sub.cpl.err_detail;
      res.rows_in = sub.cpl.rows_in;
      res.rows_out = sub.cpl.rows_out;
      res.bytes_read = sub.cpl.bytes_read;
      res.bytes_written = sub.cpl.bytes_written;
      res.parts_spilled = sub.cpl.parts_spilled;
    endfunction

    task read_results(qae_job job, cpl_rec_t cpl, output qae_result res);
      qae_sub sub;
      sub = find_job(job);
      if (sub == null) qae_fail("read_results for a job that was never submitted");
      res = new();
      sub.cpl = cpl;
      fill_result(sub, res);
      read_records(sub, cpl.rows_out, res);
      check_writes(sub, cpl.rows_out);
    endtask

    task run_job(int q, qae_job job, output qae_result res);
      int       ring_index;
      cpl_rec_t cpl;
      submit(q, job, ring_index);
      wait_completion(q, ring_index, cpl);
      read_results(job, cpl, res);
    endtask

    // Per-queue status registers as a result: status, detail and counters
    task status(int q, output qae_result st);
      bit [31:0] value;
      bit [63:0] wide;
      st = new();
      reg_read(queue_reg(q, QRegStatus), value);
      st.status = value[15:8];
      reg_read64(queue_reg(q, QRegErrLo), wide);
      st.err_detail = wide;
      reg_read64(queue_reg(q, QRegRowsInLo), wide);
      st.rows_in = wide;
      reg_read64(queue_reg(q, QRegRowsOutLo), wide);
      st.rows_out = wide;
      reg_read64(queue_reg(q, QRegBytesRdLo), wide);
      st.bytes_read = wide;
      reg_read64(queue_reg(q, QRegBytesWrLo), wide);
      st.bytes_written = wide;
      reg_read(queue_reg(q, QRegParts), value);
      st.parts_spilled = value;
    endtask

    task clear_halt(int q);
      reg_write(queue_reg(q, QRegCtrl), (32'd1 << QCtrlEnableBit) | (32'd1 << QCtrlClearBit));
    endtask

    task abort(int q);
      reg_write(queue_reg(q, QRegCtrl), (32'd1 << QCtrlEnableBit) | (32'd1 << QCtrlAbortBit));
    endtask
  endclass

endpackage
