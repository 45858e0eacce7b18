// One fakeram macro picked by shape index
`include "qae_assert.svh"

module qae_ram_macro_1p #(
    parameter  int unsigned Shape = 0,
    localparam int unsigned Depth = qae_lib_pkg::Shapes1p[Shape].depth,
    localparam int unsigned Width = qae_lib_pkg::Shapes1p[Shape].width,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  import qae_lib_pkg::*;

  case (Shape)
    Fakeram7x256x256: begin : g_fakeram7_256x256
      fakeram7_256x256 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    Fakeram7x64x256: begin : g_fakeram7_64x256
      fakeram7_64x256 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    Fakeram7x2048x39: begin : g_fakeram7_2048x39
      fakeram7_2048x39 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    Fakeram7x256x32: begin : g_fakeram7_256x32
      fakeram7_256x32 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    Fakeram7x256x34: begin : g_fakeram7_256x34
      fakeram7_256x34 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    Fakeram7x128x64: begin : g_fakeram7_128x64
      fakeram7_128x64 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    Fakeram7x64x21: begin : g_fakeram7_64x21
      fakeram7_64x21 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    Fakeram7x64x25: begin : g_fakeram7_64x25
      fakeram7_64x25 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    Fakeram7x64x28: begin : g_fakeram7_64x28
      fakeram7_64x28 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    Fakeram256x128: begin : g_fakeram_256x128
      fakeram_256x128 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    Fakeram256x64: begin : g_fakeram_256x64
      fakeram_256x64 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    Fakeram32x46: begin : g_fakeram_32x46
      fakeram_32x46 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    Fakeram512x8: begin : g_fakeram_512x8
      fakeram_512x8 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    Fakeram64x20: begin : g_fakeram_64x20
      fakeram_64x20 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    Fakeram64x22: begin : g_fakeram_64x22
      fakeram_64x22 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    default:
    begin : g_unknown
      $error("no one-port macro with shape index %0d", Shape);
    end
  endcase

  `QAE_ASSERT(WriteNeedsEnable, we_i |-> ce_i, clk_i, 1'b1)

endmodule
