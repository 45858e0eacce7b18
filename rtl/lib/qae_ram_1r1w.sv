// RAM wrapper with one read and one write port
//
// Read data appears the cycle after re_i and is undefined in every other cycle.
// A read of the address written in the same cycle returns undefined data, so
// users forward it themselves. With QAE_SYNTH_MACROS, arrays over MaxFlopBits
// are tiled from register file macros, and narrow words are folded several to
// a macro row and written through the bit mask.
`include "qae_assert.svh"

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

  import qae_lib_pkg::*;

  localparam int unsigned AddrW = $clog2(Depth);

`ifdef QAE_SYNTH_MACROS
  localparam bit UseMacros = Width * Depth > MaxFlopBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (Depth < 2) begin : g_bad_depth
    $error("qae_ram_1r1w needs Depth >= 2");
  end

  if (UseMacros) begin : g_macro
    localparam macro_choice_t Choice = choose_2p(Depth, Width);
    localparam int unsigned Shape = Choice.shape;
    localparam int unsigned FoldLog2 = Choice.fold_log2;
    localparam int unsigned Fold = 2 ** FoldLog2;
    localparam int unsigned SlotW = FoldLog2 > 0 ? FoldLog2 : 1;
    localparam int unsigned MacroDepth = Shapes2p[Shape].depth;
    localparam int unsigned MacroWidth = Shapes2p[Shape].width;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = ceil_div(Depth, Fold);
    localparam int unsigned RowAddrW = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned DepthTiles = ceil_div(Rows, MacroDepth);
    localparam int unsigned WidthTiles = ceil_div(Width * Fold, MacroWidth);
    localparam int unsigned RowW = WidthTiles * MacroWidth;
    localparam int unsigned TileW = DepthTiles > 1 ? $clog2(DepthTiles) : 1;

    logic [RowAddrW-1:0] read_row;
    logic [RowAddrW-1:0] write_row;
    logic [SlotW-1:0] read_slot;
    logic [SlotW-1:0] write_slot;
    logic [SlotW-1:0] read_slot_q;
    logic [TileW-1:0] read_tile;
    logic [TileW-1:0] write_tile;
    logic [TileW-1:0] read_tile_q;
    logic [DepthTiles-1:0] read_sel;
    logic [DepthTiles-1:0] write_sel;
    logic [RowW-1:0] wdata_row;
    logic [RowW-1:0] wmask_row;
    logic [DepthTiles-1:0][RowW-1:0] rdata_row;
    logic [RowW-1:0] rdata_tile;

    // Row, slot and tile of each port
    assign read_row  = RowAddrW'(raddr_i >> FoldLog2);
    assign write_row = RowAddrW'(waddr_i >> FoldLog2);

    if (FoldLog2 > 0) begin : g_fold
      assign read_slot  = raddr_i[SlotW-1:0];
      assign write_slot = waddr_i[SlotW-1:0];
    end else begin : g_no_fold
      assign read_slot  = '0;
      assign write_slot = '0;
    end

    if (DepthTiles > 1) begin : g_tiles
      assign read_tile  = TileW'(read_row >> MacroAddrW);
      assign write_tile = TileW'(write_row >> MacroAddrW);
    end else begin : g_one_tile
      assign read_tile  = '0;
      assign write_tile = '0;
    end

    always_comb begin
      read_sel = '0;
      read_sel[read_tile] = re_i;
      write_sel = '0;
      write_sel[write_tile] = we_i;
    end

    // Write data and mask of the addressed slot
    always_comb begin
      wdata_row = '0;
      wmask_row = '0;
      for (int unsigned s = 0; s < Fold; s++) begin
        wdata_row[s*Width+:Width] = wdata_i;
        wmask_row[s*Width+:Width] = {Width{write_slot == SlotW'(s)}};
      end
    end

    for (genvar d = 0; d < DepthTiles; d++) begin : g_depth
      for (genvar w = 0; w < WidthTiles; w++) begin : g_width
        qae_ram_macro_1r1w #(
            .Shape(Shape)
        ) u_macro (
            .clk_i  (clk_i),
            .re_i   (read_sel[d]),
            .raddr_i(MacroAddrW'(read_row)),
            .rdata_o(rdata_row[d][w*MacroWidth+:MacroWidth]),
            .we_i   (write_sel[d]),
            .waddr_i(MacroAddrW'(write_row)),
            .wdata_i(wdata_row[w*MacroWidth+:MacroWidth]),
            .wmask_i(wmask_row[w*MacroWidth+:MacroWidth])
        );
      end
    end

    // Output tile and slot of the last read
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_tile_q <= read_tile;
        read_slot_q <= read_slot;
      end
    end

    assign rdata_tile = rdata_row[read_tile_q];
    assign rdata_o = rdata_tile[read_slot_q*Width+:Width];

    `QAE_ASSERT_ONEHOT0(OneReadTile, read_sel, clk_i, 1'b1)
    `QAE_ASSERT_ONEHOT0(OneWriteTile, write_sel, clk_i, 1'b1)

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

    // Scrambled output outside read cycles and on a read of the word being
    // written in simulation, so that users who rely on either fail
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
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i && we_i && raddr_i == waddr_i) begin
        rdata_q <= mem[raddr_i] ^ noise();
      end else if (re_i) begin
        rdata_q <= mem[raddr_i];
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

    `QAE_ASSERT(ReadAddrInRange, re_i |-> (raddr_i < AddrW'(Depth)), clk_i, armed_q)
    `QAE_ASSERT(WriteAddrInRange, we_i |-> (waddr_i < AddrW'(Depth)), clk_i, armed_q)
  end

  `QAE_COVER(ReadOfWrittenWord, re_i && we_i && raddr_i == waddr_i, clk_i, 1'b1)

endmodule
