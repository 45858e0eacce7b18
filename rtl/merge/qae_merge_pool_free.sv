`include "qae_assert.svh"

// Free blocks of one half of the merge prefetch pool
module qae_merge_pool_free #(
    parameter  int unsigned Blocks = 128,
    localparam int unsigned IdxW   = $clog2(Blocks),
    localparam int unsigned CountW = $clog2(Blocks + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    // Block handed out in this cycle
    input  logic                        take_i,
    output logic [  IdxW-1:0]           block_o,
    output logic [CountW-1:0]           free_o,
    // Blocks released by the root, lane 1 alone or with lane 0
    input  logic [       1:0]           give_i,
    input  logic [       1:0][IdxW-1:0] give_block_i
);

  logic [CountW-1:0] fresh_q;
  logic [CountW-1:0] level_q;
  logic [IdxW-1:0] read_q;
  logic [IdxW-1:0] write_q;
  logic [IdxW-1:0] queue[Blocks];
  logic from_queue;
  logic [1:0] gives;
  logic [IdxW-1:0] first_give;

  // Blocks 0 to Blocks-1 come from the counter after a start, so a start
  // needs no pass over the queue
  assign from_queue = fresh_q == CountW'(Blocks);
  assign block_o = from_queue ? queue[read_q] : IdxW'(fresh_q);
  assign free_o = CountW'(Blocks) - fresh_q + level_q;

  assign gives = 2'(give_i[0]) + 2'(give_i[1]);
  assign first_give = give_i[0] ? give_block_i[0] : give_block_i[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
      level_q <= '0;
      read_q  <= '0;
      write_q <= '0;
    end else if (clear_i) begin
      fresh_q <= '0;
      level_q <= '0;
      read_q  <= '0;
      write_q <= '0;
    end else begin
      if (take_i && !from_queue) fresh_q <= fresh_q + CountW'(1);
      if (take_i && from_queue) read_q <= read_q + IdxW'(1);
      write_q <= write_q + IdxW'(gives);
      level_q <= level_q + CountW'(gives) - CountW'(take_i && from_queue);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!clear_i && gives != '0) queue[write_q] <= first_give;
    if (!clear_i && gives == 2'd2) queue[write_q+IdxW'(1)] <= give_block_i[1];
  end

  `QAE_ASSERT(TakeOnlyFree, take_i |-> free_o != '0)
  `QAE_ASSERT(GiveOnlyTaken, !clear_i |-> (level_q + CountW'(gives) <= fresh_q))
endmodule
