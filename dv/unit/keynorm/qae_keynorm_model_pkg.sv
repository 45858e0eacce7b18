// Reference model of key normalization, CRC-32C and SQL key order
package qae_keynorm_model_pkg;
  import qae_pkg::*;

  typedef bit [7:0] byte_q_t[$];

  // One key column as the descriptor gives it
  typedef struct {
    col_type_e   col_type;
    int unsigned width;       // bytes of a TypeBytes column
    bit          nullable;
    bit          desc;
    bit          nulls_last;
  } key_col_t;

  typedef struct {
    int unsigned cols;
    key_col_t    col[MaxKeyCols];
    bit          sort_mode;
    bit          payload_en;
  } key_spec_t;

  typedef struct {
    bit [127:0] key;
    bit         key_null;
    bit [63:0]  payload;
  } norm_t;

  // CRC-32C, one bit at a time
  function automatic bit [31:0] crc32c(byte_q_t data, bit [31:0] init);
    bit [31:0] crc;
    bit feedback;
    crc = init;
    foreach (data[i]) begin
      for (int b = 0; b < 8; b++) begin
        feedback = crc[0] ^ data[i][b];
        crc = crc >> 1;
        if (feedback) crc = crc ^ 32'h82F63B78;
      end
    end
    return ~crc;
  endfunction

  function automatic byte_q_t string_bytes(string text);
    byte_q_t data;
    for (int i = 0; i < text.len(); i++) data.push_back(text[i]);
    return data;
  endfunction

  function automatic int unsigned type_bytes(key_col_t col);
    case (col.col_type)
      TypeI8, TypeU8: return 1;
      TypeI16, TypeU16: return 2;
      TypeI32, TypeU32: return 4;
      TypeI64, TypeU64, TypeF64: return 8;
      default: return col.width;
    endcase
  endfunction

  function automatic bit type_signed(col_type_e t);
    return t == TypeI8 || t == TypeI16 || t == TypeI32 || t == TypeI64;
  endfunction

  function automatic bit f64_is_nan(bit [62:0] magnitude);
    return magnitude[62:52] == 11'h7FF && magnitude[51:0] != 0;
  endfunction

  // Bytes of one value, most significant first, before direction and nulls
  function automatic byte_q_t value_bytes(key_col_t col, bit [127:0] value);
    byte_q_t out;
    int unsigned n;
    bit [127:0] v;
    bit [63:0] f;
    n = type_bytes(col);
    v = value;
    if (col.col_type == TypeF64) begin
      f = value[63:0];
      if (f64_is_nan(f[62:0])) f = 64'h7FF8000000000000;
      if (f == 64'h8000000000000000) f = 0;
      f = f[63] ? ~f : (f | 64'h8000000000000000);
      v = {64'd0, f};
    end else if (type_signed(col.col_type)) begin
      v[8*n-1] = ~v[8*n-1];
    end
    for (int i = n - 1; i >= 0; i--) out.push_back(v[8*i+:8]);
    return out;
  endfunction

  // Key bytes of a row as the specification states them
  function automatic norm_t normalize(key_spec_t spec, bit [127:0] value[MaxCols],
                                      bit is_null[MaxCols]);
    norm_t   result;
    byte_q_t key;
    byte_q_t part;
    result.key_null = 0;
    for (int unsigned k = 0; k < spec.cols; k++) begin
      if (is_null[k]) result.key_null = 1;
      if (spec.sort_mode && spec.col[k].nullable) begin
        if (spec.col[k].nulls_last) key.push_back(is_null[k] ? 8'h01 : 8'h00);
        else key.push_back(is_null[k] ? 8'h00 : 8'h01);
      end
      part = value_bytes(spec.col[k], value[k]);
      if (spec.sort_mode && is_null[k]) begin
        foreach (part[i]) part[i] = 8'h00;
      end
      if (spec.sort_mode && spec.col[k].desc) begin
        foreach (part[i]) part[i] = ~part[i];
      end
      foreach (part[i]) key.push_back(part[i]);
    end
    if (key.size() > 16) $fatal(1, "model: key of %0d bytes", key.size());
    while (key.size() < 16) key.push_back(8'h00);
    if (!spec.sort_mode && result.key_null) begin
      foreach (key[i]) key[i] = 8'h00;
    end
    for (int i = 0; i < 16; i++) result.key[127-8*i-:8] = key[i];
    result.payload = 0;
    if (spec.payload_en && !is_null[spec.cols]) result.payload = value[spec.cols][63:0];
    return result;
  endfunction

  function automatic byte_q_t key_bytes(bit [127:0] key);
    byte_q_t out;
    for (int i = 0; i < 16; i++) out.push_back(key[127-8*i-:8]);
    return out;
  endfunction

  // SQL order of two values of one column, -1, 0 or 1, without direction
  function automatic int compare_values(key_col_t col, bit [127:0] a, bit [127:0] b);
    int unsigned n;
    bit a_nan;
    bit b_nan;
    real ra;
    real rb;
    n = type_bytes(col);
    if (col.col_type == TypeF64) begin
      a_nan = f64_is_nan(a[62:0]);
      b_nan = f64_is_nan(b[62:0]);
      if (a_nan || b_nan) return (a_nan && b_nan) ? 0 : (a_nan ? 1 : -1);
      ra = $bitstoreal(a[63:0]);
      rb = $bitstoreal(b[63:0]);
      return (ra < rb) ? -1 : ((ra > rb) ? 1 : 0);
    end
    if (type_signed(col.col_type)) begin
      longint sa;
      longint sb;
      sa = longint'(a[63:0] << (64 - 8 * n)) >>> (64 - 8 * n);
      sb = longint'(b[63:0] << (64 - 8 * n)) >>> (64 - 8 * n);
      return (sa < sb) ? -1 : ((sa > sb) ? 1 : 0);
    end
    // unsigned integers and byte strings compare as unsigned numbers
    if (n < 16) begin
      a = a & ((128'd1 << (8 * n)) - 1);
      b = b & ((128'd1 << (8 * n)) - 1);
    end
    return (a < b) ? -1 : ((a > b) ? 1 : 0);
  endfunction

  // SQL order of two rows under a sort key
  function automatic int compare_rows(key_spec_t spec, bit [127:0] a[MaxCols], bit a_null[MaxCols],
                                      bit [127:0] b[MaxCols], bit b_null[MaxCols]);
    int c;
    for (int unsigned k = 0; k < spec.cols; k++) begin
      if (a_null[k] || b_null[k]) begin
        if (a_null[k] && b_null[k]) continue;
        // nulls sort first unless nulls_last, whatever the direction
        if (a_null[k]) return spec.col[k].nulls_last ? 1 : -1;
        return spec.col[k].nulls_last ? -1 : 1;
      end
      c = compare_values(spec.col[k], a[k], b[k]);
      if (spec.col[k].desc) c = -c;
      if (c != 0) return c;
    end
    return 0;
  endfunction

endpackage
