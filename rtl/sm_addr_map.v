// ============================================================================
// sm_addr_map.v : step qualification and physical address scramble
// ============================================================================
module sm_addr_map (
    step_addr,
    mirror,
    complement,
    addr_lo,
    addr_hi,
    in_range,
    log_addr,
    row_odd,
    col_odd
);

  parameter SLOT = 0;

  // verilog_format: off (constants and ports)
`include "sm_defs.vh"
`include "sm_config.vh"

  // ==========================================================================
  // Slot geometry
  // ==========================================================================
  localparam WORDS     = sm_cfg_words(SLOT);
  localparam FOLD_LOG2 = sm_cfg_fold_log2(SLOT);
  localparam XOR_TWIST = sm_cfg_xor(SLOT);

  // Complement sweeps visit step i and its pair N-1-i. The first half is
  // taken below ceil(N/2) and the pair half below floor(N/2), so the middle
  // word of an odd count is visited once.
  localparam HALF_UP_COUNT   = (WORDS + 1) / 2;
  localparam HALF_DOWN_COUNT = WORDS / 2;
  localparam LAST_INDEX      = WORDS - 1;

  localparam [SM_WORDS_W-1:0] WORD_COUNT = WORDS[SM_WORDS_W-1:0];
  localparam [SM_WORDS_W-1:0] HALF_UP    = HALF_UP_COUNT[SM_WORDS_W-1:0];
  localparam [SM_WORDS_W-1:0] HALF_DOWN  = HALF_DOWN_COUNT[SM_WORDS_W-1:0];
  localparam [SM_ADDR_W-1:0]  LAST_WORD  = LAST_INDEX[SM_ADDR_W-1:0];
  localparam [SM_ADDR_W-1:0]  TWIST      = XOR_TWIST[SM_ADDR_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire [SM_ADDR_W-1:0] step_addr;
  input  wire                 mirror;
  input  wire                 complement;
  input  wire [SM_ADDR_W-1:0] addr_lo;
  input  wire [SM_ADDR_W-1:0] addr_hi;
  output wire                 in_range;
  output wire [SM_ADDR_W-1:0] log_addr;
  output wire                 row_odd;
  output wire                 col_odd;
  // verilog_format: on

  // ==========================================================================
  // Qualification
  // ==========================================================================
  wire [SM_WORDS_W-1:0] col_step_wide = {1'b0, step_addr};
  wire                  col_step_ok;
  wire                  col_window_ok;

  assign col_step_ok = mirror     ? (col_step_wide < HALF_DOWN) :
                   complement ? (col_step_wide < HALF_UP) :
                                (col_step_wide < WORD_COUNT);

  assign log_addr = mirror ? (LAST_WORD - step_addr) : step_addr;
  assign col_window_ok = (log_addr >= addr_lo) && (log_addr <= addr_hi);
  assign in_range = col_step_ok && col_window_ok;

  // ==========================================================================
  // Scramble
  // ==========================================================================
  wire [SM_ADDR_W-1:0] col_phys_addr = log_addr ^ TWIST;

  assign row_odd = col_phys_addr[FOLD_LOG2];

  generate
    if (FOLD_LOG2 > 0) begin : g_folded
      assign col_odd = col_phys_addr[0];
    end else begin : g_unfolded
      assign col_odd = 1'b0;
    end
  endgenerate

endmodule
