// ============================================================================
// tests_rom.svh : key-on runs of the ROM slots
// ============================================================================

localparam int R = SM_ROMS;

// ----------------------------------------------------------------------------
// Register helpers
// ----------------------------------------------------------------------------
function automatic bit [31:0] rom_cfg_word(bit enable, int weight, int group);
  return {23'd0, enable, 4'(group), 4'(weight)};
endfunction

task automatic rom_set(int r, bit enable, int weight = 1, int group = 0);
  reg_write(slot_reg(SM_REG_ROM_CFG, r), rom_cfg_word(enable, weight, group));
endtask

// Owners of the ROMs: mode expected, acknowledgement and traffic
task automatic rom_owners_set(bit expect_mode, bit [3:0] never_ack = '0, bit [3:0] traffic = '0,
                              int rate_pct = 100);
  for (int r = 0; r < R; r++) begin
    node.rom_owners[r].expect_mode = expect_mode;
    node.rom_owners[r].never_ack   = never_ack[r];
    node.rom_owners[r].traffic_en  = traffic[r];
    node.rom_owners[r].rate_pct    = rate_pct;
  end
endtask

// Wait until the ROM owners have nothing in flight
task automatic rom_owners_drain(int max_cycles = 200);
  int count = 0;
  bit busy;
  do begin
    busy = 1'b0;
    for (int r = 0; r < R; r++) if (!node.rom_owners[r].idle() || rom_req[r] === 1'b1) busy = 1'b1;
    if (busy) @(posedge clk);
    count++;
  end while (busy && count < max_cycles);
  if (busy) tb_error("ROM owners did not drain");
endtask

// ----------------------------------------------------------------------------
// Expected ROM results of a run
// ----------------------------------------------------------------------------
typedef struct {
  bit [3:0]  done;
  bit [3:0]  fail;
  bit [3:0]  unsched;
  bit [3:0]  qtimed;
  rom_sig_t  sig[SM_ROM_MAX];
  bit        pass;
} rom_expect_t;

// ROM_SIG takes each compared pass's signature until the first mismatch,
// which it then keeps. Pass numbers count the ROM's sessions of the run,
// as the macro models count them from their restart.
function automatic rom_expect_t rom_predict(const ref cand_plan_t plan, input rom_sig_t exp[SM_ROM_MAX],
                                            input bit [15:0] ram_fail = '0);
  rom_expect_t e;
  int          passes[SM_ROM_MAX];
  e.done    = plan.rom_done;
  e.fail    = '0;
  e.unsched = plan.rom_unsched;
  e.qtimed  = plan.rom_qtimed;
  foreach (e.sig[r]) begin
    e.sig[r]  = '0;
    passes[r] = 0;
  end
  foreach (plan.sessions[i]) begin
    for (int r = 0; r < R; r++) begin
      rom_sig_t sig;
      if (!plan.sessions[i].roms[r]) continue;
      passes[r]++;
      if (plan.sessions[i].rom_dropped[r]) continue;
      sig = node.rom_stores[r].session_signature(plan.sessions[i].sweep, passes[r]);
      if (!e.fail[r]) begin
        e.sig[r] = sig;
        if (sig != exp[r]) e.fail[r] = 1'b1;
      end
    end
  end
  e.pass = (ram_fail == '0) && (plan.unsched == '0) && (plan.qtimed == '0) && (e.fail == '0) &&
           (e.unsched == '0) && (e.qtimed == '0);
  return e;
endfunction

// ROM registers and STATUS.PASS against the expectation
task automatic rom_check_results(rom_expect_t e, string what);
  bit [31:0] data;
  reg_check(SM_REG_ROM_DONE, 32'(e.done), {what, ": ROM_DONE"});
  reg_check(SM_REG_ROM_FAIL, 32'(e.fail), {what, ": ROM_FAIL"});
  reg_check(SM_REG_ROM_UNSCHED, 32'(e.unsched), {what, ": ROM_UNSCHED"});
  reg_check(SM_REG_ROM_QTIMED, 32'(e.qtimed), {what, ": ROM_QTIMED"});
  for (int r = 0; r < R; r++)
    reg_check(slot_reg(SM_REG_ROM_SIG, r), e.sig[r], $sformatf("%s: ROM_SIG[%0d]", what, r));
  reg_read(SM_REG_STATUS, data);
  tb_check(data[SM_ST_DONE] === 1'b1, $sformatf("%s: STATUS 0x%03h without DONE", what, data));
  tb_check(data[SM_ST_PASS] === e.pass,
           $sformatf("%s: STATUS.PASS %b, expected %b", what, data[SM_ST_PASS], e.pass));
  tb_check(run_pass === e.pass, $sformatf("%s: run_pass %b, expected %b", what, run_pass,
                                          e.pass));
endtask

// Sessions seen at the quiesce pins against the plan
task automatic rom_check_sessions(const ref cand_plan_t plan, input string what);
  if (node.rom_rises.size() != plan.sessions.size())
    tb_error($sformatf("%s: %0d sessions seen, %0d expected", what, node.rom_rises.size(),
                       plan.sessions.size()));
  foreach (plan.sessions[i]) begin
    cand_sess_t expected = plan.sessions[i];
    if (i >= node.rom_rises.size()) begin
      tb_error($sformatf("%s: session %0d missing, expected %s", what, i,
                         cand_sess_text(expected)));
      continue;
    end
    if (node.rom_rises[i].ram != expected.ram || node.rom_rises[i].roms != expected.roms ||
        node.rom_rises[i].ram_dropped != expected.ram_dropped ||
        node.rom_rises[i].rom_dropped != expected.rom_dropped ||
        node.rom_rises[i].tokens != expected.tokens)
      tb_error($sformatf("%s: session %0d seen ram %04h rom %01h dropped %04h/%01h tokens %0d, expected %s",
                         what, i, node.rom_rises[i].ram, node.rom_rises[i].roms, node.rom_rises[i].ram_dropped,
                         node.rom_rises[i].rom_dropped, node.rom_rises[i].tokens,
                         cand_sess_text(expected)));
  end
endtask


// ----------------------------------------------------------------------------
// Run set-up
// ----------------------------------------------------------------------------
// Every ROM's ROM_EXP holds its fault-free signature unless a test says
// otherwise. RAM slots run MATS over words 0 to 3, so that a mixed run stays
// short.
rom_sig_t rom_exp_model[SM_ROM_MAX];

// Part of a test that a row of the list runs, +ROM_PART=<n>
function automatic int rom_part();
  int part;
  if (!$value$plusargs("ROM_PART=%d", part)) part = 1;
  return part;
endfunction

task automatic rom_program(cand_cfg_t cfg, input bit log_en = 1'b0, input int stop_n = 0);
  for (int m = 0; m < S; m++) begin
    set_slot(m, cfg.ram_enable[m], cfg.ram_weight[m], cfg.ram_group[m]);
    owner[m].never_ack = cfg.ram_no_ack[m];
  end
  for (int r = 0; r < R; r++) begin
    rom_set(r, cfg.rom_enable[r], cfg.rom_weight[r], cfg.rom_group[r]);
    reg_write(slot_reg(SM_REG_ROM_EXP, r), rom_exp_model[r]);
    node.rom_owners[r].never_ack   = cfg.rom_no_ack[r];
    node.rom_owners[r].expect_mode = 1'b0;
  end
  reg_write(SM_REG_BUDGET, 32'(cfg.budget));
  reg_write(SM_REG_LOOPS, 32'(cfg.loops));
  reg_write(SM_REG_STOP_N, 32'(stop_n));
  if (cfg.ram_no_ack != '0 || cfg.rom_no_ack != '0) reg_write(SM_REG_QTIMEOUT, 32'd60);
  set_window(0, 3);
  reg_write(SM_REG_MODE, mode_word(cfg.parallel, SM_ALGO_MATS, log_en));
  pwr.budget[0] = cfg.budget;
endtask

// Good signatures into the expected values, and the macro models' read and
// pass counts restarted for the run
task automatic rom_arm(bit [3:0] good_exp = '1);
  for (int r = 0; r < R; r++) begin
    if (good_exp[r]) rom_exp_model[r] = node.rom_stores[r].good_signature();
    node.rom_stores[r].restart();
  end
endtask

// One run from START to run_done, with the model's sessions and results
// compared. Returns the plan and the expectation for further checks.
task automatic rom_run(cand_cfg_t cfg, string what, output cand_plan_t plan,
                       output rom_expect_t expected, input bit log_en = 1'b0,
                       input int stop_n = 0, input int max_cycles = 200000);
  bit        ok;
  bit [31:0] data;
  cand_plan(cfg, plan);
  rom_program(cfg, log_en, stop_n);
  pwr.reset_stats();
  node.rom_monitor_clear();
  start_run();
  // run_pass of the run before falls at this START
  node.rom_pass_high_cycles = 0;
  wait_done(max_cycles, ok);
  expected = rom_predict(plan, rom_exp_model);

  // first cycle of run_done: the verdict is already final
  reg_read(SM_REG_STATUS, data);
  tb_check(data[SM_ST_DONE] === 1'b1 && data[SM_ST_PASS] === expected.pass,
           $sformatf("%s: STATUS 0x%03h read at run_done, PASS expected %b", what, data,
                     expected.pass));
  rom_check_sessions(plan, what);
  rom_check_results(expected, what);
  reg_check(SM_REG_SLOT_DONE, 32'(plan.done), {what, ": SLOT_DONE"});
  reg_check(SM_REG_SLOT_FAIL, 32'd0, {what, ": SLOT_FAIL"});
  reg_check(SM_REG_UNSCHED, 32'(plan.unsched), {what, ": UNSCHED"});
  reg_check(SM_REG_QTIMED, 32'(plan.qtimed), {what, ": QTIMED"});
  reg_check(SM_REG_SESS_COUNT, 32'(plan.completed), {what, ": SESS_COUNT"});
  tb_check(pwr.held[0] == 0, {what, ": tokens still held after the run"});
  if (!expected.pass)
    tb_check(node.rom_pass_high_cycles == 0,
             $sformatf("%s: run_pass high for %0d cycles of a failing run", what,
                       node.rom_pass_high_cycles));
  for (int r = 0; r < R; r++) begin
    int streams = 0;
    foreach (plan.sessions[i])
      if (plan.sessions[i].roms[r] && !plan.sessions[i].rom_dropped[r]) streams++;
    tb_check(node.rom_complete_streams[r] == streams,
             $sformatf("%s: rom%0d read %0d whole streams at its pins, %0d sessions", what, r,
                       node.rom_complete_streams[r], streams));
  end
  tb_note($sformatf("%s: %0d sessions, ROM_DONE %01h ROM_FAIL %01h PASS %b", what,
                    plan.sessions.size(), expected.done, expected.fail, expected.pass));
endtask

// No fail record and no RAM verdict from ROM sessions
task automatic rom_check_no_records(string what);
  bit [31:0] data;
  reg_read(SM_REG_FIFO_STAT, data);
  tb_check(data[6:0] == 0 && data[8], $sformatf("%s: FIFO_STAT 0x%03h after ROM sessions", what,
                                                data));
  reg_read(SM_REG_STATUS, data);
  tb_check(!data[SM_ST_STOPPED], $sformatf("%s: STOPPED after ROM sessions", what));
  for (int m = 0; m < S; m++) reg_check(slot_reg(SM_REG_FAIL_CNT, m), 32'd0, {what, ": FAIL_CNT"});
endtask

function automatic cand_cfg_t rom_only(bit [3:0] roms, bit parallel);
  cand_cfg_t cfg = cand_default();
  cfg.rom_enable = roms;
  cfg.parallel   = parallel;
  return cfg;
endfunction

// ----------------------------------------------------------------------------
// Good signatures
// ----------------------------------------------------------------------------
task automatic test_rom_sig_good();
  cand_plan_t  plan;
  rom_expect_t e;
  bit [3:0]    all = 4'((1 << R) - 1);
  rom_owners_set(1'b0);
  rom_arm();
  rom_run(rom_only(all, 1'b1), "all ROMs parallel", plan, e);
  rom_check_no_records("all ROMs parallel");
  for (int r = 0; r < R; r++) begin
    tb_check(node.rom_complete_streams[r] == 1,
             $sformatf("rom%0d: %0d complete streams in the parallel session", r,
                       node.rom_complete_streams[r]));
    tb_check(node.rom_sessions_seen[r] == 1, $sformatf("rom%0d: %0d sessions", r,
                                                  node.rom_sessions_seen[r]));
  end
  tb_check(e.pass && e.done == all, "model: the good run does not pass");
  rom_arm();
  rom_run(rom_only(all, 1'b0), "all ROMs sequential", plan, e);
  for (int r = 0; r < R; r++)
    tb_check(node.rom_complete_streams[r] == 1,
             $sformatf("rom%0d: %0d complete streams in the sequential run", r,
                       node.rom_complete_streams[r]));
  // each small ROM alone
  for (int r = 1; r < R; r++) begin
    rom_arm();
    rom_run(rom_only(4'(1 << r), (rom_part() % 2 == 1)), $sformatf("rom%0d alone", r), plan, e);
  end
endtask

// ----------------------------------------------------------------------------
// Session time
// ----------------------------------------------------------------------------
task automatic rom_time_check(bit [3:0] roms, string what);
  cand_plan_t  plan;
  rom_expect_t e;
  bit [31:0]   cycles;
  longint      bound;
  rom_arm();
  rom_run(rom_only(roms, 1'b1), what, plan, e);
  reg_read(SM_REG_SESS_CYC, cycles);
  bound = rom_session_bound(plan.sessions[0].sweep);
  $display("ROM session time %s: SESS_CYC %0d, bound 2N+48 = %0d (N %0d)", what, cycles, bound,
           plan.sessions[0].sweep);
  tb_check(longint'(cycles) <= bound && cycles > 2 * plan.sessions[0].sweep,
           $sformatf("%s: SESS_CYC %0d against the bound %0d", what, cycles, bound));
endtask

task automatic test_rom_test_time();
  rom_owners_set(1'b0);
  for (int r = 1; r < R; r++) rom_time_check(4'(1 << r), $sformatf("rom%0d alone", r));
  rom_time_check(4'((1 << R) - 1), "every ROM in one session");
endtask

// ----------------------------------------------------------------------------
// Faulty ROMs
// ----------------------------------------------------------------------------
// One fault in each ROM of the run. Returns the ROMs whose fault changes
// the stream.
function automatic bit [3:0] rom_place_faults(rom_fault_kind_e kind, bit [3:0] roms);
  bit [3:0] active = '0;
  for (int r = 0; r < R; r++) begin
    node.rom_stores[r].clear_faults();
    if (!roms[r]) continue;
    for (int draw = 0; draw < 32; draw++) begin
      rom_fault_t f = node.rom_stores[r].draw_fault(kind);
      node.rom_stores[r].clear_faults();
      node.rom_stores[r].add_fault(f);
      if (node.rom_stores[r].session_signature(rom_words(r), 1) != node.rom_stores[r].good_signature()) begin
        active[r] = 1'b1;
        tb_note($sformatf("rom%0d fault %s after %0d draws", r, rom_fault_name(f), draw + 1));
        break;
      end
    end
  end
  return active;
endfunction

task automatic test_rom_faulty();
  cand_plan_t  plan;
  rom_expect_t e;
  bit [3:0]    all = 4'((1 << R) - 1);
  rom_owners_set(1'b0);
  for (int k = 0; k < RF_ALL_KINDS; k++) begin
    bit [3:0]        active;
    rom_fault_kind_e kind;
    // seed 1 takes the even classes, seed 2 the odd ones; ROM 0 only in
    // every other class of its seed to keep the run short
    bit [3:0] roms = all;
    if ((k % 2) != (rom_part() - 1) % 2) continue;
    if ((k / 2) % 2 == 1) roms[0] = 1'b0;
    rom_arm();
    active = rom_place_faults(rom_fault_kind_e'(k), roms);
    tb_check(active == roms, $sformatf("class %0d: faults active in %01h of %01h", k, active,
                                       roms));
    kind = rom_fault_kind_e'(k);
    rom_run(rom_only(roms, 1'b1), $sformatf("class %s", kind.name()), plan, e, 1'b1, 1);
    tb_check(e.fail == active, $sformatf("model: ROM_FAIL %01h for faults in %01h", e.fail,
                                         active));
    rom_check_no_records($sformatf("class %0d", k));
  end
  for (int r = 0; r < R; r++) node.rom_stores[r].clear_faults();
endtask

// ----------------------------------------------------------------------------
// Mixed runs, groups, weights and budgets
// ----------------------------------------------------------------------------
function automatic cand_cfg_t rom_mixed_cfg(int variant, bit parallel);
  cand_cfg_t cfg = cand_default();
  cfg.parallel = parallel;
  case (variant)
    // RAM slots and the small ROMs, loose budget, LOOPS 2
    0: begin
      cfg.ram_enable = 16'h0023;
      cfg.rom_enable = 4'b0110;
      cfg.loops      = 2;
    end
    // budget that splits the sessions, weights of both kinds
    1: begin
      cfg.ram_enable    = 16'h0104;
      cfg.ram_weight[2] = 3;
      cfg.ram_weight[8] = 2;
      cfg.rom_enable    = 4'b0110;
      cfg.rom_weight[1] = 3;
      cfg.rom_weight[2] = 2;
      cfg.budget        = 4;
      cfg.loops         = 2;
    end
    // ROM-only, the first candidate a ROM
    2: begin
      cfg.rom_enable    = 4'b0110;
      cfg.rom_weight[2] = 5;
      cfg.budget        = 7;
      cfg.loops         = 2;
    end
    // every ROM beside two RAM slots, ROM 0 included
    default: begin
      cfg.ram_enable = 16'h8001;
      cfg.rom_enable = 4'((1 << R) - 1);
    end
  endcase
  return cfg;
endfunction

task automatic rom_mixed(bit parallel);
  cand_plan_t  plan;
  rom_expect_t e;
  rom_owners_set(1'b0);
  for (int v = 0; v < 4; v++) begin
    if (v == 3 && rom_part() != 1) continue;
    rom_arm();
    rom_run(rom_mixed_cfg(v, parallel), $sformatf("set-up %0d", v), plan, e);
    foreach (plan.sessions[i]) tb_note(cand_sess_text(plan.sessions[i]));
    tb_check(e.pass, $sformatf("set-up %0d: model does not pass", v));
  end
endtask

task automatic test_rom_sched_groups();
  cand_plan_t  plan;
  rom_expect_t e;
  cand_cfg_t   cfg;
  rom_owners_set(1'b0);
  // ROMs 1 and 2 in one group, RAM slot 4 in the same group
  cfg              = cand_default();
  cfg.ram_enable   = 16'h0010;
  cfg.ram_group[4] = 3;
  cfg.rom_enable   = 4'b0110;
  cfg.rom_group[1] = 3;
  cfg.rom_group[2] = 3;
  rom_arm();
  rom_run(cfg, "ROMs sharing a group", plan, e);
  tb_check(plan.sessions.size() == 3, "model: a group of two ROMs gives two ROM sessions");
  // a RAM slot's group leaves the ROM session whole
  cfg.rom_group[2] = 5;
  rom_arm();
  rom_run(cfg, "RAM slot in a ROM's group", plan, e);
  tb_check(plan.sessions.size() == 2, "model: RAM slot and two ROMs give two sessions");
endtask

task automatic test_rom_unsched();
  cand_plan_t  plan;
  rom_expect_t e;
  cand_cfg_t   cfg;
  rom_owners_set(1'b0);
  cfg               = cand_default();
  cfg.ram_enable    = 16'h0003;
  cfg.rom_enable    = 4'b0110;
  cfg.rom_weight[1] = 9;
  cfg.budget        = 8;
  rom_arm();
  rom_run(cfg, "heavy ROM in a mixed run", plan, e);
  tb_check(e.unsched == 4'b0010 && !e.pass, "model: ROM 1 unscheduled");
  cfg.ram_enable = '0;
  rom_arm();
  rom_run(cfg, "heavy ROM in a ROM-only run", plan, e);
endtask

task automatic test_rom_qtimeout();
  cand_plan_t  plan;
  rom_expect_t e;
  cand_cfg_t   cfg;
  bit [31:0]   data;
  rom_owners_set(1'b0);
  reg_write(SM_REG_INT_STATUS, 32'hFFFF_FFFF);
  cfg               = cand_default();
  cfg.ram_enable    = 16'h0003;
  cfg.rom_enable    = 4'b0110;
  cfg.rom_no_ack[2] = 1'b1;
  rom_arm();
  rom_run(cfg, "ROM owner that never acknowledges", plan, e);
  tb_check(e.qtimed == 4'b0100 && !e.pass, "model: ROM 2 timed out");
  reg_read(SM_REG_INT_STATUS, data);
  tb_check(data[SM_INT_QTIMEOUT] === 1'b1, $sformatf("INT_STATUS 0x%03h without QTIMEOUT", data));
  cfg.ram_enable = '0;
  cfg.parallel   = 1'b0;
  rom_arm();
  rom_run(cfg, "ROM-only run with a silent owner", plan, e);
  rom_owners_set(1'b0);
endtask

// ----------------------------------------------------------------------------
// Mission ports beside test sessions
// ----------------------------------------------------------------------------
task automatic test_rom_mission_beside_march();
  cand_plan_t  plan;
  rom_expect_t e;
  cand_cfg_t   cfg;
  cfg            = cand_default();
  cfg.ram_enable = 16'h0013;
  cfg.loops      = 2;
  rom_owners_set(1'b0, '0, '1, 100);
  for (int r = 0; r < R; r++) begin
    node.rom_owners[r].reset_counters();
  end
  rom_arm();
  rom_run(cfg, "RAM sessions with ROM traffic", plan, e);
  rom_owners_set(1'b0);
  rom_owners_drain();
  for (int r = 0; r < R; r++) begin
    tb_check(node.rom_owners[r].reads > 200 && node.rom_owners[r].reads_checked + 2 >= node.rom_owners[r].reads,
             $sformatf("rom%0d: %0d mission reads, %0d checked", r, node.rom_owners[r].reads,
                       node.rom_owners[r].reads_checked));
    tb_check(node.rom_owners[r].max_wait == 0, $sformatf("rom%0d: a mission read waited %0d cycles",
                                                   r, node.rom_owners[r].max_wait));
    tb_check(node.rom_test_reads_total[r] == 0, $sformatf("rom%0d: %0d test reads in mission mode", r,
                                                     node.rom_test_reads_total[r]));
  end
endtask

task automatic test_rom_not_ready_in_test();
  cand_plan_t  plan;
  rom_expect_t e;
  rom_owners_set(1'b0);
  for (int r = 0; r < R; r++) begin
    node.rom_owners[r].hold_in_test = 1'b1;
    node.rom_owners[r].reset_counters();
  end
  rom_arm();
  rom_run(rom_only(4'b0110, 1'b1), "requests held in test mode", plan, e);
  rom_owners_drain();
  for (int r = 1; r < R; r++) begin
    node.rom_owners[r].hold_in_test = 1'b0;
    tb_check(node.rom_owners[r].acks == 1 && node.rom_owners[r].reads == 1,
             $sformatf("rom%0d: %0d acks, %0d reads after the session", r, node.rom_owners[r].acks,
                       node.rom_owners[r].reads));
  end
endtask

// ----------------------------------------------------------------------------
// Review findings
// ----------------------------------------------------------------------------
// A fault on the last read of the stream, the second read of word 0
task automatic test_rom_last_read();
  cand_plan_t  plan;
  rom_expect_t e;
  cand_cfg_t   cfg;
  rom_fault_t  f;
  rom_owners_set(1'b0);
  f = '{kind: RF_READ, addr: 0, bit_idx: 3, other: 0, value: 0, count: 2};
  for (int v = 0; v < 3; v++) begin
    cfg            = cand_default();
    cfg.rom_enable = 4'b0100;
    cfg.ram_enable = (v == 1) ? 16'h0000 : 16'h0009;
    cfg.parallel   = (v == 2);
    rom_arm();
    node.rom_stores[2].clear_faults();
    node.rom_stores[2].add_fault(f);
    rom_run(cfg, $sformatf("last read faulty, set-up %0d", v), plan, e);
    tb_check(e.fail == 4'b0100 && !e.pass, "model: the last read fault is found");
    tb_check(plan.sessions[$].roms == 4'b0100, "model: ROM 2 is not last");
  end
  // control: the first read of word 0
  f.count = 1;
  rom_arm();
  node.rom_stores[2].clear_faults();
  node.rom_stores[2].add_fault(f);
  rom_run(cfg, "first read faulty", plan, e);
  tb_check(e.fail == 4'b0100, "model: the first read fault is found");
  node.rom_stores[2].clear_faults();
endtask

// A fault in chosen loop passes, ROM_SIG keeps the first failing signature
task automatic test_rom_loops();
  cand_plan_t  plan;
  rom_expect_t e;
  cand_cfg_t   cfg;
  int          pass_sets[3][$] = '{'{1}, '{2}, '{1, 3}};
  int          loops[3] = '{2, 2, 3};
  rom_owners_set(1'b0);
  foreach (loops[i]) begin
    cfg            = rom_only(4'b0110, (rom_part() % 2 == 1));
    cfg.loops      = loops[i];
    rom_arm();
    for (int r = 1; r < R; r++) begin
      node.rom_stores[r].clear_faults();
      for (int k = 0; k < pass_sets[i].size(); k++)
        node.rom_stores[r].add_fault('{kind: RF_PASS, addr: (k * 37 + r) % rom_words(r),
                                 bit_idx: (k + r) % rom_width(r), other: 0, value: 0,
                                 count: pass_sets[i][k]});
    end
    rom_run(cfg, $sformatf("LOOPS %0d, faults in passes %p", loops[i], pass_sets[i]), plan, e);
    tb_check(e.fail == 4'b0110, "model: the pass faults are found");
  end
  for (int r = 0; r < R; r++) node.rom_stores[r].clear_faults();
endtask

// ----------------------------------------------------------------------------
// ABORT and core reset inside ROM sessions
// ----------------------------------------------------------------------------
// Stages by the number of test reads of the ROM seen at its pins, negative
// for the quiesce and token waits
task automatic rom_wait_stage(int r, int stage);
  int count = 0;
  if (stage == -2) begin
    wait (rom_quiesce_req[r] === 1'b1);
    @(posedge clk);
  end else if (stage == -1) begin
    wait (pwr_req === 1'b1);
    @(posedge clk);
  end else if (stage == -3) begin
    // between loop passes: the first session's request has fallen
    wait (rom_quiesce_req[r] === 1'b1);
    wait (rom_quiesce_req[r] === 1'b0);
  end else begin
    int n = 2 * rom_words(r);
    while (int'(node.rom_test_reads[r]) < (stage < n ? stage : n) && count < 100000) begin
      @(posedge clk);
      count++;
    end
    if (stage > n) wait_clk(stage - n);
  end
endtask

task automatic test_rom_abort();
  int          r = (rom_part() % 2 == 1) ? 2 : 1;
  int          n = 2 * rom_words(r);
  int          stages[$] = '{-2, -1, 1, n / 4, n / 2, n - 2, n - 1, n, n + 1, n + 4, -3};
  bit [3:0]    mask = 4'(1 << r);
  rom_expect_t e;
  cand_plan_t  plan;
  rom_owners_set(1'b0);
  foreach (stages[i]) begin
    bit        faulty = i % 2;
    bit        ok;
    bit [31:0] status;
    bit [31:0] done;
    bit [31:0] fail;
    bit [31:0] sig;
    bit [31:0] count;
    int        reads_then;
    rom_sig_t  model_sig;
    cand_cfg_t cfg;

    rom_arm();
    node.rom_stores[r].clear_faults();
    if (faulty) node.rom_stores[r].add_fault('{kind: RF_FLIP, addr: 0, bit_idx: 0, other: 0, value: 0,
                                          count: 1});
    model_sig = node.rom_stores[r].session_signature(rom_words(r), 1);
    if (stage_quiesce(stages[i])) node.rom_owners[r].ack_delay = 40;
    if (stages[i] == -1) pwr.latency_min = 40;
    if (stages[i] == -1) pwr.latency_max = 40;
    cfg       = rom_only(mask, 1'b1);
    cfg.loops = (stages[i] == -3) ? 2 : 1;
    rom_program(cfg);
    node.rom_monitor_clear();
    start_run();
    rom_wait_stage(r, stages[i]);
    reads_then = int'(node.rom_test_reads[r]);
    reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_ABORT);
    wait_done(100000, ok);
    node.rom_owners[r].ack_delay = 3;
    pwr.latency_min = 1;
    pwr.latency_max = 1;
    reg_read(SM_REG_STATUS, status);
    reg_read(SM_REG_ROM_DONE, done);
    reg_read(SM_REG_ROM_FAIL, fail);
    reg_read(slot_reg(SM_REG_ROM_SIG, r), sig);
    reg_read(SM_REG_SESS_COUNT, count);
    tb_note($sformatf("abort at stage %0d (%0d reads at the pins): ROM_DONE %01h FAIL %01h SIG %08h",
                      stages[i], reads_then, done, fail, sig));
    // An ABORT that meets the end of the run may find it idle
    tb_check(status[SM_ST_DONE] === 1'b1, $sformatf("stage %0d: STATUS 0x%03h", stages[i], status));
    if (reads_then < n)
      tb_check(status[SM_ST_ABORTED], $sformatf("stage %0d: not ABORTED", stages[i]));
    tb_check(status[SM_ST_PASS] == (!status[SM_ST_ABORTED] && !faulty),
             $sformatf("stage %0d: STATUS 0x%03h with the fault %b", stages[i], status, faulty));
    // A stream read whole at the pins before the write was issued whole;
    // one three or more reads short was not, as the pins lag the issue by
    // at most two cycles
    if (reads_then >= n || stages[i] == -3)
      tb_check(done == 32'(mask), $sformatf("stage %0d: not compared", stages[i]));
    if (stages[i] == -3) tb_check(status[SM_ST_ABORTED], "between passes: not ABORTED");
    if ((reads_then <= n - 4 || stages[i] < 0) && stages[i] != -3)
      tb_check(done == 0 && fail == 0 && sig == 0 && count == 0,
               $sformatf("stage %0d: a cut stream gave DONE %01h FAIL %01h SIG %08h COUNT %0d",
                         stages[i], done, fail, sig, count));
    if (done[r]) begin
      tb_check(sig == model_sig && fail[r] == faulty && count == 1,
               $sformatf("stage %0d: compared stream SIG %08h FAIL %b COUNT %0d, model %08h %b",
                         stages[i], sig, fail[r], count, model_sig, faulty));
    end else
      tb_check(fail == 0 && sig == 0 && count == 0,
               $sformatf("stage %0d: uncompared stream FAIL %01h SIG %08h", stages[i], fail, sig));
    wait_clk(4);
  end
  node.rom_stores[r].clear_faults();
  // the next run starts from the initial value
  rom_arm();
  rom_run(rom_only(mask, 1'b1), "good run after the aborts", plan, e);
endtask

function automatic bit stage_quiesce(int stage);
  return stage == -2;
endfunction

task automatic test_rom_core_reset();
  int          r = 2;
  int          n = 2 * rom_words(r);
  int          stages[$] = '{-2, -1, 1, n / 2, n - 1, n + 2};
  rom_expect_t e;
  cand_plan_t  plan;
  foreach (stages[i]) begin
    bit [31:0] data;
    rom_owners_set(1'b0);
    rom_arm();
    if (stage_quiesce(stages[i])) node.rom_owners[r].ack_delay = 40;
    if (stages[i] == -1) begin
      pwr.latency_min = 40;
      pwr.latency_max = 40;
    end
    rom_program(rom_only(4'b0100, 1'b1));
    node.rom_monitor_clear();
    start_run();
    rom_wait_stage(r, stages[i]);
    rom_owners_set(1'b0, '0, 4'b0100, 50);
    pulse_rst(3);
    node.rom_owners[r].ack_delay = 3;
    pwr.latency_min = 1;
    pwr.latency_max = 1;
    wait_clk(8);
    tb_check(rom_quiesce_req === '0, $sformatf("stage %0d: quiesce request after the reset",
                                               stages[i]));
    tb_check(pwr.held[0] == 0, $sformatf("stage %0d: tokens held 8 cycles after the reset",
                                         stages[i]));
    tb_check(run_done !== 1'b1, $sformatf("stage %0d: run_done after a core reset", stages[i]));
    reg_read(SM_REG_STATUS, data);
    tb_check(!data[SM_ST_DONE] && !data[SM_ST_BUSY], $sformatf("stage %0d: STATUS 0x%03h",
                                                                stages[i], data));
    reg_check(SM_REG_ROM_DONE, 0, "ROM_DONE after reset");
    reg_check(SM_REG_ROM_FAIL, 0, "ROM_FAIL after reset");
    for (int k = 0; k < R; k++) begin
      reg_check(slot_reg(SM_REG_ROM_CFG, k), 32'h001, "ROM_CFG after reset");
      reg_check(slot_reg(SM_REG_ROM_EXP, k), 0, "ROM_EXP after reset");
      reg_check(slot_reg(SM_REG_ROM_SIG, k), 0, "ROM_SIG after reset");
    end
    rom_owners_set(1'b0);
    rom_owners_drain();
  end
  rom_arm();
  rom_run(rom_only(4'b0110, 1'b1), "good run after the resets", plan, e);
endtask

// ----------------------------------------------------------------------------
// Holds of a ROM session
// ----------------------------------------------------------------------------
// A stop left by the last read of a RAM session holds the ROM session that
// follows until RESUME. RAM slot 4 has a stuck-at-1 cell at both ends of the
// window, so every r0 element of March C- fails, the last read of the
// session among them, and STOP_N 1 stops on each.
task automatic test_rom_stop_fifo();
  cand_cfg_t   cfg;
  cand_plan_t  plan;
  rom_expect_t e;
  bit          ok;
  bit [31:0]   data;
  int          stops;
  int          count;
  int          reads_in_stop;

  rom_owners_set(1'b0);
  rom_arm();
  mem[4].clear_faults();
  mem[4].add_fault(make_fault(FK_SAF, 4, 0, 7, .value(1'b1)));
  mem[4].add_fault(make_fault(FK_SAF, 4, 127, 7, .value(1'b1)));
  cfg            = cand_default();
  cfg.parallel   = 1'b0;
  cfg.ram_enable = 16'h0010;
  cfg.rom_enable = 4'b0100;
  cand_plan(cfg, plan);
  rom_program(cfg, 1'b1, 1);
  set_window(0, 127);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MARCHC, 1'b1));
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
  node.rom_monitor_clear();
  start_run();

  stops         = 0;
  count         = 0;
  reads_in_stop = 0;
  while (run_done !== 1'b1 && count < 40000) begin
    reg_read(SM_REG_STATUS, data);
    if (data[SM_ST_STOPPED]) begin
      int reads_then = node.rom_test_reads_total[2];
      stops++;
      wait_clk(300);
      reads_in_stop += node.rom_test_reads_total[2] - reads_then;
      tb_check(rom_quiesce_ack[2] !== 1'b1 || node.rom_test_reads[2] == 0,
               $sformatf("stop %0d: ROM session going on in a stop", stops));
      reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_RESUME);
    end
    count++;
  end
  tb_check(run_done === 1'b1, "run not done after the stops");
  tb_note($sformatf("%0d stops before the ROM session", stops));
  tb_check(stops >= 2, $sformatf("%0d stops", stops));
  tb_check(reads_in_stop == 0, $sformatf("%0d ROM test reads while stopped", reads_in_stop));
  reg_check(slot_reg(SM_REG_FAIL_CNT, 4), 32'(stops), "FAIL_CNT4 against the stops");
  reg_read(SM_REG_FIFO_STAT, data);
  tb_check(data[6:0] == 7'(stops), $sformatf("FIFO level %0d after %0d stops", data[6:0], stops));
  e = rom_predict(plan, rom_exp_model, 16'h0010);
  rom_check_results(e, "ROM session after the stops");
  tb_check(node.rom_complete_streams[2] == 1, "ROM 2 stream not read whole once");
  reg_write(SM_REG_STOP_N, 32'd0);
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
  mem[4].clear_faults();
endtask

// HOLD_LIMIT in a key-on ROM session: the tokens go back at most 16 cycles
// after the limit and are asked for again, SESS_CYC counts the hold, and the
// signature is that of the run without it.
longint rom_grant_cycles[$];
longint rom_release_cycles[$];
bit     rom_pwr_watch;

task automatic rom_pwr_watcher();
  rom_grant_cycles.delete();
  rom_release_cycles.delete();
  while (rom_pwr_watch) begin
    @(posedge clk);
    if (pwr_grant === 1'b1) rom_grant_cycles.push_back(longint'(cycle));
    if (pwr_rel === 1'b1) rom_release_cycles.push_back(longint'(cycle));
  end
endtask

task automatic test_rom_hold_limit();
  cand_plan_t  plan;
  rom_expect_t e;
  bit [31:0]   plain_cycles;
  bit [31:0]   held_cycles;
  int          limit = 100;

  rom_owners_set(1'b0);
  rom_arm();
  rom_run(rom_only(4'b0110, 1'b1), "without a hold limit", plan, e);
  reg_read(SM_REG_SESS_CYC, plain_cycles);

  rom_arm();
  reg_write(SM_REG_HOLD_LIMIT, 32'(limit));
  pwr.latency_min = 20;
  pwr.latency_max = 20;
  rom_pwr_watch = 1'b1;
  fork
    rom_pwr_watcher();
  join_none
  rom_run(rom_only(4'b0110, 1'b1), "hold limit 100", plan, e);
  rom_pwr_watch = 1'b0;
  wait_clk(2);
  reg_read(SM_REG_SESS_CYC, held_cycles);
  pwr.latency_min = 1;
  pwr.latency_max = 1;
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);

  $display("ROM session with HOLD_LIMIT %0d: SESS_CYC %0d, %0d without, %0d grants", limit,
           held_cycles, plain_cycles, rom_grant_cycles.size());
  tb_check(rom_grant_cycles.size() >= 2 * rom_words(1) / limit,
           $sformatf("%0d grants in a session of %0d reads with HOLD_LIMIT %0d",
                     rom_grant_cycles.size(), 2 * rom_words(1), limit));
  tb_check(rom_release_cycles.size() == rom_grant_cycles.size(),
           $sformatf("%0d releases for %0d grants", rom_release_cycles.size(),
                     rom_grant_cycles.size()));
  foreach (rom_release_cycles[i])
    if (i < rom_grant_cycles.size())
      tb_check(rom_release_cycles[i] - rom_grant_cycles[i] <= limit + 16 + 1,
               $sformatf("grant %0d held %0d cycles, limit %0d", i,
                         rom_release_cycles[i] - rom_grant_cycles[i], limit));
  tb_check(held_cycles > plain_cycles + 20 * (rom_grant_cycles.size() - 1),
           $sformatf("SESS_CYC %0d with holds, %0d without", held_cycles, plain_cycles));
endtask

// ----------------------------------------------------------------------------
// Dispatcher
// ----------------------------------------------------------------------------
task automatic run_rom_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "rom_sig_good":             test_rom_sig_good();
    "rom_test_time":            test_rom_test_time();
    "rom_faulty":               test_rom_faulty();
    "rom_mixed_par":            rom_mixed(1'b1);
    "rom_mixed_seq":            rom_mixed(1'b0);
    "rom_sched_groups":         test_rom_sched_groups();
    "rom_unsched":              test_rom_unsched();
    "rom_qtimeout":             test_rom_qtimeout();
    "rom_mission_beside_march": test_rom_mission_beside_march();
    "rom_not_ready_in_test":    test_rom_not_ready_in_test();
    "rom_last_read":            test_rom_last_read();
    "rom_loops":                test_rom_loops();
    "rom_abort":                test_rom_abort();
    "rom_core_reset":           test_rom_core_reset();
    "rom_stop_fifo":            test_rom_stop_fifo();
    "rom_hold_limit":           test_rom_hold_limit();
    default:                    found = 1'b0;
  endcase
endtask

// ----------------------------------------------------------------------------
// ROM runs of the fault detection campaign
// ----------------------------------------------------------------------------
// Nine classes: the seven kinds of the macro model, with the bit line and
// word line kinds taken at each stuck value.
localparam int ROM_FD_CLASSES = 9;

function automatic string rom_fd_class_name(int cls);
  case (cls)
    0:       return "ROM cell flip";
    1:       return "ROM bit line stuck at 0";
    2:       return "ROM bit line stuck at 1";
    3:       return "ROM word line reads 0";
    4:       return "ROM word line reads 1";
    5:       return "ROM decoder, a reads word b";
    6:       return "ROM decoder, a reads a AND b";
    7:       return "ROM decoder, a reads a OR b";
    default: return "ROM decoder, a selects no word";
  endcase
endfunction

function automatic rom_fault_t rom_fd_draw(int r, int cls);
  rom_fault_t f;
  case (cls)
    0:       f = node.rom_stores[r].draw_fault(RF_FLIP);
    1, 2:    f = node.rom_stores[r].draw_fault(RF_BITLINE);
    3, 4:    f = node.rom_stores[r].draw_fault(RF_WORDLINE);
    5:       f = node.rom_stores[r].draw_fault(RF_AF_OTHER);
    6:       f = node.rom_stores[r].draw_fault(RF_AF_AND);
    7:       f = node.rom_stores[r].draw_fault(RF_AF_OR);
    default: f = node.rom_stores[r].draw_fault(RF_AF_NONE);
  endcase
  if (cls inside {1, 3}) f.value = 1'b0;
  if (cls inside {2, 4}) f.value = 1'b1;
  return f;
endfunction

// Run k of the campaign places one fault of class k mod 9 in each ROM, ROM 0
// only in the first nine runs because its session alone is 32,800 cycles.
// Placement draws again until the fault changes the stream, and the draws
// are reported. A fault counts as found when ROM_FAIL is set, and design
// and model agree when ROM_SIG equals the model's faulty signature.
task automatic rom_fault_detect(int first_index, int parts, int part, ref int total,
                                ref int found, ref int agree, ref string misses[$]);
  int rom_runs;
  int tot_class[ROM_FD_CLASSES];
  int det_class[ROM_FD_CLASSES];
  int inactive_draws;

  if (!$value$plusargs("ROM_RUNS=%d", rom_runs)) rom_runs = 36;
  foreach (tot_class[n]) begin
    tot_class[n] = 0;
    det_class[n] = 0;
  end
  inactive_draws = 0;
  node.rom_stream_check = 1'b1;
  rom_owners_set(1'b0);
  for (int run = 0; run < rom_runs; run++) begin
    int         cls = run % ROM_FD_CLASSES;
    bit [3:0]   roms = 4'((1 << R) - 1);
    rom_fault_t placed[SM_ROM_MAX];
    rom_sig_t   model_sig[SM_ROM_MAX];
    bit         ok;
    bit [31:0]  fail;

    if (!march_in_part(first_index + run, parts, part)) continue;
    if (run >= ROM_FD_CLASSES && R > 1) roms[0] = 1'b0;
    rom_arm();
    for (int r = 0; r < R; r++) begin
      node.rom_stores[r].clear_faults();
      if (!roms[r]) continue;
      for (int draw = 0; draw < 64; draw++) begin
        node.rom_stores[r].clear_faults();
        placed[r] = rom_fd_draw(r, cls);
        node.rom_stores[r].add_fault(placed[r]);
        model_sig[r] = node.rom_stores[r].session_signature(rom_words(r), 1);
        if (model_sig[r] != rom_exp_model[r]) break;
        inactive_draws++;
      end
      if (model_sig[r] == rom_exp_model[r])
        tb_error($sformatf("rom%0d %s: no active fault in 64 draws", r, rom_fd_class_name(cls)));
    end
    rom_program(rom_only(roms, 1'b1));
    node.rom_monitor_clear();
    start_run();
    wait_done(100000, ok);
    reg_read(SM_REG_ROM_FAIL, fail);
    for (int r = 0; r < R; r++) begin
      bit [31:0] sig;
      if (!roms[r]) continue;
      reg_read(slot_reg(SM_REG_ROM_SIG, r), sig);
      total++;
      tot_class[cls]++;
      if (fail[r]) begin
        found++;
        det_class[cls]++;
      end else
        misses.push_back($sformatf("rom%0d %s", r, rom_fault_name(placed[r])));
      if (sig == model_sig[r] && fail[r] == (model_sig[r] != rom_exp_model[r])) agree++;
      else
        tb_error($sformatf("rom%0d %s: ROM_SIG %08h FAIL %b, model %08h", r,
                           rom_fault_name(placed[r]), sig, fail[r], model_sig[r]));
    end
    for (int r = 0; r < R; r++) node.rom_stores[r].clear_faults();
  end
  for (int n = 0; n < ROM_FD_CLASSES; n++)
    $display("fault class %s detected %3d of %3d", march_pad(rom_fd_class_name(n), 38),
             det_class[n], tot_class[n]);

  // One fault of each class in ROM 2, in an in-field pass at 16 in 16
  foreach (tot_class[n]) begin
    tot_class[n] = 0;
    det_class[n] = 0;
  end
  for (int cls = 0; cls < ROM_FD_CLASSES && R > 2; cls++) begin
    sm_ref_te_rom_pkg::sm_ref_te_rom_cfg   c;
    sm_ref_te_rom_pkg::sm_ref_te_rom_model m;
    rom_fault_t                            placed;
    rom_sig_t                              model_sig;
    rom_sig_t                              good;
    bit [31:0]                             fail;
    bit [31:0]                             sig;

    if (!march_in_part(first_index + rom_runs + cls, parts, part)) continue;
    good = node.rom_stores[2].good_signature();
    for (int draw = 0; draw < 64; draw++) begin
      node.rom_stores[2].clear_faults();
      placed = rom_fd_draw(2, cls);
      node.rom_stores[2].add_fault(placed);
      model_sig = node.rom_stores[2].session_signature(rom_words(2), 1);
      if (model_sig != good) break;
      inactive_draws++;
    end
    c = trm_new_cfg(16'h0, 4'b0100, 16, 16);
    m = new();
    trm_program_roms(c);
    trm_run(c, m, $sformatf("in-field %s", rom_fd_class_name(cls)));
    reg_read(SM_REG_ROM_TE_FAIL, fail);
    reg_read(slot_reg(SM_REG_ROM_TE_SIG, 2), sig);
    total++;
    tot_class[cls]++;
    if (fail[2]) begin
      found++;
      det_class[cls]++;
    end else misses.push_back($sformatf("rom2 in-field %s", rom_fault_name(placed)));
    if (sig == model_sig && fail[2] == (model_sig != good)) agree++;
    else
      tb_error($sformatf("rom2 in-field %s: ROM_TE_SIG %08h FAIL %b, model %08h",
                         rom_fault_name(placed), sig, fail[2], model_sig));
    node.rom_stores[2].clear_faults();
  end
  for (int n = 0; n < ROM_FD_CLASSES; n++)
    $display("fault class %s detected %3d of %3d",
             march_pad({rom_fd_class_name(n), ", in-field"}, 38), det_class[n], tot_class[n]);
  $display("ROM fault placement: %0d inactive draws taken again", inactive_draws);
  rom_owners_set(1'b0);
endtask
