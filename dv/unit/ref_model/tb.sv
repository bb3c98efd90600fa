// ============================================================================
// tb.sv : hand-worked cases of the March reference model
// ============================================================================
module tb;
  import sm_fault_pkg::*;
  import sm_ref_pkg::*;
  import sm_ref_te_pkg::*;
  import sm_ref_ecc_pkg::*;

`include "sm_defs.vh"

  int passed;
  int failed;

  // ==========================================================================
  // Checking
  // ==========================================================================
  function automatic void check(bit cond, string what);
    if (cond) begin
      passed++;
      $display("  ok   %s", what);
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  function automatic fault_t make_fault(fault_kind_e kind, int slot, int addr, int bit_idx,
                                        int aggr_addr, int aggr_bit, bit value, bit value2,
                                        int delay);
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

  function automatic sm_ref_cfg one_slot(int slot);
    sm_ref_cfg c;
    c = new();
    foreach (c.enable[n]) c.enable[n] = (n == slot);
    c.log_en = 1'b1;
    return c;
  endfunction

  // Slot 0 as a 4-word, 8-bit memory without scramble, cleared
  function automatic sm_ref_model tiny_model(int words = 4, int fold_log2 = 0);
    sm_ref_model m;
    m = new();
    m.set_geometry(0, words, 8, fold_log2, 0, 1'b0);
    m.mem[0].fill('0);
    return m;
  endfunction

  // Records as (address, bit, element, operation, pair)
  function automatic void expect_recs(sm_ref_model m, int addr[$], int bit_idx[$], int elem[$],
                                      longint ops[$], bit pair[$], string tag);
    check(m.recs.size() == addr.size(),
          $sformatf("%s: %0d records, expected %0d", tag, m.recs.size(), addr.size()));
    foreach (m.recs[i]) begin
      if (i >= addr.size()) break;
      check(m.recs[i].addr == addr[i] && m.recs[i].bit_idx == bit_idx[i] &&
            m.recs[i].elem == elem[i] && m.recs[i].op_seq == ops[i] &&
            m.recs[i].pair == pair[i],
            $sformatf("%s: record %0d is %s at operation %0d", tag, i, rec_str(m.recs[i]),
                      m.recs[i].op_seq));
    end
  endfunction

  function automatic void cpl_march_c(ref bit [31:0] prog[$]);
    prog.delete();
    prog.push_back(uc_elem("up cpl w0"));
    prog.push_back(uc_elem("up cpl r0 w1"));
    prog.push_back(uc_elem("up cpl r1 w0"));
    prog.push_back(uc_elem("down cpl r0 w1"));
    prog.push_back(uc_elem("down cpl r1 w0"));
    prog.push_back(uc_elem("up cpl r0"));
  endfunction

  // ==========================================================================
  // Faults
  // ==========================================================================
  // Operation numbers below count from 0 over the whole run. March C- on
  // four words issues w0 at 0-3, then (r,w) pairs of two operations per word
  // from 4 (element 1), 12 (element 2), 20 (element 3, descending) and 28
  // (element 4, descending), and r0 at 36-39.
  task automatic test_faults();
    sm_ref_model m;
    sm_ref_cfg   c;
    bit [31:0]   prog[$];

    // Stuck-at 1 at word 2 bit 3: r0 fails at 8 (elem 1), 22 (elem 3), 38
    m = tiny_model();
    m.add_fault(make_fault(FK_SAF, 0, 2, 3, 0, 0, 1'b1, 1'b0, 0));
    c = one_slot(0);
    c.algo = SM_ALGO_MARCHC;
    m.run(c);
    expect_recs(m, '{2, 2, 2}, '{3, 3, 3}, '{1, 3, 5}, '{8, 22, 38}, '{0, 0, 0}, "stuck-at");
    if (m.recs.size() > 0) begin
      check(!m.recs[0].multi && m.recs[0].phase == 0 && m.recs[0].mem == 0,
            "stuck-at: single bit, phase 0, memory 0");
      check(rec_word0(m.recs[0]) == 32'h8400_C002 && rec_word1(m.recs[0]) == 32'h0,
            $sformatf("stuck-at: record words %08h %08h", rec_word0(m.recs[0]),
                      rec_word1(m.recs[0])));
    end
    check(m.fail_cnt[0] == 3 && m.slot_fail == 16'h0001 && !m.pass, "stuck-at: counters");
    check(m.sessions.size() == 1 && m.sessions[0].issue_cycles == 40 &&
          m.sessions[0].bound == 10 * 4 * 1 + 8 * 6 + 32, m.session_str(0));

    // Address decoder, MATS+: word 1 reaches word 2. w1 through word 1 (op 7)
    // fails r0 at word 2 (op 8), and w0 at word 2 (op 15) fails r1 at word 1
    // (op 16), every bit of the 9-bit word
    m = tiny_model();
    m.add_fault(make_fault(FK_AF, 0, 1, 0, 2, 0, 1'b0, 1'b0, 0));
    c = one_slot(0);
    c.algo = SM_ALGO_MATS;
    m.run(c);
    expect_recs(m, '{2, 1}, '{0, 0}, '{1, 2}, '{8, 16}, '{0, 0}, "address decoder");
    check(m.recs.size() == 2 && m.recs[0].multi && m.recs[1].multi, "address decoder: multi-bit");

    // Inversion coupling inside word 1, bit 0 rising inverts bit 5: w1 at
    // op 7 and op 25 leaves bit 5 at 0, caught by r1 at 14 and 32
    m = tiny_model();
    m.add_fault(make_fault(FK_CFIN, 0, 1, 5, 1, 0, 1'b1, 1'b0, 0));
    c = one_slot(0);
    c.algo = SM_ALGO_MARCHC;
    m.run(c);
    expect_recs(m, '{1, 1}, '{5, 5}, '{2, 4}, '{14, 32}, '{0, 0}, "inversion coupling");

    // Idempotent coupling, word 0 bit 7 falling forces word 3 bit 4 to 1.
    // The fall at op 13 meets word 3 already at 1. The fall at op 35 comes
    // after word 3 was cleared at op 29, so r0 at op 39 fails.
    m = tiny_model();
    m.add_fault(make_fault(FK_CFID, 0, 3, 4, 0, 7, 1'b0, 1'b1, 0));
    c = one_slot(0);
    c.algo = SM_ALGO_MARCHC;
    m.run(c);
    expect_recs(m, '{3}, '{4}, '{5}, '{39}, '{0}, "idempotent coupling");

    // Transition fault on the spare column (bit 8) of word 3, no fall: w0 at
    // op 19 leaves a 1, caught by r0 at op 20 (element 3 starts at word 3)
    // and op 39. Only a raw test compares the spare column of an unrepaired
    // memory.
    m = tiny_model();
    m.add_fault(make_fault(FK_TF, 0, 3, 8, 0, 0, 1'b0, 1'b0, 0));
    c = one_slot(0);
    c.algo = SM_ALGO_MARCHC;
    c.raw  = 1'b1;
    m.run(c);
    expect_recs(m, '{3, 3}, '{8, 8}, '{3, 5}, '{20, 39}, '{0, 0}, "transition");

    // Complement pairs on 4 words: step 0 is word 0 then word 3. A rising
    // word 0 forces word 3 to 1 before r0 of word 3 in the same step, at
    // op 6 (element 1) and op 26 (element 3, step 0 comes last).
    cpl_march_c(prog);
    m = tiny_model();
    m.add_fault(make_fault(FK_CFID, 0, 3, 6, 0, 6, 1'b1, 1'b1, 0));
    c = one_slot(0);
    c.set_program(prog);
    m.run(c);
    expect_recs(m, '{3, 3}, '{6, 6}, '{1, 3}, '{6, 26}, '{1, 1}, "pair coupling 0 to 3, rise forces 1");

    // Rising word 0 forcing 0 meets word 3 at 0 every time
    m = tiny_model();
    m.add_fault(make_fault(FK_CFID, 0, 3, 6, 0, 6, 1'b1, 1'b0, 0));
    m.run(c);
    check(m.recs.size() == 0, "pair coupling 0 to 3, rise forces 0: not sensitized");

    // Word 3 rising at op 7 and op 27 forces word 0 to 0 after its w1, seen
    // by r1 of word 0 in the next element at op 12 and op 32
    m = tiny_model();
    m.add_fault(make_fault(FK_CFID, 0, 0, 6, 3, 6, 1'b1, 1'b0, 0));
    m.run(c);
    expect_recs(m, '{0, 0}, '{6, 6}, '{2, 4}, '{12, 32}, '{0, 0}, "pair coupling 3 to 0, rise forces 0");

    // Retention: word 0 is written at op 0 and read back after the other
    // three writes and the pause, P + 4 issue cycles later plus at most 8
    // cycles for each of two element gaps. A delay of at most P + 4 decays
    // for certain, one above P + 20 cannot, and one between is undecided.
    prog.delete();
    prog.push_back(uc_elem("up col w1"));
    prog.push_back(uc_elem("pause"));
    prog.push_back(uc_elem("up col r1"));
    for (int t = 0; t < 3; t++) begin
      int pause[3] = '{100, 10, 10};
      int delay[3] = '{50, 50, 20};
      m = tiny_model();
      m.add_fault(make_fault(FK_DRF, 0, 0, 2, 0, 0, 1'b1, 1'b0, delay[t]));
      c = one_slot(0);
      c.set_program(prog);
      c.pause = pause[t];
      m.run(c);
      check(m.recs.size() == (t == 0) && m.uncertain_retention() == (t == 2),
            $sformatf("retention pause %0d delay %0d: %0d records, %0d undecided", pause[t],
                      delay[t], m.recs.size(), m.uncertain_retention()));
      check(m.sessions[0].issue_cycles == 8 + pause[t], m.session_str(0));
    end

    // No fault, slot 9 (100 words, 24 bits), every background: 4 plus 25
    // walking passes, 10 operations a word each
    m = new();
    c = one_slot(9);
    c.algo  = SM_ALGO_MARCHC;
    c.bgsel = 5'h1F;
    m.run(c);
    check(m.recs.size() == 0 && m.pass, "fault-free: pass");
    check(m.sessions[0].backgrounds == 29 && m.sessions[0].elements == 6 * 29 &&
          m.sessions[0].issue_cycles == 10 * 100 * 29, m.session_str(0));
  endtask

  // ==========================================================================
  // Address sweeps
  // ==========================================================================
  // Phase-0 accesses of one element in issue order, as address*10 + pair
  typedef int order_t[$];

  function automatic order_t phase0_order(sm_ref_model m, int slot, int elem);
    order_t order;
    foreach (m.trace[i])
      if (m.trace[i].slot == slot && m.trace[i].elem == elem && m.trace[i].phase == 0)
        order.push_back(m.trace[i].addr * 10 + m.trace[i].pair);
    return order;
  endfunction

  task automatic test_sweeps();
    sm_ref_model m;
    sm_ref_cfg   c;
    bit [31:0]   prog[$];
    int          got[$];
    int          expected[$];
    order_t      orders[4];
    order_t      order;

    // Complement pairs, 5 and 3 words in one session (N = 5, three steps).
    // The 3-word memory skips step 2 and the pair half of step 1, and the
    // pair half of step 2 is not issued.
    m = new();
    m.set_geometry(0, 5, 8, 0, 0, 1'b0);
    m.set_geometry(1, 3, 8, 0, 0, 1'b0);
    m.mem[0].fill('0);
    m.mem[1].fill('0);
    c = one_slot(0);
    c.enable[1] = 1'b1;
    c.parallel  = 1'b1;
    prog.delete();
    prog.push_back(uc_elem("up cpl r1 w1"));
    prog.push_back(uc_elem("down cpl r1"));
    c.set_program(prog);
    m.trace_en = 1'b1;
    m.run(c);
    check(m.sessions.size() == 1 && m.sessions[0].members == 16'h0003 &&
          m.sessions[0].issue_cycles == 5 * 2 + 5, m.session_str(0));
    orders[0] = '{0, 41, 10, 31, 20};
    orders[1] = '{20, 10, 31, 0, 41};
    orders[2] = '{0, 21, 10};
    orders[3] = '{10, 0, 21};
    for (int s = 0; s < 2; s++)
      for (int e = 0; e < 2; e++) begin
        order = phase0_order(m, s, e);
        check(order == orders[2 * s + e],
              $sformatf("complement slot%0d element %0d order %p, expected %p", s, e, order,
                        orders[2 * s + e]));
      end

    // Cleared words fail every r1 of element 0 and none of element 1.
    // Records as memory*100 + address*10 + pair, memories ascending within
    // one operation.
    got.delete();
    foreach (m.recs[i]) got.push_back(m.recs[i].mem * 100 + m.recs[i].addr * 10 + m.recs[i].pair);
    expected = '{0, 100, 41, 121, 10, 110, 31, 20};
    check(got == expected, $sformatf("complement records %p", got));

    // Complement with window [1, 3] on 5 words: step 0 costs its cycles
    m = tiny_model(5);
    c = one_slot(0);
    prog.delete();
    prog.push_back(uc_elem("up cpl w0"));
    c.set_program(prog);
    c.addr_lo  = 1;
    c.addr_hi  = 3;
    m.trace_en = 1'b1;
    m.run(c);
    got.delete();
    foreach (m.trace[i]) got.push_back(m.trace[i].addr);
    expected = '{1, 3, 2};
    check(got == expected && m.sessions[0].issue_cycles == 5,
          $sformatf("complement window %p, %0d cycles", got, m.sessions[0].issue_cycles));

    // Fast row, 10 words, fold 4: columns 0-3, rows while r*4 + c <= 9.
    // ADDR_HI 8 skips word 9 without shortening the sweep.
    m = tiny_model(10, 2);
    c = one_slot(0);
    prog.delete();
    prog.push_back(uc_elem("up row w0"));
    prog.push_back(uc_elem("down row r0"));
    c.set_program(prog);
    c.addr_hi  = 8;
    m.trace_en = 1'b1;
    m.run(c);
    got.delete();
    foreach (m.trace[i]) got.push_back(m.trace[i].addr);
    expected = '{0, 4, 8, 1, 5, 2, 6, 3, 7, 7, 3, 6, 2, 5, 1, 8, 4, 0};
    check(got == expected && m.sessions[0].issue_cycles == 20,
          $sformatf("fast row order %p, %0d cycles", got, m.sessions[0].issue_cycles));

    // Fast column descending, window [990, 1009], 16,384 and 1,000 words:
    // the sweep starts at 1009 and slot 1 joins at its word 999
    m = new();
    c = one_slot(1);
    c.enable[0] = 1'b1;
    c.parallel  = 1'b1;
    prog.delete();
    prog.push_back(uc_elem("down col w0"));
    c.set_program(prog);
    c.addr_lo  = 990;
    c.addr_hi  = 1009;
    m.trace_en = 1'b1;
    m.run(c);
    got.delete();
    foreach (m.trace[i]) if (m.trace[i].slot == 1) got.push_back(m.trace[i].addr);
    check(got.size() == 10 && got[0] == 999 && got[9] == 990 && m.trace[0].slot == 0 &&
          m.trace[0].addr == 1009 && m.sessions[0].issue_cycles == 20,
          $sformatf("1,000-word memory under a descending window %p", got));
  endtask

  // ==========================================================================
  // Data backgrounds
  // ==========================================================================
  // Slot 1: fold 4, XOR 4, mirrored, 33 physical bits. Slot 5: fold 1,
  // mirrored, 9 bits. Slot 12: fold 1, 13 bits.
  task automatic test_backgrounds();
    sm_ref_model m;
    m = new();
    check(m.background(1, 5, SM_BG_CHECKER, 0, 0) == 73'h1_FFFF_FFFF, "checkerboard slot 1 word 5 (r0 c1)");
    check(m.background(1, 6, SM_BG_CHECKER, 0, 0) == 73'h0, "checkerboard slot 1 word 6 (r0 c2)");
    check(m.background(1, 8, SM_BG_CHECKER, 0, 0) == 73'h0, "checkerboard slot 1 word 8 (r3 c0, mirrored)");
    check(m.background(1, 8, SM_BG_ROWSTR, 0, 1) == 73'h1_FFFF_FFFF, "row stripe slot 1 word 8, polarity 1, mirrored");
    check(m.background(1, 5, SM_BG_COLSTR, 0, 0) == 73'h1_FFFF_FFFF, "column stripe slot 1 word 5");
    check(m.background(5, 3, SM_BG_CHECKER, 0, 0) == 73'h0AA, "checkerboard slot 5 word 3, mirrored");
    check(m.background(5, 2, SM_BG_COLSTR, 0, 0) == 73'h0AA, "column stripe slot 5 word 2");
    check(m.background(5, 2, SM_BG_WALK, 8, 0) == 73'h100, "walking slot 5 bit 8");
    check(m.background(5, 2, SM_BG_WALK, 9, 0) == 73'h000, "walking slot 5 past the width");
    check(m.background(12, 1, SM_BG_WALK, 3, 1) == 73'h1FF7, "walking slot 12 bit 3, polarity 1");
  endtask

  // ==========================================================================
  // Session forming
  // ==========================================================================
  // Budget 3, slot 0 weighs 3, slots 5 and 6 share group 1, slot 15 weighs
  // 9 and is unschedulable. Pending memories age together, so each first
  // member is the round-robin choice.
  task automatic test_sched();
    sm_ref_model m;
    sm_ref_cfg   c;
    bit [31:0]   prog[$];
    int          got[$];
    int          expected[$];
    m = new();
    c = new();
    c.parallel   = 1'b1;
    c.budget     = 3;
    c.weight[0]  = 3;
    c.group[5]   = 1;
    c.group[6]   = 1;
    c.weight[15] = 9;
    prog.push_back(uc_elem("up col w0"));
    c.set_program(prog);
    c.addr_hi = 0;
    m.run(c);
    foreach (m.sessions[i]) got.push_back(m.sessions[i].members);
    expected = '{16'h0001, 16'h000E, 16'h00B0, 16'h0340, 16'h1C00, 16'h6000};
    check(got == expected && m.unsched == 16'h8000 && !m.pass, $sformatf("sessions %p", got));
  endtask

  // ==========================================================================
  // ROM encodings and run length
  // ==========================================================================
  task automatic test_encoding();
    sm_ref_model m;
    sm_ref_cfg   c;
    bit [31:0]   prog[$];

    // up r0 w1: ops 010 001, count 1. down r1 w0: ops 011 000, count 1, bit 27
    rom_program(SM_ALGO_MATS, prog);
    check(prog.size() == 3 && prog[1] == 32'h0100_000A && prog[2] == 32'h0900_0003,
          $sformatf("MATS+ ROM %p", prog));
    check(uc_elem("down cpl r1 w0 n1") == 32'h2A00_0143, "descending complement with a read without compare");

    // March C- over 16,384 words: 10 operations a word
    m = new();
    c = one_slot(0);
    c.algo = SM_ALGO_MARCHC;
    m.run(c);
    check(m.total_ops == 163840 && m.recs.size() == 0,
          $sformatf("full-size March C- %0d operations", m.total_ops));
  endtask

  // ==========================================================================
  // Port level
  // ==========================================================================
  // Slot 0 as a 4-word two-port memory. March C- in ROM runs elements 0 and
  // 1 on port A (ops 0-11), 2 and 3 on port B (12-27), 4 on A (28-35) and 5
  // on B (36-39).
  function automatic sm_ref_model tiny_two_port();
    sm_ref_model m;
    m = tiny_model();
    m.g_two_port[0] = 1;
    return m;
  endfunction

  function automatic bit recs_on_port(sm_ref_model m, bit port);
    foreach (m.recs[i]) if (m.recs[i].port != port) return 0;
    return 1;
  endfunction

  task automatic test_ports();
    sm_ref_model   m;
    sm_ref_cfg     c;
    sm_ref_te_model te;
    sm_ref_te_cfg  tc;
    bit [31:0]     prog[$];

    // ROM port bits
    rom_program(SM_ALGO_MARCHC, prog);
    check(prog.size() == 6 && !prog[0][30] && !prog[1][30] && prog[2][30] && prog[3][30] &&
          !prog[4][30] && prog[5][30], "March C- ports A A B B A B");

    // port-B read path stuck at 1 on bit 3: r0 of elements 3 and 5 fail
    m = tiny_two_port();
    m.add_fault(make_fault(FK_B_RD, 0, 0, 3, 0, 0, 1'b1, 1'b0, 0));
    c = one_slot(0);
    c.algo = SM_ALGO_MARCHC;
    m.run(c);
    expect_recs(m, '{3, 2, 1, 0, 0, 1, 2, 3}, '{3, 3, 3, 3, 3, 3, 3, 3},
                '{3, 3, 3, 3, 5, 5, 5, 5}, '{20, 22, 24, 26, 36, 37, 38, 39},
                '{0, 0, 0, 0, 0, 0, 0, 0}, "port-B read path, per element");
    check(recs_on_port(m, 1'b1) && m.acc_b[0] == 20, "port-B read path: records and 20 operations on port B");
    if (m.recs.size() > 0)
      check(rec_word0(m.recs[0])[30] == 1'b1, "port-B read path: port bit of word 0");

    // the same fault in an A-only run
    m = tiny_two_port();
    m.add_fault(make_fault(FK_B_RD, 0, 0, 3, 0, 0, 1'b1, 1'b0, 0));
    c.port_mode = SM_PORTM_A;
    m.run(c);
    check(m.recs.size() == 0 && m.acc_b[0] == 0, "port-B read path, A only: no record");

    // A then B: two passes, each operation twice
    m = tiny_two_port();
    m.add_fault(make_fault(FK_B_RD, 0, 0, 3, 0, 0, 1'b1, 1'b0, 0));
    c.port_mode = SM_PORTM_A_B;
    m.run(c);
    check(m.total_ops == 80 && m.acc_b[0] == 40 && m.sessions[0].elements == 12 &&
          m.sessions[0].port_passes == 2, $sformatf("A then B: %s", m.session_str(0)));
    check(m.recs.size() == 12 && recs_on_port(m, 1'b1) && m.recs[0].op_seq == 44,
          $sformatf("A then B: %0d records from operation %0d", m.recs.size(),
                    m.recs.size() > 0 ? m.recs[0].op_seq : -1));

    // a single-port memory stays on port A in every mode
    m = tiny_model();
    c.port_mode = SM_PORTM_B;
    m.run(c);
    check(m.total_ops == 40 && m.acc_b[0] == 0, "single port, B only: 40 operations on port A");
    c.port_mode = SM_PORTM_A_B;
    m.run(c);
    check(m.total_ops == 40 && m.sessions[0].port_passes == 1, "single port, A then B: one pass");

    // port-B write driver stuck at 0 on bit 2: w1 of element 3 is lost and
    // element 4 reads it on port A
    m = tiny_two_port();
    m.add_fault(make_fault(FK_B_WD, 0, 0, 2, 0, 0, 1'b0, 1'b0, 0));
    c.port_mode = SM_PORTM_ELEM;
    m.run(c);
    expect_recs(m, '{3, 2, 1, 0}, '{2, 2, 2, 2}, '{4, 4, 4, 4}, '{28, 30, 32, 34},
                '{0, 0, 0, 0}, "port-B write driver");
    check(recs_on_port(m, 1'b0), "port-B write driver: caught by port A reads");

    // port-B decoder, word 1 reaches word 2: r1 at word 2 in element 2 (op
    // 16) and r0 at word 1 in element 3 (op 24), every bit
    m = tiny_two_port();
    m.add_fault(make_fault(FK_B_AF, 0, 1, 0, 2, 0, 1'b0, 1'b0, 0));
    m.run(c);
    expect_recs(m, '{2, 1}, '{0, 0}, '{2, 3}, '{16, 24}, '{0, 0}, "port-B decoder");
    check(m.recs.size() == 2 && m.recs[0].multi && recs_on_port(m, 1'b1), "port-B decoder: multi-bit on port B");

    // in-field run on slot 9 against a port-B read path stuck at 1 on bit 5
    tc = new();
    tc.slots = 16'h0200;
    tc.log_en = 1'b1;
    for (int port = 0; port < 3; port++) begin
      int     expected;
      fault_t f;
      te = new();
      for (int a = 0; a < te.g_words[9]; a++) te.mem[9].load(a, word_t'(a * 32'h9E37));
      te.mem[9].add_fault(make_fault(FK_B_RD, 9, 0, 5, 0, 0, 1'b1, 1'b0, 0));
      tc.port = port;
      te.run(tc);
      expected = (port == 0) ? 0 : (port == 1) ? 100 : 50;
      check(te.ops.size() == 400 && te.mismatches == expected && te.recs.size() == expected,
            $sformatf("in-field port %0d: %0d operations, %0d mismatches", port, te.ops.size(),
                      te.mismatches));
      if (port == 1)
        check(te.fail_addr == {1'b1, 5'd0, 1'b1, 4'd9, 7'd5, 14'd0} && te.ops[2].port &&
              te.recs[0].elem == 15 && te.recs[0].phase == 2,
              $sformatf("in-field port B: TE_FAIL_ADDR %08h", te.fail_addr));
      if (port == 2)
        check(te.fail_addr[13:0] == 1 && te.fail_addr[25] && !te.ops[0].port && te.ops[4].port,
              $sformatf("in-field alternating: TE_FAIL_ADDR %08h", te.fail_addr));
      if (port == 0)
        check(te.mem[9].peek(7) == word_t'(7 * 32'h9E37) && te.te_fail == 0,
              "in-field port A: word restored, no fail");
    end

    // share window
    begin
      sm_te_window w;
      w = new(2, 4);
      void'(w.add(0, 1));
      void'(w.add(3, 1));
      void'(w.add(6, 1));
      check(w.add(7, 1) == 2 && w.violations == 0, "share window of 2 in 4: 2 after ops at 0, 3, 6, 7");
      check(w.add(8, 1) == 3 && w.violations == 1, "share window of 2 in 4: third op in 4 cycles");
    end
  endtask

  // ==========================================================================
  // Encoder-path test of an ECC memory
  // ==========================================================================
  // Slot 0 as a 2-word ECC memory 40 bits wide (33 data and 7 check bits,
  // columns 07 0B ... 70), slot 1 as a 2-word plain memory 8 bits wide.
  // Writes of "up w0" at operations 0 and 1 of each walking pass, 4
  // operations a pass with "up r0" after it.
  function automatic sm_ref_model tiny_ecc_model();
    sm_ref_model m;
    m = new();
    m.set_geometry(0, 2, 40, 0, 0, 1'b0, 1'b1);
    m.set_geometry(1, 2, 8, 0, 0, 1'b0, 1'b0);
    m.mem[0].fill('0);
    m.mem[1].fill('0);
    m.trace_en = 1'b1;
    return m;
  endfunction

  function automatic sm_ref_cfg enc_cfg(string write_op);
    sm_ref_cfg c;
    bit [31:0] prog[$];
    c = new();
    foreach (c.enable[n]) c.enable[n] = (n <= 1);
    c.parallel = 1'b1;
    c.log_en   = 1'b1;
    c.enc_path = 1'b1;
    c.bgsel    = 5'h10;
    prog.push_back(uc_elem({"up col ", write_op}));
    prog.push_back(uc_elem("up col r0"));
    c.set_program(prog);
    return c;
  endfunction

  // Write of a slot at a walking pass, -1 for none
  function automatic int pass_write(sm_ref_model m, int slot, int pass);
    foreach (m.trace[i])
      if (m.trace[i].slot == slot && m.trace[i].kind == SM_OPK_WRITE &&
          m.trace[i].op_seq == 4 * pass)
        return i;
    return -1;
  endfunction

  task automatic test_encoder_path();
    sm_ref_model m;
    sm_ref_cfg   c;
    int          i;
    word_t       all_41;

    all_41 = 73'h1FF_FFFF_FFFF;

    // START rules of the mode
    c = enc_cfg("w0");
    check(c.start_allowed(), "walking background alone accepted");
    c.bgsel = 5'h0F;
    check(!c.start_allowed(), "every background but walking refused");
    c.bgsel   = 5'h11;
    c.bira_en = 1'b1;
    check(!c.start_allowed(), "analyzers enabled refused");
    c.bira_en = 1'b0;
    check(c.start_allowed() && c.mode_word() == 32'h4D, $sformatf("MODE word %08h", c.mode_word()));

    // No repair: data bit j with its column, the spare column not written
    m = tiny_ecc_model();
    c = enc_cfg("w0");
    m.run(c);
    check(m.pass && m.enc_fail == 0 && m.sessions.size() == 1 &&
          m.sessions[0].backgrounds == 41 && m.total_ops == 41 * 4,
          $sformatf("good array: %s", m.session_str(0)));
    i = pass_write(m, 0, 0);
    check(i >= 0 && m.trace[i].data == (73'h1 | 73'h07 << 33) &&
          m.trace[i].mask == (all_41 & ~(73'h1 << 40)),
          $sformatf("pass 0 writes %h under %h", m.trace[i].data, m.trace[i].mask));
    i = pass_write(m, 0, 32);
    check(i >= 0 && m.trace[i].data == (73'h1 << 32 | 73'h70 << 33),
          $sformatf("pass 32 writes %h", m.trace[i].data));
    i = pass_write(m, 0, 36);
    check(i >= 0 && m.trace[i].data == 0, $sformatf("pass 36 writes %h", m.trace[i].data));
    i = pass_write(m, 1, 3);
    check(i >= 0 && m.trace[i].data == 73'h08 && m.trace[i].mask == 73'h1FF,
          $sformatf("plain slot pass 3 writes %h under %h", m.trace[i].data, m.trace[i].mask));

    // Polarity 1: every data bit but bit 0, check bits 04 ^ 07
    m = tiny_ecc_model();
    m.run(enc_cfg("w1"));
    i = pass_write(m, 0, 0);
    check(i >= 0 && m.trace[i].data == (73'h1_FFFF_FFFE | 73'h03 << 33),
          $sformatf("pass 0, polarity 1, writes %h", m.trace[i].data));

    // Spare column at bit 34: check bits 1 and up move one place
    m = tiny_ecc_model();
    m.set_spare_col(0, 1'b1, 34);
    m.run(enc_cfg("w0"));
    i = pass_write(m, 0, 0);
    check(i >= 0 && m.trace[i].data == (73'h1 | 73'h1 << 33 | 73'h3 << 35) &&
          m.trace[i].mask == (all_41 & ~(73'h1 << 34)),
          $sformatf("column 34, pass 0 writes %h under %h", m.trace[i].data, m.trace[i].mask));

    // RAW: no steering, the spare column gets its background
    c     = enc_cfg("w0");
    c.raw = 1'b1;
    m.run(c);
    i = pass_write(m, 0, 40);
    check(i >= 0 && m.trace[i].data == 73'h1 << 40 && m.trace[i].mask == all_41,
          $sformatf("raw pass 40 writes %h under %h", m.trace[i].data, m.trace[i].mask));

    // Check bit 2 of word 1 stuck at 1: 18 columns without bit 2 and the 8
    // passes above the data bits fail, none of them for the analyzers
    m = tiny_ecc_model();
    m.fail_vec_en = 1'b1;
    m.add_fault(make_fault(FK_SAF, 0, 1, 35, 0, 0, 1'b1, 1'b0, 0));
    m.run(enc_cfg("w0"));
    check(m.fail_cnt[0] == 26 && m.enc_fail == 16'h0001 && m.slot_fail == 16'h0001 &&
          m.fail_vecs.size() == 0 && m.recs.size() == 26,
          $sformatf("stuck check bit: %0d fails, ECC_ENC_FAIL %04h, %0d analyzer fails",
                    m.fail_cnt[0], m.enc_fail, m.fail_vecs.size()));
    if (m.recs.size() > 0)
      check(m.recs[0].bit_idx == 35 && m.recs[0].addr == 1 && m.recs[0].walk_idx == 1 &&
            m.recs[0].bg_kind == SM_BG_WALK, $sformatf("first record %s", rec_str(m.recs[0])));

    // The same cell under a repaired column is not compared
    m = tiny_ecc_model();
    m.add_fault(make_fault(FK_SAF, 0, 1, 35, 0, 0, 1'b1, 1'b0, 0));
    m.set_spare_col(0, 1'b1, 35);
    m.run(enc_cfg("w0"));
    check(m.pass && m.enc_fail == 0, "stuck cell in the repaired column passes");

    // A plain memory in the same session keeps its fails for the analyzers
    m = tiny_ecc_model();
    m.fail_vec_en = 1'b1;
    m.add_fault(make_fault(FK_SAF, 1, 0, 2, 0, 0, 1'b1, 1'b0, 0));
    m.run(enc_cfg("w0"));
    check(m.slot_fail == 16'h0002 && m.enc_fail == 0 && m.fail_vecs.size() == m.fail_cnt[1] &&
          m.fail_cnt[1] == 40, $sformatf("plain memory: %0d fails, %0d for the analyzers",
                                         m.fail_cnt[1], m.fail_vecs.size()));

    // Check-bit fault draws: victims in bits 64 to 71 of the 72-bit ECC
    // slot 0, none on the plain slot 1
    begin
      bit     used[int];
      bit     in_range;
      fault_t f;
      in_range = 1'b1;
      for (int n = 0; n < 40; n++) begin
        int cls;
        cls = FC_CHK_SAF + n % 4;
        if (!draw_check_fault(cls, 0, 0, 200, used, f)) in_range = 1'b0;
        else if (f.bit_idx < 64 || f.bit_idx > 71) in_range = 1'b0;
        else if (cls == FC_CHK_CFIN_WORD && (f.kind != FK_CFIN || f.aggr_addr != f.addr ||
                                             f.aggr_bit > 63)) in_range = 1'b0;
        else if (cls == FC_CHK_CFID && (f.kind != FK_CFID || f.aggr_addr == f.addr)) in_range = 1'b0;
      end
      check(in_range, "check-bit faults of slot 0 in bits 64 to 71");
      check(!draw_check_fault(FC_CHK_SAF, 1, 0, 200, used, f), "no check-bit fault on a plain slot");
    end
  endtask

  // ==========================================================================
  // SECDED code of every listed width
  // ==========================================================================
  // Faults of a column set: zero, even weight, weight 1, beyond c bits or
  // repeated columns
  function automatic int column_faults(int width, bit [7:0] cols[$], int c);
    int faults = 0;
    foreach (cols[j]) begin
      int weight = $countones(cols[j]);
      if (cols[j] == 0 || weight % 2 == 0 || weight < 3 || (cols[j] >> c) != 0) begin
        faults++;
        if (faults <= 4)
          $display("  width %0d column %0d = %02h, weight %0d", width, j, cols[j], weight);
      end
      for (int other = 0; other < j; other++)
        if (cols[other] == cols[j]) begin
          faults++;
          if (faults <= 4) $display("  width %0d columns %0d and %0d both %02h", width, other, j,
                                    cols[j]);
        end
    end
    return faults;
  endfunction

  // Check bits computed here from the table, bit by bit
  function automatic ecc_check_t own_check(bit [7:0] cols[$], int c, ecc_word_t data);
    ecc_check_t parity = '0;
    for (int i = 0; i < c; i++)
      foreach (cols[j]) if (cols[j][i] && data[j]) parity[i] = ~parity[i];
    return parity;
  endfunction

  task automatic test_ecc_code();
    bit [7:0] planted[$];

    // the column check itself finds a zero, an even and a repeated column
    planted = '{8'h07, 8'h00, 8'h0B, 8'h03, 8'h07};
    check(column_faults(0, planted, 4) == 3, "column check finds planted faults");

    foreach (ECC_WIDTHS[n]) begin
      int         width;
      int         c;
      int         k;
      bit [7:0]   cols[$];
      ecc_word_t  words[$];
      int         bad_encode;
      int         bad_single;
      int         bad_double;
      int         doubles;

      width = ECC_WIDTHS[n];
      c     = 1;
      while (width > (1 << (c - 1))) c++;
      k = width - c;
      check(ecc_check_bits(width) == c && ecc_data_bits(width) == k && ecc_has_table(width),
            $sformatf("width %0d: %0d data and %0d check bits", width, k, c));

      cols.delete();
      for (int j = 0; j < k; j++) cols.push_back(ecc_column(width, j));
      check(column_faults(width, cols, c) == 0,
            $sformatf("width %0d: %0d columns nonzero, odd weight 3 or more, distinct", width, k));

      // zero, all ones, one data bit, and random data words
      words.delete();
      words.push_back('0);
      words.push_back(ecc_data_mask(width));
      words.push_back(ecc_word_t'(1) << $urandom_range(k - 1, 0));
      for (int r = 0; r < 5; r++)
        words.push_back({$urandom, $urandom, $urandom} & ecc_data_mask(width));

      bad_encode = 0;
      bad_single = 0;
      bad_double = 0;
      doubles    = 0;
      foreach (words[w]) begin
        ecc_word_t   data;
        ecc_word_t   code;
        ecc_check_t  expected;
        ecc_result_t res;
        data     = words[w];
        code     = ecc_encode(width, data);
        expected = own_check(cols, c, data);
        for (int i = 0; i < c; i++) if (code[k+i] != expected[i]) bad_encode++;
        if ((code & ecc_data_mask(width)) != data || (code & ~ecc_word_mask(width)) != 0)
          bad_encode++;
        res = ecc_decode(width, code);
        if (res.data != data || res.corrected || res.uncorrectable || res.syndrome != 0)
          bad_encode++;

        // every single error corrected
        for (int b = 0; b < width; b++) begin
          ecc_word_t flipped;
          flipped    = code;
          flipped[b] = ~flipped[b];
          res        = ecc_decode(width, flipped);
          if (res.data != data || !res.corrected || res.uncorrectable ||
              res.fixed_bit != ((b < k) ? b : -1)) begin
            bad_single++;
            if (bad_single <= 4)
              $display("  width %0d data %h bit %0d: data %h corr %0d uncorr %0d fixed %0d",
                       width, data, b, res.data, res.corrected, res.uncorrectable, res.fixed_bit);
          end
        end

        // every double error detected, the data returned as read
        for (int b1 = 0; b1 < width; b1++)
          for (int b2 = b1 + 1; b2 < width; b2++) begin
            ecc_word_t flipped;
            flipped     = code;
            flipped[b1] = ~flipped[b1];
            flipped[b2] = ~flipped[b2];
            res         = ecc_decode(width, flipped);
            doubles++;
            if (!res.uncorrectable || res.corrected ||
                res.data != (flipped & ecc_data_mask(width))) begin
              bad_double++;
              if (bad_double <= 4)
                $display("  width %0d data %h bits %0d %0d: corr %0d uncorr %0d", width, data,
                         b1, b2, res.corrected, res.uncorrectable);
            end
          end
      end
      check(bad_encode == 0, $sformatf("width %0d: %0d words encoded against the own XOR, %0d wrong",
                                       width, words.size(), bad_encode));
      check(bad_single == 0, $sformatf("width %0d: %0d single errors corrected, %0d wrong", width,
                                       width * words.size(), bad_single));
      check(bad_double == 0, $sformatf("width %0d: %0d double errors detected, %0d wrong", width,
                                       doubles, bad_double));
    end
    check(ecc_table_errors == 0, "time-0 table check of the package");
  endtask

  // ==========================================================================
  // Dispatcher
  // ==========================================================================
  initial begin
    string name;
    passed = 0;
    failed = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "all";
    case (name)
      "ref_faults":      test_faults();
      "ref_sweeps":      test_sweeps();
      "ref_backgrounds": test_backgrounds();
      "ref_sched":       test_sched();
      "ref_encoding":    test_encoding();
      "ref_ports":       test_ports();
      "ref_encoder_path": test_encoder_path();
      "ref_ecc_code":    test_ecc_code();
      "all": begin
        test_faults();
        test_sweeps();
        test_backgrounds();
        test_sched();
        test_encoding();
        test_ports();
        test_encoder_path();
        test_ecc_code();
      end
      default: begin
        failed++;
        $display("FAIL no test named %s", name);
      end
    endcase
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d checks failed", failed);
    $finish;
  end

endmodule
