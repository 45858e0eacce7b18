// Reference model of spill group coding, written from the interface
// specification (Block coding and Spilled partitions)
package qae_spill_model_pkg;

  localparam int NumFields = 4;
  localparam int Widths[NumFields] = '{64, 64, 32, 64};
  localparam int MaxQuotient = 16;
  localparam int ModePacked = 0;
  localparam int ModeConst = 1;
  localparam int ModeRice = 2;

  // A record as its four coded fields
  typedef struct {bit [63:0] field[NumFields];} mrec_t;

  typedef struct {
    int option;
    int cost;
    int depth;
  } choice_t;

  typedef bit [63:0] word_q_t[$];
  typedef mrec_t rec_q_t[$];
  typedef bit [63:0] value_q_t[$];
  typedef byte unsigned byte_q_t[$];

  function automatic bit [63:0] width_mask(int width);
    return (width == 64) ? '1 : ((64'd1 << width) - 1);
  endfunction

  function automatic bit [63:0] zigzag(bit [63:0] diff, int width);
    bit [63:0] d;
    bit sign;
    d = diff & width_mask(width);
    sign = d[width-1];
    return ((d << 1) ^ (sign ? '1 : '0)) & width_mask(width);
  endfunction

  function automatic int depth_of(bit [63:0] value);
    for (int i = 63; i >= 0; i--) if (value[i]) return i + 1;
    return 0;
  endfunction

  function automatic value_q_t mapped_diffs(value_q_t vals, int width);
    value_q_t out;
    for (int i = 1; i < vals.size(); i++) out.push_back(zigzag(vals[i] - vals[i-1], width));
    return out;
  endfunction

  // Payload bits of one option, -1 when the option cannot code the values
  function automatic int option_cost(value_q_t vals, int width, int option);
    value_q_t m;
    bit [63:0] ored;
    int cost;
    int k;
    ored = 0;
    foreach (vals[i]) ored |= vals[i];
    if (option == 0) return vals.size() * depth_of(ored);
    if (option == 1) begin
      foreach (vals[i]) if (vals[i] != vals[0]) return -1;
      return width;
    end
    k = option - 2;
    if (k >= width) return -1;
    m = mapped_diffs(vals, width);
    cost = width;
    foreach (m[i]) begin
      bit [63:0] q;
      q = m[i] >> k;
      if (q > MaxQuotient) return -1;
      cost += int'(q) + 1 + k;
    end
    return cost;
  endfunction

  function automatic choice_t choose(value_q_t vals, int width);
    choice_t best;
    bit [63:0] ored;
    ored = 0;
    foreach (vals[i]) ored |= vals[i];
    best.option = -1;
    best.cost   = 0;
    best.depth  = depth_of(ored);
    for (int o = 0; o < 2 + width; o++) begin
      int c;
      c = option_cost(vals, width, o);
      if (c >= 0 && (best.option < 0 || c < best.cost)) begin
        best.option = o;
        best.cost   = c;
      end
    end
    return best;
  endfunction

  // Bits are appended from bit 0 of the first word upward
  class bit_writer;
    word_q_t words;
    int nbits;

    function new();
      nbits = 0;
    endfunction

    function void put(bit [63:0] value, int len);
      for (int i = 0; i < len; i++) begin
        if (nbits % 64 == 0) words.push_back(0);
        words[words.size()-1][nbits%64] = value[i];
        nbits++;
      end
    endfunction
  endclass

  // Payload words of one block coded with the given option and bit width
  function automatic word_q_t code_block(value_q_t vals, int width, int option, int packed_bits);
    bit_writer w;
    value_q_t  m;
    w = new();
    if (option == 0) begin
      foreach (vals[i]) w.put(vals[i], packed_bits);
    end else if (option == 1) begin
      w.put(vals[0], width);
    end else begin
      int k;
      k = option - 2;
      m = mapped_diffs(vals, width);
      w.put(vals[0], width);
      foreach (m[i]) begin
        int q;
        q = int'(m[i] >> k);
        w.put(0, q);
        w.put(1, 1);
        w.put(m[i], k);
      end
    end
    return w.words;
  endfunction

  function automatic value_q_t field_values(rec_q_t recs, int field);
    value_q_t vals;
    foreach (recs[i]) vals.push_back(recs[i].field[field] & width_mask(Widths[field]));
    return vals;
  endfunction

  // One group: header word, then the four blocks. A forced option of -1 means
  // the exact choice, and a forced packed width of -1 means the bit depth.
  function automatic word_q_t code_group(rec_q_t recs, output choice_t choice[NumFields],
                                         input int force_option[NumFields] = '{-1, -1, -1, -1},
                                         input int force_bits[NumFields] = '{-1, -1, -1, -1});
    word_q_t out;
    word_q_t blocks[NumFields];
    bit [63:0] hdr;
    hdr = 0;
    hdr[3:0] = recs.size() - 1;
    for (int f = 0; f < NumFields; f++) begin
      value_q_t vals;
      int option;
      int bits;
      int mode;
      int param;
      vals = field_values(recs, f);
      choice[f] = choose(vals, Widths[f]);
      option = (force_option[f] >= 0) ? force_option[f] : choice[f].option;
      bits = (force_bits[f] >= 0) ? force_bits[f] : choice[f].depth;
      blocks[f] = code_block(vals, Widths[f], option, bits);
      mode = (option >= 2) ? ModeRice : option;
      param = (option >= 2) ? option - 2 : (option == 0 ? bits : 0);
      hdr[4+14*f+:14] = {5'(blocks[f].size()), 7'(param), 2'(mode)};
    end
    out.push_back(hdr);
    for (int f = 0; f < NumFields; f++) foreach (blocks[f][i]) out.push_back(blocks[f][i]);
    return out;
  endfunction

  // CRC-32C, one bit at a time, of the key bytes from the most significant
  function automatic bit [31:0] crc32c(bit [127:0] key, bit [31:0] init);
    bit [31:0] crc;
    crc = init;
    for (int i = 0; i < 16; i++) begin
      bit [7:0] data;
      data = key[127-8*i-:8];
      for (int b = 0; b < 8; b++) begin
        bit feedback;
        feedback = crc[0] ^ data[b];
        crc = crc >> 1;
        if (feedback) crc = crc ^ 32'h82F63B78;
      end
    end
    return ~crc;
  endfunction

endpackage
