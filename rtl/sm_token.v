// ============================================================================
// sm_token.v : power-token keeper on the power-on reset
// ============================================================================
module sm_token (
    clk,
    por_n,
    want,
    want_count,
    granted,
    waiting,
    held,
    held_count,
    pwr_req,
    pwr_req_count,
    pwr_grant,
    pwr_rel,
    pwr_rel_count
);

  `include "sm_defs.vh"

  // verilog_format: off (port table)
  input  wire                    clk;
  input  wire                    por_n;

  // scheduler side
  input  wire                    want;
  input  wire [SM_TOK_W-1:0]     want_count;
  output wire                    granted;
  output wire                    waiting;
  output wire                    held;
  output wire [SM_TOK_W-1:0]     held_count;

  // power manager
  output wire                    pwr_req;
  output wire [SM_TOK_W-1:0]     pwr_req_count;
  input  wire                    pwr_grant;
  output wire                    pwr_rel;
  output wire [SM_TOK_W-1:0]     pwr_rel_count;
  // verilog_format: on

  // ==========================================================================
  // Keeper state
  // ==========================================================================
  reg                            sch_req_q;
  reg  [SM_TOK_W-1:0]            sch_req_count_q;
  reg                            sch_hold_q;
  reg  [SM_TOK_W-1:0]            sch_hold_count_q;
  reg                            sch_orphan_q;
  reg                            sch_rel_q;
  reg  [SM_TOK_W-1:0]            sch_rel_count_q;

  // An outstanding request cannot be withdrawn, so a request whose owner
  // stops wanting it (abort, core reset) is marked orphan and its grant is
  // handed back in the next cycle without being held.
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      sch_req_q        <= 1'b0;
      sch_req_count_q  <= {SM_TOK_W{1'b0}};
      sch_hold_q       <= 1'b0;
      sch_hold_count_q <= {SM_TOK_W{1'b0}};
      sch_orphan_q     <= 1'b0;
      sch_rel_q        <= 1'b0;
      sch_rel_count_q  <= {SM_TOK_W{1'b0}};
    end else begin
      sch_rel_q <= 1'b0;

      if (sch_req_q) begin
        if (pwr_grant && (sch_orphan_q || !want)) begin
          sch_req_q       <= 1'b0;
          sch_rel_q       <= 1'b1;
          sch_rel_count_q <= sch_req_count_q;
          sch_orphan_q    <= 1'b0;
        end else if (pwr_grant) begin
          sch_req_q        <= 1'b0;
          sch_hold_q       <= 1'b1;
          sch_hold_count_q <= sch_req_count_q;
        end else if (!want) begin
          sch_orphan_q <= 1'b1;
        end
      end else if (sch_hold_q) begin
        if (!want) begin
          sch_rel_q        <= (sch_hold_count_q != {SM_TOK_W{1'b0}});
          sch_rel_count_q  <= sch_hold_count_q;
          sch_hold_q       <= 1'b0;
          sch_hold_count_q <= {SM_TOK_W{1'b0}};
        end
      end else if (want) begin
        // a session of weight 0 is granted without a request
        if (want_count == {SM_TOK_W{1'b0}}) begin
          sch_hold_q       <= 1'b1;
          sch_hold_count_q <= {SM_TOK_W{1'b0}};
        end else begin
          sch_req_q       <= 1'b1;
          sch_req_count_q <= want_count;
        end
        sch_orphan_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign granted       = sch_hold_q;
  assign waiting       = sch_req_q && !sch_orphan_q;
  assign held          = sch_hold_q && (sch_hold_count_q != {SM_TOK_W{1'b0}});
  assign held_count    = sch_hold_count_q;

  assign pwr_req       = sch_req_q;
  assign pwr_req_count = sch_req_count_q;
  assign pwr_rel       = sch_rel_q;
  assign pwr_rel_count = sch_rel_count_q;

endmodule
