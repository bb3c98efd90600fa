// ============================================================================
// tests_ecc_encfail.svh : ECC_ENC_FAIL register at the top level
// ============================================================================

// ============================================================================
// Monitors
// ============================================================================
// Static, because Verilator gives a forked branch its own copy of the
// automatic variables of the task that forks it
bit        ef_poll_on;
bit [15:0] ef_poll_allowed;
bit [15:0] ef_poll_last;
int        ef_poll_reads;
int        ef_poll_set_reads;
string     ef_poll_what;
bit        ef_start_seen;
bit        ef_irq_watch;
int        ef_irq_high;

sm_tb_sb_pkg::slot_status_t ef_status;

// ECC slots by size, smallest first, for the in-field run
int ef_infield_order[4] = '{7, 6, 2, 0};

// Register value the test expects, from the rules of the specification
bit [15:0] ef_value;
int        ef_lo;
int        ef_hi;

// Accepted CTRL write with START in an enabled lane
always @(posedge clk) begin
  if (apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 && apb_bus.pready === 1'b1 &&
      apb_bus.pwrite === 1'b1 && apb_bus.pslverr === 1'b0 &&
      {apb_bus.paddr[11:2], 2'b00} == SM_REG_CTRL && apb_bus.pstrb[0] === 1'b1 &&
      apb_bus.pwdata[SM_CMD_START] === 1'b1)
    ef_start_seen = 1'b1;
  if (ef_irq_watch && irq !== 1'b0) ef_irq_high++;
end

// TAP reads of ECC_ENC_FAIL while a run goes on, from the first cycle after
// its START. A set bit stays set, and no bit outside the run's expected
// fails may appear.
task automatic ef_tap_poll();
  wait (ef_start_seen || !ef_poll_on);
  while (ef_poll_on) begin
    bit [31:0] data;
    bit [1:0]  status;
    tap_read(SM_REG_ECC_ENC_FAIL, data, status);
    if (status != TAP_OK) begin
      tb_error($sformatf("%s: TAP read of ECC_ENC_FAIL during the run ended %s", ef_poll_what,
                         sm_tb_jtag_pkg::status_name(status)));
    end else begin
      if ((data & ~32'(ef_poll_allowed)) != '0)
        tb_error($sformatf("%s: ECC_ENC_FAIL 0x%08h during the run, expected bits only in 0x%04h",
                           ef_poll_what, data, ef_poll_allowed));
      if ((ef_poll_last & ~data[15:0]) != '0)
        tb_error($sformatf("%s: ECC_ENC_FAIL 0x%04h during the run after 0x%04h, a set bit fell",
                           ef_poll_what, data[15:0], ef_poll_last));
      ef_poll_last = ef_poll_last | data[15:0];
      ef_poll_reads++;
      if (data != '0) ef_poll_set_reads++;
    end
    wait_clk($urandom_range(40, 1));
  end
endtask

// ============================================================================
// Shared steps
// ============================================================================
// ECC_ENC_FAIL through APB, and through the TAP as well when asked
task automatic ef_expect(string what, bit tap = 1'b0);
  bit [31:0] data;
  reg_read(SM_REG_ECC_ENC_FAIL, data);
  if (data !== 32'(ef_value))
    tb_error($sformatf("%s: ECC_ENC_FAIL reads 0x%08h, expected 0x%04h", what, data, ef_value));
  if (tap) tap_check(SM_REG_ECC_ENC_FAIL, 32'(ef_value), what);
endtask

// The other sticky bits and the ECC interrupt source stay clear, because
// test accesses never set them
task automatic ef_quiet_sources(string what);
  bit [31:0] data;
  check_ecc_status(what);
  reg_read(SM_REG_ECC_CORR, data);
  tb_check_eq(data, 0, {what, ": ECC_CORR"});
  reg_read(SM_REG_ECC_UNCORR, data);
  tb_check_eq(data, 0, {what, ": ECC_UNCORR"});
  reg_read(SM_REG_ECC_PARTIAL, data);
  tb_check_eq(data, 0, {what, ": ECC_PARTIAL"});
  reg_read(SM_REG_INT_STATUS, data);
  tb_check(!data[SM_INT_ECC], $sformatf("%s: INT_STATUS 0x%03h has ECC set", what, data));
  tb_check(ef_irq_high == 0,
           $sformatf("%s: irq high in %0d cycles with only INT_EN.ECC set", what, ef_irq_high));
endtask

// W1C through APB, the change worked out from the byte lanes
task automatic ef_apb_write(bit [31:0] data, bit [3:0] strb, bit [2:0] prot, string what);
  bit        err;
  bit [31:0] ones;
  apb.write(SM_REG_ECC_ENC_FAIL, data, strb, prot, err);
  if (err !== !prot[0])
    tb_error($sformatf("%s: W1C 0x%08h with pstrb %b pprot %b got pslverr=%b", what, data, strb,
                       prot, err));
  ones = data;
  for (int b = 0; b < 4; b++) if (!strb[b]) ones[8*b +: 8] = 8'h00;
  if (prot[0]) ef_value = ef_value & ~ones[15:0];
  ef_expect(what);
endtask

task automatic ef_tap_write(bit [31:0] data, string what);
  tap_write_ok(SM_REG_ECC_ENC_FAIL, data, what);
  ef_value = ef_value & ~data[15:0];
  ef_expect(what, 1'b1);
endtask

// A stuck data cell and a stuck check-bit cell in each ECC slot of coded,
// and a stuck cell in each plain slot of plain, in words lo to hi
function automatic void ef_faults(bit [15:0] coded, bit [15:0] plain, ref fault_t faults[$]);
  faults.delete();
  for (int s = 0; s < S; s++) begin
    int k;
    if (coded[s]) begin
      k = slot_data_bits(s);
      faults.push_back(make_fault(FK_SAF, s, $urandom_range(ef_hi, ef_lo),
                                  $urandom_range(k - 1, 0), .value(1'($urandom))));
      faults.push_back(make_fault(FK_SAF, s, $urandom_range(ef_hi, ef_lo),
                                  k + $urandom_range(slot_check_bits(s) - 1, 0),
                                  .value(1'($urandom))));
    end
    if (plain[s])
      faults.push_back(make_fault(FK_SAF, s, $urandom_range(ef_hi, ef_lo),
                                  $urandom_range(slot_width(s) - 1, 0), .value(1'($urandom))));
  end
endfunction

// A number of ECC slots of the table, drawn at random
function automatic bit [15:0] ef_pick(bit [15:0] ecc, int count);
  bit [15:0] picked;
  int        list[$];
  for (int s = 0; s < S; s++) if (ecc[s]) list.push_back(s);
  list.shuffle();
  picked = '0;
  for (int n = 0; n < count && n < list.size(); n++) picked[list[n]] = 1'b1;
  return picked;
endfunction

function automatic int ef_any_bit(bit [15:0] bits);
  int list[$];
  for (int s = 0; s < 16; s++) if (bits[s]) list.push_back(s);
  if (list.size() == 0) return -1;
  return list[$urandom_range(list.size() - 1, 0)];
endfunction

// One March run over the window against the model. expected is the set of
// ECC slots whose faults the test placed for an encoder-path run to find.
task automatic ef_run(string what, bit [15:0] slots, bit enc, bit raw, int port_mode,
                      fault_t faults[$], bit [15:0] expected, output march_model_t m);
  march_cfg_t    c;
  march_result_t r;
  bit [31:0]     data;
  bit [15:0]     ecc;

  ecc         = march_ecc_slots();
  c           = em_cfg(slots, ef_lo, ef_hi, enc ? EM_WALK : (EM_WALK | 5'h01), enc);
  c.port_mode = port_mode;
  m           = new();
  march_load(m, 1'b1);
  foreach (faults[i]) begin
    march_fault(m, faults[i]);
    tb_note($sformatf("%s: fault %s", what, fault_name(faults[i])));
  end
  em_repair_mode(c, raw);
  reg_write(SM_REG_INT_STATUS, 32'h1FF);

  ef_poll_what      = what;
  ef_poll_allowed   = enc ? expected : 16'h0;
  ef_poll_last      = '0;
  ef_poll_reads     = 0;
  ef_poll_set_reads = 0;
  ef_start_seen     = 1'b0;
  ef_poll_on        = 1'b1;
  ef_irq_high       = 0;
  ef_irq_watch      = 1'b1;
  fork
    ef_tap_poll();
  join_none
  march_execute(c, m, march_default_opts(), r);
  ef_poll_on = 1'b0;
  wait fork;
  wait_clk(8);
  ef_irq_watch = 1'b0;

  // the model's fails are the ones placed
  tb_check(m.enc_fail == (enc ? expected : 16'h0),
           $sformatf("%s: model ECC_ENC_FAIL %04h, the faults were placed for %04h", what,
                     m.enc_fail, enc ? expected : 16'h0));
  tb_check((m.slot_fail & ecc) == expected,
           $sformatf("%s: model SLOT_FAIL %04h on the ECC slots, faults placed in %04h", what,
                     m.slot_fail, expected));
  tb_check((m.slot_fail & ~ecc) != '0,
           $sformatf("%s: no plain slot fails in the model (SLOT_FAIL %04h)", what, m.slot_fail));

  // register against the model, plain slots at 0 although they failed
  ef_value = m.enc_fail;
  ef_expect({what, ", at the end"}, 1'b1);
  status_mon.read_status(ef_status);
  tb_check((ef_status.slot_fail & ~ecc) != '0,
           $sformatf("%s: SLOT_FAIL %04h shows no failing plain slot", what,
                     ef_status.slot_fail));
  tb_check(ef_poll_reads > 0, $sformatf("%s: no TAP read of ECC_ENC_FAIL during the run", what));
  $display("%s: SLOT_FAIL %04h ECC_ENC_FAIL %04h, %0d TAP reads in the run, %0d of them nonzero",
           what, r.slot_fail, r.enc_fail, ef_poll_reads, ef_poll_set_reads);
  ef_quiet_sources(what);
  reg_read(SM_REG_STATUS, data);
  tb_check(data[SM_ST_DONE] && !data[SM_ST_BUSY], $sformatf("%s: STATUS %08h", what, data));
endtask

// ============================================================================
// In-field CHECK finding stuck check-bit cells
// ============================================================================
// Run with ENC_PATH set in MODE, which the in-field engine ignores
task automatic ef_infield(int s, string what);
  te_model_t m;
  te_cfg_t   c;
  bit [31:0] status;
  int        k;

  k         = slot_data_bits(s);
  m         = new();
  c         = new();
  c.slots   = 16'h1 << s;
  c.port    = SM_TE_PORT_A;
  c.share_n = 16;
  c.share_w = 16;
  c.log_en  = 1'b1;
  te_load(m, c.slots, $urandom);
  for (int n = 0; n < 3; n++) begin
    fault_t f;
    f = make_fault(FK_SAF, s, 5 + 8 * n, (n == 2) ? $urandom_range(k - 1, 0) :
                   k + $urandom_range(slot_check_bits(s) - 1, 0), .value(1'($urandom)));
    mem[s].add_fault(f);
    m.mem[s].add_fault(f);
    tb_note($sformatf("%s: fault %s", what, fault_name(f)));
  end
  m.run(c);
  tb_check(m.te_fail == c.slots, $sformatf("%s: model TE_FAIL %04h", what, m.te_fail));

  te_mon_clear();
  te_take_snapshot(c.slots);
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
  te_program(c.slots, c.port, c.share_n, c.share_w, 1'b1);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MARCHC, 1'b1) | (32'h1 << SM_MODE_ENC_PATH));
  ef_irq_high  = 0;
  ef_irq_watch = 1'b1;
  te_mon_en    = 1'b1;
  te_run(m, c.slots, c.port, c.share_n, c.share_w, 1'b1, status);
  wait_clk(8);
  te_mon_en    = 1'b0;
  ef_irq_watch = 1'b0;
  te_check_ops(m, c.slots);
  te_check_end(m, status);
  te_check_contents(c.slots, what);
  ef_expect({what, ", after the run"}, 1'b1);
  ef_quiet_sources(what);
  mem[s].clear_faults();
  te_owners_default(c.slots);
  reg_write(SM_REG_MODE, 32'h0);
endtask

// ============================================================================
// Commands that are not an accepted START
// ============================================================================
task automatic ef_other_commands(bit [15:0] slots, string what);
  march_cfg_t c;
  bit         err;
  bit [31:0]  data;

  c = em_cfg(slots, ef_lo, ef_hi, EM_WALK, 1'b1);

  // START refusals of the encoder-path mode
  c.bira_en = 1'b1;
  em_start_refused(c, 1'b1, {what, ", ENC_PATH with BIRA_EN"});
  ef_expect({what, ", START refused with BIRA_EN"});
  c.bgsel = 5'h0F;
  em_start_refused(c, 1'b1, {what, ", ENC_PATH with BIRA_EN, no walking background"});
  ef_expect({what, ", START refused with BIRA_EN, no walking background"});
  c.bira_en = 1'b0;
  em_start_refused(c, 1'b1, {what, ", ENC_PATH with BGSEL 0F"});
  ef_expect({what, ", START refused with BGSEL 0F"});
  c.bgsel = 5'h01;
  em_start_refused(c, 1'b1, {what, ", ENC_PATH with BGSEL 01"});
  ef_expect({what, ", START refused with BGSEL 01"}, 1'b1);
  reg_write(SM_REG_REPAIR_MODE, 32'h0);

  // a set-up that would be accepted, with START kept from the register
  c.bgsel = EM_WALK;
  em_repair_mode(c, 1'b0);
  march_program(c);
  reg_write_expect(SM_REG_CTRL, 32'h1 << SM_CMD_START, 1'b1, {what, ", unprivileged START"},
                   4'hF, 3'b000);
  reg_write_expect(SM_REG_CTRL, 32'h1 << SM_CMD_START, 1'b0, {what, ", START with no lane"},
                   4'h0);
  // START outside the enabled lanes. Whether this write ends with PSLVERR
  // is not specified, so only its effect is checked.
  apb.write(SM_REG_CTRL, 32'hFFFF_FF00 | (32'h1 << SM_CMD_START), 4'b1110, PROT_PRIV, err);
  reg_write_expect(SM_REG_CTRL, (32'h1 << SM_CMD_START) | (32'h1 << SM_CMD_ABORT), 1'b1,
                   {what, ", START with ABORT"});
  reg_write_expect(SM_REG_CTRL, (32'h1 << SM_CMD_START) | (32'h1 << SM_CMD_RESUME), 1'b1,
                   {what, ", START with RESUME"});
  wait_clk(20);
  reg_read(SM_REG_STATUS, data);
  tb_check(!data[SM_ST_BUSY], $sformatf("%s: STATUS %08h, a run started", what, data));
  ef_expect({what, ", after STARTs that were not taken"});

  // other commands while idle
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_ABORT);
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_RESUME);
  ef_expect({what, ", after FIFO_CLR, ABORT and RESUME while idle"});

  // clears of the other sticky registers and the interrupt sources
  reg_write(SM_REG_ECC_CORR, 32'hFFFF_FFFF);
  reg_write(SM_REG_ECC_UNCORR, 32'hFFFF_FFFF);
  reg_write(SM_REG_ECC_PARTIAL, 32'hFFFF_FFFF);
  reg_write(SM_REG_INT_STATUS, 32'hFFFF_FFFF);
  ef_expect({what, ", after clears of the other sticky registers"}, 1'b1);
endtask

// ============================================================================
// Test
// ============================================================================
task automatic ecc_enc_fail_reg();
  bit [15:0]    ecc;
  bit [15:0]    plain;
  bit [15:0]    slots;
  bit [15:0]    faulty;
  bit [15:0]    raw_prior;
  fault_t       faults[$];
  march_model_t m;
  int           ecc_count;
  int           clean;
  int           bit_a;
  int           bit_b;
  int           bit_c;
  int           infield_slot;
  bit [31:0]    data;

  ecc   = march_ecc_slots();
  plain = 16'h0028;
  slots = ecc | plain;
  ecc_count = $countones(ecc);
  if (ecc_count < 4 || (plain & ecc) != '0) begin
    tb_error($sformatf("the test needs four ECC slots and plain slots 3 and 5, ECC slots %04h",
                       ecc));
    return;
  end
  ef_lo = $urandom_range(100, 0);
  ef_hi = ef_lo + 7;
  tap_start();

  // reset value, every source cleared, only the ECC source enabled
  ef_value = '0;
  ef_expect("after power-on", 1'b1);
  reg_write(SM_REG_INT_STATUS, 32'h1FF);
  reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_ECC);

  // first run: every ECC slot but one and plain slot 3 faulty
  faulty = ef_pick(ecc, ecc_count - 1);
  ef_faults(faulty, 16'h0008, faults);
  ef_run("first encoder-path run", slots, 1'b1, 1'b0, SM_PORTM_ELEM, faults, faulty, m);

  // Bits a and b are cleared one at a time and c is kept. Slot 7, the
  // smallest, is never c, so that the in-field run can stay short.
  bit_c = ef_any_bit(ef_value & ~16'h0080);
  if (bit_c < 0) bit_c = ef_any_bit(ef_value);
  bit_a = ef_any_bit(ef_value & ~(16'h1 << bit_c));
  bit_b = ef_any_bit(ef_value & ~(16'h1 << bit_c) & ~(16'h1 << bit_a));

  // W1C through APB: refused, no lane, other lanes, other bits, one bit
  ef_apb_write(32'hFFFF_FFFF, 4'hF, 3'b000, "unprivileged W1C");
  ef_apb_write(32'hFFFF_FFFF, 4'h0, PROT_PRIV, "W1C with no lane");
  ef_apb_write(32'hFFFF_FFFF, 4'b1110, PROT_PRIV, "W1C on lanes 1 to 3");
  ef_apb_write(~32'(ef_value), 4'hF, PROT_PRIV, "W1C of the clear bits");
  ef_apb_write(32'h0, 4'hF, PROT_PRIV, "W1C of no bit");
  ef_apb_write(~(32'hFF << (8 * (bit_a / 8))) | (32'h1 << bit_a), 4'b0001 << (bit_a / 8),
               PROT_PRIV, $sformatf("W1C of bit %0d on its lane alone", bit_a));

  // W1C through the TAP, every lane enabled
  ef_tap_write(32'h0, "TAP W1C of no bit");
  ef_tap_write(~32'(ef_value), "TAP W1C of the clear bits");
  ef_tap_write(32'h1 << bit_b, $sformatf("TAP W1C of bit %0d", bit_b));
  tb_check(ef_value == (16'h1 << bit_c),
           $sformatf("ECC_ENC_FAIL %04h after two single-bit clears, bit %0d expected", ef_value,
                     bit_c));

  // in-field CHECK with stuck cells, on a slot whose bit is clear
  infield_slot = -1;
  foreach (ef_infield_order[i])
    if (infield_slot < 0 && ecc[ef_infield_order[i]] && !ef_value[ef_infield_order[i]])
      infield_slot = ef_infield_order[i];
  if (infield_slot < 0) tb_error($sformatf("no ECC slot left clear in %04h", ef_value));
  else ef_infield(infield_slot, $sformatf("in-field CHECK of slot %0d", infield_slot));

  // refused STARTs and other commands
  ef_other_commands(slots, "idle");

  // second run on port B, the slot still set now fault-free: START clears it
  faulty = ecc & ~(16'h1 << bit_c);
  ef_faults(faulty, 16'h0008, faults);
  ef_run("second encoder-path run, port B", slots, 1'b1, 1'b0, SM_PORTM_B, faults, faulty, m);

  // raw run with the same faults: START clears the bits, raw fails set none
  raw_prior = ef_value;
  tb_check(raw_prior != '0, "ECC_ENC_FAIL clear before the raw run");
  ef_run("raw run with the same faults", slots, 1'b0, 1'b0, SM_PORTM_ELEM, faults, faulty, m);

  // third run with RAW set, then functional events of the other sources
  faulty = ef_pick(ecc, 2);
  ef_faults(faulty, 16'h0008, faults);
  ef_run("third encoder-path run, RAW set", slots, 1'b1, 1'b1, SM_PORTM_A_B, faults, faulty, m);
  reg_write(SM_REG_REPAIR_MODE, 32'h0);
  begin
    int cu;
    int pw;
    cu = ef_any_bit(ecc);
    pw = ef_any_bit(ecc);
    owner[cu].forget();
    owner[cu].reset_counters();
    owner[pw].forget();
    owner[pw].reset_counters();
    ecc_make_events(cu, pw);
    check_ecc_status("functional events after an encoder-path run");
    reg_read(SM_REG_INT_STATUS, data);
    tb_check(data[SM_INT_ECC], $sformatf("INT_STATUS 0x%03h without ECC after the events", data));
    wait_clk(4);
    tb_check(irq === 1'b1, "irq low with INT_STATUS.ECC set and enabled");
    tb_check(owner[cu].mismatches == 0 && owner[pw].mismatches == 0,
             "owner reads wrong in the functional events");
    ef_expect("after functional events", 1'b1);
    ecc_clear_sticky();
    wait_clk(4);
    tb_check(irq === 1'b0, "irq high after the ECC source was cleared");
    ef_expect("after the clears of the functional events");
  end

  // core reset
  tb_check(ef_value != '0, "ECC_ENC_FAIL clear before the core reset");
  pulse_rst(6);
  wait_clk(8);
  ef_value = '0;
  ef_expect("after the core reset");
  jtag.clear_core_reset();
  ef_expect("after the core reset, TAP", 1'b1);
  reg_check(SM_REG_INT_EN, 32'h0, "INT_EN after the core reset");
  reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_ECC);

  // fourth run, then a clear of all but one bit, then por_n
  faulty = ef_pick(ecc, ecc_count - 1);
  ef_faults(faulty, 16'h0008, faults);
  ef_run("fourth encoder-path run", slots, 1'b1, 1'b0, SM_PORTM_A, faults, faulty, m);
  bit_a = ef_any_bit(ef_value);
  ef_apb_write(32'hFFFF_FFFF & ~(32'h1 << bit_a), 4'hF, PROT_PRIV,
               $sformatf("W1C of every bit but %0d", bit_a));
  tb_check(ef_value == (16'h1 << bit_a), $sformatf("ECC_ENC_FAIL %04h before por_n", ef_value));
  reg_write(SM_REG_REPAIR_MODE, 32'h0);
  pulse_por(4);
  jtag.forget();
  repeat (3) @(posedge tck);
  wait_clk(12);
  wait_fuse_quiet();
  ef_value = '0;
  ef_expect("after por_n");
  reg_check(SM_REG_INT_EN, 32'h0, "INT_EN after por_n");
  tap_start();
  ef_expect("after por_n, TAP", 1'b1);
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_ecc_encfail_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ecc_enc_fail_reg": ecc_enc_fail_reg();
    default:            found = 1'b0;
  endcase
endtask
