// Port bundle of qae_hash for the unit testbench

// The test class reaches every signal through a virtual interface, which lint
// does not follow
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface tb_qae_hash_if
  import qae_pkg::*;
(
    input logic clk
);
  logic             rst_n;
  logic             flush;
  logic             clear;
  logic             ready;
  logic             start;
  phase_e           phase;
  hash_cfg_t        cfg;
  logic             key_valid;
  logic             key_ready;
  key_beat_t        key;
  logic             res_valid;
  logic             res_ready;
  res_beat_t        res;
  logic             done;
  logic             full;
  row_id_t          full_row;
  logic      [31:0] build_rows;
  logic             build_null;
endinterface
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
