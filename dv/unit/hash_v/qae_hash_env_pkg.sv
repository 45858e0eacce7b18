// Stimulus, checks and tests of the qae_hash unit testbench
package qae_hash_env_pkg;
  import qae_pkg::*;
  import qae_hash_model_pkg::*;

  localparam int unsigned BucketMask = DirBuckets - 1;
  localparam int unsigned ShownErrors = 20;
  localparam int unsigned ShownIssues = 8;

  typedef key_beat_t beat_q_t[$];

  // The class is the whole package
  /* verilator lint_off DECLFILENAME */
  class hash_env_c;
    virtual tb_qae_hash_if            vif;

    // Test state
    string                            test_name;
    longint unsigned                  max_cycles;
    int unsigned                      seed;
    int unsigned                      key_gap_pct;
    int unsigned                      res_stall_pct;
    int unsigned                      partial_pct;
    int unsigned                      res_burst_max;
    longint unsigned                  cycle;
    int unsigned                      errors;
    // Read by the testbench top through the class handle
    /* verilator lint_off UNUSEDSIGNAL */
    string                            first_error;
    /* verilator lint_on UNUSEDSIGNAL */
    hash_model_c                      model;

    // Monitor results of the running phase
    bit                               phase_active;
    bit                               eos_taken;
    bit                               done_seen;
    bit                               key_fire;
    int                               keys_pending;
    longint                           first_fire_cycle;
    longint                           last_fire_cycle;
    longint                           done_cycle;
    res_q_t                           got;
    int                               beat_lanes         [$];
    bit                               res_hold;
    res_beat_t                        res_held;

    // Driver control
    bit                               drive_abort;
    bit                               driving;

    // Stimulus
    logic                  [KeyW-1:0] pool               [$];
    int                               pool_index[string];
    row_id_t                          next_build_row;
    row_id_t                          next_probe_row;

    function void fail(string text);
      errors++;
      if (errors == 1) first_error = text;
      if (errors <= ShownErrors) $display("ERROR cycle %0d: %s", cycle, text);
    endfunction

    function new(virtual tb_qae_hash_if bus);
      vif = bus;
      model = new();
      errors = 0;
      cycle = 0;
      drive_abort = 1'b0;
      driving = 1'b0;
      res_hold = 1'b0;
      phase_active = 1'b0;
      if (!$value$plusargs("test=%s", test_name)) test_name = "";
      if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
      if (!$value$plusargs("seed=%d", seed)) seed = text_crc(test_name);
      if (!$value$plusargs("key_gap=%d", key_gap_pct)) key_gap_pct = 0;
      if (!$value$plusargs("res_stall=%d", res_stall_pct)) res_stall_pct = 0;
      if (!$value$plusargs("partial=%d", partial_pct)) partial_pct = 0;
      if (!$value$plusargs("res_burst=%d", res_burst_max)) res_burst_max = 0;
    endfunction

    // Runs the test named by +test, leaving the error count in errors
    task run();
      void'($urandom(seed));
      vif.res_ready = 1'b1;
      $display("INFO test %s seed %0d, %0d table entries", test_name, seed, TableEntries);
      fork
        monitor();
        drive_res_ready();
      join_none

      // The model hash against the standard check value
      if (text_crc("123456789") != 32'hE306_9283) fail("CRC-32C check value mismatch");

      do_reset();
      case (test_name)
        "inner_unique": t_join("inner", 1024, 1, 0, 4000, 75, 0, 8, 2);
        "inner_dups": t_join("inner", 260, 40, 0, 3000, 70, 0, 8, 2);
        "inner_wide": t_join("inner", 300, 12, 0, 2000, 70, 0, 16, 2);
        "left_outer": t_join("left", 260, 20, 5, 3000, 60, 10, 8, 2);
        "right_outer": t_join("right", 260, 20, 5, 2000, 60, 10, 8, 2);
        "full_outer": t_join("full", 260, 20, 5, 2000, 60, 10, 16, 2);
        "semi": t_join("semi", 260, 40, 5, 3000, 60, 10, 8, 2);
        "anti": t_join("anti", 260, 20, 5, 3000, 60, 10, 8, 2);
        "not_in": t_not_in();
        "empty": t_empty();
        "scan_all": t_scan_all();
        "one_key": begin
          t_one_key(TableEntries, TableEntries, 2, "");
          t_one_key(TableEntries + 1, TableEntries, 1, "");
        end
        "twice_fit": begin
          t_twice(100, 0);
          t_twice(TableEntries / 2, 0);
        end
        "twice_short": begin
          t_twice(100, 1);
          t_twice(TableEntries / 2, 1);
        end
        "boundary_pair": t_boundary_pair();
        "boundary_room": t_boundary_room();
        "null_after_boundary": t_null_after_boundary();
        "cap_random": t_cap_random(8);
        "bank_storm": t_bank_storm(2);
        "same_hash": t_same_hash();
        "same_hash_flush": t_same_hash_flush();
        "flush_build": t_flush(PhaseBuild, 1'b0);
        "flush_probe": t_flush(PhaseProbe, 1'b0);
        "flush_scan": t_flush(PhaseScan, 1'b0);
        "reset_build": t_flush(PhaseBuild, 1'b1);
        "reset_probe": t_flush(PhaseProbe, 1'b1);
        "fill_unique": t_fill_unique();
        "clear_jobs": t_clear_jobs();
        "rate": t_rate("_reduced", 8 * TableEntries / 2, 1'b1);
        "full_one_key": t_one_key(TableEntries, TableEntries, 1, "hash_unit_insert_rate_one_key");
        "full_rate": t_rate("", 2 * TableEntries, 1'b0);
        default: fail($sformatf("unknown test '%s'", test_name));
      endcase
      repeat (10) @(negedge vif.clk);
      $display("INFO %0d cycles", cycle);
    endtask

    // ---------------------------------------------------------------------------
    // Monitor and watchdog
    // ---------------------------------------------------------------------------

    task monitor();
      forever begin
        @(posedge vif.clk);
        cycle++;
        if (cycle > max_cycles) begin
          $display("TEST FAILED: watchdog, no finish within %0d cycles", max_cycles);
          $fatal(1, "watchdog");
        end

        key_fire = vif.rst_n && vif.key_valid && vif.key_ready;
        if (key_fire) begin
          if (first_fire_cycle < 0) first_fire_cycle = longint'(cycle);
          last_fire_cycle = longint'(cycle);
        end

        if (!vif.rst_n) begin
          if (vif.res_valid) fail("res_valid_o high in reset");
          res_hold = 1'b0;
        end else if (vif.flush) begin
          if (!vif.key_ready) fail("key_ready_o low during flush");
          if (vif.res_valid) fail("res_valid_o high during flush");
          res_hold = 1'b0;
        end else begin
          if (res_hold && !(vif.res_valid && vif.res == res_held)) begin
            fail("res beat dropped or changed while stalled");
          end

          if (vif.res_valid) begin
            if (!(vif.res.valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111})) begin
              fail($sformatf("res lanes not packed from lane 0 (%b)", vif.res.valid));
            end
            if (vif.res.valid == '0 && !vif.res.eos)
              fail("res beat without a valid lane and without eos");
            if (!phase_active || eos_taken)
              fail("res_valid_o outside a phase or after its eos beat");
            if (vif.res_ready && phase_active && !eos_taken) begin
              int lanes;
              lanes = 0;
              for (int lane = 0; lane < Lanes; lane++) begin
                if (vif.res.valid[lane]) begin
                  got.push_back(vif.res.res[lane]);
                  lanes++;
                end
              end
              beat_lanes.push_back(lanes);
              if (vif.res.eos) eos_taken = 1'b1;
            end
          end
          res_hold = vif.res_valid && !vif.res_ready;
          res_held = vif.res;

          if (vif.done) begin
            if (!phase_active) fail("done_o outside a phase");
            else if (!eos_taken) fail("done_o before the eos res beat was taken");
            phase_active = 1'b0;
            done_seen = 1'b1;
            done_cycle = longint'(cycle);
          end
        end
      end
    endtask

    // Long stall bursts fill the reorder buffer, random stalls break up beats
    task drive_res_ready();
      int hold;
      hold = 0;
      forever begin
        @(negedge vif.clk);
        if (res_burst_max > 0) begin
          if (hold == 0) begin
            vif.res_ready = !vif.res_ready;
            hold = $urandom_range(res_burst_max, 1);
          end
          hold--;
        end else begin
          vif.res_ready = (res_stall_pct == 0) || ($urandom_range(99) >= res_stall_pct);
        end
      end
    endtask

    // ---------------------------------------------------------------------------
    // Stimulus helpers
    // ---------------------------------------------------------------------------

    function int pool_key(logic [KeyW-1:0] value);
      string text;
      text = $sformatf("%032h", value);
      if (!pool_index.exists(text)) begin
        pool_index[text] = pool.size();
        pool.push_back(value);
      end
      return pool_index[text];
    endfunction

    function logic [KeyW-1:0] random_key(int width_bytes);
      logic [KeyW-1:0] value;
      value = '0;
      for (int byte_index = 0; byte_index < width_bytes; byte_index++) begin
        value[KeyW-1-8*byte_index-:8] = 8'($urandom);
      end
      return value;
    endfunction

    // Fresh key, optionally with hash bits under mask equal to those of bucket
    function int new_key(int width_bytes, logic [31:0] mask = '0, logic [31:0] bucket = '0);
      logic [KeyW-1:0] value;
      bit              taken;
      bit              elsewhere;
      do begin
        value = random_key(width_bytes);
        taken = pool_index.exists($sformatf("%032h", value));
        elsewhere = (key_crc(value, HashSeed) & mask) != (bucket & mask);
      end while (taken || elsewhere);
      return pool_key(value);
    endfunction

    function int random_mult(int max_mult);
      int pick;
      int mult;
      if (max_mult <= 1) return 1;
      pick = $urandom_range(99);
      if (pick < 55) mult = 1;
      else if (pick < 80) mult = $urandom_range(4, 2);
      else if (pick < 95) mult = $urandom_range(12, 5);
      else mult = $urandom_range(40, 13);
      return (mult > max_mult) ? max_mult : mult;
    endfunction

    function void shuffle_ids(ref int ids[$]);
      for (int index = ids.size() - 1; index > 0; index--) begin
        int other;
        int value;
        other = $urandom_range(index, 0);
        value = ids[index];
        ids[index] = ids[other];
        ids[other] = value;
      end
    endfunction

    // Key id -1 is a null key
    function void push_row(ref stim_q_t rows, input int key_id, input bit build_side);
      stim_row_t row;
      row.is_null = key_id < 0;
      row.key_id  = key_id;
      row.payload = {$urandom, $urandom};
      if (build_side) begin
        row.row = next_build_row;
        next_build_row++;
      end else begin
        row.row = next_probe_row;
        next_probe_row++;
      end
      rows.push_back(row);
    endfunction

    function void push_ids(ref stim_q_t rows, input int ids[$], input bit build_side);
      foreach (ids[index]) push_row(rows, ids[index], build_side);
    endfunction

    // Row IDs start at zero or at a random base, and stay below the null ID
    function void new_row_bases();
      next_build_row = ($urandom_range(1) == 1) ? '0 : row_id_t'($urandom_range(32'hEFFF_0000, 0));
      next_probe_row = ($urandom_range(1) == 1) ? '0 : row_id_t'($urandom_range(32'hEFFF_0000, 0));
    endfunction

    function void gen_build(ref stim_q_t rows, ref int keys[$], input int key_count,
                            input int max_mult, input int null_pct, input int width_bytes);
      int ids[$];
      for (int count = 0; count < key_count; count++) begin
        int key_id;
        int mult;
        key_id = new_key(width_bytes);
        mult   = random_mult(max_mult);
        keys.push_back(key_id);
        repeat (mult) ids.push_back(key_id);
      end
      if (null_pct > 0) begin
        int nulls;
        nulls = ids.size() * null_pct / 100 + 1;
        repeat (nulls) ids.push_back(-1);
      end
      shuffle_ids(ids);
      push_ids(rows, ids, 1'b1);
    endfunction

    function void gen_probe(ref stim_q_t rows, input int keys[$], input int count,
                            input int hit_pct, input int null_pct, input int width_bytes);
      int misses[$];
      for (int index = 0; index < count; index++) begin
        int pick;
        pick = $urandom_range(99);
        if (pick < null_pct) begin
          push_row(rows, -1, 1'b0);
        end else if (pick < null_pct + hit_pct && keys.size() > 0) begin
          push_row(rows, keys[$urandom_range(keys.size()-1)], 1'b0);
        end else begin
          if (misses.size() == 0 || $urandom_range(1) == 1) misses.push_back(new_key(width_bytes));
          push_row(rows, misses[$urandom_range(misses.size()-1)], 1'b0);
        end
      end
    endfunction

    function int count_non_null(stim_q_t rows);
      int total;
      total = 0;
      foreach (rows[index]) if (!rows[index].is_null) total++;
      return total;
    endfunction

    function key_rec_t junk_rec();
      key_rec_t rec;
      rec.key = {$urandom, $urandom, $urandom, $urandom};
      rec.key_null = 1'($urandom);
      rec.hash = $urandom;
      rec.row_id = $urandom;
      rec.payload = {$urandom, $urandom};
      return rec;
    endfunction

    function key_rec_t stim_rec(stim_row_t row);
      key_rec_t rec;
      rec.key = row.is_null ? '0 : pool[row.key_id];
      rec.key_null = row.is_null;
      rec.hash = key_crc(rec.key, HashSeed);
      rec.row_id = row.row;
      rec.payload = row.payload;
      return rec;
    endfunction

    // Rows into beats. Unused lanes carry junk, and the eos either rides on the
    // last rows or comes as a beat of its own.
    function beat_q_t make_beats(stim_q_t rows);
      beat_q_t beats;
      key_beat_t beat;
      int index;
      index = 0;
      while (index < rows.size()) begin
        int lanes;
        lanes = Lanes;
        if (partial_pct > 0 && $urandom_range(99) < partial_pct) lanes = $urandom_range(Lanes, 1);
        for (int lane = 0; lane < Lanes; lane++) beat.rec[lane] = junk_rec();
        beat.valid = '0;
        beat.eos   = 1'b0;
        for (int lane = 0; lane < lanes && index < rows.size(); lane++) begin
          beat.rec[lane]   = stim_rec(rows[index]);
          beat.valid[lane] = 1'b1;
          index++;
        end
        beats.push_back(beat);
      end
      if (beats.size() == 0 || (partial_pct > 0 && $urandom_range(1) == 1)) begin
        for (int lane = 0; lane < Lanes; lane++) beat.rec[lane] = junk_rec();
        beat.valid = '0;
        beat.eos   = 1'b1;
        beats.push_back(beat);
      end else begin
        beats[beats.size()-1].eos = 1'b1;
      end
      return beats;
    endfunction

    // Keys with one CRC: the CRC is affine, so adding any kernel vector of its
    // linear part to a key keeps the hash. We find kernel vectors by elimination.
    function void collision_deltas(ref logic [KeyW-1:0] deltas[$], input int count);
      logic [    31:0] basis_value[32];
      logic [KeyW-1:0] basis_mask [32];
      bit              basis_used [32];
      logic [    31:0] zero_crc;
      zero_crc = key_crc('0, HashSeed);
      for (int index = 0; index < 32; index++) basis_used[index] = 1'b0;
      for (int index = 0; index < KeyW && deltas.size() < count; index++) begin
        logic [KeyW-1:0] mask;
        logic [    31:0] value;
        bit              placed;
        mask = '0;
        mask[index] = 1'b1;
        value = key_crc(mask, HashSeed) ^ zero_crc;
        placed = 1'b0;
        for (int bit_index = 31; bit_index >= 0 && !placed; bit_index--) begin
          if (value[bit_index]) begin
            if (basis_used[bit_index]) begin
              value ^= basis_value[bit_index];
              mask ^= basis_mask[bit_index];
            end else begin
              basis_used[bit_index] = 1'b1;
              basis_value[bit_index] = value;
              basis_mask[bit_index] = mask;
              placed = 1'b1;
            end
          end
        end
        if (!placed && value == '0) deltas.push_back(mask);
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Sequencing like qae_cmd
    // ---------------------------------------------------------------------------

    function hash_cfg_t join_cfg(string mode, int unsigned capacity);
      hash_cfg_t job_cfg;
      if (capacity > TableEntries) fail($sformatf("capacity %0d above the table size", capacity));
      job_cfg = '0;
      job_cfg.capacity = (EntryIdxW + 1)'(capacity);
      case (mode)
        "inner":  job_cfg.emit_match = 1'b1;
        "left": begin
          job_cfg.emit_match = 1'b1;
          job_cfg.emit_unmatched_probe = 1'b1;
          job_cfg.keep_null_probe = 1'b1;
        end
        "right": begin
          job_cfg.emit_match = 1'b1;
          job_cfg.set_match_bits = 1'b1;
          job_cfg.emit_null_build = 1'b1;
          job_cfg.scan_unmatched_only = 1'b1;
        end
        "full": begin
          job_cfg.emit_match = 1'b1;
          job_cfg.emit_unmatched_probe = 1'b1;
          job_cfg.keep_null_probe = 1'b1;
          job_cfg.set_match_bits = 1'b1;
          job_cfg.emit_null_build = 1'b1;
          job_cfg.scan_unmatched_only = 1'b1;
        end
        "semi":   job_cfg.first_match_only = 1'b1;
        "anti": begin
          job_cfg.emit_unmatched_probe = 1'b1;
          job_cfg.keep_null_probe = 1'b1;
        end
        "not_in": job_cfg.emit_unmatched_probe = 1'b1;
        "not_in_empty": begin
          job_cfg.emit_unmatched_probe = 1'b1;
          job_cfg.keep_null_probe = 1'b1;
        end
        default:  fail($sformatf("unknown join mode %s", mode));
      endcase
      return job_cfg;
    endfunction

    // Reset starts from a high level so that the falling edge reaches the
    // asynchronous resets whatever the random initial level was
    task do_reset();
      vif.rst_n = 1'b1;
      #1;
      vif.rst_n = 1'b0;
      vif.flush = 1'b0;
      vif.clear = 1'b0;
      vif.start = 1'b0;
      vif.phase = PhaseIdle;
      vif.cfg = '0;
      vif.key_valid = 1'b0;
      vif.key = '0;
      phase_active = 1'b0;
      repeat (4) @(negedge vif.clk);
      vif.rst_n = 1'b1;
    endtask

    // With now set, clear_i rises at once, so it lands in the first cycle
    // after a flush or a reset ends
    task do_clear(bit now = 1'b0);
      if (!now) @(negedge vif.clk);
      vif.clear = 1'b1;
      @(negedge vif.clk);
      vif.clear = 1'b0;
      while (!vif.ready) @(negedge vif.clk);
      model.clear();
      if (vif.full) fail("full_o still set after clear_i");
      if (vif.build_rows != 0) fail($sformatf("build_rows_o is %0d after clear_i", vif.build_rows));
      if (vif.build_null) fail("build_null_o still set after clear_i");
    endtask

    task drive_keys(beat_q_t beats);
      int index;
      index   = 0;
      driving = 1'b1;
      while (index < beats.size() && !drive_abort) begin
        if (!vif.key_valid && (key_gap_pct == 0 || $urandom_range(99) >= key_gap_pct)) begin
          vif.key = beats[index];
          vif.key_valid = 1'b1;
        end
        @(negedge vif.clk);
        if (vif.key_valid && key_fire) begin
          index++;
          keys_pending--;
          vif.key_valid = 1'b0;
        end
      end
      vif.key_valid = 1'b0;
      driving = 1'b0;
    endtask

    task start_phase(phase_e kind, hash_cfg_t phase_cfg, beat_q_t beats);
      @(negedge vif.clk);
      got.delete();
      beat_lanes.delete();
      eos_taken = 1'b0;
      done_seen = 1'b0;
      phase_active = 1'b1;
      keys_pending = beats.size();
      first_fire_cycle = -1;
      last_fire_cycle = -1;
      done_cycle = -1;
      vif.phase = kind;
      vif.cfg = phase_cfg;
      vif.start = 1'b1;
      @(negedge vif.clk);
      vif.start = 1'b0;
      if (beats.size() > 0) begin
        drive_abort = 1'b0;
        fork
          drive_keys(beats);
        join_none
        #0;
      end
    endtask

    task finish_phase(string label);
      while (!done_seen) @(negedge vif.clk);
      if (keys_pending != 0) begin
        fail($sformatf("%s: done_o with %0d key beats not taken", label, keys_pending));
        drive_abort = 1'b1;
        while (driving) @(negedge vif.clk);
        drive_abort = 1'b0;
      end
    endtask

    task check_results(string label, hash_cfg_t phase_cfg);
      text_q_t issues;
      issues = model.compare(got, phase_cfg);
      if (issues.size() > 0) begin
        fail($sformatf(
             "%s: %0d differences in %0d records (expected %0d), first %s",
             label,
             issues.size(),
             got.size(),
             model.expected_count(),
             issues[0]
             ));
        foreach (issues[index]) begin
          if (index < ShownIssues) $display("  %s: %s", label, issues[index]);
        end
      end
    endtask

    // Results of probe i all come before those of probe i+1
    task check_probe_order(string label);
      row_id_t last_row;
      bit      seen;
      seen = 1'b0;
      last_row = '0;
      foreach (got[index]) begin
        if (got[index].probe_row != NullRowId) begin
          if (seen && got[index].probe_row < last_row) begin
            fail($sformatf(
                 "%s: probe %08h returned after probe %08h (record %0d)",
                 label,
                 got[index].probe_row,
                 last_row,
                 index
                 ));
            break;
          end
          last_row = got[index].probe_row;
          seen = 1'b1;
        end
      end
    endtask

    task check_table_status(string label);
      if (vif.full !== model.full) begin
        fail($sformatf("%s: full_o is %b, expected %b", label, vif.full, model.full));
      end else if (model.full && vif.full_row !== model.full_row) begin
        fail($sformatf("%s: full_row_o is %08h, expected %08h", label, vif.full_row, model.full_row
             ));
      end
      if (vif.build_rows !== model.inserted) begin
        fail($sformatf(
             "%s: build_rows_o is %0d, expected %0d", label, vif.build_rows, model.inserted));
      end
      // A null row after the boundary may or may not count as seen
      if (model.null_before && vif.build_null !== 1'b1) begin
        fail($sformatf("%s: build_null_o clear after a null-key build row", label));
      end
      if (!model.null_before && !model.null_after && vif.build_null !== 1'b0) begin
        fail($sformatf("%s: build_null_o set without a null-key build row", label));
      end
    endtask

    task do_build(hash_cfg_t phase_cfg, stim_q_t rows);
      beat_q_t beats;
      beats = make_beats(rows);
      model.build(rows, phase_cfg);
      start_phase(PhaseBuild, phase_cfg, beats);
      finish_phase("build");
      check_results("build", phase_cfg);
      check_table_status("build");
    endtask

    task do_probe(hash_cfg_t phase_cfg, stim_q_t rows);
      beat_q_t beats;
      beats = make_beats(rows);
      model.probe(rows, phase_cfg);
      start_phase(PhaseProbe, phase_cfg, beats);
      finish_phase("probe");
      check_results("probe", phase_cfg);
      check_probe_order("probe");
      check_table_status("after probe");
    endtask

    task do_scan(hash_cfg_t phase_cfg);
      beat_q_t beats;
      model.scan(phase_cfg);
      start_phase(PhaseScan, phase_cfg, beats);
      finish_phase("scan");
      check_results("scan", phase_cfg);
    endtask

    function bit has_scan(string mode);
      return mode == "right" || mode == "full";
    endfunction

    function real rate(int count, longint first, longint last);
      if (first < 0 || last <= first) return 0.0;
      return real'(count) / real'(last - first);
    endfunction

    task flush_for(int length);
      vif.flush = 1'b1;
      phase_active = 1'b0;
      repeat (length) @(negedge vif.clk);
      drive_abort = 1'b1;
      repeat (2) @(negedge vif.clk);
      while (driving) @(negedge vif.clk);
      vif.flush   = 1'b0;
      drive_abort = 1'b0;
    endtask

    // ---------------------------------------------------------------------------
    // Tests
    // ---------------------------------------------------------------------------

    task t_join(string mode, int key_count, int max_mult, int build_null_pct, int probe_count,
                int hit_pct, int probe_null_pct, int width_bytes, int jobs);
      for (int job = 0; job < jobs; job++) begin
        stim_q_t   build_side;
        stim_q_t   probe_side;
        int        keys       [$];
        hash_cfg_t job_cfg;
        job_cfg = join_cfg(mode, TableEntries);
        new_row_bases();
        gen_build(build_side, keys, key_count, max_mult, build_null_pct, width_bytes);
        gen_probe(probe_side, keys, probe_count, hit_pct, probe_null_pct, width_bytes);
        // A non-null all-zero key must not meet the null rows
        if (job == 0 && build_null_pct > 0) begin
          int zero_key;
          zero_key = pool_key('0);
          push_row(build_side, zero_key, 1'b1);
          push_row(probe_side, zero_key, 1'b0);
          keys.push_back(zero_key);
        end
        do_clear();
        do_build(job_cfg, build_side);
        do_probe(job_cfg, probe_side);
        $display("INFO %s job %0d: %0d build rows, %0d probe rows, %0d probe results", mode, job,
                 build_side.size(), probe_side.size(), got.size());
        if (has_scan(mode)) do_scan(job_cfg);
      end
    endtask

    // Probe the hot key between misses and look at how densely its rows come out
    task t_one_key(int rows_count, int capacity, int hot_probes, string rate_name);
      stim_q_t   build_side;
      stim_q_t   probe_side;
      hash_cfg_t job_cfg;
      int        hot;
      int        data_beats;
      int        results;
      real       insert_rate;
      job_cfg = join_cfg("inner", capacity);
      new_row_bases();
      hot = new_key(8);
      repeat (rows_count) push_row(build_side, hot, 1'b1);
      push_row(probe_side, new_key(8), 1'b0);
      for (int index = 0; index < hot_probes; index++) begin
        push_row(probe_side, hot, 1'b0);
        push_row(probe_side, new_key(8), 1'b0);
      end
      do_clear();
      do_build(job_cfg, build_side);
      insert_rate = rate(rows_count, first_fire_cycle, done_cycle);
      do_probe(job_cfg, probe_side);
      results = got.size();
      data_beats = 0;
      foreach (beat_lanes[index]) if (beat_lanes[index] > 0) data_beats++;
      $display("INFO one key: %0d rows, capacity %0d, %0d results in %0d beats, probe %0d cycles",
               rows_count, capacity, results, data_beats, done_cycle - first_fire_cycle);
      if (data_beats > results / Lanes + 4 * hot_probes) begin
        fail($sformatf(
             "long chain came back in %0d beats for %0d results, not four wide", data_beats, results
             ));
      end
      if (rate_name != "") begin
        $display("PERF %s %0.3f target >= 1.8", rate_name, insert_rate);
      end
    endtask

    // Every key twice, with the capacity at exactly the rows or one below
    task t_twice(int key_count, int short_by);
      stim_q_t   build_side;
      stim_q_t   probe_side;
      hash_cfg_t job_cfg;
      int        ids        [$];
      int        keys       [$];
      new_row_bases();
      for (int index = 0; index < key_count; index++) begin
        int key_id;
        key_id = new_key(8);
        keys.push_back(key_id);
        ids.push_back(key_id);
        ids.push_back(key_id);
      end
      shuffle_ids(ids);
      push_ids(build_side, ids, 1'b1);
      foreach (keys[index]) if ($urandom_range(1) == 1) push_row(probe_side, keys[index], 1'b0);
      job_cfg = join_cfg("full", 2 * key_count - short_by);
      do_clear();
      do_build(job_cfg, build_side);
      if (short_by == 0 && model.full) fail("model: exact fit reported full");
      if (short_by > 0 && model.full_row != build_side[build_side.size()-1].row) begin
        fail("model: the last row does not mark the boundary");
      end
      do_probe(job_cfg, probe_side);
      do_scan(job_cfg);
    endtask

    // Named rows around a boundary. Prefix keys shift the boundary across lanes.
    task t_named_boundary(int names[$], int capacity, int probes[$], int prefix, int fail_index);
      stim_q_t   build_side;
      stim_q_t   probe_side;
      hash_cfg_t job_cfg;
      int        ids        [$];
      new_row_bases();
      repeat (prefix) ids.push_back(new_key(8));
      foreach (names[index]) ids.push_back(names[index]);
      push_ids(build_side, ids, 1'b1);
      push_ids(probe_side, probes, 1'b0);
      job_cfg = join_cfg("full", capacity + prefix);
      do_clear();
      do_build(job_cfg, build_side);
      if (!model.full || model.full_row != build_side[fail_index+prefix].row) begin
        fail($sformatf("model: row %0d does not mark the boundary", fail_index + prefix));
      end
      do_probe(job_cfg, probe_side);
      do_scan(job_cfg);
    endtask

    // Capacity 5: A A B C D fill the table, E fails and the younger A after it
    // must not be inserted although A has a key entry already
    task t_boundary_pair();
      for (int job = 0; job < 8; job++) begin
        int a;
        int b;
        int c;
        int d;
        int e;
        int f;
        int names [$];
        int probes[$];
        a = new_key(8);
        b = new_key(8);
        c = new_key(8);
        d = new_key(8);
        e = new_key(8);
        f = new_key(8);
        partial_pct = (job < 4) ? 0 : 50;
        names = '{-1, a, a, b, c, -1, d, e, -1, a, a, f, -1, e};
        probes = '{a, e, -1, b, f, c, d, a};
        t_named_boundary(names, 5, probes, job % 4, 7);
      end
    endtask

    // Capacity 7 with A A A B C E A A F. Three rows of A take four entries
    // (key, a stripe of one and a stripe of two), so E takes the last entry,
    // the next A fills the room left in its stripe, and the A after it needs
    // a new stripe and marks the boundary.
    task t_boundary_room();
      for (int job = 0; job < 8; job++) begin
        int a;
        int b;
        int c;
        int e;
        int f;
        int names [$];
        int probes[$];
        a = new_key(8);
        b = new_key(8);
        c = new_key(8);
        e = new_key(8);
        f = new_key(8);
        partial_pct = (job < 4) ? 0 : 50;
        names = '{a, a, a, b, c, e, a, a, f};
        probes = '{a, e, f, b, c};
        t_named_boundary(names, 7, probes, job % 4, 7);
      end
    endtask

    // Null-key build rows right after the failing row, in the same beat
    task t_null_after_boundary();
      for (int job = 0; job < 6; job++) begin
        stim_q_t   build_side;
        stim_q_t   probe_side;
        hash_cfg_t job_cfg;
        int        keys       [$];
        int        ids        [$];
        int        fail_key;
        partial_pct = (job < 2) ? 0 : 60;
        new_row_bases();
        // 59 keys, a null, one more key: rows 0 to 60. The failing row is 61,
        // lane 1 of its beat, and nulls follow in lanes 2 and 3 and beyond.
        for (int index = 0; index < 59; index++) keys.push_back(new_key(8));
        ids = keys;
        ids.push_back(-1);
        keys.push_back(new_key(8));
        ids.push_back(keys[keys.size()-1]);
        fail_key = new_key(8);
        ids.push_back(fail_key);
        ids.push_back(-1);
        ids.push_back(-1);
        ids.push_back(-1);
        ids.push_back(keys[0]);
        ids.push_back(-1);
        ids.push_back(new_key(8));
        push_ids(build_side, ids, 1'b1);
        gen_probe(probe_side, keys, 100, 80, 5, 8);
        push_row(probe_side, fail_key, 1'b0);
        job_cfg = join_cfg((job % 2 == 0) ? "right" : "full", 60);
        do_clear();
        do_build(job_cfg, build_side);
        if (!model.full || model.full_row != build_side[61].row) begin
          fail("model: the failing row is not row 61");
        end
        do_probe(job_cfg, probe_side);
        do_scan(job_cfg);
      end
    endtask

    // Random duplicates with the capacity anywhere from half the rows to an
    // exact fit, and one job whose very last row overflows
    task t_cap_random(int jobs);
      for (int job = 0; job < jobs; job++) begin
        stim_q_t   build_side;
        stim_q_t   probe_side;
        hash_cfg_t job_cfg;
        int        keys       [$];
        int        rows_count;
        int        capacity;
        new_row_bases();
        gen_build(build_side, keys, $urandom_range(300, 40), 12, 5, 8);
        push_row(build_side, keys[$urandom_range(keys.size()-1)], 1'b1);
        rows_count = count_non_null(build_side);
        case (job)
          0: capacity = rows_count - 1;
          1: capacity = rows_count;
          default: capacity = $urandom_range(rows_count, rows_count / 2);
        endcase
        gen_probe(probe_side, keys, 600, 80, 5, 8);
        job_cfg = join_cfg("full", capacity);
        do_clear();
        do_build(job_cfg, build_side);
        do_probe(job_cfg, probe_side);
        do_scan(job_cfg);
        $display("INFO cap job %0d: %0d rows, capacity %0d, full %b", job, rows_count, capacity,
                 model.full);
      end
    endtask

    // Long key chains in one bucket, many keys in one directory bank and keys
    // that share all 32 hash bits
    task t_bank_storm(int jobs);
      for (int job = 0; job < jobs; job++) begin
        stim_q_t              build_side;
        stim_q_t              probe_side;
        hash_cfg_t            job_cfg;
        int                   keys       [$];
        int                   ids        [$];
        int                   miss_keys  [$];
        logic      [KeyW-1:0] deltas     [$];
        logic      [KeyW-1:0] base;
        logic      [    31:0] bucket;
        new_row_bases();
        bucket = $urandom;
        for (int index = 0; index < 48; index++) begin
          keys.push_back(new_key(8, BucketMask, bucket));
          repeat (random_mult(6)) ids.push_back(keys[keys.size()-1]);
        end
        for (int index = 0; index < 16; index++) begin
          miss_keys.push_back(new_key(8, BucketMask, bucket));
        end
        for (int index = 0; index < 400; index++) begin
          keys.push_back(new_key(16, 32'hF, bucket));
          repeat (random_mult(2)) ids.push_back(keys[keys.size()-1]);
        end

        collision_deltas(deltas, 12);
        base = random_key(16);
        for (int index = 0; index < 40; index++) begin
          logic [KeyW-1:0] value;
          int              key_id;
          value = base;
          foreach (deltas[delta]) if ($urandom_range(1) == 1) value ^= deltas[delta];
          if (key_crc(value, HashSeed) != key_crc(base, HashSeed)) begin
            fail("collision keys do not share their hash");
          end
          if (!pool_index.exists($sformatf("%032h", value))) begin
            key_id = pool_key(value);
            if (index % 3 == 0) begin
              miss_keys.push_back(key_id);
            end else begin
              keys.push_back(key_id);
              repeat (random_mult(5)) ids.push_back(key_id);
            end
          end
        end
        repeat (ids.size() / 20) ids.push_back(-1);
        shuffle_ids(ids);
        push_ids(build_side, ids, 1'b1);

        for (int index = 0; index < 3000; index++) begin
          if ($urandom_range(99) < 20) begin
            push_row(probe_side, miss_keys[$urandom_range(miss_keys.size()-1)], 1'b0);
          end else if ($urandom_range(99) < 5) begin
            push_row(probe_side, -1, 1'b0);
          end else begin
            push_row(probe_side, keys[$urandom_range(keys.size()-1)], 1'b0);
          end
        end
        job_cfg = join_cfg("full", TableEntries);
        do_clear();
        do_build(job_cfg, build_side);
        do_probe(job_cfg, probe_side);
        $display("INFO storm job %0d: %0d build rows, %0d probes, %0d results", job,
                 build_side.size(), probe_side.size(), got.size());
        do_scan(job_cfg);
      end
    endtask

    // A clean job after a flush must see nothing of the flushed one
    task clean_job_after(int keys_in[$]);
      stim_q_t   build_side;
      stim_q_t   probe_side;
      hash_cfg_t job_cfg;
      int        keys       [$];
      new_row_bases();
      gen_build(build_side, keys, 200, 8, 5, 8);
      foreach (keys_in[index]) keys.push_back(keys_in[index]);
      gen_probe(probe_side, keys, 1500, 70, 5, 8);
      job_cfg = join_cfg("full", TableEntries);
      do_build(job_cfg, build_side);
      do_probe(job_cfg, probe_side);
      do_scan(job_cfg);
    endtask

    // Distinct keys that all share one 32-bit hash
    function void same_hash_keys(ref int ids[$], input int count);
      logic [KeyW-1:0] deltas[$];
      logic [KeyW-1:0] base;
      collision_deltas(deltas, 14);
      base = random_key(16);
      while (ids.size() < count) begin
        logic [KeyW-1:0] value;
        value = base;
        foreach (deltas[delta]) if ($urandom_range(1) == 1) value ^= deltas[delta];
        if (key_crc(value, HashSeed) != key_crc(base, HashSeed)) begin
          fail("same-hash keys do not share their hash");
        end
        if (!pool_index.exists($sformatf("%032h", value))) ids.push_back(pool_key(value));
      end
    endfunction

    // Rows whose keys share one hash: a key met by another key of its hash,
    // a key that follows such a row, two rows of a pair with one hash and
    // different keys, a long build over a few such keys, and a build whose
    // last row is such a key and overflows
    task t_same_hash();
      int twin [$];
      int other;
      begin
        stim_q_t   build_side;
        stim_q_t   probe_side;
        hash_cfg_t job_cfg;
        int        ids        [$];
        new_row_bases();
        same_hash_keys(twin, 6);
        other = new_key(8);
        // A B A D A: the second A meets B and walks late, the third A
        // forwards from it
        ids = '{twin[0], twin[1], twin[0], other, twin[0]};
        // Pairs of one hash and different keys, then one more of each
        ids = '{ids[0], ids[1], ids[2], ids[3], ids[4], twin[2], twin[3], twin[2], twin[3],
                twin[4], twin[5], twin[5], twin[4], twin[1], twin[0]};
        push_ids(build_side, ids, 1'b1);
        push_ids(probe_side, '{twin[0], twin[1], twin[2], twin[3], twin[4], twin[5], other,
                               new_key(8)}, 1'b0);
        job_cfg = join_cfg("full", TableEntries);
        do_clear();
        do_build(job_cfg, build_side);
        do_probe(job_cfg, probe_side);
        do_scan(job_cfg);
      end
      for (int job = 0; job < 2; job++) begin
        stim_q_t   build_side;
        stim_q_t   probe_side;
        hash_cfg_t job_cfg;
        int        keys       [$];
        int        ids        [$];
        real       insert_rate;
        new_row_bases();
        same_hash_keys(keys, 40);
        for (int index = 0; index < 600; index++) ids.push_back(keys[$urandom_range(39)]);
        if (job == 1) for (int index = 0; index < 200; index++) ids.push_back(new_key(8));
        shuffle_ids(ids);
        push_ids(build_side, ids, 1'b1);
        foreach (keys[index]) push_row(probe_side, keys[index], 1'b0);
        repeat (50) push_row(probe_side, new_key(8), 1'b0);
        job_cfg = join_cfg("full", TableEntries);
        do_clear();
        do_build(job_cfg, build_side);
        insert_rate = rate(build_side.size(), first_fire_cycle, done_cycle);
        $display("INFO same-hash build %0d: %0d rows over 40 keys of one hash, %0.3f rows per cycle",
                 job, build_side.size(), insert_rate);
        do_probe(job_cfg, probe_side);
        do_scan(job_cfg);
      end
      begin
        int keys[$];
        int names[$];
        same_hash_keys(keys, 12);
        // The twelfth key is new and needs the entry that is not there
        foreach (keys[index]) names.push_back(keys[index]);
        t_named_boundary(names, 11, '{keys[0], keys[10], keys[11]}, 0, 11);
      end
    endtask

    // A flush while rows of one hash wait for their late walks
    task t_same_hash_flush();
      for (int job = 0; job < 4; job++) begin
        stim_q_t   build_side;
        hash_cfg_t job_cfg;
        int        keys       [$];
        int        ids        [$];
        new_row_bases();
        same_hash_keys(keys, 30);
        for (int index = 0; index < 400; index++) ids.push_back(keys[$urandom_range(29)]);
        push_ids(build_side, ids, 1'b1);
        job_cfg = join_cfg("full", TableEntries);
        do_clear();
        model.build(build_side, job_cfg);
        start_phase(PhaseBuild, job_cfg, make_beats(build_side));
        repeat ($urandom_range(120, 10)) @(negedge vif.clk);
        if (done_seen) fail("phase ended before the cut, the test is too short");
        flush_for($urandom_range(8, 1));
        do_clear(1'b1);
        clean_job_after(keys);
      end
    endtask

    task t_flush(phase_e cut_phase, bit use_reset);
      for (int job = 0; job < 4; job++) begin
        stim_q_t   build_side;
        stim_q_t   probe_side;
        hash_cfg_t job_cfg;
        int        keys       [$];
        new_row_bases();
        gen_build(build_side, keys, 250, 8, 5, 8);
        gen_probe(probe_side, keys, 2000, 80, 5, 8);
        job_cfg = join_cfg("full", TableEntries);
        do_clear();
        if (cut_phase == PhaseBuild) begin
          model.build(build_side, job_cfg);
          start_phase(PhaseBuild, job_cfg, make_beats(build_side));
          repeat ($urandom_range(300, 10)) @(negedge vif.clk);
        end else if (cut_phase == PhaseProbe) begin
          do_build(job_cfg, build_side);
          model.probe(probe_side, job_cfg);
          start_phase(PhaseProbe, job_cfg, make_beats(probe_side));
          repeat ($urandom_range(300, 10)) @(negedge vif.clk);
        end else begin
          beat_q_t no_beats;
          do_build(job_cfg, build_side);
          do_probe(job_cfg, probe_side);
          model.scan(job_cfg);
          start_phase(PhaseScan, job_cfg, no_beats);
          repeat ($urandom_range(100, 2)) @(negedge vif.clk);
        end
        if (done_seen) fail("phase ended before the cut, the test is too short");
        if (use_reset) begin
          drive_abort = 1'b1;
          phase_active = 1'b0;
          vif.rst_n = 1'b0;
          repeat ($urandom_range(4, 1)) @(negedge vif.clk);
          while (driving) @(negedge vif.clk);
          drive_abort = 1'b0;
          vif.key_valid = 1'b0;
          vif.start = 1'b0;
          vif.rst_n = 1'b1;
        end else begin
          flush_for($urandom_range(8, 1));
        end
        do_clear(1'b1);
        clean_job_after(keys);
      end
    endtask

    // Every entry taken by its own key, then one key more
    task t_fill_unique();
      for (int job = 0; job < 2; job++) begin
        stim_q_t   build_side;
        stim_q_t   probe_side;
        hash_cfg_t job_cfg;
        int        keys       [$];
        new_row_bases();
        gen_build(build_side, keys, TableEntries + job, 1, 0, 16);
        gen_probe(probe_side, keys, 3000, 90, 3, 16);
        job_cfg = join_cfg("full", TableEntries);
        do_clear();
        do_build(job_cfg, build_side);
        if (model.full != (job == 1)) fail("model: the last row does not mark the boundary");
        do_probe(job_cfg, probe_side);
        do_scan(job_cfg);
      end
    endtask

    // Clear between jobs: no stale key, row or match bit
    task t_clear_jobs();
      stim_q_t   build_side;
      stim_q_t   probe_side;
      hash_cfg_t job_cfg;
      int        first_keys [$];
      int        second_keys[$];
      int        all_keys   [$];

      // Job 1, right outer with every key probed so every match bit is set
      new_row_bases();
      gen_build(build_side, first_keys, 300, 6, 3, 8);
      foreach (first_keys[index]) push_row(probe_side, first_keys[index], 1'b0);
      job_cfg = join_cfg("right", TableEntries);
      do_clear();
      do_build(job_cfg, build_side);
      do_probe(job_cfg, probe_side);
      do_scan(job_cfg);

      // Job 2, half the old keys again, scan without probes
      build_side.delete();
      probe_side.delete();
      foreach (first_keys[index]) if (index % 2 == 0) second_keys.push_back(first_keys[index]);
      for (int index = 0; index < 100; index++) second_keys.push_back(new_key(8));
      begin
        int ids[$];
        foreach (second_keys[index]) repeat (random_mult(4)) ids.push_back(second_keys[index]);
        shuffle_ids(ids);
        push_ids(build_side, ids, 1'b1);
      end
      do_clear();
      do_build(job_cfg, build_side);
      do_scan(job_cfg);

      // Job 2 again with probes of both key sets
      all_keys = first_keys;
      foreach (second_keys[index]) all_keys.push_back(second_keys[index]);
      gen_probe(probe_side, all_keys, 1200, 90, 5, 8);
      job_cfg = join_cfg("full", TableEntries);
      do_clear();
      do_build(job_cfg, build_side);
      do_probe(job_cfg, probe_side);
      do_scan(job_cfg);

      // Job 3, empty build side
      build_side.delete();
      job_cfg = join_cfg("left", TableEntries);
      do_clear();
      do_build(job_cfg, build_side);
      do_probe(job_cfg, probe_side);
    endtask

    task t_not_in();
      stim_q_t   build_side;
      stim_q_t   probe_side;
      hash_cfg_t job_cfg;
      int        keys       [$];

      // Build without nulls: unmatched non-null probes only
      new_row_bases();
      gen_build(build_side, keys, 300, 10, 0, 8);
      gen_probe(probe_side, keys, 1500, 60, 15, 8);
      job_cfg = join_cfg("not_in", TableEntries);
      do_clear();
      do_build(job_cfg, build_side);
      do_probe(job_cfg, probe_side);

      // Empty build: every probe row
      build_side.delete();
      job_cfg = join_cfg("not_in_empty", TableEntries);
      do_clear();
      do_build(job_cfg, build_side);
      do_probe(job_cfg, probe_side);

      // A null in the build: only the flag, nothing emitted
      build_side.delete();
      keys.delete();
      gen_build(build_side, keys, 100, 4, 3, 8);
      job_cfg = join_cfg("not_in", TableEntries);
      do_clear();
      do_build(job_cfg, build_side);
      if (!model.null_before) fail("model: build without a null row");
    endtask

    task t_empty();
      stim_q_t   build_side;
      stim_q_t   probe_side;
      hash_cfg_t job_cfg;
      int        keys       [$];
      new_row_bases();
      job_cfg = join_cfg("full", TableEntries);
      gen_probe(probe_side, keys, 100, 0, 20, 8);
      do_clear();
      do_build(job_cfg, build_side);
      do_probe(job_cfg, probe_side);
      do_scan(job_cfg);

      gen_build(build_side, keys, 50, 4, 10, 16);
      probe_side.delete();
      do_clear();
      do_build(job_cfg, build_side);
      do_probe(job_cfg, probe_side);
      do_scan(job_cfg);
    endtask

    // Scan without the match test returns every row, probed or not
    task t_scan_all();
      stim_q_t   build_side;
      stim_q_t   probe_side;
      hash_cfg_t job_cfg;
      int        keys       [$];
      new_row_bases();
      gen_build(build_side, keys, 400, 12, 5, 16);
      gen_probe(probe_side, keys, 800, 70, 5, 16);
      job_cfg = join_cfg("right", TableEntries);
      do_clear();
      do_build(job_cfg, build_side);
      job_cfg.scan_unmatched_only = 1'b0;
      do_scan(job_cfg);
      job_cfg.scan_unmatched_only = 1'b1;
      do_probe(job_cfg, probe_side);
      job_cfg.scan_unmatched_only = 1'b0;
      do_scan(job_cfg);
    endtask

    // Rates without backpressure: uniform 8-byte keys at half load, one match
    // per probe, then one key filling the table
    task t_rate(string suffix, int probe_count, bit with_one_key);
      stim_q_t   build_side;
      stim_q_t   probe_side;
      hash_cfg_t job_cfg;
      int        keys          [$];
      real       insert_unique;
      real       probe_rate;
      real       skew_rate;
      key_gap_pct   = 0;
      res_stall_pct = 0;
      res_burst_max = 0;
      partial_pct   = 0;
      new_row_bases();
      gen_build(build_side, keys, TableEntries / 2, 1, 0, 8);
      gen_probe(probe_side, keys, probe_count, 100, 0, 8);
      job_cfg = join_cfg("inner", TableEntries);
      do_clear();
      do_build(job_cfg, build_side);
      insert_unique = rate(build_side.size(), first_fire_cycle, done_cycle);
      $display("INFO unique build: %0d rows accepted over %0d cycles, done after %0d",
               build_side.size(), last_fire_cycle - first_fire_cycle + 1,
               done_cycle - first_fire_cycle);
      do_probe(job_cfg, probe_side);
      probe_rate = rate(probe_side.size(), first_fire_cycle, done_cycle);
      $display("INFO probe: %0d probes accepted over %0d cycles, done after %0d", probe_side.size(),
               last_fire_cycle - first_fire_cycle + 1, done_cycle - first_fire_cycle);
      $display("PERF hash_unit_probe_rate%s %0.3f target >= 3.6", suffix, probe_rate);
      $display("PERF hash_unit_insert_rate_unique%s %0.3f target >= 1.8", suffix, insert_unique);

      // One key on a tenth of the build rows, every distinct key probed
      // equally often
      build_side.delete();
      probe_side.delete();
      keys.delete();
      new_row_bases();
      begin
        int ids [$];
        int hot;
        hot = new_key(8);
        keys.push_back(hot);
        repeat (TableEntries / 20) ids.push_back(hot);
        while (ids.size() < TableEntries / 2) begin
          keys.push_back(new_key(8));
          ids.push_back(keys[keys.size()-1]);
        end
        shuffle_ids(ids);
        push_ids(build_side, ids, 1'b1);
      end
      gen_probe(probe_side, keys, probe_count, 100, 0, 8);
      do_clear();
      do_build(job_cfg, build_side);
      do_probe(job_cfg, probe_side);
      skew_rate = rate(probe_side.size(), first_fire_cycle, done_cycle);
      $display("INFO skewed probe: %0d probes, %0d results, done after %0d cycles",
               probe_side.size(), got.size(), done_cycle - first_fire_cycle);
      $display("PERF hash_unit_skew_probe_rate%s %0.3f target > %0.3f", suffix, skew_rate,
               probe_rate / 2.0);
      if (with_one_key) begin
        t_one_key(TableEntries, TableEntries, 1, {"hash_unit_insert_rate_one_key", suffix});
      end
    endtask

  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
