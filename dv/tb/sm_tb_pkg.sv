// ============================================================================
// sm_tb_pkg.sv : testbench geometry, reporting and cycle count
// ============================================================================
`timescale 1ns/1ps
package sm_tb_pkg;

`include "sm_defs.vh"
`include "sm_config.vh"

  // --------------------------------------------------------------------------
  // Run state
  // --------------------------------------------------------------------------
  int unsigned     errors;
  int unsigned     infos_quiet;
  longint unsigned cycle;          // clk edges since time 0
  bit              armed;          // X checks on DUT outputs enabled
  string           test_name = "none";

  function automatic void tb_error(string msg);
    errors++;
    if (errors <= 40) $display("[%0t] ERROR %s", $realtime, msg);
    else if (errors == 41) $display("[%0t] ERROR further errors not printed", $realtime);
  endfunction

  function automatic void tb_note(string msg);
    if (infos_quiet == 0) $display("[%0t] %s", $realtime, msg);
  endfunction

  function automatic void tb_check(bit cond, string msg);
    if (!cond) tb_error(msg);
  endfunction

  function automatic void tb_check_eq(longint unsigned seen, longint unsigned expected,
                                      string what);
    if (seen != expected)
      tb_error($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

  // --------------------------------------------------------------------------
  // Slot geometry
  // --------------------------------------------------------------------------
  function automatic int slot_words(int slot);
    return sm_cfg_words(slot);
  endfunction

  function automatic int slot_width(int slot);
    return sm_cfg_width(slot);
  endfunction

  function automatic int slot_two_port(int slot);
    return sm_cfg_two_port(slot);
  endfunction

  function automatic int slot_rd_lat(int slot);
    return sm_cfg_rd_lat(slot);
  endfunction

  function automatic int slot_fold_log2(int slot);
    return sm_cfg_fold_log2(slot);
  endfunction

  function automatic int slot_xor(int slot);
    return sm_cfg_xor(slot);
  endfunction

  function automatic int slot_mirror(int slot);
    return sm_cfg_mirror(slot);
  endfunction

  // --------------------------------------------------------------------------
  // SECDED code of ECC slots
  // --------------------------------------------------------------------------
  function automatic bit slot_ecc(int slot);
    return sm_cfg_ecc(slot) != 0;
  endfunction

  // Smallest c with the codeword width at most 2**(c-1), 0 without ECC
  function automatic int slot_check_bits(int slot);
    if (!slot_ecc(slot)) return 0;
    for (int count = 1; count <= 8; count++)
      if (slot_width(slot) <= (1 << (count - 1))) return count;
    return 8;
  endfunction

  // Data bits carried by the functional ports
  function automatic int slot_data_bits(int slot);
    return slot_width(slot) - slot_check_bits(slot);
  endfunction

  // Byte enables that carry data on an ECC slot's functional ports
  function automatic bit [SM_BE_W-1:0] slot_data_lanes(int slot);
    bit [SM_BE_W-1:0] lanes = '0;
    for (int i = 0; i < (slot_data_bits(slot) + 7) / 8; i++) lanes[i] = 1'b1;
    return lanes;
  endfunction

  // Functional read latency, one cycle above the macro's on an ECC slot
  function automatic int slot_func_lat(int slot);
    return slot_rd_lat(slot) + (slot_ecc(slot) ? 1 : 0);
  endfunction

  // Functional data bits of a slot
  function automatic bit [SM_DATA_W-1:0] slot_func_mask(int slot);
    bit [SM_DATA_W-1:0] mask;
    mask = '0;
    for (int i = 0; i < slot_data_bits(slot); i++) mask[i] = 1'b1;
    return mask;
  endfunction

  typedef enum int {
    ECC_WRITE_WHOLE,
    ECC_WRITE_NONE,
    ECC_WRITE_PARTIAL
  } ecc_write_e;

  // Outcome of a functional write on an ECC slot by its data lanes
  function automatic ecc_write_e ecc_write_kind(int slot, bit [SM_BE_W-1:0] be);
    bit [SM_BE_W-1:0] lanes = slot_data_lanes(slot);
    if ((be & lanes) == lanes) return ECC_WRITE_WHOLE;
    if ((be & lanes) == '0) return ECC_WRITE_NONE;
    return ECC_WRITE_PARTIAL;
  endfunction

  // Logical data bits of a slot
  function automatic bit [SM_DATA_W-1:0] slot_data_mask(int slot);
    bit [SM_DATA_W-1:0] mask;
    mask = '0;
    for (int i = 0; i < slot_width(slot); i++) mask[i] = 1'b1;
    return mask;
  endfunction

  // Physical bits of a slot, spare column included
  function automatic bit [SM_PHYS_W-1:0] slot_phys_mask(int slot);
    bit [SM_PHYS_W-1:0] mask;
    mask = '0;
    for (int i = 0; i <= slot_width(slot); i++) mask[i] = 1'b1;
    return mask;
  endfunction

  // Bit mask of a byte-enable pattern for a slot (bits below the width only)
  function automatic bit [SM_PHYS_W-1:0] be_to_mask(int slot, bit [SM_BE_W-1:0] be);
    bit [SM_PHYS_W-1:0] mask;
    mask = '0;
    for (int i = 0; i < slot_width(slot); i++) mask[i] = be[i/8];
    return mask;
  endfunction

  // GEOM register word expected for a slot
  function automatic bit [31:0] slot_geom_word(int slot);
    bit [31:0] word;
    word        = '0;
    word[14:0]  = 15'(slot_words(slot));
    word[21:15] = 7'(slot_width(slot));
    word[22]    = 1'(slot_two_port(slot));
    word[24:23] = 2'(slot_rd_lat(slot));
    word[27:25] = 3'(slot_fold_log2(slot));
    word[28]    = 1'(slot_mirror(slot));
    word[29]    = slot_ecc(slot);
    return word;
  endfunction

  // ECC_GEOM register word expected for a slot
  function automatic bit [31:0] slot_ecc_geom_word(int slot);
    bit [31:0] word;
    word        = '0;
    word[6:0]   = 7'(slot_data_bits(slot));
    word[11:8]  = 4'(slot_check_bits(slot));
    word[16]    = slot_ecc(slot);
    return word;
  endfunction

endpackage
