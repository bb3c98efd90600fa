// ============================================================================
// tests_mission.svh : mission traffic through the collars
// ============================================================================

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------
function automatic bit [SM_PHYS_W-1:0] spare_column(int slot);
  bit [SM_PHYS_W-1:0] column = '0;
  column[slot_width(slot)] = 1'b1;
  return column;
endfunction

function automatic bit [SM_DATA_W-1:0] random_data();
  bit [SM_DATA_W-1:0] data;
  for (int k = 0; k < SM_DATA_W; k += 32) data = (data << 32) | SM_DATA_W'($urandom);
  return data;
endfunction

// Every owner compared the data of at least min_reads reads against words
// it had written
task automatic check_owner_activity(bit [15:0] slots, int min_reads);
  for (int s = 0; s < S; s++)
    if (slots[s]) begin
      if (owner[s].reads_compared < min_reads)
        tb_error($sformatf("owner%0d compared only %0d reads of %0d", s,
                           owner[s].reads_compared, owner[s].reads_checked));
      if (owner[s].writes == 0) tb_error($sformatf("owner%0d wrote nothing", s));
    end
endtask

// Spare column of a range of words, one bit a word
bit mission_spare[int];

task automatic snapshot_spare(int slot, int lo, int hi);
  for (int a = lo; a <= hi; a++)
    mission_spare[slot * 16384 + a] = mem[slot].peek(a)[slot_width(slot)];
endtask

task automatic check_spare(int slot, int lo, int hi);
  for (int a = lo; a <= hi; a++)
    if (mem[slot].peek(a)[slot_width(slot)] !== mission_spare[slot * 16384 + a])
      tb_error($sformatf("mem%0d spare column of word %0d changed by mission traffic", slot, a));
endtask

// ----------------------------------------------------------------------------
// Random traffic on every slot, both port types
// ----------------------------------------------------------------------------
task automatic test_mission_traffic();
  for (int s = 0; s < S; s++) begin
    sm_tb_cfg_pkg::sm_traffic_cfg traffic;
    int                           span;
    traffic = new(s);
    span    = (slot_words(s) < 48 ? slot_words(s) : 48) - 1;
    if (traffic.randomize() with {rate_pct inside {[30:90]}; write_pct == 50; addr_lo == 0;
                                   addr_span == span;} == 0)
      tb_error($sformatf("mem%0d traffic constraints cannot be met", s));
    traffic.apply();
    snapshot_spare(s, owner[s].addr_lo, owner[s].addr_hi);
  end
  owners_traffic('1, 1'b1);
  wait_clk(3000);
  owners_traffic('1, 1'b0);
  owners_drain();
  wait_clk(4);

  for (int s = 0; s < S; s++) begin
    check_shadow(s);
    check_spare(s, owner[s].addr_lo, owner[s].addr_hi);
    if (mem[s].bad_accesses != 0) tb_error($sformatf("mem%0d saw bad accesses", s));
    if (slot_ecc(s) && owner[s].predicted_reads < 100)
      tb_error($sformatf("owner%0d decoded only %0d reads", s, owner[s].predicted_reads));
  end
  check_owner_activity('1, 100);
  check_ecc_status("after mission traffic");
endtask

// ----------------------------------------------------------------------------
// Every byte-enable pattern of every slot, read back and checked in the macro
// ----------------------------------------------------------------------------
// An ECC slot stores the codeword when every data lane is set, whatever the
// lanes above them, and leaves the word alone otherwise. Its patterns cover
// all nine enables.
function automatic bit [SM_PHYS_W-1:0] mission_be_expected(int s, bit [SM_PHYS_W-1:0] old_word,
                                                           bit [SM_DATA_W-1:0] data,
                                                           bit [SM_BE_W-1:0] be);
  bit [SM_PHYS_W-1:0] word_mask = SM_PHYS_W'(slot_data_mask(s));
  if (!slot_ecc(s)) return (old_word & ~be_to_mask(s, be)) | (SM_PHYS_W'(data) & be_to_mask(s, be));
  if (ecc_write_kind(s, be) != ECC_WRITE_WHOLE) return old_word;
  return (old_word & ~word_mask) | mission_codeword(s, data);
endfunction

task automatic test_mission_byte_enables();
  for (int s = 0; s < S; s++) begin
    int                 bytes    = slot_ecc(s) ? SM_BE_W : (slot_width(s) + 7) / 8;
    int                 patterns = 1 << bytes;
    int                 base     = $urandom_range(slot_words(s) - 1);
    bit [SM_PHYS_W-1:0] old_word;
    bit [SM_PHYS_W-1:0] expected;
    bit [SM_DATA_W-1:0] data;

    for (int p = 0; p < patterns; p++) begin
      int addr = (base + p) % slot_words(s);
      old_word = mem[s].peek(addr);
      data   = random_data();
      // the read follows the write, as port B would otherwise read the old word
      owner[s].push_write(addr, data, 9'(p));
      owners_drain();
      owner[s].push_read(addr);
      owners_drain();
      expected = mission_be_expected(s, old_word, data, 9'(p));
      if (mem[s].peek(addr) !== expected)
        tb_error($sformatf("mem%0d word %0d after a write with byte enables %03h: %h, expected %h",
                           s, addr, p, mem[s].peek(addr), expected));
    end
    check_shadow(s);
    check_owner_activity(16'h1 << s, patterns - 1);
    if (slot_ecc(s))
      tb_check(owner[s].partial_writes > 0 && ecc_partial_model[s],
               $sformatf("mem%0d: %0d partial writes, ECC_PARTIAL model %b", s,
                         owner[s].partial_writes, ecc_partial_model[s]));
  end
  check_ecc_status("after every byte-enable pattern");
endtask

// ----------------------------------------------------------------------------
// Same-address write and read on two-port slots return the old data
// ----------------------------------------------------------------------------
task automatic test_mission_two_port_collision();
  for (int s = 0; s < S; s++) begin
    if (!slot_two_port(s)) continue;
    for (int k = 0; k < 20; k++) begin
      int addr = $urandom_range(slot_words(s) - 1);
      owner[s].push_write(addr, random_data(), 9'h1FF);
      owners_drain();
      // both ports issue in the same cycle from the directed queue
      // a whole word on an ECC slot, which refuses any other write
      owner[s].push_write(addr, random_data(), slot_ecc(s) ? 9'h1FF : 9'($urandom));
      owner[s].push_read(addr);
      owners_drain();
      owner[s].push_read(addr);
      owners_drain();
    end
    check_shadow(s);
  end
endtask

// ----------------------------------------------------------------------------
// Functional ports not ready while a slot is in test mode
// ----------------------------------------------------------------------------
task automatic probe_in_test(int slot);
  owner_req_t probe;
  bit [31:0]  status;
  int         count;

  owner[slot].reset_counters();
  owner[slot].traffic_en = 1'b1;
  owner[slot].rate_pct   = 60;
  wait_clk(50);
  reg_write(SM_REG_TESTMODE, {23'd0, 1'b1, 4'd0, 4'(slot)});

  // wait for the acknowledgement
  count = 0;
  while (owner[slot].qstate != Q_ACKED && count < 500) begin
    wait_clk(1);
    count++;
  end
  if (owner[slot].qstate != Q_ACKED)
    tb_error($sformatf("slot %0d test-mode request not acknowledged", slot));
  wait_clk(6);
  reg_read(SM_REG_STATUS, status);
  if (!status[8]) tb_error($sformatf("slot %0d in test mode but TESTMODE_ACTIVE is 0", slot));

  // a request held high while in test mode must not be taken
  probe.port_b  = 1'b0;
  probe.we      = 1'b1;
  probe.addr    = 0;
  probe.data    = random_data();
  probe.be      = 9'h1FF;
  probe.anytime = 1'b1;
  owner[slot].directed.push_back(probe);
  if (slot_two_port(slot)) begin
    probe.port_b = 1'b1;
    probe.we     = 1'b0;
    owner[slot].directed.push_back(probe);
  end
  wait_clk(40);
  if (owner[slot].directed.size() == 0)
    tb_error($sformatf("slot %0d probe was accepted in test mode", slot));

  // back to mission mode, the probe then completes
  reg_write(SM_REG_TESTMODE, {23'd0, 1'b0, 4'd0, 4'(slot)});
  wait_clk(40);
  if (owner[slot].directed.size() != 0)
    tb_error($sformatf("slot %0d probe not accepted after test mode ended", slot));
  reg_read(SM_REG_STATUS, status);
  if (status[8]) tb_error("TESTMODE_ACTIVE still set after EN=0");
  owner[slot].traffic_en = 1'b0;
  owners_drain();
  if (owner[slot].acks == 0) tb_error($sformatf("slot %0d owner never acknowledged", slot));
endtask

task automatic test_mission_not_ready_in_test();
  // the functional ports are held until the fuse load has ended
  wait_fuse_load();
  // single-port latency 2, two-port latency 1, two-port latency 2
  probe_in_test(0);
  probe_in_test(2);
  probe_in_test(11);
  probe_in_test(12);
endtask

// ----------------------------------------------------------------------------
// Traffic goes on in the slots that a run leaves in mission mode
// ----------------------------------------------------------------------------
task automatic test_mission_during_run();
  bit [15:0] tested = 16'h0210;   // slots 4 and 9
  bit        ok;

  for (int s = 0; s < S; s++) begin
    owner[s].addr_hi = (slot_words(s) < 32 ? slot_words(s) : 32) - 1;
    owner[s].reset_counters();
  end
  set_slots(tested);
  set_window(0, 31);
  reg_write(SM_REG_MODE, mode_word(1'b1, SM_ALGO_MARCHC, 1'b0));
  owners_traffic('1, 1'b1);
  wait_clk(20);
  start_run();
  wait_done(200000, ok);
  wait_clk(20);
  owners_traffic('1, 1'b0);
  owners_drain();
  if (!run_pass) tb_error("March C- over slots 4 and 9 did not pass");
  for (int s = 0; s < S; s++) begin
    if (tested[s]) begin
      if (owner[s].acks == 0) tb_error($sformatf("owner%0d never quiesced", s));
    end else begin
      check_shadow(s);
      if (owner[s].quiesce_reqs != 0) tb_error($sformatf("owner%0d quiesced but not enabled", s));
    end
  end
  check_owner_activity(~tested, 20);
endtask

// ----------------------------------------------------------------------------
// Fault semantics of the macro model itself, no DUT access
// ----------------------------------------------------------------------------
function automatic fault_t make_fault(fault_kind_e kind, int slot, int addr, int bit_idx,
                                     int aggr_addr = 0, int aggr_bit = 0, bit value = 1'b0,
                                     bit value2 = 1'b0, int delay = 0);
  fault_t f;
  f.kind      = kind;
  f.slot      = slot;
  f.addr      = addr;
  f.bit_idx   = bit_idx;
  f.aggr_addr = aggr_addr;
  f.aggr_bit  = aggr_bit;
  f.value     = value;
  f.value2    = value2;
  f.delay     = delay;
  return f;
endfunction

task automatic test_env_mem_faults();
  localparam int M = 12;
  sm_mem_store        store = mem[M];
  bit [SM_PHYS_W-1:0] full  = slot_phys_mask(M);
  bit [SM_PHYS_W-1:0] word;

  store.clear_faults();

  // stuck-at, including the spare column
  store.add_fault(make_fault(FK_SAF, M, 5, 3, .value(1'b1)));
  store.add_fault(make_fault(FK_SAF, M, 5, 12, .value(1'b0)));
  store.write(5, '0, full);
  tb_check_eq(store.read(5), 13'h0008, "SAF1 bit 3");
  store.write(5, full, full);
  tb_check_eq(store.read(5), 13'h0FFF, "SAF0 spare column");

  // transitions up and down
  store.add_fault(make_fault(FK_TF, M, 6, 0, .value(1'b1)));
  store.write(6, '0, full);
  store.write(6, full, full);
  tb_check_eq(store.read(6), 13'h1FFE, "TF up");
  store.add_fault(make_fault(FK_TF, M, 7, 1, .value(1'b0)));
  store.write(7, full, full);
  store.write(7, '0, full);
  tb_check_eq(store.read(7), 13'h0002, "TF down");

  // address decoder: 8 lands on 9
  store.write(9, '0, full);
  store.add_fault(make_fault(FK_AF, M, 8, 0, .aggr_addr(9)));
  store.write(8, 13'h0ABC, full);
  tb_check_eq(store.peek(9), 13'h0ABC, "AF write target");
  tb_check_eq(store.read(8), 13'h0ABC, "AF read target");

  // inversion coupling on a rising aggressor, other word
  store.write(10, '0, full);
  store.write(11, '0, full);
  store.add_fault(make_fault(FK_CFIN, M, 11, 4, .aggr_addr(10), .aggr_bit(2), .value(1'b1)));
  store.write(10, 13'h0004, full);
  tb_check_eq(store.read(11), 13'h0010, "CFin on the rise");
  store.write(10, 13'h0004, full);
  tb_check_eq(store.read(11), 13'h0010, "CFin without a transition");
  store.write(10, 13'h0000, full);
  tb_check_eq(store.read(11), 13'h0010, "CFin on the other edge");
  store.write(10, 13'h0004, 13'h0001);
  tb_check_eq(store.read(11), 13'h0010, "CFin from a masked bit");
  store.write(10, 13'h0004, full);
  tb_check_eq(store.read(11), 13'h0000, "CFin second rise");

  // idempotent coupling inside one word, falling aggressor forces 1
  store.add_fault(make_fault(FK_CFID, M, 12, 5, .aggr_addr(12), .aggr_bit(0), .value(1'b0),
                             .value2(1'b1)));
  store.write(12, 13'h0001, full);
  tb_check_eq(store.read(12), 13'h0001, "CFid before the fall");
  store.write(12, 13'h0000, full);
  tb_check_eq(store.read(12), 13'h0020, "CFid same word");

  // retention
  store.add_fault(make_fault(FK_DRF, M, 13, 1, .value(1'b1), .delay(20)));
  store.write(13, 13'h0002, full);
  wait_clk(5);
  tb_check_eq(store.read(13), 13'h0002, "DRF before the delay");
  wait_clk(20);
  tb_check_eq(store.read(13), 13'h0000, "DRF after the delay");
  store.write(13, 13'h0002, full);
  wait_clk(10);
  store.write(13, 13'h0001, 13'h0001);
  wait_clk(15);
  tb_check_eq(store.read(13), 13'h0001, "DRF counts writes of the victim bit only");
  store.write(13, 13'h0002, full);
  wait_clk(10);
  store.write(13, 13'h0002, 13'h0002);
  wait_clk(15);
  tb_check_eq(store.read(13), 13'h0002, "DRF rewritten bit kept");

  // masked write keeps the other bits
  store.write(20, 13'h1555, full);
  store.write(20, 13'h0AAA, 13'h00F0);
  tb_check_eq(store.read(20), 13'h15A5, "masked write");
  store.clear_faults();

  // port faults of a two-port macro (slot 14, 18 bits and the spare column)
  store = mem[14];
  full  = slot_phys_mask(14);
  store.clear_faults();
  store.write(3, '0, full);
  store.write(4, '0, full);
  store.add_fault(make_fault(FK_B_AF, 14, 3, 0, .aggr_addr(4)));
  store.write(3, 19'h1_2345, full, 1'b1);
  tb_check_eq(store.read(4), 19'h1_2345, "port-B decoder write target");
  tb_check_eq(store.read(3), 19'h0_0000, "port-B decoder leaves port A alone");
  tb_check_eq(store.read(3, 1'b1), 19'h1_2345, "port-B decoder read target");
  store.add_fault(make_fault(FK_B_RD, 14, 0, 7, .value(1'b1)));
  store.write(5, '0, full);
  tb_check_eq(store.read(5, 1'b1), 19'h0_0080, "port-B read path stuck at 1");
  tb_check_eq(store.read(5), 19'h0_0000, "port-A read path unaffected");
  store.add_fault(make_fault(FK_B_WD, 14, 0, 18, .value(1'b0)));
  store.write(6, full, full, 1'b1);
  tb_check_eq(store.read(6), 19'h3_FFFF, "port-B write driver stuck at 0 on the spare column");
  store.write(6, '0, 19'h0_00FF, 1'b1);
  store.write(6, full, 19'h0_00FF);
  tb_check_eq(store.read(6), 19'h3_FFFF, "port-B write driver outside the mask");
  store.write(7, full, full);
  tb_check_eq(store.read(7), full, "port-A write driver unaffected");
  store.clear_faults();
endtask

// ----------------------------------------------------------------------------
// Dispatcher
// ----------------------------------------------------------------------------
task automatic run_mission_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "mission_traffic":            test_mission_traffic();
    "mission_random_start":       test_mission_traffic();
    "mission_byte_enables":       test_mission_byte_enables();
    "mission_two_port_collision": test_mission_two_port_collision();
    "mission_not_ready_in_test":  test_mission_not_ready_in_test();
    "mission_during_run":         test_mission_during_run();
    "env_mem_faults":             test_env_mem_faults();
    default:                      found = 1'b0;
  endcase
endtask
