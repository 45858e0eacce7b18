// Candidate window of one merge node input
module qae_merge_window
  import qae_merge_pkg::MaxPicks;
#(
    parameter  int unsigned Width = 128,
    parameter  int unsigned Front = 3,
    // Entries behind the front in a ring that never moves, zero for none
    parameter  int unsigned Back  = 4,
    parameter  int unsigned Picks = 1,
    localparam int unsigned BackW = Back > 1 ? $clog2(Back) : 1
) (
    input  logic                                        clk_i,
    input  logic [      $clog2(Picks+1)-1:0]            shift_i,
    input  logic [      $clog2(Front+1)-1:0]            rest_i,
    // Ring controls, left unread by a window without a ring
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             MaxPicks-1:0]            refill_back_i,
    input  logic                                        refill_in_second_i,
    input  logic [                BackW-1:0]            back_head_i,
    input  logic [                BackW-1:0]            back_tail_i,
    input  logic [(Back > 0 ? Back : 1)-1:0]            back_write_i,
    input  logic                                        back_first_second_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [             MaxPicks-1:0][Width-1:0] in_i,
    output logic [                Front-1:0][Width-1:0] front_o
);

  localparam int unsigned PickW = $clog2(Picks + 1);
  localparam int unsigned RestW = $clog2(Front + 1);

  logic [Front-1:0][Width-1:0] front_q;
  logic [Front-1:0][Width-1:0] front_d;
  logic [MaxPicks-1:0][Width-1:0] refill;

  if (Back > 0) begin : g_back
    localparam int unsigned Half = Back / 2;

    // Even and odd slots form two banks. The two writes of a cycle and the
    // two reads at the head always fall in different banks, so every slot
    // is written from its bank's bus and nothing is read through a full
    // ring-wide multiplexer.
    logic [Half-1:0][1:0][Width-1:0] back_q;
    logic [1:0][Width-1:0] bus;
    logic [1:0][Width-1:0] bank_read;
    logic [1:0][Width-1:0] back_entry;

    assign bus[0] = (!back_tail_i[0] && !back_first_second_i) ? in_i[0] : in_i[1];
    assign bus[1] = (back_tail_i[0] && !back_first_second_i) ? in_i[0] : in_i[1];

    if (Half > 1) begin : g_banks
      logic [BackW-2:0] even_row;

      assign even_row = back_head_i[BackW-1:1] + (BackW - 1)'(back_head_i[0]);

      always_comb begin
        bank_read = '0;
        for (int unsigned k = 0; k < Half; k++) begin
          if (even_row == (BackW - 1)'(k)) begin
            bank_read[0] = back_q[k][0];
          end
          if (back_head_i[BackW-1:1] == (BackW - 1)'(k)) begin
            bank_read[1] = back_q[k][1];
          end
        end
      end
    end else begin : g_pair
      assign bank_read = back_q[0];
    end

    assign back_entry[0] = back_head_i[0] ? bank_read[1] : bank_read[0];
    assign back_entry[1] = back_head_i[0] ? bank_read[0] : bank_read[1];

    always_ff @(posedge clk_i) begin
      for (int unsigned k = 0; k < Half; k++) begin
        for (int unsigned p = 0; p < 2; p++) begin
          if (back_write_i[2*k+p]) begin
            back_q[k][p] <= bus[p];
          end
        end
      end
    end

    assign refill[0] = refill_back_i[0] ? back_entry[0] : in_i[0];
    assign refill[1] = refill_back_i[1] ? back_entry[1] : (refill_in_second_i ? in_i[1] : in_i[0]);
  end else begin : g_no_back
    assign refill[0] = in_i[0];
    assign refill[1] = in_i[1];
  end

  // Front stage: shift out the picks, then refill behind the rest
  always_comb begin
    for (int unsigned i = 0; i < Front; i++) begin
      front_d[i] = front_q[i];
      for (int unsigned t = 0; t <= Picks; t++) begin
        if (shift_i == PickW'(t) && i + t < Front) begin
          front_d[i] = front_q[i+t];
        end
      end
      if (RestW'(i) >= rest_i) begin
        front_d[i] = refill[(i-32'(rest_i))%MaxPicks];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    front_q <= front_d;
  end

  assign front_o = front_q;

endmodule
