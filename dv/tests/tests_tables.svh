// ============================================================================
// tests_tables.svh : ROM window and fuse records of any slot table
// ============================================================================

// ----------------------------------------------------------------------------
// rom_window_table
// ----------------------------------------------------------------------------
// Every register of the ROM window at reset, refused writes of read-only and
// absent registers, and the ROM fields of TESTMODE and BD_ADDR, which read 0
// and are ignored in a build without ROM slots.
task automatic test_rom_window_table();
  reg_info_t regs[$];
  bit [31:0] value;
  bit        err;

  add_rom_window(regs);
  foreach (regs[i]) reg_check(regs[i].addr, regs[i].reset, {"reset: ", regs[i].name});

  foreach (regs[i]) begin
    reg_info_t r = regs[i];
    reg_read(r.addr, value);
    if (r.access == R_RW) begin
      reg_write(r.addr, 32'hFFFF_FFFF);
      reg_check(r.addr, r.mask, {r.name, " with every bit written"});
      reg_write(r.addr, 32'h0);
      reg_check(r.addr, 32'h0, {r.name, " cleared"});
      reg_write(r.addr, r.reset);
    end else begin
      apb.write(r.addr, ~value, 4'hF, PROT_PRIV, err);
      tb_check(err, $sformatf("write to read-only or absent %s not refused", r.name));
      reg_check(r.addr, value, {r.name, " after a refused write"});
    end
  end

  if (SM_ROMS == 0) begin
    reg_write(SM_REG_TESTMODE, rrg_testmode_word(1'b0, 1));
    reg_check(SM_REG_TESTMODE, 32'h01, "TESTMODE with ROM set and no ROM built");
    reg_write(SM_REG_TESTMODE, 32'h0);
    reg_write(SM_REG_BD_ADDR, rrg_bd_addr_word(2, 100));
    reg_check(SM_REG_BD_ADDR, 32'h0002_0064, "BD_ADDR with ROM set and no ROM built");
    reg_write(SM_REG_BD_ADDR, 32'h0);

    // ROM_TE_SLOTS keeps no bit, so an in-field list of ROMs alone is empty
    reg_write(SM_REG_ROM_TE_SLOTS, 32'hF);
    reg_write(SM_REG_TE_SLOTS, 32'h0);
    reg_write_expect(SM_REG_TE_CTRL, sm_ref_te_pkg::te_ctrl_word(1'b1, 1'b0, SM_TE_PORT_A), 1'b1,
                     "TE START with ROM_TE_SLOTS written and no ROM built");
    reg_check(SM_REG_TE_STATUS, 32'h0, "TE_STATUS after the refused TE START");

    // no RAM slot enabled leaves nothing to test
    set_slots(16'h0);
    expect_start_refused("START with no RAM slot enabled and no ROM built");
  end
  reg_check(SM_REG_ID, SM_ID_VALUE, "ID");
endtask

// ----------------------------------------------------------------------------
// fuse_slot_table
// ----------------------------------------------------------------------------
// Records of slots that the table does not build are corrupt and set no
// LOAD_ERR bit, while the records around them load.
task automatic test_fuse_slot_table();
  bit [31:0] word;

  tb_check(S < 16, "the table builds every slot number");
  fuse.clear();
  fuse.preload(0, fuse_record(0, 1'b0, 3));
  fuse.preload(1, fuse_record(S, 1'b0, 0));
  fuse.preload(2, fuse_record(15, 1'b1, 1));
  fuse.preload(3, fuse_record(S - 1, 1'b1, 2));
  fuse.preload(4, fuse_record(0, 1'b0, 4));
  rp_por_reload("records of slots that are not built");

  reg_check(SM_REG_LOAD_ERR, 32'h0, "LOAD_ERR after records of slots that are not built");
  reg_read(rp_reg(0, 1), word);
  tb_check(word[16] && word[13:0] == 14'd4,
           $sformatf("REPAIR[0][1] 0x%08h after the records of absent slots", word));
  reg_read(rp_reg(S - 1, SM_SPARE_WORDS), word);
  tb_check(word[16] && word[6:0] == 7'd2,
           $sformatf("REPAIR[%0d][%0d] 0x%08h, the column of the last slot", S - 1,
                     SM_SPARE_WORDS, word));
endtask

// ----------------------------------------------------------------------------
// Dispatcher
// ----------------------------------------------------------------------------
task automatic run_tables_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "rom_window_table": test_rom_window_table();
    "fuse_slot_table":  test_fuse_slot_table();
    default:            found = 1'b0;
  endcase
endtask
