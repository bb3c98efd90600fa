// ============================================================================
// tests_infield_pipe.svh : in-field word pipeline, share use and review cases
// ============================================================================

// ============================================================================
// Grants, releases, transparent mode and interrupt of one memory
// ============================================================================
// Sampled from the in-field monitor's clock block, so that every time stamp
// here and in te_seen comes from the same read of the cycle count.
bit     tp_en;
int     tp_slot;
int     te_grants;            // grants seen while the in-field monitor runs
longint tp_grant[$];
longint tp_rel[$];
longint tp_mode_rise[$];      // quiesce request and acknowledgement both high
longint tp_mode_fall[$];
longint tp_irq_rise[$];
bit     tp_irq_alarm[$];      // infield_alarm in the cycle irq rose
longint tp_alarm_rise[$];
longint tp_alarm_fall[$];
bit     tp_mode_prev;
bit     tp_mode_init;         // transparent mode when the watch began
bit     tp_irq_prev;
bit     tp_alarm_prev;

// Hand-over from word k to word k+1: accesses to word k+1 before its ARM,
// and to word k after its RESTORE up to the ARM of word k+1
localparam int TP_NX_PRE2    = 0;   // two cycles before RESTORE k at the macro
localparam int TP_NX_PRE1    = 1;   // RESTORE k taken, not yet at the macro
localparam int TP_NX_RESTORE = 2;   // RESTORE k at the macro
localparam int TP_NX_GAP     = 3;   // after that, before ARM k+1 at the macro
localparam int TP_NX_PHASES  = 4;

localparam int TP_HO_AFTER   = 0;   // word k after its RESTORE, before ARM k+1
localparam int TP_HO_ARM     = 1;   // word k in the macro cycle of ARM k+1
localparam int TP_HO_PHASES  = 2;

typedef struct {
  longint t;
  bit     port;
  bit     we;
  bit     next;
} tp_acc_t;

tp_acc_t tp_next_acc[S][$];
longint  tp_last_restore[S];
int      tp_nx_cover[2][TP_NX_PHASES][2][2];        // latency, phase, write, port
int      tp_ho_cover[2][2][TP_HO_PHASES][2][2];     // latency, ports differ, phase, write, port
int      tp_handovers[2][2];                        // latency, ports differ: ARM two cycles after RESTORE
bit      tp_armed_now[S];

function automatic void tp_clear(int slot);
  tp_slot = slot;
  tp_grant.delete();
  tp_rel.delete();
  tp_mode_rise.delete();
  tp_mode_fall.delete();
  tp_irq_rise.delete();
  tp_irq_alarm.delete();
  tp_alarm_rise.delete();
  tp_alarm_fall.delete();
  tp_mode_prev  = quiesce_req[slot] === 1'b1 && quiesce_ack[slot] === 1'b1;
  tp_mode_init  = tp_mode_prev;
  tp_irq_prev   = irq === 1'b1;
  tp_alarm_prev = infield_alarm === 1'b1;
endfunction

function automatic void tp_cover_clear();
  foreach (tp_nx_cover[l, p, w, q]) tp_nx_cover[l][p][w][q] = 0;
  foreach (tp_ho_cover[l, d, p, w, q]) tp_ho_cover[l][d][p][w][q] = 0;
  foreach (tp_handovers[l, d]) tp_handovers[l][d] = 0;
  for (int s = 0; s < S; s++) begin
    tp_next_acc[s].delete();
    tp_last_restore[s] = -100;
  end
endfunction

function automatic void tp_sample();
  longint t;
  bit     mode;
  if (pwr_grant === 1'b1) te_grants++;
  if (!tp_en) return;
  t    = longint'(cycle);
  mode = quiesce_req[tp_slot] === 1'b1 && quiesce_ack[tp_slot] === 1'b1;
  if (pwr_grant === 1'b1) tp_grant.push_back(t);
  if (pwr_rel === 1'b1) tp_rel.push_back(t);
  if (mode && !tp_mode_prev) tp_mode_rise.push_back(t);
  if (!mode && tp_mode_prev) tp_mode_fall.push_back(t);
  tp_mode_prev = mode;
  if (irq === 1'b1 && !tp_irq_prev) begin
    tp_irq_rise.push_back(t);
    tp_irq_alarm.push_back(infield_alarm === 1'b1);
  end
  tp_irq_prev = irq === 1'b1;
  if (infield_alarm === 1'b1 && !tp_alarm_prev) tp_alarm_rise.push_back(t);
  if (infield_alarm !== 1'b1 && tp_alarm_prev) tp_alarm_fall.push_back(t);
  tp_alarm_prev = infield_alarm === 1'b1;
endfunction

// Tokens are held in cycle t when the last grant before t has not been
// released up to and including t. Word idle is low in the macro cycle of a
// RESTORE, so a release may not share that cycle.
function automatic bit tp_tokens_at(longint t);
  longint last;
  last = -1;
  foreach (tp_grant[i]) if (tp_grant[i] < t && tp_grant[i] > last) last = tp_grant[i];
  if (last < 0) return 1'b0;
  foreach (tp_rel[i]) if (tp_rel[i] >= last && tp_rel[i] <= t) return 1'b0;
  return 1'b1;
endfunction

function automatic bit tp_mode_at(longint t);
  longint last;
  last = -1;
  foreach (tp_mode_rise[i]) if (tp_mode_rise[i] <= t && tp_mode_rise[i] > last) last = tp_mode_rise[i];
  if (last < 0 && !tp_mode_init) return 1'b0;
  foreach (tp_mode_fall[i]) if (tp_mode_fall[i] > last && tp_mode_fall[i] <= t) return 1'b0;
  return 1'b1;
endfunction

// Every engine operation of the watched memory comes with its tokens held
// and in transparent mode. Neither drops from the cycle a word's ARM is
// taken (the cycle before its macro cycle) to its RESTORE's macro cycle.
task automatic tp_check(string what);
  int s;
  int bad;
  s   = tp_slot;
  bad = 0;
  for (int i = 0; i < te_seen[s].size(); i++) begin
    longint t;
    t = te_seen[s][i].t;
    if (!tp_tokens_at(t)) begin
      bad++;
      if (bad <= 4)
        tb_error($sformatf("%s: mem%0d engine %s of %0d at cycle %0d without tokens", what, s,
                           te_seen[s][i].we ? "write" : "read", te_seen[s][i].addr, t));
    end
    if (!tp_mode_at(t)) begin
      bad++;
      if (bad <= 4)
        tb_error($sformatf("%s: mem%0d engine %s of %0d at cycle %0d outside transparent mode",
                           what, s, te_seen[s][i].we ? "write" : "read", te_seen[s][i].addr, t));
    end
  end
  for (int w = 0; w + 3 < te_seen[s].size(); w += 4) begin
    longint a;
    longint r;
    a = te_seen[s][w].t;
    r = te_seen[s][w+3].t;
    foreach (tp_rel[i])
      if (tp_rel[i] >= a - 1 && tp_rel[i] <= r) begin
        bad++;
        if (bad <= 6)
          tb_error($sformatf("%s: tokens released at cycle %0d between ARM (%0d) and RESTORE (%0d) of word %0d",
                             what, tp_rel[i], a, r, te_seen[s][w].addr));
      end
    foreach (tp_mode_fall[i])
      if (tp_mode_fall[i] > a && tp_mode_fall[i] <= r) begin
        bad++;
        if (bad <= 6)
          tb_error($sformatf("%s: transparent mode left at cycle %0d between ARM (%0d) and RESTORE (%0d) of word %0d",
                             what, tp_mode_fall[i], a, r, te_seen[s][w].addr));
      end
  end
  if (bad > 6) tb_error($sformatf("%s: %0d token or quiesce faults", what, bad));
endtask

// ----------------------------------------------------------------------------
// Accesses around the hand-over of the record
// ----------------------------------------------------------------------------
// Called from the monitor before the engine operations of the cycle are
// taken in. While word k is in flight its successor is watched, and between
// RESTORE k and ARM k+1 both words are.
function automatic void tp_note_next(int s, bit take[2]);
  int ahead;
  if (te_step[s] == 0 && te_words_seen[s] == 0) return;
  ahead = te_word_addr[s];
  for (int p = 0; p < 2; p++) begin
    int a;
    bit we;
    if (!take[p]) continue;
    a  = p ? int'(func_b_addr[s*SM_ADDR_W+:SM_ADDR_W]) : int'(func_addr[s*SM_ADDR_W+:SM_ADDR_W]);
    we = p ? func_b_we[s] === 1'b1 : func_we[s] === 1'b1;
    if (a == ahead + 1)
      tp_next_acc[s].push_back('{t: longint'(cycle), port: 1'(p), we: we, next: 1'b1});
    else if (a == ahead && te_step[s] == 0)
      tp_next_acc[s].push_back('{t: longint'(cycle), port: 1'(p), we: we, next: 1'b0});
  end
  while (tp_next_acc[s].size() > 0 && tp_next_acc[s][0].t < longint'(cycle) - 2000)
    void'(tp_next_acc[s].pop_front());
endfunction

// At the ARM of word k+1 (macro cycle arm_t, port arm_port), the accesses
// since two cycles before the RESTORE of word k
function automatic void tp_classify_next(int s, int addr, longint arm_t, bit arm_port);
  longint r;
  int     lat;
  bit     differ;
  r      = tp_last_restore[s];
  lat    = slot_rd_lat(s) - 1;
  differ = arm_port != te_word_port[s];
  if (arm_t == r + 2) tp_handovers[lat][differ]++;
  for (int i = 0; i < tp_next_acc[s].size(); i++) begin
    tp_acc_t x;
    int      phase;
    x     = tp_next_acc[s][i];
    phase = -1;
    if (x.next) begin
      if (x.t == r - 2) phase = TP_NX_PRE2;
      else if (x.t == r - 1) phase = TP_NX_PRE1;
      else if (x.t == r) phase = TP_NX_RESTORE;
      else if (x.t > r && x.t < arm_t) phase = TP_NX_GAP;
      if (phase >= 0) tp_nx_cover[lat][phase][x.we][x.port]++;
    end else if (arm_t == r + 2) begin
      if (x.t > r && x.t < arm_t) phase = TP_HO_AFTER;
      else if (x.t == arm_t) phase = TP_HO_ARM;
      if (phase >= 0) tp_ho_cover[lat][differ][phase][x.we][x.port]++;
    end
  end
  tp_next_acc[s].delete();
endfunction

function automatic string tp_nx_name(int phase);
  case (phase)
    TP_NX_PRE2:    return "RESTORE - 2";
    TP_NX_PRE1:    return "RESTORE - 1";
    TP_NX_RESTORE: return "RESTORE cycle";
    default:       return "RESTORE to ARM";
  endcase
endfunction

// Accesses to the next word around the RESTORE ahead of it, and to the
// restored word in the hand-over, with RESTORE and ARM on one port and on
// the two ports
task automatic tp_cover_report();
  for (int lat = 0; lat < 2; lat++) begin
    for (int p = 0; p < TP_NX_PHASES; p++) begin
      string line;
      line = $sformatf("latency %0d next word, %s", lat + 1, march_pad(tp_nx_name(p), 16));
      for (int we = 0; we < 2; we++)
        for (int port = 0; port < 2; port++)
          line = {line, $sformatf("  %s%s %4d", we ? "w" : "r", port ? "B" : "A",
                                  tp_nx_cover[lat][p][we][port])};
      $display("%s", line);
      if (p != TP_NX_GAP)
        for (int we = 0; we < 2; we++)
          if (tp_nx_cover[lat][p][we][0] + tp_nx_cover[lat][p][we][1] == 0)
            tb_error($sformatf("latency %0d: no functional %s of the next word in phase %s",
                               lat + 1, we ? "write" : "read", tp_nx_name(p)));
    end
    for (int differ = 0; differ < 2; differ++) begin
      $display("latency %0d, RESTORE and ARM on %s: %0d hand-overs at the peak spacing",
               lat + 1, differ ? "two ports" : "one port", tp_handovers[lat][differ]);
      for (int p = 0; p < TP_HO_PHASES; p++) begin
        string line;
        line = $sformatf("latency %0d restored word, %s", lat + 1,
                         march_pad(p == TP_HO_AFTER ? "before next ARM" : "next ARM cycle", 16));
        for (int we = 0; we < 2; we++)
          for (int port = 0; port < 2; port++)
            line = {line, $sformatf("  %s%s %4d", we ? "w" : "r", port ? "B" : "A",
                                    tp_ho_cover[lat][differ][p][we][port])};
        $display("%s", line);
        if (tp_handovers[lat][differ] >= 20)
          for (int we = 0; we < 2; we++)
            if (tp_ho_cover[lat][differ][p][we][0] + tp_ho_cover[lat][differ][p][we][1] == 0)
              tb_error($sformatf("latency %0d, RESTORE and ARM on %s: no functional %s of the restored word %s",
                                 lat + 1, differ ? "two ports" : "one port", we ? "write" : "read",
                                 p == TP_HO_AFTER ? "before the next ARM" : "in the next ARM cycle"));
      end
      if (differ == 1 && tp_handovers[lat][1] < 20)
        tb_error($sformatf("latency %0d: only %0d hand-overs with RESTORE and ARM on the two ports",
                           lat + 1, tp_handovers[lat][1]));
    end
  end
endtask

// ============================================================================
// Figures of a finished run
// ============================================================================
// Windows of W cycles between the first and the last engine operation of a
// memory that do not hold exactly N operations
task automatic te_exact_share(int s, int n, int w, string what, output longint windows);
  longint t0;
  longint t1;
  int     lo;
  int     hi;
  int     size;
  int     bad;
  windows = 0;
  size    = te_seen[s].size();
  if (size == 0) begin
    tb_error($sformatf("%s: no engine operation of mem%0d seen", what, s));
    return;
  end
  t0  = te_seen[s][0].t;
  t1  = te_seen[s][size-1].t;
  lo  = 0;
  hi  = 0;
  bad = 0;
  for (longint t = t0; t + w - 1 <= t1; t++) begin
    int count;
    while (hi < size && te_seen[s][hi].t <= t + w - 1) hi++;
    while (lo < size && te_seen[s][lo].t < t) lo++;
    count = hi - lo;
    windows++;
    if (count != n) begin
      bad++;
      if (bad <= 4)
        tb_error($sformatf("%s: %0d engine operations in cycles %0d to %0d, share is exactly %0d in %0d",
                           what, count, t - t0, t - t0 + w - 1, n, w));
    end
  end
  if (bad > 4) tb_error($sformatf("%s: %0d of %0d windows not at the share", what, bad, windows));
  if (windows < 16)
    tb_error($sformatf("%s: only %0d whole windows between the first and last operation", what,
                       windows));
endtask

// Engine operations of the run in time order against the issue rules. A
// CPL, CHECK or RESTORE must be taken in exactly the first cycle the rules
// allow, an ARM no earlier, and with arm_exact also exactly then, except for
// the first ARM of each session. Takes are one cycle before the macro.
task automatic te_check_issue(int n, int w, bit arm_exact, string what);
  sm_ref_te_pkg::sm_te_issue rules;
  int     next[S];
  int     bad;
  int     total;
  longint last;
  longint arm;
  rules = new(n, w);
  foreach (next[s]) next[s] = 0;
  bad   = 0;
  total = 0;
  last  = -10;
  arm   = 0;
  forever begin
    int     s;
    int     op;
    longint t;
    longint e;
    s = -1;
    for (int k = 0; k < S; k++)
      if (next[k] < te_seen[k].size() && (s < 0 || te_seen[k][next[k]].t < te_seen[s][next[s]].t))
        s = k;
    if (s < 0) break;
    op = next[s] % 4;
    t  = te_seen[s][next[s]].t - 1;
    e  = rules.earliest(op);
    if (total > 0 && t <= last + 1) begin
      bad++;
      if (bad <= 4)
        tb_error($sformatf("%s: mem%0d %s of %0d taken %0d cycle after the previous take", what, s,
                           sm_ref_te_pkg::te_op_name(op), te_seen[s][next[s]].addr, t - last));
    end else if (total > 0 && (op != sm_ref_te_pkg::TE_ARM ? t != e :
                               (t < e || (arm_exact && next[s] != 0 && t != e)))) begin
      bad++;
      if (bad <= 4)
        tb_error($sformatf("%s: mem%0d %s of %0d taken %0d cycles after its earliest cycle under the issue rules",
                           what, s, sm_ref_te_pkg::te_op_name(op), te_seen[s][next[s]].addr,
                           t - e));
    end
    if (op == sm_ref_te_pkg::TE_ARM) arm = t;
    if (op == sm_ref_te_pkg::TE_RESTORE && t - arm > sm_ref_te_pkg::te_restore_bound(w)) begin
      bad++;
      if (bad <= 4)
        tb_error($sformatf("%s: mem%0d RESTORE of %0d taken %0d cycles after its ARM, bound %0d",
                           what, s, te_seen[s][next[s]].addr, t - arm,
                           sm_ref_te_pkg::te_restore_bound(w)));
    end
    rules.take(op, t);
    last = t;
    total++;
    next[s]++;
  end
  if (bad > 4) tb_error($sformatf("%s: %0d of %0d operations off the issue rules", what, bad, total));
  if (total == 0) tb_error($sformatf("%s: no engine operation to check against the issue rules", what));
endtask

// ARM to ARM distance of the words of a memory, from word skip on. The
// mean is taken over whole groups of group words, the words the share lets
// through in one window.
task automatic te_word_cycles(int s, int skip, int group, output int low, output int high,
                              output real mean);
  int words;
  int span;
  low   = 0;
  high  = 0;
  mean  = 0.0;
  words = te_seen[s].size() / 4;
  if (words < skip + 2) begin
    tb_error($sformatf("mem%0d: %0d words seen, too few to time", s, words));
    return;
  end
  low  = 1 << 30;
  for (int k = skip + 1; k < words; k++) begin
    int gap;
    gap = int'(te_seen[s][4*k].t - te_seen[s][4*(k-1)].t);
    if (gap < low) low = gap;
    if (gap > high) high = gap;
  end
  span = ((words - 1 - skip) / group) * group;
  if (span == 0) span = words - 1 - skip;
  mean = real'(te_seen[s][4*(skip+span)].t - te_seen[s][4*skip].t) / real'(span);
endtask

// Seen operations against the first whole words of the model's stream
task automatic te_check_prefix(te_model_t m, int s, string what);
  int size;
  size = te_seen[s].size();
  if (size % 4 != 0)
    tb_error($sformatf("%s: mem%0d stopped inside a word after %0d operations", what, s, size));
  for (int i = 0; i < size; i++) begin
    te_op_t     e;
    te_pin_op_t o;
    if (i >= m.ops.size()) begin
      tb_error($sformatf("%s: mem%0d operation %0d beyond the model's %0d", what, s, i,
                         m.ops.size()));
      return;
    end
    e = m.ops[i];
    o = te_seen[s][i];
    if (e.slot != s || o.we != e.we || o.addr != e.addr || o.port != e.port ||
        (o.we && ((o.data ^ e.data) & e.mask) != '0)) begin
      tb_error($sformatf("%s: mem%0d operation %0d seen %s a%0d port %s, model %s", what, s, i,
                         o.we ? "write" : "read", o.addr, o.port ? "B" : "A", m.op_str(i)));
      return;
    end
  end
endtask

// Records of the model's run that belong to its first words of memory s
function automatic int te_recs_before(te_model_t m, int ops);
  int count;
  count = 0;
  foreach (m.recs[i]) if (m.recs[i].op_seq < ops) count++;
  return count;
endfunction

// One quiet run of one memory, everything against the model
task automatic te_quiet_run(int slot, int port, int share_n, int share_w, bit log_en,
                            output te_model_t m, output bit [31:0] status);
  te_cfg_t c;
  m = new();
  c = new();
  c.slots   = 16'h1 << slot;
  c.port    = port;
  c.share_n = share_n;
  c.share_w = share_w;
  c.log_en  = log_en;
  te_load(m, c.slots, $urandom);
  m.run(c);
  te_owners_default('1);
  te_mon_clear();
  te_take_snapshot(c.slots);
  if (log_en) reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
  te_program(c.slots, port, share_n, share_w, log_en);
  tp_clear(slot);
  tp_en     = 1'b1;
  te_mon_en = 1'b1;
  te_run(m, c.slots, port, share_n, share_w, log_en, status);
  wait_clk(8);
  te_mon_en = 1'b0;
  tp_en     = 1'b0;
  te_check_ops(m, c.slots);
  te_check_end(m, status);
  te_check_contents(c.slots, $sformatf("mem%0d port %0d at %0d in %0d", slot, port, share_n,
                                       share_w));
  tp_check($sformatf("mem%0d at %0d in %0d", slot, share_n, share_w));
  te_check_issue(share_n, share_w, m.recs.size() == 0,
                 $sformatf("mem%0d at %0d in %0d", slot, share_n, share_w));
endtask

// ============================================================================
// Whole share on an idle port, and the peak rate
// ============================================================================
// At 8 in 64 and 16 in 64 every window of W cycles inside the session must
// hold exactly N operations. A share at or above the peak count of its
// window must give one word every 11 cycles.
typedef struct {
  int slot;
  int port;
} te_slot_port_t;

task automatic te_full_share();
  te_slot_port_t cases[5] = '{'{12, 0}, '{5, 0}, '{14, 1}, '{11, 2}, '{14, 2}};
  int            shares[7][2] = '{'{8, 64}, '{16, 64}, '{16, 16}, '{16, 20}, '{7, 16}, '{4, 11},
                                  '{6, 16}};
  foreach (cases[i]) begin
    int slot;
    int port;
    int lat;
    slot = cases[i].slot;
    port = cases[i].port;
    lat  = slot_rd_lat(slot);
    foreach (shares[j]) begin
      te_model_t m;
      bit [31:0] status;
      int        n;
      int        w;
      int        low;
      int        high;
      real       mean;
      longint    windows;
      string     what;
      n    = shares[j][0];
      w    = shares[j][1];
      what = $sformatf("mem%0d latency %0d port %0d at %0d in %0d", slot, lat, port, n, w);
      te_quiet_run(slot, port, n, w, 1'b0, m, status);
      te_word_cycles(slot, 1, (n >= 4) ? n / 4 : 1, low, high, mean);
      if (sm_ref_te_pkg::te_share_above_peak(n, w)) begin
        int peak;
        peak = sm_ref_te_pkg::TE_PEAK_CYCLES;
        $display("%s (above the peak): %.2f cycles per word, ARM to ARM %0d to %0d, peak %0d",
                 what, mean, low, high, peak);
        if (low != peak || high != peak)
          tb_error($sformatf("%s: words take %0d to %0d cycles, peak rate is %0d", what, low,
                             high, peak));
      end else if (w == 64) begin
        te_exact_share(slot, n, w, what, windows);
        $display("%s: %.2f cycles per word, ARM to ARM %0d to %0d, %0d windows all at %0d",
                 what, mean, low, high, windows, n);
      end else begin
        // a short window below the peak: the issue rules alone decide
        $display("%s (below the peak): %.2f cycles per word, ARM to ARM %0d to %0d", what, mean,
                 low, high);
      end
    end
  end
  te_owners_default('1);
endtask

// Slot 0 whole, at the mission share and at the peak
task automatic te_slot0_time();
  int shares[2][2] = '{'{8, 64}, '{16, 16}};
  reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_TE_DONE);
  foreach (shares[j]) begin
    te_model_t m;
    bit [31:0] status;
    longint    windows;
    longint    run_cycles;
    int        low;
    int        high;
    real       mean;
    int        n;
    int        w;
    string     what;
    n    = shares[j][0];
    w    = shares[j][1];
    what = $sformatf("slot 0 at %0d in %0d", n, w);
    reg_write(SM_REG_INT_STATUS, 32'hFF);
    te_quiet_run(0, SM_TE_PORT_A, n, w, 1'b0, m, status);
    if (tp_irq_rise.size() != 1 || te_seen[0].size() != 4 * slot_words(0)) begin
      tb_error($sformatf("%s: %0d interrupt rises and %0d operations", what, tp_irq_rise.size(),
                         te_seen[0].size()));
      continue;
    end
    run_cycles = tp_irq_rise[0] - te_start_t;
    te_word_cycles(0, 1, (n >= 4) ? n / 4 : 1, low, high, mean);
    if (!sm_ref_te_pkg::te_share_above_peak(n, w))
      te_exact_share(0, n, w, what, windows);
    $display("%s: 16,384 words in %0d cycles from START to TE_DONE (%.3f ms at 64 MHz), %.2f cycles per word",
             what, run_cycles, real'(run_cycles) / 64000.0, mean);
  end
  reg_write(SM_REG_INT_EN, 32'h0);
  reg_write(SM_REG_INT_STATUS, 32'hFF);
endtask

// ============================================================================
// W1: consecutive failing words at full speed with the fail FIFO full
// ============================================================================
// A March run leaves the FIFO full. A stuck bit on a run of consecutive
// words then fails every CHECK there. Records are read one at a time with a
// gap, so the FIFO is full again before each read. Every in-field record
// must arrive once and in order, and while the FIFO stays full the engine
// must stop with at most two failing words short of the FIFO.
task automatic te_fill_fifo();
  bit        ok;
  bit [31:0] fs;
  te_owners_default('1);
  set_slots(16'h1000);
  set_window(0, 63);
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
  reg_write(SM_REG_MODE, mode_word(1'b1, SM_ALGO_UCODE, 1'b1));
  reg_write(SM_REG_PROG, 32'd2);
  reg_write(slot_reg(SM_REG_UCODE, 0), uc("up col w0"));
  reg_write(slot_reg(SM_REG_UCODE, 1), uc("up col r1"));
  start_run();
  wait_done(100000, ok);
  reg_read(SM_REG_FIFO_STAT, fs);
  if (!fs[9] || fs[10]) tb_error($sformatf("FIFO_STAT %08h after the March run, full expected", fs));
  set_slots(16'hFFFF);
  set_window(0, 16'h3FFF);
endtask

// With gapped set, the words of the range fail in the pattern fail, pass,
// fail, fail. A passing word lets the next ARM go while an older record
// waits, so the ARM after it must wait for the compare of the word between.
task automatic te_w1_case(int slot, int port, int first, int count, int gap, bit gapped = 1'b0);
  te_model_t m;
  te_cfg_t   c;
  bit [31:0] status;
  bit [31:0] fs;
  bit [31:0] w0;
  bit [31:0] w1;
  int        bit_idx;
  int        march_left;
  int        stalls;
  longint    t0;
  string     what;
  what    = $sformatf("W1 mem%0d port %0d gap %0d%s", slot, port, gap, gapped ? " fail-pass-fail-fail" : "");
  bit_idx = $urandom_range(slot_width(slot) - 1);
  m = new();
  c = new();
  c.slots   = 16'h1 << slot;
  c.port    = port;
  c.share_n = 16;
  c.share_w = 16;
  c.log_en  = 1'b1;
  te_fill_fifo();
  te_load(m, c.slots, $urandom);
  for (int a = first; a < first + count; a++) begin
    fault_t f;
    if (gapped && (a - first) % 4 == 1) continue;
    f = make_fault(FK_SAF, slot, a, bit_idx, .value(1'($urandom)));
    mem[slot].add_fault(f);
    m.mem[slot].add_fault(f);
  end
  m.run(c);
  if (m.recs.size() != (gapped ? count - (count + 2) / 4 : count))
    tb_error($sformatf("%s: model gives %0d records for a range of %0d words", what,
                       m.recs.size(), count));

  te_owners_default('1);
  te_mon_clear();
  te_take_snapshot(c.slots);
  te_program(c.slots, port, 16, 16, 1'b1);
  tp_clear(slot);
  tp_en        = 1'b1;
  te_mon_en    = 1'b1;
  te_win       = new(16, 16);
  te_recs_seen = 0;
  te_start(port, 1'b0, "in-field START");
  t0         = longint'(cycle);
  march_left = 64;
  stalls     = 0;

  // nothing read until the engine has stopped on the full FIFO
  while (te_seen[slot].size() < 4 * first + 3 && longint'(cycle) - t0 < 100000) wait_clk(1);
  wait_clk(100);
  te_w1_stall_check(m, slot, 0, 1'b1, what, stalls);
  stalls = 0;
  forever begin
    reg_read(SM_REG_FIFO_STAT, fs);
    if (fs[10]) tb_error($sformatf("%s: fail FIFO OVERFLOW set", what));
    reg_read(SM_REG_TE_STATUS, status);
    if (fs[8] && status[sm_ref_te_pkg::TE_ST_DONE] && !status[sm_ref_te_pkg::TE_ST_BUSY]) break;
    if (longint'(cycle) - t0 > 400000) begin
      tb_error($sformatf("%s: run not done, TE_STATUS %08h", what, status));
      break;
    end
    if (!fs[8]) begin
      reg_read(SM_REG_FIFO_DATA0, w0);
      reg_read(SM_REG_FIFO_DATA1, w1);
      if (march_left > 0) begin
        march_left--;
        if (w0[29:26] == sm_ref_te_pkg::TE_REC_ELEM)
          tb_error($sformatf("%s: in-field record %s ahead of the March records", what,
                             sm_ref_pkg::rec_fields(w0, w1)));
      end else begin
        if (te_recs_seen >= m.recs.size())
          tb_error($sformatf("%s: record %0d not expected: %s", what, te_recs_seen,
                             sm_ref_pkg::rec_fields(w0, w1)));
        else if (w0 != sm_ref_pkg::rec_word0(m.recs[te_recs_seen]) ||
                 w1[13:0] != sm_ref_pkg::rec_word1(m.recs[te_recs_seen])[13:0])
          tb_error($sformatf("%s: record %0d seen %s, expected %s", what, te_recs_seen,
                             sm_ref_pkg::rec_fields(w0, w1),
                             sm_ref_pkg::rec_str(m.recs[te_recs_seen])));
        te_recs_seen++;
      end
    end
    wait_clk(gap);
    if (te_recs_seen < m.recs.size() && stalls < 8 && gap >= 200)
      te_w1_stall_check(m, slot, 64 - march_left + te_recs_seen, 1'b0, what, stalls);
  end
  wait_clk(8);
  te_mon_en = 1'b0;
  tp_en     = 1'b0;
  $display("%s: %0d records from a range of %0d words, %0d read, %0d engine operations",
           what, m.recs.size(), count, te_recs_seen, te_seen[slot].size());
  tb_check(te_recs_seen == m.recs.size(),
           $sformatf("%s: %0d in-field records read, model has %0d", what, te_recs_seen,
                     m.recs.size()));
  tb_check(march_left == 0, $sformatf("%s: %0d March records never read", what, march_left));
  if (gap >= 200)
    tb_check(stalls >= 4, $sformatf("%s: the engine was seen stopped on a full FIFO only %0d times",
                                    what, stalls));
  te_check_ops(m, c.slots);
  te_check_end(m, status);
  te_check_contents(c.slots, what);
  tp_check(what);
  mem[slot].clear_faults();
endtask

// With the FIFO full, the engine has stopped, and the failing words whose
// CHECK reached the macro are at most two ahead of the in-field records the
// FIFO has taken. The FIFO started full of March records, so after reads
// records in all it has taken exactly that many in-field records.
task automatic te_w1_stall_check(te_model_t m, int slot, int reads, bit must_be_full,
                                 string what, inout int stalls);
  int        ops_then;
  int        failing;
  bit [31:0] fs;
  ops_then = te_seen[slot].size();
  wait_clk(300);
  reg_read(SM_REG_FIFO_STAT, fs);
  if (!fs[9]) begin
    if (must_be_full)
      tb_error($sformatf("%s: FIFO_STAT %08h, the FIFO is not full at the first stuck word", what,
                         fs));
    return;
  end
  stalls++;
  if (te_seen[slot].size() != ops_then)
    tb_error($sformatf("%s: %0d engine operations in 300 cycles with the fail FIFO full", what,
                       te_seen[slot].size() - ops_then));
  failing = te_recs_before(m, te_seen[slot].size());
  tb_note($sformatf("%s: engine stopped after %0d operations, %0d failing words checked, %0d records read",
                    what, te_seen[slot].size(), failing, reads));
  if (failing - reads > 2)
    tb_error($sformatf("%s: %0d failing words checked while the FIFO has taken %0d in-field records",
                       what, failing, reads));
endtask

task automatic te_w1_fifo_full();
  te_w1_case(12, SM_TE_PORT_A, 5, 40, 300);
  te_w1_case(5, SM_TE_PORT_A, 100, 40, 300);
  te_w1_case(11, SM_TE_PORT_ALT, 20, 40, 300);
  te_w1_case(14, SM_TE_PORT_B, 0, 128, 6);
  te_w1_case(12, SM_TE_PORT_A, 5, 40, 300, 1'b1);
  te_w1_case(5, SM_TE_PORT_A, 100, 40, 300, 1'b1);
  te_w1_case(11, SM_TE_PORT_ALT, 21, 40, 300, 1'b1);
  te_owners_default('1);
endtask

// ============================================================================
// W2: the end of a run and the fail of its last word
// ============================================================================
// TE_STATUS is read back to back while the run goes, and irq (TE_DONE only)
// and infield_alarm are watched every cycle. FAIL must never be behind DONE.
task automatic te_w2_stuck_word(te_model_t m, int slot, int addr);
  fault_t f;
  f = make_fault(FK_SAF, slot, addr, $urandom_range(slot_width(slot) - 1),
                 .value(1'($urandom)));
  mem[slot].add_fault(f);
  m.mem[slot].add_fault(f);
endtask

// Records in the FIFO against the model's, FIFO empty afterwards
task automatic te_w2_records(te_model_t m, int expected, string what);
  bit [31:0] w0;
  bit [31:0] w1;
  for (int i = 0; i < expected; i++) begin
    reg_read(SM_REG_FIFO_DATA0, w0);
    reg_read(SM_REG_FIFO_DATA1, w1);
    if (i >= m.recs.size() || !w0[31]) begin
      tb_error($sformatf("%s: record %0d missing or not expected (%08h)", what, i, w0));
      continue;
    end
    if (w0 != sm_ref_pkg::rec_word0(m.recs[i]) ||
        w1[13:0] != sm_ref_pkg::rec_word1(m.recs[i])[13:0])
      tb_error($sformatf("%s: record %0d seen %s, expected %s", what, i,
                         sm_ref_pkg::rec_fields(w0, w1), sm_ref_pkg::rec_str(m.recs[i])));
  end
  reg_check(SM_REG_FIFO_STAT, 32'h100, $sformatf("%s: FIFO empty after the records", what),
            32'h77F);
endtask

task automatic te_w2_last_case(int slot, int port, int n, int w, bit log_en);
  te_model_t m;
  te_cfg_t   c;
  bit [31:0] status;
  bit [31:0] data;
  longint    t0;
  longint    limit;
  longint    last_t;
  longint    check_t;
  longint    bound;
  int        polls;
  bit        done;
  string     what;
  what = $sformatf("W2 last word mem%0d port %0d at %0d in %0d log %0d", slot, port, n, w, log_en);
  m = new();
  c = new();
  c.slots   = 16'h1 << slot;
  c.port    = port;
  c.share_n = n;
  c.share_w = w;
  c.log_en  = log_en;
  te_load(m, c.slots, $urandom);
  te_w2_stuck_word(m, slot, slot_words(slot) - 1);
  m.run(c);
  tb_check(m.te_fail[slot] && m.mismatches == 1,
           $sformatf("%s: model gives %0d mismatches", what, m.mismatches));

  te_owners_default('1);
  te_mon_clear();
  te_take_snapshot(c.slots);
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
  te_program(c.slots, port, n, w, log_en);
  reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_TE_DONE);
  tp_clear(slot);
  tp_en     = 1'b1;
  te_mon_en = 1'b1;
  te_win    = new(n, w);
  te_start(port, 1'b0, "in-field START");
  t0    = longint'(cycle);
  limit = te_run_limit(c.slots, n, w);
  polls = 0;
  done  = 1'b0;
  while (!done && longint'(cycle) - t0 < limit) begin
    reg_read(SM_REG_TE_STATUS, status);
    polls++;
    if (status[sm_ref_te_pkg::TE_ST_DONE]) begin
      done = 1'b1;
      if (status[sm_ref_te_pkg::TE_ST_BUSY] || !status[sm_ref_te_pkg::TE_ST_FAIL])
        tb_error($sformatf("%s: first TE_STATUS with DONE is %08h, FAIL expected with it", what,
                           status));
      reg_read(SM_REG_TE_FAIL_ADDR, data);
      tb_check_eq(data, m.fail_addr, $sformatf("%s: TE_FAIL_ADDR right after DONE", what));
      reg_read(SM_REG_FIFO_STAT, data);
      tb_check_eq(data[6:0], log_en ? 1 : 0, $sformatf("%s: FIFO level right after DONE", what));
    end else if (status[sm_ref_te_pkg::TE_ST_FAIL] && te_seen[slot].size() < 4 * slot_words(slot) - 1)
      tb_error($sformatf("%s: TE_STATUS %08h before the last CHECK reached the macro", what,
                         status));
  end
  if (!done) tb_error($sformatf("%s: no DONE after %0d cycles", what, limit));
  wait_clk(8);
  te_mon_en = 1'b0;
  tp_en     = 1'b0;
  te_check_ops(m, c.slots);
  te_check_end(m, status);
  te_check_contents(c.slots, what);
  tp_check(what);
  if (log_en) te_w2_records(m, 1, what);

  // pins: the alarm rises after the last CHECK and no later than TE_DONE
  last_t = te_seen[slot].size() > 0 ? te_seen[slot][te_seen[slot].size()-1].t : 0;
  if (tp_irq_rise.size() != 1 || tp_alarm_rise.size() != 1) begin
    tb_error($sformatf("%s: irq rose %0d times and infield_alarm %0d times", what,
                       tp_irq_rise.size(), tp_alarm_rise.size()));
  end else begin
    $display("%s: %0d polls, last RESTORE at the macro %0d, alarm %0d, TE_DONE %0d cycles after it",
             what, polls, last_t - t0, tp_alarm_rise[0] - last_t, tp_irq_rise[0] - last_t);
    tb_check(tp_irq_alarm[0], $sformatf("%s: infield_alarm low in the cycle TE_DONE rose", what));
    tb_check(tp_alarm_rise[0] <= tp_irq_rise[0],
             $sformatf("%s: infield_alarm rose %0d cycles after TE_DONE", what,
                       tp_alarm_rise[0] - tp_irq_rise[0]));
    tb_check(tp_irq_rise[0] >= last_t,
             $sformatf("%s: TE_DONE %0d cycles before the last RESTORE reached the macro", what,
                       last_t - tp_irq_rise[0]));

    // The last compare finishes five cycles after its CHECK is taken, its
    // record enters the empty FIFO a cycle later, and the session ends once
    // word idle is high after the RESTORE's macro cycle. DONE follows the
    // last of these by at most four cycles, and irq follows INT_STATUS.
    check_t = te_seen[slot][te_seen[slot].size()-2].t;
    bound   = (check_t + 6 > last_t + 1) ? check_t + 6 + 5 : last_t + 1 + 5;
    tb_check(tp_irq_rise[0] - check_t >= 5 && tp_irq_rise[0] <= bound,
             $sformatf("%s: TE_DONE %0d cycles after the last CHECK at the macro, from 5 to %0d expected",
                       what, tp_irq_rise[0] - check_t, bound - check_t));
  end
  mem[slot].clear_faults();
  reg_write(SM_REG_INT_EN, 32'h0);
  reg_write(SM_REG_INT_STATUS, 32'hFF);
endtask

// The last word fails with the fail FIFO full of March records, so its
// record must wait. The run must stay busy without DONE until software has
// read one record and the in-field record has entered the FIFO, which is
// then full again when DONE is first seen.
task automatic te_w2_full_case(int slot, int port);
  te_model_t m;
  te_cfg_t   c;
  bit [31:0] status;
  bit [31:0] data;
  bit [31:0] w0;
  bit [31:0] w1;
  longint    t0;
  longint    pop_t;
  int        polls;
  bit        done;
  string     what;
  what = $sformatf("W2 last word, FIFO full, mem%0d port %0d", slot, port);
  m = new();
  c = new();
  c.slots   = 16'h1 << slot;
  c.port    = port;
  c.share_n = 16;
  c.share_w = 16;
  c.log_en  = 1'b1;
  te_fill_fifo();
  te_load(m, c.slots, $urandom);
  te_w2_stuck_word(m, slot, slot_words(slot) - 1);
  m.run(c);

  te_owners_default('1);
  te_mon_clear();
  te_take_snapshot(c.slots);
  te_program(c.slots, port, 16, 16, 1'b1);
  reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_TE_DONE);
  reg_write(SM_REG_INT_STATUS, 32'hFF);
  tp_clear(slot);
  tp_en     = 1'b1;
  te_mon_en = 1'b1;
  te_win    = new(16, 16);
  te_start(port, 1'b0, "in-field START");
  t0 = longint'(cycle);
  while (te_seen[slot].size() < 4 * slot_words(slot) && longint'(cycle) - t0 < 100000) wait_clk(1);
  wait_clk(40);

  // the record waits: busy, FAIL set, no DONE
  polls = 0;
  repeat (100) begin
    reg_read(SM_REG_TE_STATUS, status);
    polls++;
    if (!status[sm_ref_te_pkg::TE_ST_BUSY] || status[sm_ref_te_pkg::TE_ST_DONE] ||
        !status[sm_ref_te_pkg::TE_ST_FAIL]) begin
      tb_error($sformatf("%s: TE_STATUS %08h while the last record waits for the FIFO", what,
                         status));
      break;
    end
  end
  tb_check(tp_irq_rise.size() == 0, $sformatf("%s: TE_DONE raised while the record waits", what));

  // one record read, then DONE with the FIFO full again
  reg_read(SM_REG_FIFO_DATA0, w0);
  reg_read(SM_REG_FIFO_DATA1, w1);
  pop_t = longint'(cycle);
  done  = 1'b0;
  while (!done && longint'(cycle) - pop_t < 200) begin
    reg_read(SM_REG_TE_STATUS, status);
    if (status[sm_ref_te_pkg::TE_ST_DONE]) begin
      done = 1'b1;
      reg_read(SM_REG_FIFO_STAT, data);
      tb_check(data[9] && data[6:0] == 7'd64,
               $sformatf("%s: FIFO_STAT %08h when DONE is first seen, the record must be in", what,
                         data));
    end
  end
  tb_check(done, $sformatf("%s: no DONE within 200 cycles of the read", what));
  wait_clk(8);
  te_mon_en = 1'b0;
  tp_en     = 1'b0;
  te_check_ops(m, c.slots);
  te_check_end(m, status);
  te_check_contents(c.slots, what);
  tp_check(what);
  if (tp_irq_rise.size() != 1 || tp_irq_rise[0] < pop_t - 2)
    tb_error($sformatf("%s: TE_DONE rose %0d times, or before the read that made room", what,
                       tp_irq_rise.size()));

  // 63 March records, then the in-field one
  for (int i = 0; i < 63; i++) begin
    reg_read(SM_REG_FIFO_DATA0, w0);
    reg_read(SM_REG_FIFO_DATA1, w1);
    if (w0[29:26] == sm_ref_te_pkg::TE_REC_ELEM)
      tb_error($sformatf("%s: in-field record %s ahead of March record %0d", what,
                         sm_ref_pkg::rec_fields(w0, w1), i));
  end
  te_w2_records(m, 1, what);
  $display("%s: busy through %0d polls with the record waiting, TE_DONE %0d cycles after the read",
           what, polls, tp_irq_rise.size() ? tp_irq_rise[0] - pop_t : -1);
  mem[slot].clear_faults();
  reg_write(SM_REG_INT_EN, 32'h0);
  reg_write(SM_REG_INT_STATUS, 32'hFF);
endtask

// ABORT a swept number of cycles after the CHECK of a failing word reached
// the macro. The word must still be restored, its fail and record must be
// in place when DONE and ABORTED are seen, and no other word may start.
task automatic te_w2_abort_case(int slot, int port, int n, int w, bit log_en, int delay,
                                inout int before_restore);
  te_model_t m;
  te_cfg_t   c;
  bit [31:0] status;
  bit [31:0] data;
  bit [31:0] expected;
  longint    t0;
  longint    abort_t;
  longint    restore_t;
  int        word;
  int        count;
  int        words;
  bit        done;
  string     what;
  word = 3;
  what = $sformatf("W2 ABORT mem%0d port %0d at %0d in %0d log %0d delay %0d", slot, port, n, w,
                   log_en, delay);
  m = new();
  c = new();
  c.slots   = 16'h1 << slot;
  c.port    = port;
  c.share_n = n;
  c.share_w = w;
  c.log_en  = log_en;
  te_load(m, c.slots, $urandom);
  te_w2_stuck_word(m, slot, word);
  m.run(c);

  te_owners_default('1);
  te_mon_clear();
  te_take_snapshot(c.slots);
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
  te_program(c.slots, port, n, w, log_en);
  reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_TE_DONE);
  tp_clear(slot);
  tp_en     = 1'b1;
  te_mon_en = 1'b1;
  te_win    = new(n, w);
  te_start(port, 1'b0, "in-field START");
  t0    = longint'(cycle);
  count = 0;
  while (te_seen[slot].size() < 4 * word + 3 && count < 20000) begin
    wait_clk(1);
    count++;
  end
  wait_clk(delay);
  reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b1, port));
  abort_t = longint'(cycle);
  done    = 1'b0;
  while (!done && longint'(cycle) - t0 < 40000) begin
    reg_read(SM_REG_TE_STATUS, status);
    if (status[sm_ref_te_pkg::TE_ST_DONE]) begin
      done = 1'b1;
      if (!status[sm_ref_te_pkg::TE_ST_FAIL] || !status[sm_ref_te_pkg::TE_ST_ABORTED] ||
          status[sm_ref_te_pkg::TE_ST_BUSY])
        tb_error($sformatf("%s: first TE_STATUS with DONE is %08h, FAIL and ABORTED expected",
                           what, status));
      reg_read(SM_REG_TE_FAIL_ADDR, data);
      tb_check_eq(data, m.fail_addr, $sformatf("%s: TE_FAIL_ADDR right after DONE", what));
      reg_read(SM_REG_FIFO_STAT, data);
      tb_check_eq(data[6:0], log_en ? 1 : 0, $sformatf("%s: FIFO level right after DONE", what));
    end
  end
  if (!done) tb_error($sformatf("%s: no DONE after ABORT", what));
  wait_clk(8);
  te_mon_en = 1'b0;
  tp_en     = 1'b0;

  te_check_prefix(m, slot, what);
  words = te_seen[slot].size() / 4;
  if (words <= word) begin
    tb_error($sformatf("%s: only %0d words at the macro", what, words));
  end else begin
    restore_t = te_seen[slot][4*word+3].t;
    if (abort_t < restore_t) before_restore++;
    tb_note($sformatf("%s: ABORT written %0d cycles from the RESTORE of word %0d at the macro, %0d words run",
                      what, abort_t - restore_t, word, words));
  end
  expected = m.status_word(1'b1) & ~32'h0F00;
  expected[11:8] = 4'(slot);
  tb_check_eq(status & 32'h0F1F, expected, $sformatf("%s: TE_STATUS", what));
  reg_read(SM_REG_TE_FAIL, data);
  tb_check_eq(data, m.te_fail, $sformatf("%s: TE_FAIL", what));
  tb_check(quiesce_req === '0, $sformatf("%s: quiesce requests left high", what));
  reg_read(SM_REG_STATUS, data);
  tb_check(!data[SM_ST_TOKENS], $sformatf("%s: STATUS %08h, tokens still held", what, data));
  te_check_contents(c.slots, what);
  tp_check(what);
  if (log_en) te_w2_records(m, 1, what);
  if (tp_irq_rise.size() != 1) tb_error($sformatf("%s: irq rose %0d times", what, tp_irq_rise.size()));
  else tb_check(tp_irq_alarm[0], $sformatf("%s: infield_alarm low in the cycle TE_DONE rose", what));
  mem[slot].clear_faults();
  reg_write(SM_REG_INT_EN, 32'h0);
  reg_write(SM_REG_INT_STATUS, 32'hFF);
endtask

// START written back to back from the cycle the last run's DONE could come.
// Both runs fail at their last word. The new run must start with TE_FAIL
// and the alarm clear, keep them clear until its own last CHECK, and the
// FIFO must end with one record from each run.
task automatic te_w2_restart(int slot, int port, int n, int w, bit log_en);
  te_model_t m;
  te_cfg_t   c;
  bit [31:0] status;
  bit [31:0] data;
  bit        err;
  longint    t0;
  longint    accept_t;
  longint    limit;
  longint    last_check_t;
  int        split;
  int        tries;
  int        falls;
  int        size;
  bit        done;
  string     what;
  what = $sformatf("W2 restart mem%0d port %0d at %0d in %0d log %0d", slot, port, n, w, log_en);
  m = new();
  c = new();
  c.slots   = 16'h1 << slot;
  c.port    = port;
  c.share_n = n;
  c.share_w = w;
  c.log_en  = log_en;
  te_load(m, c.slots, $urandom);
  te_w2_stuck_word(m, slot, slot_words(slot) - 1);
  m.run(c);

  te_owners_default('1);
  te_mon_clear();
  te_take_snapshot(c.slots);
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
  te_program(c.slots, port, n, w, log_en);
  reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_TE_DONE);
  tp_clear(slot);
  tp_en     = 1'b1;
  te_mon_en = 1'b1;
  te_win    = new(n, w);
  te_start(port, 1'b0, "in-field START");
  t0    = longint'(cycle);
  limit = te_run_limit(c.slots, n, w);
  tries = 0;
  do begin
    apb.write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b1, 1'b0, port), 4'hF, PROT_PRIV,
              err);
    tries++;
  end while (err && longint'(cycle) - t0 < limit);
  accept_t = longint'(cycle);
  split    = te_seen[slot].size();
  if (err) tb_error($sformatf("%s: second START refused until the limit", what));
  tb_check(split == 4 * slot_words(slot),
           $sformatf("%s: %0d operations of the first run when the second START was taken", what,
                     split));
  if (tp_irq_rise.size() != 1) begin
    tb_error($sformatf("%s: TE_DONE rose %0d times before the second START", what,
                       tp_irq_rise.size()));
  end else begin
    $display("%s: second START taken %0d cycles after TE_DONE rose, after %0d refused writes",
             what, accept_t - tp_irq_rise[0], tries - 1);
    tb_check(tp_irq_alarm[0], $sformatf("%s: alarm low when the first run's TE_DONE rose", what));
    tb_check(accept_t - tp_irq_rise[0] <= 6,
             $sformatf("%s: second START taken %0d cycles after TE_DONE", what,
                       accept_t - tp_irq_rise[0]));
  end

  // the new run, polled until DONE
  reg_write(SM_REG_INT_STATUS, 32'hFF);
  done = 1'b0;
  while (!done && longint'(cycle) - accept_t < limit) begin
    reg_read(SM_REG_TE_STATUS, status);
    if (status[sm_ref_te_pkg::TE_ST_FAIL] && te_seen[slot].size() < split + 4 * slot_words(slot) - 1)
      tb_error($sformatf("%s: TE_STATUS %08h before the second run's last CHECK", what, status));
    if (status[sm_ref_te_pkg::TE_ST_DONE]) done = 1'b1;
  end
  if (!done) tb_error($sformatf("%s: second run not done", what));
  wait_clk(8);
  te_mon_en = 1'b0;
  tp_en     = 1'b0;

  size = te_seen[slot].size();
  tb_check(size == 2 * split, $sformatf("%s: %0d operations in two runs of %0d", what, size, split));
  for (int i = 0; i < size && i < 2 * m.ops.size(); i++) begin
    te_op_t     e;
    te_pin_op_t o;
    e = m.ops[i % m.ops.size()];
    o = te_seen[slot][i];
    if (o.we != e.we || o.addr != e.addr || o.port != e.port ||
        (o.we && ((o.data ^ e.data) & e.mask) != '0)) begin
      tb_error($sformatf("%s: operation %0d seen %s a%0d, model %s", what, i,
                         o.we ? "write" : "read", o.addr, m.op_str(i % m.ops.size())));
      break;
    end
  end
  last_check_t = size >= 2 ? te_seen[slot][size-2].t : 0;
  foreach (tp_alarm_rise[i])
    if (tp_alarm_rise[i] > accept_t && tp_alarm_rise[i] < last_check_t)
      tb_error($sformatf("%s: infield_alarm rose %0d cycles into the second run, before its last CHECK",
                         what, tp_alarm_rise[i] - accept_t));
  falls = 0;
  foreach (tp_alarm_fall[i])
    if (tp_alarm_fall[i] >= accept_t - 1) begin
      falls++;
      tb_check(tp_alarm_fall[i] <= accept_t + 4,
               $sformatf("%s: infield_alarm fell %0d cycles after the second START", what,
                         tp_alarm_fall[i] - accept_t));
    end
  tb_check(falls == 1, $sformatf("%s: infield_alarm fell %0d times after the second START", what,
                                 falls));
  te_check_end(m, status);
  te_check_contents(c.slots, what);
  tp_check(what);
  if (log_en) begin
    sm_ref_pkg::fail_rec_t r;
    r = m.recs[0];
    m.recs.push_back(r);
    te_w2_records(m, 2, what);
  end
  mem[slot].clear_faults();
  reg_write(SM_REG_INT_EN, 32'h0);
  reg_write(SM_REG_INT_STATUS, 32'hFF);
endtask

task automatic te_w2_last_word();
  int early;
  // last word fails, with and without logging
  for (int log_en = 0; log_en < 2; log_en++) begin
    te_w2_last_case(12, SM_TE_PORT_A, 16, 16, 1'(log_en));
    te_w2_last_case(12, SM_TE_PORT_A, 8, 64, 1'(log_en));
    te_w2_last_case(5, SM_TE_PORT_A, 16, 16, 1'(log_en));
    te_w2_last_case(11, SM_TE_PORT_B, 16, 16, 1'(log_en));
    te_w2_last_case(11, SM_TE_PORT_ALT, 16, 16, 1'(log_en));
  end

  // last word's record held back by a full FIFO
  te_w2_full_case(12, SM_TE_PORT_A);
  te_w2_full_case(5, SM_TE_PORT_A);
  te_w2_full_case(11, SM_TE_PORT_ALT);

  // ABORT from the CHECK to past the RESTORE of a failing word
  early = 0;
  for (int delay = 0; delay < 14; delay++) begin
    te_w2_abort_case(12, SM_TE_PORT_A, 1, 12, 1'b1, delay, early);
    te_w2_abort_case(5, SM_TE_PORT_A, 1, 12, 1'b1, delay, early);
    te_w2_abort_case(11, SM_TE_PORT_ALT, 1, 12, 1'(delay % 2), delay, early);
  end
  for (int delay = 0; delay < 4; delay++) te_w2_abort_case(5, SM_TE_PORT_A, 16, 16, 1'b1, delay, early);
  $display("W2 ABORT: %0d of 46 ABORT writes ended before the failing word's RESTORE reached the macro",
           early);
  tb_check(early >= 12, $sformatf("W2 ABORT: only %0d ABORT writes between CHECK and RESTORE", early));

  // START at once after DONE
  te_w2_restart(12, SM_TE_PORT_A, 16, 16, 1'b1);
  te_w2_restart(5, SM_TE_PORT_A, 16, 16, 1'b1);
  te_w2_restart(11, SM_TE_PORT_B, 16, 16, 1'b0);
  te_w2_restart(11, SM_TE_PORT_ALT, 8, 64, 1'b1);
  te_owners_default('1);
endtask

// ============================================================================
// W3: hold and ABORT from the RESTORE of word k to the end of word k+1
// ============================================================================
// A quiet run without a hold gives the cycles of word k's ARM and RESTORE
// and word k+1's RESTORE from the grant. The hold limit is then swept across
// that stretch and past both ends, and ABORT is written a swept number of
// cycles after word k's ARM. Every run checks tokens and transparent mode
// against every engine operation and word (tp_check).
localparam int TE_W3_WORD  = 2;
localparam int TE_W3_STOP  = 10;     // words before a held run is aborted

// End of a run ended on ABORT: no fail, ABORTED, every word whole
task automatic te_w3_end(te_model_t m, int slot, bit [31:0] status, string what);
  bit [31:0] data;
  bit [31:0] expected;
  expected                                 = '0;
  expected[sm_ref_te_pkg::TE_ST_DONE]      = 1'b1;
  expected[sm_ref_te_pkg::TE_ST_ABORTED]   = 1'b1;
  expected[sm_ref_te_pkg::TE_ST_SLOT_LSB+:4] = 4'(slot);
  tb_check_eq(status & 32'h0F1F, expected, $sformatf("%s: TE_STATUS", what));
  tb_check(quiesce_req === '0, $sformatf("%s: quiesce requests left high", what));
  reg_read(SM_REG_STATUS, data);
  tb_check(!data[SM_ST_TOKENS] && !data[SM_ST_BUSY],
           $sformatf("%s: STATUS %08h after the run", what, data));
  te_check_prefix(m, slot, what);
  te_check_contents(16'h1 << slot, what);
  tp_check(what);
endtask

task automatic te_w3_wait_done(string what, output bit [31:0] status);
  bit ok;
  te_wait_done(60000, ok, status);
  if (!ok) tb_error($sformatf("%s: run not done", what));
endtask

task automatic te_w3_case(int slot, int port, int n, int w, inout int releases_in, inout int aborts_in);
  te_model_t m;
  bit [31:0] status;
  longint    grant;
  longint    restore_k;
  longint    restore_next;
  longint    check_k;
  longint    arm_k;
  bit        hit[longint];
  int        k;
  string     base;
  k    = TE_W3_WORD;
  base = $sformatf("W3 mem%0d port %0d at %0d in %0d", slot, port, n, w);

  // calibration run
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
  te_quiet_run(slot, port, n, w, 1'b0, m, status);
  if (tp_grant.size() == 0 || te_seen[slot].size() < 4 * (k + 2)) begin
    tb_error($sformatf("%s: calibration run gave %0d grants and %0d operations", base,
                       tp_grant.size(), te_seen[slot].size()));
    return;
  end
  grant        = tp_grant[0];
  arm_k        = te_seen[slot][4*k].t - grant;
  check_k      = te_seen[slot][4*k+2].t - grant;
  restore_k    = te_seen[slot][4*k+3].t - grant;
  restore_next = te_seen[slot][4*k+7].t - grant;
  $display("%s: from the grant, CHECK %0d at %0d, RESTORE %0d at %0d, RESTORE %0d at %0d",
           base, k, check_k, k, restore_k, k + 1, restore_next);

  // hold limit across the stretch
  for (longint h = restore_k - 8; h <= restore_next + 4; h++) begin
    te_cfg_t c;
    string   what;
    int      count;
    if (h < 1) continue;
    what = $sformatf("%s hold limit %0d", base, h);
    m = new();
    c = new();
    c.slots   = 16'h1 << slot;
    c.port    = port;
    c.share_n = n;
    c.share_w = w;
    te_load(m, c.slots, $urandom);
    m.run(c);
    te_owners_default('1);
    te_mon_clear();
    te_take_snapshot(c.slots);
    te_program(c.slots, port, n, w, 1'b0);
    reg_write(SM_REG_HOLD_LIMIT, 32'(h));
    tp_clear(slot);
    tp_en     = 1'b1;
    te_mon_en = 1'b1;
    te_win    = new(n, w);
    te_start(port, 1'b0, "in-field START");
    count = 0;
    while (te_words_seen[slot] < TE_W3_STOP && count < 60000) begin
      wait_clk(1);
      count++;
    end
    reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b1, port));
    te_w3_wait_done(what, status);
    wait_clk(8);
    te_mon_en = 1'b0;
    tp_en     = 1'b0;
    te_w3_end(m, slot, status, what);

    // the first hold release against the words around it
    if (tp_rel.size() < 2) tb_error($sformatf("%s: no hold release before the ABORT", what));
    else begin
      longint rel;
      rel = tp_rel[0];
      if (tp_grant.size() == 0 || rel - tp_grant[0] < h - 1 || rel - tp_grant[0] > h + 4 * w + 16)
        tb_error($sformatf("%s: first release %0d cycles after the grant, limit %0d, window %0d",
                           what, tp_grant.size() ? rel - tp_grant[0] : -1, h, w));
      for (int i = 3; i + 4 < te_seen[slot].size(); i += 4)
        if (te_seen[slot][i].t <= rel && te_seen[slot][i+1].t > rel) begin
          tb_note($sformatf("%s: first release %0d cycles after the RESTORE of word %0d, next ARM %0d cycles after it",
                            what, rel - te_seen[slot][i].t, te_seen[slot][i].addr,
                            te_seen[slot][i+1].t - rel));
          releases_in++;
        end
    end
  end
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);

  // ABORT across the stretch, counted from ARM k at the macro. Every
  // offset of the write's end from RESTORE k, from that cycle to RESTORE
  // k+1, must be met.
  hit.delete();
  for (int d = 0; d <= restore_next - arm_k + 4; d++) begin
    te_cfg_t c;
    string   what;
    int      count;
    longint  abort_t;
    what = $sformatf("%s ABORT %0d after ARM %0d", base, d, k);
    m = new();
    c = new();
    c.slots   = 16'h1 << slot;
    c.port    = port;
    c.share_n = n;
    c.share_w = w;
    te_load(m, c.slots, $urandom);
    m.run(c);
    te_owners_default('1);
    te_mon_clear();
    te_take_snapshot(c.slots);
    te_program(c.slots, port, n, w, 1'b0);
    tp_clear(slot);
    tp_en     = 1'b1;
    te_mon_en = 1'b1;
    te_win    = new(n, w);
    te_start(port, 1'b0, "in-field START");
    count = 0;
    while (te_seen[slot].size() < 4 * k + 1 && count < 60000) begin
      wait_clk(1);
      count++;
    end
    wait_clk(d);
    reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b1, port));
    abort_t = longint'(cycle);
    te_w3_wait_done(what, status);
    wait_clk(8);
    te_mon_en = 1'b0;
    tp_en     = 1'b0;
    te_w3_end(m, slot, status, what);
    if (te_seen[slot].size() >= 4 * k + 4) begin
      longint r;
      r = te_seen[slot][4*k+3].t;
      tb_note($sformatf("%s: ABORT written %0d cycles from RESTORE %0d at the macro, %0d words run",
                        what, abort_t - r, k, te_seen[slot].size() / 4));
      if (abort_t >= r && te_seen[slot].size() >= 4 * k + 8 && abort_t <= te_seen[slot][4*k+7].t)
        aborts_in++;
      hit[abort_t - r] = 1'b1;
    end
  end
  for (longint d = 0; d <= restore_next - restore_k; d++)
    if (!hit.exists(d))
      tb_error($sformatf("%s: no ABORT write ended %0d cycles after RESTORE %0d at the macro", base,
                         d, k));
endtask

task automatic te_w3_hold_abort();
  int releases_in;
  int aborts_in;
  releases_in = 0;
  aborts_in   = 0;
  te_w3_case(12, SM_TE_PORT_A, 16, 16, releases_in, aborts_in);
  te_w3_case(5, SM_TE_PORT_A, 16, 16, releases_in, aborts_in);
  te_w3_case(11, SM_TE_PORT_ALT, 16, 16, releases_in, aborts_in);
  te_w3_case(9, SM_TE_PORT_B, 8, 64, releases_in, aborts_in);
  $display("W3: %0d hold releases between a RESTORE and the next ARM, %0d ABORT writes between RESTORE k and RESTORE k+1",
           releases_in, aborts_in);
  tb_check(aborts_in >= 8, $sformatf("W3: only %0d ABORT writes inside the stretch", aborts_in));
  te_owners_default('1);
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_infield_pipe_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "te_full_share":    te_full_share();
    "te_slot0_time":    te_slot0_time();
    "te_w1_fifo_full":  te_w1_fifo_full();
    "te_w2_last_word":  te_w2_last_word();
    "te_w3_hold_abort": te_w3_hold_abort();
    default:            found = 1'b0;
  endcase
endtask
