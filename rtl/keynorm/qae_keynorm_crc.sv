`include "qae_assert.svh"

// CRC-32C of a fixed number of bytes, in two pipeline stages. The first
// stage takes each four-byte chunk into a CRC register from zero, and the
// second moves every chunk result past the bytes that follow it and adds the
// seed term. Both steps are constant XOR matrices, so each output
// bit is a balanced XOR tree of at most 32 or about 100 inputs.
module qae_keynorm_crc
  import qae_pkg::*;
  import qae_keynorm_pkg::*;
#(
    parameter int unsigned Bytes = KeyBytes,
    parameter logic [31:0] Seed = HashSeed
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               chunk_en_i,
    input  logic               sum_en_i,
    input  logic [8*Bytes-1:0] data_i,
    output logic [       31:0] hash_o
);

  localparam int unsigned Chunks = (Bytes + ChunkBytes - 1) / ChunkBytes;
  localparam logic [31:0] SeedTerm = crc_zeros(Seed, Bytes) ^ CrcXorOut;

  logic [Chunks-1:0][31:0] part_q;
  logic [Chunks-1:0][31:0] moved;
  logic [31:0] sum;
  logic [31:0] hash_q;

  for (genvar c = 0; c < Chunks; c++) begin : g_chunk
    localparam int unsigned Len = (Bytes - ChunkBytes * c) < ChunkBytes ?
        (Bytes - ChunkBytes * c) : ChunkBytes;
    localparam int unsigned Top = 8 * (Bytes - ChunkBytes * c) - 1;
    localparam int unsigned After = Bytes - ChunkBytes * c - Len;
    localparam crc_matrix_t ChunkMatrix = chunk_matrix(Len);
    localparam crc_matrix_t MoveMatrix = zeros_matrix(After);

    logic [31:0] chunk;

    assign chunk = 32'(data_i[Top-:8*Len]);

    // Chunk register
    always_ff @(posedge clk_i) begin
      if (chunk_en_i) begin
        part_q[c] <= matrix_apply(ChunkMatrix, chunk);
      end
    end

    // Move past the later bytes
    if (After == 0) begin : g_last
      assign moved[c] = part_q[c];
    end else begin : g_move
      assign moved[c] = matrix_apply(MoveMatrix, part_q[c]);
    end
  end

  always_comb begin
    sum = '0;
    for (int unsigned c = 0; c < Chunks; c++) begin
      sum ^= moved[c];
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_en_i) begin
      hash_q <= sum ^ SeedTerm;
    end
  end

  assign hash_o = hash_q;

  `QAE_ASSERT_KNOWN(ChunkEnKnown, chunk_en_i)
  `QAE_ASSERT_KNOWN(SumEnKnown, sum_en_i)

endmodule
