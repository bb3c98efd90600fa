// ============================================================================
// collar_macro.sv : behavioural SRAM macro with stuck cells
// ============================================================================
module collar_macro #(
    parameter int WORDS    = 1024,
    parameter int WIDTH    = 32,
    parameter bit TWO_PORT = 0,
    parameter int RD_LAT   = 1
) (
    input  logic        clk,
    input  logic        mem_en,
    input  logic        mem_we,
    input  logic [13:0] mem_addr,
    input  logic [72:0] mem_wdata,
    input  logic [72:0] mem_wmask,
    output logic [72:0] mem_rdata,
    input  logic        mem_b_en,
    input  logic        mem_b_we,
    input  logic [13:0] mem_b_addr,
    input  logic [72:0] mem_b_wdata,
    input  logic [72:0] mem_b_wmask,
    output logic [72:0] mem_b_rdata
);

  logic [72:0] store               [WORDS];
  logic [72:0] stuck_mask          [int];
  logic [72:0] stuck_value         [int];
  logic [72:0] read_pipe_a;
  logic [72:0] read_pipe_b;
  int          protocol_errors = 0;

  // The stored word is passed in, not read here. A function that is not
  // inlined hides its reads of the array from Verilator, which then split
  // the block below and ran the write of an edge before its read.
  function automatic logic [72:0] cell_read(int a, logic [72:0] stored);
    logic [72:0] v;
    v = stored;
    if (stuck_mask.exists(a)) v = (v & ~stuck_mask[a]) | (stuck_value[a] & stuck_mask[a]);
    return v;
  endfunction

  // Reads of both ports sample the array before the writes of the same edge.
  always @(posedge clk) begin
    logic [72:0] ra;
    logic [72:0] rb;
    if (!TWO_PORT && (mem_b_en || mem_b_we)) protocol_errors++;
    if ((mem_en && mem_addr >= WORDS) || (mem_b_en && mem_b_addr >= WORDS)) protocol_errors++;
    if (mem_en && mem_we && mem_b_en && mem_b_we && mem_addr == mem_b_addr) protocol_errors++;
    ra = (mem_en && !mem_we && mem_addr < WORDS) ?
        cell_read(mem_addr, store[mem_addr]) : 73'bx;
    rb = (mem_b_en && !mem_b_we && mem_b_addr < WORDS) ?
        cell_read(mem_b_addr, store[mem_b_addr]) : 73'bx;
    if (mem_en && mem_we && mem_addr < WORDS)
      store[mem_addr] = (store[mem_addr] & ~mem_wmask) | (mem_wdata & mem_wmask);
    if (mem_b_en && mem_b_we && mem_b_addr < WORDS)
      store[mem_b_addr] = (store[mem_b_addr] & ~mem_b_wmask) | (mem_b_wdata & mem_b_wmask);
    if (RD_LAT == 1) begin
      if (mem_en && !mem_we) mem_rdata <= ra;
      if (mem_b_en && !mem_b_we) mem_b_rdata <= rb;
    end else begin
      if (mem_en && !mem_we) read_pipe_a <= ra;
      if (mem_b_en && !mem_b_we) read_pipe_b <= rb;
      mem_rdata   <= read_pipe_a;
      mem_b_rdata <= read_pipe_b;
    end
  end

endmodule
