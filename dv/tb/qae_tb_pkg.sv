// Testbench data classes shared by the firmware model, reference model and tests
package qae_tb_pkg;
  import qae_pkg::*;

  // One column of a generated table: raw values zero-extended to 128 bits
  class qae_column;
    col_type_e   col_type;
    int unsigned width;  // bytes of a TypeBytes column, 1 to 16
    bit          nullable;
    bit [127:0]  value[$];
    bit          is_null[$];
    // Set by the page encoder: stream address and length in memory
    longint unsigned stream_addr = 0;
    int unsigned stream_bytes = 0;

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

  // A job as firmware states it, before it is laid out as a descriptor
  class qae_job;
    opcode_e     op = OpJoinInner;
    int unsigned fmt = 0;
    bit          bloom = 1'b0;
    int unsigned capacity = 0;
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
    bit          payload_en = 1'b0;
    int unsigned payload_col = 0;
    int unsigned topk = 0;
    // Output region in 64-byte lines, zero lets the firmware model size it
    int unsigned out_lines = 0;
    // Page encoding: rows per page, and block mode (-1 exact choice,
    // 0 bit-packed, 1 constant where legal, 2 Rice where legal)
    int unsigned page_rows = 1024;
    int          enc_mode = -1;
  endclass

  // One result record as the engine writes it, widened to a common form
  typedef struct packed {
    bit [31:0] probe_row;
    bit [31:0] build_row;
    bit [63:0] payload;
  } tb_res_t;

  // Expected or observed outcome of one job
  class qae_result;
    tb_res_t     rec[$];
    bit [7:0]    status = 8'd0;
    bit [63:0]   err_detail = '0;
    longint unsigned rows_in = 0;
    longint unsigned rows_out = 0;
    longint unsigned bytes_read = 0;
    longint unsigned bytes_written = 0;
  endclass

endpackage
