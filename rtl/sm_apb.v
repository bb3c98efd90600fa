// ============================================================================
// sm_apb.v : APB4 slave front end
// ============================================================================
module sm_apb (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    req_valid,
    req_write,
    req_addr,
    req_wdata,
    req_strb,
    req_prot,
    rsp_valid,
    rsp_rdata,
    rsp_err
);

  `include "sm_defs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // APB4
  input wire psel;
  // The request is offered from the setup phase on, so the access phase
  // flag itself is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire penable;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire pwrite;
  input wire [SM_PADDR_W-1:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  // request to the access manager
  output wire req_valid;
  output wire req_write;
  output wire [SM_PADDR_W-1:0] req_addr;
  output wire [31:0] req_wdata;
  output wire [3:0] req_strb;
  output wire [2:0] req_prot;
  input wire rsp_valid;
  input wire [31:0] rsp_rdata;
  input wire rsp_err;

  // ==========================================================================
  // Read completion stage
  // ==========================================================================
  // Read data is registered here, so a read always sees one wait state while
  // a write completes on the response itself.
  reg         apb_rd_done_q;
  reg  [31:0] apb_rd_data_q;
  reg         apb_rd_err_q;

  wire        apb_wr_done = rsp_valid & pwrite;
  wire        apb_rd_done = rsp_valid & ~pwrite;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_rd_done_q <= 1'b0;
      apb_rd_data_q <= 32'd0;
      apb_rd_err_q  <= 1'b0;
    end else begin
      apb_rd_done_q <= apb_rd_done;
      if (apb_rd_done) begin
        apb_rd_data_q <= rsp_rdata;
        apb_rd_err_q  <= rsp_err;
      end
    end
  end

  // ==========================================================================
  // Request hand-off
  // ==========================================================================
  // The request is offered from the setup phase on and withdrawn in the
  // cycle the registered read data completes the transfer.
  assign req_valid = psel & ~apb_rd_done_q;
  assign req_write = pwrite;
  assign req_addr = paddr;
  assign req_wdata = pwdata;
  assign req_strb = pstrb;
  assign req_prot = pprot;

  // ==========================================================================
  // Completion
  // ==========================================================================
  assign pready = apb_wr_done | apb_rd_done_q;
  assign pslverr = (apb_wr_done & rsp_err) | (apb_rd_done_q & apb_rd_err_q);
  assign prdata = apb_rd_done_q ? apb_rd_data_q : 32'd0;

endmodule
