// ============================================================================
// sm_reset_sync.v : reset synchronizer wrapper
// ============================================================================
module sm_reset_sync (
    clk,
    arst_n,
    rst_n_out
);

  input wire clk;
  input wire arst_n;
  output wire rst_n_out;

  // --------------------------------------------------------------------------
  // Release flops
  // --------------------------------------------------------------------------
  // Assertion is asynchronous and release takes two clock edges.
  reg rst_meta_q;
  reg rst_sync_q;

  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      rst_meta_q <= 1'b0;
      rst_sync_q <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_sync_q <= rst_meta_q;
    end
  end

  assign rst_n_out = rst_sync_q;

endmodule
