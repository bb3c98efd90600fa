// ============================================================================
// tests_cov.svh : commands, counters, locks, test mode and FIFO clear
// ============================================================================

// ============================================================================
// FAIL_CNT saturation
// ============================================================================
// Five failing reads of every word: 81,920 fails saturate at 65,535 on the
// 16,384-word slot, while slots 8 and 12 count 40,960 and 320 exactly.
task automatic cov_fail_cnt_saturate();
  march_cfg_t    c;
  march_model_t  m;
  march_result_t r;
  march_opts_t   o;
  bit [31:0]     prog[$];
  bit [31:0]     data;
  int            slots[3]    = '{0, 8, 12};
  int            expected[3] = '{65535, 40960, 320};

  c          = new();
  m          = new();
  c.parallel = 1'b1;
  c.log_en   = 1'b0;
  prog.push_back(uc("up col w0"));
  prog.push_back(uc("up col r1 r1 r1 r1 r1"));
  c.set_program(prog);
  foreach (c.enable[s]) c.enable[s] = 1'b0;
  foreach (slots[i]) c.enable[slots[i]] = 1'b1;
  march_load(m, 1'b0);
  o = march_default_opts();
  march_execute(c, m, o, r);

  foreach (slots[i]) begin
    reg_read(slot_reg(SM_REG_FAIL_CNT, slots[i]), data);
    tb_check_eq(data, expected[i], $sformatf("FAIL_CNT[%0d]", slots[i]));
  end
  reg_read(SM_REG_SLOT_FAIL, data);
  tb_check_eq(data, 32'h1101, "SLOT_FAIL");
endtask

// ============================================================================
// FIFO_CLR with RESUME
// ============================================================================
// At the first stop the FIFO holds every fail so far, which FIFO_CLR drops in
// the same write that resumes. The records after it are the model's from
// there on, and FAIL_CNT still counts the dropped ones.
task automatic cov_fifo_clr_resume();
  march_cfg_t    c;
  march_model_t  m;
  bit [31:0]     st;
  bit [31:0]     fs;
  bit [31:0]     data;
  bit [31:0]     w0;
  bit [31:0]     w1;
  bit            valid;
  bit            cleared;
  int            taken;
  int            dropped;
  int            stops;
  int            sum;
  longint        t0;
  sm_tb_sb_pkg::slot_status_t seen_status;

  c          = new();
  m          = new();
  c.parallel = 1'b1;
  c.algo     = SM_ALGO_MARCHC;
  c.log_en   = 1'b1;
  c.stop_n   = 3;
  foreach (c.enable[s]) c.enable[s] = (s == 5 || s == 12);
  march_load(m, 1'b1);
  foreach (c.enable[s]) begin
    bit used[int];
    if (!c.enable[s]) continue;
    for (int n = 0; n < 4; n++) begin
      fault_t f;
      if (sm_ref_pkg::draw_fault(sm_ref_pkg::FC_SAF, s, 0, slot_words(s) - 1, 0, 0, used, f)) begin
        march_fault(m, f);
        tb_note($sformatf("fault %s", fault_name(f)));
      end
    end
  end

  march_program(c);
  reg_write(SM_REG_REPAIR_MODE, 32'h0);
  m.run(c);
  march_sb.start(m);
  tb_check(m.recs.size() > 2 * c.stop_n,
           $sformatf("model gives %0d records, more than %0d needed", m.recs.size(), 2 * c.stop_n));

  reg_write(SM_REG_INT_STATUS, 32'hFF);
  reg_write_expect(SM_REG_CTRL, 32'h1 << SM_CMD_START, 1'b0, "START");
  t0      = longint'(cycle);
  taken   = 0;
  dropped = 0;
  stops   = 0;
  cleared = 1'b0;
  forever begin
    reg_read(SM_REG_STATUS, st);
    if (st[SM_ST_DONE] && !st[SM_ST_BUSY]) break;
    if (longint'(cycle) - t0 > 400000) begin
      tb_error($sformatf("run not done after 400000 cycles (status %08h)", st));
      return;
    end
    if (!st[SM_ST_STOPPED]) continue;

    // stopped: every fail so far is counted and waits in the FIFO
    stops++;
    sum = 0;
    for (int s = 0; s < S; s++) begin
      reg_read(slot_reg(SM_REG_FAIL_CNT, s), data);
      sum += data[15:0];
    end
    reg_read(SM_REG_FIFO_STAT, fs);
    tb_check_eq(fs[6:0], sum - taken, $sformatf("FIFO_STAT.LEVEL at stop %0d", stops));
    tb_check(fs[8] == (sum == taken), $sformatf("FIFO_STAT.EMPTY %b at stop %0d", fs[8], stops));
    if (!cleared) begin
      dropped = int'(fs[6:0]);
      tb_check(dropped >= c.stop_n, $sformatf("%0d records at the first stop", dropped));
      taken += dropped;
      march_sb.recs_seen += dropped;
      cleared = 1'b1;
      reg_write(SM_REG_CTRL, (32'h1 << SM_CMD_FIFO_CLR) | (32'h1 << SM_CMD_RESUME));
    end else begin
      forever begin
        status_mon.pop_record(valid, w0, w1);
        if (!valid) break;
        void'(march_sb.check_record(w0, w1));
        taken++;
      end
      reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_RESUME);
    end
  end

  wait_clk(64);
  forever begin
    status_mon.pop_record(valid, w0, w1);
    if (!valid) break;
    void'(march_sb.check_record(w0, w1));
    taken++;
  end
  $display("fifo clear: %0d stops, %0d records dropped, %0d of %0d records in all", stops, dropped,
           taken, m.recs.size());
  tb_check(cleared, "no stop came, so FIFO_CLR was never written");
  tb_check_eq(taken, m.recs.size(), "records dropped and popped");
  reg_read(SM_REG_FIFO_STAT, fs);
  tb_check(fs[8] && !fs[10], $sformatf("FIFO_STAT %08h at the end", fs));
  tb_check(st[SM_ST_PASS] == 1'b0, "PASS with failing memories");
  status_mon.read_status(seen_status);
  march_sb.compare_status(seen_status, march_sb.predicted_status(), " after FIFO_CLR");
endtask

// ============================================================================
// Command registers and byte lanes
// ============================================================================
// A command acts only from an enabled byte lane 0, and a write with every
// strobe low changes nothing and is never refused. The same writes with lane
// 0 enabled show each command acting, and unprivileged ones are refused.
task automatic cov_cmd_strobes();
  bit [31:0]   data;
  bit          ok;
  int unsigned reads;
  int unsigned writes;

  set_slots(16'h1000);
  set_window(0, 15);
  reg_write(SM_REG_MODE, mode_word(1'b1, SM_ALGO_MATS, 1'b0));

  // START
  reg_write_expect(SM_REG_CTRL, 32'h1 << SM_CMD_START, 1'b0, "START, no strobe", 4'h0);
  reg_write_expect(SM_REG_CTRL, 32'h0101_0101, 1'b0, "START, lane 0 off", 4'hE);
  wait_clk(10);
  reg_check(SM_REG_STATUS, 32'h0, "no run from START without lane 0", 32'h3);
  reg_check(SM_REG_SESS_COUNT, 32'h0, "no session from START without lane 0");
  reg_write_expect(SM_REG_CTRL, 32'h1 << SM_CMD_START, 1'b0, "START, lane 0 only", 4'h1);
  wait_done(100000, ok);
  reg_check(SM_REG_STATUS, 32'h6, "run from START in lane 0", 32'h7);
  reg_check(SM_REG_SLOT_DONE, 32'h1000, "SLOT_DONE");

  // two commands are refused only where they act
  reg_write_expect(SM_REG_CTRL, 32'h3, 1'b0, "START and ABORT, no strobe", 4'h0);
  reg_write_expect(SM_REG_CTRL, 32'h3, 1'b1, "START and ABORT", 4'h1);
  reg_check(SM_REG_STATUS, 32'h6, "no run from a refused command", 32'h7);

  // INT_STATUS
  reg_check(SM_REG_INT_STATUS, 32'h1, "INT_STATUS.DONE after the run", 32'h1);
  reg_write_expect(SM_REG_INT_STATUS, 32'hFF, 1'b0, "INT_STATUS, no strobe", 4'h0);
  reg_write_expect(SM_REG_INT_STATUS, 32'hFFFF_FFFF, 1'b0, "INT_STATUS, lane 0 off", 4'hE);
  reg_check(SM_REG_INT_STATUS, 32'h1, "DONE kept without lane 0", 32'h1);
  reg_write_expect(SM_REG_INT_STATUS, 32'h1, 1'b1, "INT_STATUS, unprivileged", 4'hF, 3'b010);
  reg_check(SM_REG_INT_STATUS, 32'h1, "DONE kept after an unprivileged clear", 32'h1);
  reg_write_expect(SM_REG_INT_STATUS, 32'h1, 1'b0, "INT_STATUS, lane 0", 4'h1);
  reg_check(SM_REG_INT_STATUS, 32'h0, "DONE cleared from lane 0", 32'h1);

  // REPAIR_CTRL with two commands
  reg_write_expect(SM_REG_REPAIR_CTRL, 32'h3, 1'b0, "MERGE and PROGRAM, no strobe", 4'h0);
  reg_write_expect(SM_REG_REPAIR_CTRL, 32'h3, 1'b0, "MERGE and PROGRAM, lane 0 off", 4'hE);
  reg_write_expect(SM_REG_REPAIR_CTRL, 32'h3, 1'b1, "MERGE and PROGRAM, lane 0", 4'h1);
  reg_write_expect(SM_REG_REPAIR_CTRL, 32'h2, 1'b1, "PROGRAM, unprivileged", 4'hF, 3'b000);
  wait_clk(20);
  reg_check(SM_REG_REPAIR_STATUS, 32'h02, "no merge or program", 32'h7F);

  // backdoor GO in mission mode
  reads  = mem[12].reads;
  writes = mem[12].writes;
  reg_write(SM_REG_BD_ADDR, 32'h000C_0003);
  reg_write_expect(SM_REG_BD_CMD, 32'h1FF3, 1'b0, "BD_CMD GO, no strobe", 4'h0);
  reg_write_expect(SM_REG_BD_CMD, 32'h1FF3, 1'b0, "BD_CMD GO, lane 0 off", 4'hE);
  reg_write_expect(SM_REG_BD_CMD, 32'h1FF3, 1'b1, "BD_CMD GO in mission mode", 4'hF);
  tb_check(apb.last_waits == 1,
           $sformatf("refused backdoor command ended after %0d wait states", apb.last_waits));
  wait_clk(10);
  tb_check(mem[12].reads == reads && mem[12].writes == writes,
           $sformatf("backdoor reached mem12: %0d reads, %0d writes", mem[12].reads - reads,
                     mem[12].writes - writes));

  // in-field START and PORT
  reg_write(SM_REG_TE_SLOTS, 32'h1000);
  reg_write_expect(SM_REG_TE_CTRL, 32'h21, 1'b0, "TE START, no strobe", 4'h0);
  reg_write_expect(SM_REG_TE_CTRL, 32'h21, 1'b0, "TE START, lane 0 off", 4'hE);
  wait_clk(10);
  reg_check(SM_REG_TE_STATUS, 32'h0, "no in-field run without lane 0");
  reg_check(SM_REG_TE_CTRL, 32'h0, "PORT kept without lane 0");
  tb_check(quiesce_req === '0, $sformatf("quiesce request %04h without an in-field run",
                                         quiesce_req));
  reg_write_expect(SM_REG_TE_CTRL, 32'h21, 1'b1, "TE START, unprivileged", 4'hF, 3'b000);
  wait_clk(10);
  reg_check(SM_REG_TE_STATUS, 32'h0, "no in-field run from an unprivileged START");
  reg_check(SM_REG_TE_CTRL, 32'h0, "PORT kept after an unprivileged write");
  reg_write_expect(SM_REG_TE_CTRL, 32'h20, 1'b0, "TE PORT, lane 0", 4'h1);
  reg_check(SM_REG_TE_CTRL, 32'h20, "PORT written from lane 0");
  reg_write(SM_REG_TE_CTRL, 32'h0);
  reg_write(SM_REG_TE_SLOTS, 32'h0);
endtask

// ============================================================================
// Budget, hold limit and slot configuration locked by either run
// ============================================================================
// Each write changes the register, so a write taken by mistake is seen
task automatic cov_lt_writes(bit expect_err, string what);
  bit [11:0] addrs[$];
  bit [31:0] values[$];
  bit [31:0] masks[$];
  addrs  = '{SM_REG_BUDGET, SM_REG_HOLD_LIMIT, slot_reg(SM_REG_SLOT_CFG, 0),
             slot_reg(SM_REG_SLOT_CFG, 8), slot_reg(SM_REG_SLOT_CFG, 15)};
  values = '{32'h40, 32'h1234, 32'h0000_0135, 32'h0000_0127, 32'h0000_00F3};
  masks  = '{32'hFF, 32'hFF_FFFF, 32'h1FF, 32'h1FF, 32'h1FF};
  foreach (addrs[i]) begin
    bit [31:0] held;
    reg_read(addrs[i], held);
    reg_write_expect(addrs[i], values[i], expect_err, $sformatf("%s: write to 0x%03h", what, addrs[i]));
    reg_check(addrs[i], expect_err ? held : values[i] & masks[i],
              $sformatf("%s: 0x%03h after the write", what, addrs[i]));
  end
endtask

task automatic cov_lt_defaults();
  reg_write(SM_REG_BUDGET, 32'hFF);
  reg_write(SM_REG_HOLD_LIMIT, 32'h0);
  set_slots(16'hFFFF);
endtask

task automatic cov_lock_lt();
  bit [31:0] data;
  int        count;

  // in-field run on slot 8, long enough for every write
  set_slots(16'hFFFF);
  owner[8].expect_mode = 1'b1;
  reg_write(SM_REG_TE_SLOTS, 32'h1 << 8);
  reg_write_expect(SM_REG_TE_CTRL, 32'h1 << SM_TE_CTRL_START, 1'b0, "in-field START");
  reg_check(SM_REG_TE_STATUS, 32'h1, "in-field run busy", 32'h1);
  reg_check(SM_REG_STATUS, 32'h0, "no March run", 32'h1);
  cov_lt_writes(1'b1, "in-field run");
  reg_check(SM_REG_TE_STATUS, 32'h1, "in-field run still busy after the writes", 32'h1);
  reg_write(SM_REG_TE_CTRL, 32'h1 << SM_TE_CTRL_ABORT);
  count = 0;
  do begin
    reg_read(SM_REG_TE_STATUS, data);
    count++;
  end while (data[0] && count < 5000);
  tb_check(!data[0], "in-field run ended on ABORT");
  wait (quiesce_req[8] === 1'b0);
  owner[8].expect_mode = 1'b0;
  cov_lt_writes(1'b0, "after the in-field run");
  cov_lt_defaults();

  // March run
  long_run_start();
  wait_status_bit(SM_ST_BUSY, 1'b1, 50, "run start");
  cov_lt_writes(1'b1, "March run");
  reg_check(SM_REG_STATUS, 32'h1, "March run still busy after the writes", 32'h1);
  abort_run();
  cov_lt_writes(1'b0, "after the March run");
  cov_lt_defaults();
endtask

// ============================================================================
// Test mode: timeout, retry, another slot, and the in-field run first
// ============================================================================
// Cycles until quiesce_req of a slot reaches a level, -1 past the limit
task automatic cov_wait_qreq(int slot, bit level, int limit, output int cycles);
  cycles = 0;
  while (quiesce_req[slot] !== level && cycles <= limit) begin
    wait_clk(1);
    cycles++;
  end
  if (quiesce_req[slot] !== level) cycles = -1;
endtask

task automatic cov_testmode_retry();
  bit [31:0] data;
  int        cycles;
  int        qtimeout = 64;

  // an owner that never acknowledges is dropped after QTIMEOUT cycles
  reg_write(SM_REG_QTIMEOUT, 32'(qtimeout));
  owner[5].never_ack = 1'b1;
  reg_write(SM_REG_TESTMODE, 32'h100 | 32'd5);
  cov_wait_qreq(5, 1'b1, 20, cycles);
  tb_check(cycles >= 0, "test-mode request of slot 5 raised");
  cov_wait_qreq(5, 1'b0, 4 * qtimeout, cycles);
  tb_check(cycles >= qtimeout - 1 && cycles <= qtimeout + 2,
           $sformatf("test-mode request dropped after %0d cycles, QTIMEOUT %0d", cycles, qtimeout));
  reg_check(SM_REG_QTIMED, 32'h20, "QTIMED after the test-mode timeout");
  reg_check(SM_REG_STATUS, 32'h0, "no TESTMODE_ACTIVE after the timeout", 32'h100);
  cov_wait_qreq(5, 1'b1, 200, cycles);
  tb_check(cycles < 0, "test-mode request raised again without a new write");

  // EN = 0 and then EN = 1 retries
  owner[5].never_ack = 1'b0;
  reg_write(SM_REG_TESTMODE, 32'd5);
  reg_write(SM_REG_TESTMODE, 32'h100 | 32'd5);
  cov_wait_qreq(5, 1'b1, 20, cycles);
  tb_check(cycles >= 0, "test-mode request of slot 5 raised on the retry");
  tb_check(quiesce_mode[5] === 1'b0, "test-mode request is destructive");
  wait_status_bit(8, 1'b1, 200, "test mode of slot 5 after the retry");

  // another slot: the first request falls and the new one rises
  reg_write(SM_REG_TESTMODE, 32'h100 | 32'd6);
  cov_wait_qreq(5, 1'b0, 40, cycles);
  tb_check(cycles >= 0, "slot 5 request dropped when slot 6 is selected");
  cov_wait_qreq(6, 1'b1, 40, cycles);
  tb_check(cycles >= 0, "slot 6 request raised when selected");
  wait_status_bit(8, 1'b1, 200, "test mode of slot 6");
  reg_write(SM_REG_TESTMODE, 32'd6);
  wait_status_bit(8, 1'b0, 200, "test mode off");
  cov_wait_qreq(6, 1'b0, 40, cycles);
  tb_check(cycles >= 0, "slot 6 request dropped on EN = 0");

  // while an in-field run is busy the request waits for its end
  set_slots(16'hFFFF);
  owner[8].expect_mode = 1'b1;
  reg_write(SM_REG_TE_SLOTS, 32'h1 << 8);
  reg_write_expect(SM_REG_TE_CTRL, 32'h1 << SM_TE_CTRL_START, 1'b0, "in-field START");
  reg_write_expect(SM_REG_TESTMODE, 32'h100 | 32'd3, 1'b0, "TESTMODE during the in-field run");
  cov_wait_qreq(3, 1'b1, 300, cycles);
  tb_check(cycles < 0, "test-mode request raised while the in-field run is busy");
  reg_check(SM_REG_TE_STATUS, 32'h1, "in-field run busy", 32'h1);
  reg_write(SM_REG_TE_CTRL, 32'h1 << SM_TE_CTRL_ABORT);
  cycles = 0;
  do begin
    reg_read(SM_REG_TE_STATUS, data);
    cycles++;
  end while (data[0] && cycles < 5000);
  tb_check(!data[0], "in-field run ended on ABORT");
  wait (quiesce_req[8] === 1'b0);
  owner[8].expect_mode = 1'b0;
  cov_wait_qreq(3, 1'b1, 200, cycles);
  tb_check(cycles >= 0, "test-mode request raised after the in-field run");
  wait_status_bit(8, 1'b1, 200, "test mode of slot 3 after the in-field run");
  reg_write(SM_REG_TESTMODE, 32'd3);
  wait_status_bit(8, 1'b0, 200, "test mode off");
  reg_write(SM_REG_TE_SLOTS, 32'h0);
  reg_write(SM_REG_QTIMEOUT, 32'd1024);
endtask

// ============================================================================
// RUN_CYC, WAIT_CYC and a session of weight 0
// ============================================================================
// Edges of the quiesce and token handshakes of one slot's session, as seen at
// the ports
bit     cov_wait_mon;
int     cov_wait_slot;
longint cov_qreq_t;
longint cov_qack_t;
longint cov_preq_t;
longint cov_grant_t;
int     cov_preq_edges;

always @(posedge clk) begin
  if (cov_wait_mon) begin
    if (quiesce_req[cov_wait_slot] === 1'b1 && cov_qreq_t < 0) cov_qreq_t = longint'(cycle);
    if (quiesce_ack[cov_wait_slot] === 1'b1 && cov_qack_t < 0) cov_qack_t = longint'(cycle);
    if (pwr_req === 1'b1 && cov_preq_t < 0) cov_preq_t = longint'(cycle);
    if (pwr_req === 1'b1) cov_preq_edges++;
    if (pwr_grant === 1'b1 && cov_grant_t < 0) cov_grant_t = longint'(cycle);
  end
end

task automatic cov_wait_start(int slot);
  cov_wait_slot  = slot;
  cov_qreq_t     = -1;
  cov_qack_t     = -1;
  cov_preq_t     = -1;
  cov_grant_t    = -1;
  cov_preq_edges = 0;
  cov_wait_mon   = 1'b1;
endtask

// One session of slot 12; the counters against the edges seen. RUN_CYC
// spans START to DONE. WAIT_CYC holds at least the waits seen at the ports,
// and the session and its waits fit in the run.
task automatic cov_counted_run(int weight, string what, output bit [31:0] run_cyc,
                               output bit [31:0] wait_cyc, output bit [31:0] sess_cyc);
  longint t_start;
  longint t_done;
  set_slot(12, 1'b1, weight, 0);
  cov_wait_start(12);
  reg_write_expect(SM_REG_CTRL, 32'h1 << SM_CMD_START, 1'b0, {what, ": START"});
  t_start = longint'(cycle);
  while (run_done !== 1'b1 && longint'(cycle) - t_start < 100000) @(posedge clk);
  t_done       = longint'(cycle);
  cov_wait_mon = 1'b0;
  tb_check(run_pass === 1'b1, {what, ": run did not pass"});
  reg_read(SM_REG_RUN_CYC, run_cyc);
  reg_read(SM_REG_WAIT_CYC, wait_cyc);
  reg_read(SM_REG_SESS_CYC, sess_cyc);
  $display("cycle counters, %s: RUN_CYC %0d (START to run_done %0d), WAIT_CYC %0d, SESS_CYC %0d, quiesce wait %0d, token wait %0d",
           what, run_cyc, t_done - t_start, wait_cyc, sess_cyc, cov_qack_t - cov_qreq_t,
           cov_grant_t < 0 ? 0 : cov_grant_t - cov_preq_t);
  tb_check(run_cyc >= t_done - t_start - 2 && run_cyc <= t_done - t_start,
           $sformatf("%s: RUN_CYC %0d, %0d cycles from START to run_done", what, run_cyc,
                     t_done - t_start));
  tb_check(run_cyc >= sess_cyc + wait_cyc,
           $sformatf("%s: RUN_CYC %0d below SESS_CYC %0d plus WAIT_CYC %0d", what, run_cyc,
                     sess_cyc, wait_cyc));
endtask

task automatic cov_cycle_counters();
  bit [31:0] run_cyc;
  bit [31:0] wait_cyc;
  bit [31:0] sess_cyc;
  bit [31:0] kept[4];
  bit [31:0] data;
  longint    waits;
  bit [31:0] status;

  set_slots(16'h1000);
  set_window(0, 63);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MATS, 1'b0));

  // slow owner and slow power manager
  owner[12].ack_delay = 30;
  pwr.latency_min     = 50;
  pwr.latency_max     = 50;
  pwr.reset_stats();
  cov_counted_run(2, "weight 2", run_cyc, wait_cyc, sess_cyc);
  tb_check(cov_qack_t > cov_qreq_t && cov_grant_t > cov_preq_t && cov_preq_t >= cov_qack_t,
           "quiesce, then token request and grant, seen in order");
  waits = (cov_qack_t - cov_qreq_t) + (cov_grant_t - cov_preq_t);
  tb_check(wait_cyc >= waits && wait_cyc <= run_cyc - sess_cyc,
           $sformatf("WAIT_CYC %0d, quiesce and token waits seen %0d, RUN_CYC %0d, SESS_CYC %0d",
                     wait_cyc, waits, run_cyc, sess_cyc));
  tb_check(pwr.requests[0] == 1, $sformatf("%0d token requests", pwr.requests[0]));

  // weight 0: no token request at all, only the quiesce wait counts
  pwr.reset_stats();
  cov_counted_run(0, "weight 0", run_cyc, wait_cyc, sess_cyc);
  tb_check(cov_preq_edges == 0 && pwr.requests[0] == 0,
           $sformatf("session of weight 0 requested tokens (%0d edges)", cov_preq_edges));
  waits = cov_qack_t - cov_qreq_t;
  tb_check(wait_cyc >= waits && wait_cyc <= run_cyc - sess_cyc,
           $sformatf("WAIT_CYC %0d, quiesce wait seen %0d, RUN_CYC %0d, SESS_CYC %0d", wait_cyc,
                     waits, run_cyc, sess_cyc));

  // an in-field run changes none of the March counters
  owner[12].ack_delay = 3;
  pwr.latency_min     = 1;
  pwr.latency_max     = 1;
  set_slot(12, 1'b1, 1, 0);
  reg_read(SM_REG_RUN_CYC, kept[0]);
  reg_read(SM_REG_WAIT_CYC, kept[1]);
  reg_read(SM_REG_SESS_CYC, kept[2]);
  reg_read(SM_REG_SESS_COUNT, kept[3]);
  cov_te_run_quiet(16'h1000, "in-field run after the March runs", status);
  owner[12].expect_mode = 1'b0;
  reg_check(SM_REG_RUN_CYC, kept[0], "RUN_CYC after an in-field run");
  reg_check(SM_REG_WAIT_CYC, kept[1], "WAIT_CYC after an in-field run");
  reg_check(SM_REG_SESS_CYC, kept[2], "SESS_CYC after an in-field run");
  reg_check(SM_REG_SESS_COUNT, kept[3], "SESS_COUNT after an in-field run");
  reg_write(SM_REG_TE_SLOTS, 32'h0);
  set_slots(16'hFFFF);
endtask

// ============================================================================
// START of either engine refused while the other or the repair unit is busy
// ============================================================================
task automatic cov_busy_refusals();
  bit [15:0] repairable;
  rr_alloc   alloc[S];
  int        order[S][$];
  bit [31:0] data;
  int        count;

  // in-field START during the fuse load
  set_slots(16'hFFFF);
  reg_write(SM_REG_TE_SLOTS, 32'h1 << 12);
  fuse.rd_lat_min = 4;
  fuse.rd_lat_max = 4;
  rp_por(3);
  reg_write(SM_REG_TE_SLOTS, 32'h1 << 12);
  reg_write_expect(SM_REG_TE_CTRL, 32'h1 << SM_TE_CTRL_START, 1'b1, "in-field START while LOADING");
  reg_check(SM_REG_REPAIR_STATUS, 32'h1, "fuse load still running", 32'h1);
  reg_check(SM_REG_TE_STATUS, 32'h0, "no in-field run from a refused START");
  rp_setup("busy refusals");

  // in-field START during a fuse program
  rp_maps[12] = rp_cells(12, '{30}, '{4});
  rp_march(16'h1000, 1'b1, 1'b1, "raw test");
  rp_check_run(16'h1000, 1'b1, 1'b1, "raw test", alloc, order, repairable);
  rp_merge(repairable, alloc, order, "busy refusals");
  fuse.pgm_min = 100;
  fuse.pgm_max = 100;
  reg_write_expect(SM_REG_REPAIR_CTRL, RP_PROGRAM, 1'b0, "PROGRAM");
  wait_clk(10);
  reg_check(SM_REG_REPAIR_STATUS, 32'h4, "program running", 32'h4);
  reg_write_expect(SM_REG_TE_CTRL, 32'h1 << SM_TE_CTRL_START, 1'b1,
                   "in-field START while REPAIR_STATUS.BUSY");
  reg_check(SM_REG_TE_STATUS, 32'h0, "no in-field run from a refused START");
  rp_program_finish("busy refusals");
  fuse.pgm_min = 6;
  fuse.pgm_max = 20;
  reg_write(SM_REG_REPAIR_MODE, 32'h0);

  // March START while an in-field run is busy
  owner[12].expect_mode = 1'b1;
  set_window(0, 63);
  reg_write(SM_REG_MODE, mode_word(1'b1, SM_ALGO_MATS, 1'b0));
  reg_write_expect(SM_REG_TE_CTRL, 32'h1 << SM_TE_CTRL_START, 1'b0, "in-field START");
  reg_check(SM_REG_TE_STATUS, 32'h1, "in-field run busy", 32'h1);
  reg_write_expect(SM_REG_CTRL, 32'h1 << SM_CMD_START, 1'b1, "March START while TE_STATUS.BUSY");
  reg_check(SM_REG_STATUS, 32'h2, "DONE of the raw test kept, no March run from a refused START",
            32'h3);
  reg_check(SM_REG_TE_STATUS, 32'h1, "in-field run still busy", 32'h1);
  reg_write(SM_REG_TE_CTRL, 32'h1 << SM_TE_CTRL_ABORT);
  count = 0;
  do begin
    reg_read(SM_REG_TE_STATUS, data);
    count++;
  end while (data[0] && count < 5000);
  tb_check(!data[0], "in-field run ended on ABORT");
  wait (quiesce_req[12] === 1'b0);
  owner[12].expect_mode = 1'b0;
  reg_write(SM_REG_TE_SLOTS, 32'h0);
  set_window(0, 16'h3FFF);
endtask

// ============================================================================
// FIFO_CLR in the middle of a logged run
// ============================================================================
// The records read after the clear must be an unbroken run of the model's
// records that starts at or after the first one not yet read: the clear may
// drop records, but none is lost later, duplicated or replayed.
task automatic cov_fifo_clr_midrun();
  march_cfg_t   c;
  march_model_t m;
  bit [31:0]    st;
  bit [31:0]    fs;
  bit [31:0]    w0;
  bit [31:0]    w1;
  bit           valid;
  int           read_first;
  int           first_after;
  int           after;
  bit           cleared;
  longint       t0;
  sm_tb_sb_pkg::slot_status_t seen_status;

  c          = new();
  m          = new();
  c.parallel = 1'b1;
  c.algo     = SM_ALGO_MARCHC;
  c.log_en   = 1'b1;
  foreach (c.enable[s]) c.enable[s] = (s == 5 || s == 12);
  march_load(m, 1'b1);
  foreach (c.enable[s]) begin
    bit used[int];
    if (!c.enable[s]) continue;
    for (int n = 0; n < 15; n++) begin
      fault_t f;
      if (sm_ref_pkg::draw_fault(sm_ref_pkg::FC_SAF, s, 0, slot_words(s) - 1, 0, 0, used, f))
        march_fault(m, f);
    end
  end
  march_program(c);
  reg_write(SM_REG_REPAIR_MODE, 32'h0);
  m.run(c);
  march_sb.start(m);
  tb_check(m.recs.size() > 40, $sformatf("model gives %0d records, over 40 needed", m.recs.size()));

  reg_write(SM_REG_INT_STATUS, 32'hFF);
  reg_write_expect(SM_REG_CTRL, 32'h1 << SM_CMD_START, 1'b0, "START");
  t0          = longint'(cycle);
  read_first      = 0;
  after       = 0;
  first_after = -1;
  cleared     = 1'b0;
  forever begin
    status_mon.pop_record(valid, w0, w1);
    if (valid) begin
      if (!cleared) begin
        void'(march_sb.check_record(w0, w1));
        read_first++;
        if (read_first == 10) begin
          // let records gather, so that the clear has some to drop
          wait_clk(600);
          reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
          cleared = 1'b1;
        end
      end else begin
        // the first record after the clear fixes where the model resumes
        if (first_after < 0) begin
          for (int n = read_first; n < m.recs.size(); n++)
            if (w0 == sm_ref_pkg::rec_word0(m.recs[n]) &&
                w1[13:0] == sm_ref_pkg::rec_word1(m.recs[n])[13:0]) begin
              first_after = n;
              break;
            end
          if (first_after < 0) begin
            tb_error($sformatf("record after FIFO_CLR is none of the model's from %0d on: %s",
                               read_first, sm_ref_pkg::rec_fields(w0, w1)));
            first_after = m.recs.size();
          end
          march_sb.recs_seen = first_after;
        end
        void'(march_sb.check_record(w0, w1));
        after++;
      end
      continue;
    end
    reg_read(SM_REG_STATUS, st);
    if (st[SM_ST_DONE] && !st[SM_ST_BUSY]) break;
    if (longint'(cycle) - t0 > 400000) begin
      tb_error($sformatf("run not done after 400000 cycles (status %08h)", st));
      return;
    end
    wait_clk(20);
  end
  wait_clk(64);
  forever begin
    status_mon.pop_record(valid, w0, w1);
    if (!valid) break;
    void'(march_sb.check_record(w0, w1));
    after++;
  end

  $display("fifo clear mid-run: %0d records, %0d read before the clear, %0d dropped, %0d after",
           m.recs.size(), read_first, first_after < 0 ? m.recs.size() - read_first : first_after - read_first,
           after);
  tb_check(cleared, "fewer than 10 records, FIFO_CLR never written");
  tb_check(after > 0, "no record after FIFO_CLR");
  tb_check(first_after < 0 || first_after + after == m.recs.size(),
           $sformatf("records after the clear end at %0d of %0d", first_after + after,
                     m.recs.size()));
  reg_read(SM_REG_FIFO_STAT, fs);
  tb_check(fs[8] && !fs[10], $sformatf("FIFO_STAT %08h at the end", fs));
  status_mon.read_status(seen_status);
  march_sb.compare_status(seen_status, march_sb.predicted_status(), " after FIFO_CLR mid-run");
endtask

// ============================================================================
// An interrupt event in the cycle of its W1C clear
// ============================================================================
// The end of a MERGE sets INT_STATUS.REPAIR a fixed number of edges after the
// command. A W1C write of that bit is swept across the event edge. The
// monitor counts its own edges, so the edge a write takes effect and the
// edge the event shows on irq are compared without a race on the cycle
// counter. A clear before or in the edge irq shows leaves the bit set, and a
// clear two or more edges later clears it. A clear one edge later may do
// either, because the ports do not show whether irq follows the register or
// the event that sets it.
bit     cov_ic_mon;
longint cov_ic_edge;
longint cov_ic_merge_edge;
longint cov_ic_clear_edge;
longint cov_ic_irq_edge;

always @(posedge clk) begin
  if (cov_ic_mon) begin
    cov_ic_edge++;
    if (apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 && apb_bus.pready === 1'b1 &&
        apb_bus.pwrite === 1'b1) begin
      if (apb_bus.paddr == SM_REG_REPAIR_CTRL && cov_ic_merge_edge < 0)
        cov_ic_merge_edge = cov_ic_edge;
      if (apb_bus.paddr == SM_REG_INT_STATUS && cov_ic_clear_edge < 0)
        cov_ic_clear_edge = cov_ic_edge;
    end
    if (irq === 1'b1 && cov_ic_irq_edge < 0) cov_ic_irq_edge = cov_ic_edge - 1;
  end
end

// One MERGE with the clear d cycles after it, -1 for no clear. Returns the
// event and clear edges relative to the MERGE write, and the bit at the end.
task automatic cov_ic_try(int d, output longint event_at, output longint clear_at,
                          output bit kept);
  bit [31:0] data;
  reg_write(SM_REG_INT_STATUS, 32'hFF);
  wait_clk(4);
  tb_check(irq === 1'b0, "irq high before the MERGE");
  cov_ic_edge       = 0;
  cov_ic_merge_edge = -1;
  cov_ic_clear_edge = -1;
  cov_ic_irq_edge   = -1;
  cov_ic_mon        = 1'b1;
  reg_write_expect(SM_REG_REPAIR_CTRL, RP_MERGE, 1'b0, "MERGE");
  // the driver's own edges, so that no idle cycle is added before the write
  if (d >= 0) begin
    repeat (d) apb.next_edge();
    reg_write(SM_REG_INT_STATUS, 32'h1 << SM_INT_REPAIR, 4'h1);
  end
  wait_clk(24);
  cov_ic_mon = 1'b0;
  reg_read(SM_REG_INT_STATUS, data);
  kept     = data[SM_INT_REPAIR];
  event_at = (cov_ic_irq_edge < 0) ? -1 : cov_ic_irq_edge - cov_ic_merge_edge;
  clear_at = (cov_ic_clear_edge < 0) ? -1 : cov_ic_clear_edge - cov_ic_merge_edge;
endtask

task automatic cov_int_same_cycle();
  longint event_at;
  longint clear_at;
  longint event_cal;
  bit     kept;
  bit     same_seen;

  rp_setup("interrupt in the clear cycle");
  reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_REPAIR);

  // the event edge, with no clear
  cov_ic_try(-1, event_cal, clear_at, kept);
  tb_check(kept && event_cal > 0, $sformatf("MERGE gave no REPAIR interrupt (edge %0d)", event_cal));
  cov_ic_try(-1, event_at, clear_at, kept);
  tb_check(event_at == event_cal, $sformatf("MERGE event at edge %0d, then %0d", event_cal, event_at));

  same_seen = 1'b0;
  for (int d = 0; d < 8; d++) begin
    bit expected;
    cov_ic_try(d, event_at, clear_at, kept);
    if (event_at >= 0 && event_at != event_cal)
      tb_error($sformatf("clear %0d cycles on: event at edge %0d, calibrated %0d", d, event_at,
                         event_cal));
    expected = (clear_at <= event_cal);
    if (clear_at == event_cal) same_seen = 1'b1;
    $display("interrupt in the clear cycle: clear at edge %0d, event at edge %0d, bit %0d",
             clear_at, event_cal, kept);
    tb_check(clear_at > 0, "clear write not seen");
    if (clear_at != event_cal + 1)
      tb_check(kept == expected,
               $sformatf("clear at edge %0d, event at edge %0d: INT_STATUS.REPAIR %0d, expected %0d",
                         clear_at, event_cal, kept, expected));
  end
  tb_check(same_seen, "no clear fell in the event's edge");
  reg_write(SM_REG_INT_EN, 32'h0);
  reg_write(SM_REG_INT_STATUS, 32'hFF);
endtask

// ============================================================================
// A ROM run after a long microcode run
// ============================================================================
// PROG.ELEM_COUNT and the microcode store keep a 12-element program while
// MODE selects a ROM algorithm, which must run its own elements only.
task automatic cov_rom_after_ucode();
  bit [31:0] prog[$];
  for (int algo = 0; algo < 2; algo++) begin
    march_cfg_t    c;
    march_model_t  m;
    march_result_t r;
    march_opts_t   o;
    prog.delete();
    for (int n = 0; n < 12; n++) prog.push_back(uc(n % 2 ? "up col r0 w0" : "down col w0 r0"));
    c          = new();
    m          = new();
    c.parallel = 1'b1;
    c.log_en   = 1'b1;
    c.addr_lo  = 0;
    c.addr_hi  = 47;
    foreach (c.enable[s]) c.enable[s] = (s == 9 || s == 12 || s == 14);
    c.set_program(prog);
    march_load(m, 1'b1);
    o = march_default_opts();
    march_execute(c, m, o, r);

    // the same registers with a ROM algorithm, and faults to make records
    c    = new();
    m    = new();
    c.parallel = 1'b1;
    c.log_en   = 1'b1;
    c.addr_lo  = 0;
    c.addr_hi  = 47;
    foreach (c.enable[s]) c.enable[s] = (s == 9 || s == 12 || s == 14);
    c.set_program(prog);
    c.algo = algo ? SM_ALGO_MARCHC : SM_ALGO_MATS;
    march_load(m, 1'b1);
    for (int s = 9; s <= 14; s += 5) begin
      bit     used[int];
      fault_t f;
      if (sm_ref_pkg::draw_fault(sm_ref_pkg::FC_SAF, s, 0, 47, 0, 0, used, f)) march_fault(m, f);
    end
    tb_note($sformatf("ROM run after a 12-element program: %s", c.describe()));
    march_execute(c, m, o, r);
    reg_check(SM_REG_PROG, 32'd12, "PROG kept through the ROM run");
  end
endtask

// ============================================================================
// Fuse program of the last record alone
// ============================================================================
// Only the spare column of memory 15 is valid and not fused, so the program
// is one record, the last entry of the scan.
task automatic cov_pgm_last_entry();
  bit [15:0] repairable;
  rr_alloc   alloc[S];
  int        order[S][$];
  rp_setup("last entry");
  rp_maps[15] = rp_cells(15, '{3, 200, 700, 1200, 1999}, '{41, 41, 41, 41, 41});
  rp_march(16'h8000, 1'b1, 1'b1, "raw test");
  rp_check_run(16'h8000, 1'b1, 1'b1, "raw test", alloc, order, repairable);
  tb_check(repairable == 16'h8000 && alloc[15].col_valid && alloc[15].words.size() == 0,
           $sformatf("memory 15: %s", alloc[15].describe()));
  rp_merge(repairable, alloc, order, "last entry");
  rp_program("last entry");
  tb_check(fuse.programs.size() == 2, $sformatf("%0d program requests", fuse.programs.size()));
  rp_por_reload("last entry");
endtask

// ============================================================================
// ABORT swept across session forming
// ============================================================================
// Sequential MATS+ on slots 3 and 12, ABORT at every offset from 1 to 40
// cycles after START, which crosses the forming of the first session, the
// quiesce wait and the token request. In the second half the owner of slot 3
// keeps its acknowledgement high after each release, and LOOPS is 2, so an
// ABORT also meets the wait for that acknowledgement to fall. Every run must
// end with DONE and ABORTED, PASS clear, and no request or token left.
task automatic cov_abort_forming();
  bit [31:0] st;
  longint    t0;
  set_slots(16'h1008);
  set_window(0, 7);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MATS, 1'b0));
  owner[3].ack_delay  = 4;
  owner[12].ack_delay = 4;
  pwr.latency_min     = 3;
  pwr.latency_max     = 3;
  for (int half = 0; half < 2; half++) begin
    owner[3].ack_hold = half ? 40 : 0;
    reg_write(SM_REG_LOOPS, half ? 32'd2 : 32'd1);
    for (int offset = 1; offset <= 40; offset++) begin
      wait (quiesce_ack === '0);
      reg_write_expect(SM_REG_CTRL, 32'h1 << SM_CMD_START, 1'b0, "START");
      t0 = longint'(cycle);
      wait_clk(offset);
      reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_ABORT);
      wait_status_bit(SM_ST_BUSY, 1'b0, 2000, $sformatf("ABORT %0d cycles after START", offset));
      reg_read(SM_REG_STATUS, st);
      tb_check(st[SM_ST_DONE] && !st[SM_ST_PASS] && !st[SM_ST_TOKENS] && !st[SM_ST_SESSION],
               $sformatf("ABORT %0d cycles after START: STATUS %03h", offset, st));
      // an ABORT that comes after the natural end leaves ABORTED clear
      if (!st[SM_ST_ABORTED]) begin
        reg_read(SM_REG_SLOT_DONE, st);
        tb_check(st[15:0] == 16'h1008, $sformatf("ABORT %0d cycles after START: run neither aborted nor complete",
                                                 offset));
      end
      wait_clk(10);
      tb_check(quiesce_req === '0 && pwr_req === 1'b0 && pwr.held[0] == 0,
               $sformatf("ABORT %0d cycles after START: quiesce %04h, token request %b, %0d held",
                         offset, quiesce_req, pwr_req, pwr.held[0]));
    end
  end
  owner[3].ack_hold   = 0;
  owner[3].ack_delay  = 3;
  owner[12].ack_delay = 3;
  pwr.latency_min     = 1;
  pwr.latency_max     = 1;
  reg_write(SM_REG_LOOPS, 32'd1);
  set_slots(16'hFFFF);
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_cov_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cov_repair_classes":     cov_repair_classes();
    "cov_fail_cnt_saturate":  cov_fail_cnt_saturate();
    "cov_fifo_clr_resume":    cov_fifo_clr_resume();
    "cov_cmd_strobes":        cov_cmd_strobes();
    "cov_lock_lt":            cov_lock_lt();
    "cov_testmode_retry":     cov_testmode_retry();
    "cov_backdoor_repair":    cov_backdoor_repair();
    "cov_hold_limit":         cov_hold_limit_test();
    "cov_te_share_runs":      cov_te_share_runs();
    "cov_verdict_rules":      cov_verdict_rules();
    "cov_func_column_repair": cov_func_column_repair();
    "cov_repair_timing":      cov_repair_timing();
    "cov_load_end_in_reset":  cov_load_end_in_reset();
    "cov_te_repair":          cov_te_repair();
    "cov_ack_hold":           cov_ack_hold();
    "cov_cycle_counters":     cov_cycle_counters();
    "cov_te_fifo_full":       cov_te_fifo_full();
    "cov_busy_refusals":      cov_busy_refusals();
    "cov_fifo_clr_midrun":    cov_fifo_clr_midrun();
    "cov_int_same_cycle":     cov_int_same_cycle();
    "cov_rand_port_modes":    march_ucode_rand(1'b1, 1'b1);
    "cov_rom_after_ucode":    cov_rom_after_ucode();
    "cov_pgm_last_entry":     cov_pgm_last_entry();
    "cov_te_last_record":     cov_te_last_record();
    "cov_abort_forming":      cov_abort_forming();
    default:                  found = 1'b0;
  endcase
endtask
