// Single-port RAM wrapper
//
// Read data appears the cycle after a read request and is undefined in every
// other cycle. Simulation uses a plain array. With QAE_SYNTH_MACROS, arrays over
// MaxFlopBits are tiled from the cheapest fakeram shape by placed area, and the
// depth tile of a read is registered to select the macro outputs.
`include "qae_assert.svh"

module qae_ram_1p #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256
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

`ifdef QAE_SYNTH_MACROS
  localparam bit UseMacros = Width * Depth > MaxFlopBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (Depth < 2) begin : g_bad_depth
    $error("qae_ram_1p needs Depth >= 2");
  end

  if (UseMacros) begin : g_macro
    localparam int unsigned Shape = choose_1p(Depth, Width);
    localparam int unsigned MacroDepth = Shapes1p[Shape].depth;
    localparam int unsigned MacroWidth = Shapes1p[Shape].width;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned DepthTiles = ceil_div(Depth, MacroDepth);
    localparam int unsigned WidthTiles = ceil_div(Width, MacroWidth);
    localparam int unsigned RowW = WidthTiles * MacroWidth;
    localparam int unsigned TileW = DepthTiles > 1 ? $clog2(DepthTiles) : 1;

    logic [MacroAddrW-1:0] macro_addr;
    logic [TileW-1:0] tile;
    logic [TileW-1:0] read_tile_q;
    logic [DepthTiles-1:0] tile_sel;
    logic [RowW-1:0] wdata_row;
    logic [DepthTiles-1:0][RowW-1:0] rdata_row;

    assign macro_addr = MacroAddrW'(addr_i);
    assign wdata_row  = RowW'(wdata_i);

    // Tile select
    if (DepthTiles > 1) begin : g_tiles
      assign tile = TileW'(addr_i >> MacroAddrW);
    end else begin : g_one_tile
      assign tile = '0;
    end

    always_comb begin
      tile_sel = '0;
      tile_sel[tile] = req_i;
    end

    for (genvar d = 0; d < DepthTiles; d++) begin : g_depth
      for (genvar w = 0; w < WidthTiles; w++) begin : g_width
        qae_ram_macro_1p #(
            .Shape(Shape)
        ) u_macro (
            .clk_i  (clk_i),
            .ce_i   (tile_sel[d]),
            .we_i   (tile_sel[d] && we_i),
            .addr_i (macro_addr),
            .wdata_i(wdata_row[w*MacroWidth+:MacroWidth]),
            .rdata_o(rdata_row[d][w*MacroWidth+:MacroWidth])
        );
      end
    end

    // Output tile of the last read
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_tile_q <= tile;
      end
    end

    assign rdata_o = Width'(rdata_row[read_tile_q]);

    `QAE_ASSERT_ONEHOT0(OneTile, tile_sel, clk_i, 1'b1)

  end else begin : g_model
    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rdata_q;

    // Noise generator of this instance
`ifndef SYNTHESIS
`ifndef YOSYS
    bit          noise_own;
    logic [63:0] noise_state;

    qae_ram_noise u_noise (
        .clk_i  (clk_i),
        .own_o  (noise_own),
        .state_o(noise_state)
    );
`endif
`endif

    // Scrambled output outside read cycles in simulation, so that a user who
    // relies on held read data fails
    function automatic logic [Width-1:0] noise();
`ifdef SYNTHESIS
      return '0;
`elsif YOSYS
      return '0;
`else
      if (noise_own) return Width'({(Width + 63) / 64{noise_state}});
      return Width'({(Width + 31) / 32{$urandom()}});
`endif
    endfunction

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem[addr_i];
      end else begin
        rdata_q <= rdata_q ^ noise();
      end
    end

    assign rdata_o = rdata_q;
  end

  // Address range
  if (2 ** AddrW != Depth) begin : g_range_check
    // The wrapper has no reset, and the values sampled at the first clock
    // edge can predate the reset of the logic driving it, so that edge is
    // not checked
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
