// Testbench data classes shared by the firmware model, reference model and tests
package qae_tb_pkg;
  import qae_pkg::*;

  // One column of a generated table: raw values zero-extended to 128 bits
  class qae_column;
    col_type_e   col_type;
    int unsigned width;  // bytes of a TypeBytes column, 1 to 16
    bit          nullable;
    // width_m1 as written for a column of another type than bytes, which
    // the engine must ignore
    bit [3:0]    width_field = '0;
    bit [127:0]  value[$];
    bit          is_null[$];
    // Set by the page encoder: stream address and length in memory
    longint unsigned stream_addr = 0;
    int unsigned stream_bytes = 0;
    // Lines holding bitmap words 64 and up of a page, which the engine reads
    // a second time: first and last line address of each such range
    longint unsigned reread_first[$];
    longint unsigned reread_last[$];

    function new(col_type_e col_type = TypeU64, int unsigned width = 8, bit nullable = 1'b0);
      this.col_type = col_type;
      this.width = width;
      this.nullable = nullable;
    endfunction

    function void push(bit [127:0] v, bit null_flag = 1'b0);
      value.push_back(null_flag ? '0 : v);
      is_null.push_back(null_flag);
    endfunction
  endclass

  class qae_table;
    string     name;
    qae_column cols[$];

    function new(string name = "");
      this.name = name;
    endfunction

    function int unsigned rows();
      return (cols.size() == 0) ? 0 : cols[0].value.size();
    endfunction
  endclass

  // One predicate: column index in its table, side (0 build or sort input,
  // 1 probe), operation and a constant of the column's raw value
  typedef struct {
    int unsigned col;
    bit          side;
    pred_op_e    op;
    bit [63:0]   constant;
  } tb_pred_t;

  // A job as firmware states it, before it is laid out as a descriptor
  class qae_job;
    opcode_e     op = OpJoinInner;
    int unsigned fmt = 0;
    bit          bloom = 1'b0;
    int unsigned capacity = 0;
    // Merge fan-in of a sort, zero for 64
    int unsigned fan_in = 0;
    bit [31:0]   tag = '0;
    qae_table    build;
    qae_table    probe;
    int unsigned key_cols = 1;
    int unsigned build_key_col[MaxKeyCols];
    int unsigned probe_key_col[MaxKeyCols];
    col_type_e   key_type[MaxKeyCols];
    int unsigned key_width[MaxKeyCols];
    bit          desc[MaxKeyCols];
    bit          nulls_last[MaxKeyCols];
    // key_width_m1 as written for a key column of another type than bytes
    bit [3:0]    key_width_field[MaxKeyCols];
    bit          payload_en = 1'b0;
    int unsigned payload_col = 0;
    int unsigned topk = 0;
    tb_pred_t    pred[$];
    // Output and scratch regions in 64-byte lines, zero lets the firmware
    // model size them
    int unsigned out_lines = 0;
    int unsigned scratch_lines = 0;
    // Page encoding: rows per page, and block mode (-1 exact choice,
    // 0 bit-packed, 1 constant where legal, 2 Rice where legal). With
    // page_rows_random every page draws its row count from 1 to page_rows.
    int unsigned page_rows = 1024;
    bit          page_rows_random = 1'b0;
    int          enc_mode = -1;
  endclass

  // One result record as the engine writes it, widened to a common form
  typedef struct packed {
    bit [31:0] probe_row;
    bit [31:0] build_row;
    bit [63:0] payload;
  } tb_res_t;

  // One sort record: normalized key, row ID and payload. Formats 1 and 2
  // leave the key zero, and format 2 the payload too.
  typedef struct packed {
    bit [127:0] key;
    bit [31:0]  row_id;
    bit [63:0]  payload;
  } tb_sort_t;

  // Expected or observed outcome of one job. Join records are a multiset,
  // sort records a sequence.
  class qae_result;
    tb_res_t     rec[$];
    tb_sort_t    srt[$];
    bit [7:0]    status = 8'd0;
    bit [63:0]   err_detail = '0;
    longint unsigned rows_in = 0;
    longint unsigned rows_out = 0;
    longint unsigned bytes_read = 0;
    longint unsigned bytes_written = 0;
    longint unsigned parts_spilled = 0;
    // Set by the reference model for a join that goes to grace partitioning
    bit          grace = 1'b0;
    // Expectations that are bounds rather than values. The flush order of
    // the table and the end of a top-K merge are the design's own, so
    // bytes_read is then only bounded below, and parts_spilled lies in
    // [parts_least, parts_spilled] when a reloaded partition may or may not
    // overflow depending on its record order.
    bit          read_at_least = 1'b0;
    longint unsigned parts_least = 0;
    // bytes_written holds a scratch share beside the result records
    bit          scratch_written = 1'b0;
    // The error detail is not specified (ERR_SCRATCH_OVERFLOW)
    bit          detail_free = 1'b0;
    // Scratch bytes a grace join needs for its level-0 partitions, zero when
    // the model cannot tell
    longint unsigned scratch_need = 0;
  endclass

endpackage
