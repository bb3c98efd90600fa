// ============================================================================
// tests_rom_regs.svh : ROM registers, START rules, backdoor and resets
// ============================================================================

localparam int RRG_STATUS_TESTMODE_ACTIVE = 8;

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
function automatic bit [31:0] rrg_testmode_word(bit enable, int r);
  bit [31:0] v = '0;
  v[3:0]            = 4'(r);
  v[SM_TESTMODE_ROM] = 1'b1;
  v[8]              = enable;
  return v;
endfunction

function automatic bit [31:0] rrg_bd_addr_word(int r, int addr);
  bit [31:0] v = '0;
  v[13:0]          = 14'(addr);
  v[17:16]         = 2'(r);
  v[SM_BD_ADDR_ROM] = 1'b1;
  return v;
endfunction

// BD_DATA0 to BD_DATA2 as one word
task automatic rrg_bd_data(output bit [71:0] data);
  bit [31:0] word;
  reg_read(SM_REG_BD_DATA0, word);
  data[31:0] = word;
  reg_read(SM_REG_BD_DATA1, word);
  data[63:32] = word;
  reg_read(SM_REG_BD_DATA2, word);
  data[71:64] = word[7:0];
endtask

task automatic rrg_set_bd_data(bit [71:0] data);
  reg_write(SM_REG_BD_DATA0, data[31:0]);
  reg_write(SM_REG_BD_DATA1, data[63:32]);
  reg_write(SM_REG_BD_DATA2, {24'd0, data[71:64]});
endtask

// Enables at the macro pins of ROM r from now on
int unsigned rrg_enables[SM_ROM_MAX];

always @(posedge clk)
  for (int r = 0; r < SM_ROMS; r++) if (rom_mem_en[r] === 1'b1) rrg_enables[r]++;

task automatic rrg_rom_test_mode(int r, string what);
  node.rom_owners[r].expect_mode = 1'b0;
  reg_write(SM_REG_TESTMODE, rrg_testmode_word(1'b1, r));
  wait_status_bit(RRG_STATUS_TESTMODE_ACTIVE, 1'b1, 200, what);
endtask

task automatic rrg_leave_test_mode();
  reg_write(SM_REG_TESTMODE, 32'h0);
  wait_clk(10);
endtask

// One backdoor read of ROM r against the image, through APB or the TAP
task automatic rrg_bd_read(int r, int addr, bit tap, string what);
  bit [71:0] data;
  bit [71:0] expected = 72'(node.rom_stores[r].value(addr));
  bit [1:0]  status;
  if (tap) begin
    bit [31:0] word;
    tap_write_ok(SM_REG_BD_ADDR, rrg_bd_addr_word(r, addr), {what, ": TAP BD_ADDR"});
    tap_write(SM_REG_BD_CMD, 32'h1, status);
    tb_check(status == TAP_OK, $sformatf("%s: TAP backdoor read ended %s", what,
                                         sm_tb_jtag_pkg::status_name(status)));
    tap_read(SM_REG_BD_DATA0, word, status);
    data[31:0] = word;
    tap_read(SM_REG_BD_DATA1, word, status);
    data[63:32] = word;
    tap_read(SM_REG_BD_DATA2, word, status);
    data[71:64] = word[7:0];
  end else begin
    reg_write(SM_REG_BD_ADDR, rrg_bd_addr_word(r, addr));
    reg_write_expect(SM_REG_BD_CMD, 32'h1, 1'b0, what);
    rrg_bd_data(data);
  end
  if (data !== expected)
    tb_error($sformatf("%s: rom%0d word %0d reads %h over the backdoor, image %h", what, r, addr,
                       data, expected));
endtask

// A refused backdoor command: PSLVERR, BD_DATA unchanged and no macro read
task automatic rrg_bd_refused(bit [31:0] bd_addr, bit [31:0] cmd, string what, bit tap = 1'b0);
  bit [71:0] marker = {8'h5A, $urandom, $urandom};
  bit [71:0] data;
  bit [1:0]  status;
  int unsigned enables[SM_ROM_MAX];
  rrg_set_bd_data(marker);
  reg_write(SM_REG_BD_ADDR, bd_addr);
  enables = rrg_enables;
  if (tap) begin
    tap_write(SM_REG_BD_CMD, cmd, status);
    tb_check(status == TAP_ERROR, $sformatf("%s: TAP ended %s", what,
                                            sm_tb_jtag_pkg::status_name(status)));
  end else reg_write_expect(SM_REG_BD_CMD, cmd, 1'b1, what);
  wait_clk(6);
  tb_check(rrg_enables == enables, {what, ": a ROM macro was read"});
  rrg_bd_data(data);
  tb_check(data === marker, $sformatf("%s: BD_DATA %h, was %h", what, data, marker));
endtask

// Key-on run of ROM r alone with its good ROM_EXP, checking ROM_SIG
task automatic rrg_keyon_good(int r, string what);
  bit [31:0] status;
  trm_keyon_run(4'(1 << r), what, status);
  tb_check(status[SM_ST_DONE] && status[SM_ST_PASS],
           $sformatf("%s: STATUS %08h", what, status));
  reg_check(SM_REG_ROM_FAIL, 32'h0, {what, ": ROM_FAIL"});
  reg_check(SM_REG_ROM_DONE, 32'(1 << r), {what, ": ROM_DONE"});
  reg_check(slot_reg(SM_REG_ROM_SIG, r), trm_expected_sig(r), {what, ": ROM_SIG"});
endtask

// ----------------------------------------------------------------------------
// rom_regs
// ----------------------------------------------------------------------------
task automatic rrg_check_window(string when);
  reg_info_t regs[$];
  add_rom_window(regs);
  foreach (regs[i])
    reg_check(regs[i].addr, regs[i].reset, $sformatf("%s: %s", when, regs[i].name));
  reg_check(SM_REG_TESTMODE, 32'h0, {when, ": TESTMODE"});
  reg_check(SM_REG_BD_ADDR, 32'h0, {when, ": BD_ADDR"});
  reg_check(SM_REG_TE_STATUS, 32'h0, {when, ": TE_STATUS"});
  reg_check(SM_REG_TE_FAIL_ADDR, 32'h0, {when, ": TE_FAIL_ADDR"});
  reg_check(SM_REG_ID, SM_ID_VALUE, {when, ": ID"});
endtask

// Writes of every RW field of the window, then non-reset values left behind
task automatic rrg_write_window();
  reg_info_t regs[$];
  bit        err;
  add_rom_window(regs);
  foreach (regs[i]) begin
    reg_info_t r = regs[i];
    if (r.access == R_RW) begin
      for (int pass = 0; pass < 3; pass++) begin
        bit [31:0] value = (pass == 0) ? 32'hFFFF_FFFF : (pass == 1) ? 32'h0 : $urandom;
        reg_write(r.addr, value);
        reg_check(r.addr, value & r.mask, $sformatf("%s written 0x%08h", r.name, value));
      end
      // byte lanes
      for (int strb = 1; strb < 16; strb += 5) begin
        bit [31:0] first  = $urandom;
        bit [31:0] second = $urandom;
        bit [31:0] lanes;
        for (int b = 0; b < 4; b++) lanes[8*b+:8] = strb[b] ? 8'hFF : 8'h00;
        reg_write(r.addr, first);
        apb.write(r.addr, second, 4'(strb), PROT_PRIV, err);
        tb_check(!err, $sformatf("%s: strobe %04b refused", r.name, 4'(strb)));
        reg_check(r.addr, ((first & ~lanes) | (second & lanes)) & r.mask,
                  $sformatf("%s after strobe %04b", r.name, 4'(strb)));
      end
    end else begin
      bit [31:0] value;
      reg_read(r.addr, value);
      apb.write(r.addr, ~value, 4'hF, PROT_PRIV, err);
      tb_check(err, $sformatf("write to read-only or absent %s not refused", r.name));
      reg_check(r.addr, value, $sformatf("%s after a refused write", r.name));
    end
  end

  // absent ROMs: their mask bits ignore writes
  if (SM_ROMS < SM_ROM_MAX) begin
    reg_write(SM_REG_ROM_TE_SLOTS, 32'hFFFF_FFFF);
    reg_check(SM_REG_ROM_TE_SLOTS, rom_present_mask(), "ROM_TE_SLOTS with every bit written");
    reg_write_expect(SM_REG_TESTMODE, rrg_testmode_word(1'b1, SM_ROMS), 1'b1,
                     "TESTMODE.EN on an absent ROM");
    reg_check(SM_REG_TESTMODE, 32'h0, "TESTMODE after the refused write");
  end

  // the new fields of TESTMODE and BD_ADDR, EN left clear
  reg_write(SM_REG_TESTMODE, rrg_testmode_word(1'b0, 1));
  reg_check(SM_REG_TESTMODE, 32'h11, "TESTMODE with ROM set");
  reg_write(SM_REG_BD_ADDR, rrg_bd_addr_word(2, 100));
  reg_check(SM_REG_BD_ADDR, 32'h0012_0064, "BD_ADDR with ROM set");

  // leave values that a reset must clear
  for (int r = 0; r < SM_ROMS; r++) begin
    reg_write(slot_reg(SM_REG_ROM_CFG, r), 32'h1A5);
    reg_write(slot_reg(SM_REG_ROM_EXP, r), $urandom | 32'h1);
  end
  reg_write(SM_REG_ROM_TE_SLOTS, rom_present_mask());
endtask

// ROM_CFG and ROM_EXP refused while busy, ROM_TE_SLOTS as its kind of run
// says, over APB and the TAP
task automatic rrg_check_locks(bit infield, string what);
  for (int r = 0; r < SM_ROMS; r++) begin
    bit [11:0] addrs[2] = '{slot_reg(SM_REG_ROM_CFG, r), slot_reg(SM_REG_ROM_EXP, r)};
    foreach (addrs[k]) begin
      bit [31:0] value;
      bit [1:0]  status;
      reg_read(addrs[k], value);
      reg_write_expect(addrs[k], ~value, 1'b1, $sformatf("%s: APB write of 0x%03h", what,
                                                          addrs[k]));
      tap_write(addrs[k], ~value, status);
      tb_check(status == TAP_ERROR, $sformatf("%s: TAP write of 0x%03h ended %s", what, addrs[k],
                                              sm_tb_jtag_pkg::status_name(status)));
      reg_check(addrs[k], value, $sformatf("%s: 0x%03h after refused writes", what, addrs[k]));
    end
  end
  begin
    bit [31:0] slots;
    reg_read(SM_REG_ROM_TE_SLOTS, slots);
    reg_write_expect(SM_REG_ROM_TE_SLOTS, slots ^ 32'h1, infield,
                     {what, ": ROM_TE_SLOTS write"});
    reg_check(SM_REG_ROM_TE_SLOTS, infield ? slots : slots ^ 32'h1,
              {what, ": ROM_TE_SLOTS after the write"});
    if (!infield) reg_write(SM_REG_ROM_TE_SLOTS, slots);
  end
endtask

task automatic test_rom_regs();
  bit [31:0] status;
  tap_start();
  rrg_check_window("after power-on");
  rrg_write_window();
  pulse_rst(3);
  wait_clk(8);
  rrg_check_window("after rst_n");
  tap_start();

  // during a March run of RAM slot 0
  long_run_start();
  wait_status_bit(SM_ST_BUSY, 1'b1, 50, "March run start");
  rrg_check_locks(1'b0, "during a March run");
  abort_run();

  // during an in-field pass of ROM 0 at a low share
  begin
    trm_cfg_t c = trm_new_cfg(16'h0, 4'h1, 1, 64);
    trm_program_roms(c);
    trm_launch(c, "slow pass", 1'b0);
    wait_status_te_busy();
    rrg_check_locks(1'b1, "during an in-field run");
    reg_read(SM_REG_TE_STATUS, status);
    tb_check(status[SM_TST_ROM] && status[11:8] == 4'd0,
             $sformatf("TE_STATUS %08h during the pass of rom0", status));
    reg_write(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b0, 1'b1, 0));
    trm_wait_done(20000, status);
    trm_on = 1'b0;
  end
  reg_check(SM_REG_ID, SM_ID_VALUE, "ID after the runs");
endtask

// ----------------------------------------------------------------------------
// rom_start_rules
// ----------------------------------------------------------------------------
task automatic test_rom_start_rules();
  bit [31:0] status;
  bit [31:0] te_sig;
  trm_cfg_t  c;
  trm_model_t m;

  rom_owners_set(1'b0);
  set_slots(16'h0);
  for (int r = 0; r < SM_ROMS; r++) reg_write(slot_reg(SM_REG_ROM_CFG, r), 32'h001);
  expect_start_refused("START with no RAM slot and no ROM enabled");

  // a ROM-only run whatever the RAM registers hold
  reg_write(slot_reg(SM_REG_ROM_CFG, 2), 32'h101);
  reg_write(slot_reg(SM_REG_ROM_EXP, 2), trm_expected_sig(2));
  reg_write(SM_REG_BGSEL, 32'h0);
  expect_start_accepted("ROM-only START with BGSEL 0");
  reg_write(SM_REG_BGSEL, 32'h1);
  set_window(8, 7);
  expect_start_accepted("ROM-only START with ADDR_LO above ADDR_HI");
  set_window(0, 16'h3FFF);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_RSVD, 1'b0));
  expect_start_accepted("ROM-only START with ALGO 3");
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MATS, 1'b0) | (32'h1 << SM_MODE_ENC_PATH));
  reg_write(SM_REG_REPAIR_MODE, 32'h2);
  expect_start_accepted("ROM-only START with ENC_PATH and BIRA_EN");
  reg_write(SM_REG_REPAIR_MODE, 32'h0);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MATS, 1'b0));
  reg_check(SM_REG_ROM_FAIL, 32'h0, "ROM_FAIL after the ROM-only runs");
  reg_check(slot_reg(SM_REG_ROM_SIG, 2), trm_expected_sig(2), "ROM_SIG2 of the ROM-only runs");

  // TESTMODE.EN refuses START
  rrg_rom_test_mode(1, "test mode of rom1");
  expect_start_refused("START with TESTMODE.EN on a ROM");
  rrg_leave_test_mode();

  // a run that sets every ROM bit: a faulty ROM, a ROM above BUDGET and a
  // ROM whose owner never acknowledges
  c = trm_new_cfg(16'h0, 4'h2, 16, 16);
  m = new();
  trm_program_roms(c);
  trm_run(c, m, "in-field pass of rom1");
  reg_read(slot_reg(SM_REG_ROM_TE_SIG, 1), te_sig);
  reg_write(SM_REG_QTIMEOUT, 32'd48);
  trm_add_flip(0, 1, 1);
  rom_owners_set(1'b0, 4'h2);
  reg_write(SM_REG_BUDGET, 32'd4);
  reg_write(slot_reg(SM_REG_ROM_CFG, 0), 32'h101);
  reg_write(slot_reg(SM_REG_ROM_CFG, 1), 32'h101);
  reg_write(slot_reg(SM_REG_ROM_CFG, 2), 32'h105);
  for (int r = 0; r < SM_ROMS; r++) reg_write(slot_reg(SM_REG_ROM_EXP, r), trm_expected_sig(r));
  reg_write(SM_REG_MODE, mode_word(1'b1, SM_ALGO_MATS, 1'b0));
  expect_start_accepted("START that sets every ROM bit");
  reg_check(SM_REG_ROM_DONE, 32'h1, "ROM_DONE of the faulty run");
  reg_check(SM_REG_ROM_FAIL, 32'h1, "ROM_FAIL of the faulty run");
  reg_check(SM_REG_ROM_UNSCHED, 32'h4, "ROM_UNSCHED of the faulty run");
  reg_check(SM_REG_ROM_QTIMED, 32'h2, "ROM_QTIMED of the faulty run");
  read_status(status);
  tb_check(status[SM_ST_DONE] && !status[SM_ST_PASS], $sformatf("STATUS %08h", status));
  trm_clear_faults(0);
  rom_owners_set(1'b0);
  reg_write(SM_REG_BUDGET, 32'hFF);

  // START of a RAM slot alone clears every ROM verdict, not ROM_TE_SIG
  for (int r = 0; r < SM_ROMS; r++) reg_write(slot_reg(SM_REG_ROM_CFG, r), 32'h001);
  set_slots(16'h0020);
  set_window(0, 7);
  expect_start_accepted("START of RAM slot 5 alone");
  reg_check(SM_REG_ROM_DONE, 32'h0, "ROM_DONE cleared by START");
  reg_check(SM_REG_ROM_FAIL, 32'h0, "ROM_FAIL cleared by START");
  reg_check(SM_REG_ROM_UNSCHED, 32'h0, "ROM_UNSCHED cleared by START");
  reg_check(SM_REG_ROM_QTIMED, 32'h0, "ROM_QTIMED cleared by START");
  for (int r = 0; r < SM_ROM_MAX; r++)
    reg_check(slot_reg(SM_REG_ROM_SIG, r), 32'h0, $sformatf("ROM_SIG%0d cleared by START", r));
  reg_check(slot_reg(SM_REG_ROM_TE_SIG, 1), te_sig, "ROM_TE_SIG1 after START");
  tb_check(run_pass === 1'b1, "RAM-only run after the ROM verdicts did not pass");
  reg_write(SM_REG_QTIMEOUT, 32'd1024);
endtask

// ----------------------------------------------------------------------------
// rom_backdoor
// ----------------------------------------------------------------------------
task automatic test_rom_backdoor();
  bit [31:0] data;
  tap_start();
  rom_owners_set(1'b0);
  for (int r = 0; r < SM_ROMS; r++) trm_clear_faults(r);

  // backdoor reads follow no signature stream
  node.rom_stream_check = 1'b0;

  // reads of each ROM, over APB and the TAP
  for (int r = 0; r < SM_ROMS; r++) begin
    int n = sm_ref_rom_pkg::rom_words(r);
    rrg_rom_test_mode(r, $sformatf("test mode of rom%0d", r));
    tb_check(rom_ready[r] === 1'b0, $sformatf("rom%0d ready in test mode", r));
    rrg_bd_read(r, 0, 1'b0, "first word");
    rrg_bd_read(r, n - 1, 1'b0, "last word");
    rrg_bd_read(r, n / 2, 1'b0, "middle word");
    for (int k = 0; k < 4; k++) rrg_bd_read(r, $urandom_range(n - 1), 1'b0, "random word");
    for (int k = 0; k < 2; k++) rrg_bd_read(r, $urandom_range(n - 1), 1'b1, "random word");

    // WRITE, DECODE and PORT are refused
    rrg_bd_refused(rrg_bd_addr_word(r, 1), 32'h3, $sformatf("rom%0d backdoor WRITE", r));
    rrg_bd_refused(rrg_bd_addr_word(r, 1), 32'h5, $sformatf("rom%0d backdoor DECODE", r));
    rrg_bd_refused(rrg_bd_addr_word(r, 1), 32'h9, $sformatf("rom%0d backdoor PORT", r));
    rrg_bd_refused(rrg_bd_addr_word(r, 1), 32'h3, $sformatf("rom%0d TAP backdoor WRITE", r),
                   1'b1);

    // another ROM, not in test mode, and an absent ROM
    rrg_bd_refused(rrg_bd_addr_word((r + 1) % SM_ROMS, 0), 32'h1,
                   $sformatf("read of rom%0d while rom%0d is in test mode", (r + 1) % SM_ROMS, r));
    if (SM_ROMS < SM_ROM_MAX)
      rrg_bd_refused(rrg_bd_addr_word(SM_ROM_MAX - 1, 0), 32'h1, "read of an absent ROM");
    // a RAM slot of the same index is not in test mode either
    rrg_bd_refused({12'd0, 4'(r), 2'd0, 14'd0}, 32'h1,
                   $sformatf("read of RAM slot %0d while rom%0d is in test mode", r, r));
    rrg_leave_test_mode();
  end

  // every word of ROM 2
  rrg_rom_test_mode(2, "test mode of rom2");
  for (int a = 0; a < sm_ref_rom_pkg::rom_words(2); a++) rrg_bd_read(2, a, 1'b0, "every word");
  rrg_leave_test_mode();

  // not in test mode, and during a run
  rrg_bd_refused(rrg_bd_addr_word(0, 0), 32'h1, "read of rom0 in mission mode");
  long_run_start();
  wait_status_bit(SM_ST_BUSY, 1'b1, 50, "March run start");
  rrg_bd_refused(rrg_bd_addr_word(0, 0), 32'h1, "read of rom0 while BUSY");
  abort_run();

  // an owner that never acknowledges TESTMODE
  reg_write(SM_REG_QTIMEOUT, 32'd48);
  reg_write(SM_REG_INT_STATUS, 32'h1FF);
  rom_owners_set(1'b0, 4'h2);
  reg_write(SM_REG_TESTMODE, rrg_testmode_word(1'b1, 1));
  wait_clk(200);
  reg_check(SM_REG_ROM_QTIMED, 32'h2, "ROM_QTIMED after the TESTMODE timeout");
  reg_check(SM_REG_INT_STATUS, 32'h1 << SM_INT_QTIMEOUT, "QTIMEOUT interrupt of the TESTMODE timeout",
            32'h1 << SM_INT_QTIMEOUT);
  reg_read(SM_REG_STATUS, data);
  tb_check(!data[RRG_STATUS_TESTMODE_ACTIVE], "TESTMODE_ACTIVE without an acknowledgement");
  tb_check(rom_quiesce_req[1] === 1'b0, "rom1 request not dropped after the timeout");
  rrg_leave_test_mode();
  rom_owners_set(1'b0);
  reg_write(SM_REG_QTIMEOUT, 32'd1024);

  // a run after the backdoor reads has the good signature
  node.rom_stream_check = 1'b1;
  rrg_keyon_good(2, "key-on run of rom2 after backdoor reads");
endtask

// ----------------------------------------------------------------------------
// rom_reset_first_access
// ----------------------------------------------------------------------------
// Cycles from the release of a reset until rom_ready and the ready of an idle
// RAM slot are high again, -1 when not within the limit
task automatic rrg_ready_after(int kind, output int rom_rise[SM_ROM_MAX], output int ram_rise);
  int count = 0;
  bit low_seen[SM_ROM_MAX];
  foreach (rom_rise[r]) begin
    rom_rise[r] = -1;
    low_seen[r] = 1'b0;
  end
  ram_rise = -1;
  case (kind)
    RRG_POR: begin
      @(negedge por_n);
      wait (por_n === 1'b1);
    end
    RRG_RST: begin
      @(negedge rst_n);
      wait (rst_n === 1'b1);
    end
    default: ;
  endcase
  while (count < 64) begin
    @(posedge clk);
    for (int r = 0; r < SM_ROMS; r++)
      if (rom_rise[r] < 0 && rom_ready[r] === 1'b1) rom_rise[r] = count;
    if (ram_rise < 0 && func_ready[S-1] === 1'b1) ram_rise = count;
    count++;
  end
endtask

task automatic rrg_pulse(int kind);
  real assert_ns  = real'($urandom_range(1400, 100)) / 100.0;
  real release_ns = real'($urandom_range(1400, 100)) / 100.0;
  case (kind)
    RRG_POR: pulse_por(4, assert_ns, release_ns);
    RRG_RST: pulse_rst(4, assert_ns, release_ns);
    default: pulse_trst(3, assert_ns * 4.0, release_ns * 4.0);
  endcase
endtask

// rom_ready low while por_n is low, and equal to the ready of an idle RAM
// slot around a core reset, checked every cycle
localparam int RRG_POR  = 1;
localparam int RRG_RST  = 2;
localparam int RRG_TRST = 3;

int          rrg_watch;
int unsigned rrg_ready_in_reset;

always @(posedge clk)
  for (int r = 0; r < SM_ROMS; r++)
    case (rrg_watch)
      RRG_POR:  if (por_n !== 1'b1 && rom_ready[r] !== 1'b0) rrg_ready_in_reset++;
      RRG_RST:  if (rom_ready[r] !== func_ready[S-1]) rrg_ready_in_reset++;
      RRG_TRST: if (rom_ready[r] !== 1'b1) rrg_ready_in_reset++;
      default: ;
    endcase

function automatic string rrg_kind_name(int kind);
  case (kind)
    RRG_POR:  return "por";
    RRG_RST:  return "rst";
    default:  return "trst";
  endcase
endfunction

task automatic test_rom_reset_first_access();
  int kinds[3] = '{RRG_POR, RRG_RST, RRG_TRST};
  for (int r = 0; r < SM_ROMS; r++) trm_clear_faults(r);

  foreach (kinds[k]) begin
    int rom_rise[SM_ROM_MAX];
    int ram_rise;
    int unsigned reads_before[SM_ROM_MAX];

    // in mid traffic, every ROM read every cycle
    rom_owners_set(1'b0, '0, '1, 100);
    wait_clk(40);
    foreach (reads_before[r]) reads_before[r] = (r < SM_ROMS) ? node.rom_owners[r].reads : 0;
    rrg_ready_in_reset = 0;
    rrg_watch          = kinds[k];
    fork
      rrg_pulse(kinds[k]);
      rrg_ready_after(kinds[k], rom_rise, ram_rise);
    join
    rrg_watch = 0;
    tb_check(rrg_ready_in_reset == 0,
             $sformatf("%s: rom_ready high under por_n, or unlike func_ready of the last RAM slot, in %0d cycles",
                       rrg_kind_name(kinds[k]), rrg_ready_in_reset));
    for (int r = 0; r < SM_ROMS; r++) begin
      tb_note($sformatf("%s: rom%0d ready %0d cycles after the release, the last RAM slot %0d", rrg_kind_name(kinds[k]),
                        r, rom_rise[r], ram_rise));
      if (kinds[k] == RRG_RST)
        tb_check(rom_rise[r] == ram_rise && rom_rise[r] >= 0,
                 $sformatf("rst: rom%0d ready %0d cycles after the release, RAM slot %0d", r,
                           rom_rise[r], ram_rise));
      else if (kinds[k] == RRG_TRST)
        tb_check(rom_rise[r] == 0, $sformatf("trst: rom%0d not ready after the TAP reset", r));
      else
        tb_check(rom_rise[r] >= 0, $sformatf("por: rom%0d not ready within 64 cycles", r));
    end
    wait_clk(8);
    for (int r = 0; r < SM_ROMS; r++)
      tb_check(node.rom_owners[r].reads > reads_before[r] + 4,
               $sformatf("%s: rom%0d owner reads not served after the reset", rrg_kind_name(kinds[k]), r));
    rom_owners_set(1'b0);
    rom_owners_drain();
    if (kinds[k] == RRG_POR) wait_fuse_quiet();

    // in mid ROM session
    begin
      bit [31:0] status;
      bit        ok;
      set_slots(16'h0);
      for (int r = 0; r < SM_ROMS; r++) begin
        reg_write(slot_reg(SM_REG_ROM_CFG, r), {23'd0, (r == 2), 8'h01});
        reg_write(slot_reg(SM_REG_ROM_EXP, r), trm_expected_sig(r));
      end
      rom_owners_set(1'b0, '0, 4'h2, 50);
      start_run();
      wait (rom_quiesce_ack[2] === 1'b1);
      wait_clk($urandom_range(200, 20));
      fork
        rrg_pulse(kinds[k]);
        rrg_ready_after(kinds[k], rom_rise, ram_rise);
      join
      if (kinds[k] == RRG_TRST) begin
        wait_done(20000, ok);
        reg_check(SM_REG_ROM_DONE, 32'h4, "trst in a ROM session: ROM_DONE");
        reg_check(slot_reg(SM_REG_ROM_SIG, 2), trm_expected_sig(2),
                  "trst in a ROM session: ROM_SIG2");
      end else begin
        wait_clk(8);
        if (kinds[k] == RRG_POR) wait_fuse_quiet();
        tb_check(rom_quiesce_req === '0 && run_done === 1'b0,
                 $sformatf("%s in a ROM session: request or DONE after the reset", rrg_kind_name(kinds[k])));
        reg_check(SM_REG_ROM_DONE, 32'h0, $sformatf("%s in a ROM session: ROM_DONE", rrg_kind_name(kinds[k])));
        reg_check(SM_REG_ROM_FAIL, 32'h0, $sformatf("%s in a ROM session: ROM_FAIL", rrg_kind_name(kinds[k])));
        reg_check(slot_reg(SM_REG_ROM_SIG, 2), 32'h0,
                  $sformatf("%s in a ROM session: ROM_SIG2", rrg_kind_name(kinds[k])));
      end
      tb_check(rom_rise[1] >= 0, $sformatf("%s in a ROM session: rom1 not ready after it",
                                           rrg_kind_name(kinds[k])));
      rom_owners_set(1'b0);
      rom_owners_drain();
      rrg_keyon_good(2, $sformatf("key-on run of rom2 after %s", rrg_kind_name(kinds[k])));
    end
  end
endtask

// ----------------------------------------------------------------------------
// rom_four_slot
// ----------------------------------------------------------------------------
// Quiesce rises of a key-on run as candidate indices, ROM r as S + r
int rrg_rises[$][$];
bit rrg_rise_on;
bit rrg_ram_prev[S];
bit rrg_rom_prev[SM_ROM_MAX];

always @(posedge clk) begin
  if (rrg_rise_on && por_n === 1'b1) begin
    automatic int now[$];
    for (int s = 0; s < S; s++) begin
      if (quiesce_req[s] === 1'b1 && !rrg_ram_prev[s]) now.push_back(s);
      rrg_ram_prev[s] = quiesce_req[s] === 1'b1;
    end
    for (int r = 0; r < SM_ROMS; r++) begin
      if (rom_quiesce_req[r] === 1'b1 && !rrg_rom_prev[r]) now.push_back(S + r);
      rrg_rom_prev[r] = rom_quiesce_req[r] === 1'b1;
    end
    if (now.size() > 0) rrg_rises.push_back(now);
  end
end

function automatic string rrg_rises_text();
  string text = "";
  foreach (rrg_rises[i]) text = {text, $sformatf(" %p", rrg_rises[i])};
  return text;
endfunction

task automatic rrg_keyon_order(bit parallel, string what);
  bit ok;
  rom_owners_set(1'b0);
  for (int s = 0; s < S; s++) reg_write(slot_reg(SM_REG_SLOT_CFG, s), 32'h101);
  reg_write(slot_reg(SM_REG_ROM_CFG, 0), 32'h101);
  reg_write(slot_reg(SM_REG_ROM_EXP, 0), trm_expected_sig(0));
  set_window(0, 15);
  reg_write(SM_REG_MODE, mode_word(parallel, SM_ALGO_MATS, 1'b0));
  rrg_rises.delete();
  foreach (rrg_ram_prev[s]) rrg_ram_prev[s] = 1'b0;
  foreach (rrg_rom_prev[r]) rrg_rom_prev[r] = 1'b0;
  rrg_rise_on = 1'b1;
  start_run();
  wait_done(400000, ok);
  rrg_rise_on = 1'b0;
  tb_check(run_pass === 1'b1, {what, ": run did not pass"});
  reg_check(SM_REG_ROM_DONE, 32'h1, {what, ": ROM_DONE"});
  reg_check(SM_REG_ROM_FAIL, 32'h0, {what, ": ROM_FAIL"});
  reg_check(slot_reg(SM_REG_ROM_SIG, 0), trm_expected_sig(0), {what, ": ROM_SIG0"});
  reg_check(SM_REG_SLOT_DONE, 32'((1 << S) - 1), {what, ": SLOT_DONE"});
  tb_note($sformatf("%s: quiesce rises by candidate:%s", what, rrg_rises_text()));
  if (!parallel) begin
    bit good = rrg_rises.size() == S + 1;
    for (int k = 0; good && k <= S; k++) good = rrg_rises[k].size() == 1 && rrg_rises[k][0] == k;
    tb_check(good, $sformatf("%s: sessions by candidate%s, expected 0 to %0d in turn", what,
                             rrg_rises_text(), S));
  end else begin
    bit good = rrg_rises.size() == 2 && rrg_rises[0].size() == S && rrg_rises[1].size() == 1 &&
               rrg_rises[1][0] == S;
    tb_check(good, $sformatf("%s: sessions by candidate%s, expected one of the RAM slots, then ROM 0 as candidate %0d",
                             what, rrg_rises_text(), S));
  end
endtask

task automatic test_rom_four_slot();
  trm_cfg_t   c;
  trm_model_t m;
  tb_check(SM_ROMS == 1 && S == 4, $sformatf("four-slot bench with %0d slots and %0d ROMs", S,
                                             SM_ROMS));
  for (int r = 0; r < SM_ROMS; r++) trm_clear_faults(r);

  // ROM 0 of the table, ROMs 1 to 3 absent
  rrg_check_window("after power-on");
  for (int r = SM_ROMS; r < SM_ROM_MAX; r++) begin
    reg_write_expect(slot_reg(SM_REG_ROM_CFG, r), 32'h101, 1'b1, $sformatf("ROM_CFG%0d write", r));
    reg_write_expect(slot_reg(SM_REG_ROM_EXP, r), 32'h1, 1'b1, $sformatf("ROM_EXP%0d write", r));
    reg_write_expect(SM_REG_TESTMODE, rrg_testmode_word(1'b1, r), 1'b1,
                     $sformatf("TESTMODE on absent rom%0d", r));
  end
  reg_write(SM_REG_ROM_TE_SLOTS, 32'hF);
  reg_check(SM_REG_ROM_TE_SLOTS, 32'h1, "ROM_TE_SLOTS with every bit written");
  reg_write(SM_REG_ROM_TE_SLOTS, 32'h0);

  // key-on: ROM 0 is candidate 4, after RAM slots 0 to 3
  rrg_keyon_order(1'b0, "sequential run of slots 0 to 3 and rom0");
  rrg_keyon_order(1'b1, "parallel run of slots 0 to 3 and rom0");

  // in-field: RAM slot 3, then ROM 0
  c = trm_new_cfg(16'h0008, 4'h1, 16, 16);
  m = new();
  trm_program_roms(c);
  trm_run(c, m, "in-field run of slot 3 and rom0", 1'b0);
  c = trm_new_cfg(16'h0000, 4'h1, 8, 64);
  m = new();
  trm_run(c, m, "in-field run of rom0 alone");
endtask

// ----------------------------------------------------------------------------
// Dispatcher
// ----------------------------------------------------------------------------
task automatic run_rom_regs_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "rom_regs":                test_rom_regs();
    "rom_start_rules":         test_rom_start_rules();
    "rom_backdoor":            test_rom_backdoor();
    "rom_reset_first_access":  test_rom_reset_first_access();
    "rom_four_slot":           test_rom_four_slot();
    default:                   found = 1'b0;
  endcase
endtask
