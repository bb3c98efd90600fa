// ============================================================================
// sm_rf_testmode.v : TESTMODE register and its candidate index
// ============================================================================
module sm_rf_testmode (
    clk,
    rst_n,
    wr,
    wr_ok,
    lane_mask,
    wr_bits,
    refused,
    rd_val,
    busy,
    sess_active,
    slot_test,
    testmode_en,
    testmode_cand,
    active
);

  `include "sm_defs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  localparam S = SM_SLOTS;
  localparam R = SM_ROMS;
  localparam C = SM_CANDS;

  // verilog_format: off (port table)
  input  wire                 clk;
  input  wire                 rst_n;

  // TESTMODE access from the register file
  input  wire                 wr;
  input  wire                 wr_ok;
  input  wire [31:0]          lane_mask;
  input  wire [31:0]          wr_bits;
  output wire                 refused;
  output wire [31:0]          rd_val;

  // run state and test-mode acknowledgements
  input  wire                 busy;
  input  wire                 sess_active;
  input  wire [C-1:0]         slot_test;

  // outputs
  output wire                 testmode_en;
  output wire [SM_CAND_W-1:0] testmode_cand;
  output wire                 active;
  // verilog_format: on

  // ==========================================================================
  // Field layout
  // ==========================================================================
  localparam EN_BIT = 8;
  localparam ROM_BIT = SM_TESTMODE_ROM;
  localparam CAND_N = 1 << SM_CAND_W;
  localparam [0:0] HAS_ROM = (R > 0) ? 1'b1 : 1'b0;

  localparam [SM_CAND_W-1:0] RAM_END = S;
  localparam [SM_ROM_MAX-1:0] ROM_BUILT = (1 << R) - 1;
  localparam [SM_CAND_W-1:0] NO_CAND = CAND_N - 1;

  // ==========================================================================
  // Register
  // ==========================================================================
  reg                  rf_tm_en_q;
  reg                  rf_tm_rom_q;
  reg  [SM_SLOT_W-1:0] rf_tm_slot_q;

  wire                 rf_tm_en_d = (rf_tm_en_q & ~lane_mask[EN_BIT]) | wr_bits[EN_BIT];
  wire                 rf_tm_rom_d = ((rf_tm_rom_q & ~lane_mask[ROM_BIT]) | wr_bits[ROM_BIT]) &
      HAS_ROM;
  wire [SM_SLOT_W-1:0] rf_tm_slot_d = (rf_tm_slot_q & ~lane_mask[SM_SLOT_W-1:0]) |
      wr_bits[SM_SLOT_W-1:0];

  // A write that would leave test mode asked for an absent ROM is refused.
  wire rf_tm_rom_absent = ~ROM_BUILT[rf_tm_slot_d[SM_ROM_W-1:0]];

  assign refused = wr & rf_tm_en_d & rf_tm_rom_d & rf_tm_rom_absent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_tm_en_q   <= 1'b0;
      rf_tm_rom_q  <= 1'b0;
      rf_tm_slot_q <= {SM_SLOT_W{1'b0}};
    end else if (wr_ok) begin
      rf_tm_en_q   <= rf_tm_en_d;
      rf_tm_rom_q  <= rf_tm_rom_d;
      rf_tm_slot_q <= rf_tm_slot_d;
    end
  end

  assign rd_val = {
    {(31 - EN_BIT) {1'b0}}, rf_tm_en_q, {(EN_BIT - ROM_BIT - 1) {1'b0}}, rf_tm_rom_q, rf_tm_slot_q
  };

  // ==========================================================================
  // Candidate index
  // ==========================================================================
  // A slot or ROM that is not built gets an index that matches no
  // candidate, so that a TESTMODE naming it raises no quiesce anywhere.
  wire [SM_CAND_W-1:0] rf_tm_ram = {{(SM_CAND_W - SM_SLOT_W) {1'b0}}, rf_tm_slot_q};
  wire [SM_CAND_W-1:0] rf_tm_rom = {{(SM_CAND_W - SM_ROM_W) {1'b0}}, rf_tm_slot_q[SM_ROM_W-1:0]};

  wire [SM_CAND_W-1:0] rf_tm_ram_cand = rf_tm_ram | {SM_CAND_W{rf_tm_ram >= RAM_END}};

  assign testmode_cand = rf_tm_rom_q ? (ROM_BUILT[rf_tm_slot_q[SM_ROM_W-1:0]] ? RAM_END + rf_tm_rom : NO_CAND) :
      rf_tm_ram_cand;

  wire [CAND_N-1:0] rf_tm_test = {{(CAND_N - C) {1'b0}}, slot_test};

  assign testmode_en = rf_tm_en_q;
  assign active      = rf_tm_test[testmode_cand] & ~busy & ~sess_active;

endmodule
