// ============================================================================
// tests.svh : in-field engine unit tests
// ============================================================================

  localparam logic [S-1:0] SMALL_SLOTS = (S'(1) << 9) | (S'(1) << 12) | (S'(1) << 14);

  // ==========================================================================
  // Port selection and plain runs
  // ==========================================================================
  task automatic test_basic();
    expect_reg(SM_REG_TE_SHARE, 32'h0040_0008, "TE_SHARE reset value");
    expect_reg(SM_REG_TE_STATUS, 32'd0, "TE_STATUS reset value");
    prepare(0, 8, 64, 100);
    start(SMALL_SLOTS, 0);
    expect_reg(SM_REG_TE_CTRL, 32'd0, "TE_CTRL reads PORT only");
    wait_idle(200000, "basic");
    check_run(SMALL_SLOTS, '0, 1'b1, 1'b0, "basic");
    if (sess_dones - sess_before != 3) fail($sformatf("%0d sessions", sess_dones - sess_before));
  endtask

  task automatic test_ports();
    prepare(1, 4, 20, 100);
    start(SMALL_SLOTS | (S'(1) << 5), 1);
    expect_reg(SM_REG_TE_CTRL, 32'h10, "TE_CTRL.PORT B");
    wait_idle(400000, "port B");
    check_run(SMALL_SLOTS | (S'(1) << 5), '0, 1'b1, 1'b0, "port B");

    prepare(2, 16, 16, 80);
    start(SMALL_SLOTS, 2);
    wait_idle(400000, "alternating");
    check_run(SMALL_SLOTS, '0, 1'b1, 1'b0, "alternating");
  endtask

  // ==========================================================================
  // Share of the port
  // ==========================================================================
  task automatic test_share_exact();
    int n_list [7] = '{1, 1, 2, 3, 5, 16, 16};
    int w_list [7] = '{1, 16, 40, 9, 100, 16, 600};
    for (int k = 0; k < 7; k++) begin
      prepare(0, n_list[k], w_list[k], 100);
      u_collar.exact_check = 1'b1;
      start(S'(1) << 12, 0);
      wait_idle(300000, "share");
      check_run(S'(1) << 12, '0, 1'b1, 1'b0, $sformatf("share %0d in %0d", n_list[k], w_list[k]));
      u_collar.exact_check = 1'b0;
    end
    if (u_collar.shared_takes == 0) fail("no take waited for the share");

    // a run started at once after another keeps clear of its last takes
    grant_delay_min = 1;
    grant_delay_max = 1;
    prepare(0, 16, 16, 100);
    start(S'(1) << 12, 0);
    wait_idle(300000, "first of two runs");
    check_run(S'(1) << 12, '0, 1'b1, 1'b0, "first of two runs");
    begin
      longint last_take;
      last_take = u_collar.last_take;
      prepare(0, 1, 1023, 100);
      start(S'(1) << 9, 0);
      wait (u_collar.takes > 0);
      if (u_collar.take_times[u_collar.take_times.size() - 1] < last_take + 1023)
        fail($sformatf("first take %0d cycles after the previous run's last",
                       u_collar.take_times[u_collar.take_times.size() - 1] - last_take));
    end
    wait_idle(600000, "second of two runs");
    check_run(S'(1) << 9, '0, 1'b1, 1'b0, "second of two runs");
    grant_delay_max = 8;
  endtask

  task automatic test_share_ready();
    for (int k = 0; k < 4; k++) begin
      int n;
      int w;
      n = $urandom_range(1, 16);
      w = $urandom_range(n, (k == 3) ? 1023 : 3 * n + 4);
      prepare($urandom_range(0, 2), n, w, $urandom_range(20, 90));
      start(S'(1) << 9 | S'(1) << 12, run_port);
      wait_idle(2000000, "share with ready");
      check_run(S'(1) << 9 | S'(1) << 12, '0, 1'b1, 1'b0, $sformatf("share %0d in %0d", n, w));
    end
  endtask

  // ==========================================================================
  // Check compare and fail reporting
  // ==========================================================================
  task automatic plant_faults();
    u_collar.clear_faults();
    u_collar.add_fault(9, 3, 5, 1'b1);
    u_collar.add_fault(9, 50, 23, 1'b0);
    u_collar.add_fault(9, 50, 0, 1'b1);
    u_collar.add_fault(9, 51, 30, 1'b1);     // above the 24-bit width, never seen
    u_collar.add_fault(12, 63, 11, 1'b0);
    u_collar.add_fault(14, 0, 17, 1'b1);
    u_collar.add_fault(14, 77, 2, 1'b0);
    u_collar.add_fault(14, 77, 9, 1'b1);
    u_collar.add_fault(14, 77, 16, 1'b1);
  endtask

  task automatic test_fail_report();
    plant_faults();
    prepare(2, 16, 16, 100);
    start(SMALL_SLOTS, 2);
    wait_idle(400000, "fail report");
    check_run(SMALL_SLOTS, '0, 1'b1, 1'b0, "fail report");

    // a new START clears the fail state, and LOG_EN clear writes no record
    log_en = 1'b0;
    u_collar.clear_faults();
    u_collar.add_fault(14, 100, 4, 1'b1);
    prepare(1, 16, 16, 100);
    start(S'(1) << 12 | S'(1) << 14, 1);
    expect_reg(SM_REG_TE_FAIL, 32'd0, "TE_FAIL cleared by START");
    wait_idle(400000, "fail without log");
    check_run(S'(1) << 12 | S'(1) << 14, '0, 1'b0, 1'b0, "fail without log");
    log_en = 1'b1;
  endtask

  task automatic test_fail_stall();
    plant_faults();
    for (int a = 20; a < 26; a++) u_collar.add_fault(12, a, a - 18, 1'b1);
    rec_pct = 2;
    prepare(0, 16, 16, 100);
    start(SMALL_SLOTS, 0);
    wait_idle(400000, "record stall");
    check_run(SMALL_SLOTS, '0, 1'b1, 1'b0, "record stall");
    rec_pct = 100;

    // FIFO_CLR drops a record that waits
    u_collar.clear_faults();
    u_collar.add_fault(12, 10, 1, 1'b1);
    rec_pct = 0;
    prepare(0, 16, 16, 100);
    start(S'(1) << 12, 0);
    wait (rec_valid);
    repeat (40) @(negedge clk);
    if (!busy) fail("run ended with its record waiting");
    fifo_clr = 1'b1;
    @(negedge clk);
    fifo_clr = 1'b0;
    rec_pct = 100;
    wait_idle(100000, "record dropped");
    if (records.size() != 0) fail("record taken after FIFO_CLR");
  endtask

  // ==========================================================================
  // ABORT and HOLD
  // ==========================================================================
  task automatic test_abort();
    logic [31:0] status;
    int          arms_at_abort;

    // in the middle of a word
    prepare(0, 2, 24, 100);
    start(S'(1) << 7 | S'(1) << 12, 0);
    wait (u_collar.arm_takes == 10);
    @(negedge clk);
    if (u_collar.next_op[7] == 0) fail("abort test: no word in flight");
    write_ok(SM_REG_TE_CTRL, 32'h2);
    arms_at_abort = u_collar.arm_takes;
    wait_idle(20000, "abort mid word");
    check_run(S'(1) << 7 | S'(1) << 12, '0, 1'b1, 1'b1, "abort mid word");
    if (u_collar.arm_takes != arms_at_abort) fail("ARM after ABORT");
    if (sess_dones - sess_before != 1) fail("abort mid word: no session end");

    // while the grant is awaited
    grant_delay_min = 400;
    grant_delay_max = 400;
    prepare(0, 8, 64, 100);
    start(S'(1) << 9, 0);
    repeat (3) @(negedge clk);
    if (!sess_req) fail("no request");
    write_ok(SM_REG_TE_CTRL, 32'h2);
    wait_idle(20000, "abort before grant");
    check_run(S'(1) << 9, '0, 1'b1, 1'b1, "abort before grant");
    if (u_collar.takes != 0) fail("take after ABORT before grant");
    grant_delay_min = 1;
    grant_delay_max = 8;

    // granted, but the collar never takes the ARM
    prepare(0, 8, 64, 0);
    start(S'(1) << 12, 0);
    wait (sess_grant && dir_req != '0);
    repeat (20) @(negedge clk);
    write_ok(SM_REG_TE_CTRL, 32'h2);
    wait_idle(20000, "abort before the ARM is taken");
    check_run(S'(1) << 12, '0, 1'b1, 1'b1, "abort before the ARM is taken");
    if (u_collar.takes != 0) fail("take with the port never ready");
    u_collar.ready_pct = 100;

    // while idle: no effect and no error
    write_err(SM_REG_TE_CTRL, 32'h2, 1'b0, "ABORT while idle");
    read_reg(SM_REG_TE_STATUS, status);
    if (status[4:0] !== 5'b01010) fail($sformatf("TE_STATUS %h after idle ABORT", status));
  endtask

  task automatic test_hold();
    hold_permille = 20;
    prepare(2, 2, 30, 100);
    start(SMALL_SLOTS, 2);
    wait_idle(2000000, "hold");
    check_run(SMALL_SLOTS, '0, 1'b1, 1'b0, "hold");
    if (holds < 10) fail($sformatf("only %0d holds", holds));
    $display("holds %0d, longest wait for the idle word %0d cycles", holds, hold_worst);

    // ABORT during a hold
    prepare(0, 1, 40, 100);
    hold_permille = 200;
    holds         = 0;
    start(S'(1) << 7, 0);
    wait (holds > 3);
    write_ok(SM_REG_TE_CTRL, 32'h2);
    wait_idle(20000, "abort in hold");
    check_run(S'(1) << 7, '0, 1'b1, 1'b1, "abort in hold");
    hold_permille = 0;
  endtask

  // ==========================================================================
  // Owner timeout
  // ==========================================================================
  task automatic test_qtimeout();
    qtimeout_mask = S'(1) << 12;
    prepare(0, 16, 16, 100);
    start(SMALL_SLOTS, 0);
    wait_idle(400000, "timeout");
    check_run(SMALL_SLOTS, S'(1) << 12, 1'b1, 1'b0, "timeout");

    qtimeout_mask = S'(1) << 9 | S'(1) << 14;
    prepare(0, 16, 16, 100);
    start(S'(1) << 9 | S'(1) << 14, 0);
    wait_idle(40000, "every memory timed out");
    check_run(S'(1) << 9 | S'(1) << 14, S'(1) << 9 | S'(1) << 14, 1'b1, 1'b0, "all timed out");
    qtimeout_mask = '0;
  endtask

  // ==========================================================================
  // START refusals and register rules
  // ==========================================================================
  task automatic refused(input string what);
    logic [31:0] status;
    write_err(SM_REG_TE_CTRL, 32'h1, 1'b1, what);
    repeat (3) @(negedge clk);
    read_reg(SM_REG_TE_STATUS, status);
    if (status[0] || sess_req) fail($sformatf("%s: the run started", what));
  endtask

  task automatic test_start_refusal();
    logic [31:0] value;

    // a failing run first, so that the clear on START shows
    u_collar.clear_faults();
    u_collar.add_fault(12, 5, 3, 1'b1);
    prepare(0, 16, 16, 100);
    start(S'(1) << 12, 0);
    wait_idle(100000, "setup run");
    read_reg(SM_REG_TE_FAIL, value);
    if (value !== 32'h1000) fail("setup run found no fail");

    write_ok(SM_REG_TE_SLOTS, 32'h1000);
    march_busy = 1'b1;      refused("STATUS.BUSY");      march_busy = 1'b0;
    testmode_en = 1'b1;     refused("TESTMODE.EN");      testmode_en = 1'b0;
    repair_loading = 1'b1;  refused("LOADING");          repair_loading = 1'b0;
    repair_busy = 1'b1;     refused("REPAIR BUSY");      repair_busy = 1'b0;

    write_ok(SM_REG_TE_SLOTS, 32'h0);
    refused("TE_SLOTS zero");
    write_ok(SM_REG_TE_SLOTS, 32'h1200);
    slot_enable[9] = 1'b0;  refused("memory not enabled"); slot_enable[9] = 1'b1;
    budget = 8'd1;
    slot_weight[9*4+:4] = 4'd2;
    refused("weight above BUDGET");
    budget = 8'd2;
    write_ok(SM_REG_TE_SHARE, {6'd0, 10'd64, 11'd0, 5'd0});
    refused("N zero");
    write_ok(SM_REG_TE_SHARE, {6'd0, 10'd64, 11'd0, 5'd17});
    refused("N 17");
    write_ok(SM_REG_TE_SHARE, {6'd0, 10'd7, 11'd0, 5'd8});
    refused("W below N");
    write_ok(SM_REG_TE_SHARE, {6'd0, 10'd8, 11'd0, 5'd8});
    write_err(SM_REG_TE_CTRL, 32'h31, 1'b1, "PORT 3");
    expect_reg(SM_REG_TE_CTRL, 32'h0, "PORT after a refused write");
    write_err(SM_REG_TE_CTRL, 32'h3, 1'b1, "START with ABORT");
    write_err(SM_REG_TE_CTRL, 32'h1, 1'b0, "START without lanes", 4'h0);
    write_err(SM_REG_TE_CTRL, 32'h1, 1'b0, "START in a disabled lane", 4'hE);
    read_reg(SM_REG_TE_STATUS, value);
    if (value[0]) fail("START in a disabled lane started a run");

    // read-only, unmapped and empty writes
    write_err(SM_REG_TE_STATUS, 32'h1, 1'b1, "write to TE_STATUS");
    write_err(SM_REG_TE_FAIL, 32'h1, 1'b1, "write to TE_FAIL");
    write_err(SM_REG_TE_FAIL_ADDR, 32'h1, 1'b1, "write to TE_FAIL_ADDR");
    write_err(SM_REG_TE_QTIMED, 32'h1, 1'b1, "write to TE_QTIMED");
    write_err(12'h25C, 32'h1, 1'b1, "write to 0x25C");
    write_err(12'h27C, 32'h0, 1'b0, "write without lanes to 0x27C", 4'h0);
    begin
      logic [31:0] rdata;
      bit          err;
      reg_access(1'b0, 12'h260, 32'd0, 4'h0, rdata, err);
      if (!err || rdata !== 0) fail("read of 0x260 not refused");
    end

    // TE_SHARE by byte lanes
    write_err(SM_REG_TE_SHARE, 32'h0123_0004, 1'b0, "TE_SHARE low lane", 4'h1);
    expect_reg(SM_REG_TE_SHARE, 32'h0008_0004, "TE_SHARE after the low lane");
    write_err(SM_REG_TE_SHARE, 32'h0123_0004, 1'b0, "TE_SHARE high lanes", 4'hC);
    expect_reg(SM_REG_TE_SHARE, 32'h0123_0004, "TE_SHARE after the high lanes");
    write_ok(SM_REG_TE_SHARE, 32'hFFFF_FFFF);
    expect_reg(SM_REG_TE_SHARE, 32'h03FF_001F, "TE_SHARE fields");

    // accepted START clears the fail state; T registers refuse writes while busy.
    // Memory 9 weighs exactly BUDGET, which is allowed.
    grant_delay_max = 300;
    prepare(0, 16, 16, 100);
    write_ok(SM_REG_TE_SLOTS, 32'h1200);
    write_ok(SM_REG_TE_CTRL, 32'h1);
    expect_reg(SM_REG_TE_FAIL, 32'h0, "TE_FAIL after START");
    expect_reg(SM_REG_TE_FAIL_ADDR, 32'h0, "TE_FAIL_ADDR after START");
    expect_reg(SM_REG_TE_STATUS, 32'h0000_0901, "TE_STATUS after START");
    write_err(SM_REG_TE_SHARE, 32'h0040_0008, 1'b1, "TE_SHARE while busy");
    write_err(SM_REG_TE_SLOTS, 32'h0001, 1'b1, "TE_SLOTS while busy");
    write_err(SM_REG_TE_CTRL, 32'h1, 1'b1, "START while busy");
    expect_reg(SM_REG_TE_SLOTS, 32'h1200, "TE_SLOTS kept");
    grant_delay_max = 8;
    wait_idle(100000, "run after refusals");
    check_run(S'(1) << 9 | S'(1) << 12, '0, 1'b1, 1'b0, "run after refusals");
  endtask

  // ==========================================================================
  // Every memory, and a core reset in a run
  // ==========================================================================
  task automatic test_all_slots();
    u_collar.clear_faults();
    for (int s = 0; s < S; s++) begin
      if ($urandom_range(0, 1) == 0)
        u_collar.add_fault(s, $urandom_range(0, sm_cfg_words(s) - 1),
                           $urandom_range(0, sm_cfg_width(s) - 1), 1'($urandom));
    end
    prepare(2, 16, 16, 100);
    start('1, 2);
    wait_idle(3000000, "every memory");
    check_run('1, '0, 1'b1, 1'b0, "every memory");
  endtask

  task automatic test_reset_run();
    prepare(0, 8, 64, 100);
    start(SMALL_SLOTS, 0);
    repeat (500) @(negedge clk);
    #(PERIOD * 0.3);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (busy || sess_req || dir_req != '0 || rec_valid || alarm) fail("engine active in reset");
    rst_n = 1'b1;
    @(negedge clk);
    expect_reg(SM_REG_TE_STATUS, 32'h0, "TE_STATUS after reset");
    expect_reg(SM_REG_TE_SHARE, 32'h0040_0008, "TE_SHARE after reset");
    expect_reg(SM_REG_TE_SLOTS, 32'h0, "TE_SLOTS after reset");
    if (done_events != done_before) fail("TE_DONE on a core reset");

    // the collar keeps the interrupted word; the model restores it, as the collar would
    for (int s = 0; s < S; s++) begin
      if (u_collar.next_op[s] != 0) begin
        u_collar.mem[s][u_collar.next_addr[s]] = u_collar.saved[s];
        u_collar.next_op[s] = 0;
      end
    end
    prepare(1, 8, 64, 100);
    start(SMALL_SLOTS, 1);
    wait_idle(400000, "run after reset");
    check_run(SMALL_SLOTS, '0, 1'b1, 1'b0, "run after reset");
  endtask

  // ==========================================================================
  // Share window from power-on
  // ==========================================================================
  // Takes are issued whenever the window allows one, and every take is
  // checked against the rule of at most N takes in any W cycles.
  task automatic test_share_alone();
    int n_list [4] = '{4, 3, 1, 7};
    int w_list [4] = '{20, 9, 5, 30};
    for (int k = 0; k < 4; k++) begin
      int times[$];
      alone_n = SM_TE_N_W'(n_list[k]);
      alone_w = SM_TE_WIN_W'(w_list[k]);
      if (k != 0) u_clock.pulse_low(rst_n, 2);

      for (int t = 0; t < 10 * w_list[k]; t++) begin
        @(negedge clk);
        alone_take = alone_allow;
        if (alone_allow) begin
          int recent = 0;
          times.push_back(t);
          foreach (times[i]) if (times[i] > t - w_list[k]) recent++;
          if (recent > n_list[k])
            fail($sformatf("share alone N=%0d W=%0d: %0d takes in the last %0d cycles at %0d",
                           n_list[k], w_list[k], recent, w_list[k], t));
        end
      end
      @(negedge clk);
      alone_take = 1'b0;

      if (times.size() < n_list[k])
        fail($sformatf("share alone N=%0d W=%0d: only %0d takes", n_list[k], w_list[k],
                       times.size()));
    end
  endtask

  // ==========================================================================
  // Record registers
  // ==========================================================================
  // Failing and passing words mixed at the peak while the FIFO takes nothing,
  // so the next ARM must wait on both the pending compare and the last
  // word's own record. Every record must still arrive once and in order.
  task automatic test_record_rule();
    int pattern [12] = '{10, 12, 13, 20, 21, 22, 30, 33, 34, 40, 42, 43};
    u_collar.clear_faults();
    foreach (pattern[k]) u_collar.add_fault(12, pattern[k], k % 7, 1'b1);
    rec_pct = 0;
    prepare(0, 16, 16, 100);
    start(S'(1) << 12, 0);
    repeat (3000) @(negedge clk);
    if (!busy) fail("run ended while the FIFO took no record");
    rec_pct = 3;
    wait_idle(300000, "record rule");
    check_run(S'(1) << 12, '0, 1'b1, 1'b0, "record rule");
    rec_pct = 100;
  endtask

  // ==========================================================================
  // Peak rate
  // ==========================================================================
  // One word every 11 cycles while the share allows it. At or above the peak
  // every ARM follows the one before by 11 cycles. Below it, a window of W
  // cycles holds as many words as the share has room for, N/4 of them.
  task automatic test_peak();
    int n_list [6] = '{16, 4, 8, 1, 8, 16};
    int w_list [6] = '{16, 11, 22, 1, 64, 64};
    int slot;
    slot = 12;
    for (int k = 0; k < 6; k++) begin
      int step;
      int span;
      int bad;
      bit at_peak;
      at_peak = (k < 4);
      step    = at_peak ? 1 : n_list[k] / 4;
      span    = at_peak ? 11 : w_list[k];
      grant_delay_min = 1;
      grant_delay_max = 1;
      prepare(0, n_list[k], w_list[k], 100);
      start(S'(1) << slot, 0);
      wait_idle(300000, "peak");
      check_run(S'(1) << slot, '0, 1'b1, 1'b0, $sformatf("share %0d in %0d", n_list[k], w_list[k]));
      if (u_collar.arm_times.size() != sm_cfg_words(slot))
        fail($sformatf("share %0d in %0d: %0d ARMs for %0d words", n_list[k], w_list[k],
                       u_collar.arm_times.size(), sm_cfg_words(slot)));
      bad = 0;
      for (int i = 0; i + step < u_collar.arm_times.size(); i++) begin
        if (u_collar.arm_times[i+step] - u_collar.arm_times[i] != span) begin
          bad++;
          if (bad <= 3)
            fail($sformatf("share %0d in %0d: ARM %0d at %0d, ARM %0d at %0d, expected %0d apart",
                           n_list[k], w_list[k], i, u_collar.arm_times[i], i + step,
                           u_collar.arm_times[i+step], span));
        end
      end
      $display("share %0d in %0d: %0d words, first ARM to last ARM %0d cycles", n_list[k], w_list[k],
               u_collar.arm_times.size(),
               u_collar.arm_times[u_collar.arm_times.size()-1] - u_collar.arm_times[0]);
    end
    grant_delay_max = 8;
  endtask

  task automatic run_test(input string name);
    case (name)
      "basic":         test_basic();
      "ports":         test_ports();
      "share_exact":   test_share_exact();
      "share_ready":   test_share_ready();
      "fail_report":   test_fail_report();
      "fail_stall":    test_fail_stall();
      "abort":         test_abort();
      "hold":          test_hold();
      "qtimeout":      test_qtimeout();
      "start_refusal": test_start_refusal();
      "all_slots":     test_all_slots();
      "reset_run":     test_reset_run();
      "share_alone":   test_share_alone();
      "peak":          test_peak();
      "record_rule":   test_record_rule();
      "rom_basic":     test_rom_basic();
      "rom_share":     test_rom_share();
      "rom_fail":      test_rom_fail();
      "rom_hold":      test_rom_hold();
      "rom_hold_end":  test_rom_hold_end();
      "rom_abort":     test_rom_abort();
      "hold_abort":    test_hold_abort();
      "abort_request": test_abort_request();
      "rom_qtimeout":  test_rom_qtimeout();
      "rom_start":     test_rom_start_rules();
      "rom_status":    test_rom_status();
      "rom_reset":     test_rom_reset();
      "rom_stray":     test_rom_stray();
      default:         fail($sformatf("no test %s", name));
    endcase
  endtask
