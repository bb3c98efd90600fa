// ============================================================================
// sm_ram_2p.v : two-port RAM wrapper built from flops
// ============================================================================
module sm_ram_2p (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  parameter WIDTH = 8;
  parameter DEPTH = 16;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // verilog_format: off (port table)
  input  wire              clk;
  input  wire              wr_en;
  input  wire [ADDR_W-1:0] wr_addr;
  input  wire [WIDTH-1:0]  wr_data;
  input  wire              rd_en;
  input  wire [ADDR_W-1:0] rd_addr;
  output reg  [WIDTH-1:0]  rd_data;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  // The array holds data only and has no reset. A read of the address being
  // written in the same cycle returns the old word.
  reg [WIDTH-1:0] ram_array[0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en) begin
      ram_array[wr_addr] <= wr_data;
    end
  end

  // --------------------------------------------------------------------------
  // Registered read port
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= ram_array[rd_addr];
    end
  end

endmodule
