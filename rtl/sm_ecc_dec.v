// ============================================================================
// sm_ecc_dec.v : SECDED syndrome decoder and corrector
// ============================================================================
module sm_ecc_dec (
    code,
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

  // ==========================================================================
  // Ports
  // ==========================================================================
  // Bits at and above WIDTH are not part of the codeword.
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [SM_DATA_W-1:0] code;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [SM_DATA_W-1:0] data;
  output wire                 corr;
  output wire                 uncorr;
  // verilog_format: on

  // ==========================================================================
  // Syndrome
  // ==========================================================================
  wire [SM_ECC_CHECK_MAX-1:0] ecc_syndrome;

  genvar i;
  generate
    for (i = 0; i < SM_ECC_CHECK_MAX; i = i + 1) begin : g_syndrome
      if (i < CHECK) begin : g_used
        localparam [SM_DATA_W-1:0] ROW = sm_ecc_row(WIDTH, i);

        assign ecc_syndrome[i] = code[DATA_BITS+i] ^ (^(code & ROW));
      end else begin : g_unused
        assign ecc_syndrome[i] = 1'b0;
      end
    end
  endgenerate

  // ==========================================================================
  // Error position
  // ==========================================================================
  // Every column is matched at once, so the correction is one compare deep.
  wire [DATA_BITS-1:0] ecc_flip;
  wire [    CHECK-1:0] ecc_check_hit;

  genvar j;
  generate
    for (j = 0; j < DATA_BITS; j = j + 1) begin : g_column
      localparam [SM_ECC_CHECK_MAX-1:0] COLUMN = sm_ecc_column(WIDTH, j);

      assign ecc_flip[j] = ecc_syndrome == COLUMN;
    end

    for (i = 0; i < CHECK; i = i + 1) begin : g_check_hit
      localparam [SM_ECC_CHECK_MAX-1:0] ONE_HOT = {{(SM_ECC_CHECK_MAX - 1) {1'b0}}, 1'b1} << i;

      assign ecc_check_hit[i] = ecc_syndrome == ONE_HOT;
    end
  endgenerate

  assign corr   = (|ecc_flip) || (|ecc_check_hit);
  assign uncorr = (|ecc_syndrome) && !corr;

  // ==========================================================================
  // Corrected data
  // ==========================================================================
  genvar b;
  generate
    for (b = 0; b < SM_DATA_W; b = b + 1) begin : g_data
      if (b < DATA_BITS) begin : g_used
        assign data[b] = code[b] ^ ecc_flip[b];
      end else begin : g_unused
        assign data[b] = 1'b0;
      end
    end
  endgenerate

endmodule
