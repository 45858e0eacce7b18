// Shared helpers of the qae_axi unit testbench
package qae_axi_tb_pkg;
  import qae_pkg::*;

  typedef logic [AxiDataW-1:0] line_t;
  typedef logic [AxiStrbW-1:0] strb_t;

  // Apply byte strobes
  function automatic line_t merge(line_t old_value, line_t new_value, strb_t strb);
    line_t value = old_value;
    for (int b = 0; b < AxiStrbW; b++) begin
      if (strb[b]) value[b*8+:8] = new_value[b*8+:8];
    end
    return value;
  endfunction

  // Split of a request into AXI bursts, worked out beat by beat: a new piece
  // starts wherever a line opens a 4 KB page
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
  } piece_t;

  function automatic void split_request(longint unsigned addr, int unsigned beats,
                                        ref piece_t pieces[$]);
    pieces.delete();
    for (int unsigned b = 0; b < beats; b++) begin
      longint unsigned a = addr + 64 * b;
      int unsigned last = pieces.size() - 1;
      if (b == 0 || (a % 4096) == 0) begin
        pieces.push_back('{addr: a, beats: 1});
      end else begin
        pieces[last].beats = pieces[last].beats + 1;
      end
    end
  endfunction

  function automatic bit pct_hit(int unsigned pct);
    int unsigned draw;
    draw = $urandom_range(99);
    return draw < pct;
  endfunction

endpackage
