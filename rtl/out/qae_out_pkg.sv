// Result writer sizes and line type
package qae_out_pkg;
  import qae_pkg::*;

  localparam int unsigned WordW = 32;
  localparam int unsigned LineWords = AxiDataW / WordW;
  localparam int unsigned WordIdxW = $clog2(LineWords);
  localparam int unsigned LineLsb = $clog2(AxiStrbW);
  localparam int unsigned LineAddrW = AxiAddrW - LineLsb;
  localparam int unsigned RoomW = AxiAddrW - 2;
  localparam int unsigned GroupW = $clog2(AxiMaxBeats);

  // Line buffer of four bursts, and room for every burst it can hold
  localparam int unsigned BufLines = 4 * AxiMaxBeats;
  localparam int unsigned BufIdxW = $clog2(BufLines);
  localparam int unsigned BurstQueueDepth = 8;
  localparam int unsigned BurstCountW = $clog2(BurstQueueDepth + 1);

  // Up to three lines or bursts can be on their way when an input beat is
  // taken: one from the beat ahead of it, its own, and the partial line of an eos
  localparam int unsigned InFlight = 3;

  // One 64-byte line with a strobe per 32-bit word
  typedef struct packed {
    logic [LineWords-1:0]            words;
    logic [LineWords-1:0][WordW-1:0] data;
  } line_t;

endpackage
