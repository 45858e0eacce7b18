// Reference model of the predicate rules, written from the specification
package qae_filter_model_pkg;
  import qae_pkg::*;

  function automatic bit is_nan(logic [63:0] bits);
    return (bits[62:52] == 11'h7FF) && (bits[51:0] != '0);
  endfunction

  // Three-way comparison of a column value with a constant: -1, 0 or 1
  function automatic int compare(col_type_e col_type, logic [ValueW-1:0] value,
                                 logic [63:0] constant);
    longint signed sv;
    longint signed sc;
    real rv;
    real rc;
    logic [ValueW-1:0] wide;
    unique case (col_type)
      TypeI8: begin
        sv = longint'($signed(value[7:0]));
        sc = $signed(constant);
      end
      TypeI16: begin
        sv = longint'($signed(value[15:0]));
        sc = $signed(constant);
      end
      TypeI32: begin
        sv = longint'($signed(value[31:0]));
        sc = $signed(constant);
      end
      TypeI64: begin
        sv = $signed(value[63:0]);
        sc = $signed(constant);
      end
      TypeF64: begin
        // NaN equals NaN and sorts above every other value
        if (is_nan(value[63:0]) && is_nan(constant)) return 0;
        if (is_nan(value[63:0])) return 1;
        if (is_nan(constant)) return -1;
        rv = $bitstoreal(value[63:0]);
        rc = $bitstoreal(constant);
        if (rv < rc) return -1;
        if (rv > rc) return 1;
        return 0;
      end
      default: begin
        wide = ValueW'(constant);
        if (value < wide) return -1;
        if (value > wide) return 1;
        return 0;
      end
    endcase
    if (sv < sc) return -1;
    if (sv > sc) return 1;
    return 0;
  endfunction

  function automatic bit pred_holds(col_type_e col_type, pred_op_e op, logic [63:0] constant,
                                    logic [ValueW-1:0] value, logic is_null);
    int order;
    if (op == PredIsNull) return is_null;
    if (op == PredNotNull) return !is_null;
    if (is_null) return 1'b0;
    order = compare(col_type, value, constant);
    unique case (op)
      PredEq:  return order == 0;
      PredNe:  return order != 0;
      PredLt:  return order < 0;
      PredLe:  return order <= 0;
      PredGt:  return order > 0;
      default: return order >= 0;
    endcase
  endfunction

  function automatic bit row_passes(filter_cfg_t cfg, row_t row);
    for (int p = 0; p < MaxPreds; p++) begin
      if (cfg.pred[p].active && !pred_holds(
              cfg.pred[p].col_type,
              cfg.pred[p].op,
              cfg.pred[p].constant,
              row.value[cfg.pred[p].slot],
              row.is_null[cfg.pred[p].slot]
          )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

endpackage
