// Shared parameters, types and register map of the engine
package qae_pkg;

  // Size set
`ifdef QAE_REDUCED
  localparam bit Reduced = 1'b1;
`else
  localparam bit Reduced = 1'b0;
`endif

  localparam int unsigned NumQueues = 8;
  localparam int unsigned QueueW = $clog2(NumQueues);
  localparam int unsigned Lanes = 4;

  // Hash table
  localparam int unsigned TableEntries = Reduced ? 2048 : 32768;
  localparam int unsigned EntryIdxW = $clog2(TableEntries);
  localparam int unsigned HashBanks = 16;
  localparam int unsigned BankSelW = $clog2(HashBanks);
  localparam int unsigned BankEntries = TableEntries / HashBanks;
  localparam int unsigned DirBuckets = TableEntries / 2;
  localparam int unsigned DirIdxW = $clog2(DirBuckets);
  localparam int unsigned EntryBits = 256;
  localparam int unsigned MaxStripe = 4;

  // Sort, Bloom, partitioning
  localparam int unsigned RunRecords = Reduced ? 1024 : 8192;
  localparam int unsigned MergeWays = Reduced ? 8 : 64;
  localparam int unsigned BloomBits = Reduced ? 16384 : 262144;
  localparam int unsigned PartFanout = 64;
  localparam int unsigned PartLevels = 2;

  // Probe rows of one segment of a chunked grace join, a power of two of at
  // least eight. Results do not depend on it, so a testbench build may set
  // its own to reach segment edges with small tables.
`ifdef QAE_CHUNK_BITMAP_ROWS
  localparam int unsigned ChunkBitmapRows = `QAE_CHUNK_BITMAP_ROWS;
`else
  localparam int unsigned ChunkBitmapRows = Reduced ? 512 : 32768;
`endif

  // Tables and keys
  localparam int unsigned MaxCols = 9;
  localparam int unsigned ColSlotW = $clog2(MaxCols);
  localparam int unsigned MaxTableCols = 15;
  localparam int unsigned MaxKeyCols = 4;
  localparam int unsigned MaxPreds = 4;
  localparam int unsigned KeyBytes = 16;
  localparam int unsigned KeyW = 8 * KeyBytes;
  localparam int unsigned ValueW = 128;
  localparam int unsigned PayloadW = 64;
  localparam int unsigned BlockValues = 16;

  // AXI4 master and AXI4-Lite slave
  localparam int unsigned AxiAddrW = 48;
  localparam int unsigned AxiDataW = 512;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 6;
  localparam int unsigned AxiMaxBeats = 4;
  localparam int unsigned RdSlots = Reduced ? 16 : 64;
  localparam int unsigned AxilAddrW = 12;
  localparam int unsigned AxilDataW = 32;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  // Row IDs
  typedef logic [31:0] row_id_t;
  localparam row_id_t NullRowId = 32'hFFFF_FFFF;

  // Hash seed (CRC-32C initial register value, final XOR all ones)
  localparam logic [31:0] HashSeed = 32'hFFFF_FFFF;

  // ---------------------------------------------------------------------------
  // Enums
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    OpJoinInner      = 4'd0,
    OpJoinLeftOuter  = 4'd1,
    OpJoinRightOuter = 4'd2,
    OpJoinFullOuter  = 4'd3,
    OpJoinSemi       = 4'd4,
    OpJoinAnti       = 4'd5,
    OpJoinNotIn      = 4'd6,
    OpSort           = 4'd8
  } opcode_e;

  typedef enum logic [3:0] {
    TypeI8    = 4'd0,
    TypeI16   = 4'd1,
    TypeI32   = 4'd2,
    TypeI64   = 4'd3,
    TypeU8    = 4'd4,
    TypeU16   = 4'd5,
    TypeU32   = 4'd6,
    TypeU64   = 4'd7,
    TypeF64   = 4'd8,
    TypeBytes = 4'd9
  } col_type_e;

  // Join results: 8-byte (probe, build) or 16-byte with payload. Semi and
  // anti joins always write 4-byte probe row IDs and need format 0.
  // Sort: 32-byte records, 16-byte (row ID, payload) or 4-byte row IDs.
  typedef enum logic [1:0] {
    FmtPair    = 2'd0,
    FmtPairPay = 2'd1,
    FmtRowId   = 2'd2
  } out_fmt_e;

  typedef enum logic [1:0] {
    SortFmtRecord = 2'd0,
    SortFmtRowPay = 2'd1,
    SortFmtRowId  = 2'd2
  } sort_fmt_e;

  typedef enum logic [2:0] {
    PredEq      = 3'd0,
    PredNe      = 3'd1,
    PredLt      = 3'd2,
    PredLe      = 3'd3,
    PredGt      = 3'd4,
    PredGe      = 3'd5,
    PredIsNull  = 3'd6,
    PredNotNull = 3'd7
  } pred_op_e;

  typedef enum logic [7:0] {
    ErrNone            = 8'd0,
    ErrOpcode          = 8'd1,
    ErrKey             = 8'd2,
    ErrNotIn           = 8'd3,
    ErrAlign           = 8'd4,
    ErrRegion          = 8'd5,
    ErrUnsupported     = 8'd6,
    ErrDescFetch       = 8'd7,
    ErrTableDesc       = 8'd8,
    ErrPageFormat      = 8'd9,
    ErrReadResp        = 8'd10,
    ErrWriteResp       = 8'd11,
    ErrOutOverflow     = 8'd12,
    ErrScratchOverflow = 8'd13,
    ErrAborted         = 8'd14,
    ErrTableFull       = 8'd15
  } err_code_e;

  // Block coding modes of pages and spilled groups
  typedef enum logic [1:0] {
    BlkPacked = 2'd0,
    BlkConst  = 2'd1,
    BlkRice   = 2'd2
  } blk_mode_e;

  localparam int unsigned RiceMaxQuotient = 16;

  // Data path phases driven by the job sequencer
  typedef enum logic [2:0] {
    PhaseIdle  = 3'd0,
    PhaseBuild = 3'd1,
    PhaseProbe = 3'd2,
    PhaseScan  = 3'd3
  } phase_e;

  // AXI clients
  localparam int unsigned NumRdClients = 4;
  localparam int unsigned RdCmd = 0;
  localparam int unsigned RdPagedec = 1;
  localparam int unsigned RdSpill = 2;
  localparam int unsigned RdMerge = 3;

  // qae_part (joins) and qae_rungen (sorts) share the second write client,
  // because a job uses only one of them.
  localparam int unsigned NumWrClients = 3;
  localparam int unsigned WrOut = 0;
  localparam int unsigned WrPart = 1;
  localparam int unsigned WrRun = 1;
  localparam int unsigned WrCmd = 2;

  localparam int unsigned RdClientW = $clog2(NumRdClients);
  localparam int unsigned WrClientW = $clog2(NumWrClients);
  localparam int unsigned RdTagW = 8;

  // ---------------------------------------------------------------------------
  // Memory structures (little-endian, bit 0 is bit 0 of byte 0)
  // ---------------------------------------------------------------------------

  // Job descriptor, 64 bytes
  typedef struct packed {
    // word 7
    logic [31:0]     topk;
    logic [28:0]     rsvd7;
    logic [2:0]      pred_count;
    // word 6
    logic            rsvd6;
    logic [3:0]      payload_col;
    logic            payload_en;
    logic [1:0]      key_cols_m1;
    logic [3:0]      nulls_last;
    logic [3:0]      desc;
    logic [47:0]     pred_addr;
    // word 5
    logic [3:0][3:0] key_width_m1;
    logic [47:0]     scratch_base;
    // word 4
    logic [31:0]     scratch_lines;
    logic [31:0]     out_lines;
    // word 3
    logic [3:0][3:0] key_type;
    logic [47:0]     out_base;
    // word 2
    logic [3:0][3:0] probe_key_col;
    logic [47:0]     probe_table;
    // word 1
    logic [3:0][3:0] build_key_col;
    logic [47:0]     build_table;
    // word 0
    logic [31:0]     tag;
    logic [15:0]     capacity;
    logic [7:0]      fan_in;
    logic            rsvd0b;
    logic            bloom;
    logic [1:0]      fmt;
    logic [3:0]      opcode;
  } job_desc_t;

  // Table descriptor, 256 bytes: 16-byte header then 15 column entries
  typedef struct packed {
    logic [31:0] rows;
    logic [31:0] bytes;
    logic [6:0]  rsvd;
    logic        nullable;
    logic [3:0]  width_m1;
    logic [3:0]  col_type;
    logic [47:0] addr;
  } col_entry_t;

  typedef struct packed {
    col_entry_t [MaxTableCols-1:0] col;
    logic [63:0] rsvd1;
    logic [27:0] rsvd0;
    logic [3:0] num_cols;
    logic [31:0] rows;
  } table_desc_t;

  // Predicate block, 64 bytes of four 16-byte entries
  typedef struct packed {
    logic [63:0] constant;
    logic [55:0] rsvd;
    logic [2:0]  op;
    logic        side;
    logic [3:0]  col;
  } pred_entry_t;

  // Completion record, 64 bytes
  typedef struct packed {
    logic [63:0] rsvd7;
    logic [63:0] bytes_written;
    logic [63:0] bytes_read;
    logic [31:0] rsvd4;
    logic [31:0] parts_spilled;
    logic [63:0] rows_out;
    logic [63:0] rows_in;
    logic [63:0] err_detail;
    logic [15:0] ring_index;
    logic [7:0]  status;
    logic [4:0]  rsvd0;
    logic [2:0]  queue_id;
    logic [31:0] tag;
  } cpl_rec_t;

  // Page header, 16 bytes
  localparam logic [15:0] PageMagic = 16'h5150;

  typedef struct packed {
    logic [31:0] first_row;
    logic [31:0] page_bytes;
    logic [15:0] values;
    logic [15:0] rows;
    logic [6:0]  rsvd;
    logic        has_nulls;
    logic [3:0]  width_m1;
    logic [3:0]  col_type;
    logic [15:0] magic;
  } page_hdr_t;

  // Block header, one 64-bit word
  typedef struct packed {
    logic [31:0] rsvd1;
    logic [15:0] payload_words;
    logic [1:0]  rsvd0;
    logic [3:0]  count_m1;
    logic [7:0]  param;
    logic [1:0]  mode;
  } blk_hdr_t;

  // Sort record in memory, 32 bytes: key bytes 0-15, row ID 16-19, reserved
  // 20-23, payload 24-31. Memory byte 0 is the most significant key byte, so
  // key_bytes holds the normalized key byte-reversed.
  typedef struct packed {
    logic [PayloadW-1:0] payload;
    logic [31:0]         rsvd;
    row_id_t             row_id;
    logic [KeyW-1:0]     key_bytes;
  } sort_rec_t;

  // ---------------------------------------------------------------------------
  // Streams between units: valid/ready, four lanes packed from lane 0, eos on
  // the last beat. A beat with no valid lane is legal only with eos set.
  // ---------------------------------------------------------------------------

  // Decoded row: values zero-extended raw bits, one slot per column read
  typedef struct packed {
    logic [MaxCols-1:0][ValueW-1:0] value;
    logic [MaxCols-1:0]             is_null;
    row_id_t                        row_id;
  } row_t;

  typedef struct packed {
    row_t [Lanes-1:0] row;
    logic [Lanes-1:0] valid;
    logic             eos;
  } row_beat_t;

  // Normalized key record between qae_keynorm and its consumers
  typedef struct packed {
    logic [KeyW-1:0]     key;
    logic                key_null;
    logic [31:0]         hash;
    logic                bloom_miss;
    row_id_t             row_id;
    logic [PayloadW-1:0] payload;
  } key_rec_t;

  typedef struct packed {
    key_rec_t [Lanes-1:0] rec;
    logic [Lanes-1:0]     valid;
    logic                 eos;
  } key_beat_t;

  // Join result, NullRowId on the side that has no row
  typedef struct packed {
    row_id_t             probe_row;
    row_id_t             build_row;
    logic [PayloadW-1:0] payload;
  } join_res_t;

  typedef struct packed {
    join_res_t [Lanes-1:0] res;
    logic [Lanes-1:0]      valid;
    logic                  eos;
  } res_beat_t;

  // Sort records, two per beat, from qae_rungen and qae_merge
  localparam int unsigned SortLanes = 2;

  typedef struct packed {
    sort_rec_t [SortLanes-1:0] rec;
    logic [SortLanes-1:0]      valid;
    logic                      eos;
  } sort_beat_t;

  // ---------------------------------------------------------------------------
  // Partitioning and spill
  // ---------------------------------------------------------------------------

  localparam int unsigned PartDigitW = $clog2(PartFanout);
  localparam int unsigned SpillGroup = 16;
  localparam int unsigned SpillFields = 4;
  localparam int unsigned SpillWords = AxiDataW / 64;
  localparam int unsigned SpillCountW = $clog2(SpillWords) + 1;

  // A spilled record keeps what a reload needs to rebuild its key record.
  // Null keys are never spilled, and the hashes are computed again on reload.
  typedef struct packed {
    logic [KeyW-1:0]     key;
    row_id_t             row_id;
    logic [PayloadW-1:0] payload;
  } spill_rec_t;

  // One group of 1 to 16 records of one partition, four per beat, into the
  // encoder. Only the beat with last set may be partly filled.
  typedef struct packed {
    spill_rec_t [Lanes-1:0] rec;
    logic [Lanes-1:0]       valid;
    logic [PartDigitW-1:0]  part;
    logic                   last;
  } spill_in_beat_t;

  // Dense coded words of one partition out of the packer, word[count-1:0]
  // valid. last marks the beat that ends a group.
  typedef struct packed {
    logic [SpillWords-1:0][63:0] word;
    logic [SpillCountW-1:0]      count;
    logic [PartDigitW-1:0]       part;
    logic                        last;
  } spill_out_beat_t;

  // One partition region to reload: its coded bytes start at addr, 64-byte
  // aligned, and hold records in whole groups.
  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [31:0]         lines;
    logic [31:0]         records;
  } spill_src_t;

  // Commands of qae_part. Clear starts a side, histogram passes count its
  // records, Allocate places its regions, scatter passes write them and Flush
  // writes what is left and fills the side's directory.
  typedef enum logic [2:0] {
    PartOpClear     = 3'd0,
    PartOpHistogram = 3'd1,
    PartOpAllocate  = 3'd2,
    PartOpScatter   = 3'd3,
    PartOpFlush     = 3'd4
  } part_op_e;

  typedef struct packed {
    part_op_e            op;
    logic                level;
    logic                side;
    logic [AxiAddrW-1:0] region_base;
    logic [AxiAddrW-1:0] region_limit;
  } part_cmd_t;

  // ---------------------------------------------------------------------------
  // AXI client ports of qae_axi
  // ---------------------------------------------------------------------------

  // A read of 1 to 4 beats at a 64-byte aligned address. The engine splits it
  // where it crosses 4 KB and returns its beats in request order per client.
  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [1:0]          len;
    logic [RdTagW-1:0]   tag;
  } rd_req_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [RdTagW-1:0]   tag;
    logic                last;
    logic                err;
  } rd_data_t;

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [1:0]          len;
  } wr_req_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } wr_data_t;

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [1:0]          resp;
    logic [RdTagW-1:0]   tag;
  } axi_err_t;

  // ---------------------------------------------------------------------------
  // Job configuration from qae_cmd to the data path, stable while a phase runs
  // ---------------------------------------------------------------------------

  typedef struct packed {
    col_type_e           col_type;
    logic [3:0]          width_m1;
    logic                nullable;
    logic [AxiAddrW-1:0] addr;
    logic [31:0]         bytes;
  } col_cfg_t;

  // Columns are read into slots: key columns first in key order, then the
  // payload column when enabled, then predicate columns.
  typedef struct packed {
    logic [ColSlotW:0]      num_cols;
    col_cfg_t [MaxCols-1:0] col;
    logic [31:0]            rows;
  } scan_cfg_t;

  typedef struct packed {
    logic [1:0]                 key_cols_m1;
    col_type_e [MaxKeyCols-1:0] key_type;
    logic [MaxKeyCols-1:0][3:0] key_width_m1;
    logic [MaxKeyCols-1:0]      nullable;
    logic [MaxKeyCols-1:0]      desc;
    logic [MaxKeyCols-1:0]      nulls_last;
    logic                       sort_mode;
    logic                       payload_en;
    col_type_e                  payload_type;
    logic [3:0]                 payload_width_m1;
  } keynorm_cfg_t;

  typedef struct packed {
    logic [EntryIdxW:0] capacity;
    logic               emit_match;
    logic               first_match_only;
    logic               emit_unmatched_probe;
    logic               keep_null_probe;
    logic               set_match_bits;
    logic               emit_null_build;
    logic               scan_unmatched_only;
  } hash_cfg_t;

  // Predicates of the side being read, each on its own column slot
  typedef struct packed {
    logic                active;
    logic [ColSlotW-1:0] slot;
    pred_op_e            op;
    col_type_e           col_type;
    logic [63:0]         constant;
  } pred_cfg_t;

  typedef struct packed {pred_cfg_t [MaxPreds-1:0] pred;} filter_cfg_t;

  // Bloom filter: build rows set their bits, probe rows are tested
  typedef struct packed {
    logic set;
    logic test;
  } bloom_cfg_t;

  // A sort job writes sort beats in sort_fmt, a join writes results in fmt
  typedef struct packed {
    logic                sort_job;
    sort_fmt_e           sort_fmt;
    out_fmt_e            fmt;
    logic [AxiAddrW-1:0] base;
    logic [AxiAddrW-1:0] limit_bytes;
  } out_cfg_t;

  // Run generation: run r is written at base + r * run_records * 32 and holds
  // run_records records, the last run what is left. With topk_en set a run
  // keeps only its first topk records and the stride stays the same.
  typedef struct packed {
    logic [AxiAddrW-1:0] base;
    logic [31:0]         run_records;
    logic                topk_en;
    logic [31:0]         topk;
  } rungen_cfg_t;

  // Sort merge. Run r is taken from the run table, or with use_table clear it
  // starts at base + r * run_records * 32 and the last run holds what is left
  // of records. run_records must then be even, so every run is line aligned.
  typedef struct packed {
    logic [AxiAddrW-1:0] base;
    logic [31:0]         records;
  } merge_run_t;

  typedef struct packed {
    logic                       use_table;
    logic [AxiAddrW-1:0]        base;
    logic [31:0]                run_records;
    logic [$clog2(MergeWays):0] run_count;
    logic [31:0]                records;
    logic                       topk_en;
    logic [31:0]                topk;
  } merge_cfg_t;

  // ---------------------------------------------------------------------------
  // Register map (byte offsets on the AXI4-Lite slave)
  // ---------------------------------------------------------------------------

  localparam logic [31:0] EngineId = 32'h5141_4531;
  localparam logic [15:0] EngineVersion = 16'h0100;

  localparam logic [AxilAddrW-1:0] RegId = 12'h000;
  localparam logic [AxilAddrW-1:0] RegConfig = 12'h004;
  localparam logic [AxilAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [AxilAddrW-1:0] RegStatus = 12'h00C;
  localparam logic [AxilAddrW-1:0] RegIrqEnable = 12'h010;
  localparam logic [AxilAddrW-1:0] RegIrqStatus = 12'h014;
  localparam logic [AxilAddrW-1:0] RegCplBaseLo = 12'h020;
  localparam logic [AxilAddrW-1:0] RegCplBaseHi = 12'h024;
  localparam logic [AxilAddrW-1:0] RegCplSize = 12'h028;
  localparam logic [AxilAddrW-1:0] RegCplTail = 12'h02C;
  localparam logic [AxilAddrW-1:0] RegCplHead = 12'h030;
  localparam logic [AxilAddrW-1:0] RegFaultStatus = 12'h040;
  localparam logic [AxilAddrW-1:0] RegFaultTag = 12'h044;
  localparam logic [AxilAddrW-1:0] RegFaultClear = 12'h048;

  localparam logic [AxilAddrW-1:0] RegQueueBase = 12'h100;
  localparam int unsigned QueueStride = 'h80;

  localparam logic [6:0] QRegBaseLo = 7'h00;
  localparam logic [6:0] QRegBaseHi = 7'h04;
  localparam logic [6:0] QRegSize = 7'h08;
  localparam logic [6:0] QRegTail = 7'h0C;
  localparam logic [6:0] QRegHead = 7'h10;
  localparam logic [6:0] QRegWeight = 7'h14;
  localparam logic [6:0] QRegCtrl = 7'h18;
  localparam logic [6:0] QRegStatus = 7'h1C;
  localparam logic [6:0] QRegErrLo = 7'h20;
  localparam logic [6:0] QRegErrHi = 7'h24;
  localparam logic [6:0] QRegTag = 7'h28;
  localparam logic [6:0] QRegRowsInLo = 7'h30;
  localparam logic [6:0] QRegRowsInHi = 7'h34;
  localparam logic [6:0] QRegRowsOutLo = 7'h38;
  localparam logic [6:0] QRegRowsOutHi = 7'h3C;
  localparam logic [6:0] QRegParts = 7'h40;
  localparam logic [6:0] QRegBytesRdLo = 7'h48;
  localparam logic [6:0] QRegBytesRdHi = 7'h4C;
  localparam logic [6:0] QRegBytesWrLo = 7'h50;
  localparam logic [6:0] QRegBytesWrHi = 7'h54;

  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned QCtrlEnableBit = 0;
  localparam int unsigned QCtrlAbortBit = 1;
  localparam int unsigned QCtrlClearBit = 2;
  localparam int unsigned IrqCplBit = 0;
  localparam int unsigned IrqFaultBit = 1;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // Container width in bits of a column value
  function automatic logic [7:0] value_bits(col_type_e col_type, logic [3:0] width_m1);
    unique case (col_type)
      TypeI8, TypeU8: value_bits = 8'd8;
      TypeI16, TypeU16: value_bits = 8'd16;
      TypeI32, TypeU32: value_bits = 8'd32;
      TypeI64, TypeU64, TypeF64: value_bits = 8'd64;
      TypeBytes: begin
        if (width_m1 == 4'd0) value_bits = 8'd8;
        else if (width_m1 < 4'd2) value_bits = 8'd16;
        else if (width_m1 < 4'd4) value_bits = 8'd32;
        else if (width_m1 < 4'd8) value_bits = 8'd64;
        else value_bits = 8'd128;
      end
      default: value_bits = 8'd0;
    endcase
  endfunction

  // Bytes a key column occupies in the normalized key
  function automatic logic [4:0] key_col_bytes(col_type_e col_type, logic [3:0] width_m1);
    unique case (col_type)
      TypeI8, TypeU8: key_col_bytes = 5'd1;
      TypeI16, TypeU16: key_col_bytes = 5'd2;
      TypeI32, TypeU32: key_col_bytes = 5'd4;
      TypeI64, TypeU64, TypeF64: key_col_bytes = 5'd8;
      TypeBytes: key_col_bytes = {1'b0, width_m1} + 5'd1;
      default: key_col_bytes = 5'd0;
    endcase
  endfunction

  function automatic logic is_signed_type(col_type_e col_type);
    return col_type inside {TypeI8, TypeI16, TypeI32, TypeI64};
  endfunction

  function automatic logic is_valid_type(logic [3:0] col_type);
    return col_type <= 4'(TypeBytes);
  endfunction

endpackage
