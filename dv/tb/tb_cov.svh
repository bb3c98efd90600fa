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

// ============================================================================
// Check bits written in encoder-path runs
// ============================================================================
// Each test write of an ECC slot during an encoder-path run samples the
// value its macro pins give every check bit, found through the repaired
// column of a run that is not raw.
bit cov_enc_active;
int cov_enc_col   [S];
int cov_data_bits [S];
int cov_check_bits[S];

initial
  for (int s = 0; s < S; s++) begin
    cov_data_bits[s]  = slot_data_bits(s);
    cov_check_bits[s] = slot_check_bits(s);
  end

function automatic void cov_enc_watch(sm_ref_pkg::sm_ref_cfg c, sm_ref_pkg::sm_ref_model m);
  cov_enc_active = c.enc_path;
  for (int s = 0; s < S; s++) cov_enc_col[s] = (!c.raw && m.rep_col_valid[s]) ? m.rep_col_bit[s] : -1;
endfunction

function automatic void cov_enc_write(int s, logic [SM_PHYS_W-1:0] data, logic [SM_PHYS_W-1:0] mask);
  for (int i = 0; i < cov_check_bits[s]; i++) begin
    int p;
    p = cov_data_bits[s] + i;
    if (cov_enc_col[s] >= 0 && p >= cov_enc_col[s]) p++;
    if (mask[p] === 1'b1 && !$isunknown(data[p])) cov.sample_check_bit(s, i, data[p]);
  end
endfunction

always @(posedge clk) begin
  if (armed && cov_enc_active && cov != null && por_n === 1'b1)
    for (int s = 0; s < S; s++) begin
      if (cov_check_bits[s] == 0 || quiesce_ack[s] !== 1'b1) continue;
      if (mem_en[s] === 1'b1 && mem_we[s] === 1'b1)
        cov_enc_write(s, mem_wdata[s*SM_PHYS_W +: SM_PHYS_W], mem_wmask[s*SM_PHYS_W +: SM_PHYS_W]);
      if (slot_two_port(s) != 0 && mem_b_en[s] === 1'b1 && mem_b_we[s] === 1'b1)
        cov_enc_write(s, mem_b_wdata[s*SM_PHYS_W +: SM_PHYS_W],
                      mem_b_wmask[s*SM_PHYS_W +: SM_PHYS_W]);
    end
end
