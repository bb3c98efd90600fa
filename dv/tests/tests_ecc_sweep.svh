// ============================================================================
// tests_ecc_sweep.svh : ECC decode of every bit at the mission ports
// ============================================================================

// ----------------------------------------------------------------------------
// Expected reads
// ----------------------------------------------------------------------------
typedef struct {
  bit [SM_DATA_W-1:0] data;
  bit                 corr;
  bit                 uncorr;
  bit [SM_PHYS_W-1:0] flips;     // logical bits inverted in the macro word
} sweep_word_t;

typedef struct {
  longint due;
  int     addr;
} sweep_take_t;

localparam int SWEEP_CLEAN   = 8;     // clean words of each slot and repair
localparam int SWEEP_REPAIRS = 5;     // none, column 0, middle, top, check bit
localparam int SWEEP_VISIBLE = 4;     // cycles from the last valid to a register read

localparam string SWEEP_LABELS[SWEEP_REPAIRS] = '{
    "no column", "column 0", "middle column", "top column", "check-bit column"
};

sweep_word_t sweep_words[S][int];
int          sweep_mid_col[S];
int          sweep_check_col[S];
int          sweep_pairs[S];          // double errors of the last fill
int unsigned sweep_same_row;          // double errors sharing a row of the code
int unsigned sweep_other_row;

// ----------------------------------------------------------------------------
// Port monitor
// ----------------------------------------------------------------------------
// Sampled at the falling edge, where the requests and the read data of the
// cycle are stable. A read taken in the cycle counted c must show its valid
// in cycle c + L and in no other.
bit          sweep_mon_en;
sweep_take_t sweep_due[S][2][$];
int unsigned sweep_reads[S][2];
int unsigned sweep_streak[S][2];      // cycles in a row with a read taken
int unsigned sweep_streak_max[S][2];
int unsigned sweep_both[S];           // cycles in a row with reads on both ports
int unsigned sweep_both_max[S];
int unsigned sweep_above[S];          // macro reads with pins above the spare column set
int unsigned sweep_errors;

function automatic void sweep_error(string msg);
  sweep_errors++;
  if (sweep_errors <= 24) tb_error(msg);
endfunction

function automatic void sweep_valid(int s, string port, int addr, logic [SM_DATA_W-1:0] rdata,
                                    logic corr, logic uncorr);
  sweep_word_t w;
  if (!sweep_words[s].exists(addr)) begin
    sweep_error($sformatf("mem%0d port %s read of word %0d, which the sweep did not place", s,
                          port, addr));
    return;
  end
  w = sweep_words[s][addr];
  if (rdata !== w.data || {uncorr, corr} !== {w.uncorr, w.corr})
    sweep_error($sformatf("mem%0d port %s word %0d (flips %h, column %0d): data %h flags %b%b, expected %h flags %b%b",
                          s, port, addr, w.flips, mission_col[s], rdata, uncorr, corr, w.data,
                          w.uncorr, w.corr));
endfunction

function automatic bit sweep_port(int s, bit port_b, logic req, logic ready, logic we,
                                  logic [SM_ADDR_W-1:0] addr, logic valid,
                                  logic [SM_DATA_W-1:0] rdata, logic corr, logic uncorr);
  string       port = port_b ? "B" : "A";
  sweep_take_t take;
  bit          taken;

  // read data of this cycle
  while (sweep_due[s][port_b].size() > 0 && sweep_due[s][port_b][0].due < longint'(cycle)) begin
    sweep_error($sformatf("mem%0d port %s read of word %0d lost", s, port,
                          sweep_due[s][port_b][0].addr));
    void'(sweep_due[s][port_b].pop_front());
  end
  if (valid === 1'b1) begin
    if (sweep_due[s][port_b].size() == 0 || sweep_due[s][port_b][0].due != longint'(cycle))
      sweep_error($sformatf("mem%0d port %s rvalid without a read taken %0d cycles before", s,
                            port, slot_func_lat(s)));
    else begin
      take = sweep_due[s][port_b].pop_front();
      sweep_valid(s, port, take.addr, rdata, corr, uncorr);
      sweep_reads[s][port_b]++;
    end
  end else begin
    if ({corr, uncorr} !== 2'b00)
      sweep_error($sformatf("mem%0d port %s flags %b%b without rvalid", s, port, uncorr, corr));
    if (sweep_due[s][port_b].size() > 0 && sweep_due[s][port_b][0].due == longint'(cycle)) begin
      take = sweep_due[s][port_b].pop_front();
      sweep_error($sformatf("mem%0d port %s rvalid missing %0d cycles after the read of %0d", s,
                            port, slot_func_lat(s), take.addr));
    end
  end

  // read taken in this cycle
  taken = req === 1'b1 && ready === 1'b1 && we === 1'b0;
  if (taken) begin
    take.due  = longint'(cycle) + longint'(slot_func_lat(s));
    take.addr = int'(addr);
    sweep_due[s][port_b].push_back(take);
    sweep_streak[s][port_b]++;
    if (sweep_streak[s][port_b] > sweep_streak_max[s][port_b])
      sweep_streak_max[s][port_b] = sweep_streak[s][port_b];
  end else sweep_streak[s][port_b] = 0;
  return taken;
endfunction

always @(negedge clk) begin
  if (sweep_mon_en && por_n === 1'b1) begin
    for (int s = 0; s < S; s++) begin
      bit taken_a;
      bit taken_b;
      if (!slot_ecc(s)) continue;
      if ((mem_rdata[s*SM_PHYS_W+:SM_PHYS_W] & ~slot_phys_mask(s)) != '0) sweep_above[s]++;
      taken_a = sweep_port(s, 1'b0, func_req[s], func_ready[s], func_we[s],
                           func_addr[s*SM_ADDR_W+:SM_ADDR_W], func_rvalid[s],
                           func_rdata[s*SM_DATA_W+:SM_DATA_W], func_corr[s], func_uncorr[s]);
      taken_b = 1'b0;
      if (slot_two_port(s))
        taken_b = sweep_port(s, 1'b1, func_b_req[s], func_b_ready[s], func_b_we[s],
                             func_b_addr[s*SM_ADDR_W+:SM_ADDR_W], func_b_rvalid[s],
                             func_b_rdata[s*SM_DATA_W+:SM_DATA_W], func_b_corr[s],
                             func_b_uncorr[s]);
      if (taken_a && taken_b) begin
        sweep_both[s]++;
        if (sweep_both[s] > sweep_both_max[s]) sweep_both_max[s] = sweep_both[s];
      end else sweep_both[s] = 0;
    end
  end
end

// ----------------------------------------------------------------------------
// Placing codewords
// ----------------------------------------------------------------------------
// Rows of the code that logical bit b enters: its column for a data bit,
// its own row for a check bit
function automatic int sweep_rows(int s, int b);
  int k = slot_data_bits(s);
  return (b < k) ? int'(ecc_column(slot_width(s), b)) : (1 << (b - k));
endfunction

// Physical column of each repair, -1 for none
function automatic int sweep_column(int s, int repair);
  case (repair)
    0:       return -1;
    1:       return 0;
    2:       return sweep_mid_col[s];
    3:       return slot_width(s) - 1;
    default: return sweep_check_col[s];
  endcase
endfunction

// The codeword of data with the logical bits of flips inverted, steered
// around the slot's column into the macro word. The unused physical bit
// (the repaired column, or the spare column without one) takes the given
// value.
function automatic void sweep_store(int s, int addr, bit [SM_DATA_W-1:0] data,
                                    bit [SM_PHYS_W-1:0] flips, bit unused);
  int                 spare = (mission_col[s] >= 0) ? mission_col[s] : slot_width(s);
  bit [SM_PHYS_W-1:0] phys;
  phys        = SM_PHYS_W'(mission_steer(s, mission_codeword(s, data) ^ flips));
  phys[spare] = unused;
  mem[s].poke(addr, phys);
endfunction

// Expected read of a stored word, which the reference decode of the macro
// word must give as well
function automatic void sweep_expect(int s, int addr, sweep_word_t w);
  ecc_result_t result;
  sweep_words[s][addr] = w;
  result = ecc_decode(slot_width(s), ecc_word_t'(mission_unsteer(s, mem[s].peek(addr))));
  if (SM_DATA_W'(result.data) != w.data || result.corrected != w.corr ||
      result.uncorrectable != w.uncorr)
    tb_error($sformatf("mem%0d word %0d flips %h: the reference decodes %h %b%b, the sweep expects %h %b%b",
                       s, addr, w.flips, result.data, result.uncorrectable, result.corrected,
                       w.data, w.uncorr, w.corr));
endfunction

// Logical bits flip0 and flip1 inverted (-1 for none). The expected read
// comes from the flips alone: no flip reads clean, one is corrected back to
// the data, two are uncorrectable with the data bits as stored.
function automatic void sweep_place(int s, int addr, bit [SM_DATA_W-1:0] data, int flip0,
                                    int flip1, bit unused);
  bit [SM_PHYS_W-1:0] flips = '0;
  sweep_word_t        w;

  if (flip0 >= 0) flips[flip0] = 1'b1;
  if (flip1 >= 0) flips[flip1] = 1'b1;
  sweep_store(s, addr, data, flips, unused);
  w.data   = data & slot_func_mask(s);
  w.flips  = flips;
  w.corr   = (flip0 >= 0) != (flip1 >= 0);
  w.uncorr = (flip0 >= 0) && (flip1 >= 0);
  if (w.uncorr) w.data ^= SM_DATA_W'(flips) & slot_func_mask(s);
  sweep_expect(s, addr, w);
endfunction

// A word whose syndrome is the given value, from check-bit flips and, when
// flip is 0 or more, that data bit inverted as well. The expected read is
// the row of the decode table for that syndrome.
function automatic void sweep_place_syndrome(int s, int addr, bit [SM_DATA_W-1:0] data,
                                             int syndrome, int flip, bit unused);
  int                 width  = slot_width(s);
  int                 k      = slot_data_bits(s);
  int                 checks = syndrome;
  bit [SM_PHYS_W-1:0] flips  = '0;
  sweep_word_t        w;

  if (flip >= 0) begin
    flips[flip] = 1'b1;
    checks ^= int'(ecc_column(width, flip));
  end
  for (int i = 0; i < slot_check_bits(s); i++) flips[k+i] = checks[i];
  sweep_store(s, addr, data, flips, unused);

  w.data   = (data ^ SM_DATA_W'(flips)) & slot_func_mask(s);
  w.flips  = flips;
  w.corr   = 1'b0;
  w.uncorr = 1'b0;
  if (syndrome != 0) begin
    for (int j = 0; j < k; j++)
      if (int'(ecc_column(width, j)) == syndrome) begin
        w.data[j] = ~w.data[j];
        w.corr    = 1'b1;
      end
    if ($countones(syndrome) == 1) w.corr = 1'b1;
    w.uncorr = !w.corr;
  end
  sweep_expect(s, addr, w);
endfunction

// Every syndrome value once, zero first, half of them with a data bit
// inverted besides the check bits, then clean words where the slot has room
function automatic void sweep_fill_syndromes(int s, ref int clean[$], ref int faulty[$]);
  int values = 1 << slot_check_bits(s);
  int extra  = slot_words(s) - values;
  int base;
  int addr;

  if (extra > SWEEP_CLEAN - 1) extra = SWEEP_CLEAN - 1;
  if (extra < 0) tb_error($sformatf("mem%0d has %0d words, the syndromes need %0d", s,
                                    slot_words(s), values));
  base = $urandom_range(slot_words(s) - values - extra);
  addr = base;
  clean.delete();
  faulty.delete();
  sweep_words[s].delete();
  mem[s].clear_faults();

  sweep_place_syndrome(s, addr, random_data(), 0, -1, 1'($urandom));
  clean.push_back(addr++);
  for (int v = 1; v < values; v++) begin
    int flip = $urandom_range(1) ? $urandom_range(slot_data_bits(s) - 1) : -1;
    sweep_place_syndrome(s, addr, random_data(), v, flip, 1'($urandom));
    faulty.push_back(addr++);
  end
  for (int n = 0; n < extra; n++) begin
    sweep_place_syndrome(s, addr, random_data(), 0, -1, 1'($urandom));
    clean.push_back(addr++);
  end
endfunction

// Clean words, every single error and double errors covering each bit
// twice, once with a partner sharing a row of the code and once with one
// sharing none where such a bit exists
function automatic void sweep_fill(int s, ref int clean[$], ref int singles[$],
                                   ref int doubles[$]);
  int width = slot_width(s);
  int first[$];
  int second[$];
  int total;
  int base;
  int addr;

  for (int i = 0; i < width; i++) begin
    int same[$];
    int other[$];
    for (int j = 0; j < width; j++) begin
      if (j == i) continue;
      if ((sweep_rows(s, i) & sweep_rows(s, j)) != 0) same.push_back(j);
      else other.push_back(j);
    end
    first.push_back(i);
    second.push_back(same[$urandom_range(same.size() - 1)]);
    sweep_same_row++;
    if (other.size() > 0) begin
      first.push_back(i);
      second.push_back(other[$urandom_range(other.size() - 1)]);
      sweep_other_row++;
    end
  end

  sweep_pairs[s] = first.size();
  total          = SWEEP_CLEAN + width + first.size();
  if (total > slot_words(s)) tb_error($sformatf("mem%0d has %0d words, the sweep needs %0d", s,
                                                slot_words(s), total));
  base = $urandom_range(slot_words(s) - total);
  addr = base;
  clean.delete();
  singles.delete();
  doubles.delete();
  sweep_words[s].delete();
  mem[s].clear_faults();

  for (int n = 0; n < SWEEP_CLEAN; n++) begin
    bit [SM_DATA_W-1:0] data = (n == 0) ? '0 : (n == 1) ? '1 : random_data();
    sweep_place(s, addr, data, -1, -1, n % 2);
    clean.push_back(addr++);
  end
  for (int i = 0; i < width; i++) begin
    sweep_place(s, addr, random_data(), i, -1, 1'($urandom));
    singles.push_back(addr++);
  end
  foreach (first[n]) begin
    sweep_place(s, addr, random_data(), first[n], second[n], 1'($urandom));
    doubles.push_back(addr++);
  end
endfunction

// ----------------------------------------------------------------------------
// Read streams
// ----------------------------------------------------------------------------
// Port A reads error word i then a clean word, port B a clean word then
// error word i, so every cycle has one error read beside a clean one, in
// time on each port and across the ports
function automatic void sweep_interleave(ref int faulty[$], ref int clean[$], ref int a[$],
                                         ref int b[$]);
  a.delete();
  b.delete();
  foreach (faulty[i]) begin
    a.push_back(faulty[i]);
    a.push_back(clean[i % clean.size()]);
    b.push_back(clean[(i + 3) % clean.size()]);
    b.push_back(faulty[i]);
  end
endfunction

// Both lists queued between edges so that they start in one cycle, and
// every read taken back to back
task automatic sweep_stream(int s, ref int a[$], ref int b[$], input string what);
  int unsigned start[2];
  bit          two = slot_two_port(s) != 0;

  start[0]            = sweep_reads[s][0];
  start[1]            = sweep_reads[s][1];
  sweep_streak_max[s] = '{0, 0};
  sweep_both_max[s]   = 0;
  @(negedge clk);
  foreach (a[i]) ecc_request(s, a[i], 1'b0, 1'b0);
  if (two) foreach (b[i]) ecc_request(s, b[i], 1'b1, 1'b0);
  owners_drain();
  wait_clk(SWEEP_VISIBLE);

  tb_check(sweep_reads[s][0] - start[0] == a.size(),
           $sformatf("%s: port A returned %0d of %0d reads", what, sweep_reads[s][0] - start[0],
                     a.size()));
  tb_check(sweep_streak_max[s][0] >= a.size(),
           $sformatf("%s: port A took at most %0d of %0d reads back to back", what,
                     sweep_streak_max[s][0], a.size()));
  if (!two) return;
  tb_check(sweep_reads[s][1] - start[1] == b.size(),
           $sformatf("%s: port B returned %0d of %0d reads", what, sweep_reads[s][1] - start[1],
                     b.size()));
  tb_check(sweep_both_max[s] >= a.size() && a.size() == b.size(),
           $sformatf("%s: both ports read together in %0d cycles in a row of %0d", what,
                     sweep_both_max[s], a.size()));
endtask

// Sticky bits of the slot and the interrupt source after a stream, then
// cleared for the next
task automatic sweep_sticky(int s, bit corr, bit uncorr, string what);
  reg_check(SM_REG_ECC_CORR, 32'(corr) << s, {what, ": ECC_CORR"});
  reg_check(SM_REG_ECC_UNCORR, 32'(uncorr) << s, {what, ": ECC_UNCORR"});
  reg_check(SM_REG_ECC_PARTIAL, 32'h0, {what, ": ECC_PARTIAL"});
  reg_check(SM_REG_INT_STATUS, 32'(corr | uncorr) << SM_INT_ECC, {what, ": INT_STATUS.ECC"},
            32'h1 << SM_INT_ECC);
  check_ecc_status(what);
  ecc_clear_sticky();
endtask

// Clean, single, double, mixed and syndrome streams of one slot
task automatic sweep_slot(int s, string label);
  int                 clean[$];
  int                 singles[$];
  int                 doubles[$];
  int                 syndromes[$];
  int                 a[$];
  int                 b[$];
  string              what;
  bit [SM_PHYS_W-1:0] noise;

  sweep_fill(s, clean, singles, doubles);
  noise = SM_PHYS_W'({$urandom, $urandom, $urandom});

  // clean words, the pins above the spare column all ones
  what               = $sformatf("%s slot %0d clean", label, s);
  mem[s].above_width = '1;
  a.delete();
  b.delete();
  for (int n = 0; n < 2 * clean.size(); n++) begin
    a.push_back(clean[n % clean.size()]);
    b.push_back(clean[clean.size() - 1 - n % clean.size()]);
  end
  sweep_stream(s, a, b, what);
  sweep_sticky(s, 1'b0, 1'b0, what);

  // every single error
  what               = $sformatf("%s slot %0d single", label, s);
  mem[s].above_width = noise;
  sweep_interleave(singles, clean, a, b);
  sweep_stream(s, a, b, what);
  sweep_sticky(s, 1'b1, 1'b0, what);

  // double errors
  what               = $sformatf("%s slot %0d double", label, s);
  mem[s].above_width = ~noise;
  sweep_interleave(doubles, clean, a, b);
  sweep_stream(s, a, b, what);
  sweep_sticky(s, 1'b0, 1'b1, what);

  // corrected and uncorrectable reads in turn, and across the ports
  what = $sformatf("%s slot %0d mixed", label, s);
  a.delete();
  b.delete();
  foreach (singles[i]) begin
    a.push_back(singles[i]);
    a.push_back(doubles[i]);
    b.push_back(doubles[i]);
    b.push_back(singles[i]);
  end
  sweep_stream(s, a, b, what);
  sweep_sticky(s, 1'b1, 1'b1, what);

  // every syndrome value, each beside a clean word
  what               = $sformatf("%s slot %0d syndromes", label, s);
  mem[s].above_width = noise;
  sweep_fill_syndromes(s, clean, syndromes);
  sweep_interleave(syndromes, clean, a, b);
  sweep_stream(s, a, b, what);
  sweep_sticky(s, 1'b1, 1'b1, what);
  mem[s].above_width = '0;
endtask

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
task automatic test_ecc_mission_sweep();
  int          slots[$];
  int unsigned planned[S][2];
  longint      start = longint'(cycle);

  ecc_slot_list(slots);
  tb_check(slots.size() > 0, "no ECC slot in the table");
  foreach (slots[i]) begin
    int s = slots[i];
    int k = slot_data_bits(s);
    sweep_mid_col[s]   = $urandom_range(k - 2, 1);
    sweep_check_col[s] = $urandom_range(slot_width(s) - 2, k);
    $display("ecc sweep: slot %0d width %0d, middle column %0d, check-bit column %0d", s,
             slot_width(s), sweep_mid_col[s], sweep_check_col[s]);
  end
  sweep_errors    = 0;
  sweep_same_row  = 0;
  sweep_other_row = 0;
  foreach (sweep_reads[s]) begin
    sweep_reads[s] = '{0, 0};
    sweep_above[s] = 0;
  end

  for (int repair = 0; repair < SWEEP_REPAIRS; repair++) begin
    string label;
    int    record = 0;

    // column of every ECC slot from the fuses
    sweep_mon_en = 1'b0;
    fuse.clear();
    foreach (slots[i]) begin
      int col = sweep_column(slots[i], repair);
      if (col < 0) continue;
      fuse.preload(record, fuse_record(slots[i], 1'b1, col));
      record++;
    end
    label = SWEEP_LABELS[repair];
    rp_por_reload(label);
    mission_spare_clear();
    foreach (slots[i]) begin
      int s = slots[i];
      mission_col[s] = sweep_column(s, repair);
      ecc_owner_setup(s, 0, slot_words(s) - 1);
    end
    ecc_clear_sticky();
    sweep_mon_en = 1'b1;

    foreach (slots[i]) begin
      int    s = slots[i];
      string slot_label;
      // A string built inside the arguments of a task that suspends is
      // freed twice in the model that Verilator builds, so it comes first.
      slot_label = (repair == 0) ? label : $sformatf("%s %0d", label, mission_col[s]);
      sweep_slot(s, slot_label);
      // clean words twice, each error word beside a clean one, the
      // single errors again beside the doubles, each nonzero syndrome
      // beside a clean word
      planned[s][0] += 2 * SWEEP_CLEAN + 4 * slot_width(s) + 2 * sweep_pairs[s] +
                       2 * ((1 << slot_check_bits(s)) - 1);
      if (slot_two_port(s)) planned[s][1] = planned[s][0];
    end
    ecc_check_owners(slots, label);
    foreach (slots[i])
      tb_check(sweep_due[slots[i]][0].size() == 0 && sweep_due[slots[i]][1].size() == 0,
               $sformatf("%s: slot %0d reads still due", label, slots[i]));
  end
  sweep_mon_en = 1'b0;

  foreach (slots[i]) begin
    int s = slots[i];
    $display("ecc sweep: slot %0d, %0d reads on port A and %0d on port B checked", s,
             sweep_reads[s][0], sweep_reads[s][1]);
    tb_check(sweep_reads[s][0] == planned[s][0] && sweep_reads[s][1] == planned[s][1],
             $sformatf("slot %0d: %0d and %0d reads checked, %0d and %0d planned", s,
                       sweep_reads[s][0], sweep_reads[s][1], planned[s][0], planned[s][1]));
  end
  foreach (slots[i])
    if (slot_width(slots[i]) + 1 < SM_PHYS_W)
      tb_check(sweep_above[slots[i]] > 0,
               $sformatf("slot %0d: no macro read with the pins above the spare column set",
                         slots[i]));
  tb_check(sweep_same_row > 0 && sweep_other_row > 0,
           $sformatf("double errors: %0d in one row, %0d in none", sweep_same_row,
                     sweep_other_row));
  tb_check(sweep_errors == 0, $sformatf("%0d wrong reads at the ports", sweep_errors));
  $display("ecc sweep: %0d double errors sharing a row, %0d sharing none, %0d cycles",
           sweep_same_row, sweep_other_row, longint'(cycle) - start);
endtask

// ----------------------------------------------------------------------------
// Dispatcher
// ----------------------------------------------------------------------------
task automatic run_ecc_sweep_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ecc_mission_sweep": test_ecc_mission_sweep();
    default:             found = 1'b0;
  endcase
endtask
