// ============================================================================
// sm_bira_chk.sv : bound assertions for the redundancy analyzer
// ============================================================================
module sm_bira_chk (
    clk,
    rst_n,
    clear,
    enable,
    raw,
    fail_valid,
    fail_addr,
    fail_vec,
    prior_word_valid,
    prior_word_addr,
    prior_col_valid,
    prior_col_bit,
    feasible,
    col_valid,
    col_bit,
    word_valid,
    word_addr
);

  parameter SLOT = 0;

  // verilog_format: off
`include "sm_defs.vh"
`include "sm_config.vh"

  localparam int WIDTH  = sm_cfg_width(SLOT);
  localparam int AW     = SM_ADDR_W;
  localparam int SPARE  = SM_SPARE_WORDS;
  localparam int LAT    = 4;      // a fail shows at the outputs this many cycles later
  localparam int STABLE = LAT;    // cycles the prior repair must hold before a check

  // ==========================================================================
  // Ports
  // ==========================================================================
  input logic                     clk;
  input logic                     rst_n;
  input logic                     clear;
  input logic                     enable;
  input logic                     raw;
  input logic                     fail_valid;
  input logic [AW-1:0]            fail_addr;
  input logic [SM_PHYS_W-1:0]     fail_vec;
  input logic [SPARE-1:0]         prior_word_valid;
  input logic [SPARE*AW-1:0]      prior_word_addr;
  input logic                     prior_col_valid;
  input logic [SM_BIT_W-1:0]      prior_col_bit;
  input logic                     feasible;
  input logic                     col_valid;
  input logic [SM_BIT_W-1:0]      col_bit;
  input logic [SPARE-1:0]         word_valid;
  input logic [SPARE*AW-1:0]      word_addr;
  // verilog_format: on

  // ==========================================================================
  // Prior repair stability
  // ==========================================================================
  // The outputs are computed from the prior repair over the last LAT cycles,
  // so checks against it wait until it has held that long.
  logic [   SPARE-1:0] chk_pwv_q;
  logic [SPARE*AW-1:0] chk_pwa_q;
  logic                chk_pcv_q;
  logic [SM_BIT_W-1:0] chk_pcb_q;
  logic [         2:0] chk_stable_q;
  logic                chk_prior_same;
  logic                chk_settled;

  assign chk_prior_same = prior_word_valid == chk_pwv_q && prior_word_addr == chk_pwa_q
                          && prior_col_valid == chk_pcv_q && prior_col_bit == chk_pcb_q;
  assign chk_settled = chk_prior_same && chk_stable_q >= 3'(STABLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pwv_q    <= '0;
      chk_pwa_q    <= '0;
      chk_pcv_q    <= 1'b0;
      chk_pcb_q    <= '0;
      chk_stable_q <= '0;
    end else begin
      chk_pwv_q <= prior_word_valid;
      chk_pwa_q <= prior_word_addr;
      chk_pcv_q <= prior_col_valid;
      chk_pcb_q <= prior_col_bit;
      chk_stable_q <= !chk_prior_same ? 3'd0
                    : (chk_stable_q == 3'(STABLE)) ? chk_stable_q : chk_stable_q + 3'd1;
    end
  end

  // ==========================================================================
  // Output words
  // ==========================================================================
  logic [2:0] chk_free;
  logic [2:0] chk_words;
  logic       chk_word_prior;
  logic       chk_word_twice;
  logic       chk_word_stray;

  always_comb begin
    chk_free       = 3'(SPARE);
    chk_words      = '0;
    chk_word_prior = 1'b0;
    chk_word_twice = 1'b0;
    chk_word_stray = 1'b0;
    for (int w = 0; w < SPARE; w++) begin
      chk_free  = chk_free - 3'(prior_word_valid[w]);
      chk_words = chk_words + 3'(word_valid[w]);
      if (!word_valid[w] && word_addr[w*AW+:AW] != '0) begin
        chk_word_stray = 1'b1;
      end
      for (int p = 0; p < SPARE; p++) begin
        if (word_valid[w] && prior_word_valid[p] && word_addr[w*AW+:AW] == prior_word_addr[p*AW+:AW]) begin
          chk_word_prior = 1'b1;
        end
        if (p > w && word_valid[w] && word_valid[p] && word_addr[w*AW+:AW] == word_addr[p*AW+:AW]) begin
          chk_word_twice = 1'b1;
        end
      end
    end
  end

  a_words_packed :
  assert property (@(posedge clk) disable iff (!rst_n) (word_valid & (word_valid + 4'd1)) == '0);

  a_words_within_free :
  assert property (@(posedge clk) disable iff (!rst_n) chk_settled |-> chk_words <= chk_free);

  a_word_not_prior :
  assert property (@(posedge clk) disable iff (!rst_n) chk_settled |-> !chk_word_prior);

  a_word_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_word_twice);

  a_word_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_word_stray);

  // ==========================================================================
  // Column
  // ==========================================================================
  a_col_not_with_prior :
  assert property (@(posedge clk) disable iff (!rst_n) chk_settled && prior_col_valid |-> !col_valid);

  a_col_data_bit :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid |-> col_bit < SM_BIT_W'(WIDTH));

  a_col_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !col_valid |-> col_bit == '0);

  a_infeasible_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    !feasible |-> word_valid == '0 && !col_valid);

  // Fails only add uncovered words, and every column that could still be
  // proposed already was once no column is infeasible, so a lost verdict
  // never comes back before a clear.
  a_infeasible_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_settled && !feasible && !clear |=> !feasible);

  // ==========================================================================
  // Clear
  // ==========================================================================
  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear |=> feasible && word_valid == '0 && !col_valid);

  // ==========================================================================
  // Must-repair words and raw runs
  // ==========================================================================
  // A word failing at two or more bits needs a spare word whatever the
  // column, and a fail taken with RAW clear rules out a new column. Both are
  // followed through a delay line of LAT stages that a clear empties.
  logic           chk_take;
  logic           chk_multi;
  logic           chk_prior_hit;
  logic [LAT-1:0] chk_multi_q;
  logic [LAT-1:0] chk_repaired_q;
  logic [ AW-1:0] chk_addr_q          [LAT];
  logic           chk_repaired_seen_q;
  logic           chk_word_hit;

  always_comb begin
    chk_take      = fail_valid && enable && fail_vec != '0;
    chk_multi     = (fail_vec & (fail_vec - 1'b1)) != '0;
    chk_prior_hit = 1'b0;
    for (int p = 0; p < SPARE; p++) begin
      if (prior_word_valid[p] && prior_word_addr[p*AW+:AW] == fail_addr) begin
        chk_prior_hit = 1'b1;
      end
    end
    chk_word_hit = 1'b0;
    for (int w = 0; w < SPARE; w++) begin
      if (word_valid[w] && word_addr[w*AW+:AW] == chk_addr_q[LAT-1]) begin
        chk_word_hit = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_multi_q         <= '0;
      chk_repaired_q      <= '0;
      chk_repaired_seen_q <= 1'b0;
      for (int n = 0; n < LAT; n++) chk_addr_q[n] <= '0;
    end else if (clear) begin
      chk_multi_q         <= '0;
      chk_repaired_q      <= '0;
      chk_repaired_seen_q <= 1'b0;
    end else begin
      chk_multi_q         <= {chk_multi_q[LAT-2:0], chk_take && chk_multi && !chk_prior_hit};
      chk_repaired_q      <= {chk_repaired_q[LAT-2:0], chk_take && !raw && !chk_prior_hit};
      chk_repaired_seen_q <= chk_repaired_seen_q || chk_repaired_q[LAT-1];
      chk_addr_q[0]       <= fail_addr;
      for (int n = 1; n < LAT; n++) chk_addr_q[n] <= chk_addr_q[n-1];
    end
  end

  a_must_repair_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_settled && chk_multi_q[LAT-1] && feasible |-> chk_word_hit);

  a_no_col_after_repaired_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_settled && (chk_repaired_seen_q || chk_repaired_q[LAT-1]) |-> !col_valid);

endmodule

bind sm_bira sm_bira_chk #(
    .SLOT(SLOT)
) u_bira_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear           (clear),
    .enable          (enable),
    .raw             (raw),
    .fail_valid      (fail_valid),
    .fail_addr       (fail_addr),
    .fail_vec        (fail_vec),
    .prior_word_valid(prior_word_valid),
    .prior_word_addr (prior_word_addr),
    .prior_col_valid (prior_col_valid),
    .prior_col_bit   (prior_col_bit),
    .feasible        (feasible),
    .col_valid       (col_valid),
    .col_bit         (col_bit),
    .word_valid      (word_valid),
    .word_addr       (word_addr)
);
