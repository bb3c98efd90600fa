// ============================================================================
// tests_stop.svh : stop on the Nth fail, drain, token release and RESUME
// ============================================================================

// Handling of a stop by the test
localparam int STP_FAST    = 0;    // RESUME two edges after irq rises
localparam int STP_INSPECT = 1;    // registers read twice, records popped, then RESUME
localparam int STP_POLL    = 2;    // STATUS read back to back, RESUME after the read with STOPPED

// A stop that leaves nothing to issue does not hold the end of the run.
// DONE follows STOPPED once the scheduler finds no session left, and the
// test allows this many edges from the rise of irq.
localparam int STP_END_DONE_MAX = 16;

// STOPPED is set 7 cycles after the macro cycle of the last operation issued
// before the hold, and irq follows it a cycle later
localparam int STP_DRAIN_EDGES = 8;

localparam int STP_END_RESUME = 0;
localparam int STP_END_START  = 1;

typedef struct {
  int     mode;
  bit     double_resume;   // a second RESUME right behind the first, taken while running
  bit     early_resume;    // a RESUME taken three edges after the STOP_N-th failing read
  int     end_action;      // what follows a stop that ends the run
  int     pop_level;       // records waiting before the test pops them while running
  longint max_cycles;
} stp_opts_t;

typedef struct {
  longint irq_edge;
  longint resume_edge;     // -1 until a RESUME is taken
  longint rel_edge;        // last token release at or before irq_edge
  int     fails;           // failing reads issued after START or the last RESUME, before irq
  longint nth_op;          // model operation of the STOP_N-th of them
  longint last_op;         // last operation that reached a macro before irq
  longint last_edge;       // edge of the last macro access before irq
  int     late;            // macro accesses from irq_edge to the RESUME
  int     grants;          // token grants from irq_edge to the RESUME
  int     requests;        // cycles of token request from irq_edge to the RESUME
  longint request_edge;    // first of them
  longint pending_rel;     // last token release from irq_edge to the RESUME
  bit     resume_tokens;   // tokens held at the RESUME
  bit     tokens;          // tokens held at irq_edge
  bit     run_done;        // run_done high at irq_edge
} stp_stop_t;

function automatic stp_opts_t stp_default_opts(int mode);
  stp_opts_t o;
  o.mode          = mode;
  o.double_resume = 1'b0;
  o.early_resume  = 1'b0;
  o.end_action    = STP_END_RESUME;
  o.pop_level     = 40;
  o.max_cycles    = 200000;
  return o;
endfunction

// ============================================================================
// Port monitor
// ============================================================================
// Every test access of a slot is matched, in order, to the slot's accesses
// in the model's trace, which tells its operation and whether it fails.
// Edges are counted here alone, so that every event of one edge carries the
// same stamp whatever order the processes of that edge run in.
bit        stp_mon_en;
longint    stp_edge;
int        stp_stop_n;
longint    stp_model_op[S][$];
longint    stp_model_last;
bit        stp_model_fail[S][$];
int        stp_seen[S];
int        stp_fail_cnt[S];
int        stp_fails_total;
int        stp_new_fails;
longint    stp_nth_op;
longint    stp_nth_edge;
longint    stp_last_op;
longint    stp_last_access;
bit        stp_tokens;
longint    stp_rel_last;
bit        stp_irq_prev;
bit        stp_pending;
int        stp_late_total;
int        stp_unheld;
int        stp_beyond;
int        stp_resumes_taken;
int        stp_resumes_idle;
int        stp_end_stops;
bit        stp_end_open;
bit        stp_run_low;
longint    stp_done_edge;
stp_stop_t stp_stops[$];
int        stp_newest;
longint    stp_status_edge[$];
bit [31:0] stp_status_data[$];

// Copy at the falling edge, read by the test at the next rising edge
longint    stp_snap_nth_edge;

task automatic stp_prepare(march_model_t m, int stop_n);
  bit failing[longint];
  failing.delete();
  foreach (m.recs[n]) failing[m.recs[n].op_seq * 16 + m.recs[n].mem] = 1'b1;
  for (int s = 0; s < S; s++) begin
    stp_model_op[s].delete();
    stp_model_fail[s].delete();
    stp_seen[s]     = 0;
    stp_fail_cnt[s] = 0;
  end
  stp_model_last = -1;
  foreach (m.trace[i]) begin
    int s;
    s = m.trace[i].slot;
    if (m.trace[i].op_seq > stp_model_last) stp_model_last = m.trace[i].op_seq;
    stp_model_op[s].push_back(m.trace[i].op_seq);
    stp_model_fail[s].push_back(m.trace[i].kind == SM_OPK_READ &&
                                failing.exists(m.trace[i].op_seq * 16 + s));
  end
  stp_stop_n        = stop_n;
  stp_edge          = 0;
  stp_fails_total   = 0;
  stp_new_fails     = 0;
  stp_nth_op        = -1;
  stp_nth_edge      = -1;
  stp_snap_nth_edge = -1;
  stp_last_op       = -1;
  stp_last_access   = 0;
  stp_tokens        = 1'b0;
  stp_rel_last      = -1;
  stp_irq_prev      = 1'b0;
  stp_pending       = 1'b0;
  stp_late_total    = 0;
  stp_unheld        = 0;
  stp_beyond        = 0;
  stp_resumes_taken = 0;
  stp_resumes_idle  = 0;
  stp_end_stops     = 0;
  stp_end_open      = 1'b0;
  stp_run_low       = 1'b0;
  stp_done_edge     = -1;
  stp_stops.delete();
  stp_newest        = 0;
  stp_status_edge.delete();
  stp_status_data.delete();
endtask

function automatic void stp_access(int s);
  int i;
  i = stp_seen[s];
  stp_seen[s]++;
  stp_last_access = stp_edge;
  if (stp_pending) begin
    stp_stops[stp_newest].late++;
    stp_late_total++;
  end
  if (!stp_tokens) stp_unheld++;
  if (i >= stp_model_op[s].size()) begin
    stp_beyond++;
    return;
  end
  if (stp_model_op[s][i] > stp_last_op) stp_last_op = stp_model_op[s][i];
  if (!stp_model_fail[s][i]) return;
  stp_fail_cnt[s]++;
  stp_fails_total++;
  if (stp_pending) return;
  stp_new_fails++;
  if (stp_new_fails == stp_stop_n) begin
    stp_nth_op   = stp_model_op[s][i];
    stp_nth_edge = stp_edge;
  end
endfunction

always @(posedge clk) begin
  if (stp_mon_en) begin
    stp_edge++;

    // tokens, release first so that a release at the irq edge counts
    if (pwr_rel === 1'b1) begin
      stp_tokens   = 1'b0;
      stp_rel_last = stp_edge;
    end
    if (pwr_req === 1'b1 && stp_pending) begin
      if (stp_stops[stp_newest].requests == 0)
        stp_stops[stp_newest].request_edge = stp_edge;
      stp_stops[stp_newest].requests++;
    end
    if (pwr_rel === 1'b1 && stp_pending) stp_stops[stp_newest].pending_rel = stp_edge;
    if (pwr_grant === 1'b1) begin
      stp_tokens = 1'b1;
      if (stp_pending) stp_stops[stp_newest].grants++;
    end

    // STOP interrupt
    if (irq === 1'b1 && !stp_irq_prev) begin
      stp_stop_t st;
      st.irq_edge    = stp_edge;
      st.resume_edge = -1;
      st.rel_edge    = stp_rel_last;
      st.fails       = stp_new_fails;
      st.nth_op      = stp_nth_op;
      st.last_op     = stp_last_op;
      st.last_edge   = stp_last_access;
      st.late        = 0;
      st.grants      = 0;
      st.requests    = 0;
      st.request_edge = -1;
      st.pending_rel = -1;
      st.resume_tokens = 1'b0;
      st.tokens      = stp_tokens;
      st.run_done    = (run_done === 1'b1);
      stp_stops.push_back(st);
      stp_newest = stp_stops.size() - 1;
      stp_pending = 1'b1;
    end
    stp_irq_prev = (irq === 1'b1);
    if (run_done === 1'b0) stp_run_low = 1'b1;
    else if (stp_run_low && run_done === 1'b1 && stp_done_edge < 0) stp_done_edge = stp_edge;

    // RESUME writes and STATUS reads taken in this edge
    if (apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 && apb_bus.pready === 1'b1 &&
        apb_bus.pslverr !== 1'b1) begin
      if (apb_bus.pwrite === 1'b1 && {apb_bus.paddr[11:2], 2'b00} == SM_REG_CTRL &&
          apb_bus.pstrb[0] === 1'b1 && apb_bus.pwdata[SM_CMD_RESUME] === 1'b1) begin
        if (stp_pending) begin
          stp_stops[stp_newest].resume_edge   = stp_edge;
          stp_stops[stp_newest].resume_tokens = stp_tokens;
          stp_pending   = 1'b0;
          stp_new_fails = 0;
          stp_nth_op    = -1;
          stp_nth_edge  = -1;
          stp_resumes_taken++;
        end else stp_resumes_idle++;
      end
      if (apb_bus.pwrite === 1'b0 && {apb_bus.paddr[11:2], 2'b00} == SM_REG_STATUS) begin
        stp_status_edge.push_back(stp_edge);
        stp_status_data.push_back(apb_bus.prdata);
      end
    end

    // macro accesses, both ports
    for (int s = 0; s < S; s++) begin
      if (mem_en[s] === 1'b1) stp_access(s);
      if (slot_two_port(s) != 0 && mem_b_en[s] === 1'b1) stp_access(s);
    end
  end
end

always @(negedge clk) stp_snap_nth_edge = stp_nth_edge;

// ============================================================================
// Register checks
// ============================================================================
typedef struct {
  bit [31:0] status;
  bit [31:0] int_status;
  bit [31:0] slot_fail;
  bit [31:0] fifo_stat;
  bit [31:0] fail_cnt[S];
} stp_regs_t;

task automatic stp_read_regs(march_cfg_t c, output stp_regs_t r);
  reg_read(SM_REG_STATUS, r.status);
  reg_read(SM_REG_INT_STATUS, r.int_status);
  reg_read(SM_REG_SLOT_FAIL, r.slot_fail);
  reg_read(SM_REG_FIFO_STAT, r.fifo_stat);
  for (int s = 0; s < S; s++) begin
    r.fail_cnt[s] = '0;
    if (c.enable[s]) reg_read(slot_reg(SM_REG_FAIL_CNT, s), r.fail_cnt[s]);
  end
endtask

function automatic bit [15:0] stp_slot_fail();
  bit [15:0] bits;
  bits = '0;
  for (int s = 0; s < S; s++) bits[s] = (stp_fail_cnt[s] != 0);
  return bits;
endfunction

// Counts at a stop against the failing reads that reached the macros
function automatic void stp_check_counts(march_cfg_t c, stp_regs_t r, int popped, string what);
  for (int s = 0; s < S; s++)
    if (c.enable[s] && r.fail_cnt[s][15:0] != 16'(stp_fail_cnt[s]))
      tb_error($sformatf("%s: FAIL_CNT[%0d] %0d, but %0d failing reads reached mem%0d", what, s,
                         r.fail_cnt[s][15:0], stp_fail_cnt[s], s));
  if (r.slot_fail[15:0] != stp_slot_fail())
    tb_error($sformatf("%s: SLOT_FAIL 0x%04h, failing reads reached 0x%04h", what,
                       r.slot_fail[15:0], stp_slot_fail()));
  if (int'(r.fifo_stat[6:0]) != stp_fails_total - popped)
    tb_error($sformatf("%s: FIFO level %0d, expected %0d records (%0d failing reads, %0d popped)",
                       what, r.fifo_stat[6:0], stp_fails_total - popped, stp_fails_total, popped));
endfunction

function automatic void stp_check_same(march_cfg_t c, stp_regs_t a, stp_regs_t b, string what);
  if (!b.status[SM_ST_STOPPED])
    tb_error($sformatf("%s: STATUS 0x%03h, STOPPED cleared without RESUME", what, b.status));
  if (a.slot_fail != b.slot_fail)
    tb_error($sformatf("%s: SLOT_FAIL changed from 0x%04h to 0x%04h while stopped", what,
                       a.slot_fail, b.slot_fail));
  if (a.fifo_stat != b.fifo_stat)
    tb_error($sformatf("%s: FIFO_STAT changed from 0x%03h to 0x%03h while stopped", what,
                       a.fifo_stat, b.fifo_stat));
  for (int s = 0; s < S; s++)
    if (c.enable[s] && a.fail_cnt[s] != b.fail_cnt[s])
      tb_error($sformatf("%s: FAIL_CNT[%0d] changed from %0d to %0d while stopped", what, s,
                         a.fail_cnt[s], b.fail_cnt[s]));
endfunction

// STATUS at a stop: STOPPED set, tokens released, BUSY or, at the end of
// the run, DONE
function automatic void stp_check_status(bit [31:0] st, string what);
  if (!st[SM_ST_STOPPED]) tb_error($sformatf("%s: STATUS 0x%03h without STOPPED", what, st));
  if (st[SM_ST_TOKENS] && !stp_tokens)
    tb_error($sformatf("%s: STATUS 0x%03h, tokens held with STOPPED", what, st));
  if (st[SM_ST_BUSY] == st[SM_ST_DONE])
    tb_error($sformatf("%s: STATUS 0x%03h, BUSY and DONE both %0d", what, st, st[SM_ST_BUSY]));
endfunction

task automatic stp_pop_all(ref int popped, input string what);
  bit        valid;
  bit [31:0] w0;
  bit [31:0] w1;
  forever begin
    status_mon.pop_record(valid, w0, w1);
    if (!valid) break;
    void'(march_sb.check_record(w0, w1));
    popped++;
  end
endtask

// ============================================================================
// Handling of one stop
// ============================================================================
task automatic stp_resume(stp_opts_t o);
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_RESUME);
  if (o.double_resume) reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_RESUME);
  reg_write(SM_REG_INT_STATUS, 32'h1 << SM_INT_STOP);
endtask

// Registers read at once and again 48 cycles later, records popped, RESUME.
// A stop that ends the run is checked with DONE set and left to end_action.
task automatic stp_inspect(march_cfg_t c, stp_opts_t o, int number, ref int popped,
                           output bit run_end);
  stp_regs_t first;
  stp_regs_t again;
  stp_regs_t after;
  string     what;
  int        level;
  int        popped_then;
  int        accesses;
  what = $sformatf("stop %0d", number);
  stp_read_regs(c, first);
  stp_check_status(first.status, what);
  if (!first.int_status[SM_INT_STOP])
    tb_error($sformatf("%s: INT_STATUS 0x%03h without STOP", what, first.int_status));
  stp_check_counts(c, first, popped, what);

  // nothing left to issue: DONE follows with STOPPED kept, no RESUME needed
  run_end = (stp_last_op >= stp_model_last);
  if (run_end) begin
    longint irq_edge;
    irq_edge = stp_stops[stp_newest].irq_edge;
    while (run_done !== 1'b1 && stp_edge - irq_edge < STP_END_DONE_MAX) @(posedge clk);
    if (run_done !== 1'b1)
      tb_error($sformatf("%s: nothing left to issue, run_done still low %0d edges after irq",
                         what, STP_END_DONE_MAX));
    stp_read_regs(c, first);
    stp_end_stops++;
    if (!first.status[SM_ST_DONE] || !first.status[SM_ST_STOPPED] || first.status[SM_ST_BUSY])
      tb_error($sformatf("%s: nothing left to issue, STATUS 0x%03h", what, first.status));
    if (!first.int_status[SM_INT_DONE] || !first.int_status[SM_INT_STOP])
      tb_error($sformatf("%s: run ended, INT_STATUS 0x%03h without DONE and STOP", what,
                         first.int_status));
    stp_check_counts(c, first, popped, {what, " at DONE"});
  end else if (first.status[SM_ST_DONE])
    tb_error($sformatf("%s: STATUS 0x%03h, DONE with operations left", what, first.status));
  wait_clk(48);
  stp_read_regs(c, again);
  stp_check_same(c, first, again, what);

  level  = int'(again.fifo_stat[6:0]);
  popped_then = popped;
  stp_pop_all(popped, what);
  if (popped - popped_then != level)
    tb_error($sformatf("%s: %0d records popped, FIFO level was %0d", what, popped - popped_then,
                       level));

  if (run_end && o.end_action == STP_END_START) begin
    reg_write(SM_REG_INT_STATUS, 32'h1 << SM_INT_STOP);
    stp_end_open = 1'b1;
    return;
  end
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_RESUME);
  if (o.double_resume) reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_RESUME);
  reg_write(SM_REG_INT_STATUS, 32'h1 << SM_INT_STOP);
  if (!run_end) return;

  // RESUME after the end of the run clears STOPPED alone
  accesses = march_total_accesses();
  stp_read_regs(c, after);
  if (after.status != (again.status & ~(32'h1 << SM_ST_STOPPED)))
    tb_error($sformatf("%s: STATUS 0x%03h after RESUME, 0x%03h before", what, after.status,
                       again.status));
  if (!after.int_status[SM_INT_DONE])
    tb_error($sformatf("%s: INT_STATUS 0x%03h after RESUME lost DONE", what, after.int_status));
  if (after.fifo_stat[6:0] != 0 || !after.fifo_stat[8])
    tb_error($sformatf("%s: FIFO_STAT 0x%03h after the records were popped", what,
                       after.fifo_stat));
  after.status    = again.status;
  after.fifo_stat = again.fifo_stat;
  stp_check_same(c, again, after, {what, ", RESUME after the run's end"});
  wait_clk(100);
  tb_check(march_total_accesses() == accesses,
           $sformatf("%s: %0d macro accesses after RESUME of an ended run", what,
                     march_total_accesses() - accesses));
  tb_check(quiesce_req === '0 && pwr_req === 1'b0,
           $sformatf("%s: quiesce 0x%04h or token request %b after RESUME of an ended run", what,
                     quiesce_req, pwr_req));
endtask

// ============================================================================
// One run with stops
// ============================================================================
task automatic stp_run(march_cfg_t c, march_model_t m, stp_opts_t o, string what,
                       output int handled);
  bit [31:0] st;
  longint    t0;
  int        popped;
  bit        armed;
  bit        run_end;
  bit        ended;
  bit        running;
  longint    early_done;
  longint    stall_mark;

  march_program(c);
  m.trace_en = 1'b1;
  m.run(c);
  march_sb.start(m);
  stp_prepare(m, c.stop_n);
  tb_note($sformatf("%s: %s", what, c.describe()));
  tb_note($sformatf("%s: model %0d sessions, %0d operations, %0d records", what,
                    m.sessions.size(), m.total_ops, m.recs.size()));
  for (int s = 0; s < S; s++) begin
    mem[s].reset_counters();
    march_mon[s].delete();
  end
  reg_write(SM_REG_INT_EN, 32'h1 << SM_INT_STOP);
  reg_write(SM_REG_INT_STATUS, 32'h1FF);
  march_mon_en = 1'b1;
  stp_mon_en   = 1'b1;
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_START);

  t0         = longint'(cycle);
  handled    = 0;
  popped     = 0;
  armed      = 1'b1;
  ended      = 1'b0;
  early_done = -1;
  stall_mark = 0;
  running    = 1'b0;

  while (!ended) begin
    if (longint'(cycle) - t0 > o.max_cycles) begin
      tb_error($sformatf("%s: run not done after %0d cycles", what, o.max_cycles));
      break;
    end

    // STATUS back to back
    if (o.mode == STP_POLL) begin
      reg_read(SM_REG_STATUS, st);
      if (st[SM_ST_STOPPED]) begin
        handled++;
        stp_check_status(st, $sformatf("%s, stop %0d", what, handled));
        if (handled == 1)
          tb_note($sformatf("%s: first STATUS with STOPPED reads 0x%03h", what, st));
        if (st[SM_ST_DONE] && o.end_action == STP_END_START) break;
        stp_resume(o);
        if (st[SM_ST_DONE]) ended = 1'b1;
        continue;
      end
      if (st[SM_ST_DONE] && !st[SM_ST_BUSY]) begin
        wait_clk(16);
        reg_read(SM_REG_STATUS, st);
        if (!st[SM_ST_STOPPED]) break;
        continue;
      end
      if (stp_fails_total - popped >= o.pop_level) stp_pop_all(popped, what);
      continue;
    end

    // irq watched at every edge
    @(posedge clk);
    if (irq === 1'b1 && armed) begin
      handled++;
      armed = 1'b0;
      apb.edge_time = $realtime;
      if (o.mode == STP_FAST) begin
        stp_resume(o);
      end else begin
        stp_inspect(c, o, handled, popped, run_end);
        if (run_end && o.end_action == STP_END_START) break;
      end
      for (int n = 0; n < 4 && irq === 1'b1; n++) @(posedge clk);
      if (irq === 1'b1) tb_error($sformatf("%s: irq still high after stop %0d was cleared", what,
                                           handled));
      armed = 1'b1;
      continue;
    end

    // a RESUME while the STOP_N-th failing read is still in flight
    if (o.early_resume && stp_snap_nth_edge > early_done && handled % 2 == 0) begin
      early_done = stp_snap_nth_edge;
      apb.edge_time = $realtime;
      reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_RESUME);
      continue;
    end

    // run_done may still show the last run's end for an edge or two
    if (run_done === 1'b0) running = 1'b1;
    if (running && run_done === 1'b1) begin
      for (int n = 0; n < 16 && irq !== 1'b1; n++) @(posedge clk);
      if (irq !== 1'b1) break;
      continue;
    end

    if (stp_fails_total - popped >= o.pop_level) begin
      stp_pop_all(popped, what);
      continue;
    end

    // a stop without its interrupt holds the run for good
    if (stp_edge - stp_last_access > 3000 && stp_edge - stall_mark > 3000) begin
      reg_read(SM_REG_STATUS, st);
      if (st[SM_ST_STOPPED]) begin
        tb_error($sformatf("%s: STATUS 0x%03h, STOPPED without a STOP interrupt", what, st));
        reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_RESUME);
      end
      stall_mark = stp_edge;
    end
  end

  wait_clk(16);
  stp_pop_all(popped, what);
  stp_mon_en   = 1'b0;
  march_mon_en = 1'b0;
  stp_check_stops(c, what);
  if (o.mode == STP_POLL) stp_check_polls(what);
  tb_check_eq(handled, stp_stops.size(), $sformatf("%s: stops handled against STOP interrupts",
                                                   what));
  tb_check_eq(popped, m.recs.size(), $sformatf("%s: records popped", what));
endtask

// ============================================================================
// Checks of every stop of a run
// ============================================================================
task automatic stp_check_stops(march_cfg_t c, string what);
  foreach (stp_stops[k]) begin
    stp_stop_t st;
    string     name;
    st   = stp_stops[k];
    name = $sformatf("%s, stop %0d (irq at edge %0d, RESUME at %0d)", what, k + 1, st.irq_edge,
                     st.resume_edge);
    tb_note($sformatf("%s: %0d failing reads since the last RESUME, %0d operations past the STOP_N-th, last access at %0d, release at %0d, done %0d",
                      name, st.fails, st.last_op - st.nth_op, st.last_edge, st.rel_edge,
                      st.run_done));
    if (st.irq_edge - st.last_edge > STP_DRAIN_EDGES)
      tb_error($sformatf("%s: STOP raised %0d edges after the last macro access, at most %0d",
                         name, st.irq_edge - st.last_edge, STP_DRAIN_EDGES));
    if (st.late != 0)
      tb_error($sformatf("%s: %0d test operations reached the macros between the STOP interrupt and RESUME",
                         name, st.late));
    if (st.grants != 0 || st.requests != 0)
      tb_note($sformatf("%s: %0d cycles of token request from edge %0d and %0d grants in the stop, last release at %0d",
                        name, st.requests, st.request_edge, st.grants, st.pending_rel));
    if (st.resume_tokens)
      tb_error($sformatf("%s: tokens held at the RESUME", name));
    if (st.tokens)
      tb_error($sformatf("%s: tokens still held when STOP was raised (last release at edge %0d)",
                         name, st.rel_edge));
    if (st.fails < c.stop_n)
      tb_error($sformatf("%s: STOP after %0d failing reads issued since START or RESUME, STOP_N is %0d",
                         name, st.fails, c.stop_n));
    else if (st.last_op - st.nth_op > MARCH_STOP_SLACK)
      tb_error($sformatf("%s: issue went on %0d operations past the STOP_N-th failing read",
                         name, st.last_op - st.nth_op));
    if (st.resume_edge < 0 && !(stp_end_open && k == stp_stops.size() - 1))
      tb_error($sformatf("%s: never resumed", name));
  end
  if (stp_new_fails >= c.stop_n && !stp_pending)
    tb_error($sformatf("%s: %0d failing reads after the last RESUME and no STOP", what,
                       stp_new_fails));
  if (stp_unheld != 0)
    tb_error($sformatf("%s: %0d test operations reached the macros without tokens", what,
                       stp_unheld));
  if (stp_beyond != 0)
    tb_error($sformatf("%s: %0d macro accesses beyond the model's", what, stp_beyond));
  tb_note($sformatf("%s: %0d stops, %0d RESUMEs taken, %0d RESUMEs while running, run_done at edge %0d",
                    what, stp_stops.size(), stp_resumes_taken, stp_resumes_idle, stp_done_edge));
endtask

// STATUS with STOPPED is readable only once the interrupt has risen, at most
// two edges after the read that first shows it
function automatic void stp_check_polls(string what);
  int k;
  k = 0;
  foreach (stp_status_edge[n]) begin
    if (!stp_status_data[n][SM_ST_STOPPED]) continue;
    if (n > 0 && stp_status_data[n - 1][SM_ST_STOPPED]) continue;
    if (k >= stp_stops.size()) begin
      tb_error($sformatf("%s: STATUS 0x%03h at edge %0d with STOPPED, no STOP interrupt", what,
                         stp_status_data[n], stp_status_edge[n]));
      return;
    end
    if (stp_stops[k].irq_edge > stp_status_edge[n] + 2)
      tb_error($sformatf("%s: STATUS with STOPPED at edge %0d, STOP interrupt only at %0d", what,
                         stp_status_edge[n], stp_stops[k].irq_edge));
    k++;
  end
  if (k != stp_stops.size())
    tb_error($sformatf("%s: %0d STOP interrupts, STATUS showed %0d stops", what,
                       stp_stops.size(), k));
endfunction

// End of a run against the model of the same run without stops
task automatic stp_finish(march_cfg_t c, march_model_t m, string what);
  bit [31:0] st;
  bit [31:0] data;
  sm_tb_sb_pkg::slot_status_t seen_status;
  march_check_accesses(m, 1'b0);
  reg_read(SM_REG_STATUS, st);
  tb_check(!st[SM_ST_BUSY] && st[SM_ST_DONE] && !st[SM_ST_STOPPED] && !st[SM_ST_TOKENS] &&
           !st[SM_ST_SESSION], $sformatf("%s: STATUS 0x%03h at the end", what, st));
  tb_check(st[SM_ST_PASS] == m.pass, $sformatf("%s: PASS %0d, expected %0d", what,
                                               st[SM_ST_PASS], m.pass));
  tb_check(run_done === 1'b1 && quiesce_req === '0, $sformatf("%s: run_done or quiesce", what));
  status_mon.read_status(seen_status);
  march_sb.compare_status(seen_status, march_sb.predicted_status(), {" ", what});
  reg_read(SM_REG_SESS_COUNT, data);
  tb_check_eq(data, m.sessions.size(), $sformatf("%s: SESS_COUNT", what));
  reg_read(SM_REG_FIFO_STAT, data);
  tb_check(data[8] && !data[10], $sformatf("%s: FIFO_STAT 0x%03h at the end", what, data));
  for (int s = 0; s < S; s++) if (c.enable[s]) march_sb.compare_image(s, c.addr_lo, c.addr_hi);
  reg_write(SM_REG_INT_EN, 32'h0);
  reg_write(SM_REG_INT_STATUS, 32'h1FF);
endtask

// ============================================================================
// Set-ups
// ============================================================================
function automatic march_cfg_t stp_cfg(bit [15:0] slots, int algo, int lo, int hi, int bgsel,
                                       int stop_n);
  march_cfg_t c;
  c          = new();
  c.parallel = 1'b1;
  c.algo     = algo;
  c.log_en   = 1'b1;
  c.stop_n   = stop_n;
  c.bgsel    = 5'(bgsel);
  c.addr_lo  = lo;
  c.addr_hi  = hi;
  foreach (c.enable[s]) c.enable[s] = slots[s];
  return c;
endfunction

task automatic stp_faults(march_model_t m, fault_t faults[$]);
  march_load(m, 1'b1);
  foreach (faults[i]) march_fault(m, faults[i]);
endtask

// ----------------------------------------------------------------------------
// Memory 4, every word stuck at 1 in bit 0, MATS+ over words 0 to 15 with
// STOP_N 2 and STATUS read back to back. Its r0 reads fail one cycle in two.
// ----------------------------------------------------------------------------
task automatic test_stop_drain_mats();
  march_cfg_t   c;
  march_model_t m;
  stp_opts_t    o;
  fault_t       faults[$];
  int           stops;
  if (S < 5 || slot_words(4) != 1536 || slot_width(4) != 16) begin
    tb_error("stop_drain_mats needs memory 4 of the delivered table");
    return;
  end
  c = stp_cfg(16'h0010, SM_ALGO_MATS, 0, 15, 5'h01, 2);
  c.parallel = 1'b0;
  m = new();
  for (int a = 0; a < slot_words(4); a++) faults.push_back(make_fault(FK_SAF, 4, a, 0, .value(1'b1)));
  stp_faults(m, faults);
  o = stp_default_opts(STP_POLL);
  stp_run(c, m, o, "MATS+ STOP_N 2", stops);
  tb_check_eq(m.recs.size(), 16, "model records of r0 over 16 words stuck at 1");
  tb_check(stops >= 2, $sformatf("%0d stops over 16 failing reads with STOP_N 2", stops));
  stp_finish(c, m, "MATS+ STOP_N 2");
endtask

// ----------------------------------------------------------------------------
// Table SM_CONFIG_PLAIN: slots 1 to 3 in one session, March C- over words 0
// to 19 with three backgrounds, three stuck-at cells a memory and STOP_N 1.
// Memory 3 fails first, at word 19 in element 1, and the r1 read of its
// word 2 in element 2 fails next, a few operations later. The cells of
// memories 1 and 2 hold the value element 1 reads, so they fail from
// element 2 on.
// ----------------------------------------------------------------------------
task automatic test_stop_drain_plain();
  march_cfg_t   c;
  march_model_t m;
  stp_opts_t    o;
  fault_t       faults[$];
  int           stops;
  int           cells[9][3] = '{'{3, 19, 3}, '{3, 2, 7}, '{3, 11, 20},
                                '{1, 5, 2}, '{1, 12, 8}, '{1, 17, 0},
                                '{2, 8, 1}, '{2, 14, 6}, '{2, 4, 3}};
  if (S != 4 || slot_words(3) != 100 || slot_two_port(3) != 0) begin
    tb_error("stop_drain_plain needs the table SM_CONFIG_PLAIN");
    return;
  end
  for (int mode = 0; mode < 2; mode++) begin
    string what;
    what = (mode == 0) ? "plain, STATUS polled" : "plain, registers read at each stop";
    c = stp_cfg(16'h000E, SM_ALGO_MARCHC, 0, 19, 5'h07, 1);
    m = new();
    faults.delete();
    foreach (cells[i]) begin
      int  s;
      bit  value;
      s     = cells[i][0];
      value = m.background(s, cells[i][1], SM_BG_SOLID, 0, 1'b0) >> cells[i][2];
      if (s == 3 && cells[i][1] == 19) value = ~value;
      faults.push_back(make_fault(FK_SAF, s, cells[i][1], cells[i][2], .value(value)));
    end
    stp_faults(m, faults);
    o = stp_default_opts(mode == 0 ? STP_POLL : STP_INSPECT);
    o.pop_level = 24;
    stp_run(c, m, o, what, stops);
    if (m.recs.size() >= 2) begin
      tb_check(m.recs[0].mem == 3 && m.recs[0].elem == 1 && m.recs[0].addr == 19,
               $sformatf("model's first fail %s", sm_ref_pkg::rec_str(m.recs[0])));
      tb_check(m.recs[1].mem == 3 && m.recs[1].elem == 2 && m.recs[1].addr == 2,
               $sformatf("model's second fail %s", sm_ref_pkg::rec_str(m.recs[1])));
    end else tb_error($sformatf("model gives %0d records", m.recs.size()));
    tb_check(stops >= 2, $sformatf("%s: %0d stops", what, stops));
    stp_finish(c, m, what);
  end
endtask

// ----------------------------------------------------------------------------
// Four failing memories in one session (slots 4, 5, 9 and 12: read latency 1
// and 2, single and two-port), March C- over words 0 to 47, three stuck-at
// cells each. STOP_N 2 and 1, each resumed two edges after irq and then
// with the registers read at every stop. The STOP_N 1 run with fast RESUME
// also writes a RESUME while a stopping read is in flight and a second
// RESUME right behind each one, both of which must be ignored.
// ----------------------------------------------------------------------------
task automatic test_stop_drain_parallel();
  march_cfg_t   c;
  march_model_t m;
  stp_opts_t    o;
  fault_t       faults[$];
  int           stops;
  int           slots[4] = '{4, 5, 9, 12};
  if (S < 13 || slot_two_port(9) == 0) begin
    tb_error("stop_drain_parallel needs slots 4, 5, 9 and 12 of the delivered table");
    return;
  end
  foreach (slots[i]) begin
    bit used[int];
    used.delete();
    for (int n = 0; n < 3; n++) begin
      fault_t f;
      if (sm_ref_pkg::draw_fault(sm_ref_pkg::FC_SAF, slots[i], 0, 47, 0, 0, used, f)) begin
        faults.push_back(f);
        tb_note($sformatf("fault %s", fault_name(f)));
      end
    end
  end
  for (int run = 0; run < 4; run++) begin
    string what;
    int    stop_n;
    stop_n = (run < 2) ? 2 : 1;
    c = stp_cfg(16'h1230, SM_ALGO_MARCHC, 0, 47, 5'h01, stop_n);
    m = new();
    stp_faults(m, faults);
    o = stp_default_opts(run % 2 == 0 ? STP_FAST : STP_INSPECT);
    if (run == 2) begin
      o.double_resume = 1'b1;
      o.early_resume  = 1'b1;
    end
    what = $sformatf("four memories, STOP_N %0d, %s", stop_n,
                     run % 2 == 0 ? "RESUME two edges after irq" : "registers read at each stop");
    stp_run(c, m, o, what, stops);
    tb_check(m.recs.size() >= 8, $sformatf("model gives %0d records", m.recs.size()));
    tb_check(stops >= 2, $sformatf("%s: %0d stops for %0d records", what, stops,
                                   m.recs.size()));
    tb_check_eq(stops, stp_resumes_taken + (stp_pending ? 1 : 0),
                $sformatf("%s: STOP interrupts against RESUMEs taken", what));
    stp_finish(c, m, what);
  end
endtask

// ----------------------------------------------------------------------------
// The STOP_N-th fail on the last read of the run. Memories 4 and 12 hold a
// cell stuck at 1 in bit 0 of word 15, which fails the r0 read of word 15 in
// element 1 and in element 3, the run's last operation. STOP_N 2 stops in
// element 1 and at the end, STOP_N 4 at the end alone. The stop at the end
// leaves DONE and STOPPED set, and RESUME, or in the third run START, clears
// STOPPED. The fourth run is sequential with the cell in memory 4 alone, so
// its stop comes on the last read of the first session and must hold the
// second session, tokens included, until RESUME.
// ----------------------------------------------------------------------------
task automatic test_stop_at_run_end();
  march_cfg_t   c;
  march_model_t m;
  stp_opts_t    o;
  fault_t       faults[$];
  bit [31:0]    prog[$];
  bit [31:0]    st;
  int           stops;
  int           stop_values[4] = '{2, 4, 2, 2};
  if (S < 13) begin
    tb_error("stop_at_run_end needs slots 4 and 12 of the delivered table");
    return;
  end
  prog.push_back(uc("up col w0"));
  prog.push_back(uc("up col r0 w1"));
  prog.push_back(uc("down col r1 w0"));
  prog.push_back(uc("up col r0"));
  faults.push_back(make_fault(FK_SAF, 4, 15, 0, .value(1'b1)));
  faults.push_back(make_fault(FK_SAF, 12, 15, 0, .value(1'b1)));
  foreach (stop_values[run]) begin
    string what;
    what = $sformatf("stop at the end, STOP_N %0d%s", stop_values[run],
                     run == 2 ? ", then START" : run == 3 ? ", sequential" : "");
    c = stp_cfg(16'h1010, SM_ALGO_UCODE, 0, 15, 5'h01, stop_values[run]);
    c.set_program(prog);
    m = new();
    if (run == 3) begin
      c.parallel = 1'b0;
      faults.delete();
      faults.push_back(make_fault(FK_SAF, 4, 15, 0, .value(1'b1)));
    end
    stp_faults(m, faults);
    o = stp_default_opts(STP_INSPECT);
    if (run == 2) o.end_action = STP_END_START;
    stp_run(c, m, o, what, stops);
    tb_check_eq(m.recs.size(), run == 3 ? 2 : 4, {what, ": model records"});
    tb_check_eq(stops, (stop_values[run] == 2 && run != 3) ? 2 : 1, {what, ": stops"});
    tb_check_eq(stp_end_stops, run == 3 ? 0 : 1, {what, ": stops read with DONE set"});
    if (run != 2) begin
      stp_finish(c, m, what);
      continue;
    end

    // START clears STOPPED of the ended run
    reg_read(SM_REG_STATUS, st);
    tb_check(st[SM_ST_STOPPED] && st[SM_ST_DONE] && !st[SM_ST_BUSY],
             $sformatf("%s: STATUS 0x%03h before START", what, st));
    c.stop_n = 0;
    march_program(c);
    reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_START);
    reg_read(SM_REG_STATUS, st);
    tb_check(!st[SM_ST_STOPPED] && st[SM_ST_BUSY] && !st[SM_ST_DONE],
             $sformatf("%s: STATUS 0x%03h after START", what, st));
    wait_status_bit(SM_ST_BUSY, 1'b0, 4000, what);
    reg_read(SM_REG_STATUS, st);
    tb_check(!st[SM_ST_STOPPED] && st[SM_ST_DONE] && !st[SM_ST_PASS],
             $sformatf("%s: STATUS 0x%03h after the run without STOP_N", what, st));
    reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
    reg_write(SM_REG_INT_EN, 32'h0);
    reg_write(SM_REG_INT_STATUS, 32'h1FF);
  end
endtask

// ----------------------------------------------------------------------------
// Dispatcher
// ----------------------------------------------------------------------------
task automatic run_stop_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "stop_drain_mats":     test_stop_drain_mats();
    "stop_drain_plain":    test_stop_drain_plain();
    "stop_drain_parallel": test_stop_drain_parallel();
    "stop_at_run_end":     test_stop_at_run_end();
    default:               found = 1'b0;
  endcase
endtask
