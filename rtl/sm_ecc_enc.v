// ============================================================================
// sm_ecc_enc.v : SECDED check-bit encoder
// ============================================================================
module sm_ecc_enc (
    data,
    code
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
  // Data bits at and above DATA_BITS are not encoded.
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [SM_DATA_W-1:0] data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [SM_DATA_W-1:0] code;
  // verilog_format: on

  // ==========================================================================
  // Check bits
  // ==========================================================================
  wire [CHECK-1:0] ecc_check;

  genvar i;
  generate
    for (i = 0; i < CHECK; i = i + 1) begin : g_check
      localparam [SM_DATA_W-1:0] ROW = sm_ecc_row(WIDTH, i);

      assign ecc_check[i] = ^(data & ROW);
    end
  endgenerate

  // ==========================================================================
  // Codeword
  // ==========================================================================
  genvar b;
  generate
    for (b = 0; b < SM_DATA_W; b = b + 1) begin : g_code
      if (b < DATA_BITS) begin : g_data
        assign code[b] = data[b];
      end else if (b < WIDTH) begin : g_check_bit
        assign code[b] = ecc_check[b-DATA_BITS];
      end else begin : g_unused
        assign code[b] = 1'b0;
      end
    end
  endgenerate

endmodule
