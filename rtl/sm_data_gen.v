// ============================================================================
// sm_data_gen.v : data background walker of the pattern engine
// ============================================================================
module sm_data_gen (
    clk,
    rst_n,
    bg_sel,
    width,
    first,
    next,
    kind,
    index,
    last
);

  `include "sm_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [SM_BG_KINDS-1:0] bg_sel;
  input wire [SM_BIT_W-1:0] width;
  input wire first;
  input wire next;
  output reg [SM_BGK_W-1:0] kind;
  output reg [SM_BGIDX_W-1:0] index;
  output wire last;

  // ==========================================================================
  // Lowest selected kind of a mask
  // ==========================================================================
  function [SM_BGK_W-1:0] lowest_kind;
    input [SM_BG_KINDS-1:0] mask;
    integer k;
    begin
      lowest_kind = SM_BG_WALK;
      for (k = SM_BG_KINDS - 1; k >= 0; k = k - 1) begin
        if (mask[k]) begin
          lowest_kind = k[SM_BGK_W-1:0];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Next background
  // ==========================================================================
  reg  [SM_BG_KINDS-1:0] seq_kinds_above;
  wire [SM_BG_KINDS-1:0] seq_selected_above;
  wire [ SM_BGIDX_W-1:0] seq_index_next;
  wire                   seq_walk_more;

  always @(*) begin : p_above
    integer k;
    for (k = 0; k < SM_BG_KINDS; k = k + 1) begin
      seq_kinds_above[k] = (k > kind);
    end
  end

  assign seq_selected_above = bg_sel & seq_kinds_above;
  assign seq_index_next     = index + 1'b1;

  // A walking pass count of 0 or 1 runs a single pass.
  assign seq_walk_more      = (kind == SM_BG_WALK) && ({1'b0, seq_index_next} < {1'b0, width});
  assign last               = !seq_walk_more && (seq_selected_above == {SM_BG_KINDS{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind  <= SM_BG_SOLID;
      index <= {SM_BGIDX_W{1'b0}};
    end else if (first) begin
      kind  <= lowest_kind(bg_sel);
      index <= {SM_BGIDX_W{1'b0}};
    end else if (next) begin
      if (seq_walk_more) begin
        index <= seq_index_next;
      end else begin
        kind  <= lowest_kind(seq_selected_above);
        index <= {SM_BGIDX_W{1'b0}};
      end
    end
  end

endmodule
