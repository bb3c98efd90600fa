// ============================================================================
// tests_ecc_infield.svh : ECC slots, in-field runs on ECC slots
// ============================================================================

// ============================================================================
// Functional writes of ECC slots at the macro pins
// ============================================================================
// Sampled at the falling edge, where the requests and the macro pins of the
// cycle are stable and the in-field monitor has taken in every engine
// operation before this cycle. A whole-word write reaches the macro in its
// own cycle as the codeword of its data with the whole word enabled, unless
// the record of the word in flight takes it. A write with some or none of
// its data lanes writes no bit.
bit tei_mon_en;
int tei_partial[S];        // partial writes taken
int tei_whole[S];
int tei_merged[S];         // whole writes the record took
int tei_errors;
int tei_partial_total;

task automatic tei_mon_clear();
  foreach (tei_partial[s]) begin
    tei_partial[s] = 0;
    tei_whole[s]   = 0;
    tei_merged[s]  = 0;
  end
  tei_errors = 0;
endtask

function automatic void tei_error(string msg);
  tei_errors++;
  if (tei_errors <= 8) tb_error(msg);
endfunction

function automatic void tei_write(int s, bit port, int addr, logic [SM_DATA_W-1:0] data,
                                  logic [SM_BE_W-1:0] be, logic en, logic we, int pin_addr,
                                  logic [SM_PHYS_W-1:0] pin_data, logic [SM_PHYS_W-1:0] pin_mask);
  bit                 written;
  bit [SM_PHYS_W-1:0] full;
  string              what;
  written = en === 1'b1 && we === 1'b1 && (pin_mask & slot_phys_mask(s)) != '0;
  full    = mission_steer(s, slot_data_mask(s));
  what    = $sformatf("mem%0d port %s write of word %0d with enables %h", s, port ? "B" : "A",
                      addr, be);
  if (ecc_write_kind(s, be) != ECC_WRITE_WHOLE) begin
    if (ecc_write_kind(s, be) == ECC_WRITE_PARTIAL) tei_partial[s]++;
    if (written) tei_error({what, ": written to the macro"});
    return;
  end
  tei_whole[s]++;
  if (!written) begin
    tei_merged[s]++;
    if (te_step[s] == 0 || addr != te_word_addr[s])
      tei_error({what, ": not written, and not to the word in flight"});
  end else if (pin_addr != addr || (pin_mask & slot_phys_mask(s)) !== full ||
               (pin_data & full) !== (mission_steer(s, mission_codeword(s, data)) & full))
    tei_error($sformatf("%s: macro write of word %0d, data %h mask %h, codeword %h", what,
                        pin_addr, pin_data & full, pin_mask & slot_phys_mask(s),
                        mission_steer(s, mission_codeword(s, data)) & full));
endfunction

always @(negedge clk) begin
  if (tei_mon_en && por_n === 1'b1 && rst_n === 1'b1) begin
    for (int s = 0; s < S; s++) begin
      if (!slot_ecc(s)) continue;
      if (func_req[s] === 1'b1 && func_ready[s] === 1'b1 && func_we[s] === 1'b1)
        tei_write(s, 1'b0, int'(func_addr[s*SM_ADDR_W+:SM_ADDR_W]),
                  func_wdata[s*SM_DATA_W+:SM_DATA_W], func_be[s*SM_BE_W+:SM_BE_W], mem_en[s],
                  mem_we[s], int'(mem_addr[s*SM_ADDR_W+:SM_ADDR_W]),
                  mem_wdata[s*SM_PHYS_W+:SM_PHYS_W], mem_wmask[s*SM_PHYS_W+:SM_PHYS_W]);
      if (slot_two_port(s) && func_b_req[s] === 1'b1 && func_b_ready[s] === 1'b1 &&
          func_b_we[s] === 1'b1)
        tei_write(s, 1'b1, int'(func_b_addr[s*SM_ADDR_W+:SM_ADDR_W]),
                  func_b_wdata[s*SM_DATA_W+:SM_DATA_W], func_b_be[s*SM_BE_W+:SM_BE_W],
                  mem_b_en[s], mem_b_we[s], int'(mem_b_addr[s*SM_ADDR_W+:SM_ADDR_W]),
                  mem_b_wdata[s*SM_PHYS_W+:SM_PHYS_W], mem_b_wmask[s*SM_PHYS_W+:SM_PHYS_W]);
    end
  end
end

// ============================================================================
// Shared steps
// ============================================================================
// Slots of the delivered table that the tests name, each checked for its
// ECC flag so that a changed table fails the test instead of passing it
task automatic tei_need_ecc(bit [15:0] slots, string what);
  for (int s = 0; s < S; s++)
    if (slots[s] && !slot_ecc(s))
      tb_error($sformatf("%s: slot %0d is not an ECC slot in this table", what, s));
endtask

function automatic int tei_min(int a, int b);
  return a < b ? a : b;
endfunction

// ECC_CORR, ECC_UNCORR and ECC_PARTIAL, with INT_STATUS.ECC
task automatic tei_check_sticky(bit [15:0] corr, bit [15:0] uncorr, bit [15:0] partial,
                                string what);
  bit [31:0] data;
  reg_read(SM_REG_ECC_CORR, data);
  tb_check_eq(data, corr, {what, ": ECC_CORR"});
  reg_read(SM_REG_ECC_UNCORR, data);
  tb_check_eq(data, uncorr, {what, ": ECC_UNCORR"});
  reg_read(SM_REG_ECC_PARTIAL, data);
  tb_check_eq(data, partial, {what, ": ECC_PARTIAL"});
  reg_read(SM_REG_INT_STATUS, data);
  tb_check_eq(data[SM_INT_ECC], (corr | uncorr | partial) != '0, {what, ": INT_STATUS.ECC"});
endtask

// Owners around the engine: the window of each slot follows its word in
// flight, from a quarter of span behind it, until stop is set. The flag is
// static, because in Verilator a forked branch gets its own copy of the
// automatic variables.
bit tei_follow_stop;

task automatic tei_follow(bit [15:0] slots, int span);
  while (!tei_follow_stop) begin
    wait_clk(32);
    for (int s = 0; s < S; s++) begin
      int lo;
      if (!slots[s] || (te_step[s] == 0 && te_words_seen[s] == 0)) continue;
      lo = te_word_addr[s] - span / 4;
      if (lo < 0) lo = 0;
      owner[s].addr_lo = lo;
      owner[s].addr_hi = tei_min(slot_words(s) - 1, lo + span);
    end
  end
endtask

// Every owner read of the slots decoded against the reference and none wrong
task automatic tei_check_reads(bit [15:0] slots, int min_reads, string what);
  for (int s = 0; s < S; s++) begin
    if (!slots[s]) continue;
    tb_check(owner[s].mismatches == 0,
             $sformatf("%s: owner%0d %0d reads wrong of %0d", what, s, owner[s].mismatches,
                       owner[s].reads_checked));
    tb_check(owner[s].predicted_reads >= min_reads,
             $sformatf("%s: owner%0d only %0d reads decoded against the reference", what, s,
                       owner[s].predicted_reads));
  end
endtask

// Words of slot s whose contents are not a codeword
function automatic int tei_bad_codewords(int s);
  int count;
  count = 0;
  for (int a = 0; a < slot_words(s); a++) begin
    ecc_result_t r;
    r = ecc_decode(slot_width(s), ecc_word_t'(mission_unsteer(s, mem[s].peek(a))));
    if (r.corrected || r.uncorrectable) count++;
  end
  return count;
endfunction

// ============================================================================
// In-field runs beside mission traffic
// ============================================================================
// A quiet run over raw random words first: every engine operation against
// the model, so every check bit is complemented and restored, and no sticky
// ECC bit may follow, although most words do not decode cleanly. Then runs
// on port A, port B and alternating at read latency 1 and 2 under traffic on
// both ports of every ECC slot, with the owners' windows near the word in
// flight.
typedef struct {
  bit [15:0] slots;
  int        port;
  int        n;
  int        w;
} tei_run_t;

task automatic ecc_te_traffic();
  bit [15:0] ecc;
  tei_run_t  runs[3];
  te_model_t m;
  te_cfg_t   c;
  bit [31:0] status;
  int        bad;

  ecc     = ecc_slot_mask();
  runs[0] = '{slots: 16'h0081, port: SM_TE_PORT_A, n: 16, w: 16};
  runs[1] = '{slots: 16'h0044, port: SM_TE_PORT_B, n: 8, w: 64};
  runs[2] = '{slots: 16'h00C4, port: SM_TE_PORT_ALT, n: 16, w: 16};
  tei_need_ecc(16'h00C5, "ECC in-field traffic");

  // quiet run on raw words
  m = new();
  c = new();
  c.slots   = 16'h00C4;
  c.port    = SM_TE_PORT_ALT;
  c.share_n = 16;
  c.share_w = 16;
  c.log_en  = 1'b1;
  te_load(m, c.slots, $urandom, 1'b1);
  m.run(c);
  tb_check(m.mismatches == 0, $sformatf("model gives %0d fails on a good array", m.mismatches));
  bad = 0;
  for (int s = 0; s < S; s++) if (c.slots[s]) bad += tei_bad_codewords(s);
  te_owners_default('1);
  te_mon_clear();
  te_cover_clear();
  te_take_snapshot(c.slots);
  ecc_clear_sticky();
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
  te_program(c.slots, c.port, 16, 16, 1'b1);
  te_flight_check = 1'b1;
  te_mon_en       = 1'b1;
  te_run(m, c.slots, c.port, 16, 16, 1'b1, status);
  wait_clk(8);
  te_mon_en       = 1'b0;
  te_flight_check = 1'b0;
  te_check_ops(m, c.slots);
  te_check_end(m, status);
  te_check_contents(c.slots, "raw words");
  tei_check_sticky('0, '0, '0, "raw words");
  tb_check(bad > 1000, $sformatf("raw words: only %0d of the words are not codewords", bad));
  tb_check(te_flight_words == 4096 + 3000 + 256,
           $sformatf("raw words: %0d restores checked against the record model", te_flight_words));
  $display("ECC in-field, raw words on slots 2, 6 and 7: %0d words, %0d not codewords, no sticky bit",
           te_flight_words, bad);

  // runs under traffic
  foreach (runs[i]) begin
    string what;
    int    words;
    what = $sformatf("ECC traffic, slots %04h port %0d at %0d in %0d", runs[i].slots,
                     runs[i].port, runs[i].n, runs[i].w);
    m = new();
    c = new();
    c.slots   = runs[i].slots;
    c.port    = runs[i].port;
    c.share_n = runs[i].n;
    c.share_w = runs[i].w;
    te_load(m, ecc, $urandom);
    m.run(c);
    te_owners_default('1);
    for (int s = 0; s < S; s++)
      if (ecc[s]) ecc_owner_setup(s, 0, tei_min(slot_words(s), 128) - 1, 30 + $urandom_range(50), 50);
    te_mon_clear();
    te_cover_clear();
    tei_mon_clear();
    te_take_snapshot(ecc);
    ecc_clear_sticky();
    te_program(c.slots, c.port, c.share_n, c.share_w, 1'b0);
    te_flight_check = 1'b1;
    tei_mon_en      = 1'b1;
    owners_traffic(ecc, 1'b1);
    wait_clk(20);
    te_mon_en       = 1'b1;
    tei_follow_stop = 1'b0;
    fork
      tei_follow(c.slots, 96);
    join_none
    te_run(m, c.slots, c.port, c.share_n, c.share_w, 1'b0, status);
    tei_follow_stop = 1'b1;
    wait fork;
    wait_clk(8);
    te_mon_en = 1'b0;
    owners_traffic(ecc, 1'b0);
    owners_drain();
    tei_mon_en      = 1'b0;
    te_flight_check = 1'b0;

    te_check_end(m, status);
    te_check_contents(ecc, what);
    words = 0;
    for (int s = 0; s < S; s++) begin
      if (c.slots[s]) begin
        words += slot_words(s);
        if (te_words_seen[s] != slot_words(s))
          tb_error($sformatf("%s: mem%0d %0d words tested of %0d", what, s, te_words_seen[s],
                             slot_words(s)));
      end else if (te_seen[s].size() != 0)
        tb_error($sformatf("%s: mem%0d not in TE_SLOTS saw %0d engine operations", what, s,
                           te_seen[s].size()));
    end
    tb_check(te_flight_words == words,
             $sformatf("%s: %0d restores checked, %0d words", what, te_flight_words, words));
    tei_check_reads(ecc, 40, what);
    check_owner_activity(ecc, 20);
    check_ecc_status(what);
    tei_check_sticky('0, '0, '0, what);
    for (int s = 0; s < S; s++)
      if (ecc[s] && tei_whole[s] == 0) tb_error($sformatf("%s: no whole-word write of mem%0d", what, s));
    $display("%s: %0d words, %0d functional writes merged into the record, longest functional wait %0d, largest count in a window %0d of %0d",
             what, words, te_flight_merged, te_max_wait(c.slots), te_win.worst, c.share_n);
  end
  te_owners_default('1);
endtask

// ============================================================================
// Check-bit cells found by CHECK
// ============================================================================
// Stuck-at cells on a check-bit column, a word with a data and a check cell
// stuck, a word with two check cells stuck, and three words written raw
// through the backdoor before the run: one uncorrectable, one with a check
// bit flipped and one with a data bit flipped. The check-bit column of
// slot 7 is stuck in every word, which leaves no clean word to write raw
// there. Every record and TE_FAIL_ADDR come from the
// model, which is first held against the lowest failing bit worked out here.
typedef struct {
  int slot;
  int port;
  bit whole_column;
} tei_cb_case_t;

// Words written raw through the backdoor: one with a data and a check bit
// flipped (uncorrectable), one with a check bit flipped and one with a data
// bit flipped, each also loaded into the model
task automatic tei_write_flipped(te_model_t m, int s, int addr[3],
                                 output bit [SM_PHYS_W-1:0] written[3], input string what);
  int          k;
  int          check;
  ecc_result_t r;
  k     = slot_data_bits(s);
  check = slot_check_bits(s);
  enter_test_mode(s);
  foreach (addr[i]) begin
    bit [SM_PHYS_W-1:0] word;
    int                 flip;
    word = mem[s].peek(addr[i]) & slot_data_mask(s);
    flip = $urandom_range(k - 1);
    if (i != 1) word[flip] = ~word[flip];
    if (i != 2) word[k + $urandom_range(check - 1)] ^= 1'b1;
    backdoor_write(s, addr[i], SM_DATA_W'(word), 9'h1FF, 1'b0,
                   $sformatf("%s: raw write of word %0d", what, addr[i]));
    written[i] = mem[s].peek(addr[i]);
    tb_check((written[i] & slot_data_mask(s)) == word,
             $sformatf("%s: backdoor left %h in word %0d, wrote %h", what,
                       written[i] & slot_data_mask(s), addr[i], word));
    m.mem[s].load(addr[i], written[i]);
  end
  reg_write(SM_REG_TESTMODE, 32'd0);
  wait_status_bit(8, 1'b0, 200, $sformatf("%s: test mode off", what));
  r = ecc_decode(slot_width(s), ecc_word_t'(written[0]));
  tb_check(r.uncorrectable, $sformatf("%s: word %0d is not uncorrectable", what, addr[0]));
  r = ecc_decode(slot_width(s), ecc_word_t'(written[1]));
  tb_check(r.corrected && r.fixed_bit < 0,
           $sformatf("%s: word %0d does not have one check bit wrong", what, addr[1]));
  r = ecc_decode(slot_width(s), ecc_word_t'(written[2]));
  tb_check(r.corrected && r.fixed_bit >= 0,
           $sformatf("%s: word %0d does not have one data bit wrong", what, addr[2]));
endtask

task automatic tei_checkbit_case(tei_cb_case_t cc);
  te_model_t          m;
  te_cfg_t            c;
  bit [31:0]          status;
  bit [31:0]          data;
  int                 s;
  int                 k;
  int                 check;
  int                 column;
  int                 column_2;
  int                 data_bit;
  int                 words;
  int                 first_addr;
  int                 first_bit;
  int                 bad_addr[3];
  bit [SM_PHYS_W-1:0] bad_word[3];
  int                 stuck_addr[$];
  int                 high_recs;
  string              what;

  s     = cc.slot;
  k     = slot_data_bits(s);
  check = slot_check_bits(s);
  words = slot_words(s);
  what  = $sformatf("check-bit cells of mem%0d, port %0d%s", s, cc.port,
                    cc.whole_column ? ", whole column" : "");
  column   = k + $urandom_range(check - 1);
  column_2 = k + (column - k + 1 + $urandom_range(check - 2)) % check;
  data_bit = $urandom_range(k - 1);

  m = new();
  c = new();
  c.slots   = 16'h1 << s;
  c.port    = cc.port;
  c.share_n = 16;
  c.share_w = 16;
  c.log_en  = 1'b1;
  te_load(m, c.slots, $urandom);

  // faults, in the macro and the model alike
  if (cc.whole_column) for (int a = 0; a < words; a++) stuck_addr.push_back(a);
  else stuck_addr = {3, 4, 9, words / 2, words - 1};
  begin
    bit value;
    value = 1'($urandom);
    foreach (stuck_addr[i]) begin
      fault_t f;
      f = make_fault(FK_SAF, s, stuck_addr[i], column, .value(value));
      mem[s].add_fault(f);
      m.mem[s].add_fault(f);
    end
  end
  if (!cc.whole_column) begin
    fault_t f;
    f = make_fault(FK_SAF, s, 12, data_bit, .value(1'($urandom)));
    mem[s].add_fault(f);
    m.mem[s].add_fault(f);
    f = make_fault(FK_SAF, s, 12, column_2, .value(1'($urandom)));
    mem[s].add_fault(f);
    m.mem[s].add_fault(f);
    f = make_fault(FK_SAF, s, 20, column, .value(1'($urandom)));
    mem[s].add_fault(f);
    m.mem[s].add_fault(f);
    f = make_fault(FK_SAF, s, 20, column_2, .value(1'($urandom)));
    mem[s].add_fault(f);
    m.mem[s].add_fault(f);
  end
  first_addr = stuck_addr[0];
  first_bit  = column;

  // codewords with flipped bits, through the backdoor
  bad_addr = '{30, 31, 32};
  te_owners_default('1);
  if (!cc.whole_column) tei_write_flipped(m, s, bad_addr, bad_word, what);

  m.run(c);
  tb_check(m.fail_addr[31] && int'(m.fail_addr[13:0]) == first_addr &&
           int'(m.fail_addr[20:14]) == first_bit,
           $sformatf("%s: model's first fail %08h, word %0d bit %0d expected", what, m.fail_addr,
                     first_addr, first_bit));
  high_recs = 0;
  foreach (m.recs[i]) if (m.recs[i].bit_idx >= k) high_recs++;
  tb_check(m.recs.size() == (cc.whole_column ? words : 7) && high_recs >= 5,
           $sformatf("%s: model gives %0d records, %0d on check bits", what, m.recs.size(),
                     high_recs));

  te_mon_clear();
  te_take_snapshot(c.slots);
  ecc_clear_sticky();
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
  te_program(c.slots, c.port, 16, 16, 1'b1);
  te_mon_en = 1'b1;
  te_run(m, c.slots, c.port, 16, 16, 1'b1, status);
  wait_clk(8);
  te_mon_en = 1'b0;
  te_check_ops(m, c.slots);
  te_check_end(m, status);
  te_check_contents(c.slots, what);
  tei_check_sticky('0, '0, '0, {what, ", after the run"});
  reg_read(SM_REG_TE_FAIL_ADDR, data);
  $display("%s: %0d records, TE_FAIL_ADDR %08h (word %0d, bit %0d of %0d data bits)", what,
           te_recs_seen, data, data[13:0], data[20:14], k);
  if (cc.whole_column) begin
    mem[s].clear_faults();
    return;
  end
  foreach (bad_addr[i])
    tb_check(mem[s].peek(bad_addr[i]) == bad_word[i],
             $sformatf("%s: word %0d holds %h after the run, written %h", what, bad_addr[i],
                       mem[s].peek(bad_addr[i]), bad_word[i]));

  // mission reads of the flipped words decode them with their flags
  owner[s].reset_counters();
  foreach (bad_addr[i]) begin
    ecc_request(s, bad_addr[i], 1'b0, 1'b0);
    if (slot_two_port(s)) ecc_request(s, bad_addr[i], 1'b1, 1'b0);
  end
  owners_drain();
  wait_clk(4);
  tb_check(owner[s].mismatches == 0 && owner[s].predicted_reads == 3 * (1 + slot_two_port(s)),
           $sformatf("%s: %0d of %0d mission reads decoded against the reference were wrong",
                     what, owner[s].mismatches, owner[s].predicted_reads));
  tb_check(owner[s].uncorrectable_reads == 1 + slot_two_port(s) &&
           owner[s].corrected_reads == 2 * (1 + slot_two_port(s)),
           $sformatf("%s: %0d uncorrectable and %0d corrected mission reads", what,
                     owner[s].uncorrectable_reads, owner[s].corrected_reads));
  check_ecc_status({what, ", after the mission reads"});
  tei_check_sticky(16'h1 << s, 16'h1 << s, '0, {what, ", after the mission reads"});
  mem[s].clear_faults();
  ecc_clear_sticky();
endtask

task automatic ecc_te_checkbit_fault();
  tei_cb_case_t cases[3];
  cases[0] = '{slot: 7, port: SM_TE_PORT_A, whole_column: 1'b1};
  cases[1] = '{slot: 2, port: SM_TE_PORT_B, whole_column: 1'b0};
  cases[2] = '{slot: 6, port: SM_TE_PORT_ALT, whole_column: 1'b0};
  tei_need_ecc(16'h00C4, "ECC check-bit cells");
  foreach (cases[i]) tei_checkbit_case(cases[i]);
  te_owners_default('1);
endtask

// ============================================================================
// Word in flight
// ============================================================================
// The owners follow the word in flight and the word after it on both ports,
// so that reads and writes land at every step of the word pipeline, on the
// engine's port and on the other one. Slot 7 is run whole, and slots 2 and 6
// are aborted after a few hundred words, which is enough for every phase.
localparam int TEI_FLIGHT_WORDS = 300;

task automatic tei_flight_run(int slot, int port, int n, int w, int partial_pct,
                              int no_lane_pct, string what);
  te_model_t m;
  te_cfg_t   c;
  bit [31:0] status;
  bit [15:0] slots;
  bit        ok;
  int        count;
  slots = 16'h1 << slot;
  m = new();
  c = new();
  c.slots   = slots;
  c.port    = port;
  c.share_n = n;
  c.share_w = w;
  te_load(m, slots, $urandom);
  m.run(c);
  te_owners_default('1);
  ecc_owner_setup(slot, 0, 0, 70, 50);
  owner[slot].partial_pct = partial_pct;
  owner[slot].no_lane_pct = no_lane_pct;
  te_follow[slot] = 1'b1;
  te_mon_clear();
  te_flight_clear();
  te_take_snapshot(slots);
  te_program(slots, port, n, w, 1'b0);
  te_flight_check = 1'b1;
  tei_mon_en      = 1'b1;
  owners_traffic(slots, 1'b1);
  te_mon_en       = 1'b1;
  if (slot_words(slot) <= TEI_FLIGHT_WORDS) begin
    te_run(m, slots, port, n, w, 1'b0, status);
    wait_clk(8);
    te_mon_en = 1'b0;
    te_check_end(m, status);
    tb_check(te_words_seen[slot] == slot_words(slot),
             $sformatf("%s: %0d words tested of %0d", what, te_words_seen[slot],
                       slot_words(slot)));
  end else begin
    te_win = new(n, w);
    te_start(port, 1'b0, {what, ": in-field START"});
    count = 0;
    while (te_words_seen[slot] < TEI_FLIGHT_WORDS && count < 200000) begin
      wait_clk(16);
      count += 16;
    end
    reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b1, port));
    te_wait_done(4000, ok, status);
    wait_clk(8);
    te_mon_en = 1'b0;
    tb_check(te_words_seen[slot] >= TEI_FLIGHT_WORDS,
             $sformatf("%s: %0d words tested before ABORT", what, te_words_seen[slot]));
    tb_check((status & 32'h0F1F) == ((32'(slot) << 8) | 32'hA),
             $sformatf("%s: TE_STATUS %08h after ABORT", what, status));
    tb_check(quiesce_req === '0, $sformatf("%s: quiesce request left high", what));
    te_check_issue(n, w, te_grants == 1, what);
  end
  owners_traffic(slots, 1'b0);
  owners_drain();
  tei_mon_en      = 1'b0;
  te_flight_check = 1'b0;
  te_check_contents(slots, what);
  tei_check_reads(slots, 40, what);
  tb_check(te_flight_words == te_words_seen[slot],
           $sformatf("%s: %0d restores checked against the record model, %0d words", what,
                     te_flight_words, te_words_seen[slot]));
  tei_partial_total += tei_partial[slot];
  tb_note($sformatf("%s: %0d words, %0d writes merged, %0d refused in the record, %0d partial writes in all",
                    what, te_words_seen[slot], te_flight_merged, te_flight_refused,
                    tei_partial[slot]));
endtask

// The runs of the word-in-flight tests: every port at 8 in 64 and at the
// peak, and alternating at 3 in 64, which holds each RESTORE back and opens
// the stretch between CHECK and RESTORE
task automatic tei_flight_runs(int partial_pct, int no_lane_pct, string name,
                               output int merged, output int refused);
  int slots[3]  = '{7, 2, 6};
  int shares[3][2] = '{'{8, 64}, '{16, 16}, '{3, 64}};
  merged  = 0;
  refused = 0;
  tp_cover_clear();
  te_cover_clear();
  tei_partial_total = 0;
  for (int run = 0; run < 7; run++) begin
    int port;
    int n;
    int w;
    port = (run == 6) ? SM_TE_PORT_ALT : run % 3;
    n    = shares[run / 3][0];
    w    = shares[run / 3][1];
    foreach (slots[i]) begin
      bit [31:0] data;
      string     what;
      what = $sformatf("%s, mem%0d port %0d at %0d in %0d", name, slots[i], port, n, w);
      ecc_clear_sticky();
      tei_mon_clear();
      tei_flight_run(slots[i], port, n, w, partial_pct, no_lane_pct, what);
      merged  += te_flight_merged;
      refused += te_flight_refused;
      check_ecc_status(what);
      tei_check_sticky('0, '0, (tei_partial[slots[i]] > 0) ? 16'h1 << slots[i] : '0, what);
      if (partial_pct > 0) begin
        tb_check(tei_partial[slots[i]] > 0, $sformatf("%s: no partial write taken", what));
        tb_check(irq === 1'b1, $sformatf("%s: irq low with INT_EN.ECC and partial writes", what));
        reg_write(SM_REG_ECC_PARTIAL, 32'h1 << slots[i]);
        reg_write(SM_REG_INT_STATUS, 32'h1 << SM_INT_ECC);
        wait_clk(3);
        tb_check(irq === 1'b0, $sformatf("%s: irq high after the ECC bits were cleared", what));
        reg_read(SM_REG_ECC_PARTIAL, data);
        tb_check_eq(data, 0, {what, ": ECC_PARTIAL after its write of one"});
      end
    end
  end
endtask

task automatic ecc_te_flight();
  int merged;
  int refused;
  tei_need_ecc(16'h00C4, "ECC word in flight");
  tei_flight_runs(0, 0, "ECC word in flight", merged, refused);
  te_cover_report();
  tp_cover_report();
  $display("ECC word in flight: %0d whole-word writes merged into the record, %0d refused",
           merged, refused);
  tb_check(merged >= 200, $sformatf("only %0d writes merged into the record", merged));
  tb_check(refused == 0, $sformatf("%0d writes refused by the record with whole-word traffic",
                                   refused));
  te_owners_default('1);
endtask

// ============================================================================
// Partial writes in transparent mode
// ============================================================================
// The same runs with 40 % of the writes partial and 10 % with no data lane.
// Partial writes must reach the word in flight at every step on both ports,
// the restore cycle included, and leave the word, the record and the macro
// as they were, while ECC_PARTIAL and the ECC interrupt are raised.
task automatic tei_partial_report();
  for (int lat = 1; lat <= 2; lat++)
    for (int p = 0; p < TE_PHASES; p++) begin
      string line;
      if (p == TE_PH_LAT2 && lat == 1) continue;
      line = $sformatf("latency %0d %s partial", lat, march_pad(te_phase_name(p), 20));
      for (int port = 0; port < 2; port++)
        line = {line, $sformatf("  w%s other %4d own %4d", port ? "B" : "A",
                                te_cover_partial[lat-1][p][port][0],
                                te_cover_partial[lat-1][p][port][1])};
      $display("%s", line);
    end

  for (int lat = 1; lat <= 2; lat++)
    for (int p = 0; p < TE_PHASES; p++)
      for (int port = 0; port < 2; port++) begin
        bit own_possible;
        if (p == TE_PH_LAT2 && lat == 1) continue;
        if (p inside {TE_PH_PRE_CPL, TE_PH_PRE_CHK, TE_PH_PRE_RST} && te_gaps[lat-1][p] < 20)
          continue;
        own_possible = !(p inside {TE_PH_ARM, TE_PH_CPL, TE_PH_CHECK, TE_PH_RESTORE,
                                   TE_PH_BEFORE});
        if (te_cover_partial[lat-1][p][port][0] == 0)
          tb_error($sformatf("latency %0d: no partial write on port %s in phase %s while the other port ran the word",
                             lat, port ? "B" : "A", te_phase_name(p)));
        if (own_possible && te_cover_partial[lat-1][p][port][1] == 0)
          tb_error($sformatf("latency %0d: no partial write on port %s in phase %s on the engine's port",
                             lat, port ? "B" : "A", te_phase_name(p)));
      end
endtask

task automatic ecc_te_partial();
  int merged;
  int refused;
  tei_need_ecc(16'h00C4, "ECC partial writes");
  reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_ECC);
  tei_flight_runs(40, 10, "ECC partial writes", merged, refused);
  reg_write(SM_REG_INT_EN, 32'h0);
  tei_partial_report();
  te_cover_report();
  $display("ECC partial writes: %0d partial writes taken, %0d of them to the word in flight, %0d whole-word writes merged",
           tei_partial_total, refused, merged);
  tb_check(refused >= 200, $sformatf("only %0d partial writes reached the word in flight",
                                     refused));
  te_owners_default('1);
endtask

// ============================================================================
// Core reset with a word in flight
// ============================================================================
// The sweep of te_core_reset on ECC slots, with a tenth of the writes
// partial, so that ECC_PARTIAL is set on both sides of the reset, and the
// word in flight read on every port from the first cycle after it
task automatic tei_core_reset(int slot, int port, int n, int w);
  te_model_t m;
  m = new();
  te_load(m, 16'h1 << slot, $urandom);
  ecc_clear_sticky();
  te_flight_clear();
  te_flight_check = 1'b1;
  tei_mon_clear();
  tei_mon_en = 1'b1;
  te_core_reset(slot, port, n, w, 1'b1, 10);
  tei_mon_en      = 1'b0;
  te_flight_check = 1'b0;
  tb_check(tei_partial[slot] > 0,
           $sformatf("mem%0d core reset: no partial write taken", slot));
  $display("ECC core reset, mem%0d port %0d at %0d in %0d: %0d restores checked, %0d partial writes",
           slot, port, n, w, te_flight_words, tei_partial[slot]);
endtask

task automatic ecc_te_core_reset();
  tei_need_ecc(16'h00C5, "ECC core reset");
  te_cover_clear();
  tei_core_reset(2, SM_TE_PORT_A, 8, 64);
  tei_core_reset(6, SM_TE_PORT_B, 8, 64);
  tei_core_reset(6, SM_TE_PORT_ALT, 16, 16);
  tei_core_reset(7, SM_TE_PORT_A, 16, 16);
  tei_core_reset(0, SM_TE_PORT_A, 16, 16);
  te_owners_default('1);
endtask

// ============================================================================
// Every ECC slot of the table, for the four-slot build
// ============================================================================
// A quiet run on raw words against the model, then a run on each port under
// traffic with whole and partial writes and the owners at the word in flight
task automatic ecc_te_table();
  bit [15:0] ecc;
  ecc = ecc_slot_mask();
  tb_check(ecc != '0, "no ECC slot in this table");
  for (int s = 0; s < S; s++) begin
    te_model_t m;
    te_cfg_t   c;
    bit [31:0] status;
    string     what;
    if (!ecc[s]) continue;
    what = $sformatf("mem%0d raw words", s);
    m = new();
    c = new();
    c.slots   = 16'h1 << s;
    c.port    = SM_TE_PORT_A;
    c.share_n = 16;
    c.share_w = 16;
    c.log_en  = 1'b1;
    te_load(m, c.slots, $urandom, 1'b1);
    m.run(c);
    te_owners_default('1);
    te_mon_clear();
    te_cover_clear();
    te_take_snapshot(c.slots);
    ecc_clear_sticky();
    reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
    te_program(c.slots, c.port, 16, 16, 1'b1);
    te_flight_check = 1'b1;
    te_mon_en       = 1'b1;
    te_run(m, c.slots, c.port, 16, 16, 1'b1, status);
    wait_clk(8);
    te_mon_en       = 1'b0;
    te_flight_check = 1'b0;
    te_check_ops(m, c.slots);
    te_check_end(m, status);
    te_check_contents(c.slots, what);
    tei_check_sticky('0, '0, '0, what);
    tb_check(tei_bad_codewords(s) > slot_words(s) / 2,
             $sformatf("%s: only %0d words are not codewords", what, tei_bad_codewords(s)));

    for (int port = 0; port < (slot_two_port(s) ? 3 : 1); port++) begin
      reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_ECC);
      what = $sformatf("mem%0d traffic, port %0d", s, port);
      ecc_clear_sticky();
      tei_mon_clear();
      tei_flight_run(s, port, 8, 64, 20, 5, what);
      check_ecc_status(what);
      tei_check_sticky('0, '0, (tei_partial[s] > 0) ? 16'h1 << s : '0, what);
      tb_check(tei_partial[s] > 0 && irq === 1'b1,
               $sformatf("%s: %0d partial writes, irq %b", what, tei_partial[s], irq));
      reg_write(SM_REG_INT_EN, 32'h0);
      ecc_clear_sticky();
    end
  end
  te_owners_default('1);
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_ecc_infield_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ecc_te_traffic":        ecc_te_traffic();
    "ecc_te_checkbit_fault": ecc_te_checkbit_fault();
    "ecc_te_flight":         ecc_te_flight();
    "ecc_te_partial":        ecc_te_partial();
    "ecc_te_core_reset":     ecc_te_core_reset();
    "ecc_te_table":          ecc_te_table();
    default:                 found = 1'b0;
  endcase
endtask
