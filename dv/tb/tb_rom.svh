// ============================================================================
// tb_rom.svh : ROM slots of the top-level bench
// ============================================================================

  // ==========================================================================
  // ROM nets of the node
  // ==========================================================================
  localparam int R = SM_ROMS;

  wire  [R-1:0]             rom_req          = node.rom_req;
  wire  [R*SM_ADDR_W-1:0]   rom_addr         = node.rom_addr;
  wire  [R-1:0]             rom_ready        = node.rom_ready;
  wire  [R-1:0]             rom_rvalid       = node.rom_rvalid;
  wire  [R*SM_DATA_W-1:0]   rom_rdata        = node.rom_rdata;
  wire  [R-1:0]             rom_mem_en       = node.rom_mem_en;
  wire  [R*SM_ADDR_W-1:0]   rom_mem_addr     = node.rom_mem_addr;
  wire  [R*SM_DATA_W-1:0]   rom_mem_rdata    = node.rom_mem_rdata;
  wire  [R-1:0]             rom_quiesce_req  = node.rom_quiesce_req;
  wire  [R-1:0]             rom_quiesce_mode = node.rom_quiesce_mode;
  wire  [R-1:0]             rom_quiesce_ack  = node.rom_quiesce_ack;

  // ==========================================================================
  // Monitor settings and counts
  // ==========================================================================
  bit          rom_stream_check = 1'b1;  // test reads follow the signature stream
  int          rom_share_n;              // transparent share, 0 leaves it unchecked
  int          rom_share_w;

  int unsigned rom_test_reads[SM_ROM_MAX];       // since the last quiesce rise
  int unsigned rom_test_reads_total[SM_ROM_MAX];
  int unsigned rom_sessions_seen[SM_ROM_MAX];    // quiesce rises
  int unsigned rom_complete_streams[SM_ROM_MAX]; // sessions whose stream was read whole
  int unsigned rom_monitor_errors;
  longint      rom_last_test_read[SM_ROM_MAX];
  longint      rom_transparent_reads[SM_ROM_MAX][$];

  // Quiesce rises of both kinds, in order, with the token request that
  // followed them
  typedef struct {
    longint    cycle;
    bit [15:0] ram;
    bit [3:0]  roms;
    bit        mode;
    bit [15:0] ram_dropped;
    bit [3:0]  rom_dropped;
    int        tokens;
  } rom_rise_t;

  rom_rise_t   rom_rises[$];
  bit          rom_rise_open;

  // Outputs of the run, sampled every cycle
  longint      rom_done_cycle = -1;      // first cycle with run_done high
  int unsigned rom_pass_high_cycles;

  function automatic void rom_monitor_error(string msg);
    rom_monitor_errors++;
    tb_error(msg);
  endfunction

  function automatic void rom_monitor_clear();
    rom_rises.delete();
    rom_rise_open        = 1'b0;
    rom_done_cycle       = -1;
    rom_pass_high_cycles = 0;
    for (int r = 0; r < SM_ROM_MAX; r++) begin
      rom_test_reads[r]       = 0;
      rom_test_reads_total[r] = 0;
      rom_sessions_seen[r]    = 0;
      rom_complete_streams[r] = 0;
      rom_transparent_reads[r].delete();
    end
  endfunction

  // Address of read k (from 0) of the stream of ROM r, -1 beyond its end
  function automatic int rom_stream_addr(int r, int unsigned k);
    int n = rom_words(r);
    if (k < n) return int'(k);
    if (k < 2 * n) return 2 * n - 1 - int'(k);
    return -1;
  endfunction

  // ==========================================================================
  // Test reads at the macro pins
  // ==========================================================================
  // A test read is an enable that matches no functional take of the same
  // cycle at its address. It is allowed only while the request and the
  // acknowledgement of its ROM are both high, that is in test or
  // transparent mode and never after the request has fallen.
  bit [R-1:0]  rom_qreq_prev;
  bit [15:0]   ram_qreq_prev;
  bit [R-1:0]  rom_qack_prev;
  bit [15:0]   ram_qack_prev;
  bit          rom_pwr_req_prev;

  always @(posedge clk) begin
    bit [15:0] ram_rise;
    bit [3:0]  rom_rise;
    bit        ram_destructive;
    bit        rom_destructive;

    if (armed && por_n === 1'b1) begin
      for (int r = 0; r < R; r++) begin
        automatic bit func_take;
        automatic bit test_read;
        automatic int addr;
        func_take = rom_req[r] === 1'b1 && rom_ready[r] === 1'b1 &&
                    rom_addr[r*SM_ADDR_W +: SM_ADDR_W] === rom_mem_addr[r*SM_ADDR_W +: SM_ADDR_W];
        test_read = rom_mem_en[r] === 1'b1 && !func_take;
        addr      = int'(rom_mem_addr[r*SM_ADDR_W +: SM_ADDR_W]);
        if (!test_read) continue;
        rom_test_reads_total[r]++;
        if (rom_quiesce_req[r] !== 1'b1 || rom_quiesce_ack[r] !== 1'b1)
          rom_monitor_error($sformatf("rom%0d test read of %0d with quiesce request %b, ack %b",
                                      r, addr, rom_quiesce_req[r], rom_quiesce_ack[r]));
        if (rom_stream_check) begin
          automatic int expected;
          expected = rom_stream_addr(r, rom_test_reads[r]);
          if (addr != expected)
            rom_monitor_error($sformatf("rom%0d test read %0d of the session at %0d, stream gives %0d",
                                        r, rom_test_reads[r], addr, expected));
          else if (int'(rom_test_reads[r]) == 2 * rom_words(r) - 1) rom_complete_streams[r]++;
        end
        rom_test_reads[r]++;

        // share of a transparent pass
        if (rom_quiesce_mode[r] === 1'b1) begin
          if (rom_last_test_read[r] == longint'(cycle) - 1)
            rom_monitor_error($sformatf("rom%0d transparent test reads in consecutive cycles", r));
          rom_transparent_reads[r].push_back(longint'(cycle));
          if (rom_share_w > 0) begin
            while (rom_transparent_reads[r].size() > 0 &&
                   rom_transparent_reads[r][0] <= longint'(cycle) - rom_share_w)
              void'(rom_transparent_reads[r].pop_front());
            if (rom_transparent_reads[r].size() > rom_share_n)
              rom_monitor_error($sformatf("rom%0d %0d test reads in %0d cycles, share %0d", r,
                                          rom_transparent_reads[r].size(), rom_share_w,
                                          rom_share_n));
          end
        end
        rom_last_test_read[r] = longint'(cycle);
      end

      // quiesce rises of one key-on session belong to one kind
      ram_rise        = quiesce_req & ~ram_qreq_prev;
      rom_rise        = 4'(rom_quiesce_req & ~rom_qreq_prev);
      ram_destructive = 1'b0;
      rom_destructive = 1'b0;
      for (int s = 0; s < S; s++) if (ram_rise[s] && quiesce_mode[s] === 1'b0) ram_destructive = 1;
      for (int r = 0; r < R; r++)
        if (rom_rise[r] && rom_quiesce_mode[r] === 1'b0) rom_destructive = 1;
      if (ram_destructive && rom_destructive)
        rom_monitor_error($sformatf("quiesce rises of RAM slots %04h and ROMs %01h together",
                                    ram_rise, rom_rise));
      for (int r = 0; r < R; r++)
        if (rom_rise[r]) begin
          rom_sessions_seen[r]++;
          rom_test_reads[r] = 0;
        end

      // session log
      if (ram_rise != '0 || rom_rise != '0) begin
        rom_rise_t entry;
        entry.cycle       = longint'(cycle);
        entry.ram         = ram_rise;
        entry.roms        = rom_rise;
        entry.mode        = (rom_rise != '0) ? |(rom_quiesce_mode & R'(rom_rise))
                                             : |(quiesce_mode & ram_rise);
        entry.ram_dropped = '0;
        entry.rom_dropped = '0;
        entry.tokens      = -1;
        rom_rises.push_back(entry);
        rom_rise_open = 1'b1;
      end
      if (rom_rises.size() > 0) begin
        // a request that falls unacknowledged is a time-out
        rom_rises[$].ram_dropped |= ram_qreq_prev & ~quiesce_req & ~ram_qack_prev &
                                    rom_rises[$].ram;
        rom_rises[$].rom_dropped |= 4'(rom_qreq_prev & ~rom_quiesce_req & ~rom_qack_prev) &
                                    rom_rises[$].roms;
        if (pwr_req === 1'b1 && !rom_pwr_req_prev && rom_rises[$].tokens < 0)
          rom_rises[$].tokens = int'(pwr_req_count);
      end
    end

    // outputs
    if (run_done === 1'b1 && rom_done_cycle < 0) rom_done_cycle = longint'(cycle);
    if (run_pass === 1'b1) rom_pass_high_cycles++;

    rom_qreq_prev    = rom_quiesce_req;
    ram_qreq_prev    = quiesce_req;
    rom_qack_prev    = rom_quiesce_ack;
    ram_qack_prev    = quiesce_ack;
    rom_pwr_req_prev = (pwr_req === 1'b1);
  end

  // ==========================================================================
  // Register helpers
  // ==========================================================================
  function automatic bit [31:0] rom_cfg_word(bit enable, int weight, int group);
    return {23'd0, enable, 4'(group), 4'(weight)};
  endfunction

  task automatic rom_set(int r, bit enable, int weight = 1, int group = 0);
    reg_write(slot_reg(SM_REG_ROM_CFG, r), rom_cfg_word(enable, weight, group));
  endtask

  // ROM_EXP of every ROM in roms with the signature of its fault-free image
  task automatic rom_write_good_exp(bit [3:0] roms);
    for (int r = 0; r < R; r++)
      if (roms[r]) reg_write(slot_reg(SM_REG_ROM_EXP, r), rom_store[r].good_signature());
  endtask

  // Owners of the ROMs: mode expected, acknowledgement and traffic
  task automatic rom_owners_set(bit expect_mode, bit [3:0] never_ack = '0, bit [3:0] traffic = '0,
                                int rate_pct = 100);
    for (int r = 0; r < R; r++) begin
      rom_owner[r].expect_mode = expect_mode;
      rom_owner[r].never_ack   = never_ack[r];
      rom_owner[r].traffic_en  = traffic[r];
      rom_owner[r].rate_pct    = rate_pct;
    end
  endtask

  // Wait until the ROM owners have nothing in flight
  task automatic rom_owners_drain(int max_cycles = 200);
    int count = 0;
    bit busy;
    do begin
      busy = 1'b0;
      for (int r = 0; r < R; r++) if (!rom_owner[r].idle() || rom_req[r] === 1'b1) busy = 1'b1;
      if (busy) @(posedge clk);
      count++;
    end while (busy && count < max_cycles);
    if (busy) tb_error("ROM owners did not drain");
  endtask

  // ==========================================================================
  // Expected ROM results of a run
  // ==========================================================================
  typedef struct {
    bit [3:0]  done;
    bit [3:0]  fail;
    bit [3:0]  unsched;
    bit [3:0]  qtimed;
    rom_sig_t  sig[SM_ROM_MAX];
    bit        pass;
  } rom_expect_t;

  // ROM_SIG takes each compared pass's signature until the first mismatch,
  // which it then keeps. Pass numbers count the ROM's sessions of the run,
  // as the macro models count them from their restart.
  function automatic rom_expect_t rom_predict(const ref cand_plan_t plan, input rom_sig_t exp[SM_ROM_MAX],
                                              input bit [15:0] ram_fail = '0);
    rom_expect_t e;
    int          passes[SM_ROM_MAX];
    e.done    = plan.rom_done;
    e.fail    = '0;
    e.unsched = plan.rom_unsched;
    e.qtimed  = plan.rom_qtimed;
    foreach (e.sig[r]) begin
      e.sig[r]  = '0;
      passes[r] = 0;
    end
    foreach (plan.sessions[i]) begin
      for (int r = 0; r < R; r++) begin
        rom_sig_t sig;
        if (!plan.sessions[i].roms[r]) continue;
        passes[r]++;
        if (plan.sessions[i].rom_dropped[r]) continue;
        sig = rom_store[r].session_signature(plan.sessions[i].sweep, passes[r]);
        if (!e.fail[r]) begin
          e.sig[r] = sig;
          if (sig != exp[r]) e.fail[r] = 1'b1;
        end
      end
    end
    e.pass = (ram_fail == '0) && (plan.unsched == '0) && (plan.qtimed == '0) && (e.fail == '0) &&
             (e.unsched == '0) && (e.qtimed == '0);
    return e;
  endfunction

  // ROM registers and STATUS.PASS against the expectation
  task automatic rom_check_results(rom_expect_t e, string what);
    bit [31:0] data;
    reg_check(SM_REG_ROM_DONE, 32'(e.done), {what, ": ROM_DONE"});
    reg_check(SM_REG_ROM_FAIL, 32'(e.fail), {what, ": ROM_FAIL"});
    reg_check(SM_REG_ROM_UNSCHED, 32'(e.unsched), {what, ": ROM_UNSCHED"});
    reg_check(SM_REG_ROM_QTIMED, 32'(e.qtimed), {what, ": ROM_QTIMED"});
    for (int r = 0; r < R; r++)
      reg_check(slot_reg(SM_REG_ROM_SIG, r), e.sig[r], $sformatf("%s: ROM_SIG[%0d]", what, r));
    reg_read(SM_REG_STATUS, data);
    tb_check(data[SM_ST_DONE] === 1'b1, $sformatf("%s: STATUS 0x%03h without DONE", what, data));
    tb_check(data[SM_ST_PASS] === e.pass,
             $sformatf("%s: STATUS.PASS %b, expected %b", what, data[SM_ST_PASS], e.pass));
    tb_check(run_pass === e.pass, $sformatf("%s: run_pass %b, expected %b", what, run_pass,
                                            e.pass));
  endtask

  // Sessions seen at the quiesce pins against the plan
  task automatic rom_check_sessions(const ref cand_plan_t plan, input string what);
    if (rom_rises.size() != plan.sessions.size())
      tb_error($sformatf("%s: %0d sessions seen, %0d expected", what, rom_rises.size(),
                         plan.sessions.size()));
    foreach (plan.sessions[i]) begin
      cand_sess_t expected = plan.sessions[i];
      if (i >= rom_rises.size()) begin
        tb_error($sformatf("%s: session %0d missing, expected %s", what, i,
                           cand_sess_text(expected)));
        continue;
      end
      if (rom_rises[i].ram != expected.ram || rom_rises[i].roms != expected.roms ||
          rom_rises[i].ram_dropped != expected.ram_dropped ||
          rom_rises[i].rom_dropped != expected.rom_dropped ||
          rom_rises[i].tokens != expected.tokens)
        tb_error($sformatf("%s: session %0d seen ram %04h rom %01h dropped %04h/%01h tokens %0d, expected %s",
                           what, i, rom_rises[i].ram, rom_rises[i].roms, rom_rises[i].ram_dropped,
                           rom_rises[i].rom_dropped, rom_rises[i].tokens,
                           cand_sess_text(expected)));
    end
  endtask

  initial begin
    if (sm_ref_rom_pkg::self_check() != 0) tb_error("ROM reference model fails its self-check");
  end
