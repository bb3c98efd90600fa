// ============================================================================
// sm_config_plain.vh : four single-port slots without ECC
// ============================================================================
// Included by sm_config.vh when SM_CONFIG_PLAIN is defined. The rows are
// those of the four-slot table with the two-port and ECC columns cleared,
// and the ROM row is kept.

`ifdef SM_CONFIG_SIZE
localparam SM_CFG_SLOTS = 4;
localparam SM_CFG_ROMS = 1;
`else
function [SM_CFG_ROW_W-1:0] sm_cfg_row;
  input integer slot;
  begin
    case (slot)
      //                   ecc   words      width   2P     lat    fold   xor         mirror
      0:  sm_cfg_row = {1'b0, 15'd1000,  7'd72, 1'b0, 2'd1, 3'd2, 14'h0004, 1'b1};
      1:  sm_cfg_row = {1'b0, 15'd1024,  7'd9,  1'b0, 2'd2, 3'd2, 14'h0002, 1'b1};
      2:  sm_cfg_row = {1'b0, 15'd512,   7'd8,  1'b0, 2'd2, 3'd0, 14'h0000, 1'b1};
      3:  sm_cfg_row = {1'b0, 15'd100,   7'd24, 1'b0, 2'd1, 3'd0, 14'h0000, 1'b0};
      default: sm_cfg_row = {1'b0, 15'd1, 7'd8, 1'b0, 2'd1, 3'd0, 14'h0000, 1'b0};
    endcase
  end
endfunction

function [SM_CFG_ROM_ROW_W-1:0] sm_cfg_rom_row;
  input integer rom;
  begin
    case (rom)
      //                       words      width   lat
      0:  sm_cfg_rom_row = {15'd300,   7'd40, 2'd1};
      default: sm_cfg_rom_row = {15'd1, 7'd8, 2'd1};
    endcase
  end
endfunction
`endif
