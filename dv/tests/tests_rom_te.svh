// ============================================================================
// tests_rom_te.svh : in-field ROM pass tests
// ============================================================================

typedef sm_ref_te_rom_pkg::te_member_t     trm_member_t;
typedef sm_ref_te_rom_pkg::sm_ref_te_rom_cfg   trm_cfg_t;
typedef sm_ref_te_rom_pkg::sm_ref_te_rom_model trm_model_t;
typedef sm_ref_rom_pkg::rom_word_t         trm_word_t;
typedef sm_ref_rom_pkg::rom_sig_t          trm_sig_t;

localparam int TRM_ROMS = SM_ROMS;

// ============================================================================
// ROM side of the bench
// ============================================================================
// Every use of the ROM macro models and owners goes through these, so that
// the tests name the bench's handles in one place.
function automatic trm_word_t trm_image_word(int r, int addr);
  return sm_tb_rom_pkg::rom_store[r].image[addr];
endfunction

// Word as the macro returns it, persistent faults included
function automatic trm_word_t trm_macro_word(int r, int addr);
  return sm_tb_rom_pkg::rom_store[r].value(addr);
endfunction

function automatic void trm_clear_faults(int r);
  sm_tb_rom_pkg::rom_store[r].clear_faults();
endfunction

function automatic void trm_add_flip(int r, int addr, int bit_idx);
  sm_tb_rom_pkg::rom_fault_t f;
  f.kind    = sm_tb_rom_pkg::RF_FLIP;
  f.addr    = addr;
  f.bit_idx = bit_idx;
  f.other   = addr;
  f.value   = 1'b0;
  f.count   = 1;
  sm_tb_rom_pkg::rom_store[r].add_fault(f);
endfunction

// ============================================================================
// Model helpers
// ============================================================================
// Expected signature as software computes it from the good image
function automatic trm_sig_t trm_expected_sig(int r);
  trm_word_t image[];
  image = new[sm_ref_rom_pkg::rom_words(r)];
  foreach (image[a]) image[a] = trm_image_word(r, a);
  return sm_ref_rom_pkg::image_signature(image, sm_ref_rom_pkg::rom_width(r));
endfunction

// Words a whole pass reads, as the macro returns them in its latest session
function automatic void trm_pass_reads(int r, ref trm_word_t reads[$]);
  int stream[$];
  sm_ref_rom_pkg::pass_stream(sm_ref_rom_pkg::rom_words(r), stream);
  sm_tb_rom_pkg::rom_store[r].stream_words(stream, sm_tb_rom_pkg::rom_store[r].pass_index, reads);
endfunction

function automatic trm_cfg_t trm_new_cfg(bit [15:0] ram_slots, bit [3:0] rom_slots, int share_n,
                                         int share_w);
  trm_cfg_t c = new();
  c.ram_slots = ram_slots;
  c.rom_slots = rom_slots;
  c.share_n   = share_n;
  c.share_w   = share_w;
  for (int m = 0; m < S; m++) c.ram_enable[m] = ram_slots[m];
  for (int r = 0; r < TRM_ROMS; r++) c.rom_enable[r] = rom_slots[r];
  return c;
endfunction

// ============================================================================
// Monitor of the ROM pins
// ============================================================================
// An engine read at the pins is an enable in a cycle without a functional
// take. A pass runs from the rise of a transparent request to its fall.
sm_ref_te_rom_pkg::sm_te_rom_share trm_share;
bit          trm_on;
bit          trm_exact;            // every allowed cycle inside a pass must take
longint      trm_abort_cycle;      // ABORT accepted in this cycle, -1 for none
bit          trm_req_q[SM_ROM_MAX];
bit          trm_ram_req_q[S];
trm_member_t trm_order[$];         // transparent requests in order of rising
longint      trm_rise[SM_ROM_MAX];
longint      trm_fall[SM_ROM_MAX];
longint      trm_takes[SM_ROM_MAX][$];
int          trm_stream[SM_ROM_MAX][$];
longint      trm_all_takes[$];
int unsigned trm_func_takes[SM_ROM_MAX];
int unsigned trm_func_after_take[SM_ROM_MAX];
int unsigned trm_ready_low[SM_ROM_MAX];
int unsigned trm_errors;

function automatic void trm_error(string msg);
  trm_errors++;
  tb_error(msg);
endfunction

task automatic trm_begin(trm_cfg_t c, bit exact);
  trm_share       = new(c.share_n, c.share_w);
  trm_exact       = exact;
  trm_abort_cycle = -1;
  trm_order.delete();
  trm_all_takes.delete();
  for (int r = 0; r < SM_ROM_MAX; r++) begin
    trm_req_q[r] = 1'b0;
    trm_rise[r]  = -1;
    trm_fall[r]  = -1;
    trm_takes[r].delete();
    trm_stream[r].delete();
    trm_func_takes[r]      = 0;
    trm_func_after_take[r] = 0;
    trm_ready_low[r]       = 0;
    if (r < TRM_ROMS)
      sm_ref_rom_pkg::pass_stream(sm_ref_rom_pkg::rom_words(r), trm_stream[r]);
  end
  foreach (trm_ram_req_q[m]) trm_ram_req_q[m] = 1'b0;
  trm_errors = 0;
  trm_on     = 1'b1;
endtask

function automatic bit trm_in_pass(int r);
  return trm_takes[r].size() > 0 && trm_takes[r].size() < trm_stream[r].size();
endfunction

always @(posedge clk) begin
  if (trm_on && por_n === 1'b1 && rst_n === 1'b1) begin
    bit any_engine = 1'b0;
    bit in_pass    = 1'b0;

    // RAM sessions, for the order of the run
    for (int m = 0; m < S; m++) begin
      if (quiesce_req[m] === 1'b1 && !trm_ram_req_q[m] && quiesce_mode[m] === 1'b1)
        trm_order.push_back('{1'b0, m});
      trm_ram_req_q[m] = quiesce_req[m] === 1'b1;
    end

    for (int r = 0; r < TRM_ROMS; r++) begin
      bit                   req   = rom_quiesce_req[r] === 1'b1;
      bit                   func  = rom_req[r] === 1'b1 && rom_ready[r] === 1'b1;
      bit                   en    = rom_mem_en[r] === 1'b1;
      bit [SM_ADDR_W-1:0]   maddr = rom_mem_addr[r*SM_ADDR_W+:SM_ADDR_W];
      bit [SM_ADDR_W-1:0]   faddr = rom_addr[r*SM_ADDR_W+:SM_ADDR_W];

      if (req && !trm_req_q[r]) begin
        if (rom_quiesce_mode[r] === 1'b1) begin
          trm_order.push_back('{1'b1, r});
          trm_takes[r].delete();
          trm_rise[r] = longint'(cycle);
        end
      end
      if (!req && trm_req_q[r] && trm_rise[r] >= 0) begin
        trm_fall[r] = longint'(cycle);
        if (trm_takes[r].size() > 0 &&
            longint'(cycle) < trm_takes[r][$] + sm_ref_rom_pkg::rom_rd_lat(r))
          trm_error($sformatf("rom%0d quiesce request fell in cycle %0d, %0d cycles after the last engine read at the pins",
                              r, cycle, longint'(cycle) - trm_takes[r][$]));
      end
      trm_req_q[r] = req;

      if (func) begin
        trm_func_takes[r]++;
        if (trm_takes[r].size() > 0 && trm_takes[r][$] == longint'(cycle) - 1)
          trm_func_after_take[r]++;
        if (en && maddr !== faddr)
          trm_error($sformatf("rom%0d macro address %0d in the cycle of a functional take of %0d",
                              r, maddr, faddr));
      end

      if (en && !func) begin
        int index = trm_takes[r].size();
        any_engine = 1'b1;
        if (!req)
          trm_error($sformatf("rom%0d engine read of word %0d without a quiesce request", r, maddr));
        else if (rom_quiesce_mode[r] !== 1'b1)
          trm_error($sformatf("rom%0d engine read of word %0d in a destructive session", r, maddr));
        if (trm_abort_cycle >= 0 && longint'(cycle) > trm_abort_cycle + 1)
          trm_error($sformatf("rom%0d engine read at the pins in cycle %0d, ABORT accepted in %0d",
                              r, cycle, trm_abort_cycle));
        if (index >= trm_stream[r].size())
          trm_error($sformatf("rom%0d read %0d of a pass of %0d reads", r, index + 1,
                              trm_stream[r].size()));
        else if (int'(maddr) != trm_stream[r][index])
          trm_error($sformatf("rom%0d read %0d of the pass is word %0d, expected %0d", r,
                              index + 1, maddr, trm_stream[r][index]));
        if (!trm_share.allowed(longint'(cycle)))
          trm_error($sformatf("rom%0d engine read in cycle %0d outside the share of %0d in %0d",
                              r, cycle, trm_share.n, trm_share.w));
        trm_share.take(longint'(cycle));
        trm_takes[r].push_back(longint'(cycle));
        trm_all_takes.push_back(longint'(cycle));
      end

      // in transparent mode the port is not ready only in an engine macro cycle
      if (rom_quiesce_ack[r] === 1'b1 && rom_quiesce_mode[r] === 1'b1 &&
          rom_ready[r] !== 1'b1) begin
        trm_ready_low[r]++;
        if (!(en && !func))
          trm_error($sformatf("rom%0d not ready in cycle %0d of a transparent pass without an engine read",
                              r, cycle));
      end
      if (trm_in_pass(r)) in_pass = 1'b1;
    end

    if (trm_exact && in_pass && !any_engine && trm_abort_cycle < 0 &&
        trm_share.allowed(longint'(cycle)))
      trm_error($sformatf("engine read allowed by the share in cycle %0d not taken", cycle));
  end
end

// ============================================================================
// Register steps
// ============================================================================
task automatic trm_program_roms(trm_cfg_t c);
  for (int r = 0; r < TRM_ROMS; r++) begin
    reg_write(slot_reg(SM_REG_ROM_CFG, r), {23'd0, c.rom_enable[r], 4'd0, 4'(c.rom_weight[r])});
    reg_write(slot_reg(SM_REG_ROM_EXP, r), trm_expected_sig(r));
  end
  for (int m = 0; m < S; m++)
    reg_write(slot_reg(SM_REG_SLOT_CFG, m), {23'd0, c.ram_enable[m], 4'd0, 4'(c.ram_weight[m])});
  reg_write(SM_REG_BUDGET, 32'(c.budget));
endtask

task automatic trm_program_run(trm_cfg_t c);
  reg_write(SM_REG_TE_SHARE, sm_ref_te_pkg::te_share_word(c.share_n, c.share_w));
  reg_write(SM_REG_TE_SLOTS, 32'(c.ram_slots));
  reg_write(SM_REG_ROM_TE_SLOTS, 32'(c.rom_slots));
  reg_write(SM_REG_INT_STATUS, 32'h1FF);
endtask

task automatic trm_start(trm_cfg_t c, string what);
  reg_write_expect(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b1, c.abort_too, c.port),
                   !c.start_allowed(), what);
endtask

// Cycles a run may take: every ROM read at the share, RAM words at 4
// operations, and room for the handshakes
function automatic longint trm_limit(trm_cfg_t c);
  longint ops = 0;
  int     per = c.share_w / c.share_n;
  if (per < 3) per = 3;
  for (int r = 0; r < TRM_ROMS; r++) if (c.rom_slots[r]) ops += 2 * sm_ref_rom_pkg::rom_words(r);
  for (int m = 0; m < S; m++) if (c.ram_slots[m]) ops += 4 * slot_words(m);
  return 2 * ops * per + 4000;
endfunction

task automatic trm_wait_done(longint max_cycles, output bit [31:0] status);
  longint t0 = longint'(cycle);
  bit     ok = 1'b0;
  do begin
    wait_clk(16);
    reg_read(SM_REG_TE_STATUS, status);
    ok = status[SM_TST_DONE] && !status[SM_TST_BUSY];
  end while (!ok && longint'(cycle) - t0 < max_cycles);
  if (!ok) tb_error($sformatf("in-field run not done after %0d cycles, TE_STATUS %08h",
                              max_cycles, status));
endtask

// Key-on ROM verdicts, which an in-field run leaves alone
task automatic trm_keyon_snapshot(output bit [31:0] words[3 + SM_ROM_MAX]);
  reg_read(SM_REG_ROM_DONE, words[0]);
  reg_read(SM_REG_ROM_FAIL, words[1]);
  reg_read(SM_REG_ROM_QTIMED, words[2]);
  for (int r = 0; r < SM_ROM_MAX; r++) reg_read(slot_reg(SM_REG_ROM_SIG, r), words[3+r]);
endtask

// TE and ROM registers, interrupts and the alarm after a run
task automatic trm_check_end(trm_model_t m, bit [31:0] status, string what,
                             bit [15:0] ram_qtimed = '0);
  bit [31:0] data;
  tb_check_eq(status & 32'h1F1F, m.status_word(), {what, ": TE_STATUS"});
  reg_read(SM_REG_ROM_TE_FAIL, data);
  tb_check_eq(data, m.rom_fail, {what, ": ROM_TE_FAIL"});
  reg_read(SM_REG_ROM_TE_QTIMED, data);
  tb_check_eq(data, m.rom_qtimed, {what, ": ROM_TE_QTIMED"});
  for (int r = 0; r < SM_ROM_MAX; r++) begin
    reg_read(slot_reg(SM_REG_ROM_TE_SIG, r), data);
    tb_check_eq(data, m.sig_valid[r] ? m.rom_sig[r] : 32'h0,
                $sformatf("%s: ROM_TE_SIG%0d", what, r));
  end
  reg_read(SM_REG_TE_FAIL, data);
  tb_check_eq(data, m.ram_fail, {what, ": TE_FAIL"});
  reg_read(SM_REG_TE_FAIL_ADDR, data);
  tb_check_eq(data, m.fail_addr, {what, ": TE_FAIL_ADDR"});
  reg_read(SM_REG_TE_QTIMED, data);
  tb_check_eq(data, ram_qtimed, {what, ": TE_QTIMED"});
  reg_read(SM_REG_INT_STATUS, data);
  tb_check(data[SM_INT_TE_DONE], {what, ": INT_STATUS.TE_DONE not set"});
  tb_check(data[SM_INT_TE_FAIL] == m.any_fail(),
           $sformatf("%s: INT_STATUS.TE_FAIL %b, model %b", what, data[SM_INT_TE_FAIL],
                     m.any_fail()));
  tb_check(data[SM_INT_QTIMEOUT] == 1'b0, {what, ": QTIMEOUT raised by an in-field run"});
  tb_check(infield_alarm === m.alarm(1'b0),
           $sformatf("%s: infield_alarm %b, model %b", what, infield_alarm, m.alarm(1'b0)));
  tb_check(rom_quiesce_req === '0 && quiesce_req === '0,
           $sformatf("%s: quiesce requests left high", what));
endtask

// Order of the sessions at the pins against the model's requests
task automatic trm_check_order(trm_model_t m, string what);
  int expected = 0;
  foreach (m.requested[i]) if (!(m.requested[i].rom && m.rom_qtimed[m.requested[i].index]))
    expected++;
  if (trm_order.size() != expected)
    tb_error($sformatf("%s: %0d transparent sessions at the pins, model has %0d", what,
                       trm_order.size(), expected));
  else begin
    int k = 0;
    foreach (m.requested[i]) begin
      if (m.requested[i].rom && m.rom_qtimed[m.requested[i].index]) continue;
      if (trm_order[k] != m.requested[i])
        tb_error($sformatf("%s: session %0d is %s, expected %s", what, k,
                           sm_ref_te_rom_pkg::te_member_name(trm_order[k]),
                           sm_ref_te_rom_pkg::te_member_name(m.requested[i])));
      k++;
    end
  end
endtask

// A whole run of quiet memories: start, wait, model and every check
task automatic trm_run(trm_cfg_t c, trm_model_t m, string what, bit exact = 1'b1);
  bit [31:0]  status;
  bit [31:0]  keyon_before[3 + SM_ROM_MAX];
  bit [31:0]  keyon_after[3 + SM_ROM_MAX];
  trm_word_t  reads[$];
  bit [3:0]   slot_seen;
  longint     t0;

  trm_keyon_snapshot(keyon_before);
  trm_program_run(c);
  trm_begin(c, exact);
  trm_start(c, {what, ": TE START"});
  t0        = longint'(cycle);
  slot_seen = '0;

  // TE_STATUS names each ROM while its pass runs
  begin
    longint limit = trm_limit(c);
    bit     done  = 1'b0;
    do begin
      wait_clk(16);
      reg_read(SM_REG_TE_STATUS, status);
      done = status[SM_TST_DONE] && !status[SM_TST_BUSY];
      for (int r = 0; r < TRM_ROMS; r++)
        if (rom_quiesce_ack[r] === 1'b1 && status[SM_TST_SESSION]) begin
          if (status[11:8] != 4'(r) || !status[SM_TST_ROM])
            tb_error($sformatf("%s: TE_STATUS %08h during the pass of rom%0d", what, status, r));
          slot_seen[r] = 1'b1;
        end
    end while (!done && longint'(cycle) - t0 < limit);
    if (!done) tb_error($sformatf("%s: in-field run not done after %0d cycles, TE_STATUS %08h",
                                  what, limit, status));
  end
  trm_on = 1'b0;

  m.start(c);
  for (int r = 0; r < TRM_ROMS; r++) begin
    if (!c.rom_slots[r]) continue;
    trm_pass_reads(r, reads);
    m.rom_pass(r, reads, trm_expected_sig(r));
    tb_check(trm_takes[r].size() == reads.size(),
             $sformatf("%s: rom%0d pass made %0d engine reads, expected %0d", what, r,
                       trm_takes[r].size(), reads.size()));
    tb_check(slot_seen[r], $sformatf("%s: TE_STATUS never named rom%0d", what, r));
    if (trm_takes[r].size() > 1) begin
      int n = reads.size();
      tb_note($sformatf("%s: rom%0d pass of %0d reads took %0d cycles from first to last read, estimate 2*N_r*max(W/N, 2) = %0d, densest window %0d of %0d",
                        what, r, n, trm_takes[r][$] - trm_takes[r][0],
                        sm_ref_te_rom_pkg::pass_estimate(n / 2, c.share_n, c.share_w),
                        trm_share.densest(trm_takes[r]), c.share_n));
    end
  end
  trm_check_end(m, status, what);
  trm_check_order(m, what);
  trm_keyon_snapshot(keyon_after);
  foreach (keyon_before[i])
    tb_check_eq(keyon_after[i], keyon_before[i], $sformatf("%s: key-on ROM register %0d changed", what, i));
endtask

// ============================================================================
// Tests
// ============================================================================

// ROM lists with TE_SLOTS 0, at three shares
task automatic test_rom_te_only();
  bit [3:0] lists[3]  = '{4'h7, 4'h6, 4'h6};
  int       shares[3] = '{16, 16, 8};
  int       windows[3] = '{16, 64, 64};
  for (int r = 0; r < TRM_ROMS; r++) trm_clear_faults(r);
  foreach (lists[k]) begin
    trm_cfg_t   c = trm_new_cfg(16'h0, lists[k] & 4'((1 << TRM_ROMS) - 1), shares[k],
                                    windows[k]);
    trm_model_t m = new();
    trm_program_roms(c);
    trm_run(c, m, $sformatf("ROM list %01h at %0d in %0d", lists[k], shares[k], windows[k]));
  end
endtask

// Refused TE STARTs and locked writes
task automatic test_rom_te_refusals();
  trm_cfg_t  c;
  bit [31:0] data;
  bit [31:0] status;

  // both lists empty
  c = trm_new_cfg(16'h0, 4'h0, 16, 16);
  c.rom_enable[0] = 1'b1;
  trm_program_roms(c);
  trm_program_run(c);
  trm_start(c, "TE START with both lists empty");

  // bits of absent ROMs are ignored, so the list stays empty
  if (TRM_ROMS < SM_ROM_MAX) begin
    reg_write(SM_REG_ROM_TE_SLOTS, 32'hF);
    reg_check(SM_REG_ROM_TE_SLOTS, 32'((1 << TRM_ROMS) - 1), "ROM_TE_SLOTS with absent bits");
    reg_write(SM_REG_ROM_TE_SLOTS, 32'h1 << (SM_ROM_MAX - 1));
    reg_check(SM_REG_ROM_TE_SLOTS, 32'h0, "ROM_TE_SLOTS naming only an absent ROM");
    trm_start(c, "TE START with only an absent ROM listed");
  end

  // a listed ROM with ENABLE clear, or heavier than BUDGET
  c = trm_new_cfg(16'h0, 4'((1 << TRM_ROMS) - 1), 16, 16);
  c.rom_enable[TRM_ROMS-1] = 1'b0;
  trm_program_roms(c);
  trm_program_run(c);
  trm_start(c, "TE START with a listed ROM disabled");
  c.rom_enable[TRM_ROMS-1] = 1'b1;
  c.rom_weight[0]          = 6;
  c.budget                 = 5;
  trm_program_roms(c);
  trm_start(c, "TE START with a listed ROM above BUDGET");
  c.budget = 6;
  trm_program_roms(c);

  // PORT 3, and ABORT in the same write
  c.port = 3;
  trm_start(c, "TE START with PORT 3");
  c.port      = 0;
  c.abort_too = 1'b1;
  trm_start(c, "TE START with ABORT");
  c.abort_too = 1'b0;
  wait_clk(8);
  tb_check(rom_quiesce_req === '0 && quiesce_req === '0, "a refused TE START raised a request");
  reg_read(SM_REG_TE_STATUS, status);
  tb_check(!status[SM_TST_BUSY], $sformatf("TE_STATUS %08h after refused starts", status));

  // locks while the in-field engine is busy: a slow pass of ROM 0
  c = trm_new_cfg(16'h0, 4'h1, 1, 64);
  trm_program_roms(c);
  trm_program_run(c);
  trm_start(c, "TE START of a slow pass");
  wait_status_te_busy();
  reg_write_expect(SM_REG_ROM_TE_SLOTS, 32'h0, 1'b1, "ROM_TE_SLOTS while TE_STATUS.BUSY");
  reg_check(SM_REG_ROM_TE_SLOTS, 32'h1, "ROM_TE_SLOTS after a refused write");
  for (int r = 0; r < TRM_ROMS; r++) begin
    bit [31:0] cfg;
    bit [31:0] expected;
    reg_read(slot_reg(SM_REG_ROM_CFG, r), cfg);
    reg_write_expect(slot_reg(SM_REG_ROM_CFG, r), ~cfg, 1'b1,
                     $sformatf("ROM_CFG%0d while TE_STATUS.BUSY", r));
    reg_check(slot_reg(SM_REG_ROM_CFG, r), cfg, $sformatf("ROM_CFG%0d after a refused write", r));
    reg_read(slot_reg(SM_REG_ROM_EXP, r), expected);
    reg_write_expect(slot_reg(SM_REG_ROM_EXP, r), ~expected, 1'b1,
                     $sformatf("ROM_EXP%0d while TE_STATUS.BUSY", r));
    reg_check(slot_reg(SM_REG_ROM_EXP, r), expected,
              $sformatf("ROM_EXP%0d after a refused write", r));
  end
  trm_start(c, "TE START while TE_STATUS.BUSY");
  reg_write_expect(SM_REG_CTRL, 32'h1 << SM_CMD_START, 1'b1, "START while TE_STATUS.BUSY");

  // ABORT ends it, and the pass compares nothing
  reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b1, 0));
  trm_wait_done(20000, status);
  tb_check(status[SM_TST_ABORTED] && !status[SM_TST_FAIL],
           $sformatf("TE_STATUS %08h after ABORT of the slow pass", status));
  reg_check(SM_REG_ROM_TE_FAIL, 32'h0, "ROM_TE_FAIL after an aborted pass");
  reg_check(slot_reg(SM_REG_ROM_TE_SIG, 0), 32'h0, "ROM_TE_SIG0 after an aborted pass");
  tb_check(infield_alarm === 1'b0, "infield_alarm after an aborted good pass");
endtask

task automatic wait_status_te_busy();
  bit [31:0] status;
  int        count = 0;
  do begin
    reg_read(SM_REG_TE_STATUS, status);
    count++;
  end while (!status[SM_TST_BUSY] && count < 50);
  tb_check(status[SM_TST_BUSY], $sformatf("TE_STATUS %08h: in-field run not busy", status));
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_rom_te_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "rom_te_only":      test_rom_te_only();
    "rom_te_refusals":  test_rom_te_refusals();
    default:            found = 1'b0;
  endcase
endtask
