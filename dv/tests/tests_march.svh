// ============================================================================
// tests_march.svh : March, fault-detection and test-time tests
// ============================================================================

typedef sm_ref_pkg::sm_ref_model march_model_t;
typedef sm_ref_pkg::sm_ref_cfg   march_cfg_t;
typedef sm_ref_pkg::fail_rec_t   march_rec_t;
typedef sm_ref_pkg::session_t    march_sess_t;
typedef sm_ref_pkg::word_t       march_word_t;

typedef struct {
  bit lazy_drain;      // pop only once the FIFO is full
  int pop_gap;         // idle cycles after each pop
  int abort_after;     // cycles after START, 0 = never
  bit check_bound;     // last session within 10*N*B + 8*E + 32
  int max_issue;       // largest model issue count a random draw may have
} march_opts_t;

typedef struct {
  int        recs_seen;
  int        mismatches;
  int        stops;
  int        mid_element_stops;
  int        full_holds;
  bit        aborted;
  bit        abort_in_session;
  bit [31:0] sess_cyc;
  bit [31:0] sess_count;
  bit [15:0] slot_fail;
  bit [15:0] enc_fail;
} march_result_t;

// Operations issued past the STOP_N-th failing one, at most
localparam int MARCH_STOP_SLACK = 2 * SM_INFLIGHT;

int unsigned march_content_seed;
bit [31:0]   march_sweeps = 32'h7;    // sweeps random elements may use: column, row, complement

function automatic march_opts_t march_default_opts();
  march_opts_t o;
  o.lazy_drain   = 1'b0;
  o.pop_gap      = 0;
  o.abort_after  = 0;
  o.check_bound  = 1'b0;
  o.max_issue    = 40000;
  return o;
endfunction

function automatic string march_pad(string text, int width);
  while (text.len() < width) text = {text, " "};
  return text;
endfunction

function automatic bit [31:0] uc(string text);
  return sm_ref_pkg::uc_elem(text);
endfunction

function automatic bit [15:0] march_ecc_slots();
  bit [15:0] slots;
  for (int s = 0; s < S; s++) slots[s] = (sm_cfg_ecc(s) != 0);
  return slots;
endfunction

// ============================================================================
// Memory contents and faults, loaded alike into the macro models and the model
// ============================================================================
function automatic bit [31:0] march_mix(bit [31:0] x);
  x = x ^ (x >> 16);
  x = x * 32'h7FEB_352D;
  x = x ^ (x >> 15);
  x = x * 32'h846C_A68B;
  x = x ^ (x >> 16);
  return x;
endfunction

function automatic march_word_t march_content(int unsigned seed, int slot, int addr);
  bit [31:0]   base;
  march_word_t w;
  base = seed ^ (32'(slot) * 32'h9E37_79B9) ^ (32'(addr) * 32'h85EB_CA6B);
  w    = {march_mix(base + 3), march_mix(base + 2), march_mix(base + 1)};
  return w & slot_phys_mask(slot);
endfunction

// random = 0 clears every word
task automatic march_load(march_model_t m, bit random, int unsigned seed = 0);
  march_content_seed = (seed != 0) ? seed : $urandom;
  for (int s = 0; s < S; s++) begin
    mem[s].clear_faults();
    if (!random) begin
      mem[s].fill('0);
      m.mem[s].fill('0);
    end else begin
      for (int a = 0; a < slot_words(s); a++) begin
        march_word_t w;
        w = march_content(march_content_seed, s, a);
        mem[s].poke(a, w);
        m.mem[s].load(a, w);
      end
    end
  end
endtask

function automatic void march_fault(march_model_t m, fault_t f);
  mem[f.slot].add_fault(f);
  m.add_fault(f);
endfunction

// Up to max_per_slot faults in words lo .. hi of each slot. Retention faults are
// left out because fail-log holds make their timing unknown.
function automatic int march_random_faults(march_model_t m, bit [15:0] slots, int lo, int hi,
                                           int max_per_slot);
  int total;
  total = 0;
  for (int s = 0; s < S; s++) begin
    bit used[int];
    int count;
    used.delete();
    if (!slots[s]) continue;
    count = $urandom_range(max_per_slot, 0);
    for (int n = 0; n < count; n++) begin
      fault_t f;
      int     cls;
      cls = $urandom_range(sm_ref_pkg::FC_CFID_WORD, 0);
      if (sm_ref_pkg::draw_fault(cls, s, lo, hi, 0, 0, used, f)) begin
        march_fault(m, f);
        total++;
      end
    end
  end
  return total;
endfunction

// ============================================================================
// Macro access monitor
// ============================================================================
typedef struct {
  bit          we;
  int          addr;
  march_word_t data;
  march_word_t mask;
  bit          port;
} march_access_t;

bit            march_mon_en;
march_access_t march_mon[S][$];

always @(posedge clk) begin
  if (march_mon_en)
    for (int s = 0; s < S; s++) begin
      march_access_t a;
      if (mem_en[s] === 1'b1) begin
        a.port = 1'b0;
        a.we   = mem_we[s];
        a.addr = int'(mem_addr[s*SM_ADDR_W+:SM_ADDR_W]);
        a.data = mem_wdata[s*SM_PHYS_W+:SM_PHYS_W];
        a.mask = mem_wmask[s*SM_PHYS_W+:SM_PHYS_W];
        march_mon[s].push_back(a);
      end
      if (slot_two_port(s) && mem_b_en[s] === 1'b1) begin
        a.port = 1'b1;
        a.we   = mem_b_we[s];
        a.addr = int'(mem_b_addr[s*SM_ADDR_W+:SM_ADDR_W]);
        a.data = mem_b_wdata[s*SM_PHYS_W+:SM_PHYS_W];
        a.mask = mem_b_wmask[s*SM_PHYS_W+:SM_PHYS_W];
        march_mon[s].push_back(a);
      end
    end
end

// A few accesses on from a mismatch, for the case report
task automatic march_access_context(march_model_t m, int s, int seen_index, int trace_index);
  string text;
  text = "";
  for (int n = seen_index; n < seen_index + 8 && n < march_mon[s].size(); n++) begin
    text = {text, $sformatf(" %s%0d", march_mon[s][n].we ? "w" : "r", march_mon[s][n].addr)};
  end
  $display("  mem%0d seen from access %0d:%s", s, seen_index, text);
  text = "";
  for (int i = trace_index, n = 0; i < m.trace.size() && n < 8; i++) begin
    if (m.trace[i].slot != s) continue;
    text = {text, $sformatf(" %s%0d", m.trace[i].kind == SM_OPK_WRITE ? "w" : "r", m.trace[i].addr)};
    if (m.trace[i].pair) text = {text, "p"};
    n++;
  end
  $display("  mem%0d model from access %0d:%s", s, seen_index, text);
endtask

// Each slot's macro accesses in order: the model's, or a prefix after an
// abort. A repaired test may serve a read of a spare-word address without the
// macro, so such reads are left out on both sides.
task automatic march_check_accesses(march_model_t m, bit prefix);
  int            next[S];
  int            bad[S];
  march_access_t seen[S][$];
  foreach (next[s]) begin
    next[s] = 0;
    bad[s]  = 0;
    for (int n = 0; n < march_mon[s].size(); n++)
      if (march_mon[s][n].we || m.spare_index(s, march_mon[s][n].addr) < 0)
        seen[s].push_back(march_mon[s][n]);
  end
  foreach (m.trace[i]) begin
    sm_ref_pkg::access_t e;
    march_access_t       a;
    march_word_t         mask;
    int                  s;
    bit                  ok;
    e = m.trace[i];
    s = e.slot;
    if (bad[s]) continue;
    if (e.kind != SM_OPK_WRITE && m.spare_index(s, e.addr) >= 0) continue;
    if (next[s] >= seen[s].size()) begin
      if (!prefix) begin
        tb_error($sformatf("mem%0d: %0d macro accesses, model expects more (next: %s a%0d elem%0d phase%0d pair%0d, operation %0d)",
                           s, seen[s].size(), e.kind == SM_OPK_WRITE ? "write" : "read",
                           e.addr, e.elem, e.phase, e.pair, e.op_seq));
      end
      bad[s] = 1;
      continue;
    end
    a    = seen[s][next[s]];
    mask = slot_phys_mask(s);
    ok   = a.we == (e.kind == SM_OPK_WRITE) && a.addr == e.addr && a.port == e.port;
    if (ok && a.we) ok = ((a.data ^ e.data) & e.mask) == 0 && (a.mask & mask) == e.mask;
    if (!ok) begin
      tb_error($sformatf("mem%0d access %0d: seen %s a%0d port %s data %h mask %h, model %s a%0d port %s data %h mask %h (elem%0d phase%0d pair%0d, operation %0d)",
                         s, next[s], a.we ? "write" : "read", a.addr, a.port ? "B" : "A",
                         a.data & mask, a.mask & mask, e.kind == SM_OPK_WRITE ? "write" : "read",
                         e.addr, e.port ? "B" : "A", e.kind == SM_OPK_WRITE ? e.data : '0,
                         e.mask, e.elem, e.phase, e.pair, e.op_seq));
      march_access_context(m, s, next[s], i);
      bad[s] = 1;
    end
    next[s]++;
  end
  for (int s = 0; s < S; s++)
    if (!bad[s] && seen[s].size() > next[s])
      tb_error($sformatf("mem%0d: %0d macro accesses, model has %0d", s, seen[s].size(),
                         next[s]));
endtask

// ============================================================================
// Programming and reading back
// ============================================================================
task automatic march_program(march_cfg_t c);
  reg_write(SM_REG_MODE, c.mode_word());
  reg_write(SM_REG_PROG, 32'(c.elem_count));
  reg_write(SM_REG_BGSEL, 32'(c.bgsel));
  reg_write(SM_REG_LOOPS, 32'(c.loops));
  set_window(c.addr_lo, c.addr_hi);
  reg_write(SM_REG_PAUSE, 32'(c.pause));
  reg_write(SM_REG_STOP_N, 32'(c.stop_n));
  reg_write(SM_REG_BUDGET, 32'(c.budget));
  for (int n = 0; n < S; n++) reg_write(slot_reg(SM_REG_SLOT_CFG, n), c.slot_cfg_word(n));
  for (int n = 0; n < SM_ELEMS; n++) reg_write(slot_reg(SM_REG_UCODE, n), c.ucode[n]);
endtask

function automatic int march_total_accesses();
  int total;
  total = 0;
  for (int s = 0; s < S; s++) total += mem[s].writes + mem[s].reads + mem[s].reads_b;
  return total;
endfunction

task automatic march_check_rom();
  bit [31:0] prog[$];
  bit [31:0] data;
  for (int algo = 0; algo < 2; algo++) begin
    sm_ref_pkg::rom_program(algo, prog);
    for (int n = 0; n < 8; n++) begin
      reg_read(slot_reg(SM_REG_ROM, 8 * algo + n), data);
      if (n < prog.size()) begin
        bit [31:0] used;
        used = sm_ref_pkg::uc_used_mask(prog[n]);
        if ((data & used) != (prog[n] & used))
          tb_error($sformatf("ROM[%0d] reads %08h, expected %s (%08h under %08h)", 8 * algo + n,
                             data, sm_ref_pkg::uc_str(prog[n]), prog[n], used));
      end else if (data != 0) begin
        tb_error($sformatf("ROM[%0d] unused entry reads %08h", 8 * algo + n, data));
      end
    end
  end
endtask

// ============================================================================
// Fail FIFO against the model's record stream
// ============================================================================
task automatic march_compare(march_model_t m, ref int k, ref march_result_t r, bit [31:0] w0,
                             bit [31:0] w1);
  if (!march_sb.check_record(w0, w1)) r.mismatches++;
  k++;
  r.recs_seen = k;
endtask

// Pop until the window shows no record
task automatic march_drain(march_model_t m, ref int k, ref march_result_t r, input int pop_gap);
  bit        valid;
  bit [31:0] w0;
  bit [31:0] w1;
  bit [31:0] fs;
  forever begin
    if (pop_gap > 0) begin
      reg_read(SM_REG_FIFO_STAT, fs);
      if (fs[9]) r.full_holds++;
    end
    status_mon.pop_record(valid, w0, w1);
    if (!valid) break;
    march_compare(m, k, r, w0, w1);
    if (pop_gap > 0) wait_clk(pop_gap);
  end
endtask

// Issue must make no progress for a while
task automatic march_check_still(string what, int cycles);
  int accesses_then;
  int accesses_now;
  accesses_then = march_total_accesses();
  wait_clk(cycles);
  accesses_now = march_total_accesses();
  if (accesses_now != accesses_then)
    tb_error($sformatf("%s: %0d macro accesses in %0d cycles, expected none", what,
                       accesses_now - accesses_then, cycles));
endtask

// ============================================================================
// Stop on the Nth fail
// ============================================================================
task automatic march_on_stop(march_cfg_t c, march_model_t m, ref int k, ref int seg_start,
                             ref march_result_t r);
  bit [31:0] data;
  int        seg;
  int        sum;
  int        sum_then;

  // STOPPED comes after the drain, so every fail of the stop is counted at
  // once. TOKENS is left to the check below, because a stop on a session's
  // last read lets the next session take its grant and hold at once.
  sum_then = 0;
  for (int s = 0; s < S; s++) begin
    reg_read(slot_reg(SM_REG_FAIL_CNT, s), data);
    sum_then += data[15:0];
  end
  march_drain(m, k, r, 0);
  seg = k - seg_start;
  if (seg < c.stop_n) begin
    tb_error($sformatf("stopped after %0d failing compares since start or resume, STOP_N is %0d",
                       seg, c.stop_n));
  end else if (k <= m.recs.size()) begin
    longint nth;
    longint last;
    nth  = m.recs[seg_start + c.stop_n - 1].op_seq;
    last = m.recs[k - 1].op_seq;
    if (last - nth > MARCH_STOP_SLACK)
      tb_error($sformatf("issue went on %0d operations past the failing compare that stopped it",
                         last - nth));
  end

  // held: no issue, every fail so far counted and recorded
  march_check_still("while stopped", 128);
  sum = 0;
  for (int s = 0; s < S; s++) begin
    reg_read(slot_reg(SM_REG_FAIL_CNT, s), data);
    sum += data[15:0];
  end
  if (sum != k) tb_error($sformatf("while stopped: FAIL_CNT sum %0d, records %0d", sum, k));
  if (sum != sum_then)
    tb_error($sformatf("FAIL_CNT sum %0d at STOPPED, %0d after the drain", sum_then, sum));
  reg_read(SM_REG_STATUS, data);
  if (data[SM_ST_TOKENS]) tb_error("tokens still held in a stop after the operations drained");
  reg_read(SM_REG_INT_STATUS, data);
  if (!data[SM_INT_STOP]) tb_error("INT_STATUS.STOP not set at a stop");
  reg_write(SM_REG_INT_STATUS, 32'h1 << SM_INT_STOP);

  if (k > 0 && k < m.recs.size()) begin
    march_rec_t a;
    march_rec_t b;
    a = m.recs[k - 1];
    b = m.recs[k];
    if (a.session == b.session && a.bg_kind == b.bg_kind && a.walk_idx == b.walk_idx &&
        a.elem == b.elem)
      r.mid_element_stops++;
  end
  r.stops++;
  seg_start = k;
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_RESUME);
endtask

// ============================================================================
// One run on the design against the model
// ============================================================================
task automatic march_execute(march_cfg_t c, march_model_t m, march_opts_t o,
                             output march_result_t r);
  bit [31:0] st;
  bit [31:0] fs;
  bit [31:0] data;
  int        k;
  int        seg_start;
  longint    t0;
  longint    limit;
  longint    model_cycles;
  bit        done;
  bit        overflow_seen;
  sm_tb_sb_pkg::slot_status_t seen_status;

  r             = '{default: 0};
  k             = 0;
  seg_start     = 0;
  done          = 1'b0;
  overflow_seen = 1'b0;

  march_program(c);
  m.trace_en = 1'b1;
  m.run(c);
  march_sb.start(m);
  if (m.uncertain_retention() != 0)
    tb_error($sformatf("model cannot decide %0d retention outcomes of this run",
                       m.uncertain_retention()));

  model_cycles = 0;
  foreach (m.sessions[n]) model_cycles += m.sessions[n].issue_cycles + 8 * m.sessions[n].elements + 32;
  limit = 3 * model_cycles + 300 * m.sessions.size() + 40 * m.recs.size() + 20000;
  tb_note($sformatf("march run: %s", c.describe()));
  tb_note($sformatf("model: %0d sessions, %0d operations, %0d records, %0d failing compares",
                    m.sessions.size(), m.total_ops, m.recs.size(), m.total_fails));

  for (int s = 0; s < S; s++) begin
    mem[s].reset_counters();
    march_mon[s].delete();
  end
  reg_write(SM_REG_INT_STATUS, 32'h1F);
  cov_enc_watch(c, m);
  march_mon_en = 1'b1;
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_START);
  t0 = longint'(cycle);

  while (!done) begin
    if (o.abort_after > 0 && !r.aborted && longint'(cycle) - t0 >= o.abort_after) begin
      for (int tries = 0; tries < 100; tries++) begin
        reg_read(SM_REG_STATUS, st);
        if (st[SM_ST_SESSION] || st[SM_ST_DONE]) break;
      end
      r.abort_in_session = st[SM_ST_SESSION];
      reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_ABORT);
      r.aborted = 1'b1;
    end

    reg_read(SM_REG_FIFO_STAT, fs);
    if (fs[10] && !overflow_seen) begin
      tb_error("fail FIFO OVERFLOW set");
      overflow_seen = 1'b1;
    end
    if (!fs[8] && (!o.lazy_drain || fs[9])) begin
      if (fs[9]) begin
        r.full_holds++;
        if (o.lazy_drain) begin
          wait_clk(64);
          march_check_still("with the fail FIFO full", 256);
          reg_read(SM_REG_STATUS, st);
          if (st[SM_ST_TOKENS]) tb_error("tokens still held in a FIFO-full hold");
          reg_read(SM_REG_INT_STATUS, st);
          if (!st[SM_INT_FIFO]) tb_error("INT_STATUS.FIFO_FULL not set with the FIFO full");
        end
      end
      march_drain(m, k, r, o.pop_gap);
      continue;
    end

    reg_read(SM_REG_STATUS, st);
    if (st[SM_ST_STOPPED]) begin
      if (c.stop_n == 0) begin
        tb_error("STOPPED with STOP_N = 0");
        break;
      end
      march_on_stop(c, m, k, seg_start, r);
      continue;
    end
    if (st[SM_ST_DONE] && !st[SM_ST_BUSY]) done = 1'b1;
    else if (longint'(cycle) - t0 > limit) begin
      tb_error($sformatf("run not done after %0d cycles (status %08h)", limit, st));
      break;
    end
  end

  // records still in the window
  march_drain(m, k, r, 0);
  wait_clk(64);
  march_drain(m, k, r, 0);
  march_mon_en = 1'b0;
  cov_enc_active = 1'b0;
  if (!done) return;
  march_check_accesses(m, r.aborted);
  march_cover(c, m, r);

  // status and pins
  reg_read(SM_REG_STATUS, st);
  tb_check(!st[SM_ST_BUSY] && st[SM_ST_DONE], $sformatf("STATUS %08h: BUSY and DONE", st));
  tb_check(!st[SM_ST_STOPPED], $sformatf("STATUS %08h: STOPPED at the end", st));
  tb_check(st[SM_ST_ABORTED] == r.aborted, $sformatf("STATUS %08h: ABORTED, expected %0d", st, r.aborted));
  tb_check(!st[SM_ST_TOKENS] && !st[SM_ST_SESSION], $sformatf("STATUS %08h: tokens or session at the end", st));
  tb_check(run_done === 1'b1, "run_done low at the end");
  tb_check(run_pass === st[SM_ST_PASS], "run_pass differs from STATUS.PASS");
  tb_check(quiesce_req === '0, $sformatf("quiesce requests left high: %04h", quiesce_req));
  reg_read(SM_REG_INT_STATUS, data);
  tb_check(data[SM_INT_DONE], "INT_STATUS.DONE not set at the end");
  reg_read(SM_REG_QTIMED, data);
  tb_check_eq(data, 0, "QTIMED");
  reg_read(SM_REG_UNSCHED, data);
  tb_check_eq(data, m.unsched, "UNSCHED");
  reg_read(SM_REG_FIFO_STAT, fs);
  tb_check(fs[8] && fs[6:0] == 0 && !fs[10], $sformatf("FIFO_STAT %08h at the end", fs));
  reg_read(SM_REG_SESS_CYC, r.sess_cyc);
  reg_read(SM_REG_SESS_COUNT, r.sess_count);
  reg_read(SM_REG_ECC_ENC_FAIL, data);
  r.enc_fail = data[15:0];
  status_mon.read_status(seen_status);
  r.slot_fail = seen_status.slot_fail;

  if (!r.aborted) begin
    tb_check(st[SM_ST_PASS] == m.pass, $sformatf("STATUS %08h: PASS, expected %0d", st, m.pass));
    march_sb.compare_status(seen_status, march_sb.predicted_status(), "");
    tb_check_eq(r.enc_fail, m.enc_fail, "ECC_ENC_FAIL");
    tb_check_eq(r.sess_count, m.sessions.size(), "SESS_COUNT");
    for (int s = 0; s < S; s++)
      if (c.enable[s]) march_sb.compare_image(s, c.addr_lo, c.addr_hi);
    if (c.log_en && k != m.recs.size())
      tb_error($sformatf("%0d fail records drained, model has %0d", k, m.recs.size()));
    if (m.sessions.size() > 0) begin
      march_sess_t last;
      last = m.sessions[m.sessions.size() - 1];
      if (r.sess_cyc < last.issue_cycles)
        tb_error($sformatf("SESS_CYC %0d below the %0d issue cycles of the last session",
                           r.sess_cyc, last.issue_cycles));
      // element gap and session overhead, where no hold can stretch the session
      if ((!c.log_en || m.recs.size() == 0) && c.stop_n == 0 &&
          r.sess_cyc > last.issue_cycles + 8 * last.elements + 32)
        tb_error($sformatf("SESS_CYC %0d over issue %0d + 8 x %0d elements + 32", r.sess_cyc,
                           last.issue_cycles, last.elements));
      if (o.check_bound && r.sess_cyc > last.bound)
        tb_error($sformatf("SESS_CYC %0d over the bound %0d (N %0d, B %0d, E %0d)", r.sess_cyc,
                           last.bound, last.words, last.backgrounds, last.elements));
    end
    for (int s = 0; s < S; s++) begin
      if (mem[s].writes != m.acc_writes[s])
        tb_error($sformatf("mem%0d saw %0d test writes, model %0d", s, mem[s].writes,
                           m.acc_writes[s]));
      if (mem[s].reads + mem[s].reads_b > m.acc_reads[s] ||
          mem[s].reads + mem[s].reads_b < m.acc_reads[s] - m.acc_spare_reads[s])
        tb_error($sformatf("mem%0d saw %0d test reads, model %0d (%0d of them at spare words)", s,
                           mem[s].reads + mem[s].reads_b, m.acc_reads[s],
                           m.acc_spare_reads[s]));
    end
  end else begin
    tb_check(!st[SM_ST_PASS], "PASS set after an abort");
    for (int n = 0; n < k && n < m.recs.size(); n++)
      if (m.recs[n].session > int'(r.sess_count))
        tb_error($sformatf("record %0d from session %0d, but SESS_COUNT is %0d", n,
                           m.recs[n].session, r.sess_count));
    march_sb.compare_status(seen_status, march_sb.drained_status(k, int'(r.sess_count)),
                            " after abort (records drained, sessions completed)");
    tb_check_eq(r.enc_fail, c.enc_path ? seen_status.slot_fail & march_ecc_slots() : 0,
                "ECC_ENC_FAIL after abort");
    tb_check(int'(r.sess_count) < m.sessions.size(), "abort came after the last session");
  end
endtask

// ============================================================================
// Random programs
// ============================================================================
// Issue cycles of a configuration, from a scratch model
function automatic longint march_cost(march_cfg_t c);
  march_model_t scratch;
  longint       total;
  scratch = new();
  scratch.run(c);
  total = 0;
  foreach (scratch.sessions[n]) total += scratch.sessions[n].issue_cycles;
  return total;
endfunction

// ============================================================================
// Tests
// ============================================================================

// Random faults of one ROM run, drawn again until the model finds one of
// them. A draw can be empty, or hold only cells that the run never
// compares (the spare column) or transitions that MATS+ never reads back.
localparam int MARCH_ROM_DRAWS = 20;

function automatic int march_rom_faults(march_cfg_t c, march_model_t m, int run);
  for (int draw = 1; draw <= MARCH_ROM_DRAWS; draw++) begin
    march_model_t trial;
    fault_t       none[$];
    string        names;
    int           count;
    trial = new();
    cov_model_load(trial, march_content_seed, none);
    count = march_random_faults(trial, 16'hFFFF, c.addr_lo, c.addr_hi, 2);
    trial.run(c);
    if (trial.recs.size() > 0) begin
      for (int s = 0; s < S; s++) foreach (mem[s].faults[i]) m.add_fault(mem[s].faults[i]);
      return count;
    end

    names = "";
    for (int s = 0; s < S; s++)
      foreach (mem[s].faults[i]) names = {names, "; ", fault_name(mem[s].faults[i])};
    tb_note($sformatf("ROM run %0d, draw %0d: the model finds none of %0d faults%s", run, draw,
                      count, names));
    for (int s = 0; s < S; s++) mem[s].clear_faults();
  end
  tb_error($sformatf("ROM run %0d: no fault the model finds in %0d draws", run,
                     MARCH_ROM_DRAWS));
  return 0;
endfunction

// MATS+ and March C- on every slot, short windows, with and without faults
task automatic march_rom_runs(bit parallel);
  march_check_rom();
  for (int run = 0; run < 6; run++) begin
    march_cfg_t    c;
    march_model_t  m;
    march_result_t r;
    int            faults;
    c          = new();
    m          = new();
    c.parallel = parallel;
    c.log_en   = 1'b1;
    c.algo     = (run % 2) ? SM_ALGO_MARCHC : SM_ALGO_MATS;
    c.addr_lo  = $urandom_range(8, 0);
    c.addr_hi  = c.addr_lo + $urandom_range(110, 50);
    do c.bgsel = 5'($urandom_range(15, 1)); while (c.bgsel == 0);
    if (run >= 4) begin
      c.bgsel   = 5'h1F;
      c.addr_hi = c.addr_lo + $urandom_range(5, 2);
    end
    march_load(m, 1'b1);
    faults = 0;
    if (run >= 2) faults = march_rom_faults(c, m, run);
    tb_note($sformatf("ROM run %0d with %0d faults", run, faults));
    march_execute(c, m, march_default_opts(), r);
    if (run >= 2 && m.recs.size() == 0) tb_error("random faults produced no fail record");
  end
endtask

// Full-size sweeps
task automatic march_rom_full();
  for (int run = 0; run < 2; run++) begin
    march_cfg_t    c;
    march_model_t  m;
    march_result_t r;
    c          = new();
    m          = new();
    c.parallel = (run == 0);
    c.algo     = (run == 0) ? SM_ALGO_MARCHC : SM_ALGO_MATS;
    c.log_en   = 1'b1;
    march_load(m, 1'b1);
    void'(march_random_faults(m, 16'hFFFF, 0, 16383, 2));
    march_execute(c, m, march_default_opts(), r);
    $display("full-size %s run: %0d operations, %0d records, last SESS_CYC %0d",
             c.parallel ? "parallel March C-" : "sequential MATS+", m.total_ops, r.recs_seen,
             r.sess_cyc);
  end
endtask

// A test spread over several list lines takes +PARTS=<p> +PART=<n> and
// runs only the runs whose index modulo p is n-1
function automatic bit march_parts(output int parts, output int part);
  if (!$value$plusargs("PARTS=%d", parts)) parts = 1;
  if (!$value$plusargs("PART=%d", part)) part = 1;
  if (parts < 1 || part < 1 || part > parts) begin
    tb_error($sformatf("PART %0d of PARTS %0d selects no part", part, parts));
    return 1'b0;
  end
  return 1'b1;
endfunction

function automatic bit march_in_part(int index, int parts, int part);
  return index % parts == part - 1;
endfunction

// Session cycles against 10*N*B + 8*E + 32
task automatic march_time_run(string label, bit [15:0] slots, bit [31:0] prog[$], bit [4:0] bgsel);
  march_cfg_t    c;
  march_model_t  m;
  march_result_t r;
  march_opts_t   o;
  march_sess_t   s;
  c          = new();
  m          = new();
  c.parallel = 1'b1;
  c.log_en   = 1'b1;
  c.bgsel    = bgsel;
  c.set_program(prog);
  foreach (c.enable[n]) c.enable[n] = slots[n];
  o             = march_default_opts();
  o.check_bound = 1'b1;
  march_load(m, 1'b0);
  march_execute(c, m, o, r);
  if (m.sessions.size() != 1) begin
    tb_error($sformatf("%s: model formed %0d sessions, expected one", label, m.sessions.size()));
    return;
  end
  s = m.sessions[0];
  $display("test time %s N %5d B %2d E %3d  SESS_CYC %7d  bound %7d  issue %7d  overhead %4d %s",
           march_pad(label, 22), s.words, s.backgrounds, s.elements, r.sess_cyc, s.bound, s.issue_cycles,
           longint'(r.sess_cyc) - s.issue_cycles, (r.sess_cyc <= s.bound) ? "ok" : "OVER");
endtask

// Twenty sessions, which +PARTS and +PART can spread over several runs
task automatic march_test_time();
  bit [31:0] mixed[$];
  bit [31:0] rom[$];
  int        parts;
  int        part;
  if (!march_parts(parts, part)) return;
  mixed.push_back(uc("up col w0 A"));
  mixed.push_back(uc("up row r0 w1 A"));
  mixed.push_back(uc("up cpl r1 w0 B"));
  mixed.push_back(uc("down row r0 w1 B"));
  mixed.push_back(uc("down cpl r1 w0 A"));
  mixed.push_back(uc("up col r0 B"));
  sm_ref_pkg::rom_program(SM_ALGO_MARCHC, rom);

  for (int s = 0; s < S; s++) begin
    bit [4:0] bgsel;
    bgsel = 5'h01;
    if (slot_words(s) <= 2048) bgsel = 5'h03;
    if (slot_words(s) <= 128) bgsel = 5'h11;
    if (march_in_part(s, parts, part))
      march_time_run($sformatf("slot%0d", s), 16'h1 << s, mixed, bgsel);
  end
  if (march_in_part(S, parts, part)) march_time_run("slots 1,3,11,13", 16'h280A, mixed, 5'h01);
  if (march_in_part(S + 1, parts, part)) march_time_run("slots 5,9,12", 16'h1220, mixed, 5'h13);
  if (march_in_part(S + 2, parts, part)) march_time_run("ROM slot1", 16'h0002, rom, 5'h03);
  if (march_in_part(S + 3, parts, part)) march_time_run("ROM slot10", 16'h0400, rom, 5'h0C);
  $display("test time part: %0d of %0d", part, parts);
endtask

// One raw run of the campaign with a fault of class cls[s] in each slot
// that has one (-1 for none), tallied by class
task automatic march_detect_run(bit [31:0] prog[$], int win, int pause, int cls[S],
                                ref int tot_class[sm_ref_pkg::FC_ALL_CLASSES],
                                ref int det_class[sm_ref_pkg::FC_ALL_CLASSES],
                                ref string misses[$], ref int total, ref int found,
                                ref int agree);
  march_cfg_t    c;
  march_model_t  m;
  march_result_t r;
  fault_t        flt[S];
  bit            placed[S];
  c          = new();
  m          = new();
  c.parallel = 1'b1;
  c.log_en   = 1'b0;
  c.set_program(prog);
  c.bgsel    = 5'h11;
  c.pause    = pause;
  c.addr_lo  = $urandom_range(64 - win, 0);
  c.addr_hi  = c.addr_lo + win - 1;
  foreach (c.enable[s]) c.enable[s] = (cls[s] >= 0);
  march_load(m, 1'b1);
  for (int s = 0; s < S; s++) begin
    bit used[int];
    bit ok;
    placed[s] = 1'b0;
    if (cls[s] < 0) continue;
    used.delete();
    if (cls[s] >= sm_ref_pkg::FC_CHK_SAF)
      ok = sm_ref_pkg::draw_check_fault(cls[s], s, c.addr_lo, c.addr_hi, used, flt[s]);
    else
      ok = sm_ref_pkg::draw_fault(cls[s], s, c.addr_lo, c.addr_hi, pause * 55 / 100,
                                  pause * 85 / 100, used, flt[s]);
    if (!ok) begin
      tb_error($sformatf("could not place a %s fault in slot %0d",
                         sm_ref_pkg::fault_class_name(cls[s]), s));
      continue;
    end
    march_fault(m, flt[s]);
    placed[s] = 1'b1;
  end
  // A raw test writes and compares the spare column too, where faults are
  // also placed (interface section 13.2).
  c.raw = 1'b1;
  reg_write(SM_REG_REPAIR_MODE, 32'h1);
  march_execute(c, m, march_default_opts(), r);
  reg_write(SM_REG_REPAIR_MODE, 32'h0);
  for (int s = 0; s < S; s++) begin
    if (!placed[s]) continue;
    total++;
    tot_class[cls[s]]++;
    if (r.slot_fail[s]) begin
      found++;
      det_class[cls[s]]++;
    end else begin
      misses.push_back($sformatf("%s: %s", sm_ref_pkg::fault_class_name(cls[s]),
                                 fault_name(flt[s])));
    end
    if (r.slot_fail[s] == m.slot_fail[s]) agree++;
  end
endtask

// One raw run with check-bit faults in the ECC slots, the class of slot
// ecc_slots[i] being classes[i]. With check_bit negative every check bit of
// a slot gets a fault in its own word, and a fault counts as found when a
// drained record names its slot and bit, which no other fault of the slot
// shares. Otherwise each slot gets one fault, on that check bit (modulo the
// slot's count), and SLOT_FAIL tells whether it was found. Retention faults
// take the second form, because the model cannot time retention once a
// logged fail may have held the issue.
task automatic march_check_run(bit [31:0] prog[$], int win, int pause, int ecc_slots[$],
                               int classes[$], int check_bit,
                               ref int tot_class[sm_ref_pkg::FC_ALL_CLASSES],
                               ref int det_class[sm_ref_pkg::FC_ALL_CLASSES],
                               ref string misses[$], ref int total, ref int found,
                               ref int agree);
  march_cfg_t    c;
  march_model_t  m;
  march_result_t r;
  fault_t        placed[$];
  int            placed_class[$];
  c          = new();
  m          = new();
  c.parallel = 1'b1;
  c.log_en   = (check_bit < 0);
  c.set_program(prog);
  c.bgsel    = 5'h11;
  c.pause    = pause;
  c.addr_lo  = $urandom_range(64 - win, 0);
  c.addr_hi  = c.addr_lo + win - 1;
  foreach (c.enable[s]) c.enable[s] = 1'b0;
  march_load(m, 1'b1);

  foreach (ecc_slots[i]) begin
    int s;
    int bits;
    bit used[int];
    s           = ecc_slots[i];
    bits        = sm_ref_pkg::slot_check_bits(s);
    c.enable[s] = 1'b1;
    for (int b = 0; b < bits; b++) begin
      fault_t f;
      int     victim;
      victim = (check_bit < 0) ? b : check_bit % bits;
      if (!sm_ref_pkg::draw_check_fault(classes[i], s, c.addr_lo, c.addr_hi, used, f, victim,
                                        pause * 55 / 100, pause * 85 / 100)) begin
        tb_error($sformatf("could not place a %s fault on check bit %0d of slot %0d",
                           sm_ref_pkg::fault_class_name(classes[i]), victim, s));
        continue;
      end
      march_fault(m, f);
      placed.push_back(f);
      placed_class.push_back(classes[i]);
      if (check_bit >= 0) break;
    end
  end

  c.raw = 1'b1;
  reg_write(SM_REG_REPAIR_MODE, 32'h1);
  march_execute(c, m, march_default_opts(), r);
  reg_write(SM_REG_REPAIR_MODE, 32'h0);

  foreach (placed[i]) begin
    bit seen;
    bit predicted;
    if (c.log_en) begin
      seen      = march_sb.seen_cells.exists(placed[i].slot * 128 + placed[i].bit_idx);
      predicted = 1'b0;
      foreach (m.recs[n])
        if (m.recs[n].mem == placed[i].slot && m.recs[n].bit_idx == placed[i].bit_idx)
          predicted = 1'b1;
    end else begin
      seen      = r.slot_fail[placed[i].slot];
      predicted = m.slot_fail[placed[i].slot];
    end
    total++;
    tot_class[placed_class[i]]++;
    if (seen) begin
      found++;
      det_class[placed_class[i]]++;
    end else begin
      misses.push_back($sformatf("%s: %s", sm_ref_pkg::fault_class_name(placed_class[i]),
                                 fault_name(placed[i])));
    end
    if (seen == predicted) agree++;
  end
endtask

// Faults that run idx of the campaign places, by class. The release runs
// come first, then the check-bit runs, then the retention runs.
function automatic void march_detect_plan(int idx, int runs, int check_runs, int ecc_slots[$],
                                          ref int plan[sm_ref_pkg::FC_ALL_CLASSES]);
  int logged_classes;
  logged_classes = sm_ref_pkg::FC_CHK_DRF - sm_ref_pkg::FC_CHK_SAF;
  if (idx < runs) begin
    for (int s = 0; s < S; s++) plan[(idx * S + s) % sm_ref_pkg::FC_CLASSES]++;
  end else if (idx < runs + check_runs) begin
    foreach (ecc_slots[i])
      plan[sm_ref_pkg::FC_CHK_SAF + (idx - runs + i) % logged_classes] +=
          sm_ref_pkg::slot_check_bits(ecc_slots[i]);
  end else begin
    plan[sm_ref_pkg::FC_CHK_DRF] += ecc_slots.size();
  end
endfunction

// March C- plus retention pauses. The first RUNS runs place one fault of a
// release class in each slot. The CHECK_RUNS runs after them place a fault
// on every check bit of every ECC slot, of one check-bit class per slot, so
// that every four runs give each check-bit class but retention every check
// bit of every ECC slot once. The retention runs then place one fault
// in each ECC slot, on check bit n of run n, as many runs as the widest code
// has check bits.
//
// +PARTS and +PART spread the campaign over several runs. Every part must
// inject exactly its share of the campaign's faults and reach 99 % detection
// by itself, so the parts together meet the bound of the whole campaign.
task automatic march_fault_detect();
  int        runs;
  int        check_runs;
  int        retention_runs;
  int        parts;
  int        part;
  int        win;
  int        check_win;
  int        pause;
  int        total;
  int        found;
  int        agree;
  int        tot_class[sm_ref_pkg::FC_ALL_CLASSES];
  int        det_class[sm_ref_pkg::FC_ALL_CLASSES];
  int        plan_class[sm_ref_pkg::FC_ALL_CLASSES];
  int        part_class[sm_ref_pkg::FC_ALL_CLASSES];
  int        plan_total;
  int        ecc_slots[$];
  int        logged_classes;
  int        check_cells;
  string     misses[$];
  bit [31:0] prog[$];

  logged_classes = sm_ref_pkg::FC_CHK_DRF - sm_ref_pkg::FC_CHK_SAF;
  if (!$value$plusargs("RUNS=%d", runs)) runs = 40;
  if (!$value$plusargs("CHECK_RUNS=%d", check_runs)) check_runs = 2 * logged_classes;
  if (!march_parts(parts, part)) return;
  win            = 8;
  check_win      = 24;
  pause          = 200;
  total          = 0;
  found          = 0;
  agree          = 0;
  check_cells    = 0;
  retention_runs = 0;
  foreach (tot_class[n]) begin
    tot_class[n]  = 0;
    det_class[n]  = 0;
    plan_class[n] = 0;
    part_class[n] = 0;
  end
  for (int s = 0; s < S; s++)
    if (sm_cfg_ecc(s) != 0) begin
      ecc_slots.push_back(s);
      check_cells += sm_ref_pkg::slot_check_bits(s);
      if (sm_ref_pkg::slot_check_bits(s) > retention_runs)
        retention_runs = sm_ref_pkg::slot_check_bits(s);
    end
  void'($value$plusargs("RETENTION_RUNS=%d", retention_runs));
  if (ecc_slots.size() == 0) begin
    check_runs     = 0;
    retention_runs = 0;
  end
  sm_ref_pkg::rom_program(SM_ALGO_MARCHC, prog);
  prog.push_back(uc("pause"));
  prog.push_back(uc("up col r0 w1"));
  prog.push_back(uc("pause"));
  prog.push_back(uc("up col r1"));

  // faults of the whole campaign and of this part
  for (int idx = 0; idx < runs + check_runs + retention_runs; idx++) begin
    march_detect_plan(idx, runs, check_runs, ecc_slots, plan_class);
    if (march_in_part(idx, parts, part)) march_detect_plan(idx, runs, check_runs, ecc_slots, part_class);
  end
  plan_total = 0;
  foreach (plan_class[n]) plan_total += plan_class[n];

  // a read of each polarity right after a pause, so either lost value is found
  begin
    int elems[$];
    bit [1:0] polarities;
    sm_ref_pkg::retention_elements(prog, elems);
    polarities = '0;
    foreach (elems[n]) polarities[sm_ref_pkg::uc_pol(prog[elems[n]], 0)] = 1'b1;
    if (polarities != 2'b11)
      tb_error($sformatf("program reads only polarities %b right after a pause", polarities));
  end

  for (int run = 0; run < runs; run++) begin
    int cls[S];
    if (!march_in_part(run, parts, part)) continue;
    for (int s = 0; s < S; s++) cls[s] = (run * S + s) % sm_ref_pkg::FC_CLASSES;
    march_detect_run(prog, win, pause, cls, tot_class, det_class, misses, total, found, agree);
  end

  // a victim word and an aggressor word for each check bit fit the window
  for (int run = 0; run < check_runs; run++) begin
    int classes[$];
    if (!march_in_part(runs + run, parts, part)) continue;
    foreach (ecc_slots[i])
      classes.push_back(sm_ref_pkg::FC_CHK_SAF + (run + i) % logged_classes);
    march_check_run(prog, check_win, pause, ecc_slots, classes, -1, tot_class, det_class,
                    misses, total, found, agree);
  end
  for (int run = 0; run < retention_runs; run++) begin
    int classes[$];
    if (!march_in_part(runs + check_runs + run, parts, part)) continue;
    foreach (ecc_slots[i]) classes.push_back(sm_ref_pkg::FC_CHK_DRF);
    march_check_run(prog, win, pause, ecc_slots, classes, run, tot_class, det_class, misses,
                    total, found, agree);
  end

  rom_fault_detect(runs + check_runs + retention_runs, parts, part, total, found, agree, misses);

  for (int n = 0; n < sm_ref_pkg::FC_ALL_CLASSES; n++)
    $display("fault class %s detected %3d of %3d", march_pad(sm_ref_pkg::fault_class_name(n), 38),
             det_class[n], tot_class[n]);
  foreach (misses[n]) $display("fault missed: %s", misses[n]);
  $display("fault detection part: %0d of %0d", part, parts);
  $display("fault detection: %0d of %0d (%0.2f%%)", found, total,
           total == 0 ? 0.0 : 100.0 * found / total);
  $display("fault model agreement: design and model agree on %0d of %0d", agree, total);

  // the campaign as planned
  if (plan_total < 600)
    tb_error($sformatf("only %0d faults planned, at least 600 needed", plan_total));
  if (check_runs >= logged_classes && ecc_slots.size() > 0)
    for (int n = sm_ref_pkg::FC_CHK_SAF; n < sm_ref_pkg::FC_CHK_DRF; n++)
      if (plan_class[n] < check_cells)
        tb_error($sformatf("%0d %s faults planned, %0d check bits to cover", plan_class[n],
                           sm_ref_pkg::fault_class_name(n), check_cells));
  if (plan_class[sm_ref_pkg::FC_CHK_DRF] != retention_runs * ecc_slots.size())
    tb_error($sformatf("%0d check-bit retention faults planned, expected %0d",
                       plan_class[sm_ref_pkg::FC_CHK_DRF], retention_runs * ecc_slots.size()));

  // this part as run
  for (int n = 0; n < sm_ref_pkg::FC_ALL_CLASSES; n++)
    if (tot_class[n] != part_class[n])
      tb_error($sformatf("%0d %s faults injected, %0d planned for this part", tot_class[n],
                         sm_ref_pkg::fault_class_name(n), part_class[n]));
  if (total == 0) tb_error("no fault injected");
  if (agree != total)
    tb_error($sformatf("design and model disagree on %0d faults", total - agree));
  if (found * 100 < total * 99) tb_error("fault detection below 99%");
endtask

// A 1,000-word memory at the top of descending elements, with larger memories
task automatic march_corner_1000();
  bit [31:0] prog[$];
  for (int run = 0; run < 2; run++) begin
    march_cfg_t    c;
    march_model_t  m;
    march_result_t r;
    fault_t        f;
    c        = new();
    m        = new();
    c.parallel = 1'b1;
    c.log_en   = 1'b1;
    if (run == 0) begin
      // 16,384, 1,000, 8,192 and 4,096 words, window across the top of slot 1
      c.algo    = SM_ALGO_MARCHC;
      c.addr_lo = 950;
      c.addr_hi = 1060;
      foreach (c.enable[n]) c.enable[n] = (n == 0 || n == 1 || n == 2 || n == 8);
    end else begin
      // fold 4 memories of 1,000 to 5,000 words, full window
      prog.delete();
      prog.push_back(uc("down col w0"));
      prog.push_back(uc("down row r0 w1"));
      prog.push_back(uc("down cpl r1 w0 r0"));
      prog.push_back(uc("down cpl w1"));
      prog.push_back(uc("down col r1"));
      c.set_program(prog);
      foreach (c.enable[n]) c.enable[n] = (n == 1 || n == 3 || n == 11 || n == 13);
    end
    march_load(m, 1'b1);
    for (int a = 999; a >= 996; a--) begin
      f.kind = FK_SAF; f.slot = 1; f.addr = a; f.bit_idx = $urandom_range(32, 0);
      f.value = 1'($urandom); f.value2 = 0; f.aggr_addr = 0; f.aggr_bit = 0; f.delay = 0;
      march_fault(m, f);
    end
    f.kind = FK_TF; f.addr = 500; f.bit_idx = 32; f.value = 1'b1;
    march_fault(m, f);
    f.kind = FK_TF; f.addr = 499; f.bit_idx = 0; f.value = 1'b0;
    march_fault(m, f);
    void'(march_random_faults(m, c.enable_mask() & 16'hFFFD, c.addr_lo, c.addr_hi, 2));
    march_execute(c, m, march_default_opts(), r);
  end
endtask

// Stop on the Nth fail and resume: the stream equals a run without stops
task automatic march_stop_resume();
  int          stop_values[3] = '{0, 3, 1};
  int unsigned seed;
  fault_t      faults[$];
  seed = $urandom;
  for (int a = 12; a < 40; a += 5)
    for (int s = 0; s < S; s++) begin
      fault_t f;
      if (!(s inside {1, 4, 5, 9, 12, 14}) || $urandom_range(2, 0) == 0) continue;
      f.kind = FK_SAF; f.slot = s; f.addr = a; f.bit_idx = $urandom_range(slot_width(s), 0);
      f.value = 1'($urandom); f.value2 = 0; f.aggr_addr = 0; f.aggr_bit = 0; f.delay = 0;
      faults.push_back(f);
    end
  foreach (stop_values[v]) begin
    march_cfg_t    c;
    march_model_t  m;
    march_result_t r;
    c          = new();
    m          = new();
    c.parallel = 1'b1;
    c.log_en   = 1'b1;
    c.algo     = SM_ALGO_MARCHC;
    c.bgsel    = 5'h03;
    c.addr_lo  = 10;
    c.addr_hi  = 41;
    c.stop_n   = stop_values[v];
    foreach (c.enable[n]) c.enable[n] = (n inside {1, 4, 5, 9, 12, 14});
    march_load(m, 1'b1, seed);
    foreach (faults[n]) march_fault(m, faults[n]);
    march_execute(c, m, march_default_opts(), r);
    $display("stop and resume: STOP_N %0d, %0d records, %0d stops, %0d in mid-element",
             c.stop_n, r.recs_seen, r.stops, r.mid_element_stops);
    if (c.stop_n != 0) begin
      if (r.stops < 3) tb_error($sformatf("only %0d stops with STOP_N %0d", r.stops, c.stop_n));
      if (r.mid_element_stops == 0) tb_error("no stop fell inside an element");
    end
  end
endtask

// FIFO full with several slots failing in the same operation
task automatic march_fifo_full();
  for (int run = 0; run < 2; run++) begin
    march_cfg_t    c;
    march_model_t  m;
    march_result_t r;
    march_opts_t   o;
    c          = new();
    m          = new();
    c.parallel = 1'b1;
    c.log_en   = 1'b1;
    c.algo     = SM_ALGO_MARCHC;
    c.bgsel    = 5'h01;
    c.addr_lo  = 0;
    c.addr_hi  = 63;
    march_load(m, 1'b1);
    for (int a = 2; a < 64; a += 3)
      for (int s = 0; s < S; s++) begin
        fault_t f;
        if ($urandom_range(1, 0) == 0) continue;
        f.kind = FK_SAF; f.slot = s; f.addr = a; f.bit_idx = $urandom_range(slot_width(s), 0);
        f.value = 1'($urandom); f.value2 = 0; f.aggr_addr = 0; f.aggr_bit = 0; f.delay = 0;
        march_fault(m, f);
      end
    o = march_default_opts();
    if (run == 0) o.lazy_drain = 1'b1;
    else o.pop_gap = 24;
    march_execute(c, m, o, r);
    $display("fifo full: %s drain, %0d records, %0d full holds", run == 0 ? "lazy" : "slow",
             r.recs_seen, r.full_holds);
    if (m.recs.size() < 4 * SM_FIFO_DEPTH) tb_error("too few records to fill the FIFO");
    if (r.full_holds == 0) tb_error("the FIFO never filled");
  end
endtask

// Abort in the middle of a session with fail logging on
task automatic march_abort();
  for (int run = 0; run < 3; run++) begin
    march_cfg_t    c;
    march_model_t  m;
    march_result_t r;
    march_opts_t   o;
    c          = new();
    m          = new();
    c.parallel = 1'b0;
    c.log_en   = 1'b1;
    c.algo     = SM_ALGO_MARCHC;
    c.addr_lo  = 0;
    c.addr_hi  = 199;
    march_load(m, 1'b1);
    void'(march_random_faults(m, 16'hFFFF, c.addr_lo, c.addr_hi, 3));
    o = march_default_opts();
    if (run < 2) o.abort_after = $urandom_range(9000, 1500);
    march_execute(c, m, o, r);
    if (run < 2) begin
      $display("abort after %0d cycles: %0d of %0d records, %0d of %0d sessions completed",
               o.abort_after, r.recs_seen, m.recs.size(), r.sess_count, m.sessions.size());
      if (!r.abort_in_session) tb_error("abort did not land inside a session");
    end
  end
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_march_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "march_rom_seq":      march_rom_runs(1'b0);
    "march_rom_par":      march_rom_runs(1'b1);
    "march_rom_full":     march_rom_full();
    "march_ucode_rand":   march_ucode_rand();
    "march_rand_setup":   march_ucode_rand(1'b1);
    "march_ucode_col_row": begin
      march_sweeps = 32'h3;
      march_ucode_rand();
    end
    "march_test_time":    march_test_time();
    "march_fault_detect": march_fault_detect();
    "march_corner_1000":  march_corner_1000();
    "march_stop_resume":  march_stop_resume();
    "march_fifo_full":    march_fifo_full();
    "march_abort":        march_abort();
    default:              found = 1'b0;
  endcase
endtask
