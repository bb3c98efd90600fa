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
  return node.rom_stores[r].image[addr];
endfunction

// Word as the macro returns it, persistent faults included
function automatic trm_word_t trm_macro_word(int r, int addr);
  return node.rom_stores[r].value(addr);
endfunction

function automatic void trm_clear_faults(int r);
  node.rom_stores[r].clear_faults();
endfunction

function automatic void trm_add_flip(int r, int addr, int bit_idx);
  sm_tb_rom_pkg::rom_fault_t f;
  f.kind    = sm_tb_rom_pkg::RF_FLIP;
  f.addr    = addr;
  f.bit_idx = bit_idx;
  f.other   = addr;
  f.value   = 1'b0;
  f.count   = 1;
  node.rom_stores[r].add_fault(f);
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
  node.rom_stores[r].stream_words(stream, node.rom_stores[r].pass_index, reads);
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

initial begin
  if (sm_ref_te_rom_pkg::te_rom_self_check() != 0)
    tb_error("in-field ROM reference model fails its self-check");
end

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
longint      trm_now;              // edges seen by the monitor
longint      trm_rel[$];           // edges with a token release
longint      trm_irq_rise;         // first edge with irq high
bit          trm_alarm_at_irq;
bit          trm_irq_q;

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
  trm_rel.delete();
  trm_irq_rise     = -1;
  trm_alarm_at_irq = 1'b0;
  trm_irq_q        = irq === 1'b1;
  trm_errors       = 0;
  trm_on           = 1'b1;
endtask

function automatic bit trm_in_pass(int r);
  return trm_takes[r].size() > 0 && trm_takes[r].size() < trm_stream[r].size();
endfunction

always @(posedge clk) begin
  trm_now++;
  if (trm_on && por_n === 1'b1 && rst_n === 1'b1) begin
    automatic bit any_engine = 1'b0;
    automatic bit in_pass    = 1'b0;

    // ABORT accepted: the access phase of a TE_CTRL write with ABORT set
    if (apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 && apb_bus.pready === 1'b1 &&
        apb_bus.pwrite === 1'b1 && apb_bus.pslverr !== 1'b1 &&
        apb_bus.paddr[11:2] == SM_REG_TE_CTRL[11:2] && apb_bus.pwdata[SM_TE_CTRL_ABORT] &&
        apb_bus.pstrb[0] && trm_abort_cycle < 0)
      trm_abort_cycle = trm_now;
    if (pwr_rel === 1'b1) trm_rel.push_back(trm_now);
    if (irq === 1'b1 && !trm_irq_q && trm_irq_rise < 0) begin
      trm_irq_rise     = trm_now;
      trm_alarm_at_irq = infield_alarm === 1'b1;
    end
    trm_irq_q = irq === 1'b1;

    // RAM sessions, for the order of the run
    for (int m = 0; m < S; m++) begin
      if (quiesce_req[m] === 1'b1 && !trm_ram_req_q[m] && quiesce_mode[m] === 1'b1)
        trm_order.push_back('{1'b0, m});
      trm_ram_req_q[m] = quiesce_req[m] === 1'b1;
    end

    for (int r = 0; r < TRM_ROMS; r++) begin
      automatic bit                 req   = rom_quiesce_req[r] === 1'b1;
      automatic bit                 func  = rom_req[r] === 1'b1 && rom_ready[r] === 1'b1;
      automatic bit                 en    = rom_mem_en[r] === 1'b1;
      automatic bit [SM_ADDR_W-1:0] maddr = rom_mem_addr[r*SM_ADDR_W+:SM_ADDR_W];
      automatic bit [SM_ADDR_W-1:0] faddr = rom_addr[r*SM_ADDR_W+:SM_ADDR_W];

      if (req && !trm_req_q[r]) begin
        if (rom_quiesce_mode[r] === 1'b1) begin
          trm_order.push_back('{1'b1, r});
          trm_takes[r].delete();
          trm_rise[r] = trm_now;
        end
      end
      if (!req && trm_req_q[r] && trm_rise[r] >= 0) begin
        trm_fall[r] = trm_now;
        if (trm_takes[r].size() > 0 &&
            trm_now < trm_takes[r][$] + sm_ref_rom_pkg::rom_rd_lat(r))
          trm_error($sformatf("rom%0d quiesce request fell in cycle %0d, %0d cycles after the last engine read at the pins",
                              r, trm_now, trm_now - trm_takes[r][$]));
      end
      trm_req_q[r] = req;

      if (func) begin
        trm_func_takes[r]++;
        if (trm_takes[r].size() > 0 && trm_takes[r][$] == trm_now - 1)
          trm_func_after_take[r]++;
        if (en && maddr !== faddr)
          trm_error($sformatf("rom%0d macro address %0d in the cycle of a functional take of %0d",
                              r, maddr, faddr));
      end

      if (en && !func) begin
        automatic int index = trm_takes[r].size();
        any_engine = 1'b1;
        if (!req)
          trm_error($sformatf("rom%0d engine read of word %0d without a quiesce request", r, maddr));
        else if (rom_quiesce_mode[r] !== 1'b1)
          trm_error($sformatf("rom%0d engine read of word %0d in a destructive session", r, maddr));
        if (trm_abort_cycle >= 0 && trm_now > trm_abort_cycle + 1)
          trm_error($sformatf("rom%0d engine read at the pins in cycle %0d, ABORT accepted in %0d",
                              r, trm_now, trm_abort_cycle));
        if (index >= trm_stream[r].size())
          trm_error($sformatf("rom%0d read %0d of a pass of %0d reads", r, index + 1,
                              trm_stream[r].size()));
        else if (int'(maddr) != trm_stream[r][index])
          trm_error($sformatf("rom%0d read %0d of the pass is word %0d, expected %0d", r,
                              index + 1, maddr, trm_stream[r][index]));
        if (!trm_share.allowed(trm_now))
          trm_error($sformatf("rom%0d engine read in cycle %0d outside the share of %0d in %0d",
                              r, trm_now, trm_share.n, trm_share.w));
        trm_share.take(trm_now);
        trm_takes[r].push_back(trm_now);
        trm_all_takes.push_back(trm_now);
      end

      // in transparent mode the port is not ready only in an engine macro cycle
      if (rom_quiesce_ack[r] === 1'b1 && rom_quiesce_mode[r] === 1'b1 &&
          rom_ready[r] !== 1'b1) begin
        trm_ready_low[r]++;
        if (!(en && !func))
          trm_error($sformatf("rom%0d not ready in cycle %0d of a transparent pass without an engine read",
                              r, trm_now));
      end
      if (trm_in_pass(r)) in_pass = 1'b1;
    end

    if (trm_exact && in_pass && !any_engine && trm_abort_cycle < 0 &&
        trm_share.allowed(trm_now))
      trm_error($sformatf("engine read allowed by the share in cycle %0d not taken", trm_now));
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
                             bit [15:0] ram_qtimed = '0, bit [31:0] status_mask = 32'h1F1F);
  bit [31:0] data;
  tb_check_eq(status & status_mask, m.status_word() & status_mask, {what, ": TE_STATUS"});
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

// Order of the session requests at the pins against the model's, a
// timed-out memory included
task automatic trm_check_order(trm_model_t m, string what);
  if (trm_order.size() != m.requested.size())
    tb_error($sformatf("%s: %0d transparent session requests at the pins, model has %0d", what,
                       trm_order.size(), m.requested.size()));
  else
    foreach (m.requested[i])
      if (trm_order[i] != m.requested[i])
        tb_error($sformatf("%s: session request %0d is %s, expected %s", what, i,
                           sm_ref_te_rom_pkg::te_member_name(trm_order[i]),
                           sm_ref_te_rom_pkg::te_member_name(m.requested[i])));
endtask

// Model of a finished run from what the pins showed: a ROM pass is complete
// when its whole stream was read, a timed-out ROM had no pass
function automatic void trm_model_run(trm_cfg_t c, trm_model_t m, bit [3:0] qtimed,
                                      bit [15:0] ram_fail = '0, bit [31:0] ram_addr = '0);
  trm_word_t reads[$];
  int        last_ram = -1;
  m.start(c);
  for (int s = 0; s < S; s++) if (c.ram_slots[s]) last_ram = s;
  if (last_ram >= 0) m.ram_result(ram_fail, ram_addr, last_ram);
  for (int r = 0; r < TRM_ROMS; r++) begin
    if (!c.rom_slots[r]) continue;
    if (qtimed[r]) begin
      m.rom_timed_out(r);
      continue;
    end
    trm_pass_reads(r, reads);
    m.rom_pass(r, reads, trm_expected_sig(r), trm_takes[r].size() == reads.size());
  end
endfunction

// Start a run with the owners in transparent mode and the monitor on
task automatic trm_launch(trm_cfg_t c, string what, bit exact = 1'b1);
  rom_owners_set(1'b1, '0, '0);
  for (int s = 0; s < S; s++) if (c.ram_slots[s]) owner[s].expect_mode = 1'b1;
  trm_program_run(c);
  trm_begin(c, exact);
  trm_start(c, {what, ": TE START"});
endtask

// Wait for the end of a run, checking that TE_STATUS names each ROM while
// its pass runs
task automatic trm_follow(trm_cfg_t c, string what, output bit [31:0] status,
                          output bit [3:0] slot_seen);
  longint limit = trm_limit(c);
  longint t0    = longint'(cycle);
  bit     done  = 1'b0;
  slot_seen = '0;
  do begin
    wait_clk(16);
    reg_read(SM_REG_TE_STATUS, status);
    done = status[SM_TST_DONE] && !status[SM_TST_BUSY];
    for (int r = 0; r < TRM_ROMS; r++)
      if (rom_quiesce_ack[r] === 1'b1 && rom_quiesce_req[r] === 1'b1 && !done) begin
        if (status[11:8] != 4'(r) || !status[SM_TST_ROM])
          tb_error($sformatf("%s: TE_STATUS %08h during the pass of rom%0d", what, status, r));
        slot_seen[r] = 1'b1;
      end
  end while (!done && longint'(cycle) - t0 < limit);
  if (!done) tb_error($sformatf("%s: in-field run not done after %0d cycles, TE_STATUS %08h",
                                what, limit, status));
  trm_on = 1'b0;
endtask

task automatic trm_report_passes(trm_cfg_t c, string what);
  for (int r = 0; r < TRM_ROMS; r++) begin
    int n = trm_takes[r].size();
    if (!c.rom_slots[r] || n < 2) continue;
    tb_note($sformatf("%s: rom%0d pass of %0d reads took %0d cycles from first to last read, 2*N_r*max(W/N, 2) = %0d, densest window %0d of %0d",
                      what, r, n, trm_takes[r][n-1] - trm_takes[r][0],
                      sm_ref_te_rom_pkg::pass_estimate(n / 2, c.share_n, c.share_w),
                      trm_share.densest(trm_takes[r]), c.share_n));
  end
endtask

// A whole run: start, wait, model and every check
task automatic trm_run(trm_cfg_t c, trm_model_t m, string what, bit exact = 1'b1,
                       bit [3:0] qtimed = '0);
  bit [31:0] status;
  bit [31:0] keyon_before[3 + SM_ROM_MAX];
  bit [31:0] keyon_after[3 + SM_ROM_MAX];
  bit [3:0]  slot_seen;

  trm_keyon_snapshot(keyon_before);
  trm_launch(c, what, exact);
  trm_follow(c, what, status, slot_seen);
  trm_model_run(c, m, qtimed);
  for (int r = 0; r < TRM_ROMS; r++)
    if (c.rom_slots[r] && !qtimed[r]) begin
      tb_check(trm_takes[r].size() == 2 * sm_ref_rom_pkg::rom_words(r),
               $sformatf("%s: rom%0d pass made %0d engine reads, expected %0d", what, r,
                         trm_takes[r].size(), 2 * sm_ref_rom_pkg::rom_words(r)));
      tb_check(slot_seen[r], $sformatf("%s: TE_STATUS never seen naming rom%0d", what, r));
    end
  trm_report_passes(c, what);
  trm_check_end(m, status, what);
  trm_check_order(m, what);
  trm_keyon_snapshot(keyon_after);
  foreach (keyon_before[i])
    tb_check_eq(keyon_after[i], keyon_before[i],
                $sformatf("%s: key-on ROM register %0d changed", what, i));
endtask

// ============================================================================
// Tests
// ============================================================================

// ROM lists with TE_SLOTS 0, at three shares
task automatic test_rom_te_only();
  bit [3:0] lists[3]   = '{4'h7, 4'h6, 4'h6};
  int       shares[3]  = '{16, 16, 8};
  int       windows[3] = '{16, 64, 64};
  for (int r = 0; r < TRM_ROMS; r++) trm_clear_faults(r);
  foreach (lists[k]) begin
    trm_cfg_t   c = trm_new_cfg(16'h0, lists[k] & 4'((1 << TRM_ROMS) - 1), shares[k],
                                windows[k]);
    trm_model_t m = new();
    // PORT does not apply to a ROM pass, so each run takes another value
    c.port = k;
    trm_program_roms(c);
    trm_run(c, m, $sformatf("ROM list %01h at %0d in %0d, PORT %0d", lists[k], shares[k],
                            windows[k], k));
  end
endtask

// Refused TE STARTs and locked writes
task automatic test_rom_te_refusals();
  trm_cfg_t  c;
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
  trm_launch(c, "slow pass", 1'b0);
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
  c.te_busy = 1'b1;
  trm_start(c, "TE START while TE_STATUS.BUSY");
  reg_write_expect(SM_REG_CTRL, 32'h1 << SM_CMD_START, 1'b1, "START while TE_STATUS.BUSY");

  // ABORT ends it, and the cut pass compares nothing
  reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b1, 0));
  trm_wait_done(20000, status);
  trm_on = 1'b0;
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

// Mission reads on the ROM ports during passes, at read latency 1 and 2
task automatic test_rom_te_traffic();
  int rates[2] = '{100, 0};
  rates[1] = $urandom_range(70, 20);
  for (int r = 0; r < TRM_ROMS; r++) trm_clear_faults(r);
  foreach (rates[k]) begin
    int         share = (k == 0) ? 16 : $urandom_range(12, 4);
    int         window = (k == 0) ? 16 : $urandom_range(64, 16);
    trm_cfg_t   c = trm_new_cfg(16'h0, 4'h6, share, window);
    trm_model_t m = new();
    string      what = $sformatf("traffic at %0d %% on ROMs 1 and 2, share %0d in %0d", rates[k],
                                 share, window);
    trm_program_roms(c);
    for (int r = 0; r < TRM_ROMS; r++) node.rom_owners[r].reset_counters();
    trm_launch(c, what);
    for (int r = 1; r <= 2; r++) begin
      node.rom_owners[r].rate_pct   = rates[k];
      node.rom_owners[r].traffic_en = 1'b1;
    end
    begin
      bit [31:0] status;
      bit [3:0]  slot_seen;
      trm_follow(c, what, status, slot_seen);
      for (int r = 1; r <= 2; r++) node.rom_owners[r].traffic_en = 1'b0;
      rom_owners_drain();
      trm_model_run(c, m, '0);
      trm_report_passes(c, what);
      trm_check_end(m, status, what);
      trm_check_order(m, what);
    end
    for (int r = 1; r <= 2; r++) begin
      tb_check(node.rom_owners[r].reads_checked > 0 && node.rom_owners[r].mismatches == 0,
               $sformatf("%s: rom%0d owner checked %0d reads, %0d mismatches", what, r,
                         node.rom_owners[r].reads_checked, node.rom_owners[r].mismatches));
      tb_check(node.rom_owners[r].max_wait <= 1,
               $sformatf("%s: rom%0d request waited %0d cycles", what, r, node.rom_owners[r].max_wait));
      tb_check(trm_func_after_take[r] > 0 && trm_ready_low[r] > 0,
               $sformatf("%s: rom%0d no functional read met an engine read (%0d after a take, ready low %0d cycles)",
                         what, r, trm_func_after_take[r], trm_ready_low[r]));
      tb_note($sformatf("%s: rom%0d %0d functional reads, %0d waited, %0d taken in the cycle after an engine read",
                        what, r, node.rom_owners[r].reads, node.rom_owners[r].waits, trm_func_after_take[r]));
    end
  end
endtask

// A fault on the last read of the last ROM: every fail indication before
// the TE_DONE interrupt
task automatic test_rom_te_last_read();
  sm_tb_rom_pkg::rom_fault_t f;
  trm_cfg_t   c = trm_new_cfg(16'h0020, 4'h6, 16, 16);
  trm_model_t m = new();
  bit [31:0]  status;
  bit [3:0]   slot_seen;
  string      what = "fault on the last read of rom2";

  for (int r = 0; r < TRM_ROMS; r++) trm_clear_faults(r);
  f.kind    = sm_tb_rom_pkg::RF_READ;
  f.addr    = 0;
  f.other   = 0;
  f.bit_idx = $urandom_range(sm_ref_rom_pkg::rom_width(2) - 1);
  f.value   = 1'b0;
  f.count   = 2;
  node.rom_stores[2].add_fault(f);

  trm_program_roms(c);
  reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_TE_DONE);
  trm_launch(c, what, 1'b0);
  trm_follow(c, what, status, slot_seen);
  trm_model_run(c, m, '0);
  tb_check(m.rom_fail == 4'b0100, $sformatf("%s: model finds rom fails %b", what, m.rom_fail));
  trm_check_end(m, status, what);
  trm_check_order(m, what);
  tb_check(trm_irq_rise >= 0 && trm_alarm_at_irq,
           $sformatf("%s: infield_alarm %b in the cycle irq rose (%0d)", what, trm_alarm_at_irq,
                     trm_irq_rise));
  tb_check(trm_takes[2].size() == 2 * sm_ref_rom_pkg::rom_words(2),
           $sformatf("%s: rom2 made %0d reads", what, trm_takes[2].size()));
  if (trm_takes[2].size() > 0) begin
    longint last = trm_takes[2][trm_takes[2].size()-1];
    longint rel  = -1;
    foreach (trm_rel[i]) if (trm_rel[i] > trm_rise[2]) rel = trm_rel[i];
    tb_check(rel > last + sm_ref_rom_pkg::rom_rd_lat(2),
             $sformatf("%s: tokens of the rom2 pass released in cycle %0d, last read at the pins in %0d",
                       what, rel, last));
    tb_check(trm_irq_rise > last, $sformatf("%s: irq rose in %0d, before the last read in %0d",
                                            what, trm_irq_rise, last));
  end
  reg_write(SM_REG_INT_EN, 32'h0);
  trm_clear_faults(2);

  // the same fault on the first read instead
  c = trm_new_cfg(16'h0, 4'h4, 16, 16);
  f.count = 1;
  node.rom_stores[2].add_fault(f);
  m = new();
  trm_run(c, m, "fault on the first read of rom2");
  tb_check(m.rom_fail == 4'b0100, "fault on the first read not found by the model");
  trm_clear_faults(2);
endtask

// Key-on run of the ROMs in roms, with the owners in destructive mode
task automatic trm_keyon_run(bit [3:0] roms, string what, output bit [31:0] status);
  bit ok;
  rom_owners_set(1'b0, '0, '0);
  set_slots(16'h0);
  for (int r = 0; r < TRM_ROMS; r++) begin
    reg_write(slot_reg(SM_REG_ROM_CFG, r), {23'd0, roms[r], 8'h01});
    reg_write(slot_reg(SM_REG_ROM_EXP, r), trm_expected_sig(r));
  end
  reg_write(SM_REG_MODE, mode_word(1'b1, SM_ALGO_MATS, 1'b0));
  start_run();
  wait_done(200000, ok);
  read_status(status);
endtask

// Alarm: in-field ROM fails only, held until the next accepted TE START
task automatic test_rom_te_alarm();
  trm_cfg_t   c = trm_new_cfg(16'h0, 4'h4, 16, 16);
  trm_model_t m = new();
  bit [31:0]  status;
  bit [31:0]  te_fail;
  bit [31:0]  rom_te_fail;
  bit [31:0]  repair;
  bit [31:0]  data;
  int         addr = $urandom_range(sm_ref_rom_pkg::rom_words(2) - 1);
  int         bit_idx = $urandom_range(sm_ref_rom_pkg::rom_width(2) - 1);
  trm_sig_t   keyon_sig;
  bit         alarm_seen;

  for (int r = 0; r < TRM_ROMS; r++) trm_clear_faults(r);
  trm_add_flip(2, addr, bit_idx);

  // a key-on fail leaves the alarm low
  alarm_seen = 1'b0;
  fork
    begin
      trm_keyon_run(4'h4, "key-on run of faulty rom2", status);
    end
    begin
      while (run_done !== 1'b1) begin
        @(posedge clk);
        if (infield_alarm === 1'b1) alarm_seen = 1'b1;
      end
    end
  join
  tb_check(!alarm_seen, "infield_alarm rose in a key-on run with a ROM fail");
  keyon_sig = node.rom_stores[2].session_signature(sm_ref_rom_pkg::rom_words(2),
                                                             node.rom_stores[2].pass_index);
  reg_check(SM_REG_ROM_FAIL, 32'h4, "ROM_FAIL after the key-on run");
  reg_check(slot_reg(SM_REG_ROM_SIG, 2), keyon_sig, "ROM_SIG2 after the key-on run");

  // an in-field fail raises it
  trm_program_roms(c);
  trm_run(c, m, "in-field pass of faulty rom2");
  tb_check(m.rom_fail == 4'b0100, "model finds no in-field fail");

  // it stays high through reads, interrupt clears and a key-on fail
  for (int k = 0; k < 3; k++) begin
    reg_read(SM_REG_ROM_TE_FAIL, rom_te_fail);
    reg_read(SM_REG_TE_FAIL, te_fail);
    reg_read(SM_REG_REPAIR_STATUS, repair);
    tb_check(infield_alarm === ((rom_te_fail != 0) || (te_fail != 0) || repair[SM_RSTAT_LOAD_ERR]),
             $sformatf("infield_alarm %b against ROM_TE_FAIL %h, TE_FAIL %h, LOAD_ERR %b",
                       infield_alarm, rom_te_fail, te_fail, repair[SM_RSTAT_LOAD_ERR]));
    reg_write(SM_REG_INT_STATUS, 32'h1FF);
  end
  tb_check(infield_alarm === 1'b1, "infield_alarm low after the in-field fail");
  alarm_seen = 1'b1;
  fork
    begin
      trm_keyon_run(4'h4, "second key-on run of faulty rom2", status);
    end
    begin
      while (run_done !== 1'b1) begin
        @(posedge clk);
        if (infield_alarm !== 1'b1) alarm_seen = 1'b0;
      end
    end
  join
  tb_check(alarm_seen && infield_alarm === 1'b1, "infield_alarm fell during a key-on run");
  keyon_sig = node.rom_stores[2].session_signature(sm_ref_rom_pkg::rom_words(2),
                                                             node.rom_stores[2].pass_index);
  reg_check(SM_REG_ROM_FAIL, 32'h4, "ROM_FAIL after the second key-on run");
  reg_check(slot_reg(SM_REG_ROM_SIG, 2), keyon_sig, "ROM_SIG2 after the second key-on run");
  reg_check(SM_REG_ROM_TE_FAIL, 32'h4, "ROM_TE_FAIL after the second key-on run");

  // a good pass: the accepted TE START clears the alarm, and it stays low
  trm_clear_faults(2);
  m = new();
  trm_launch(c, "good pass of rom2");
  wait_clk(4);
  tb_check(infield_alarm === 1'b0, "infield_alarm still high 4 cycles after an accepted TE START");
  alarm_seen = 1'b0;
  fork
    begin
      bit [3:0] slot_seen;
      trm_follow(c, "good pass of rom2", status, slot_seen);
    end
    begin
      while (trm_on) begin
        @(posedge clk);
        if (infield_alarm === 1'b1) alarm_seen = 1'b1;
      end
    end
  join
  tb_check(!alarm_seen, "infield_alarm rose during a good in-field pass");
  trm_model_run(c, m, '0);
  trm_check_end(m, status, "good pass of rom2");
  reg_check(SM_REG_ROM_FAIL, 32'h4, "ROM_FAIL after the good in-field pass");
  reg_check(slot_reg(SM_REG_ROM_SIG, 2), keyon_sig, "ROM_SIG2 after the good in-field pass");
  reg_read(slot_reg(SM_REG_ROM_TE_SIG, 2), data);
  tb_check_eq(data, trm_expected_sig(2), "ROM_TE_SIG2 of the good pass");
endtask

// A ROM owner that never acknowledges
task automatic test_rom_te_qtimeout();
  bit [15:0] case_ram[3]   = '{16'h0, 16'h0, 16'h0020};
  bit [3:0]  case_roms[3]  = '{4'h6, 4'h6, 4'h2};
  bit [3:0]  case_never[3] = '{4'h4, 4'h2, 4'h2};
  reg_write(SM_REG_QTIMEOUT, 32'd48);
  for (int r = 0; r < TRM_ROMS; r++) trm_clear_faults(r);
  foreach (case_ram[k]) begin
    trm_cfg_t   c = trm_new_cfg(case_ram[k], case_roms[k], 16, 16);
    trm_model_t m = new();
    bit [31:0]  status;
    bit [31:0]  keyon_qtimed;
    bit [3:0]   slot_seen;
    string      what = $sformatf("RAM list %04h, ROM list %01h, rom owners %01h never acknowledge",
                                 case_ram[k], case_roms[k], case_never[k]);
    trm_program_roms(c);
    reg_read(SM_REG_ROM_QTIMED, keyon_qtimed);
    trm_launch(c, what, 1'b0);
    rom_owners_set(1'b1, case_never[k], '0);
    trm_follow(c, what, status, slot_seen);
    trm_model_run(c, m, case_never[k]);
    trm_check_end(m, status, what);
    trm_check_order(m, what);
    reg_check(SM_REG_ROM_QTIMED, keyon_qtimed, {what, ": key-on ROM_QTIMED"});
    rom_owners_set(1'b1, '0, '0);
  end
  reg_write(SM_REG_QTIMEOUT, 32'd1024);
endtask

// ABORT in each stage of a pass, on good and faulty ROMs
task automatic test_rom_te_abort();
  // stages: engine reads at the pins before the ABORT, -1 before the grant,
  // -2 at the rise of the second ROM's request
  int stages[7];
  int n = sm_ref_rom_pkg::rom_words(2);
  stages = '{-1, 1, n, 2 * n - 2, 2 * n - 1, 2 * n, -2};
  for (int faulty = 0; faulty < 2; faulty++)
    foreach (stages[k]) begin
      trm_cfg_t   c = trm_new_cfg(16'h0, (stages[k] == -2) ? 4'h6 : 4'h4, 16, 16);
      trm_model_t m = new();
      bit [31:0]  status;
      string      what = $sformatf("ABORT at stage %0d of a %s rom2 pass", stages[k],
                                   faulty ? "faulty" : "good");
      bit         complete;
      for (int r = 0; r < TRM_ROMS; r++) trm_clear_faults(r);
      if (faulty) trm_add_flip(2, 0, 0);
      trm_program_roms(c);
      node.rom_owners[2].ack_delay = (stages[k] < 0) ? 60 : 3;
      trm_launch(c, what, 1'b0);
      if (stages[k] == -2) wait (rom_quiesce_req[2] === 1'b1);
      else if (stages[k] > 0) wait (trm_takes[2].size() >= stages[k]);
      reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b1, 0));
      trm_wait_done(20000, status);
      wait_clk(8);
      trm_on = 1'b0;
      node.rom_owners[2].ack_delay = 3;

      complete = trm_takes[2].size() == 2 * n;
      trm_model_run(c, m, '0);
      m.aborted = 1'b1;
      tb_note($sformatf("%s: ABORT accepted in cycle %0d, %0d session requests and %0d reads at the pins, pass %s",
                        what, trm_abort_cycle, trm_order.size(), trm_takes[2].size(),
                        complete ? "complete" : "cut"));
      if (!(rom_quiesce_req[2] === 1'b0 || trm_takes[2].size() == 0))
        tb_error({what, ": rom2 still requested"});
      // SLOT and ROM name the last session request, so they are compared
      // only where the request reached the pins
      trm_check_end(m, status, what, '0,
                    (stages[k] == -1 && trm_order.size() == 0) ? 32'h00FF : 32'h1F1F);
      tb_check(trm_abort_cycle >= 0, {what, ": ABORT write not seen at the APB pins"});
      if (stages[k] == -1) tb_check(trm_takes[2].size() == 0, {what, ": reads after the ABORT"});
      if (stages[k] == -2) tb_check(trm_takes[2].size() == 0 && m.sig_valid[1],
                                    {what, ": rom1 not compared or rom2 read"});
    end
endtask

// Core reset in the middle of a pass, with mission reads
task automatic test_rom_te_core_reset();
  trm_cfg_t   c = trm_new_cfg(16'h0, 4'h4, 16, 16);
  trm_model_t m = new();
  bit [31:0]  status;
  bit [3:0]   slot_seen;
  reg_info_t  regs[$];
  int         first_ready = -1;
  int         ram_ready = -1;

  for (int r = 0; r < TRM_ROMS; r++) trm_clear_faults(r);
  trm_program_roms(c);
  trm_launch(c, "pass cut by rst_n", 1'b0);
  node.rom_owners[2].rate_pct   = 100;
  node.rom_owners[2].traffic_en = 1'b1;
  wait (trm_takes[2].size() >= 200);
  trm_on = 1'b0;

  // reset, and the cycle the ROM port and an idle RAM port are ready again
  fork
    pulse_rst(3);
    begin
      int count = 0;
      @(negedge rst_n);
      @(posedge rst_n);
      while (count < 64 && (first_ready < 0 || ram_ready < 0)) begin
        @(posedge clk);
        if (first_ready < 0 && rom_ready[2] === 1'b1) first_ready = count;
        if (ram_ready < 0 && func_ready[S-1] === 1'b1) ram_ready = count;
        count++;
      end
    end
  join
  tb_check(first_ready >= 0 && first_ready == ram_ready,
           $sformatf("rom_ready rose %0d cycles after rst_n, func_ready of slot 15 %0d",
                     first_ready, ram_ready));
  wait_clk(8);
  tb_check(rom_quiesce_req === '0, "ROM quiesce request held through the core reset");
  tb_check(pwr.held[0] == 0, "tokens held after the core reset");
  tb_check(infield_alarm === 1'b0, "infield_alarm after the core reset");
  node.rom_owners[2].traffic_en = 1'b0;
  rom_owners_drain();
  tb_check(node.rom_owners[2].mismatches == 0, "mission reads around the core reset gave wrong data");

  // every TE and ROM register back at reset
  reg_check(SM_REG_TE_STATUS, 32'h0, "TE_STATUS after the core reset");
  reg_check(SM_REG_TE_SHARE, SM_TE_SHARE_RESET, "TE_SHARE after the core reset");
  reg_check(SM_REG_TE_FAIL_ADDR, 32'h0, "TE_FAIL_ADDR after the core reset");
  regs.delete();
  add_rom_window(regs);
  foreach (regs[i])
    reg_check(regs[i].addr, regs[i].reset, $sformatf("%s after the core reset", regs[i].name));

  // the next pass starts from 0xFFFFFFFF
  trm_program_roms(c);
  trm_run(c, m, "pass after the core reset");
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_rom_te_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "rom_te_only":        test_rom_te_only();
    "rom_te_refusals":    test_rom_te_refusals();
    "rom_te_traffic":     test_rom_te_traffic();
    "rom_te_last_read":   test_rom_te_last_read();
    "rom_te_alarm":       test_rom_te_alarm();
    "rom_te_qtimeout":    test_rom_te_qtimeout();
    "rom_te_abort":       test_rom_te_abort();
    "rom_te_core_reset":  test_rom_te_core_reset();
    default:              found = 1'b0;
  endcase
endtask
