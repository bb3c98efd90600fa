// ============================================================================
// sm_data_expand.v : physical data word from a background descriptor
// ============================================================================
module sm_data_expand (
    bg_kind,
    bg_idx,
    pol,
    row_odd,
    col_odd,
    data
);

  parameter SLOT = 0;

  // verilog_format: off (constants and ports)
`include "sm_defs.vh"
`include "sm_config.vh"

  // ==========================================================================
  // Slot geometry
  // ==========================================================================
  localparam WIDTH     = sm_cfg_width(SLOT);
  localparam FOLD_LOG2 = sm_cfg_fold_log2(SLOT);
  localparam MIRROR    = sm_cfg_mirror(SLOT);

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire [SM_BGK_W-1:0]   bg_kind;
  input  wire [SM_BGIDX_W-1:0] bg_idx;
  input  wire                  pol;
  input  wire                  row_odd;
  // An unfolded slot takes the column parity from the bit index.
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire                  col_odd;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [SM_PHYS_W-1:0]  data;
  // verilog_format: on

  // ==========================================================================
  // Background per physical bit
  // ==========================================================================
  // Bit b sits in physical bit-column b*F + c. With a fold above one that
  // column has the parity of c, otherwise the parity of b.
  wire col_invert = pol ^ (MIRROR[0] & row_odd);

  genvar b;
  generate
    for (b = 0; b < SM_PHYS_W; b = b + 1) begin : g_bit
      if (b <= WIDTH) begin : g_used
        localparam [SM_BGIDX_W-1:0] INDEX = b;
        localparam BIT_ODD = b % 2;

        wire col_column_odd;
        reg  col_pattern;

        if (FOLD_LOG2 > 0) begin : g_folded
          assign col_column_odd = col_odd;
        end else begin : g_unfolded
          assign col_column_odd = BIT_ODD[0];
        end

        always @(*) begin
          case (bg_kind)
            SM_BG_CHECKER: col_pattern = row_odd ^ col_column_odd;
            SM_BG_ROWSTR:  col_pattern = row_odd;
            SM_BG_COLSTR:  col_pattern = col_column_odd;
            SM_BG_WALK:    col_pattern = (bg_idx == INDEX);
            default:       col_pattern = 1'b0;
          endcase
        end

        assign data[b] = col_pattern ^ col_invert;
      end else begin : g_unused
        assign data[b] = 1'b0;
      end
    end
  endgenerate

endmodule
