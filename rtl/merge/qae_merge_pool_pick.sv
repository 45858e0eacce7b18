`include "qae_assert.svh"

// Pipelined minimum over the runs of the merge prefetch. The lower run wins
// equal keys. The result is two cycles old.
module qae_merge_pool_pick #(
    parameter  int unsigned N    = 64,
    parameter  int unsigned W    = 73,
    localparam int unsigned IdxW = $clog2(N)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   clear_i,
    input  logic [   N-1:0]        valid_i,
    input  logic [   N-1:0][W-1:0] key_i,
    output logic                   valid_o,
    output logic [IdxW-1:0]        idx_o
);

  localparam int unsigned Levels = $clog2(N);
  // Levels below the middle register
  localparam int unsigned Lower = (Levels + 1) / 2;
  localparam int unsigned Mid = N >> Lower;

  typedef struct packed {
    logic            valid;
    logic [W-1:0]    key;
    logic [IdxW-1:0] idx;
  } cand_t;

  if (N < 4 || (1 << Levels) != N) begin : g_bad_n
    $error("qae_merge_pool_pick needs a power of two of at least four runs");
  end

  function automatic cand_t better(cand_t low, cand_t high);
    if (!high.valid) return low;
    if (!low.valid) return high;
    return (high.key < low.key) ? high : low;
  endfunction

  // Heap order: node n merges 2n and 2n+1, the runs sit at N to 2N-1
  cand_t lower[Mid:2*N-1];
  cand_t upper[1:2*Mid-1];
  logic [Mid-1:0] mid_valid_q;
  logic [W-1:0] mid_key_q[Mid];
  logic [IdxW-1:0] mid_idx_q[Mid];
  logic best_valid_q;
  logic [IdxW-1:0] best_idx_q;

  for (genvar i = 0; i < N; i++) begin : g_leaf
    assign lower[N+i] = '{valid: valid_i[i], key: key_i[i], idx: IdxW'(i)};
  end
  for (genvar n = Mid; n < N; n++) begin : g_lower
    assign lower[n] = better(lower[2*n], lower[2*n+1]);
  end
  for (genvar i = 0; i < Mid; i++) begin : g_mid
    assign upper[Mid+i] = '{valid: mid_valid_q[i], key: mid_key_q[i], idx: mid_idx_q[i]};
  end
  for (genvar n = 1; n < Mid; n++) begin : g_upper
    assign upper[n] = better(upper[2*n], upper[2*n+1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_valid_q  <= '0;
      best_valid_q <= 1'b0;
    end else if (clear_i) begin
      mid_valid_q  <= '0;
      best_valid_q <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < Mid; i++) mid_valid_q[i] <= lower[Mid+i].valid;
      best_valid_q <= upper[1].valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Mid; i++) begin
      mid_key_q[i] <= lower[Mid+i].key;
      mid_idx_q[i] <= lower[Mid+i].idx;
    end
    best_idx_q <= upper[1].idx;
  end

  assign valid_o = best_valid_q;
  assign idx_o   = best_idx_q;

  `QAE_ASSERT_KNOWN(PickValidKnown, valid_o)
endmodule
