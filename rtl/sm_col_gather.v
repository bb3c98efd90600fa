// ============================================================================
// sm_col_gather.v : physical to logical word under column repair
// ============================================================================
module sm_col_gather (
    col_valid,
    col_bit,
    phys,
    logical
);

  parameter SLOT = 0;

  // verilog_format: off (constants and ports)
`include "sm_defs.vh"
`include "sm_config.vh"

  localparam WIDTH = sm_cfg_width(SLOT);

  input  wire                  col_valid;
  input  wire [SM_BIT_W-1:0]   col_bit;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [SM_PHYS_W-1:0]  phys;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [SM_DATA_W-1:0]  logical;
  // verilog_format: on

  // Without a column every logical bit stays in place.
  wire [SM_BIT_W:0] col_cut = col_valid ? {1'b0, col_bit} : WIDTH[SM_BIT_W:0];

  genvar i;
  generate
    for (i = 0; i < SM_DATA_W; i = i + 1) begin : g_gather
      localparam [SM_BIT_W:0] LOG_BIT = i;

      if (i < WIDTH) begin : g_used
        wire col_above = LOG_BIT < col_cut;

        assign logical[i] = col_above ? phys[i] : phys[i+1];
      end else begin : g_unused
        assign logical[i] = 1'b0;
      end
    end
  endgenerate

endmodule
