// Merge tree sizes, link type and record order
package qae_merge_pkg;
  import qae_pkg::*;

  // Comparator slices: key bytes 0-7, key bytes 8-15, row ID
  localparam int unsigned CmpStages = 3;

  // Prefetch buffer of one run: 1 KB, filled in bursts of four lines
  localparam int unsigned LineLsb = $clog2(AxiStrbW);
  localparam int unsigned LineAddrW = AxiAddrW - LineLsb;
  localparam int unsigned BufLines = 16;
  localparam int unsigned BufPtrW = $clog2(BufLines);
  localparam int unsigned BufCountW = $clog2(BufLines + 1);
  localparam int unsigned BurstLines = AxiMaxBeats;

  // Input windows of the nodes. A node that picks p records per cycle looks
  // p * (CmpStages + 1) candidates ahead and holds two more for arrivals.
  localparam int unsigned MaxPicks = 2;
  localparam int unsigned SpaceW = 5;

  // Records between levels: rec[count-1:0] valid, last ends the stream
  typedef struct packed {
    sort_rec_t [MaxPicks-1:0] rec;
    logic [1:0]               count;
    logic                     last;
  } merge_link_t;

  typedef enum logic [1:0] {
    MergeIdle  = 2'd0,
    MergeSetup = 2'd1,
    MergeRun   = 2'd2,
    MergeDrain = 2'd3
  } merge_state_e;

  localparam int unsigned OrderW = KeyW + 32;
  typedef logic [OrderW-1:0] order_t;

  // Sort order: normalized key (memory byte 0 first), then row ID
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic order_t order_of(sort_rec_t rec);
    order_t order;
    for (int unsigned b = 0; b < KeyBytes; b++) begin
      order[OrderW-1-8*b-:8] = rec.key_bytes[8*b+:8];
    end
    order[31:0] = rec.row_id;
    return order;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
