// Behavior of the fakeregfile macros
//
// Bits are written where wmask_in is set. A read of a row that is written in
// the same cycle returns undefined data in the written bits only, as a bit
// cell array does, so folded words in other slots of the row read correctly.
module fakeregfile_model #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64
) (
    input  logic                     rclk,
    input  logic                     wclk,
    input  logic                     ren_in,
    input  logic [$clog2(Depth)-1:0] raddr_in,
    output logic [        Width-1:0] rdata_out,
    input  logic                     wen_in,
    input  logic [$clog2(Depth)-1:0] waddr_in,
    input  logic [        Width-1:0] wdata_in,
    input  logic [        Width-1:0] wmask_in
);

  logic [Width-1:0] mem[Depth];
  logic [Width-1:0] collision;

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  assign collision = (wen_in && waddr_in == raddr_in) ? wmask_in : '0;

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      for (int unsigned i = 0; i < Width; i++) begin
        rdata_out[i] <= collision[i] ? 1'bx : mem[raddr_in][i];
      end
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
