// ============================================================================
// sm_fail_cap_chk.sv : fail capture assertions
// ============================================================================
module sm_fail_cap_chk (
    clk,
    rst_n,
    log_en,
    stop_n,
    cmd_start,
    cmd_resume,
    cmd_fifo_clr,
    fail_valid,
    fq_valid,
    fq_data,
    fq_pop,
    fq_flush,
    fq_hiwater,
    issue_tag,
    issue_idle,
    hold,
    stopped,
    fifo_pop,
    fifo_rdata,
    fifo_level,
    fifo_overflow,
    infield_valid,
    infield_data,
    infield_ready
);

`include "sm_defs.vh"

  localparam int SLOTS      = SM_SLOTS;
  localparam int FQ_W       = SM_TAG_W + SM_BIT_W + 1;
  localparam int TAG_LSB    = SM_BIT_W + 1;
  localparam int FIFO_DEPTH = SM_FIFO_DEPTH;
  localparam int LEAD_LIMIT = SM_RING_DEPTH - SM_INFLIGHT - 2;
  localparam int PIPE_DEPTH = 3;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input logic                         clk;
  input logic                         rst_n;
  input logic                         log_en;
  input logic [15:0]                  stop_n;
  input logic                         cmd_start;
  input logic                         cmd_resume;
  input logic                         cmd_fifo_clr;
  input logic [SLOTS-1:0]             fail_valid;
  input logic [SLOTS-1:0]             fq_valid;
  input logic [SLOTS*FQ_W-1:0]        fq_data;
  input logic [SLOTS-1:0]             fq_pop;
  input logic                         fq_flush;
  input logic [SLOTS-1:0]             fq_hiwater;
  input logic [SM_TAG_W-1:0]          issue_tag;
  input logic                         issue_idle;
  input logic                         hold;
  input logic                         stopped;
  input logic                         fifo_pop;
  input logic [SM_REC_W-1:0]          fifo_rdata;
  input logic [SM_FIFO_LVL_W-1:0]     fifo_level;
  input logic                         fifo_overflow;
  input logic                         infield_valid;
  input logic [SM_REC_W-1:0]          infield_data;
  input logic                         infield_ready;

  // ==========================================================================
  // Oldest head, recomputed from the ports
  // ==========================================================================
  function automatic int oldest_slot(input logic [SLOTS-1:0] valid,
                                     input logic [SLOTS*FQ_W-1:0] data,
                                     input logic [SM_TAG_W-1:0] tag_now);
    int best;
    int best_lead;
    best      = -1;
    best_lead = -1;
    for (int s = 0; s < SLOTS; s++) begin
      if (valid[s]) begin
        automatic logic [SM_TAG_W-1:0] lead = tag_now - data[s*FQ_W+TAG_LSB+:SM_TAG_W];
        if (int'(lead) > best_lead) begin
          best      = s;
          best_lead = int'(lead);
        end
      end
    end
    return best;
  endfunction

  function automatic int oldest_lead(input logic [SLOTS-1:0] valid,
                                     input logic [SLOTS*FQ_W-1:0] data,
                                     input logic [SM_TAG_W-1:0] tag_now);
    int best_lead;
    best_lead = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (valid[s]) begin
        automatic logic [SM_TAG_W-1:0] lead = tag_now - data[s*FQ_W+TAG_LSB+:SM_TAG_W];
        if (int'(lead) > best_lead) best_lead = int'(lead);
      end
    end
    return best_lead;
  endfunction

  int   fc_pick;
  int   fc_lead_now;
  logic fc_clear;

  always_comb begin
    fc_pick     = oldest_slot(fq_valid, fq_data, issue_tag);
    fc_lead_now = oldest_lead(fq_valid, fq_data, issue_tag);
    fc_clear    = cmd_start | cmd_fifo_clr;
  end

  // ==========================================================================
  // Records held between queue pop and software pop
  // ==========================================================================
  int   fc_held_q;
  logic fc_fifo_taken;

  assign fc_fifo_taken = fifo_pop && (fifo_level != 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fc_held_q <= 0;
    else if (fc_clear) fc_held_q <= 0;
    else fc_held_q <= fc_held_q + int'(fq_pop != 0 || infield_ready) - int'(fc_fifo_taken);
  end

  // ==========================================================================
  // Fails since START or an accepted RESUME
  // ==========================================================================
  // The stop is due once new fails reach stop_n. The hold follows two cycles
  // after the fail and stays until the stop is cleared.
  int   fc_fails_q;
  logic fc_stop_clear;
  logic fc_stop_reached;
  logic fc_stop_due_q;
  logic fc_stop_hold_q;

  assign fc_stop_clear   = cmd_start | (cmd_resume & stopped);
  assign fc_stop_reached = stop_n != 0 && fail_valid != 0 && fc_fails_q < int'(stop_n)
                           && fc_fails_q + $countones(fail_valid) >= int'(stop_n);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_fails_q     <= 0;
      fc_stop_due_q  <= 1'b0;
      fc_stop_hold_q <= 1'b0;
    end else if (fc_stop_clear) begin
      fc_fails_q     <= 0;
      fc_stop_due_q  <= 1'b0;
      fc_stop_hold_q <= 1'b0;
    end else begin
      fc_fails_q     <= fc_fails_q + $countones(fail_valid);
      fc_stop_due_q  <= fc_stop_reached;
      fc_stop_hold_q <= fc_stop_hold_q | fc_stop_due_q;
    end
  end

  // ==========================================================================
  // Queue pops
  // ==========================================================================
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (fq_pop & ~fq_valid) == 0);

  a_pop_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fq_pop));

  a_pop_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fq_pop != 0) |-> (fc_pick >= 0 && fq_pop == (SLOTS'(1) << fc_pick)));

  a_pop_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fq_valid != 0 && !fc_clear && fc_held_q < FIFO_DEPTH) |-> (fq_pop != 0));

  a_flush :
  assert property (@(posedge clk) disable iff (!rst_n) fq_flush == fc_clear);

  a_flush_no_pop :
  assert property (@(posedge clk) disable iff (!rst_n) fq_flush |-> (fq_pop == 0));

  // ==========================================================================
  // In-field records
  // ==========================================================================
  a_infield_offered :
  assert property (@(posedge clk) disable iff (!rst_n) infield_ready |-> infield_valid);

  a_infield_yields :
  assert property (@(posedge clk) disable iff (!rst_n) infield_ready |-> (fq_valid == 0));

  a_infield_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    infield_ready |-> (!fc_clear && fc_held_q < FIFO_DEPTH));

  a_infield_served :
  assert property (@(posedge clk) disable iff (!rst_n)
    (infield_valid && fq_valid == 0 && !fc_clear && fc_held_q < FIFO_DEPTH
     && !$past(infield_ready)) |-> infield_ready);

  // ==========================================================================
  // FIFO bounds
  // ==========================================================================
  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fc_held_q <= FIFO_DEPTH);

  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fifo_level) <= FIFO_DEPTH);

  a_records_arrive :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(fifo_level) <= fc_held_q && fc_held_q - int'(fifo_level) <= PIPE_DEPTH);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_overflow);

  a_empty_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_level == 0) |-> (fifo_rdata == '0));

  a_head_marked :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_level != 0) |-> fifo_rdata[31]);

  a_level_drops_on_pop_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!fc_clear && !fc_fifo_taken) |=> fifo_level >= $past(fifo_level));

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    !fc_clear |=> (int'(fifo_level) <= int'($past(fifo_level)) + 1
                   && int'(fifo_level) >= int'($past(fifo_level)) - 1));

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) fc_clear |=> (fifo_level == 0));

  // ==========================================================================
  // Hold causes
  // ==========================================================================
  a_hold_hiwater :
  assert property (@(posedge clk) disable iff (!rst_n) (fq_hiwater != 0) |-> hold);

  a_hold_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) (log_en && fc_held_q >= FIFO_DEPTH) |-> hold);

  a_hold_lead :
  assert property (@(posedge clk) disable iff (!rst_n) (fc_lead_now >= LEAD_LIMIT) |-> hold);

  a_hold_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> hold);

  a_hold_stop_due :
  assert property (@(posedge clk) disable iff (!rst_n) fc_stop_hold_q |-> hold);

  // ==========================================================================
  // Stop on the Nth fail
  // ==========================================================================
  a_stop_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    $rose(stopped) |-> (stop_n != 0 && fc_fails_q >= int'(stop_n)));

  a_stop_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    $rose(stopped) |-> $past(fc_stop_hold_q && issue_idle));

  a_stop_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fc_stop_hold_q && issue_idle && !fc_stop_clear) |=> stopped);

  a_stop_released :
  assert property (@(posedge clk) disable iff (!rst_n)
    $fell(stopped) |-> $past(cmd_start || cmd_resume));

endmodule

bind sm_fail_cap sm_fail_cap_chk u_sm_fail_cap_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .log_en       (log_en),
    .stop_n       (stop_n),
    .cmd_start    (cmd_start),
    .cmd_resume   (cmd_resume),
    .cmd_fifo_clr (cmd_fifo_clr),
    .fail_valid   (fail_valid),
    .fq_valid     (fq_valid),
    .fq_data      (fq_data),
    .fq_pop       (fq_pop),
    .fq_flush     (fq_flush),
    .fq_hiwater   (fq_hiwater),
    .issue_tag    (issue_tag),
    .issue_idle   (issue_idle),
    .hold         (hold),
    .stopped      (stopped),
    .fifo_pop     (fifo_pop),
    .fifo_rdata   (fifo_rdata),
    .fifo_level   (fifo_level),
    .fifo_overflow(fifo_overflow),
    .infield_valid(infield_valid),
    .infield_data (infield_data),
    .infield_ready(infield_ready)
);
