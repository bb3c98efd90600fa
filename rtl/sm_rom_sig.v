// ============================================================================
// sm_rom_sig.v : ROM signature register and compare
// ============================================================================
module sm_rom_sig (
    clk,
    rst_n,
    init,
    step,
    word,
    cmp,
    expected,
    sig,
    done,
    fail,
    result
);

  parameter WIDTH = 72;

  // verilog_format: off (constants and ports)
`include "sm_defs.vh"
`include "sm_crc.vh"

  localparam [SM_SIG_W*SM_CRC_IN_W-1:0] MATRIX = sm_crc_matrix(WIDTH);

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                 clk;
  input  wire                 rst_n;
  input  wire                 init;
  input  wire                 step;
  // bits from WIDTH up have a zero column in the matrix
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [SM_DATA_W-1:0] word;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire                 cmp;
  input  wire [SM_SIG_W-1:0]  expected;
  output reg  [SM_SIG_W-1:0]  sig;
  output reg                  done;
  output reg                  fail;
  output reg  [SM_SIG_W-1:0]  result;
  // verilog_format: on

  // ==========================================================================
  // Update network
  // ==========================================================================
  // Every next bit is the parity of its own input set, so synthesis builds
  // one balanced tree per bit, six levels deep at 72 bits.
  wire [SM_CRC_IN_W-1:0] rc_inputs = {word, sig};
  wire [   SM_SIG_W-1:0] rc_next;

  genvar j;
  generate
    for (j = 0; j < SM_SIG_W; j = j + 1) begin : g_next
      localparam [SM_CRC_IN_W-1:0] ROW = MATRIX[j*SM_CRC_IN_W+:SM_CRC_IN_W];

      assign rc_next[j] = ^(rc_inputs & ROW);
    end
  endgenerate

  // ==========================================================================
  // Signature register
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sig <= SM_SIG_INIT;
    end else if (init) begin
      sig <= SM_SIG_INIT;
    end else if (step) begin
      sig <= rc_next;
    end
  end

  // ==========================================================================
  // Compare
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
      fail <= 1'b0;
    end else begin
      done <= cmp;
      fail <= cmp && (sig != expected);
    end
  end

  // The result holds between compares to save power.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result <= {SM_SIG_W{1'b0}};
    end else if (cmp) begin
      result <= sig;
    end
  end

endmodule
