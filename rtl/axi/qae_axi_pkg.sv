// Types and sizes private to the AXI engines
package qae_axi_pkg;
  import qae_pkg::*;

  // Read reorder buffer
  localparam int unsigned BeatW = $clog2(AxiMaxBeats);
  localparam int unsigned SlotW = $clog2(RdSlots);
  localparam int unsigned RobDepth = RdSlots * AxiMaxBeats;
  localparam int unsigned RdReqDepth = 2;
  localparam int unsigned RdOutDepth = 4;

  // Clients that take whole bursts in any order. Their requests never cross 4 KB.
  localparam logic [NumRdClients-1:0] RdUnordered = NumRdClients'(1) << RdMerge;

  // Write buffer and IDs
  localparam int unsigned WrIds = RdSlots;
  localparam int unsigned WrIdW = $clog2(WrIds);
  localparam int unsigned WrBufBursts = 8;
  localparam int unsigned WrBufW = $clog2(WrBufBursts);
  localparam int unsigned WrBufDepth = WrBufBursts * AxiMaxBeats;
  localparam int unsigned WrReqDepth = 2;
  localparam int unsigned WrOutDepth = 4;
  localparam int unsigned BeatBytesW = $clog2(AxiStrbW + 1);

  // Fixed AXI attributes
  localparam logic [2:0] AxiSizeLine = 3'd6;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheNormal = 4'b0011;
  localparam logic [2:0] AxiProtData = 3'b000;

  // Address bits of the 64-byte line within its 4 KB page
  localparam int unsigned LineLsb = 6;
  localparam int unsigned PageLsb = 12;

  typedef logic [BeatW-1:0] beat_t;

  // One AXI read burst as issued on AR
  typedef struct packed {
    logic [RdClientW-1:0] client;
    logic [RdTagW-1:0]    tag;
    logic [AxiAddrW-1:0]  addr;
    beat_t                len;
    logic                 req_last;
  } rd_piece_t;

  typedef struct packed {
    logic [RdClientW-1:0] client;
    rd_req_t              req;
  } rd_queued_t;

  typedef struct packed {
    logic [WrClientW-1:0] client;
    wr_req_t              req;
  } wr_queued_t;

  // Buffered write beat
  typedef struct packed {
    logic [AxiStrbW-1:0] strb;
    logic [AxiDataW-1:0] data;
  } wr_word_t;

  // W channel beat with the flags for the byte counters
  typedef struct packed {
    logic                job;
    logic                out;
    logic                last;
    logic [AxiStrbW-1:0] strb;
    logic [AxiDataW-1:0] data;
  } wr_beat_t;

  typedef enum logic [1:0] {
    WrSlotFree   = 2'd0,
    WrSlotFull   = 2'd1,
    WrSlotIssued = 2'd2
  } wr_slot_e;

  typedef logic [PageLsb-LineLsb-1:0] page_line_t;

  // A burst crosses 4 KB when it runs past line 63 of its page
  function automatic logic crosses_page(page_line_t line, beat_t len);
    logic [PageLsb-LineLsb:0] last_line;
    last_line = {1'b0, line} + {{(PageLsb - LineLsb + 1 - BeatW) {1'b0}}, len};
    return last_line[PageLsb-LineLsb];
  endfunction

  // Only the last three lines of a page can start a crossing burst, so the
  // first piece always ends on line 63 and the upper line bits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic beat_t first_piece_len(page_line_t line);
    return ~line[BeatW-1:0];
  endfunction

  function automatic beat_t second_piece_len(page_line_t line, beat_t len);
    return len + line[BeatW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [AxiAddrW-1:0] next_page(logic [AxiAddrW-1:PageLsb] page);
    return {page + 1'b1, {PageLsb{1'b0}}};
  endfunction

endpackage
