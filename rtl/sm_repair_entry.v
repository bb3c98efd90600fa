// ============================================================================
// sm_repair_entry.v : one repair entry, loaded, merged and marked
// ============================================================================
module sm_repair_entry (
    clk,
    por_n,
    load,
    load_index,
    merge,
    merge_index,
    mark,
    valid,
    fused,
    index
);

  parameter INDEX_W = 14;

  // verilog_format: off (port table)
  input  wire               clk;
  input  wire               por_n;

  // fuse load, merge and program
  input  wire               load;
  input  wire [INDEX_W-1:0] load_index;
  input  wire               merge;
  input  wire [INDEX_W-1:0] merge_index;
  input  wire               mark;

  // entry
  output reg                valid;
  output reg                fused;
  output reg  [INDEX_W-1:0] index;
  // verilog_format: on

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      valid <= 1'b0;
      fused <= 1'b0;
      index <= {INDEX_W{1'b0}};
    end else if (load) begin
      valid <= 1'b1;
      fused <= 1'b1;
      index <= load_index;
    end else if (merge) begin
      valid <= 1'b1;
      fused <= 1'b0;
      index <= merge_index;
    end else if (mark) begin
      fused <= 1'b1;
    end
  end

endmodule
