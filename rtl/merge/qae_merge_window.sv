// Candidate window of one merge node input, one field wide
module qae_merge_window
  import qae_merge_pkg::MaxPicks;
#(
    parameter int unsigned Width  = 128,
    parameter int unsigned Window = 6,
    parameter int unsigned Picks  = 1
) (
    input  logic                                   clk_i,
    input  logic [ $clog2(Picks+1)-1:0]            taken_i,
    input  logic [$clog2(Window+1)-1:0]            rest_i,
    input  logic [        MaxPicks-1:0][Width-1:0] in_i,
    output logic [          Window-1:0][Width-1:0] win_o
);

  localparam int unsigned PickW = $clog2(Picks + 1);
  localparam int unsigned CntW = $clog2(Window + 1);

  // Packed, because Yosys turns an unpacked window into a memory with one
  // port per read position and then takes hours over the flattened check
  logic [Window-1:0][Width-1:0] win_q;
  logic [Window-1:0][Width-1:0] win_d;

  // Shift out the picks, then append the arrivals
  always_comb begin
    for (int unsigned i = 0; i < Window; i++) begin
      win_d[i] = win_q[i];
      for (int unsigned t = 0; t <= Picks; t++) begin
        if (taken_i == PickW'(t) && i + t < Window) begin
          win_d[i] = win_q[i+t];
        end
      end
      if (CntW'(i) >= rest_i) begin
        win_d[i] = in_i[(i-32'(rest_i))%MaxPicks];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    win_q <= win_d;
  end

  assign win_o = win_q;

endmodule
