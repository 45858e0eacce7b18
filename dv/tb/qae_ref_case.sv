// Reader of the generated join cases and of the oracles' expected results
// The reader class sits in its own package, named apart from the file.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
package qae_ref_case_pkg;
  import qae_pkg::*;
  import qae_tb_pkg::*;

  class qae_ref_case;
    int    fd;
    string path;
    string why;

    function bit open_file(string file_path);
      path = file_path;
      fd   = $fopen(file_path, "r");
      if (fd == 0) begin
        why = $sformatf("cannot open %s", file_path);
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function string next_token();
      string token = "";
      if ($fscanf(fd, "%s", token) != 1) token = "";
      return token;
    endfunction

    function bit expect_word(string word);
      string token = next_token();
      if (token != word) begin
        why = $sformatf("%s: expected '%s', found '%s'", path, word, token);
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function longint next_int();
      longint value = 0;
      void'($sscanf(next_token(), "%d", value));
      return value;
    endfunction

    function bit [127:0] next_hex();
      bit [127:0] value = '0;
      void'($sscanf(next_token(), "%h", value));
      return value;
    endfunction

    function bit read_table(qae_table table_h, string side);
      int unsigned rows, ncols;
      if (!expect_word("table") || !expect_word(side)) return 1'b0;
      rows  = int'(next_int());
      ncols = int'(next_int());
      for (int c = 0; c < int'(ncols); c++) begin
        qae_column col;
        int type_code, width, nullable;
        if (!expect_word("col")) return 1'b0;
        void'(next_int());
        type_code = int'(next_int());
        width     = int'(next_int());
        nullable  = int'(next_int());
        col       = new(col_type_e'(type_code), width, nullable != 0);
        for (int r = 0; r < int'(rows); r++) begin
          string         token = next_token();
          bit    [127:0] value = '0;
          if (token == "") begin
            why = $sformatf("%s: %s column %0d ends at row %0d", path, side, c, r);
            return 1'b0;
          end
          if (token == "-") begin
            col.push('0, 1'b1);
          end else begin
            void'($sscanf(token, "%h", value));
            col.push(value, 1'b0);
          end
        end
        table_h.cols.push_back(col);
      end
      return 1'b1;
    endfunction

    // Case tables and job
    function bit load_case(string dir, output qae_job job, output string name);
      qae_job job_h = new();
      job  = job_h;
      name = "";
      if (!open_file({dir, "/case.txt"})) return 1'b0;
      if (!expect_word("qae_case") || !expect_word("1") || !expect_word("name")) begin
        $fclose(fd);
        return 1'b0;
      end
      name = next_token();
      if (!expect_word("job")) begin
        $fclose(fd);
        return 1'b0;
      end
      job.op          = opcode_e'(next_int());
      job.fmt         = int'(next_int());
      job.capacity    = int'(next_int());
      job.key_cols    = int'(next_int());
      job.payload_en  = next_int() != 0;
      job.payload_col = int'(next_int());
      job.out_lines   = int'(next_int());
      job.page_rows   = int'(next_int());
      job.enc_mode    = int'(next_int());
      job.tag         = 32'(next_hex());
      for (int k = 0; k < MaxKeyCols; k++) begin
        job.key_type[k]      = TypeU64;
        job.key_width[k]     = 8;
        job.build_key_col[k] = 0;
        job.probe_key_col[k] = 0;
        job.desc[k]          = 1'b0;
        job.nulls_last[k]    = 1'b0;
      end
      for (int k = 0; k < int'(job.key_cols); k++) begin
        if (!expect_word("key")) begin
          $fclose(fd);
          return 1'b0;
        end
        void'(next_int());
        job.key_type[k]      = col_type_e'(next_int());
        job.key_width[k]     = int'(next_int());
        job.build_key_col[k] = int'(next_int());
        job.probe_key_col[k] = int'(next_int());
        job.desc[k]          = next_int() != 0;
        job.nulls_last[k]    = next_int() != 0;
      end
      if (!expect_word("topk")) begin
        $fclose(fd);
        return 1'b0;
      end
      job.topk = int'(next_int());
      if (!expect_word("preds")) begin
        $fclose(fd);
        return 1'b0;
      end
      for (int n = int'(next_int()), i = 0; i < n; i++) begin
        tb_pred_t pred;
        if (!expect_word("pred")) begin
          $fclose(fd);
          return 1'b0;
        end
        pred.col      = int'(next_int());
        pred.side     = next_int() != 0;
        pred.op       = pred_op_e'(next_int());
        pred.constant = 64'(next_hex());
        job.pred.push_back(pred);
      end
      job.build = new("build");
      job.probe = new("probe");
      if (!read_table(
              job.build, "build"
          ) || !read_table(
              job.probe, "probe"
          ) || !expect_word(
              "end"
          )) begin
        $fclose(fd);
        return 1'b0;
      end
      $fclose(fd);
      // A sort gets the firmware's default scratch region, two lines per
      // 64 records and a margin, which covers a second merge pass
      if (job.op == OpSort) begin
        job.probe = null;
        job.scratch_lines = job.build.rows() + 256;
      end
      return 1'b1;
    endfunction

    // Expected result of one oracle
    function bit load_expect(string file_path, output qae_result res, output string source);
      qae_result   res_h = new();
      int unsigned count;
      res    = res_h;
      source = "";
      if (!open_file(file_path)) return 1'b0;
      if (!expect_word("qae_expect") || !expect_word("1") || !expect_word("source")) begin
        $fclose(fd);
        return 1'b0;
      end
      source = next_token();
      if (!expect_word("status")) begin
        $fclose(fd);
        return 1'b0;
      end
      res.status     = 8'(next_int());
      res.err_detail = 64'(next_hex());
      if (!expect_word("rows_in")) begin
        $fclose(fd);
        return 1'b0;
      end
      res.rows_in = longint'(next_int());
      if (!expect_word("rows_out")) begin
        $fclose(fd);
        return 1'b0;
      end
      res.rows_out = longint'(next_int());
      if (!expect_word("records")) begin
        $fclose(fd);
        return 1'b0;
      end
      count = int'(next_int());
      // Sort records in order: row ID, payload, normalized key
      if (source.len() > 5 && source.substr(source.len() - 5, source.len() - 1) == "-sort") begin
        source = source.substr(0, source.len() - 6);
        for (int unsigned i = 0; i < count; i++) begin
          tb_sort_t rec;
          rec.row_id  = 32'(next_hex());
          rec.payload = 64'(next_hex());
          rec.key     = next_hex();
          res.srt.push_back(rec);
        end
        count = 0;
      end
      for (int unsigned i = 0; i < count; i++) begin
        tb_res_t rec;
        rec.probe_row = 32'(next_hex());
        rec.build_row = 32'(next_hex());
        rec.payload   = 64'(next_hex());
        res.rec.push_back(rec);
      end
      if (!expect_word("end")) begin
        $fclose(fd);
        return 1'b0;
      end
      $fclose(fd);
      return 1'b1;
    endfunction
  endclass

endpackage
