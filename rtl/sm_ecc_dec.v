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
  localparam SYN_STATES = 1 << SM_ECC_CHECK_MAX;

  localparam [SYN_STATES-1:0] CORR_SET = sm_ecc_corr_set(WIDTH);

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
  // The flags are one table lookup of the syndrome, which is shallower than
  // an OR over every column compare.
  assign corr   = CORR_SET[ecc_syndrome];
  assign uncorr = (|ecc_syndrome) && !CORR_SET[ecc_syndrome];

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
