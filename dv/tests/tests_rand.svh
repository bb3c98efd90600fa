// ============================================================================
// tests_rand.svh : constrained-random March and scheduling runs
// ============================================================================

// ============================================================================
// Coverage of a March run
// ============================================================================
task automatic march_cover(march_cfg_t c, march_model_t m, march_result_t r);
  bit [31:0] prog[$];
  c.get_program(prog);
  cov.sample_run(c.parallel, c.algo, c.port_mode, c.log_en, c.stop_n, c.loops, c.bgsel, prog);
  for (int s = 0; s < S; s++) begin
    if (!c.enable[s]) continue;
    cov.sample_slot(s);
    foreach (m.mem[s].faults[i]) begin
      fault_t f;
      bit     check_victim;
      f            = m.mem[s].faults[i];
      check_victim = f.kind inside {FK_SAF, FK_TF, FK_CFIN, FK_CFID, FK_DRF} &&
                     f.bit_idx >= slot_data_bits(s) && f.bit_idx < slot_width(s);
      cov.sample_fault(sm_tb_cfg_pkg::fault_class_of(f), s, check_victim);
    end
    if (mem[s].reads > 0) cov.sample_reads(s, 1'b0);
    if (mem[s].reads_b > 0) cov.sample_reads(s, 1'b1);
  end
  if (c.enc_path) march_cover_enc(c, m);
  if (r.full_holds > 0) cov.sample_hold(sm_tb_cov_pkg::COV_HOLD_FIFO_FULL);
  if (r.stops > 0) cov.sample_hold(sm_tb_cov_pkg::COV_HOLD_STOP);
  if (r.mid_element_stops > 0) cov.sample_corner(sm_tb_cov_pkg::COV_STOP_MID_ELEM);

  // top word of a 1,000-word slot in a descending element
  foreach (m.trace[i]) begin
    sm_ref_pkg::access_t e;
    e = m.trace[i];
    if (slot_words(e.slot) == 1000 && e.addr == 999 && e.elem >= 0 && e.elem < prog.size() &&
        prog[e.elem][SM_UC_DOWN_BIT]) begin
      cov.sample_corner(sm_tb_cov_pkg::COV_TOP_1000_DOWN);
      break;
    end
  end
endtask

// Repair, session make-up and fault cells of an encoder-path run
function automatic void march_cover_enc(march_cfg_t c, march_model_t m);
  bit [15:0] ecc;
  bit        words;
  bit        column;
  bit        mixed;
  bit        data_fault;
  bit        check_fault;
  ecc         = march_ecc_slots();
  words       = 1'b0;
  column      = 1'b0;
  mixed       = 1'b0;
  data_fault  = 1'b0;
  check_fault = 1'b0;
  for (int s = 0; s < S; s++) begin
    if (!c.enable[s] || !ecc[s]) continue;
    for (int k = 0; k < SM_SPARE_WORDS; k++) if (m.rep_word_valid[s][k]) words = 1'b1;
    if (m.rep_col_valid[s]) column = 1'b1;
    foreach (m.mem[s].faults[i]) begin
      if (m.mem[s].faults[i].bit_idx < slot_data_bits(s)) data_fault = 1'b1;
      else if (m.mem[s].faults[i].bit_idx < slot_width(s)) check_fault = 1'b1;
    end
  end
  foreach (m.sessions[n])
    if ((m.sessions[n].members & ecc) != 0 && (m.sessions[n].members & ~ecc) != 0) mixed = 1'b1;
  cov.sample_enc_run(c.raw, {column, words}, mixed, data_fault, check_fault);
endfunction

// ============================================================================
// Repair loaded for random runs
// ============================================================================
// Spare words in the run's window and a spare column on every enabled slot,
// as the kind asks, loaded from the fuses by a power-on reset. A column of
// an ECC slot is put on a check bit in half the draws. The model takes the
// spare registers as cleared by the power-on reset.
task automatic rand_load_repair(march_cfg_t c, int kind);
  int record;
  record = 0;
  fuse.clear();
  for (int s = 0; s < S; s++) begin
    int hi;
    bit used[int];
    if (!c.enable[s]) continue;
    hi = (c.addr_hi < slot_words(s)) ? c.addr_hi : slot_words(s) - 1;
    used.delete();
    if (kind[0] && c.addr_lo <= hi) begin
      int count;
      count = $urandom_range(SM_SPARE_WORDS, 1);
      for (int n = 0; n < count; n++) begin
        int addr;
        addr = sm_ref_pkg::draw_addr(c.addr_lo, hi, used);
        if (addr < 0) break;
        fuse.preload(record, fuse_record(s, 1'b0, addr));
        record++;
      end
    end
    if (kind[1]) begin
      int col_bit;
      if (slot_check_bits(s) != 0 && $urandom_range(1, 0) == 1)
        col_bit = $urandom_range(slot_width(s) - 1, slot_data_bits(s));
      else col_bit = $urandom_range(slot_width(s) - 1, 0);
      fuse.preload(record, fuse_record(s, 1'b1, col_bit));
      record++;
    end
  end
  rp_por_reload("repair of a random run");
endtask

// Issue cycles within the budget, and an encoder-path run with an ECC slot
// and a plain one in some session
function automatic bit rand_draw_fits(march_cfg_t c, longint max_issue);
  march_model_t scratch;
  longint       total;
  bit           mixed;
  bit [15:0]    ecc;
  ecc     = march_ecc_slots();
  scratch = new();
  scratch.run(c);
  total = 0;
  mixed = 1'b0;
  foreach (scratch.sessions[n]) begin
    total += scratch.sessions[n].issue_cycles;
    if ((scratch.sessions[n].members & ecc) != 0 && (scratch.sessions[n].members & ~ecc) != 0)
      mixed = 1'b1;
  end
  return total <= max_issue && (!c.enc_path || mixed);
endfunction

// The START of a draw that breaks a rule of the encoder-path mode is
// refused, then the run starts with the rule kept
task automatic rand_refused_start(sm_tb_cfg_pkg::sm_run_cfg rc, march_cfg_t c, int run);
  bit [4:0] bgsel;
  int       rule;
  bgsel     = c.bgsel;
  c.bira_en = rc.refused_bira_en;
  c.bgsel   = rc.refused_bgsel;
  rule      = (rc.refused_bira_en ? sm_tb_cov_pkg::COV_REFUSE_BIRA : 0) |
              (!rc.refused_bgsel[SM_BG_WALK] ? sm_tb_cov_pkg::COV_REFUSE_WALK : 0);
  em_start_refused(c, 1'b1, $sformatf("random run %0d, BIRA_EN %0d BGSEL %02h", run, c.bira_en,
                                      c.bgsel));
  cov.sample_enc_refusal(rule);
  c.bira_en = 1'b0;
  c.bgsel   = bgsel;
endtask

// ============================================================================
// Random microcode programs on random slot subsets
// ============================================================================
// A run set-up is drawn until the model's issue count fits the budget. The
// fault map is drawn over the enabled slots and the run's window. A wide
// draw also takes ROM programs, LOG_EN and STOP_N from the solver, and a draw
// with every port mode takes PORT_MODE from it as well.
task automatic march_ucode_rand(bit wide = 1'b0, bit all_ports = 1'b0);
  sm_tb_cfg_pkg::sm_run_cfg   rc;
  sm_tb_cfg_pkg::sm_fault_map fm;
  int                         runs;
  bit [31:0]                  sweeps;

  if (!$value$plusargs("RUNS=%d", runs)) runs = 8;
  sweeps = march_sweeps;
  if ($value$plusargs("MARCH_SWEEPS=%d", sweeps) && sweeps[2:0] == 0) sweeps = 7;
  rc = new();
  fm = new();
  rc.sweep_mask = sweeps[2:0];
  if (wide) begin
    rc.c_source.constraint_mode(0);
    rc.c_log.constraint_mode(0);
    rc.c_stop.constraint_mode(0);
  end
  if (all_ports) rc.c_order.constraint_mode(0);

  for (int run = 0; run < runs; run++) begin
    march_cfg_t    c;
    march_model_t  m;
    march_result_t r;
    march_opts_t   o;
    int            tries;
    bit            drawn;

    o          = march_default_opts();
    rc.allowed = ($urandom_range(3, 0) == 0) ? 16'hFFFF : 16'hFFFE;
    tries      = 0;
    drawn      = 1'b0;
    while (!drawn && tries < 200) begin
      tries++;
      if (rc.randomize() == 0) begin
        tb_error("run set-up constraints cannot be met");
        break;
      end
      drawn = rand_draw_fits(rc.ref_cfg, longint'(o.max_issue));
    end
    if (!drawn) begin
      tb_error("no random program within the issue budget");
      continue;
    end
    c = rc.ref_cfg;

    m = new();
    march_load(m, 1'b1);
    fm.slots   = c.enable_mask();
    fm.addr_lo = c.addr_lo;
    fm.addr_hi = c.addr_hi;
    if (fm.randomize() == 0) begin
      tb_error("fault-map constraints cannot be met");
      continue;
    end
    foreach (fm.faults[i]) march_fault(m, fm.faults[i]);
    tb_note($sformatf("random run %0d with %0d faults: %s", run, fm.faults.size(),
                      c.describe()));
    march_execute(c, m, o, r);
  end
endtask

// ============================================================================
// Random scheduling runs
// ============================================================================
task automatic test_sched_random();
  sm_tb_cfg_pkg::sm_sched_rand_cfg rc;
  sched_cfg_t                      cfg;

  rc  = new();
  cfg = sched_default();
  sched_small_window();
  for (int round = 0; round < 3; round++) begin
    if (rc.randomize() == 0) begin
      tb_error("scheduling constraints cannot be met");
      break;
    end
    cfg.enable    = rc.enable;
    cfg.parallel  = rc.parallel;
    cfg.budget    = int'(rc.budget);
    cfg.loops     = int'(rc.loops);
    cfg.fast_row  = rc.fast_row;
    cfg.never_ack = rc.never_ack_mask();
    foreach (cfg.weight[m]) begin
      cfg.weight[m] = int'(rc.weight[m]);
      cfg.group[m]  = int'(rc.group[m]);
    end
    tb_note($sformatf("round %0d: enable %04h parallel %b budget %0d loops %0d fast row %b never ack %04h",
                      round, cfg.enable, cfg.parallel, cfg.budget, cfg.loops, cfg.fast_row,
                      cfg.never_ack));
    sched_run_and_check(cfg, 800000);
  end
endtask
