// Spilled group options, counted alike in tb_qae_top and tb_spill

  // A point counts once per source line over every build, so both testbenches
  // include this file and the unit testbench can reach what the engine seldom
  // forms.
  bit [2:0]  cover_spill_mode_now;
  bit [64:0] cover_spill_depth_now;
  bit [63:0] cover_spill_rice_now;

  // Notes the options of one group header and returns its payload words, or
  // -1 at a field of mode 3
  function automatic int cover_spill_header(bit [63:0] head);
    int words = 0;
    for (int f = 0; f < 4; f++) begin
      bit [1:0] mode = head[4+14*f+:2];
      bit [6:0] param = head[4+14*f+2+:7];
      if (mode == 2'd3) return -1;
      cover_spill_mode_now[mode] = 1'b1;
      if (mode == 2'd0 && param <= 64) cover_spill_depth_now[param] = 1'b1;
      if (mode == 2'd2 && param < 64) cover_spill_rice_now[param] = 1'b1;
      words += int'(head[4+14*f+9+:5]);
    end
    return words;
  endfunction

  cp_spill_packed: cover property (@(posedge clk) cover_spill_mode_now[0]);
  cp_spill_constant: cover property (@(posedge clk) cover_spill_mode_now[1]);
  cp_spill_rice: cover property (@(posedge clk) cover_spill_mode_now[2]);

`define QAE_CP_SPILL_DEPTH(n) \
  cp_spill_depth_``n: cover property (@(posedge clk) cover_spill_depth_now[n]);
`define QAE_CP_SPILL_RICE(n) \
  cp_spill_rice_k``n: cover property (@(posedge clk) cover_spill_rice_now[n]);

  `QAE_CP_SPILL_DEPTH(0)
  `QAE_CP_SPILL_DEPTH(1)
  `QAE_CP_SPILL_DEPTH(2)
  `QAE_CP_SPILL_DEPTH(3)
  `QAE_CP_SPILL_DEPTH(4)
  `QAE_CP_SPILL_DEPTH(5)
  `QAE_CP_SPILL_DEPTH(6)
  `QAE_CP_SPILL_DEPTH(7)
  `QAE_CP_SPILL_DEPTH(8)
  `QAE_CP_SPILL_DEPTH(9)
  `QAE_CP_SPILL_DEPTH(10)
  `QAE_CP_SPILL_DEPTH(11)
  `QAE_CP_SPILL_DEPTH(12)
  `QAE_CP_SPILL_DEPTH(13)
  `QAE_CP_SPILL_DEPTH(14)
  `QAE_CP_SPILL_DEPTH(15)
  `QAE_CP_SPILL_DEPTH(16)
  `QAE_CP_SPILL_DEPTH(17)
  `QAE_CP_SPILL_DEPTH(18)
  `QAE_CP_SPILL_DEPTH(19)
  `QAE_CP_SPILL_DEPTH(20)
  `QAE_CP_SPILL_DEPTH(21)
  `QAE_CP_SPILL_DEPTH(22)
  `QAE_CP_SPILL_DEPTH(23)
  `QAE_CP_SPILL_DEPTH(24)
  `QAE_CP_SPILL_DEPTH(25)
  `QAE_CP_SPILL_DEPTH(26)
  `QAE_CP_SPILL_DEPTH(27)
  `QAE_CP_SPILL_DEPTH(28)
  `QAE_CP_SPILL_DEPTH(29)
  `QAE_CP_SPILL_DEPTH(30)
  `QAE_CP_SPILL_DEPTH(31)
  `QAE_CP_SPILL_DEPTH(32)
  `QAE_CP_SPILL_DEPTH(33)
  `QAE_CP_SPILL_DEPTH(34)
  `QAE_CP_SPILL_DEPTH(35)
  `QAE_CP_SPILL_DEPTH(36)
  `QAE_CP_SPILL_DEPTH(37)
  `QAE_CP_SPILL_DEPTH(38)
  `QAE_CP_SPILL_DEPTH(39)
  `QAE_CP_SPILL_DEPTH(40)
  `QAE_CP_SPILL_DEPTH(41)
  `QAE_CP_SPILL_DEPTH(42)
  `QAE_CP_SPILL_DEPTH(43)
  `QAE_CP_SPILL_DEPTH(44)
  `QAE_CP_SPILL_DEPTH(45)
  `QAE_CP_SPILL_DEPTH(46)
  `QAE_CP_SPILL_DEPTH(47)
  `QAE_CP_SPILL_DEPTH(48)
  `QAE_CP_SPILL_DEPTH(49)
  `QAE_CP_SPILL_DEPTH(50)
  `QAE_CP_SPILL_DEPTH(51)
  `QAE_CP_SPILL_DEPTH(52)
  `QAE_CP_SPILL_DEPTH(53)
  `QAE_CP_SPILL_DEPTH(54)
  `QAE_CP_SPILL_DEPTH(55)
  `QAE_CP_SPILL_DEPTH(56)
  `QAE_CP_SPILL_DEPTH(57)
  `QAE_CP_SPILL_DEPTH(58)
  `QAE_CP_SPILL_DEPTH(59)
  `QAE_CP_SPILL_DEPTH(60)
  `QAE_CP_SPILL_DEPTH(61)
  `QAE_CP_SPILL_DEPTH(62)
  `QAE_CP_SPILL_DEPTH(63)
  `QAE_CP_SPILL_DEPTH(64)

  `QAE_CP_SPILL_RICE(0)
  `QAE_CP_SPILL_RICE(1)
  `QAE_CP_SPILL_RICE(2)
  `QAE_CP_SPILL_RICE(3)
  `QAE_CP_SPILL_RICE(4)
  `QAE_CP_SPILL_RICE(5)
  `QAE_CP_SPILL_RICE(6)
  `QAE_CP_SPILL_RICE(7)
  `QAE_CP_SPILL_RICE(8)
  `QAE_CP_SPILL_RICE(9)
  `QAE_CP_SPILL_RICE(10)
  `QAE_CP_SPILL_RICE(11)
  `QAE_CP_SPILL_RICE(12)
  `QAE_CP_SPILL_RICE(13)
  `QAE_CP_SPILL_RICE(14)
  `QAE_CP_SPILL_RICE(15)
  `QAE_CP_SPILL_RICE(16)
  `QAE_CP_SPILL_RICE(17)
  `QAE_CP_SPILL_RICE(18)
  `QAE_CP_SPILL_RICE(19)
  `QAE_CP_SPILL_RICE(20)
  `QAE_CP_SPILL_RICE(21)
  `QAE_CP_SPILL_RICE(22)
  `QAE_CP_SPILL_RICE(23)
  `QAE_CP_SPILL_RICE(24)
  `QAE_CP_SPILL_RICE(25)
  `QAE_CP_SPILL_RICE(26)
  `QAE_CP_SPILL_RICE(27)
  `QAE_CP_SPILL_RICE(28)
  `QAE_CP_SPILL_RICE(29)
  `QAE_CP_SPILL_RICE(30)
  `QAE_CP_SPILL_RICE(31)
  `QAE_CP_SPILL_RICE(32)
  `QAE_CP_SPILL_RICE(33)
  `QAE_CP_SPILL_RICE(34)
  `QAE_CP_SPILL_RICE(35)
  `QAE_CP_SPILL_RICE(36)
  `QAE_CP_SPILL_RICE(37)
  `QAE_CP_SPILL_RICE(38)
  `QAE_CP_SPILL_RICE(39)
  `QAE_CP_SPILL_RICE(40)
  `QAE_CP_SPILL_RICE(41)
  `QAE_CP_SPILL_RICE(42)
  `QAE_CP_SPILL_RICE(43)
  `QAE_CP_SPILL_RICE(44)
  `QAE_CP_SPILL_RICE(45)
  `QAE_CP_SPILL_RICE(46)
  `QAE_CP_SPILL_RICE(47)
  `QAE_CP_SPILL_RICE(48)
  `QAE_CP_SPILL_RICE(49)
  `QAE_CP_SPILL_RICE(50)
  `QAE_CP_SPILL_RICE(51)
  `QAE_CP_SPILL_RICE(52)
  `QAE_CP_SPILL_RICE(53)
  `QAE_CP_SPILL_RICE(54)
  `QAE_CP_SPILL_RICE(55)
  `QAE_CP_SPILL_RICE(56)
  `QAE_CP_SPILL_RICE(57)
  `QAE_CP_SPILL_RICE(58)
  `QAE_CP_SPILL_RICE(59)
  `QAE_CP_SPILL_RICE(60)
  `QAE_CP_SPILL_RICE(61)
  `QAE_CP_SPILL_RICE(62)
  `QAE_CP_SPILL_RICE(63)

`undef QAE_CP_SPILL_DEPTH
`undef QAE_CP_SPILL_RICE
