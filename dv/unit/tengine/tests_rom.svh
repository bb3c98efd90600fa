// ============================================================================
// tests_rom.svh : in-field engine unit tests of the ROM passes
// ============================================================================

  // ==========================================================================
  // Run helpers
  // ==========================================================================
  int rom_timeouts_before [R];

  task automatic rom_prepare(input int n, input int w, input int ready_pct);
    prepare(0, n, w, 100);
    u_rom.share_n   = n;
    u_rom.share_w   = w;
    u_rom.ready_pct = ready_pct;
    u_rom.new_run();
    for (int r = 0; r < R; r++) rom_timeouts_before[r] = rom_timeouts[r];
  endtask

  task automatic rom_start(input logic [S-1:0] slots, input logic [R-1:0] roms);
    @(negedge clk);
    rom_te_slots = roms;
    start(slots, 0);
  endtask

  function automatic int stream_words(input int rom);
    return 2 * sm_cfg_rom_words(rom);
  endfunction

  function automatic logic [31:0] rom_fail_addr(input int rom);
    return 32'h8400_0000 | (32'(rom) << 21);
  endfunction

  // A ROM pass whose every read was taken is compared, and a single stuck
  // bit always changes its signature. Other passes compare nothing.
  task automatic check_rom_run(input logic [S-1:0] slots, input logic [R-1:0] roms,
                               input logic [C-1:0] timed, input bit aborted, input string what);
    mismatch_t    list [$];
    logic [S-1:0] failed;
    logic [31:0]  first;
    logic [31:0]  status;
    int           rom_fails;
    int           last;

    expected_mismatches(slots, timed[S-1:0], list);
    failed = '0;
    foreach (list[k]) failed[list[k].slot] = 1'b1;
    first = 32'd0;
    if (list.size() > 0)
      first = {1'b1, 5'd0, 1'(list[0].port), 4'(list[0].slot), 7'(list[0].low_bit), 14'(list[0].addr)};

    rom_fails = 0;
    for (int r = 0; r < R; r++) begin
      bit listed;
      bit whole;
      listed = roms[r] && !timed[S+r];
      whole  = (u_rom.reads[r] == stream_words(r));
      if (!aborted && listed && !whole)
        fail($sformatf("%s: ROM %0d read %0d words, expected %0d", what, r, u_rom.reads[r],
                       stream_words(r)));
      if (!listed && u_rom.reads[r] != 0)
        fail($sformatf("%s: ROM %0d read though not tested", what, r));
      if (u_rom.compares[r] != int'(listed && whole))
        fail($sformatf("%s: ROM %0d compared %0d times", what, r, u_rom.compares[r]));
      if (listed && whole && u_rom.faults[r].size() > 0) begin
        rom_fails++;
        if (u_rom.fails[r] != 1) fail($sformatf("%s: ROM %0d fault not in its signature", what, r));
        if (first == 32'd0) first = rom_fail_addr(r);
      end else if (u_rom.fails[r] != 0) begin
        fail($sformatf("%s: ROM %0d signature %h differs from the image's %h", what, r,
                       u_rom.last_sig[r], u_rom.expected[r]));
      end
      if (rom_timeouts[r] - rom_timeouts_before[r] != int'(roms[r] && timed[S+r]))
        fail($sformatf("%s: ROM %0d gave %0d timeout pulses", what, r,
                       rom_timeouts[r] - rom_timeouts_before[r]));
    end

    read_reg(SM_REG_TE_STATUS, status);
    if (status[4:0] !== {1'b0, aborted, (list.size() + rom_fails > 0), 1'b1, 1'b0})
      fail($sformatf("%s: TE_STATUS %h", what, status));
    last = -1;
    foreach (slot_order[k]) last = slot_order[k];
    if (last >= S && (status[11:8] !== 4'(last - S) || !status[12]))
      fail($sformatf("%s: TE_STATUS.SLOT %0d ROM %0b, last request ROM %0d", what, status[11:8],
                     status[12], last - S));
    if (last >= 0 && last < S && (status[11:8] !== 4'(last) || status[12]))
      fail($sformatf("%s: TE_STATUS.SLOT %0d ROM %0b, last request slot %0d", what, status[11:8],
                     status[12], last));
    expect_reg(SM_REG_TE_FAIL, {16'd0, failed}, {what, ": TE_FAIL"});
    expect_reg(SM_REG_TE_FAIL_ADDR, first, {what, ": TE_FAIL_ADDR"});
    expect_reg(SM_REG_TE_QTIMED, {16'd0, timed[S-1:0]}, {what, ": TE_QTIMED"});
    if (fail_events - fail_before != list.size() + rom_fails)
      fail($sformatf("%s: %0d TE_FAIL events, %0d mismatches", what, fail_events - fail_before,
                     list.size() + rom_fails));
    if (alarm !== (failed != '0)) fail($sformatf("%s: alarm %0b", what, alarm));
    if (done_events - done_before != 1)
      fail($sformatf("%s: %0d TE_DONE events", what, done_events - done_before));
    if (sess_req || busy || dir_req != '0) fail($sformatf("%s: engine not idle", what));
    for (int s = 0; s < S; s++) u_collar.check_intact(s);
  endtask

  // ==========================================================================
  // Plain passes and the share
  // ==========================================================================
  task automatic test_rom_basic();
    int n_list [3] = '{8, 16, 1};
    int w_list [3] = '{64, 16, 1};

    // ROM passes alone, with TE_SLOTS 0
    for (int k = 0; k < 3; k++) begin
      logic [R-1:0] roms;
      roms = (k == 1) ? '1 : R'('1) & ~R'(1);
      rom_prepare(n_list[k], w_list[k], 100);
      rom_start('0, roms);
      wait_idle(1500000, "ROM passes");
      check_rom_run('0, roms, '0, 1'b0, $sformatf("ROMs %b at %0d in %0d", roms, n_list[k],
                                                  w_list[k]));
      if (sess_dones - sess_before != $countones(roms))
        fail($sformatf("%0d sessions for %0d ROMs", sess_dones - sess_before, $countones(roms)));
    end

    // RAM slots first, then the ROMs, each in its own session
    rom_prepare(4, 20, 70);
    rom_start(SMALL_SLOTS, '1);
    wait_idle(3000000, "RAM and ROM");
    check_rom_run(SMALL_SLOTS, '1, '0, 1'b0, "RAM and ROM");
    foreach (slot_order[k]) begin
      if (k > 0 && slot_order[k] <= slot_order[k-1])
        fail($sformatf("memory %0d requested after %0d", slot_order[k], slot_order[k-1]));
    end
    if (slot_order.size() != 3 + R) fail($sformatf("%0d session requests", slot_order.size()));
  endtask

  // Each read is taken in the first cycle that the share and the port allow.
  task automatic test_rom_share();
    int n_list [5] = '{1, 3, 16, 2, 5};
    int w_list [5] = '{1, 9, 16, 40, 7};
    for (int k = 0; k < 5; k++) begin
      rom_prepare(n_list[k], w_list[k], (k == 4) ? 60 : 100);
      u_rom.exact_check = 1'b1;
      rom_start((k == 3) ? S'(1) << 9 : '0, R'(1) << (R - 1));
      wait_idle(400000, "ROM share");
      check_rom_run((k == 3) ? S'(1) << 9 : '0, R'(1) << (R - 1), '0, 1'b0,
                    $sformatf("ROM share %0d in %0d", n_list[k], w_list[k]));
      u_rom.exact_check = 1'b0;
    end
  endtask

  // ==========================================================================
  // Mismatches
  // ==========================================================================
  task automatic test_rom_fail();
    int last_rom;
    last_rom = R - 1;

    // a RAM mismatch comes first in the run
    u_collar.clear_faults();
    u_collar.add_fault(12, 7, 2, 1'b1);
    u_rom.add_fault(last_rom, 0, sm_cfg_rom_width(last_rom) - 1);
    rom_prepare(16, 16, 100);
    rom_start(S'(1) << 12, '1);
    wait_idle(1500000, "RAM and ROM mismatch");
    check_rom_run(S'(1) << 12, '1, '0, 1'b0, "RAM and ROM mismatch");
    if (!alarm) fail("no alarm on the RAM mismatch");

    // ROM mismatches alone: word 0 is the pass's last read
    u_collar.clear_faults();
    rom_prepare(8, 64, 100);
    rom_start('0, '1);
    wait_idle(1500000, "ROM mismatch alone");
    check_rom_run('0, '1, '0, 1'b0, "ROM mismatch alone");
    if (alarm) fail("the engine's alarm rose on a ROM mismatch");

    // two ROMs fail, the lower one is named
    if (R > 1) begin
      u_rom.add_fault(R - 2, sm_cfg_rom_words(R - 2) - 1, 0);
      rom_prepare(16, 16, 50);
      rom_start('0, '1);
      wait_idle(1500000, "two ROM mismatches");
      check_rom_run('0, '1, '0, 1'b0, "two ROM mismatches");
    end
    foreach (u_rom.faults[k]) u_rom.faults[k].delete();

    // the next START clears the fail status
    rom_prepare(16, 16, 100);
    rom_start('0, R'(1) << last_rom);
    wait_idle(300000, "clean run after the mismatches");
    check_rom_run('0, R'(1) << last_rom, '0, 1'b0, "clean run after the mismatches");
  endtask

  // ==========================================================================
  // Hold, ABORT and owner timeout
  // ==========================================================================
  task automatic test_rom_hold();
    hold_permille = 20;
    holds         = 0;
    u_rom.add_fault(R - 1, 3, 1);
    rom_prepare(2, 30, 80);
    rom_start(S'(1) << 9, '1);
    wait_idle(4000000, "ROM hold");
    check_rom_run(S'(1) << 9, '1, '0, 1'b0, "ROM hold");
    if (holds < 10) fail($sformatf("only %0d holds", holds));
    hold_permille = 0;
    foreach (u_rom.faults[k]) u_rom.faults[k].delete();
  endtask

  // A hold that meets the last read of a pass. The reads go at the peak of
  // one every 2 cycles, and the hold rises in every cycle from five cycles
  // before the nominal last take to two cycles after the pass has ended. A
  // pass that has taken every read keeps its tokens to its end, so its
  // word-idle level stays low after the last take and the scheduler never
  // releases. Its done pulse comes 8 cycles after the last take, the cycle
  // before its quiesce request falls with the release.
  task automatic rom_hold_end_run(input int r, input logic [R-1:0] roms, input int offset,
                                  input bit abort, input string what);
    int  stream;
    int  takes;
    int  fourth_last;
    int  last_take;
    int  asked;
    int  done_at;
    int  holds_before;
    int  idle_seen;
    bit  raised;
    bit  finished;
    longint n;

    stream       = stream_words(r);
    takes        = 0;
    fourth_last  = -1;
    last_take    = -1;
    asked        = -1;
    done_at      = -1;
    idle_seen    = 0;
    raised       = 1'b0;
    finished     = 1'b0;
    holds_before = holds;
    rom_prepare(1, 2, 100);
    rom_start('0, roms);

    n = 0;
    while (!finished && n < 40 * stream + 2000) begin
      @(negedge clk);
      n++;

      // takes of the pass under test
      if (dir_req[S+r] && dir_ready[S+r]) begin
        takes++;
        if (sess_hold) fail($sformatf("%s: read taken in a hold", what));
        if (takes == stream - 3) fourth_last = int'(n);
        if (takes == stream) last_take = int'(n);
      end

      // the hold is high from cycle fourth_last + offset
      if (asked >= 0 && n == asked + 1) begin
        raised   = !hold_now;
        hold_now = 1'b0;
        if (abort && raised) begin
          fork
            write_ok(SM_REG_TE_CTRL, 32'h2);
          join_none
        end
      end
      if (fourth_last >= 0 && asked < 0 && n == fourth_last + offset - 1) begin
        hold_now = 1'b1;
        asked    = int'(n);
      end

      if (int'(sess_slot) == S + r && sess_req && last_take >= 0 && n > last_take) begin
        if (sess_done) begin
          done_at  = int'(n);
          finished = 1'b1;
        end else if (word_idle) begin
          idle_seen++;
          if (idle_seen == 1)
            fail($sformatf("%s: word idle %0d cycles after the last take", what, n - last_take));
        end
      end
    end

    // a hold asked for in the done cycle is never raised
    if (asked >= 0 && n <= asked) begin
      @(negedge clk);
      raised = !hold_now;
    end
    hold_now = 1'b0;

    if (!finished) fail($sformatf("%s: no done pulse after the last take", what));
    if (last_take >= 0 && done_at != last_take + 8)
      fail($sformatf("%s: done pulse %0d cycles after the last take, expected 8", what,
                     done_at - last_take));

    // A hold that rises by the nominal last take stops it, releases and
    // takes it after the new grant. A later hold keeps the tokens.
    if (raised != (offset <= 14))
      fail($sformatf("%s: hold raised %0b, expected %0b", what, raised, offset <= 14));
    if (offset <= 6) begin
      if (holds - holds_before != 1)
        fail($sformatf("%s: %0d releases, expected 1", what, holds - holds_before));
      if (last_take >= 0 && last_take <= fourth_last + 6)
        fail($sformatf("%s: last read taken %0d cycles after the fourth last in a hold", what,
                       last_take - fourth_last));
    end else begin
      if (holds != holds_before)
        fail($sformatf("%s: %0d releases after the last read", what, holds - holds_before));
      if (last_take != fourth_last + 6)
        fail($sformatf("%s: last read %0d cycles after the fourth last, expected 6", what,
                       last_take - fourth_last));
    end

    wait_idle(40 * stream + 2000, what);
    check_rom_run('0, roms, '0, abort, what);
    if (u_rom.compares[r] != 1) fail($sformatf("%s: ROM %0d compared %0d times", what, r,
                                               u_rom.compares[r]));
    if (abort && (u_rom.fails[r] != 1))
      fail($sformatf("%s: the fault of ROM %0d not reported after ABORT", what, r));
  endtask

  task automatic test_rom_hold_end();
    int           r;
    int           other;
    logic [R-1:0] roms;

    // the smallest ROM, then another one in a second session
    r = 0;
    for (int k = 1; k < R; k++) if (sm_cfg_rom_words(k) < sm_cfg_rom_words(r)) r = k;
    other = (r < R - 1) ? r + 1 : r - 1;
    roms  = R'(1) << r;
    if (other >= 0) roms[other] = 1'b1;
    if (R < 2) fail("rom_hold_end needs two ROMs");

    for (int offset = 1; offset <= 16; offset++)
      rom_hold_end_run(r, roms, offset, 1'b0, $sformatf("hold at %0d", offset - 6));

    // ABORT in a hold after the last read: the stream is compared and fails
    u_rom.add_fault(r, 1, 0);
    rom_hold_end_run(r, roms, 9, 1'b1, "ABORT in a hold after the last read");
    foreach (u_rom.faults[k]) u_rom.faults[k].delete();
  endtask

  // ==========================================================================
  // ABORT around the end of a hold's drain
  // ==========================================================================
  // One session at the peak, of RAM slot mem or of ROM mem, held after its
  // take number hold_take. Cycles are counted in negative edges from the
  // START write, and signals are sampled just after each edge. The ABORT
  // write is accepted in cycle abort_at when that is not negative. The
  // model's scheduler ends the drain in the first hold cycle with no word in
  // flight, and grants again 5 cycles after it.
  longint ha_takes [$];

  task automatic hold_abort_run(input bit rom, input int mem, input int hold_take, input int abort_at,
                                input string what, output int hold_first, output int release_at,
                                output int done_at, output int idle_after_abort);
    int  index;
    int  takes;
    int  n;
    bit  finished;
    bit  granted;

    index            = rom ? S + mem : mem;
    takes            = 0;
    hold_first       = -1;
    release_at       = -1;
    done_at          = -1;
    idle_after_abort = -1;
    finished         = 1'b0;
    granted          = 1'b0;
    ha_takes.delete();
    grant_delay_min = 2;
    grant_delay_max = 2;
    release_min     = 3;
    release_max     = 3;
    if (rom) begin
      rom_prepare(1, 1, 100);
      rom_start('0, R'(1) << mem);
    end else begin
      prepare(0, 4, 11, 100);
      start(S'(1) << mem, 0);
    end

    n = 0;
    while (!finished && n < 20000) begin
      @(negedge clk);
      if (n == abort_at) begin
        reg_valid = 1'b1;
        reg_write = 1'b1;
        reg_addr  = SM_REG_TE_CTRL;
        reg_wdata = 32'h2;
        reg_strb  = 4'hF;
        if (rom) u_rom.stopped = 1'b1;
      end else if (abort_at >= 0 && n == abort_at + 1) begin
        reg_valid = 1'b0;
        reg_write = 1'b0;
        if (!reg_rvalid || reg_err) fail($sformatf("%s: ABORT write not completed", what));
      end
      #1;

      if (dir_req[index] && dir_ready[index]) begin
        takes++;
        ha_takes.push_back(n);
        if (abort_at >= 0 && n > abort_at && (rom || dir_op == SM_DOP_ARM))
          fail($sformatf("%s: %s taken %0d cycles after the ABORT", what, rom ? "read" : "ARM",
                         n - abort_at));
      end
      if (sess_hold && hold_first < 0) hold_first = n;
      if (sess_grant) granted = 1'b1;
      if (granted && !sess_grant && release_at < 0) release_at = n - 1;

      // the session under test runs until its done pulse
      if (sess_req && int'(sess_slot) == index) begin
        if (sess_done) begin
          done_at  = n;
          finished = (abort_at >= 0);
        end else if (abort_at >= 0 && n >= abort_at && word_idle && idle_after_abort < 0) begin
          idle_after_abort = n;
        end
      end else if (done_at >= 0) begin
        finished = 1'b1;
      end

      if (takes == hold_take && hold_first < 0) hold_now = 1'b1;
      n++;
    end
    hold_now = 1'b0;
    if (!finished) fail($sformatf("%s: no done pulse", what));
  endtask

  // The last cycle with a word in flight before the hold's release: a RAM
  // word up to the macro cycle of its RESTORE (the cycle after its take), a
  // ROM read up to 3 cycles after its macro cycle, because the release of a
  // ROM pass comes 3 cycles later than that of a RAM session.
  function automatic int flight_end(input bit rom, input int limit);
    int last;
    last = -100;
    foreach (ha_takes[k]) if (ha_takes[k] < limit) last = int'(ha_takes[k]);
    return last + (rom ? 4 : 1);
  endfunction

  task automatic hold_abort_sweep(input bit rom, input int mem, input int hold_take);
    string kind;
    int    hold_first;
    int    release_at;
    int    done_at;
    int    idle_at;
    int    drain_end;
    int    flight;
    int    ref_hold;
    int    holds_before;
    longint ref_takes [$];

    kind = rom ? $sformatf("ROM %0d", mem) : $sformatf("slot %0d", mem);

    // Without an ABORT the drain ends in the first cycle of the hold with no
    // word in flight, and the session goes on after the new grant.
    holds_before = holds;
    hold_abort_run(rom, mem, hold_take, -1, {kind, " without ABORT"}, hold_first, release_at,
                   done_at, idle_at);
    ref_takes = ha_takes;
    ref_hold  = hold_first;
    wait_idle(200000, {kind, " without ABORT"});
    if (rom) check_rom_run('0, R'(1) << mem, '0, 1'b0, {kind, " without ABORT"});
    else check_run(S'(1) << mem, '0, 1'b1, 1'b0, {kind, " without ABORT"});
    flight    = flight_end(rom, release_at + 1);
    drain_end = (hold_first > flight) ? hold_first : flight + 1;
    if (hold_first < 0 || flight <= hold_first)
      fail($sformatf("%s: hold at %0d meets no word in flight", kind, hold_first));
    if (release_at != drain_end)
      fail($sformatf("%s: drain ended in cycle %0d, expected %0d", kind, release_at, drain_end));
    if (holds - holds_before < 1) fail($sformatf("%s: no release without ABORT", kind));
    $display("%s: hold from cycle %0d, last cycle in flight %0d, drain end %0d", kind, hold_first,
             flight, drain_end);

    // ABORT accepted from 2 cycles before the drain end to 4 cycles after
    // it. From the accept cycle the session has nothing left to issue, so its
    // word-idle level stays low to its done pulse, which comes 2 cycles after
    // the accept or 2 cycles after the last cycle in flight, one cycle before
    // the quiesce request falls. The drain ends only where it ended before
    // the ABORT.
    for (int k = -2; k <= 4; k++) begin
      string what;
      int    expect_done;
      int    abort_at;
      abort_at     = drain_end + k;
      what         = $sformatf("%s, ABORT %0d cycles from the drain end", kind, k);
      holds_before = holds;
      hold_abort_run(rom, mem, hold_take, abort_at, what, hold_first, release_at, done_at, idle_at);
      if (hold_first != ref_hold)
        fail($sformatf("%s: hold from cycle %0d, %0d before", what, hold_first, ref_hold));
      foreach (ha_takes[i])
        if (ha_takes[i] <= abort_at && (i >= ref_takes.size() || ha_takes[i] != ref_takes[i]))
          fail($sformatf("%s: take %0d in cycle %0d differs from the run without ABORT", what, i,
                         ha_takes[i]));
      if (idle_at >= 0)
        fail($sformatf("%s: word idle in cycle %0d, %0d cycles after the ABORT", what, idle_at,
                       idle_at - abort_at));
      expect_done = (abort_at + 2 > flight + 2) ? abort_at + 2 : flight + 2;
      if (done_at != expect_done)
        fail($sformatf("%s: done pulse in cycle %0d, expected %0d", what, done_at, expect_done));
      if (holds - holds_before != int'(k > 0))
        fail($sformatf("%s: %0d releases, expected %0d", what, holds - holds_before, int'(k > 0)));
      if (k > 0 && release_at != drain_end)
        fail($sformatf("%s: drain ended in cycle %0d, expected %0d", what, release_at, drain_end));
      wait_idle(20000, what);
      if (rom) begin
        check_rom_run('0, R'(1) << mem, '0, 1'b1, what);
        u_rom.stopped = 1'b0;
      end else begin
        check_run(S'(1) << mem, '0, 1'b1, 1'b1, what);
      end
    end
    grant_delay_min = 1;
    grant_delay_max = 8;
    release_min     = 0;
    release_max     = 30;
  endtask

  task automatic test_hold_abort();
    int slot;
    int r;

    // the smallest single-port slot and the smallest ROM
    slot = -1;
    for (int s = 0; s < S; s++)
      if (sm_cfg_two_port(s) == 0 && (slot < 0 || sm_cfg_words(s) < sm_cfg_words(slot))) slot = s;
    r = 0;
    for (int k = 1; k < R; k++) if (sm_cfg_rom_words(k) < sm_cfg_rom_words(r)) r = k;
    if (slot < 0) fail("hold_abort needs a single-port slot");

    // held just after an ARM, so the word runs through its RESTORE in the hold
    if (slot >= 0) hold_abort_sweep(1'b0, slot, 21);

    // held after a read, with reads of the pass left
    hold_abort_sweep(1'b1, r, 20);
  endtask

  // ==========================================================================
  // ABORT around the first token request
  // ==========================================================================
  // One session of RAM slot mem or of ROM mem, answered by the scheduler's
  // own slot and token keeper. Cycles are counted in negative edges from the
  // START write, and signals are sampled just after each edge. The ABORT
  // write is accepted in cycle abort_at when that is not negative, and it
  // completes in the next cycle.
  typedef struct {
    int ack;            // quiesce_ack first high
    int req;            // pwr_req first high
    int reqs;
    int grant;
    int rel;            // first pwr_rel pulse
    int rel_count;
    int rels;
    int quiesce_fall;   // first cycle the quiesce request is low again
    int takes;
    int done;
  } ra_seen_t;

  task automatic req_abort_run(input bit rom, input int mem, input int abort_at, input string what,
                               output ra_seen_t seen);
    int index;
    int n;
    bit raised;
    bit quiesced;
    bit finished;

    index             = rom ? S + mem : mem;
    seen.ack          = -1;
    seen.req          = -1;
    seen.reqs         = 0;
    seen.grant        = -1;
    seen.rel          = -1;
    seen.rel_count    = -1;
    seen.rels         = 0;
    seen.quiesce_fall = -1;
    seen.takes        = 0;
    seen.done         = -1;
    raised            = 1'b0;
    quiesced          = 1'b0;
    finished          = 1'b0;
    if (rom) begin
      rom_prepare(1, 1, 100);
      rom_start('0, R'(1) << mem);
    end else begin
      prepare(0, 4, 11, 100);
      start(S'(1) << mem, 0);
    end

    n = 0;
    while (!finished && n < 400000) begin
      @(negedge clk);
      if (n == abort_at) begin
        reg_valid = 1'b1;
        reg_write = 1'b1;
        reg_addr  = SM_REG_TE_CTRL;
        reg_wdata = 32'h2;
        reg_strb  = 4'hF;
        if (rom) u_rom.stopped = 1'b1;
      end else if (abort_at >= 0 && n == abort_at + 1) begin
        reg_valid = 1'b0;
        reg_write = 1'b0;
        if (!reg_rvalid || reg_err) fail($sformatf("%s: ABORT write not completed", what));
      end
      #1;

      if (slot_ack[index] && seen.ack < 0) seen.ack = n;
      if (pwr_req && !raised) begin
        seen.reqs++;
        if (seen.req < 0) seen.req = n;
      end
      raised = pwr_req;
      if (pm_grant && seen.grant < 0) seen.grant = n;
      if (pwr_rel) begin
        seen.rels++;
        if (seen.rel < 0) begin
          seen.rel       = n;
          seen.rel_count = int'(pwr_rel_count);
        end
      end
      if ((dir_req & dir_ready) != '0) seen.takes++;
      if (slot_quiesce_req[index]) quiesced = 1'b1;
      else if (quiesced && seen.quiesce_fall < 0) seen.quiesce_fall = n;
      if (sess_req && sess_done) seen.done = n;
      finished = (seen.done >= 0) && (n >= seen.done + 3) && !pwr_req && !slot_granted && !pwr_rel;
      n++;
    end
    if (!finished) fail($sformatf("%s: session not over", what));
  endtask

  task automatic req_abort_sweep(input bit rom, input int mem);
    string    kind;
    int       weight;
    ra_seen_t ref_seen;
    ra_seen_t seen;

    kind    = rom ? $sformatf("ROM %0d", mem) : $sformatf("slot %0d", mem);
    weight  = rom ? int'(rom_weight[mem*4+:4]) : int'(slot_weight[mem*4+:4]);
    slot_on = 1'b1;

    // Without an ABORT the request rises two cycles after the acknowledgement,
    // and the tokens are released with the quiesce request at the end.
    for (int pass = 0; pass < 2; pass++) begin
      string what;
      what = $sformatf("%s %s ABORT", kind, pass == 0 ? "without" : "after the runs with");
      req_abort_run(rom, mem, -1, what, seen);
      wait_idle(400000, what);
      if (rom) check_rom_run('0, R'(1) << mem, '0, 1'b0, what);
      else check_run(S'(1) << mem, '0, 1'b1, 1'b0, what);
      if (seen.ack < 0 || seen.req != seen.ack + 2)
        fail($sformatf("%s: request in cycle %0d, acknowledgement in %0d", what, seen.req, seen.ack));
      if (seen.reqs != 1 || seen.grant != seen.req + pm_delay)
        fail($sformatf("%s: %0d requests, grant in cycle %0d", what, seen.reqs, seen.grant));
      if (seen.rels != 1 || seen.rel != seen.quiesce_fall || seen.rel_count != weight)
        fail($sformatf("%s: %0d releases, first in cycle %0d of %0d tokens, quiesce falls in %0d",
                       what, seen.rels, seen.rel, seen.rel_count, seen.quiesce_fall));
      if (pass == 0) ref_seen = seen;
      else if (seen.ack != ref_seen.ack) fail($sformatf("%s: acknowledgement moved", what));
      $display("%s: acknowledgement in cycle %0d, request %0d, grant %0d", what, seen.ack, seen.req,
               seen.grant);

      // An ABORT accepted from 3 cycles before the acknowledgement to the
      // cycle after the grant. The quiesce request falls two cycles after the
      // write completes. A token request is raised only if it rose before
      // the write completes. Its grant is released in the next cycle if it
      // comes no earlier than the accept cycle, and otherwise with the
      // quiesce request. Without a request nothing is released.
      if (pass == 0) begin
        for (int k = -3; k <= ref_seen.grant - ref_seen.ack + 1; k++) begin
          int abort_at;
          int done_write;
          bit expect_req;
          abort_at   = ref_seen.ack + k;
          done_write = abort_at + 1;
          expect_req = (ref_seen.req < done_write);
          what       = $sformatf("%s, ABORT %0d cycles from the acknowledgement", kind, k);
          req_abort_run(rom, mem, abort_at, what, seen);
          if (seen.quiesce_fall != done_write + 2)
            fail($sformatf("%s: quiesce request falls in cycle %0d, expected %0d", what,
                           seen.quiesce_fall, done_write + 2));
          if (seen.takes != 0) fail($sformatf("%s: %0d takes", what, seen.takes));
          if (k >= 0 && seen.ack != ref_seen.ack)
            fail($sformatf("%s: acknowledgement in cycle %0d, %0d before", what, seen.ack,
                           ref_seen.ack));
          if (expect_req) begin
            int expect_rel;
            expect_rel = (ref_seen.grant < abort_at) ? done_write + 2 : ref_seen.grant + 1;
            if (seen.reqs != 1 || seen.req != ref_seen.req)
              fail($sformatf("%s: %0d requests, first in cycle %0d, expected one in %0d", what,
                             seen.reqs, seen.req, ref_seen.req));
            if (seen.grant != ref_seen.grant || seen.rels != 1 || seen.rel != expect_rel ||
                seen.rel_count != weight)
              fail($sformatf("%s: grant in cycle %0d, %0d releases, first in %0d of %0d tokens, expected in %0d",
                             what, seen.grant, seen.rels, seen.rel, seen.rel_count, expect_rel));
          end else if (seen.reqs != 0 || seen.rels != 0) begin
            fail($sformatf("%s: %0d requests (first in cycle %0d, write completes in %0d), %0d releases",
                           what, seen.reqs, seen.req, done_write, seen.rels));
          end
          wait_idle(20000, what);
          if (rom) begin
            check_rom_run('0, R'(1) << mem, '0, 1'b1, what);
            u_rom.stopped = 1'b0;
          end else begin
            check_run(S'(1) << mem, '0, 1'b1, 1'b1, what);
          end
          if (pwr_req || slot_granted) fail($sformatf("%s: tokens requested or held at the end", what));
        end
      end
    end
    slot_on = 1'b0;
  endtask

  task automatic test_abort_request();
    int slot;
    int r;

    // the smallest single-port slot and the smallest ROM
    slot = -1;
    for (int s = 0; s < S; s++)
      if (sm_cfg_two_port(s) == 0 && (slot < 0 || sm_cfg_words(s) < sm_cfg_words(slot))) slot = s;
    r = 0;
    for (int k = 1; k < R; k++) if (sm_cfg_rom_words(k) < sm_cfg_rom_words(r)) r = k;
    if (slot < 0) fail("abort_request needs a single-port slot");
    else req_abort_sweep(1'b0, slot);
    req_abort_sweep(1'b1, r);
  endtask

  task automatic test_rom_abort();
    int r;
    int reads_at_abort;
    r = R - 1;

    // in the middle of a pass: nothing compared, no fail bit
    u_rom.add_fault(r, 0, 0);
    rom_prepare(4, 40, 100);
    rom_start('0, R'(1) << r);
    wait (u_rom.reads[r] == 20);
    u_rom.stopped = 1'b1;
    write_ok(SM_REG_TE_CTRL, 32'h2);
    reads_at_abort = u_rom.reads[r];
    wait_idle(20000, "ROM abort mid pass");
    check_rom_run('0, R'(1) << r, '0, 1'b1, "ROM abort mid pass");
    if (u_rom.reads[r] > reads_at_abort) fail("ROM read after the ABORT");
    if (u_rom.fails[r] != 0 || u_rom.compares[r] != 0) fail("aborted pass compared");

    // after the last read: the stream is compared and fails
    rom_prepare(1, 300, 100);
    rom_start('0, R'(1) << r);
    wait (u_rom.reads[r] == stream_words(r));
    u_rom.stopped = 1'b1;
    write_ok(SM_REG_TE_CTRL, 32'h2);
    wait_idle(20000, "ROM abort after the last read");
    check_rom_run('0, R'(1) << r, '0, 1'b1, "ROM abort after the last read");
    if (u_rom.compares[r] != 1) fail("whole stream not compared after ABORT");
    expect_reg(SM_REG_TE_FAIL_ADDR, rom_fail_addr(r), "TE_FAIL_ADDR after ABORT");

    // in a hold, before the next read
    hold_permille = 300;
    holds         = 0;
    rom_prepare(1, 20, 100);
    rom_start('0, R'(1) << r);
    wait (holds > 2);
    u_rom.stopped = 1'b1;
    write_ok(SM_REG_TE_CTRL, 32'h2);
    wait_idle(20000, "ROM abort in hold");
    check_rom_run('0, R'(1) << r, '0, 1'b1, "ROM abort in hold");
    hold_permille = 0;
    foreach (u_rom.faults[k]) u_rom.faults[k].delete();
  endtask

  task automatic test_rom_qtimeout();
    logic [C-1:0] timed;
    timed         = C'(1) << S;
    qtimeout_mask = timed;
    rom_prepare(16, 16, 100);
    rom_start(S'(1) << 14, '1);
    wait_idle(1500000, "ROM timeout");
    check_rom_run(S'(1) << 14, '1, timed, 1'b0, "ROM timeout");

    // every memory timed out: the status names the last ROM
    timed         = (C'(1) << 9) | (C'(1) << (C - 1));
    qtimeout_mask = timed;
    rom_prepare(16, 16, 100);
    rom_start(S'(1) << 9, R'(1) << (R - 1));
    wait_idle(40000, "all timed out");
    check_rom_run(S'(1) << 9, R'(1) << (R - 1), timed, 1'b0, "all timed out");
    qtimeout_mask = '0;
  endtask

  // ==========================================================================
  // START rules and status
  // ==========================================================================
  task automatic test_rom_start_rules();
    int starts;

    rom_prepare(8, 64, 100);
    starts = start_pulses;
    rom_te_slots = '0;
    write_ok(SM_REG_TE_SLOTS, 32'd0);
    refused("both lists empty");

    rom_te_slots = R'(1);
    rom_enable   = ~R'(1);
    refused("ROM not enabled");
    write_ok(SM_REG_TE_SLOTS, 32'h200);
    refused("RAM listed, ROM not enabled");
    rom_enable = '1;

    budget = 8'd1;
    rom_weight[3:0] = 4'd2;
    write_ok(SM_REG_TE_SLOTS, 32'd0);
    refused("ROM heavier than BUDGET");
    rom_weight[3:0] = 4'd1;
    write_ok(SM_REG_TE_SLOTS, 32'h200);
    slot_weight[9*4+:4] = 4'd1;
    budget = 8'd1;
    write_err(SM_REG_TE_CTRL, 32'h31, 1'b1, "PORT 3 with a ROM");

    if (start_pulses != starts) fail("TE START pulse on a refused START");
    budget      = 8'd16;
    slot_weight = '0;
    for (int s = 0; s < S; s++) slot_weight[s*4+:4] = 4'(1 + s % 3);
    for (int r = 0; r < R; r++) rom_weight[r*4+:4] = 4'(1 + r % 3);

    // a ROM alone is accepted, with one TE START pulse
    rom_start('0, R'(1));
    if (start_pulses != starts + 1) fail($sformatf("%0d TE START pulses", start_pulses - starts));
    write_err(SM_REG_TE_CTRL, 32'h1, 1'b1, "START while busy");
    wait_idle(1500000, "ROM alone");
    check_rom_run('0, R'(1), '0, 1'b0, "ROM alone");
    if (start_pulses != starts + 1) fail("TE START pulse while busy");
  endtask

  // TE_STATUS names the ROM of the live session, and its request carries the
  // candidate index.
  task automatic test_rom_status();
    logic [31:0] status;
    int          r;
    r = R - 1;
    rom_prepare(1, 50, 100);
    rom_start(S'(1) << 12, R'(1) << r);
    wait (sess_req && int'(sess_slot) == S + r && sess_grant);
    repeat (20) @(negedge clk);
    read_reg(SM_REG_TE_STATUS, status);
    if (status[12:8] !== {1'b1, 4'(r)} || status[4:0] !== 5'b10001)
      fail($sformatf("TE_STATUS %h in the pass of ROM %0d", status, r));
    wait_idle(400000, "ROM status");
    check_rom_run(S'(1) << 12, R'(1) << r, '0, 1'b0, "ROM status");
  endtask

  // ==========================================================================
  // Core reset in a pass
  // ==========================================================================
  task automatic test_rom_reset();
    int r;
    r = R - 1;
    u_rom.add_fault(r, 9, 0);
    rom_prepare(8, 64, 100);
    rom_start('0, R'(1) << r);
    wait (u_rom.reads[r] == 30);
    #(PERIOD * 0.3);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (busy || sess_req || dir_req != '0 || rom_sig_cmp != '0) fail("engine active in reset");
    rst_n = 1'b1;
    @(negedge clk);
    expect_reg(SM_REG_TE_STATUS, 32'h0, "TE_STATUS after reset");
    expect_reg(SM_REG_TE_FAIL_ADDR, 32'h0, "TE_FAIL_ADDR after reset");
    if (u_rom.compares[r] != 0 || u_rom.fails[r] != 0) fail("a pass cut by reset was compared");
    if (done_events != done_before) fail("TE_DONE on a core reset");
    foreach (u_rom.faults[k]) u_rom.faults[k].delete();

    // the next pass starts its signature afresh and passes
    rom_prepare(8, 64, 100);
    rom_start('0, R'(1) << r);
    wait_idle(400000, "ROM pass after reset");
    check_rom_run('0, R'(1) << r, '0, 1'b0, "ROM pass after reset");
  endtask

  // ==========================================================================
  // Compare results of other ROMs
  // ==========================================================================
  // The other ROMs raise done and fail at random through every pass and on
  // every cycle from the last read to the cycle after the own result. Only a
  // pass's own compare may fail it.
  task automatic rom_stray_run(input logic [R-1:0] roms, input int fault_rom, input string what);
    int total;
    foreach (u_rom.faults[k]) u_rom.faults[k].delete();
    if (fault_rom >= 0) u_rom.add_fault(fault_rom, 2, 0);
    rom_prepare(8, 16, 100);
    u_rom.stray_pct    = 25;
    u_rom.stray_window = 1'b1;
    rom_start('0, roms);
    wait_idle(1500000, what);
    u_rom.stray_pct    = 0;
    u_rom.stray_window = 1'b0;
    check_rom_run('0, roms, '0, 1'b0, what);
    total = 0;
    foreach (u_rom.strays[r]) total += u_rom.strays[r];
    if (total < 100) fail($sformatf("%s: only %0d stray results driven", what, total));
  endtask

  task automatic test_rom_stray();
    int r;
    r = R - 1;
    if (R < 2) begin
      fail("rom_stray needs two ROMs");
      return;
    end

    rom_stray_run(R'(1) << r, -1, "clean pass among stray fails");
    rom_stray_run(R'(1) << r, r, "failing pass among stray fails");
    rom_stray_run('1, -1, "clean passes among stray fails");
    rom_stray_run('1, r, "last ROM fails among stray fails");
    rom_stray_run('1, 0, "first ROM fails among stray fails");
    foreach (u_rom.faults[k]) u_rom.faults[k].delete();
  endtask
