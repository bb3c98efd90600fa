// ============================================================================
// sm_reg_decode.v : register access routing to the targets
// ============================================================================
module sm_reg_decode (
    reg_valid,
    reg_addr,
    reg_ready,
    reg_rvalid,
    reg_rdata,
    reg_err,
    rf_valid,
    rf_ready,
    rf_rvalid,
    rf_rdata,
    rf_err,
    rep_valid,
    rep_ready,
    rep_rvalid,
    rep_rdata,
    rep_err,
    te_valid,
    te_ready,
    te_rvalid,
    te_rdata,
    te_err,
    ecc_valid,
    ecc_ready,
    ecc_rvalid,
    ecc_rdata,
    ecc_err,
    rom_valid,
    rom_ready,
    rom_rvalid,
    rom_rdata,
    rom_err
);

  // Without the in-field engine its window goes to the register file, which
  // answers every offset there with PSLVERR.
  parameter TE_PRESENT = 0;

  // verilog_format: off (port table)
`include "sm_defs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  // access from sm_access
  input  wire                  reg_valid;
  input  wire [SM_PADDR_W-1:0] reg_addr;
  output wire                  reg_ready;
  output wire                  reg_rvalid;
  output wire [31:0]           reg_rdata;
  output wire                  reg_err;

  // register file
  output wire                  rf_valid;
  input  wire                  rf_ready;
  input  wire                  rf_rvalid;
  input  wire [31:0]           rf_rdata;
  input  wire                  rf_err;

  // repair unit
  output wire                  rep_valid;
  input  wire                  rep_ready;
  input  wire                  rep_rvalid;
  input  wire [31:0]           rep_rdata;
  input  wire                  rep_err;

  // in-field engine
  output wire                  te_valid;
  input  wire                  te_ready;
  input  wire                  te_rvalid;
  input  wire [31:0]           te_rdata;
  input  wire                  te_err;

  // ECC registers
  output wire                  ecc_valid;
  input  wire                  ecc_ready;
  input  wire                  ecc_rvalid;
  input  wire [31:0]           ecc_rdata;
  input  wire                  ecc_err;

  // ROM slot registers
  output wire                  rom_valid;
  input  wire                  rom_ready;
  input  wire                  rom_rvalid;
  input  wire [31:0]           rom_rdata;
  input  wire                  rom_err;
  // verilog_format: on

  // ==========================================================================
  // Windows
  // ==========================================================================
  wire rd_in_repair = ((reg_addr >= SM_WIN_REPAIR_LO) && (reg_addr <= SM_WIN_REPAIR_HI)) ||
                      ((reg_addr >= SM_WIN_SLOT_LO) && (reg_addr <= SM_WIN_SLOT_HI));
  wire rd_in_te = (TE_PRESENT != 0) && (reg_addr >= SM_WIN_TE_LO) && (reg_addr <= SM_WIN_TE_HI);
  wire rd_in_ecc = (reg_addr >= SM_WIN_ECC_LO) && (reg_addr <= SM_WIN_ECC_HI);
  wire rd_in_rom = (reg_addr >= SM_WIN_ROM_LO) && (reg_addr <= SM_WIN_ROM_HI);

  assign rep_valid = reg_valid && rd_in_repair;
  assign te_valid  = reg_valid && rd_in_te;
  assign ecc_valid = reg_valid && rd_in_ecc;
  assign rom_valid = reg_valid && rd_in_rom;
  assign rf_valid  = reg_valid && !rd_in_repair && !rd_in_te && !rd_in_ecc && !rd_in_rom;

  // ==========================================================================
  // Responses
  // ==========================================================================
  // Every target answers only the access it took, one cycle later, and
  // returns zeros otherwise, so the answers are merged with an OR.
  assign reg_ready  = rf_ready && rep_ready && te_ready && ecc_ready && rom_ready;
  assign reg_rvalid = rf_rvalid || rep_rvalid || te_rvalid || ecc_rvalid || rom_rvalid;
  assign reg_rdata  = rf_rdata | rep_rdata | te_rdata | ecc_rdata | rom_rdata;
  assign reg_err    = rf_err || rep_err || te_err || ecc_err || rom_err;

endmodule
