// ============================================================================
// sm_sched_form.v : session forming in round-robin order
// ============================================================================
module sm_sched_form (
    clk,
    rst_n,
    parallel,
    budget,
    slot_weight,
    slot_group,
    prog_fast_row,
    cmd_start,
    loop_begin,
    loop_pending,
    form_start,
    form_cancel,
    form_done,
    form_empty,
    form_mask,
    form_fold
);

  `include "sm_defs.vh"
  `include "sm_config.vh"

  // verilog_format: off (constants and ports)
  localparam S      = SM_SLOTS;
  localparam C      = SM_CANDS;
  localparam REC_W  = 1 + SM_CAND_W + SM_CAND_W;
  localparam PAD    = 1 << SM_CAND_W;
  localparam QUADS  = PAD / 4;
  localparam GROUPS = 1 << SM_GROUP_W;
  localparam [SM_CAND_W-1:0] LAST = C - 1;

  input  wire                     clk;
  input  wire                     rst_n;

  // configuration
  input  wire                     parallel;
  input  wire [SM_TOK_W-1:0]      budget;
  input  wire [C*SM_WEIGHT_W-1:0] slot_weight;
  input  wire [C*SM_GROUP_W-1:0]  slot_group;
  input  wire                     prog_fast_row;

  // run and loop control
  input  wire                     cmd_start;
  input  wire                     loop_begin;
  input  wire [C-1:0]             loop_pending;

  // forming request and result
  input  wire                     form_start;
  input  wire                     form_cancel;
  output reg                      form_done;
  output reg                      form_empty;
  output reg  [C-1:0]             form_mask;
  output reg  [SM_FOLD_W-1:0]     form_fold;
  // verilog_format: on

  // ==========================================================================
  // States
  // ==========================================================================
  // verilog_format: off (state encoding)
  localparam [2:0] F_IDLE   = 3'd0;
  localparam [2:0] F_PICK1  = 3'd1;
  localparam [2:0] F_PICK2  = 3'd2;
  localparam [2:0] F_SCAN   = 3'd3;
  localparam [2:0] F_UPDATE = 3'd4;
  // verilog_format: on

  reg  [2:0]                      sch_state_q;
  reg  [C-1:0]                    sch_pending_q;
  reg  [SM_CAND_W-1:0]            sch_rr_q;

  reg  [QUADS*REC_W-1:0]          sch_pick_stage_q;
  reg  [SM_CAND_W-1:0]            sch_first_q;
  reg  [SM_CAND_W-1:0]            sch_cand_q;
  reg  [SM_CAND_W-1:0]            sch_step_q;
  reg                             sch_rom_q;
  reg  [SM_TOK_W-1:0]             sch_remaining_q;
  reg  [GROUPS-1:0]               sch_group_used_q;

  // ==========================================================================
  // Candidate folds and kinds
  // ==========================================================================
  // ROM candidates have no fold, and the fold rule never reaches them
  // because a ROM session holds ROMs only. The candidate field can name more
  // entries than the list holds, so every vector that the scan reads is
  // padded with zeros and the pick never takes an absent entry.
  wire [PAD*SM_FOLD_W-1:0]   sch_cfg_fold;
  wire [PAD-1:0]             sch_cfg_rom;
  wire [PAD-1:0]             sch_pending_pad;
  wire [PAD*SM_WEIGHT_W-1:0] sch_weight_pad = {{((PAD - C) * SM_WEIGHT_W) {1'b0}}, slot_weight};
  wire [PAD*SM_GROUP_W-1:0]  sch_group_pad = {{((PAD - C) * SM_GROUP_W) {1'b0}}, slot_group};

  genvar cfg_cand;
  generate
    for (cfg_cand = 0; cfg_cand < PAD; cfg_cand = cfg_cand + 1) begin : g_cfg
      if (cfg_cand < S) begin : g_ram
        localparam integer FOLD = sm_cfg_fold_log2(cfg_cand);
        assign sch_cfg_fold[cfg_cand*SM_FOLD_W+:SM_FOLD_W] = FOLD[SM_FOLD_W-1:0];
        assign sch_cfg_rom[cfg_cand] = 1'b0;
        assign sch_pending_pad[cfg_cand] = sch_pending_q[cfg_cand];
      end else if (cfg_cand < C) begin : g_rom
        assign sch_cfg_fold[cfg_cand*SM_FOLD_W+:SM_FOLD_W] = {SM_FOLD_W{1'b0}};
        assign sch_cfg_rom[cfg_cand] = 1'b1;
        assign sch_pending_pad[cfg_cand] = sch_pending_q[cfg_cand];
      end else begin : g_none
        assign sch_cfg_fold[cfg_cand*SM_FOLD_W+:SM_FOLD_W] = {SM_FOLD_W{1'b0}};
        assign sch_cfg_rom[cfg_cand] = 1'b0;
        assign sch_pending_pad[cfg_cand] = 1'b0;
      end
    end
  endgenerate

  // ==========================================================================
  // First member: first pending candidate at or after rr
  // ==========================================================================
  // Candidate record {valid, priority, index}. The priority is the inverted
  // distance from rr, so two valid records never tie.
  function [REC_W-1:0] best_of_two;
    input [REC_W-1:0] a;
    input [REC_W-1:0] b;
    begin
      if (b[REC_W-1:SM_CAND_W] > a[REC_W-1:SM_CAND_W]) best_of_two = b;
      else best_of_two = a;
    end
  endfunction

  function [REC_W-1:0] best_of_four;
    input [4*REC_W-1:0] quad;
    begin
      best_of_four = best_of_two(
          best_of_two(
              quad[0*REC_W+:REC_W], quad[1*REC_W+:REC_W]
          ),
          best_of_two(
              quad[2*REC_W+:REC_W], quad[3*REC_W+:REC_W])
      );
    end
  endfunction

  reg  [PAD*REC_W-1:0]            sch_cand;
  reg  [QUADS*REC_W-1:0]          sch_pick_group;
  reg  [REC_W-1:0]                sch_pick_best;
  reg  [SM_CAND_W-1:0]            sch_rr_distance;
  integer                         i;

  always @* begin
    for (i = 0; i < PAD; i = i + 1) begin
      sch_rr_distance          = i[SM_CAND_W-1:0] - sch_rr_q;
      sch_cand[i*REC_W+:REC_W] = {sch_pending_pad[i], ~sch_rr_distance, i[SM_CAND_W-1:0]};
    end
    for (i = 0; i < QUADS; i = i + 1) begin
      sch_pick_group[i*REC_W+:REC_W] = best_of_four(sch_cand[i*4*REC_W+:4*REC_W]);
    end
    sch_pick_best = best_of_four(sch_pick_stage_q[0+:4*REC_W]);
    for (i = 1; i < QUADS / 4; i = i + 1) begin
      sch_pick_best =
          best_of_two(sch_pick_best, best_of_four(sch_pick_stage_q[i*4*REC_W+:4*REC_W]));
    end
  end

  // ==========================================================================
  // Scan: one candidate per cycle, once around from the first member
  // ==========================================================================
  wire [SM_CAND_W-1:0]            sch_cand_slot     = sch_cand_q;
  wire [SM_WEIGHT_W-1:0]          sch_cand_weight   = sch_weight_pad[sch_cand_slot*SM_WEIGHT_W+:SM_WEIGHT_W];
  wire [SM_GROUP_W-1:0]           sch_cand_group    = sch_group_pad[sch_cand_slot*SM_GROUP_W+:SM_GROUP_W];
  wire [SM_FOLD_W-1:0]            sch_cand_fold     = sch_cfg_fold[sch_cand_slot*SM_FOLD_W+:SM_FOLD_W];
  wire                            sch_cand_rom      = sch_cfg_rom[sch_cand_slot];
  wire [C-1:0]                    sch_cand_onehot   = {{(C - 1) {1'b0}}, 1'b1} << sch_cand_slot;
  wire                            sch_first_step    = (sch_step_q == {SM_CAND_W{1'b0}});
  wire                            sch_last_step     = !parallel || (sch_step_q == LAST);

  wire                            sch_cand_fits     = {{(SM_TOK_W-SM_WEIGHT_W){1'b0}}, sch_cand_weight} <=
                                                      sch_remaining_q;
  wire                            sch_cand_group_ok = (sch_cand_group == {SM_GROUP_W{1'b0}}) ||
                                                      !sch_group_used_q[sch_cand_group];
  wire                            sch_cand_kind_ok  = (sch_cand_rom == sch_rom_q);
  wire                            sch_cand_fold_ok  = !prog_fast_row || sch_rom_q || (sch_cand_fold == form_fold);
  wire                            sch_cand_take     = sch_first_step ||
                                                      (sch_pending_pad[sch_cand_slot] && sch_cand_fits &&
                                                       sch_cand_group_ok && sch_cand_kind_ok &&
                                                       sch_cand_fold_ok);

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_state_q      <= F_IDLE;
      sch_pending_q    <= {C{1'b0}};
      sch_rr_q         <= {SM_CAND_W{1'b0}};
      sch_pick_stage_q <= {QUADS*REC_W{1'b0}};
      sch_first_q      <= {SM_CAND_W{1'b0}};
      sch_cand_q       <= {SM_CAND_W{1'b0}};
      sch_step_q       <= {SM_CAND_W{1'b0}};
      sch_rom_q        <= 1'b0;
      sch_remaining_q  <= {SM_TOK_W{1'b0}};
      sch_group_used_q <= {GROUPS{1'b0}};
      form_done        <= 1'b0;
      form_empty       <= 1'b0;
      form_mask        <= {C{1'b0}};
      form_fold        <= {SM_FOLD_W{1'b0}};
    end else begin
      form_done <= 1'b0;

      // run and loop bookkeeping
      if (cmd_start) begin
        sch_rr_q      <= {SM_CAND_W{1'b0}};
        sch_pending_q <= {C{1'b0}};
      end
      if (loop_begin) begin
        sch_pending_q <= loop_pending;
      end

      if (form_cancel) begin
        sch_state_q <= F_IDLE;
      end else begin
        case (sch_state_q)
          F_IDLE: begin
            if (form_start) begin
              sch_state_q <= F_PICK1;
            end
          end

          F_PICK1: begin
            sch_pick_stage_q <= sch_pick_group;
            sch_state_q      <= F_PICK2;
          end

          F_PICK2: begin
            sch_first_q      <= sch_pick_best[SM_CAND_W-1:0];
            sch_cand_q       <= sch_pick_best[SM_CAND_W-1:0];
            sch_step_q       <= {SM_CAND_W{1'b0}};
            sch_remaining_q  <= budget;
            sch_group_used_q <= {GROUPS{1'b0}};
            form_mask        <= {C{1'b0}};
            if (sch_pick_best[REC_W-1]) begin
              sch_state_q <= F_SCAN;
            end else begin
              form_empty  <= 1'b1;
              form_done   <= 1'b1;
              sch_state_q <= F_IDLE;
            end
          end

          // The first member decides the kind of the session.
          F_SCAN: begin
            if (sch_cand_take) begin
              form_mask                <= form_mask | sch_cand_onehot;
              sch_remaining_q          <= sch_remaining_q -
                                          {{(SM_TOK_W-SM_WEIGHT_W){1'b0}}, sch_cand_weight};
              if (sch_cand_group != {SM_GROUP_W{1'b0}}) begin
                sch_group_used_q[sch_cand_group] <= 1'b1;
              end
            end
            if (sch_first_step) begin
              form_fold <= sch_cand_fold;
              sch_rom_q <= sch_cand_rom;
            end

            if (sch_last_step) begin
              sch_state_q <= F_UPDATE;
            end else begin
              sch_step_q <= sch_step_q + 1'b1;
              sch_cand_q <= (sch_cand_q == LAST) ? {SM_CAND_W{1'b0}} : sch_cand_q + 1'b1;
            end
          end

          F_UPDATE: begin
            sch_pending_q <= sch_pending_q & ~form_mask;
            sch_rr_q      <= (sch_first_q == LAST) ? {SM_CAND_W{1'b0}} : sch_first_q + 1'b1;
            form_empty    <= 1'b0;
            form_done     <= 1'b1;
            sch_state_q   <= F_IDLE;
          end

          default: sch_state_q <= F_IDLE;
        endcase
      end
    end
  end

endmodule
