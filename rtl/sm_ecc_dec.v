// ============================================================================
// sm_ecc_dec.v : SECDED syndrome decoder and corrector
// ============================================================================
module sm_ecc_dec (
    code,
    col_valid,
    col_bit,
    late_phys,
    early_code,
    early_sel,
    data,
    corr,
    uncorr
);

  parameter WIDTH = 72;

  // verilog_format: off (constants and ports)
`include "sm_defs.vh"
`include "sm_config.vh"
`include "sm_ecc.vh"

  // ==========================================================================
  // Code size
  // ==========================================================================
  localparam CHECK     = sm_ecc_check_bits(WIDTH);
  localparam DATA_BITS = WIDTH - CHECK;
  localparam LOW_W     = SM_ECC_CHECK_MAX - 1;

  localparam [(1<<LOW_W)-1:0] ODD_CORR_SET = sm_ecc_odd_corr_set(WIDTH);

  // ==========================================================================
  // Ports
  // ==========================================================================
  // code is early_sel ? early_code : the gathered late_phys, formed by the
  // caller. The syndrome is taken from both sources and selected after the
  // XOR trees, so the late macro data skips the spare-word and record muxes.
  // Bits at and above WIDTH are not part of the codeword.
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [SM_DATA_W-1:0] code;
  input  wire                 col_valid;
  input  wire [SM_BIT_W-1:0]  col_bit;
  input  wire [SM_PHYS_W-1:0] late_phys;
  input  wire [SM_DATA_W-1:0] early_code;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire                 early_sel;
  output wire [SM_DATA_W-1:0] data;
  output wire                 corr;
  output wire                 uncorr;
  // verilog_format: on

  // ==========================================================================
  // Syndrome
  // ==========================================================================
  // The macro word is gathered here under the column repair, one AND-OR per
  // logical bit, so each syndrome tree takes only the bits of its row. Masks
  // over the physical word gave trees of up to twice that width, one XOR
  // level deeper, and missed the clock by the layout estimate.
  wire [SM_BIT_W:0]           ecc_cut = col_valid ? {1'b0, col_bit} : WIDTH[SM_BIT_W:0];
  wire [SM_DATA_W-1:0]        ecc_late_word;
  wire [SM_ECC_CHECK_MAX-1:0] ecc_late_syndrome;
  wire [SM_ECC_CHECK_MAX-1:0] ecc_early_syndrome;

  genvar i;
  genvar j;
  generate
    for (j = 0; j < SM_DATA_W; j = j + 1) begin : g_gather
      localparam [SM_BIT_W:0] LOG_BIT = j;

      if (j < WIDTH) begin : g_used
        wire ecc_below = LOG_BIT < ecc_cut;

        assign ecc_late_word[j] = (ecc_below && late_phys[j]) || (!ecc_below && late_phys[j+1]);
      end else begin : g_unused
        assign ecc_late_word[j] = 1'b0;
      end
    end

    for (i = 0; i < SM_ECC_CHECK_MAX; i = i + 1) begin : g_syndrome
      if (i < CHECK) begin : g_used
        localparam [SM_DATA_W-1:0] ROW = sm_ecc_row(WIDTH, i);
        localparam [SM_DATA_W-1:0] LOG_ROW = ROW | ({{(SM_DATA_W - 1) {1'b0}}, 1'b1} << (DATA_BITS + i));

        assign ecc_late_syndrome[i]  = ^(ecc_late_word & LOG_ROW);
        assign ecc_early_syndrome[i] = ^(early_code & LOG_ROW);
      end else begin : g_unused
        assign ecc_late_syndrome[i]  = 1'b0;
        assign ecc_early_syndrome[i] = 1'b0;
      end
    end
  endgenerate

  wire [SM_ECC_CHECK_MAX-1:0] ecc_syndrome = early_sel ? ecc_early_syndrome : ecc_late_syndrome;

  // ==========================================================================
  // Flags
  // ==========================================================================
  // Every Hsiao column has odd weight, so the codeword's parity is the
  // syndrome's. An even syndrome is uncorrectable unless it is zero, and an
  // odd one is looked up without its top bit, in rows of eight split on the
  // upper bits. The parity trees run beside the syndrome trees, and the
  // registered select comes after the lookup of each source.
  localparam HALF = SM_ECC_CHECK_MAX / 2 - 1;
  localparam GROUPS = 1 << (LOW_W - HALF);
  localparam ROW_W = 1 << HALF;

  localparam [SM_DATA_W-1:0] CODE_MASK = {SM_DATA_W{1'b1}} >> (SM_DATA_W - WIDTH);

  wire                          ecc_late_parity = ^(ecc_late_word & CODE_MASK);
  wire                          ecc_early_parity = ^(early_code & CODE_MASK);
  wire [1:0]                    ecc_both_parity = {ecc_early_parity, ecc_late_parity};
  wire [2*SM_ECC_CHECK_MAX-1:0] ecc_both_syndrome = {ecc_early_syndrome, ecc_late_syndrome};
  wire [1:0]                    ecc_src_corr;
  wire [1:0]                    ecc_src_uncorr;

  // Separate corrected and miss rows, so uncorr does not wait on corr
  genvar s;
  genvar h;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_source
      wire [SM_ECC_CHECK_MAX-1:0] ecc_syn = ecc_both_syndrome[s*SM_ECC_CHECK_MAX+:SM_ECC_CHECK_MAX];
      wire [GROUPS-1:0]           ecc_corr_term;
      wire [GROUPS-1:0]           ecc_miss_term;

      for (h = 0; h < GROUPS; h = h + 1) begin : g_group
        localparam [LOW_W-HALF-1:0] UPPER = h;
        localparam [ROW_W-1:0] CORR_ROW = ODD_CORR_SET[h*ROW_W+:ROW_W];

        wire ecc_upper_hit = ecc_syn[LOW_W-1:HALF] == UPPER;

        assign ecc_corr_term[h] = ecc_upper_hit && CORR_ROW[ecc_syn[HALF-1:0]];
        assign ecc_miss_term[h] = ecc_upper_hit && !CORR_ROW[ecc_syn[HALF-1:0]];
      end

      assign ecc_src_corr[s]   = ecc_both_parity[s] && (|ecc_corr_term);
      assign ecc_src_uncorr[s] = ecc_both_parity[s] ? (|ecc_miss_term) : (|ecc_syn);
    end
  endgenerate

  assign corr   = early_sel ? ecc_src_corr[1] : ecc_src_corr[0];
  assign uncorr = early_sel ? ecc_src_uncorr[1] : ecc_src_uncorr[0];

  // ==========================================================================
  // Corrected data
  // ==========================================================================
  genvar b;
  generate
    for (b = 0; b < SM_DATA_W; b = b + 1) begin : g_data
      if (b < DATA_BITS) begin : g_used
        localparam [SM_ECC_CHECK_MAX-1:0] COLUMN = sm_ecc_column(WIDTH, b);

        assign data[b] = code[b] ^ (ecc_syndrome == COLUMN);
      end else begin : g_unused
        assign data[b] = 1'b0;
      end
    end
  endgenerate

endmodule
