// Probe and build rate monitor of the top-level join tests

// Rows accepted at the hash table input, per phase
localparam bit JoinPerfBuild = 1'b0;
localparam bit JoinPerfProbe = 1'b1;

longint unsigned join_perf_clock;
longint unsigned join_perf_rows         [2];
longint unsigned join_perf_first        [2];
longint unsigned join_perf_last         [2];
bit              join_perf_seen         [2];
bit              join_perf_armed = 1'b0;

// The rate counts every cycle from the first to the last transfer of a
// phase, so stalls inside the phase lower it and idle time around it does not.
always @(posedge clk) begin
  join_perf_clock <= join_perf_clock + 1;
  if (join_perf_armed && rst_n && u_dut.key_valid && u_dut.key_ready &&
      u_dut.hash_phase inside {PhaseBuild, PhaseProbe}) begin
    bit phase;
    phase = (u_dut.hash_phase == PhaseProbe);
    join_perf_rows[phase] <= join_perf_rows[phase] + longint'($countones(u_dut.key.valid));
    if (!join_perf_seen[phase]) join_perf_first[phase] <= join_perf_clock;
    join_perf_seen[phase] <= 1'b1;
    join_perf_last[phase] <= join_perf_clock;
  end
end
