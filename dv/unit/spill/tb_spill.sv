// Unit testbench of qae_spill
module tb_spill;
  import qae_pkg::*;
  import qae_spill_model_pkg::*;

  localparam longint RegionBase = 64'h0000_1000_0000;
  localparam longint RegionStride = 64'h0000_0040_0000;

  logic clk;
  logic rst_n;
  logic flush;

  logic enc_valid;
  logic enc_ready;
  spill_in_beat_t enc_beat;
  logic code_valid;
  logic code_ready;
  spill_out_beat_t code;
  logic enc_idle;

  logic start;
  spill_src_t src;
  logic add;
  logic add_ready;
  logic more;
  logic rd_req_valid;
  logic rd_req_ready;
  rd_req_t rd_req;
  logic rd_data_valid;
  logic rd_data_ready;
  rd_data_t rd_data;
  logic key_valid;
  logic key_ready;
  key_beat_t key;
  logic done;
  logic busy;
  logic err;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  qae_spill u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .enc_valid_i    (enc_valid),
      .enc_ready_o    (enc_ready),
      .enc_i          (enc_beat),
      .code_valid_o   (code_valid),
      .code_ready_i   (code_ready),
      .code_o         (code),
      .enc_idle_o     (enc_idle),
      .start_i        (start),
      .add_i          (add),
      .add_ready_o    (add_ready),
      .more_i         (more),
      .src_i          (src),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_ready_i (rd_req_ready),
      .rd_req_o       (rd_req),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_ready_o(rd_data_ready),
      .rd_data_i      (rd_data),
      .key_valid_o    (key_valid),
      .key_ready_i    (key_ready),
      .key_o          (key),
      .done_o         (done),
      .busy_o         (busy),
      .err_o          (err)
  );

  // ---------------------------------------------------------------------------
  // Knobs, counters and failure
  // ---------------------------------------------------------------------------

  int in_gap_pct;
  int code_ready_pct;
  int key_ready_pct;
  int req_ready_pct;
  int data_gap_pct;
  int lat_min;
  int lat_max;
  longint unsigned cycle;
  longint unsigned max_cycles;
  string test_name;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      fail($sformatf(
           "watchdog at %0d cycles: beat %0d of %0d, %0d records in, %0d words out, %0d records reloaded",
           cycle,
           beat_ptr,
           beats.size(),
           records_in,
           words_out,
           keys_out
           ));
    end
  end

  // ---------------------------------------------------------------------------
  // Record generation
  // ---------------------------------------------------------------------------

  typedef struct {
    int part;
    rec_q_t recs;
  } group_t;

  function automatic bit [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic bit [63:0] rand_depth(int depth);
    bit [63:0] v;
    if (depth == 0) return 0;
    v = rand64() & width_mask(depth);
    v[depth-1] = 1'b1;
    return v;
  endfunction

  // Values of one field for a group, in one of several shapes
  function automatic value_q_t gen_field(int n, int width, int shape);
    value_q_t vals;
    bit [63:0] base;
    bit [63:0] step;
    base = rand64();
    step = rand_depth($urandom_range(0, 20));
    for (int i = 0; i < n; i++) begin
      bit [63:0] v;
      unique case (shape)
        0: v = rand64();
        1: v = 0;
        2: v = '1;
        3: v = (i % 2) ? 64'hAAAA_AAAA_AAAA_AAAA : 64'h5555_5555_5555_5555;
        4: v = base + i * step;
        5: v = base;
        6: v = rand_depth($urandom_range(0, 64));
        7: v = base + 64'($signed($urandom_range(0, 64)) - 32);
        8: v = base - i * step;
        default: v = rand_depth(8);
      endcase
      vals.push_back(v & width_mask(width));
    end
    return vals;
  endfunction

  function automatic rec_q_t make_recs(value_q_t vals[NumFields]);
    rec_q_t recs;
    for (int i = 0; i < vals[0].size(); i++) begin
      mrec_t r;
      for (int f = 0; f < NumFields; f++) r.field[f] = vals[f][i];
      recs.push_back(r);
    end
    return recs;
  endfunction

  function automatic rec_q_t random_group(int n);
    value_q_t vals[NumFields];
    for (int f = 0; f < NumFields; f++) vals[f] = gen_field(n, Widths[f], $urandom_range(0, 9));
    return make_recs(vals);
  endfunction

  function automatic int random_size();
    return ($urandom_range(0, 3) == 0) ? $urandom_range(1, 15) : 16;
  endfunction

  // ---------------------------------------------------------------------------
  // Encoder input
  // ---------------------------------------------------------------------------

  spill_in_beat_t beats[$];
  int beat_ptr;
  longint unsigned first_in_cycle;
  longint unsigned records_in;

  word_q_t exp_stream[PartFanout];
  int exp_bound[PartFanout][$];
  rec_q_t part_recs[PartFanout];
  int got_words[PartFanout];
  longint unsigned words_out;
  longint unsigned last_out_cycle;
  int groups_queued;

  function automatic spill_rec_t to_rec(mrec_t r);
    spill_rec_t s;
    s.key = {r.field[0], r.field[1]};
    s.row_id = r.field[2][31:0];
    s.payload = r.field[3];
    return s;
  endfunction

  // Queues a group for the encoder and its expected words
  function automatic void queue_group(int part, rec_q_t recs);
    choice_t choice[NumFields];
    word_q_t words;
    words = code_group(recs, choice);
    foreach (words[i]) exp_stream[part].push_back(words[i]);
    exp_bound[part].push_back(exp_stream[part].size());
    foreach (recs[i]) part_recs[part].push_back(recs[i]);
    for (int b = 0; b < (recs.size() + 3) / 4; b++) begin
      spill_in_beat_t beat;
      beat = '0;
      beat.part = PartDigitW'(part);
      for (int l = 0; l < Lanes; l++) begin
        if (4 * b + l < recs.size()) begin
          beat.rec[l]   = to_rec(recs[4*b+l]);
          beat.valid[l] = 1'b1;
        end
      end
      beat.last = (4 * b + 4 >= recs.size());
      beats.push_back(beat);
    end
    groups_queued++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      enc_valid <= 1'b0;
    end else begin
      int next;
      next = beat_ptr;
      if (enc_valid && enc_ready) begin
        if (records_in == 0) first_in_cycle = cycle;
        records_in += $countones(enc_beat.valid);
        next++;
        beat_ptr = next;
      end
      if (!(enc_valid && !enc_ready)) begin
        if (next < beats.size() && $urandom_range(0, 99) >= in_gap_pct) begin
          enc_valid <= 1'b1;
          enc_beat  <= beats[next];
        end else begin
          enc_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Packer output against the model
  // ---------------------------------------------------------------------------

  int code_hold_pct;
  int code_hold_left;

  always @(posedge clk) begin
    if (code_hold_left != 0) begin
      code_hold_left--;
      code_ready <= 1'b0;
    end else if ($urandom_range(0, 999) < code_hold_pct) begin
      code_hold_left = $urandom_range(20, 200);
      code_ready <= 1'b0;
    end else begin
      code_ready <= $urandom_range(0, 99) < code_ready_pct;
    end
    if (rst_n && !flush && code_valid && code_ready) begin
      int p;
      bit ends;
      p = int'(code.part);
      if (code.count == 0 || code.count > SpillWords)
        fail($sformatf("beat of %0d words", code.count));
      for (int j = 0; j < code.count; j++) begin
        int at;
        at = got_words[p] + j;
        if (at >= exp_stream[p].size()) begin
          fail($sformatf(
               "partition %0d: word %0d beyond the %0d expected", p, at, exp_stream[p].size()));
        end
        if (code.word[j] !== exp_stream[p][at]) begin
          fail($sformatf(
               "partition %0d word %0d: got %h expected %h", p, at, code.word[j], exp_stream[p][at]
               ));
        end
      end
      got_words[p] += code.count;
      words_out += code.count;
      last_out_cycle = cycle;
      ends = 1'b0;
      while (exp_bound[p].size() != 0 && exp_bound[p][0] <= got_words[p]) begin
        if (exp_bound[p][0] == got_words[p]) ends = 1'b1;
        void'(exp_bound[p].pop_front());
      end
      if (code.last !== ends)
        fail($sformatf("partition %0d: last %0b at word %0d", p, code.last, got_words[p]));
    end
  end

  // Group headers on the packer output
  `include "qae_cover_spill.svh"

  bit cover_watch;
  int cover_words[PartFanout];
  int cover_next_head[PartFanout];

  always @(posedge clk) begin
    cover_spill_mode_now  = '0;
    cover_spill_depth_now = '0;
    cover_spill_rice_now  = '0;
    if (!rst_n || flush) begin
      for (int p = 0; p < PartFanout; p++) begin
        cover_words[p] = 0;
        cover_next_head[p] = 0;
      end
    end else if (cover_watch && code_valid && code_ready) begin
      int p;
      p = int'(code.part);
      for (int j = 0; j < code.count; j++) begin
        if (cover_words[p] == cover_next_head[p]) begin
          int words;
          words = cover_spill_header(code.word[j]);
          if (words < 0) fail($sformatf("partition %0d: header %h of mode 3", p, code.word[j]));
          cover_next_head[p] += 1 + words;
        end
        cover_words[p]++;
      end
    end
  end

  function automatic bit streams_complete();
    for (int p = 0; p < PartFanout; p++) if (got_words[p] != exp_stream[p].size()) return 1'b0;
    return 1'b1;
  endfunction

  task automatic run_encoder();
    beat_ptr = 0;
    while (beat_ptr < beats.size() || !enc_idle || !streams_complete()) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Memory behind the read client: in-order bursts after a latency
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned line;
    int beats;
    logic [RdTagW-1:0] tag;
    longint unsigned due;
  } mem_req_t;

  bit [AxiDataW-1:0] mem[longint unsigned];
  mem_req_t mem_q[$];
  int mem_beat;
  longint unsigned last_due;
  longint unsigned region_lo;
  longint unsigned region_hi;
  bit inject_err;

  always @(posedge clk) begin
    rd_req_ready  <= rst_n && ($urandom_range(0, 99) < req_ready_pct);
    rd_data_valid <= 1'b0;
    if (!rst_n) begin
      mem_q.delete();
      mem_beat = 0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        mem_req_t r;
        longint unsigned due;
        if (rd_req.addr[5:0] != 0) fail($sformatf("read at unaligned %h", rd_req.addr));
        if (rd_req.addr < region_lo || rd_req.addr + 64 * (rd_req.len + 1) > region_hi) begin
          fail($sformatf("read of %0d lines at %h outside the region", rd_req.len + 1, rd_req.addr
               ));
        end
        due = cycle + $urandom_range(lat_min, lat_max);
        if (due < last_due) due = last_due;
        last_due = due;
        r = '{line: rd_req.addr >> 6, beats: rd_req.len + 1, tag: rd_req.tag, due: due};
        mem_q.push_back(r);
      end
      if (mem_q.size() != 0 && mem_q[0].due <= cycle && $urandom_range(0, 99) >= data_gap_pct) begin
        longint unsigned line;
        line = mem_q[0].line + mem_beat;
        rd_data_valid <= 1'b1;
        rd_data.data  <= mem.exists(line) ? mem[line] : '0;
        rd_data.tag   <= mem_q[0].tag;
        rd_data.last  <= mem_beat == mem_q[0].beats - 1;
        rd_data.err   <= inject_err;
        mem_beat++;
        if (mem_beat == mem_q[0].beats) begin
          mem_beat = 0;
          void'(mem_q.pop_front());
        end
      end
    end
    if (rd_data_valid && !rd_data_ready) fail("read data refused");
  end

  // Writes a word stream as lines at a region base, returns the line count
  function automatic int store_region(longint unsigned base, word_q_t words);
    int lines;
    lines = (words.size() + 7) / 8;
    for (int i = 0; i < lines; i++) begin
      bit [AxiDataW-1:0] line;
      line = '0;
      for (int j = 0; j < 8; j++) if (8 * i + j < words.size()) line[64*j+:64] = words[8*i+j];
      mem[(base>>6)+i] = line;
    end
    return lines;
  endfunction

  // ---------------------------------------------------------------------------
  // Decoder output against the records
  // ---------------------------------------------------------------------------

  rec_q_t exp_keys;
  bit reload_done;
  bit allow_err;
  longint unsigned keys_out;

  always @(posedge clk) begin
    key_ready <= $urandom_range(0, 99) < key_ready_pct;
    if (rst_n && !flush && key_valid && key_ready) begin
      if (((key.valid + 1'b1) & key.valid) != '0) fail($sformatf("lanes %b not packed", key.valid));
      if (reload_done) fail("beat after eos");
      for (int l = 0; l < Lanes; l++) begin
        if (key.valid[l]) begin
          mrec_t r;
          spill_rec_t e;
          if (exp_keys.size() == 0) fail("record beyond the region's records");
          r = exp_keys.pop_front();
          e = to_rec(r);
          keys_out++;
          if (key.rec[l].key !== e.key || key.rec[l].row_id !== e.row_id ||
              key.rec[l].payload !== e.payload) begin
            if (!allow_err) begin
              fail($sformatf(
                   "record %0d: got %h/%h/%h expected %h/%h/%h",
                   keys_out - 1,
                   key.rec[l].key,
                   key.rec[l].row_id,
                   key.rec[l].payload,
                   e.key,
                   e.row_id,
                   e.payload
                   ));
            end
          end
          if (key.rec[l].hash !== crc32c(key.rec[l].key, HashSeed)) begin
            fail($sformatf("record %0d: hash %h", keys_out - 1, key.rec[l].hash));
          end
          if (key.rec[l].key_null || key.rec[l].bloom_miss) fail("null or miss flag set");
        end
      end
      if (key.eos) begin
        reload_done = 1'b1;
        if (exp_keys.size() != 0 && !allow_err)
          fail($sformatf("eos with %0d records missing", exp_keys.size()));
      end
    end
  end

  task automatic reload(longint unsigned base, int lines, rec_q_t recs, bit may_fail = 1'b0);
    while (busy) @(posedge clk);
    exp_keys = recs;
    reload_done = 1'b0;
    allow_err = may_fail;
    region_lo = base;
    region_hi = base + 64 * lines;
    src   <= '{addr: AxiAddrW'(base), lines: 32'(lines), records: 32'(recs.size())};
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    while (!reload_done) @(posedge clk);
    if (err && !may_fail) fail("decoder reported an error");
  endtask

  // Adds as the decoder sees them
  int adds_seen;

  always @(posedge clk) begin
    if (rst_n && !flush && add) adds_seen++;
  end

  // Reloads runs of partitions as one stream each: the first region starts
  // the decoder and the others are added while it runs, empty ones included
  task automatic reload_batches();
    int first;
    first = 0;
    while (first < PartFanout) begin
      int last;
      rec_q_t all;
      last = first + $urandom_range(0, 12);
      if (last > PartFanout - 1) last = PartFanout - 1;
      for (int p = first; p <= last; p++) all = {all, part_recs[p]};
      // Drive the batch on falling edges, where add_ready has settled. Read
      // just after a rising edge, it could still show the room from before an
      // add taken at that edge, and the next add then hit a full region queue.
      @(negedge clk);
      while (busy) @(negedge clk);
      exp_keys = all;
      reload_done = 1'b0;
      allow_err = 1'b0;
      region_lo = RegionBase + first * RegionStride;
      region_hi = RegionBase + (last + 1) * RegionStride;
      adds_seen = 0;
      for (int p = first; p <= last; p++) begin
        int lines;
        int gap;
        lines = store_region(RegionBase + p * RegionStride, exp_stream[p]);
        // Start and add get one assignment per time step
        if (p != first) begin
          gap = $urandom_range(0, 40);
          if (gap != 0) begin
            start <= 1'b0;
            add   <= 1'b0;
            repeat (gap) @(negedge clk);
          end
          while (!add_ready) begin
            start <= 1'b0;
            add   <= 1'b0;
            @(negedge clk);
          end
        end
        src <= '{
            addr: AxiAddrW'(RegionBase + p * RegionStride),
            lines: 32'(lines),
            records: 32'(part_recs[p].size())
        };
        more <= p != last;
        start <= p == first;
        add <= p != first;
        @(negedge clk);
      end
      start <= 1'b0;
      add   <= 1'b0;
      while (!reload_done) @(posedge clk);
      if (err) fail("decoder reported an error");
      if (adds_seen != last - first)
        fail($sformatf("decoder saw %0d adds of %0d", adds_seen, last - first));
      first = last + 1;
    end
  endtask

  // Reloads every partition the encoder wrote, and one empty region
  task automatic reload_partitions();
    for (int p = 0; p < PartFanout; p++) begin
      if (part_recs[p].size() != 0) begin
        int lines;
        lines = store_region(RegionBase + p * RegionStride, exp_stream[p]);
        reload(RegionBase + p * RegionStride, lines, part_recs[p]);
      end
    end
    begin
      rec_q_t none;
      reload(RegionBase, 0, none);
    end
  endtask

  function automatic void clear_expectations();
    for (int p = 0; p < PartFanout; p++) begin
      exp_stream[p].delete();
      exp_bound[p].delete();
      part_recs[p].delete();
      got_words[p] = 0;
    end
    beats.delete();
    beat_ptr = 0;
    groups_queued = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Option coverage of the model's choices
  // ---------------------------------------------------------------------------

  bit seen_packed[NumFields] [65];
  bit seen_rice  [NumFields] [64];
  bit seen_const [NumFields];

  function automatic void note_choices(rec_q_t recs);
    choice_t choice[NumFields];
    void'(code_group(recs, choice));
    for (int f = 0; f < NumFields; f++) begin
      if (choice[f].option == 0) seen_packed[f][choice[f].depth] = 1'b1;
      else if (choice[f].option == 1) seen_const[f] = 1'b1;
      else seen_rice[f][choice[f].option-2] = 1'b1;
    end
  endfunction

  // Field values whose mapped differences all equal m
  function automatic value_q_t steady_field(int n, int width, bit [63:0] m);
    value_q_t vals;
    bit [63:0] d;
    bit [63:0] v;
    d = m[0] ? ~(m >> 1) : (m >> 1);
    v = rand64() | (64'd1 << (width - 1));
    for (int i = 0; i < n; i++) begin
      vals.push_back(v & width_mask(width));
      v = v + d;
    end
    return vals;
  endfunction

  // Rice k = W - 2 wins only with mapped differences on both sides of
  // 2^(W-2): below it the code word is one bit shorter than the value, above
  // it k = W - 3 needs two more quotient bits. The values keep bit W - 1, so
  // bit-packing costs the full width.
  function automatic value_q_t split_field(int n, int width);
    value_q_t vals;
    bit [63:0] low;
    bit [63:0] high;
    bit [63:0] v;
    low = 64'd1 << (width - 3);
    high = (64'd1 << (width - 1)) - 1;
    v = rand64() | (64'd1 << (width - 1));
    for (int i = 0; i < n; i++) begin
      bit [63:0] m;
      vals.push_back(v & width_mask(width));
      m = (i % 2 == 0) ? low : high;
      v = v + (m[0] ? ~(m >> 1) : (m >> 1));
    end
    return vals;
  endfunction

  // Groups that make the exact choice land on every reachable option. The
  // model decides, and a group is drawn again until it lands on the target.
  function automatic bit lands(rec_q_t recs, int field, int option, int depth);
    choice_t choice[NumFields];
    void'(code_group(recs, choice));
    return choice[field].option == option && (option != 0 || choice[field].depth == depth);
  endfunction

  function automatic rec_q_t target_group(int f, int option, int depth);
    for (int attempt = 0; attempt < 64; attempt++) begin
      value_q_t vals[NumFields];
      rec_q_t recs;
      int width;
      width = Widths[f];
      for (int g = 0; g < NumFields; g++) vals[g] = gen_field(16, Widths[g], $urandom_range(0, 9));
      if (option == 0) begin
        vals[f].delete();
        for (int i = 0; i < 16; i++) vals[f].push_back(rand_depth(depth) & width_mask(width));
      end else if (option == 1) begin
        vals[f] = gen_field(16, width, 5);
        vals[f][0] = vals[f][0] | (64'd1 << (width - 1));
        for (int i = 1; i < 16; i++) vals[f][i] = vals[f][0];
      end else if (option - 2 == width - 2) begin
        vals[f] = split_field(16, width);
      end else begin
        int k;
        k = option - 2;
        vals[f] = steady_field(16, width, (k == 0) ? 64'd1 : ((64'd1 << k) | (64'd1 << (k - 1))));
      end
      recs = make_recs(vals);
      if (lands(recs, f, option, depth)) return recs;
    end
    fail($sformatf("no group found for field %0d option %0d depth %0d", f, option, depth));
    begin
      rec_q_t none;
      return none;
    end
  endfunction

  task automatic queue_option_sweep();
    for (int f = 0; f < NumFields; f++) begin
      for (int depth = 0; depth <= Widths[f]; depth++)
      queue_and_note($urandom_range(0, 63), target_group(f, 0, depth));
      for (int k = 0; k <= Widths[f] - 2; k++)
      queue_and_note($urandom_range(0, 63), target_group(f, 2 + k, 0));
      queue_and_note($urandom_range(0, 63), target_group(f, 1, 0));
    end
  endtask

  function automatic void queue_and_note(int part, rec_q_t recs);
    note_choices(recs);
    queue_group(part, recs);
  endfunction

  function automatic void check_option_coverage();
    for (int f = 0; f < NumFields; f++) begin
      for (int d = 0; d <= Widths[f]; d++) begin
        if (!seen_packed[f][d])
          fail($sformatf("field %0d: bit-packed depth %0d never chosen", f, d));
      end
      for (int k = 0; k <= Widths[f] - 2; k++) begin
        if (!seen_rice[f][k]) fail($sformatf("field %0d: Rice k = %0d never chosen", f, k));
      end
      if (!seen_const[f]) fail($sformatf("field %0d: constant never chosen", f));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Groups coded by the model with a forced option, for the decoder alone
  // ---------------------------------------------------------------------------

  task automatic forced_region(output word_q_t words, output rec_q_t all_recs);
    words.delete();
    all_recs.delete();
    for (int f = 0; f < NumFields; f++) begin
      int width;
      width = Widths[f];
      // Bit-packed at every width from the depth up
      for (int bits = 0; bits <= width; bits++) begin
        value_q_t vals[NumFields];
        rec_q_t recs;
        int force_option[NumFields];
        int force_bits[NumFields];
        choice_t choice[NumFields];
        word_q_t group;
        int n;
        n = random_size();
        for (int g = 0; g < NumFields; g++) vals[g] = gen_field(n, Widths[g], $urandom_range(0, 9));
        vals[f].delete();
        for (int i = 0; i < n; i++) vals[f].push_back(rand_depth($urandom_range(0, bits)));
        recs = make_recs(vals);
        force_option = '{-1, -1, -1, -1};
        force_bits = '{-1, -1, -1, -1};
        force_option[f] = 0;
        force_bits[f] = bits;
        group = code_group(recs, choice, force_option, force_bits);
        foreach (group[i]) words.push_back(group[i]);
        foreach (recs[i]) all_recs.push_back(recs[i]);
      end
      // Rice at every parameter, with quotients up to 16
      for (int k = 0; k < width; k++) begin
        value_q_t vals[NumFields];
        rec_q_t recs;
        int force_option[NumFields];
        choice_t choice[NumFields];
        word_q_t group;
        int n;
        bit [63:0] v;
        n = random_size();
        for (int g = 0; g < NumFields; g++) vals[g] = gen_field(n, Widths[g], $urandom_range(0, 9));
        vals[f].delete();
        v = rand64() & width_mask(width);
        for (int i = 0; i < n; i++) begin
          bit [63:0] m;
          bit [63:0] limit;
          vals[f].push_back(v);
          limit = (k >= 59) ? width_mask(width) : ((64'd17 << k) - 1);
          if (limit > width_mask(width)) limit = width_mask(width);
          m = rand64() % (limit + 1);
          if ((m >> k) > 16) m = 64'd16 << k;
          v = (v + (m[0] ? ~(m >> 1) : (m >> 1))) & width_mask(width);
        end
        recs = make_recs(vals);
        force_option = '{-1, -1, -1, -1};
        force_option[f] = 2 + k;
        if (option_cost(field_values(recs, f), width, 2 + k) < 0)
          fail($sformatf("forced Rice %0d illegal", k));
        group = code_group(recs, choice, force_option);
        foreach (group[i]) words.push_back(group[i]);
        foreach (recs[i]) all_recs.push_back(recs[i]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset and tests
  // ---------------------------------------------------------------------------

  task automatic reset_dut();
    rst_n <= 1'b0;
    flush <= 1'b0;
    start <= 1'b0;
    add   <= 1'b0;
    more  <= 1'b0;
    src   <= '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic test_enc_random(int groups);
    int part;
    part = 0;
    for (int g = 0; g < groups; g++) begin
      if ($urandom_range(0, 3) != 0) part = $urandom_range(0, PartFanout - 1);
      queue_group(part, random_group(random_size()));
    end
    run_encoder();
  endtask

  // Rounds of groups over eight partitions, each round run until the held
  // tails have left, so later groups of a partition start after a drain
  task automatic test_enc_drain(int rounds);
    beat_ptr = 0;
    for (int r = 0; r < rounds; r++) begin
      int groups;
      groups = $urandom_range(1, 40);
      for (int g = 0; g < groups; g++)
      queue_group($urandom_range(0, 7), random_group(random_size()));
      while (beat_ptr < beats.size() || !enc_idle || !streams_complete()) @(posedge clk);
      repeat ($urandom_range(0, 5)) @(posedge clk);
    end
  endtask

  task automatic test_roundtrip(int groups);
    test_enc_random(groups);
    reload_partitions();
  endtask

  task automatic test_dec_options();
    word_q_t words;
    rec_q_t recs;
    int lines;
    forced_region(words, recs);
    lines = store_region(RegionBase, words);
    reload(RegionBase, lines, recs);
    $display("decoded %0d records of %0d forced-option groups", recs.size(),
             4 * (65 + 64) - 2 * 32 - 2);
  endtask

  // Flush the encoder and the decoder in mid-traffic, then run cleanly
  task automatic test_flush();
    word_q_t words;
    rec_q_t recs;
    int lines;
    for (int g = 0; g < 200; g++) queue_group($urandom_range(0, 63), random_group(random_size()));
    beat_ptr = 0;
    repeat ($urandom_range(20, 60)) @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    @(posedge clk);
    if (!enc_idle) fail("encoder not idle after flush");
    clear_expectations();

    for (int g = 0; g < 60; g++) begin
      choice_t choice[NumFields];
      word_q_t group;
      rec_q_t  grp;
      grp   = random_group(16);
      group = code_group(grp, choice);
      words = {words, group};
      recs  = {recs, grp};
    end
    lines = store_region(RegionBase, words);
    exp_keys = recs;
    reload_done = 1'b0;
    allow_err = 1'b1;
    region_lo = RegionBase;
    region_hi = RegionBase + 64 * lines;
    src   <= '{addr: AxiAddrW'(RegionBase), lines: 32'(lines), records: 32'(recs.size())};
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat ($urandom_range(30, 120)) @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    @(posedge clk);
    if (busy) fail("decoder busy after flush");

    test_roundtrip(300);
  endtask

  // Reset in mid-traffic on either side, then a round trip that starts in the
  // first cycle after reset
  task automatic test_reset();
    word_q_t words;
    rec_q_t recs;
    int lines;
    for (int g = 0; g < 200; g++) queue_group($urandom_range(0, 63), random_group(random_size()));
    beat_ptr = 0;
    repeat ($urandom_range(20, 60)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    clear_expectations();
    rst_n <= 1'b1;
    @(posedge clk);
    if (!enc_idle || busy) fail("unit not idle after reset");

    for (int g = 0; g < 60; g++) begin
      choice_t choice[NumFields];
      word_q_t group;
      rec_q_t  grp;
      grp   = random_group(16);
      group = code_group(grp, choice);
      words = {words, group};
      recs  = {recs, grp};
    end
    lines = store_region(RegionBase, words);
    exp_keys = recs;
    reload_done = 1'b0;
    allow_err = 1'b1;
    region_lo = RegionBase;
    region_hi = RegionBase + 64 * lines;
    src   <= '{addr: AxiAddrW'(RegionBase), lines: 32'(lines), records: 32'(recs.size())};
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat ($urandom_range(30, 120)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    if (busy) fail("decoder busy in reset");

    for (int g = 0; g < 300; g++) queue_group($urandom_range(0, 63), random_group(random_size()));
    run_encoder();
    reload_partitions();
  endtask

  // A bad header gives an error and an early eos, and the next reload works
  // Clean region after an error
  task automatic reload_clean_region();
    word_q_t words;
    rec_q_t recs;
    int lines;
    for (int g = 0; g < 8; g++) begin
      choice_t choice[NumFields];
      word_q_t group;
      rec_q_t  grp;
      grp   = random_group(random_size());
      group = code_group(grp, choice);
      words = {words, group};
      recs  = {recs, grp};
    end
    lines = store_region(RegionBase + RegionStride, words);
    reload(RegionBase + RegionStride, lines, recs);
  endtask

  task automatic test_dec_bad();
    word_q_t words;
    rec_q_t recs;
    int lines;
    for (int g = 0; g < 8; g++) begin
      choice_t choice[NumFields];
      word_q_t group;
      rec_q_t  grp;
      grp   = random_group(16);
      group = code_group(grp, choice);
      if (g == 5) group[0][5:4] = 2'd3;
      words = {words, group};
      recs  = {recs, grp};
    end
    lines = store_region(RegionBase, words);
    reload(RegionBase, lines, recs, 1'b1);
    if (!err) fail("no error for a bad header");
    if (keys_out > 5 * 16) fail($sformatf("%0d records passed a bad header", keys_out));
    keys_out = 0;
    reload_clean_region();
  endtask

  // Random 8-byte keys and payloads with ascending row IDs
  function automatic rec_q_t wide_group(int n, int row, bit small_payload);
    rec_q_t recs;
    for (int i = 0; i < n; i++) begin
      mrec_t r;
      r.field[0] = rand64();
      r.field[1] = 0;
      r.field[2] = 64'(row + i);
      r.field[3] = small_payload ? 64'($urandom_range(0, 65535)) : rand64();
      recs.push_back(r);
    end
    return recs;
  endfunction

  // Partitions change after every run_length groups
  task automatic perf_pack(int run_length);
    real rate;
    real words_rate;
    int  part;
    part = 0;
    for (int g = 0; g < 2000; g++) begin
      if (g % run_length == 0) part = $urandom_range(0, 63);
      queue_group(part, wide_group(16, 16 * g, 1'b0));
    end
    run_encoder();
    rate = real'(records_in) / real'(last_out_cycle - first_in_cycle + 1);
    words_rate = real'(words_out) / real'(last_out_cycle - first_in_cycle + 1);
    $display("%s: %0.3f words per cycle", test_name, words_rate);
    $display("PERF %s %0.3f target >= 3.6", test_name, rate);
    if (rate < 3.6) fail($sformatf("packer rate %0.3f records per cycle", rate));
  endtask

  // Record shapes of the reload rate tests
  typedef enum int {
    ShapeSmallPayload,
    ShapeKeyOnly,
    ShapeWide
  } shape_e;

  function automatic rec_q_t shaped_group(shape_e shape, int n, int row);
    rec_q_t recs;
    if (shape == ShapeSmallPayload) return wide_group(n, row, 1'b1);
    for (int i = 0; i < n; i++) begin
      mrec_t r;
      r.field[0] = rand64();
      r.field[1] = (shape == ShapeWide) ? rand64() : 0;
      r.field[2] = 64'(row + i);
      r.field[3] = (shape == ShapeWide) ? rand64() : 0;
      recs.push_back(r);
    end
    return recs;
  endfunction

  task automatic perf_reload(shape_e shape, real target);
    word_q_t words;
    rec_q_t recs;
    int lines;
    longint unsigned begin_cycle;
    real rate;
    for (int g = 0; g < 2000; g++) begin
      choice_t choice[NumFields];
      word_q_t group;
      rec_q_t  grp;
      grp   = shaped_group(shape, 16, 16 * g);
      group = code_group(grp, choice);
      foreach (group[i]) words.push_back(group[i]);
      foreach (grp[i]) recs.push_back(grp[i]);
    end
    lines = store_region(RegionBase, words);
    begin_cycle = cycle;
    reload(RegionBase, lines, recs);
    rate = real'(recs.size()) / real'(cycle - begin_cycle);
    $display("reload of %0d records in %0d lines", recs.size(), lines);
    $display("PERF %s %0.3f target >= %0.1f", test_name, rate, target);
    if (rate < target) fail($sformatf("reload rate %0.3f records per cycle", rate));
  endtask

  // Headers with no payload words for a block that needs some
  task automatic test_dec_bad_zero();
    for (int variant = 0; variant < 3; variant++) begin
      word_q_t words;
      rec_q_t recs;
      int lines;
      for (int g = 0; g < 8; g++) begin
        choice_t choice[NumFields];
        word_q_t group;
        rec_q_t  grp;
        grp   = random_group(16);
        group = code_group(grp, choice);
        // Field 1: bit-packed at width 5, constant, or Rice with k = 3
        if (g == 5) begin
          unique case (variant)
            0: group[0][18+:14] = {5'd0, 7'd5, 2'd0};
            1: group[0][18+:14] = {5'd0, 7'd0, 2'd1};
            default: group[0][18+:14] = {5'd0, 7'd3, 2'd2};
          endcase
        end
        words = {words, group};
        recs  = {recs, grp};
      end
      keys_out = 0;
      lines = store_region(RegionBase, words);
      reload(RegionBase, lines, recs, 1'b1);
      if (!err) fail($sformatf("no error for a block of zero words, variant %0d", variant));
      if (keys_out > 5 * 16) fail($sformatf("%0d records passed a bad header", keys_out));
      keys_out = 0;
      reload_clean_region();
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "spill_roundtrip";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    void'($urandom(seed));
    cycle = 0;
    in_gap_pct = 20;
    code_ready_pct = 70;
    code_hold_pct = 0;
    code_hold_left = 0;
    key_ready_pct = 70;
    req_ready_pct = 90;
    data_gap_pct = 10;
    lat_min = 1;
    lat_max = 80;
    last_due = 0;
    inject_err = 1'b0;
    cover_watch = 1'b0;
    records_in = 0;
    words_out = 0;
    keys_out = 0;
    clear_expectations();
    reset_dut();

    unique case (test_name)
      "spill_enc_random": test_enc_random(3000);
      "spill_enc_options": begin
        queue_option_sweep();
        run_encoder();
        check_option_coverage();
      end
      "spill_roundtrip": test_roundtrip(1500);
      "spill_enc_stalls": begin
        code_hold_pct = 10;
        test_roundtrip(1500);
      end
      "spill_enc_drain": begin
        test_enc_drain(60);
        reload_partitions();
      end
      "spill_cover_options": begin
        cover_watch = 1'b1;
        queue_option_sweep();
        run_encoder();
        check_option_coverage();
        reload_partitions();
      end
      "spill_reload_regions": begin
        test_enc_random(1500);
        reload_batches();
      end
      "spill_roundtrip_short": begin
        for (int g = 0; g < 800; g++)
        queue_group($urandom_range(0, 3), random_group($urandom_range(1, 4)));
        run_encoder();
        reload_partitions();
      end
      "spill_dec_options": test_dec_options();
      "spill_flush": test_flush();
      "spill_dec_bad": test_dec_bad();
      "spill_reset": test_reset();
      "perf_spill_pack": begin
        in_gap_pct = 0;
        code_ready_pct = 100;
        perf_pack(64);
      end
      "perf_spill_pack_scatter": begin
        in_gap_pct = 0;
        code_ready_pct = 100;
        perf_pack(1);
      end
      "spill_dec_bad_zero": test_dec_bad_zero();
      "perf_spill_reload", "perf_spill_reload_key", "perf_spill_reload_wide": begin
        key_ready_pct = 100;
        data_gap_pct = 0;
        lat_min = 200;
        lat_max = 200;
        if (test_name == "perf_spill_reload_key") perf_reload(ShapeKeyOnly, 3.6);
        else if (test_name == "perf_spill_reload_wide") perf_reload(ShapeWide, 2.0);
        else perf_reload(ShapeSmallPayload, 3.6);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) @(posedge clk);
    $display("%s: %0d records in, %0d words out, %0d records reloaded", test_name, records_in,
             words_out, keys_out);
    $display("TEST PASSED");
    $finish;
  end

endmodule
