// Proof model of the two-port RAM wrapper
//
// Read data is exact where the model keeps it and free everywhere else:
// outside read cycles and on a read of the word written in the same cycle.
// Three defines shrink the model further. QAE_FV_KEEP_BITS keeps only that many
// low bits of every word, or of every QAE_FV_KEEP_STRIDE bits of a word that
// packs several records, and QAE_FV_ONE_ROW_BITS keeps only one row, picked
// by the harness through track_q, of a RAM larger than that. Every bit that
// is not kept reads as free data, so the model over-approximates the RAM and
// a proof on it holds for the real one.
module qae_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256
) (
    input  logic                     clk_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i
);

  localparam int unsigned AddrW = $clog2(Depth);
`ifdef QAE_FV_KEEP_STRIDE
  localparam int unsigned Stride =
      (Width % `QAE_FV_KEEP_STRIDE == 0) ? `QAE_FV_KEEP_STRIDE : Width;
`else
  localparam int unsigned Stride = Width;
`endif
  localparam int unsigned Slices = Width / Stride;
`ifdef QAE_FV_KEEP_BITS
  localparam int unsigned SliceKeep = (Stride < `QAE_FV_KEEP_BITS) ? Stride : `QAE_FV_KEEP_BITS;
`else
  localparam int unsigned SliceKeep = Stride;
`endif
  localparam int unsigned Keep = Slices * SliceKeep;
`ifdef QAE_FV_ONE_ROW_BITS
  localparam bit OneRow = Width * Depth > `QAE_FV_ONE_ROW_BITS;
`else
  localparam bit OneRow = 1'b0;
`endif

  // Left undriven on purpose: the proof flow turns it into a free input
  logic [Width-1:0] noise;
  logic [ Keep-1:0] rdata_q;
  logic [ Keep-1:0] wkeep;
  logic             clash;

  assign clash = we_i && (waddr_i == raddr_i);

  for (genvar k = 0; k < Slices; k++) begin : g_keep
    assign wkeep[k*SliceKeep+:SliceKeep] = wdata_i[k*Stride+:SliceKeep];
  end

  if (OneRow) begin : g_one_row
    logic [AddrW-1:0] track_q;
    logic [ Keep-1:0] word_q;

    // Never reset, so the proof may start it at any row
    always_ff @(posedge clk_i) begin
      track_q <= track_q;
    end

    always_ff @(posedge clk_i) begin
      if (we_i && (waddr_i == track_q)) word_q <= wkeep;
    end

    always_ff @(posedge clk_i) begin
      if (re_i && (raddr_i == track_q) && !clash) rdata_q <= word_q;
      else rdata_q <= noise[Keep-1:0];
    end
  end else begin : g_full
    logic [Keep-1:0] mem[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) mem[waddr_i] <= wkeep;
    end

    always_ff @(posedge clk_i) begin
      if (re_i && !clash) rdata_q <= mem[raddr_i];
      else rdata_q <= noise[Keep-1:0];
    end
  end

  if (Keep < Width) begin : g_part
    always_comb begin
      rdata_o = noise;
      for (int unsigned k = 0; k < Slices; k++) begin
        rdata_o[k*Stride+:SliceKeep] = rdata_q[k*SliceKeep+:SliceKeep];
      end
    end
  end else begin : g_all
    assign rdata_o = rdata_q;
  end

endmodule
