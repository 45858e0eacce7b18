// Page encoder, column generator and error injection for the page decoder testbench
package qae_pagedec_tb_pkg;
  import qae_pkg::*;

  typedef bit [127:0] val_t;

  // Encoder mode of a column
  typedef enum int {
    EncExact,
    EncPackedMin,
    EncPackedFull,
    EncConst,
    EncRice
  } enc_mode_e;

  // Value pattern of a column
  typedef enum int {
    GenUniform,
    GenNarrow,
    GenWalk,
    GenRuns,
    GenMixed
  } gen_e;

  // Page format errors the decoder must report
  typedef enum int {
    InjMagic,
    InjType,
    InjWidth,
    InjRowsZero,
    InjBitmapNonNull,
    InjValuesBitmap,
    InjValuesRows,
    InjMode3,
    InjWidthGtW,
    InjKGeW,
    InjQuotient,
    InjConstWide,
    InjRiceWide,
    InjCount,
    InjPayloadPacked,
    InjPayloadRice,
    InjRiceShort,
    InjRiceLong,
    InjPageBytes,
    InjFirstRow,
    InjStreamLong,
    InjStreamShort,
    InjRowsShort,
    InjRowsLong,
    InjNone
  } inj_e;

  function automatic int unsigned type_bits(col_type_e t, int unsigned width_m1);
    case (t)
      TypeI8, TypeU8: return 8;
      TypeI16, TypeU16: return 16;
      TypeI32, TypeU32: return 32;
      TypeBytes: begin
        if (width_m1 == 0) return 8;
        if (width_m1 < 2) return 16;
        if (width_m1 < 4) return 32;
        if (width_m1 < 8) return 64;
        return 128;
      end
      default: return 64;
    endcase
  endfunction

  function automatic bit type_signed(col_type_e t);
    return t inside {TypeI8, TypeI16, TypeI32, TypeI64};
  endfunction

  function automatic val_t wmask(int unsigned w);
    return (w >= 128) ? '1 : ((val_t'(1) << w) - 1);
  endfunction

  function automatic val_t zz(val_t v, int unsigned w);
    val_t s;
    s = v[w-1] ? wmask(w) : '0;
    return ((v << 1) ^ s) & wmask(w);
  endfunction

  function automatic int unsigned depth_of(val_t v);
    for (int i = 127; i >= 0; i--) if (v[i]) return i + 1;
    return 0;
  endfunction

  function automatic val_t rand_val(int unsigned bits);
    val_t v;
    for (int i = 0; i < 4; i++) v[32*i+:32] = $urandom();
    return v & wmask(bits);
  endfunction

  // Little-endian bit stream of 64-bit words
  class bit_writer;
    bit [63:0] words[$];
    int unsigned nbits = 0;

    function void put(val_t v, int unsigned n);
      for (int i = 0; i < n; i++) begin
        if (nbits % 64 == 0) words.push_back('0);
        words[nbits/64][nbits%64] = v[i];
        nbits++;
      end
    endfunction
  endclass

  // One column, its values and its encoded page stream
  class pd_col;
    col_type_e              col_type;
    int unsigned            width_m1;
    int unsigned            w;
    bit                     is_signed;
    bit                     nullable;
    val_t                   value        [$];
    bit                     is_null      [$];

    // Encoding choices
    enc_mode_e              mode              = EncExact;
    int unsigned            page_rows    [$];
    bit                     bitmap_always     = 1'b0;
    int                     fixed_k           = -1;

    // Encoded stream
    bit              [63:0] words        [$];
    int unsigned            page_word    [$];
    int unsigned            page_first   [$];
    longint unsigned        addr;
    int unsigned            bytes;

    // Error injection
    inj_e                   inject            = InjNone;
    int unsigned            inject_page       = 0;
    int unsigned            rows_cfg;

    // Per-mode block counts, for coverage of the choice
    int unsigned            mode_count   [3];

    function new(col_type_e t, int unsigned width_m1 = 0, bit nullable = 1'b0);
      this.col_type = t;
      this.width_m1 = (t == TypeBytes) ? width_m1 : 0;
      this.w = type_bits(t, this.width_m1);
      this.is_signed = type_signed(t);
      this.nullable = nullable;
    endfunction

    function int unsigned value_bits();
      return (col_type == TypeBytes) ? 8 * (width_m1 + 1) : w;
    endfunction

    // Values of rows with a pattern and a null probability in percent
    function void generate_rows(int unsigned rows, gen_e gen, int unsigned null_pct);
      val_t        cur;
      int unsigned depth;
      int unsigned vb;
      gen_e        g;
      vb = value_bits();
      cur = rand_val(vb);
      depth = $urandom_range(vb, 0);
      for (int unsigned r = 0; r < rows; r++) begin
        val_t v;
        g = gen;
        if (gen == GenMixed) g = gen_e'((r / 37 + $urandom_range(1, 0)) % 4);
        case (g)
          GenUniform: v = rand_val(vb);
          GenNarrow: begin
            if (r % 16 == 0) depth = $urandom_range(vb, 0);
            v = rand_val(vb) & wmask(depth);
            if (is_signed && $urandom_range(1, 0) != 0 && depth > 0) v = (~v) & wmask(w);
          end
          GenWalk: begin
            int step;
            step = $urandom_range(40, 0) - 20;
            if ($urandom_range(15, 0) == 0) step = step * 997;
            cur = (cur + val_t'(step)) & wmask(vb);
            v   = cur;
          end
          default: begin
            if ($urandom_range(40, 0) == 0) cur = rand_val(vb);
            v = cur;
          end
        endcase
        value.push_back(v & wmask(vb));
        is_null.push_back(nullable && ($urandom_range(99, 0) < null_pct));
      end
    endfunction

    function void set_null_rows(int unsigned first, int unsigned count);
      for (int unsigned r = first; r < first + count && r < is_null.size(); r++) is_null[r] = 1'b1;
    endfunction

    // Random page split, sizes between lo and hi rows
    function void split_pages(int unsigned lo, int unsigned hi);
      int unsigned left;
      left = value.size();
      page_rows.delete();
      while (left > 0) begin
        int unsigned n;
        n = $urandom_range(hi, lo);
        if (n > left) n = left;
        if (n == 0) n = 1;
        page_rows.push_back(n);
        left -= n;
      end
    endfunction

    // Rice cost of a block with parameter k, -1 when a quotient is above 16
    function longint rice_cost(val_t vals[$], int unsigned k, bit allow_big = 1'b0);
      longint cost;
      cost = longint'(w);
      for (int i = 1; i < vals.size(); i++) begin
        val_t m;
        val_t q;
        m = zz((vals[i] - vals[i-1]) & wmask(w), w);
        q = m >> k;
        if (q > 16 && !allow_big) return -1;
        cost += longint'(q) + 1 + longint'(k);
      end
      return cost;
    endfunction

    // One block: header word then payload
    function void encode_block(val_t vals[$], ref bit [63:0] out[$], input bit force_big_q = 1'b0,
                               input bit pad_word = 1'b0, input bit drop_word = 1'b0,
                               input bit pad_full = 1'b0);
      val_t               mapped    [$];
      val_t               orv;
      int unsigned        n;
      int unsigned        d;
      longint             best_cost;
      int                 best;
      bit                 all_same;
      bit_writer          bw;
      bit          [63:0] hdr;
      int unsigned        param;

      n = vals.size();
      orv = '0;
      all_same = 1'b1;
      foreach (vals[i]) begin
        mapped.push_back(is_signed ? zz(vals[i], w) : vals[i]);
        orv |= mapped[i];
        if (vals[i] != vals[0]) all_same = 1'b0;
      end
      d = depth_of(orv);

      // Exact choice: least cost, then the lowest option number
      best = 0;
      best_cost = longint'(n) * d;
      if (w <= 64) begin
        if (all_same && longint'(w) < best_cost) begin
          best = 1;
          best_cost = longint'(w);
        end
        for (int unsigned k = 0; k < w; k++) begin
          longint c;
          c = rice_cost(vals, k);
          if (c >= 0 && c < best_cost) begin
            best = 2 + k;
            best_cost = c;
          end
        end
      end

      param = d;
      case (mode)
        EncPackedMin: best = 0;
        EncPackedFull: begin
          best  = 0;
          param = w;
        end
        EncConst: if (all_same && w <= 64) best = 1;
        EncRice: begin
          if (w <= 64) begin
            longint bc;
            bc = -1;
            for (int unsigned k = 0; k < w; k++) begin
              longint c;
              c = rice_cost(vals, k);
              if (c >= 0 && (bc < 0 || c < bc)) begin
                bc   = c;
                best = 2 + k;
              end
            end
          end
        end
        default: ;
      endcase
      if (fixed_k >= 0 && w <= 64 && fixed_k < int'(w) && (rice_cost(
              vals, fixed_k
          ) >= 0 || force_big_q)) begin
        best = 2 + fixed_k;
      end

      bw = new();
      if (best == 0) begin
        foreach (mapped[i]) bw.put(mapped[i], param);
        mode_count[0]++;
      end else if (best == 1) begin
        bw.put(vals[0], w);
        param = 0;
        mode_count[1]++;
      end else begin
        param = best - 2;
        bw.put(vals[0], w);
        for (int i = 1; i < n; i++) begin
          val_t m;
          val_t q;
          m = zz((vals[i] - vals[i-1]) & wmask(w), w);
          q = m >> param;
          bw.put('0, (q > 64) ? 64 : int'(q));
          bw.put(1, 1);
          bw.put(m, param);
        end
        mode_count[2]++;
      end
      if (pad_word) bw.words.push_back('0);
      // Payload errors of Rice blocks: one word short, or zero words up to 32
      if (best >= 2 && drop_word) void'(bw.words.pop_back());
      if (best >= 2 && pad_full) while (bw.words.size() < 32) bw.words.push_back('0);

      hdr = '0;
      hdr[1:0] = (best == 0) ? 2'd0 : (best == 1) ? 2'd1 : 2'd2;
      hdr[9:2] = param[7:0];
      hdr[13:10] = 4'(n - 1);
      hdr[31:16] = 16'(bw.words.size());
      out.push_back(hdr);
      foreach (bw.words[i]) out.push_back(bw.words[i]);
    endfunction

    // Whole page stream, with the error chosen for this column
    function void encode();
      int unsigned row;
      words.delete();
      page_word.delete();
      page_first.delete();
      mode_count = '{default: 0};
      row = 0;
      foreach (page_rows[p]) begin
        bit          [63:0] page      [$];
        val_t               vals      [$];
        bit                 has_nulls;
        int unsigned        nrows;
        int unsigned        nvals;
        bit [63:0] h0, h1;
        bit          inj;
        int unsigned blk;

        inj = (inject != InjNone) && (p == inject_page);
        nrows = page_rows[p];
        has_nulls = 1'b0;
        for (int unsigned r = row; r < row + nrows; r++) begin
          if (is_null[r]) has_nulls = 1'b1;
          else vals.push_back(value[r]);
        end
        if (nullable && bitmap_always) has_nulls = 1'b1;
        if (inj && inject == InjBitmapNonNull) has_nulls = 1'b1;
        nvals = vals.size();

        page.push_back('0);
        page.push_back('0);
        if (has_nulls) begin
          for (int unsigned i = 0; i < (nrows + 63) / 64; i++) begin
            bit [63:0] bm;
            bm = '0;
            for (int unsigned b = 0; b < 64 && i * 64 + b < nrows; b++) bm[b] = is_null[row+i*64+b];
            if (inj && inject == InjValuesBitmap && i == 0) bm[0] = !bm[0];
            page.push_back(bm);
          end
        end

        blk = 0;
        for (int unsigned i = 0; i < nvals; i += 16) begin
          val_t bv[$];
          int unsigned first_word;
          for (int unsigned j = i; j < i + 16 && j < nvals; j++) bv.push_back(vals[j]);
          first_word = page.size();
          encode_block(bv, page, inj && inject == InjQuotient && blk == 0,
                       inj && inject == InjPayloadRice && blk == 0,
                       inj && inject == InjRiceShort && blk == 0,
                       inj && inject == InjRiceLong && blk == 0);
          if (inj && blk == 0) begin
            case (inject)
              InjMode3: page[first_word][1:0] = 2'd3;
              InjWidthGtW: begin
                page[first_word][1:0] = 2'd0;
                page[first_word][9:2] = 8'(w + 1);
              end
              InjKGeW: begin
                page[first_word][1:0] = 2'd2;
                page[first_word][9:2] = 8'(w);
              end
              InjConstWide: page[first_word][1:0] = 2'd1;
              InjRiceWide: page[first_word][1:0] = 2'd2;
              InjCount: page[first_word][13:10] = page[first_word][13:10] - 4'd1;
              InjPayloadPacked: page[first_word][31:16] = page[first_word][31:16] + 16'd1;
              default: ;
            endcase
          end
          blk++;
        end

        h0 = '0;
        h0[15:0] = PageMagic;
        h0[19:16] = 4'(col_type);
        h0[23:20] = 4'(width_m1);
        h0[24] = has_nulls;
        h0[47:32] = 16'(nrows);
        h0[63:48] = 16'(nvals);
        h1[31:0] = 32'(8 * page.size());
        h1[63:32] = 32'(row);
        if (inj) begin
          case (inject)
            InjMagic: h0[15:0] = h0[15:0] ^ 16'h0100;
            InjType: h0[19:16] = (col_type == TypeU64) ? 4'(TypeI64) : 4'(TypeU64);
            InjWidth: h0[23:20] = h0[23:20] + 4'd1;
            InjRowsZero: h0[47:32] = '0;
            InjValuesRows: h0[63:48] = h0[63:48] - 16'd1;
            InjPageBytes: h1[31:0] = h1[31:0] + 32'd8;
            InjFirstRow: h1[63:32] = h1[63:32] + 32'd1;
            default: ;
          endcase
        end
        page[0] = h0;
        page[1] = h1;

        page_word.push_back(words.size());
        page_first.push_back(row);
        foreach (page[i]) words.push_back(page[i]);
        row += nrows;
      end

      bytes = 8 * words.size();
      rows_cfg = value.size();
      case (inject)
        InjStreamLong: bytes += 8;
        InjStreamShort: bytes -= 8;
        InjRowsShort: rows_cfg += 1;
        InjRowsLong: rows_cfg -= 1;
        default: ;
      endcase
    endfunction

    // Page number the decoder must report for the injected error
    function int unsigned expect_page();
      case (inject)
        InjStreamLong, InjRowsShort: return page_rows.size();
        InjStreamShort: return page_rows.size() - 1;
        InjRowsLong: return page_rows.size() - 1;
        default: return inject_page;
      endcase
    endfunction

    function col_cfg_t cfg();
      col_cfg_t c;
      c.col_type = col_type;
      c.width_m1 = 4'(width_m1);
      c.nullable = nullable;
      c.addr = AxiAddrW'(addr);
      c.bytes = bytes;
      return c;
    endfunction
  endclass

  // A table of up to nine columns read together
  class pd_table;
    pd_col       cols [$];
    int unsigned rows;

    function scan_cfg_t cfg();
      scan_cfg_t c;
      c = '0;
      c.num_cols = (ColSlotW + 1)'(cols.size());
      c.rows = rows;
      foreach (cols[i]) begin
        c.col[i] = cols[i].cfg();
        if (cols[i].inject inside {InjRowsShort, InjRowsLong}) c.rows = cols[i].rows_cfg;
      end
      return c;
    endfunction
  endclass

endpackage
