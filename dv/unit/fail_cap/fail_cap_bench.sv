// ============================================================================
// fail_cap_bench.sv : fail capture unit testbench
// ============================================================================
`timescale 1ns / 1ps

// The cycle model updates its own state with blocking assignments, and its
// functions read only some fields of an operation.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module fail_cap_bench (
    output bit done,
    output int tests_passed,
    output int tests_failed
);

`include "sm_defs.vh"
`include "sm_config.vh"

  // ==========================================================================
  // Bench constants
  // ==========================================================================
  localparam int S          = SM_SLOTS;
  localparam int FQ_W       = SM_TAG_W + SM_BIT_W + 1;
  localparam int QDEPTH     = SM_FQ_DEPTH;
  localparam int QHIWATER   = SM_FQ_HIWATER;
  localparam int FAIL_DELAY = SM_CMP_LAT + 1;
  localparam int CNT_MAX    = 65535;
  localparam real PERIOD    = 15.625;

  localparam int MODE_RANDOM = 0;
  localparam int MODE_BURST  = 1;
  localparam int MODE_ONE    = 2;

  typedef struct packed {
    logic                   valid;
    logic [SM_ADDR_W-1:0]   step;
    logic                   mirror;
    logic [SM_ELEM_W-1:0]   elem;
    logic [SM_BGK_W-1:0]    bgk;
    logic [SM_BGIDX_W-1:0]  bgidx;
    logic                   port;
    logic [SM_PHASE_W-1:0]  phase;
    logic [S-1:0]           mask;
    logic [S*SM_BIT_W-1:0]  bits;
    logic [S-1:0]           multi;
  } op_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                     clk;
  logic                     rst_n;
  logic                     log_en;
  logic [15:0]              stop_n;
  logic                     cmd_start;
  logic                     cmd_resume;
  logic                     cmd_fifo_clr;
  logic [S-1:0]             fail_valid;
  logic [S-1:0]             fq_valid;
  logic [S*FQ_W-1:0]        fq_data;
  logic [S-1:0]             fq_pop;
  logic                     fq_flush;
  logic [S-1:0]             fq_hiwater;
  logic [SM_TAG_W-1:0]      issue_tag;
  logic                     issue_idle;
  logic [SM_TAG_W-1:0]      ring_tag;
  logic [SM_RING_W-1:0]     ring_data;
  logic                     hold;
  logic                     stopped;
  logic                     fifo_pop;
  logic [SM_REC_W-1:0]      fifo_rdata;
  logic [SM_FIFO_LVL_W-1:0] fifo_level;
  logic                     fifo_overflow;
  logic [S-1:0]             slot_fail;
  logic [S*16-1:0]          fail_count;
  logic                     infield_valid;
  logic [SM_REC_W-1:0]      infield_data;
  logic                     infield_ready;

  sm_tb_clock #(
      .PERIOD    (PERIOD),
      .MAX_CYCLES(1_500_000)
  ) u_clock (
      .clk  (clk),
      .cycle()
  );

  sm_fail_cap u_dut (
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
      .ring_tag     (ring_tag),
      .ring_data    (ring_data),
      .hold         (hold),
      .stopped      (stopped),
      .fifo_pop     (fifo_pop),
      .fifo_rdata   (fifo_rdata),
      .fifo_level   (fifo_level),
      .fifo_overflow(fifo_overflow),
      .slot_fail    (slot_fail),
      .fail_count   (fail_count),
      .infield_valid(infield_valid),
      .infield_data (infield_data),
      .infield_ready(infield_ready)
  );

  // ==========================================================================
  // Error accounting
  // ==========================================================================
  int errors;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 30) $display("ERROR %0t: %s", $time, msg);
  endfunction

  // ==========================================================================
  // Scenario knobs
  // ==========================================================================
  int   issue_en;
  int   issue_pct;
  int   fail_mode;
  int   fail_pct;
  int   slot_pct;
  int   burst_len;
  int   burst_period;
  int   one_slot;
  int   pop_pct;
  int   resume_delay;
  int   req_start;
  int   req_clear;
  int   req_resume;
  int   infield_pct;

  // ==========================================================================
  // Models
  // ==========================================================================
  logic [FQ_W-1:0]      mq_data [S][QDEPTH];
  int                   mq_head [S];
  int                   mq_count[S];
  logic [SM_RING_W-1:0] ring_m  [SM_RING_DEPTH];
  op_t                  pend    [FAIL_DELAY];
  logic [SM_TAG_W-1:0]  pend_tag[FAIL_DELAY];
  op_t                  cur_fail;
  logic [SM_TAG_W-1:0]  tag_for_fail;
  logic                 stopped_prev;
  logic [SM_REC_W-1:0]  exp_q   [$];
  int                   count_m [S];
  logic [S-1:0]         slot_fail_m;
  int                   stop_cnt;
  bit                   stop_reached;
  bit                   stop_hold_m;
  bit                   stopped_m;
  int                   quiet;
  int                   op_index;
  int                   stopped_cycles;

  // coverage of the intended situations
  int   cov_fifo_full;
  int   cov_full_multi;
  int   cov_full_hold;
  int   cov_lead_hold;
  int   cov_stops;
  int   cov_drain_fails;
  int   cov_drain_stops;
  int   cov_hiwater;
  int   cov_mirror;
  int   cov_records;
  int   cov_clears;
  int   cov_hold_any;
  int   cov_infield;
  int   cov_infield_yield;
  int   cov_infield_full;

  function automatic int slot_words(input int slot);
    return sm_cfg_words(slot);
  endfunction

  function automatic logic [SM_REC_W-1:0] expect_record(input op_t op, input int slot);
    logic [SM_ADDR_W-1:0] addr;
    logic [31:0]          word0;
    logic [13:0]          word1;
    addr  = op.mirror ? SM_ADDR_W'(slot_words(slot) - 1 - int'(op.step)) : op.step;
    word0 = {1'b1, op.port & 1'(sm_cfg_two_port(slot)), op.elem, 4'(slot), op.multi[slot], op.bits[slot*SM_BIT_W+:SM_BIT_W],
             addr};
    word1 = {op.mirror, (op.bgk == SM_BG_WALK) ? op.bgidx : 7'd0, op.bgk, op.phase};
    return {word1, word0};
  endfunction

  function automatic logic [SM_RING_W-1:0] ring_entry(input op_t op);
    return {op.phase, op.port, op.bgidx, op.bgk, op.elem, op.mirror, op.step};
  endfunction

  // a slot only reports fails at addresses it owns
  function automatic bit slot_takes(input op_t op, input int slot);
    int n;
    int i;
    n = slot_words(slot);
    i = int'(op.step);
    if (op.mirror) return (n - 1 - i) > i;
    return i < n;
  endfunction

  function automatic op_t make_op(input int index);
    op_t op;
    bit  failing;
    op        = '0;
    op.valid  = 1'b1;
    op.mirror = ($urandom_range(0, 3) == 0);
    op.step   = (fail_mode == MODE_BURST) ? SM_ADDR_W'($urandom_range(0, 30))
                                          : SM_ADDR_W'($urandom_range(0, 2 ** SM_ADDR_W - 1));
    if (fail_mode != MODE_BURST && $urandom_range(0, 1) == 0)
      op.step = SM_ADDR_W'($urandom_range(0, 255));
    if (fail_mode == MODE_ONE) begin
      op.mirror = 1'b0;
      op.step   = SM_ADDR_W'($urandom_range(0, 63));
    end
    op.elem   = SM_ELEM_W'($urandom);
    op.bgk    = SM_BGK_W'($urandom_range(0, SM_BG_KINDS - 1));
    op.bgidx  = SM_BGIDX_W'($urandom_range(0, 72));
    op.port   = 1'($urandom);
    op.phase  = SM_PHASE_W'($urandom);
    case (fail_mode)
      MODE_BURST: failing = (index % burst_period) < burst_len;
      MODE_ONE:   failing = 1'b1;
      default:    failing = ($urandom_range(0, 99) < fail_pct);
    endcase
    if (failing) begin
      for (int s = 0; s < S; s++) begin
        bit hit;
        case (fail_mode)
          MODE_BURST: hit = 1'b1;
          MODE_ONE:   hit = (s == one_slot) || ($urandom_range(0, 99) < slot_pct);
          default:    hit = ($urandom_range(0, 99) < slot_pct);
        endcase
        if (hit && slot_takes(op, s)) begin
          op.mask[s]                      = 1'b1;
          op.bits[s*SM_BIT_W+:SM_BIT_W]   = SM_BIT_W'($urandom_range(0, 72));
          op.multi[s]                     = 1'($urandom);
        end
      end
    end
    return op;
  endfunction

  function automatic void reset_models();
    for (int s = 0; s < S; s++) begin
      mq_head[s]  = 0;
      mq_count[s] = 0;
      count_m[s]  = 0;
    end
    for (int k = 0; k < FAIL_DELAY; k++) pend[k] = '0;
    cur_fail       = '0;
    exp_q.delete();
    slot_fail_m    = '0;
    stop_cnt       = 0;
    stop_reached   = 1'b0;
    stop_hold_m    = 1'b0;
    stopped_m      = 1'b0;
    quiet          = SM_INFLIGHT;
    stopped_cycles = 0;
    stopped_prev   = 1'b0;
  endfunction

  // ==========================================================================
  // Cycle model: sequencer, collar queues and software
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_models();
      issue_tag    <= '0;
      issue_idle   <= 1'b1;
      fail_valid   <= '0;
      fq_valid     <= '0;
      fq_data      <= '0;
      fq_hiwater   <= '0;
      ring_data    <= '0;
      fifo_pop     <= 1'b0;
      cmd_start    <= 1'b0;
      cmd_resume   <= 1'b0;
      cmd_fifo_clr <= 1'b0;
      infield_valid <= 1'b0;
      infield_data  <= '0;
    end else begin
      automatic logic                clear_now = cmd_start | cmd_fifo_clr;
      automatic logic [S-1:0]        pop_seen  = fq_pop;
      automatic logic                hold_seen = hold;
      automatic bit                  outstanding[SM_RING_DEPTH];
      automatic logic [SM_TAG_W-1:0] tag_now   = issue_tag;
      automatic int                  fails_now = $countones(fail_valid);

      // outstanding tags before this edge
      for (int t = 0; t < SM_RING_DEPTH; t++) outstanding[t] = 1'b0;
      for (int s = 0; s < S; s++) begin
        for (int k = 0; k < mq_count[s]; k++) begin
          outstanding[mq_data[s][(mq_head[s]+k)%QDEPTH][FQ_W-1-:SM_TAG_W]] = 1'b1;
        end
      end

      if (fq_flush !== clear_now) fail("fq_flush does not follow the clear commands");

      // per-slot flags and counters
      for (int s = 0; s < S; s++) begin
        if (fail_count[s*16+:16] !== 16'(count_m[s]))
          fail($sformatf("fail_count[%0d] = %0d, model %0d", s, fail_count[s*16+:16], count_m[s]));
      end
      if (slot_fail !== slot_fail_m)
        fail($sformatf("slot_fail = %h, model %h", slot_fail, slot_fail_m));

      // Stop timing: the hold two cycles after the Nth fail, stopped in the
      // cycle after the hold has met an idle sequencer, and by then no
      // issued operation is left uncounted.
      if (stopped && !(stop_n != 0 && stop_cnt >= int'(stop_n)))
        fail($sformatf("stopped after %0d fails, stop_n %0d", stop_cnt, stop_n));
      if (stopped !== stopped_m)
        fail($sformatf("stopped %b, model %b, %0d fails, stop_n %0d", stopped, stopped_m, stop_cnt, stop_n));
      if (stop_hold_m && !hold_seen) fail("no hold after the Nth fail");
      if (stopped && !stopped_prev) begin
        for (int k = 0; k < FAIL_DELAY; k++) begin
          if (pend[k].valid) fail("stopped with an issued operation in flight");
        end
        if (cur_fail.valid) fail("stopped with a fail not yet counted");
      end
      if (fifo_overflow) fail("fifo_overflow set");

      // software reads the head
      if (fifo_pop && !clear_now) begin
        if (fifo_level != 0) begin
          if (exp_q.size() == 0) begin
            fail($sformatf("record %h with none expected", fifo_rdata));
          end else begin
            if (fifo_rdata !== exp_q[0])
              fail($sformatf("record %h, expected %h", fifo_rdata, exp_q[0]));
            void'(exp_q.pop_front());
            cov_records++;
          end
        end else if (fifo_rdata !== '0) begin
          fail("empty FIFO shows a record");
        end
      end

      // collar queues: flush, pop, push
      if (clear_now) begin
        for (int s = 0; s < S; s++) begin
          mq_head[s]  = 0;
          mq_count[s] = 0;
        end
        exp_q.delete();
        cov_clears++;
        if (infield_ready) fail("in-field record taken in a clear cycle");
      end else begin
        // an in-field record goes behind every record queued before this edge
        if (infield_ready) begin
          if (!infield_valid) fail("in-field ready without an offer");
          if (fq_valid != 0) fail("in-field record taken while a March record waits");
          exp_q.push_back(infield_data | (SM_REC_W'(1) << 31));
          cov_infield++;
        end else if (infield_valid) begin
          if (fq_valid != 0) cov_infield_yield++;
          if (fifo_level == SM_FIFO_DEPTH) cov_infield_full++;
        end
        for (int s = 0; s < S; s++) begin
          if (pop_seen[s]) begin
            if (mq_count[s] == 0) begin
              fail($sformatf("pop of empty queue %0d", s));
            end else begin
              mq_head[s]  = (mq_head[s] + 1) % QDEPTH;
              mq_count[s] = mq_count[s] - 1;
            end
          end
        end
        if (log_en) begin
          for (int s = 0; s < S; s++) begin
            if (cur_fail.mask[s]) begin
              if (mq_count[s] == QDEPTH) begin
                fail($sformatf("queue %0d overflows", s));
              end else begin
                mq_data[s][(mq_head[s]+mq_count[s])%QDEPTH] =
                    {tag_for_fail, cur_fail.bits[s*SM_BIT_W+:SM_BIT_W], cur_fail.multi[s]};
                mq_count[s] = mq_count[s] + 1;
              end
              exp_q.push_back(expect_record(cur_fail, s));
              if (cur_fail.mirror) cov_mirror++;
            end
          end
        end
      end

      // counters
      if (cmd_start) begin
        for (int s = 0; s < S; s++) count_m[s] = 0;
        slot_fail_m = '0;
      end else begin
        for (int s = 0; s < S; s++) begin
          if (cur_fail.mask[s]) begin
            slot_fail_m[s] = 1'b1;
            if (count_m[s] < CNT_MAX) count_m[s] = count_m[s] + 1;
          end
        end
      end

      // stop count since START or an accepted RESUME
      if (cmd_start || (cmd_resume && stopped)) begin
        stop_cnt     = 0;
        stop_reached = 1'b0;
        stop_hold_m  = 1'b0;
        stopped_m    = 1'b0;
      end else begin
        if (stop_hold_m && !stopped && fails_now != 0) cov_drain_fails++;
        stopped_m    = stopped_m | (stop_hold_m && issue_idle);
        stop_hold_m  = stop_hold_m | stop_reached;
        stop_reached = stop_n != 0 && stop_cnt < int'(stop_n) && stop_cnt + fails_now >= int'(stop_n);
        stop_cnt     = stop_cnt + fails_now;
      end
      if (cmd_resume && !stopped) fail("bench resumed while not stopped");

      // coverage
      if (hold_seen) cov_hold_any++;
      if (fifo_level == SM_FIFO_DEPTH) begin
        cov_fifo_full++;
        if (fails_now >= 2) cov_full_multi++;
        if (hold_seen) cov_full_hold++;
      end
      if (hold_seen && fq_hiwater == 0 && !stopped && fifo_level < SM_FIFO_DEPTH - 4)
        cov_lead_hold++;
      if (fq_hiwater != 0) cov_hiwater++;
      if (stopped) stopped_cycles++;
      else stopped_cycles = 0;
      if (stopped && !stopped_prev) begin
        cov_stops++;
        if (stop_cnt > int'(stop_n)) cov_drain_stops++;
      end
      stopped_prev = stopped;

      // ring lookup, then issue (the ring read returns the old entry)
      ring_data <= ring_m[ring_tag];
      for (int k = FAIL_DELAY - 1; k > 0; k--) begin
        pend[k]     = pend[k-1];
        pend_tag[k] = pend_tag[k-1];
      end
      pend[0]     = '0;
      pend_tag[0] = '0;
      if (issue_en != 0 && !hold_seen && $urandom_range(0, 99) < issue_pct) begin
        automatic op_t op = make_op(op_index);
        if (outstanding[tag_now]) fail($sformatf("ring entry %0d reused while queued", tag_now));
        ring_m[tag_now] = ring_entry(op);
        pend[0]         = op;
        pend_tag[0]     = tag_now;
        issue_tag      <= tag_now + 1'b1;
        op_index++;
        quiet = 0;
      end else if (quiet < SM_INFLIGHT) begin
        quiet++;
      end
      issue_idle <= (quiet == SM_INFLIGHT);

      // fail outputs for the next cycle
      cur_fail     = pend[FAIL_DELAY-1];
      tag_for_fail = pend_tag[FAIL_DELAY-1];
      fail_valid  <= pend[FAIL_DELAY-1].valid ? pend[FAIL_DELAY-1].mask : '0;

      // queue heads for the next cycle
      for (int s = 0; s < S; s++) begin
        fq_valid[s]                 <= (mq_count[s] != 0);
        fq_data[s*FQ_W+:FQ_W]       <= (mq_count[s] != 0) ? mq_data[s][mq_head[s]] : '0;
        fq_hiwater[s]               <= (mq_count[s] >= QHIWATER);
      end

      // in-field offers, held until taken
      if (infield_ready || !infield_valid) begin
        if ($urandom_range(0, 99) < infield_pct) begin
          infield_valid <= 1'b1;
          infield_data  <= SM_REC_W'({$urandom, $urandom});
        end else begin
          infield_valid <= 1'b0;
          infield_data  <= '0;
        end
      end

      // software and commands for the next cycle
      fifo_pop     <= ($urandom_range(0, 99) < pop_pct);
      cmd_start    <= (req_start != 0);
      cmd_fifo_clr <= (req_clear != 0);
      cmd_resume   <= (req_resume != 0) || (resume_delay > 0 && stopped && !cmd_resume
                                            && stopped_cycles >= resume_delay);
      req_start  = 0;
      req_clear  = 0;
      req_resume = 0;
    end
  end

  // ==========================================================================
  // Scenario helpers
  // ==========================================================================
  task automatic defaults();
    issue_en     = 0;
    issue_pct    = 100;
    fail_mode    = MODE_RANDOM;
    fail_pct     = 20;
    slot_pct     = 15;
    burst_len    = 0;
    burst_period = 1;
    one_slot     = 0;
    pop_pct      = 100;
    resume_delay = 0;
    log_en       = 1'b1;
    stop_n       = 16'd0;
    infield_pct  = 0;
  endtask

  task automatic start_run();
    @(negedge clk);
    req_start = 1;
    @(negedge clk);
    @(negedge clk);
  endtask

  // the watchdog here is a stall of issue, not a slow run
  task automatic run_ops(input int count);
    int goal;
    int idle;
    int last;
    goal     = op_index + count;
    issue_en = 1;
    idle     = 0;
    last     = op_index;
    while (op_index < goal) begin
      @(negedge clk);
      idle = (op_index == last) ? idle + 1 : 0;
      last = op_index;
      if (idle > 20000) begin
        fail("issue stalled for 20000 cycles");
        break;
      end
    end
    issue_en = 0;
  endtask

  task automatic run_cycles(input int count);
    issue_en = 1;
    repeat (count) @(negedge clk);
    issue_en = 0;
  endtask

  task automatic drain();
    int guard;
    bit busy;
    issue_en     = 0;
    pop_pct      = 100;
    infield_pct  = 0;
    resume_delay = 1;
    guard        = 0;
    do begin
      @(negedge clk);
      busy = (exp_q.size() != 0) || (fifo_level != 0) || (cur_fail.valid) || infield_valid;
      for (int k = 0; k < FAIL_DELAY; k++) busy |= pend[k].valid;
      for (int s = 0; s < S; s++) busy |= (mq_count[s] != 0);
      guard++;
    end while (busy && guard < 20000);
    if (busy) fail($sformatf("drain incomplete: %0d records expected, level %0d", exp_q.size(),
                             fifo_level));
    repeat (8) @(negedge clk);
    if (fifo_level != 0) fail("records left after drain");
    resume_delay = 0;
  endtask

  task automatic finish_test(input string name, input int errors_before);
    if (errors == errors_before) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  task automatic require(input bit condition, input string what);
    if (!condition) fail($sformatf("scenario did not reach: %s", what));
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  initial begin
    int e0;

    for (int t = 0; t < SM_RING_DEPTH; t++) ring_m[t] = '0;
    done         = 1'b0;
    errors       = 0;
    tests_passed = 0;
    tests_failed = 0;
    op_index     = 0;
    req_start    = 0;
    req_clear    = 0;
    req_resume   = 0;
    defaults();
    u_clock.pulse_low(rst_n, 4);
    repeat (2) @(negedge clk);

    // records in order, with random software reads
    e0 = errors;
    defaults();
    start_run();
    fail_pct  = 30;
    slot_pct  = 20;
    pop_pct   = 60;
    issue_pct = 90;
    cov_records = 0;
    cov_mirror  = 0;
    run_ops(3000);
    drain();
    require(cov_records > 1000, "many records checked");
    require(cov_mirror > 50, "pair-half records");
    finish_test("order_random", e0);

    // FIFO full while several slots fail in one cycle
    e0 = errors;
    defaults();
    start_run();
    fail_mode     = MODE_BURST;
    burst_len     = 12;
    burst_period  = 20;
    pop_pct       = 10;
    cov_fifo_full = 0;
    cov_full_multi = 0;
    cov_full_hold = 0;
    cov_hiwater   = 0;
    run_ops(120);
    drain();
    require(cov_fifo_full > 0, "FIFO full");
    require(cov_full_multi > 0, "several fails in one cycle while full");
    require(cov_full_hold > 0, "hold while full");
    require(cov_hiwater > 0, "queue high-water hold");
    finish_test("fifo_full_burst", e0);

    // tag lead over a long drain
    e0 = errors;
    defaults();
    start_run();
    fail_mode     = MODE_BURST;
    burst_len     = 7;
    burst_period  = 150;
    pop_pct       = 100;
    cov_lead_hold = 0;
    cov_hiwater   = 0;
    run_ops(1500);
    drain();
    require(cov_lead_hold > 0, "hold from the tag lead alone");
    finish_test("tag_lead", e0);

    // stop on the Nth fail and resume
    e0 = errors;
    defaults();
    stop_n       = 16'd7;
    start_run();
    fail_pct     = 30;
    slot_pct     = 20;
    pop_pct      = 80;
    resume_delay = 20;
    cov_stops    = 0;
    run_ops(2000);
    drain();
    require(cov_stops >= 3, "several stops");
    finish_test("stop_resume", e0);

    // stop without logging, resumed immediately
    e0 = errors;
    defaults();
    log_en       = 1'b0;
    stop_n       = 16'd1;
    start_run();
    fail_pct     = 10;
    slot_pct     = 30;
    resume_delay = 1;
    cov_stops    = 0;
    run_ops(1000);
    drain();
    require(cov_stops >= 20, "stop on every fail");
    require(fifo_level == 0, "no records without logging");
    finish_test("stop_first_nolog", e0);

    // stops whose issued operations still fail after the hold, resumed at
    // the earliest cycle
    for (int limit = 1; limit <= 3; limit++) begin
      e0 = errors;
      defaults();
      stop_n          = 16'(limit);
      start_run();
      fail_pct        = 60;
      slot_pct        = 25;
      pop_pct         = 70;
      resume_delay    = 1;
      cov_stops       = 0;
      cov_drain_fails = 0;
      cov_drain_stops = 0;
      run_ops(1500);
      drain();
      require(cov_stops >= 30, "many stops");
      require(cov_drain_fails >= 30, "fails between the hold and stopped");
      require(cov_drain_stops >= 10, "stops that count drain fails");
      finish_test($sformatf("stop_drain_n%0d", limit), e0);
    end

    // FIFO clear in mid-stream
    e0 = errors;
    defaults();
    start_run();
    fail_pct   = 40;
    slot_pct   = 30;
    pop_pct    = 20;
    cov_clears = 0;
    for (int round = 0; round < 8; round++) begin
      run_ops(150 + round * 7);
      @(negedge clk);
      req_clear = 1;
      @(negedge clk);
      @(negedge clk);
      if (fifo_level != 0) fail("FIFO not empty after clear");
    end
    run_ops(200);
    drain();
    require(cov_clears >= 8, "clears");
    finish_test("fifo_clear", e0);

    // START clears flags, counters, stop and FIFO
    e0 = errors;
    defaults();
    stop_n   = 16'd50;
    start_run();
    fail_pct = 50;
    slot_pct = 40;
    pop_pct  = 0;
    run_cycles(600);
    repeat (20) @(negedge clk);
    require(stopped, "stopped before START");
    require(fifo_level != 0, "records before START");
    require(slot_fail != 0, "slot flags before START");
    @(negedge clk);
    req_start = 1;
    @(negedge clk);
    @(negedge clk);
    if (stopped || fifo_level != 0 || slot_fail != 0 || fail_count != '0)
      fail("START left state behind");
    stop_n = 16'd0;
    drain();
    finish_test("start_clears", e0);

    // saturating counters without logging, and no hold
    e0 = errors;
    defaults();
    log_en       = 1'b0;
    start_run();
    fail_mode    = MODE_ONE;
    one_slot     = 3;
    slot_pct     = 2;
    cov_hold_any = 0;
    run_ops(CNT_MAX + 40);
    drain();
    require(fail_count[3*16+:16] == 16'hFFFF, "slot 3 counter saturated");
    require(cov_hold_any == 0, "no hold without logging");
    finish_test("log_off_saturate", e0);

    // reset under traffic, then an access in the first cycle after it
    e0 = errors;
    defaults();
    start_run();
    fail_pct = 40;
    slot_pct = 30;
    pop_pct  = 30;
    run_ops(400);
    issue_en = 1;
    #(PERIOD * 0.3);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (fifo_level != 0 || stopped || slot_fail != 0 || hold) fail("state survived reset");
    rst_n = 1'b1;
    run_ops(400);
    drain();
    finish_test("reset_traffic", e0);

    // in-field records alone, with the FIFO filling up
    e0 = errors;
    defaults();
    start_run();
    infield_pct       = 60;
    pop_pct           = 25;
    cov_infield       = 0;
    cov_infield_full  = 0;
    repeat (3000) @(negedge clk);
    drain();
    require(cov_infield > 300, "many in-field records checked");
    require(cov_infield_full > 0, "in-field offer while the FIFO is full");
    finish_test("infield_alone", e0);

    // in-field records among March records and FIFO clears
    e0 = errors;
    defaults();
    start_run();
    infield_pct       = 30;
    fail_pct          = 20;
    slot_pct          = 15;
    pop_pct           = 50;
    issue_pct         = 60;
    cov_infield       = 0;
    cov_infield_yield = 0;
    cov_clears        = 0;
    for (int round = 0; round < 4; round++) begin
      run_ops(500);
      @(negedge clk);
      req_clear = 1;
    end
    run_ops(500);
    drain();
    require(cov_infield > 100, "in-field records among March records");
    require(cov_infield_yield > 0, "in-field offer waiting for March records");
    require(cov_clears >= 4, "clears");
    finish_test("infield_mixed", e0);

    // random mixes
    for (int round = 0; round < 6; round++) begin
      e0 = errors;
      defaults();
      stop_n       = 16'($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 40));
      start_run();
      fail_mode    = ($urandom_range(0, 2) == 0) ? MODE_BURST : MODE_RANDOM;
      burst_len    = $urandom_range(1, 10);
      burst_period = burst_len + $urandom_range(1, 100);
      fail_pct     = $urandom_range(5, 60);
      slot_pct     = $urandom_range(5, 60);
      pop_pct      = $urandom_range(5, 100);
      issue_pct    = $urandom_range(30, 100);
      resume_delay = $urandom_range(1, 60);
      run_ops(1000);
      if ($urandom_range(0, 1) == 0) begin
        @(negedge clk);
        req_clear = 1;
      end
      run_ops(400);
      drain();
      finish_test($sformatf("random_mix_%0d", round), e0);
    end

    done = 1'b1;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */
