// ============================================================================
// tests_reset.svh : each reset alone under traffic
// ============================================================================

typedef enum int {
  RK_POR,
  RK_CORE,
  RK_TAP
} reset_kind_e;

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------
bit          reset_apb_stop;
bit          reset_apb_idle = 1'b1;
int unsigned reset_apb_reads;

// Back-to-back reads of ID, so that transfers straddle every reset edge
task automatic reset_apb_traffic();
  bit [31:0] data;
  bit        err;
  reset_apb_reads = 0;
  reset_apb_idle  = 1'b0;
  while (!reset_apb_stop) begin
    apb.read(SM_REG_ID, data, err);
    if (err || data !== SM_ID_VALUE)
      tb_error($sformatf("ID read around a reset: err %b data 0x%08h", err, data));
    reset_apb_reads++;
  end
  reset_apb_idle = 1'b1;
endtask

function automatic int total_macro_writes();
  int sum = 0;
  for (int s = 0; s < S; s++) sum += mem[s].writes;
  return sum;
endfunction

// A run of three slots that keeps a session busy for a few thousand cycles
localparam bit [15:0] RESET_RUN_SLOTS = 16'h2202;   // slots 1, 9, 13

task automatic reset_setup_run();
  set_slots(RESET_RUN_SLOTS);
  set_window(0, 199);
  reg_write(SM_REG_MODE, mode_word(1'b1, SM_ALGO_MARCHC, 1'b1));
  reg_write(SM_REG_LOOPS, 32'd2);
  reg_write(SM_REG_INT_EN, 32'h1F);
  reg_write(SM_REG_BD_ADDR, 32'h0002_0123);
  for (int s = 0; s < S; s++) begin
    owner[s].addr_hi    = (slot_words(s) < 40 ? slot_words(s) : 40) - 1;
    owner[s].traffic_en = !RESET_RUN_SLOTS[s];
  end
  start_run();
endtask

// Wait until the session holds its tokens, then a little longer
task automatic reset_wait_session(int extra);
  int count = 0;
  while (pwr.held[0] == 0 && count < 5000) begin
    wait_clk(1);
    count++;
  end
  if (pwr.held[0] == 0) tb_error("session never got its tokens");
  wait_clk(extra);
endtask

// Ports and macros quiet while the reset is applied
task automatic reset_hold(reset_kind_e kind, int cycles, output int writes_in_reset);
  int writes_at_block;
  writes_in_reset = 0;
  for (int edge_count = 1; edge_count <= cycles; edge_count++) begin
    @(posedge clk);
    if (kind == RK_TAP) continue;
    if (edge_count == 4) writes_at_block = total_macro_writes();
    // the macro block comes at the third edge, seen from the fourth on
    if (edge_count >= 4) begin
      if (mem_en !== '0 || mem_b_en !== '0)
        tb_error($sformatf("macro enabled %0d cycles into reset: en %h b_en %h", edge_count,
                           mem_en, mem_b_en));
      if (func_ready !== '0 || func_b_ready !== '0)
        tb_error($sformatf("functional port ready %0d cycles into reset", edge_count));
      if (apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 && apb_bus.pready !== 1'b0)
        tb_error($sformatf("APB pready %b %0d cycles into reset", apb_bus.pready, edge_count));
    end

    // the core flops reset at the fourth edge, seen from the fifth on
    if (edge_count >= 5) begin
      if (quiesce_req !== '0)
        tb_error($sformatf("quiesce %04h requested %0d cycles into reset", quiesce_req, edge_count));
      if (run_done !== 1'b0 || irq !== 1'b0) tb_error("run_done or irq high during reset");
    end

    // held tokens go back within 8 cycles of the internal reset
    if (kind == RK_CORE && edge_count == 12 && pwr.held[0] != 0)
      tb_error($sformatf("%0d tokens still held 12 cycles into rst_n", pwr.held[0]));
  end
  if (kind != RK_TAP) writes_in_reset = total_macro_writes() - writes_at_block;
endtask

task automatic apply_reset_edge(reset_kind_e kind, bit value);
  case (kind)
    RK_POR:  por_n  = value;
    RK_CORE: rst_n  = value;
    RK_TAP:  trst_n = value;
    default: ;
  endcase
endtask

// Functional access on every port of every slot right after a reset
task automatic reset_first_accesses();
  for (int s = 0; s < S; s++) begin
    int addr = $urandom_range(owner[s].addr_hi);
    owner[s].push_write(addr, random_data(), 9'h1FF);
    owner[s].push_read(addr);
  end
endtask

// ----------------------------------------------------------------------------
// One reset of one kind in the middle of a session, traffic on every port
// ----------------------------------------------------------------------------
task automatic reset_mid_run(reset_kind_e kind, real assert_ns, real release_ns,
                             int first_delay);
  int        writes_in_reset;
  bit [31:0] data;
  bit        err;
  bit        ok;
  string     what = kind == RK_POR ? "por_n" : kind == RK_CORE ? "rst_n" : "trst_n";

  reset_setup_run();
  reset_wait_session($urandom_range(400, 10));

  // APB, functional and test traffic all running
  reset_apb_stop = 1'b0;
  fork
    reset_apb_traffic();
  join_none
  wait_clk(3);

  // assert at the given phase after an edge
  @(posedge clk);
  #(assert_ns);
  apply_reset_edge(kind, 1'b0);
  reset_hold(kind, 20, writes_in_reset);
  if (writes_in_reset != 0)
    tb_error($sformatf("%s: %0d macro writes while in reset", what, writes_in_reset));

  // release, then an access on every port after first_delay edges
  #(release_ns);
  apply_reset_edge(kind, 1'b1);
  if (kind != RK_TAP) begin
    wait_clk(first_delay);
    reset_first_accesses();
    reset_apb_stop = 1'b1;
    wait (reset_apb_idle);
    apb.read(SM_REG_ID, data, err);
    if (err || data !== SM_ID_VALUE)
      tb_error($sformatf("first APB read after %s: err %b data 0x%08h", what, err, data));
  end
  reset_apb_stop = 1'b1;
  wait (reset_apb_idle);
  tb_check(reset_apb_reads > 1, $sformatf("%s: %0d APB reads around the reset", what,
                                          reset_apb_reads));
  wait_clk(40);

  // tokens returned, nothing left requested
  if (kind != RK_TAP) begin
    tb_check(pwr.held[0] == 0, $sformatf("%s: %0d tokens still held", what, pwr.held[0]));
    tb_check(quiesce_req === '0, $sformatf("%s: quiesce requested after reset", what));
    owners_traffic('1, 1'b0);
    owners_drain();
    for (int s = 0; s < S; s++) tb_check(owner[s].directed.size() == 0,
                                         $sformatf("owner%0d first access not served", s));
    check_reset_values($sformatf("after %s", what));
    for (int s = 0; s < S; s++) check_shadow(s);
  end else begin
    // the core carries on as if nothing happened
    wait_done(100000, ok);
    tb_check(run_pass === 1'b1, "run disturbed by trst_n");
    reg_check(SM_REG_LOOPS, 32'd2, "LOOPS after trst_n");
    reg_check(SM_REG_INT_EN, 32'h1F, "INT_EN after trst_n");
    reg_check(SM_REG_BD_ADDR, 32'h0002_0123, "BD_ADDR after trst_n");
    reg_check(SM_REG_SESS_COUNT, 32'd2, "SESS_COUNT after trst_n");
    tb_check(tdo_en === 1'b0, "tdo_en driven after trst_n");
    owners_traffic('1, 1'b0);
    owners_drain();
    for (int s = 0; s < S; s++) if (!RESET_RUN_SLOTS[s]) check_shadow(s);
    reg_write(SM_REG_INT_STATUS, 32'h1F);
    reg_write(SM_REG_INT_EN, 32'h0);
  end
  for (int s = 0; s < S; s++)
    if (mem[s].bad_accesses != 0) tb_error($sformatf("mem%0d saw bad accesses", s));
endtask

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
task automatic test_reset_core_phases();
  real phases[4] = '{0.0, 0.5, 7.8, 15.1};
  foreach (phases[i]) begin
    tb_note($sformatf("rst_n at %0.1f ns after the edge, first access after %0d", phases[i], i));
    reset_mid_run(RK_CORE, phases[i], phases[(i + 1) % 4], i);
  end
endtask

task automatic test_reset_por_mid_run();
  real phases[3] = '{1.0, 7.8, 14.9};
  foreach (phases[i]) reset_mid_run(RK_POR, phases[i], phases[(i + 2) % 3], i);
endtask

task automatic test_reset_trst_mid_run();
  reset_mid_run(RK_TAP, 13.0, 29.0, 0);
endtask

// A core reset while the token request waits, the grant is then returned
task automatic test_reset_core_token_wait();
  int count;
  int writes_in_reset;

  pwr.reserve(pwr.free_tokens);
  set_slots(16'h1000);
  set_window(0, 15);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MATS, 1'b0));
  start_run();
  count = 0;
  while (pwr_req !== 1'b1 && count < 500) begin
    wait_clk(1);
    count++;
  end
  tb_check(pwr_req === 1'b1, "no token request");
  wait_clk(5);

  @(posedge clk);
  #(4.0);
  rst_n = 1'b0;
  reset_hold(RK_CORE, 12, writes_in_reset);
  #(2.0);
  rst_n = 1'b1;
  wait_clk(10);
  tb_check(pwr_req === 1'b1, "token request withdrawn by rst_n before its grant");

  // the late grant is handed back at once
  pwr.unreserve(pwr.reserved);
  wait_clk(20);
  tb_check(pwr.grants[0] == 1, "no grant for the waiting request");
  tb_check(pwr.held[0] == 0, $sformatf("late grant not released: %0d held", pwr.held[0]));
  tb_check(pwr_req === 1'b0, "token request still up after the grant");
  check_reset_values("after rst_n in a token wait");

  // a new run works normally
  short_run(16'h1000);
  tb_check(run_pass === 1'b1, "run after the reset did not pass");
endtask

// A transfer started while the core is in reset waits for the reset to end
task automatic test_reset_apb_in_reset();
  bit [31:0] data;
  bit        err;
  for (int kind = 0; kind < 2; kind++) begin
    @(posedge clk);
    #(3.0);
    if (kind == 0) rst_n = 1'b0;
    else por_n = 1'b0;
    wait_clk(6);
    fork
      begin
        wait_clk(10);
        #(6.0);
        rst_n = 1'b1;
        por_n = 1'b1;
      end
      begin
        apb.read(SM_REG_ID, data, err);
        if (err || data !== SM_ID_VALUE)
          tb_error($sformatf("read started in reset: err %b data 0x%08h", err, data));
        if (apb.last_waits < 8)
          tb_error($sformatf("read started in reset completed after %0d waits", apb.last_waits));
      end
    join
    reg_write(SM_REG_LOOPS, 32'd9);
    reg_check(SM_REG_LOOPS, 32'd9, "LOOPS after a reset");
  end
endtask

// ----------------------------------------------------------------------------
// Dispatcher
// ----------------------------------------------------------------------------
task automatic run_reset_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "reset_core_phases":     test_reset_core_phases();
    "reset_random_start":    test_reset_core_phases();
    "reset_por_mid_run":     test_reset_por_mid_run();
    "reset_trst_mid_run":    test_reset_trst_mid_run();
    "reset_core_token_wait": test_reset_core_token_wait();
    "reset_apb_in_reset":    test_reset_apb_in_reset();
    default:                 found = 1'b0;
  endcase
endtask
