// ============================================================================
// sm_config.vh : slot geometry of the delivered instance
// ============================================================================
// Included inside module bodies after sm_defs.vh. sm_defs.vh also includes
// it once with SM_CONFIG_SIZE defined, which keeps the slot count alone.
// SM_CONFIG_REDUCED selects the four-slot table of the whole-block layout,
// SM_CONFIG_NOROM the same RAM slots without a ROM slot and SM_CONFIG_PLAIN
// the same slots single-port and without ECC.
//
// Row fields: SECDED code, words, data width, two-port, read latency, log2
// column fold, address XOR twist, data inversion on odd (mirrored) physical
// rows. The data width of an ECC slot is its codeword width, data and check
// bits together.
// The XOR twist may only use address bits below the lowest set bit of the
// word count, so that a twisted address stays inside the memory.

`ifndef SM_CONFIG_SIZE
localparam SM_CFG_ROW_W = 44;
localparam SM_CFG_ROM_ROW_W = 24;
`endif

// ----------------------------------------------------------------------------
// Slot table
// ----------------------------------------------------------------------------
// A ROM row holds words, data width and read latency.
`ifdef SM_CONFIG_REDUCED
`include "sm_config_reduced.vh"
`elsif SM_CONFIG_NOROM
`include "sm_config_norom.vh"
`elsif SM_CONFIG_PLAIN
`include "sm_config_plain.vh"
`elsif SM_CONFIG_SIZE
localparam SM_CFG_SLOTS = 16;
localparam SM_CFG_ROMS = 3;
`else
function [SM_CFG_ROW_W-1:0] sm_cfg_row;
  input integer slot;
  begin
    case (slot)
      //                   ecc   words      width   2P     lat    fold   xor         mirror
      0:  sm_cfg_row = {1'b1, 15'd16384, 7'd72, 1'b0, 2'd2, 3'd4, 14'h0000, 1'b0};
      1:  sm_cfg_row = {1'b0, 15'd1000,  7'd32, 1'b0, 2'd1, 3'd2, 14'h0004, 1'b1};
      2:  sm_cfg_row = {1'b1, 15'd4096,  7'd64, 1'b1, 2'd1, 3'd3, 14'h0010, 1'b1};
      3:  sm_cfg_row = {1'b0, 15'd2048,  7'd72, 1'b1, 2'd2, 3'd2, 14'h0000, 1'b0};
      4:  sm_cfg_row = {1'b0, 15'd1536,  7'd16, 1'b0, 2'd1, 3'd1, 14'h0021, 1'b0};
      5:  sm_cfg_row = {1'b0, 15'd512,   7'd8,  1'b0, 2'd2, 3'd0, 14'h0000, 1'b1};
      6:  sm_cfg_row = {1'b1, 15'd3000,  7'd40, 1'b1, 2'd2, 3'd3, 14'h0000, 1'b0};
      7:  sm_cfg_row = {1'b1, 15'd256,   7'd72, 1'b0, 2'd1, 3'd4, 14'h000F, 1'b0};
      8:  sm_cfg_row = {1'b0, 15'd8192,  7'd36, 1'b0, 2'd1, 3'd3, 14'h0000, 1'b0};
      9:  sm_cfg_row = {1'b0, 15'd100,   7'd24, 1'b1, 2'd1, 3'd0, 14'h0000, 1'b0};
      10: sm_cfg_row = {1'b0, 15'd777,   7'd48, 1'b0, 2'd2, 3'd1, 14'h0000, 1'b0};
      11: sm_cfg_row = {1'b0, 15'd1024,  7'd9,  1'b1, 2'd2, 3'd2, 14'h0002, 1'b1};
      12: sm_cfg_row = {1'b0, 15'd64,    7'd12, 1'b0, 2'd1, 3'd0, 14'h0000, 1'b0};
      13: sm_cfg_row = {1'b0, 15'd5000,  7'd56, 1'b0, 2'd2, 3'd2, 14'h0003, 1'b0};
      14: sm_cfg_row = {1'b0, 15'd128,   7'd18, 1'b1, 2'd1, 3'd1, 14'h0000, 1'b0};
      15: sm_cfg_row = {1'b0, 15'd2000,  7'd64, 1'b0, 2'd1, 3'd4, 14'h0000, 1'b1};
      default: sm_cfg_row = {1'b0, 15'd1, 7'd8, 1'b0, 2'd1, 3'd0, 14'h0000, 1'b0};
    endcase
  end
endfunction

function [SM_CFG_ROM_ROW_W-1:0] sm_cfg_rom_row;
  input integer rom;
  begin
    case (rom)
      //                       words      width   lat
      0:  sm_cfg_rom_row = {15'd16384, 7'd72, 2'd2};
      1:  sm_cfg_rom_row = {15'd1000,  7'd24, 2'd1};
      2:  sm_cfg_rom_row = {15'd256,   7'd8,  2'd2};
      default: sm_cfg_rom_row = {15'd1, 7'd8, 2'd1};
    endcase
  end
endfunction
`endif

// ----------------------------------------------------------------------------
// Field accessors
// ----------------------------------------------------------------------------
`ifndef SM_CONFIG_SIZE
function integer sm_cfg_ecc;
  input integer slot;
  reg [SM_CFG_ROW_W-1:0] row;
  begin
    row        = sm_cfg_row(slot);
    sm_cfg_ecc = {31'd0, row[43]};
  end
endfunction

function integer sm_cfg_words;
  input integer slot;
  reg [SM_CFG_ROW_W-1:0] row;
  begin
    row          = sm_cfg_row(slot);
    sm_cfg_words = {17'd0, row[42:28]};
  end
endfunction

function integer sm_cfg_width;
  input integer slot;
  reg [SM_CFG_ROW_W-1:0] row;
  begin
    row          = sm_cfg_row(slot);
    sm_cfg_width = {25'd0, row[27:21]};
  end
endfunction

function integer sm_cfg_two_port;
  input integer slot;
  reg [SM_CFG_ROW_W-1:0] row;
  begin
    row             = sm_cfg_row(slot);
    sm_cfg_two_port = {31'd0, row[20]};
  end
endfunction

function integer sm_cfg_rd_lat;
  input integer slot;
  reg [SM_CFG_ROW_W-1:0] row;
  begin
    row           = sm_cfg_row(slot);
    sm_cfg_rd_lat = {30'd0, row[19:18]};
  end
endfunction

function integer sm_cfg_fold_log2;
  input integer slot;
  reg [SM_CFG_ROW_W-1:0] row;
  begin
    row              = sm_cfg_row(slot);
    sm_cfg_fold_log2 = {29'd0, row[17:15]};
  end
endfunction

function integer sm_cfg_xor;
  input integer slot;
  reg [SM_CFG_ROW_W-1:0] row;
  begin
    row        = sm_cfg_row(slot);
    sm_cfg_xor = {18'd0, row[14:1]};
  end
endfunction

function integer sm_cfg_mirror;
  input integer slot;
  reg [SM_CFG_ROW_W-1:0] row;
  begin
    row           = sm_cfg_row(slot);
    sm_cfg_mirror = {31'd0, row[0]};
  end
endfunction

function integer sm_cfg_rom_words;
  input integer rom;
  reg [SM_CFG_ROM_ROW_W-1:0] row;
  begin
    row              = sm_cfg_rom_row(rom);
    sm_cfg_rom_words = {17'd0, row[23:9]};
  end
endfunction

function integer sm_cfg_rom_width;
  input integer rom;
  reg [SM_CFG_ROM_ROW_W-1:0] row;
  begin
    row              = sm_cfg_rom_row(rom);
    sm_cfg_rom_width = {25'd0, row[8:2]};
  end
endfunction

function integer sm_cfg_rom_rd_lat;
  input integer rom;
  reg [SM_CFG_ROM_ROW_W-1:0] row;
  begin
    row               = sm_cfg_rom_row(rom);
    sm_cfg_rom_rd_lat = {30'd0, row[1:0]};
  end
endfunction
`endif
