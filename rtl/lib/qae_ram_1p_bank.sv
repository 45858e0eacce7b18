// One-port RAM bank of a given fakeram shape, macros side by side
//
// Read data appears the cycle after a read and is undefined in every other
// cycle. The bank is at most one macro deep, so the address goes straight to
// every macro of the row. With QAE_SYNTH_MACROS the words are tiled across
// macros of Shape (an index of qae_lib_pkg::Shapes1p), otherwise the model of
// qae_ram_1p is used.
`include "qae_assert.svh"

module qae_ram_1p_bank #(
    parameter int unsigned Width = 1024,
    parameter int unsigned Depth = 256,
    parameter int unsigned Shape = qae_lib_pkg::Fakeram7x256x256
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  import qae_lib_pkg::*;

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned MacroDepth = Shapes1p[Shape].depth;

  if (Depth < 2 || Depth > MacroDepth) begin : g_bad_depth
    $error("qae_ram_1p_bank needs 2 <= Depth <= the depth of its macro");
  end

`ifdef QAE_SYNTH_MACROS
  localparam int unsigned MacroWidth = Shapes1p[Shape].width;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned WidthTiles = ceil_div(Width, MacroWidth);
  localparam int unsigned RowW = WidthTiles * MacroWidth;

  logic [RowW-1:0] wdata_row;
  logic [RowW-1:0] rdata_row;

  assign wdata_row = RowW'(wdata_i);

  for (genvar w = 0; w < WidthTiles; w++) begin : g_width
    qae_ram_macro_1p #(
        .Shape(Shape)
    ) u_macro (
        .clk_i  (clk_i),
        .ce_i   (req_i),
        .we_i   (req_i && we_i),
        .addr_i (MacroAddrW'(addr_i)),
        .wdata_i(wdata_row[w*MacroWidth+:MacroWidth]),
        .rdata_o(rdata_row[w*MacroWidth+:MacroWidth])
    );
  end

  assign rdata_o = Width'(rdata_row);
`else
  // The plain RAM's model, so that a bank behaves and draws noise as every
  // other RAM of the engine in simulation
  qae_ram_1p #(
      .Width(Width),
      .Depth(Depth)
  ) u_model (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );
`endif

  // Address range
  if (2 ** AddrW != Depth) begin : g_range_check
    // The values sampled at the first clock edge can predate the reset of the
    // logic driving the bank, so that edge is not checked
`ifndef SYNTHESIS
`ifndef YOSYS
    logic armed_q;
    initial armed_q = 1'b0;
    always @(posedge clk_i) armed_q <= 1'b1;
`endif
`endif

    `QAE_ASSERT(AddrInRange, req_i |-> (addr_i < AddrW'(Depth)), clk_i, armed_q)
  end

endmodule
