// ============================================================================
// sm_collar_cmp.v : two-stage read compare and fail summary
// ============================================================================
module sm_collar_cmp (
    clk,
    rst_n,
    cmp_en,
    rdata,
    expect_data,
    cmp_mask,
    fail_valid,
    fail_vec,
    fail_bit,
    fail_multi
);

  // verilog_format: off (constants and ports)
`include "sm_defs.vh"

  // ==========================================================================
  // Bit groups
  // ==========================================================================
  localparam GROUP_W      = 8;
  localparam GROUP_IDX_W  = 3;
  localparam GROUPS       = (SM_PHYS_W + GROUP_W - 1) / GROUP_W;
  localparam GROUP_SEL_W  = SM_BIT_W - GROUP_IDX_W;
  localparam PAD_W        = GROUPS * GROUP_W;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                 clk;
  input  wire                 rst_n;
  input  wire                 cmp_en;
  input  wire [SM_PHYS_W-1:0] rdata;
  input  wire [SM_PHYS_W-1:0] expect_data;
  input  wire [SM_PHYS_W-1:0] cmp_mask;
  output reg                  fail_valid;
  output reg  [SM_PHYS_W-1:0] fail_vec;
  output wire [SM_BIT_W-1:0]  fail_bit;
  output wire                 fail_multi;
  // verilog_format: on

  // ==========================================================================
  // Stage 1: difference and per-group summary
  // ==========================================================================
  wire    [         SM_PHYS_W-1:0] col_diff_s5 = (rdata ^ expect_data) & cmp_mask & {SM_PHYS_W{cmp_en}};
  wire    [             PAD_W-1:0] col_diff_pad_s5 = {{(PAD_W - SM_PHYS_W) {1'b0}}, col_diff_s5};

  reg     [            GROUPS-1:0] col_group_any_s5;
  reg     [            GROUPS-1:0] col_group_multi_s5;
  reg     [GROUPS*GROUP_IDX_W-1:0] col_group_first_s5;

  integer                          g;
  integer                          i;
  reg     [           GROUP_W-1:0] col_group_bits_s5;
  reg     [       GROUP_IDX_W-1:0] col_first_in_group_s5;

  always @(*) begin
    col_group_any_s5   = {GROUPS{1'b0}};
    col_group_multi_s5 = {GROUPS{1'b0}};
    col_group_first_s5 = {(GROUPS * GROUP_IDX_W) {1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      col_group_bits_s5     = col_diff_pad_s5[g*GROUP_W+:GROUP_W];
      col_first_in_group_s5 = {GROUP_IDX_W{1'b0}};
      for (i = GROUP_W - 1; i >= 0; i = i - 1) begin
        if (col_group_bits_s5[i]) begin
          col_first_in_group_s5 = i[GROUP_IDX_W-1:0];
        end
      end
      col_group_any_s5[g]                            = |col_group_bits_s5;
      col_group_multi_s5[g]                          = |(col_group_bits_s5 & (col_group_bits_s5 - 1'b1));
      col_group_first_s5[g*GROUP_IDX_W+:GROUP_IDX_W] = col_first_in_group_s5;
    end
  end

  reg [            GROUPS-1:0] col_group_any_s6;
  reg [            GROUPS-1:0] col_group_multi_s6;
  reg [GROUPS*GROUP_IDX_W-1:0] col_group_first_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_valid    <= 1'b0;
      fail_vec      <= {SM_PHYS_W{1'b0}};
      col_group_any_s6   <= {GROUPS{1'b0}};
      col_group_multi_s6 <= {GROUPS{1'b0}};
      col_group_first_s6 <= {(GROUPS * GROUP_IDX_W) {1'b0}};
    end else begin
      fail_valid <= |col_group_any_s5;
      if (cmp_en) begin
        fail_vec           <= col_diff_s5;
        col_group_any_s6   <= col_group_any_s5;
        col_group_multi_s6 <= col_group_multi_s5;
        col_group_first_s6 <= col_group_first_s5;
      end
    end
  end

  // ==========================================================================
  // Stage 2: first failing group and multi-bit flag
  // ==========================================================================
  reg [GROUP_SEL_W-1:0] col_first_group_s6;
  reg [GROUP_IDX_W-1:0] col_first_index_s6;

  always @(*) begin
    col_first_group_s6 = {GROUP_SEL_W{1'b0}};
    col_first_index_s6 = {GROUP_IDX_W{1'b0}};
    for (g = GROUPS - 1; g >= 0; g = g - 1) begin
      if (col_group_any_s6[g]) begin
        col_first_group_s6 = g[GROUP_SEL_W-1:0];
        col_first_index_s6 = col_group_first_s6[g*GROUP_IDX_W+:GROUP_IDX_W];
      end
    end
  end

  assign fail_bit   = {col_first_group_s6, col_first_index_s6};
  assign fail_multi = (|col_group_multi_s6) | (|(col_group_any_s6 & (col_group_any_s6 - 1'b1)));

endmodule
