// ============================================================================
// tests_cov.svh : repair of every fault class, register fields
// ============================================================================

localparam bit [31:0] COV_REPAIR_RAW  = 32'h1;
localparam bit [31:0] COV_REPAIR_BIRA = 32'h2;

// ============================================================================
// Model helpers
// ============================================================================
// Contents and faults into a model alone, as march_load and march_fault put
// them into the macro models
function automatic void cov_model_load(march_model_t m, int unsigned seed, fault_t faults[$]);
  for (int s = 0; s < S; s++)
    for (int a = 0; a < slot_words(s); a++) m.mem[s].load(a, march_content(seed, s, a));
  foreach (faults[i]) m.add_fault(faults[i]);
endfunction

// Fails of one memory in the last model run, as the analyzer takes them
function automatic void cov_fails(march_model_t m, int s, bit raw, ref rr_fail_t fails[$]);
  fails.delete();
  foreach (m.fail_vecs[i]) begin
    rr_fail_t f;
    if (m.fail_vecs[i].mem != s) continue;
    f.addr = m.fail_vecs[i].addr;
    f.vec  = m.fail_vecs[i].vec;
    f.raw  = raw;
    fails.push_back(f);
  end
endfunction

function automatic void cov_model_repair(march_model_t m, int s, rr_entry_set e);
  for (int k = 0; k < SM_SPARE_WORDS; k++) m.set_spare_word(s, k, e.word_valid[k], e.word_addr[k]);
  m.set_spare_col(s, e.col_valid, e.col_bit);
endfunction

// Up to six faults of the classes other than stuck-at in each memory, on
// words of their own so that no two faults interact. A retention victim
// loses the value that March C- does not leave behind, because the macro
// model would go on decaying it after the run, where the image is compared.
function automatic void cov_draw_faults(bit [15:0] slots, ref fault_t faults[$], ref int classes[$]);
  march_model_t scratch;
  scratch = new();
  faults.delete();
  classes.delete();
  for (int s = 0; s < S; s++) begin
    bit used[int];
    int count;
    if (!slots[s]) continue;
    count = $urandom_range(6, 0);
    for (int n = 0; n < count; n++) begin
      fault_t f;
      int     cls;
      cls = $urandom_range(sm_ref_pkg::FC_DRF, sm_ref_pkg::FC_TF);
      if (sm_ref_pkg::draw_fault(cls, s, 0, slot_words(s) - 1, 1, 4 * slot_words(s), used, f)) begin
        if (f.kind == FK_DRF) begin
          march_word_t last;
          last    = scratch.background(s, f.addr, SM_BG_SOLID, 0, 1'b0);
          f.value = ~last[f.bit_idx];
        end
        faults.push_back(f);
        classes.push_back(cls);
      end
    end
  end
endfunction

// Raw run, the repair the search finds, then the repaired run, all in a
// scratch model. A draw is kept only when the model decides every retention
// outcome of both runs.
function automatic bit cov_decided(march_cfg_t c, int unsigned seed, fault_t faults[$]);
  march_model_t m;
  m             = new();
  m.fail_vec_en = 1'b1;
  cov_model_load(m, seed, faults);
  c.raw = 1'b1;
  m.run(c);
  if (m.uncertain_retention() != 0) return 1'b0;
  for (int s = 0; s < S; s++) begin
    rr_fail_t    fails[$];
    rr_alloc     a;
    rr_entry_set e;
    rr_prior     none;
    if (!c.enable[s]) continue;
    none = new();
    cov_fails(m, s, 1'b1, fails);
    a = repair_search(slot_width(s), none, fails);
    e = new();
    if (a.feasible) begin
      foreach (a.words[i]) begin
        e.word_valid[i] = 1'b1;
        e.word_addr[i]  = a.words[i];
      end
      e.col_valid = a.col_valid;
      e.col_bit   = a.col_bit;
    end
    cov_model_repair(m, s, e);
  end
  c.raw = 1'b0;
  m.run(c);
  return m.uncertain_retention() == 0;
endfunction

// ============================================================================
// Runs and verdicts
// ============================================================================
// A run through the repair, which march_execute cannot check: its macro
// access order assumes that every read reaches the macro.
task automatic cov_run(march_cfg_t c, march_model_t m, string what);
  bit [31:0] st;
  longint    t0;
  longint    limit;
  longint    model_cycles;
  sm_tb_sb_pkg::slot_status_t seen_status;

  march_program(c);
  m.run(c);
  if (m.uncertain_retention() != 0)
    tb_error($sformatf("%s: model cannot decide %0d retention outcomes", what,
                       m.uncertain_retention()));
  march_sb.start(m);
  model_cycles = 0;
  foreach (m.sessions[n]) model_cycles += m.sessions[n].issue_cycles + 8 * m.sessions[n].elements + 32;
  limit = 3 * model_cycles + 300 * m.sessions.size() + 20000;

  reg_write(SM_REG_INT_STATUS, 32'h1F);
  reg_write_expect(SM_REG_CTRL, 32'h1 << SM_CMD_START, 1'b0, {what, ": START"});
  t0 = longint'(cycle);
  do begin
    wait_clk(200);
    reg_read(SM_REG_STATUS, st);
  end while (!(st[SM_ST_DONE] && !st[SM_ST_BUSY]) && longint'(cycle) - t0 <= limit);
  if (!st[SM_ST_DONE] || st[SM_ST_BUSY]) begin
    tb_error($sformatf("%s: run not done after %0d cycles (status %08h)", what, limit, st));
    return;
  end

  tb_check(st[SM_ST_PASS] == m.pass, $sformatf("%s: STATUS %08h, PASS expected %0d", what, st,
                                               m.pass));
  tb_check(run_pass === st[SM_ST_PASS], {what, ": run_pass differs from STATUS.PASS"});
  status_mon.read_status(seen_status);
  march_sb.compare_status(seen_status, march_sb.predicted_status(), {" in the ", what});
  for (int s = 0; s < S; s++)
    if (c.enable[s]) march_sb.compare_image(s, 0, slot_words(s) - 1);
endtask

// REPAIRABLE, UNREPAIRABLE and the allocation of every tested memory
// against the exhaustive search over the model's fails
task automatic cov_check_verdicts(march_model_t m, bit [15:0] slots, bit raw, string what,
                                  output rr_alloc seen[S], output int order[S][$],
                                  output bit [15:0] repairable);
  bit [31:0] rep;
  bit [31:0] unrep;
  reg_read(SM_REG_REPAIRABLE, rep);
  reg_read(SM_REG_UNREPAIRABLE, unrep);
  repairable = '0;
  for (int s = 0; s < S; s++) begin
    rr_fail_t fails[$];
    rr_prior  prior;
    rr_alloc  expected;
    string    label;
    seen[s] = new();
    order[s].delete();
    if (!slots[s]) begin
      if (rep[s] || unrep[s]) tb_error($sformatf("%s: verdict of untested memory %0d", what, s));
      continue;
    end
    prior = rp_block.slot[s].as_prior();
    cov_fails(m, s, raw, fails);
    expected = repair_search(slot_width(s), prior, fails);
    label    = $sformatf("%s: memory %0d (%s, %0d fails)", what, s, prior.describe(), fails.size());
    if (rep[s] !== expected.feasible || unrep[s] !== !expected.feasible)
      tb_error($sformatf("%s: REPAIRABLE %b UNREPAIRABLE %b, expected %s", label, rep[s], unrep[s],
                         expected.describe()));
    rp_read_alloc(s, seen[s], order[s]);
    if (!seen[s].same(expected))
      tb_error($sformatf("%s: allocation %s, expected %s", label, seen[s].describe(),
                         expected.describe()));
    if (seen[s].feasible) repairable[s] = 1'b1;
  end
endtask

// ============================================================================
// Wafer sort with transition, coupling, decoder and retention faults
// ============================================================================
task automatic cov_repair_classes();
  bit [15:0]     slots;
  bit [15:0]     repairable;
  bit [15:0]     retest_rep;
  bit [31:0]     slot_fail;
  rr_alloc       alloc[S];
  int            order[S][$];
  fault_t        faults[$];
  int            classes[$];
  int            per_class[sm_ref_pkg::FC_CLASSES];
  int unsigned   seed;
  bit            decided;
  march_cfg_t    c;
  march_model_t  m;
  march_result_t r;
  march_opts_t   o;

  if (!$value$plusargs("REPAIR_SLOTS=%h", slots)) slots = 16'hFFFF;
  rp_setup("fault classes");

  c          = new();
  c.parallel = 1'b1;
  c.algo     = SM_ALGO_MARCHC;
  c.log_en   = 1'b0;
  c.bgsel    = 5'h01;
  c.loops    = 1;
  for (int s = 0; s < S; s++) c.enable[s] = slots[s];

  decided = 1'b0;
  for (int tries = 0; tries < 20 && !decided; tries++) begin
    seed = $urandom;
    if (seed == 0) seed = 1;
    cov_draw_faults(slots, faults, classes);
    decided = cov_decided(c, seed, faults);
  end
  if (!decided) begin
    tb_error("no fault draw with decided retention outcomes in 20 tries");
    return;
  end
  foreach (per_class[n]) per_class[n] = 0;
  foreach (classes[i]) per_class[classes[i]]++;
  for (int n = sm_ref_pkg::FC_TF; n <= sm_ref_pkg::FC_DRF; n++)
    $display("fault classes: %0d %s", per_class[n], sm_ref_pkg::fault_class_name(n));
  foreach (faults[i]) tb_note($sformatf("fault %s", fault_name(faults[i])));

  m             = new();
  m.fail_vec_en = 1'b1;
  march_load(m, 1'b1, seed);
  foreach (faults[i]) march_fault(m, faults[i]);

  // raw test with the analyzers on
  c.raw = 1'b1;
  reg_write(SM_REG_REPAIR_MODE, COV_REPAIR_RAW | COV_REPAIR_BIRA);
  o = march_default_opts();
  march_execute(c, m, o, r);
  cov_check_verdicts(m, slots, 1'b1, "raw test", alloc, order, repairable);
  $display("fault classes: %0d of %0d memories repairable, %0d failed", $countones(repairable),
           $countones(slots), $countones(m.slot_fail));

  // soft repair, then the test through it
  rp_merge(repairable, alloc, order, "fault classes");
  for (int s = 0; s < S; s++) cov_model_repair(m, s, rp_block.slot[s]);
  c.raw = 1'b0;
  reg_write(SM_REG_REPAIR_MODE, COV_REPAIR_BIRA);
  cov_run(c, m, "re-test");
  cov_check_verdicts(m, slots, 1'b0, "re-test", alloc, order, retest_rep);
  reg_read(SM_REG_SLOT_FAIL, slot_fail);
  $display("fault classes: re-test failed %0d memories, %0d of them repaired",
           $countones(slot_fail[15:0]), $countones(slot_fail[15:0] & repairable));
  reg_write(SM_REG_REPAIR_MODE, 32'h0);
endtask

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
    wait_clk(48);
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
// 0 enabled show each command acting.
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
  reg_write_expect(SM_REG_INT_STATUS, 32'h1, 1'b0, "INT_STATUS, lane 0", 4'h1);
  reg_check(SM_REG_INT_STATUS, 32'h0, "DONE cleared from lane 0", 32'h1);

  // REPAIR_CTRL with two commands
  reg_write_expect(SM_REG_REPAIR_CTRL, 32'h3, 1'b0, "MERGE and PROGRAM, no strobe", 4'h0);
  reg_write_expect(SM_REG_REPAIR_CTRL, 32'h3, 1'b0, "MERGE and PROGRAM, lane 0 off", 4'hE);
  reg_write_expect(SM_REG_REPAIR_CTRL, 32'h3, 1'b1, "MERGE and PROGRAM, lane 0", 4'h1);
  wait_clk(20);
  reg_check(SM_REG_REPAIR_STATUS, 32'h02, "no merge or program", 32'h7F);

  // backdoor GO in mission mode
  reads  = mem[12].reads;
  writes = mem[12].writes;
  reg_write(SM_REG_BD_ADDR, 32'h000C_0003);
  reg_write_expect(SM_REG_BD_CMD, 32'h1FF3, 1'b0, "BD_CMD GO, no strobe", 4'h0);
  reg_write_expect(SM_REG_BD_CMD, 32'h1FF3, 1'b0, "BD_CMD GO, lane 0 off", 4'hE);
  reg_write_expect(SM_REG_BD_CMD, 32'h1FF3, 1'b1, "BD_CMD GO in mission mode", 4'hF);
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
// Backdoor through the repair, with and without REPAIR_MODE.RAW
// ============================================================================
// Logical word to physical bits around a repaired column, -1 for none
function automatic bit [SM_PHYS_W-1:0] cov_steer(int slot, bit [SM_PHYS_W-1:0] logical, int col);
  bit [SM_PHYS_W-1:0] phys;
  phys = '0;
  for (int i = 0; i < slot_width(slot); i++) phys[(col >= 0 && i >= col) ? i + 1 : i] = logical[i];
  return phys;
endfunction

task automatic cov_backdoor_repair();
  int                 slot  = 13;
  int                 spare = 4321;
  int                 plain = 1234;
  int                 col   = 20;
  int                 stuck_bits[3];
  bit [SM_PHYS_W-1:0] stuck_vals;
  bit [SM_DATA_W-1:0] data;
  bit [SM_DATA_W-1:0] kept;
  bit [SM_DATA_W-1:0] seen;
  bit [SM_PHYS_W-1:0] old_word;
  bit [SM_PHYS_W-1:0] mask;
  bit [SM_PHYS_W-1:0] expected;
  bit [8:0]           be;
  fault_t             f;

  fuse.clear();
  fuse.preload(0, fuse_record(slot, 1'b0, spare));
  fuse.preload(1, fuse_record(slot, 1'b1, col));
  rp_por_reload("backdoor repair");

  // stuck cells: the repaired column of the plain word, three bits of the
  // spare word's macro word
  f.kind      = FK_SAF;
  f.slot      = slot;
  f.aggr_addr = 0;
  f.aggr_bit  = 0;
  f.value2    = 1'b0;
  f.delay     = 0;
  f.addr      = plain;
  f.bit_idx   = col;
  f.value     = 1'($urandom);
  mem[slot].add_fault(f);
  stuck_vals = '0;
  foreach (stuck_bits[i]) begin
    stuck_bits[i]         = 8 * i + $urandom_range(7, 0);
    f.addr                = spare;
    f.bit_idx             = stuck_bits[i];
    f.value               = 1'($urandom);
    stuck_vals[f.bit_idx] = f.value;
    mem[slot].add_fault(f);
  end

  enter_test_mode(slot);
  for (int raw = 1; raw >= 0; raw--) begin
    string what = raw ? "RAW set" : "RAW clear";
    reg_write(SM_REG_REPAIR_MODE, 32'(raw));

    // plain word: whole word, then some byte lanes
    data     = random_data() & slot_data_mask(slot);
    old_word = mem[slot].peek(plain);
    mask     = cov_steer(slot, be_to_mask(slot, 9'h1FF), col);
    backdoor_write(slot, plain, data, 9'h1FF, 1'b0, {what, ": write of the plain word"});
    expected = (old_word & ~mask) | (cov_steer(slot, data, col) & mask);
    tb_check(mem[slot].peek(plain) === expected,
             $sformatf("%s: word %0d holds %h, expected %h", what, plain, mem[slot].peek(plain),
                       expected));
    backdoor_read(slot, plain, seen, 1'b0, {what, ": read of the plain word"});
    tb_check(seen === data, $sformatf("%s: word %0d reads %h, expected %h", what, plain, seen,
                                       data));
    kept = data;
    data = random_data() & slot_data_mask(slot);
    be   = 9'h0A5;
    backdoor_write(slot, plain, data, be, 1'b0, {what, ": byte write of the plain word"});
    kept = (kept & ~SM_DATA_W'(be_to_mask(slot, be))) | (data & SM_DATA_W'(be_to_mask(slot, be)));
    backdoor_read(slot, plain, seen, 1'b0, {what, ": read after the byte write"});
    tb_check(seen === kept, $sformatf("%s: word %0d reads %h after the byte write, expected %h",
                                      what, plain, seen, kept));

    // spare word: served by its register, the macro word written as well
    data     = random_data() & slot_data_mask(slot);
    old_word = mem[slot].peek(spare);
    backdoor_write(slot, spare, data, 9'h1FF, 1'b0, {what, ": write of the spare word"});
    expected = (old_word & ~mask) | (cov_steer(slot, data, col) & mask);
    foreach (stuck_bits[i]) expected[stuck_bits[i]] = stuck_vals[stuck_bits[i]];
    tb_check(mem[slot].peek(spare) === expected,
             $sformatf("%s: macro word %0d holds %h, expected %h", what, spare,
                       mem[slot].peek(spare), expected));
    backdoor_read(slot, spare, seen, 1'b0, {what, ": read of the spare word"});
    tb_check(seen === data, $sformatf("%s: spare word %0d reads %h, expected %h", what, spare,
                                       seen, data));
  end
  reg_write(SM_REG_REPAIR_MODE, 32'h0);
  reg_write(SM_REG_TESTMODE, 32'd0);
  wait_status_bit(8, 1'b0, 200, "test mode off");
endtask

// ============================================================================
// HOLD_LIMIT release timing, March and transparent sessions
// ============================================================================
// A release while the member's quiesce request stays high is a hold release.
// It must come from HOLD_LIMIT cycles after the grant to the slack after
// that, and the request must follow within cov_rereq_max cycles. The grant
// pulse's own cycle may count as held, hence the lower bound of
// HOLD_LIMIT - 1. Between a hold release and the next grant the in-field
// engine issues nothing. A transparent session whose last word ends the
// hold drops its quiesce request in the next cycle instead, which counts as
// the release at the session end.
bit     cov_hold_mon;
int     cov_hold_slot;
int     cov_hold_limit;
int     cov_hold_slack;
int     cov_rereq_max;
bit     cov_hold_granted;
longint cov_hold_grant_t;
longint cov_hold_rel_t;
bit     cov_hold_wait_req;
bit     cov_hold_wait_grant;
int     cov_hold_ops;
int     cov_hold_releases;
int     cov_end_releases;
int     cov_hold_worst;

task automatic cov_hold_start(int slot, int limit, int slack, int rereq_max);
  cov_hold_slot       = slot;
  cov_hold_limit      = limit;
  cov_hold_slack      = slack;
  cov_rereq_max       = rereq_max;
  cov_hold_granted    = 1'b0;
  cov_hold_wait_req   = 1'b0;
  cov_hold_wait_grant = 1'b0;
  cov_hold_releases   = 0;
  cov_end_releases    = 0;
  cov_hold_worst      = 0;
  cov_hold_mon        = 1'b1;
endtask

always @(posedge clk) begin
  if (cov_hold_mon) begin
    if (cov_hold_wait_req) begin
      if (pwr_req === 1'b1) cov_hold_wait_req = 1'b0;
      else if (longint'(cycle) - cov_hold_rel_t > cov_rereq_max) begin
        tb_error($sformatf("no token request within %0d cycles of a hold release", cov_rereq_max));
        cov_hold_wait_req = 1'b0;
      end
    end
    if (cov_hold_wait_grant && quiesce_req[cov_hold_slot] !== 1'b1) begin
      // the engine finished with the word that ended the hold
      if (longint'(cycle) - cov_hold_rel_t <= 1 && pwr_req !== 1'b1) begin
        cov_hold_releases--;
        cov_end_releases++;
        cov_hold_wait_req = 1'b0;
      end else begin
        tb_error($sformatf("quiesce request of slot %0d fell %0d cycles after a hold release",
                           cov_hold_slot, longint'(cycle) - cov_hold_rel_t));
      end
      cov_hold_wait_grant = 1'b0;
    end
    if (pwr_grant === 1'b1) begin
      if (cov_hold_wait_grant && te_win != null && te_win.total != cov_hold_ops)
        tb_error($sformatf("%0d engine operations between a hold release and the grant",
                           te_win.total - cov_hold_ops));
      cov_hold_wait_grant = 1'b0;
      cov_hold_granted    = 1'b1;
      cov_hold_grant_t    = longint'(cycle);
    end
    if (pwr_rel === 1'b1 && cov_hold_granted) begin
      longint held;
      held             = longint'(cycle) - cov_hold_grant_t;
      cov_hold_granted = 1'b0;
      if (quiesce_req[cov_hold_slot] === 1'b1) begin
        cov_hold_releases++;
        if (held - cov_hold_limit > cov_hold_worst) cov_hold_worst = int'(held - cov_hold_limit);
        if (held < cov_hold_limit - 1 || held > cov_hold_limit + cov_hold_slack)
          tb_error($sformatf("hold release %0d cycles after the grant, HOLD_LIMIT %0d, slack %0d",
                             held, cov_hold_limit, cov_hold_slack));
        cov_hold_rel_t      = longint'(cycle);
        cov_hold_wait_req   = 1'b1;
        cov_hold_wait_grant = 1'b1;
        cov_hold_ops        = (te_win != null) ? te_win.total : 0;
      end else begin
        cov_end_releases++;
      end
    end
  end
end

task automatic cov_hold_limit_test();
  bit        ok;
  bit [15:0] slots = 16'h0200;
  te_model_t m;
  te_cfg_t   c;
  bit [31:0] status;
  int        limits[2] = '{300, 250};

  // March C- on 256 words of slot 1, 1,540 issue cycles against a limit of 200
  pwr.reset_stats();
  set_slots(16'h0002, 3);
  set_window(0, 255);
  reg_write(SM_REG_HOLD_LIMIT, 32'd200);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MARCHC, 1'b0));
  cov_hold_start(1, 200, 16, 2);
  start_run();
  wait_done(100000, ok);
  cov_hold_mon = 1'b0;
  tb_check(run_pass === 1'b1, "March run with a hold limit did not pass");
  $display("hold limit: March session, %0d hold releases, %0d at the end, worst %0d cycles past the limit",
           cov_hold_releases, cov_end_releases, cov_hold_worst);
  tb_check(cov_hold_releases >= 6, $sformatf("%0d hold releases in the March run", cov_hold_releases));
  tb_check(cov_end_releases == 1, $sformatf("%0d releases at the session end", cov_end_releases));
  set_slots(16'hFFFF);
  set_window(0, 16'h3FFF);

  // in-field runs of slot 9 at 8 in 64: 400 operations against limits of
  // 300 and 250 cycles. With 300 the last word ends the last hold.
  foreach (limits[n]) begin
    m = new();
    c = new();
    c.slots  = slots;
    c.port   = 0;
    c.log_en = 1'b0;
    te_load(m, slots, $urandom);
    m.run(c);
    te_mon_clear();
    te_take_snapshot(slots);
    te_program(slots, 0, 8, 64, 1'b0);
    reg_write(SM_REG_HOLD_LIMIT, 32'(limits[n]));
    te_mon_en = 1'b1;
    cov_hold_start(9, limits[n], 4 * 64 + 16, 1);
    te_run(m, slots, 0, 8, 64, 1'b0, status);
    cov_hold_mon = 1'b0;
    wait_clk(8);
    te_mon_en = 1'b0;
    te_check_ops(m, slots);
    te_check_end(m, status);
    te_check_contents(slots, $sformatf("in-field run with a hold limit of %0d", limits[n]));
    $display("hold limit: transparent session, limit %0d, %0d hold releases, %0d at the end, worst %0d cycles past the limit",
             limits[n], cov_hold_releases, cov_end_releases, cov_hold_worst);
    tb_check(cov_hold_releases >= 6, $sformatf("%0d hold releases in the in-field run",
                                               cov_hold_releases));
    tb_check(cov_end_releases == 1, $sformatf("%0d releases at the session end", cov_end_releases));
  end
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
  te_owners_default(slots);
endtask

// ============================================================================
// In-field share across runs
// ============================================================================
// The first operation of a run waits until the last one of the previous run
// is W cycles old, W being the new run's window. The second run is started
// as soon as the first is done, with a window far longer than the start-up.
task automatic cov_te_share_runs();
  bit [15:0] slots = 16'h1000;
  int        shares[3][2] = '{'{8, 64}, '{16, 400}, '{2, 20}};
  longint    last_t;
  bit [31:0] status;

  last_t = -1;
  foreach (shares[n]) begin
    te_model_t m;
    te_cfg_t   c;
    longint    gap;
    m = new();
    c = new();
    c.slots  = slots;
    c.port   = 0;
    c.log_en = 1'b0;
    te_load(m, slots, $urandom);
    m.run(c);
    te_mon_clear();
    te_take_snapshot(slots);
    te_program(slots, 0, shares[n][0], shares[n][1], 1'b0);
    te_mon_en = 1'b1;
    te_run(m, slots, 0, shares[n][0], shares[n][1], 1'b0, status);
    te_check_ops(m, slots);
    te_check_end(m, status);
    te_check_contents(slots, $sformatf("run %0d", n));
    if (te_seen[12].size() == 0) begin
      tb_error($sformatf("run %0d: no engine operation seen", n));
      continue;
    end
    if (last_t >= 0) begin
      gap = te_seen[12][0].t - last_t;
      $display("share across runs: run %0d at %0d in %0d started %0d cycles after the last operation of run %0d",
               n, shares[n][0], shares[n][1], gap, n - 1);
      tb_check(gap >= shares[n][1],
               $sformatf("run %0d started %0d cycles after the last operation, window %0d", n, gap,
                         shares[n][1]));
    end
    last_t = te_seen[12][te_seen[12].size() - 1].t;
  end
  te_mon_en = 1'b0;
  te_owners_default(slots);
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_cov_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cov_repair_classes":    cov_repair_classes();
    "cov_fail_cnt_saturate": cov_fail_cnt_saturate();
    "cov_fifo_clr_resume":   cov_fifo_clr_resume();
    "cov_cmd_strobes":       cov_cmd_strobes();
    "cov_lock_lt":           cov_lock_lt();
    "cov_testmode_retry":    cov_testmode_retry();
    "cov_backdoor_repair":   cov_backdoor_repair();
    "cov_hold_limit":        cov_hold_limit_test();
    "cov_te_share_runs":     cov_te_share_runs();
    default:                 found = 1'b0;
  endcase
endtask
