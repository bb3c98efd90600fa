// ============================================================================
// sm_sync.v : two-flop synchronizer wrapper
// ============================================================================
module sm_sync (
    clk,
    rst_n,
    d,
    q
);

  parameter WIDTH = 1;
  parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}};

  // verilog_format: off (port table)
  input  wire             clk;
  input  wire             rst_n;
  input  wire [WIDTH-1:0] d;
  output wire [WIDTH-1:0] q;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Synchronizer flops
  // --------------------------------------------------------------------------
  // Each bit is synchronized on its own. A multi-bit input must be a set of
  // independent levels or Gray-coded.
  reg [WIDTH-1:0] sync_meta_q;
  reg [WIDTH-1:0] sync_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q <= RESET_VALUE;
      sync_out_q <= RESET_VALUE;
    end else begin
      sync_meta_q <= d;
      sync_out_q <= sync_meta_q;
    end
  end

  assign q = sync_out_q;

endmodule
