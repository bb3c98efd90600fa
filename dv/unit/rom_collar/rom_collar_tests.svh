// ============================================================================
// rom_collar_tests.svh : tests of the ROM collar bench
// ============================================================================

  // ==========================================================================
  // Mission reads
  // ==========================================================================
  task automatic test_mission();
    bit       members[R];
    rom_sig_t expected[R];
    rom_sig_t result[R];
    bit       fail[R];
    for (int g = 0; g < R; g++) begin
      rom_track t = track[g];
      int       taken;

      // back to back, then spaced, the ends of the array included
      owner_q[g].push_back(0);
      owner_q[g].push_back(t.words - 1);
      repeat (150) owner_q[g].push_back($urandom_range(t.words - 1));
      wait_owner_idle(g);
      repeat (50) begin
        cycles($urandom_range(3));
        owner_q[g].push_back($urandom_range(t.words - 1));
      end
      wait_owner_idle(g);
      drain();

      // no test read reaches the macro in mission mode
      rom_store[g].must_idle = 1'b1;
      set_modes(g, 1'b1, 1'b0, 1'b0);
      queue_sweep(t.words < 64 ? t.words : 64, 20);
      repeat (10) engine_q[g].push_back('{$urandom_range(t.words - 1), SM_DOP_SREAD, 1});
      repeat (10) engine_q[g].push_back('{$urandom_range(t.words - 1), SM_DOP_READ, 1});
      wait_bus_idle();
      engine_flush(g);
      drain();
      rom_store[g].must_idle = 1'b0;
      check(t.dir_reads == 0 && t.bus_reads == 0, $sformatf("rom%0d: test read in mission mode", g));
      foreach (members[k]) begin
        members[k]  = (k == g);
        expected[k] = ROM_SIG_INIT;
      end
      compare(members, expected, result, fail);
      check(result[g] == ROM_SIG_INIT && !fail[g],
            $sformatf("rom%0d: S %h after test reads in mission mode", g, result[g]));
      set_modes(g, 1'b0, 1'b0, 1'b0);

      // transparent mode without engine takes
      set_modes(g, 1'b0, 1'b0, 1'b1);
      repeat (100) owner_q[g].push_back($urandom_range(t.words - 1));
      wait_owner_idle(g);
      set_modes(g, 1'b0, 1'b0, 1'b0);

      // test mode holds a request until the mode ends
      set_modes(g, 1'b0, 1'b1, 1'b0);
      taken = t.func_reads;
      owner_q[g].push_back($urandom_range(t.words - 1));
      cycles(12);
      check(owner_busy[g] && owner_wait[g] >= 10,
            $sformatf("rom%0d: functional read taken in test mode", g));
      set_modes(g, 1'b0, 1'b0, 1'b0);
      wait_owner_idle(g);
      drain();
      check(t.func_reads == taken + 1, $sformatf("rom%0d: read held in test mode not served", g));

      // a core reset meets a stream, and the read of the last ready cycle returns
      repeat (60) owner_q[g].push_back($urandom_range(t.words - 1));
      cycles(10 + $urandom_range(5));
      core_reset(2 + $urandom_range(4));
      wait_owner_idle(g);
      drain();

      // por_n drops the reads in flight
      repeat (60) owner_q[g].push_back($urandom_range(t.words - 1));
      cycles(10 + $urandom_range(5));
      power_on_reset(3);
      wait_owner_idle(g);
      drain();

      require(t.func_reads > 400, $sformatf("rom%0d functional reads", g));
      require(t.func_valid_in_reset > 0, $sformatf("rom%0d read valid inside a core reset", g));
      require(t.func_dropped > 0, $sformatf("rom%0d read dropped by por_n", g));
      require(t.bus_ignored > 0, $sformatf("rom%0d bus reads in mission mode", g));
    end
  endtask

  // ==========================================================================
  // Key-on signature
  // ==========================================================================
  task automatic test_signature();
    bit members[R];
    members_all(members);

    // every ROM in one session over the largest count, two passes
    checked_session(members, largest_member(members), 0, 1'b0, "shared pass 1");
    checked_session(members, largest_member(members), 10, 1'b1, "shared pass 2");
    end_session();

    // each ROM alone over its own count, with gaps
    for (int g = 0; g < R; g++) begin
      members_one(g, members);
      checked_session(members, track[g].words, track[g].words > 4096 ? 10 : 30, 1'($urandom),
                      "alone");
      end_session();
    end

    // sweeps beyond the word count, three passes
    for (int g = 0; g < R; g++) begin
      int sweep = track[g].words + 1 + $urandom_range(track[g].words);
      if (track[g].words >= 16384) continue;
      if (sweep > 16384) sweep = 16384;
      members_one(g, members);
      for (int pass = 0; pass < 3; pass++)
        checked_session(members, sweep, 20, pass == 1, $sformatf("long sweep pass %0d", pass + 1));
      end_session();
    end

    for (int g = 0; g < R; g++) begin
      require(track[g].compares >= 3, $sformatf("rom%0d compares", g));
      require(track[g].bus_reads >= 6 * track[g].words, $sformatf("rom%0d bus reads", g));
    end
    require(track[R-1].bus_ignored > 0, "bus reads beyond the word count");
  endtask

  // ==========================================================================
  // Faults of the macro
  // ==========================================================================
  // Place 0 tests every ROM, later places leave out ROMs above 4,096 words
  // to keep the run short. Place 1 puts the fault at the first word and bit,
  // place 2 at the last.
  task automatic test_faults();
    int places;
    int detected[RF_KINDS];
    if (!$value$plusargs("PLACES=%d", places)) places = 3;
    for (int k = 0; k < RF_KINDS; k++) begin
      detected[k] = 0;
      for (int place = 0; place < places; place++) begin
        bit members[R];
        int count = 0;
        for (int g = 0; g < R; g++) begin
          members[g] = (place == 0 || track[g].words <= 4096);
          rom_store[g].clear_faults();
          if (!members[g]) continue;
          for (int attempt = 0; attempt < 50; attempt++) begin
            rom_fault_t f = rom_store[g].draw_fault(rom_fault_kind_e'(k));
            if (place == 1) begin
              f.addr    = 0;
              f.bit_idx = 0;
            end else if (place == 2) begin
              f.addr    = track[g].words - 1;
              f.bit_idx = track[g].width - 1;
            end
            if (f.other == f.addr) f.other = (f.addr + 1) % track[g].words;
            rom_store[g].clear_faults();
            rom_store[g].add_fault(f);
            if (stream_expected(g, track[g].words) != good_sig[g]) break;
          end
          if (stream_expected(g, track[g].words) == good_sig[g]) members[g] = 1'b0;
          else count++;
        end
        if (count == 0) continue;
        checked_session(members, largest_member(members), 5, 1'b0,
                        $sformatf("%s place %0d", rom_fault_kind_e'(k), place));
        for (int g = 0; g < R; g++)
          if (members[g]) begin
            check(track[g].last_result != good_sig[g] && track[g].last_fail,
                  $sformatf("rom%0d %s at place %0d not seen", g, rom_fault_kind_e'(k), place));
            detected[k]++;
          end
        end_session();
      end
      for (int g = 0; g < R; g++) rom_store[g].clear_faults();
      require(detected[k] >= R, $sformatf("fault class %s", rom_fault_kind_e'(k)));
    end
  endtask

  // ==========================================================================
  // In-field passes
  // ==========================================================================
  task automatic test_infield();
    int waits[int];
    for (int g = 0; g < R; g++) begin
      int max_gap = track[g].words > 4096 ? 1 : 7;
      set_modes(g, 1'b0, 1'b0, 1'b1);
      infield_pass(g, max_gap, 40, 1'b0, "in-field pass 1");
      infield_pass(g, 0, 60, 1'b1, "in-field pass 2");
      set_modes(g, 1'b0, 1'b0, 1'b0);
      drain();
      waits = owner_waits[g];
      foreach (waits[wait_cycles])
        check(wait_cycles <= 1, $sformatf("rom%0d: %0d mission reads waited %0d cycles", g,
                                          waits[wait_cycles], wait_cycles));
      require(owner_waits[g].exists(1), $sformatf("rom%0d mission read after an engine take", g));
      require(track[g].sreads == 4 * track[g].words, $sformatf("rom%0d SREADs", g));
      require(track[g].compares == 2, $sformatf("rom%0d compares", g));
    end
  endtask

  // ==========================================================================
  // Only the test's own reads enter S
  // ==========================================================================
  task automatic test_test_reads();
    bit       members[R];
    rom_sig_t expected[R];
    rom_sig_t result[R];
    bit       fail[R];
    int       sweep;
    bit       done;
    members_all(members);

    // backdoor reads and waiting mission requests beside a session
    for (int pass = 0; pass < 2; pass++) begin
      sweep = (pass == 0) ? largest_member(members) : 0;
      if (pass == 1)
        for (int g = 0; g < R; g++) if (track[g].words <= 4096 && track[g].words > sweep) sweep = track[g].words;
      if (sweep == 0) break;
      for (int g = 0; g < R; g++) owner_q[g].push_back($urandom_range(track[g].words - 1));
      done = 1'b0;
      fork
        begin
          checked_session(members, sweep, 30, 1'b0, "with backdoor reads");
          done = 1'b1;
        end
        while (!done) begin
          for (int g = 0; g < R; g++)
            if (engine_q[g].size() == 0 && test_mode[g])
              engine_q[g].push_back('{$urandom_range(track[g].words - 1), SM_DOP_READ,
                                      $urandom_range(6)});
          @(posedge clk);
        end
      join
      for (int g = 0; g < R; g++) begin
        engine_flush(g);
        owner_flush(g);
      end
      end_session();
    end

    // backdoor reads in test mode outside a session, the ends of the array
    // included
    pulse_init(members);
    for (int g = 0; g < R; g++) begin
      sel[g]       <= 1'b0;
      test_mode[g] <= 1'b1;
    end
    cycles(3);
    for (int g = 0; g < R; g++) begin
      engine_q[g].push_back('{0, SM_DOP_READ, 0});
      engine_q[g].push_back('{track[g].words - 1, SM_DOP_READ, 0});
      repeat (30) engine_q[g].push_back('{$urandom_range(track[g].words - 1), SM_DOP_READ,
                                          $urandom_range(4)});
    end
    for (int g = 0; g < R; g++) wait_engine_idle(g);
    drain();

    // bus reads with sel or test_mode low are not performed
    for (int g = 0; g < R; g++) rom_store[g].must_idle = 1'b1;
    queue_sweep(96, 20);
    wait_bus_idle();
    for (int g = 0; g < R; g++) begin
      sel[g]       <= 1'b1;
      test_mode[g] <= 1'b0;
    end
    cycles(3);
    queue_sweep(96, 20);
    wait_bus_idle();
    drain();
    for (int g = 0; g < R; g++) expected[g] = ROM_SIG_INIT;
    compare(members, expected, result, fail);
    for (int g = 0; g < R; g++) begin
      check(result[g] == ROM_SIG_INIT && !fail[g],
            $sformatf("rom%0d: S %h after reads outside a session", g, result[g]));
      rom_store[g].must_idle = 1'b0;
      sel[g] <= 1'b0;
    end
    cycles(2);

    for (int g = 0; g < R; g++) begin
      require(track[g].dir_reads > 50, $sformatf("rom%0d backdoor reads", g));
      require(track[g].bus_ignored > 100, $sformatf("rom%0d bus reads outside a session", g));
      require(track[g].compares >= 2, $sformatf("rom%0d compares", g));
    end
  endtask

  // ==========================================================================
  // Streams cut short
  // ==========================================================================
  task automatic test_cut_streams();
    bit members[R];
    int addrs[$];
    members_all(members);

    // a partial stream, then sig_init and a full pass
    for (int g = 0; g < R; g++) begin
      test_mode[g] <= 1'b1;
      sel[g]       <= 1'b1;
    end
    cycles(2);
    pulse_init(members);
    sweep_addresses(largest_member(members), addrs);
    for (int i = 0; i < 40 + $urandom_range(400); i++) bus_q.push_back('{1'b1, SM_BOP_READNC, addrs[i]});
    wait_bus_idle();
    wait_compare_ready(0);
    checked_session(members, largest_member(members), 10, 1'b0, "after a cut stream");
    end_session();

    // a core reset in mid-stream, then a full pass with no sig_init
    for (int g = 0; g < R; g++) begin
      test_mode[g] <= 1'b1;
      sel[g]       <= 1'b1;
    end
    cycles(2);
    pulse_init(members);
    queue_sweep(largest_member(members), 10);
    cycles(50 + $urandom_range(500));
    bus_q.delete();
    core_reset(3 + $urandom_range(5));
    checked_session(members, largest_member(members), 10, 1'b0, "after a core reset", 1'b0);
    end_session();

    // the same in an in-field pass
    for (int g = 0; g < R; g++) begin
      int stream[$];
      pass_stream(track[g].words, stream);
      set_modes(g, 1'b0, 1'b0, 1'b1);
      members_one(g, members);
      pulse_init(members);
      foreach (stream[i]) engine_q[g].push_back('{stream[i], SM_DOP_SREAD, $urandom_range(2)});
      cycles(40 + $urandom_range(200));
      engine_q[g].delete();
      core_reset(3 + $urandom_range(5));
      engine_busy[g] = 1'b0;
      set_modes(g, 1'b0, 1'b0, 1'b1);
      infield_pass(g, 1, 20, 1'b0, "in-field after a core reset", 1'b0);
      set_modes(g, 1'b0, 1'b0, 1'b0);
    end

    for (int g = 0; g < R; g++) require(track[g].compares == 3, $sformatf("rom%0d compares", g));
  endtask

  // ==========================================================================
  // Random mix
  // ==========================================================================
  task automatic test_random();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 16;
    for (int round = 0; round < rounds; round++) begin
      bit members[R];
      int action = $urandom_range(4);
      int g = $urandom_range(R - 1);
      int count = 0;

      // the largest ROM only now and then, to keep the run short
      for (int k = 0; k < R; k++) begin
        members[k] = 1'($urandom) && (track[k].words <= 4096 || $urandom_range(5) == 0);
        if (members[k]) count++;
      end
      if (count == 0) members[g] = 1'b1;
      if (track[g].words > 4096 && $urandom_range(3) != 0) g = R - 1;
      $display("round %0d: action %0d, rom %0d, members %p", round, action, g, members);

      case (action)
        // sessions with loops, gaps and backdoor reads
        0: begin
          int  loops = 1 + $urandom_range(2);
          int  sweep = largest_member(members) + $urandom_range(64);
          bit  done = 1'b0;
          if (sweep > 16384) sweep = 16384;
          fork
            begin
              for (int pass = 0; pass < loops; pass++)
                checked_session(members, sweep, $urandom_range(40), 1'($urandom),
                                $sformatf("round %0d pass %0d", round, pass));
              done = 1'b1;
            end
            while (!done) begin
              for (int k = 0; k < R; k++)
                if (engine_q[k].size() == 0 && test_mode[k] && $urandom_range(9) == 0)
                  engine_q[k].push_back('{$urandom_range(track[k].words - 1), SM_DOP_READ,
                                          $urandom_range(6)});
              @(posedge clk);
            end
          join
          for (int k = 0; k < R; k++) engine_flush(k);
          drain();
          end_session();
        end

        // in-field pass with mission traffic
        1: begin
          set_modes(g, 1'b0, 1'b0, 1'b1);
          infield_pass(g, $urandom_range(5), $urandom_range(80), 1'($urandom),
                       $sformatf("round %0d", round));
          set_modes(g, 1'b0, 1'b0, 1'b0);
        end

        // mission traffic on every ROM
        2: begin
          for (int k = 0; k < R; k++)
            repeat (20 + $urandom_range(100)) owner_q[k].push_back($urandom_range(track[k].words - 1));
          for (int k = 0; k < R; k++) wait_owner_idle(k);
          drain();
        end

        // a core reset in mid-stream, then a pass without sig_init
        3: begin
          for (int k = 0; k < R; k++)
            if (members[k]) begin
              test_mode[k] <= 1'b1;
              sel[k]       <= 1'b1;
            end
          cycles(2);
          pulse_init(members);
          queue_sweep(largest_member(members), 20);
          for (int k = 0; k < R; k++)
            repeat (10) owner_q[k].push_back($urandom_range(track[k].words - 1));
          cycles(20 + $urandom_range(300));
          bus_q.delete();
          core_reset(2 + $urandom_range(6));
          for (int k = 0; k < R; k++) wait_owner_idle(k);
          checked_session(members, largest_member(members), 10, 1'b0,
                          $sformatf("round %0d after a core reset", round), 1'b0);
          end_session();
        end

        // a fault in each member
        default: begin
          for (int k = 0; k < R; k++)
            if (members[k]) begin
              rom_store[k].clear_faults();
              rom_store[k].add_fault(rom_store[k].draw_fault(rom_fault_kind_e'($urandom_range(RF_KINDS - 1))));
            end
          checked_session(members, largest_member(members), $urandom_range(20), 1'b0,
                          $sformatf("round %0d faults", round));
          end_session();
          for (int k = 0; k < R; k++) rom_store[k].clear_faults();
        end
      endcase
    end

    for (int g = 0; g < R; g++) require(track[g].func_reads + track[g].compares > 0,
                                        $sformatf("rom%0d activity", g));
  endtask
