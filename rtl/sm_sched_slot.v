// ============================================================================
// sm_sched_slot.v : single-slot quiesce for in-field sessions and test mode
// ============================================================================
module sm_sched_slot (
    clk,
    rst_n,
    hold_limit,
    qtimeout,
    slot_weight,
    testmode_en,
    testmode_slot,
    march_idle,
    quiesce_ack,
    te_busy,
    te_sess_req,
    te_sess_slot,
    te_sess_done,
    te_word_idle,
    tok_granted,
    te_tok_active,
    te_tok_want,
    te_tok_count,
    te_grant,
    te_qtimed,
    te_hold,
    quiesce_req,
    quiesce_mode,
    slot_test,
    slot_transparent,
    tm_qtimed
);

  `include "sm_defs.vh"

  localparam C = SM_CANDS;
  localparam PAD = 1 << SM_CAND_W;

  // verilog_format: off (port table)
  input  wire                     clk;
  input  wire                     rst_n;

  // configuration
  input  wire [23:0]              hold_limit;
  input  wire [15:0]              qtimeout;
  input  wire [C*SM_WEIGHT_W-1:0] slot_weight;
  input  wire                     testmode_en;
  input  wire [SM_CAND_W-1:0]     testmode_slot;

  // March scheduler and owners
  input  wire                     march_idle;
  input  wire [C-1:0]             quiesce_ack;

  // in-field engine
  input  wire                     te_busy;
  input  wire                     te_sess_req;
  input  wire [SM_CAND_W-1:0]     te_sess_slot;
  input  wire                     te_sess_done;
  input  wire                     te_word_idle;

  // token keeper, shared with the March sessions
  input  wire                     tok_granted;
  output wire                     te_tok_active;
  output wire                     te_tok_want;
  output reg  [SM_TOK_W-1:0]      te_tok_count;

  // session handshake
  output wire                     te_grant;
  output reg                      te_qtimed;
  output reg                      te_hold;

  // quiesce
  output wire [C-1:0]             quiesce_req;
  output wire [C-1:0]             quiesce_mode;
  output wire [C-1:0]             slot_test;
  output wire [C-1:0]             slot_transparent;
  output wire [C-1:0]             tm_qtimed;
  // verilog_format: on

  // ==========================================================================
  // In-field session states
  // ==========================================================================
  // verilog_format: off (state encoding)
  localparam [2:0] T_IDLE    = 3'd0;
  localparam [2:0] T_QPRE    = 3'd1;   // earlier acknowledgement still high
  localparam [2:0] T_QWAIT   = 3'd2;   // request up, waiting for the owner
  localparam [2:0] T_TOKEN   = 3'd3;   // waiting for the grant
  localparam [2:0] T_LIVE    = 3'd4;
  localparam [2:0] T_HOLD    = 3'd5;   // hold limit reached, hold just raised
  localparam [2:0] T_DRAIN   = 3'd6;   // waiting for the word in flight
  localparam [2:0] T_REGRANT = 3'd7;   // tokens released and requested again
  // verilog_format: on

  reg  [2:0]                      sch_te_state_q;
  reg  [SM_CAND_W-1:0]            sch_te_slot_q;
  reg                             sch_te_req_q;
  reg  [15:0]                     sch_te_count_q;
  reg  [23:0]                     sch_te_held_q;
  reg                             sch_te_drop_q;

  // A candidate index can name entries past the list, which weigh nothing.
  wire [PAD*SM_WEIGHT_W-1:0]      sch_te_weight_pad = {{((PAD - C) * SM_WEIGHT_W) {1'b0}}, slot_weight};
  wire [C-1:0]                    sch_te_onehot    = {{(C - 1) {1'b0}}, 1'b1} << sch_te_slot_q;
  wire                            sch_te_ack       = |(sch_te_onehot & quiesce_ack);
  wire                            sch_te_timeout   = ({1'b0, sch_te_count_q} + 17'd1) >= {1'b0, qtimeout};
  wire                            sch_te_limit     = (hold_limit != 24'd0) &&
                                                     (({1'b0, sch_te_held_q} + 25'd1) >= {1'b0, hold_limit});
  wire [SM_WEIGHT_W-1:0]          sch_te_weight    = sch_te_weight_pad[te_sess_slot*SM_WEIGHT_W+:SM_WEIGHT_W];
  wire                            sch_te_tok_phase = (sch_te_state_q == T_TOKEN) ||
                                                     (sch_te_state_q == T_LIVE) ||
                                                     (sch_te_state_q == T_HOLD) ||
                                                     (sch_te_state_q == T_DRAIN) ||
                                                     (sch_te_state_q == T_REGRANT);
  wire                            sch_te_release   = (sch_te_state_q == T_DRAIN) && te_word_idle;

  // No take happens before the first grant or between a hold's release and
  // the new grant, so a low word-idle level there means an accepted ABORT,
  // and the session will end without the tokens. A grant already kept is
  // held to that end.
  wire                            sch_te_closing   = ((sch_te_state_q == T_TOKEN) ||
                                                      (sch_te_state_q == T_REGRANT)) && !tok_granted &&
                                                     !te_word_idle;

  // The release of a hold-limit pause lowers the want for one cycle,
  // which the keeper answers with a release and then a new request.
  assign te_tok_active = (sch_te_state_q != T_IDLE);
  assign te_tok_want   = sch_te_tok_phase && !te_sess_done && !sch_te_release && !sch_te_closing;
  assign te_grant      = ((sch_te_state_q == T_LIVE) || (sch_te_state_q == T_HOLD) ||
                          (sch_te_state_q == T_DRAIN)) && tok_granted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_te_state_q <= T_IDLE;
      sch_te_slot_q  <= {SM_CAND_W{1'b0}};
      sch_te_req_q   <= 1'b0;
      sch_te_count_q <= 16'd0;
      sch_te_held_q  <= 24'd0;
      sch_te_drop_q  <= 1'b0;
      te_tok_count   <= {SM_TOK_W{1'b0}};
      te_qtimed      <= 1'b0;
      te_hold        <= 1'b0;
    end else begin
      te_qtimed <= 1'b0;

      case (sch_te_state_q)
        T_IDLE: begin
          // A request dropped on a timeout falls in the cycle after the pulse.
          // A session that ends in the cycle its request is first seen is
          // never taken, because its request falls in the next cycle.
          if (sch_te_drop_q) begin
            sch_te_drop_q <= te_sess_req && (te_sess_slot == sch_te_slot_q);
          end else if (te_sess_req && !te_sess_done && march_idle) begin
            sch_te_slot_q  <= te_sess_slot;
            te_tok_count   <= {{(SM_TOK_W - SM_WEIGHT_W) {1'b0}}, sch_te_weight};
            sch_te_count_q <= 16'd0;
            sch_te_state_q <= T_QPRE;
          end
        end

        T_QPRE: begin
          if (te_sess_done) begin
            sch_te_state_q <= T_IDLE;
          end else if (!sch_te_ack) begin
            sch_te_req_q   <= 1'b1;
            sch_te_count_q <= 16'd0;
            sch_te_state_q <= T_QWAIT;
          end else if (sch_te_timeout) begin
            te_qtimed      <= 1'b1;
            sch_te_drop_q  <= 1'b1;
            sch_te_state_q <= T_IDLE;
          end else begin
            sch_te_count_q <= sch_te_count_q + 16'd1;
          end
        end

        T_QWAIT: begin
          if (te_sess_done) begin
            sch_te_req_q   <= 1'b0;
            sch_te_state_q <= T_IDLE;
          end else if (sch_te_ack) begin
            sch_te_state_q <= T_TOKEN;
          end else if (sch_te_timeout) begin
            sch_te_req_q   <= 1'b0;
            te_qtimed      <= 1'b1;
            sch_te_drop_q  <= 1'b1;
            sch_te_state_q <= T_IDLE;
          end else begin
            sch_te_count_q <= sch_te_count_q + 16'd1;
          end
        end

        T_TOKEN: begin
          sch_te_held_q <= 24'd0;
          if (tok_granted) begin
            sch_te_state_q <= T_LIVE;
          end
        end

        T_LIVE: begin
          sch_te_held_q <= sch_te_held_q + 24'd1;
          if (sch_te_limit) begin
            te_hold        <= 1'b1;
            sch_te_state_q <= T_HOLD;
          end
        end

        // te_word_idle is read from the cycle after the hold is seen, so a
        // word started under the old hold level is never cut short
        T_HOLD: begin
          sch_te_state_q <= T_DRAIN;
        end

        T_DRAIN: begin
          if (te_word_idle) begin
            sch_te_state_q <= T_REGRANT;
          end
        end

        T_REGRANT: begin
          sch_te_held_q <= 24'd0;
          if (tok_granted) begin
            te_hold        <= 1'b0;
            sch_te_state_q <= T_LIVE;
          end
        end

        default: sch_te_state_q <= T_IDLE;
      endcase

      // the session end releases tokens and quiesce together
      if (te_sess_done && sch_te_tok_phase) begin
        sch_te_req_q   <= 1'b0;
        te_hold        <= 1'b0;
        sch_te_state_q <= T_IDLE;
      end
    end
  end

  // ==========================================================================
  // Test-mode slot
  // ==========================================================================
  // A timed-out test-mode request is raised again only after EN is written
  // back to 0 or the slot changes, because a repeated write of EN = 1 does
  // not change the level seen here. The request waits while an in-field run
  // is busy, so a slot is never asked for both modes.
  reg                             sch_tm_req_q;
  reg                             sch_tm_acked_q;
  reg                             sch_tm_blocked_q;
  reg  [SM_CAND_W-1:0]            sch_tm_slot_q;
  reg  [15:0]                     sch_tm_count_q;

  wire [C-1:0]                    sch_tm_onehot  = {{(C - 1) {1'b0}}, 1'b1} << sch_tm_slot_q;
  wire [C-1:0]                    sch_tm_new_onehot = {{(C - 1) {1'b0}}, 1'b1} << testmode_slot;
  wire                            sch_tm_want    = testmode_en && march_idle && !te_busy;
  wire                            sch_tm_ack_now = |(sch_tm_onehot & quiesce_ack);
  wire                            sch_tm_timeout = ({1'b0, sch_tm_count_q} + 17'd1) >= {1'b0, qtimeout};
  wire                            sch_tm_drop    = sch_tm_req_q && !sch_tm_acked_q && !sch_tm_ack_now &&
                                                   sch_tm_timeout;

  assign tm_qtimed = (sch_tm_drop && sch_tm_want && (testmode_slot == sch_tm_slot_q)) ?
                     sch_tm_onehot : {C{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_tm_req_q     <= 1'b0;
      sch_tm_acked_q   <= 1'b0;
      sch_tm_blocked_q <= 1'b0;
      sch_tm_slot_q    <= {SM_CAND_W{1'b0}};
      sch_tm_count_q   <= 16'd0;
    end else begin
      if (!sch_tm_want || ((sch_tm_req_q || sch_tm_blocked_q) && (testmode_slot != sch_tm_slot_q))) begin
        sch_tm_req_q     <= 1'b0;
        sch_tm_acked_q   <= 1'b0;
        sch_tm_blocked_q <= 1'b0;
      end else if (!sch_tm_req_q && !sch_tm_blocked_q) begin
        sch_tm_slot_q  <= testmode_slot;
        sch_tm_count_q <= 16'd0;
        if ((sch_tm_new_onehot & quiesce_ack) == {C{1'b0}}) begin
          sch_tm_req_q <= 1'b1;
        end
      end else if (sch_tm_req_q && !sch_tm_acked_q) begin
        sch_tm_count_q <= sch_tm_count_q + 16'd1;
        if (sch_tm_ack_now) begin
          sch_tm_acked_q <= 1'b1;
        end else if (sch_tm_timeout) begin
          sch_tm_req_q     <= 1'b0;
          sch_tm_blocked_q <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign quiesce_req      = (sch_te_req_q ? sch_te_onehot : {C{1'b0}}) |
                            (sch_tm_req_q ? sch_tm_onehot : {C{1'b0}});
  assign quiesce_mode     = sch_te_req_q ? sch_te_onehot : {C{1'b0}};
  assign slot_test        = sch_tm_acked_q ? sch_tm_onehot : {C{1'b0}};
  assign slot_transparent = sch_te_req_q ? (sch_te_onehot & quiesce_ack) : {C{1'b0}};

endmodule
