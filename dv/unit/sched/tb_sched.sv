// ============================================================================
// tb_sched.sv : unit testbench of the session scheduler
// ============================================================================
module tb;

  import sched_ref_pkg::*;

`include "sm_defs.vh"
`include "sm_config.vh"

  localparam int S        = SM_SLOTS;
  localparam int R        = SM_ROMS;
  localparam int C        = SM_CANDS;
  localparam int NEVER    = -1;
  localparam int WATCHDOG = 200000;

  // ==========================================================================
  // Clock, resets and scheduler ports
  // ==========================================================================
  logic                      clk;
  longint                    cycle;

  sm_tb_clock #(
      .PERIOD    (8.0),
      .MAX_CYCLES(1_000_000)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  logic                      por_n;
  logic                      rst_n;

  logic                      parallel;
  logic [SM_TOK_W-1:0]       budget;
  logic [23:0]               wait_limit;
  logic [23:0]               hold_limit;
  logic [15:0]               qtimeout;
  logic [C*SM_WEIGHT_W-1:0]  slot_weight;
  logic [C*SM_GROUP_W-1:0]   slot_group;
  logic [C-1:0]              slot_enable;
  logic                      testmode_en;
  logic [SM_CAND_W-1:0]      testmode_slot;
  logic                      prog_fast_row;
  logic                      cmd_start;
  logic                      cmd_abort;
  logic                      loop_begin;
  logic                      sess_ack;
  logic                      sess_done;
  logic                      hold;
  logic                      seq_idle;
  wire                       seq_work;
  logic [C-1:0]              quiesce_ack;
  logic                      pwr_grant;
  logic                      te_busy = 1'b0;
  logic                      te_sess_req = 1'b0;
  logic [SM_CAND_W-1:0]      te_sess_slot = '0;
  logic                      te_sess_done = 1'b0;
  logic                      te_word_idle_q = 1'b1;
  wire                       te_word_idle;

  wire                       sess_valid;
  wire  [C-1:0]              sess_mask;
  wire                       sess_rom;
  wire  [SM_WORDS_W-1:0]     sess_words;
  wire  [SM_BIT_W-1:0]       sess_width;
  wire  [SM_FOLD_W-1:0]      sess_fold;
  wire                       loop_done;
  wire                       issue_ok;
  wire  [C-1:0]              slot_sel;
  wire  [C-1:0]              slot_test;
  wire  [C-1:0]              quiesce_req;
  wire  [C-1:0]              quiesce_mode;
  wire                       pwr_req;
  wire  [SM_TOK_W-1:0]       pwr_req_count;
  wire                       pwr_rel;
  wire  [SM_TOK_W-1:0]       pwr_rel_count;
  wire                       tokens_held;
  wire                       wait_over;
  wire  [31:0]               wait_cycles;
  wire  [C-1:0]              unsched;
  wire  [C-1:0]              qtimed;
  wire  [S-1:0]              slot_done;
  wire                       sess_two_port;
  wire                       te_grant;
  wire                       te_qtimed;
  wire                       te_hold;
  wire  [C-1:0]              slot_transparent;

  sm_sched dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .por_n        (por_n),
      .parallel     (parallel),
      .budget       (budget),
      .wait_limit   (wait_limit),
      .hold_limit   (hold_limit),
      .qtimeout     (qtimeout),
      .slot_weight  (slot_weight),
      .slot_group   (slot_group),
      .slot_enable  (slot_enable),
      .testmode_en  (testmode_en),
      .testmode_slot(testmode_slot),
      .prog_fast_row(prog_fast_row),
      .cmd_start    (cmd_start),
      .cmd_abort    (cmd_abort),
      .loop_begin   (loop_begin),
      .sess_valid   (sess_valid),
      .sess_mask    (sess_mask),
      .sess_rom     (sess_rom),
      .sess_words   (sess_words),
      .sess_width   (sess_width),
      .sess_fold    (sess_fold),
      .sess_two_port(sess_two_port),
      .sess_ack     (sess_ack),
      .sess_done    (sess_done),
      .loop_done    (loop_done),
      .issue_ok     (issue_ok),
      .hold         (hold),
      .seq_idle     (seq_idle),
      .seq_work     (seq_work),
      .slot_sel     (slot_sel),
      .slot_test    (slot_test),
      .quiesce_req  (quiesce_req),
      .quiesce_mode (quiesce_mode),
      .quiesce_ack  (quiesce_ack),
      .pwr_req      (pwr_req),
      .pwr_req_count(pwr_req_count),
      .pwr_grant    (pwr_grant),
      .pwr_rel      (pwr_rel),
      .pwr_rel_count(pwr_rel_count),
      .tokens_held  (tokens_held),
      .wait_over    (wait_over),
      .wait_cycles  (wait_cycles),
      .unsched      (unsched),
      .qtimed       (qtimed),
      .slot_done    (slot_done),
      .te_busy      (te_busy),
      .te_sess_req  (te_sess_req),
      .te_sess_slot (te_sess_slot),
      .te_sess_done (te_sess_done),
      .te_word_idle (te_word_idle),
      .te_grant     (te_grant),
      .te_qtimed    (te_qtimed),
      .te_hold      (te_hold),
      .slot_transparent(slot_transparent)
  );

  // ==========================================================================
  // Session forming on its own
  // ==========================================================================
  logic                      form_rst_n;
  logic                      form_parallel;
  logic [SM_TOK_W-1:0]       form_budget;
  logic [C*SM_WEIGHT_W-1:0]  form_weight;
  logic [C*SM_GROUP_W-1:0]   form_group;
  logic                      form_cmd_start;
  logic                      form_loop_begin;
  logic [C-1:0]              form_pending;
  logic                      form_start;
  logic                      form_cancel;
  wire                       form_done;
  wire                       form_empty;
  wire  [C-1:0]              form_mask;
  wire  [SM_FOLD_W-1:0]      form_fold;

  sm_sched_form u_form_alone (
      .clk          (clk),
      .rst_n        (form_rst_n),
      .parallel     (form_parallel),
      .budget       (form_budget),
      .slot_weight  (form_weight),
      .slot_group   (form_group),
      .prog_fast_row(1'b0),
      .cmd_start    (form_cmd_start),
      .loop_begin   (form_loop_begin),
      .loop_pending (form_pending),
      .form_start   (form_start),
      .form_cancel  (form_cancel),
      .form_done    (form_done),
      .form_empty   (form_empty),
      .form_mask    (form_mask),
      .form_fold    (form_fold)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  string                     case_name;
  int                        errors;
  int                        n_passed;
  int                        n_failed;
  function automatic void fail(string msg);
    errors++;
    $display("ERROR: [%0d] %s: %s", cycle, case_name, msg);
  endfunction

  function automatic int slot_weight_of(int m);
    return int'(slot_weight[m*SM_WEIGHT_W+:SM_WEIGHT_W]);
  endfunction

  function automatic int mask_weight(logic [C-1:0] mask);
    int sum = 0;
    for (int m = 0; m < C; m++) if (mask[m]) sum += slot_weight_of(m);
    return sum;
  endfunction

  // ==========================================================================
  // Mission-side owners
  // ==========================================================================
  int                        ack_delay   [C];
  int                        drop_delay  [C];
  int                        req_age     [C];
  int                        drop_age    [C];
  int                        timeout_drops;
  bit                        te_check_on = 1'b0;

  always @(posedge clk or negedge por_n) begin
    if (!por_n) quiesce_ack <= '0;
    else for (int m = 0; m < C; m++) begin
      if (quiesce_req[m]) begin
        if (quiesce_mode[m] !== (te_check_on ? 1'b1 : 1'b0)) begin
          fail($sformatf("slot %0d quiesce mode %b, expected %0d", m, quiesce_mode[m], te_check_on));
        end
        drop_age[m] = 0;
        if (!quiesce_ack[m] && ack_delay[m] != NEVER && req_age[m] >= ack_delay[m]) begin
          quiesce_ack[m] <= 1'b1;
        end
        req_age[m]++;
      end else begin
        if (req_age[m] > 0 && !quiesce_ack[m] && ack_delay[m] == NEVER && rst_n) begin
          timeout_drops++;
          if (req_age[m] != int'(qtimeout)) begin
            fail($sformatf("slot %0d request held %0d cycles without ack, QTIMEOUT %0d",
                           m, req_age[m], qtimeout));
          end
        end
        req_age[m] = 0;
        if (quiesce_ack[m]) begin
          if (drop_age[m] >= drop_delay[m]) quiesce_ack[m] <= 1'b0;
          else drop_age[m]++;
        end
      end
    end
  end

  // ==========================================================================
  // Power manager with a shared pool
  // ==========================================================================
  typedef struct {
    bit dut;
    int count;
    int age;
  } pm_req_t;

  pm_req_t                   pm_queue [$];
  int                        pool_size;
  int                        pool_free;
  int                        pm_latency;
  int                        dut_held;
  int                        dut_req_count;
  bit                        dut_req_seen;
  bit                        orphan_req;
  int                        dut_grants;
  int                        dut_wait;
  bit                        dut_wait_over;
  longint                    dut_req_cycles;
  longint                    orphan_cycles;
  int                        dut_requests;

  // a second requester on the same pool
  bit                        ph_on;
  int                        ph_count_min;
  int                        ph_count_max;
  int                        ph_hold_min;
  int                        ph_hold_max;
  int                        ph_gap_max;
  bit                        ph_queued;
  int                        ph_held;
  int                        ph_timer;
  int                        ph_gap;

  always @(posedge clk or negedge por_n) begin
    pwr_grant <= 1'b0;
    if (!por_n) begin
      // the power manager forgets the block's grants on por_n
      pool_free    = pool_free + dut_held;
      dut_held     = 0;
      dut_req_seen = 0;
      for (int i = pm_queue.size() - 1; i >= 0; i--) if (pm_queue[i].dut) pm_queue.delete(i);
    end else begin
      if (pwr_rel) begin
        if (int'(pwr_rel_count) != dut_held) begin
          fail($sformatf("release of %0d tokens while %0d held", pwr_rel_count, dut_held));
        end
        pool_free = pool_free + int'(pwr_rel_count);
        dut_held  = 0;
      end

      // a request left from before the run's start belongs to no session
      if (pwr_grant) orphan_req = 0;
      if (pwr_req && !pwr_grant && !orphan_req) begin
        if (!dut_req_seen) begin
          if (dut_held != 0) fail("token request while holding tokens");
          if ((quiesce_req & ~quiesce_ack) != '0) fail("token request before every member acknowledged");
          pm_queue.push_back('{dut: 1'b1, count: int'(pwr_req_count), age: 0});
          dut_req_seen  = 1;
          dut_req_count = int'(pwr_req_count);
          dut_wait      = 0;
          dut_requests++;
        end else if (int'(pwr_req_count) != dut_req_count) begin
          fail("request count changed while the request is high");
        end
        dut_wait++;
        if (dut_wait > int'(wait_limit)) dut_wait_over = 1;
      end
      if (pwr_req && !orphan_req) dut_req_cycles++;
      if (pwr_req && orphan_req) orphan_cycles++;

      // phantom requester
      if (ph_held != 0) begin
        if (ph_timer == 0) begin
          pool_free = pool_free + ph_held;
          ph_held   = 0;
          ph_queued = 0;
          ph_gap    = $urandom_range(0, ph_gap_max);
        end else begin
          ph_timer--;
        end
      end else if (ph_on && !ph_queued) begin
        if (ph_gap == 0) begin
          pm_queue.push_back('{dut: 1'b0, count: $urandom_range(ph_count_min, ph_count_max), age: 0});
          ph_queued = 1;
        end else begin
          ph_gap--;
        end
      end

      // grant in request order
      foreach (pm_queue[i]) pm_queue[i].age++;
      if (pm_queue.size() > 0 && pm_queue[0].age >= pm_latency && pm_queue[0].count <= pool_free) begin
        pool_free = pool_free - pm_queue[0].count;
        if (pm_queue[0].dut) begin
          pwr_grant        <= 1'b1;
          dut_held         = pm_queue[0].count;
          dut_req_seen     = 0;
          dut_grants++;
        end else begin
          ph_held  = pm_queue[0].count;
          ph_timer = $urandom_range(ph_hold_min, ph_hold_max);
        end
        void'(pm_queue.pop_front());
      end
      if (pool_free < 0 || pool_free > pool_size) fail($sformatf("pool at %0d", pool_free));
    end
  end

  // ==========================================================================
  // In-field engine stub and transparent-session monitor
  // ==========================================================================
  // The stub tests te_words words of te_word_len cycles each, starting a
  // word only while te_grant is high and te_hold low. The monitor checks
  // the rules of the interface specification, sections 7.2, 7.3 and 10.3.
  int                        te_slot;
  int                        te_words;
  int                        te_word_len;
  int                        te_words_done;
  int                        te_word_left;
  int                        te_abort_at;
  bit                        te_closing;     // an ABORT accepted, the session not yet ended
  int                        te_close_left;
  bit                        te_run;
  bit                        te_timed_out;
  bit                        te_ended;
  int                        te_age;
  int                        te_grant_age;
  int                        te_hold_age;
  int                        te_rel_age;
  int                        te_holds;
  int                        te_grants;
  int                        te_qtimed_pulses;
  int                        te_done_stage;
  logic [C-1:0]              te_prev_req;
  logic                      te_prev_pwr_req = 1'b0;

  // an accepted ABORT lowers the level at once
  assign te_word_idle = te_word_idle_q && !te_closing;

  always @(posedge clk) begin
    if (te_run && rst_n) begin
      te_age++;

      // session end: the pulse is sampled at stage 1, its effect at stage 2
      if (te_done_stage == 1) begin
        if (te_sess_done !== 1'b1 || te_sess_req !== 1'b1) fail("te_sess_done pulse not seen");
        te_done_stage = 2;
      end else if (te_done_stage == 2) begin
        if (quiesce_req[te_slot] !== 1'b0) fail("quiesce request still high after te_sess_done");
        if (te_grant_age >= 0 && te_rel_age < 0 && slot_weight_of(te_slot) != 0 && !pwr_rel)
          fail("tokens not released with the quiesce request at session end");
        if (te_grant !== 1'b0) fail("te_grant high after te_sess_done");
        te_ended      = 1'b1;
        te_run        = 1'b0;
        te_closing    = 1'b0;
        te_done_stage = 0;
      end else if (te_qtimed) begin
        te_qtimed_pulses++;
        te_timed_out = 1'b1;
        if (te_grant_age >= 0) fail("te_qtimed after the grant");
        te_sess_req <= 1'b0;
        te_run       = 1'b0;
        te_ended     = 1'b1;
      end else begin
        // hold limit: the hold rises once the grant has been held for HOLD_LIMIT
        // cycles, the tokens go back once the word in flight is done, and the
        // hold falls after the next grant
        if (te_grant && !te_hold) te_grant_age = (te_grant_age < 0) ? 1 : te_grant_age + 1;
        if (te_hold && te_hold_age < 0) begin
          te_holds++;
          te_hold_age = 0;
          if (hold_limit == 0) fail("te_hold with HOLD_LIMIT 0");
          else if (te_grant_age < int'(hold_limit) || te_grant_age > int'(hold_limit) + 2)
            fail($sformatf("te_hold after %0d granted cycles, HOLD_LIMIT %0d", te_grant_age, hold_limit));
        end
        if (te_hold_age >= 0) begin
          te_hold_age++;
          if (pwr_rel && te_rel_age < 0) begin
            te_rel_age = te_hold_age;
            if (te_hold_age > te_word_len + 16)
              fail($sformatf("release %0d cycles after the hold, word length %0d", te_hold_age, te_word_len));
            if (te_word_left != 0) fail("tokens released with a word in flight");
          end
          if (!te_hold) begin
            if (te_rel_age < 0) fail("te_hold fell before the tokens were released");
            if (!te_grant) fail("te_hold fell without a grant");
            te_hold_age  = -1;
            te_rel_age   = -1;
            te_grant_age = 1;
          end
        end
        if (te_hold_age >= 0 && te_rel_age >= 0 && te_grant) fail("te_grant high between release and new grant");

        // the grant needs the acknowledgement and the session's tokens
        if (te_grant) begin
          if (!(quiesce_req[te_slot] && quiesce_ack[te_slot])) fail("te_grant without an acknowledged request");
          if (dut_held != slot_weight_of(te_slot)) fail($sformatf("te_grant holding %0d tokens, weight %0d",
                                                                  dut_held, slot_weight_of(te_slot)));
        end
        // a request left over from an abandoned session is not this session's
        if (pwr_req && !te_prev_pwr_req && int'(pwr_req_count) != slot_weight_of(te_slot))
          fail($sformatf("token request of %0d, weight %0d", pwr_req_count, slot_weight_of(te_slot)));

        // the engine's words
        if (te_word_left > 0) te_word_left--;
        if (te_grant && !te_hold && !te_closing && te_word_left == 0 && te_words_done < te_words) begin
          te_word_left = te_word_len;
          te_words_done++;
        end
        if (te_closing) begin
          te_close_left--;
          if (te_close_left == 0) begin
            te_sess_done <= 1'b1;
            te_done_stage = 1;
          end
        end else if ((te_abort_at >= 0 && te_age == te_abort_at) ||
                     (te_words_done == te_words && te_word_left == 0 && te_grant)) begin
          te_sess_done <= 1'b1;
          te_done_stage = 1;
        end
      end
    end
    te_word_idle_q <= (te_word_left == 0);
    if (te_sess_done) begin
      te_sess_done <= 1'b0;
      te_sess_req  <= 1'b0;
    end

    // quiesce of a transparent session, every cycle
    if (te_check_on && rst_n) begin
      if ((quiesce_req & ~(C'(1) << te_slot)) != '0) fail($sformatf("quiesce %b besides slot %0d", quiesce_req, te_slot));
      if (quiesce_mode !== quiesce_req) fail($sformatf("quiesce mode %b for requests %b", quiesce_mode, quiesce_req));
      if (slot_transparent !== (quiesce_req & quiesce_ack))
        fail($sformatf("transparent %b, request %b, acknowledgement %b", slot_transparent, quiesce_req, quiesce_ack));
      if (slot_test !== '0) fail($sformatf("slot %b in test mode during an in-field session", slot_test));
      if (slot_sel !== '0 || issue_ok !== 1'b0 || sess_valid !== 1'b0) fail("March session during an in-field run");
      if (te_qtimed && te_prev_req[te_slot] && quiesce_req[te_slot]) fail("request still high after te_qtimed");
    end
    te_prev_req = quiesce_req;
    te_prev_pwr_req = pwr_req;
  end

  // One transparent session of slot. abort_at >= 0 ends it early with
  // te_sess_done, as an ABORT of the engine does.
  task automatic te_session(int slot, int words, int word_len, int abort_at = -1);
    int n;
    te_slot       = slot;
    te_words      = words;
    te_word_len   = word_len;
    te_words_done = 0;
    te_word_left  = 0;
    te_abort_at   = abort_at;
    te_closing    = 1'b0;
    te_close_left = 0;
    te_age        = 0;
    te_grant_age  = -1;
    te_hold_age   = -1;
    te_rel_age    = -1;
    te_timed_out  = 1'b0;
    te_ended      = 1'b0;
    te_done_stage = 0;
    @(posedge clk);
    te_sess_slot <= SM_CAND_W'(slot);
    te_sess_req  <= 1'b1;
    te_run        = 1'b1;
    n = 0;
    while (!te_ended && n < 20000) begin
      @(posedge clk);
      if (te_grant && te_grant_age == 1) te_grants++;
      n++;
    end
    if (!te_ended) fail($sformatf("in-field session of slot %0d did not end", slot));
    te_run = 1'b0;
    te_sess_req <= 1'b0;
    @(posedge clk);
    if (te_qtimed) fail("te_qtimed longer than one cycle");
  endtask

  // ==========================================================================
  // Sequencer stub
  // ==========================================================================
  typedef enum int {
    SQ_IDLE,
    SQ_LOOP,
    SQ_WAIT,
    SQ_ACK,
    SQ_RUN,
    SQ_DRAIN
  } sq_state_t;

  sched_ref                  model;
  sq_state_t                 sq_state;
  int                        loops_left;
  int                        ack_wait;
  int                        ack_wait_min;
  int                        ack_wait_max;
  int                        ops_left;
  int                        ops_min;
  int                        ops_max;
  int                        idle_count;
  bit                        sq_aborted;
  bit                        sq_finished;
  logic [C-1:0]              run_mask;
  logic [C-1:0]              never_mask;
  logic [C-1:0]              exp_rises;
  logic [C-1:0]              seen_rises;
  logic [C-1:0]              exp_done;
  logic [C-1:0]              prev_req;
  int                        sessions;
  int                        formations;
  int                        issued_ops;
  bit                        check_packing;
  int                        run_requests;
  int                        run_served;

  // Work left while the model has operations to issue. A continuous
  // assignment adds no process, so the random streams of the others stay as
  // they were. ops_left falls in the edge of the last issue, which the keeper
  // may see early, but the session holds its tokens then.
  assign seq_work = (sq_state == SQ_RUN) && (ops_left > 0) && !sq_aborted;

  // Predict the next non-empty session. Members whose owner never
  // acknowledges are dropped, and a session left empty is skipped.
  function automatic bit predict(output logic [C-1:0] mask, output int first);
    logic [C-1:0] formed;
    forever begin
      formed = C'(model.form(first));
      if (formed == '0) begin
        mask = '0;
        return 1'b0;
      end
      formations++;
      exp_rises = exp_rises | formed;
      for (int m = 0; m < C; m++) if (formed[m] && never_mask[m]) model.qtimed[m] = 1;
      mask = formed & ~never_mask;
      if (mask != '0) return 1'b1;
    end
  endfunction

  function automatic void check_session();
    logic [C-1:0] mask;
    int           first;
    int           words;
    int           width;
    bit           rom;
    if (!predict(mask, first)) begin
      fail($sformatf("session %b offered, model expects the loop to end", sess_mask));
      return;
    end
    if (sess_mask !== mask) fail($sformatf("session mask %b, model %b", sess_mask, mask));
    rom   = (first >= S);
    words = 0;
    width = 0;
    for (int m = 0; m < C; m++) begin
      if (mask[m] && m < S) begin
        if (sm_cfg_words(m) > words) words = sm_cfg_words(m);
        if (sm_cfg_width(m) + 1 > width) width = sm_cfg_width(m) + 1;
      end else if (mask[m]) begin
        if (sm_cfg_rom_words(m - S) > words) words = sm_cfg_rom_words(m - S);
      end
    end
    if (sess_rom !== rom) fail($sformatf("sess_rom %b, first member %0d", sess_rom, first));
    if (int'(sess_words) != words) fail($sformatf("session words %0d, model %0d", sess_words, words));
    begin
      bit two_port;
      two_port = 1'b0;
      for (int m = 0; m < S; m++) if (mask[m] && sm_cfg_two_port(m) != 0) two_port = 1'b1;
      if (sess_two_port !== two_port) fail($sformatf("sess_two_port %b, model %b", sess_two_port, two_port));
    end
    if (int'(sess_width) != width) fail($sformatf("session width %0d, model %0d", sess_width, width));
    if (int'(sess_fold) != (rom ? 0 : sm_cfg_fold_log2(first))) begin
      fail($sformatf("session fold %0d, first pick %0d", sess_fold, first));
    end
    if (seen_rises !== exp_rises) fail($sformatf("quiesce raised for %b, model %b", seen_rises, exp_rises));
    if (dut_held != mask_weight(mask)) begin
      fail($sformatf("session offered holding %0d tokens, its weight is %0d", dut_held, mask_weight(mask)));
    end
    exp_rises  = '0;
    seen_rises = '0;
    exp_done   = exp_done | mask;
  endfunction

  function automatic void check_loop_end();
    logic [C-1:0] mask;
    int           first;
    if (predict(mask, first)) fail($sformatf("loop ended, model expects session %b", mask));
    if (seen_rises !== exp_rises) fail($sformatf("quiesce raised for %b, model %b", seen_rises, exp_rises));
    exp_rises  = '0;
    seen_rises = '0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_state   <= SQ_IDLE;
      loop_begin <= 1'b0;
      sess_ack   <= 1'b0;
      sess_done  <= 1'b0;
      seq_idle   <= 1'b1;
      idle_count <= SM_INFLIGHT;
      prev_req   <= '0;
    end else begin
      loop_begin <= 1'b0;
      sess_ack   <= 1'b0;
      sess_done  <= 1'b0;
      seen_rises = seen_rises | (quiesce_req & ~prev_req & ~(testmode_en ? '1 : '0));
      prev_req   <= quiesce_req;

      case (sq_state)
        SQ_IDLE: begin
          if (run_served != run_requests) begin
            run_served = run_requests;
            sq_state <= SQ_LOOP;
          end
        end

        SQ_LOOP: begin
          loop_begin <= 1'b1;
          if (check_packing) model.loop_begin();
          loops_left--;
          sq_state <= SQ_WAIT;
        end

        SQ_WAIT: begin
          if (sq_aborted) begin
            sq_finished = 1;
            sq_state <= SQ_IDLE;
          end else if (sess_valid) begin
            if (check_packing) check_session();
            run_mask = sess_mask;
            ack_wait = $urandom_range(ack_wait_min, ack_wait_max);
            sq_state <= SQ_ACK;
          end else if (loop_done) begin
            if (check_packing) check_loop_end();
            if (loops_left > 0) begin
              sq_state <= SQ_LOOP;
            end else begin
              sq_finished = 1;
              sq_state <= SQ_IDLE;
            end
          end
        end

        SQ_ACK: begin
          if (!sess_valid) fail("sess_valid fell before the acknowledgement");
          if (sq_aborted) begin
            sq_finished = 1;
            sq_state <= SQ_IDLE;
          end else if (ack_wait == 0) begin
            sess_ack <= 1'b1;
            ops_left = $urandom_range(ops_min, ops_max);
            sessions++;
            sq_state <= SQ_RUN;
          end else begin
            ack_wait--;
          end
        end

        SQ_RUN: begin
          if (sq_aborted) begin
            sq_state <= SQ_DRAIN;
          end else if (ops_left == 0) begin
            sq_state <= SQ_DRAIN;
          end
        end

        SQ_DRAIN: begin
          if (seq_idle) begin
            sess_done <= 1'b1;
            sq_state <= SQ_WAIT;
          end
        end

        default: ;
      endcase

      // issue one operation per cycle while allowed
      if (sq_state == SQ_RUN && !sq_aborted && ops_left > 0 && issue_ok && !hold) begin
        ops_left--;
        issued_ops++;
        if (dut_held < mask_weight(run_mask)) begin
          fail($sformatf("issue with %0d tokens for a session of weight %0d", dut_held, mask_weight(run_mask)));
        end
        idle_count <= 0;
        seq_idle   <= 1'b0;
      end else begin
        idle_count <= idle_count + 1;
        seq_idle   <= (idle_count + 1 >= SM_INFLIGHT);
      end
    end
  end

  // ==========================================================================
  // Session monitors
  // ==========================================================================
  bit                        hold_on;
  int                        hold_rate;
  int                        hold_len_max;
  int                        hold_timer;
  int                        hold_kick;    // one hold of this length at the next edge
  int                        pause_releases;
  int                        hold_issue;
  int                        stuck_cycles;
  int                        unreleased;
  bit                        prev_idle;
  bit                        prev_hold;
  bit                        prev_issue_ok;
  bit                        prev_pwr_req;
  bit                        rel_in_hold;
  bit                        end_check;
  bit                        end_held;
  bit                        end_orphan;
  bit                        hold_gap;
  int                        grant_cycles;
  int                        limit_pauses;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold <= 1'b0;
    end else begin
      // fail-capture hold
      if (hold_timer > 0) begin
        hold_timer--;
        if (hold_timer == 0) hold <= 1'b0;
      end else if (hold_kick > 0) begin
        hold      <= 1'b1;
        hold_timer = hold_kick;
        hold_kick  = 0;
      end else if (hold_on && sq_state == SQ_RUN && $urandom_range(0, 99) < hold_rate) begin
        hold       <= 1'b1;
        hold_timer = $urandom_range(1, hold_len_max);
      end

      // Session end: release and quiesce drop in the same cycle. A grant in
      // the done cycle answers a request outstanding at an ABORT, and is
      // handed back in that cycle too.
      if (sess_done) begin
        if ((quiesce_req & run_mask) !== run_mask) fail("quiesce dropped before the session end");
        end_held   = tokens_held;
        end_orphan = pwr_grant;
      end else if (end_check) begin
        if ((quiesce_req & run_mask) != '0) fail("quiesce still raised after the session end");
        if (pwr_rel !== (end_held || end_orphan)) fail("release not in the cycle the quiesce requests fall");
        if (slot_sel != '0) fail("slot_sel still set after the session end");
      end
      end_check = sess_done;

      if (sq_state == SQ_RUN || sq_state == SQ_DRAIN) begin
        if (slot_sel !== run_mask) fail($sformatf("slot_sel %b during session %b", slot_sel, run_mask));

        // after a release in a hold the request waits for the hold to clear
        if (!hold) hold_gap = 1;
        if (pwr_req && !prev_pwr_req && rel_in_hold && !hold_gap) fail("tokens requested again during the hold");

        // a release inside the session must follow an idle, held or paused cycle
        if (pwr_rel && !sess_done) begin
          pause_releases++;
          rel_in_hold = prev_hold;
          hold_gap    = 0;
          if (!prev_idle) fail("tokens released while operations are in flight");
          if (!prev_hold && prev_issue_ok) fail("tokens released with neither a hold nor a pause");
        end

        // tokens come back once the hold clears
        if (mask_weight(run_mask) != 0 && !tokens_held && !pwr_req && !hold && sq_state == SQ_RUN &&
            !sq_aborted) begin
          stuck_cycles++;
          if (stuck_cycles == 5) fail("tokens not requested again after the pause");
        end else begin
          stuck_cycles = 0;
        end

        // a hold that outlasts the drain gives the tokens back
        if (hold && prev_hold && seq_idle && prev_idle && tokens_held && mask_weight(run_mask) != 0) begin
          unreleased++;
          if (unreleased == 3) fail("tokens kept through an idle hold");
        end else begin
          unreleased = 0;
        end

        // hold limit: issue windows per grant
        if (issue_ok && mask_weight(run_mask) != 0) begin
          hold_issue++;
          if (hold_limit != 0 && hold_issue > int'(hold_limit)) begin
            fail($sformatf("issue allowed for %0d cycles, HOLD_LIMIT %0d", hold_issue, hold_limit));
          end
        end
      end
      if (pwr_grant || sess_ack) hold_issue = 0;

      // hold limit: with no fail-capture hold, issue pauses after exactly
      // HOLD_LIMIT cycles of grant
      if (hold_limit != 0 && prev_issue_ok && !issue_ok && tokens_held && !hold && !prev_hold &&
          sq_state == SQ_RUN && ops_left > 0 && !sq_aborted && mask_weight(run_mask) != 0) begin
        limit_pauses++;
        if (grant_cycles != int'(hold_limit)) begin
          fail($sformatf("issue paused after %0d cycles of grant, HOLD_LIMIT %0d", grant_cycles,
                         hold_limit));
        end
      end
      grant_cycles = tokens_held ? grant_cycles + 1 : 0;

      prev_idle     = seq_idle;
      prev_pwr_req  = pwr_req;
      prev_hold     = hold;
      prev_issue_ok = issue_ok;

      if (issue_ok && (tokens_held !== 1'b1) && mask_weight(slot_sel) != 0) fail("issue_ok without tokens");
      if (issue_ok && mask_weight(slot_sel) > int'(budget)) fail("running weight above the budget");
    end
  end

  // ==========================================================================
  // Quiesce and token wait accounting
  // ==========================================================================
  longint                    quiesce_wait_cycles;

  longint                    stale_ack_cycles;
  int                        stale_waits;
  logic [C-1:0]              ack_past1;
  logic [C-1:0]              ack_past2;

  always @(posedge clk) begin
    if (rst_n && (sq_state != SQ_IDLE) && ((quiesce_req & ~quiesce_ack) != '0)) begin
      quiesce_wait_cycles++;
    end
    if (rst_n && (sq_state != SQ_IDLE) && ((quiesce_ack & ~quiesce_req) != '0)) begin
      stale_ack_cycles++;
    end
    // a request rising right after its acknowledgement fell
    if (rst_n && ((quiesce_req & ~prev_req & ~ack_past1 & ack_past2) != '0)) stale_waits++;
    ack_past1 <= quiesce_ack;
    ack_past2 <= ack_past1;
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic defaults();
    parallel      <= 1'b1;
    budget        <= 8'd255;
    wait_limit    <= 24'hFFFFFF;
    hold_limit    <= 24'd0;
    qtimeout      <= 16'd40;
    slot_weight   <= (C * SM_WEIGHT_W)'({S{4'd1}});
    slot_group    <= '0;
    slot_enable   <= C'({S{1'b1}});
    testmode_en   <= 1'b0;
    testmode_slot <= '0;
    prog_fast_row <= 1'b0;
    cmd_start     <= 1'b0;
    cmd_abort     <= 1'b0;
    hold_on       = 0;
    hold_kick     = 0;
    hold_rate     = 5;
    hold_len_max  = 30;
    ph_on         = 0;
    ph_count_min  = 1;
    ph_count_max  = 8;
    ph_hold_min   = 5;
    ph_hold_max   = 40;
    ph_gap_max    = 20;
    pm_latency    = 2;
    ack_wait_min  = 0;
    ack_wait_max  = 3;
    ops_min       = 3;
    ops_max       = 40;
    check_packing = 1;
    for (int m = 0; m < C; m++) begin
      ack_delay[m]  = $urandom_range(0, 6);
      drop_delay[m] = $urandom_range(0, 3);
    end
  endtask

  task automatic power_on();
    por_n       <= 1'b0;
    rst_n       <= 1'b0;
    pm_queue.delete();
    pool_size = 255;
    pool_free = 255;
    dut_held  = 0;
    ph_held   = 0;
    ph_queued = 0;
    ph_gap    = 0;
    tick(4);
    por_n <= 1'b1;
    rst_n <= 1'b1;
    tick(2);
  endtask

  task automatic set_pool(int size);
    pool_size = size;
    pool_free = size;
  endtask

  task automatic random_config(int weight_max, int groups, bit enable_some);
    logic [S*SM_WEIGHT_W-1:0] weights;
    logic [S*SM_GROUP_W-1:0]  group_ids;
    logic [S-1:0]             enables;
    for (int m = 0; m < S; m++) begin
      weights[m*SM_WEIGHT_W+:SM_WEIGHT_W] = SM_WEIGHT_W'($urandom_range(0, weight_max));
      group_ids[m*SM_GROUP_W+:SM_GROUP_W] = SM_GROUP_W'(groups == 0 ? 0 : $urandom_range(0, groups));
      enables[m] = enable_some ? ($urandom_range(0, 5) != 0) : 1'b1;
    end
    if (enables == '0) enables[$urandom_range(0, S - 1)] = 1'b1;
    slot_weight <= (C * SM_WEIGHT_W)'(weights);
    slot_group  <= (C * SM_GROUP_W)'(group_ids);
    slot_enable <= C'(enables);
  endtask

  // Random weights, groups and enables of the ROM candidates. With rom_only
  // the RAM slots are disabled and at least one ROM is enabled.
  task automatic random_roms(int weight_max, int groups, bit rom_only);
    int pick;
    pick = S + $urandom_range(0, R - 1);
    for (int m = S; m < C; m++) begin
      slot_weight[m*SM_WEIGHT_W+:SM_WEIGHT_W] <= SM_WEIGHT_W'($urandom_range(0, weight_max));
      slot_group[m*SM_GROUP_W+:SM_GROUP_W]    <= SM_GROUP_W'(groups == 0 ? 0 : $urandom_range(0, groups));
      slot_enable[m] <= (m == pick) || ($urandom_range(0, 3) != 0);
    end
    if (rom_only) slot_enable[S-1:0] <= '0;
  endtask

  // copy the programmed configuration into the model
  task automatic load_model();
    model.budget    = int'(budget);
    model.parallel  = parallel;
    model.fast_row  = prog_fast_row;
    model.cands     = C;
    model.rom_from  = S;
    for (int m = 0; m < C; m++) begin
      model.weight[m] = int'(slot_weight[m*SM_WEIGHT_W+:SM_WEIGHT_W]);
      model.group[m]  = int'(slot_group[m*SM_GROUP_W+:SM_GROUP_W]);
      model.fold[m]   = (m < S) ? sm_cfg_fold_log2(m) : 0;
      model.enable[m] = slot_enable[m];
    end
  endtask

  task automatic start_run(int loops);
    tick();
    for (int m = 0; m < C; m++) never_mask[m] = (ack_delay[m] == NEVER);
    load_model();
    model.start();
    exp_rises        = '0;
    seen_rises       = '0;
    exp_done         = '0;
    dut_wait_over    = 0;
    dut_req_cycles   = 0;
    orphan_cycles    = 0;
    dut_requests     = 0;
    formations       = 0;
    sessions         = 0;
    quiesce_wait_cycles = 0;
    stale_ack_cycles = 0;
    sq_aborted       = 0;
    sq_finished      = 0;
    loops_left       = loops;
    orphan_req       = pwr_req;
    cmd_start <= 1'b1;
    tick();
    cmd_start <= 1'b0;
    run_requests++;
  endtask

  task automatic wait_run(int limit = WATCHDOG);
    int n = 0;
    while (!sq_finished && n < limit) begin
      tick();
      n++;
    end
    if (!sq_finished) fail($sformatf("run did not finish within %0d cycles", limit));
  endtask

  task automatic abort_run();
    cmd_abort <= 1'b1;
    tick();
    cmd_abort  <= 1'b0;
    sq_aborted = 1;
  endtask

  // nothing held, nothing raised and the pool whole again
  task automatic check_settled(int limit = 2000);
    int n = 0;
    ph_on = 0;
    while ((pwr_req || tokens_held || quiesce_req != '0 || quiesce_ack != '0 || ph_held != 0 ||
            ph_queued || pool_free != pool_size) && n < limit) begin
      tick();
      n++;
    end
    if (pwr_req || tokens_held) fail("tokens still requested or held");
    if (quiesce_req != '0) fail($sformatf("quiesce still raised %b", quiesce_req));
    if (quiesce_ack != '0) fail($sformatf("owners still acknowledge %b", quiesce_ack));
    if (pool_free != pool_size) fail($sformatf("pool has %0d of %0d tokens", pool_free, pool_size));
    if (slot_test != '0) fail($sformatf("slots still in test mode %b", slot_test));
  endtask

  task automatic check_run_status();
    logic [C-1:0] exp_unsched;
    logic [C-1:0] exp_qtimed;
    longint       low;
    longint       high;
    for (int m = 0; m < C; m++) begin
      exp_unsched[m] = model.unsched[m];
      exp_qtimed[m]  = model.qtimed[m];
    end
    if (unsched !== exp_unsched) fail($sformatf("UNSCHED %b, model %b", unsched, exp_unsched));
    if (qtimed !== exp_qtimed) fail($sformatf("QTIMED %b, model %b", qtimed, exp_qtimed));
    if (slot_done !== exp_done[S-1:0]) fail($sformatf("SLOT_DONE %b, sessions ran %b", slot_done, exp_done));
    if (wait_over !== dut_wait_over) fail($sformatf("WAIT_OVER %b, power manager saw %b", wait_over, dut_wait_over));

    // Each formation may add up to 6 cycles of quiesce setup and each request
    // 2. A session may also wait for an earlier acknowledgement to fall, or
    // behind a request left from an aborted run.
    low  = dut_req_cycles;
    high = dut_req_cycles + orphan_cycles + quiesce_wait_cycles + stale_ack_cycles +
           6 * formations + 2 * dut_requests + 2 * sessions;
    if (longint'(wait_cycles) < low || longint'(wait_cycles) > high) begin
      fail($sformatf("WAIT_CYC %0d outside %0d..%0d", wait_cycles, low, high));
    end
  endtask

  // one run, its status against the model, and the block and pool at rest
  task automatic checked_run(int loops, int limit = WATCHDOG);
    start_run(loops);
    wait_run(limit);
    check_run_status();
    check_settled();
  endtask

  task automatic begin_case(string name);
    case_name = name;
    errors    = 0;
    $display("---- %s", name);
  endtask

  task automatic end_case();
    $display("     %0d formations, %0d operations, %0d pause releases, %0d timeouts",
             model.n_forms, issued_ops, pause_releases, timeout_drops);
    if (errors == 0) begin
      n_passed++;
      $display("PASS %s", case_name);
    end else begin
      n_failed++;
      $display("FAIL %s (%0d errors)", case_name, errors);
    end
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  task automatic case_packing();
    int budget_skips0;
    begin_case("packing under budget");
    budget_skips0 = model.n_budget_skips;
    for (int iter = 0; iter < 12; iter++) begin
      defaults();
      random_config(6, 0, 1'b1);
      budget    <= 8'($urandom_range(6, 30));
      checked_run($urandom_range(1, 3));
    end
    if (model.n_budget_skips == budget_skips0) fail("no memory was ever left out for budget");
    end_case();
  endtask

  task automatic case_groups();
    int group_skips0;
    begin_case("weights and exclusion groups");
    group_skips0 = model.n_group_skips;
    for (int iter = 0; iter < 12; iter++) begin
      defaults();
      random_config(15, 4, 1'b1);
      budget    <= 8'($urandom_range(15, 80));
      checked_run($urandom_range(1, 2));
    end
    if (model.n_group_skips == group_skips0) fail("no exclusion group ever applied");
    end_case();
  endtask

  task automatic case_fold();
    int fold_skips0;
    begin_case("fast-row fold rule");
    fold_skips0 = model.n_fold_skips;
    for (int iter = 0; iter < 8; iter++) begin
      defaults();
      random_config(4, 2, 1'b1);
      prog_fast_row <= 1'b1;
      budget        <= 8'($urandom_range(10, 60));
      checked_run(2);
    end
    if (model.n_fold_skips == fold_skips0) fail("the fold rule never excluded a memory");
    end_case();
  endtask

  // Session forming at its own ports: no result before a request, neither in
  // reset nor after it, and then every session of a loop as the model forms it
  task automatic case_form_ports();
    sched_ref     form_model;
    int           first;
    logic [C-1:0] expected;
    int           waited;
    begin_case("forming at its own ports");
    form_model = new();
    for (int iter = 0; iter < 6; iter++) begin
      form_parallel   <= 1'(iter != 5);
      form_budget     <= 8'($urandom_range(6, 30));
      form_cmd_start  <= 1'b0;
      form_loop_begin <= 1'b0;
      form_pending    <= '0;
      form_start      <= 1'b0;
      form_cancel     <= 1'b0;
      for (int m = 0; m < S; m++) begin
        form_weight[m*SM_WEIGHT_W+:SM_WEIGHT_W] <= 4'($urandom_range(1, 6));
        form_group[m*SM_GROUP_W+:SM_GROUP_W]    <= 4'($urandom_range(0, 3));
      end
      form_rst_n <= 1'b0;
      repeat (3) begin
        @(posedge clk);
        if (form_done !== 1'b0) fail("form_done high during reset");
      end
      form_rst_n <= 1'b1;
      repeat ($urandom_range(2, 30)) begin
        @(posedge clk);
        if (form_done !== 1'b0) fail("form_done high after reset without a request");
      end

      // a start and a loop pass without a request still form nothing
      form_cmd_start <= 1'b1;
      @(posedge clk);
      form_cmd_start  <= 1'b0;
      form_loop_begin <= 1'b1;
      form_pending    <= C'(16'($urandom) | 16'h0001);
      @(posedge clk);
      form_loop_begin <= 1'b0;
      repeat (20) begin
        @(posedge clk);
        if (form_done !== 1'b0) fail("form_done high without form_start");
      end

      form_model.budget   = int'(form_budget);
      form_model.parallel = form_parallel;
      form_model.fast_row = 1'b0;
      form_model.cands    = C;
      form_model.rom_from = S;
      for (int m = 0; m < S; m++) begin
        form_model.weight[m] = int'(form_weight[m*SM_WEIGHT_W+:SM_WEIGHT_W]);
        form_model.group[m]  = int'(form_group[m*SM_GROUP_W+:SM_GROUP_W]);
        form_model.fold[m]   = sm_cfg_fold_log2(m);
        form_model.enable[m] = form_pending[m];
      end
      form_model.start();
      form_model.loop_begin();

      for (int n = 0; n <= S; n++) begin
        expected = C'(form_model.form(first));
        form_start <= 1'b1;
        @(posedge clk);
        form_start <= 1'b0;
        waited = 0;
        while (form_done !== 1'b1 && waited < 64) begin
          @(posedge clk);
          waited++;
        end
        if (form_done !== 1'b1) begin
          fail("no result within 64 cycles of form_start");
          break;
        end
        if (form_empty !== (expected == '0))
          fail($sformatf("form_empty %0b, model formed %04h", form_empty, expected));
        if (!form_empty && form_mask !== expected)
          fail($sformatf("session %0d: formed %04h, model %04h", n, form_mask, expected));
        @(posedge clk);
        if (form_done !== 1'b0) fail("form_done longer than one cycle");
        if (expected == '0) break;
      end
    end
    end_case();
  endtask

  // Transparent sessions of single memories requested by the in-field engine
  task automatic case_transparent();
    int slot;
    int holds0;
    int pulses0;
    begin_case("transparent sessions");
    defaults();
    check_packing = 0;
    te_check_on   = 1'b1;
    te_busy      <= 1'b1;
    tick(2);

    // plain sessions, random weights and owners
    for (int iter = 0; iter < 10; iter++) begin
      slot = $urandom_range(0, S - 1);
      slot_weight[slot*SM_WEIGHT_W+:SM_WEIGHT_W] <= 4'($urandom_range(0, 9));
      ack_delay[slot]  = $urandom_range(0, 8);
      drop_delay[slot] = $urandom_range(0, 6);
      te_session(slot, $urandom_range(1, 12), $urandom_range(2, 8));
      if (te_timed_out) fail($sformatf("slot %0d timed out with an acknowledging owner", slot));
      else if (te_words_done != te_words) fail($sformatf("%0d of %0d words done", te_words_done, te_words));
      tick($urandom_range(0, 4));
    end

    // hold limit with another requester on the pool
    holds0 = te_holds;
    ph_on        = 1;
    ph_count_min = 1;
    ph_count_max = 6;
    set_pool(12);
    for (int iter = 0; iter < 4; iter++) begin
      slot = $urandom_range(0, S - 1);
      slot_weight[slot*SM_WEIGHT_W+:SM_WEIGHT_W] <= 4'($urandom_range(1, 6));
      hold_limit <= 24'($urandom_range(15, 40));
      te_session(slot, 40, $urandom_range(3, 9));
      if (te_words_done != te_words) fail($sformatf("%0d of %0d words done", te_words_done, te_words));
    end
    if (te_holds == holds0) fail("the hold limit never paused a transparent session");
    hold_limit <= 24'd0;
    wait (ph_held == 0 && !ph_queued);
    ph_on = 0;
    tick(2);
    set_pool(255);

    // an owner that never acknowledges
    pulses0 = te_qtimed_pulses;
    qtimeout <= 16'd30;
    for (int iter = 0; iter < 3; iter++) begin
      slot = $urandom_range(0, S - 1);
      ack_delay[slot] = NEVER;
      te_session(slot, 4, 3);
      if (!te_timed_out) fail($sformatf("slot %0d not dropped on the quiesce timeout", slot));
      ack_delay[slot] = $urandom_range(0, 4);
      tick($urandom_range(0, 3));
    end
    if (te_qtimed_pulses != pulses0 + 3) fail($sformatf("%0d te_qtimed pulses for 3 timeouts",
                                                         te_qtimed_pulses - pulses0));

    // sessions ended by the engine before or after the grant
    ph_on        = 1;
    ph_count_min = 4;
    ph_count_max = 10;
    set_pool(12);
    for (int iter = 0; iter < 12; iter++) begin
      slot = $urandom_range(0, S - 1);
      slot_weight[slot*SM_WEIGHT_W+:SM_WEIGHT_W] <= 4'($urandom_range(1, 8));
      te_session(slot, 50, 4, $urandom_range(0, 40));
    end

    // a session that ends in the first cycle of its request, then another
    te_session(5, 50, 4, 1);
    te_session(9, 50, 4, 8);
    wait (ph_held == 0 && !ph_queued);
    ph_on = 0;
    while (orphan_req || pwr_req) tick();
    tick(4);
    set_pool(255);
    if (dut_held != 0 || tokens_held) fail("tokens held after the in-field sessions");
    te_check_on = 1'b0;

    // the test-mode request waits while an in-field run is busy
    testmode_slot <= 4'd3;
    testmode_en   <= 1'b1;
    tick(20);
    if (quiesce_req !== '0) fail($sformatf("test-mode request %b while the in-field run is busy", quiesce_req));
    te_busy <= 1'b0;
    tick(20);
    if (quiesce_req !== 16'h0008) fail($sformatf("test-mode request %b after the in-field run", quiesce_req));
    testmode_en <= 1'b0;
    tick(20);
    end_case();
  endtask

  // rr carries over from one loop pass to the next and restarts at START
  task automatic case_round_robin();
    begin_case("round robin across loop passes");
    for (int iter = 0; iter < 12; iter++) begin
      defaults();
      random_config(8, 0, 1'b0);
      budget <= 8'($urandom_range(8, 20));
      checked_run(3);
    end
    end_case();
  endtask

  task automatic case_sequential();
    begin_case("sequential mode");
    for (int iter = 0; iter < 4; iter++) begin
      defaults();
      random_config(15, 3, 1'b1);
      parallel <= 1'b0;
      budget   <= 8'($urandom_range(5, 20));
      checked_run(2);
    end
    end_case();
  endtask

  task automatic case_qtimeout();
    int drops0;
    begin_case("quiesce timeout with the others going on");
    drops0 = timeout_drops;
    for (int iter = 0; iter < 6; iter++) begin
      defaults();
      random_config(3, 0, 1'b0);
      budget   <= 8'($urandom_range(10, 40));
      qtimeout <= 16'($urandom_range(20, 60));
      for (int m = 0; m < S; m++) ack_delay[m] = $urandom_range(0, 9);
      for (int k = 0; k < 3; k++) ack_delay[$urandom_range(0, S - 1)] = NEVER;
      start_run(2);
      wait_run();
      check_run_status();
      if (qtimed == '0) fail("no memory reported in QTIMED");
      check_settled();
    end
    if (timeout_drops == drops0) fail("no request timed out");
    end_case();
  endtask

  task automatic case_stale_ack();
    int waits0;
    begin_case("acknowledgement still high at the next request");
    // the owners drop their acknowledgement late, so a memory formed again
    // in the next loop must wait for it before its request rises
    waits0 = stale_waits;
    defaults();
    slot_enable   <= 16'h000C;
    parallel      <= 1'b0;
    qtimeout      <= 16'd150;
    drop_delay[2] = 90;
    drop_delay[3] = 90;
    checked_run(3);
    if (stale_waits == waits0) fail("no request met a high acknowledgement");

    // an acknowledgement that outlasts QTIMEOUT drops the memory
    defaults();
    check_packing = 0;
    slot_enable   <= 16'h000C;
    parallel      <= 1'b0;
    qtimeout      <= 16'd40;
    drop_delay[2] = 300;
    drop_delay[3] = 0;
    start_run(2);
    wait_run();
    if (qtimed !== 16'h0004) fail($sformatf("QTIMED %b, expected slot 2 only", qtimed));
    if (slot_done !== 16'h000C) fail($sformatf("SLOT_DONE %b, expected slots 2 and 3", slot_done));
    check_settled();
    end_case();
  endtask

  task automatic case_unsched();
    int heavy;
    begin_case("unschedulable memories");
    for (int iter = 0; iter < 4; iter++) begin
      defaults();
      random_config(15, 0, 1'b1);
      budget <= 8'($urandom_range(4, 12));
      // one enabled memory is always heavier than any budget drawn here
      heavy = $urandom_range(0, S - 1);
      slot_weight[heavy*SM_WEIGHT_W+:SM_WEIGHT_W] <= SM_WEIGHT_W'(15);
      slot_enable[heavy] <= 1'b1;
      start_run(2);
      wait_run();
      check_run_status();
      if (!unsched[heavy]) fail($sformatf("memory %0d over budget not reported in UNSCHED", heavy));
      check_settled();
    end
    // a run where nothing can be scheduled ends its loops at once
    defaults();
    slot_weight <= {S{4'd9}};
    budget      <= 8'd8;
    start_run(2);
    wait_run(500);
    check_run_status();
    if (sessions != 0) fail("a session ran with every memory over budget");
    check_settled();
    end_case();
  endtask

  task automatic case_token_delays();
    begin_case("token delays on a shared pool");
    for (int iter = 0; iter < 6; iter++) begin
      defaults();
      random_config(6, 2, 1'b1);
      budget       <= 8'd30;
      set_pool(40);
      pm_latency   = $urandom_range(1, 12);
      ph_on        = 1;
      ph_count_max = 30;
      checked_run(2);
    end
    end_case();
  endtask

  task automatic case_hold();
    int releases0;
    begin_case("hold release and re-request");
    releases0 = pause_releases;
    for (int iter = 0; iter < 6; iter++) begin
      defaults();
      random_config(5, 0, 1'b1);
      budget       <= 8'd20;
      set_pool(30);
      pm_latency   = $urandom_range(1, 6);
      ph_on        = (iter % 2 == 1);
      hold_on      = 1;
      hold_rate    = 4;
      hold_len_max = 40;
      ops_min      = 40;
      ops_max      = 150;
      checked_run(1);
    end
    hold_on = 0;
    if (pause_releases == releases0) fail("no hold ever released the tokens");
    end_case();
  endtask

  task automatic case_hold_limit();
    int releases0;
    int pauses0;
    begin_case("HOLD_LIMIT pause, release and re-request");
    releases0 = pause_releases;
    pauses0   = limit_pauses;
    for (int iter = 0; iter < 4; iter++) begin
      defaults();
      random_config(5, 0, 1'b1);
      budget     <= 8'd25;
      hold_limit <= 24'($urandom_range(15, 40));
      set_pool(40);
      ph_on      = 1;
      pm_latency = $urandom_range(1, 4);
      ops_min    = 60;
      ops_max    = 200;
      checked_run(1);
    end
    if (pause_releases == releases0) fail("the hold limit never released the tokens");
    if (limit_pauses == pauses0) fail("no pause was timed against HOLD_LIMIT");
    end_case();
  endtask

  task automatic case_wait_limit();
    begin_case("WAIT_LIMIT report");
    // long waits behind the other requester
    defaults();
    random_config(4, 0, 1'b0);
    budget       <= 8'd8;
    wait_limit   <= 24'd20;
    set_pool(20);
    ph_on        = 1;
    ph_count_min = 20;
    ph_count_max = 20;
    ph_hold_min  = 60;
    ph_hold_max  = 80;
    ph_gap_max   = 2;
    start_run(2);
    wait_run();
    check_run_status();
    if (!wait_over) fail("WAIT_OVER not set after long waits");
    check_settled();

    // exact boundary: a grant after WAIT_LIMIT waiting cycles is not over
    for (int lim = 4; lim <= 6; lim++) begin
      defaults();
      slot_enable <= 16'h0001;
      wait_limit  <= 24'd5;
      pm_latency  = lim;
      start_run(1);
      wait_run();
      check_run_status();
      if (wait_over !== (lim > 5)) fail($sformatf("WAIT_OVER %b with grant latency %0d", wait_over, lim));
      check_settled();
    end
    defaults();
    slot_enable <= 16'h0001;
    wait_limit  <= 24'd5;
    pm_latency  = 8;
    start_run(1);
    wait_run();
    check_run_status();
    if (wait_over !== 1'b1) fail("WAIT_OVER not set with grant latency 8");
    check_settled();
    end_case();
  endtask

  task automatic case_reset_held();
    int n;
    int held;
    begin_case("core reset with tokens held");
    defaults();
    random_config(5, 0, 1'b0);
    budget  <= 8'd20;
    ops_min = 400;
    ops_max = 400;
    start_run(1);
    n = 0;
    while (!(sq_state == SQ_RUN && tokens_held) && n < 5000) begin
      tick();
      n++;
    end
    if (!tokens_held) fail("no tokens held before the reset");
    held = dut_held;
    rst_n <= 1'b0;
    tick();
    if (quiesce_req != '0) fail("quiesce requests still raised in reset");
    n = 0;
    while (!pwr_rel && n < 20) begin
      tick();
      n++;
    end
    if (!pwr_rel) fail("no release after the core reset");
    else if (n > 8) fail($sformatf("release %0d cycles after the core reset", n));
    else if (int'(pwr_rel_count) != held) fail("release count differs from the grant");
    tick(4);
    rst_n <= 1'b1;
    check_settled();
    end_case();
  endtask

  task automatic case_reset_request();
    int n;
    begin_case("core reset with a request outstanding");
    defaults();
    slot_enable  <= 16'h00F0;
    budget       <= 8'd20;
    set_pool(20);
    ph_on        = 1;
    ph_count_min = 20;
    ph_count_max = 20;
    ph_hold_min  = 150;
    ph_hold_max  = 150;
    ph_gap_max   = 0;
    pm_latency   = 1;
    tick(3);
    start_run(1);
    n = 0;
    while (!pwr_req && n < 2000) begin
      tick();
      n++;
    end
    if (!pwr_req) fail("no request before the reset");
    if (ph_held == 0) fail("the other requester does not hold the pool");
    rst_n <= 1'b0;
    tick(6);
    rst_n <= 1'b1;
    ph_on = 0;
    n = 0;
    while (!pwr_grant && n < 400) begin
      if (!pwr_req) fail("request dropped before its grant");
      tick();
      n++;
    end
    if (!pwr_grant) fail("outstanding request never granted");
    tick();
    if (!pwr_rel) fail("grant after the reset not released in the next cycle");
    check_settled();
    end_case();
  endtask

  task automatic case_abort();
    int n;
    begin_case("abort");

    // during the quiesce wait
    defaults();
    for (int m = 0; m < S; m++) ack_delay[m] = 25;
    qtimeout <= 16'd100;
    start_run(1);
    n = 0;
    while (quiesce_req == '0 && n < 500) begin
      tick();
      n++;
    end
    tick(3);
    abort_run();
    wait_run(2000);
    check_settled();

    // with a token request outstanding
    defaults();
    slot_enable  <= 16'h0F00;
    budget       <= 8'd20;
    set_pool(20);
    ph_on        = 1;
    ph_count_min = 20;
    ph_count_max = 20;
    ph_hold_min  = 100;
    ph_hold_max  = 100;
    ph_gap_max   = 0;
    tick(3);
    start_run(1);
    n = 0;
    while (!pwr_req && n < 2000) begin
      tick();
      n++;
    end
    if (!pwr_req) fail("no request before the abort");
    abort_run();
    wait_run(2000);
    ph_on = 0;
    n = 0;
    while (!pwr_grant && n < 400) begin
      if (!pwr_req) fail("request dropped before its grant after abort");
      tick();
      n++;
    end
    tick();
    if (!pwr_rel) fail("grant after abort not released in the next cycle");
    check_settled();

    // a new run starts while the aborted request still waits; its grant is
    // returned and the new session asks again with its own weight
    defaults();
    slot_enable  <= 16'h0F00;
    budget       <= 8'd20;
    set_pool(20);
    ph_on        = 1;
    ph_count_min = 20;
    ph_count_max = 20;
    ph_hold_min  = 300;
    ph_hold_max  = 300;
    ph_gap_max   = 0;
    tick(3);
    start_run(1);
    n = 0;
    while (!pwr_req && n < 2000) begin
      tick();
      n++;
    end
    abort_run();
    wait_run(2000);
    ph_on = 0;
    defaults();
    slot_enable <= 16'h000F;
    slot_weight <= {S{4'd2}};
    budget      <= 8'd20;
    start_run(1);
    if (!orphan_req) fail("aborted request not outstanding at the new start");
    n = 0;
    while (orphan_req && n < 400) begin
      tick();
      n++;
    end
    if (sq_state != SQ_WAIT || dut.sch_state_q != dut.ST_TOKEN) fail("new session not waiting for tokens at the old grant");
    n = 0;
    while (!(pwr_req && !orphan_req) && n < 400) begin
      tick();
      n++;
    end
    if (pwr_req_count != 8'd8) fail($sformatf("new session requests %0d tokens", pwr_req_count));
    wait_run();
    check_run_status();
    if (slot_done != 16'h000F) fail("run after the aborted request did not complete");
    check_settled();

    // while the session is offered
    defaults();
    ack_wait_min = 30;
    ack_wait_max = 30;
    start_run(1);
    n = 0;
    while (!sess_valid && n < 2000) begin
      tick();
      n++;
    end
    tick(2);
    if (sq_state != SQ_ACK) fail("session already acknowledged");
    abort_run();
    wait_run(2000);
    check_settled(200);

    // during a session
    defaults();
    ops_min = 300;
    ops_max = 300;
    start_run(2);
    n = 0;
    while (!(sq_state == SQ_RUN && issue_ok) && n < 2000) begin
      tick();
      n++;
    end
    tick(20);
    abort_run();
    wait_run(2000);
    if (slot_done != '0) fail($sformatf("SLOT_DONE %b after the only session was aborted", slot_done));
    check_settled(200);

    // in the cycle of the session's done pulse, after its last operation,
    // which the sequencer counts as a completed session
    defaults();
    slot_enable <= 16'h0010;
    ops_min = 20;
    ops_max = 20;
    start_run(1);
    n = 0;
    do begin
      tick();
      n++;
    end while (!(sq_state == SQ_DRAIN && seq_idle) && n < 2000);
    abort_run();
    wait_run(2000);
    if (slot_done != 16'h0010) fail($sformatf("SLOT_DONE %b after an abort at the session's end", slot_done));
    check_settled(200);

    // a normal run after the aborts
    defaults();
    random_config(4, 2, 1'b1);
    budget <= 8'd12;
    checked_run(2);
    end_case();
  endtask

  // ==========================================================================
  // ABORT around the request after a release
  // ==========================================================================
  // One session of slot 4 with fixed delays, so that each run repeats the
  // cycles of the first up to its ABORT. The tokens are released by a
  // HOLD_LIMIT pause or by a hold of 12 cycles raised 10 cycles after issue
  // begins. Cycles are counted in clock edges from START, and signals are
  // sampled just after each edge. The ABORT is taken in cycle abort_at, as
  // cmd_abort is in the cycle its write completes, and the sequencer stub
  // shows work in that cycle as the sequencer does.
  typedef struct {
    int rel;            // first release before the session end
    int rereq;          // first request after that release
    int late;           // requests rising after the ABORT's cycle
    int grant;          // first grant after rereq
    int hand_backs;     // releases in the cycle after a grant
    int hand_back;      // cycle of the first of them
    int quiesce_fall;
    bit req_q;
    bit grant_q;
    bit raised;
  } ar_seen_t;

  function automatic void ar_clear(output ar_seen_t seen);
    seen.rel          = -1;
    seen.rereq        = -1;
    seen.late         = 0;
    seen.grant        = -1;
    seen.hand_backs   = 0;
    seen.hand_back    = -1;
    seen.quiesce_fall = -1;
    seen.req_q        = 1'b0;
    seen.grant_q      = 1'b0;
    seen.raised       = 1'b0;
  endfunction

  // one cycle n of slot 4, sampled just after its edge
  function automatic void ar_sample(inout ar_seen_t seen, input int n, input int abort_at);
    if (pwr_req && !seen.req_q) begin
      if (abort_at >= 0 && n > abort_at) seen.late++;
      if (seen.rel >= 0 && seen.rereq < 0) seen.rereq = n;
    end
    if (pwr_grant && seen.rereq >= 0 && seen.grant < 0) seen.grant = n;
    if (pwr_rel && seen.grant_q) begin
      seen.hand_backs++;
      if (seen.hand_back < 0) seen.hand_back = n;
    end
    if (pwr_rel && seen.rel < 0 && quiesce_req[4]) seen.rel = n;
    if (quiesce_req[4]) seen.raised = 1'b1;
    else if (seen.raised && seen.quiesce_fall < 0) seen.quiesce_fall = n;
    seen.req_q   = pwr_req;
    seen.grant_q = pwr_grant;
  endfunction

  task automatic abort_rerequest_run(input bit use_hold, input int abort_at, output ar_seen_t seen);
    int n;
    int issue_at;

    defaults();
    slot_enable   <= C'(16'h0010);
    ack_delay[4]  = 2;
    drop_delay[4] = 0;
    pm_latency    = 3;
    ack_wait_min  = 1;
    ack_wait_max  = 1;
    ops_min       = 200;
    ops_max       = 200;
    hold_limit    <= use_hold ? 24'd0 : 24'd20;
    ar_clear(seen);
    issue_at = -1;
    start_run(1);

    n = 0;
    while (!sq_finished && n < 5000) begin
      @(posedge clk);
      #1;
      n++;
      ar_sample(seen, n, abort_at);
      if (issue_ok && issue_at < 0) issue_at = n;

      if (use_hold && issue_at >= 0 && n == issue_at + 10) hold_kick = 12;
      if (n == abort_at) begin
        cmd_abort = 1'b1;
      end else if (abort_at >= 0 && n == abort_at + 1) begin
        cmd_abort  = 1'b0;
        sq_aborted = 1;
      end
    end
    if (!sq_finished) fail($sformatf("run with ABORT in cycle %0d did not finish", abort_at));
    check_settled(200);
  endtask

  task automatic case_abort_rerequest();
    begin_case("abort around the request after a release");
    for (int use_hold = 0; use_hold < 2; use_hold++) begin
      string    kind;
      ar_seen_t ref_seen;
      ar_seen_t seen;

      kind = use_hold ? "hold" : "HOLD_LIMIT";
      abort_rerequest_run(use_hold, -1, ref_seen);
      $display("     %s: release in cycle %0d, request %0d, grant %0d", kind, ref_seen.rel, ref_seen.rereq,
               ref_seen.grant);
      if (ref_seen.rel < 0 || ref_seen.rereq < 0 || ref_seen.grant < 0)
        fail($sformatf("%s: no release and new request", kind));
      if (!use_hold && ref_seen.rereq != ref_seen.rel + 1)
        fail($sformatf("%s: request in cycle %0d after the release in %0d", kind, ref_seen.rereq, ref_seen.rel));
      if (ref_seen.hand_backs != 0) fail($sformatf("%s: grant handed back without ABORT", kind));

      // ABORT from 3 cycles before the new request to the cycle of its
      // grant. No request rises after the ABORT's cycle, and a request
      // outstanding in that cycle is granted and released in the next cycle.
      for (int k = -3; k <= ref_seen.grant - ref_seen.rereq; k++) begin
        int  abort_at;
        bit  outstanding;
        abort_at    = ref_seen.rereq + k;
        outstanding = (k >= 0);
        abort_rerequest_run(use_hold, abort_at, seen);
        if (seen.late != 0)
          fail($sformatf("%s, ABORT %0d cycles from the request: %0d requests after the ABORT", kind, k,
                         seen.late));
        if (outstanding && (seen.hand_backs != 1 || seen.grant != ref_seen.grant ||
                            seen.hand_back != ref_seen.grant + 1))
          fail($sformatf("%s, ABORT %0d cycles from the request: grant in cycle %0d, %0d releases after a grant, first in %0d",
                         kind, k, seen.grant, seen.hand_backs, seen.hand_back));
        if (!outstanding && seen.hand_backs != 0)
          fail($sformatf("%s, ABORT %0d cycles from the request: %0d grants handed back", kind, k,
                         seen.hand_backs));
        if (seen.quiesce_fall < 0)
          fail($sformatf("%s, ABORT %0d cycles from the request: quiesce request never fell", kind, k));
      end
    end
    end_case();
  endtask

  // a checked run whose START clears QTIMED
  // ==========================================================================
  // In-field ABORT around the request after a release
  // ==========================================================================
  // One transparent session of slot 4 with fixed delays, paused by a
  // HOLD_LIMIT of 20, so that each run repeats the cycles of the first up to
  // its ABORT. The engine stub gives an accepted ABORT as the engine does:
  // word-idle low from the ABORT's cycle to the session end, which comes 6
  // cycles later, and no word taken after it. Cycles are counted as in
  // abort_rerequest_run.
  task automatic te_abort_rerequest_run(input int abort_at, output ar_seen_t seen);
    int n;

    defaults();
    check_packing = 0;
    te_check_on   = 1'b1;
    te_busy      <= 1'b1;
    slot_weight[4*SM_WEIGHT_W+:SM_WEIGHT_W] <= 4'd2;
    ack_delay[4]  = 2;
    drop_delay[4] = 0;
    pm_latency    = 3;
    hold_limit   <= 24'd20;
    tick(2);
    ar_clear(seen);

    fork
      te_session(4, 40, 3);
      begin
        n = 0;
        do begin
          @(posedge clk);
          #1;
          n++;
          ar_sample(seen, n, abort_at);
          if (n == abort_at) begin
            te_closing    = 1'b1;
            te_close_left = 6;
          end
        end while (!te_ended && n < 5000);
      end
    join
    if (te_timed_out) fail("slot 4 timed out with an acknowledging owner");
    check_settled(200);
    te_check_on = 1'b0;
    te_busy    <= 1'b0;
    tick(2);
  endtask

  task automatic case_te_abort_rerequest();
    ar_seen_t ref_seen;
    ar_seen_t seen;

    begin_case("in-field abort around the request after a release");
    te_abort_rerequest_run(-1, ref_seen);
    $display("     release in cycle %0d, request %0d, grant %0d", ref_seen.rel, ref_seen.rereq, ref_seen.grant);
    if (ref_seen.rel < 0 || ref_seen.rereq < 0 || ref_seen.grant < 0) fail("no release and new request");
    if (ref_seen.rereq != ref_seen.rel + 1)
      fail($sformatf("request in cycle %0d after the release in %0d", ref_seen.rereq, ref_seen.rel));
    if (ref_seen.hand_backs != 0) fail("grant handed back without ABORT");

    // ABORT from 3 cycles before the new request to the cycle of its grant.
    // No request rises after the ABORT's cycle, and a request outstanding in
    // that cycle is granted and released in the next cycle.
    for (int k = -3; k <= ref_seen.grant - ref_seen.rereq; k++) begin
      int abort_at;
      bit outstanding;
      abort_at    = ref_seen.rereq + k;
      outstanding = (k >= 0);
      te_abort_rerequest_run(abort_at, seen);
      if (seen.late != 0)
        fail($sformatf("ABORT %0d cycles from the request: %0d requests after the ABORT", k, seen.late));
      if (outstanding && (seen.hand_backs != 1 || seen.grant != ref_seen.grant ||
                          seen.hand_back != ref_seen.grant + 1))
        fail($sformatf("ABORT %0d cycles from the request: grant in cycle %0d, %0d releases after a grant, first in %0d",
                       k, seen.grant, seen.hand_backs, seen.hand_back));
      if (!outstanding && seen.hand_backs != 0)
        fail($sformatf("ABORT %0d cycles from the request: %0d grants handed back", k, seen.hand_backs));
      if (seen.quiesce_fall < 0) fail($sformatf("ABORT %0d cycles from the request: quiesce request never fell", k));
    end
    end_case();
  endtask

  task automatic start_clears_qtimed();
    check_packing = 1;
    start_run(1);
    wait_run();
    if (qtimed != '0) fail("QTIMED not cleared by START");
    check_run_status();
    check_settled();
  endtask

  task automatic case_testmode();
    int n;
    begin_case("test-mode request");
    defaults();
    check_packing = 0;
    ack_delay[5]  = 3;
    testmode_slot <= 4'd5;
    testmode_en   <= 1'b1;
    n = 0;
    while (slot_test[5] !== 1'b1 && n < 50) begin
      tick();
      n++;
    end
    if (slot_test !== 16'h0020) fail($sformatf("test-mode slots %b, expected slot 5", slot_test));
    if (quiesce_req !== 16'h0020) fail($sformatf("quiesce %b for test mode", quiesce_req));
    tick(20);
    if (slot_test !== 16'h0020) fail("test mode did not hold");
    testmode_en <= 1'b0;
    tick(2);
    if (quiesce_req != '0 || slot_test != '0) fail("test mode not left after EN = 0");
    tick(6);

    // timeout, no retry while EN stays set
    ack_delay[9]  = NEVER;
    qtimeout      <= 16'd30;
    testmode_slot <= 4'd9;
    testmode_en   <= 1'b1;
    tick(80);
    if (qtimed !== 16'h0200) fail($sformatf("QTIMED %b after a test-mode timeout", qtimed));
    if (quiesce_req != '0) fail("test-mode request raised again without a new EN");
    testmode_en <= 1'b0;
    tick(2);
    testmode_en <= 1'b1;
    tick(3);
    if (quiesce_req !== 16'h0200) fail("test-mode request not retried after EN was written again");
    ack_delay[9] = 2;
    tick(6);
    if (slot_test !== 16'h0200) fail("retried test-mode request not acknowledged");
    testmode_en <= 1'b0;
    tick(6);

    start_clears_qtimed();
    end_case();
  endtask

  // ROM candidates: sessions of one kind, the largest ROM word count, ROM
  // weights and groups in the one group space, no fold rule for ROMs, and
  // the unschedulable, timeout, transparent and test-mode rules on ROMs
  task automatic case_rom();
    int kind_skips0;
    int rom_forms0;
    int heavy;
    int silent;
    int rom;
    logic [C-1:0] onehot;
    logic [C-1:0] earlier;
    int n;
    begin_case("ROM candidates");
    set_pool(255);
    kind_skips0 = model.n_kind_skips;
    rom_forms0  = model.n_rom_forms;
    for (int iter = 0; iter < 20; iter++) begin
      defaults();
      random_config(6, 4, 1'b1);
      random_roms(6, 4, iter % 4 == 3);
      parallel      <= 1'(iter % 5 != 4);
      prog_fast_row <= 1'(iter % 3 == 1);
      budget        <= 8'($urandom_range(8, 40));
      checked_run($urandom_range(1, 3));
    end
    if (model.n_kind_skips == kind_skips0) fail("no candidate was ever left out for its kind");
    if (model.n_rom_forms == rom_forms0) fail("no ROM session was formed");

    // a ROM heavier than BUDGET and, with two ROMs or more, a ROM whose
    // owner never acknowledges
    for (int iter = 0; iter < 4; iter++) begin
      defaults();
      random_config(4, 0, 1'b1);
      random_roms(4, 0, 1'b0);
      budget   <= 8'd10;
      qtimeout <= 16'd30;
      heavy  = S + $urandom_range(0, R - 1);
      silent = (R > 1) ? S + ((heavy - S + 1) % R) : -1;
      slot_weight[heavy*SM_WEIGHT_W+:SM_WEIGHT_W] <= SM_WEIGHT_W'(15);
      slot_enable[heavy] <= 1'b1;
      if (silent >= 0) begin
        ack_delay[silent] = NEVER;
        slot_weight[silent*SM_WEIGHT_W+:SM_WEIGHT_W] <= SM_WEIGHT_W'(2);
        slot_enable[silent] <= 1'b1;
      end
      start_run(2);
      wait_run();
      check_run_status();
      if (!unsched[heavy]) fail($sformatf("ROM candidate %0d over budget not in UNSCHED", heavy));
      if (silent >= 0 && !qtimed[silent]) fail($sformatf("ROM candidate %0d not in QTIMED", silent));
      check_settled();
    end

    // transparent sessions of ROM candidates
    defaults();
    check_packing = 0;
    te_check_on   = 1'b1;
    te_busy      <= 1'b1;
    tick(2);
    for (int iter = 0; iter < 2 * R; iter++) begin
      rom = S + (iter % R);
      slot_weight[rom*SM_WEIGHT_W+:SM_WEIGHT_W] <= 4'($urandom_range(0, 9));
      te_session(rom, $urandom_range(1, 12), $urandom_range(2, 8));
      if (te_timed_out) fail($sformatf("ROM candidate %0d timed out with an acknowledging owner", rom));
      else if (te_words_done != te_words) fail($sformatf("%0d of %0d words done", te_words_done, te_words));
      tick($urandom_range(0, 4));
    end
    qtimeout <= 16'd30;
    rom = S + $urandom_range(0, R - 1);
    ack_delay[rom] = NEVER;
    te_session(rom, 4, 3);
    if (!te_timed_out) fail($sformatf("ROM candidate %0d not dropped on the quiesce timeout", rom));
    ack_delay[rom] = 2;
    tick(4);
    te_check_on = 1'b0;
    te_busy    <= 1'b0;
    tick(2);

    // test mode of a ROM, then a timeout of it
    rom    = S + $urandom_range(0, R - 1);
    onehot = C'(1) << rom;
    testmode_slot <= SM_CAND_W'(rom);
    testmode_en   <= 1'b1;
    n = 0;
    while (slot_test[rom] !== 1'b1 && n < 50) begin
      tick();
      n++;
    end
    if (slot_test !== onehot) fail($sformatf("test-mode candidates %b, expected %0d", slot_test, rom));
    if (quiesce_req !== onehot || quiesce_mode !== '0) fail($sformatf("quiesce %b mode %b for test mode",
                                                                      quiesce_req, quiesce_mode));
    testmode_en <= 1'b0;
    tick(2);
    if (quiesce_req != '0 || slot_test != '0) fail("test mode of a ROM not left after EN = 0");
    tick(6);
    ack_delay[rom] = NEVER;
    earlier = qtimed & ~onehot;
    testmode_en <= 1'b1;
    tick(80);
    if (qtimed !== (earlier | onehot)) fail($sformatf("QTIMED %b after a ROM test-mode timeout", qtimed));
    if (quiesce_req != '0) fail("ROM test-mode request raised again without a new EN");
    testmode_en <= 1'b0;
    ack_delay[rom] = 2;
    tick(6);

    start_clears_qtimed();
    end_case();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  string                     only_case;

  // +case=NAME runs one case
  function automatic bit run_case(string name);
    return only_case == "" || only_case == name;
  endfunction

  initial begin
    int seed;
    // +seed=N overrides the simulator's own seed
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("case=%s", only_case)) only_case = "";
    model    = new();
    n_passed = 0;
    n_failed = 0;
    run_requests = 0;
    run_served   = 0;
    for (int m = 0; m < C; m++) begin
      req_age[m]  = 0;
      drop_age[m] = 0;
    end
    defaults();
    power_on();

    if (run_case("packing")) case_packing();
    if (run_case("groups")) case_groups();
    if (run_case("fold")) case_fold();
    if (run_case("round_robin")) case_round_robin();
    if (run_case("form_ports")) case_form_ports();
    if (run_case("transparent")) case_transparent();
    if (run_case("sequential")) case_sequential();
    if (run_case("qtimeout")) case_qtimeout();
    if (run_case("stale_ack")) case_stale_ack();
    if (run_case("unsched")) case_unsched();
    if (run_case("tokens")) case_token_delays();
    if (run_case("hold")) case_hold();
    if (run_case("hold_limit")) case_hold_limit();
    if (run_case("wait_limit")) case_wait_limit();
    if (run_case("reset_held")) case_reset_held();
    if (run_case("reset_request")) case_reset_request();
    if (run_case("abort")) case_abort();
    if (run_case("abort_rerequest")) case_abort_rerequest();
    if (run_case("te_abort_rerequest")) case_te_abort_rerequest();
    if (run_case("testmode")) case_testmode();
    if (run_case("rom")) case_rom();

    $display("%0d passed, %0d failed", n_passed, n_failed);
    if (n_failed != 0) $fatal(1, "scheduler testbench failed");
    $finish;
  end

endmodule
