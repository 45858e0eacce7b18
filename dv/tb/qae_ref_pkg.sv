// Transaction-level reference model of the join engine
// Classes share the package file, so the file name cannot match them.
// Descriptor structs are read in part on purpose.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
package qae_ref_pkg;
  import qae_pkg::*;
  import qae_tb_pkg::*;

  // CRC-32C, bitwise
  function automatic bit [31:0] crc32c_update(bit [31:0] crc, byte unsigned data);
    crc ^= 32'(data);
    for (int i = 0; i < 8; i++) begin
      crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
    end
    return crc;
  endfunction

  function automatic bit [31:0] crc32c(byte unsigned data[$], bit [31:0] seed = HashSeed);
    bit [31:0] crc = seed;
    foreach (data[i]) crc = crc32c_update(crc, data[i]);
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  // Hash of the 16 key bytes from byte 0, the most significant
  function automatic bit [31:0] key_hash(bit [KeyW-1:0] key, bit [31:0] seed = HashSeed);
    byte unsigned data[$];
    for (int b = 0; b < KeyBytes; b++) data.push_back(key[KeyW-1-8*b-:8]);
    return crc32c(data, seed);
  endfunction

  // Column widths. A bytes value of w bytes is held in the smallest of 8, 16,
  // 32, 64 and 128 bits that takes 8w.
  function automatic int unsigned type_value_bits(col_type_e col_type, int unsigned width);
    int unsigned bits;
    case (col_type)
      TypeI8, TypeU8: return 8;
      TypeI16, TypeU16: return 16;
      TypeI32, TypeU32: return 32;
      TypeI64, TypeU64, TypeF64: return 64;
      TypeBytes: begin
        bits = 8;
        while (bits < 8 * width) bits *= 2;
        return bits;
      end
      default: return 0;
    endcase
  endfunction

  function automatic bit type_is_signed(col_type_e col_type);
    return col_type inside {TypeI8, TypeI16, TypeI32, TypeI64};
  endfunction

  function automatic int unsigned column_key_bytes(col_type_e col_type, int unsigned width);
    if (col_type == TypeBytes) return width;
    return type_value_bits(col_type, width) / 8;
  endfunction

  function automatic bit [127:0] width_mask(int unsigned bits);
    return (bits >= 128) ? '1 : ((128'd1 << bits) - 128'd1);
  endfunction

  // Type codes 0 to 9, and payloads of at most 64 bits (bytes up to 8 wide)
  function automatic bit type_code_ok(bit [3:0] code);
    return code <= 4'd9;
  endfunction

  function automatic bit payload_type_ok(bit [3:0] code, bit [3:0] width_m1);
    if (!type_code_ok(code)) return 1'b0;
    return code != 4'd9 || width_m1 <= 4'd7;
  endfunction

  // Doubles: -0.0 is +0.0 and every NaN is one NaN
  function automatic bit [63:0] f64_canonical(bit [63:0] raw);
    if (raw == 64'h8000_0000_0000_0000) return '0;
    if (raw[62:52] == '1 && raw[51:0] != '0) return 64'h7FF8_0000_0000_0000;
    return raw;
  endfunction

  // Normalized bytes of one non-null column value, right-aligned
  function automatic bit [127:0] norm_column(col_type_e col_type, int unsigned width,
                                             bit [127:0] raw);
    int unsigned bits = type_value_bits(col_type, width);
    bit [63:0] d;
    raw &= width_mask(bits);
    unique case (col_type)
      TypeI8, TypeI16, TypeI32, TypeI64: raw[bits-1] = ~raw[bits-1];
      TypeF64: begin
        d   = f64_canonical(raw[63:0]);
        d   = d[63] ? ~d : {1'b1, d[62:0]};
        raw = {64'd0, d};
      end
      TypeBytes: raw &= width_mask(8 * width);
      default: ;
    endcase
    return raw;
  endfunction

  // Key packing: column bytes from byte 0, zero fill
  class qae_key_packer;
    bit [KeyW-1:0] key;
    int unsigned used;

    function new();
      key  = '0;
      used = 0;
    endfunction

    function void put(bit [127:0] value, int unsigned bytes);
      for (int b = 0; b < int'(bytes); b++) begin
        if (used < KeyBytes) key[KeyW-1-8*used-:8] = value[8*(bytes-1-b)+:8];
        used++;
      end
    endfunction
  endclass

  // Join key of one row: any null column makes the key null, with zero bytes
  function automatic void join_key(qae_job job, bit probe_side, int unsigned row,
                                   output bit [KeyW-1:0] key, output bit key_null);
    qae_key_packer packer = new();
    qae_table      table_h = probe_side ? job.probe : job.build;
    key_null = 1'b0;
    for (int k = 0; k < int'(job.key_cols); k++) begin
      qae_column col = table_h.cols[probe_side?job.probe_key_col[k] : job.build_key_col[k]];
      if (col.is_null[row]) key_null = 1'b1;
      packer.put(norm_column(job.key_type[k], job.key_width[k], col.value[row]), column_key_bytes(
                 job.key_type[k], job.key_width[k]));
    end
    key = key_null ? '0 : packer.key;
  endfunction

  // Sort key of one row of the input table, with direction and null bytes.
  // Returns 0 when the key needs more than 16 bytes.
  function automatic bit sort_key(qae_job job, int unsigned row, output bit [KeyW-1:0] key);
    qae_key_packer packer = new();
    for (int k = 0; k < int'(job.key_cols); k++) begin
      qae_column col = job.build.cols[job.build_key_col[k]];
      int unsigned bytes = column_key_bytes(job.key_type[k], job.key_width[k]);
      bit [127:0] value = '0;
      if (col.nullable) packer.put(128'(col.is_null[row] ^ !job.nulls_last[k]), 1);
      if (!col.is_null[row]) value = norm_column(job.key_type[k], job.key_width[k], col.value[row]);
      if (job.desc[k]) value = ~value & width_mask(8 * bytes);
      packer.put(value, bytes);
    end
    key = packer.key;
    return packer.used <= KeyBytes;
  endfunction

  function automatic bit is_probe_only_op(opcode_e op);
    return op inside {OpJoinSemi, OpJoinAnti, OpJoinNotIn};
  endfunction

  function automatic int unsigned record_bytes(qae_job job);
    if (job.op == OpSort) return (job.fmt == 0) ? 32 : (job.fmt == 1) ? 16 : 4;
    if (is_probe_only_op(job.op)) return 4;
    return (job.fmt == 1) ? 16 : 8;
  endfunction

  // One canonical record per format, so results of any source compare
  function automatic tb_res_t canon_record(qae_job job, tb_res_t rec);
    if (is_probe_only_op(job.op)) begin
      rec.build_row = NullRowId;
      rec.payload   = '0;
    end else if (job.fmt != 1) begin
      rec.payload = '0;
    end
    return rec;
  endfunction

  function automatic string record_text(tb_res_t rec);
    return
        $sformatf("(probe %0h, build %0h, payload %0h)", rec.probe_row, rec.build_row, rec.payload);
  endfunction

  // Weighted round robin over queues that all hold their work before the
  // engine is enabled. Reset leaves the pointer at queue 0 with no grants
  // used, and an idle engine keeps both.
  class qae_wrr_model;
    int unsigned pointer = 0;
    int unsigned used = 0;

    function void reset();
      pointer = 0;
      used = 0;
    endfunction

    // Queue of every job in start order
    function void order(int unsigned weights[NumQueues], int unsigned jobs[NumQueues],
                        ref int queue_order[$]);
      int unsigned remaining[NumQueues] = jobs;
      int unsigned total = 0;
      foreach (jobs[q]) total += jobs[q];
      queue_order.delete();
      while (queue_order.size() < total) begin
        int unsigned grants = (weights[pointer] == 0) ? 1 : weights[pointer];
        if (remaining[pointer] > 0 && used < grants) begin
          queue_order.push_back(int'(pointer));
          remaining[pointer]--;
          used++;
          continue;
        end
        for (int step = 1; step <= NumQueues; step++) begin
          int unsigned next = (pointer + step) % NumQueues;
          if (remaining[next] > 0) begin
            pointer = next;
            used = 0;
            break;
          end
        end
      end
    endfunction
  endclass

  // Named bits of a register as read back, zero for reserved bits and for
  // bits that act only when written
  function automatic bit [31:0] reg_named_mask(int unsigned addr);
    int unsigned offset;
    if (addr >= RegQueueBase && addr < RegQueueBase + NumQueues * QueueStride) begin
      offset = (addr - RegQueueBase) % QueueStride;
      case (offset)
        QRegBaseLo: return 32'hFFFF_FFC0;
        QRegBaseHi: return 32'h0000_FFFF;
        QRegSize: return 32'h0000_001F;
        QRegTail, QRegHead: return 32'h0000_FFFF;
        QRegWeight: return 32'h0000_00FF;
        QRegCtrl: return 32'h0000_0001;
        QRegStatus: return 32'h0000_FF07;
        QRegErrLo, QRegErrHi, QRegTag, QRegRowsInLo, QRegRowsInHi, QRegRowsOutLo, QRegRowsOutHi,
            QRegParts, QRegBytesRdLo, QRegBytesRdHi, QRegBytesWrLo, QRegBytesWrHi:
        return 32'hFFFF_FFFF;
        default: return 32'h0;
      endcase
    end
    case (addr)
      RegId, RegFaultTag: return 32'hFFFF_FFFF;
      RegConfig: return 32'hFFFF_F11F;
      RegCtrl: return 32'h0000_0001;
      RegStatus: return 32'h0000_003F;
      RegIrqEnable, RegIrqStatus: return 32'h0000_0003;
      RegCplBaseLo: return 32'hFFFF_FFC0;
      RegCplBaseHi, RegCplTail, RegCplHead: return 32'h0000_FFFF;
      RegCplSize: return 32'h0000_001F;
      RegFaultStatus: return 32'hFFFF_003F;
      default: return 32'h0;
    endcase
  endfunction

  // A predicate reads the constant by the column type: signed integers
  // sign-extended against a signed 64-bit constant, unsigned integers and
  // bytes against an unsigned one, so a value is never compared with a
  // constant cut to the column width. Doubles compare in the key order, with
  // -0.0 equal to +0.0 and NaN equal to itself above +infinity. A null passes
  // only IS NULL.
  function automatic bit pred_holds(qae_column col, int unsigned row, tb_pred_t pred);
    int unsigned           bits;
    bit signed     [128:0] value;
    bit signed     [128:0] constant;
    bit            [127:0] raw;
    if (pred.op == PredIsNull) return col.is_null[row];
    if (pred.op == PredNotNull) return !col.is_null[row];
    if (col.is_null[row]) return 1'b0;
    bits = (col.col_type == TypeBytes) ? 8 * col.width : type_value_bits(col.col_type, col.width);
    raw  = col.value[row] & width_mask(bits);
    unique case (col.col_type)
      TypeI8, TypeI16, TypeI32, TypeI64: begin
        value    = '0;
        for (int b = 0; b < 129; b++) value[b] = (b < int'(bits)) ? raw[b] : raw[bits-1];
        constant = {{65{pred.constant[63]}}, pred.constant};
      end
      TypeF64: begin
        value    = {1'b0, norm_column(TypeF64, 8, raw)};
        constant = {1'b0, norm_column(TypeF64, 8, 128'(pred.constant))};
      end
      default: begin
        value    = {1'b0, raw};
        constant = {65'd0, pred.constant};
      end
    endcase
    unique case (pred.op)
      PredEq: return value == constant;
      PredNe: return value != constant;
      PredLt: return value < constant;
      PredLe: return value <= constant;
      PredGt: return value > constant;
      PredGe: return value >= constant;
      default: return 1'b0;
    endcase
  endfunction

  // Rows of one side that survive every predicate on that side
  function automatic bit row_passes(qae_job job, bit probe_side, int unsigned row);
    qae_table table_h = probe_side ? job.probe : job.build;
    foreach (job.pred[i])
      if (job.pred[i].side == probe_side && !pred_holds(table_h.cols[job.pred[i].col], row,
                                                          job.pred[i]))
        return 1'b0;
    return 1'b1;
  endfunction

  function automatic int unsigned sort_record_bytes(int unsigned fmt);
    return (fmt == 0) ? 32 : (fmt == 1) ? 16 : 4;
  endfunction

  // Sort records in output order compare by key and then row ID
  function automatic bit sort_before(tb_sort_t a, tb_sort_t b);
    if (a.key != b.key) return a.key < b.key;
    return a.row_id < b.row_id;
  endfunction

  class qae_ref_model;
    int unsigned table_entries = TableEntries;

    // Features the specification lists as not built. A test of a feature
    // sets its flag, so its expectation is the finished feature's.
    bit          sort_built = 1'b0;
    bit          pred_built = 1'b1;
    bit          topk_built = 1'b0;
    bit          grace_built = 1'b0;

    // Descriptor as the firmware lays it out, with aligned stand-in addresses
    function job_desc_t make_desc(qae_job job);
      job_desc_t d = '0;
      d.opcode      = 4'(job.op);
      d.fmt         = 2'(job.fmt);
      d.bloom       = job.bloom;
      d.capacity    = 16'(job.capacity);
      d.fan_in      = 8'(job.fan_in);
      d.tag         = job.tag;
      d.build_table = 48'h1000;
      d.probe_table = 48'h2000;
      d.out_base    = 48'h10_0000;
      d.out_lines   = (job.out_lines == 0) ? 32'd1 : job.out_lines;
      d.key_cols_m1 = 2'(job.key_cols - 1);
      d.payload_en  = job.payload_en;
      d.payload_col = 4'(job.payload_col);
      d.topk        = job.topk;
      d.pred_count  = 3'(job.pred.size());
      d.pred_addr   = (job.pred.size() != 0) ? 48'h3000 : 48'h0;
      d.scratch_base = 48'h20_0000;
      d.scratch_lines = job.scratch_lines;
      for (int k = 0; k < MaxKeyCols; k++) begin
        d.build_key_col[k] = 4'(job.build_key_col[k]);
        d.probe_key_col[k] = 4'(job.probe_key_col[k]);
        d.key_type[k]      = 4'(job.key_type[k]);
        d.desc[k]          = job.desc[k];
        d.nulls_last[k]    = job.nulls_last[k];
        d.key_width_m1[k]  = (job.key_type[k] == TypeBytes) ? 4'(job.key_width[k] - 1) :
            job.key_width_field[k];
      end
      return d;
    endfunction

    function table_desc_t make_table_desc(qae_table table_h);
      table_desc_t t = '0;
      t.rows     = table_h.rows();
      t.num_cols = 4'(table_h.cols.size());
      foreach (table_h.cols[c]) begin
        if (c >= MaxTableCols) break;
        t.col[c].addr = 48'(table_h.cols[c].stream_addr);
        t.col[c].col_type = 4'(table_h.cols[c].col_type);
        t.col[c].width_m1 = (table_h.cols[c].col_type == TypeBytes) ?
            4'(table_h.cols[c].width - 1) : table_h.cols[c].width_field;
        t.col[c].nullable = table_h.cols[c].nullable;
        t.col[c].bytes = table_h.cols[c].stream_bytes;
        t.col[c].rows = table_h.cols[c].value.size();
      end
      return t;
    endfunction

    // Run size of a sort: a power of two from 16 to the run buffer, zero for
    // the whole buffer
    function bit run_size_ok(bit [15:0] capacity);
      if (capacity == 0) return 1'b1;
      return capacity >= 16 && 32'(capacity) <= RunRecords && $countones(capacity) == 1;
    endfunction

    function bit fmt_allowed(bit [3:0] opcode, bit [1:0] fmt);
      if (opcode == 4'(OpSort)) return fmt <= 2'd2;
      if (is_probe_only_op(opcode_e'(opcode))) return fmt == 2'd0;
      return fmt <= 2'd1;
    endfunction

    // Checks 1 to 5, on the descriptor alone
    function void check_desc(job_desc_t d, output bit [7:0] status, output bit [63:0] detail);
      int unsigned key_bytes = 0;
      bit          is_join = (d.opcode != 4'(OpSort));
      status = ErrNone;
      detail = '0;

      if (!(d.opcode inside {[4'd0 : 4'd6], 4'd8})) begin
        status = ErrOpcode;
        detail = 64'(d.opcode);
        return;
      end
      if (!fmt_allowed(d.opcode, d.fmt)) begin
        status = ErrOpcode;
        detail = 64'h100 + 64'(d.fmt);
        return;
      end

      if ((!is_join && !sort_built) || (d.pred_count > 3'd4) || (d.pred_count != 0 && !pred_built) ||
          (d.topk != 0 && (!topk_built || is_join))) begin
        status = ErrUnsupported;
        detail = (!is_join && !sort_built) ? 64'd0 : 64'd7;
        return;
      end

      if (d.build_table[5:0] != 0 || (is_join && d.probe_table[5:0] != 0) ||
          d.out_base[5:0] != 0 || (d.scratch_lines != 0 && d.scratch_base[5:0] != 0) ||
          (d.pred_count != 0 && d.pred_addr[5:0] != 0)) begin
        status = ErrAlign;
        if (d.build_table[5:0] != 0) detail = 64'd1;
        else if (is_join && d.probe_table[5:0] != 0) detail = 64'd2;
        else if (d.out_base[5:0] != 0) detail = 64'd3;
        else if (d.scratch_lines != 0 && d.scratch_base[5:0] != 0) detail = 64'd5;
        else detail = 64'd6;
        return;
      end

      if (d.out_lines == 0) begin
        status = ErrRegion;
        detail = 64'd3;
        return;
      end
      if (is_join ? 32'(d.capacity) > table_entries : !run_size_ok(d.capacity)) begin
        status = ErrRegion;
        detail = 64'd0;
        return;
      end

      for (int k = 0; k <= int'(d.key_cols_m1); k++) begin
        if (!type_code_ok(d.key_type[k])) begin
          status = ErrKey;
          detail = 64'(k);
          return;
        end
        key_bytes += int'(column_key_bytes(col_type_e'(d.key_type[k]), int'(d.key_width_m1[k]) + 1));
      end
      if (key_bytes > KeyBytes) begin
        status = ErrKey;
        detail = 64'd4;
        return;
      end
      if (d.opcode == 4'(OpJoinNotIn) && d.key_cols_m1 != 0) begin
        status = ErrNotIn;
        detail = 64'd0;
        return;
      end
    endfunction

    // Check 6 on one table descriptor, with the predicates of the job
    function void check_table(job_desc_t d, table_desc_t t, bit probe_side, tb_pred_t pred[$],
                              output bit [7:0] status, output bit [63:0] detail);
      bit [63:0] side = probe_side ? 64'd256 : 64'd0;
      bit        payload = !probe_side && d.payload_en;
      int        refs                                [$];
      int        pred_cols                           [$];
      status = ErrNone;
      detail = '0;

      // The 4-bit count field cannot exceed 15
      if (t.num_cols == 0) begin
        status = ErrTableDesc;
        detail = side + 64'd15;
        return;
      end

      // Referenced columns in the order they are checked
      for (int k = 0; k <= int'(d.key_cols_m1); k++) begin
        refs.push_back(probe_side ? int'(d.probe_key_col[k]) : int'(d.build_key_col[k]));
      end
      if (payload) refs.push_back(int'(d.payload_col));
      foreach (pred[i]) if (pred[i].side == probe_side) pred_cols.push_back(int'(pred[i].col));
      refs = {refs, pred_cols};
      foreach (refs[i]) begin
        if (refs[i] >= int'(t.num_cols)) begin
          status = ErrTableDesc;
          detail = side + 64'(refs[i]);
          return;
        end
      end

      for (int c = 0; c < int'(t.num_cols); c++) begin
        if (t.col[c].addr[5:0] != 0) begin
          status = ErrTableDesc;
          detail = side + 64'(c);
          return;
        end
      end
      for (int c = 0; c < int'(t.num_cols); c++) begin
        if (t.col[c].rows != t.rows) begin
          status = ErrTableDesc;
          detail = side + 64'(c);
          return;
        end
      end

      if (payload && !payload_type_ok(t.col[d.payload_col].col_type,
                                      t.col[d.payload_col].width_m1)) begin
        status = ErrTableDesc;
        detail = 64'(d.payload_col);
        return;
      end

      foreach (pred_cols[i]) begin
        if (!type_code_ok(t.col[pred_cols[i]].col_type)) begin
          status = ErrTableDesc;
          detail = side + 64'(pred_cols[i]);
          return;
        end
      end

      for (int k = 0; k <= int'(d.key_cols_m1); k++) begin
        col_entry_t col = t.col[refs[k]];
        if (col.col_type != d.key_type[k] ||
            (col.col_type == 4'(TypeBytes) && col.width_m1 != d.key_width_m1[k])) begin
          status = ErrKey;
          detail = side + 64'(k);
          return;
        end
      end
    endfunction

    // Lines covering the stream of every column use, a column used twice
    // counting twice
    function longint unsigned column_lines_bytes(qae_table table_h, int unsigned cols[$]);
      longint unsigned total = 0;
      foreach (cols[i]) begin
        qae_column col;
        longint unsigned first, last;
        col = table_h.cols[cols[i]];
        if (col.stream_bytes == 0) continue;
        first = col.stream_addr / 64;
        last  = (col.stream_addr + 64'(col.stream_bytes) - 1) / 64;
        total += 64 * (last - first + 1);
        // Bitmap words 64 and up of a long nullable page are read again
        foreach (col.reread_first[j]) total += 64 * (col.reread_last[j] - col.reread_first[j] + 1);
      end
      return total;
    endfunction

    // Column uses of one side: keys in key order, the payload column of the
    // build side, then one use per predicate on the side
    function void column_uses(qae_job job, bit probe_side, ref int unsigned cols[$]);
      cols.delete();
      for (int k = 0; k < int'(job.key_cols); k++)
        cols.push_back(probe_side ? job.probe_key_col[k] : job.build_key_col[k]);
      if (!probe_side && job.payload_en) cols.push_back(job.payload_col);
      foreach (job.pred[i]) if (job.pred[i].side == probe_side) cols.push_back(job.pred[i].col);
    endfunction

    function bit [63:0] payload_of(qae_job job, int unsigned row);
      qae_column col;
      if (!job.payload_en || job.fmt != 1) return '0;
      col = job.build.cols[job.payload_col];
      if (col.is_null[row]) return '0;
      return 64'(col.value[row] & width_mask(type_value_bits(col.col_type, col.width)));
    endfunction

    function void emit(qae_result res, qae_job job, bit [31:0] probe_row, bit [31:0] build_row);
      tb_res_t rec;
      rec.probe_row = probe_row;
      rec.build_row = build_row;
      rec.payload   = (build_row == NullRowId) ? '0 : payload_of(job, build_row);
      res.rec.push_back(canon_record(job, rec));
    endfunction

    // Expected outcome of a join job
    function qae_result run(qae_job job);
      qae_result              res = new();
      job_desc_t              d = make_desc(job);
      bit          [     7:0] status;
      bit          [    63:0] detail;
      int unsigned            capacity;
      int unsigned            used = 0;
      int unsigned            build_rows = job.build.rows();
      int unsigned            probe_rows = (job.probe == null) ? 0 : job.probe.rows();
      bit                     build_null = 1'b0;
      bit                     null_in_table = 1'b0;
      bit                     probe_read;
      int unsigned            bmap                          [bit [KeyW-1:0]] [$];
      bit                     matched                       [bit [KeyW-1:0]];
      int unsigned            stripes                       [bit [KeyW-1:0]];
      int unsigned            room                          [bit [KeyW-1:0]];
      bit          [KeyW-1:0] key;
      bit                     key_null;
      int unsigned            build_cols                    [$];
      int unsigned            probe_cols                    [$];
      int unsigned            fit;
      int unsigned            build_kept = 0;

      // Descriptor and table descriptor checks
      check_desc(d, status, detail);
      if (status == ErrNone)
        check_table(d, make_table_desc(job.build), 1'b0, job.pred, status, detail);
      if (status == ErrNone && job.op != OpSort)
        check_table(d, make_table_desc(job.probe), 1'b1, job.pred, status, detail);
      if (status != ErrNone) begin
        res.status     = status;
        res.err_detail = detail;
        return res;
      end

      if (job.op == OpSort) return run_sort(job, d);

      // Build with the capacity boundary. A new key takes one entry, and its
      // further rows fill stripes of 1, 2, then 4 entries that are allocated
      // whole and cut at the capacity. Once grace partitioning is built, a
      // full table sends the rest of the build to partitions and the result
      // is that of an unlimited table. Without a scratch region a full table
      // ends the job, also for NOT IN with a null build key on either side
      // of the boundary row.
      capacity = (job.capacity == 0) ? table_entries : job.capacity;
      for (int unsigned r = 0; r < build_rows; r++) begin
        int unsigned need;
        if (!row_passes(job, 1'b0, r)) continue;
        build_kept++;
        join_key(job, 1'b0, r, key, key_null);
        if (key_null) begin
          build_null = 1'b1;
          if (!res.grace) null_in_table = 1'b1;
          continue;
        end
        if (!bmap.exists(key)) need = 1;
        else if (room[key] > 0) need = 0;
        else need = (stripes[key] == 0) ? 1 : (stripes[key] == 1) ? 2 : 4;
        if (need > 0 && used >= capacity && !res.grace) begin
          if (!grace_built || job.scratch_lines == 0) begin
            res.status     = ErrTableFull;
            res.err_detail = 64'(r);
            return res;
          end
          res.grace = 1'b1;
        end
        if (res.grace) begin
          if (!bmap.exists(key)) begin
            stripes[key] = 0;
            room[key] = 0;
          end
          bmap[key].push_back(r);
          continue;
        end
        if (!bmap.exists(key)) begin
          used++;
          stripes[key] = 0;
          room[key] = 0;
        end else if (need == 0) begin
          room[key]--;
        end else begin
          int unsigned grant;
          grant = (capacity - used < need) ? capacity - used : need;
          used += grant;
          stripes[key]++;
          room[key] = grant - 1;
        end
        bmap[key].push_back(r);
      end

      // Probe
      probe_read = !(job.op == OpJoinNotIn && build_null);
      for (int unsigned p = 0; p < probe_rows && probe_read; p++) begin
        if (!row_passes(job, 1'b1, p)) continue;
        join_key(job, 1'b1, p, key, key_null);
        if (key_null) begin
          if (job.op inside {OpJoinLeftOuter, OpJoinFullOuter, OpJoinAnti})
            emit(res, job, p, NullRowId);
          else if (job.op == OpJoinNotIn && build_kept == 0) emit(res, job, p, NullRowId);
        end else if (bmap.exists(key)) begin
          matched[key] = 1'b1;
          if (job.op inside {OpJoinInner, OpJoinLeftOuter, OpJoinRightOuter, OpJoinFullOuter}) begin
            foreach (bmap[key][i]) emit(res, job, p, bmap[key][i]);
          end else if (job.op == OpJoinSemi) begin
            emit(res, job, p, NullRowId);
          end
        end else if (job.op inside {OpJoinLeftOuter, OpJoinFullOuter, OpJoinAnti, OpJoinNotIn}) begin
          emit(res, job, p, NullRowId);
        end
      end

      // Unmatched build rows
      if (job.op inside {OpJoinRightOuter, OpJoinFullOuter}) begin
        for (int unsigned r = 0; r < build_rows; r++) begin
          if (!row_passes(job, 1'b0, r)) continue;
          join_key(job, 1'b0, r, key, key_null);
          if (key_null || !matched.exists(key)) emit(res, job, NullRowId, r);
        end
      end

      // Counters
      column_uses(job, 1'b0, build_cols);
      column_uses(job, 1'b1, probe_cols);
      res.rows_in = 64'(build_rows) + (probe_read ? 64'(probe_rows) : 64'd0);
      res.bytes_read = column_lines_bytes(job.build, build_cols) +
          (probe_read ? column_lines_bytes(job.probe, probe_cols) : 0);
      res.rows_out = 64'(res.rec.size());
      if (job.out_lines != 0) begin
        fit = job.out_lines * 64 / record_bytes(job);
        if (res.rec.size() > fit) begin
          res.status   = ErrOutOverflow;
          res.rows_out = 64'(fit);
        end
      end
      res.bytes_written = res.rows_out * record_bytes(job);

      // NOT IN with a null build key stops once the null is seen. A null
      // from the full row on is not inserted, so the engine sees it only in
      // the histogram pass, which reads the build table a second time.
      if (res.grace && job.op == OpJoinNotIn && build_null) begin
        res.grace = 1'b0;
        if (!null_in_table) res.bytes_read += column_lines_bytes(job.build, build_cols);
        return res;
      end
      if (res.grace) grace_counters(job, res, capacity, probe_read);
      return res;
    endfunction

    // Entries that n rows of one key take with whole stripes of 1, 2 and 4
    function int unsigned key_entries(int unsigned rows);
      int unsigned taken = 1;
      int unsigned stripe = 1;
      while (taken < rows) begin
        taken += stripe;
        stripe = (stripe == 1 && taken == 2) ? 2 : 4;
      end
      return taken;
    endfunction

    // Worst-case coded size of a partition of n records, in 256-byte blocks
    function longint unsigned region_bytes(longint unsigned records);
      longint unsigned coded = 28 * records + 12 * ((records + 15) / 16);
      return (coded + 255) / 256 * 256;
    endfunction

    // Partitions of a grace join. Every non-null build row that passes the
    // predicates lands in the level-0 partition of hash bits [31:26]. A
    // partition whose rows need more entries than the capacity overflows on
    // reload and is split at level 1 by bits [25:20]. Whether it overflows is
    // certain when it has more rows than entries and impossible when its
    // whole stripes fit. In between it depends on the reload order, which
    // the specification leaves free, so parts_spilled becomes a range.
    // A pair whose probe partition is empty is not joined unless the join
    // scans for unmatched build rows, so its build partition is never
    // reloaded and never split. With the Bloom filter on, only a probe row
    // whose key is on the build side is sure to reach its partition.
    function void grace_counters(qae_job job, qae_result res, int unsigned capacity,
                                 bit probe_read);
      longint unsigned rows_of     [int unsigned];
      longint unsigned entries_of  [int unsigned];
      int unsigned     digits_of   [int unsigned];
      int unsigned     rows_of_key [bit [KeyW-1:0]];
      bit              seen_digit  [bit [11:0]];
      longint unsigned probe_of    [int unsigned];
      bit              probe_sure  [int unsigned];
      bit              probe_maybe [int unsigned];
      bit              joined;
      bit [KeyW-1:0]   key;
      bit              key_null;
      bit [31:0]       hash;
      bit              may_overflow = 1'b0;
      longint unsigned need = 0;

      for (int unsigned r = 0; r < job.build.rows(); r++) begin
        if (!row_passes(job, 1'b0, r)) continue;
        join_key(job, 1'b0, r, key, key_null);
        if (key_null) continue;
        hash = key_hash(key);
        if (rows_of.exists(int'(hash[31:26]))) rows_of[hash[31:26]]++;
        else rows_of[hash[31:26]] = 1;
        if (rows_of_key.exists(key)) rows_of_key[key]++;
        else rows_of_key[key] = 1;
        if (!seen_digit.exists(hash[31:20])) begin
          seen_digit[hash[31:20]] = 1'b1;
          if (digits_of.exists(int'(hash[31:26]))) digits_of[hash[31:26]]++;
          else digits_of[hash[31:26]] = 1;
        end
      end
      foreach (rows_of_key[k]) begin
        int unsigned p = int'(key_hash(k) >> 26);
        if (entries_of.exists(p)) entries_of[p] += key_entries(rows_of_key[k]);
        else entries_of[p] = key_entries(rows_of_key[k]);
      end

      // Probe partitions that surely or possibly hold a record
      joined = job.op inside {OpJoinRightOuter, OpJoinFullOuter};
      for (int unsigned r = 0; probe_read && r < job.probe.rows(); r++) begin
        int unsigned p;
        if (!row_passes(job, 1'b1, r)) continue;
        join_key(job, 1'b1, r, key, key_null);
        if (key_null) continue;
        p = int'(key_hash(key) >> 26);
        if (!job.bloom || rows_of_key.exists(key)) probe_sure[p] = 1'b1;
        else probe_maybe[p] = 1'b1;
      end

      res.parts_least   = rows_of.size();
      res.parts_spilled = rows_of.size();
      foreach (rows_of[p]) begin
        bit sure = joined || probe_sure.exists(p);
        bit maybe = sure || probe_maybe.exists(p);
        if (!maybe) continue;
        if (rows_of[p] > capacity) begin
          if (sure) res.parts_least += digits_of[p];
          res.parts_spilled += digits_of[p];
          may_overflow = 1'b1;
        end else if (entries_of[p] > capacity) begin
          res.parts_spilled += digits_of[p];
          may_overflow = 1'b1;
        end
      end

      // Level-0 regions of both sides. The build side's must always fit, and
      // both sides make the whole need when nothing goes to level 1 and no
      // probe row is left out by the Bloom filter.
      res.read_at_least   = 1'b1;
      res.scratch_written = 1'b1;
      foreach (rows_of[p]) need += region_bytes(rows_of[p]);
      if (64 * 64'(job.scratch_lines) < need) begin
        res.status = ErrScratchOverflow;
        res.detail_free = 1'b1;
        return;
      end
      if (!may_overflow && !job.bloom) begin
        for (int unsigned r = 0; probe_read && r < job.probe.rows(); r++) begin
          if (!row_passes(job, 1'b1, r)) continue;
          join_key(job, 1'b1, r, key, key_null);
          if (key_null) continue;
          hash = key_hash(key);
          if (probe_of.exists(int'(hash[31:26]))) probe_of[hash[31:26]]++;
          else probe_of[hash[31:26]] = 1;
        end
        foreach (probe_of[p]) need += region_bytes(probe_of[p]);
        res.scratch_need = need;
        if (64 * 64'(job.scratch_lines) < need) begin
          res.status = ErrScratchOverflow;
          res.detail_free = 1'b1;
        end
      end
    endfunction

    // Row ID of the first build row that finds the table full, -1 when the
    // build fits
    function int first_full_row(qae_job job, int unsigned capacity);
      int unsigned   used = 0;
      int unsigned   stripes[bit [KeyW-1:0]];
      int unsigned   room   [bit [KeyW-1:0]];
      bit [KeyW-1:0] key;
      bit            key_null;
      for (int unsigned r = 0; r < job.build.rows(); r++) begin
        int unsigned need;
        if (!row_passes(job, 1'b0, r)) continue;
        join_key(job, 1'b0, r, key, key_null);
        if (key_null) continue;
        if (!stripes.exists(key)) need = 1;
        else if (room[key] > 0) need = 0;
        else need = (stripes[key] == 0) ? 1 : (stripes[key] == 1) ? 2 : 4;
        if (need > 0 && used >= capacity) return int'(r);
        if (!stripes.exists(key)) begin
          used++;
          stripes[key] = 0;
          room[key] = 0;
        end else if (need == 0) begin
          room[key]--;
        end else begin
          int unsigned grant = (capacity - used < need) ? capacity - used : need;
          used += grant;
          stripes[key]++;
          room[key] = grant - 1;
        end
      end
      return -1;
    endfunction

    // Expected outcome of a sort: the input rows that pass the predicates,
    // ordered by normalized key and row ID, cut at top-K
    function qae_result run_sort(qae_job job, job_desc_t d);
      qae_result   res = new();
      tb_sort_t    all[$];
      int unsigned cols[$];
      int unsigned key_bytes = 0;
      int unsigned rows = job.build.rows();
      int unsigned count;
      int unsigned fit;
      int unsigned run_size;
      int unsigned fan_in;
      longint unsigned need;
      longint unsigned runs[$];
      longint unsigned run_bytes = 0;
      longint unsigned run_reads = 0;

      // Null bytes count toward the 16 bytes, and only the table descriptor
      // says which key columns are nullable
      for (int k = 0; k < int'(job.key_cols); k++)
        key_bytes += column_key_bytes(job.key_type[k], job.key_width[k]) +
            (job.build.cols[job.build_key_col[k]].nullable ? 1 : 0);
      if (key_bytes > KeyBytes) begin
        res.status = ErrKey;
        res.err_detail = 64'd4;
        return res;
      end

      // Scratch need from the row count of the table descriptor, before any
      // page is read: the runs, and a second copy when merging takes more
      // than one pass
      run_size = (job.capacity == 0) ? RunRecords : job.capacity;
      fan_in = (job.fan_in == 0) ? 64 : job.fan_in;
      need = (64'(rows) * 32 + 63) / 64 * 64;
      if ((rows + run_size - 1) / run_size > fan_in) need *= 2;
      if (64 * 64'(job.scratch_lines) < need) begin
        res.status = ErrScratchOverflow;
        res.err_detail = '0;
        return res;
      end

      for (int unsigned r = 0; r < rows; r++) begin
        tb_sort_t rec;
        qae_column col;
        if (!row_passes(job, 1'b0, r)) continue;
        void'(sort_key(job, r, rec.key));
        rec.row_id  = r;
        rec.payload = '0;
        if (job.payload_en) begin
          col = job.build.cols[job.payload_col];
          if (!col.is_null[r])
            rec.payload = 64'(col.value[r] & width_mask(type_value_bits(col.col_type, col.width)));
        end
        all.push_back(rec);
      end
      all.sort() with ({item.key, item.row_id});

      count = (job.topk != 0 && job.topk < all.size()) ? job.topk : all.size();
      for (int unsigned i = 0; i < count; i++) begin
        tb_sort_t rec = all[i];
        if (job.fmt != 0) rec.key = '0;
        if (job.fmt == 2) rec.payload = '0;
        res.srt.push_back(rec);
      end

      // Runs of the surviving rows in input order, each cut at top-K, then
      // merge passes over groups of fan_in consecutive runs until at most
      // fan_in remain. Every pass reads every line of its runs once.
      for (longint unsigned first = 0; first < all.size(); first += run_size) begin
        longint unsigned length = (64'(all.size()) - first < run_size) ? 64'(all.size()) - first :
            64'(run_size);
        if (job.topk != 0 && length > job.topk) length = job.topk;
        runs.push_back(length);
        run_bytes += 32 * length;
      end
      while (runs.size() > fan_in) begin
        longint unsigned merged[$];
        for (int unsigned i = 0; i < runs.size(); i += fan_in) begin
          longint unsigned length = 0;
          for (int unsigned j = i; j < i + fan_in && j < runs.size(); j++) begin
            length += runs[j];
            run_reads += 64 * ((runs[j] + 1) / 2);
          end
          if (job.topk != 0 && length > job.topk) length = job.topk;
          merged.push_back(length);
          run_bytes += 32 * length;
        end
        runs = merged;
      end
      foreach (runs[i]) run_reads += 64 * ((runs[i] + 1) / 2);

      column_uses(job, 1'b0, cols);
      res.rows_in = 64'(rows);
      res.bytes_read = column_lines_bytes(job.build, cols);
      // A top-K merge may stop inside a run
      if (job.topk == 0) res.bytes_read += run_reads;
      else res.read_at_least = 1'b1;
      res.rows_out = 64'(res.srt.size());
      if (job.out_lines != 0) begin
        fit = job.out_lines * 64 / sort_record_bytes(job.fmt);
        if (res.srt.size() > fit) begin
          res.status   = ErrOutOverflow;
          res.rows_out = 64'(fit);
        end
      end
      res.bytes_written = res.rows_out * sort_record_bytes(job.fmt) + run_bytes;
      res.scratch_written = run_bytes != 0;
      return res;
    endfunction

    // Counters of a job that a stop ended. rows_in, parts_spilled and
    // bytes_read are bounded by the finished job, with room for every result
    // and, after a full table, every build row. rows_out is bounded by the
    // records that fit when the overflow came first, and the test takes its
    // exact value and bytes_written from the write traffic.
    function qae_result stop(qae_job job, bit [7:0] code, bit [63:0] detail, bit overflow_first);
      qae_result   res = new();
      qae_result   done;
      qae_result   whole;
      int unsigned out_lines = job.out_lines;
      int unsigned capacity = job.capacity;
      int unsigned entries = table_entries;
      bit          overflow;

      done = run(job);
      overflow = overflow_first && done.status == ErrOutOverflow;
      job.out_lines = 0;
      if (done.status == ErrTableFull) begin
        job.capacity  = 0;
        table_entries = 1 << 30;
      end
      whole = run(job);
      job.out_lines = out_lines;
      job.capacity  = capacity;
      table_entries = entries;

      res.status        = overflow ? done.status : code;
      res.err_detail    = overflow ? done.err_detail : detail;
      res.rows_in       = whole.rows_in;
      res.rows_out      = overflow ? done.rows_out : whole.rows_out;
      res.parts_spilled = whole.parts_spilled;
      res.bytes_read    = whole.bytes_read;
      res.read_at_least = whole.read_at_least;
      res.grace         = whole.grace;
      return res;
    endfunction

    // Counters of a stopped job against the limits of stop(). records and
    // strobed are the whole records that the write bursts carried into the
    // output region and every byte they strobed, whatever the response.
    function bit check_stop(qae_result limit, qae_result got, longint unsigned records,
                            longint unsigned strobed, output string why);
      why = "";
      if (got.rows_out != records)
        why = $sformatf("rows_out %0d, %0d records written", got.rows_out, records);
      else if (got.rows_out > limit.rows_out)
        why = $sformatf("rows_out %0d above %0d", got.rows_out, limit.rows_out);
      else if (got.bytes_written != strobed)
        why = $sformatf("bytes_written %0d, %0d bytes strobed", got.bytes_written, strobed);
      else if (got.rows_in > limit.rows_in)
        why = $sformatf("rows_in %0d above the finished %0d", got.rows_in, limit.rows_in);
      else if (got.parts_spilled > limit.parts_spilled)
        why = $sformatf("parts_spilled %0d above the finished %0d", got.parts_spilled,
                        limit.parts_spilled);
      else if (got.bytes_read % 64 != 0)
        why = $sformatf("bytes_read %0d not whole lines", got.bytes_read);
      else if (!limit.read_at_least && got.bytes_read > limit.bytes_read)
        why = $sformatf("bytes_read %0d above the finished %0d", got.bytes_read, limit.bytes_read);
      return why == "";
    endfunction

    // Result records of any source in canonical form
    function qae_result canon(qae_job job, qae_result res);
      qae_result out = new();
      out.status        = res.status;
      out.err_detail    = res.err_detail;
      out.rows_in       = res.rows_in;
      out.rows_out      = res.rows_out;
      out.bytes_read    = res.bytes_read;
      out.bytes_written = res.bytes_written;
      out.parts_spilled = res.parts_spilled;
      out.grace         = res.grace;
      out.read_at_least = res.read_at_least;
      out.parts_least   = res.parts_least;
      out.scratch_written = res.scratch_written;
      out.detail_free   = res.detail_free;
      out.scratch_need  = res.scratch_need;
      out.srt           = res.srt;
      foreach (res.rec[i]) out.rec.push_back(canon_record(job, res.rec[i]));
      return out;
    endfunction

    // Multiset relations of the records; the records must be canonical
    function bit compare_records(qae_result part, qae_result whole, bit exact, output string why);
      int unsigned count                [tb_res_t];
      int          missing = 0;
      int          extra = 0;
      string       example_missing = "";
      string       example_extra = "";
      foreach (whole.rec[i]) count[whole.rec[i]]++;
      foreach (part.rec[i]) begin
        if (count.exists(part.rec[i]) && count[part.rec[i]] != 0) begin
          count[part.rec[i]]--;
        end else begin
          if (extra == 0) example_extra = record_text(part.rec[i]);
          extra++;
        end
      end
      if (exact) begin
        foreach (count[rec]) begin
          if (count[rec] != 0) begin
            if (missing == 0) example_missing = record_text(rec);
            missing += count[rec];
          end
        end
      end
      why = "";
      if (extra != 0) why = $sformatf("%0d unexpected record(s), first %s", extra, example_extra);
      if (missing != 0) begin
        why = {
          why,
          (why == "") ? "" : "; ",
          $sformatf("%0d missing record(s), first %s", missing, example_missing)
        };
      end
      if (why != "")
        why = $sformatf("%s (%0d records against %0d)", why, part.rec.size(), whole.rec.size());
      return (extra == 0) && (missing == 0);
    endfunction

    function bit same_multiset(qae_result a, qae_result b, output string why);
      return compare_records(a, b, 1'b1, why);
    endfunction

    function bit sub_multiset(qae_result part, qae_result whole, output string why);
      return compare_records(part, whole, 1'b0, why);
    endfunction
  endclass

endpackage
