// ============================================================================
// fv_power.sv : formal harness, granted power within the budget
// ============================================================================
module fv_power #(
    parameter LEMMAS = 1
) (
    input wire        clk,
    input wire        por_n,
    input wire        rst_n,
    input wire        parallel,
    input wire [7:0]  budget,
    input wire [23:0] wait_limit,
    input wire [23:0] hold_limit,
    input wire [15:0] qtimeout,
    input wire [15:0] free_weight,
    input wire [15:0] free_group,
    input wire [3:0]  free_enable,
    input wire        testmode_en,
    input wire [1:0]  free_testmode_slot,
    input wire        prog_fast_row,
    input wire        cmd_start,
    input wire        cmd_abort,
    input wire        loop_begin,
    input wire        sess_ack,
    input wire        sess_done,
    input wire        hold,
    input wire        seq_idle,
    input wire        seq_work,
    input wire [3:0]  free_ack,
    input wire        pwr_grant,
    input wire        te_busy,
    input wire        te_sess_req,
    input wire [1:0]  free_te_slot,
    input wire        te_sess_done,
    input wire        te_word_busy,
    input wire        te_abort_closing
);

`include "sm_defs.vh"

  localparam S = SM_SLOTS;
  localparam C = SM_CANDS;

  // The engine's word-idle level is low while a word is in flight and, after
  // an ABORT, until the session ends. The two causes are free apart.
  wire te_word_idle = !te_word_busy && !te_abort_closing;

  // ==========================================================================
  // Memories in use
  // ==========================================================================
  // RAM slots 0 to 2 and ROM 0 take part as free members 0 to 3, so that
  // sessions of both kinds are formed. The other candidates are disabled
  // and weigh nothing.
  function [SM_CAND_W-1:0] fv_cand;
    input [1:0] member;
    begin
      fv_cand = (member == 2'd3) ? S[SM_CAND_W-1:0] : {3'd0, member};
    end
  endfunction

  reg [C*SM_WEIGHT_W-1:0] slot_weight;
  reg [C*SM_GROUP_W-1:0]  slot_group;
  reg [C-1:0]             slot_enable;
  reg [C-1:0]             quiesce_ack;
  integer                 member;

  always @* begin
    slot_weight = {(C * SM_WEIGHT_W) {1'b0}};
    slot_group  = {(C * SM_GROUP_W) {1'b0}};
    slot_enable = {C{1'b0}};
    quiesce_ack = {C{1'b0}};
    for (member = 0; member < 4; member = member + 1) begin
      slot_weight[fv_cand(member[1:0])*SM_WEIGHT_W+:SM_WEIGHT_W] = free_weight[member*4+:4];
      slot_group[fv_cand(member[1:0])*SM_GROUP_W+:SM_GROUP_W]    = free_group[member*4+:4];
      slot_enable[fv_cand(member[1:0])]                          = free_enable[member];
      quiesce_ack[fv_cand(member[1:0])]                          = free_ack[member];
    end
  end

  wire [SM_CAND_W-1:0]    testmode_slot = fv_cand(free_testmode_slot);
  wire [SM_CAND_W-1:0]    te_sess_slot  = fv_cand(free_te_slot);

  // ==========================================================================
  // Reset sequencing and scheduler
  // ==========================================================================
  wire fv_por_rst_n;
  wire fv_core_rst_n;

  /* verilator lint_off PINCONNECTEMPTY */
  sm_reset_ctrl u_reset (
      .clk       (clk),
      .por_n     (por_n),
      .rst_n     (rst_n),
      .por_rst_n (fv_por_rst_n),
      .core_rst_n(fv_core_rst_n),
      .core_block()
  );

  wire [C-1:0]          slot_sel;
  wire                  issue_ok;
  wire                  pwr_req;
  wire [SM_TOK_W-1:0]   pwr_req_count;
  wire                  pwr_rel;
  wire [SM_TOK_W-1:0]   pwr_rel_count;
  wire                  te_grant;
  wire                  te_hold;
  wire [C-1:0]          quiesce_req;
  wire [C-1:0]          quiesce_mode;

  sm_sched u_sched (
      .clk             (clk),
      .rst_n           (fv_core_rst_n),
      .por_n           (fv_por_rst_n),
      .parallel        (parallel),
      .budget          (budget),
      .wait_limit      (wait_limit),
      .hold_limit      (hold_limit),
      .qtimeout        (qtimeout),
      .slot_weight     (slot_weight),
      .slot_group      (slot_group),
      .slot_enable     (slot_enable),
      .testmode_en     (testmode_en),
      .testmode_slot   (testmode_slot),
      .prog_fast_row   (prog_fast_row),
      .cmd_start       (cmd_start),
      .cmd_abort       (cmd_abort),
      .loop_begin      (loop_begin),
      .sess_valid      (),
      .sess_mask       (),
      .sess_rom        (),
      .sess_words      (),
      .sess_width      (),
      .sess_fold       (),
      .sess_two_port   (),
      .sess_ack        (sess_ack),
      .sess_done       (sess_done),
      .loop_done       (),
      .issue_ok        (issue_ok),
      .hold            (hold),
      .seq_idle        (seq_idle),
      .seq_work        (seq_work),
      .slot_sel        (slot_sel),
      .slot_test       (),
      .quiesce_req     (quiesce_req),
      .quiesce_mode    (quiesce_mode),
      .quiesce_ack     (quiesce_ack),
      .pwr_req         (pwr_req),
      .pwr_req_count   (pwr_req_count),
      .pwr_grant       (pwr_grant),
      .pwr_rel         (pwr_rel),
      .pwr_rel_count   (pwr_rel_count),
      .tokens_held     (),
      .wait_over       (),
      .wait_cycles     (),
      .unsched         (),
      .qtimed          (),
      .slot_done       (),
      .te_busy         (te_busy),
      .te_sess_req     (te_sess_req),
      .te_sess_slot    (te_sess_slot),
      .te_sess_done    (te_sess_done),
      .te_word_idle    (te_word_idle),
      .te_grant        (te_grant),
      .te_qtimed       (),
      .te_hold         (te_hold),
      .slot_transparent()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire                fv_held       = u_sched.sch_tok_granted;
  wire [SM_TOK_W-1:0] fv_held_count = u_sched.sch_tok_held_count;

  // ==========================================================================
  // Weights of the running memories
  // ==========================================================================
  reg [SM_TOK_W-1:0] fv_march_weight;
  integer            slot;

  always @* begin
    fv_march_weight = {SM_TOK_W{1'b0}};
    for (slot = 0; slot < C; slot = slot + 1) begin
      if (slot_sel[slot]) begin
        fv_march_weight = fv_march_weight + {4'd0, slot_weight[slot*SM_WEIGHT_W+:SM_WEIGHT_W]};
      end
    end
  end

  wire [SM_WEIGHT_W-1:0] fv_te_weight = slot_weight[u_sched.u_slot.sch_te_slot_q*SM_WEIGHT_W+:SM_WEIGHT_W];
  wire [SM_WEIGHT_W-1:0] fv_req_weight = slot_weight[te_sess_slot*SM_WEIGHT_W+:SM_WEIGHT_W];

  // ==========================================================================
  // Tokens of the pool lent to this instance
  // ==========================================================================
  reg                fv_started_q = 1'b0;
  reg [SM_TOK_W+1:0] fv_lent_q    = {(SM_TOK_W + 2) {1'b0}};

  always @(posedge clk) begin
    fv_started_q <= 1'b1;
    fv_lent_q    <= fv_lent_q + ((pwr_req && pwr_grant) ? {2'd0, pwr_req_count} : {(SM_TOK_W + 2) {1'b0}}) -
                    (pwr_rel ? {2'd0, pwr_rel_count} : {(SM_TOK_W + 2) {1'b0}});
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  reg [SM_TOK_W-1:0]      fv_budget_q;
  reg [C*SM_WEIGHT_W-1:0] fv_weight_q;
  reg                     fv_te_req_q;
  reg [SM_CAND_W-1:0]     fv_te_slot_q;
  reg                     fv_te_busy_q;
  reg                     fv_te_end_q;
  reg                     fv_word_busy_q;
  reg                     fv_word_idle_q;
  reg                     fv_te_grant_q;

  always @(posedge clk) begin
    fv_word_busy_q <= te_word_busy;
    fv_word_idle_q <= te_word_idle;
    fv_te_grant_q  <= te_grant;
    fv_te_end_q  <= te_sess_done || u_sched.te_qtimed;
    fv_te_busy_q <= te_busy;
    fv_budget_q  <= budget;
    fv_weight_q  <= slot_weight;
    fv_te_req_q  <= te_sess_req;
    fv_te_slot_q <= te_sess_slot;
  end

  wire fv_quiet = (u_sched.sch_state_q == 4'd0) && (u_sched.u_slot.sch_te_state_q == 3'd0) &&
                  (u_sched.u_form.sch_state_q == 3'd0) && !u_sched.u_form.form_done &&
                  !u_sched.sch_next_valid_q &&
                  !u_sched.u_token.sch_req_q && !u_sched.u_token.sch_hold_q &&
                  !u_sched.u_token.sch_rel_q;

  always @* begin
    // E1 power-on reset once, at the start
    assume (por_n == fv_started_q);

    // T1 the power manager grants only a request
    if (pwr_grant) assume (pwr_req);

    // T2 BUDGET and the weights change only while no session is formed,
    // requested or granted and no tokens are held
    if (fv_started_q && !fv_quiet) begin
      assume (budget == fv_budget_q);
      assume (slot_weight == fv_weight_q);
    end

    // T3 the engine asks only for a memory within the budget, and keeps
    // the memory while it asks
    if (te_sess_req) assume ({4'd0, fv_req_weight} <= budget);
    if (fv_started_q && fv_te_req_q && te_sess_req) assume (te_sess_slot == fv_te_slot_q);

    // T4 in-field and March runs exclude each other: the engine is busy
    // while it asks, a March run neither starts nor loops while it is busy,
    // and it becomes busy only while the scheduler is idle
    if (te_sess_req) assume (te_busy);
    if (te_busy) assume (!cmd_start && !loop_begin);
    if (fv_started_q && te_busy && !fv_te_busy_q) assume (u_sched.sch_state_q == 4'd0);

    // T5 a session ends with one done pulse after its request, and the
    // request falls in the cycle after the done or timeout pulse
    if (te_sess_done) assume (te_sess_req && fv_te_req_q);
    if (fv_started_q && fv_te_req_q && !te_sess_req) assume (fv_te_end_q);
    if (fv_started_q && fv_te_end_q) assume (!te_sess_req);

    // T6 the units on the core reset are idle while it is applied
    if (!fv_core_rst_n) assume (!te_busy && !cmd_start && !loop_begin && te_word_idle);

    // T7 a word comes into flight only when an ARM is taken, which needs a
    // granted session that is not held, and the word-idle level stays high
    // while the engine is not busy
    if (fv_started_q && !fv_word_busy_q && te_word_busy) assume (te_grant && !te_hold);
    if (!te_busy) assume (te_word_idle);

    // T8 the engine ends a session only while its word is idle
    if (te_sess_done) assume (te_word_idle);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @* begin
    if (fv_started_q) begin
      p3_lent_within_budget : assert (fv_lent_q <= {2'd0, budget});
      p3_lent_matches_held : assert (fv_lent_q == ((fv_held ? {2'd0, fv_held_count} : 10'd0) +
                                                   (pwr_rel ? {2'd0, pwr_rel_count} : 10'd0)));
      p3_march_within_held : assert (!issue_ok || (fv_held && (fv_march_weight <= fv_held_count)));
      p3_te_within_held : assert (!te_grant || (fv_held && ({4'd0, fv_te_weight} <= fv_held_count)));
      p3_word_granted : assert (!te_word_busy || te_grant);
      p3_word_quiesced : assert (!te_word_busy || (quiesce_req[te_sess_slot] && quiesce_mode[te_sess_slot]));
      p3_grant_kept : assert (fv_word_idle_q || !fv_te_grant_q || te_grant || !fv_core_rst_n);
    end
  end

  // ==========================================================================
  // Lemmas
  // ==========================================================================
  // Invariants of the keeper, the session sums and the forming scan. They
  // are proved with the properties and strengthen the induction.
  function [SM_TOK_W:0] mask_weight;
    input [C-1:0] mask;
    input [C*SM_WEIGHT_W-1:0] weights;
    integer m;
    begin
      mask_weight = {(SM_TOK_W + 1) {1'b0}};
      for (m = 0; m < C; m = m + 1) begin
        if (mask[m]) mask_weight = mask_weight + {5'd0, weights[m*SM_WEIGHT_W+:SM_WEIGHT_W]};
      end
    end
  endfunction

  wire [3:0]          fv_sch_state = u_sched.sch_state_q;
  wire [2:0]          fv_form_state = u_sched.u_form.sch_state_q;
  wire [SM_TOK_W:0]   fv_budget9 = {1'b0, budget};
  wire [SM_TOK_W:0]   fv_cur_weight = mask_weight(u_sched.sch_cur_mask_q, slot_weight);
  wire [SM_TOK_W:0]   fv_form_weight = mask_weight(u_sched.u_form.form_mask, slot_weight);
  wire [SM_TOK_W:0]   fv_next_weight = mask_weight(u_sched.sch_next_mask_q, slot_weight);
  // parts of the session sum, as sm_sched_sum splits the list
  localparam PARTS  = (C + 3) / 4;
  localparam PART_W = 6;

  function [SM_TOK_W:0] part_sum;
    input [PARTS*PART_W-1:0] parts;
    integer g;
    begin
      part_sum = {(SM_TOK_W + 1) {1'b0}};
      for (g = 0; g < PARTS; g = g + 1) begin
        part_sum = part_sum + {{(SM_TOK_W + 1 - PART_W) {1'b0}}, parts[g*PART_W+:PART_W]};
      end
    end
  endfunction

  wire [SM_TOK_W:0]   fv_part_sum = part_sum(u_sched.u_sum.sch_part_weight_q);
  wire [SM_TOK_W-1:0] fv_sess_weight = u_sched.u_sum.sess_weight;
  wire                fv_te_active = u_sched.u_slot.sch_te_state_q != 3'd0;
  wire                fv_march_busy = (fv_sch_state >= 4'd2) && (fv_sch_state <= 4'd8);
  wire [SM_CAND_W-1:0] fv_form_first = u_sched.u_form.sch_first_q;
  wire [SM_CAND_W-1:0] fv_form_step  = u_sched.u_form.sch_step_q;
  wire [SM_CAND_W-1:0] fv_form_cand  = u_sched.u_form.sch_cand_q;
  localparam REC_W = 1 + SM_CAND_W + SM_CAND_W;
  localparam QUADS = (1 << SM_CAND_W) / 4;

  genvar lemma_slot;
  genvar lemma_group;

  generate
    for (lemma_group = 0; lemma_group < QUADS; lemma_group = lemma_group + 1) begin : g_pick
      wire [REC_W-1:0]     fv_pick = u_sched.u_form.sch_pick_stage_q[lemma_group*REC_W+:REC_W];
      wire [SM_CAND_W-1:0] fv_pick_slot = fv_pick[SM_CAND_W-1:0];

      always @* begin
        if (fv_started_q && LEMMAS != 0 && fv_form_state == 3'd2 && fv_pick[REC_W-1]) begin
          l_pick_fits : assert ({4'd0, slot_weight[fv_pick_slot*SM_WEIGHT_W+:SM_WEIGHT_W]} <= budget);
        end
      end
    end
  endgenerate

  generate
    for (lemma_slot = 0; lemma_slot < C; lemma_slot = lemma_slot + 1) begin : g_lemma
      // distance from the first member along the list, wrapping at its end
      wire [SM_CAND_W-1:0] fv_offset = (lemma_slot[SM_CAND_W-1:0] >= fv_form_first) ?
                                       lemma_slot[SM_CAND_W-1:0] - fv_form_first :
                                       lemma_slot[SM_CAND_W-1:0] + C[SM_CAND_W-1:0] - fv_form_first;

      always @* begin
        if (fv_started_q && LEMMAS != 0) begin
          l_pending_fits : assert ((fv_form_state == 3'd0 && fv_sch_state == 4'd0) ||
                                   !u_sched.u_form.sch_pending_q[lemma_slot] ||
                                   ({4'd0, slot_weight[lemma_slot*SM_WEIGHT_W+:SM_WEIGHT_W]} <= budget));
          l_scan_order : assert (!(fv_form_state == 3'd3 && u_sched.u_form.form_mask[lemma_slot]) ||
                                 (fv_offset < fv_form_step));
        end
      end
    end
  endgenerate

  always @* begin
    if (fv_started_q && LEMMAS != 0) begin
      l_keeper_one : assert (!(u_sched.u_token.sch_req_q && u_sched.u_token.sch_hold_q) &&
                             !(u_sched.u_token.sch_req_q && u_sched.u_token.sch_rel_q) &&
                             !(u_sched.u_token.sch_hold_q && u_sched.u_token.sch_rel_q));
      l_req_fits : assert (!u_sched.u_token.sch_req_q || (u_sched.u_token.sch_req_count_q <= budget));
      l_hold_fits : assert (!u_sched.u_token.sch_hold_q || (u_sched.u_token.sch_hold_count_q <= budget));
      l_rel_fits : assert (!u_sched.u_token.sch_rel_q || (u_sched.u_token.sch_rel_count_q <= budget));
      l_te_fits : assert (!fv_te_active || (u_sched.u_slot.te_tok_count <= budget));
      l_te_count : assert (!fv_te_active || (u_sched.u_slot.te_tok_count == {4'd0, fv_te_weight}));
      l_te_busy_idle : assert (!te_busy || (fv_sch_state == 4'd0));
      l_te_active_req : assert (!fv_te_active || te_sess_req);
      l_te_slot : assert (!fv_te_active || (u_sched.u_slot.sch_te_slot_q == te_sess_slot));
      l_te_quiesce : assert (!(u_sched.u_slot.sch_te_state_q >= 3'd2) || u_sched.u_slot.sch_te_req_q);
      l_word_live : assert (!te_word_busy || (u_sched.u_slot.sch_te_state_q >= 3'd4 &&
                                             u_sched.u_slot.sch_te_state_q <= 3'd6));
      l_te_alone : assert (!(fv_te_active && (fv_march_busy || fv_sch_state == 4'd1)));
      l_cur_fits : assert (!fv_march_busy || (fv_cur_weight <= fv_budget9));
      l_sum2 : assert (!(fv_sch_state == 4'd5) || (fv_part_sum == fv_cur_weight));
      l_sess_weight : assert (!(fv_sch_state >= 4'd6 && fv_sch_state <= 4'd8) ||
                              ({1'b0, fv_sess_weight} == fv_cur_weight));
      l_hold_march : assert (!(fv_sch_state >= 4'd6 && fv_sch_state <= 4'd8 && u_sched.u_token.sch_hold_q) ||
                             (u_sched.u_token.sch_hold_count_q == fv_sess_weight));
      l_req_march : assert (!(fv_sch_state >= 4'd6 && fv_sch_state <= 4'd8 && u_sched.u_token.sch_req_q &&
                              !u_sched.u_token.sch_orphan_q) ||
                            (u_sched.u_token.sch_req_count_q == fv_sess_weight));
      l_offer_hold : assert (!(fv_sch_state == 4'd7) || u_sched.u_token.sch_hold_q);
      l_req_te : assert (!(fv_te_active && u_sched.u_slot.sch_te_state_q >= 3'd3 && u_sched.u_token.sch_req_q &&
                           !u_sched.u_token.sch_orphan_q) ||
                         (u_sched.u_token.sch_req_count_q == u_sched.u_slot.te_tok_count));
      l_hold_te : assert (!(fv_te_active && u_sched.u_token.sch_hold_q && !fv_march_busy &&
                            (u_sched.u_slot.sch_te_state_q >= 3'd3)) ||
                          (u_sched.u_token.sch_hold_count_q == u_sched.u_slot.te_tok_count));
      l_next_fits : assert (!u_sched.sch_next_valid_q || (fv_next_weight <= fv_budget9));
      l_form_fits : assert (!u_sched.u_form.form_done || (fv_form_weight <= fv_budget9));
      l_scan_sum : assert (!(fv_form_state == 3'd3 || fv_form_state == 3'd4) ||
                           (fv_form_weight + {1'b0, u_sched.u_form.sch_remaining_q} == fv_budget9));
      l_scan_first : assert (!(fv_form_state == 3'd3 && fv_form_step == {SM_CAND_W{1'b0}}) ||
                             ({4'd0, slot_weight[fv_form_first*SM_WEIGHT_W+:SM_WEIGHT_W]} <= budget));
      l_scan_cand : assert (!(fv_form_state == 3'd3) ||
                            ((fv_form_step < C[SM_CAND_W-1:0]) && (fv_form_first < C[SM_CAND_W-1:0]) &&
                             (fv_form_cand == (({1'b0, fv_form_first} + {1'b0, fv_form_step} >= C) ?
                                               fv_form_first + fv_form_step - C[SM_CAND_W-1:0] :
                                               fv_form_first + fv_form_step))));
    end
  end

endmodule
