// ============================================================================
// sm_config_norom.vh : four RAM slots and no ROM slot
// ============================================================================
// Included by sm_config.vh when SM_CONFIG_NOROM is defined. The RAM rows are
// those of the four-slot table, and the ROM table is empty.

`ifdef SM_CONFIG_SIZE
localparam SM_CFG_SLOTS = 4;
localparam SM_CFG_ROMS = 0;
`else
function [SM_CFG_ROW_W-1:0] sm_cfg_row;
  input integer slot;
  begin
    case (slot)
      //                   ecc   words      width   2P     lat    fold   xor         mirror
      0:  sm_cfg_row = {1'b1, 15'd1000,  7'd72, 1'b0, 2'd1, 3'd2, 14'h0004, 1'b1};
      1:  sm_cfg_row = {1'b0, 15'd1024,  7'd9,  1'b1, 2'd2, 3'd2, 14'h0002, 1'b1};
      2:  sm_cfg_row = {1'b0, 15'd512,   7'd8,  1'b0, 2'd2, 3'd0, 14'h0000, 1'b1};
      3:  sm_cfg_row = {1'b0, 15'd100,   7'd24, 1'b1, 2'd1, 3'd0, 14'h0000, 1'b0};
      default: sm_cfg_row = {1'b0, 15'd1, 7'd8, 1'b0, 2'd1, 3'd0, 14'h0000, 1'b0};
    endcase
  end
endfunction

// The accessors call this function for the dummy ROM lane only, which the
// block ties off.
function [SM_CFG_ROM_ROW_W-1:0] sm_cfg_rom_row;
  input integer rom;
  begin
    case (rom)
      default: sm_cfg_rom_row = {15'd1, 7'd8, 2'd1};
    endcase
  end
endfunction
`endif
