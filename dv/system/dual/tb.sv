// ============================================================================
// tb.sv : two sm_top instances on one power token pool
// ============================================================================
`timescale 1ns/1ps

module tb;
  import sm_tb_pkg::*;
  import sm_fault_pkg::*;
  import sm_tb_mem_pkg::*;
  import sm_tb_apb_pkg::*;
  import sm_tb_owner_pkg::*;
  import sm_tb_pwr_pkg::*;
  import sm_ref_ecc_pkg::*;

  localparam int  NODES      = 2;
  localparam int  S          = SM_SLOTS;
  localparam real CLK_PERIOD = 15.625;
  localparam real TCK_PERIOD = 62.5;
  localparam int  A          = 0;
  localparam int  B          = 1;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  logic             clk;
  logic             tck;
  logic             por_n;
  logic [NODES-1:0] rst_n;
  logic             trst_n;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2.0) clk = ~clk;
  end

  initial begin
    tck = 1'b0;
    #(real'($urandom_range(6000, 100)) / 100.0);
    forever #(TCK_PERIOD / 2.0) tck = ~tck;
  end

  always @(posedge clk) cycle++;

  initial begin
    por_n  = 1'b1;
    rst_n  = '1;
    trst_n = 1'b1;
    #1.0;
    por_n  = 1'b0;
    rst_n  = '0;
    trst_n = 1'b0;
  end

  initial begin
    repeat (2) @(posedge clk);
    armed = 1'b1;
  end

  // ==========================================================================
  // Instances
  // ==========================================================================
  sm_apb_if apb_bus_a (.clk(clk));
  sm_apb_if apb_bus_b (.clk(clk));

  wire  [NODES-1:0]          pwr_req;
  wire  [NODES*SM_TOK_W-1:0] pwr_req_count;
  wire  [NODES-1:0]          pwr_grant;
  wire  [NODES-1:0]          pwr_rel;
  wire  [NODES*SM_TOK_W-1:0] pwr_rel_count;
  wire  [NODES-1:0]          irq;
  wire  [NODES-1:0]          run_done;
  wire  [NODES-1:0]          run_pass;
  wire  [S-1:0]              quiesce_req_a;
  wire  [S-1:0]              quiesce_req_b;

  sm_sys_node node_a (
      .clk          (clk),
      .tck          (tck),
      .por_n        (por_n),
      .rst_n        (rst_n[A]),
      .trst_n       (trst_n),
      .apb          (apb_bus_a),
      .tms          (1'b1),
      .tdi          (1'b0),
      .tdo          (),
      .tdo_en       (),
      .pwr_req      (pwr_req[A]),
      .pwr_req_count(pwr_req_count[A*SM_TOK_W +: SM_TOK_W]),
      .pwr_grant    (pwr_grant[A]),
      .pwr_rel      (pwr_rel[A]),
      .pwr_rel_count(pwr_rel_count[A*SM_TOK_W +: SM_TOK_W]),
      .irq          (irq[A]),
      .run_done     (run_done[A]),
      .run_pass     (run_pass[A]),
      .quiesce_req  (quiesce_req_a)
  );

  sm_sys_node node_b (
      .clk          (clk),
      .tck          (tck),
      .por_n        (por_n),
      .rst_n        (rst_n[B]),
      .trst_n       (trst_n),
      .apb          (apb_bus_b),
      .tms          (1'b1),
      .tdi          (1'b0),
      .tdo          (),
      .tdo_en       (),
      .pwr_req      (pwr_req[B]),
      .pwr_req_count(pwr_req_count[B*SM_TOK_W +: SM_TOK_W]),
      .pwr_grant    (pwr_grant[B]),
      .pwr_rel      (pwr_rel[B]),
      .pwr_rel_count(pwr_rel_count[B*SM_TOK_W +: SM_TOK_W]),
      .irq          (irq[B]),
      .run_done     (run_done[B]),
      .run_pass     (run_pass[B]),
      .quiesce_req  (quiesce_req_b)
  );

  // ABORT writes that complete, for the power manager's check of grants
  // handed back
  logic [NODES-1:0] abort_done;

  function automatic bit abort_write(virtual sm_apb_if bus);
    bit [11:0] addr;
    if (!(bus.psel === 1'b1 && bus.penable === 1'b1 && bus.pready === 1'b1 &&
          bus.pwrite === 1'b1 && bus.pslverr === 1'b0 && bus.pstrb[0] === 1'b1))
      return 1'b0;
    addr = {bus.paddr[11:2], 2'b00};
    if (addr == SM_REG_CTRL) return bus.pwdata[SM_CMD_ABORT];
    if (addr == SM_REG_TE_CTRL) return bus.pwdata[SM_TE_CTRL_ABORT];
    return 1'b0;
  endfunction

  initial abort_done = '0;

  always @(posedge clk) begin
    abort_done[A] <= abort_write(apb_bus_a);
    abort_done[B] <= abort_write(apb_bus_b);
  end

  sm_tb_pwr u_pwr (
      .clk          (clk),
      .por_n        ({NODES{por_n}}),
      .pwr_req      (pwr_req),
      .pwr_req_count(pwr_req_count),
      .pwr_grant    (pwr_grant),
      .pwr_rel      (pwr_rel),
      .pwr_rel_count(pwr_rel_count),
      .rst_n        (rst_n),
      .abort_done   (abort_done),
      .abort_posted ('0)
  );

  sm_apb_master apb[NODES];

  initial begin
    apb[A] = new(apb_bus_a);
    apb[B] = new(apb_bus_b);
    apb[A].idle_bus();
    apb[B].idle_bus();
  end

  // ==========================================================================
  // Pool monitor
  // ==========================================================================
  // Kept apart from the power manager model so that the budget and the grant
  // order are checked from the pins alone. Times are clk edges.
  int     pool_size = 255;
  longint edge_count;
  bit     pending[NODES];
  longint request_edge[NODES];
  int     request_count[NODES];
  int     held[NODES];
  int     grants[NODES];
  int     releases[NODES];
  longint last_grant_edge[NODES];
  longint last_release_edge[NODES];
  longint waits[NODES][$];
  longint holds[NODES][$];
  longint max_wait[NODES];
  int     max_in_use;
  bit     both_held;
  int     order_port[$];
  longint order_edge[$];

  task automatic monitor_clear();
    for (int n = 0; n < NODES; n++) begin
      grants[n]            = 0;
      releases[n]          = 0;
      max_wait[n]          = 0;
      last_grant_edge[n]   = -1;
      last_release_edge[n] = -1;
      waits[n].delete();
      holds[n].delete();
    end
    max_in_use = 0;
    both_held  = 1'b0;
  endtask

  initial begin
    edge_count = 0;
    for (int n = 0; n < NODES; n++) begin
      pending[n] = 1'b0;
      held[n]    = 0;
    end
    monitor_clear();
  end

  always @(posedge clk) begin
    int in_use;
    edge_count++;

    for (int n = 0; n < NODES; n++) begin
      automatic int req_count = int'(pwr_req_count[n*SM_TOK_W +: SM_TOK_W]);
      automatic int rel_count = int'(pwr_rel_count[n*SM_TOK_W +: SM_TOK_W]);

      if (por_n !== 1'b1) begin
        pending[n] = 1'b0;
        held[n]    = 0;
        continue;
      end

      if (pwr_rel[n] === 1'b1) begin
        if (rel_count != held[n])
          tb_error($sformatf("node %0d releases %0d tokens, holds %0d", n, rel_count, held[n]));
        if (held[n] > 0) holds[n].push_back(edge_count - last_grant_edge[n]);
        held[n] = 0;
        releases[n]++;
        last_release_edge[n] = edge_count;
      end

      if (pwr_grant[n] === 1'b1) begin
        if (!pending[n]) tb_error($sformatf("node %0d granted without a request", n));
        else begin
          for (int i = 0; i < order_port.size(); i++) begin
            if (order_port[i] == n) begin
              order_port.delete(i);
              order_edge.delete(i);
              break;
            end
            if (order_edge[i] < request_edge[n])
              tb_error($sformatf("node %0d granted ahead of node %0d, which asked %0d edges earlier",
                                 n, order_port[i], request_edge[n] - order_edge[i]));
          end
          pending[n] = 1'b0;
          held[n]   += request_count[n];
          grants[n]++;
          last_grant_edge[n] = edge_count;
          waits[n].push_back(edge_count - request_edge[n]);
          if (edge_count - request_edge[n] > max_wait[n]) max_wait[n] = edge_count - request_edge[n];
        end
      end else if (pwr_req[n] === 1'b1 && !pending[n] && last_grant_edge[n] != edge_count - 1) begin
        pending[n]       = 1'b1;
        request_edge[n]  = edge_count;
        request_count[n] = req_count;
        order_port.push_back(n);
        order_edge.push_back(edge_count);
      end
    end

    in_use = 0;
    for (int n = 0; n < NODES; n++) in_use += held[n];
    if (in_use > max_in_use) max_in_use = in_use;
    if (in_use > pool_size)
      tb_error($sformatf("tokens in use %0d above the pool of %0d", in_use, pool_size));
    if (held[A] > 0 && held[B] > 0) both_held = 1'b1;
  end

  // ==========================================================================
  // Register access
  // ==========================================================================
  localparam bit [2:0] PROT_PRIV = 3'b001;

  task automatic wait_clk(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reg_write(int n, bit [11:0] addr, bit [31:0] data);
    bit err;
    apb[n].write(addr, data, 4'hF, PROT_PRIV, err);
    if (err) tb_error($sformatf("node %0d APB write 0x%08h to 0x%03h refused", n, data, addr));
  endtask

  task automatic reg_read(int n, bit [11:0] addr, output bit [31:0] data);
    bit err;
    apb[n].read(addr, data, err);
    if (err) tb_error($sformatf("node %0d APB read of 0x%03h refused", n, addr));
  endtask

  task automatic reg_check(int n, bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    reg_read(n, addr, data);
    if (data !== expected)
      tb_error($sformatf("node %0d %s: 0x%03h reads 0x%08h, expected 0x%08h", n, what, addr,
                         data, expected));
  endtask

  function automatic bit [11:0] slot_reg(bit [11:0] base, int slot);
    return base + 12'(4 * slot);
  endfunction

  // Run settings of one node
  typedef struct {
    int        weight[S];      // 0 leaves the slot disabled
    bit        parallel;
    bit        log_en;
    int        budget;
    int        addr_hi;
    int        hold_limit;
    int        stop_n;
  } run_cfg_t;

  function automatic run_cfg_t cfg_default();
    run_cfg_t cfg;
    foreach (cfg.weight[s]) cfg.weight[s] = 0;
    cfg.parallel   = 1'b0;
    cfg.log_en     = 1'b0;
    cfg.budget     = 8;
    cfg.addr_hi    = 127;
    cfg.hold_limit = 0;
    cfg.stop_n     = 0;
    return cfg;
  endfunction

  function automatic bit [15:0] cfg_slots(run_cfg_t cfg);
    bit [15:0] mask = '0;
    foreach (cfg.weight[s]) mask[s] = (cfg.weight[s] != 0);
    return mask;
  endfunction

  task automatic configure(int n, run_cfg_t cfg);
    for (int s = 0; s < S; s++)
      reg_write(n, slot_reg(SM_REG_SLOT_CFG, s), {23'd0, cfg.weight[s] != 0, 4'd0,
                                                  4'(cfg.weight[s])});
    reg_write(n, SM_REG_MODE, {28'd0, cfg.log_en, SM_ALGO_MARCHC, cfg.parallel});
    reg_write(n, SM_REG_BUDGET, 32'(cfg.budget));
    reg_write(n, SM_REG_ADDR_LO, 32'd0);
    reg_write(n, SM_REG_ADDR_HI, 32'(cfg.addr_hi));
    reg_write(n, SM_REG_HOLD_LIMIT, 32'(cfg.hold_limit));
    reg_write(n, SM_REG_STOP_N, 32'(cfg.stop_n));
    pwr.budget[n] = cfg.budget;
  endtask

  task automatic start_run(int n);
    reg_write(n, SM_REG_CTRL, 32'h1 << SM_CMD_START);
  endtask

  task automatic wait_done(int n, int max_cycles);
    int count = 0;
    while (run_done[n] !== 1'b1 && count < max_cycles) begin
      wait_clk(1);
      count++;
    end
    if (run_done[n] !== 1'b1) tb_error($sformatf("node %0d run not done after %0d cycles", n,
                                                 max_cycles));
  endtask

  task automatic wait_grants(int n, int count, int max_cycles, string what);
    int waited = 0;
    while (grants[n] < count && waited < max_cycles) begin
      wait_clk(1);
      waited++;
    end
    if (grants[n] < count) tb_error($sformatf("%s: node %0d has %0d grants after %0d cycles",
                                              what, n, grants[n], max_cycles));
  endtask

  // A passing run: DONE and PASS, every enabled memory done, no fail
  task automatic check_pass(int n, run_cfg_t cfg, int sessions);
    bit [31:0] status;
    tb_check(run_done[n] === 1'b1 && run_pass[n] === 1'b1,
             $sformatf("node %0d run_done=%b run_pass=%b", n, run_done[n], run_pass[n]));
    reg_read(n, SM_REG_STATUS, status);
    tb_check(status[SM_ST_DONE] && status[SM_ST_PASS] && !status[SM_ST_BUSY] &&
             !status[SM_ST_TOKENS], $sformatf("node %0d STATUS 0x%03h at the end", n, status));
    reg_check(n, SM_REG_SLOT_DONE, 32'(cfg_slots(cfg)), "SLOT_DONE");
    reg_check(n, SM_REG_SLOT_FAIL, 32'd0, "SLOT_FAIL");
    if (sessions > 0) reg_check(n, SM_REG_SESS_COUNT, 32'(sessions), "SESS_COUNT");
  endtask

  // One memory of weight 5, budget 5
  function automatic run_cfg_t cfg_single(int slot, int addr_hi);
    run_cfg_t cfg = cfg_default();
    cfg.budget       = 5;
    cfg.weight[slot] = 5;
    cfg.addr_hi      = addr_hi;
    return cfg;
  endfunction

  task automatic configure_both(run_cfg_t cfg_a, run_cfg_t cfg_b);
    fork
      configure(A, cfg_a);
      configure(B, cfg_b);
    join
  endtask

  // B starts once A holds its first grant
  task automatic start_a_then_b();
    start_run(A);
    wait_grants(A, 1, 200, "first grant of A");
    start_run(B);
  endtask

  function automatic string wait_list(int n);
    string text = "";
    for (int i = 0; i < waits[n].size(); i++)
      text = {text, i != 0 ? " " : "", $sformatf("%0d", waits[n][i])};
    return text;
  endfunction

  task automatic setup_pool(int tokens, int latency_min, int latency_max);
    pool_size = tokens;
    pwr.set_pool(tokens);
    pwr.latency_min = latency_min;
    pwr.latency_max = latency_max;
    pwr.reset_stats();
    monitor_clear();
  endtask

  // Pool state both models agree on at the end of a test
  task automatic check_pool_end();
    wait_clk(4);
    tb_check(held[A] == 0 && held[B] == 0,
             $sformatf("tokens still held at the end: A %0d, B %0d", held[A], held[B]));
    tb_check(pwr.held[A] == 0 && pwr.held[B] == 0, "power manager model still sees tokens held");
    tb_check(pwr.max_in_use <= pool_size,
             $sformatf("power manager model saw %0d tokens in use, pool %0d", pwr.max_in_use,
                       pool_size));
    tb_check(pwr.protocol_errors == 0, "power manager model saw protocol errors");
    for (int n = 0; n < NODES; n++)
      tb_check(int'(pwr.grants[n]) == grants[n],
               $sformatf("node %0d: %0d grants in the model, %0d at the pins", n,
                         pwr.grants[n], grants[n]));
  endtask

  function automatic fault_t stuck_at(int slot, int addr, int bit_idx, bit value);
    fault_t f;
    f.kind      = FK_SAF;
    f.slot      = slot;
    f.addr      = addr;
    f.bit_idx   = bit_idx;
    f.aggr_addr = 0;
    f.aggr_bit  = 0;
    f.value     = value;
    f.value2    = 1'b0;
    f.delay     = 0;
    return f;
  endfunction

  function automatic sm_mem_store node_store(int n, int slot);
    return n == A ? node_a.stores[slot] : node_b.stores[slot];
  endfunction

  // ==========================================================================
  // Aging bound
  // ==========================================================================
  // A request waits behind at most INSTANCES-1 holders. Each holder pauses
  // HOLD_LIMIT cycles after its grant and releases at most DRAIN cycles
  // later, and every grant, the holders' and its own, comes at most GRANT
  // cycles after the pool can serve it. GRANT is the model's latency plus
  // the cycle the grant takes to reach the pins.
  localparam int INSTANCES   = 2;
  localparam int AGING_BOUND = 1000;
  localparam int PM_LATENCY  = 2;
  localparam int GRANT       = PM_LATENCY + 1;
  localparam int DRAIN       = 16;
  localparam int HOLD_LIMIT  = (AGING_BOUND - GRANT) / (INSTANCES - 1) - DRAIN - GRANT;

  // ==========================================================================
  // Tests
  // ==========================================================================

  // March C- on slots 9, 12 and 14 of both nodes over a pool of 9, every
  // pair of sessions heavier than the pool
  task automatic start_shared_march(output run_cfg_t cfg[NODES]);
    setup_pool(9, 1, 4);

    cfg[A]            = cfg_default();
    cfg[A].parallel   = 1'b1;
    cfg[A].budget     = 6;
    cfg[A].weight[9]  = 3;
    cfg[A].weight[12] = 3;
    cfg[A].weight[14] = 5;
    cfg[B]            = cfg_default();
    cfg[B].budget     = 8;
    cfg[B].weight[9]  = 5;
    cfg[B].weight[12] = 5;
    cfg[B].weight[14] = 6;
    configure_both(cfg[A], cfg[B]);
    fork
      start_run(A);
      start_run(B);
    join
  endtask

  // March C- on both nodes, every pair of sessions heavier than the pool
  task automatic test_dual_march_shared();
    run_cfg_t cfg[NODES];
    start_shared_march(cfg);
    fork
      wait_done(A, 60000);
      wait_done(B, 60000);
    join

    // sessions {9,12} and {14} on A, one per memory on B
    check_pass(A, cfg[A], 2);
    check_pass(B, cfg[B], 3);
    tb_check(grants[A] == 2 && grants[B] == 3,
             $sformatf("grants A %0d B %0d, expected 2 and 3", grants[A], grants[B]));
    tb_check(!both_held, "both nodes held tokens at once, though no two sessions fit the pool");
    check_pool_end();
    $display("dual_march_shared: grants A %0d B %0d, most tokens in use %0d of %0d, waits A %s B %s",
             grants[A], grants[B], max_in_use, pool_size, wait_list(A), wait_list(B));
  endtask

  // A long session on A with or without a hold limit, B asks just after A's grant
  task automatic test_dual_hold(bit limited);
    run_cfg_t cfg[NODES];
    longint   wait_b;
    setup_pool(9, PM_LATENCY, PM_LATENCY);

    cfg[A]            = cfg_single(8, 2047);
    cfg[A].hold_limit = limited ? HOLD_LIMIT : 0;
    cfg[B]            = cfg_single(12, 63);
    cfg[B].hold_limit = limited ? HOLD_LIMIT : 0;
    configure_both(cfg[A], cfg[B]);
    start_a_then_b();
    fork
      wait_done(A, 80000);
      wait_done(B, 80000);
    join
    check_pass(A, cfg[A], 1);
    check_pass(B, cfg[B], 1);
    check_pool_end();

    if (waits[B].size() == 0) begin
      tb_error("B was never granted");
      return;
    end
    wait_b = waits[B][0];
    $display("%s: HOLD_LIMIT %0d, bound %0d cycles, B waited %0d, longest waits A %0d B %0d, grants A %0d B %0d",
             limited ? "dual_hold_limit" : "dual_hold_none", cfg[A].hold_limit, AGING_BOUND,
             wait_b, max_wait[A], max_wait[B], grants[A], grants[B]);

    if (limited) begin
      longint longest_hold = 0;
      for (int n = 0; n < NODES; n++)
        tb_check(max_wait[n] <= longint'(AGING_BOUND),
                 $sformatf("node %0d waited %0d cycles for a grant, bound %0d", n, max_wait[n],
                           AGING_BOUND));
      for (int i = 0; i < holds[A].size(); i++)
        if (holds[A][i] > longest_hold) longest_hold = holds[A][i];
      $display("dual_hold_limit: longest hold of A %0d cycles, limit %0d plus drain %0d",
               longest_hold, HOLD_LIMIT, DRAIN);
      tb_check(longest_hold <= longint'(HOLD_LIMIT) + longint'(DRAIN),
               $sformatf("A held a grant %0d cycles, limit %0d plus drain %0d", longest_hold,
                         HOLD_LIMIT, DRAIN));
      tb_check(grants[A] >= 10, $sformatf("A had %0d grants in a 20,000-cycle session",
                                          grants[A]));
    end else begin
      // B gets the tokens only when A's whole session has ended
      tb_check(releases[A] == 1 && grants[A] == 1,
               $sformatf("A without a hold limit: %0d grants, %0d releases", grants[A],
                         releases[A]));
      tb_check(wait_b > longint'(AGING_BOUND),
               $sformatf("B waited %0d cycles without a hold limit, expected above %0d", wait_b,
                         AGING_BOUND));
      tb_check(last_grant_edge[B] > last_release_edge[A] &&
               last_grant_edge[B] <= last_release_edge[A] + longint'(PM_LATENCY) + 1,
               $sformatf("B granted at edge %0d, A released at %0d", last_grant_edge[B],
                         last_release_edge[A]));
    end
  endtask

  // A stops on its first fail while B waits, then resumes behind B
  task automatic test_dual_stop_release();
    run_cfg_t    cfg[NODES];
    sm_mem_store store_a;
    bit [31:0]   status;
    int          count;
    int          stops;
    longint      release_edge;
    setup_pool(9, 1, 2);

    store_a = node_store(A, 4);
    store_a.clear_faults();
    store_a.add_fault(stuck_at(4, 40, 7, 1'b1));

    cfg[A]        = cfg_single(4, 127);
    cfg[A].stop_n = 1;
    cfg[B]        = cfg_single(12, 63);
    configure_both(cfg[A], cfg[B]);
    start_a_then_b();

    // first stop: A drains and hands its tokens to B
    count = 0;
    do begin
      reg_read(A, SM_REG_STATUS, status);
      count++;
    end while (!status[SM_ST_STOPPED] && count < 3000);
    tb_check(status[SM_ST_STOPPED], "A never stopped on its first fail");
    // the release comes no later than STOPPED, and the pool sees it one edge
    // on, so B may hold its grant by the time STOPPED is read
    wait_clk(1);
    tb_check(held[A] == 0, "A kept its tokens through a drained stop");
    release_edge = last_release_edge[A];
    tb_check(grants[B] == 0 || last_grant_edge[B] > release_edge,
             $sformatf("B granted at edge %0d, before A released at %0d", last_grant_edge[B],
                       release_edge));
    wait_grants(B, 1, 20, "grant of B after A's stop");
    tb_check(last_grant_edge[B] <= release_edge + 4,
             $sformatf("B granted %0d edges after A released", last_grant_edge[B] - release_edge));
    tb_check(quiesce_req_a[4] === 1'b1, "A dropped its quiesce request during a stop");
    wait_clk(50);
    tb_check(pwr_req[A] === 1'b0 && held[A] == 0, "A asked for tokens before RESUME");

    // RESUME: A asks again and waits behind B
    stops = 1;
    reg_write(A, SM_REG_CTRL, 32'h1 << SM_CMD_RESUME);
    count = 0;
    while (pwr_req[A] !== 1'b1 && count < 50) begin
      wait_clk(1);
      count++;
    end
    tb_check(pwr_req[A] === 1'b1, "A did not ask for tokens after RESUME");
    tb_check(held[B] > 0, "B no longer holds tokens when A asks again");

    // a stuck-at-1 cell fails the three r0 reads of March C-
    count = 0;
    fork
      wait_done(B, 20000);
      while (run_done[A] !== 1'b1 && count < 20000) begin
        reg_read(A, SM_REG_STATUS, status);
        if (status[SM_ST_STOPPED]) begin
          stops++;
          wait_clk(1);
          tb_check(held[A] == 0, $sformatf("A kept its tokens through stop %0d", stops));
          reg_write(A, SM_REG_CTRL, 32'h1 << SM_CMD_RESUME);
        end
        count++;
      end
    join
    tb_check(run_done[A] === 1'b1 && run_pass[A] === 1'b0,
             $sformatf("A run_done=%b run_pass=%b with a stuck-at cell", run_done[A],
                       run_pass[A]));
    tb_check(stops == 3, $sformatf("A stopped %0d times, expected 3", stops));
    reg_check(A, SM_REG_SLOT_FAIL, 32'h0010, "SLOT_FAIL");
    reg_check(A, SM_REG_SLOT_DONE, 32'h0010, "SLOT_DONE");
    reg_check(A, slot_reg(SM_REG_FAIL_CNT, 4), 32'd3, "FAIL_CNT4");
    tb_check(grants[A] == 4, $sformatf("A had %0d grants around 3 stops, expected 4", grants[A]));
    check_pass(B, cfg[B], 1);
    check_pool_end();
    store_a.clear_faults();
    $display("dual_stop_release: A stops %0d, grants A %0d B %0d, B waited %0d",
             stops, grants[A], grants[B], waits[B].size() > 0 ? waits[B][0] : -1);
  endtask

  // Core reset of A alone while it holds tokens and B waits
  task automatic test_dual_core_reset();
    run_cfg_t  cfg[NODES];
    bit [31:0] status;
    int        count;
    int        releases_before;
    longint    reset_edge;
    setup_pool(9, 1, 2);

    cfg[A] = cfg_single(8, 1023);
    cfg[B] = cfg_single(12, 63);
    configure_both(cfg[A], cfg[B]);
    start_a_then_b();
    count = 0;
    while (!pending[B] && count < 200) begin
      wait_clk(1);
      count++;
    end
    tb_check(pending[B], "B never asked for tokens");
    wait_clk(200);
    tb_check(held[A] == 5 && grants[B] == 0, "A does not hold the pool while B waits");

    // rst_n of A low across three edges, from 3 ns after an edge
    releases_before = releases[A];
    @(posedge clk);
    #3.0;
    rst_n[A]   = 1'b0;
    reset_edge = edge_count + 1;
    fork
      begin
        repeat (3) @(posedge clk);
        #5.0;
        rst_n[A] = 1'b1;
      end
      begin
        count = 0;
        while (held[A] != 0 && count < 12) begin
          wait_clk(1);
          count++;
        end
      end
    join
    tb_check(held[A] == 0, "A kept its tokens through a core reset");
    tb_check(releases[A] == releases_before + 1,
             $sformatf("A released %0d times on a core reset", releases[A] - releases_before));
    tb_check(last_release_edge[A] - reset_edge < 8,
             $sformatf("A released %0d edges after rst_n fell, within 8 expected",
                       last_release_edge[A] - reset_edge));
    wait_grants(B, 1, 20, "grant of B after A's reset");
    tb_check(last_grant_edge[B] <= last_release_edge[A] + 3,
             $sformatf("B granted %0d edges after A released",
                       last_grant_edge[B] - last_release_edge[A]));

    // A stays idle with no request, B runs to the end
    count = 0;
    while (run_done[B] !== 1'b1 && count < 20000) begin
      if (pwr_req[A] !== 1'b0) begin
        tb_error("A asks for tokens after its core reset");
        break;
      end
      wait_clk(1);
      count++;
    end
    wait_done(B, 20000);
    check_pass(B, cfg[B], 1);
    tb_check(quiesce_req_a === '0, "A still requests quiesce after its core reset");
    tb_check(run_done[A] === 1'b0, "A shows DONE after a core reset");
    reg_read(A, SM_REG_STATUS, status);
    tb_check(status == 32'd0, $sformatf("A STATUS 0x%03h after a core reset", status));
    tb_check(grants[A] == 1, $sformatf("A had %0d grants", grants[A]));
    check_pool_end();
    $display("dual_core_reset: A released %0d edges after rst_n fell, B waited %0d",
             last_release_edge[A] - reset_edge, waits[B].size() > 0 ? waits[B][0] : -1);
  endtask

  // ==========================================================================
  // Random runs on a shared pool, budget and aging bound every cycle
  // ==========================================================================
  int     rand_aging;
  int     rand_hold_limit[NODES];
  int     rand_hold_slack[NODES];
  bit     rand_on;
  int     rand_runs[NODES];
  int     rand_te_runs[NODES];
  int     rand_aborts[NODES];
  int     rand_stops[NODES];
  longint rand_longest_hold[NODES];
  longint rand_done_cycle[NODES];
  bit     rand_done_prev[NODES];

  longint rand_te_done_cycle[NODES];
  bit     rand_irq_prev[NODES];

  // The in-field runs enable only the TE_DONE interrupt, so irq times their end
  always @(posedge clk)
    for (int n = 0; n < NODES; n++) begin
      if (run_done[n] === 1'b1 && !rand_done_prev[n]) rand_done_cycle[n] = longint'(cycle);
      rand_done_prev[n] = (run_done[n] === 1'b1);
      if (irq[n] === 1'b1 && !rand_irq_prev[n]) rand_te_done_cycle[n] = longint'(cycle);
      rand_irq_prev[n] = (irq[n] === 1'b1);
    end

  // Each wait and hold is checked while it lasts, once per request or grant
  longint rand_wait_flagged[NODES] = '{-1, -1};
  longint rand_hold_flagged[NODES] = '{-1, -1};

  always @(posedge clk) begin
    if (rand_on && por_n === 1'b1) begin
      for (int n = 0; n < NODES; n++) begin
        if (pending[n] && edge_count - request_edge[n] > longint'(rand_aging) &&
            rand_wait_flagged[n] != request_edge[n]) begin
          rand_wait_flagged[n] = request_edge[n];
          tb_error($sformatf("node %0d has waited %0d cycles for a grant, aging bound %0d", n,
                             edge_count - request_edge[n], rand_aging));
        end
        if (held[n] > 0 &&
            edge_count - last_grant_edge[n] > longint'(rand_hold_limit[n]) + longint'(rand_hold_slack[n]) &&
            rand_hold_flagged[n] != last_grant_edge[n]) begin
          rand_hold_flagged[n] = last_grant_edge[n];
          tb_error($sformatf("node %0d holds its grant %0d cycles, HOLD_LIMIT %0d plus %0d", n,
                             edge_count - last_grant_edge[n], rand_hold_limit[n],
                             rand_hold_slack[n]));
        end
        if (held[n] > 0 && edge_count - last_grant_edge[n] > rand_longest_hold[n])
          rand_longest_hold[n] = edge_count - last_grant_edge[n];
      end
    end
  end

  // HOLD_LIMIT for the aging bound, given the node's own release slack, and
  // at random lower down to 16
  function automatic int rand_pick_hold_limit(int slack);
    int limit;
    limit = (rand_aging - GRANT) / (INSTANCES - 1) - slack - GRANT;
    if ($urandom_range(99) < 60) limit = $urandom_range(limit, 16);
    return limit;
  endfunction

  // Random weights, groups and enables of every slot under a random budget
  task automatic rand_slot_cfg(int n, int pool, output int budget, output bit [15:0] enable,
                               output int weight[S], input bit [15:0] te_slots = '0);
    // budgets above half the pool, so that sessions of the two nodes collide
    budget = $urandom_range(pool, (pool + 1) / 2);
    enable = '0;
    while (enable == '0) enable = 16'($urandom) & 16'($urandom);
    enable |= te_slots;
    for (int s = 0; s < S; s++) begin
      weight[s] = $urandom_range(99) < 10 ? 0 : $urandom_range(budget < 15 ? budget + 1 : 15, 0);
      if (te_slots[s])
        weight[s] = $urandom_range(99) < 10 ? 0 : $urandom_range(budget, (budget + 1) / 2);
      reg_write(n, slot_reg(SM_REG_SLOT_CFG, s), {23'd0, enable[s], 4'($urandom_range(3, 0)),
                                                  4'(weight[s])});
    end
    reg_write(n, SM_REG_BUDGET, 32'(budget));
    pwr.budget[n] = budget;
  endtask

  // One March run: random set-up, aborted at a random time or stopped on a
  // stuck-at cell and resumed
  task automatic rand_march_run(int n, int pool);
    bit [15:0]   enable;
    int          weight[S];
    int          budget;
    int          fault_slot;
    int          stop_n;
    int          abort_after;
    bit          aborted;
    longint      abort_cycle;
    bit [15:0]   unsched;
    bit [31:0]   status;
    longint      start;
    bit          err;
    sm_mem_store store;

    // set-up
    rand_slot_cfg(n, pool, budget, enable, weight);
    unsched = '0;
    for (int s = 0; s < S; s++) if (enable[s] && weight[s] > budget) unsched[s] = 1'b1;
    rand_hold_limit[n] = rand_pick_hold_limit(DRAIN);
    rand_hold_slack[n] = DRAIN;
    reg_write(n, SM_REG_MODE, {28'd0, 1'b0, ($urandom_range(1) != 0) ? SM_ALGO_MARCHC : SM_ALGO_MATS,
                               1'($urandom_range(1))});
    reg_write(n, SM_REG_ADDR_LO, 32'd0);
    reg_write(n, SM_REG_ADDR_HI, 32'($urandom_range(127, 15)));
    reg_write(n, SM_REG_LOOPS, 32'($urandom_range(2, 1)));
    reg_write(n, SM_REG_HOLD_LIMIT, 32'(rand_hold_limit[n]));

    // a stuck-at-1 cell in one schedulable memory, stopping on every fail
    fault_slot = -1;
    stop_n     = 0;
    if ($urandom_range(99) < 25) begin
      for (int s = 0; s < S; s++) if (enable[s] && !unsched[s]) fault_slot = s;
      if (fault_slot >= 0) begin
        store = node_store(n, fault_slot);
        store.clear_faults();
        store.add_fault(stuck_at(fault_slot, $urandom_range(14, 0), 0, 1'b1));
        stop_n = $urandom_range(2, 1);
      end
    end
    reg_write(n, SM_REG_STOP_N, 32'(stop_n));

    // run, abort at a random time or run to the end
    abort_after = $urandom_range(99) < 30 ? $urandom_range(4000, 1) : 0;
    aborted     = 1'b0;
    start_run(n);
    rand_runs[n]++;
    start              = longint'(cycle);
    rand_done_cycle[n] = -1;

    // an in-field START while the March run is busy is refused
    if ($urandom_range(99) < 20) begin
      reg_write(n, SM_REG_TE_SLOTS, {16'd0, enable & ~unsched});
      apb[n].write(SM_REG_TE_CTRL, 32'h1 << SM_TE_CTRL_START, 4'hF, PROT_PRIV, err);
      tb_check(err, $sformatf("node %0d in-field START taken while a March run is busy", n));
    end

    while (run_done[n] !== 1'b1 && longint'(cycle) - start < 150000) begin
      wait_clk($urandom_range(40, 8));
      if (abort_after > 0 && !aborted && longint'(cycle) - start >= longint'(abort_after) &&
          run_done[n] !== 1'b1) begin
        reg_write(n, SM_REG_CTRL, 32'h1 << SM_CMD_ABORT);
        abort_cycle = longint'(cycle);
        aborted     = 1'b1;
        rand_aborts[n]++;
      end
      if (stop_n != 0 && !aborted) begin
        reg_read(n, SM_REG_STATUS, status);
        if (status[SM_ST_STOPPED]) begin
          wait_clk($urandom_range(300, 0));
          reg_write(n, SM_REG_CTRL, 32'h1 << SM_CMD_RESUME);
          rand_stops[n]++;
        end
      end
    end

    // end of run against the set-up
    wait_clk(2);
    reg_read(n, SM_REG_STATUS, status);
    if (!(run_done[n] === 1'b1 && status[SM_ST_DONE] && !status[SM_ST_BUSY])) begin
      tb_error($sformatf("node %0d run not done after 150000 cycles, STATUS 0x%03h", n,
                         status));
      return;
    end
    tb_check(!status[SM_ST_TOKENS] && held[n] == 0,
             $sformatf("node %0d holds tokens after its run", n));

    // an ABORT written after the run had ended has no effect
    if (aborted && !status[SM_ST_ABORTED] && rand_done_cycle[n] >= 0 &&
        rand_done_cycle[n] <= abort_cycle) begin
      aborted = 1'b0;
      rand_aborts[n]--;
    end
    tb_check(status[SM_ST_ABORTED] == aborted && !(aborted && status[SM_ST_PASS]),
             $sformatf("node %0d STATUS 0x%03h, aborted %0d", n, status, aborted));
    reg_check(n, SM_REG_UNSCHED, 32'(unsched), "UNSCHED");
    reg_check(n, SM_REG_QTIMED, 32'd0, "QTIMED");
    if (!aborted) begin
      bit [15:0] tested = enable & ~unsched;
      bit [15:0] failed = fault_slot >= 0 ? 16'h1 << fault_slot : '0;
      reg_check(n, SM_REG_SLOT_DONE, 32'(tested), "SLOT_DONE");
      reg_check(n, SM_REG_SLOT_FAIL, 32'(failed), "SLOT_FAIL");
      tb_check(status[SM_ST_PASS] == (unsched == 0 && failed == 0),
               $sformatf("node %0d STATUS 0x%03h, UNSCHED %04h, failed %04h", n, status, unsched,
                         failed));
    end
    if (fault_slot >= 0) store.clear_faults();
  endtask

  // --------------------------------------------------------------------------
  // In-field runs
  // --------------------------------------------------------------------------
  // Memories small enough for a run inside the test's window
  localparam int TE_CANDIDATES[5] = '{5, 7, 9, 12, 14};
  localparam int TE_RUN_CYCLES    = 24000;

  // A transparent session releases at most 4*W + 16 cycles after its limit
  function automatic int te_hold_slack(int window);
    return 4 * window + DRAIN;
  endfunction

  function automatic sm_owner node_owner(int n, int slot);
    return n == A ? node_a.owners[slot] : node_b.owners[slot];
  endfunction

  // Mission view of each tested memory: the contents at the start with the
  // owner's writes laid over. An ECC slot is first given the codeword of the
  // data bits of each word, as a March run leaves raw backgrounds there, and
  // its owner knows the data bits.
  bit [SM_DATA_W-1:0] te_start_image[NODES][S][$];

  // Corrected and uncorrectable reads of a node, which clean codewords never
  // give
  int unsigned ecc_flags_before[NODES];

  function automatic int unsigned node_ecc_flags(int n);
    int unsigned count;
    count = 0;
    for (int s = 0; s < S; s++) count += (n == A) ? node_a.ecc_flags[s] : node_b.ecc_flags[s];
    return count;
  endfunction

  function automatic bit [SM_DATA_W-1:0] te_codeword(int s, bit [SM_DATA_W-1:0] data);
    return SM_DATA_W'(ecc_encode(slot_width(s), ecc_word_t'(data & slot_func_mask(s))));
  endfunction

  // --------------------------------------------------------------------------
  // ECC read predictions
  // --------------------------------------------------------------------------
  // The owners of ECC slots check the data and both flags of every read
  // against the reference decode of the word read, with the stuck cells and
  // port-B read faults of the node's fault list laid over. In a transparent
  // session the word is the codeword of the owner's shadow, which the collar
  // also serves for the word in flight, and otherwise the macro word as the
  // edge reads it. Neither node loads a repair. A whole-word write merged
  // into the word in flight would hide a stuck cell of that word, so the
  // tests keep the owners off the word they make faulty.
  function automatic bit [SM_PHYS_W-1:0] dual_read_faults(sm_mem_store store, int target,
                                                           bit [SM_PHYS_W-1:0] value,
                                                           bit port_b);
    value = store.stuck(target, value);
    if (port_b) foreach (store.b_read[i]) value[store.b_read[i].bit_idx] = store.b_read[i].value;
    return value;
  endfunction

  function automatic ecc_predict_t dual_predict(int n, int s, bit transparent, bit port_b,
                                                int addr);
    sm_owner            owner;
    sm_mem_store        store;
    ecc_predict_t       predict;
    ecc_result_t        result;
    bit [SM_PHYS_W-1:0] codeword;
    int                 target;
    owner   = node_owner(n, s);
    store   = node_store(n, s);
    predict = '{default: '0};
    if (addr < 0 || addr >= slot_words(s)) return predict;
    target = store.map_address(addr, port_b);
    if (transparent) begin
      if (!owner.known.exists(addr) || owner.known[addr] != slot_func_mask(s)) return predict;
      codeword = SM_PHYS_W'(te_codeword(s, owner.shadow[addr]));
    end else begin
      store.decay(target);
      codeword = store.cells[target];
    end
    codeword              = dual_read_faults(store, target, codeword, port_b);
    result                = ecc_decode(slot_width(s),
                                       ecc_word_t'(codeword & SM_PHYS_W'(slot_data_mask(s))));
    predict.valid         = 1'b1;
    predict.data          = data_word_t'(result.data);
    predict.corrected     = result.corrected;
    predict.uncorrectable = result.uncorrectable;
    return predict;
  endfunction

  // Predictions and flags reach the owners at the falling edge, where the
  // requests and the macro contents of the cycle are stable
  task automatic dual_ecc_hook(int n, logic [S-1:0] req, logic [S-1:0] we,
                               logic [S*SM_ADDR_W-1:0] addr, logic [S-1:0] b_req,
                               logic [S-1:0] b_we, logic [S*SM_ADDR_W-1:0] b_addr,
                               logic [S-1:0] corr, logic [S-1:0] uncorr, logic [S-1:0] b_corr,
                               logic [S-1:0] b_uncorr, logic [S-1:0] q_mode,
                               logic [S-1:0] q_req, logic [S-1:0] q_ack);
    for (int s = 0; s < S; s++) begin
      sm_owner owner;
      bit      transparent;
      owner = node_owner(n, s);
      if (owner == null || !slot_ecc(s)) continue;
      owner.ecc_hooked     = 1'b1;
      transparent          = q_mode[s] === 1'b1 && (q_req[s] === 1'b1 || q_ack[s] === 1'b1);
      owner.flags_now[0]   = {uncorr[s] === 1'b1, corr[s] === 1'b1};
      owner.flags_now[1]   = {b_uncorr[s] === 1'b1, b_corr[s] === 1'b1};
      owner.predict_now[0] = '{default: '0};
      owner.predict_now[1] = '{default: '0};
      if (req[s] === 1'b1 && we[s] === 1'b0)
        owner.predict_now[0] = dual_predict(n, s, transparent, 1'b0,
                                            int'(addr[s*SM_ADDR_W +: SM_ADDR_W]));
      if (slot_two_port(s) != 0 && b_req[s] === 1'b1 && b_we[s] === 1'b0)
        owner.predict_now[1] = dual_predict(n, s, transparent, 1'b1,
                                            int'(b_addr[s*SM_ADDR_W +: SM_ADDR_W]));
    end
  endtask

  always @(negedge clk) begin
    if (armed && cycle > 1) begin
      dual_ecc_hook(A, node_a.func_req, node_a.func_we, node_a.func_addr, node_a.func_b_req,
                    node_a.func_b_we, node_a.func_b_addr, node_a.func_corr, node_a.func_uncorr,
                    node_a.func_b_corr, node_a.func_b_uncorr, node_a.quiesce_mode,
                    quiesce_req_a, node_a.quiesce_ack);
      dual_ecc_hook(B, node_b.func_req, node_b.func_we, node_b.func_addr, node_b.func_b_req,
                    node_b.func_b_we, node_b.func_b_addr, node_b.func_corr, node_b.func_uncorr,
                    node_b.func_b_corr, node_b.func_b_uncorr, node_b.quiesce_mode,
                    quiesce_req_b, node_b.quiesce_ack);
    end
  end

  task automatic te_take_image(int n, bit [15:0] slots);
    for (int s = 0; s < S; s++) begin
      sm_mem_store store;
      sm_owner     owner;
      te_start_image[n][s].delete();
      if (!slots[s]) continue;
      store = node_store(n, s);
      owner = node_owner(n, s);
      owner.forget();
      for (int a = 0; a < slot_words(s); a++) begin
        bit [SM_DATA_W-1:0] word;
        if (slot_ecc(s)) begin
          word = store.peek(a)[SM_DATA_W-1:0];
          store.poke(a, (store.cells[a] & ~SM_PHYS_W'(slot_data_mask(s))) |
                        SM_PHYS_W'(te_codeword(s, word)));
        end
        word = store.peek(a)[SM_DATA_W-1:0] & slot_data_mask(s);
        te_start_image[n][s].push_back(word);
        owner.shadow[a] = word & slot_func_mask(s);
        owner.known[a]  = slot_func_mask(s);
      end
    end
    ecc_flags_before[n] = node_ecc_flags(n);
  endtask

  task automatic te_check_image(int n, bit [15:0] slots);
    for (int s = 0; s < S; s++) begin
      sm_mem_store store;
      sm_owner     owner;
      int          bad;
      if (!slots[s]) continue;
      store = node_store(n, s);
      owner = node_owner(n, s);
      bad   = 0;
      for (int a = 0; a < slot_words(s); a++) begin
        bit [SM_DATA_W-1:0] expected;
        bit [SM_DATA_W-1:0] stored;
        expected = te_start_image[n][s][a];
        if (slot_ecc(s)) begin
          if (owner.shadow[a] != (expected & slot_func_mask(s)))
            expected = te_codeword(s, owner.shadow[a]);
        end else if (owner.shadow.exists(a))
          expected = (expected & ~owner.known[a]) | (owner.shadow[a] & owner.known[a]);
        stored = store.peek(a)[SM_DATA_W-1:0];
        if (((stored ^ expected) & slot_data_mask(s)) != '0) begin
          bad++;
          if (bad <= 4)
            tb_error($sformatf("node %0d mem%0d word %0d holds %h after the in-field run, mission value %h",
                               n, s, a, stored & slot_data_mask(s),
                               expected & slot_data_mask(s)));
        end
      end
      if (bad > 4) tb_error($sformatf("node %0d mem%0d: %0d words off their mission value", n, s,
                                      bad));
    end
  endtask

  // One in-field run over a few small memories under random mission traffic,
  // aborted at a random time
  task automatic rand_te_run(int n, int pool);
    bit [15:0] enable;
    bit [15:0] te_slots;
    int        weight[S];
    int        budget;
    int        share_n;
    int        share_w;
    int        window_max;
    int        port;
    int        per_word;
    int        estimate;
    int        order[$];
    int        abort_after;
    bit        aborted;
    longint    abort_cycle;
    longint    start;
    bit [31:0] status;
    bit [31:0] data;
    bit        err;
    int        grants_before;
    int        fault_slot;
    int        fault_bit;
    bit        fault_port;
    bit        failed;
    bit [31:0] fail_addr;

    // share: the window is bounded so that HOLD_LIMIT plus the slack of a
    // transparent session still fits the aging bound
    window_max = (rand_aging - 2 * GRANT - 2 * DRAIN) / 4;
    if (window_max > 1023) window_max = 1023;
    share_n = $urandom_range(SM_TE_SHARE_MAX, 1);
    if (share_n > window_max) share_n = window_max;
    share_w = $urandom_range(window_max < 16 * share_n ? window_max : 16 * share_n, share_n);
    per_word = (4 * share_w + share_n - 1) / share_n;
    if (per_word < 16) per_word = 16;

    // memories in random order until the run would grow too long
    foreach (TE_CANDIDATES[i]) order.push_back(TE_CANDIDATES[i]);
    order.shuffle();
    te_slots = '0;
    estimate = 0;
    foreach (order[i]) begin
      int cost = slot_words(order[i]) * per_word;
      if ((te_slots == '0 || $urandom_range(1) != 0) && estimate + cost <= TE_RUN_CYCLES) begin
        te_slots[order[i]] = 1'b1;
        estimate += cost;
      end
    end
    if (te_slots == '0) te_slots[12] = 1'b1;
    port = $urandom_range(2, 0);

    rand_slot_cfg(n, pool, budget, enable, weight, te_slots);
    rand_hold_slack[n] = te_hold_slack(share_w);
    rand_hold_limit[n] = rand_pick_hold_limit(rand_hold_slack[n]);
    reg_write(n, SM_REG_HOLD_LIMIT, 32'(rand_hold_limit[n]));
    reg_write(n, SM_REG_MODE, {28'd0, 1'($urandom_range(1)), SM_ALGO_MARCHC, 1'b0});
    reg_write(n, SM_REG_TE_SHARE, (32'(share_w) << SM_TE_SHARE_W_LSB) |
                                  (32'(share_n) << SM_TE_SHARE_N_LSB));
    reg_write(n, SM_REG_TE_SLOTS, 32'(te_slots));
    reg_write(n, SM_REG_INT_STATUS, 32'hFF);
    reg_write(n, SM_REG_INT_EN, 32'h1 << SM_INT_TE_DONE);
    rand_te_done_cycle[n] = -1;

    // a stuck-at-1 cell in the last word of one tested memory, which the
    // owner leaves alone, so only that word's CHECK fails
    fault_slot = -1;
    if ($urandom_range(99) < 30) begin
      foreach (order[i]) if (te_slots[order[i]]) fault_slot = order[i];
      fault_bit  = $urandom_range(slot_width(fault_slot) - 1, 0);
      fault_port = slot_two_port(fault_slot) != 0 &&
                   (port == 1 || (port == 2 && (slot_words(fault_slot) - 1) % 2 == 1));
      node_store(n, fault_slot).clear_faults();
      node_store(n, fault_slot).add_fault(stuck_at(fault_slot, slot_words(fault_slot) - 1,
                                                   fault_bit, 1'b1));
    end

    // owners acknowledge in transparent mode and keep their traffic going
    te_take_image(n, te_slots);
    for (int s = 0; s < S; s++) begin
      sm_owner owner;
      if (!te_slots[s]) continue;
      owner             = node_owner(n, s);
      owner.expect_mode = 1'b1;
      owner.rate_pct    = $urandom_range(60, 0);
      owner.write_pct   = 50;
      owner.addr_lo     = 0;
      owner.addr_hi     = slot_words(s) - (s == fault_slot ? 2 : 1);
      owner.reset_counters();
      owner.traffic_en  = 1'b1;
    end

    abort_after = $urandom_range(99) < 30 ? $urandom_range(estimate, 1) : 0;
    aborted     = 1'b0;
    reg_write(n, SM_REG_TE_CTRL, (32'(port) << SM_TE_CTRL_PORT_LSB) | (32'h1 << SM_TE_CTRL_START));
    rand_te_runs[n]++;
    start         = longint'(cycle);
    grants_before = grants[n];

    // a March START while the in-field run is busy is refused
    if ($urandom_range(99) < 20) begin
      apb[n].write(SM_REG_CTRL, 32'h1 << SM_CMD_START, 4'hF, PROT_PRIV, err);
      tb_check(err, $sformatf("node %0d March START taken while an in-field run is busy", n));
    end

    do begin
      wait_clk($urandom_range(40, 8));
      if (abort_after > 0 && !aborted && longint'(cycle) - start >= longint'(abort_after)) begin
        reg_write(n, SM_REG_TE_CTRL, (32'(port) << SM_TE_CTRL_PORT_LSB) |
                                     (32'h1 << SM_TE_CTRL_ABORT));
        abort_cycle = longint'(cycle);
        aborted     = 1'b1;
      end
      reg_read(n, SM_REG_TE_STATUS, status);
    end while (!(status[SM_TST_DONE] && !status[SM_TST_BUSY]) &&
               longint'(cycle) - start < 8 * longint'(estimate) + 20000);

    for (int s = 0; s < S; s++) if (te_slots[s]) node_owner(n, s).traffic_en = 1'b0;
    wait_clk(8);
    if (!(status[SM_TST_DONE] && !status[SM_TST_BUSY])) begin
      tb_error($sformatf("node %0d in-field run over %04h not done after %0d cycles, TE_STATUS %08h",
                         n, te_slots, longint'(cycle) - start, status));
      return;
    end

    // an ABORT read back as not aborted must have come after the end, which
    // irq shows one or two cycles late
    tb_check(rand_te_done_cycle[n] >= start, $sformatf("node %0d no TE_DONE interrupt", n));
    if (aborted && !status[SM_TST_ABORTED]) begin
      tb_check(rand_te_done_cycle[n] >= start && rand_te_done_cycle[n] <= abort_cycle + 2,
               $sformatf("node %0d ABORT written at %0d lost, run ended at %0d", n, abort_cycle,
                         rand_te_done_cycle[n]));
      aborted = 1'b0;
    end
    if (aborted) rand_aborts[n]++;

    // the faulty word fails its CHECK unless an ABORT came before it
    failed    = status[SM_TST_FAIL];
    fail_addr = '0;
    if (fault_slot >= 0)
      fail_addr = (32'h1 << SM_TFA_VALID) | (32'(fault_port) << SM_TFA_PORT) |
                  (32'(fault_slot) << SM_TFA_SLOT_LSB) | (32'(fault_bit) << SM_TFA_BIT_LSB) |
                  32'(slot_words(fault_slot) - 1);
    tb_check(status[SM_TST_ABORTED] == aborted &&
             (fault_slot >= 0 ? (failed || aborted) : !failed),
             $sformatf("node %0d TE_STATUS %08h, aborted %0d, stuck cell in mem%0d", n, status,
                       aborted, fault_slot));
    tb_check(held[n] == 0, $sformatf("node %0d holds tokens after its in-field run", n));
    reg_read(n, SM_REG_STATUS, data);
    tb_check(!data[SM_ST_BUSY] && !data[SM_ST_TOKENS] && !data[SM_ST_SESSION],
             $sformatf("node %0d STATUS %08h after the in-field run", n, data));
    reg_check(n, SM_REG_TE_FAIL, failed ? 32'h1 << fault_slot : 32'd0, "TE_FAIL");
    reg_check(n, SM_REG_TE_FAIL_ADDR, failed ? fail_addr : 32'd0, "TE_FAIL_ADDR");
    reg_check(n, SM_REG_TE_QTIMED, 32'd0, "TE_QTIMED");
    reg_read(n, SM_REG_INT_STATUS, data);
    tb_check(data[SM_INT_TE_DONE] && data[SM_INT_TE_FAIL] == failed,
             $sformatf("node %0d INT_STATUS %02h after the in-field run", n, data[7:0]));

    // owners quiet, contents and waits
    for (int s = 0; s < S; s++) begin
      sm_owner owner;
      int      count;
      if (!te_slots[s]) continue;
      owner = node_owner(n, s);
      count = 0;
      while (!owner.idle() && count < 200) begin
        wait_clk(1);
        count++;
      end
      tb_check(owner.idle(), $sformatf("node %0d owner%0d did not drain", n, s));
      tb_check((n == A ? quiesce_req_a[s] : quiesce_req_b[s]) === 1'b0,
               $sformatf("node %0d quiesce request of mem%0d left high", n, s));
      tb_check(owner.max_wait <= 1, $sformatf("node %0d owner%0d waited %0d cycles", n, s,
                                              owner.max_wait));
      owner.expect_mode = 1'b0;
    end
    te_check_image(n, te_slots);
    tb_check(node_ecc_flags(n) == ecc_flags_before[n],
             $sformatf("node %0d: %0d corrected or uncorrectable reads of clean codewords", n,
                       node_ecc_flags(n) - ecc_flags_before[n]));
    for (int s = 0; s < S; s++)
      if (te_slots[s] && slot_ecc(s)) begin
        sm_owner owner;
        owner = node_owner(n, s);
        tb_check(owner.predicted_reads == owner.reads_checked,
                 $sformatf("node %0d owner%0d: %0d of %0d reads predicted", n, s,
                           owner.predicted_reads, owner.reads_checked));
        tb_note($sformatf("node %0d owner%0d: %0d reads decoded as predicted, %0d corrected", n,
                          s, owner.predicted_reads, owner.corrected_reads));
      end
    if (fault_slot >= 0) node_store(n, fault_slot).clear_faults();
    tb_note($sformatf("node %0d in-field run over %04h, port %0d, share %0d in %0d, HOLD_LIMIT %0d: %0d cycles, %0d grants%s%s",
                      n, te_slots, port, share_n, share_w, rand_hold_limit[n],
                      rand_te_done_cycle[n] - start, grants[n] - grants_before,
                      aborted ? ", aborted" : "",
                      failed ? $sformatf(", TE_FAIL_ADDR %08h", fail_addr) : ""));
    reg_write(n, SM_REG_INT_EN, 32'd0);
    reg_write(n, SM_REG_INT_STATUS, 32'hFF);
  endtask

  // One node: March and in-field runs started at random times
  task automatic rand_node(int n, longint end_cycle, int pool);
    while (cycle < end_cycle) begin
      wait_clk($urandom_range(1500, 0));
      if ($urandom_range(99) < 40) rand_te_run(n, pool);
      else rand_march_run(n, pool);
    end
  endtask

  task automatic test_dual_rand_pool();
    int pool;
    pool       = $urandom_range(24, 4);
    rand_aging = $urandom_range(2000, 300);
    setup_pool(pool, 1, PM_LATENCY);
    foreach (rand_runs[n]) begin
      rand_runs[n]         = 0;
      rand_te_runs[n]      = 0;
      rand_aborts[n]       = 0;
      rand_stops[n]        = 0;
      rand_longest_hold[n] = 0;
      rand_hold_slack[n]   = DRAIN;
    end
    rand_on = 1'b1;
    fork
      rand_node(A, cycle + 40000, pool);
      rand_node(B, cycle + 40000, pool);
    join
    rand_on = 1'b0;
    check_pool_end();
    for (int n = 0; n < NODES; n++) begin
      longint longest = 0;
      for (int i = 0; i < waits[n].size(); i++)
        if (waits[n][i] > longest) longest = waits[n][i];
      $display("dual_rand_pool: node %0d March runs %0d in-field runs %0d aborts %0d resumes %0d grants %0d longest wait %0d longest hold %0d HOLD_LIMIT last %0d",
               n, rand_runs[n], rand_te_runs[n], rand_aborts[n], rand_stops[n], grants[n], longest,
               rand_longest_hold[n], rand_hold_limit[n]);
    end
    $display("dual_rand_pool: pool %0d, aging bound %0d, most tokens in use %0d, both held %0d",
             pool, rand_aging, max_in_use, both_held);
    tb_check(grants[A] > 0 && grants[B] > 0, "a node was never granted");
    tb_check(rand_te_runs[A] + rand_te_runs[B] > 0, "no in-field run was started");
  endtask

  // ==========================================================================
  // ECC faults on one node beside March sessions on both
  // ==========================================================================
  // Word base+a of a faulty slot holds: 0 no fault, 1 one data cell, 2 one
  // check cell, 3 two data cells, 4 a data and a check cell, 5 two check
  // cells, 6 a stuck spare-column cell, which no logical access uses. The
  // two nodes take different slots and words. The other node runs the same
  // traffic on its own copies of those slots, which hold no fault.
  localparam int ECC_WORDS          = 35;
  localparam int ECC_TRAFFIC_CYCLES = 1500;
  localparam int ECC_SLOTS[NODES][2] = '{'{2, 7}, '{6, 0}};
  localparam int ECC_BASE[NODES]     = '{0, 128};

  bit     ecc_phase_on;
  longint ecc_overlap_cycles;
  longint ecc_clean_irq_cycles;

  function automatic int ecc_kind(int a);
    return a % 7;
  endfunction

  function automatic bit [SM_DATA_W-1:0] ecc_random_data();
    return SM_DATA_W'({$urandom, $urandom, $urandom});
  endfunction

  // Stuck-at cell holding the opposite of what the macro holds now
  function automatic void ecc_flip(int n, int s, int addr, int phys);
    sm_mem_store store = node_store(n, s);
    store.add_fault(stuck_at(s, addr, phys, ~store.peek(addr)[phys]));
  endfunction

  function automatic void ecc_place_faults(int n, int s);
    int k = slot_data_bits(s);
    int c = slot_check_bits(s);
    node_store(n, s).clear_faults();
    for (int a = 0; a < ECC_WORDS; a++) begin
      int addr = ECC_BASE[n] + a;
      int d0   = (a * 7 + 3) % k;
      int d1   = (d0 + 1 + a % (k - 1)) % k;
      int c0   = k + a % c;
      int c1   = k + (a + 1 + a % (c - 1)) % c;
      case (ecc_kind(a))
        1: ecc_flip(n, s, addr, d0);
        2: ecc_flip(n, s, addr, c0);
        3: begin
          ecc_flip(n, s, addr, d0);
          ecc_flip(n, s, addr, d1);
        end
        4: begin
          ecc_flip(n, s, addr, d0);
          ecc_flip(n, s, addr, c0);
        end
        5: begin
          ecc_flip(n, s, addr, c0);
          ecc_flip(n, s, addr, c1 != c0 ? c1 : k + (a + 2) % c);
        end
        6: ecc_flip(n, s, addr, slot_width(s));
        default: ;
      endcase
    end
  endfunction

  // Outcomes of one read of every word, by the fault kinds placed
  function automatic int ecc_expected(bit uncorrectable);
    int count = 0;
    for (int a = 0; a < ECC_WORDS; a++)
      if (uncorrectable ? ecc_kind(a) inside {3, 4, 5} : ecc_kind(a) inside {1, 2}) count++;
    return count;
  endfunction

  function automatic void ecc_push_read(int n, int s, int addr, bit port_b);
    owner_req_t r;
    r.port_b  = port_b;
    r.we      = 1'b0;
    r.addr    = addr;
    r.data    = '0;
    r.be      = '0;
    r.anytime = 1'b0;
    node_owner(n, s).directed.push_back(r);
  endfunction

  // Reads of every word on each port of the slots, on both nodes
  function automatic void ecc_read_all(int faulty);
    for (int n = 0; n < NODES; n++)
      for (int i = 0; i < 2; i++) begin
        int s = ECC_SLOTS[faulty][i];
        for (int a = 0; a < ECC_WORDS; a++)
          for (int p = 0; p <= slot_two_port(s); p++)
            ecc_push_read(n, s, ECC_BASE[faulty] + a, p != 0);
      end
  endfunction

  task automatic ecc_drain(int faulty, string what);
    int count = 0;
    bit busy;
    do begin
      busy = 1'b0;
      for (int n = 0; n < NODES; n++)
        for (int i = 0; i < 2; i++)
          if (!node_owner(n, ECC_SLOTS[faulty][i]).idle()) busy = 1'b1;
      if (busy) wait_clk(1);
      count++;
    end while (busy && count < 5000);
    if (busy) tb_error($sformatf("%s: owners still busy after 5000 cycles", what));
    wait_clk(4);
  endtask

  function automatic void ecc_traffic(int faulty, bit on);
    for (int n = 0; n < NODES; n++)
      for (int i = 0; i < 2; i++) begin
        sm_owner owner = node_owner(n, ECC_SLOTS[faulty][i]);
        owner.traffic_en = on;
      end
  endfunction

  function automatic bit [15:0] ecc_slot_bits(int faulty);
    bit [15:0] mask = '0;
    for (int i = 0; i < 2; i++) mask[ECC_SLOTS[faulty][i]] = 1'b1;
    return mask;
  endfunction

  task automatic ecc_check_sticky(int n, bit [15:0] corr, bit [15:0] uncorr, bit ecc_int,
                                  string what);
    bit [31:0] data;
    reg_check(n, SM_REG_ECC_CORR, 32'(corr), {what, ": ECC_CORR"});
    reg_check(n, SM_REG_ECC_UNCORR, 32'(uncorr), {what, ": ECC_UNCORR"});
    reg_check(n, SM_REG_ECC_PARTIAL, 32'd0, {what, ": ECC_PARTIAL"});
    reg_read(n, SM_REG_INT_STATUS, data);
    tb_check(data[SM_INT_ECC] == ecc_int,
             $sformatf("node %0d %s: INT_STATUS 0x%03h, ECC expected %0d", n, what, data,
                       ecc_int));
    tb_check(irq[n] === ecc_int,
             $sformatf("node %0d %s: irq %b with INT_EN.ECC, expected %0d", n, what, irq[n],
                       ecc_int));
  endtask

  // Cycles of the reads with tokens held by either node
  always @(posedge clk) begin
    if (ecc_phase_on) begin
      if (held[A] > 0 || held[B] > 0) ecc_overlap_cycles++;
    end
  end

  // irq of the clean node, every cycle
  task automatic ecc_watch_clean(int clean);
    while (ecc_phase_on) begin
      @(posedge clk);
      if (irq[clean] !== 1'b0) begin
        if (ecc_clean_irq_cycles == 0)
          tb_error($sformatf("node %0d irq %b at cycle %0d, though none of its reads is faulty",
                             clean, irq[clean], cycle));
        ecc_clean_irq_cycles++;
      end
    end
  endtask

  // One phase: faults in the slots of node faulty, traffic on both nodes and
  // March C- on slots without ECC of both nodes over a shared pool
  task automatic ecc_phase(int faulty);
    int          clean = 1 - faulty;
    run_cfg_t    cfg[NODES];
    int unsigned flags_before;
    bit [15:0]   slots;
    int          expect_corr;
    int          expect_uncorr;
    longint      start;

    slots         = ecc_slot_bits(faulty);
    expect_corr   = ecc_expected(1'b0);
    expect_uncorr = ecc_expected(1'b1);

    // whole words in every node, then the faults
    for (int n = 0; n < NODES; n++)
      for (int i = 0; i < 2; i++) begin
        int      s     = ECC_SLOTS[faulty][i];
        sm_owner owner = node_owner(n, s);
        node_store(n, s).clear_faults();
        owner.forget();
        owner.reset_counters();
        owner.expect_mode = 1'b0;
        owner.addr_lo     = ECC_BASE[faulty];
        owner.addr_hi     = ECC_BASE[faulty] + ECC_WORDS - 1;
        owner.rate_pct    = 70;
        owner.write_pct   = 25;
        owner.partial_pct = 0;
        owner.no_lane_pct = 0;
        for (int a = 0; a < ECC_WORDS; a++)
          owner.push_write(ECC_BASE[faulty] + a, ecc_random_data(), 9'h1FF);
      end
    ecc_drain(faulty, "whole-word writes");
    for (int i = 0; i < 2; i++) ecc_place_faults(faulty, ECC_SLOTS[faulty][i]);

    // sticky bits clear, only the ECC interrupt enabled
    for (int n = 0; n < NODES; n++) begin
      reg_write(n, SM_REG_ECC_CORR, 32'hFFFF);
      reg_write(n, SM_REG_ECC_UNCORR, 32'hFFFF);
      reg_write(n, SM_REG_ECC_PARTIAL, 32'hFFFF);
      reg_write(n, SM_REG_INT_STATUS, 32'h1FF);
      reg_write(n, SM_REG_INT_EN, 32'h1 << SM_INT_ECC);
    end
    wait_clk(4);
    for (int n = 0; n < NODES; n++) begin
      ecc_check_sticky(n, '0, '0, 1'b0, "before the reads");
      for (int i = 0; i < 2; i++) node_owner(n, ECC_SLOTS[faulty][i]).reset_counters();
    end
    flags_before = node_ecc_flags(clean);

    // March C- on both nodes as in dual_march_shared
    start_shared_march(cfg);
    ecc_overlap_cycles   = 0;
    ecc_clean_irq_cycles = 0;
    ecc_phase_on         = 1'b1;
    start                = longint'(cycle);

    fork
      ecc_watch_clean(clean);
      begin
        // one read of every word on each port: the kinds give the flags
        ecc_read_all(faulty);
        ecc_drain(faulty, "first reads");
        for (int i = 0; i < 2; i++) begin
          int      s     = ECC_SLOTS[faulty][i];
          sm_owner owner = node_owner(faulty, s);
          for (int p = 0; p <= slot_two_port(s); p++)
            tb_check(owner.corrected_on[p] == expect_corr &&
                     owner.uncorrectable_on[p] == expect_uncorr,
                     $sformatf("node %0d slot %0d port %s: %0d corrected and %0d uncorrectable reads of %0d faulty words, expected %0d and %0d",
                               faulty, s, p != 0 ? "B" : "A", owner.corrected_on[p],
                               owner.uncorrectable_on[p], ECC_WORDS, expect_corr,
                               expect_uncorr));
        end

        // random traffic over the faulty words, then every word again
        ecc_traffic(faulty, 1'b1);
        wait_clk(ECC_TRAFFIC_CYCLES);
        ecc_traffic(faulty, 1'b0);
        ecc_drain(faulty, "random traffic");
        ecc_read_all(faulty);
        ecc_drain(faulty, "last reads");
        ecc_phase_on = 1'b0;
      end
    join

    // the March runs pass on both nodes
    fork
      wait_done(A, 60000);
      wait_done(B, 60000);
    join
    check_pass(A, cfg[A], 2);
    check_pass(B, cfg[B], 3);
    check_pool_end();
    tb_check(ecc_overlap_cycles > 0,
             "no ECC read ran while a node held tokens, so nothing ran beside the sessions");

    // every read predicted, flagged reads only in the faulty node
    for (int n = 0; n < NODES; n++)
      for (int i = 0; i < 2; i++) begin
        int      s     = ECC_SLOTS[faulty][i];
        sm_owner owner = node_owner(n, s);
        tb_check(owner.mismatches == 0 && owner.predicted_reads == owner.reads_checked &&
                 owner.predicted_reads >= 4 * ECC_WORDS,
                 $sformatf("node %0d owner%0d: %0d reads, %0d predicted, %0d wrong", n, s,
                           owner.reads_checked, owner.predicted_reads, owner.mismatches));
        if (n == faulty) begin
          for (int p = 0; p <= slot_two_port(s); p++)
            tb_check(owner.corrected_on[p] > 0 && owner.uncorrectable_on[p] > 0,
                     $sformatf("node %0d owner%0d port %s: %0d corrected, %0d uncorrectable",
                               n, s, p != 0 ? "B" : "A", owner.corrected_on[p],
                               owner.uncorrectable_on[p]));
        end else
          tb_check(owner.corrected_reads == 0 && owner.uncorrectable_reads == 0,
                   $sformatf("node %0d owner%0d: %0d corrected and %0d uncorrectable reads without a fault",
                             n, s, owner.corrected_reads, owner.uncorrectable_reads));
        $display("dual_ecc_faults: node %0d slot %0d, %0d reads decoded, %0d corrected, %0d uncorrectable, %0d writes",
                 n, s, owner.predicted_reads, owner.corrected_reads, owner.uncorrectable_reads,
                 owner.writes);
      end
    tb_check(node_ecc_flags(clean) == flags_before,
             $sformatf("node %0d: %0d flagged reads, none faulty", clean,
                       node_ecc_flags(clean) - flags_before));
    tb_check(ecc_clean_irq_cycles == 0,
             $sformatf("node %0d irq high in %0d cycles", clean, ecc_clean_irq_cycles));

    // sticky bits and irq of each node
    ecc_check_sticky(faulty, slots, slots, 1'b1, "after the faulty reads");
    ecc_check_sticky(clean, '0, '0, 1'b0, "beside the faulty node");

    // W1C of the faulty node's bits leaves both nodes clear
    reg_write(faulty, SM_REG_ECC_CORR, 32'(slots));
    reg_write(faulty, SM_REG_ECC_UNCORR, 32'(slots));
    reg_write(faulty, SM_REG_INT_STATUS, 32'h1 << SM_INT_ECC);
    wait_clk(4);
    ecc_check_sticky(faulty, '0, '0, 1'b0, "after W1C");
    ecc_check_sticky(clean, '0, '0, 1'b0, "after W1C of the other node");

    // words written whole again without the faults
    for (int i = 0; i < 2; i++) begin
      int s = ECC_SLOTS[faulty][i];
      node_store(faulty, s).clear_faults();
      for (int a = 0; a < ECC_WORDS; a++)
        node_owner(faulty, s).push_write(ECC_BASE[faulty] + a, ecc_random_data(), 9'h1FF);
    end
    ecc_drain(faulty, "rewrite");
    for (int n = 0; n < NODES; n++) reg_write(n, SM_REG_INT_EN, 32'd0);
    $display("dual_ecc_faults: faults in node %0d, slots %04h, %0d cycles, %0d of them with tokens held, grants A %0d B %0d",
             faulty, slots, longint'(cycle) - start, ecc_overlap_cycles, grants[A], grants[B]);
  endtask

  task automatic test_dual_ecc_faults();
    ecc_phase(A);
    ecc_phase(B);
  endtask

  // ==========================================================================
  // ROM sessions on the shared pool
  // ==========================================================================
  // Weights of the memories of each node, RAM slots then ROMs, for the
  // token count of every request
  int     pool_ram_weight[NODES][S];
  int     pool_rom_weight[NODES][SM_ROM_MAX];
  bit     pool_check_on;
  bit     pool_req_prev[NODES];
  int     pool_rom_requests[NODES];
  int     pool_count_errors;

  function automatic bit pool_ram_req(int n, int s);
    return n == A ? quiesce_req_a[s] === 1'b1 : quiesce_req_b[s] === 1'b1;
  endfunction

  function automatic bit pool_rom_req(int n, int r);
    return n == A ? node_a.rom_quiesce_req[r] === 1'b1 : node_b.rom_quiesce_req[r] === 1'b1;
  endfunction

  function automatic bit pool_rom_ack(int n, int r);
    return n == A ? node_a.rom_quiesce_ack[r] === 1'b1 : node_b.rom_quiesce_ack[r] === 1'b1;
  endfunction

  // A request rises with the sum of the weights of the session's members
  always @(posedge clk)
    for (int n = 0; n < NODES; n++) begin
      if (pool_check_on && por_n === 1'b1 && pwr_req[n] === 1'b1 && !pool_req_prev[n]) begin
        automatic int expected = 0;
        automatic bit roms     = 1'b0;
        automatic bit rams     = 1'b0;
        for (int s = 0; s < S; s++)
          if (pool_ram_req(n, s)) begin
            expected += pool_ram_weight[n][s];
            rams = 1'b1;
          end
        for (int r = 0; r < SM_ROMS; r++)
          if (pool_rom_req(n, r) && pool_rom_ack(n, r)) begin
            expected += pool_rom_weight[n][r];
            roms = 1'b1;
          end
        if (roms) pool_rom_requests[n]++;
        if (roms && rams) begin
          pool_count_errors++;
          tb_error($sformatf("node %0d requests tokens for RAM and ROM members at once", n));
        end
        if (int'(pwr_req_count[n*SM_TOK_W +: SM_TOK_W]) != expected) begin
          pool_count_errors++;
          tb_error($sformatf("node %0d requests %0d tokens, its session members weigh %0d", n,
                             pwr_req_count[n*SM_TOK_W +: SM_TOK_W], expected));
        end
      end
      pool_req_prev[n] = pwr_req[n] === 1'b1;
    end

  function automatic sm_ref_rom_pkg::rom_sig_t pool_good_sig(int n, int r);
    return n == A ? node_a.rom_stores[r].good_signature() : node_b.rom_stores[r].good_signature();
  endfunction

  // Looping RAM and ROM sessions of both nodes on a pool of 9, with the
  // hold limit of the aging bound
  task automatic test_dual_rom_pool();
    run_cfg_t cfg[NODES];
    int       rom_w[NODES][2] = '{'{5, 4}, '{6, 3}};
    int       loops = 2;

    setup_pool(9, PM_LATENCY, PM_LATENCY);
    cfg[A]            = cfg_default();
    cfg[A].weight[12] = 3;
    cfg[A].hold_limit = HOLD_LIMIT;
    cfg[B]            = cfg_default();
    cfg[B].weight[9]  = 5;
    cfg[B].hold_limit = HOLD_LIMIT;
    configure_both(cfg[A], cfg[B]);
    for (int n = 0; n < NODES; n++) begin
      foreach (pool_ram_weight[n][s]) pool_ram_weight[n][s] = cfg[n].weight[s];
      foreach (pool_rom_weight[n][r]) pool_rom_weight[n][r] = 0;
      pool_rom_weight[n][1] = rom_w[n][0];
      pool_rom_weight[n][2] = rom_w[n][1];
      pool_rom_requests[n]  = 0;
      reg_write(n, SM_REG_LOOPS, 32'(loops));
      for (int r = 0; r < SM_ROMS; r++) begin
        reg_write(n, slot_reg(SM_REG_ROM_CFG, r),
                  {23'd0, pool_rom_weight[n][r] != 0, 4'd0, 4'(pool_rom_weight[n][r])});
        reg_write(n, slot_reg(SM_REG_ROM_EXP, r), pool_good_sig(n, r));
      end
    end
    pool_count_errors = 0;
    pool_check_on     = 1'b1;
    rand_aging        = AGING_BOUND;
    rand_hold_limit   = '{HOLD_LIMIT, HOLD_LIMIT};
    rand_hold_slack   = '{DRAIN, DRAIN};
    rand_on           = 1'b1;
    fork
      start_run(A);
      start_run(B);
    join
    fork
      wait_done(A, 150000);
      wait_done(B, 150000);
    join
    rand_on       = 1'b0;
    pool_check_on = 1'b0;

    for (int n = 0; n < NODES; n++) begin
      bit [31:0] status;
      reg_read(n, SM_REG_STATUS, status);
      tb_check(status[SM_ST_DONE] && status[SM_ST_PASS] && run_pass[n] === 1'b1,
               $sformatf("node %0d STATUS 0x%03h, run_pass %b", n, status, run_pass[n]));
      reg_check(n, SM_REG_SLOT_DONE, 32'(cfg_slots(cfg[n])), "SLOT_DONE");
      reg_check(n, SM_REG_ROM_DONE, 32'h6, "ROM_DONE");
      reg_check(n, SM_REG_ROM_FAIL, 32'h0, "ROM_FAIL");
      for (int r = 1; r <= 2; r++)
        reg_check(n, slot_reg(SM_REG_ROM_SIG, r), pool_good_sig(n, r),
                  $sformatf("ROM_SIG%0d", r));
      reg_check(n, SM_REG_SESS_COUNT, 32'(3 * loops), "SESS_COUNT");
      tb_check(max_wait[n] <= longint'(AGING_BOUND),
               $sformatf("node %0d waited %0d cycles for a grant, bound %0d", n, max_wait[n],
                         AGING_BOUND));
      tb_check(pool_rom_requests[n] >= 2 * loops,
               $sformatf("node %0d made %0d token requests for ROM sessions", n,
                         pool_rom_requests[n]));
      tb_check(grants[n] > 3 * loops, $sformatf("node %0d had %0d grants, so no hold released",
                                                n, grants[n]));
    end
    tb_check(both_held, "the two nodes never held tokens at once");
    check_pool_end();
    $display("dual_rom_pool: pool 9, most in use %0d, grants A %0d B %0d, ROM requests A %0d B %0d, longest waits A %0d B %0d (bound %0d), HOLD_LIMIT %0d",
             max_in_use, grants[A], grants[B], pool_rom_requests[A], pool_rom_requests[B],
             max_wait[A], max_wait[B], AGING_BOUND, HOLD_LIMIT);
  endtask

  // ==========================================================================
  // In-field ROM passes of A held near their last read, B on the same pool
  // ==========================================================================
  // Token and ROM pins of A, in edges of the pool monitor
  bit     hold_on;
  bit     hold_req_q;
  bit     hold_qreq_q[SM_ROM_MAX];
  longint hold_req_rise[$];
  longint hold_grant[$];
  longint hold_rel[$];
  longint hold_reads[SM_ROM_MAX][$];
  longint hold_qrise[SM_ROM_MAX];
  longint hold_qfall[SM_ROM_MAX];
  longint hold_ack_first[SM_ROM_MAX];

  always @(posedge clk)
    if (hold_on && por_n === 1'b1 && rst_n[A] === 1'b1) begin
      if (pwr_req[A] === 1'b1 && !hold_req_q) hold_req_rise.push_back(edge_count);
      hold_req_q = pwr_req[A] === 1'b1;
      if (pwr_grant[A] === 1'b1) hold_grant.push_back(edge_count);
      if (pwr_rel[A] === 1'b1) hold_rel.push_back(edge_count);
      for (int r = 0; r < SM_ROMS; r++) begin
        automatic bit req = node_a.rom_quiesce_req[r] === 1'b1;
        if (req && !hold_qreq_q[r]) hold_qrise[r] = edge_count;
        if (!req && hold_qreq_q[r]) hold_qfall[r] = edge_count;
        hold_qreq_q[r] = req;
        if (node_a.rom_quiesce_ack[r] === 1'b1 && hold_ack_first[r] < 0)
          hold_ack_first[r] = edge_count;
        if (node_a.rom_mem_en[r] === 1'b1 &&
            !(node_a.rom_req[r] === 1'b1 && node_a.rom_ready[r] === 1'b1))
          hold_reads[r].push_back(edge_count);
      end
    end

  function automatic int hold_count(const ref longint list[$], input longint first,
                                    input longint last);
    int n = 0;
    foreach (list[i]) if (list[i] >= first && list[i] <= last) n++;
    return n;
  endfunction

  function automatic longint hold_next(const ref longint list[$], input longint after);
    foreach (list[i]) if (list[i] > after) return list[i];
    return -1;
  endfunction

  // Position of the hold limit of the last window against the last take, at
  // a share of 1 in 1 (section 18.8), to pick limits only
  function automatic int hold_final_position(int limit, int words);
    int reads = 2 * words;
    int first = limit / 2;
    int per   = (limit + 1) / 2;
    if (reads <= first) return limit - (2 * reads + 1);
    return limit - 2 * (((reads - first - 1) % per) + 1);
  endfunction

  // One in-field run of ROMs 1 and 2 on A at the limit, with B's March run
  // of weight 3 under the same limit on a pool of 4
  task automatic dual_rom_te_hold_run(int limit);
    run_cfg_t  cfg[NODES];
    bit [31:0] status;
    bit [31:0] data;
    string     what = $sformatf("A in-field ROM passes at HOLD_LIMIT %0d, B weight 3", limit);
    int        count;

    setup_pool(4, 1, 5);
    cfg[A]            = cfg_default();
    cfg[A].hold_limit = limit;
    cfg[B]            = cfg_default();
    cfg[B].weight[12] = 3;
    cfg[B].addr_hi    = 1023;
    cfg[B].hold_limit = limit;
    configure_both(cfg[A], cfg[B]);
    reg_write(B, SM_REG_LOOPS, 32'd8);
    for (int r = 0; r < SM_ROMS; r++) begin
      reg_write(A, slot_reg(SM_REG_ROM_CFG, r), {23'd0, r == 1 || r == 2, 8'h01});
      reg_write(A, slot_reg(SM_REG_ROM_EXP, r), pool_good_sig(A, r));
      node_a.rom_owners[r].expect_mode = 1'b1;
      node_a.rom_owners[r].ack_delay   = $urandom_range(4, 1);
    end
    reg_write(A, SM_REG_TE_SHARE, {6'd0, 10'd1, 11'd0, 5'd1});
    reg_write(A, SM_REG_TE_SLOTS, 32'h0);
    reg_write(A, SM_REG_ROM_TE_SLOTS, 32'h6);

    hold_req_q = 1'b0;
    hold_req_rise.delete();
    hold_grant.delete();
    hold_rel.delete();
    for (int r = 0; r < SM_ROM_MAX; r++) begin
      hold_qreq_q[r] = 1'b0;
      hold_reads[r].delete();
      hold_qrise[r]     = -1;
      hold_qfall[r]     = -1;
      hold_ack_first[r] = -1;
    end
    hold_on = 1'b1;

    start_run(B);
    wait (pwr_grant[B] === 1'b1);
    reg_write(A, SM_REG_TE_CTRL, 32'h1 << SM_TE_CTRL_START);
    count = 0;
    do begin
      wait_clk(16);
      reg_read(A, SM_REG_TE_STATUS, status);
      count++;
    end while (!(status[SM_TST_DONE] && !status[SM_TST_BUSY]) && count < 2000);
    wait_clk(8);
    hold_on = 1'b0;
    reg_write(B, SM_REG_CTRL, 32'h1 << SM_CMD_ABORT);
    wait_done(B, 20000);

    // verdict of A
    tb_check(status[SM_TST_DONE] && !status[SM_TST_FAIL] && !status[SM_TST_ABORTED],
             $sformatf("%s: TE_STATUS %08h", what, status));
    reg_check(A, SM_REG_ROM_TE_FAIL, 32'h0, {what, ": ROM_TE_FAIL"});
    for (int r = 1; r <= 2; r++)
      reg_check(A, slot_reg(SM_REG_ROM_TE_SIG, r), pool_good_sig(A, r),
                $sformatf("%s: ROM_TE_SIG%0d", what, r));

    // A's passes from its pins
    for (int r = 1; r <= 2; r++) begin
      longint rise = hold_qrise[r];
      longint fall = hold_qfall[r];
      longint last;
      int     windows;
      if (rise < 0 || fall < 0 || hold_reads[r].size() != 2 * sm_ref_rom_pkg::rom_words(r)) begin
        tb_error($sformatf("%s: rom%0d pass from %0d to %0d with %0d reads", what, r, rise, fall,
                           hold_reads[r].size()));
        continue;
      end
      last    = hold_reads[r][$];
      windows = hold_count(hold_grant, rise, fall);
      tb_check(hold_count(hold_req_rise, rise, fall) == windows &&
               hold_count(hold_rel, rise, fall) == windows,
               $sformatf("%s: rom%0d pass has %0d requests, %0d grants, %0d releases", what, r,
                         hold_count(hold_req_rise, rise, fall), windows,
                         hold_count(hold_rel, rise, fall)));
      tb_check(hold_next(hold_req_rise, rise - 1) == hold_ack_first[r] + 2,
               $sformatf("%s: rom%0d quiesce_ack first high in %0d, request in %0d", what, r,
                         hold_ack_first[r], hold_next(hold_req_rise, rise - 1)));
      tb_check(fall == last + 8 && hold_count(hold_rel, fall, fall) == 1,
               $sformatf("%s: rom%0d request fell in %0d (pwr_rel %0d), last read at the macro in %0d",
                         what, r, fall, hold_count(hold_rel, fall, fall), last));
      $display("%s: rom%0d %0d grants, last read at the macro in %0d, request fell in %0d, request %0d cycles after the acknowledgement",
               what, r, windows, last, fall,
               hold_next(hold_req_rise, rise - 1) - hold_ack_first[r]);
    end
    tb_check(hold_req_rise.size() == hold_grant.size() && hold_grant.size() == hold_rel.size() &&
             hold_count(hold_grant, hold_qrise[1], hold_qfall[1]) +
             hold_count(hold_grant, hold_qrise[2], hold_qfall[2]) == hold_grant.size(),
             $sformatf("%s: A made %0d requests, %0d grants, %0d releases, not all inside its passes",
                       what, hold_req_rise.size(), hold_grant.size(), hold_rel.size()));
    tb_check(pwr.handbacks[A] == 0 && pwr.handbacks[B] <= 1 && pwr.handback_errors == 0,
             $sformatf("%s: grants handed back, A %0d, B %0d (one allowed at its ABORT)", what,
                       pwr.handbacks[A], pwr.handbacks[B]));
    check_pool_end();
    $display("%s: longest waits A %0d B %0d, grants A %0d B %0d, most in use %0d", what,
             max_wait[A], max_wait[B], grants[A], grants[B], max_in_use);
    for (int r = 0; r < SM_ROMS; r++) node_a.rom_owners[r].expect_mode = 1'b0;
  endtask

  // HOLD_LIMIT 66, then two limits that meet the last read of ROM 1
  task automatic test_dual_rom_te_hold();
    int limits[$];
    int fits[$];
    int words;
    limits.push_back(66);
    words = sm_ref_rom_pkg::rom_words(1);
    for (int limit = 20; limit <= 90; limit++)
      if (hold_final_position(limit, words) inside {[-1:2]})
        fits.push_back(limit);
    fits.shuffle();
    limits.push_back(fits[0]);
    limits.push_back(fits[1]);
    foreach (limits[k]) dual_rom_te_hold_run(limits[k]);
  endtask

  task automatic run_named_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "dual_march_shared": test_dual_march_shared();
      "dual_hold_limit":   test_dual_hold(1'b1);
      "dual_hold_none":    test_dual_hold(1'b0);
      "dual_stop_release": test_dual_stop_release();
      "dual_core_reset":   test_dual_core_reset();
      "dual_rand_pool":    test_dual_rand_pool();
      "dual_ecc_faults":   test_dual_ecc_faults();
      "dual_rom_pool":     test_dual_rom_pool();
      "dual_rom_te_hold":  test_dual_rom_te_hold();
      default:             found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Watchdog and end of test
  // ==========================================================================
  longint max_cycles;

  function automatic void finish_test();
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "TEST %s FAILED", test_name);
    end
  endfunction

  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 200_000;
    wait (cycle >= max_cycles);
    $display("FAIL watchdog: %0d cycles", max_cycles);
    tb_error($sformatf("watchdog: %0d cycles", max_cycles));
    finish_test();
  end

  initial begin
    string name;
    bit    found;

    if (!$value$plusargs("TEST=%s", name)) name = "dual_march_shared";
    test_name = name;

    // power-on: resets released at a random phase
    repeat (6) @(posedge clk);
    #(real'($urandom_range(1400, 100)) / 100.0);
    por_n  = 1'b1;
    rst_n  = '1;
    trst_n = 1'b1;
    repeat (12) @(posedge clk);
    begin
      int count;
      count = 0;
      while ((node_a.fuse_quiet < 16 || node_b.fuse_quiet < 16) && count < 20000) begin
        @(posedge clk);
        count++;
      end
      if (count >= 20000) tb_error("fuse load still running after 20000 cycles");
    end

    run_named_test(name, found);
    if (!found) tb_error($sformatf("no test named %s", name));
    wait_clk(4);
    finish_test();
  end

endmodule
