`include "qae_assert.svh"

// Small queue whose entries can be discarded in place on abort
module qae_axi_dropq #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 4,
    parameter int unsigned Owners = 4,
    localparam int unsigned OwnerW = $clog2(Owners),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              kill_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  T                  in_data_i,
    input  logic [OwnerW-1:0] in_owner_i,
    input  logic              in_keep_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output T                  out_data_o,
    output logic [OwnerW-1:0] out_owner_o,
    output logic [CountW-1:0] count_o,
    output logic [Owners-1:0] owner_busy_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  T                  data_q   [Depth];
  logic [OwnerW-1:0] owner_q  [Depth];
  logic [ Depth-1:0] used_q;
  logic [ Depth-1:0] live_q;
  logic [ Depth-1:0] keep_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [  PtrW-1:0] wr_ptr_q;
  logic [CountW-1:0] count_q;

  logic              push;
  logic              pop;

  function automatic logic [PtrW-1:0] ptr_next(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign in_ready_o = (count_q != CountW'(Depth));
  assign push = in_valid_i && in_ready_o;

  // Dead heads leave on their own
  assign out_valid_o = used_q[rd_ptr_q] && live_q[rd_ptr_q];
  assign out_data_o = data_q[rd_ptr_q];
  assign out_owner_o = owner_q[rd_ptr_q];
  assign pop = used_q[rd_ptr_q] && (!live_q[rd_ptr_q] || out_ready_i);
  assign count_o = count_q;

  always_comb begin
    owner_busy_o = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      if (used_q[e] && live_q[e]) owner_busy_o[owner_q[e]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      live_q   <= '0;
      keep_q   <= '0;
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
      for (int unsigned e = 0; e < Depth; e++) owner_q[e] <= '0;
    end else begin
      // An entry pushed in the kill cycle survives, so callers hold back an
      // entry that should die with it
      if (kill_i) live_q <= live_q & keep_q;

      if (pop) begin
        used_q[rd_ptr_q] <= 1'b0;
        live_q[rd_ptr_q] <= 1'b0;
        rd_ptr_q <= ptr_next(rd_ptr_q);
      end

      if (push) begin
        used_q[wr_ptr_q] <= 1'b1;
        live_q[wr_ptr_q] <= 1'b1;
        keep_q[wr_ptr_q] <= in_keep_i;
        owner_q[wr_ptr_q] <= in_owner_i;
        wr_ptr_q <= ptr_next(wr_ptr_q);
      end

      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // Payload storage
  always_ff @(posedge clk_i) begin
    if (push) data_q[wr_ptr_q] <= in_data_i;
  end

  // Checks
  `QAE_ASSERT(DropqCount, count_q == CountW'($countones(used_q)))
  `QAE_ASSERT(DropqLiveUsed, (live_q & ~used_q) == '0)

endmodule
