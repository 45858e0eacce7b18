// Merge tree sizes, link type and record order
package qae_merge_pkg;
  import qae_pkg::*;

  // Prefetch buffer of one run: 1 KB, filled in bursts of four lines
  localparam int unsigned LineLsb = $clog2(AxiStrbW);
  localparam int unsigned LineAddrW = AxiAddrW - LineLsb;
  localparam int unsigned BufLines = 16;
  localparam int unsigned BufPtrW = $clog2(BufLines);
  localparam int unsigned BufCountW = $clog2(BufLines + 1);
  localparam int unsigned BurstLines = AxiMaxBeats;

  // Input windows of the nodes. A node that picks p records per cycle looks
  // 2p candidates ahead and holds a few more for arrivals.
  localparam int unsigned MaxPicks = 2;
  localparam int unsigned SpaceW = 5;
  localparam int unsigned SliceW = 64;

  // Node n of the tree: the root and its two children pick two
  // records per cycle and every other node one
  function automatic int unsigned tree_picks(int unsigned n);
    return (n < 4) ? 2 : 1;
  endfunction

  // Leaves take a line of two keys per cycle and the root two from each child,
  // but a one-pick child sends one
  function automatic int unsigned tree_in_picks(int unsigned n, int unsigned ways);
    return (n < 2 || n >= ways / 2) ? 2 : 1;
  endfunction

  // Room for arrivals per pick. An inner one-pick window of three still passes
  // one record per cycle from a child that wins every pick.
  function automatic int unsigned tree_room(int unsigned n, int unsigned ways);
    return (n < 4 || n >= ways / 2) ? 2 : 1;
  endfunction

  // Run index built up from the side bits of the tree nodes
  localparam int unsigned RunTagW = $clog2(MergeWays);

  // What travels between nodes. The tree's nodes keep only the key and the
  // run tag, and the run generator's levels keep the row ID and the payload.
  typedef struct packed {
    logic [KeyW-1:0]     key;
    row_id_t             row_id;
    logic [PayloadW-1:0] payload;
    logic [RunTagW-1:0]  run;
  } merge_cand_t;

  // Records between levels: cand[count-1:0] valid, last ends the stream
  typedef struct packed {
    merge_cand_t [MaxPicks-1:0] cand;
    logic [1:0]                 count;
    logic                       last;
  } merge_link_t;

  // The part of a sort record that waits in the prefetch RAM for the root
  typedef struct packed {
    logic [PayloadW-1:0] payload;
    logic [31:0]         rsvd;
    row_id_t             row_id;
  } merge_tail_t;

  typedef enum logic [1:0] {
    MergeIdle  = 2'd0,
    MergeSetup = 2'd1,
    MergeRun   = 2'd2,
    MergeDrain = 2'd3
  } merge_state_e;

  localparam int unsigned OrderW = KeyW + 32;
  typedef logic [OrderW-1:0] order_t;

  // Normalized key as a number, memory byte 0 most significant
  function automatic logic [KeyW-1:0] key_value(logic [KeyW-1:0] key_bytes);
    logic [KeyW-1:0] value;
    for (int unsigned b = 0; b < KeyBytes; b++) begin
      value[KeyW-1-8*b-:8] = key_bytes[8*b+:8];
    end
    return value;
  endfunction

  // Run generator order: normalized key, then row ID
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic order_t order_of(sort_rec_t rec);
    return {key_value(rec.key_bytes), rec.row_id};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
