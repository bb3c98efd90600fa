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
  // XOR trees, so the late macro data skips the spare-word and record muxes
  // and the column gather. Bits at and above WIDTH are not part of the
  // codeword.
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
  wire [SM_ECC_CHECK_MAX-1:0] ecc_late_syndrome;
  wire [SM_ECC_CHECK_MAX-1:0] ecc_early_syndrome;

  // Logical bit j sits at physical bit j below the repaired column and at
  // j+1 above it, so each physical bit takes the row entry of its logical
  // bit and the repaired bit none. The masks follow the static repair.
  wire [SM_BIT_W:0] ecc_cut = col_valid ? {1'b0, col_bit} : WIDTH[SM_BIT_W:0];

  genvar i;
  genvar p;
  generate
    for (i = 0; i < SM_ECC_CHECK_MAX; i = i + 1) begin : g_syndrome
      if (i < CHECK) begin : g_used
        localparam [SM_DATA_W-1:0] ROW = sm_ecc_row(WIDTH, i);
        localparam [SM_DATA_W:0] LOG_ROW = {1'b0, ROW} | ({{SM_DATA_W{1'b0}}, 1'b1} << (DATA_BITS + i));

        wire [SM_PHYS_W-1:0] ecc_phys_row;

        for (p = 0; p < SM_PHYS_W; p = p + 1) begin : g_phys
          localparam [SM_BIT_W:0] PHYS_BIT = p;

          if (p == 0) begin : g_low
            assign ecc_phys_row[p] = LOG_ROW[0] && (ecc_cut != PHYS_BIT);
          end else if (p <= WIDTH) begin : g_placed
            assign ecc_phys_row[p] = (ecc_cut > PHYS_BIT) ? LOG_ROW[p] :
                                     (ecc_cut < PHYS_BIT) ? LOG_ROW[p-1] : 1'b0;
          end else begin : g_spare
            assign ecc_phys_row[p] = 1'b0;
          end
        end

        assign ecc_late_syndrome[i]  = ^(late_phys & ecc_phys_row);
        assign ecc_early_syndrome[i] = early_code[DATA_BITS+i] ^ (^(early_code & ROW));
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

  wire [SM_PHYS_W-1:0] ecc_phys_used;

  generate
    for (p = 0; p < SM_PHYS_W; p = p + 1) begin : g_parity_mask
      localparam [SM_BIT_W:0] PHYS_BIT = p;

      if (p <= WIDTH) begin : g_placed
        assign ecc_phys_used[p] = ecc_cut != PHYS_BIT;
      end else begin : g_spare
        assign ecc_phys_used[p] = 1'b0;
      end
    end
  endgenerate

  wire                          ecc_late_parity = ^(late_phys & ecc_phys_used);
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
