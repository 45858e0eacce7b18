// Sizes and internal types of the partition unit
package qae_part_pkg;
  import qae_pkg::*;

  localparam int unsigned SlotW = $clog2(SpillGroup);
  localparam int unsigned GroupCountW = SlotW + 1;
  localparam int unsigned CountW = 32;

  // Record window in front of the staging banks
  localparam int unsigned WindowDepth = 4 * Lanes;
  localparam int unsigned WindowPtrW = $clog2(WindowDepth);
  localparam int unsigned WindowCountW = WindowPtrW + 1;

  // Full groups waiting for the encoder
  localparam int unsigned GroupSlots = 4;
  localparam int unsigned GroupPtrW = $clog2(GroupSlots);
  localparam int unsigned BeatIdxW = $clog2(SpillGroup / Lanes);

  // Write-combining buffers of 256 bytes
  localparam int unsigned BufBytes = 256;
  localparam int unsigned BufWords = BufBytes / 8;
  localparam int unsigned BufLines = BufBytes / (AxiDataW / 8);
  localparam int unsigned BufWordW = $clog2(BufWords);
  localparam int unsigned BufLineW = $clog2(BufLines);
  localparam int unsigned LineWordW = $clog2(SpillWords);
  localparam int unsigned SpareBuffers = 16;
  localparam int unsigned NumBuffers = PartFanout + SpareBuffers;
  localparam int unsigned BufIdW = $clog2(NumBuffers);
  localparam int unsigned SpareCountW = $clog2(SpareBuffers + 1);
  localparam int unsigned BufRamDepth = NumBuffers * BufLines;
  localparam int unsigned BufRamAddrW = $clog2(BufRamDepth);

  // Regions are placed in 256-byte blocks
  localparam int unsigned BlockShift = $clog2(BufBytes);
  localparam int unsigned BlockAddrW = AxiAddrW - BlockShift;
  localparam int unsigned WordPosW = 29;

  // Worst-case coded size of a group of n records, in 64-bit words: the group
  // header, then n words for each key word and the payload and n / 2 words,
  // rounded up, for the row IDs.
  localparam int unsigned GroupHeaderWords = 1;

  typedef struct packed {
    spill_rec_t            rec;
    logic [PartDigitW-1:0] part;
  } stage_rec_t;

  // A buffer waiting to leave as one burst
  typedef struct packed {
    logic [BufIdW-1:0]     buffer;
    logic [BlockAddrW-1:0] block;
    logic [BufLineW-1:0]   last_line;
    logic [LineWordW:0]    last_words;
  } drain_t;

  typedef enum logic [3:0] {
    PartIdle,
    PartHistogram,
    PartCount,
    PartAllocate,
    PartScatter,
    PartSettle,
    PartGroups,
    PartEncode,
    PartBuffers,
    PartDirectory,
    PartDone
  } part_state_e;

  // Directory entry of one partition of one side
  typedef struct packed {
    logic [BlockAddrW-1:0] base;
    logic [WordPosW-1:0]   words;
    logic [CountW-1:0]     records;
  } dir_entry_t;

  // Partition digit of a level
  function automatic logic [PartDigitW-1:0] part_digit(logic [11:0] hash_top, logic level);
    return level ? hash_top[5:0] : hash_top[11:6];
  endfunction

endpackage
