// ============================================================================
// tests_review.svh : complement-pair coupling tests
// ============================================================================

typedef struct {
  fault_t f;
  int     low;
  int     high;
  bit     forward;
  bit     expected;
} cpl_pair_fault_t;

localparam bit [4:0] CPL_PAIR_BGSEL = 5'b01111;

// March C- with every element in address-complement order
function automatic void cpl_pair_program(ref bit [31:0] prog[$]);
  prog.delete();
  prog.push_back(uc("up cpl w0"));
  prog.push_back(uc("up cpl r0 w1"));
  prog.push_back(uc("up cpl r1 w0"));
  prog.push_back(uc("down cpl r0 w1"));
  prog.push_back(uc("down cpl r1 w0"));
  prog.push_back(uc("up cpl r0"));
endfunction

// ============================================================================
// Detection rule from the background table
// ============================================================================
// Physical background of one bit, polarity 0
function automatic bit cpl_pair_bg(int slot, int addr, int kind, int bit_idx);
  int fold;
  int p;
  int r;
  int c;
  bit v;
  fold = 1 << slot_fold_log2(slot);
  p    = addr ^ slot_xor(slot);
  r    = p / fold;
  c    = p % fold;
  case (kind)
    SM_BG_SOLID:   v = 1'b0;
    SM_BG_CHECKER: v = 1'((r + bit_idx * fold + c) % 2);
    SM_BG_ROWSTR:  v = 1'(r % 2);
    default:       v = 1'((bit_idx * fold + c) % 2);
  endcase
  if (slot_mirror(slot) != 0 && (r % 2) == 1) v = ~v;
  return v;
endfunction

// Every step issues all operations at word i before those at its pair, in
// both directions. In each r,w element the first word of the pair is
// written while the second still holds the value its own read expects, and
// that read follows in the same step. A first-word aggressor is therefore
// caught when its forced value equals the trigger edge XOR rel, where rel
// says the two words hold opposite physical values under one polarity. A
// second-word aggressor hits a victim whose next read comes in the next
// element, and is caught when the forced value equals edge XOR NOT rel.
function automatic bit cpl_pair_detectable(int slot, int low, int high, int bit_idx,
                                           bit trigger, bit forced, bit forward,
                                           bit [4:0] bgsel, int lo, int hi);
  if (low < lo || low > hi || high < lo || high > hi) return 1'b0;
  for (int kind = 0; kind < SM_BG_WALK; kind++) begin
    bit rel;
    if (!bgsel[kind]) continue;
    rel = cpl_pair_bg(slot, low, kind, bit_idx) ^ cpl_pair_bg(slot, high, kind, bit_idx);
    if (forward && forced == (trigger ^ rel)) return 1'b1;
    if (!forward && forced == (trigger ^ ~rel)) return 1'b1;
  end
  return 1'b0;
endfunction

// Pairs whose words hold equal values in one selected background and
// opposite values in another, so every polarity is caught
function automatic bit cpl_pair_mixed(int slot, int low, int high, bit [4:0] bgsel);
  bit seen[2];
  seen = '{1'b0, 1'b0};
  for (int kind = 0; kind < SM_BG_WALK; kind++)
    if (bgsel[kind]) seen[cpl_pair_bg(slot, low, kind, 0) ^ cpl_pair_bg(slot, high, kind, 0)] = 1'b1;
  return seen[0] && seen[1];
endfunction

// ============================================================================
// Fault placement
// ============================================================================
// place 0 starts at the window's low end, 1 at the middle pair, 2 at random.
// straddle asks for a pair whose second word lies above the window.
function automatic bit cpl_pair_pick(int slot, int place, bit straddle, int lo, int hi,
                                     output int low);
  int pairs;
  int start;
  pairs = slot_words(slot) / 2;
  case (place)
    0:       start = (lo < pairs) ? lo : 0;
    1:       start = pairs - 1;
    default: start = $urandom_range(pairs - 1, 0);
  endcase
  for (int d = 0; d < pairs; d++) begin
    int i;
    int j;
    i = (place == 1) ? (start - d + pairs) % pairs : (start + d) % pairs;
    j = slot_words(slot) - 1 - i;
    if (straddle) begin
      if (i >= lo && i <= hi && j > hi) begin
        low = i;
        return 1'b1;
      end
    end else if (i >= lo && j <= hi && cpl_pair_mixed(slot, i, j, CPL_PAIR_BGSEL)) begin
      low = i;
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// ============================================================================
// One run: one coupling fault per slot, all of one polarity and direction
// ============================================================================
task automatic cpl_pair_run(string label, bit [15:0] slots, int lo, int hi, int polarity,
                            bit forward, int place, int straddle_slot, ref int total,
                            ref int expected, ref int detected);
  march_cfg_t      c;
  march_model_t    m;
  march_result_t   r;
  bit [31:0]       prog[$];
  cpl_pair_fault_t pf[S];
  bit              has[S];
  bit              trigger;
  bit              forced;

  trigger = polarity[1];
  forced  = polarity[0];
  c       = new();
  m       = new();
  cpl_pair_program(prog);
  c.set_program(prog);
  c.parallel = 1'b1;
  c.log_en   = 1'b1;
  c.bgsel    = CPL_PAIR_BGSEL;
  c.addr_lo  = lo;
  c.addr_hi  = hi;
  foreach (c.enable[s]) c.enable[s] = slots[s];
  march_load(m, 1'b1);

  for (int s = 0; s < S; s++) begin
    int low;
    has[s] = 1'b0;
    if (!slots[s]) continue;
    if (!cpl_pair_pick(s, place, s == straddle_slot, lo, hi, low)) begin
      tb_error($sformatf("%s: no pair for slot %0d in window [%0d, %0d]", label, s, lo, hi));
      continue;
    end
    pf[s].low     = low;
    pf[s].high    = slot_words(s) - 1 - low;
    pf[s].forward = forward;
    pf[s].f.kind      = FK_CFID;
    pf[s].f.slot      = s;
    // the spare column is compared only in a raw test
    pf[s].f.bit_idx   = $urandom_range(slot_width(s) - 1, 0);
    pf[s].f.aggr_bit  = pf[s].f.bit_idx;
    pf[s].f.addr      = forward ? pf[s].high : pf[s].low;
    pf[s].f.aggr_addr = forward ? pf[s].low : pf[s].high;
    pf[s].f.value     = trigger;
    pf[s].f.value2    = forced;
    pf[s].f.delay     = 0;
    pf[s].expected = cpl_pair_detectable(s, pf[s].low, pf[s].high, pf[s].f.bit_idx, trigger,
                                         forced, forward, c.bgsel, lo, hi);
    if (s != straddle_slot && !pf[s].expected)
      tb_error($sformatf("%s: placed fault %s is not detectable by the background rule", label,
                         fault_name(pf[s].f)));
    has[s] = 1'b1;
    march_fault(m, pf[s].f);
  end

  tb_note($sformatf("%s: %s aggressor, trigger %s, victim forced to %0d", label,
                    forward ? "first-word" : "pair-word", trigger ? "rise" : "fall", forced));
  march_execute(c, m, march_default_opts(), r);

  for (int s = 0; s < S; s++) begin
    string what;
    if (!has[s]) continue;
    what = $sformatf("%s slot%0d (N_m %0d) pair %0d/%0d %s", label, s, slot_words(s), pf[s].low,
                     pf[s].high, fault_name(pf[s].f));
    total++;
    if (pf[s].expected) expected++;
    if (r.slot_fail[s]) detected++;
    if (m.slot_fail[s] != pf[s].expected)
      tb_error($sformatf("%s: model detection %0d, background rule %0d", what, m.slot_fail[s],
                         pf[s].expected));
    if (r.slot_fail[s] != pf[s].expected)
      tb_error($sformatf("%s: SLOT_FAIL %0d, expected %0d", what, r.slot_fail[s],
                         pf[s].expected));

    // every record of the slot names the victim word and bit, with the
    // pair flag set exactly when the victim is the second word
    foreach (m.recs[n]) begin
      if (m.recs[n].mem != s) continue;
      if (m.recs[n].addr != pf[s].f.addr || m.recs[n].bit_idx != pf[s].f.bit_idx ||
          m.recs[n].multi || m.recs[n].pair != forward)
        tb_error($sformatf("%s: model record %s does not name the victim", what,
                           sm_ref_pkg::rec_str(m.recs[n])));
    end
  end
endtask

// ============================================================================
// Test
// ============================================================================
// Session of 1,000 words (slot 1) holding slots of 777 (odd), 512, 256, 128,
// 100 and 64 words, then a 777-word session where the pair half of the last
// step is not issued, then a window that cuts pairs of slot 1 in two.
// +PARTS and +PART spread the runs over several list lines. The index
// polarity + 1 - forward puts both directions and every trigger and forced
// value in each of two parts.
task automatic march_cpl_pair_coupling();
  bit [15:0] group_even;
  bit [15:0] group_odd;
  int        total;
  int        expected;
  int        detected;
  int        run;
  int        parts;
  int        part;

  group_even = 16'h56A2;   // slots 1, 5, 7, 9, 10, 12, 14
  group_odd  = 16'h56A0;   // slots 5, 7, 9, 10, 12, 14
  total      = 0;
  expected   = 0;
  detected   = 0;
  run        = 0;
  if (!march_parts(parts, part)) return;

  for (int polarity = 0; polarity < 4; polarity++)
    for (int forward = 1; forward >= 0; forward--) begin
      if (march_in_part(polarity + 1 - forward, parts, part)) begin
        cpl_pair_run($sformatf("N=1000 run %0d", run), group_even, 0, 16'h3FFF, polarity,
                     1'(forward), run % 3, -1, total, expected, detected);
        cpl_pair_run($sformatf("N=777 run %0d", run), group_odd, 0, 16'h3FFF, polarity,
                     1'(forward), (run + 1) % 3, -1, total, expected, detected);
      end
      run++;
    end

  for (int forward = 1; forward >= 0; forward--) begin
    if (!march_in_part(1 - forward, parts, part)) continue;
    cpl_pair_run($sformatf("window run %0d", 1 - forward), group_even, 3, 990,
                 $urandom_range(3, 0), 1'(forward), 2, 1, total, expected, detected);
  end

  $display("complement-pair coupling, part %0d of %0d: %0d faults, %0d detectable by the background rule, %0d detected",
           part, parts, total, expected, detected);
  // the floor of 100 faults holds for the parts together
  if (total * parts < 100) tb_error($sformatf("only %0d faults injected", total));
  if (detected != expected)
    tb_error($sformatf("%0d detectable faults, %0d detected", expected, detected));
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_review_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "march_cpl_pair_coupling": march_cpl_pair_coupling();
    default:                   found = 1'b0;
  endcase
endtask
