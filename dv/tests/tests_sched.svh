// ============================================================================
// tests_sched.svh : session scheduling, quiesce and power tokens
// ============================================================================

// ----------------------------------------------------------------------------
// Expected sessions
// ----------------------------------------------------------------------------
typedef struct {
  bit [15:0] enable;
  int        weight[S];
  int        group[S];
  int        budget;
  int        loops;
  bit        parallel;
  bit        fast_row;        // program holds a fast-row element
  bit [15:0] never_ack;       // owners that never acknowledge
} sched_cfg_t;

typedef struct {
  bit [15:0] members;         // quiesce requests raised together
  bit [15:0] dropped;         // timed out
  int        tokens;          // token request, -1 when none
  bit        skipped;         // every member timed out
} session_t;

typedef struct {
  session_t  sessions[$];
  bit [15:0] unsched;
  bit [15:0] qtimed;
  bit [15:0] done;
} sched_result_t;

function automatic sched_result_t sched_expected(sched_cfg_t cfg);
  sched_result_t result;
  int            rr = 0;

  result.unsched = '0;
  result.qtimed  = '0;
  result.done    = '0;
  for (int m = 0; m < S; m++)
    if (cfg.enable[m] && cfg.weight[m] > cfg.budget) result.unsched[m] = 1'b1;

  for (int loop = 0; loop < (cfg.loops == 0 ? 1 : cfg.loops); loop++) begin
    bit [15:0] pending = cfg.enable & ~result.unsched & ~result.qtimed;
    while (pending != '0) begin
      session_t  session;
      int        first = -1;
      int        remaining;
      bit [15:0] groups_used = '0;

      // first member: first pending memory from rr upwards
      for (int i = 0; i < S; i++) begin
        int m = (rr + i) % S;
        if (pending[m] && first < 0) first = m;
      end
      session.members        = '0;
      session.members[first] = 1'b1;
      remaining              = cfg.budget - cfg.weight[first];
      if (cfg.group[first] != 0) groups_used[cfg.group[first]] = 1'b1;

      // parallel packing, one scan from the first member plus one
      if (cfg.parallel)
        for (int i = 1; i < S; i++) begin
          int m = (first + i) % S;
          if (!pending[m]) continue;
          if (cfg.weight[m] > remaining) continue;
          if (cfg.group[m] != 0 && groups_used[cfg.group[m]]) continue;
          if (cfg.fast_row && slot_fold_log2(m) != slot_fold_log2(first)) continue;
          session.members[m] = 1'b1;
          remaining -= cfg.weight[m];
          if (cfg.group[m] != 0) groups_used[cfg.group[m]] = 1'b1;
        end

      rr = (first + 1) % S;
      pending &= ~session.members;

      // quiesce time-outs, then the token request of the rest
      session.dropped = session.members & cfg.never_ack;
      result.qtimed  |= session.dropped;
      session.tokens  = 0;
      for (int m = 0; m < S; m++)
        if (session.members[m] && !session.dropped[m]) session.tokens += cfg.weight[m];
      session.skipped = (session.members == session.dropped);
      if (session.tokens == 0) session.tokens = -1;
      result.done |= session.members & ~session.dropped;
      result.sessions.push_back(session);
    end
  end
  return result;
endfunction

function automatic string session_text(session_t s);
  return $sformatf("members %04h dropped %04h tokens %0d", s.members, s.dropped, s.tokens);
endfunction

// ----------------------------------------------------------------------------
// Sessions seen at the ports
// ----------------------------------------------------------------------------
session_t  sched_seen[$];
bit        sched_monitor_stop;
bit        sched_monitor_idle = 1'b1;
int        sched_release_errors;

task automatic sched_monitor();
  bit [15:0] previous   = '0;
  bit        open       = 1'b0;
  bit        prev_req   = 1'b0;
  bit [15:0] prev_ack   = '0;
  session_t  current;

  sched_seen.delete();
  sched_release_errors = 0;
  sched_monitor_idle   = 1'b0;
  while (!sched_monitor_stop) begin
    bit [15:0] now;
    @(posedge clk);
    now = quiesce_req;

    // members rise together
    if ((now & ~previous) != '0) begin
      if (open) sched_seen.push_back(current);
      current.members = now & ~previous;
      current.dropped = '0;
      current.tokens  = -1;
      open            = 1'b1;
      if ((now & previous) != '0)
        tb_error($sformatf("quiesce %04h raised while %04h still requested", now & ~previous,
                           previous));
    end

    // a request that falls unacknowledged is a time-out
    if (open) current.dropped |= previous & ~now & ~prev_ack;

    if (pwr_req === 1'b1 && !prev_req && open) current.tokens = int'(pwr_req_count);

    // session end: tokens and quiesce released in the same cycle
    if (pwr_rel === 1'b1 && open && (previous & current.members) != '0 &&
        (now & current.members) != '0) begin
      sched_release_errors++;
      tb_error($sformatf("tokens released while quiesce %04h is still requested",
                         now & current.members));
    end

    previous = now;
    prev_ack = quiesce_ack;
    prev_req = (pwr_req === 1'b1);
  end
  if (open) sched_seen.push_back(current);
  sched_monitor_idle = 1'b1;
endtask

// ----------------------------------------------------------------------------
// Program, run and compare
// ----------------------------------------------------------------------------
task automatic sched_program(sched_cfg_t cfg);
  for (int m = 0; m < S; m++) begin
    set_slot(m, cfg.enable[m], cfg.weight[m], cfg.group[m]);
    owner[m].never_ack = cfg.never_ack[m];
  end
  reg_write(SM_REG_BUDGET, 32'(cfg.budget));
  reg_write(SM_REG_LOOPS, 32'(cfg.loops));
  pwr.budget[0] = cfg.budget;
  if (cfg.fast_row) begin
    bit [31:0] element = march_element("up(w0,r0)") | (32'(SM_SWEEP_ROW) << SM_UC_SWEEP_LSB);
    reg_write(slot_reg(SM_REG_UCODE, 0), element);
    reg_write(SM_REG_PROG, 32'd1);
    reg_write(SM_REG_MODE, mode_word(cfg.parallel, SM_ALGO_UCODE, 1'b0));
  end else reg_write(SM_REG_MODE, mode_word(cfg.parallel, SM_ALGO_MATS, 1'b0));
endtask

task automatic sched_run_and_check(sched_cfg_t cfg, int max_cycles = 400000);
  sched_result_t              expected;
  sm_tb_sb_pkg::slot_status_t seen_status;
  sm_tb_sb_pkg::slot_status_t predicted;
  bit            ok;
  bit [31:0]     data;
  int            completed;
  int            granted;

  expected = sched_expected(cfg);
  sched_program(cfg);
  pwr.reset_stats();
  sched_monitor_stop = 1'b0;
  fork
    sched_monitor();
  join_none
  start_run();
  wait_done(max_cycles, ok);
  sched_monitor_stop = 1'b1;
  wait (sched_monitor_idle);

  // session sequence
  tb_note($sformatf("%0d sessions seen, %0d expected", sched_seen.size(),
                    expected.sessions.size()));
  if (sched_seen.size() != expected.sessions.size())
    tb_error($sformatf("%0d sessions seen, %0d expected", sched_seen.size(),
                       expected.sessions.size()));
  foreach (expected.sessions[i]) begin
    if (i >= sched_seen.size()) begin
      tb_error($sformatf("session %0d missing: expected %s", i,
                         session_text(expected.sessions[i])));
      continue;
    end
    if (sched_seen[i].members != expected.sessions[i].members ||
        sched_seen[i].dropped != expected.sessions[i].dropped ||
        sched_seen[i].tokens != expected.sessions[i].tokens)
      tb_error($sformatf("session %0d: seen %s, expected %s", i, session_text(sched_seen[i]),
                         session_text(expected.sessions[i])));
  end

  // status registers
  completed = 0;
  granted   = 0;
  foreach (expected.sessions[i]) begin
    if (!expected.sessions[i].skipped) completed++;
    if (expected.sessions[i].tokens > 0) granted++;
  end
  reg_check(SM_REG_UNSCHED, 32'(expected.unsched), "UNSCHED");
  reg_check(SM_REG_QTIMED, 32'(expected.qtimed), "QTIMED");
  status_mon.read_status(seen_status);
  predicted.slot_fail = '0;
  predicted.slot_done = expected.done;
  foreach (predicted.fail_cnt[m]) predicted.fail_cnt[m] = 0;
  march_sb.compare_status(seen_status, predicted, "");
  reg_check(SM_REG_SESS_COUNT, 32'(completed), "SESS_COUNT");
  reg_read(SM_REG_STATUS, data);
  tb_check(data[SM_ST_DONE] && !data[SM_ST_BUSY] && !data[SM_ST_ABORTED],
           $sformatf("STATUS 0x%03h at the end", data));
  tb_check(data[SM_ST_PASS] == (expected.unsched == '0 && expected.qtimed == '0),
           $sformatf("PASS %b with UNSCHED %04h QTIMED %04h", data[SM_ST_PASS],
                     expected.unsched, expected.qtimed));
  tb_check(run_pass === data[SM_ST_PASS], "run_pass differs from STATUS.PASS");

  // tokens
  tb_check(pwr.held[0] == 0, "tokens still held after the run");
  tb_check(pwr.max_held[0] <= cfg.budget,
           $sformatf("%0d tokens held, over the budget %0d", pwr.max_held[0], cfg.budget));
  tb_check(pwr.grants[0] == granted, $sformatf("%0d grants for %0d token requests",
                                               pwr.grants[0], granted));
  for (int m = 0; m < S; m++) owner[m].never_ack = 1'b0;
endtask

function automatic sched_cfg_t sched_default();
  sched_cfg_t cfg;
  cfg.enable    = '0;
  cfg.budget    = 255;
  cfg.loops     = 1;
  cfg.parallel  = 1'b1;
  cfg.fast_row  = 1'b0;
  cfg.never_ack = '0;
  foreach (cfg.weight[m]) begin
    cfg.weight[m] = 1;
    cfg.group[m]  = 0;
  end
  return cfg;
endfunction

task automatic sched_small_window();
  set_window(0, 3);
  reg_write(SM_REG_QTIMEOUT, 32'd60);
endtask

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
task automatic test_sched_sequential();
  sched_cfg_t cfg = sched_default();
  sched_small_window();
  cfg.parallel = 1'b0;
  cfg.enable   = 16'hB5A6;
  cfg.loops    = 2;
  foreach (cfg.weight[m]) cfg.weight[m] = $urandom_range(1, 9);
  sched_run_and_check(cfg);
endtask

task automatic test_sched_parallel_budget();
  sched_cfg_t cfg = sched_default();
  sched_small_window();
  cfg.enable    = 16'hFFFF;
  cfg.budget    = 17;
  cfg.loops     = 2;
  foreach (cfg.weight[m]) cfg.weight[m] = $urandom_range(1, 12);
  sched_run_and_check(cfg);
endtask

task automatic test_sched_groups();
  sched_cfg_t cfg = sched_default();
  sched_small_window();
  cfg.enable = 16'hFFFF;
  cfg.budget = 40;
  foreach (cfg.group[m]) cfg.group[m] = (m % 3 == 0) ? 0 : 1 + (m % 4);
  sched_run_and_check(cfg);
endtask

task automatic test_sched_unschedulable();
  sched_cfg_t cfg = sched_default();
  sched_small_window();
  cfg.enable     = 16'h0F0F;
  cfg.budget     = 6;
  cfg.weight[1]  = 7;
  cfg.weight[9]  = 15;
  cfg.weight[2]  = 6;
  cfg.weight[3]  = 0;
  sched_run_and_check(cfg);
endtask

// One owner never acknowledges: it is timed out, the others finish
task automatic test_sched_qtimeout();
  sched_cfg_t cfg = sched_default();
  bit [31:0]  data;
  sched_small_window();
  cfg.enable       = 16'h1E32;
  cfg.loops        = 2;
  cfg.never_ack    = 16'h0010;
  cfg.never_ack[9] = 1'b1;
  cfg.budget       = 3;
  foreach (cfg.weight[m]) cfg.weight[m] = 1 + (m % 2);
  owners_traffic(16'h0210, 1'b1);
  sched_run_and_check(cfg);
  owners_traffic(16'h0210, 1'b0);
  owners_drain();
  check_shadow(4);
  check_shadow(9);
  reg_read(SM_REG_INT_STATUS, data);
  tb_check(data[SM_INT_QTIMEOUT], "no QTIMEOUT interrupt");
endtask

// Grants late and pool shared with other consumers
task automatic test_sched_token_delay();
  sched_cfg_t cfg = sched_default();
  bit [31:0]  data;
  sched_small_window();
  pwr.latency_min = 3;
  pwr.latency_max = 60;
  pwr.set_pool(24);
  pwr.reserve(10);
  cfg.enable = 16'h7777;
  cfg.budget = 14;
  cfg.loops  = 2;
  foreach (cfg.weight[m]) cfg.weight[m] = $urandom_range(2, 7);
  fork
    begin
      // other consumers come and go
      repeat (20) begin
        wait_clk($urandom_range(200, 20));
        pwr.unreserve(pwr.reserved);
        wait_clk($urandom_range(100, 10));
        pwr.reserve(pwr.free_tokens > 12 ? 12 : pwr.free_tokens);
      end
      pwr.unreserve(pwr.reserved);
    end
    sched_run_and_check(cfg);
  join
  reg_read(SM_REG_WAIT_CYC, data);
  tb_check(data > 0, "WAIT_CYC zero although grants were late");
  reg_read(SM_REG_STATUS, data);
  tb_check(!data[SM_ST_WAIT_OVER], "WAIT_OVER with the default limit");
  pwr.latency_min = 1;
  pwr.latency_max = 1;
  pwr.set_pool(255);
endtask

// Sessions and budget of a fast-row program: equal folds only
task automatic test_sched_fast_row();
  sched_cfg_t cfg = sched_default();
  sched_small_window();
  cfg.enable   = 16'h5AB2;
  cfg.budget   = 200;
  cfg.fast_row = 1'b1;
  sched_run_and_check(cfg, 800000);
endtask

// Abort in the middle of a session
task automatic test_sched_abort();
  bit [31:0] data;
  int        count;
  pwr.reset_stats();
  set_slots(16'h0F00, 1);
  set_window(0, 511);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MARCHC, 1'b0));
  start_run();

  // second session running
  count = 0;
  while (!(pwr.grants[0] >= 2 && pwr.held[0] > 0) && count < 60000) begin
    wait_clk(1);
    count++;
  end
  tb_check(pwr.held[0] > 0, "second session never started");
  wait_clk(300);
  reg_write_expect(SM_REG_CTRL, 32'h1, 1'b1, "START while a session runs");
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_ABORT);
  count = 0;
  while (run_done !== 1'b1 && count < 200) begin
    wait_clk(1);
    count++;
  end
  tb_check(run_done === 1'b1 && run_pass === 1'b0, "run not ended by ABORT");
  wait_clk(2);
  tb_check(pwr.held[0] == 0, "tokens held after ABORT");
  tb_check(quiesce_req === '0, "quiesce requested after ABORT");
  reg_read(SM_REG_STATUS, data);
  tb_check(data[SM_ST_ABORTED] && data[SM_ST_DONE] && !data[SM_ST_PASS] && !data[SM_ST_BUSY],
           $sformatf("STATUS 0x%03h after ABORT", data));
  reg_read(SM_REG_SLOT_DONE, data);
  tb_check(data[15:0] == 16'h0100,
           $sformatf("SLOT_DONE 0x%04h after an abort in the second session", data));
  reg_read(SM_REG_SESS_COUNT, data);
  tb_check(data == 1, $sformatf("SESS_COUNT %0d after an abort in the second session", data));

  // a fresh run is scheduled from scratch
  sched_small_window();
  begin
    sched_cfg_t cfg = sched_default();
    cfg.enable = 16'h0F00;
    cfg.parallel = 1'b0;
    sched_run_and_check(cfg);
  end
endtask

// A session that reaches HOLD_LIMIT pauses, returns its tokens and asks again
task automatic test_sched_hold_limit();
  bit        ok;
  bit [31:0] data;
  pwr.reset_stats();
  set_slots(16'h0002, 3);
  set_window(0, 255);
  reg_write(SM_REG_HOLD_LIMIT, 32'd200);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MARCHC, 1'b0));
  start_run();
  wait_done(100000, ok);
  tb_check(run_pass === 1'b1, "run with a hold limit did not pass");
  tb_check(pwr.grants[0] >= 10, $sformatf("%0d grants with a hold limit of 200 cycles",
                                          pwr.grants[0]));
  tb_check(pwr.releases[0] == pwr.grants[0], $sformatf("%0d releases for %0d grants",
                                                       pwr.releases[0], pwr.grants[0]));
  tb_check(pwr.max_held[0] == 3, $sformatf("%0d tokens held", pwr.max_held[0]));
  reg_read(SM_REG_SESS_COUNT, data);
  tb_check(data == 1, $sformatf("SESS_COUNT %0d with a hold limit", data));
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
endtask

// A stop that drains hands the tokens back, RESUME asks for them again
task automatic test_sched_stop_tokens();
  bit        ok;
  bit [31:0] data;
  int        count;
  int        stops;
  pwr.reset_stats();
  mem[4].clear_faults();
  mem[4].add_fault(make_fault(FK_SAF, 4, 40, 7, .value(1'b1)));
  set_slots(16'h0010, 2);
  set_window(0, 127);
  reg_write(SM_REG_STOP_N, 32'd1);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MARCHC, 1'b1));
  start_run();
  wait_status_bit(SM_ST_STOPPED, 1'b1, 3000, "stop on the first fail");
  // the release comes no later than STOPPED, and the pool sees it one edge on
  wait_clk(1);
  tb_check(pwr.held[0] == 0, "tokens kept through a drained stop");
  tb_check(quiesce_req[4] === 1'b1, "quiesce dropped during a stop");
  reg_read(SM_REG_STATUS, data);
  tb_check(!data[SM_ST_TOKENS] && data[SM_ST_BUSY], $sformatf("STATUS 0x%03h in a stop", data));
  wait_clk(50);
  tb_check(pwr_req === 1'b0 && pwr.held[0] == 0, "tokens asked for before RESUME");

  // a stuck-at-1 cell fails the three r0 reads of March C-, one stop each
  stops = 1;
  count = 0;
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_RESUME);
  while (run_done !== 1'b1 && count < 20000) begin
    reg_read(SM_REG_STATUS, data);
    if (data[SM_ST_STOPPED]) begin
      stops++;
      wait_clk(1);
      tb_check(pwr.held[0] == 0, $sformatf("tokens kept through stop %0d", stops));
      reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_RESUME);
    end
    count++;
  end
  tb_check(run_done === 1'b1, "run not done after the stops");
  tb_check(stops == 3, $sformatf("%0d stops, expected 3", stops));
  reg_check(slot_reg(SM_REG_FAIL_CNT, 4), 32'd3, "FAIL_CNT4");
  tb_check(pwr.grants[0] == 4, $sformatf("%0d grants around 3 drained stops", pwr.grants[0]));
  tb_check(run_pass === 1'b0, "run with a stuck-at cell passed");
  reg_read(SM_REG_SLOT_FAIL, data);
  tb_check(data == 32'h0010, $sformatf("SLOT_FAIL 0x%04h", data));
  reg_write(SM_REG_STOP_N, 32'd0);
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
  mem[4].clear_faults();
endtask

// Random configurations, one per seed

// ----------------------------------------------------------------------------
// Dispatcher
// ----------------------------------------------------------------------------
task automatic run_sched_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "sched_sequential":      test_sched_sequential();
    "sched_parallel_budget": test_sched_parallel_budget();
    "sched_groups":          test_sched_groups();
    "sched_unschedulable":   test_sched_unschedulable();
    "sched_qtimeout":        test_sched_qtimeout();
    "sched_token_delay":     test_sched_token_delay();
    "sched_fast_row":        test_sched_fast_row();
    "sched_abort":           test_sched_abort();
    "sched_random":          test_sched_random();
    "sched_hold_limit":      test_sched_hold_limit();
    "sched_stop_tokens":     test_sched_stop_tokens();
    default:                 found = 1'b0;
  endcase
endtask
