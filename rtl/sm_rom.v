// ============================================================================
// sm_rom.v : predefined March elements
// ============================================================================
module sm_rom (
    index,
    element
);

  `include "sm_defs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire [SM_ELEM_W:0] index;
  output reg [31:0] element;

  // ==========================================================================
  // Element fields
  // ==========================================================================
  localparam [1:0] PORT_A = {1'b0, SM_PORT_A};
  localparam [1:0] PORT_B = {1'b0, SM_PORT_B};
  localparam UP = 1'b0;
  localparam DOWN = 1'b1;

  localparam [SM_OPCODE_W-1:0] W0 = {SM_OPK_WRITE, 1'b0};
  localparam [SM_OPCODE_W-1:0] W1 = {SM_OPK_WRITE, 1'b1};
  localparam [SM_OPCODE_W-1:0] R0 = {SM_OPK_READ, 1'b0};
  localparam [SM_OPCODE_W-1:0] R1 = {SM_OPK_READ, 1'b1};
  localparam [SM_OPCODE_W-1:0] RN = {SM_OPK_READNC, 1'b0};

  localparam [2:0] ONE_OP = 3'd0;
  localparam [2:0] TWO_OPS = 3'd1;

  localparam [SM_OPCODE_W*7-1:0] NO_OPS7 = {(SM_OPCODE_W * 7) {1'b0}};
  localparam [SM_OPCODE_W*6-1:0] NO_OPS6 = {(SM_OPCODE_W * 6) {1'b0}};

  // ==========================================================================
  // Table
  // ==========================================================================
  // Entries 0..7 hold MATS+, entries 8..15 hold March C-. The signature
  // program of ROM sessions sits in the upper half of the index, which the
  // register window never reaches.
  always @* begin
    element = 32'd0;
    if (!index[SM_ELEM_W]) begin
      case (index[SM_ELEM_W-1:0])
        // MATS+
        4'd0: element = {PORT_A, SM_SWEEP_COL, UP, ONE_OP, NO_OPS7, W0};
        4'd1: element = {PORT_A, SM_SWEEP_COL, UP, TWO_OPS, NO_OPS6, W1, R0};
        4'd2: element = {PORT_A, SM_SWEEP_COL, DOWN, TWO_OPS, NO_OPS6, W0, R1};

        // March C-
        4'd8:  element = {PORT_A, SM_SWEEP_COL, UP, ONE_OP, NO_OPS7, W0};
        4'd9:  element = {PORT_A, SM_SWEEP_COL, UP, TWO_OPS, NO_OPS6, W1, R0};
        4'd10: element = {PORT_B, SM_SWEEP_COL, UP, TWO_OPS, NO_OPS6, W0, R1};
        4'd11: element = {PORT_B, SM_SWEEP_COL, DOWN, TWO_OPS, NO_OPS6, W1, R0};
        4'd12: element = {PORT_A, SM_SWEEP_COL, DOWN, TWO_OPS, NO_OPS6, W0, R1};
        4'd13: element = {PORT_B, SM_SWEEP_COL, UP, ONE_OP, NO_OPS7, R0};

        default: element = 32'd0;
      endcase
    end else begin
      case (index[SM_ELEM_W-1:0])
        // signature program
        4'd0: element = {PORT_A, SM_SWEEP_COL, UP, ONE_OP, NO_OPS7, RN};
        4'd1: element = {PORT_A, SM_SWEEP_COL, DOWN, ONE_OP, NO_OPS7, RN};

        default: element = 32'd0;
      endcase
    end
  end

endmodule
