// ============================================================================
// tests_ecc_mission.svh : ECC slots, mission ports, backdoor and registers
// ============================================================================

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------
function automatic void ecc_slot_list(ref int list[$]);
  list.delete();
  for (int s = 0; s < S; s++) if (slot_ecc(s)) list.push_back(s);
endfunction

function automatic bit [15:0] ecc_slot_mask();
  bit [15:0] mask = '0;
  for (int s = 0; s < S; s++) mask[s] = slot_ecc(s);
  return mask;
endfunction

// Physical bit of a logical bit around the slot's repaired column
function automatic int ecc_phys_bit(int s, int logical);
  return (mission_col[s] >= 0 && logical >= mission_col[s]) ? logical + 1 : logical;
endfunction

// Stuck-at cell holding the opposite of what the macro holds now
function automatic void ecc_flip_cell(int s, int addr, int phys);
  bit value = ~mem[s].peek(addr)[phys];
  mem[s].add_fault(make_fault(FK_SAF, s, addr, phys, .value(value)));
endfunction

function automatic void ecc_flip_logical(int s, int addr, int logical);
  ecc_flip_cell(s, addr, ecc_phys_bit(s, logical));
endfunction

task automatic ecc_request(int s, int addr, bit port_b, bit we, bit [SM_DATA_W-1:0] data = '0,
                           bit [SM_BE_W-1:0] be = '1);
  owner_req_t r;
  r.port_b  = port_b && slot_two_port(s);
  r.we      = we;
  r.addr    = addr;
  r.data    = data;
  r.be      = be;
  r.anytime = 1'b0;
  owner[s].directed.push_back(r);
endtask

// A partial pattern of the data lanes with random enables above them
function automatic bit [SM_BE_W-1:0] ecc_partial_be(int s);
  bit [SM_BE_W-1:0] lanes = slot_data_lanes(s);
  bit [SM_BE_W-1:0] part;
  do part = SM_BE_W'($urandom) & lanes; while (part == '0 || part == lanes);
  return part | (SM_BE_W'($urandom) & ~lanes);
endfunction

task automatic ecc_owner_setup(int s, int lo, int hi, int rate = 60, int write_pct = 30);
  owner[s].forget();
  owner[s].reset_counters();
  owner[s].addr_lo     = lo;
  owner[s].addr_hi     = hi;
  owner[s].rate_pct    = rate;
  owner[s].write_pct   = write_pct;
  owner[s].partial_pct = 0;
  owner[s].no_lane_pct = 0;
endtask

task automatic ecc_clear_sticky();
  reg_write(SM_REG_ECC_CORR, 32'hFFFF);
  reg_write(SM_REG_ECC_UNCORR, 32'hFFFF);
  reg_write(SM_REG_ECC_PARTIAL, 32'hFFFF);
  reg_write(SM_REG_INT_STATUS, 32'h1 << SM_INT_ECC);
endtask

// Every read of each slot matched its prediction, and each port of each
// slot returned corrected and uncorrectable reads
task automatic ecc_check_owners(ref int slots[$], input string what, input bit need_flags = 1'b1);
  foreach (slots[i]) begin
    int s = slots[i];
    tb_check(owner[s].mismatches == 0, $sformatf("%s: owner%0d %0d reads wrong of %0d", what, s,
                                                 owner[s].mismatches, owner[s].reads_checked));
    tb_check(owner[s].predicted_reads >= 40,
             $sformatf("%s: owner%0d only %0d reads decoded against the reference", what, s,
                       owner[s].predicted_reads));
    if (!need_flags) continue;
    for (int p = 0; p <= slot_two_port(s); p++)
      tb_check(owner[s].corrected_on[p] > 0 && owner[s].uncorrectable_on[p] > 0,
               $sformatf("%s: owner%0d port %s saw %0d corrected and %0d uncorrectable reads",
                         what, s, p ? "B" : "A", owner[s].corrected_on[p],
                         owner[s].uncorrectable_on[p]));
    $display("%s: slot %0d, %0d reads decoded, %0d corrected, %0d uncorrectable, %0d writes",
             what, s, owner[s].predicted_reads, owner[s].corrected_reads,
             owner[s].uncorrectable_reads, owner[s].writes);
  end
endtask

// ----------------------------------------------------------------------------
// Single and double faults under mission traffic on both ports
// ----------------------------------------------------------------------------
// Word a of each slot holds: 0 no fault, 1 one data cell, 2 one check cell,
// 3 two data cells, 4 a data and a check cell, 5 two check cells, 6 a stuck
// spare-column cell, which no logical access uses.
localparam int ECC_WORDS = 42;

task automatic ecc_place_faults(int s);
  int width = slot_width(s);
  int k     = slot_data_bits(s);
  int c     = slot_check_bits(s);
  mem[s].clear_faults();
  for (int a = 0; a < ECC_WORDS; a++) begin
    int d0 = (a * 7 + 3) % k;
    int d1 = (d0 + 1 + a % (k - 1)) % k;
    int c0 = k + a % c;
    int c1 = k + (a + 1 + a % (c - 1)) % c;
    case (a % 7)
      1: ecc_flip_logical(s, a, d0);
      2: ecc_flip_logical(s, a, c0);
      3: begin
        ecc_flip_logical(s, a, d0);
        ecc_flip_logical(s, a, d1);
      end
      4: begin
        ecc_flip_logical(s, a, d0);
        ecc_flip_logical(s, a, c0);
      end
      5: begin
        ecc_flip_logical(s, a, c0);
        if (c1 != c0) ecc_flip_logical(s, a, c1);
        else ecc_flip_logical(s, a, k + (a + 2) % c);
      end
      6: if (mission_col[s] < 0) ecc_flip_cell(s, a, width);
      default: ;
    endcase
  end
endtask

// Reads of every word on each port, then random traffic, then reads again
task automatic ecc_fault_traffic(ref int slots[$], input int cycles);
  foreach (slots[i])
    for (int a = 0; a < ECC_WORDS; a++)
      for (int p = 0; p <= slot_two_port(slots[i]); p++) ecc_request(slots[i], a, p, 1'b0);
  owners_drain();
  foreach (slots[i]) owner[slots[i]].traffic_en = 1'b1;
  wait_clk(cycles);
  foreach (slots[i]) owner[slots[i]].traffic_en = 1'b0;
  owners_drain();
  foreach (slots[i])
    for (int a = 0; a < ECC_WORDS; a++)
      for (int p = 0; p <= slot_two_port(slots[i]); p++) ecc_request(slots[i], a, p, 1'b0);
  owners_drain();
  wait_clk(4);
endtask

// Reads of word addr on port A, one a cycle, with a W1C of ECC_CORR or of
// INT_STATUS.ECC written delay cycles after the first
task automatic ecc_w1c_race(int s, int addr, int reads, int delay, bit int_source);
  // Queue the reads between edges. At a rising edge the owner might run
  // before or after this thread, and the first read would move by a cycle.
  @(negedge clk);
  for (int n = 0; n < reads; n++) ecc_request(s, addr, 1'b0, 1'b0);
  wait_clk(delay);
  if (int_source) reg_write(SM_REG_INT_STATUS, 32'h1 << SM_INT_ECC);
  else reg_write(SM_REG_ECC_CORR, 32'h1 << s);
  owners_drain();
  check_ecc_status($sformatf("W1C %0d cycles into %0d reads", delay, reads));
endtask

task automatic test_ecc_mission_faults();
  int        slots[$];
  bit [31:0] data;
  int        hits;

  ecc_slot_list(slots);
  foreach (slots[i]) begin
    ecc_owner_setup(slots[i], 0, ECC_WORDS - 1, 70, 25);
    for (int a = 0; a < ECC_WORDS; a++) owner[slots[i]].push_write(a, random_data(), 9'h1FF);
  end
  owners_drain();
  ecc_clear_sticky();
  foreach (slots[i]) ecc_place_faults(slots[i]);

  ecc_fault_traffic(slots, 3000);
  ecc_check_owners(slots, "faulty words");

  // stuck cells leave their values behind, so every word is written again
  foreach (slots[i]) begin
    mem[slots[i]].clear_faults();
    for (int a = 0; a < ECC_WORDS; a++) owner[slots[i]].push_write(a, random_data(), 9'h1FF);
  end
  owners_drain();

  // sticky bits of every ECC slot and the interrupt
  tb_check(ecc_corr_model == ecc_slot_mask() && ecc_uncorr_model == ecc_slot_mask() &&
           ecc_partial_model == '0,
           $sformatf("model after faulty reads: corr %04h uncorr %04h partial %04h",
                     ecc_corr_model, ecc_uncorr_model, ecc_partial_model));
  check_ecc_status("after faulty reads");
  tb_check(irq === 1'b0, "irq with INT_EN clear");
  reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_ECC);
  wait_clk(2);
  tb_check(irq === 1'b1, "no irq from the ECC source");

  // W1C: zeros and disabled lanes clear nothing, a one clears its own bit
  reg_write(SM_REG_ECC_CORR, 32'h0);
  reg_write(SM_REG_ECC_UNCORR, 32'hFFFF, 4'b1100);
  reg_write(SM_REG_ECC_CORR, 32'h1 << slots[0]);
  reg_write(SM_REG_ECC_UNCORR, 32'h1 << slots[1]);
  check_ecc_status("after W1C of one bit each");
  reg_read(SM_REG_ECC_CORR, data);
  tb_check(data[15:0] == (ecc_slot_mask() & ~(16'h1 << slots[0])),
           $sformatf("ECC_CORR 0x%04h after clearing bit %0d", data, slots[0]));

  // the source alone: irq falls, the sticky bits stay
  reg_write(SM_REG_INT_STATUS, 32'h1 << SM_INT_ECC);
  wait_clk(2);
  tb_check(irq === 1'b0, "irq after W1C of INT_STATUS.ECC");
  check_ecc_status("after W1C of the source");

  // a corrected read raises the source again while ECC_CORR is still set
  ecc_place_faults(slots[1]);
  ecc_request(slots[1], 1, 1'b0, 1'b0);
  owners_drain();
  wait_clk(4);
  tb_check(irq === 1'b1, "no irq from a corrected read with ECC_CORR already set");
  check_ecc_status("source raised again");
  reg_write(SM_REG_INT_EN, 32'h0);

  // W1C in the cycles of a stream of corrected reads: the event wins
  ecc_clear_sticky();
  hits = ecc_w1c_same_cycle;
  for (int delay = 0; delay < 12; delay++)
    for (int source = 0; source < 2; source++) ecc_w1c_race(slots[1], 1, 8, delay, source);
  tb_check(ecc_w1c_same_cycle > hits, "no W1C met a corrected read in its own cycle");
  mem[slots[1]].clear_faults();

  ecc_clear_sticky();
  check_ecc_status("after clearing every bit");
  tb_check(ecc_corr_model == '0 && ecc_uncorr_model == '0 && !ecc_int_model,
           "model not cleared by W1C");
endtask

// ----------------------------------------------------------------------------
// Partial writes are refused, empty ones do nothing (review E5)
// ----------------------------------------------------------------------------
function automatic int ecc_spare_addr(int s);
  return (s * 5 + 3) % ECC_WORDS;
endfunction

// Spare words of every ECC slot from the fuses, spare registers empty
task automatic ecc_load_spares(ref int slots[$], input string what);
  int record = 0;
  fuse.clear();
  foreach (slots[i]) begin
    fuse.preload(record, fuse_record(slots[i], 1'b0, ecc_spare_addr(slots[i])));
    record++;
  end
  rp_por_reload(what);
  mission_spare_clear();
  foreach (slots[i]) mission_spare_load(slots[i], ecc_spare_addr(slots[i]));
endtask

task automatic test_ecc_partial_writes();
  int                 slots[$];
  bit [SM_PHYS_W-1:0] held[S][ECC_WORDS];
  bit [31:0]          data;

  ecc_slot_list(slots);
  ecc_load_spares(slots, "ECC spare words");

  // whole words first, on both ports
  foreach (slots[i]) begin
    int s = slots[i];
    ecc_owner_setup(s, 0, ECC_WORDS - 1, 60, 40);
    for (int a = 0; a < ECC_WORDS; a++) ecc_request(s, a, a % 2, 1'b1, random_data(), 9'h1FF);
  end
  owners_drain();
  foreach (slots[i])
    for (int a = 0; a < ECC_WORDS; a++) held[slots[i]][a] = mem[slots[i]].peek(a);
  tb_check(ecc_partial_model == '0, "whole-word writes reported as partial");

  // partial writes on each port, the spare word included, then reads on
  // both ports; a partial write and a read of one word in one cycle
  foreach (slots[i]) begin
    int s = slots[i];
    for (int a = 0; a < ECC_WORDS; a++)
      ecc_request(s, a, (a / 2) % 2, 1'b1, random_data(), ecc_partial_be(s));
    ecc_request(s, ecc_spare_addr(s), 1'b0, 1'b1, random_data(), ecc_partial_be(s));
    ecc_request(s, ecc_spare_addr(s), 1'b1, 1'b1, random_data(), ecc_partial_be(s));
  end
  owners_drain();
  foreach (slots[i]) begin
    int s = slots[i];
    if (slot_two_port(s)) begin
      ecc_request(s, 5, 1'b0, 1'b1, random_data(), ecc_partial_be(s));
      ecc_request(s, 5, 1'b1, 1'b0);
    end
    for (int a = 0; a < ECC_WORDS; a++)
      for (int p = 0; p <= slot_two_port(s); p++) ecc_request(s, a, p, 1'b0);
  end
  owners_drain();
  wait_clk(4);
  foreach (slots[i]) begin
    int s   = slots[i];
    int bad = 0;
    for (int a = 0; a < ECC_WORDS; a++)
      if (mem[s].peek(a) !== held[s][a]) begin
        bad++;
        if (bad <= 4)
          tb_error($sformatf("mem%0d word %0d changed by a partial write: %h, was %h", s, a,
                             mem[s].peek(a), held[s][a]));
      end
    tb_check(owner[s].partial_writes >= ECC_WORDS + 2,
             $sformatf("owner%0d made %0d partial writes", s, owner[s].partial_writes));
  end
  ecc_check_owners(slots, "partial writes", 1'b0);
  tb_check(ecc_partial_model == ecc_slot_mask() && ecc_corr_model == '0 &&
           ecc_uncorr_model == '0, $sformatf("model after partial writes: partial %04h",
                                             ecc_partial_model));
  check_ecc_status("after partial writes");
  reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_ECC);
  wait_clk(2);
  tb_check(irq === 1'b1, "no irq after partial writes");
  reg_write(SM_REG_INT_EN, 32'h0);
  ecc_clear_sticky();

  // no data lane: nothing stored and nothing reported, enables above the
  // data lanes ignored
  foreach (slots[i]) begin
    int s = slots[i];
    for (int a = 0; a < ECC_WORDS; a += 3)
      ecc_request(s, a, a % 2, 1'b1, random_data(), SM_BE_W'($urandom) & ~slot_data_lanes(s));
  end
  owners_drain();
  wait_clk(4);
  foreach (slots[i])
    for (int a = 0; a < ECC_WORDS; a++)
      if (mem[slots[i]].peek(a) !== held[slots[i]][a])
        tb_error($sformatf("mem%0d word %0d changed by a write without data lanes", slots[i], a));
  check_ecc_status("after writes without data lanes");
  tb_check(ecc_partial_model == '0 && !ecc_int_model,
           "writes without data lanes reported as partial");

  // whole words with random enables above the data lanes store the codeword
  foreach (slots[i]) begin
    int s = slots[i];
    for (int a = 0; a < ECC_WORDS; a++)
      ecc_request(s, a, a % 2, 1'b1, random_data(),
                  slot_data_lanes(s) | (SM_BE_W'($urandom) & ~slot_data_lanes(s)));
  end
  owners_drain();
  wait_clk(4);
  foreach (slots[i]) check_shadow(slots[i]);

  // random traffic with partial and empty writes on both ports
  foreach (slots[i]) begin
    owner[slots[i]].partial_pct = 30;
    owner[slots[i]].no_lane_pct = 10;
  end
  foreach (slots[i]) owner[slots[i]].traffic_en = 1'b1;
  wait_clk(2000);
  foreach (slots[i]) owner[slots[i]].traffic_en = 1'b0;
  owners_drain();
  wait_clk(4);
  foreach (slots[i]) begin
    int s = slots[i];
    check_shadow(s);
    tb_check(owner[s].no_lane_writes > 0, $sformatf("owner%0d made no empty write", s));
    owner[s].partial_pct = 0;
    owner[s].no_lane_pct = 0;
  end
  ecc_check_owners(slots, "random partial writes", 1'b0);
  check_ecc_status("after random partial writes");
  mission_spare_clear();
endtask

// ----------------------------------------------------------------------------
// Decoded backdoor reads on each port (review E3)
// ----------------------------------------------------------------------------
task automatic bd_set_addr(int s, int addr);
  reg_write(SM_REG_BD_ADDR, {12'd0, 4'(s), 2'd0, 14'(addr)});
endtask

task automatic bd_raw_write(bit [SM_PHYS_W-1:0] word);
  reg_write(SM_REG_BD_DATA0, word[31:0]);
  reg_write(SM_REG_BD_DATA1, word[63:32]);
  reg_write(SM_REG_BD_DATA2, {24'd0, word[71:64]});
  reg_write_expect(SM_REG_BD_CMD, (32'h1FF << SM_BD_BE_LSB) | (32'h1 << SM_BD_WRITE) |
                                  (32'h1 << SM_BD_GO), 1'b0, "raw backdoor write");
endtask

task automatic bd_read_data(output bit [71:0] data, output bit [31:0] flags);
  bit [31:0] word;
  reg_read(SM_REG_BD_DATA0, word);
  data[31:0] = word;
  reg_read(SM_REG_BD_DATA1, word);
  data[63:32] = word;
  reg_read(SM_REG_BD_DATA2, word);
  data[71:64] = word[7:0];
  tb_check(word[31:8] == '0, $sformatf("BD_DATA2 0x%08h above bit 7", word));
  reg_read(SM_REG_BD_FLAGS, flags);
endtask

function automatic bit [31:0] bd_decode_cmd(bit port_b);
  return (32'(port_b) << SM_BD_PORT) | (32'h1 << SM_BD_DECODE) | (32'h1 << SM_BD_GO);
endfunction

int unsigned bd_cases;

// One codeword with the given flips, written raw and read decoded
task automatic bd_decode_case(int s, int addr, bit port_b, bit [SM_DATA_W-1:0] data, int flip0,
                              int flip1);
  bit [SM_PHYS_W-1:0] word;
  bit [71:0]          seen;
  bit [31:0]          flags;
  bit [31:0]          expected_flags;
  ecc_result_t        result;
  int unsigned        reads_a;
  int unsigned        reads_b;

  word = mission_codeword(s, data);
  if (flip0 >= 0) word[flip0] = ~word[flip0];
  if (flip1 >= 0) word[flip1] = ~word[flip1];
  bd_raw_write(word);
  if ((mem[s].peek(addr) & SM_PHYS_W'(slot_data_mask(s))) !== word)
    tb_error($sformatf("mem%0d word %0d after a raw backdoor write: %h, expected %h", s, addr,
                       mem[s].peek(addr), word));

  reads_a = mem[s].reads;
  reads_b = mem[s].reads_b;
  reg_write_expect(SM_REG_BD_CMD, bd_decode_cmd(port_b), 1'b0, "decoded backdoor read");
  if (apb.last_waits > SM_DIR_LAT + 4)
    tb_error($sformatf("decoded backdoor read took %0d wait states", apb.last_waits));
  tb_check(mem[s].reads - reads_a == (port_b ? 0 : 1) && mem[s].reads_b - reads_b == port_b,
           $sformatf("mem%0d decoded read on port %s made %0d port A and %0d port B reads", s,
                     port_b ? "B" : "A", mem[s].reads - reads_a, mem[s].reads_b - reads_b));
  bd_read_data(seen, flags);

  result         = ecc_decode(slot_width(s), ecc_word_t'(ecc_macro_word(s, addr, port_b)));
  expected_flags = (32'h1 << SM_BDF_DECODED) | (32'(result.uncorrectable) << SM_BDF_UNCORR) |
                   (32'(result.corrected) << SM_BDF_CORR);
  if (seen !== 72'(result.data) || flags !== expected_flags)
    tb_error($sformatf("mem%0d port %s decode of %h (flips %0d %0d): %h flags %03h, expected %h flags %03h",
                       s, port_b ? "B" : "A", word, flip0, flip1, seen, flags, result.data,
                       expected_flags));
  bd_cases++;
endtask

// No, one and two flipped bits at every position. With all_pairs every pair
// of positions, otherwise each position with one partner drawn at random.
task automatic bd_decode_sweep(int s, bit port_b, bit all_pairs);
  int                 width = slot_width(s);
  int                 addr  = $urandom_range(slot_words(s) - 1);
  bit [SM_DATA_W-1:0] data;
  bit [71:0]          seen;
  bit [31:0]          flags;

  bd_set_addr(s, addr);
  for (int n = 0; n < 4; n++) bd_decode_case(s, addr, port_b, random_data(), -1, -1);
  for (int i = 0; i < width; i++) bd_decode_case(s, addr, port_b, random_data(), i, -1);
  for (int i = 0; i < width; i++) begin
    if (all_pairs) begin
      data = random_data();
      for (int j = i + 1; j < width; j++) bd_decode_case(s, addr, port_b, data, i, j);
    end else begin
      int j;
      do j = $urandom_range(width - 1); while (j == i);
      bd_decode_case(s, addr, port_b, random_data(), i, j);
    end
  end

  // a raw read clears the flags and returns the whole codeword
  reg_write_expect(SM_REG_BD_CMD, 32'h1 << SM_BD_GO, 1'b0, "raw backdoor read");
  bd_read_data(seen, flags);
  tb_check(flags == '0, $sformatf("BD_FLAGS 0x%08h after a raw read", flags));
  tb_check(seen == 72'(mem[s].peek(addr) & SM_PHYS_W'(slot_data_mask(s))),
           $sformatf("raw backdoor read of mem%0d: %h", s, seen));
endtask

// A refused command: PSLVERR, no macro access, BD_FLAGS kept
task automatic bd_refused(int s, bit [31:0] cmd, string what);
  int unsigned writes  = mem[s].writes;
  int unsigned reads_a = mem[s].reads;
  int unsigned reads_b = mem[s].reads_b;
  bit [31:0]   flags_before;
  reg_read(SM_REG_BD_FLAGS, flags_before);
  reg_write_expect(SM_REG_BD_CMD, cmd, 1'b1, what);
  tb_check(mem[s].writes == writes && mem[s].reads == reads_a && mem[s].reads_b == reads_b,
           $sformatf("%s: the macro was accessed", what));
  reg_check(SM_REG_BD_FLAGS, flags_before, {what, ": BD_FLAGS"});
endtask

task automatic test_ecc_backdoor_decode();
  int        single_ports = 0;
  int        expected_cases = 0;
  bit [71:0] seen;
  bit [31:0] flags;
  fault_t    f;

  reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_ECC);
  ecc_clear_sticky();
  bd_cases = 0;

  // two-port slots at read latency 1 and 2 on both ports, the first with
  // every pair of flipped bits on port B
  for (int s = 0; s < S; s++) begin
    if (!slot_ecc(s) || !slot_two_port(s)) continue;
    enter_test_mode(s);
    bd_decode_sweep(s, 1'b0, 1'b0);
    bd_decode_sweep(s, 1'b1, slot_rd_lat(s) == 1);
    expected_cases += 2 * (4 + 2 * slot_width(s)) + 2;
    if (slot_rd_lat(s) == 1)
      expected_cases += slot_width(s) * (slot_width(s) - 1) / 2 - slot_width(s);

    // port B's read path flips data bit 7, which only port B's decoder sees
    f = make_fault(FK_B_RD, s, 0, 7, .value(1'b1));
    mem[s].add_fault(f);
    bd_set_addr(s, 3);
    bd_decode_case(s, 3, 1'b0, '0, -1, -1);
    bd_decode_case(s, 3, 1'b1, '0, -1, -1);
    reg_read(SM_REG_BD_FLAGS, flags);
    tb_check(flags[SM_BDF_CORR], "port B decode of a bit flipped in port B's read path not corrected");
    mem[s].clear_faults();

    // refusals on a two-port ECC slot
    bd_refused(s, (32'h1 << SM_BD_DECODE) | (32'h1 << SM_BD_WRITE) | (32'h1 << SM_BD_GO) |
                  (32'h1FF << SM_BD_BE_LSB), "decoded read with WRITE");
    bd_refused(s, (32'h1 << SM_BD_PORT) | (32'h1 << SM_BD_GO), "raw read with PORT");
    bd_refused(s, (32'h1 << SM_BD_PORT) | (32'h1 << SM_BD_WRITE) | (32'h1 << SM_BD_GO) |
                  (32'h1FF << SM_BD_BE_LSB), "raw write with PORT");
    reg_write(SM_REG_TESTMODE, 32'd0);
    wait_status_bit(8, 1'b0, 200, "test mode off");

    // a slot in mission mode refuses the decoded read too
    bd_set_addr(s, 3);
    bd_refused(s, bd_decode_cmd(1'b0), "decoded read in mission mode");
  end

  // single-port slots on port A, PORT refused
  for (int s = 0; s < S; s++) begin
    if (!slot_ecc(s) || slot_two_port(s)) continue;
    single_ports++;
    enter_test_mode(s);
    bd_decode_sweep(s, 1'b0, 1'b0);
    expected_cases += 4 + 2 * slot_width(s);
    bd_set_addr(s, 1);
    bd_refused(s, bd_decode_cmd(1'b1), "decoded read on port B of a single-port slot");
    reg_write(SM_REG_TESTMODE, 32'd0);
    wait_status_bit(8, 1'b0, 200, "test mode off");
  end
  tb_check(single_ports > 0, "no single-port ECC slot in the table");

  // a slot without ECC refuses DECODE
  for (int s = 0; s < S; s++) begin
    if (slot_ecc(s) || !slot_two_port(s)) continue;
    enter_test_mode(s);
    bd_set_addr(s, 2);
    bd_refused(s, bd_decode_cmd(1'b0), "decoded read of a slot without ECC");
    bd_refused(s, bd_decode_cmd(1'b1), "decoded port B read of a slot without ECC");
    reg_write_expect(SM_REG_BD_CMD, 32'h1 << SM_BD_GO, 1'b0, "raw read of a slot without ECC");
    bd_read_data(seen, flags);
    tb_check(flags == '0, $sformatf("BD_FLAGS 0x%08h after a raw read of slot %0d", flags, s));
    reg_write(SM_REG_TESTMODE, 32'd0);
    wait_status_bit(8, 1'b0, 200, "test mode off");
    break;
  end

  // decoded reads set no sticky bit and raise no interrupt
  $display("decoded backdoor reads: %0d cases", bd_cases);
  tb_check(bd_cases == expected_cases, $sformatf("%0d decoded cases run, %0d planned", bd_cases,
                                                 expected_cases));
  tb_check(ecc_corr_model == '0 && ecc_uncorr_model == '0 && !ecc_int_model,
           "functional ECC events during the backdoor test");
  check_ecc_status("after decoded backdoor reads");
  reg_check(SM_REG_ECC_CORR, 32'h0, "ECC_CORR after decoded backdoor reads");
  reg_check(SM_REG_ECC_UNCORR, 32'h0, "ECC_UNCORR after decoded backdoor reads");
  reg_check(SM_REG_INT_STATUS, 32'h0, "INT_STATUS.ECC after decoded backdoor reads",
            32'h1 << SM_INT_ECC);
  tb_check(irq === 1'b0, "irq after decoded backdoor reads");
  reg_write(SM_REG_INT_EN, 32'h0);
endtask

// ----------------------------------------------------------------------------
// Registers of the ECC slots
// ----------------------------------------------------------------------------
task automatic ecc_regs_zero(string when);
  reg_check(SM_REG_ECC_CORR, 32'h0, {when, ": ECC_CORR"});
  reg_check(SM_REG_ECC_UNCORR, 32'h0, {when, ": ECC_UNCORR"});
  reg_check(SM_REG_ECC_PARTIAL, 32'h0, {when, ": ECC_PARTIAL"});
  reg_check(SM_REG_ECC_ENC_FAIL, 32'h0, {when, ": ECC_ENC_FAIL"});
  reg_check(SM_REG_BD_FLAGS, 32'h0, {when, ": BD_FLAGS"});
  reg_check(SM_REG_INT_STATUS, 32'h0, {when, ": INT_STATUS.ECC"}, 32'h1 << SM_INT_ECC);
endtask

// A corrected and an uncorrectable read of slot cu, a partial write to slot pw
task automatic ecc_make_events(int cu, int pw);
  owner[cu].push_write(20, random_data(), 9'h1FF);
  owner[cu].push_write(21, random_data(), 9'h1FF);
  owners_drain();
  ecc_flip_logical(cu, 20, 5);
  ecc_flip_logical(cu, 21, 5);
  ecc_flip_logical(cu, 21, slot_data_bits(cu) + 1);
  ecc_request(cu, 20, 1'b0, 1'b0);
  ecc_request(cu, 21, 1'b0, 1'b0);
  ecc_request(pw, 22, 1'b0, 1'b1, random_data(), ecc_partial_be(pw));
  owners_drain();
  mem[cu].clear_faults();
  wait_clk(4);
endtask

task automatic test_ecc_regs();
  int        slots[$];
  int        cu;
  int        pw;
  bit [31:0] data;
  int        ready_edge;
  int        take_edge;

  ecc_slot_list(slots);
  cu = slots[slots.size() - 1];
  pw = slots[0];
  foreach (slots[i]) ecc_owner_setup(slots[i], 0, 47);

  // identifier and geometry
  reg_check(SM_REG_ID, 32'h534D_0300, "ID");
`ifndef SM_CONFIG_REDUCED
  tb_check(ecc_slot_mask() == 16'h00C5, $sformatf("ECC slots %04h in the delivered table",
                                                 ecc_slot_mask()));
`endif
  for (int n = 0; n < S; n++) begin
    bit [31:0] expected = slot_ecc_geom_word(n);
    reg_read(slot_reg(SM_REG_GEOM, n), data);
    tb_check(data[29] == slot_ecc(n) && data == slot_geom_word(n),
             $sformatf("GEOM%0d 0x%08h, expected 0x%08h", n, data, slot_geom_word(n)));
    if (slot_ecc(n))
      tb_check(expected[6:0] == 7'(ecc_data_bits(slot_width(n))) &&
               expected[11:8] == 4'(ecc_check_bits(slot_width(n))),
               $sformatf("code size of slot %0d differs from the reference", n));
    else tb_check(expected[6:0] == 7'(slot_width(n)) && expected[11:8] == 0,
                  $sformatf("ECC_GEOM of slot %0d without ECC", n));
    reg_check(slot_reg(SM_REG_ECC_GEOM, n), expected, $sformatf("ECC_GEOM%0d", n));
    reg_write_expect(slot_reg(SM_REG_ECC_GEOM, n), ~expected, 1'b1,
                     $sformatf("write to ECC_GEOM%0d", n));
  end
  reg_write_expect(SM_REG_BD_FLAGS, 32'h103, 1'b1, "write to BD_FLAGS");

  // reset values and INT_EN bit 8, the REPAIR source of the fuse load cleared
  ecc_regs_zero("after power-on");
  reg_write(SM_REG_INT_STATUS, 32'h0FF);
  reg_check(SM_REG_INT_EN, 32'h0, "INT_EN after power-on");
  reg_write(SM_REG_INT_EN, 32'hFFFF_FFFF);
  reg_check(SM_REG_INT_EN, 32'h1FF, "INT_EN written with ones");
  reg_write(SM_REG_INT_EN, 32'h0);

  // events set the sticky bits and the source
  ecc_make_events(cu, pw);
  reg_check(SM_REG_ECC_CORR, 32'h1 << cu, "ECC_CORR after a corrected read");
  reg_check(SM_REG_ECC_UNCORR, 32'h1 << cu, "ECC_UNCORR after an uncorrectable read");
  reg_check(SM_REG_ECC_PARTIAL, 32'h1 << pw, "ECC_PARTIAL after a partial write");
  reg_check(SM_REG_INT_STATUS, 32'h1 << SM_INT_ECC, "INT_STATUS.ECC after the events",
            32'h1 << SM_INT_ECC);
  check_ecc_status("after the events");
  tb_check(irq === 1'b0, "irq with INT_EN clear");
  reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_ECC);
  wait_clk(2);
  tb_check(irq === 1'b1, "no irq with INT_EN.ECC");
  reg_write(SM_REG_INT_EN, 32'h0FF);
  wait_clk(2);
  tb_check(irq === 1'b0, "irq with only the other enables");

  // W1C by byte lane
  reg_write(SM_REG_ECC_CORR, 32'hFFFF, 4'b0000);
  reg_write(SM_REG_ECC_CORR, 32'hFFFF_FFFF & ~(32'h1 << cu));
  reg_write(SM_REG_ECC_PARTIAL, 32'h1 << pw, (pw < 8) ? 4'b1110 : 4'b1101);
  reg_write(SM_REG_INT_STATUS, 32'h1 << SM_INT_ECC, 4'b1101);
  reg_check(SM_REG_ECC_CORR, 32'h1 << cu, "ECC_CORR after W1C of other bits and no lane");
  reg_check(SM_REG_ECC_PARTIAL, 32'h1 << pw, "ECC_PARTIAL after W1C on another lane");
  reg_check(SM_REG_INT_STATUS, 32'h1 << SM_INT_ECC, "INT_STATUS.ECC after W1C on lane 0",
            32'h1 << SM_INT_ECC);
  reg_write(SM_REG_ECC_CORR, 32'h1 << cu);
  reg_write(SM_REG_ECC_UNCORR, 32'h1 << cu);
  reg_write(SM_REG_ECC_PARTIAL, 32'h1 << pw);
  reg_write(SM_REG_ECC_ENC_FAIL, 32'hFFFF);
  reg_write(SM_REG_INT_STATUS, 32'h1 << SM_INT_ECC, 4'b0010);
  ecc_regs_zero("after W1C");
  check_ecc_status("after W1C");

  // a core reset clears them
  ecc_make_events(cu, pw);
  check_ecc_status("before the core reset");
  tb_check(ecc_corr_model != '0 && ecc_partial_model != '0 && ecc_int_model,
           "no events before the core reset");
  pulse_rst(6);
  wait_clk(8);
  ecc_regs_zero("after the core reset");
  check_ecc_status("after the core reset");

  // Requests held through a second core reset are taken in the first ready
  // cycle. The read of slot cu finds one flipped cell, and its event is kept.
  foreach (slots[i]) begin
    int s = slots[i];
    owner[s].push_write(30, random_data(), 9'h1FF);
    owner[s].push_write(31, random_data(), 9'h1FF);
  end
  owners_drain();
  foreach (slots[i]) owner[slots[i]].reset_counters();
  ecc_flip_logical(cu, 30, 2);
  @(posedge clk);
  #(3.0);
  rst_n = 1'b0;
  // the ports take requests up to the macro block at the third edge
  wait_clk(5);
  foreach (slots[i]) begin
    int s = slots[i];
    ecc_request(s, 30, 1'b0, 1'b0);
    ecc_request(s, 31, 1'b0, 1'b1, random_data(), 9'h1FF);
    if (slot_two_port(s)) ecc_request(s, 30, 1'b1, 1'b0);
  end
  wait_clk(3);
  #(5.0);
  rst_n = 1'b1;
  ready_edge = -1;
  take_edge  = -1;
  for (int e = 1; e <= 12; e++) begin
    @(posedge clk);
    if (ready_edge < 0 && func_ready[cu] === 1'b1) ready_edge = e;
    if (take_edge < 0 && func_req[cu] === 1'b1 && func_ready[cu] === 1'b1) take_edge = e;
  end
  tb_check(ready_edge == 5 && take_edge == 5,
           $sformatf("slot %0d ready first seen at edge %0d after rst_n, request taken at %0d",
                     cu, ready_edge, take_edge));
  owners_drain();
  wait_clk(4);
  mem[cu].clear_faults();
  foreach (slots[i]) tb_check(owner[slots[i]].mismatches == 0,
                              $sformatf("owner%0d reads wrong after the core reset", slots[i]));
  tb_check(owner[cu].corrected_on[0] > 0, "first read after the core reset not corrected");
  reg_check(SM_REG_ECC_CORR, 32'h1 << cu, "ECC_CORR from the first read after the core reset");
  reg_check(SM_REG_ECC_UNCORR, 32'h0, "ECC_UNCORR after the first reads");
  reg_check(SM_REG_INT_STATUS, 32'h1 << SM_INT_ECC, "INT_STATUS.ECC from the first read",
            32'h1 << SM_INT_ECC);
  check_ecc_status("after the first reads");
  ecc_clear_sticky();
endtask

// ----------------------------------------------------------------------------
// Spare column on a check bit and spare words through the codec
// ----------------------------------------------------------------------------
// Column of each ECC slot: a check bit, the top check bit, or data bit 0
function automatic int ecc_spare_column(int s, int index);
  int k = slot_data_bits(s);
  case (index % 4)
    0:       return k + 3;
    1:       return slot_width(s) - 1;
    2:       return 0;
    default: return k + 1;
  endcase
endfunction

task automatic test_ecc_spare_decode();
  int slots[$];
  int record;
  int spares[S][2];

  ecc_slot_list(slots);
  fuse.clear();
  record = 0;
  foreach (slots[i]) begin
    int s = slots[i];
    spares[s][0] = 3 + 2 * i;
    spares[s][1] = (i == 0) ? slot_words(s) - 1 : ECC_WORDS - 1 - i;
    fuse.preload(record, fuse_record(s, 1'b1, ecc_spare_column(s, i)));
    fuse.preload(record + 1, fuse_record(s, 1'b0, spares[s][0]));
    fuse.preload(record + 2, fuse_record(s, 1'b0, spares[s][1]));
    record += 3;
  end
  rp_por_reload("ECC spare column and words");
  mission_spare_clear();
  foreach (slots[i]) begin
    int s = slots[i];
    mission_col[s] = ecc_spare_column(s, i);
    mission_spare_load(s, spares[s][0]);
    mission_spare_load(s, spares[s][1]);
    ecc_owner_setup(s, 0, ECC_WORDS - 1, 70, 25);
    for (int a = 0; a < ECC_WORDS; a++) ecc_request(s, a, a % 2, 1'b1, random_data(), 9'h1FF);
    ecc_request(s, spares[s][1], 1'b0, 1'b1, random_data(), 9'h1FF);
  end
  owners_drain();
  foreach (slots[i]) check_shadow(slots[i]);

  // the repaired column stuck in every word, the spare words' macro words
  // broken beyond correction, single and double faults elsewhere
  foreach (slots[i]) begin
    int s = slots[i];
    ecc_place_faults(s);
    for (int a = 0; a < ECC_WORDS; a++)
      mem[s].add_fault(make_fault(FK_SAF, s, a, mission_col[s], .value(1'($urandom))));
    for (int n = 0; n < 2; n++) begin
      int a = spares[s][n];
      ecc_flip_logical(s, a, 1);
      ecc_flip_logical(s, a, slot_data_bits(s) + 2);
      ecc_flip_logical(s, a, slot_width(s) - 1);
    end
  end

  ecc_fault_traffic(slots, 3000);
  foreach (slots[i]) begin
    int s = slots[i];
    ecc_request(s, spares[s][1], 1'b0, 1'b0);
    if (slot_two_port(s)) ecc_request(s, spares[s][1], 1'b1, 1'b0);
  end
  owners_drain();
  wait_clk(4);
  ecc_check_owners(slots, "spare column and words");
  check_ecc_status("after reads through the repair");
  foreach (slots[i]) begin
    mem[slots[i]].clear_faults();
    mission_col[slots[i]] = -1;
  end
  mission_spare_clear();
endtask

// ----------------------------------------------------------------------------
// Dispatcher
// ----------------------------------------------------------------------------
task automatic run_ecc_mission_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ecc_mission_faults":  test_ecc_mission_faults();
    "ecc_partial_writes":  test_ecc_partial_writes();
    "ecc_backdoor_decode": test_ecc_backdoor_decode();
    "ecc_regs":            test_ecc_regs();
    "ecc_spare_decode":    test_ecc_spare_decode();
    default:               found = 1'b0;
  endcase
endtask
