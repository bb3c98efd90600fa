// ============================================================================
// sm_sched.v : session scheduler, quiesce and power tokens
// ============================================================================
module sm_sched (
    clk,
    rst_n,
    por_n,
    parallel,
    budget,
    wait_limit,
    hold_limit,
    qtimeout,
    slot_weight,
    slot_group,
    slot_enable,
    testmode_en,
    testmode_slot,
    prog_fast_row,
    cmd_start,
    cmd_abort,
    loop_begin,
    sess_valid,
    sess_mask,
    sess_rom,
    sess_words,
    sess_width,
    sess_fold,
    sess_two_port,
    sess_ack,
    sess_done,
    loop_done,
    issue_ok,
    hold,
    seq_idle,
    seq_work,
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
    wait_over,
    wait_cycles,
    unsched,
    qtimed,
    slot_done,
    te_busy,
    te_sess_req,
    te_sess_slot,
    te_sess_done,
    te_word_idle,
    te_grant,
    te_qtimed,
    te_hold,
    slot_transparent
);

  `include "sm_defs.vh"
  `include "sm_config.vh"

  // verilog_format: off (constants and ports)
  localparam S         = SM_SLOTS;
  localparam C         = SM_CANDS;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                    clk;
  input  wire                    rst_n;
  input  wire                    por_n;

  // configuration
  input  wire                    parallel;
  input  wire [SM_TOK_W-1:0]     budget;
  input  wire [23:0]             wait_limit;
  input  wire [23:0]             hold_limit;
  input  wire [15:0]             qtimeout;
  input  wire [C*SM_WEIGHT_W-1:0] slot_weight;
  input  wire [C*SM_GROUP_W-1:0] slot_group;
  input  wire [C-1:0]            slot_enable;
  input  wire                    testmode_en;
  input  wire [SM_CAND_W-1:0]    testmode_slot;
  input  wire                    prog_fast_row;

  // commands
  input  wire                    cmd_start;
  input  wire                    cmd_abort;

  // sequencer handshake
  input  wire                    loop_begin;
  output wire                    sess_valid;
  output wire [C-1:0]            sess_mask;
  output wire                    sess_rom;
  output wire [SM_WORDS_W-1:0]   sess_words;
  output wire [SM_BIT_W-1:0]     sess_width;
  output wire [SM_FOLD_W-1:0]    sess_fold;
  output wire                    sess_two_port;
  input  wire                    sess_ack;
  input  wire                    sess_done;
  output reg                     loop_done;
  output wire                    issue_ok;
  input  wire                    hold;
  input  wire                    seq_idle;
  input  wire                    seq_work;

  // collar selects
  output wire [C-1:0]            slot_sel;
  output wire [C-1:0]            slot_test;

  // quiesce
  output wire [C-1:0]            quiesce_req;
  output wire [C-1:0]            quiesce_mode;
  input  wire [C-1:0]            quiesce_ack;

  // power manager
  output wire                    pwr_req;
  output wire [SM_TOK_W-1:0]     pwr_req_count;
  input  wire                    pwr_grant;
  output wire                    pwr_rel;
  output wire [SM_TOK_W-1:0]     pwr_rel_count;

  // status
  output wire                    tokens_held;
  output reg                     wait_over;
  output reg  [31:0]             wait_cycles;
  output reg  [C-1:0]            unsched;
  output reg  [C-1:0]            qtimed;
  output reg  [S-1:0]            slot_done;

  // in-field engine
  input  wire                    te_busy;
  input  wire                    te_sess_req;
  input  wire [SM_CAND_W-1:0]    te_sess_slot;
  input  wire                    te_sess_done;
  input  wire                    te_word_idle;
  output wire                    te_grant;
  output wire                    te_qtimed;
  output wire                    te_hold;
  output wire [C-1:0]            slot_transparent;
  // verilog_format: on

  // ==========================================================================
  // States
  // ==========================================================================
  // verilog_format: off (state encoding)
  localparam [3:0] ST_IDLE  = 4'd0;
  localparam [3:0] ST_FORM  = 4'd1;
  localparam [3:0] ST_QPRE  = 4'd2;
  localparam [3:0] ST_QWAIT = 4'd3;
  localparam [3:0] ST_SUM1  = 4'd4;
  localparam [3:0] ST_SUM2  = 4'd5;
  localparam [3:0] ST_TOKEN = 4'd6;
  localparam [3:0] ST_OFFER = 4'd7;
  localparam [3:0] ST_RUN   = 4'd8;
  // verilog_format: on

  reg  [3:0]                     sch_state_q;
  reg  [C-1:0]                   sch_cur_mask_q;
  reg  [SM_FOLD_W-1:0]           sch_cur_fold_q;
  reg  [C-1:0]                   sch_req_mask_q;
  reg  [C-1:0]                   sch_acked_q;
  reg  [15:0]                    sch_quiesce_count_q;
  reg                            sch_aborting_q;
  reg                            sch_next_valid_q;
  reg                            sch_next_empty_q;
  reg  [C-1:0]                   sch_next_mask_q;
  reg  [SM_FOLD_W-1:0]           sch_next_fold_q;

  wire [SM_TOK_W-1:0]            sch_sess_weight;

  reg  [23:0]                    sch_hold_count_q;
  reg                            sch_limit_pause_q;
  reg                            sch_tok_paused_q;
  reg  [23:0]                    sch_wait_count_q;

  // ==========================================================================
  // Forming
  // ==========================================================================
  wire                           sch_form_done;
  wire                           sch_form_empty;
  wire [C-1:0]                   sch_form_mask;
  wire [SM_FOLD_W-1:0]           sch_form_fold;
  wire                           sch_form_start;
  wire                           sch_form_cancel = cmd_abort;

  wire [C-1:0]                   sch_too_heavy;
  genvar heavy_slot;
  generate
    for (heavy_slot = 0; heavy_slot < C; heavy_slot = heavy_slot + 1) begin : g_heavy
      assign sch_too_heavy[heavy_slot] = {{(SM_TOK_W-SM_WEIGHT_W){1'b0}},
                                      slot_weight[heavy_slot*SM_WEIGHT_W+:SM_WEIGHT_W]} > budget;
    end
  endgenerate

  wire [C-1:0]                   sch_qtimed_run   = cmd_start ? {C{1'b0}} : qtimed;
  wire [C-1:0]                   sch_loop_unsched = slot_enable & sch_too_heavy;
  wire [C-1:0]                   sch_loop_pending = slot_enable & ~sch_too_heavy & ~sch_qtimed_run;

  sm_sched_form u_form (
      .clk          (clk),
      .rst_n        (rst_n),
      .parallel     (parallel),
      .budget       (budget),
      .slot_weight  (slot_weight),
      .slot_group   (slot_group),
      .prog_fast_row(prog_fast_row),
      .cmd_start    (cmd_start),
      .loop_begin   (loop_begin && (sch_state_q == ST_IDLE)),
      .loop_pending (sch_loop_pending),
      .form_start   (sch_form_start),
      .form_cancel  (sch_form_cancel),
      .form_done    (sch_form_done),
      .form_empty   (sch_form_empty),
      .form_mask    (sch_form_mask),
      .form_fold    (sch_form_fold)
  );

  // ==========================================================================
  // Quiesce
  // ==========================================================================
  wire                           sch_quiesce_timeout  = ({1'b0, sch_quiesce_count_q} + 17'd1) >= {1'b0, qtimeout};
  wire [C-1:0]                   sch_ack_now  = sch_req_mask_q & quiesce_ack;
  wire [C-1:0]                   sch_pre_busy = sch_cur_mask_q & quiesce_ack;
  wire [C-1:0]                   sch_drop     = (sch_state_q == ST_QWAIT && sch_quiesce_timeout) ?
                                              (sch_cur_mask_q & ~sch_acked_q & ~sch_ack_now) : {C{1'b0}};
  wire [C-1:0]                   sch_pre_drop = (sch_state_q == ST_QPRE && sch_quiesce_timeout) ?
                                              sch_pre_busy : {C{1'b0}};
  wire [C-1:0]                   sch_left     = sch_cur_mask_q & ~sch_drop;
  wire                           sch_settled  = (sch_left & ~sch_acked_q & ~sch_ack_now) == {C{1'b0}};

  // ==========================================================================
  // In-field sessions and the test-mode slot
  // ==========================================================================
  wire [C-1:0]                   sch_slot_req;
  wire [C-1:0]                   sch_slot_test;
  wire [C-1:0]                   sch_tm_qtimed;
  wire                           sch_te_tok_active;
  wire                           sch_te_tok_want;
  wire [SM_TOK_W-1:0]            sch_te_tok_count;
  wire                           sch_tok_granted;

  sm_sched_slot u_slot (
      .clk             (clk),
      .rst_n           (rst_n),
      .hold_limit      (hold_limit),
      .qtimeout        (qtimeout),
      .slot_weight     (slot_weight),
      .testmode_en     (testmode_en),
      .testmode_slot   (testmode_slot),
      .march_idle      ((sch_state_q == ST_IDLE) && !cmd_start),
      .quiesce_ack     (quiesce_ack),
      .te_busy         (te_busy),
      .te_sess_req     (te_sess_req),
      .te_sess_slot    (te_sess_slot),
      .te_sess_done    (te_sess_done),
      .te_word_idle    (te_word_idle),
      .tok_granted     (sch_tok_granted),
      .te_tok_active   (sch_te_tok_active),
      .te_tok_want     (sch_te_tok_want),
      .te_tok_count    (sch_te_tok_count),
      .te_grant        (te_grant),
      .te_qtimed       (te_qtimed),
      .te_hold         (te_hold),
      .quiesce_req     (sch_slot_req),
      .quiesce_mode    (quiesce_mode),
      .slot_test       (sch_slot_test),
      .slot_transparent(slot_transparent),
      .tm_qtimed       (sch_tm_qtimed)
  );

  assign quiesce_req = sch_req_mask_q | sch_slot_req;
  assign slot_test   = sch_acked_q | sch_slot_test;

  // ==========================================================================
  // Tokens
  // ==========================================================================
  wire                           sch_tok_waiting;
  wire                           sch_tok_held;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SM_TOK_W-1:0]            sch_tok_held_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                           sch_in_session = (sch_state_q == ST_TOKEN) || (sch_state_q == ST_OFFER) ||
                                              (sch_state_q == ST_RUN);
  wire                           sch_rel_end    = (sch_state_q == ST_RUN) && sess_done;
  wire                           sch_rel_pause  = (sch_state_q == ST_RUN) && sch_tok_granted && seq_idle &&
                                              (hold || sch_limit_pause_q);
  wire                           sch_offer_ack  = (sch_state_q == ST_OFFER) && sess_ack;
  wire                           sch_drop_abort = cmd_abort && sch_in_session && (sch_state_q != ST_RUN) &&
                                              !sch_offer_ack;
  wire                           sch_quiesce_release  = sch_rel_end ||
                                              (cmd_abort && (sch_state_q != ST_RUN) && !sch_offer_ack);
  // Once a hold has released the tokens, a session asks again only while
  // its sequencer has work left, so a release after its last operation ends
  // it without a request whose grant would come back unused. The sequencer
  // still shows work in the cycle an ABORT is taken, so the ABORT is masked
  // here too.
  wire                           sch_tok_want   = sch_in_session && !sch_tok_paused_q && !sch_rel_end &&
                                              !sch_rel_pause && !sch_drop_abort &&
                                              ((sch_state_q != ST_RUN) || sch_tok_granted ||
                                               (seq_work && !cmd_abort));
  wire                           sch_limit_reached = (hold_limit != 24'd0) &&
                                              (({1'b0, sch_hold_count_q} + 25'd1) >= {1'b0, hold_limit});

  sm_token u_token (
      .clk          (clk),
      .por_n        (por_n),
      .want         (sch_tok_want || sch_te_tok_want),
      .want_count   (sch_te_tok_active ? sch_te_tok_count : sch_sess_weight),
      .granted      (sch_tok_granted),
      .waiting      (sch_tok_waiting),
      .held         (sch_tok_held),
      .held_count   (sch_tok_held_count),
      .pwr_req      (pwr_req),
      .pwr_req_count(pwr_req_count),
      .pwr_grant    (pwr_grant),
      .pwr_rel      (pwr_rel),
      .pwr_rel_count(pwr_rel_count)
  );

  assign tokens_held = sch_tok_held;

  // ==========================================================================
  // Sequencer side
  // ==========================================================================
  assign sess_valid = (sch_state_q == ST_OFFER);
  assign sess_mask  = sch_cur_mask_q;
  assign sess_fold  = sch_cur_fold_q;
  assign issue_ok   = (sch_state_q == ST_RUN) && sch_tok_granted && !sch_limit_pause_q && !sch_tok_paused_q && !sch_aborting_q;
  assign slot_sel   = ((sch_state_q == ST_OFFER) || (sch_state_q == ST_RUN)) ? sch_cur_mask_q : {C{1'b0}};

  // The next session is formed while the current one runs.
  wire sch_skip = (sch_state_q == ST_QWAIT) && sch_settled && (sch_left == {C{1'b0}});
  assign sch_form_start = !sch_form_cancel &&
                      ((loop_begin && (sch_state_q == ST_IDLE)) || sch_offer_ack || sch_skip);

  wire                           sch_next_take  = (sch_state_q == ST_FORM) && (sch_next_valid_q || sch_form_done);
  wire                           sch_take_empty = sch_next_valid_q ? sch_next_empty_q : sch_form_empty;
  wire [C-1:0]                   sch_take_mask  = sch_next_valid_q ? sch_next_mask_q : sch_form_mask;
  wire [SM_FOLD_W-1:0]           sch_take_fold  = sch_next_valid_q ? sch_next_fold_q : sch_form_fold;

  // ==========================================================================
  // Session sums
  // ==========================================================================
  sm_sched_sum u_sum (
      .clk          (clk),
      .rst_n        (rst_n),
      .mask         (sch_cur_mask_q),
      .slot_weight  (slot_weight),
      .load_parts   (sch_state_q == ST_SUM1),
      .load_total   (sch_state_q == ST_SUM2),
      .sess_weight  (sch_sess_weight),
      .sess_words   (sess_words),
      .sess_width   (sess_width),
      .sess_two_port(sess_two_port),
      .sess_rom     (sess_rom)
  );

  // ==========================================================================
  // Session control
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_state_q         <= ST_IDLE;
      sch_cur_mask_q      <= {C{1'b0}};
      sch_cur_fold_q      <= {SM_FOLD_W{1'b0}};
      sch_req_mask_q      <= {C{1'b0}};
      sch_acked_q         <= {C{1'b0}};
      sch_quiesce_count_q <= 16'd0;
      sch_aborting_q      <= 1'b0;
      sch_next_valid_q    <= 1'b0;
      sch_next_empty_q    <= 1'b0;
      sch_next_mask_q     <= {C{1'b0}};
      sch_next_fold_q     <= {SM_FOLD_W{1'b0}};
      loop_done           <= 1'b0;
    end else begin
      loop_done <= 1'b0;

      // pre-formed result
      if (sch_form_cancel || cmd_start || sch_next_take) begin
        sch_next_valid_q <= 1'b0;
      end else if (sch_form_done) begin
        sch_next_valid_q <= 1'b1;
        sch_next_empty_q <= sch_form_empty;
        sch_next_mask_q  <= sch_form_mask;
        sch_next_fold_q  <= sch_form_fold;
      end

      case (sch_state_q)
        ST_IDLE: begin
          sch_aborting_q <= 1'b0;
          if (loop_begin && !cmd_abort) begin
            sch_state_q <= ST_FORM;
          end
        end

        ST_FORM: begin
          if (cmd_abort) begin
            sch_state_q <= ST_IDLE;
          end else if (sch_next_take) begin
            if (sch_take_empty) begin
              loop_done   <= 1'b1;
              sch_state_q <= ST_IDLE;
            end else begin
              sch_cur_mask_q      <= sch_take_mask;
              sch_cur_fold_q      <= sch_take_fold;
              sch_quiesce_count_q <= 16'd0;
              sch_state_q         <= ST_QPRE;
            end
          end
        end

        // a member whose owner still acknowledges an earlier request waits
        ST_QPRE: begin
          if (cmd_abort) begin
            sch_state_q <= ST_IDLE;
          end else if (sch_pre_busy == {C{1'b0}}) begin
            sch_req_mask_q      <= sch_cur_mask_q;
            sch_quiesce_count_q <= 16'd0;
            sch_state_q         <= ST_QWAIT;
          end else if (sch_quiesce_timeout) begin
            sch_cur_mask_q      <= sch_cur_mask_q & ~sch_pre_drop;
            sch_quiesce_count_q <= 16'd0;
          end else begin
            sch_quiesce_count_q <= sch_quiesce_count_q + 16'd1;
          end
        end

        ST_QWAIT: begin
          if (cmd_abort) begin
            sch_state_q <= ST_IDLE;
          end else begin
            sch_acked_q         <= sch_acked_q | sch_ack_now;
            sch_req_mask_q      <= sch_req_mask_q & ~sch_drop;
            sch_cur_mask_q      <= sch_left;
            sch_quiesce_count_q <= sch_quiesce_count_q + 16'd1;
            if (sch_settled) begin
              sch_state_q <= (sch_left == {C{1'b0}}) ? ST_FORM : ST_SUM1;
            end
          end
        end

        // the sums load in these two states
        ST_SUM1: begin
          sch_state_q <= cmd_abort ? ST_IDLE : ST_SUM2;
        end

        ST_SUM2: begin
          sch_state_q <= cmd_abort ? ST_IDLE : ST_TOKEN;
        end

        ST_TOKEN: begin
          if (cmd_abort) begin
            sch_state_q <= ST_IDLE;
          end else if (sch_tok_granted) begin
            sch_state_q <= ST_OFFER;
          end
        end

        ST_OFFER: begin
          if (sess_ack) begin
            sch_aborting_q <= cmd_abort;
            sch_state_q    <= ST_RUN;
          end else if (cmd_abort) begin
            sch_state_q <= ST_IDLE;
          end
        end

        ST_RUN: begin
          if (cmd_abort) begin
            sch_aborting_q <= 1'b1;
          end
          if (sess_done) begin
            sch_state_q <= (sch_aborting_q || cmd_abort) ? ST_IDLE : ST_FORM;
          end
        end

        default: sch_state_q <= ST_IDLE;
      endcase

      // quiesce falls with the release at session end or abort
      if (sch_quiesce_release) begin
        sch_req_mask_q <= {C{1'b0}};
        sch_acked_q    <= {C{1'b0}};
      end
    end
  end

  // ==========================================================================
  // Hold, hold limit and token waits
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_hold_count_q  <= 24'd0;
      sch_limit_pause_q <= 1'b0;
      sch_tok_paused_q  <= 1'b0;
      sch_wait_count_q  <= 24'd0;
      wait_over         <= 1'b0;
      wait_cycles       <= 32'd0;
    end else begin
      // hold limit counts cycles of one grant
      if (sch_in_session && sch_tok_granted && !sch_rel_end) begin
        sch_hold_count_q <= sch_hold_count_q + 24'd1;
        if (sch_limit_reached && !sch_rel_pause) begin
          sch_limit_pause_q <= 1'b1;
        end
      end else begin
        sch_hold_count_q <= 24'd0;
      end
      if (sch_rel_pause || sch_rel_end || !sch_in_session) begin
        sch_limit_pause_q <= 1'b0;
      end

      // a release during a hold waits for the hold to clear
      sch_tok_paused_q <= (sch_state_q == ST_RUN) && !sch_rel_end && hold && (sch_tok_paused_q || sch_rel_pause);

      // request wait limit
      if (sch_tok_waiting && !pwr_grant) begin
        if (sch_wait_count_q >= wait_limit) begin
          wait_over <= 1'b1;
        end else begin
          sch_wait_count_q <= sch_wait_count_q + 24'd1;
        end
      end else begin
        sch_wait_count_q <= 24'd0;
      end

      // quiesce and token wait cycles
      if (((sch_state_q == ST_QPRE) || (sch_state_q == ST_QWAIT) || (sch_tok_want && !sch_tok_granted)) &&
          !(&wait_cycles)) begin
        wait_cycles <= wait_cycles + 32'd1;
      end

      if (cmd_start) begin
        wait_over   <= 1'b0;
        wait_cycles <= 32'd0;
      end
    end
  end

  // ==========================================================================
  // Run status
  // ==========================================================================
  // The sequencer counts a session in SESS_COUNT when its drain ends before
  // it has seen an ABORT, one cycle before the session's done pulse. Its
  // members are marked done by the same rule, so an ABORT that meets the
  // last two cycles of a session leaves it counted and done.
  reg sch_aborting_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsched             <= {C{1'b0}};
      qtimed              <= {C{1'b0}};
      slot_done           <= {S{1'b0}};
      sch_aborting_last_q <= 1'b0;
    end else begin
      sch_aborting_last_q <= sch_aborting_q;
      if (cmd_start) begin
        unsched   <= {C{1'b0}};
        qtimed    <= {C{1'b0}};
        slot_done <= {S{1'b0}};
      end else begin
        if (sch_rel_end && !sch_aborting_last_q) begin
          slot_done <= slot_done | sch_cur_mask_q[S-1:0];
        end
        if (!cmd_abort) begin
          qtimed <= qtimed | sch_drop | sch_pre_drop | sch_tm_qtimed;
        end
      end
      if (loop_begin && (sch_state_q == ST_IDLE)) begin
        unsched <= (cmd_start ? {C{1'b0}} : unsched) | sch_loop_unsched;
      end
    end
  end

endmodule
