// ============================================================================
// sm_sched_chk.sv : scheduler, quiesce and token assertions
// ============================================================================
module sm_sched_chk (
    clk,
    rst_n,
    por_n,
    budget,
    slot_weight,
    cmd_abort,
    sess_valid,
    sess_mask,
    sess_rom,
    sess_words,
    sess_width,
    sess_fold,
    sess_two_port,
    sess_ack,
    sess_done,
    sess_run,
    sess_tokens,
    aborting,
    seq_work,
    loop_done,
    issue_ok,
    slot_sel,
    slot_test,
    quiesce_req,
    quiesce_mode,
    quiesce_ack,
    pwr_req,
    pwr_req_count,
    pwr_grant,
    pwr_rel,
    pwr_rel_count,
    tokens_held,
    tok_held_count,
    tok_granted,
    te_active,
    te_word_idle,
    te_grant,
    te_qtimed,
    te_hold,
    slot_transparent
);

`include "sm_defs.vh"
`include "sm_config.vh"

  localparam S = SM_SLOTS;
  localparam C = SM_CANDS;

  input logic                      clk;
  input logic                      rst_n;
  input logic                      por_n;
  input logic [SM_TOK_W-1:0]       budget;
  input logic [C*SM_WEIGHT_W-1:0]  slot_weight;
  input logic                      cmd_abort;
  input logic                      sess_valid;
  input logic [C-1:0]              sess_mask;
  input logic                      sess_rom;
  input logic [SM_WORDS_W-1:0]     sess_words;
  input logic [SM_BIT_W-1:0]       sess_width;
  input logic [SM_FOLD_W-1:0]      sess_fold;
  input logic                      sess_two_port;
  input logic                      sess_ack;
  input logic                      sess_done;
  input logic                      sess_run;
  input logic                      sess_tokens;
  input logic                      aborting;
  input logic                      seq_work;
  input logic                      loop_done;
  input logic                      issue_ok;
  input logic [C-1:0]              slot_sel;
  input logic [C-1:0]              slot_test;
  input logic [C-1:0]              quiesce_req;
  input logic [C-1:0]              quiesce_mode;
  input logic [C-1:0]              quiesce_ack;
  input logic                      pwr_req;
  input logic [SM_TOK_W-1:0]       pwr_req_count;
  input logic                      pwr_grant;
  input logic                      pwr_rel;
  input logic [SM_TOK_W-1:0]       pwr_rel_count;
  input logic                      tokens_held;
  input logic [SM_TOK_W-1:0]       tok_held_count;
  input logic                      tok_granted;
  input logic                      te_active;
  input logic                      te_word_idle;
  input logic                      te_grant;
  input logic                      te_qtimed;
  input logic                      te_hold;
  input logic [C-1:0]              slot_transparent;

  // ==========================================================================
  // Weight of the running memories
  // ==========================================================================
  logic [SM_TOK_W-1:0]             running_weight;

  always_comb begin
    running_weight = '0;
    for (int m = 0; m < C; m++) begin
      if (slot_sel[m]) begin
        running_weight = running_weight + SM_TOK_W'(slot_weight[m*SM_WEIGHT_W+:SM_WEIGHT_W]);
      end
    end
  end

  // ==========================================================================
  // Power budget
  // ==========================================================================
  // Kept as one clocked expression so that the formal flow can take it as is.
  property p_power_within_grant;
    @(posedge clk) disable iff (!rst_n)
      !issue_ok || ((running_weight <= tok_held_count) && (tok_held_count <= budget));
  endproperty
  a_power_within_grant: assert property (p_power_within_grant)
    else $error("running weight %0d, grant %0d, budget %0d", running_weight, tok_held_count, budget);

  // Tokens lent to this instance, as the power manager counts them, must
  // equal what the keeper holds or is returning, and stay within BUDGET. A
  // transparent session runs one memory, the one in transparent mode.
  logic [SM_TOK_W+1:0] lent_q;
  logic [SM_TOK_W-1:0] te_weight;

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      lent_q <= '0;
    end else begin
      lent_q <= lent_q + ((pwr_req && pwr_grant) ? (SM_TOK_W + 2)'(pwr_req_count) : '0) -
                (pwr_rel ? (SM_TOK_W + 2)'(pwr_rel_count) : '0);
    end
  end

  always_comb begin
    te_weight = '0;
    for (int m = 0; m < C; m++) begin
      if (slot_transparent[m]) begin
        te_weight = te_weight + SM_TOK_W'(slot_weight[m*SM_WEIGHT_W+:SM_WEIGHT_W]);
      end
    end
  end

  a_lent_within_budget: assert property (@(posedge clk) disable iff (!por_n)
      lent_q <= (SM_TOK_W + 2)'(budget))
    else $error("tokens lent %0d, budget %0d", lent_q, budget);

  a_lent_matches_held: assert property (@(posedge clk) disable iff (!por_n)
      lent_q == (tok_granted ? (SM_TOK_W + 2)'(tok_held_count) : '0) +
                (pwr_rel ? (SM_TOK_W + 2)'(pwr_rel_count) : '0))
    else $error("tokens lent %0d, held %0d, released %0d", lent_q, tok_held_count, pwr_rel_count);

  a_te_power_within_grant: assert property (@(posedge clk) disable iff (!rst_n)
      !te_grant || (tok_granted && (te_weight <= tok_held_count)))
    else $error("transparent weight %0d, grant %0d", te_weight, tok_held_count);

  // ==========================================================================
  // Token handshake
  // ==========================================================================
  a_no_req_while_holding: assert property (@(posedge clk) disable iff (!por_n)
      pwr_req |-> !tokens_held);

  a_req_stable: assert property (@(posedge clk) disable iff (!por_n)
      pwr_req && !pwr_grant |=> pwr_req && $stable(pwr_req_count));

  a_req_falls: assert property (@(posedge clk) disable iff (!por_n)
      pwr_req && pwr_grant |=> !pwr_req);

  a_req_nonzero: assert property (@(posedge clk) disable iff (!por_n)
      pwr_req |-> pwr_req_count != '0);

  a_rel_pulse: assert property (@(posedge clk) disable iff (!por_n)
      pwr_rel |=> !pwr_rel);

  a_rel_alone: assert property (@(posedge clk) disable iff (!por_n)
      pwr_rel |-> !pwr_req && (pwr_rel_count != '0));

  // A March session that has no work left asks for no tokens, so it never
  // ends with a request outstanding unless an ABORT has met it. A core
  // reset clears the scheduler, which disables both properties.
  a_run_request_work: assert property (@(posedge clk) disable iff (!rst_n)
      sess_run && !tok_granted && !pwr_req ##1 pwr_req |-> $past(seq_work))
    else $error("token request raised in a session whose sequencer has no work left");

  // From the cycle an ABORT is taken, a March session raises no token
  // request. One already outstanding stays until its grant.
  a_abort_no_request: assert property (@(posedge clk) disable iff (!rst_n)
      sess_tokens && (cmd_abort || aborting) && !pwr_req |=> !pwr_req)
    else $error("token request raised after an ABORT of a March session");

  a_end_no_request: assert property (@(posedge clk) disable iff (!rst_n)
      sess_run && sess_done && !aborting && !cmd_abort |-> !pwr_req)
    else $error("March session ended with a token request outstanding");

  // ==========================================================================
  // Sequencer handshake
  // ==========================================================================
  a_sess_stable: assert property (@(posedge clk) disable iff (!rst_n)
      sess_valid && !sess_ack && !cmd_abort |=>
        sess_valid && $stable(sess_mask) && $stable(sess_words) &&
        $stable(sess_width) && $stable(sess_fold));

  a_sess_falls: assert property (@(posedge clk) disable iff (!rst_n)
      sess_valid && sess_ack |=> !sess_valid);

  a_sess_members: assert property (@(posedge clk) disable iff (!rst_n)
      sess_valid |-> (sess_mask != '0) && ((sess_mask & ~slot_test) == '0));

  a_issue_session: assert property (@(posedge clk) disable iff (!rst_n)
      issue_ok |-> (slot_sel != '0) && ((slot_sel & ~slot_test) == '0));

  a_loop_done_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      loop_done |=> !loop_done);

  // ==========================================================================
  // Kind of a session
  // ==========================================================================
  // RAM candidates come first, so the ROM part of a vector is its top bits.
  localparam logic [C-1:0] ROM_PART = ~((C)'((64'd1 << S) - 64'd1));

  logic [SM_WORDS_W-1:0]           rom_words;

  always_comb begin
    rom_words = '0;
    for (int r = 0; r < SM_ROMS; r++) begin
      if (sess_mask[S+r] && SM_WORDS_W'(sm_cfg_rom_words(r)) > rom_words) begin
        rom_words = SM_WORDS_W'(sm_cfg_rom_words(r));
      end
    end
  end

  a_sess_one_kind: assert property (@(posedge clk) disable iff (!rst_n)
      sess_valid |-> ((sess_mask & ROM_PART) == '0) || ((sess_mask & ~ROM_PART) == '0))
    else $error("session mixes RAM and ROM members %b", sess_mask);

  a_sess_rom_flag: assert property (@(posedge clk) disable iff (!rst_n)
      sess_valid |-> (sess_rom == ((sess_mask & ROM_PART) != '0)));

  a_rom_sess_shape: assert property (@(posedge clk) disable iff (!rst_n)
      sess_valid && sess_rom |->
        (sess_words == rom_words) && (sess_width == '0) && (sess_fold == '0) && !sess_two_port)
    else $error("ROM session words %0d (largest %0d), width %0d, fold %0d, two-port %b", sess_words,
                rom_words, sess_width, sess_fold, sess_two_port);

  a_sel_one_kind: assert property (@(posedge clk) disable iff (!rst_n)
      ((slot_sel & ROM_PART) == '0) || ((slot_sel & ~ROM_PART) == '0));

  // ==========================================================================
  // In-field sessions
  // ==========================================================================
  a_te_grant_tokens: assert property (@(posedge clk) disable iff (!rst_n)
      te_grant |-> tok_granted && ((quiesce_req & quiesce_ack & slot_transparent) != '0));

  a_te_grant_alone: assert property (@(posedge clk) disable iff (!rst_n)
      te_grant |-> !issue_ok && (slot_sel == '0));

  // An in-field session takes no word without a grant, so a low word-idle
  // level while it holds none means an accepted ABORT. No token request
  // rises after such a cycle.
  a_te_closing_no_request: assert property (@(posedge clk) disable iff (!rst_n)
      te_active && !te_word_idle && !tok_granted && !pwr_req |=> !pwr_req)
    else $error("token request raised after an in-field ABORT");

  a_te_qtimed_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      te_qtimed |=> !te_qtimed);

  a_te_qtimed_ungranted: assert property (@(posedge clk) disable iff (!rst_n)
      te_qtimed |-> !te_grant && !te_hold);

  // ==========================================================================
  // Quiesce, per slot
  // ==========================================================================
  for (genvar m = 0; m < C; m++) begin : g_slot
    a_mode_stable: assert property (@(posedge clk) disable iff (!rst_n)
        quiesce_req[m] |=> !quiesce_req[m] || $stable(quiesce_mode[m]));

    a_req_after_ack_low: assert property (@(posedge clk) disable iff (!rst_n)
        !quiesce_req[m] ##1 quiesce_req[m] |-> !$past(quiesce_ack[m]));

    a_test_acked: assert property (@(posedge clk) disable iff (!rst_n)
        slot_test[m] |-> quiesce_req[m] && quiesce_ack[m] && !quiesce_mode[m]);

    a_transparent: assert property (@(posedge clk) disable iff (!rst_n)
        slot_transparent[m] == (quiesce_req[m] && quiesce_ack[m] && quiesce_mode[m]));
  end

endmodule

bind sm_sched sm_sched_chk u_sched_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .por_n         (por_n),
    .budget        (budget),
    .slot_weight   (slot_weight),
    .cmd_abort     (cmd_abort),
    .sess_valid    (sess_valid),
    .sess_mask     (sess_mask),
    .sess_rom      (sess_rom),
    .sess_words    (sess_words),
    .sess_width    (sess_width),
    .sess_fold     (sess_fold),
    .sess_two_port (sess_two_port),
    .sess_ack      (sess_ack),
    .sess_done     (sess_done),
    .sess_run      (sch_state_q == ST_RUN),
    .sess_tokens   (sch_in_session),
    .aborting      (sch_aborting_q),
    .seq_work      (seq_work),
    .loop_done     (loop_done),
    .issue_ok      (issue_ok),
    .slot_sel      (slot_sel),
    .slot_test     (slot_test),
    .quiesce_req   (quiesce_req),
    .quiesce_mode  (quiesce_mode),
    .quiesce_ack   (quiesce_ack),
    .pwr_req       (pwr_req),
    .pwr_req_count (pwr_req_count),
    .pwr_grant     (pwr_grant),
    .pwr_rel       (pwr_rel),
    .pwr_rel_count (pwr_rel_count),
    .tokens_held   (tokens_held),
    .tok_held_count(sch_tok_held_count),
    .tok_granted   (sch_tok_granted),
    .te_active     (sch_te_tok_active),
    .te_word_idle  (te_word_idle),
    .te_grant      (te_grant),
    .te_qtimed     (te_qtimed),
    .te_hold       (te_hold),
    .slot_transparent(slot_transparent)
);
