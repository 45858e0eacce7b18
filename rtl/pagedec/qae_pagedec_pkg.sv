// Types and sizes internal to the page decoder
package qae_pagedec_pkg;
  import qae_pkg::*;

  // Stream buffer
  localparam int unsigned LineW = AxiDataW;
  localparam int unsigned BufLines = 256;
  localparam int unsigned BufAddrW = $clog2(BufLines);
  localparam int unsigned SlotW = 4;
  localparam int unsigned LineCntW = 27;
  localparam int unsigned WordPosW = LineCntW + 3;

  // Decode lanes and value stores
  localparam int unsigned NumLanes = 2;
  // Payload lines of a lane in a RAM. Four lines in flops were too few for the
  // grace scatter of a two-column build side (0.82 of the write port), and a
  // RAM of 16 takes the same macros as one of 9.
  localparam int unsigned LaneLines = 16;
  localparam int unsigned LaneDescs = 4;
  localparam int unsigned MaxPayloadWords = 32;
  // The store RAM maps to register files of 32 rows, so 32 quads take no more
  // macros than 16.
  localparam int unsigned StoreQuads = 32;
  localparam int unsigned QuadW = $clog2(StoreQuads);
  // Quads a column may hold reserved, about what one lane holds between
  // dispatch and its store writes: four blocks in its descriptor queue, the
  // one in decode among them, and a block's worth in the decode stages. The
  // parser stays on a column until this runs out. With one block more, a
  // column's blocks went to both lanes, which then took turns at its store's
  // write port, and the scatter of a two-column build fell to about 0.75 of
  // the write port.
  localparam int unsigned StoreLeadQuads = (LaneDescs + 1) * BlockValues / Lanes;
  localparam int unsigned HeadValues = 8;
  localparam int unsigned NullBits = 68;
  localparam int unsigned NullEntries = 3;
  localparam int unsigned NullWords = 64;
  localparam int unsigned NullAddrW = $clog2(MaxCols * NullWords);
  localparam int unsigned NullFreeW = $clog2(NullWords) + 1;

  // Bitmap words from word NullWords of a page on are read again from memory
  // under their own read tag slot, one line per request
  localparam int unsigned RefetchLines = 2;
  localparam int unsigned BitmapWordsW = 11;

  // Rice code word search: a quotient is at most 16, so the terminator of a
  // code word lies within 17 bits of its start, and four code words span at
  // most 64 quotient bits
  localparam int unsigned SpanW = 17;
  localparam int unsigned QuotSumW = 7;

  // Epoch carried in the upper read tag bits
  localparam int unsigned EpochW = RdTagW - SlotW;

  typedef logic [SlotW-1:0] slot_t;
  localparam slot_t BitmapSlot = slot_t'(2 ** SlotW - 1);
  typedef logic [LineCntW-1:0] line_cnt_t;
  typedef logic [WordPosW-1:0] word_pos_t;
  typedef logic [LineW-1:0] line_t;
  typedef logic [ValueW-1:0] value_t;

  // One block handed to a decode lane. A quad of the block is written turned
  // by rot, the column's value count before the block mod 4, so that the
  // value store's head ring takes slot i at ring positions i and i + 4.
  typedef struct packed {
    slot_t            slot;
    logic [1:0]       rot;
    blk_mode_e        mode;
    logic [7:0]       param;
    logic [4:0]       count;
    logic [5:0]       words;
    logic [2:0]       start;
    logic [2:0]       lines;
    logic [7:0]       width;
    logic             is_signed;
    logic [QuadW-1:0] quad;
    logic [31:0]      page;
  } lane_desc_t;

  // Null bits of one column: a bitmap word with its row count, or a run of
  // non-null rows whose length sits in bits[15:0]
  typedef struct packed {
    logic        is_run;
    logic [6:0]  count;
    logic [63:0] bits;
  } null_ent_t;

  // Rest of a page's bitmap, to be read again from memory
  typedef struct packed {
    slot_t                   slot;
    word_pos_t               pos;
    logic [BitmapWordsW-1:0] words;
    logic [15:0]             rows;
  } refetch_cmd_t;

  // Four decoded values for one quad of a column value store
  typedef struct packed {
    slot_t                        slot;
    logic [QuadW-1:0]             quad;
    logic [1:0]                   rot;
    logic [2:0]                   count;
    logic [Lanes-1:0][ValueW-1:0] value;
  } quad_wr_t;

  // One group of up to four values located in a lane window
  typedef struct packed {
    logic                  ctx;
    logic [1:0]            rot;
    blk_mode_e             mode;
    logic                  first;
    logic [2:0]            count;
    logic [7:0]            width;
    logic [5:0]            k;
    logic                  is_signed;
    slot_t                 slot;
    logic [QuadW-1:0]      quad;
    logic [Lanes-1:0][8:0] shift;
    logic [Lanes-1:0][7:0] len;
    logic [Lanes-1:0][4:0] quot;
    line_t                 win;
  } grp_t;

  // Payload bits from the start of each code word slot of a Rice group: slot j
  // holds 17 + 16j bits because the quotients before it may add up to 16j
  typedef struct packed {
    logic [64:0] t3;
    logic [48:0] t2;
    logic [32:0] t1;
    logic [16:0] t0;
  } rice_taps_t;

  // One-hot running quotient sums of a Rice group after code words 0 to 3
  typedef struct packed {
    logic [64:0] s3;
    logic [48:0] s2;
    logic [32:0] s1;
    logic [16:0] s0;
  } rice_sums_t;

  // Format check events from the parser
  typedef struct packed {
    logic        valid;
    slot_t       slot;
    logic [31:0] page;
  } chk_ev_t;

  typedef struct packed {
    chk_ev_t     ev;
    page_hdr_t   hdr;
    word_pos_t   pos;
    word_pos_t   page_end;
    logic [31:0] rows_left;
    logic [31:0] next_row;
  } phdr_chk_t;

  typedef struct packed {
    chk_ev_t     ev;
    blk_hdr_t    hdr;
    word_pos_t   pos;
    word_pos_t   page_end;
    logic [15:0] values_left;
  } bhdr_chk_t;

  typedef struct packed {
    chk_ev_t     ev;
    logic [63:0] word;
    logic        first;
    logic        last;
    logic        over;
    logic [15:0] rows;
    logic [15:0] values;
  } bm_chk_t;

  typedef struct packed {
    chk_ev_t   ev;
    word_pos_t pos;
    word_pos_t page_end;
  } pend_chk_t;

  typedef struct packed {
    chk_ev_t   ev;
    word_pos_t pos;
  } send_chk_t;

  // Where a detected page format error points
  typedef struct packed {
    slot_t       slot;
    logic [31:0] page;
  } err_loc_t;

  // Stream buffer line address of a slot: the buffer is cut into 2^region_log2
  // equal regions, one per slot.
  function automatic logic [BufAddrW-1:0] buf_addr(slot_t slot, logic [BufAddrW-1:0] line,
                                                   logic [2:0] region_log2);
    logic [BufAddrW-1:0] addr;
    for (int i = 0; i < BufAddrW; i++) begin
      if (i >= BufAddrW - int'(region_log2)) begin
        addr[i] = slot[i-(BufAddrW-int'(region_log2))];
      end else begin
        addr[i] = line[i];
      end
    end
    return addr;
  endfunction

  // Regions needed for a column count
  function automatic logic [2:0] region_log2(logic [ColSlotW:0] num_cols);
    if (num_cols <= 1) return 3'd0;
    else if (num_cols <= 2) return 3'd1;
    else if (num_cols <= 4) return 3'd2;
    else if (num_cols <= 8) return 3'd3;
    else return 3'd4;
  endfunction

  // Trailing zeros of a 17-bit field, 17 when it has no set bit
  function automatic logic [4:0] tz17(logic [16:0] bits);
    tz17 = 5'd17;
    for (int i = 16; i >= 0; i--) begin
      if (bits[i]) tz17 = 5'(i);
    end
  endfunction

endpackage
