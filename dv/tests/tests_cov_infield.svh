// ============================================================================
// tests_cov_infield.svh : hold limit, share, acknowledgement and FIFO of sessions
// ============================================================================

// ============================================================================
// HOLD_LIMIT release timing, March and transparent sessions
// ============================================================================
// A release while the member's quiesce request stays high is a hold release.
// It must come from HOLD_LIMIT cycles after the grant to the slack after
// that, and the request must follow within cov_rereq_max cycles. The grant
// pulse's own cycle may count as held, hence the lower bound of
// HOLD_LIMIT - 1. Between a hold release and the next grant the in-field
// engine issues nothing. A transparent session whose last word ends the
// hold drops its quiesce request in the next cycle instead, which counts as
// the release at the session end.
bit     cov_hold_mon;
int     cov_hold_slot;
int     cov_hold_limit;
int     cov_hold_slack;
int     cov_rereq_max;
bit     cov_hold_granted;
longint cov_hold_grant_t;
longint cov_hold_rel_t;
bit     cov_hold_wait_req;
bit     cov_hold_wait_grant;
int     cov_hold_ops;
int     cov_hold_releases;
int     cov_end_releases;
int     cov_hold_worst;

task automatic cov_hold_start(int slot, int limit, int slack, int rereq_max);
  cov_hold_slot       = slot;
  cov_hold_limit      = limit;
  cov_hold_slack      = slack;
  cov_rereq_max       = rereq_max;
  cov_hold_granted    = 1'b0;
  cov_hold_wait_req   = 1'b0;
  cov_hold_wait_grant = 1'b0;
  cov_hold_releases   = 0;
  cov_end_releases    = 0;
  cov_hold_worst      = 0;
  cov_hold_mon        = 1'b1;
endtask

always @(posedge clk) begin
  if (cov_hold_mon) begin
    if (cov_hold_wait_req) begin
      if (pwr_req === 1'b1) cov_hold_wait_req = 1'b0;
      else if (longint'(cycle) - cov_hold_rel_t > cov_rereq_max) begin
        tb_error($sformatf("no token request within %0d cycles of a hold release", cov_rereq_max));
        cov_hold_wait_req = 1'b0;
      end
    end
    if (cov_hold_wait_grant && quiesce_req[cov_hold_slot] !== 1'b1) begin
      // the engine finished with the word that ended the hold
      if (longint'(cycle) - cov_hold_rel_t <= 1 && pwr_req !== 1'b1) begin
        cov_hold_releases--;
        cov_end_releases++;
        cov_hold_wait_req = 1'b0;
      end else begin
        tb_error($sformatf("quiesce request of slot %0d fell %0d cycles after a hold release",
                           cov_hold_slot, longint'(cycle) - cov_hold_rel_t));
      end
      cov_hold_wait_grant = 1'b0;
    end
    if (pwr_grant === 1'b1) begin
      if (cov_hold_wait_grant && te_win != null && te_win.total != cov_hold_ops)
        tb_error($sformatf("%0d engine operations between a hold release and the grant",
                           te_win.total - cov_hold_ops));
      cov_hold_wait_grant = 1'b0;
      cov_hold_granted    = 1'b1;
      cov_hold_grant_t    = longint'(cycle);
    end
    if (pwr_rel === 1'b1 && cov_hold_granted) begin
      longint held;
      held             = longint'(cycle) - cov_hold_grant_t;
      cov_hold_granted = 1'b0;
      if (quiesce_req[cov_hold_slot] === 1'b1) begin
        cov_hold_releases++;
        if (held - cov_hold_limit > cov_hold_worst) cov_hold_worst = int'(held - cov_hold_limit);
        if (held < cov_hold_limit - 1 || held > cov_hold_limit + cov_hold_slack)
          tb_error($sformatf("hold release %0d cycles after the grant, HOLD_LIMIT %0d, slack %0d",
                             held, cov_hold_limit, cov_hold_slack));
        cov_hold_rel_t      = longint'(cycle);
        cov_hold_wait_req   = 1'b1;
        cov_hold_wait_grant = 1'b1;
        cov_hold_ops        = (te_win != null) ? te_win.total : 0;
      end else begin
        cov_end_releases++;
      end
    end
  end
end

task automatic cov_hold_limit_test();
  bit        ok;
  bit [15:0] slots = 16'h0200;
  te_model_t m;
  te_cfg_t   c;
  bit [31:0] status;
  int        limits[2] = '{300, 250};

  // March C- on 256 words of slot 1, 1,540 issue cycles against a limit of 200
  pwr.reset_stats();
  set_slots(16'h0002, 3);
  set_window(0, 255);
  reg_write(SM_REG_HOLD_LIMIT, 32'd200);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MARCHC, 1'b0));
  cov_hold_start(1, 200, 16, 2);
  start_run();
  wait_done(100000, ok);
  cov_hold_mon = 1'b0;
  tb_check(run_pass === 1'b1, "March run with a hold limit did not pass");
  $display("hold limit: March session, %0d hold releases, %0d at the end, worst %0d cycles past the limit",
           cov_hold_releases, cov_end_releases, cov_hold_worst);
  tb_check(cov_hold_releases >= 6, $sformatf("%0d hold releases in the March run", cov_hold_releases));
  tb_check(cov_end_releases == 1, $sformatf("%0d releases at the session end", cov_end_releases));
  set_slots(16'hFFFF);
  set_window(0, 16'h3FFF);

  // in-field runs of slot 9 at 8 in 64: 400 operations against limits of
  // 300 and 250 cycles. With 300 the last word ends the last hold.
  foreach (limits[n]) begin
    m = new();
    c = new();
    c.slots  = slots;
    c.port   = 0;
    c.log_en = 1'b0;
    te_load(m, slots, $urandom);
    m.run(c);
    te_mon_clear();
    te_take_snapshot(slots);
    te_program(slots, 0, 8, 64, 1'b0);
    reg_write(SM_REG_HOLD_LIMIT, 32'(limits[n]));
    te_mon_en = 1'b1;
    cov_hold_start(9, limits[n], 4 * 64 + 16, 1);
    te_run(m, slots, 0, 8, 64, 1'b0, status);
    cov_hold_mon = 1'b0;
    wait_clk(8);
    te_mon_en = 1'b0;
    te_check_ops(m, slots);
    te_check_end(m, status);
    te_check_contents(slots, $sformatf("in-field run with a hold limit of %0d", limits[n]));
    $display("hold limit: transparent session, limit %0d, %0d hold releases, %0d at the end, worst %0d cycles past the limit",
             limits[n], cov_hold_releases, cov_end_releases, cov_hold_worst);
    tb_check(cov_hold_releases >= 6, $sformatf("%0d hold releases in the in-field run",
                                               cov_hold_releases));
    tb_check(cov_end_releases == 1, $sformatf("%0d releases at the session end", cov_end_releases));
  end
  reg_write(SM_REG_HOLD_LIMIT, 32'd0);
  te_owners_default(slots);
endtask

// ============================================================================
// In-field share across runs
// ============================================================================
// The first operation of a run waits until the last one of the previous run
// is W cycles old, W being the new run's window. The second run is started
// as soon as the first is done, with a window far longer than the start-up.
task automatic cov_te_share_runs();
  bit [15:0] slots = 16'h1000;
  int        shares[3][2] = '{'{8, 64}, '{16, 400}, '{2, 20}};
  longint    last_t;
  bit [31:0] status;

  last_t = -1;
  foreach (shares[n]) begin
    te_model_t m;
    te_cfg_t   c;
    longint    gap;
    m = new();
    c = new();
    c.slots  = slots;
    c.port   = 0;
    c.log_en = 1'b0;
    te_load(m, slots, $urandom);
    m.run(c);
    te_mon_clear();
    te_take_snapshot(slots);
    te_program(slots, 0, shares[n][0], shares[n][1], 1'b0);
    te_mon_en = 1'b1;
    te_run(m, slots, 0, shares[n][0], shares[n][1], 1'b0, status);
    te_check_ops(m, slots);
    te_check_end(m, status);
    te_check_contents(slots, $sformatf("run %0d", n));
    if (te_seen[12].size() == 0) begin
      tb_error($sformatf("run %0d: no engine operation seen", n));
      continue;
    end
    if (last_t >= 0) begin
      gap = te_seen[12][0].t - last_t;
      $display("share across runs: run %0d at %0d in %0d started %0d cycles after the last operation of run %0d",
               n, shares[n][0], shares[n][1], gap, n - 1);
      tb_check(gap >= shares[n][1],
               $sformatf("run %0d started %0d cycles after the last operation, window %0d", n, gap,
                         shares[n][1]));
    end
    last_t = te_seen[12][te_seen[12].size() - 1].t;
  end
  te_mon_en = 1'b0;
  te_owners_default(slots);
endtask

// ============================================================================
// An owner that keeps its acknowledgement high after the request falls
// ============================================================================
// The owner model reports a request raised while its acknowledgement is
// still high. Its ready check is off, because the specification does not say
// whether a slot whose request has fallen is in test mode while the
// acknowledgement stays high.
task automatic cov_te_run_quiet(bit [15:0] slots, string what, output bit [31:0] status);
  te_model_t m;
  te_cfg_t   c;
  m = new();
  c = new();
  c.slots  = slots;
  c.port   = 0;
  c.log_en = 1'b0;
  te_load(m, slots, $urandom);
  m.run(c);
  te_mon_clear();
  te_take_snapshot(slots);
  te_program(slots, 0, 16, 16, 1'b0);
  te_mon_en = 1'b1;
  te_run(m, slots, 0, 16, 16, 1'b0, status);
  te_mon_en = 1'b0;
  te_check_contents(slots, what);
endtask

task automatic cov_ack_hold();
  bit        ok;
  bit [31:0] status;
  bit [31:0] data;
  int        reqs;

  owner[12].ack_hold    = 60;
  owner[12].check_ready = 1'b0;

  // four sequential March sessions of slot 12
  set_slots(16'h1000);
  set_window(0, 63);
  reg_write(SM_REG_LOOPS, 32'd4);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MATS, 1'b0));
  reqs = owner[12].quiesce_reqs;
  start_run();
  wait_done(100000, ok);
  tb_check(run_pass === 1'b1, "March run with a late acknowledgement fall did not pass");
  reg_check(SM_REG_SESS_COUNT, 32'd4, "SESS_COUNT");
  tb_check(owner[12].quiesce_reqs - reqs == 4,
           $sformatf("%0d quiesce requests for four sessions", owner[12].quiesce_reqs - reqs));
  reg_write(SM_REG_LOOPS, 32'd1);

  // an in-field run at once after the March run, then a March run at once
  // after the in-field run
  cov_te_run_quiet(16'h1000, "in-field run after a March run", status);
  tb_check(status[sm_ref_te_pkg::TE_ST_DONE] && !status[sm_ref_te_pkg::TE_ST_ABORTED],
           $sformatf("TE_STATUS %08h", status));
  reg_check(SM_REG_TE_QTIMED, 32'h0, "TE_QTIMED");
  owner[12].expect_mode = 1'b0;
  start_run();
  wait_done(100000, ok);
  tb_check(run_pass === 1'b1, "March run after an in-field run did not pass");

  // a hold longer than QTIMEOUT drops the memory from the in-field run
  owner[12].ack_hold = 300;
  reg_write(SM_REG_QTIMEOUT, 32'd100);
  cov_te_run_quiet(16'h1000, "warm-up in-field run", status);
  owner[12].expect_mode = 1'b1;
  reqs = owner[12].quiesce_reqs;
  reg_write_expect(SM_REG_TE_CTRL, 32'h1 << SM_TE_CTRL_START, 1'b0, "in-field START");
  te_wait_done(5000, ok, status);
  reg_read(SM_REG_TE_QTIMED, data);
  $display("ack hold: in-field run %08h while the acknowledgement stays high, TE_QTIMED %04h",
           status, data[15:0]);
  tb_check_eq(data, 32'h1000, "TE_QTIMED after waiting on the acknowledgement");
  tb_check(owner[12].quiesce_reqs == reqs, "quiesce request raised for the dropped memory");
  tb_check(status[sm_ref_te_pkg::TE_ST_DONE] && status[11:8] == 4'd12,
           $sformatf("TE_STATUS %08h, DONE and SLOT 12 of the dropped memory expected", status));

  // TESTMODE written while the acknowledgement of a March session is still
  // high: the request waits for it to fall, then test mode follows
  wait_clk(400);
  owner[12].ack_hold    = 200;
  owner[12].expect_mode = 1'b0;
  start_run();
  wait_done(100000, ok);
  tb_check(quiesce_ack[12] === 1'b1, "acknowledgement still high after the March run");
  reqs = owner[12].quiesce_reqs;
  reg_write(SM_REG_TESTMODE, 32'h100 | 32'd12);
  wait_clk(20);
  tb_check(quiesce_req[12] === 1'b0 && quiesce_ack[12] === 1'b1,
           "test-mode request raised while the acknowledgement is high");
  wait_status_bit(8, 1'b1, 400, "test mode after the acknowledgement fell");
  tb_check(owner[12].quiesce_reqs == reqs + 1, "one test-mode request");
  reg_write(SM_REG_TESTMODE, 32'd12);
  wait_status_bit(8, 1'b0, 400, "test mode off");

  // TE ABORT while the engine waits for the acknowledgement to fall
  wait (quiesce_ack[12] === 1'b0);
  owner[12].ack_hold = 300;
  start_run();
  wait_done(100000, ok);
  owner[12].expect_mode = 1'b1;
  reqs = owner[12].quiesce_reqs;
  reg_write_expect(SM_REG_TE_CTRL, 32'h1 << SM_TE_CTRL_START, 1'b0, "in-field START");
  wait_clk(30);
  reg_write(SM_REG_TE_CTRL, 32'h1 << SM_TE_CTRL_ABORT);
  te_wait_done(2000, ok, status);
  tb_check(status[sm_ref_te_pkg::TE_ST_ABORTED] && status[sm_ref_te_pkg::TE_ST_DONE],
           $sformatf("TE_STATUS %08h after ABORT in the wait", status));
  tb_check(owner[12].quiesce_reqs == reqs, "quiesce request raised for the aborted run");
  reg_check(SM_REG_TE_QTIMED, 32'h0, "TE_QTIMED after ABORT in the wait");

  wait_clk(400);
  owner[12].ack_hold    = 0;
  owner[12].check_ready = 1'b1;
  owner[12].expect_mode = 1'b0;
  reg_write(SM_REG_QTIMEOUT, 32'd1024);
  reg_write(SM_REG_TE_SLOTS, 32'h0);
  set_slots(16'hFFFF);
endtask

// ============================================================================
// In-field fail records with the fail FIFO full
// ============================================================================
// A port-B read fault on slots 9 and 14 fails every check of an in-field run
// on port B, 228 records against the 64 of the FIFO. Nothing is read until
// the FIFO is full. The engine must then stop at its next failing word, lose
// no record, and go on once the records are read.
task automatic cov_te_fifo_full();
  bit [15:0] slots = 16'h4200;
  te_model_t m;
  te_cfg_t   c;
  fault_t    f;
  bit [31:0] fs;
  bit [31:0] status;
  longint    t0;
  int        ops_then;
  bit        full_seen;

  m = new();
  c = new();
  c.slots  = slots;
  c.port   = 1;
  c.log_en = 1'b1;
  te_load(m, slots, $urandom);
  f = make_fault(FK_B_RD, 9, 0, 3, .value(1'($urandom)));
  mem[9].add_fault(f);
  m.mem[9].add_fault(f);
  f = make_fault(FK_B_RD, 14, 0, 11, .value(1'($urandom)));
  mem[14].add_fault(f);
  m.mem[14].add_fault(f);
  m.run(c);
  tb_check(m.recs.size() > 80, $sformatf("model gives %0d records, over 80 needed", m.recs.size()));

  te_owners_default('1);
  te_mon_clear();
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
  te_program(slots, 1, 8, 64, 1'b1);
  te_mon_en    = 1'b1;
  te_win       = new(8, 64);
  te_recs_seen = 0;
  te_start(1, 1'b0, "in-field START");
  t0        = longint'(cycle);
  full_seen = 1'b0;
  do begin
    wait_clk(16);
    reg_read(SM_REG_FIFO_STAT, fs);
    if (fs[10]) tb_error("fail FIFO OVERFLOW set");
    if (fs[9] && !full_seen) begin
      full_seen = 1'b1;
      wait_clk(2000);
      ops_then = te_win.total;
      wait_clk(500);
      tb_check(te_win.total == ops_then,
               $sformatf("%0d engine operations with the fail FIFO full", te_win.total - ops_then));
      reg_read(SM_REG_TE_STATUS, status);
      tb_check(status[sm_ref_te_pkg::TE_ST_BUSY] && !status[sm_ref_te_pkg::TE_ST_DONE],
               $sformatf("TE_STATUS %08h while the FIFO is full", status));
      reg_check(SM_REG_FIFO_STAT, 32'h240, "FIFO_STAT full, 64 records", 32'h77F);
      reg_check(SM_REG_INT_STATUS, 32'h1 << SM_INT_FIFO, "FIFO_FULL interrupt",
                32'h1 << SM_INT_FIFO);
    end
    if (full_seen) te_drain(m);
    reg_read(SM_REG_TE_STATUS, status);
  end while (!(status[sm_ref_te_pkg::TE_ST_DONE] && !status[sm_ref_te_pkg::TE_ST_BUSY]) &&
             longint'(cycle) - t0 < 200000);
  wait_clk(64);
  te_drain(m);
  te_mon_en = 1'b0;
  $display("in-field FIFO full: %0d records, %0d drained, FIFO full seen %0d", m.recs.size(),
           te_recs_seen, full_seen);
  tb_check(full_seen, "fail FIFO never full");
  tb_check(te_recs_seen == m.recs.size(),
           $sformatf("%0d in-field fail records, model has %0d", te_recs_seen, m.recs.size()));
  te_check_ops(m, slots);
  te_check_end(m, status);
  mem[9].clear_faults();
  mem[14].clear_faults();
  te_owners_default('1);
endtask


// ============================================================================
// In-field run ending with its record pending
// ============================================================================
// A March run leaves exactly 64 records unread (every read of slot 12 fails).
// The in-field run then finds one mismatch, at the last word of slot 12,
// whose record must wait. DONE may follow only once that record is in the
// FIFO, after software has read one record.
task automatic cov_te_last_record();
  bit [31:0] prog[$];
  bit [31:0] status;
  bit [31:0] fs;
  bit [31:0] w0;
  bit [31:0] w1;
  bit        ok;
  int        count;

  set_slots(16'h1000);
  set_window(0, 63);
  reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_FIFO_CLR);
  reg_write(SM_REG_MODE, mode_word(1'b1, SM_ALGO_UCODE, 1'b1));
  reg_write(SM_REG_PROG, 32'd2);
  reg_write(slot_reg(SM_REG_UCODE, 0), uc("up col w0"));
  reg_write(slot_reg(SM_REG_UCODE, 1), uc("up col r1"));
  start_run();
  wait_done(100000, ok);
  reg_check(SM_REG_FIFO_STAT, 32'h240, "64 records left by the March run", 32'h77F);

  mem[12].clear_faults();
  mem[12].add_fault(make_fault(FK_SAF, 12, 63, 5, .value(1'b1)));
  owner[12].expect_mode = 1'b1;
  reg_write(SM_REG_TE_SHARE, sm_ref_te_pkg::te_share_word(16, 16));
  reg_write(SM_REG_TE_SLOTS, 32'h1 << 12);
  reg_write_expect(SM_REG_TE_CTRL, 32'h1 << SM_TE_CTRL_START, 1'b0, "in-field START");

  // the run reaches its last word and holds there
  count = 0;
  do begin
    wait_clk(50);
    reg_read(SM_REG_TE_FAIL, status);
    count++;
  end while (status == 0 && count < 400);
  tb_check(status == 32'h1000, $sformatf("TE_FAIL %04h", status[15:0]));
  wait_clk(500);
  reg_read(SM_REG_TE_STATUS, status);
  tb_check(status[sm_ref_te_pkg::TE_ST_BUSY] && !status[sm_ref_te_pkg::TE_ST_DONE],
           $sformatf("TE_STATUS %08h with the record waiting", status));
  reg_read(SM_REG_FIFO_STAT, fs);
  tb_check(fs[9] && !fs[10], $sformatf("FIFO_STAT %08h with the record waiting", fs));

  // one record read: the in-field record enters, then DONE
  reg_read(SM_REG_FIFO_DATA0, w0);
  reg_read(SM_REG_FIFO_DATA1, w1);
  te_wait_done(2000, ok, status);
  tb_check(status[sm_ref_te_pkg::TE_ST_FAIL], $sformatf("TE_STATUS %08h", status));
  reg_check(SM_REG_FIFO_STAT, 32'h240, "FIFO full again with the in-field record", 32'h77F);
  for (int n = 0; n < 64; n++) begin
    reg_read(SM_REG_FIFO_DATA0, w0);
    reg_read(SM_REG_FIFO_DATA1, w1);
  end
  $display("in-field last record: %s", sm_ref_pkg::rec_fields(w0, w1));
  tb_check(w0[31] && w0[13:0] == 14'd63 && w0[25:22] == 4'd12 && w0[29:26] == 4'd15 &&
           w0[20:14] == 7'd5 && w1[2:0] == 3'd2,
           $sformatf("last record %08h %08h is not the in-field check of word 63 bit 5", w0, w1));
  reg_check(SM_REG_FIFO_STAT, 32'h100, "FIFO empty at the end", 32'h77F);
  owner[12].expect_mode = 1'b0;
  mem[12].clear_faults();
  reg_write(SM_REG_TE_SLOTS, 32'h0);
  reg_write(SM_REG_TE_SHARE, sm_ref_te_pkg::te_share_word(8, 64));
  set_slots(16'hFFFF);
endtask
