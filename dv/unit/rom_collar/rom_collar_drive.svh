// ============================================================================
// rom_collar_drive.svh : driving tasks and stimulus of the ROM collar bench
// ============================================================================

  // ==========================================================================
  // Driving helpers
  // ==========================================================================
  // Each task is entered just after a clock edge, drives the cycle that edge
  // starts, and returns just after a later edge.
  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_bus_idle();
    while (bus_q.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic wait_owner_idle(int g);
    while (owner_q[g].size() != 0 || owner_busy[g]) @(posedge clk);
  endtask

  task automatic wait_engine_idle(int g);
    while (engine_q[g].size() != 0 || engine_busy[g]) @(posedge clk);
  endtask

  // The earliest sig_cmp after the last bus read, plus `extra` cycles
  task automatic wait_compare_ready(int extra);
    while (cycle + 1 < bus_last_read + SM_CMP_LAT + 1 + extra) @(posedge clk);
  endtask

  // Pending results of every collar are in by then
  task automatic drain();
    cycles(SM_CMP_LAT + 4);
  endtask

  task automatic set_modes(int g, bit s, bit test, bit transp);
    sel[g]         <= s;
    test_mode[g]   <= test;
    transparent[g] <= transp;
    @(posedge clk);
  endtask

  task automatic pulse_init(bit members[R]);
    for (int g = 0; g < R; g++) sig_init[g] <= members[g];
    @(posedge clk);
    for (int g = 0; g < R; g++) sig_init[g] <= 1'b0;
  endtask

  // Compare and return what sig_done gave
  task automatic compare(bit members[R], rom_sig_t expected[R], output rom_sig_t result[R],
                         output bit fail[R]);
    longint at = cycle + 1;
    for (int g = 0; g < R; g++) begin
      sig_cmp[g]      <= members[g];
      sig_expected[g] <= expected[g];
    end
    @(posedge clk);
    for (int g = 0; g < R; g++) begin
      sig_cmp[g]      <= 1'b0;
      sig_expected[g] <= 32'($urandom);
    end
    @(negedge clk);
    #1;
    for (int g = 0; g < R; g++) begin
      result[g] = track[g].last_result;
      fail[g]   = track[g].last_fail;
      if (members[g])
        check(track[g].last_done == at + 1,
              $sformatf("rom%0d: no sig_done the cycle after sig_cmp", g));
    end
    @(posedge clk);
  endtask

  // Core reset as the reset sequencer applies it: block, then reset, then
  // release, then lift the block
  task automatic core_reset(int hold);
    core_block <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b0;
    for (int g = 0; g < R; g++) begin
      sel[g]         <= 1'b0;
      test_mode[g]   <= 1'b0;
      transparent[g] <= 1'b0;
      sig_init[g]    <= 1'b0;
      sig_cmp[g]     <= 1'b0;
    end
    cycles(hold);
    rst_n <= 1'b1;
    @(posedge clk);
    core_block <= 1'b0;
    @(posedge clk);
  endtask

  // por_n falls between edges, as the asynchronous reset it is
  task automatic power_on_reset(int hold);
    #2;
    por_n      = 1'b0;
    rst_n      = 1'b0;
    core_block = 1'b1;
    for (int g = 0; g < R; g++) begin
      sel[g]         = 1'b0;
      test_mode[g]   = 1'b0;
      transparent[g] = 1'b0;
    end
    cycles(hold);
    por_n <= 1'b1;
    cycles(2);
    rst_n <= 1'b1;
    @(posedge clk);
    core_block <= 1'b0;
    @(posedge clk);
  endtask

  // ==========================================================================
  // Stimulus builders
  // ==========================================================================
  // Signature program on the bus: up then down over `sweep`, idle cycles
  // with the chance gap_pct in 100 before each read
  task automatic queue_sweep(int sweep, int gap_pct);
    int addrs[$];
    sweep_addresses(sweep, addrs);
    foreach (addrs[i]) begin
      while ($urandom_range(99) < gap_pct) bus_q.push_back('{1'b0, 2'($urandom), $urandom_range(16383)});
      bus_q.push_back('{1'b1, SM_BOP_READNC, addrs[i]});
    end
  endtask

  // One pass of the given ROMs: init, stream, compare no earlier than the
  // compare latency allows
  task automatic session_pass(bit members[R], int sweep, int gap_pct, rom_sig_t expected[R],
                              output rom_sig_t result[R], output bit fail[R]);
    pulse_init(members);
    queue_sweep(sweep, gap_pct);
    wait_bus_idle();
    wait_compare_ready($urandom_range(2));
    compare(members, expected, result, fail);
  endtask

  function automatic int largest_member(bit members[R]);
    int largest = 0;
    for (int g = 0; g < R; g++) if (members[g] && track[g].words > largest) largest = track[g].words;
    return largest;
  endfunction

  // Expected signature of the stream a ROM reads over `sweep`, from the
  // words as the macro model returns them
  function automatic rom_sig_t stream_expected(int g, int sweep);
    rom_word_t seen[];
    int        stream[$];
    rom_store[g].read_image(seen);
    session_stream(track[g].words, sweep, stream);
    return stream_signature(seen, stream, track[g].width);
  endfunction

  rom_sig_t good_sig[R];

  function automatic rom_sig_t nonzero();
    rom_sig_t value = 32'($urandom);
    return (value == 0) ? 32'h1 : value;
  endfunction

  // A pass of the given ROMs with a full check of every member. Without
  // init the pass starts from the S that the collar holds.
  task automatic checked_session(bit members[R], int sweep, int gap_pct, bit mismatch,
                                 string what, bit init = 1'b1);
    rom_sig_t expected[R];
    rom_sig_t model[R];
    rom_sig_t result[R];
    bit       fail[R];
    for (int g = 0; g < R; g++) begin
      model[g]    = stream_expected(g, sweep);
      expected[g] = mismatch ? good_sig[g] ^ nonzero() : good_sig[g];
    end
    for (int g = 0; g < R; g++)
      if (members[g]) begin
        test_mode[g] <= 1'b1;
        sel[g]       <= 1'b1;
      end
    cycles(2);
    if (init) pulse_init(members);
    queue_sweep(sweep, gap_pct);
    wait_bus_idle();
    wait_compare_ready($urandom_range(2));
    compare(members, expected, result, fail);
    for (int g = 0; g < R; g++)
      if (members[g]) begin
        check(result[g] == model[g],
              $sformatf("rom%0d %s: signature %h, model %h", g, what, result[g], model[g]));
        check(fail[g] == (expected[g] != model[g]),
              $sformatf("rom%0d %s: sig_fail %b against expected %h", g, what, fail[g],
                        expected[g]));
      end
  endtask

  // An in-field pass of one ROM through the direct port, with mission reads
  // at mission_pct in 100 beside it
  task automatic infield_pass(int g, int max_gap, int mission_pct, bit mismatch, string what,
                              bit init = 1'b1);
    int       stream[$];
    bit       members[R];
    rom_sig_t expected[R];
    rom_sig_t result[R];
    bit       fail[R];
    rom_sig_t model = stream_expected(g, track[g].words);
    bit       done = 1'b0;
    foreach (members[k]) begin
      members[k]  = (k == g);
      expected[k] = '0;
    end
    expected[g] = mismatch ? good_sig[g] ^ nonzero() : good_sig[g];
    if (init) pulse_init(members);
    pass_stream(track[g].words, stream);
    foreach (stream[i]) engine_q[g].push_back('{stream[i], SM_DOP_SREAD, $urandom_range(max_gap)});
    fork
      begin
        wait_engine_idle(g);
        done = 1'b1;
      end
      while (!done) begin
        if ($urandom_range(99) < mission_pct && owner_q[g].size() < 2)
          owner_q[g].push_back($urandom_range(track[g].words - 1));
        @(posedge clk);
      end
    join
    wait_owner_idle(g);
    while (cycle + 1 < engine_last[g] + SM_DIR_LAT + 1 + $urandom_range(2)) @(posedge clk);
    compare(members, expected, result, fail);
    check(result[g] == model, $sformatf("rom%0d %s: signature %h, model %h", g, what, result[g], model));
    check(fail[g] == (expected[g] != model),
          $sformatf("rom%0d %s: sig_fail %b against expected %h", g, what, fail[g], expected[g]));
  endtask

  // Requests that can never be taken are withdrawn
  task automatic engine_flush(int g);
    engine_q[g].delete();
    engine_busy[g] = 1'b0;
    @(posedge clk);
  endtask

  task automatic owner_flush(int g);
    owner_q[g].delete();
    owner_busy[g] = 1'b0;
    @(posedge clk);
  endtask

  function automatic void members_one(int g, output bit members[R]);
    foreach (members[k]) members[k] = (k == g);
  endfunction

  function automatic void members_all(output bit members[R]);
    foreach (members[k]) members[k] = 1'b1;
  endfunction

  task automatic end_session();
    cycles(2);
    for (int g = 0; g < R; g++) begin
      sel[g]       <= 1'b0;
      test_mode[g] <= 1'b0;
    end
    cycles(2);
  endtask
