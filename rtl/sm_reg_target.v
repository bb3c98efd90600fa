// ============================================================================
// sm_reg_target.v : register target access decode and response
// ============================================================================
module sm_reg_target (
    clk,
    rst_n,
    reg_valid,
    reg_write,
    reg_addr,
    reg_wdata,
    reg_strb,
    reg_ready,
    reg_rvalid,
    reg_rdata,
    reg_err,
    word,
    wr,
    lane_mask,
    wr_bits,
    hit,
    read_only,
    locked,
    lock,
    refused,
    rd_val,
    wr_ok
);

  // verilog_format: off (port table)
`include "sm_defs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                  clk;
  input  wire                  rst_n;

  // access from sm_reg_decode
  input  wire                  reg_valid;
  input  wire                  reg_write;
  // byte offset bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [SM_PADDR_W-1:0] reg_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire [31:0]           reg_wdata;
  input  wire [3:0]            reg_strb;
  output wire                  reg_ready;
  output reg                   reg_rvalid;
  output reg  [31:0]           reg_rdata;
  output reg                   reg_err;

  // decoded access to the target
  output wire [SM_PADDR_W-1:0] word;
  output wire                  wr;
  output wire [31:0]           lane_mask;
  output wire [31:0]           wr_bits;

  // target's answer for the word
  input  wire                  hit;
  input  wire                  read_only;
  input  wire                  locked;
  input  wire                  lock;
  input  wire                  refused;
  input  wire [31:0]           rd_val;
  output wire                  wr_ok;
  // verilog_format: on

  // ==========================================================================
  // Access decode
  // ==========================================================================
  wire rd_no_lanes = reg_write & ~(|reg_strb);

  assign word      = {reg_addr[SM_PADDR_W-1:2], 2'b00};
  assign wr        = reg_valid & reg_write & (|reg_strb);
  assign lane_mask = {{8{reg_strb[3]}}, {8{reg_strb[2]}}, {8{reg_strb[1]}}, {8{reg_strb[0]}}};
  assign wr_bits   = reg_wdata & lane_mask;

  // A write without byte lanes completes without error wherever it points.
  wire rd_access_err = (~hit & ~rd_no_lanes) | (wr & (read_only | (locked & lock) | refused));

  assign wr_ok = wr & ~rd_access_err;

  // ==========================================================================
  // Response
  // ==========================================================================
  assign reg_ready = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rvalid <= 1'b0;
      reg_rdata  <= 32'd0;
      reg_err    <= 1'b0;
    end else begin
      reg_rvalid <= reg_valid;
      reg_rdata  <= (reg_valid & ~reg_write & hit) ? rd_val : 32'd0;
      reg_err    <= reg_valid & rd_access_err;
    end
  end

endmodule
