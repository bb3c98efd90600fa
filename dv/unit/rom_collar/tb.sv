// ============================================================================
// tb.sv : ROM collar unit testbench
// ============================================================================
`timescale 1ns/1ps

module tb;

  import sm_ref_rom_pkg::*;
  import sm_tb_rom_pkg::*;

`include "sm_defs.vh"

  // Every ROM of the table is built, each behind its own collar
  localparam int R = SM_ROMS;

  // ==========================================================================
  // Clock, watchdog, reporting
  // ==========================================================================
  logic   clk;
  longint cycle;
  string  name;

  sm_tb_clock #(.MAX_CYCLES(3_000_000)) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  function automatic void check(bit ok, string what);
    if (!ok) sm_tb_pkg::tb_error(what);
  endfunction

  // Broken rules of the stimulus itself, which would make the expected
  // values meaningless
  function automatic void bench_error(string what);
    sm_tb_pkg::tb_error({"bench: ", what});
  endfunction

  // ==========================================================================
  // Collars and macros
  // ==========================================================================
  logic                 por_n = 1'b1;
  logic                 rst_n = 1'b1;
  logic                 core_block = 1'b1;

  // The resets fall after time 0, so that flops with an asynchronous reset
  // see its edge
  initial begin
    #1;
    por_n = 1'b0;
    rst_n = 1'b0;
  end
  logic                 bus_valid = 1'b0;
  logic [          1:0] bus_op = SM_BOP_READNC;
  logic [SM_ADDR_W-1:0] bus_addr = '0;

  logic                 sel          [R];
  logic                 test_mode    [R];
  logic                 transparent  [R];
  logic                 func_req     [R];
  logic [SM_ADDR_W-1:0] func_addr    [R];
  wire                  func_ready   [R];
  wire                  func_rvalid  [R];
  wire  [SM_DATA_W-1:0] func_rdata   [R];
  wire                  mem_en       [R];
  wire  [SM_ADDR_W-1:0] mem_addr     [R];
  wire  [SM_DATA_W-1:0] mem_rdata    [R];
  logic                 dir_req      [R];
  logic [ SM_DOP_W-1:0] dir_op       [R];
  logic [SM_ADDR_W-1:0] dir_addr     [R];
  wire                  dir_ready    [R];
  wire                  dir_rvalid   [R];
  wire  [SM_DATA_W-1:0] dir_rdata    [R];
  logic                 sig_init     [R];
  logic                 sig_cmp      [R];
  logic [         31:0] sig_expected [R];
  wire                  sig_done     [R];
  wire                  sig_fail     [R];
  wire  [         31:0] sig_result   [R];

  for (genvar g = 0; g < R; g++) begin : g_rom
    sm_rom_collar #(
        .ROM(g)
    ) u_collar (
        .clk         (clk),
        .por_n       (por_n),
        .rst_n       (rst_n),
        .core_block  (core_block),
        .sel         (sel[g]),
        .test_mode   (test_mode[g]),
        .transparent (transparent[g]),
        .bus_valid   (bus_valid),
        .bus_op      (bus_op),
        .bus_addr    (bus_addr),
        .func_req    (func_req[g]),
        .func_addr   (func_addr[g]),
        .func_ready  (func_ready[g]),
        .func_rvalid (func_rvalid[g]),
        .func_rdata  (func_rdata[g]),
        .mem_en      (mem_en[g]),
        .mem_addr    (mem_addr[g]),
        .mem_rdata   (mem_rdata[g]),
        .dir_req     (dir_req[g]),
        .dir_op      (dir_op[g]),
        .dir_addr    (dir_addr[g]),
        .dir_ready   (dir_ready[g]),
        .dir_rvalid  (dir_rvalid[g]),
        .dir_rdata   (dir_rdata[g]),
        .sig_init    (sig_init[g]),
        .sig_cmp     (sig_cmp[g]),
        .sig_expected(sig_expected[g]),
        .sig_done    (sig_done[g]),
        .sig_fail    (sig_fail[g]),
        .sig_result  (sig_result[g])
    );

    sm_tb_rom #(
        .ROM(g)
    ) u_rom (
        .clk      (clk),
        .mem_en   (mem_en[g]),
        .mem_addr (mem_addr[g]),
        .mem_rdata(mem_rdata[g])
    );
  end

  // ==========================================================================
  // Expected activity of one collar
  // ==========================================================================
  // Keyed by cycle: macro reads, functional and direct read data, words
  // entering S at the end of the cycle, and compare results.
  class rom_track;
    int        rom;
    int        words;
    int        width;
    int        lat;
    rom_sig_t  sig;
    int        mem_at    [longint];
    rom_word_t func_at   [longint];
    rom_word_t dir_at    [longint];
    rom_word_t sig_at    [longint];
    rom_sig_t  cmp_result[longint];
    bit        cmp_fail  [longint];
    bit        dir_took;
    bit        bus_took;
    longint    reset_cycle;

    // what the checks saw
    int        func_reads;
    int        func_valid_in_reset;
    int        func_dropped;
    int        dir_reads;
    int        sreads;
    int        bus_reads;
    int        bus_ignored;
    int        compares;
    int        idle_cycles;
    rom_sig_t  last_result;
    bit        last_fail;
    longint    last_done;

    function new(int rom);
      this.rom    = rom;
      this.words  = rom_words(rom);
      this.width  = rom_width(rom);
      this.lat    = rom_rd_lat(rom);
      sig         = ROM_SIG_INIT;
      reset_cycle = -100;
      last_done   = -1;
    endfunction

    function void clear_pending();
      mem_at.delete();
      dir_at.delete();
      sig_at.delete();
      cmp_result.delete();
      cmp_fail.delete();
      dir_took = 1'b0;
      bus_took = 1'b0;
    endfunction

    function void expect_mem(longint at, int addr);
      if (mem_at.exists(at)) bench_error($sformatf("rom%0d two macro reads due in cycle %0d", rom, at));
      mem_at[at] = addr;
    endfunction

    function void expect_sig(longint at, rom_word_t word);
      if (sig_at.exists(at)) bench_error($sformatf("rom%0d two words enter S in cycle %0d", rom, at));
      sig_at[at] = word;
    endfunction
  endclass

  rom_track track[R];

  // ==========================================================================
  // Mission owner and in-field engine of each ROM
  // ==========================================================================
  // The owner holds each request until it is taken. The engine takes one
  // direct read after `gap` idle cycles, never in two consecutive cycles.
  typedef struct {
    int         addr;
    logic [2:0] op;
    int         gap;
  } dir_item_t;

  int        owner_q    [R][$];
  bit        owner_busy [R];
  int        owner_addr [R];
  int        owner_wait [R];
  int        owner_waits[R][int];   // reads by cycles waited
  dir_item_t engine_q   [R][$];
  bit        engine_busy[R];
  dir_item_t engine_item[R];
  int        engine_idle[R];
  longint    engine_last[R];

  // One bus entry a cycle, as the sequencer's output register gives it
  typedef struct {
    bit         valid;
    logic [1:0] op;
    int         addr;
  } bus_item_t;

  bus_item_t bus_q[$];
  longint    bus_last_read = -100;

  initial begin
    for (int g = 0; g < R; g++) begin
      track[g]        = new(g);
      sel[g]          = 1'b0;
      test_mode[g]    = 1'b0;
      transparent[g]  = 1'b0;
      func_req[g]     = 1'b0;
      func_addr[g]    = '0;
      dir_req[g]      = 1'b0;
      dir_op[g]       = SM_DOP_READ;
      dir_addr[g]     = '0;
      sig_init[g]     = 1'b0;
      sig_cmp[g]      = 1'b0;
      sig_expected[g] = '0;
      engine_last[g]  = -100;
    end
  end

  always @(posedge clk) begin
    for (int g = 0; g < R; g++) begin
      // owner
      if (!owner_busy[g] && owner_q[g].size() != 0) begin
        owner_addr[g] = owner_q[g].pop_front();
        owner_busy[g] = 1'b1;
        owner_wait[g] = 0;
      end
      func_req[g]  <= owner_busy[g];
      func_addr[g] <= owner_busy[g] ? SM_ADDR_W'(owner_addr[g]) : SM_ADDR_W'($urandom);

      // engine
      if (!engine_busy[g] && engine_q[g].size() != 0 && engine_idle[g] >= engine_q[g][0].gap &&
          cycle > engine_last[g]) begin
        engine_item[g] = engine_q[g].pop_front();
        engine_busy[g] = 1'b1;
      end
      if (!engine_busy[g]) engine_idle[g]++;
      dir_req[g]  <= engine_busy[g];
      dir_op[g]   <= engine_busy[g] ? engine_item[g].op : SM_DOP_W'($urandom);
      dir_addr[g] <= engine_busy[g] ? SM_ADDR_W'(engine_item[g].addr) : SM_ADDR_W'($urandom);
    end

    // sequencer output register
    if (bus_q.size() != 0) begin
      bus_item_t item;
      item      = bus_q.pop_front();
      bus_valid <= item.valid;
      bus_op    <= item.op;
      bus_addr  <= SM_ADDR_W'(item.addr);
      if (item.valid) bus_last_read = cycle + 1;
    end else begin
      bus_valid <= 1'b0;
      bus_op    <= 2'($urandom);
      bus_addr  <= SM_ADDR_W'($urandom);
    end
  end

  // ==========================================================================
  // Monitor
  // ==========================================================================
  // Inputs change at clock edges, so the middle of the cycle sees every
  // input and output of the cycle settled.
  task automatic monitor(int g);
    rom_track  t = track[g];
    longint    c = cycle;
    bit        in_reset = !por_n || !rst_n;
    bit        ready_exp;
    bit        take_f;
    bit        take_d;
    bit        bus_hit;
    bit        en_exp;
    int        addr_exp;
    rom_word_t word;

    if (!por_n) begin
      t.func_dropped += t.func_at.size();
      t.func_at.delete();
    end

    // functional ready depends only on state
    ready_exp = por_n && rst_n && !core_block && !test_mode[g] && !t.dir_took;
    if (sm_tb_pkg::armed)
      check(func_ready[g] === ready_exp,
            $sformatf("rom%0d cycle %0d: func_ready %b, expected %b", g, c, func_ready[g], ready_exp));
    take_f = func_req[g] === 1'b1 && func_ready[g] === 1'b1;

    // direct ready
    if (sm_tb_pkg::armed && !in_reset && !core_block) begin
      if (!test_mode[g] && !transparent[g])
        check(dir_ready[g] === 1'b0, $sformatf("rom%0d cycle %0d: dir_ready in mission mode", g, c));
      else
        check(dir_ready[g] === !(t.dir_took || t.bus_took),
              $sformatf("rom%0d cycle %0d: dir_ready %b, expected %b", g, c, dir_ready[g],
                        !(t.dir_took || t.bus_took)));
    end
    take_d = dir_req[g] === 1'b1 && dir_ready[g] === 1'b1;
    if (take_d && dir_op[g] !== SM_DOP_READ && dir_op[g] !== SM_DOP_SREAD)
      bench_error($sformatf("rom%0d direct operation %0d", g, dir_op[g]));

    bus_hit = bus_valid === 1'b1 && sel[g] === 1'b1 && test_mode[g] === 1'b1 &&
              bus_op === SM_BOP_READNC && int'(bus_addr) < t.words && !in_reset && !core_block;
    if (bus_valid === 1'b1 && !bus_hit) t.bus_ignored++;

    // macro pins
    en_exp   = 1'b0;
    addr_exp = 0;
    if (t.mem_at.exists(c)) begin
      if (!core_block) begin
        en_exp   = 1'b1;
        addr_exp = t.mem_at[c];
      end
      t.mem_at.delete(c);
    end
    if (take_f) begin
      if (en_exp) bench_error($sformatf("rom%0d cycle %0d: functional take meets a test read", g, c));
      en_exp   = 1'b1;
      addr_exp = int'(func_addr[g]);
    end
    if (sm_tb_pkg::armed) begin
      check(mem_en[g] === en_exp,
            $sformatf("rom%0d cycle %0d: mem_en %b, expected %b", g, c, mem_en[g], en_exp));
      if (en_exp && mem_en[g] === 1'b1)
        check(mem_addr[g] === SM_ADDR_W'(addr_exp),
              $sformatf("rom%0d cycle %0d: mem_addr %0d, expected %0d", g, c, mem_addr[g],
                        addr_exp));
    end
    if (!en_exp) t.idle_cycles++;

    // functional read data
    if (t.func_at.exists(c)) begin
      check(func_rvalid[g] === 1'b1, $sformatf("rom%0d cycle %0d: func_rvalid missing", g, c));
      check(func_rdata[g] === t.func_at[c],
            $sformatf("rom%0d cycle %0d: func_rdata %h, expected %h", g, c, func_rdata[g],
                      t.func_at[c]));
      t.func_reads++;
      if (in_reset || core_block) t.func_valid_in_reset++;
      t.func_at.delete(c);
    end else if (sm_tb_pkg::armed && por_n)
      check(func_rvalid[g] === 1'b0,
            $sformatf("rom%0d cycle %0d: func_rvalid without a read", g, c));

    // direct read data, not followed across a core reset
    if (!in_reset && c > t.reset_cycle + SM_DIR_LAT) begin
      if (t.dir_at.exists(c)) begin
        check(dir_rvalid[g] === 1'b1, $sformatf("rom%0d cycle %0d: dir_rvalid missing", g, c));
        check(dir_rdata[g] === t.dir_at[c],
              $sformatf("rom%0d cycle %0d: dir_rdata %h, expected %h", g, c, dir_rdata[g],
                        t.dir_at[c]));
        t.dir_reads++;
        t.dir_at.delete(c);
      end else if (sm_tb_pkg::armed)
        check(dir_rvalid[g] === 1'b0, $sformatf("rom%0d cycle %0d: dir_rvalid without a read", g, c));

      // compare
      if (t.cmp_result.exists(c)) begin
        check(sig_done[g] === 1'b1, $sformatf("rom%0d cycle %0d: sig_done missing", g, c));
        check(sig_result[g] === t.cmp_result[c],
              $sformatf("rom%0d cycle %0d: sig_result %h, expected %h", g, c, sig_result[g],
                        t.cmp_result[c]));
        check(sig_fail[g] === t.cmp_fail[c],
              $sformatf("rom%0d cycle %0d: sig_fail %b, expected %b", g, c, sig_fail[g],
                        t.cmp_fail[c]));
        t.compares++;
        t.cmp_result.delete(c);
        t.cmp_fail.delete(c);
      end else if (sm_tb_pkg::armed)
        check(sig_done[g] === 1'b0, $sformatf("rom%0d cycle %0d: sig_done without sig_cmp", g, c));
    end
    if (sig_done[g] === 1'b1) begin
      t.last_result = sig_result[g];
      t.last_fail   = sig_fail[g];
      t.last_done   = c;
    end

    // end of the cycle
    if (in_reset) begin
      t.sig         = ROM_SIG_INIT;
      t.reset_cycle = c;
      t.clear_pending();
      return;
    end
    if (sig_cmp[g] === 1'b1) begin
      if (t.sig_at.size() != 0)
        bench_error($sformatf("rom%0d cycle %0d: sig_cmp before the last read entered S", g, c));
      t.cmp_result[c+1] = t.sig;
      t.cmp_fail[c+1]   = (t.sig != sig_expected[g]);
    end
    if (sig_init[g] === 1'b1 && t.sig_at.size() != 0)
      bench_error($sformatf("rom%0d cycle %0d: sig_init with reads in flight", g, c));
    if (t.sig_at.exists(c)) begin
      t.sig = crc_word(t.sig, t.sig_at[c], t.width);
      t.sig_at.delete(c);
    end
    if (sig_init[g] === 1'b1) t.sig = ROM_SIG_INIT;

    if (take_f) begin
      if (int'(func_addr[g]) >= t.words) bench_error($sformatf("rom%0d functional read beyond the ROM", g));
      else t.func_at[c+t.lat] = rom_store[g].value(int'(func_addr[g]));
    end
    if (take_d && (test_mode[g] === 1'b1 || transparent[g] === 1'b1)) begin
      if (int'(dir_addr[g]) >= t.words) bench_error($sformatf("rom%0d direct read beyond the ROM", g));
      else begin
        word = rom_store[g].value(int'(dir_addr[g]));
        t.expect_mem(c + 1, int'(dir_addr[g]));
        t.dir_at[c+SM_DIR_LAT] = word;
        if (dir_op[g] === SM_DOP_SREAD) begin
          t.expect_sig(c + SM_DIR_LAT, word);
          t.sreads++;
        end
      end
    end
    if (bus_hit) begin
      word = rom_store[g].value(int'(bus_addr));
      t.expect_mem(c + 2, int'(bus_addr));
      t.expect_sig(c + SM_CMP_LAT, word);
      t.bus_reads++;
    end
    t.dir_took = take_d;
    t.bus_took = bus_hit;

    // owner and engine hand-shakes
    if (func_req[g] === 1'b1 && owner_busy[g]) begin
      if (take_f) begin
        owner_waits[g][owner_wait[g]] = owner_waits[g].exists(owner_wait[g]) ?
            owner_waits[g][owner_wait[g]] + 1 : 1;
        owner_busy[g] = 1'b0;
      end else owner_wait[g]++;
    end
    if (dir_req[g] === 1'b1 && engine_busy[g] && take_d) begin
      engine_busy[g] = 1'b0;
      engine_idle[g] = 0;
      engine_last[g] = c;
    end
  endtask

  always @(negedge clk) for (int g = 0; g < R; g++) monitor(g);

  // ==========================================================================
  // Driving and stimulus
  // ==========================================================================
`include "rom_collar_drive.svh"

  // ==========================================================================
  // Tests
  // ==========================================================================
`include "rom_collar_tests.svh"

  // ==========================================================================
  // Run
  // ==========================================================================
  int required_missing = 0;

  // A test names the activity it must have seen to count as run
  function automatic void require(bit seen, string what);
    if (!seen) begin
      required_missing++;
      $display("FAIL %s: not exercised", what);
    end
  endfunction

  initial begin
    int model_errors;
    if (!$value$plusargs("TEST=%s", name)) name = "rom_mission";

    model_errors = self_check();
    if (model_errors != 0) sm_tb_pkg::tb_error("reference model disagrees with the worked example");

    for (int g = 0; g < R; g++) begin
      wait (rom_store[g] != null);
      good_sig[g] = image_signature(rom_store[g].image, track[g].width);
    end

    repeat (3) @(posedge clk);
    por_n <= 1'b1;
    cycles(2);
    rst_n <= 1'b1;
    @(posedge clk);
    core_block <= 1'b0;
    @(posedge clk);
    sm_tb_pkg::armed = 1'b1;

    case (name)
      "rom_mission":      test_mission();
      "rom_signature":    test_signature();
      "rom_faults":       test_faults();
      "rom_infield":      test_infield();
      "rom_test_reads":   test_test_reads();
      "rom_cut_streams":  test_cut_streams();
      "rom_random":       test_random();
      default:            sm_tb_pkg::tb_error($sformatf("unknown test %s", name));
    endcase
    drain();

    for (int g = 0; g < R; g++) begin
      check(track[g].func_at.size() == 0 && track[g].dir_at.size() == 0 &&
            track[g].cmp_result.size() == 0, $sformatf("rom%0d: results still due at the end", g));
      $display("rom%0d: %0d functional reads, %0d direct reads, %0d SREADs, %0d bus reads, %0d compares",
               g, track[g].func_reads, track[g].dir_reads, track[g].sreads, track[g].bus_reads,
               track[g].compares);
    end
    $display("%0d cycles", cycle);
    if (sm_tb_pkg::errors == 0 && required_missing == 0) $display("TEST %s PASSED", name);
    else $display("TEST %s FAILED (%0d errors)", name, sm_tb_pkg::errors + required_missing);
    $finish;
  end

endmodule
