// Types and sizes internal to the spill encoder and decoder
package qae_spill_pkg;
  import qae_pkg::*;

  // Fields of a spilled record, each coded as its own block
  localparam int unsigned FieldKeyHigh = 0;
  localparam int unsigned FieldKeyLow = 1;
  localparam int unsigned FieldRowId = 2;
  localparam int unsigned FieldPayload = 3;

  localparam int unsigned MaxFieldW = 64;

  // Reload lanes, shared by the fields whose blocks carry payload words
  localparam int unsigned DecodeLanes = 3;
  localparam int unsigned DecodeLaneW = $clog2(DecodeLanes);
  localparam int unsigned FieldWidths[SpillFields] = '{64, 64, 32, 64};

  // Reload value stores are flops, so they keep their own depth apart from the
  // page decoder's store RAM. Their quad numbers are the low bits of the
  // lanes' quad fields.
  localparam int unsigned ReloadQuads = 16;
  localparam int unsigned ReloadQuadW = $clog2(ReloadQuads);

  // Options are bit-packed 0, constant 1 and Rice with parameter k as 2 + k
  localparam int unsigned OptPacked = 0;
  localparam int unsigned OptConst = 1;
  localparam int unsigned OptRice = 2;
  localparam int unsigned MaxOptions = OptRice + MaxFieldW;
  localparam int unsigned OptionW = $clog2(MaxOptions);

  // Payload bits of a block: at most W + 15 * (16 + 1 + 63) = 1264
  localparam int unsigned CostW = 11;
  localparam logic [CostW-1:0] CostInvalid = '1;
  localparam int unsigned MaxBlockWords = 20;
  localparam int unsigned BlockWordsW = 5;
  localparam int unsigned GroupCountW = $clog2(SpillGroup + 1);

  // Longest code word (quotient 16, one, 63 remainder bits) and its length
  localparam int unsigned CodeW = RiceMaxQuotient + 1 + MaxFieldW - 1;
  localparam int unsigned CodeLenW = $clog2(CodeW + 1);
  localparam int unsigned ChunkW = Lanes * CodeW;
  localparam int unsigned ChunkLenW = $clog2(ChunkW + 1);

  // Words a field packer may write in one cycle (63 held bits plus a chunk)
  localparam int unsigned FieldPushWords = (63 + ChunkW + 63) / 64;
  localparam int unsigned FieldPushW = $clog2(FieldPushWords + 1);

  // One block of a group header, 14 bits
  typedef struct packed {
    logic [BlockWordsW-1:0] words;
    logic [6:0]             param;
    blk_mode_e              mode;
  } spill_blk_t;

  // Group header word
  typedef struct packed {
    logic [3:0]                   rsvd;
    spill_blk_t [SpillFields-1:0] blk;
    logic [3:0]                   count_m1;
  } spill_hdr_t;

  // Field values of one beat, each zero-extended to 64 bits
  typedef logic [Lanes-1:0][MaxFieldW-1:0] field_vals_t;

  typedef struct packed {
    field_vals_t [SpillFields-1:0] value;
    logic [Lanes-1:0]              valid;
    logic [PartDigitW-1:0]         part;
    logic                          first;
    logic                          last;
  } enc_beat_t;

  // A beat as it waits in the beat queue, 908 bits
  typedef struct packed {
    spill_rec_t [Lanes-1:0] rec;
    logic [Lanes-1:0]       valid;
    logic [PartDigitW-1:0]  part;
    logic                   first;
    logic                   last;
  } enc_stored_beat_t;

  // What the packer needs of a group before its words
  typedef struct packed {
    spill_hdr_t                              hdr;
    logic [PartDigitW-1:0]                   part;
    logic [SpillFields-1:0][BlockWordsW-1:0] words;
  } grp_info_t;

  function automatic field_vals_t split_field(spill_rec_t [Lanes-1:0] rec, int unsigned field);
    field_vals_t vals;
    for (int l = 0; l < Lanes; l++) begin
      unique case (field)
        FieldKeyHigh: vals[l] = rec[l].key[KeyW-1:64];
        FieldKeyLow: vals[l] = rec[l].key[63:0];
        FieldRowId: vals[l] = 64'(rec[l].row_id);
        default: vals[l] = rec[l].payload;
      endcase
    end
    return vals;
  endfunction

  function automatic enc_beat_t expand_beat(enc_stored_beat_t stored);
    enc_beat_t beat;
    for (int f = 0; f < SpillFields; f++) beat.value[f] = split_field(stored.rec, f);
    beat.valid = stored.valid;
    beat.part  = stored.part;
    beat.first = stored.first;
    beat.last  = stored.last;
    return beat;
  endfunction

  // Zigzag map of a W-bit difference, zero-extended
  function automatic logic [63:0] zigzag(logic [63:0] diff, int unsigned width);
    logic [63:0] d;
    d = (width == 32) ? 64'(diff[31:0]) : diff;
    if (width == 32) return 64'({d[30:0], 1'b0} ^ {32{d[31]}});
    return {d[62:0], 1'b0} ^ {64{d[63]}};
  endfunction

  // Position of the highest set bit plus one
  function automatic logic [6:0] bit_depth(logic [63:0] value);
    bit_depth = '0;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) bit_depth = 7'(i + 1);
    end
  endfunction

endpackage
