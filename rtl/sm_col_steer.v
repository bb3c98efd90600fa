// ============================================================================
// sm_col_steer.v : column repair placement and gather
// ============================================================================
module sm_col_steer (
    col_valid,
    col_bit,
    raw,
    log_wdata,
    log_mask,
    phys_wdata,
    phys_wmask,
    phys_rdata,
    log_rdata,
    cmp_mask
);

  parameter SLOT = 0;

  // verilog_format: off (constants and ports)
`include "sm_defs.vh"
`include "sm_config.vh"

  // ==========================================================================
  // Slot geometry
  // ==========================================================================
  localparam WIDTH = sm_cfg_width(SLOT);

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                  col_valid;
  input  wire [SM_BIT_W-1:0]   col_bit;
  input  wire                  raw;

  // logical to physical
  // Bits at or above the width are not placed.
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [SM_DATA_W-1:0]  log_wdata;
  input  wire [SM_DATA_W-1:0]  log_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [SM_PHYS_W-1:0]  phys_wdata;
  output wire [SM_PHYS_W-1:0]  phys_wmask;

  // physical to logical
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [SM_PHYS_W-1:0]  phys_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [SM_DATA_W-1:0]  log_rdata;

  // test-path compare mask
  output wire [SM_PHYS_W-1:0]  cmp_mask;
  // verilog_format: on

  // ==========================================================================
  // Placement
  // ==========================================================================
  // Without a column the spare column (physical bit WIDTH) is left unwritten,
  // which the same rule gives with c taken as WIDTH.
  wire [SM_BIT_W:0] col_cut = col_valid ? {1'b0, col_bit} : WIDTH[SM_BIT_W:0];

  genvar b;
  generate
    for (b = 0; b < SM_PHYS_W; b = b + 1) begin : g_place
      localparam [SM_BIT_W:0] PHYS_BIT = b;

      if (b == 0) begin : g_low
        assign phys_wdata[b] = (col_cut != PHYS_BIT) && log_wdata[0];
        assign phys_wmask[b] = (col_cut != PHYS_BIT) && log_mask[0];
      end else if (b <= WIDTH) begin : g_used
        wire col_below = col_cut < PHYS_BIT;

        if (b < WIDTH) begin : g_data
          wire col_here = col_cut == PHYS_BIT;

          assign phys_wdata[b] = col_here ? 1'b0 : (col_below ? log_wdata[b-1] : log_wdata[b]);
          assign phys_wmask[b] = col_here ? 1'b0 : (col_below ? log_mask[b-1] : log_mask[b]);
        end else begin : g_spare
          assign phys_wdata[b] = col_below && log_wdata[b-1];
          assign phys_wmask[b] = col_below && log_mask[b-1];
        end
      end else begin : g_unused
        assign phys_wdata[b] = 1'b0;
        assign phys_wmask[b] = 1'b0;
      end
    end
  endgenerate

  // ==========================================================================
  // Gather
  // ==========================================================================
  sm_col_gather #(
      .SLOT(SLOT)
  ) u_gather (
      .col_valid(col_valid),
      .col_bit  (col_bit),
      .phys     (phys_rdata),
      .logical  (log_rdata)
  );

  // ==========================================================================
  // Compare mask
  // ==========================================================================
  genvar m;
  generate
    for (m = 0; m < SM_PHYS_W; m = m + 1) begin : g_cmp
      localparam [SM_BIT_W:0] PHYS_BIT = m;

      if (m <= WIDTH) begin : g_used
        assign cmp_mask[m] = raw || (col_cut != PHYS_BIT);
      end else begin : g_unused
        assign cmp_mask[m] = 1'b0;
      end
    end
  endgenerate

endmodule
