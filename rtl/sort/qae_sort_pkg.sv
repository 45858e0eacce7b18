// Sort job configuration shared by the sort units
package qae_sort_pkg;
  import qae_pkg::*;

  localparam int unsigned FanInW = $clog2(MergeWays) + 1;

  // Scratch holds two halves of half_lines lines each. Run generation writes
  // the first half, and every extra merge pass writes the half it did not
  // read.
  typedef struct packed {
    logic [AxiAddrW-1:0] base;
    logic [31:0]         half_lines;
    logic [31:0]         run_records;
    logic [FanInW-1:0]   fan_in;
    logic                topk_en;
    logic [31:0]         topk;
  } sort_cfg_t;

  // Effective run size and fan-in of a descriptor. Zero selects the largest,
  // and the reduced size merges at most MergeWays runs per pass whatever the
  // field says.
  function automatic logic [31:0] run_size(logic [15:0] capacity);
    return (capacity == '0) ? 32'(RunRecords) : 32'(capacity);
  endfunction

  function automatic logic [FanInW-1:0] fan_in_of(logic [7:0] fan_in);
    return (fan_in == '0 || 32'(fan_in) > 32'(MergeWays)) ? FanInW'(MergeWays) : FanInW'(fan_in);
  endfunction

endpackage
