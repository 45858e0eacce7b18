// One register file macro picked by shape index
`include "qae_assert.svh"

module qae_ram_macro_1r1w #(
    parameter  int unsigned Shape = 0,
    localparam int unsigned Depth = qae_lib_pkg::Shapes2p[Shape].depth,
    localparam int unsigned Width = qae_lib_pkg::Shapes2p[Shape].width,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i
);

  import qae_lib_pkg::*;

  case (Shape)
    Fakeregfile128x64: begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk(clk_i),
          .wclk(clk_i),
          .ren_in(re_i),
          .raddr_in(raddr_i),
          .rdata_out(rdata_o),
          .wen_in(we_i),
          .waddr_in(waddr_i),
          .wdata_in(wdata_i),
          .wmask_in(wmask_i)
      );
    end
    Fakeregfile64x64: begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .rclk(clk_i),
          .wclk(clk_i),
          .ren_in(re_i),
          .raddr_in(raddr_i),
          .rdata_out(rdata_o),
          .wen_in(we_i),
          .waddr_in(waddr_i),
          .wdata_in(wdata_i),
          .wmask_in(wmask_i)
      );
    end
    Fakeregfile32x46: begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .rclk(clk_i),
          .wclk(clk_i),
          .ren_in(re_i),
          .raddr_in(raddr_i),
          .rdata_out(rdata_o),
          .wen_in(we_i),
          .waddr_in(waddr_i),
          .wdata_in(wdata_i),
          .wmask_in(wmask_i)
      );
    end
    default:
    begin : g_unknown
      $error("no register file macro with shape index %0d", Shape);
    end
  endcase

  `QAE_ASSERT(WriteHasMask, we_i |-> (wmask_i != '0), clk_i, 1'b1)

endmodule
