// Run generator sizes and the word stream between its stages
package qae_rungen_pkg;
  import qae_pkg::*;

  localparam int unsigned BlockRecords = 16;
  localparam int unsigned BlockW = $clog2(BlockRecords + 1);
  localparam int unsigned BitonicStages = 10;

  // Merge levels from 16-record blocks up to a full run
  localparam int unsigned Levels = $clog2(RunRecords / BlockRecords);
  localparam int unsigned RunWordW = $clog2(RunRecords / 2 + 1);

  // Level buffers: pages of up to 16 words, one sequence of the level plus
  // four spare pages
  localparam int unsigned MaxPageWords = 16;
  localparam int unsigned SparePages = 4;

  // Line address split for the writer, so no add is wider than 30 bits
  localparam int unsigned LineLsb = $clog2(AxiStrbW);
  localparam int unsigned LineAddrW = AxiAddrW - LineLsb;
  localparam int unsigned AddrLoW = 30;
  localparam int unsigned AddrHiW = LineAddrW - AddrLoW;

  // Record with a pad flag inside the bitonic network. Pads fill a short
  // block and sort above every real record.
  typedef struct packed {
    logic      pad;
    sort_rec_t rec;
  } net_rec_t;

  // Block waiting in the intake ring
  typedef struct packed {
    logic [BlockW-1:0] count;
    logic              run_end;
    logic              job_end;
  } block_desc_t;

  // One 64-byte line of a sorted sequence. Every sequence starts a new word,
  // and only its last word may hold a single record (second clear).
  typedef struct packed {
    sort_rec_t [1:0] rec;
    logic            second;
    logic            last;
    logic            run_end;
    logic            job_end;
  } run_word_t;

  // Sequence held in a level buffer, pushed with its last word
  typedef struct packed {
    logic [RunWordW-1:0] words;
    logic                odd;
    logic                run_end;
    logic                job_end;
  } seq_desc_t;

  // Partner distance and direction group of bitonic stage s
  function automatic int unsigned stage_span(int unsigned s);
    int unsigned k;
    int unsigned n;
    n = 0;
    for (k = 2; k <= BlockRecords; k = k * 2) begin
      for (int unsigned j = k / 2; j >= 1; j = j / 2) begin
        if (n == s) begin
          return j;
        end
        n++;
      end
    end
    return 1;
  endfunction

  function automatic int unsigned stage_group(int unsigned s);
    int unsigned k;
    int unsigned n;
    n = 0;
    for (k = 2; k <= BlockRecords; k = k * 2) begin
      for (int unsigned j = k / 2; j >= 1; j = j / 2) begin
        if (n == s) begin
          return k;
        end
        n++;
      end
    end
    return 2;
  endfunction

endpackage
