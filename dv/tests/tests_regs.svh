// ============================================================================
// tests_regs.svh : register tests
// ============================================================================

// ----------------------------------------------------------------------------
// Register regs
// ----------------------------------------------------------------------------
typedef enum int {
  R_RW,
  R_RO,
  R_WO,
  R_W1C
} reg_access_e;

typedef struct {
  bit [11:0]   addr;
  string       name;
  reg_access_e access;
  bit [31:0]   reset;
  bit [31:0]   mask;       // writable bits of RW registers
  bit          locked;     // refused while BUSY
  bit          check_reset;
} reg_info_t;

function automatic reg_info_t reg_entry(bit [11:0] addr, string name, reg_access_e access,
                                        bit [31:0] reset, bit [31:0] mask, bit locked,
                                        bit check_reset = 1'b1);
  reg_info_t r;
  r.addr        = addr;
  r.name        = name;
  r.access      = access;
  r.reset       = reset;
  r.mask        = mask;
  r.locked      = locked;
  r.check_reset = check_reset;
  return r;
endfunction

// March notation of one element, e.g. "down(r1,w0)" or "up(p)", to its
// microcode word (fast-column sweep)
function automatic bit [31:0] march_element(string text);
  bit [31:0] word = '0;
  int        pos;
  int        ops  = 0;
  if (text.substr(0, 1) == "up") pos = 3;
  else begin
    word[SM_UC_DOWN_BIT] = 1'b1;
    pos = 5;
  end
  while (pos < text.len() && text[pos] != ")") begin
    bit [2:0] code;
    case (text[pos])
      "w": code = {SM_OPK_WRITE, 1'b0};
      "r": code = {SM_OPK_READ, 1'b0};
      "n": code = {SM_OPK_READNC, 1'b0};
      "p": code = {SM_OPK_PAUSE, 1'b0};
      default: tb_error($sformatf("bad March notation %s", text));
    endcase
    pos++;
    if (text[pos] == "1") code[0] = 1'b1;
    if (text[pos] == "0" || text[pos] == "1") pos++;
    word[3*ops +: 3] = code;
    ops++;
    if (text[pos] == ",") pos++;
  end
  word[SM_UC_OPCNT_LSB +: 3] = 3'(ops - 1);
  return word;
endfunction

function automatic bit [31:0] rom_expected(int index);
  string mats[3]   = '{"up(w0)", "up(r0,w1)", "down(r1,w0)"};
  string marchc[6] = '{"up(w0)", "up(r0,w1)", "up(r1,w0)", "down(r0,w1)", "down(r1,w0)",
                       "up(r0)"};
  if (index < 3) return march_element(mats[index]);
  // March C- runs its third, fourth and sixth elements on port B
  if (index >= 8 && index < 14)
    return march_element(marchc[index - 8]) | ((index == 10 || index == 11 || index == 13) ?
                                               32'h4000_0000 : 32'h0);
  return 32'h0;
endfunction

task automatic build_reg_table(ref reg_info_t regs[$]);
  regs.delete();
  regs.push_back(reg_entry(SM_REG_ID, "ID", R_RO, SM_ID_VALUE, 0, 0));
  regs.push_back(reg_entry(SM_REG_CTRL, "CTRL", R_WO, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_MODE, "MODE", R_RW, 0, 32'h7F, 1));
  regs.push_back(reg_entry(SM_REG_PROG, "PROG", R_RW, 0, 32'h1F, 1));
  regs.push_back(reg_entry(SM_REG_BGSEL, "BGSEL", R_RW, 1, 32'h1F, 1));
  regs.push_back(reg_entry(SM_REG_LOOPS, "LOOPS", R_RW, 1, 32'hFFFF, 1));
  regs.push_back(reg_entry(SM_REG_ADDR_LO, "ADDR_LO", R_RW, 0, 32'h3FFF, 1));
  regs.push_back(reg_entry(SM_REG_ADDR_HI, "ADDR_HI", R_RW, 32'h3FFF, 32'h3FFF, 1));
  regs.push_back(reg_entry(SM_REG_PAUSE, "PAUSE", R_RW, 0, 32'hFF_FFFF, 1));
  regs.push_back(reg_entry(SM_REG_STOP_N, "STOP_N", R_RW, 0, 32'hFFFF, 1));
  regs.push_back(reg_entry(SM_REG_BUDGET, "BUDGET", R_RW, 32'hFF, 32'hFF, 1));
  regs.push_back(reg_entry(SM_REG_WAIT_LIMIT, "WAIT_LIMIT", R_RW, 32'hFF_FFFF, 32'hFF_FFFF, 1));
  regs.push_back(reg_entry(SM_REG_HOLD_LIMIT, "HOLD_LIMIT", R_RW, 0, 32'hFF_FFFF, 1));
  regs.push_back(reg_entry(SM_REG_QTIMEOUT, "QTIMEOUT", R_RW, 1024, 32'hFFFF, 1));
  regs.push_back(reg_entry(SM_REG_TESTMODE, "TESTMODE", R_RW, 0, 32'h11F, 1));
  regs.push_back(reg_entry(SM_REG_STATUS, "STATUS", R_RO, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_SLOT_FAIL, "SLOT_FAIL", R_RO, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_SLOT_DONE, "SLOT_DONE", R_RO, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_UNSCHED, "UNSCHED", R_RO, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_QTIMED, "QTIMED", R_RO, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_INT_EN, "INT_EN", R_RW, 0, 32'h1FF, 0));
  regs.push_back(reg_entry(SM_REG_INT_STATUS, "INT_STATUS", R_W1C, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_SESS_CYC, "SESS_CYC", R_RO, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_RUN_CYC, "RUN_CYC", R_RO, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_WAIT_CYC, "WAIT_CYC", R_RO, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_SESS_COUNT, "SESS_COUNT", R_RO, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_FIFO_STAT, "FIFO_STAT", R_RO, 32'h100, 0, 0));
  regs.push_back(reg_entry(SM_REG_FIFO_DATA0, "FIFO_DATA0", R_RO, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_FIFO_DATA1, "FIFO_DATA1", R_RO, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_BD_ADDR, "BD_ADDR", R_RW, 0, 32'h1F_3FFF, 0));
  regs.push_back(reg_entry(SM_REG_BD_CMD, "BD_CMD", R_WO, 0, 0, 0));
  // no reset value is given for the backdoor data
  regs.push_back(reg_entry(SM_REG_BD_DATA0, "BD_DATA0", R_RW, 0, 32'hFFFF_FFFF, 0, 0));
  regs.push_back(reg_entry(SM_REG_BD_DATA1, "BD_DATA1", R_RW, 0, 32'hFFFF_FFFF, 0, 0));
  regs.push_back(reg_entry(SM_REG_BD_DATA2, "BD_DATA2", R_RW, 0, 32'hFF, 0, 0));
  regs.push_back(reg_entry(SM_REG_BD_FLAGS, "BD_FLAGS", R_RO, 0, 0, 0));
  // the sticky ECC bits follow mission reads, checked against the bench's model
  regs.push_back(reg_entry(SM_REG_ECC_CORR, "ECC_CORR", R_W1C, 0, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_ECC_UNCORR, "ECC_UNCORR", R_W1C, 0, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_ECC_PARTIAL, "ECC_PARTIAL", R_W1C, 0, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_ECC_ENC_FAIL, "ECC_ENC_FAIL", R_W1C, 0, 0, 0));
  for (int n = 0; n < S; n++) begin
    regs.push_back(reg_entry(slot_reg(SM_REG_FAIL_CNT, n), $sformatf("FAIL_CNT%0d", n), R_RO,
                              0, 0, 0));
    regs.push_back(reg_entry(slot_reg(SM_REG_GEOM, n), $sformatf("GEOM%0d", n), R_RO,
                              slot_geom_word(n), 0, 0));
    regs.push_back(reg_entry(slot_reg(SM_REG_SLOT_CFG, n), $sformatf("SLOT_CFG%0d", n), R_RW,
                              32'h101, 32'h1FF, 1));
    regs.push_back(reg_entry(slot_reg(SM_REG_UCODE, n), $sformatf("UCODE%0d", n), R_RW, 0,
                              32'hFFFF_FFFF, 1));
    regs.push_back(reg_entry(slot_reg(SM_REG_ROM, n), $sformatf("ROM%0d", n), R_RO,
                              rom_expected(n), 0, 0));
    regs.push_back(reg_entry(slot_reg(SM_REG_ECC_GEOM, n), $sformatf("ECC_GEOM%0d", n), R_RO,
                              slot_ecc_geom_word(n), 0, 0));
  end
  add_rom_window(regs);
endtask

// ----------------------------------------------------------------------------
// ROM window
// ----------------------------------------------------------------------------
// Mask bits of ROMs that are built
function automatic bit [31:0] rom_present_mask();
  bit [31:0] mask = '0;
  for (int r = 0; r < SM_ROMS; r++) mask[r] = 1'b1;
  return mask;
endfunction

function automatic bit [31:0] rom_geom_word(int r);
  bit [31:0] v = '0;
  v[14:0]  = 15'(sm_cfg_rom_words(r));
  v[21:15] = 7'(sm_cfg_rom_width(r));
  v[24:23] = 2'(sm_cfg_rom_rd_lat(r));
  return v;
endfunction

// The registers of an absent ROM read 0 and refuse writes, as a read-only
// register of value 0 does. ROM_CFG and ROM_EXP are locked while BUSY,
// ROM_TE_SLOTS only while the in-field engine is busy.
task automatic add_rom_window(ref reg_info_t regs[$]);
  regs.push_back(reg_entry(SM_REG_ROM_DONE, "ROM_DONE", R_RO, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_ROM_FAIL, "ROM_FAIL", R_RO, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_ROM_UNSCHED, "ROM_UNSCHED", R_RO, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_ROM_QTIMED, "ROM_QTIMED", R_RO, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_ROM_TE_SLOTS, "ROM_TE_SLOTS", R_RW, 0, rom_present_mask(), 0));
  regs.push_back(reg_entry(SM_REG_ROM_TE_FAIL, "ROM_TE_FAIL", R_RO, 0, 0, 0));
  regs.push_back(reg_entry(SM_REG_ROM_TE_QTIMED, "ROM_TE_QTIMED", R_RO, 0, 0, 0));
  for (int r = 0; r < SM_ROM_MAX; r++) begin
    bit present = r < SM_ROMS;
    regs.push_back(reg_entry(slot_reg(SM_REG_ROM_GEOM, r), $sformatf("ROM_GEOM%0d", r), R_RO,
                              present ? rom_geom_word(r) : 32'h0, 0, 0));
    if (present) begin
      regs.push_back(reg_entry(slot_reg(SM_REG_ROM_CFG, r), $sformatf("ROM_CFG%0d", r), R_RW,
                                32'h001, 32'h1FF, 1));
      regs.push_back(reg_entry(slot_reg(SM_REG_ROM_EXP, r), $sformatf("ROM_EXP%0d", r), R_RW,
                                0, 32'hFFFF_FFFF, 1));
    end else begin
      regs.push_back(reg_entry(slot_reg(SM_REG_ROM_CFG, r), $sformatf("ROM_CFG%0d", r), R_RO, 0,
                                0, 0));
      regs.push_back(reg_entry(slot_reg(SM_REG_ROM_EXP, r), $sformatf("ROM_EXP%0d", r), R_RO, 0,
                                0, 0));
    end
    regs.push_back(reg_entry(slot_reg(SM_REG_ROM_SIG, r), $sformatf("ROM_SIG%0d", r), R_RO, 0,
                              0, 0));
    regs.push_back(reg_entry(slot_reg(SM_REG_ROM_TE_SIG, r), $sformatf("ROM_TE_SIG%0d", r), R_RO,
                              0, 0, 0));
  end
endtask

function automatic bit is_rom_window(bit [11:0] addr);
  return addr >= SM_REG_ROM_DONE && addr < SM_REG_ROM_TE_SIG + 12'h010;
endfunction

// Registers at 0x200 and above: repair unit, in-field engine, ECC and ROM
// windows (interface sections 4 and 18.7)
function automatic bit is_unit_reg(bit [11:0] addr);
  return (addr >= SM_REG_REPAIR_CTRL && addr <= SM_REG_FUSE_USED) ||
         (addr >= SM_REG_TE_CTRL && addr <= SM_REG_TE_QTIMED) ||
         (addr >= SM_REG_ECC_CORR && addr <= SM_REG_ECC_ENC_FAIL) ||
         (addr >= SM_REG_ECC_GEOM && addr < SM_REG_ECC_GEOM + 12'h040) ||
         (addr >= SM_REG_REPAIR_SLOT && addr < SM_REG_REPAIR_SLOT + 12'h200) ||
         is_rom_window(addr);
endfunction

function automatic bit is_mapped(bit [11:0] addr, ref reg_info_t regs[$]);
  foreach (regs[i]) if (regs[i].addr == {addr[11:2], 2'b00}) return 1'b1;
  return 1'b0;
endfunction

// ----------------------------------------------------------------------------
// Short passing run used by several tests
// ----------------------------------------------------------------------------
task automatic short_run(bit [15:0] slots, int lo = 0, int hi = 15, bit [1:0] algo = SM_ALGO_MATS,
                         int max_cycles = 100000);
  bit ok;
  set_slots(slots);
  set_window(lo, hi);
  reg_write(SM_REG_MODE, mode_word(1'b1, algo, 1'b0));
  start_run();
  wait_done(max_cycles, ok);
endtask

// Long run on the largest slot, to be aborted
task automatic long_run_start();
  set_slots(16'h0001);
  set_window(0, 16'h3FFF);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MARCHC, 1'b0));
  start_run();
endtask

task automatic wait_status_bit(int index, bit value, int max_cycles, string what);
  bit [31:0] status;
  int        count = 0;
  do begin
    reg_read(SM_REG_STATUS, status);
    count++;
  end while (status[index] !== value && count < max_cycles);
  if (status[index] !== value)
    tb_error($sformatf("%s: STATUS[%0d] not %b after %0d reads", what, index, value, count));
endtask

task automatic abort_run();
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_ABORT);
  wait_status_bit(SM_ST_BUSY, 1'b0, 2000, "abort");
endtask

// ----------------------------------------------------------------------------
// Reset values
// ----------------------------------------------------------------------------
task automatic check_reset_values(string when);
  reg_info_t regs[$];
  build_reg_table(regs);
  // The end of a fuse load raises the REPAIR source, so that bit depends on
  // which reset came last and is checked by the callers. The ECC source and
  // sticky bits follow mission reads since the reset, as the model has them.
  foreach (regs[i])
    if (regs[i].check_reset)
      reg_check(regs[i].addr, regs[i].reset, $sformatf("%s reset value of %s", when,
                                                        regs[i].name),
                (regs[i].addr == SM_REG_INT_STATUS) ?
                    ~((32'h1 << SM_INT_REPAIR) | (32'h1 << SM_INT_ECC)) : 32'hFFFF_FFFF);
  check_ecc_status($sformatf("%s reset", when));

  // repair and in-field registers, outside the table. REPAIR_STATUS bits 0,
  // 1 and 7 follow the fuse load and its contents.
  reg_check(SM_REG_REPAIR_CTRL, 32'h0, $sformatf("%s REPAIR_CTRL", when));
  reg_check(SM_REG_REPAIR_MODE, 32'h0, $sformatf("%s reset value of REPAIR_MODE", when));
  reg_check(SM_REG_REPAIR_STATUS, 32'h0, $sformatf("%s reset value of REPAIR_STATUS", when),
            32'hFFFF_FF7C);
  reg_check(SM_REG_REPAIRABLE, 32'h0, $sformatf("%s reset value of REPAIRABLE", when));
  reg_check(SM_REG_UNREPAIRABLE, 32'h0, $sformatf("%s reset value of UNREPAIRABLE", when));
  reg_check(SM_REG_TE_CTRL, 32'h0, $sformatf("%s reset value of TE_CTRL", when));
  reg_check(SM_REG_TE_SHARE, 32'h0040_0008, $sformatf("%s reset value of TE_SHARE", when));
  reg_check(SM_REG_TE_SLOTS, 32'h0, $sformatf("%s reset value of TE_SLOTS", when));
  reg_check(SM_REG_TE_STATUS, 32'h0, $sformatf("%s reset value of TE_STATUS", when));
  reg_check(SM_REG_TE_FAIL, 32'h0, $sformatf("%s reset value of TE_FAIL", when));
  reg_check(SM_REG_TE_FAIL_ADDR, 32'h0, $sformatf("%s reset value of TE_FAIL_ADDR", when));
  reg_check(SM_REG_TE_QTIMED, 32'h0, $sformatf("%s reset value of TE_QTIMED", when));

  tb_check(irq === 1'b0 && run_done === 1'b0 && run_pass === 1'b0 && infield_alarm === 1'b0,
           $sformatf("%s status outputs not low", when));
  wait_fuse_load();
  tb_check(tdo_en === 1'b0 && fuse_rd_req === 1'b0 && fuse_pgm_req === 1'b0,
           $sformatf("%s TAP or fuse outputs active", when));
  tb_check(pwr_req === 1'b0 && pwr_rel === 1'b0 && quiesce_req === '0,
           $sformatf("%s power or quiesce requests active", when));
endtask

task automatic test_regs_reset_values();
  check_reset_values("after power-on");
  reg_check(SM_REG_INT_STATUS, 32'h1 << SM_INT_REPAIR, "REPAIR source after the power-on fuse load",
            32'h1 << SM_INT_REPAIR);
endtask

// ----------------------------------------------------------------------------
// Read/write, read-only and write-only fields, APB timing
// ----------------------------------------------------------------------------
task automatic test_regs_access();
  reg_info_t regs[$];
  bit [31:0] data;
  bit [31:0] value;
  bit        err;

  build_reg_table(regs);
  foreach (regs[i]) begin
    reg_info_t r = regs[i];
    // TESTMODE.EN would quiesce a slot, so it is exercised elsewhere
    if (r.addr == SM_REG_TESTMODE) r.mask = 32'h01F;
    case (r.access)
      R_RW: begin
        for (int pass = 0; pass < 4; pass++) begin
          value = (pass == 0) ? 32'hFFFF_FFFF : (pass == 1) ? 32'h0 : $urandom;
          if (r.addr == SM_REG_TESTMODE) value[8] = 1'b0;
          reg_write(r.addr, value);
          if (apb.last_waits != 0)
            tb_error($sformatf("write of %s took %0d wait states", r.name, apb.last_waits));
          reg_read(r.addr, data);
          if (apb.last_waits != 1)
            tb_error($sformatf("read of %s took %0d wait states", r.name, apb.last_waits));
          if (data !== (value & r.mask))
            tb_error($sformatf("%s wrote 0x%08h, reads 0x%08h, expected 0x%08h", r.name, value,
                               data, value & r.mask));
        end
        reg_write(r.addr, r.reset);
      end
      R_RO: begin
        reg_read(r.addr, value);
        apb.write(r.addr, ~value, 4'hF, PROT_PRIV, err);
        if (!err) tb_error($sformatf("write to read-only %s not refused", r.name));
        reg_read(r.addr, data);
        if (r.addr != SM_REG_RUN_CYC && r.addr != SM_REG_SESS_CYC && data !== value)
          tb_error($sformatf("read-only %s changed by a write: 0x%08h -> 0x%08h", r.name, value,
                             data));
      end
      R_WO: begin
        // a write of zero is a command with no bit set
        reg_write(r.addr, 32'h0);
        reg_check(r.addr, 32'h0, $sformatf("write-only %s", r.name));
      end
      default: ;
    endcase
  end

  // in-field window through the register decode
  reg_check(SM_REG_TE_SHARE, 32'h0040_0008, "reset value of TE_SHARE");
  reg_write(SM_REG_TE_SHARE, 32'h0123_0005);
  reg_check(SM_REG_TE_SHARE, 32'h0123_0005, "TE_SHARE written");
  reg_write(SM_REG_TE_SHARE, 32'h0040_0008);
endtask

// ----------------------------------------------------------------------------
// Byte strobes
// ----------------------------------------------------------------------------
task automatic test_regs_pstrb();
  bit [11:0] targets[3] = '{SM_REG_BD_DATA0, slot_reg(SM_REG_UCODE, 5), SM_REG_LOOPS};
  bit [31:0] masks[3]   = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0000_FFFF};

  foreach (targets[t])
    for (int strb = 0; strb < 16; strb++) begin
      bit [31:0] first  = $urandom;
      bit [31:0] second = $urandom;
      bit [31:0] lanes;
      bit [31:0] expected;
      bit        err;
      for (int b = 0; b < 4; b++) lanes[8*b +: 8] = strb[b] ? 8'hFF : 8'h00;
      reg_write(targets[t], first);
      apb.write(targets[t], second, 4'(strb), PROT_PRIV, err);
      if (err) tb_error($sformatf("strobe %04b write to 0x%03h refused", 4'(strb), targets[t]));
      expected = ((first & ~lanes) | (second & lanes)) & masks[t];
      reg_check(targets[t], expected, $sformatf("strobe %04b", 4'(strb)));
    end
  reg_write(SM_REG_LOOPS, 32'h1);
endtask

// ----------------------------------------------------------------------------
// Every PSLVERR case
// ----------------------------------------------------------------------------
task automatic test_regs_pslverr();
  reg_info_t regs[$];
  bit [31:0] data;
  bit        err;
  bit [11:0] holes[$];

  build_reg_table(regs);

  // unmapped offsets, reads and writes
  for (int a = 0; a < 12'h200; a += 4) if (!is_mapped(12'(a), regs)) holes.push_back(12'(a));
  for (int k = 0; k < 24; k++) begin
    bit [11:0] hole;
    do hole = 12'h200 + 12'(4 * $urandom_range(12'h37F)); while (is_unit_reg(hole));
    holes.push_back(hole);
  end
  holes.push_back(12'h290);
  holes.push_back(12'h2BC);
  holes.push_back(12'h51C);
  holes.push_back(12'h570);
  holes.push_back(12'hFFC);
  foreach (holes[i]) begin
    apb.write(holes[i], $urandom, 4'hF, PROT_PRIV, err);
    if (!err) tb_error($sformatf("write to unmapped 0x%03h not refused", holes[i]));
    apb.read(holes[i], data, err);
    if (!err) tb_error($sformatf("read of unmapped 0x%03h not refused", holes[i]));
  end

  // unprivileged writes are refused and change nothing, reads are served
  for (int p = 0; p < 8; p += 2) begin
    apb.write(SM_REG_LOOPS, 32'h55, 4'hF, 3'(p), err);
    if (!err) tb_error($sformatf("unprivileged write (pprot %03b) not refused", 3'(p)));
    apb.write(SM_REG_INT_EN, 32'h1F, 4'hF, 3'(p), err);
    if (!err) tb_error($sformatf("unprivileged INT_EN write (pprot %03b) not refused", 3'(p)));
  end
  apb.write(SM_REG_CTRL, 32'h1, 4'hF, 3'b000, err);
  if (!err) tb_error("unprivileged START not refused");
  reg_check(SM_REG_LOOPS, 32'h1, "LOOPS after unprivileged writes");
  reg_check(SM_REG_INT_EN, 32'h0, "INT_EN after unprivileged writes");
  wait_clk(4);
  tb_check(quiesce_req === '0, "unprivileged START raised a quiesce request");
  for (int p = 0; p < 8; p++) begin
    apb.transfer(1'b0, SM_REG_ID, 32'h0, 4'h0, 3'(p), data, err);
    if (err || data !== SM_ID_VALUE)
      tb_error($sformatf("read of ID with pprot %03b: err %b data %08h", 3'(p), err, data));
  end

  // paddr[1:0] are ignored
  reg_write(SM_REG_LOOPS | 12'h3, 32'h0000_0077);
  reg_check(SM_REG_LOOPS, 32'h77, "LOOPS written at a byte offset");
  reg_write(SM_REG_LOOPS, 32'h1);

  // read-only registers
  foreach (regs[i])
    if (regs[i].access == R_RO) begin
      apb.write(regs[i].addr, 32'h0, 4'hF, PROT_PRIV, err);
      if (!err) tb_error($sformatf("write to read-only %s not refused", regs[i].name));
    end

  // command with more than one of START, ABORT, RESUME
  for (int cmd = 3; cmd < 8; cmd++) begin
    if (cmd == 4) continue;
    apb.write(SM_REG_CTRL, 32'(cmd), 4'hF, PROT_PRIV, err);
    if (!err) tb_error($sformatf("CTRL 0x%0h with several commands not refused", cmd));
  end
  wait_clk(4);
  tb_check(quiesce_req === '0, "refused command started a run");
  reg_check(SM_REG_STATUS, 32'h0, "STATUS after refused commands", 32'h1F);

  // backdoor refused in mission mode
  reg_write(SM_REG_BD_ADDR, 32'h0003_0004);
  apb.write(SM_REG_BD_CMD, 32'h1, 4'hF, PROT_PRIV, err);
  if (!err) tb_error("backdoor read in mission mode not refused");
endtask

// ----------------------------------------------------------------------------
// Configuration lock while BUSY, START refused while BUSY, ABORT
// ----------------------------------------------------------------------------
task automatic test_regs_lock_busy();
  reg_info_t regs[$];
  bit [31:0] before_value;
  bit [31:0] data;
  bit [31:0] status;
  bit        err;

  build_reg_table(regs);
  long_run_start();
  wait_status_bit(SM_ST_BUSY, 1'b1, 50, "run start");

  foreach (regs[i])
    if (regs[i].locked) begin
      reg_read(regs[i].addr, before_value);
      apb.write(regs[i].addr, ~before_value, 4'hF, PROT_PRIV, err);
      if (!err) tb_error($sformatf("write to %s while BUSY not refused", regs[i].name));
      reg_read(regs[i].addr, data);
      if (data !== before_value)
        tb_error($sformatf("%s changed while BUSY: 0x%08h -> 0x%08h", regs[i].name,
                           before_value, data));
    end

  // unlocked registers stay writable
  reg_write(SM_REG_INT_EN, 32'h1F);
  reg_check(SM_REG_INT_EN, 32'h1F, "INT_EN while BUSY");
  reg_write(SM_REG_INT_EN, 32'h0);
  reg_write(SM_REG_BD_ADDR, 32'h0000_0010);
  reg_check(SM_REG_BD_ADDR, 32'h10, "BD_ADDR while BUSY");

  // START while BUSY is refused; RESUME when not stopped does nothing
  reg_write_expect(SM_REG_CTRL, 32'h1, 1'b1, "START while BUSY");
  reg_write_expect(SM_REG_CTRL, 32'h4, 1'b0, "RESUME when not stopped");
  reg_write_expect(SM_REG_CTRL, 32'h8, 1'b0, "FIFO_CLR while BUSY");
  read_status(status);
  tb_check(status[SM_ST_BUSY] && !status[SM_ST_DONE], "run disturbed by refused commands");

  // abort
  abort_run();
  read_status(status);
  tb_check(status[SM_ST_DONE] && status[SM_ST_ABORTED] && !status[SM_ST_PASS] &&
           !status[SM_ST_BUSY], $sformatf("STATUS after ABORT 0x%08h", status));
  tb_check(run_done === 1'b1 && run_pass === 1'b0, "run pins after ABORT");
  wait_clk(10);
  tb_check(quiesce_req === '0, "quiesce still requested after ABORT");
  tb_check(pwr.held[0] == 0, "tokens still held after ABORT");

  // unlocked again, ABORT when idle is harmless
  reg_write(SM_REG_LOOPS, 32'h2);
  reg_check(SM_REG_LOOPS, 32'h2, "LOOPS after the run");
  reg_write_expect(SM_REG_CTRL, 32'h2, 1'b0, "ABORT when idle");
  read_status(status);
  tb_check(status[SM_ST_ABORTED] && !status[SM_ST_BUSY], "ABORT when idle changed STATUS");
endtask

// ----------------------------------------------------------------------------
// START refusal rules
// ----------------------------------------------------------------------------
task automatic expect_start_refused(string what);
  bit [31:0] status;
  reg_write_expect(SM_REG_CTRL, 32'h1, 1'b1, what);
  wait_clk(3);
  read_status(status);
  if (status[SM_ST_BUSY]) begin
    tb_error($sformatf("%s: run started", what));
    abort_run();
  end
endtask

task automatic expect_start_accepted(string what);
  bit ok;
  reg_write_expect(SM_REG_CTRL, 32'h1, 1'b0, what);
  wait_done(200000, ok);
endtask

task automatic test_regs_start_refusal();
  bit [31:0] good = march_element("up(w0,r0)");

  set_slots(16'h1000);
  set_window(0, 7);

  reg_write(SM_REG_BGSEL, 32'h0);
  expect_start_refused("START with BGSEL 0");
  reg_write(SM_REG_BGSEL, 32'h1);

  set_window(8, 7);
  expect_start_refused("START with ADDR_LO > ADDR_HI");
  set_window(0, 7);

  set_slots(16'h0000);
  expect_start_refused("START with no memory enabled");
  set_slots(16'h1000);

  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_RSVD, 1'b0));
  expect_start_refused("START with ALGO 3");

  // microcode
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_UCODE, 1'b0));
  for (int n = 0; n < S; n++) reg_write(slot_reg(SM_REG_UCODE, n), good);
  reg_write(SM_REG_PROG, 32'd0);
  expect_start_refused("START with ELEM_COUNT 0");
  for (int count = 17; count < 32; count += 7) begin
    reg_write(SM_REG_PROG, 32'(count));
    expect_start_refused($sformatf("START with ELEM_COUNT %0d", count));
  end
  reg_write(SM_REG_PROG, 32'd3);
  reg_write(slot_reg(SM_REG_UCODE, 2), good | (32'h3 << SM_UC_SWEEP_LSB));
  expect_start_refused("START with a reserved sweep");
  reg_write(slot_reg(SM_REG_UCODE, 2), good | 32'h8000_0000);
  expect_start_refused("START with reserved bit 31");
  reg_write(slot_reg(SM_REG_UCODE, 2), march_element("up(w0,p)"));
  expect_start_refused("START with a pause beside another operation");
  reg_write(slot_reg(SM_REG_UCODE, 2), march_element("up(p,r0)"));
  expect_start_refused("START with a pause first of two operations");

  // elements beyond ELEM_COUNT are not checked
  reg_write(slot_reg(SM_REG_UCODE, 2), good);
  reg_write(slot_reg(SM_REG_UCODE, 3), 32'hFFFF_FFFF);
  reg_write(slot_reg(SM_REG_UCODE, 1), march_element("up(p)"));
  reg_write(SM_REG_PAUSE, 32'd20);
  expect_start_accepted("START with a pause element and a bad unused element");
  tb_check(run_pass === 1'b1, "microcode run with a pause element did not pass");

  // test mode blocks START
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MATS, 1'b0));
  reg_write(SM_REG_TESTMODE, 32'h100 | 32'd12);
  wait_clk(30);
  expect_start_refused("START with TESTMODE.EN");
  reg_write(SM_REG_TESTMODE, 32'd0);
  wait_clk(10);
  expect_start_accepted("START after test mode");
  tb_check(run_pass === 1'b1, "MATS+ run after test mode did not pass");
endtask

// ----------------------------------------------------------------------------
// Microcode store and ROM
// ----------------------------------------------------------------------------
task automatic test_regs_ucode_rom();
  bit [31:0] words[S];
  bit [31:0] data;

  foreach (words[n]) begin
    words[n] = $urandom;
    reg_write(slot_reg(SM_REG_UCODE, n), words[n]);
  end
  foreach (words[n]) reg_check(slot_reg(SM_REG_UCODE, n), words[n], $sformatf("UCODE%0d", n));
  foreach (words[n]) begin
    reg_write(slot_reg(SM_REG_UCODE, n), ~words[n], 4'b0101);
    words[n] = (words[n] & 32'hFF00_FF00) | (~words[n] & 32'h00FF_00FF);
  end
  foreach (words[n]) reg_check(slot_reg(SM_REG_UCODE, n), words[n], $sformatf("UCODE%0d", n));

  for (int n = 0; n < S; n++) begin
    reg_read(slot_reg(SM_REG_ROM, n), data);
    if (data !== rom_expected(n))
      tb_error($sformatf("ROM%0d reads 0x%08h, expected 0x%08h", n, data, rom_expected(n)));
  end
endtask

// ----------------------------------------------------------------------------
// Interrupts
// ----------------------------------------------------------------------------
task automatic check_int(int source, string what);
  bit [31:0] data;
  reg_read(SM_REG_INT_STATUS, data);
  if (!data[source]) tb_error($sformatf("%s: INT_STATUS 0x%02h lacks bit %0d", what, data, source));
  tb_check(irq === 1'b0, $sformatf("%s: irq with INT_EN 0", what));
  reg_write(SM_REG_INT_EN, 32'h1 << source);
  wait_clk(2);
  tb_check(irq === 1'b1, $sformatf("%s: no irq with INT_EN set", what));
  reg_write(SM_REG_INT_STATUS, ~(32'h1 << source));
  reg_read(SM_REG_INT_STATUS, data);
  tb_check(data[source], $sformatf("%s: W1C of other bits cleared the source", what));
  reg_write(SM_REG_INT_STATUS, 32'h1 << source);
  reg_read(SM_REG_INT_STATUS, data);
  tb_check(!data[source], $sformatf("%s: W1C did not clear the source", what));
  wait_clk(2);
  tb_check(irq === 1'b0, $sformatf("%s: irq after W1C", what));
  reg_write(SM_REG_INT_EN, 32'h0);
  reg_write(SM_REG_INT_STATUS, 32'h1F);
endtask

task automatic test_regs_interrupts();
  fault_t    f;
  bit [31:0] data;
  bit        ok;
  int        count;

  tb_note("interrupt DONE");
  short_run(16'h1000);
  check_int(SM_INT_DONE, "DONE");

  tb_note("interrupt STOP on the first fail");
  mem[12].clear_faults();
  f.kind    = FK_SAF;
  f.slot    = 12;
  f.addr    = 3;
  f.bit_idx = 2;
  f.value   = 1'b1;
  mem[12].add_fault(f);
  reg_write(SM_REG_STOP_N, 32'd1);
  set_slots(16'h1000);
  set_window(0, 15);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MATS, 1'b0));
  start_run();
  wait_status_bit(SM_ST_STOPPED, 1'b1, 2000, "stop on first fail");
  reg_write(SM_REG_INT_STATUS, 32'h1F & ~(32'h1 << SM_INT_STOP));
  check_int(SM_INT_STOP, "STOP");
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_RESUME);
  wait_done(20000, ok);
  tb_check(run_pass === 1'b0, "run with a stuck-at cell passed");
  mem[12].clear_faults();
  reg_write(SM_REG_STOP_N, 32'd0);
  reg_write(SM_REG_INT_STATUS, 32'h1F);

  tb_note("interrupt QTIMEOUT from a test-mode request never acknowledged");
  owner[7].never_ack = 1'b1;
  reg_write(SM_REG_QTIMEOUT, 32'd40);
  reg_write(SM_REG_TESTMODE, 32'h100 | 32'd7);
  wait_clk(80);
  reg_read(SM_REG_QTIMED, data);
  tb_check(data[7], $sformatf("QTIMED 0x%04h after a test-mode timeout", data));
  tb_check(quiesce_req[7] === 1'b0, "test-mode request not dropped after the timeout");
  check_int(SM_INT_QTIMEOUT, "QTIMEOUT");
  reg_write(SM_REG_TESTMODE, 32'd0);
  owner[7].never_ack = 1'b0;

  tb_note("interrupt WAIT_OVER while other consumers hold the pool");
  pwr.reserve(pwr.free_tokens);
  reg_write(SM_REG_WAIT_LIMIT, 32'd30);
  set_slots(16'h1000);
  start_run();
  wait_clk(120);
  reg_read(SM_REG_STATUS, data);
  tb_check(data[SM_ST_WAIT_OVER] && data[SM_ST_BUSY], $sformatf("STATUS 0x%03h waiting", data));
  check_int(SM_INT_WAIT_OVER, "WAIT_OVER");
  pwr.unreserve(pwr.reserved);
  wait_done(20000, ok);
  tb_check(run_pass === 1'b1, "run after a long token wait did not pass");
  reg_write(SM_REG_WAIT_LIMIT, 32'hFF_FFFF);

  tb_note("interrupt FIFO_FULL with more fails than records");
  for (int a = 0; a < 40; a++) begin
    f.kind    = FK_SAF;
    f.slot    = 12;
    f.addr    = a;
    f.bit_idx = a % 12;
    f.value   = 1'b0;
    mem[12].add_fault(f);
  end
  reg_write(SM_REG_INT_STATUS, 32'h1F);
  set_window(0, 63);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MARCHC, 1'b1));
  start_run();
  wait_clk(2000);
  reg_read(SM_REG_FIFO_STAT, data);
  tb_check(data[9], $sformatf("FIFO_STAT 0x%03h, expected FULL", data));
  tb_check(!data[10], "fail FIFO overflowed");
  check_int(SM_INT_FIFO, "FIFO_FULL");
  count = 0;
  while (run_done !== 1'b1 && count < 400) begin
    reg_read(SM_REG_FIFO_DATA0, data);
    reg_read(SM_REG_FIFO_DATA1, data);
    count++;
  end
  tb_check(run_done === 1'b1, "run did not finish while the FIFO was drained");
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
  reg_check(SM_REG_FIFO_STAT, 32'h100, "FIFO_STAT after FIFO_CLR");
  mem[12].clear_faults();
endtask

// ----------------------------------------------------------------------------
// Backdoor
// ----------------------------------------------------------------------------
task automatic backdoor_write(int slot, int addr, bit [71:0] data, bit [8:0] be,
                              bit expect_err, string what);
  reg_write(SM_REG_BD_ADDR, {12'd0, 4'(slot), 2'd0, 14'(addr)});
  reg_write(SM_REG_BD_DATA0, data[31:0]);
  reg_write(SM_REG_BD_DATA1, data[63:32]);
  reg_write(SM_REG_BD_DATA2, {24'd0, data[71:64]});
  reg_write_expect(SM_REG_BD_CMD, {19'd0, be, 4'b0011}, expect_err, what);
  if (!expect_err && apb.last_waits > SM_DIR_LAT + 4)
    tb_error($sformatf("%s: backdoor write took %0d wait states", what, apb.last_waits));
endtask

task automatic backdoor_read(int slot, int addr, output bit [71:0] data, input bit expect_err,
                             input string what);
  bit [31:0] word;
  reg_write(SM_REG_BD_ADDR, {12'd0, 4'(slot), 2'd0, 14'(addr)});
  reg_write_expect(SM_REG_BD_CMD, 32'h1, expect_err, what);
  if (!expect_err && apb.last_waits > SM_DIR_LAT + 4)
    tb_error($sformatf("%s: backdoor read took %0d wait states", what, apb.last_waits));
  reg_read(SM_REG_BD_DATA0, word);
  data[31:0] = word;
  reg_read(SM_REG_BD_DATA1, word);
  data[63:32] = word;
  reg_read(SM_REG_BD_DATA2, word);
  data[71:64] = word[7:0];
endtask

task automatic enter_test_mode(int slot);
  reg_write(SM_REG_TESTMODE, 32'h100 | 32'(slot));
  wait_status_bit(8, 1'b1, 200, $sformatf("test mode of slot %0d", slot));
endtask

task automatic test_regs_backdoor();
  int        slots[4] = '{0, 5, 6, 9};
  bit [71:0] data;
  bit [71:0] seen;
  int        writes_before;
  int        reads_before;

  // refused in mission mode, no macro access
  writes_before = mem[5].writes;
  reads_before  = mem[5].reads;
  backdoor_write(5, 10, 72'hA5, 9'h1FF, 1'b1, "backdoor write in mission mode");
  backdoor_read(5, 10, seen, 1'b1, "backdoor read in mission mode");
  tb_check(mem[5].writes == writes_before && mem[5].reads == reads_before,
           "refused backdoor reached the macro");

  foreach (slots[i]) begin
    int                 s     = slots[i];
    int                 width = slot_width(s);
    bit [SM_PHYS_W-1:0] old_word;
    bit [SM_PHYS_W-1:0] expected;

    enter_test_mode(s);
    for (int k = 0; k < 12; k++) begin
      int       addr = (k == 0) ? slot_words(s) - 1 : $urandom_range(slot_words(s) - 1);
      bit [8:0] be   = (k < 2) ? 9'h1FF : 9'($urandom);
      data     = random_data();
      old_word = mem[s].peek(addr);
      backdoor_write(s, addr, data, be, 1'b0, $sformatf("backdoor write slot %0d", s));
      expected = (old_word & ~be_to_mask(s, be)) | (SM_PHYS_W'(data) & be_to_mask(s, be));
      if (mem[s].peek(addr) !== expected)
        tb_error($sformatf("backdoor write slot %0d word %0d: macro holds %h, expected %h", s,
                           addr, mem[s].peek(addr), expected));
      backdoor_read(s, addr, seen, 1'b0, $sformatf("backdoor read slot %0d", s));
      if (seen !== 72'(expected & SM_PHYS_W'(slot_data_mask(s))))
        tb_error($sformatf("backdoor read slot %0d word %0d: %h, expected %h", s, addr, seen,
                           expected & SM_PHYS_W'(slot_data_mask(s))));
    end

    // another slot is still in mission mode
    backdoor_read((s + 1) % S, 0, seen, 1'b1, "backdoor to a slot not in test mode");
    reg_write(SM_REG_TESTMODE, 32'd0);
    wait_status_bit(8, 1'b0, 200, "test mode off");
  end

  // refused while a run is busy, even for the slot in test mode afterwards
  long_run_start();
  wait_status_bit(SM_ST_BUSY, 1'b1, 50, "run start");
  backdoor_read(0, 0, seen, 1'b1, "backdoor read while BUSY");
  abort_run();
endtask

// ----------------------------------------------------------------------------
// FIFO window when empty
// ----------------------------------------------------------------------------
task automatic test_regs_fifo_empty();
  reg_check(SM_REG_FIFO_STAT, 32'h100, "FIFO_STAT empty");
  for (int k = 0; k < 3; k++) begin
    reg_check(SM_REG_FIFO_DATA1, 32'h0, "FIFO_DATA1 empty");
    reg_check(SM_REG_FIFO_DATA0, 32'h0, "FIFO_DATA0 empty");
  end
  reg_check(SM_REG_FIFO_STAT, 32'h100, "FIFO_STAT after empty pops");
  reg_write_expect(SM_REG_CTRL, 32'h8, 1'b0, "FIFO_CLR when empty");
  reg_check(SM_REG_FIFO_STAT, 32'h100, "FIFO_STAT after FIFO_CLR");

  // a passing logged run leaves it empty
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MATS, 1'b1));
  set_slots(16'h0020);
  set_window(0, 15);
  start_run();
  begin
    bit ok;
    wait_done(20000, ok);
  end
  tb_check(run_pass === 1'b1, "logged run without faults did not pass");
  reg_check(SM_REG_FIFO_STAT, 32'h100, "FIFO_STAT after a passing run");
  reg_check(SM_REG_FIFO_DATA0, 32'h0, "FIFO_DATA0 after a passing run");
endtask

// ----------------------------------------------------------------------------
// Dispatcher
// ----------------------------------------------------------------------------
task automatic run_regs_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "regs_reset_values":  test_regs_reset_values();
    "regs_random_start":  test_regs_reset_values();
    "regs_access":        test_regs_access();
    "regs_pstrb":         test_regs_pstrb();
    "regs_pslverr":       test_regs_pslverr();
    "regs_lock_busy":     test_regs_lock_busy();
    "regs_start_refusal": test_regs_start_refusal();
    "regs_ucode_rom":     test_regs_ucode_rom();
    "regs_interrupts":    test_regs_interrupts();
    "regs_backdoor":      test_regs_backdoor();
    "regs_fifo_empty":    test_regs_fifo_empty();
    default:              found = 1'b0;
  endcase
endtask
