// ============================================================================
// tests_rom_rand.svh : constrained-random key-on and in-field ROM runs
// ============================================================================

// ============================================================================
// Random draws
// ============================================================================
// ROM 0 alone takes about 33,000 cycles a session, so few runs draw it
function automatic bit [3:0] rom_rand_roms(int rom0_pct);
  bit [3:0] roms;
  do begin
    roms = 4'($urandom_range((1 << R) - 1, 1));
    if (R > 1 && $urandom_range(99) >= rom0_pct) roms[0] = 1'b0;
  end while (roms == '0);
  return roms;
endfunction

function automatic int rom_rand_group();
  return ($urandom_range(1, 0) == 0) ? 0 : $urandom_range(3, 1);
endfunction

// Mostly light, so that fewer members are left unscheduled
function automatic int rom_rand_weight();
  return ($urandom_range(3, 0) == 0) ? $urandom_range(8, 5) : $urandom_range(4, 1);
endfunction

// Key-on set-up: RAM slots over the short MATS window beside random ROMs,
// weights, groups, budget, loops and session mode
function automatic cand_cfg_t rom_rand_cfg(bit allow_no_ack);
  cand_cfg_t cfg = cand_default();
  int        ram_count;
  cfg.parallel   = 1'($urandom_range(1, 0));
  cfg.rom_enable = rom_rand_roms(15);
  ram_count      = $urandom_range(3, 0);
  for (int k = 0; k < ram_count; k++) cfg.ram_enable[$urandom_range(S - 1)] = 1'b1;
  foreach (cfg.ram_weight[m]) begin
    cfg.ram_weight[m] = rom_rand_weight();
    cfg.ram_group[m]  = rom_rand_group();
  end
  foreach (cfg.rom_weight[r]) begin
    cfg.rom_weight[r] = rom_rand_weight();
    cfg.rom_group[r]  = rom_rand_group();
  end
  cfg.budget = ($urandom_range(3, 0) == 0) ? 255 : $urandom_range(15, 2);
  case ($urandom_range(9, 0))
    0:       cfg.loops = 3;
    1, 2, 3: cfg.loops = 2;
    default: cfg.loops = 1;
  endcase
  if (cfg.rom_enable[0]) cfg.loops = 1;

  // one member whose owner never acknowledges, in some runs
  if (allow_no_ack && $urandom_range(5, 0) == 0) begin
    int members[$];
    int pick;
    for (int m = 0; m < S; m++) if (cfg.ram_enable[m]) members.push_back(m);
    for (int r = 0; r < R; r++) if (cfg.rom_enable[r]) members.push_back(S + r);
    pick = members[$urandom_range(members.size() - 1)];
    if (pick < S) cfg.ram_no_ack[pick] = 1'b1;
    else cfg.rom_no_ack[pick-S] = 1'b1;
  end
  return cfg;
endfunction

function automatic string rom_rand_text(cand_cfg_t cfg);
  string text;
  text = $sformatf("%s budget %0d loops %0d ram %04h rom %01h no-ack %04h/%01h",
                   cfg.parallel ? "parallel" : "serial", cfg.budget, cfg.loops, cfg.ram_enable,
                   cfg.rom_enable, cfg.ram_no_ack, cfg.rom_no_ack);
  for (int r = 0; r < R; r++)
    if (cfg.rom_enable[r])
      text = {text, $sformatf(" rom%0d w%0d g%0d", r, cfg.rom_weight[r], cfg.rom_group[r])};
  for (int m = 0; m < S; m++)
    if (cfg.ram_enable[m])
      text = {text, $sformatf(" mem%0d w%0d g%0d", m, cfg.ram_weight[m], cfg.ram_group[m])};
  return text;
endfunction

// Faults of the first kinds of the macro model on some of the ROMs given,
// whose earlier faults are cleared. Pass faults fall in a pass the run
// makes.
function automatic void rom_rand_faults(bit [3:0] roms, int loops, int kinds);
  for (int r = 0; r < R; r++) begin
    if (!roms[r]) continue;
    node.rom_stores[r].clear_faults();
    if ($urandom_range(1, 0) == 0) continue;
    for (int n = $urandom_range(2, 1); n > 0; n--) begin
      rom_fault_t f;
      f = node.rom_stores[r].draw_fault(rom_fault_kind_e'($urandom_range(kinds - 1)));
      if (f.kind == RF_PASS) f.count = $urandom_range(loops, 1);
      node.rom_stores[r].add_fault(f);
      tb_note($sformatf("rom%0d fault %s", r, rom_fault_name(f)));
    end
  end
endfunction

// ============================================================================
// Key-on runs cut by ABORT
// ============================================================================
// The ABORT falls at a random cycle of the run's expected length. Each ROM's
// passes whose stream was read whole at the pins are the compared ones,
// because a stream is compared exactly when its reads were all issued and
// every issued read reaches the pins. Only the last started pass of a ROM
// may be cut. The sessions seen must be the plan's first ones.
task automatic rom_rand_abort_run(cand_cfg_t cfg, string what);
  cand_plan_t  plan;
  rom_expect_t e;
  int          length;
  int          delay;
  int          count;
  bit          ok;
  longint      write_start;
  longint      write_end;
  longint      done_cycle;
  bit [31:0]   status;
  int          passes[SM_ROM_MAX];
  int          started[SM_ROM_MAX];

  cand_plan(cfg, plan);
  length = 0;
  foreach (plan.sessions[i])
    length += plan.sessions[i].is_rom ? 2 * plan.sessions[i].sweep + 60 : 120;
  delay = $urandom_range(length, 1);
  rom_program(cfg);
  pwr.reset_stats();
  node.rom_monitor_clear();
  start_run();
  node.rom_pass_high_cycles = 0;

  count       = 0;
  write_start = -1;
  write_end   = -1;
  while (count < delay && run_done !== 1'b1) begin
    @(posedge clk);
    count++;
  end
  if (run_done !== 1'b1) begin
    write_start = longint'(cycle);
    reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_ABORT);
    write_end = longint'(cycle);
  end
  wait_done(200000, ok);
  done_cycle = longint'(cycle);
  wait_clk(4);
  reg_read(SM_REG_STATUS, status);
  tb_note($sformatf("%s: ABORT after %0d of about %0d cycles, STATUS 0x%03h, %0d of %0d sessions started",
                    what, delay, length, status, node.rom_rises.size(), plan.sessions.size()));

  // an ABORT that met the end of the run, or none written
  if (!status[SM_ST_ABORTED]) begin
    tb_check(write_start < 0 || done_cycle <= write_end + 2,
             $sformatf("%s: ABORT written in cycles %0d to %0d, run done in %0d without ABORTED",
                       what, write_start, write_end, done_cycle));
    e = rom_predict(plan, rom_exp_model);
    rom_check_sessions(plan, what);
    rom_check_results(e, what);
    return;
  end
  tb_check(write_start >= 0, {what, ": ABORTED without an ABORT written"});

  // sessions started: the first ones of the plan, the last one perhaps cut
  // before its token request
  if (node.rom_rises.size() > plan.sessions.size())
    tb_error($sformatf("%s: %0d sessions seen, plan has %0d", what, node.rom_rises.size(),
                       plan.sessions.size()));
  foreach (node.rom_rises[i]) begin
    if (i >= plan.sessions.size()) break;
    if (node.rom_rises[i].ram != plan.sessions[i].ram ||
        node.rom_rises[i].roms != plan.sessions[i].roms ||
        (node.rom_rises[i].tokens != plan.sessions[i].tokens &&
         i + 1 < node.rom_rises.size()))
      tb_error($sformatf("%s: session %0d seen ram %04h rom %01h tokens %0d, expected %s", what, i,
                         node.rom_rises[i].ram, node.rom_rises[i].roms, node.rom_rises[i].tokens,
                         cand_sess_text(plan.sessions[i])));
  end

  // expected ROM registers from the passes read whole
  e.done    = '0;
  e.fail    = '0;
  e.unsched = plan.rom_unsched;
  e.qtimed  = plan.rom_qtimed;
  e.pass    = 1'b0;
  foreach (e.sig[r]) begin
    e.sig[r]   = '0;
    passes[r]  = 0;
    started[r] = 0;
  end
  foreach (plan.sessions[i]) begin
    if (i >= node.rom_rises.size()) break;
    for (int r = 0; r < R; r++) begin
      rom_sig_t sig;
      if (!plan.sessions[i].roms[r]) continue;
      started[r]++;
      if (started[r] > int'(node.rom_complete_streams[r])) continue;
      passes[r]++;
      e.done[r] = 1'b1;
      sig = node.rom_stores[r].session_signature(plan.sessions[i].sweep, passes[r]);
      if (!e.fail[r]) begin
        e.sig[r] = sig;
        if (sig != rom_exp_model[r]) e.fail[r] = 1'b1;
      end
    end
  end
  for (int r = 0; r < R; r++)
    tb_check(int'(node.rom_complete_streams[r]) == started[r] ||
             int'(node.rom_complete_streams[r]) == started[r] - 1,
             $sformatf("%s: rom%0d read %0d streams whole in %0d started sessions", what, r,
                       node.rom_complete_streams[r], started[r]));

  tb_note($sformatf("%s: ROM streams read whole %0d/%0d/%0d, ROM_DONE %01h ROM_FAIL %01h expected",
                    what, node.rom_complete_streams[0], node.rom_complete_streams[1],
                    node.rom_complete_streams[2], e.done, e.fail));
  reg_check(SM_REG_ROM_DONE, 32'(e.done), {what, ": ROM_DONE"});
  reg_check(SM_REG_ROM_FAIL, 32'(e.fail), {what, ": ROM_FAIL"});
  for (int r = 0; r < R; r++)
    reg_check(slot_reg(SM_REG_ROM_SIG, r), e.sig[r], $sformatf("%s: ROM_SIG[%0d]", what, r));
  tb_check(status[SM_ST_DONE] && !status[SM_ST_PASS] && !status[SM_ST_BUSY],
           $sformatf("%s: STATUS 0x%03h after ABORT", what, status));
  tb_check(run_pass !== 1'b1 && node.rom_pass_high_cycles == 0,
           $sformatf("%s: run_pass high for %0d cycles of an aborted run", what,
                     node.rom_pass_high_cycles));
  reg_check(SM_REG_SLOT_FAIL, 32'd0, {what, ": SLOT_FAIL"});
  tb_check(pwr.held[0] == 0, {what, ": tokens still held after the aborted run"});
  tb_check(rom_quiesce_req === '0 && quiesce_req === '0,
           $sformatf("%s: quiesce requests %01h/%04h left high", what, rom_quiesce_req,
                     quiesce_req));
endtask

// ============================================================================
// Key-on random runs
// ============================================================================
// Every run draws its set-up, faults and expected values. About one run in
// eight gives a ROM a wrong ROM_EXP, and one in three is cut by ABORT.
task automatic test_rom_rand();
  int runs;
  if (!$value$plusargs("RUNS=%d", runs)) runs = 14;
  rom_owners_set(1'b0);
  for (int run = 0; run < runs; run++) begin
    cand_cfg_t   cfg;
    cand_plan_t  plan;
    rom_expect_t e;
    bit          abort;
    string       what;

    abort = $urandom_range(2, 0) == 0;
    cfg   = rom_rand_cfg(!abort);
    what  = $sformatf("random run %0d%s", run, abort ? " with ABORT" : "");
    tb_note($sformatf("%s: %s", what, rom_rand_text(cfg)));
    rom_arm();
    for (int r = 0; r < R; r++) node.rom_stores[r].clear_faults();
    rom_rand_faults(cfg.rom_enable, cfg.loops, RF_ALL_KINDS);
    for (int r = 0; r < R; r++)
      if (cfg.rom_enable[r] && $urandom_range(7, 0) == 0) begin
        rom_exp_model[r] = $urandom;
        tb_note($sformatf("rom%0d ROM_EXP %08h", r, rom_exp_model[r]));
      end
    if (abort) rom_rand_abort_run(cfg, what);
    else begin
      rom_run(cfg, what, plan, e, 1'($urandom_range(1, 0)));
      foreach (plan.sessions[i]) tb_note(cand_sess_text(plan.sessions[i]));
      rom_check_no_records(what);
    end
    wait_clk(8);
    rom_owners_drain();
  end
  reg_write(SM_REG_QTIMEOUT, 32'd1024);
  for (int r = 0; r < R; r++) node.rom_stores[r].clear_faults();
  rom_owners_set(1'b0);
endtask

// ============================================================================
// In-field random runs
// ============================================================================
// Small plain RAM slots that an in-field run may take beside the ROMs
function automatic bit [15:0] rom_te_rand_rams();
  int        candidates[4] = '{9, 12, 14, 5};
  bit [15:0] slots = '0;
  if ($urandom_range(1, 0) == 0) return slots;
  for (int n = $urandom_range(2, 1); n > 0; n--) slots[candidates[$urandom_range(3)]] = 1'b1;
  return slots;
endfunction

// Random lists, share, port, weights and mission traffic on every ROM and
// listed RAM slot. A ROM without traffic may take a fault of any class,
// one with traffic only the classes that act on every read, since the
// indexed ones count mission reads too. One run in four is cut by ABORT
// after a random number of engine reads.
//
// The share counts the engine's RAM operations as well, which the ROM pin
// monitor does not see, so a run with RAM slots checks that every allowed
// take is made only at a share of N in W with N at least W/2, where those
// operations cannot hold a ROM take back.
task automatic test_rom_te_rand();
  int runs;
  if (!$value$plusargs("RUNS=%d", runs)) runs = 8;
  reg_write(SM_REG_QTIMEOUT, 32'd1024);
  for (int run = 0; run < runs; run++) begin
    trm_cfg_t   c;
    trm_model_t m;
    bit [15:0]  rams;
    bit [3:0]   roms;
    bit [3:0]   traffic;
    bit         ram_faulty;
    te_model_t  ram_model;
    int         rates[SM_ROM_MAX];
    int         share;
    int         window;
    int         total;
    int         cut;
    bit [31:0]  status;
    bit [3:0]   slot_seen;
    bit [31:0]  keyon_before[3 + SM_ROM_MAX];
    bit [31:0]  keyon_after[3 + SM_ROM_MAX];
    string      what;

    roms = rom_rand_roms(15);
    rams = rom_te_rand_rams();
    if (run == 1 && rams == '0) rams[12] = 1'b1;
    if (roms[0]) begin
      share  = 16;
      window = 16;
    end else begin
      share  = $urandom_range(16, 1);
      window = $urandom_range((8 * share < 64) ? 8 * share : 64, share);
    end
    c      = trm_new_cfg(rams, roms, share, window);
    c.port = $urandom_range(2, 0);
    c.budget = $urandom_range(12, 4);
    for (int r = 0; r < TRM_ROMS; r++) c.rom_weight[r] = $urandom_range(4, 1);
    for (int s = 0; s < S; s++) c.ram_weight[s] = $urandom_range(4, 1);

    total = 0;
    for (int r = 0; r < TRM_ROMS; r++) begin
      traffic[r] = $urandom_range(2, 0) != 0;
      rates[r]   = $urandom_range(100, 5);
      trm_clear_faults(r);
      if (roms[r]) total += 2 * sm_ref_rom_pkg::rom_words(r);
    end
    for (int r = 0; r < TRM_ROMS; r++)
      rom_rand_faults(roms & 4'(1 << r), 1, traffic[r] ? RF_KINDS : RF_ALL_KINDS);
    cut  = (run != 1 && $urandom_range(3, 0) == 0 && total > 16) ? $urandom_range(total - 8, 1) : 0;
    what = $sformatf("in-field run %0d: %s, ROM traffic %01h%s", run, c.describe(), traffic,
                     (cut > 0) ? $sformatf(", ABORT after %0d reads", cut) : "");
    tb_note(what);

    // RAM results from the RAM model, with a stuck cell in run 1 and in half
    // the other runs that list RAM slots. Those runs have no RAM traffic,
    // because the transparent check of a stuck cell depends on the word's
    // value. Run 1 also flips a cell of its last ROM, so that its RAM fail
    // comes ahead of a ROM fail.
    ram_faulty = rams != '0 && (run == 1 || $urandom_range(1, 0) == 0);
    rom_te_rand_ram_model(c, ram_faulty, what, ram_model);
    if (run == 1) begin
      int last = 0;
      for (int r = 0; r < TRM_ROMS; r++) if (roms[r]) last = r;
      trm_add_flip(last, $urandom_range(sm_ref_rom_pkg::rom_words(last) - 1),
                   $urandom_range(sm_ref_rom_pkg::rom_width(last) - 1));
    end

    // a start refused for a listed ROM heavier than BUDGET, then the run
    if ($urandom_range(5, 0) == 0) begin
      int heavy = 0;
      for (int r = 0; r < TRM_ROMS; r++) if (roms[r]) heavy = r;
      c.rom_weight[heavy] = c.budget + 1;
      trm_program_roms(c);
      trm_program_run(c);
      tb_check(!c.start_allowed(), {what, ": model allows a ROM above BUDGET"});
      tb_note($sformatf("%s: rom%0d weight %0d above BUDGET, TE START refused", what, heavy,
                        c.rom_weight[heavy]));
      trm_start(c, {what, ": TE START with a ROM above BUDGET"});
      c.rom_weight[heavy] = 1;
    end

    m = new();
    trm_program_roms(c);
    for (int r = 0; r < TRM_ROMS; r++) node.rom_owners[r].reset_counters();
    te_owners_default('1);
    for (int s = 0; s < S; s++) begin
      owner[s].rate_pct = $urandom_range(60, 10);
      owner[s].reset_counters();
    end
    trm_keyon_snapshot(keyon_before);
    trm_launch(c, what, rams == '0 || 2 * share >= window);
    for (int r = 0; r < TRM_ROMS; r++) begin
      node.rom_owners[r].rate_pct   = rates[r];
      node.rom_owners[r].traffic_en = traffic[r];
    end
    if (!ram_faulty) owners_traffic(rams, 1'b1);

    if (cut > 0) begin
      int count = 0;
      while (trm_all_takes.size() < cut && count < 4 * trm_limit(c)) begin
        @(posedge clk);
        count++;
      end
      reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b1, 0));
      trm_wait_done(20000, status);
      wait_clk(8);
      trm_on = 1'b0;
      tb_check(trm_abort_cycle >= 0, {what, ": ABORT write not seen at the APB pins"});
      tb_note($sformatf("%s: ABORT accepted in cycle %0d, %0d session requests and %0d reads at the pins",
                        what, trm_abort_cycle, trm_order.size(), trm_all_takes.size()));
    end else trm_follow(c, what, status, slot_seen);

    for (int r = 0; r < TRM_ROMS; r++) node.rom_owners[r].traffic_en = 1'b0;
    owners_traffic(rams, 1'b0);
    rom_owners_drain();
    owners_drain();

    // expected values from the model and the reads seen at the pins
    if (cut > 0) rom_te_rand_cut_model(c, m, ram_model, what);
    else trm_model_run(c, m, '0, ram_model.te_fail, ram_model.fail_addr);
    trm_report_passes(c, what);
    tb_note($sformatf("%s: model ROM_TE_FAIL %01h TE_FAIL_ADDR %08h alarm %b", what, m.rom_fail,
                      m.fail_addr, m.alarm(1'b0)));
    trm_check_end(m, status, what);
    trm_check_order(m, what);
    if (cut == 0)
      for (int r = 0; r < TRM_ROMS; r++)
        if (roms[r]) begin
          tb_check(trm_takes[r].size() == 2 * sm_ref_rom_pkg::rom_words(r),
                   $sformatf("%s: rom%0d pass made %0d engine reads, expected %0d", what, r,
                             trm_takes[r].size(), 2 * sm_ref_rom_pkg::rom_words(r)));
          tb_check(slot_seen[r], $sformatf("%s: TE_STATUS never seen naming rom%0d", what, r));
        end
    trm_keyon_snapshot(keyon_after);
    foreach (keyon_before[i])
      tb_check_eq(keyon_after[i], keyon_before[i],
                  $sformatf("%s: key-on ROM register %0d changed", what, i));

    // every mission read returned the ROM's contents, and RAM words held
    for (int r = 0; r < TRM_ROMS; r++) begin
      tb_check(node.rom_owners[r].mismatches == 0 &&
               node.rom_owners[r].reads_checked == node.rom_owners[r].reads,
               $sformatf("%s: rom%0d owner made %0d reads, %0d checked, %0d mismatches", what, r,
                         node.rom_owners[r].reads, node.rom_owners[r].reads_checked,
                         node.rom_owners[r].mismatches));
      if (traffic[r] && roms[r])
        tb_check(node.rom_owners[r].reads > 0, $sformatf("%s: rom%0d owner made no reads", what, r));
      if (traffic[r] && roms[r] && cut == 0)
        tb_check(node.rom_owners[r].max_wait <= 1,
                 $sformatf("%s: rom%0d request waited %0d cycles", what, r,
                           node.rom_owners[r].max_wait));
    end
    for (int s = 0; s < S; s++)
      if (rams[s]) begin
        tb_check(owner[s].mismatches == 0, $sformatf("%s: owner%0d read mismatches", what, s));
        check_shadow(s);
        mem[s].clear_faults();
      end
    te_owners_default('1);
    for (int r = 0; r < TRM_ROMS; r++) trm_clear_faults(r);
  end
  rom_owners_set(1'b0);
endtask

// RAM part of an in-field run. A faulty run loads the listed slots with
// known contents, which their owners' records of earlier writes no longer
// match, and places one stuck cell in one of them.
task automatic rom_te_rand_ram_model(trm_cfg_t c, bit faulty, string what, output te_model_t m);
  te_cfg_t ram_cfg = new();
  m               = new();
  ram_cfg.slots   = c.ram_slots;
  ram_cfg.port    = c.port;
  if (faulty) begin
    int     pick[$];
    int     slot;
    fault_t f;
    for (int s = 0; s < S; s++) if (c.ram_slots[s]) pick.push_back(s);
    slot = pick[$urandom_range(pick.size() - 1)];
    te_load(m, c.ram_slots, $urandom);
    for (int s = 0; s < S; s++) if (c.ram_slots[s]) owner[s].forget();
    f = make_fault(FK_SAF, slot, $urandom_range(slot_words(slot) - 1),
                   $urandom_range(slot_data_bits(slot) - 1), .value(1'($urandom)));
    mem[slot].add_fault(f);
    m.mem[slot].add_fault(f);
    tb_note($sformatf("%s: mem%0d stuck at %0d on word %0d bit %0d", what, slot, f.value, f.addr,
                      f.bit_idx));
  end
  m.run(ram_cfg);
endtask

// Model of an in-field run cut by ABORT. The session requests seen at the
// pins must be the first ones of the run, and only those memories enter
// the model. A ROM pass is compared when every one of its reads was taken.
function automatic void rom_te_rand_cut_model(trm_cfg_t c, trm_model_t m, te_model_t ram_model,
                                               string what);
  trm_word_t reads[$];
  int        last_ram = -1;
  m.start(c);
  if (trm_order.size() > m.requested.size())
    tb_error($sformatf("%s: %0d session requests at the pins, the run has %0d", what,
                       trm_order.size(), m.requested.size()));
  foreach (trm_order[i])
    if (i < m.requested.size() && trm_order[i] != m.requested[i])
      tb_error($sformatf("%s: session request %0d is %s, expected %s", what, i,
                         sm_ref_te_rom_pkg::te_member_name(trm_order[i]),
                         sm_ref_te_rom_pkg::te_member_name(m.requested[i])));
  while (m.requested.size() > trm_order.size()) void'(m.requested.pop_back());
  foreach (m.requested[i]) if (!m.requested[i].rom) last_ram = m.requested[i].index;
  if (last_ram >= 0) m.ram_result(ram_model.te_fail, ram_model.fail_addr, last_ram);
  foreach (m.requested[i])
    if (m.requested[i].rom) begin
      int r = m.requested[i].index;
      trm_pass_reads(r, reads);
      m.rom_pass(r, reads, trm_expected_sig(r), trm_takes[r].size() == reads.size());
    end
  m.aborted = 1'b1;
endfunction

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_rom_rand_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "rom_rand":    test_rom_rand();
    "rom_te_rand": test_rom_te_rand();
    default:       found = 1'b0;
  endcase
endtask
