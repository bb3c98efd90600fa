// ============================================================================
// tests_cov_repair.svh : repair with every fault class, verdicts, steering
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
function automatic void cov_draw_faults(bit [15:0] slots, ref fault_t faults[$], ref int classes[$],
                                        input int last_class = sm_ref_pkg::FC_DRF);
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
      cls = $urandom_range(last_class, sm_ref_pkg::FC_TF);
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
task automatic cov_run(march_cfg_t c, march_model_t m, string what, bit [15:0] dropped = '0);
  bit [31:0] st;
  longint    t0;
  longint    limit;
  longint    model_cycles;
  sm_tb_sb_pkg::slot_status_t seen_status;

  // memories whose owners never acknowledge are enabled here, not in the model
  march_program(c);
  for (int s = 0; s < S; s++) if (dropped[s]) set_slot(s, 1'b1, 1, 0);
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

  tb_check(st[SM_ST_PASS] == (m.pass && dropped == '0),
           $sformatf("%s: STATUS %08h, PASS expected %0d", what, st, m.pass && dropped == '0));
  reg_check(SM_REG_QTIMED, 32'(dropped), {what, ": QTIMED"});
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
// When the verdicts are kept, replaced and cleared
// ============================================================================
task automatic cov_read_verdicts(output bit [31:0] words[$]);
  bit [31:0] data;
  words.delete();
  reg_read(SM_REG_REPAIRABLE, data);
  words.push_back(data);
  reg_read(SM_REG_UNREPAIRABLE, data);
  words.push_back(data);
  for (int s = 0; s < S; s++)
    for (int k = 5; k < 8; k++) begin
      reg_read(rp_reg(s, k), data);
      words.push_back(data);
    end
endtask

task automatic cov_verdict_rules();
  bit [15:0]    slots = 16'h5200;   // slots 9, 12 and 14
  bit [15:0]    repairable;
  bit [15:0]    ignored;
  rr_alloc      alloc[S];
  int           order[S][$];
  fault_t       faults[$];
  int           classes[$];
  bit [31:0]    kept[$];
  bit [31:0]    now[$];
  march_cfg_t   c;
  march_model_t m;

  rp_setup("verdict rules");
  c          = new();
  c.parallel = 1'b1;
  c.algo     = SM_ALGO_MARCHC;
  for (int s = 0; s < S; s++) c.enable[s] = slots[s];
  m             = new();
  m.fail_vec_en = 1'b1;
  march_load(m, 1'b1);
  cov_draw_faults(slots, faults, classes, sm_ref_pkg::FC_CFID_WORD);
  foreach (faults[i]) begin
    march_fault(m, faults[i]);
    tb_note($sformatf("fault %s", fault_name(faults[i])));
  end

  // raw test with the analyzers; slot 5 is dropped on its quiesce timeout
  // and gets no verdict
  owner[5].never_ack = 1'b1;
  reg_write(SM_REG_QTIMEOUT, 32'd64);
  c.raw = 1'b1;
  reg_write(SM_REG_REPAIR_MODE, COV_REPAIR_RAW | COV_REPAIR_BIRA);
  cov_run(c, m, "raw test", 16'h0020);
  cov_check_verdicts(m, slots, 1'b1, "raw test", alloc, order, repairable);
  owner[5].never_ack = 1'b0;
  reg_write(SM_REG_QTIMEOUT, 32'd1024);
  cov_read_verdicts(kept);

  // a run without the analyzers keeps them, even with six new words failing
  // at six bits of slot 12, which no repair covers
  for (int n = 0; n < 6; n++) begin
    fault_t f;
    f.kind      = FK_SAF;
    f.slot      = 12;
    f.addr      = 4 + 9 * n;
    f.bit_idx   = n;
    f.aggr_addr = 0;
    f.aggr_bit  = 0;
    f.value     = 1'b1;
    f.value2    = 1'b0;
    f.delay     = 0;
    march_fault(m, f);
  end
  reg_write(SM_REG_REPAIR_MODE, COV_REPAIR_RAW);
  cov_run(c, m, "raw test without the analyzers");
  cov_read_verdicts(now);
  tb_check(now == kept, "verdicts changed by a run without BIRA_EN");
  $display("verdict rules: repairable %04h of %04h, kept through a run without the analyzers",
           repairable, slots);

  // merge, then a raw test over the repair: fails at replaced words and at
  // the repaired column are ignored
  rp_merge(repairable, alloc, order, "verdict rules");
  reg_write(SM_REG_REPAIR_MODE, COV_REPAIR_RAW | COV_REPAIR_BIRA);
  cov_run(c, m, "raw test over the repair");
  cov_check_verdicts(m, slots, 1'b1, "raw test over the repair", alloc, order, ignored);
  $display("verdict rules: repairable %04h over the merged repair", ignored);

  // START with BIRA_EN clears every verdict first
  c.enable[9]  = 1'b0;
  c.enable[12] = 1'b0;
  c.enable[14] = 1'b0;
  c.enable[7]  = 1'b1;
  cov_run(c, m, "raw test of slot 7 alone");
  cov_check_verdicts(m, 16'h0080, 1'b1, "raw test of slot 7 alone", alloc, order, ignored);
  reg_check(SM_REG_REPAIRABLE, 32'h0080, "REPAIRABLE of slot 7 alone, without faults");
  reg_check(SM_REG_UNREPAIRABLE, 32'h0, "UNREPAIRABLE of slot 7 alone");

  // CLEAR
  rp_command(RP_CLEAR, "CLEAR", 40);
  cov_read_verdicts(now);
  foreach (now[i]) tb_check(now[i] == '0, $sformatf("verdict word %0d is %08h after CLEAR", i, now[i]));
  reg_write(SM_REG_REPAIR_MODE, 32'h0);
endtask

// ============================================================================
// Functional traffic through a repaired column and a spare word
// ============================================================================
// Physical word back to the logical bits around a repaired column
function automatic bit [SM_DATA_W-1:0] cov_unsteer(int slot, bit [SM_PHYS_W-1:0] phys, int col);
  bit [SM_DATA_W-1:0] logical;
  logical = '0;
  for (int i = 0; i < slot_width(slot); i++) logical[i] = phys[(col >= 0 && i >= col) ? i + 1 : i];
  return logical;
endfunction

// Two-port slots at both latencies and a single-port slot, with the column
// at the lowest, a middle and the highest data bit. Every repaired column
// cell of the owners' window is stuck, as are three bits of each spare
// word's macro word, so only the steering gives the right data.
task automatic cov_func_column_repair();
  int slots[4]  = '{2, 3, 11, 4};
  int cols[4]   = '{17, 71, 0, 15};
  int spares[4] = '{7, 40, 5, 63};
  int record;

  fuse.clear();
  record = 0;
  foreach (slots[i]) begin
    fuse.preload(record, fuse_record(slots[i], 1'b1, cols[i]));
    fuse.preload(record + 1, fuse_record(slots[i], 1'b0, spares[i]));
    record += 2;
  end
  rp_por_reload("column repair");
  foreach (slots[i]) mission_col[slots[i]] = cols[i];
  foreach (slots[i]) if (slot_ecc(slots[i])) mission_spare_load(slots[i], spares[i]);

  foreach (slots[i]) begin
    int     m = slots[i];
    fault_t f;
    f.kind      = FK_SAF;
    f.slot      = m;
    f.aggr_addr = 0;
    f.aggr_bit  = 0;
    f.value2    = 1'b0;
    f.delay     = 0;
    for (int a = 0; a < 64; a++) begin
      f.addr    = a;
      f.bit_idx = cols[i];
      f.value   = 1'($urandom);
      mem[m].add_fault(f);
    end
    for (int k = 0; k < 3; k++) begin
      f.addr    = spares[i];
      f.bit_idx = (cols[i] + 1 + 5 * k) % (slot_width(m) + 1);
      f.value   = 1'($urandom);
      if (f.bit_idx != cols[i]) mem[m].add_fault(f);
    end
    owner[m].forget();
    owner[m].reset_counters();
    owner[m].addr_lo   = 0;
    owner[m].addr_hi   = 63;
    owner[m].rate_pct  = 70;
    owner[m].write_pct = 50;
  end

  foreach (slots[i]) owner[slots[i]].traffic_en = 1'b1;
  wait_clk(4000);
  foreach (slots[i]) owner[slots[i]].traffic_en = 1'b0;
  owners_drain();
  wait_clk(4);

  foreach (slots[i]) begin
    int m   = slots[i];
    int bad = 0;
    $display("column repair: slot %0d column %0d spare word %0d, %0d writes, %0d reads checked, %0d wrong",
             m, cols[i], spares[i], owner[m].writes, owner[m].reads_checked, owner[m].mismatches);
    tb_check(owner[m].mismatches == 0,
             $sformatf("slot %0d: %0d functional reads wrong", m, owner[m].mismatches));
    tb_check(owner[m].reads_checked >= 200,
             $sformatf("slot %0d: only %0d reads checked", m, owner[m].reads_checked));

    // the macro holds each written bit one place up from the column, the
    // spare word's stuck bits aside
    foreach (owner[m].shadow[a]) begin
      bit [SM_DATA_W-1:0] known;
      bit [SM_DATA_W-1:0] stored;
      known  = owner[m].known[a] & slot_data_mask(m);
      stored = cov_unsteer(m, mem[m].peek(a), cols[i]);
      if (a == spares[i]) continue;
      if (((stored ^ owner[m].shadow[a]) & known) != '0) begin
        bad++;
        if (bad <= 4)
          tb_error($sformatf("mem%0d word %0d holds %h, logical %h, owner wrote %h under %h", m,
                             a, mem[m].peek(a), stored, owner[m].shadow[a], known));
      end
    end
  end
  foreach (slots[i]) mission_col[slots[i]] = -1;
  mission_spare_clear();
endtask

// ============================================================================
// Merge and empty program timing
// ============================================================================
// Cycles from the edge that completes a REPAIR_CTRL write to irq, with only
// the REPAIR interrupt enabled. The end of the command raises the interrupt,
// which irq shows one edge later.
task automatic cov_repair_cmd_cycles(bit [31:0] command, string what, output int cycles);
  longint t0;
  reg_write(SM_REG_INT_STATUS, 32'hFF);
  reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_REPAIR);
  tb_check(irq === 1'b0, {what, ": irq before the command"});
  reg_write_expect(SM_REG_REPAIR_CTRL, command, 1'b0, what);
  t0 = longint'(cycle);
  while (irq !== 1'b1 && longint'(cycle) - t0 < 1000) @(posedge clk);
  cycles = int'(longint'(cycle) - t0);
  if (irq !== 1'b1) tb_error($sformatf("%s: no REPAIR interrupt in 1000 cycles", what));
  reg_write(SM_REG_INT_EN, 32'h0);
  reg_write(SM_REG_INT_STATUS, 32'hFF);
endtask

task automatic cov_repair_timing();
  bit [15:0] slots = 16'h1220;   // slots 5, 9 and 12
  bit [15:0] repairable;
  rr_alloc   alloc[S];
  int        order[S][$];
  int        cycles;

  rp_setup("repair timing");

  // a program with nothing to write
  cov_repair_cmd_cycles(RP_PROGRAM, "PROGRAM with nothing to write", cycles);
  $display("repair timing: empty PROGRAM %0d cycles", cycles);
  tb_check(cycles <= 90 + 1, $sformatf("empty PROGRAM took %0d cycles, limit 90", cycles));
  rp_expect_status(8'h12, 8'h7C, "empty PROGRAM");
  tb_check(fuse.programs.size() == 0, $sformatf("%0d program requests", fuse.programs.size()));

  // a merge of three memories
  rp_maps[5]  = rp_cells(5, '{3, 300, 301}, '{2, 8, 1});
  rp_maps[9]  = rp_cells(9, '{0, 99}, '{23, 24});
  rp_maps[12] = rp_cells(12, '{10, 20, 30, 40, 50}, '{7, 7, 7, 7, 7});
  rp_march(slots, 1'b1, 1'b1, "raw test");
  rp_check_run(slots, 1'b1, 1'b1, "raw test", alloc, order, repairable);
  tb_check(repairable == slots, $sformatf("repairable %04h", repairable));
  cov_repair_cmd_cycles(RP_MERGE, "MERGE", cycles);
  $display("repair timing: MERGE %0d cycles", cycles);
  tb_check(cycles <= 8 + 1, $sformatf("MERGE took %0d cycles, limit 8", cycles));
  rp_expect_status(8'h0A, 8'h7C, "MERGED");
  for (int m = 0; m < S; m++) if (repairable[m]) rp_block.merge(m, alloc[m], order[m]);
  rp_check_block("after MERGE");

  // a second merge adds nothing
  cov_repair_cmd_cycles(RP_MERGE, "second MERGE", cycles);
  tb_check(cycles <= 8 + 1, $sformatf("second MERGE took %0d cycles, limit 8", cycles));
  rp_check_block("after the second MERGE");

  // all fused: a second program has nothing to write
  rp_program("repair timing");
  cov_repair_cmd_cycles(RP_PROGRAM, "PROGRAM with every entry fused", cycles);
  $display("repair timing: PROGRAM with every entry fused %0d cycles", cycles);
  tb_check(cycles <= 90 + 1, $sformatf("PROGRAM with every entry fused took %0d cycles, limit 90",
                                       cycles));
  rp_check_block("after the second PROGRAM");
endtask


// ============================================================================
// Fuse load ending while the core is in reset
// ============================================================================
// The core reset holds from record 100 of the load to well after its end.
// The REPAIR interrupt of the load is then set at the sixth clk edge after
// rst_n rises, although the reset clears INT_STATUS. INT_EN is written by a
// transfer started in the reset, which completes once the core is out, so
// irq shows the bit from that edge. The monitor counts edges from the first
// one that sees rst_n high.
bit     cov_le_mon;
longint cov_le_edge;
longint cov_le_en_edge;
longint cov_le_irq_edge;

always @(posedge clk) begin
  if (cov_le_mon) begin
    if (rst_n !== 1'b1) cov_le_edge = 0;
    else cov_le_edge++;
    if (apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 && apb_bus.pready === 1'b1 &&
        apb_bus.pwrite === 1'b1 && apb_bus.paddr == SM_REG_INT_EN && cov_le_en_edge < 0)
      cov_le_en_edge = cov_le_edge;
    if (irq === 1'b1 && cov_le_irq_edge < 0 && cov_le_edge > 0) cov_le_irq_edge = cov_le_edge - 1;
  end
end

task automatic cov_load_end_in_reset();
  bit [31:0] data;
  int        count;
  longint    expected;

  rp_preload_some();
  rp_por_reload("load end in reset setup");
  fuse.rd_lat_min = 2;
  fuse.rd_lat_max = 5;
  for (int s = 0; s < S; s++) owner[s].check_ready = 1'b0;
  rp_por(3);
  rp_wait_reads(100);
  cov_le_en_edge  = -1;
  cov_le_irq_edge = -1;
  cov_le_mon      = 1'b1;
  fork
    pulse_rst(600);
    begin
      wait (rst_n === 1'b0);
      wait_clk(20);
      reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_REPAIR);
    end
  join
  count = 0;
  while (fuse.reads < SM_FUSE_RECORDS && count < 2000) begin
    wait_clk(1);
    count++;
  end
  tb_check(fuse.reads == SM_FUSE_RECORDS, $sformatf("%0d fuse reads", fuse.reads));
  tb_check(count == 0, $sformatf("fuse load still running %0d cycles after the core reset", count));
  wait_clk(20);
  cov_le_mon = 1'b0;

  // the bit from the sixth edge on, or from INT_EN's write if that came later
  expected = (cov_le_en_edge > 6) ? cov_le_en_edge : 6;
  $display("load end in reset: INT_EN written at edge %0d, irq from edge %0d after rst_n rose",
           cov_le_en_edge, cov_le_irq_edge);
  tb_check(cov_le_en_edge > 0, "INT_EN write not seen");
  tb_check(cov_le_irq_edge == expected,
           $sformatf("REPAIR interrupt shown from edge %0d after rst_n rose, expected %0d",
                     cov_le_irq_edge, expected));
  reg_read(SM_REG_INT_STATUS, data);
  tb_check(data[SM_INT_REPAIR], $sformatf("INT_STATUS %02h without the REPAIR interrupt of a load that ended in reset",
                                          data[7:0]));
  reg_write(SM_REG_INT_EN, 32'h0);
  rp_expect_status(8'h02, 8'h03, "load ended in reset");
  rp_block = fuse_load(fuse.cells);
  rp_check_block("load ended in reset");
  for (int s = 0; s < S; s++) owner[s].check_ready = 1'b1;
endtask

// ============================================================================
// In-field run through the repair
// ============================================================================
// Every repaired column cell is stuck, and so are three bits of each spare
// word's macro word, so an engine operation that bypassed the repair would
// fail its check. Words are written through the backdoor before the runs, the
// spare word among them, and read back after them. The other macro words
// must keep every bit but the repaired column's.
task automatic cov_te_repair();
  int                 slots[2]  = '{11, 12};
  int                 cols[2]   = '{3, 11};
  int                 spares[2] = '{21, 33};
  bit [15:0]          mask      = 16'h1800;
  bit [31:0]          data;
  bit                 ok;
  bit [SM_DATA_W-1:0] written[2][int];
  bit [SM_PHYS_W-1:0] prior_word[2][$];

  fuse.clear();
  foreach (slots[i]) begin
    fuse.preload(2 * i, fuse_record(slots[i], 1'b1, cols[i]));
    fuse.preload(2 * i + 1, fuse_record(slots[i], 1'b0, spares[i]));
  end
  rp_por_reload("in-field repair");

  foreach (slots[i]) begin
    int     m = slots[i];
    fault_t f;
    f = make_fault(FK_SAF, m, 0, cols[i]);
    for (int a = 0; a < slot_words(m); a++) begin
      f.addr  = a;
      f.value = 1'($urandom);
      mem[m].add_fault(f);
    end
    for (int k = 0; k < 3; k++) begin
      f.addr    = spares[i];
      f.bit_idx = (cols[i] + 1 + 3 * k) % (slot_width(m) + 1);
      f.value   = 1'($urandom);
      if (f.bit_idx != cols[i]) mem[m].add_fault(f);
    end

    // contents through the repair
    enter_test_mode(m);
    written[i][spares[i]] = random_data() & slot_data_mask(m);
    for (int n = 0; n < 16; n++) written[i][$urandom_range(63, 0)] = random_data() & slot_data_mask(m);
    foreach (written[i][a])
      backdoor_write(m, a, written[i][a], 9'h1FF, 1'b0, $sformatf("slot %0d word %0d", m, a));
    reg_write(SM_REG_TESTMODE, 32'd0);
    wait_status_bit(8, 1'b0, 200, "test mode off");
    for (int a = 0; a < slot_words(m); a++) prior_word[i].push_back(mem[m].peek(a));
  end

  // the runs, on port A, port B and alternating
  for (int port = 0; port < 3; port++) begin
    te_program(mask, port, 16, 16, 1'b0);
    reg_write_expect(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b1, 1'b0, port), 1'b0,
                     "in-field START");
    te_wait_done(200000, ok, data);
    $display("in-field repair: port %0d, TE_STATUS %08h", port, data);
    tb_check(ok && !data[sm_ref_te_pkg::TE_ST_FAIL],
             $sformatf("port %0d: TE_STATUS %08h", port, data));
    reg_read(SM_REG_TE_FAIL, data);
    tb_check_eq(data, 32'h0, $sformatf("TE_FAIL after the run on port %0d", port));
    tb_check(infield_alarm === 1'b0, "infield_alarm after a run through the repair");
    wait (quiesce_req[11] === 1'b0 && quiesce_req[12] === 1'b0);
  end
  foreach (slots[i]) owner[slots[i]].expect_mode = 1'b0;

  foreach (slots[i]) begin
    int                 m   = slots[i];
    int                 bad = 0;
    bit [SM_PHYS_W-1:0] keep;
    bit [SM_DATA_W-1:0] seen;
    keep          = slot_phys_mask(m);
    keep[cols[i]] = 1'b0;
    for (int a = 0; a < slot_words(m); a++) begin
      if (a == spares[i] || ((mem[m].peek(a) ^ prior_word[i][a]) & keep) == '0) continue;
      bad++;
      if (bad <= 4)
        tb_error($sformatf("mem%0d word %0d holds %h after the runs, %h before", m, a,
                           mem[m].peek(a), prior_word[i][a]));
    end
    enter_test_mode(m);
    foreach (written[i][a]) begin
      backdoor_read(m, a, seen, 1'b0, $sformatf("slot %0d word %0d", m, a));
      tb_check(seen == written[i][a], $sformatf("slot %0d word %0d reads %h after the runs, written %h",
                                                m, a, seen, written[i][a]));
    end
    reg_write(SM_REG_TESTMODE, 32'd0);
    wait_status_bit(8, 1'b0, 200, "test mode off");
  end
  reg_write(SM_REG_TE_SLOTS, 32'h0);
endtask
