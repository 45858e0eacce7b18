// Key normalization types and CRC-32C matrix builders
package qae_keynorm_pkg;
  import qae_pkg::*;

  localparam logic [31:0] CrcPoly = 32'h82F6_3B78;
  localparam logic [31:0] CrcXorOut = 32'hFFFF_FFFF;
  localparam int unsigned ChunkBytes = 4;

  // Row i holds the input bits that feed CRC register bit i
  typedef logic [31:0][31:0] crc_matrix_t;

  // Layout of one key column, derived from the configuration
  typedef struct packed {
    logic        is_f64;
    logic [3:0]  sign_sel;   // sign bit at 7, 15, 31 or 63
    logic [15:0] byte_mask;  // value bytes, counted from the low end
    logic        invert;
    logic        null_byte;
    logic        null_code;  // null byte of a null row
    logic [15:0] null_pos;   // key byte that holds the null byte
    logic        fits;
    logic [3:0]  shift;      // bytes from the low end up to the column
  } col_layout_t;

  // Record between normalization and hashing
  typedef struct packed {
    logic [KeyW-1:0]     key;
    logic                key_null;
    row_id_t             row_id;
    logic [PayloadW-1:0] payload;
  } norm_rec_t;

  // Reflected CRC-32C over one byte, bit by bit. Only used on constants.
  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] state;
    state = crc ^ {24'd0, data};
    for (int unsigned b = 0; b < 8; b++) begin
      state = state[0] ? ((state >> 1) ^ CrcPoly) : (state >> 1);
    end
    return state;
  endfunction

  // Register after a run of zero bytes
  function automatic logic [31:0] crc_zeros(logic [31:0] crc, int unsigned bytes);
    logic [31:0] state;
    state = crc;
    for (int unsigned i = 0; i < bytes; i++) begin
      state = crc_byte(state, 8'd0);
    end
    return state;
  endfunction

  // Register after a chunk of up to four bytes from a zero register. The
  // first byte sits in the top bits of the chunk, so bit i of the input
  // belongs to byte bytes-1-i/8.
  function automatic crc_matrix_t chunk_matrix(int unsigned bytes);
    crc_matrix_t matrix;
    logic [31:0] data;
    logic [31:0] state;
    matrix = '0;
    for (int unsigned i = 0; i < 8 * bytes; i++) begin
      data  = 32'd1 << i;
      state = '0;
      for (int unsigned j = 0; j < bytes; j++) begin
        state = crc_byte(state, 8'(data >> (8 * (bytes - 1 - j))));
      end
      for (int unsigned r = 0; r < 32; r++) begin
        matrix[r][i] = state[r];
      end
    end
    return matrix;
  endfunction

  // Advance of the register over a run of zero bytes
  function automatic crc_matrix_t zeros_matrix(int unsigned bytes);
    crc_matrix_t matrix;
    logic [31:0] state;
    matrix = '0;
    for (int unsigned i = 0; i < 32; i++) begin
      state = crc_zeros(32'd1 << i, bytes);
      for (int unsigned r = 0; r < 32; r++) begin
        matrix[r][i] = state[r];
      end
    end
    return matrix;
  endfunction

  function automatic logic [31:0] matrix_apply(crc_matrix_t matrix, logic [31:0] data);
    logic [31:0] result;
    for (int unsigned r = 0; r < 32; r++) begin
      result[r] = ^(matrix[r] & data);
    end
    return result;
  endfunction

endpackage
