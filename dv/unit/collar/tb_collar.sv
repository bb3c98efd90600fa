// ============================================================================
// tb_collar.sv : memory collar unit testbench
// ============================================================================
module tb;

  import collar_ref_pkg::*;

  // ==========================================================================
  // Slots under test
  // ==========================================================================
  // Single and two-port, read latency 1 and 2, folds 1 to 16, mirrored rows,
  // XOR twists and odd or non-power-of-two word counts. Slots 0, 2, 6 and 7
  // are ECC slots: single-port at latency 2 and 1, two-port at 1 and 2.
  localparam int NS = 9;
  localparam int SLOT_LIST[NS] = '{0, 1, 2, 3, 5, 6, 7, 10, 11};

  logic   clk;
  longint cycle;

  sm_tb_clock #(.MAX_CYCLES(2_000_000)) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  logic          por_n;
  logic          rst_n;
  logic          core_block;
  logic [NS-1:0] sel;
  logic [NS-1:0] test_mode;
  logic [  13:0] addr_lo;
  logic [  13:0] addr_hi;
  logic          log_en;
  logic          fq_flush;
  logic          bus_valid;
  logic [   1:0] bus_op;
  logic [  13:0] bus_addr;
  logic          bus_mirror;
  logic          bus_complement;
  logic [   2:0] bus_bg_kind;
  logic [   6:0] bus_bg_idx;
  logic          bus_pol;
  logic          bus_port;
  logic [   5:0] bus_tag;
  int            func_rate      [NS];
  int            func_bank;
  int            func_hot;
  int            dir_rate       [NS];
  int            pop_rate;
  logic [NS-1:0] hiwater;
  logic [NS-1:0] dir_busy;
  int            fq_size        [NS];
  logic          repair_on;
  logic          raw;
  logic          transparent;
  logic          eng_on;
  logic          enc_path;
  logic          col_on;
  int            ecc_step;
  logic [NS-1:0] ecc_done;

  genvar s;
  generate
    for (s = 0; s < NS; s++) begin : g_env
      collar_slot_env #(
          .SLOT(SLOT_LIST[s])
      ) u_env (
          .clk           (clk),
          .por_n         (por_n),
          .rst_n         (rst_n),
          .core_block    (core_block),
          .cycle         (cycle),
          .sel           (sel[s]),
          .test_mode     (test_mode[s]),
          .addr_lo       (addr_lo),
          .addr_hi       (addr_hi),
          .log_en        (log_en),
          .bus_valid     (bus_valid),
          .bus_op        (bus_op),
          .bus_addr      (bus_addr),
          .bus_mirror    (bus_mirror),
          .bus_complement(bus_complement),
          .bus_bg_kind   (bus_bg_kind),
          .bus_bg_idx    (bus_bg_idx),
          .bus_pol       (bus_pol),
          .bus_port      (bus_port),
          .bus_tag       (bus_tag),
          .fq_flush      (fq_flush),
          .func_rate     (func_rate[s]),
          .func_bank     (func_bank),
          .func_hot      (func_hot),
          .dir_rate      (dir_rate[s]),
          .pop_rate      (pop_rate),
          .repair_on     (repair_on),
          .raw           (raw),
          .transparent   (transparent),
          .eng_on        (eng_on),
          .enc_path      (enc_path),
          .col_on        (col_on),
          .ecc_step      (ecc_step),
          .ecc_done      (ecc_done[s]),
          .hiwater       (hiwater[s]),
          .dir_busy      (dir_busy[s]),
          .fq_size       (fq_size[s])
      );
    end
  endgenerate

  // ==========================================================================
  // Bus driver
  // ==========================================================================
  typedef struct {
    logic [1:0] op;
    bit         pol;
  } march_op_t;

  int         session_words;
  int         bubble_rate;
  logic [5:0] next_tag;

  function automatic int slot_words(int i);
    return sm_cfg_words(SLOT_LIST[i]);
  endfunction

  // Issue one operation in the next cycle, holding while a queue is past
  // its high-water mark.
  task automatic issue(logic [1:0] op, int step, bit mirror, bit complement, int kind, int idx,
                       bit pol);
    while ((hiwater & sel) != '0 || $urandom_range(
        99
    ) < bubble_rate) begin
      bus_valid = 1'b0;
      @(negedge clk);
    end
    bus_valid      = 1'b1;
    bus_op         = op;
    bus_addr       = step[13:0];
    bus_mirror     = mirror;
    bus_complement = complement;
    bus_bg_kind    = kind[2:0];
    bus_bg_idx     = idx[6:0];
    bus_pol        = pol;
    bus_port       = $urandom_range(1);
    bus_tag        = next_tag;
    next_tag       = next_tag + 1'b1;
    @(negedge clk);
    bus_valid = 1'b0;
  endtask

  // A step that no selected slot takes is mostly left out to save time.
  function automatic bit step_used(int step, bit mirror, bit complement);
    geom_t gm;
    for (int i = 0; i < NS; i++) begin
      if (sel[i]) begin
        gm = geom(SLOT_LIST[i]);
        if (qualify(gm, step, mirror, complement, addr_lo, addr_hi) >= 0) return 1'b1;
      end
    end
    return $urandom_range(19) == 0;
  endfunction

  task automatic run_element(march_op_t ops[$], bit down, bit complement, int kind, int idx);
    int n;
    int first;
    int last;
    int steps;
    int i;
    n = session_words;
    if (complement) begin
      steps = (n + 1) / 2;
      for (int k = 0; k < steps; k++) begin
        i = down ? steps - 1 - k : k;
        if (step_used(i, 1'b0, 1'b1))
          foreach (ops[o]) issue(ops[o].op, i, 1'b0, 1'b1, kind, idx, ops[o].pol);
        if (!(n % 2 == 1 && i == steps - 1) && step_used(i, 1'b1, 1'b1))
          foreach (ops[o]) issue(ops[o].op, i, 1'b1, 1'b1, kind, idx, ops[o].pol);
      end
    end else begin
      first = addr_lo;
      last  = (addr_hi < n - 1) ? addr_hi : n - 1;
      for (int k = 0; k <= last - first; k++) begin
        i = down ? last - k : first + k;
        if (step_used(i, 1'b0, 1'b0))
          foreach (ops[o]) issue(ops[o].op, i, 1'b0, 1'b0, kind, idx, ops[o].pol);
      end
    end
  endtask

  task automatic drain(int n = 12);
    bus_valid = 1'b0;
    repeat (n) @(negedge clk);
  endtask

  // ==========================================================================
  // Reset sequencing
  // ==========================================================================
  // Macro block one cycle ahead of the reset and one cycle after it.
  task automatic core_reset(int hold);
    core_block = 1'b1;
    @(negedge clk);
    u_clock.pulse_low(rst_n, hold);
    @(negedge clk);
    core_block = 1'b0;
  endtask

  // Transparent mode on words 0 to 23 under traffic, hot_pct of it aimed at
  // the word in flight
  task automatic transparent_start(int hot_pct);
    transparent = 1'b1;
    func_bank   = 24;
    func_hot    = hot_pct;
    foreach (func_rate[i]) func_rate[i] = 60;
    repeat (4) @(negedge clk);
    eng_on = 1'b1;
  endtask

  task automatic transparent_stop();
    eng_on = 1'b0;
    repeat (80) @(negedge clk);
    foreach (func_rate[i]) func_rate[i] = 0;
    repeat (6) @(negedge clk);
    transparent = 1'b0;
    func_bank   = 0;
    func_hot    = 0;
    repeat (4) @(negedge clk);
  endtask

  // Start a directed ECC step in every ECC slot and wait until all are done
  task automatic ecc_run(int step);
    ecc_step = step;
    @(negedge clk);
    wait (&ecc_done);
    ecc_step = 0;
    @(negedge clk);
  endtask

  task automatic wait_dir_idle();
    foreach (dir_rate[i]) dir_rate[i] = 0;
    while (dir_busy != '0) @(negedge clk);
    repeat (6) @(negedge clk);
  endtask

  // ==========================================================================
  // Sessions
  // ==========================================================================
  march_op_t e_w0  [$];
  march_op_t e_r0w1[$];
  march_op_t e_r1w0[$];
  march_op_t e_r0  [$];
  march_op_t e_rand[$];

  task automatic pick_session(int max_words);
    int largest;
    do begin
      sel = '0;
      for (int i = 0; i < NS; i++) begin
        if (slot_words(i) <= max_words && $urandom_range(99) < 50) sel[i] = 1'b1;
      end
    end while (sel == '0);
    largest = 0;
    for (int i = 0; i < NS; i++) if (sel[i] && slot_words(i) > largest) largest = slot_words(i);
    session_words = largest;
  endtask

  task automatic run_session(int max_words, bit windowed);
    int kind;
    int idx;
    bit cpl;
    bit down;
    pick_session(max_words);
    if (windowed) begin
      addr_lo = $urandom_range(session_words / 2);
      addr_hi = addr_lo + $urandom_range(300);
    end else begin
      addr_lo = 0;
      addr_hi = 14'h3FFF;
    end
    log_en    = ($urandom_range(99) < 80);
    repair_on = $urandom_range(1);
    raw       = ($urandom_range(99) < 30);
    enc_path  = ($urandom_range(99) < 25);
    kind      = $urandom_range(4);
    idx    = $urandom_range(72);
    for (int i = 0; i < NS; i++) dir_rate[i] = sel[i] ? 0 : 30;
    @(negedge clk);

    e_rand.delete();
    repeat (1 + $urandom_range(
        3
    ))
      e_rand.push_back('{op: 2'($urandom_range(2)), pol: 1'($urandom_range(1))});

    cpl  = $urandom_range(1);
    down = $urandom_range(1);
    run_element(e_w0, down, cpl, kind, idx);
    run_element(e_r0w1, 1'b0, $urandom_range(1), kind, idx);
    run_element(e_r1w0, 1'b1, $urandom_range(1), kind, idx);
    run_element(e_r0, $urandom_range(1), $urandom_range(1), kind, idx);
    run_element(e_rand, $urandom_range(1), $urandom_range(1), kind, idx);
    drain();
    wait_dir_idle();
    enc_path = 1'b0;
  endtask

  // Encoder-path session on words 0 to 63 of every ECC slot and some others,
  // with the walking background at a data bit, a check bit and the spare
  // column, then two random backgrounds
  task automatic enc_session(bit raw_on, bit column, bit spares);
    int    kind;
    int    idx;
    int    largest;
    geom_t gm;
    sel = '0;
    for (int i = 0; i < NS; i++) begin
      gm = geom(SLOT_LIST[i]);
      if (gm.ecc || $urandom_range(99) < 30) sel[i] = 1'b1;
    end
    largest = 0;
    for (int i = 0; i < NS; i++) if (sel[i] && slot_words(i) > largest) largest = slot_words(i);
    session_words = largest;
    addr_lo       = 0;
    addr_hi       = 63;
    log_en        = 1'b1;
    raw           = raw_on;
    col_on        = column;
    repair_on     = spares;
    enc_path      = 1'b1;
    for (int i = 0; i < NS; i++) dir_rate[i] = sel[i] ? 0 : 30;
    @(negedge clk);
    for (int pass = 0; pass < 5; pass++) begin
      kind = (pass < 3) ? 4 : $urandom_range(4);
      case (pass)
        0:       idx = $urandom_range(32);
        1:       idx = 33 + $urandom_range(6);
        2:       idx = 72;
        default: idx = $urandom_range(72);
      endcase
      run_element(e_w0, 1'b0, 1'b0, kind, idx);
      run_element(e_r0w1, 1'b0, 1'b0, kind, idx);
      run_element(e_r1w0, 1'b1, 1'b0, kind, idx);
      run_element(e_r0, 1'b0, $urandom_range(1), kind, idx);
    end
    drain();
    wait_dir_idle();
    enc_path = 1'b0;
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin
    int seed_cycles;
    por_n          = 1'b1;
    rst_n          = 1'b1;
    core_block     = 1'b1;
    sel            = '0;
    test_mode      = '0;
    addr_lo        = 0;
    addr_hi        = 14'h3FFF;
    log_en         = 1'b1;
    fq_flush       = 1'b0;
    repair_on      = 1'b0;
    raw            = 1'b0;
    transparent    = 1'b0;
    eng_on         = 1'b0;
    enc_path       = 1'b0;
    col_on         = $urandom_range(1);
    ecc_step       = 0;
    bus_valid      = 1'b0;
    bus_op         = 0;
    bus_addr       = 0;
    bus_mirror     = 0;
    bus_complement = 0;
    bus_bg_kind    = 0;
    bus_bg_idx     = 0;
    bus_pol        = 0;
    bus_port       = 0;
    bus_tag        = 0;
    next_tag       = 0;
    func_bank      = 0;
    func_hot       = 0;
    pop_rate       = 60;
    bubble_rate    = 5;
    foreach (func_rate[i]) func_rate[i] = 0;
    foreach (dir_rate[i]) dir_rate[i] = 0;
    e_w0   = '{'{op: 2'd0, pol: 1'b0}};
    e_r0w1 = '{'{op: 2'd1, pol: 1'b0}, '{op: 2'd0, pol: 1'b1}};
    e_r1w0 = '{'{op: 2'd1, pol: 1'b1}, '{op: 2'd0, pol: 1'b0}};
    e_r0   = '{'{op: 2'd1, pol: 1'b0}, '{op: 2'd2, pol: 1'b1}};

    // The resets fall 1 ns after time 0, so that flops started from random
    // values see a falling edge
    #1;
    por_n = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    por_n = 1'b1;
    rst_n = 1'b1;
    @(negedge clk);
    core_block = 1'b0;

    // Mission traffic, bus operations with sel but no test mode are ignored.
    $display("phase: mission traffic");
    foreach (func_rate[i]) func_rate[i] = 60;
    func_bank = 24;
    sel       = '1;
    for (int k = 0; k < 400; k++)
    issue(2'($urandom_range(2)), $urandom_range(40), 1'b0, 1'b0, 1, 0, 1'b0);
    func_bank = 0;
    repeat (300) @(negedge clk);
    sel = '0;

    // Test mode: functional requests refused, direct accesses served.
    $display("phase: direct access");
    test_mode = '1;
    foreach (dir_rate[i]) dir_rate[i] = 70;
    repeat (600) @(negedge clk);
    wait_dir_idle();

    // Mission traffic through the repair, spare words and column in use.
    $display("phase: mission traffic with repair");
    test_mode = '0;
    repair_on = 1'b1;
    foreach (func_rate[i]) func_rate[i] = 70;
    repeat (1500) @(negedge clk);
    foreach (func_rate[i]) func_rate[i] = 0;
    repeat (6) @(negedge clk);
    test_mode = '1;
    foreach (dir_rate[i]) dir_rate[i] = 70;
    repeat (600) @(negedge clk);
    wait_dir_idle();

    // Directed ECC cases: the codec on both ports without and with the
    // repair, partial writes at a clean and a spare word, and decoded
    // backdoor reads on both ports.
    $display("phase: ECC codec");
    test_mode = '0;
    repair_on = 1'b0;
    ecc_run(1);
    repair_on = 1'b1;
    col_on    = 1'b1;
    ecc_run(1);
    $display("phase: ECC partial writes");
    ecc_run(2);
    $display("phase: ECC decoded backdoor reads");
    test_mode = '1;
    ecc_run(3);
    repair_on = 1'b0;
    ecc_run(3);
    repair_on = 1'b1;
    col_on    = $urandom_range(1);

    // Transparent mode: the engine tests words 0 to 23 of every slot while
    // both ports keep reading and writing the same words.
    $display("phase: transparent");
    foreach (dir_rate[i]) dir_rate[i] = 0;
    test_mode = '0;
    transparent_start(0);
    repeat (2000) @(negedge clk);
    transparent_stop();

    // Transparent mode again, with core resets at random points of the
    // words. Every word must still end with its mission value.
    $display("phase: transparent with core resets");
    transparent_start(40);
    for (int r = 0; r < 60; r++) begin
      repeat ($urandom_range(40, 2)) @(negedge clk);
      core_reset($urandom_range(3, 1));
    end
    repeat (200) @(negedge clk);
    transparent_stop();
    test_mode = '1;

    // March-like sessions over complete and windowed ranges.
    $display("phase: sessions");
    for (int r = 0; r < 8; r++) run_session(1024, 1'b0);
    for (int r = 0; r < 3; r++) run_session(16384, 1'b1);
    run_session(2048, 1'b0);

    run_session(4096, 1'b0);

    // Encoder-path sessions without repair, with spare words, with a spare
    // column, and raw
    $display("phase: encoder path");
    enc_session(1'b0, 1'b0, 1'b0);
    enc_session(1'b0, 1'b0, 1'b1);
    enc_session(1'b0, 1'b1, 1'b1);
    enc_session(1'b1, 1'b0, 1'b1);
    enc_session(1'b1, 1'b1, 1'b1);
    test_mode = '1;

    // Solid background on the low words, so that only the stuck cells fail
    // (single bits, the spare column and one two-bit word).
    $display("phase: stuck cells");
    repair_on     = 1'b0;
    raw           = 1'b1;
    sel           = '1;
    addr_lo       = 0;
    addr_hi       = 63;
    session_words = 16384;
    log_en        = 1'b1;
    for (int r = 0; r < 4; r++) begin
      run_element(e_w0, 1'b0, 1'b0, 0, 0);
      run_element(e_r0, r[0], 1'b0, 0, 0);
      run_element(e_r0w1, 1'b1, 1'b0, 0, 0);
      run_element(e_r1w0, 1'b0, 1'b0, 0, 0);
    end
    drain();

    // Full queues hold the bus, and flushes land while fails still arrive.
    $display("phase: queue hold and flush");
    pop_rate = 0;
    addr_hi  = 14'h3FFF;
    fork
      begin
        for (int k = 0; k < 1500; k++)
        issue(2'd1, $urandom_range(60), 1'b0, 1'b0, 0, 0, $urandom_range(1));
      end
      begin
        repeat (60) begin
          repeat (10 + $urandom_range(30)) @(negedge clk);
          fq_flush = 1'b1;
          @(negedge clk);
          fq_flush = 1'b0;
        end
        pop_rate = 40;
      end
    join
    drain();
    pop_rate = 60;

    // Select and mode changing under traffic, functional requests in the
    // mission cycles.
    $display("phase: mode changes under traffic");
    foreach (func_rate[i]) func_rate[i] = 40;
    fork
      begin
        for (int k = 0; k < 3000; k++)
        issue(2'($urandom_range(3)), $urandom_range(1023), 1'($urandom_range(1)), 1'($urandom_range(
              1)), $urandom_range(4), $urandom_range(72), 1'($urandom_range(1)));
      end
      begin
        repeat (3000) begin
          @(negedge clk);
          for (int i = 0; i < NS; i++) begin
            if ($urandom_range(99) < 15) sel[i] = !sel[i];
            if ($urandom_range(99) < 10) test_mode[i] = !test_mode[i];
          end
        end
      end
    join
    drain();

    // Reset in mid-traffic, then functional accesses in the first cycle
    // after it.
    $display("phase: reset under traffic");
    for (int r = 0; r < 12; r++) begin
      sel       = '1;
      test_mode = '1;
      foreach (func_rate[i]) func_rate[i] = 0;
      fork
        begin
          for (int k = 0; k < 150; k++)
          issue(2'($urandom_range(2)), $urandom_range(200), 1'b0, 1'b0, 1, 0, 1'($urandom_range(1
                )));
        end
        begin
          repeat (20 + $urandom_range(80)) @(negedge clk);
          core_block = 1'b1;
          @(negedge clk);
          rst_n     = 1'b0;
          sel       = '0;
          test_mode = '0;
          foreach (func_rate[i]) func_rate[i] = 100;
          repeat (4) @(negedge clk);
          rst_n = 1'b1;
          @(negedge clk);
          core_block = 1'b0;
        end
      join
      drain();
    end
    sel       = '0;
    test_mode = '1;
    foreach (func_rate[i]) func_rate[i] = 0;
    core_reset(4);
    foreach (dir_rate[i]) dir_rate[i] = 100;
    repeat (100) @(negedge clk);
    wait_dir_idle();

    // Reset with an empty pipeline while in mission mode.
    test_mode = '0;
    foreach (func_rate[i]) func_rate[i] = 80;
    repeat (50) @(negedge clk);
    core_reset(5);
    repeat (50) @(negedge clk);
    foreach (func_rate[i]) func_rate[i] = 0;
    drain();

    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "collar unit test failed");
    $finish;
  end

endmodule
