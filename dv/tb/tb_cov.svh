// ============================================================================
// tb_cov.svh : scoreboard, monitors and coverage sampling at the ports
// ============================================================================

// ============================================================================
// Objects
// ============================================================================
sm_tb_cov_pkg::sm_coverage       cov;
sm_tb_sb_pkg::sm_scoreboard      march_sb;
sm_tb_sb_pkg::sm_status_monitor  status_mon;

initial begin
  cov      = new();
  march_sb = new(cov);
  // the APB master is built by another block at time 0
  wait (apb != null);
  status_mon = new(apb);
end

// ============================================================================
// Functional write to a word under test
// ============================================================================
// A macro access that is not the owner's request of the same cycle comes
// from the collar. A functional write accepted to that word within the next
// 16 cycles counts as a write to the word under test.
localparam int COV_TEST_WINDOW = 16;

int     cov_test_addr  [S];
longint cov_test_cycle [S];

initial foreach (cov_test_cycle[s]) cov_test_cycle[s] = -1;

always @(posedge clk) begin
  if (armed && por_n === 1'b1 && cov != null)
    for (int s = 0; s < S; s++) begin
      logic [SM_ADDR_W-1:0] a_addr;
      logic [SM_ADDR_W-1:0] f_addr;
      a_addr = mem_addr[s*SM_ADDR_W +: SM_ADDR_W];
      f_addr = func_addr[s*SM_ADDR_W +: SM_ADDR_W];
      if (func_req[s] === 1'b1 && func_we[s] === 1'b1 && func_ready[s] === 1'b1 &&
          cov_test_cycle[s] >= 0 && longint'(cycle) - cov_test_cycle[s] <= longint'(COV_TEST_WINDOW) &&
          int'(f_addr) == cov_test_addr[s])
        cov.sample_corner(sm_tb_cov_pkg::COV_WRITE_UNDER_TEST);
      if (mem_en[s] === 1'b1 && quiesce_ack[s] !== 1'b1 &&
          !(func_req[s] === 1'b1 && func_ready[s] === 1'b1 && a_addr === f_addr)) begin
        cov_test_addr[s]  = int'(a_addr);
        cov_test_cycle[s] = longint'(cycle);
      end
    end
end

// ============================================================================
// Reset during the fuse load
// ============================================================================
longint cov_fuse_cycle = -1000;

always @(posedge clk)
  if (fuse_rd_req === 1'b1 || fuse_rd_valid === 1'b1) cov_fuse_cycle = longint'(cycle);

always @(negedge rst_n or negedge por_n)
  if (armed && cov != null && longint'(cycle) - cov_fuse_cycle <= 8)
    cov.sample_corner(sm_tb_cov_pkg::COV_RESET_IN_LOAD);

// ============================================================================
// TAP update next to an APB write
// ============================================================================
// The TAP state is followed from TMS. A register write from the TAP lands a
// few clk cycles after Update-DR, past the synchronizer, so an APB write
// completing within 8 clk cycles of it is counted.
localparam int COV_TAP_WINDOW = 8;

int     cov_tap_state;
longint cov_update_cycle = -1000;

function automatic int cov_tap_next(int state, bit tms_bit);
  case (state)
    0:  return tms_bit ? 0 : 1;     // test-logic-reset
    1:  return tms_bit ? 2 : 1;     // run-test/idle
    2:  return tms_bit ? 9 : 3;     // select-DR
    3:  return tms_bit ? 5 : 4;     // capture-DR
    4:  return tms_bit ? 5 : 4;     // shift-DR
    5:  return tms_bit ? 8 : 6;     // exit1-DR
    6:  return tms_bit ? 7 : 6;     // pause-DR
    7:  return tms_bit ? 8 : 4;     // exit2-DR
    8:  return tms_bit ? 2 : 1;     // update-DR
    9:  return tms_bit ? 0 : 10;    // select-IR
    10: return tms_bit ? 12 : 11;   // capture-IR
    11: return tms_bit ? 12 : 11;   // shift-IR
    12: return tms_bit ? 15 : 13;   // exit1-IR
    13: return tms_bit ? 14 : 13;   // pause-IR
    14: return tms_bit ? 15 : 11;   // exit2-IR
    default: return tms_bit ? 2 : 1; // update-IR
  endcase
endfunction

always @(posedge tck or negedge trst_n)
  if (trst_n !== 1'b1) cov_tap_state <= 0;
  else cov_tap_state <= cov_tap_next(cov_tap_state, jtag_bus.tms === 1'b1);

always @(posedge clk) begin
  if (cov_tap_state == 8) cov_update_cycle = longint'(cycle);
  if (armed && cov != null && apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 &&
      apb_bus.pwrite === 1'b1 && apb_bus.pready === 1'b1 &&
      longint'(cycle) - cov_update_cycle <= longint'(COV_TAP_WINDOW))
    cov.sample_corner(sm_tb_cov_pkg::COV_TAP_APB_WRITE);
end

// ============================================================================
// Token and quiesce waits
// ============================================================================
bit cov_token_wait;
bit cov_quiesce_wait;

always @(posedge clk) begin
  bit token_wait;
  bit quiesce_wait;
  token_wait   = pwr_req === 1'b1 && pwr_grant !== 1'b1;
  quiesce_wait = (quiesce_req & ~quiesce_ack) !== '0 && !$isunknown(quiesce_req);
  if (armed && cov != null) begin
    if (token_wait && !cov_token_wait) cov.sample_hold(sm_tb_cov_pkg::COV_HOLD_TOKENS);
    if (quiesce_wait && !cov_quiesce_wait) cov.sample_hold(sm_tb_cov_pkg::COV_HOLD_QUIESCE);
  end
  cov_token_wait   = token_wait;
  cov_quiesce_wait = quiesce_wait;
end
