// Reference model of the hash table as seen at the qae_hash ports
package qae_hash_model_pkg;
  import qae_pkg::*;

  // One row of a build or probe stream. Key values live in the testbench key
  // pool and the model only sees their index, so equal indexes are equal keys.
  typedef struct {
    bit                  is_null;
    int                  key_id;
    row_id_t             row;
    logic [PayloadW-1:0] payload;
  } stim_row_t;

  typedef stim_row_t stim_q_t[$];
  typedef join_res_t res_q_t[$];
  typedef string text_q_t[$];

  localparam logic [31:0] CrcPoly = 32'h82F6_3B78;

  // CRC-32C, reflected, one byte at a time
  function automatic logic [31:0] crc32c_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] value;
    value = crc ^ {24'd0, data};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      value = value[0] ? ((value >> 1) ^ CrcPoly) : (value >> 1);
    end
    return value;
  endfunction

  // Hash of the 16 key bytes, byte 0 being the top byte of the key
  function automatic logic [31:0] key_crc(logic [KeyW-1:0] key, logic [31:0] seed);
    logic [31:0] crc;
    crc = seed;
    for (int byte_index = 0; byte_index < KeyBytes; byte_index++) begin
      crc = crc32c_byte(crc, key[KeyW-1-8*byte_index-:8]);
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] text_crc(string text);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int index = 0; index < text.len(); index++) begin
      crc = crc32c_byte(crc, text[index]);
    end
    return ~crc;
  endfunction

  function automatic string res_text(row_id_t probe_row, row_id_t build_row,
                                     logic [PayloadW-1:0] payload);
    return $sformatf("(%08h,%08h,%016h)", probe_row, build_row, payload);
  endfunction

  // A semi join may return any one matching build row, so its records are
  // compared by probe row only once the build side has been checked
  function automatic string any_match_text(row_id_t probe_row);
    return $sformatf("(%08h,any match)", probe_row);
  endfunction

  // The model classes share the package file
  /* verilator lint_off DECLFILENAME */
  class key_rows_c;
    row_id_t                rows    [$];
    logic    [PayloadW-1:0] payloads[$];
    // Lint misses the accesses to this member through class handles
    /* verilator lint_off UNUSEDSIGNAL */
    bit                     matched;
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned            stripes;
    int unsigned            room;
  endclass

  // Each phase reads only its own configuration fields
  /* verilator lint_off UNUSEDSIGNAL */
  class hash_model_c;
    int unsigned capacity;
    key_rows_c   table_rows[int];
    int unsigned inserted;
    int unsigned used;
    bit          full;
    row_id_t     full_row;
    bit          null_before;
    bit          null_after;
    int          probe_key        [row_id_t];
    int          expected[string];

    function new();
      clear();
    endfunction

    function void clear();
      table_rows.delete();
      probe_key.delete();
      expected.delete();
      inserted = 0;
      used = 0;
      full = 1'b0;
      full_row = '0;
      null_before = 1'b0;
      null_after = 1'b0;
    endfunction

    function void expect_res(string text);
      if (expected.exists(text)) expected[text] = expected[text] + 1;
      else expected[text] = 1;
    endfunction

    // Build: a new key takes one entry, and further rows fill stripes of
    // 1, 2, then 4 entries allocated whole and cut short at the capacity.
    // The first row that needs an entry when none is left marks the boundary.
    function void build(stim_q_t rows, hash_cfg_t cfg);
      expected.delete();
      capacity = int'(cfg.capacity);
      foreach (rows[index]) begin
        stim_row_t   row;
        int unsigned need;
        row = rows[index];
        if (full) begin
          if (row.is_null) null_after = 1'b1;
          continue;
        end
        if (row.is_null) begin
          null_before = 1'b1;
          if (cfg.emit_null_build) expect_res(res_text(NullRowId, row.row, row.payload));
          continue;
        end
        if (!table_rows.exists(row.key_id)) need = 1;
        else if (table_rows[row.key_id].room > 0) need = 0;
        else need = (table_rows[row.key_id].stripes == 0) ? 1 :
                    (table_rows[row.key_id].stripes == 1) ? 2 : 4;
        if (need > 0 && used >= capacity) begin
          full = 1'b1;
          full_row = row.row;
          continue;
        end
        if (!table_rows.exists(row.key_id)) begin
          table_rows[row.key_id] = new();
          used++;
        end else if (need == 0) begin
          table_rows[row.key_id].room--;
        end else begin
          int unsigned grant;
          grant = (capacity - used < need) ? capacity - used : need;
          used += grant;
          table_rows[row.key_id].stripes++;
          table_rows[row.key_id].room = grant - 1;
        end
        table_rows[row.key_id].rows.push_back(row.row);
        table_rows[row.key_id].payloads.push_back(row.payload);
        inserted++;
      end
    endfunction

    function void probe(stim_q_t rows, hash_cfg_t cfg);
      expected.delete();
      foreach (rows[index]) begin
        stim_row_t row;
        row = rows[index];
        if (row.is_null) begin
          probe_key[row.row] = -1;
          if (cfg.keep_null_probe) expect_res(res_text(row.row, NullRowId, '0));
        end else begin
          probe_key[row.row] = row.key_id;
          if (table_rows.exists(row.key_id)) begin
            key_rows_c entry;
            entry = table_rows[row.key_id];
            if (cfg.first_match_only) begin
              expect_res(any_match_text(row.row));
            end else if (cfg.emit_match) begin
              foreach (entry.rows[match]) begin
                expect_res(res_text(row.row, entry.rows[match], entry.payloads[match]));
              end
            end
            if (cfg.set_match_bits) entry.matched = 1'b1;
          end else if (cfg.emit_unmatched_probe) begin
            expect_res(res_text(row.row, NullRowId, '0));
          end
        end
      end
    endfunction

    function void scan(hash_cfg_t cfg);
      expected.delete();
      foreach (table_rows[key_id]) begin
        key_rows_c entry;
        entry = table_rows[key_id];
        if (!cfg.scan_unmatched_only || !entry.matched) begin
          foreach (entry.rows[index]) begin
            expect_res(res_text(NullRowId, entry.rows[index], entry.payloads[index]));
          end
        end
      end
    endfunction

    // Text of an observed record, with a valid semi join match folded
    function string observed_text(join_res_t res, hash_cfg_t cfg);
      if (cfg.first_match_only && res.probe_row != NullRowId && res.build_row != NullRowId &&
          probe_key.exists(
              res.probe_row
          )) begin
        int key_id;
        key_id = probe_key[res.probe_row];
        if (key_id >= 0 && table_rows.exists(key_id)) begin
          foreach (table_rows[key_id].rows[index]) begin
            if (table_rows[key_id].rows[index] == res.build_row &&
                table_rows[key_id].payloads[index] == res.payload) begin
              return any_match_text(res.probe_row);
            end
          end
        end
      end
      return res_text(res.probe_row, res.build_row, res.payload);
    endfunction

    // Multiset compare of one phase, returns one line per difference
    function text_q_t compare(res_q_t observed, hash_cfg_t cfg);
      int      remaining[string];
      text_q_t issues;
      remaining = expected;
      foreach (observed[index]) begin
        string text;
        text = observed_text(observed[index], cfg);
        if (remaining.exists(text) && remaining[text] > 0) begin
          remaining[text] = remaining[text] - 1;
        end else begin
          issues.push_back($sformatf("unexpected record %s", text));
        end
      end
      foreach (remaining[text]) begin
        if (remaining[text] > 0) begin
          issues.push_back($sformatf("missing record %s x%0d", text, remaining[text]));
        end
      end
      return issues;
    endfunction

    function int unsigned expected_count();
      int unsigned total;
      total = 0;
      foreach (expected[text]) total += expected[text];
      return total;
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

endpackage
