// ============================================================================
// tb.sv : repair unit bench
// ============================================================================
`timescale 1ns/1ps

module tb;

`include "sm_defs.vh"

  localparam int S = 16;
  localparam int W = 4;
  localparam int A = 14;
  localparam int B = 7;

  // ==========================================================================
  // Clock, resets, watchdog
  // ==========================================================================
  // The resets fall after time zero, so that the asynchronous resets see an edge.
  logic   clk;
  longint cycle;
  logic   por_n = 1'b1;
  logic   rst_n = 1'b1;
  int     errors = 0;
  string  name;

  sm_tb_clock #(.MAX_CYCLES(200_000)) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  initial begin
    #1;
    por_n = 1'b0;
    rst_n = 1'b0;
  end

  task automatic error(string what);
    errors++;
    $display("[%0d] FAIL %s", cycle, what);
  endtask

  task automatic check(bit ok, string what);
    if (!ok) error(what);
  endtask

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic             reg_valid = 1'b0;
  logic             reg_write = 1'b0;
  logic [11:0]      reg_addr = '0;
  logic [31:0]      reg_wdata = '0;
  logic [3:0]       reg_strb = '0;
  wire              reg_ready;
  wire              reg_rvalid;
  wire  [31:0]      reg_rdata;
  wire              reg_err;
  logic             run_busy = 1'b0;
  logic             te_busy = 1'b0;
  logic             start = 1'b0;
  logic [S-1:0]     slot_done = '0;
  wire              fuse_rd_req;
  wire  [6:0]       fuse_rd_addr;
  logic [31:0]      fuse_rd_data = '0;
  logic             fuse_rd_valid = 1'b0;
  wire              fuse_pgm_req;
  wire  [6:0]       fuse_pgm_addr;
  wire  [31:0]      fuse_pgm_data;
  logic             fuse_pgm_done = 1'b0;
  logic [S-1:0]     bira_feasible = '1;
  logic [S-1:0]     bira_col_valid = '0;
  logic [S*B-1:0]   bira_col_bit = '0;
  logic [S*W-1:0]   bira_word_valid = '0;
  logic [S*W*A-1:0] bira_word_addr = '0;
  wire  [S*W-1:0]   word_valid;
  wire  [S*W*A-1:0] word_addr;
  wire  [S-1:0]     col_valid;
  wire  [S*B-1:0]   col_bit;
  wire              raw;
  wire              loading;
  wire              busy;
  wire              bira_en;
  wire              bira_clear;
  wire              repair_event;
  wire              load_alarm;

  sm_repair u_dut (.*);

  // ==========================================================================
  // Fuse array model
  // ==========================================================================
  logic [31:0] fuse[128];
  int          rd_latency = 1;
  int          pgm_latency = 3;     // negative: never answer
  bit          commit_silent = 1'b0;
  bit          withdrawn_programs = 1'b0;
  bit [6:0]    reads[$];
  bit [38:0]   programs[$];         // {addr, data}
  int          events = 0;
  int          clears = 0;

  initial begin
    forever begin
      @(posedge clk);
      if (fuse_rd_req) begin
        automatic bit [6:0] addr = fuse_rd_addr;
        repeat (rd_latency - 1) begin
          @(posedge clk);
          check(fuse_rd_req && fuse_rd_addr == addr, "read request not held");
        end
        #1;
        fuse_rd_data  = fuse[addr];
        fuse_rd_valid = 1'b1;
        reads.push_back(addr);
        @(posedge clk);
        #1;
        fuse_rd_valid = 1'b0;
        fuse_rd_data  = 32'hDEAD_BEEF;
      end
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      if (fuse_pgm_req && pgm_latency >= 0) begin
        automatic bit [6:0]  addr = fuse_pgm_addr;
        automatic bit [31:0] data = fuse_pgm_data;
        automatic int        latency = (commit_silent && data[31]) ? -1 : pgm_latency;
        automatic bit        dropped = 1'b0;
        for (int i = 0; (latency < 0 || i < latency) && !dropped; i++) begin
          @(posedge clk);
          if (fuse_pgm_req) begin
            check(fuse_pgm_addr == addr && fuse_pgm_data == data, "program request not held");
          end else begin
            dropped = 1'b1;
          end
        end

        // a withdrawn request may still have programmed its bits
        if (dropped) begin
          if (withdrawn_programs) fuse[addr] = fuse[addr] | data;
        end else begin
          #1;
          fuse[addr]    = fuse[addr] | data;
          fuse_pgm_done = 1'b1;
          programs.push_back({addr, data});
          @(posedge clk);
          #1;
          fuse_pgm_done = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (repair_event) events++;
    if (bira_clear) clears++;
  end

  // ==========================================================================
  // Fuse records, built here from the record layout
  // ==========================================================================
  function automatic bit [31:0] record(int slot, bit kind, int index);
    bit [25:0] info = {4'(slot), kind, 7'd0, 14'(index)};
    int zeros = 0;
    for (int i = 0; i < 26; i++) zeros += !info[i];
    return {1'b1, 5'(zeros), info};
  endfunction

  // ==========================================================================
  // Register access
  // ==========================================================================
  task automatic access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                        output bit [31:0] rdata, output bit err);
    @(posedge clk);
    #1;
    reg_valid = 1'b1;
    reg_write = write;
    reg_addr  = addr;
    reg_wdata = wdata;
    reg_strb  = strb;
    @(posedge clk);
    #1;
    reg_valid = 1'b0;
    check(reg_rvalid, $sformatf("no answer to 0x%03h", addr));
    rdata = reg_rdata;
    err   = reg_err;
  endtask

  task automatic wr(bit [11:0] addr, bit [31:0] data, bit expect_err = 1'b0, bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    bit        err;
    access(1'b1, addr, data, strb, unused, err);
    check(err == expect_err, $sformatf("write 0x%08h to 0x%03h: err %b, expected %b", data, addr,
                                       err, expect_err));
  endtask

  task automatic rd_check(bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    bit        err;
    access(1'b0, addr, 32'd0, 4'h0, data, err);
    check(!err, $sformatf("%s: read of 0x%03h refused", what, addr));
    check(data == expected, $sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr,
                                      data, expected));
  endtask

  function automatic bit [11:0] repair_reg(int slot, int k);
    return 12'h300 + 12'(32 * slot + 4 * k);
  endfunction

  function automatic bit [31:0] entry(int index, bit fused);
    return 32'(index) | (1 << 16) | (32'(fused) << 17);
  endfunction

  // ==========================================================================
  // Sequences
  // ==========================================================================
  task automatic power_on();
    por_n = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    por_n = 1'b1;
    rst_n = 1'b1;
  endtask

  // rst_n low across a number of rising edges, changed away from the edges
  task automatic core_reset(int edges);
    #3;
    rst_n = 1'b0;
    repeat (edges) @(posedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  task automatic wait_loaded(int limit = 2000);
    longint start_cycle = cycle;
    while (loading && cycle - start_cycle < limit) @(posedge clk);
    check(!loading, "fuse load did not end");
    repeat (2) @(posedge clk);
  endtask

  task automatic pulse_start(bit [S-1:0] done_mask);
    @(posedge clk);
    #1;
    start     = 1'b1;
    @(posedge clk);
    #1;
    start     = 1'b0;
    slot_done = '0;
    repeat (3) @(posedge clk);
    #1;
    slot_done = done_mask;
    repeat (2) @(posedge clk);
  endtask

  task automatic clear_fuses();
    foreach (fuse[i]) fuse[i] = 32'd0;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Record classification: every row of the treatment table at least once
  task automatic test_load();
    clear_fuses();
    fuse[0]  = record(1, 0, 5);
    fuse[2]  = 32'h0000_0123;                       // cut short
    fuse[3]  = record(2, 0, 9) ^ (1 << 26);         // check field off by one
    fuse[4]  = record(1, 0, 5);                     // duplicate, no error
    fuse[5]  = record(12, 0, 64);                   // slot 12 has 64 words
    fuse[6]  = record(3, 1, 10);
    fuse[7]  = record(3, 1, 11);                    // second column
    fuse[8]  = record(3, 1, 10);                    // duplicate column, no error
    fuse[9]  = record(5, 0, 1);
    fuse[10] = record(5, 0, 2);
    fuse[11] = record(5, 0, 3);
    fuse[12] = record(5, 0, 4);
    fuse[13] = record(5, 0, 7);                     // fifth word
    fuse[14] = record(5, 1, 8);                     // slot 5 is 8 bits wide
    fuse[20] = record(6, 0, 3) | (1 << 14);         // reserved bit
    fuse[21] = record(7, 1, 72);                    // bit 72 is the spare column itself
    fuse[22] = record(8, 1, 3) | (1 << 7);          // index [13:7] not zero
    fuse[30] = record(0, 0, 16383);
    rd_latency = 2;
    power_on();

    // refused while loading
    repeat (4) @(posedge clk);
    check(loading, "LOADING not set after por_n");
    wr(SM_REG_REPAIR_CTRL, 32'h1, 1'b1);
    rd_check(SM_REG_REPAIR_STATUS, 32'h1, "status while loading");
    wait_loaded();

    check(reads.size() == 128, $sformatf("%0d reads, expected 128", reads.size()));
    foreach (reads[i]) check(reads[i] == 7'(i), $sformatf("read %0d of record %0d", i, reads[i]));
    check(events == 1, $sformatf("%0d repair events after the load, expected 1", events));
    check(load_alarm, "load alarm low");

    rd_check(SM_REG_REPAIR_STATUS, 32'h82, "status after the load");
    rd_check(SM_REG_LOAD_ERR, 32'h0000_11EC, "LOAD_ERR");
    rd_check(SM_REG_FUSE_USED, 32'd31, "FUSE_USED");
    rd_check(repair_reg(1, 0), entry(5, 1), "slot 1 word 0");
    rd_check(repair_reg(1, 1), 32'd0, "slot 1 word 1");
    rd_check(repair_reg(3, 4), entry(10, 1), "slot 3 column");
    for (int k = 0; k < 4; k++) rd_check(repair_reg(5, k), entry(k + 1, 1), $sformatf("slot 5 word %0d", k));
    rd_check(repair_reg(5, 4), 32'd0, "slot 5 column");
    rd_check(repair_reg(0, 0), entry(16383, 1), "slot 0 word 0");
    for (int k = 0; k < 8; k++) begin
      rd_check(repair_reg(2, k), 32'd0, "slot 2");
      rd_check(repair_reg(12, k), 32'd0, "slot 12");
      rd_check(repair_reg(6, k), 32'd0, "slot 6");
      rd_check(repair_reg(7, k), 32'd0, "slot 7");
      rd_check(repair_reg(8, k), 32'd0, "slot 8");
    end

    // configuration outputs
    check(word_valid[1*W+:W] == 4'b0001 && word_addr[1*W*A+:A] == 14'd5, "slot 1 outputs");
    check(col_valid == 16'h0008 && col_bit[3*B+:B] == 7'd10, "column outputs");
    check(word_valid[5*W+:W] == 4'b1111, "slot 5 outputs");
  endtask

  // Duplicates: ignored, counted as used, no error
  task automatic test_load_duplicate();
    clear_fuses();
    fuse[0]  = record(1, 0, 5);
    fuse[1]  = record(1, 0, 5);                     // three entries free
    fuse[2]  = record(1, 0, 6);
    fuse[3]  = record(1, 0, 7);
    fuse[4]  = record(1, 0, 8);
    fuse[5]  = record(1, 0, 6);                     // four entries full
    fuse[6]  = record(3, 1, 10);
    fuse[7]  = record(3, 1, 10);                    // column
    fuse[9]  = record(4, 0, 20) & 32'h7FFF_FFFF;    // cut short
    fuse[10] = record(4, 0, 20);
    fuse[11] = record(4, 0, 20);
    fuse[14] = record(1, 0, 5);                     // last record used
    power_on();
    wait_loaded();

    rd_check(SM_REG_LOAD_ERR, 32'd0, "LOAD_ERR");
    check(!load_alarm, "load alarm");
    rd_check(SM_REG_REPAIR_STATUS, 32'h02, "status after the load");
    rd_check(SM_REG_FUSE_USED, 32'd15, "FUSE_USED");
    for (int k = 0; k < 4; k++) rd_check(repair_reg(1, k), entry(k + 5, 1), $sformatf("slot 1 word %0d", k));
    rd_check(repair_reg(1, 4), 32'd0, "slot 1 column");
    rd_check(repair_reg(3, 0), 32'd0, "slot 3 word 0");
    rd_check(repair_reg(3, 4), entry(10, 1), "slot 3 column");
    rd_check(repair_reg(4, 0), entry(20, 1), "slot 4 word 0");
    rd_check(repair_reg(4, 1), 32'd0, "slot 4 word 1");

    // the other rows keep their error next to a duplicate
    clear_fuses();
    fuse[0]  = record(1, 0, 5);
    fuse[1]  = record(1, 0, 6);
    fuse[2]  = record(1, 0, 7);
    fuse[3]  = record(1, 0, 8);
    fuse[4]  = record(1, 0, 8);
    fuse[5]  = record(1, 0, 9);                     // fifth word
    fuse[6]  = record(3, 1, 10);
    fuse[7]  = record(3, 1, 10);
    fuse[8]  = record(3, 1, 11);                    // second column
    fuse[9]  = record(4, 0, 20);
    fuse[10] = record(4, 0, 20) ^ (1 << 27);        // corrupt copy
    power_on();
    wait_loaded();
    rd_check(SM_REG_LOAD_ERR, 32'h0000_001A, "LOAD_ERR with other rows");
    check(load_alarm, "load alarm low with other rows");
    rd_check(SM_REG_FUSE_USED, 32'd11, "FUSE_USED with other rows");
    rd_check(repair_reg(1, 3), entry(8, 1), "slot 1 word 3 with other rows");
    rd_check(repair_reg(3, 4), entry(10, 1), "slot 3 column with other rows");
    rd_check(repair_reg(4, 0), entry(20, 1), "slot 4 word 0 with other rows");
  endtask

  // por_n restarts a load, rst_n alone neither disturbs nor repeats it
  task automatic test_load_reset();
    clear_fuses();
    fuse[0]   = record(4, 0, 17);
    fuse[100] = record(4, 1, 2);
    fuse[127] = record(9, 0, 99);
    rd_latency = 1;
    power_on();

    // por_n after 40 records
    wait (reads.size() == 40);
    @(posedge clk);
    #3;
    por_n = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #2;
    reads.delete();
    por_n = 1'b1;
    rst_n = 1'b1;

    // rst_n alone after 60 more
    wait (reads.size() == 60);
    @(posedge clk);
    core_reset(3);

    // rst_n held across the end of the load
    wait (reads.size() == 126);
    #3;
    rst_n = 1'b0;
    wait (!loading);
    repeat (5) @(posedge clk);
    check(events == 0, "repair event while the core is in reset");
    #2;
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    check(events == 1, $sformatf("%0d repair events after the load, expected 1", events));

    check(reads.size() == 128, $sformatf("%0d reads after the restart, expected 128", reads.size()));
    foreach (reads[i]) check(reads[i] == 7'(i), $sformatf("read %0d of record %0d", i, reads[i]));

    // a core reset after the load reads nothing and keeps the repair
    core_reset(3);
    repeat (300) @(posedge clk);
    check(reads.size() == 128, "fuse read after a core reset");
    check(events == 1, "repair event after a core reset");
    rd_check(SM_REG_REPAIR_STATUS, 32'h02, "status after a core reset");
    rd_check(SM_REG_FUSE_USED, 32'h180, "FUSE_USED with record 127 used");
    rd_check(repair_reg(4, 0), entry(17, 1), "slot 4 word 0");
    rd_check(repair_reg(4, 4), entry(2, 1), "slot 4 column");
    rd_check(repair_reg(9, 0), entry(99, 1), "slot 9 word 0");
    rd_check(SM_REG_LOAD_ERR, 32'd0, "LOAD_ERR");
  endtask

  // Verdict scope, merge, clear
  task automatic setup_analyzers();
    bira_feasible = '1;
    bira_feasible[2] = 1'b0;
    bira_col_valid[1] = 1'b1;
    bira_col_bit[1*B+:B] = 7'd3;
    bira_word_valid[1*W+:W] = 4'b0011;
    bira_word_addr[(1*W+0)*A+:A] = 14'd100;
    bira_word_addr[(1*W+1)*A+:A] = 14'd200;
    bira_word_valid[2*W+:W] = 4'b0001;
    bira_word_addr[(2*W+0)*A+:A] = 14'd7;
  endtask

  // slot 1 repairable with two new words and a column, merged
  task automatic merge_slot1();
    setup_analyzers();
    wr(SM_REG_REPAIR_MODE, 32'h2);
    pulse_start(16'h0002);
    wr(SM_REG_REPAIR_CTRL, 32'h1);
    repeat (6) @(posedge clk);
  endtask

  task automatic test_merge();
    int clears_before;
    clear_fuses();
    fuse[0] = record(1, 0, 5);
    fuse[1] = record(1, 0, 6);
    power_on();
    wait_loaded();
    setup_analyzers();

    // verdicts only for memories done in a run with BIRA_EN
    rd_check(SM_REG_REPAIRABLE, 32'd0, "REPAIRABLE before a run");
    wr(SM_REG_REPAIR_MODE, 32'h2);
    check(bira_en && !raw, "mode outputs");
    clears_before = clears;
    pulse_start(16'h0016);
    check(clears == clears_before + 1, "no analyzer clear on START with BIRA_EN");
    rd_check(SM_REG_REPAIRABLE, 32'h0012, "REPAIRABLE");
    rd_check(SM_REG_UNREPAIRABLE, 32'h0004, "UNREPAIRABLE");
    rd_check(repair_reg(1, 5), 32'h0001_0003, "ALLOC_COL");
    rd_check(repair_reg(1, 6), 32'h80C8_8064, "ALLOC_WORD01");
    rd_check(repair_reg(1, 7), 32'd0, "ALLOC_WORD23");
    rd_check(repair_reg(2, 6), 32'd0, "ALLOC_WORD01 of an unrepairable memory");

    // a run without BIRA_EN keeps the verdicts
    wr(SM_REG_REPAIR_MODE, 32'h0);
    clears_before = clears;
    pulse_start(16'h0004);
    check(clears == clears_before, "analyzer clear on START without BIRA_EN");
    rd_check(SM_REG_REPAIRABLE, 32'h0012, "REPAIRABLE after a run without BIRA_EN");

    // merge
    clears_before = clears;
    wr(SM_REG_REPAIR_CTRL, 32'h1);
    rd_check(SM_REG_REPAIR_STATUS, 32'h06, "status during the merge");
    repeat (4) @(posedge clk);
    rd_check(SM_REG_REPAIR_STATUS, 32'h0A, "status after the merge");
    check(clears == clears_before + 1, "no analyzer clear on MERGE");
    check(events == 2, $sformatf("%0d repair events, expected 2", events));
    rd_check(repair_reg(1, 0), entry(5, 1), "slot 1 word 0 after the merge");
    rd_check(repair_reg(1, 1), entry(6, 1), "slot 1 word 1 after the merge");
    rd_check(repair_reg(1, 2), entry(100, 0), "slot 1 word 2 after the merge");
    rd_check(repair_reg(1, 3), entry(200, 0), "slot 1 word 3 after the merge");
    rd_check(repair_reg(1, 4), entry(3, 0), "slot 1 column after the merge");
    rd_check(repair_reg(2, 0), 32'd0, "slot 2 after the merge");
    rd_check(repair_reg(4, 0), 32'd0, "slot 4 after the merge");
    rd_check(SM_REG_REPAIRABLE, 32'd0, "REPAIRABLE after the merge");
    rd_check(repair_reg(1, 6), 32'd0, "ALLOC_WORD01 after the merge");

    // a second merge adds nothing
    wr(SM_REG_REPAIR_CTRL, 32'h1);
    repeat (8) @(posedge clk);
    rd_check(repair_reg(1, 3), entry(200, 0), "slot 1 word 3 after a second merge");
    rd_check(repair_reg(2, 0), 32'd0, "slot 2 after a second merge");

    // clear
    wr(SM_REG_REPAIR_MODE, 32'h3);
    pulse_start(16'h0002);
    rd_check(SM_REG_REPAIRABLE, 32'h0002, "REPAIRABLE before CLEAR");
    clears_before = clears;
    wr(SM_REG_REPAIR_CTRL, 32'h4);
    repeat (2) @(posedge clk);
    check(clears == clears_before + 1, "no analyzer clear on CLEAR");
    rd_check(SM_REG_REPAIRABLE, 32'd0, "REPAIRABLE after CLEAR");
    rd_check(SM_REG_REPAIR_STATUS, 32'h0A, "CLEAR leaves the merge result");

    // core reset: verdicts and mode cleared, repair kept
    pulse_start(16'h0002);
    core_reset(2);
    rd_check(SM_REG_REPAIRABLE, 32'd0, "REPAIRABLE after a core reset");
    rd_check(SM_REG_REPAIR_MODE, 32'd0, "REPAIR_MODE after a core reset");
    rd_check(repair_reg(1, 3), entry(200, 0), "slot 1 word 3 after a core reset");
  endtask

  // Allocations that do not fit the free entries
  task automatic test_merge_unfit();
    clear_fuses();
    fuse[0] = record(1, 0, 5);
    fuse[1] = record(1, 0, 6);
    fuse[2] = record(3, 1, 10);
    fuse[3] = record(6, 0, 1);
    fuse[4] = record(6, 0, 2);
    power_on();
    wait_loaded();
    rd_check(SM_REG_LOAD_ERR, 32'd0, "LOAD_ERR after the load");
    check(!load_alarm, "load alarm after a clean load");

    // slot 1: three words for two free entries
    // slot 3: a new column over the fused one, with a word that would fit
    // slot 4: one word, which fits
    // slot 6: one word placed at word 2 with two free entries
    bira_feasible  = '1;
    bira_col_valid = '0;
    bira_word_valid = '0;
    bira_word_valid[1*W+:W] = 4'b0111;
    bira_word_addr[(1*W+0)*A+:A] = 14'd100;
    bira_word_addr[(1*W+1)*A+:A] = 14'd101;
    bira_word_addr[(1*W+2)*A+:A] = 14'd102;
    bira_col_valid[3] = 1'b1;
    bira_col_bit[3*B+:B] = 7'd4;
    bira_word_valid[3*W+:W] = 4'b0001;
    bira_word_addr[(3*W+0)*A+:A] = 14'd300;
    bira_word_valid[4*W+:W] = 4'b0001;
    bira_word_addr[(4*W+0)*A+:A] = 14'd400;
    bira_word_valid[6*W+:W] = 4'b0100;
    bira_word_addr[(6*W+2)*A+:A] = 14'd600;

    wr(SM_REG_REPAIR_MODE, 32'h2);
    pulse_start(16'h005A);
    rd_check(SM_REG_REPAIRABLE, 32'h005A, "REPAIRABLE before the merge");
    rd_check(SM_REG_UNREPAIRABLE, 32'd0, "UNREPAIRABLE before the merge");

    wr(SM_REG_REPAIR_CTRL, 32'h1);
    repeat (6) @(posedge clk);
    rd_check(SM_REG_REPAIR_STATUS, 32'h8A, "status after the merge");
    rd_check(SM_REG_LOAD_ERR, 32'h0000_004A, "LOAD_ERR after the merge");
    check(load_alarm, "load alarm low after a merge that does not fit");
    rd_check(SM_REG_REPAIRABLE, 32'd0, "REPAIRABLE after the merge");
    rd_check(SM_REG_UNREPAIRABLE, 32'h0000_004A, "UNREPAIRABLE after the merge");

    // nothing of a refused allocation is added
    rd_check(repair_reg(1, 0), entry(5, 1), "slot 1 word 0");
    rd_check(repair_reg(1, 1), entry(6, 1), "slot 1 word 1");
    rd_check(repair_reg(1, 2), 32'd0, "slot 1 word 2");
    rd_check(repair_reg(1, 3), 32'd0, "slot 1 word 3");
    rd_check(repair_reg(3, 0), 32'd0, "slot 3 word 0");
    rd_check(repair_reg(3, 4), entry(10, 1), "slot 3 column");
    rd_check(repair_reg(6, 2), 32'd0, "slot 6 word 2");
    rd_check(repair_reg(6, 3), 32'd0, "slot 6 word 3");
    rd_check(repair_reg(4, 0), entry(400, 0), "slot 4 word 0");
    check(word_valid[1*W+:W] == 4'b0011 && word_valid[6*W+:W] == 4'b0011, "word outputs");
    check(col_valid == 16'h0008 && col_bit[3*B+:B] == 7'd10, "column outputs");

    // the mark goes with the verdicts, the error stays until por_n
    wr(SM_REG_REPAIR_CTRL, 32'h4);
    repeat (2) @(posedge clk);
    rd_check(SM_REG_UNREPAIRABLE, 32'd0, "UNREPAIRABLE after CLEAR");
    rd_check(SM_REG_LOAD_ERR, 32'h0000_004A, "LOAD_ERR after CLEAR");
    pulse_start(16'h0002);
    wr(SM_REG_REPAIR_CTRL, 32'h1);
    repeat (6) @(posedge clk);
    rd_check(SM_REG_UNREPAIRABLE, 32'h0000_0002, "UNREPAIRABLE after a second merge");
    core_reset(2);
    rd_check(SM_REG_UNREPAIRABLE, 32'd0, "UNREPAIRABLE after a core reset");
    rd_check(SM_REG_LOAD_ERR, 32'h0000_004A, "LOAD_ERR after a core reset");
    rd_check(SM_REG_REPAIR_STATUS, 32'h82, "status after a core reset");
    check(load_alarm, "load alarm low after a core reset");
    power_on();
    wait_loaded();
    rd_check(SM_REG_LOAD_ERR, 32'd0, "LOAD_ERR after por_n");
    check(!load_alarm, "load alarm after por_n");
  endtask

  // Program after a merge, then load the programmed records back
  task automatic check_program(int first, int slot, bit kind, int index, int n);
    bit [31:0] rec = record(slot, kind, index);
    check(programs.size() >= 2 * n + 2, "too few program requests");
    if (programs.size() < 2 * n + 2) return;
    check(programs[2*n] == {7'(first + n), rec & 32'h7FFF_FFFF},
          $sformatf("body request %0d: %010h, expected %010h", n, programs[2*n],
                    {7'(first + n), rec & 32'h7FFF_FFFF}));
    check(programs[2*n+1] == {7'(first + n), 32'h8000_0000},
          $sformatf("commit request %0d: %010h", n, programs[2*n+1]));
  endtask

  int used_at_rise[$];
  bit pgm_req_before = 1'b0;

  always @(posedge clk) begin
    if (fuse_pgm_req && !pgm_req_before) used_at_rise.push_back(int'(u_dut.rep_fuse_used));
    pgm_req_before <= fuse_pgm_req;
  end

  task automatic test_program();
    clear_fuses();
    fuse[0]  = record(1, 0, 5);
    fuse[1]  = record(1, 0, 6);
    fuse[10] = 32'h0000_0001;                       // cut short, used
    power_on();
    wait_loaded();
    merge_slot1();

    pgm_latency = 5;
    wr(SM_REG_REPAIR_CTRL, 32'h2);
    rd_check(SM_REG_REPAIR_STATUS, 32'h06, "status during the program");
    wait (!busy);
    repeat (2) @(posedge clk);
    rd_check(SM_REG_REPAIR_STATUS, 32'h12, "status after the program");
    check(programs.size() == 6, $sformatf("%0d program requests, expected 6", programs.size()));
    check_program(11, 1, 0, 100, 0);
    check_program(11, 1, 0, 200, 1);
    check_program(11, 1, 1, 3, 2);
    foreach (used_at_rise[i])
      check(used_at_rise[i] == 12 + i / 2, $sformatf("FUSE_USED %0d at request %0d", used_at_rise[i], i));
    rd_check(SM_REG_FUSE_USED, 32'd14, "FUSE_USED after the program");
    rd_check(repair_reg(1, 2), entry(100, 1), "slot 1 word 2 fused");
    rd_check(repair_reg(1, 3), entry(200, 1), "slot 1 word 3 fused");
    rd_check(repair_reg(1, 4), entry(3, 1), "slot 1 column fused");
    check(events == 3, $sformatf("%0d repair events, expected 3", events));

    // nothing left to program
    programs.delete();
    wr(SM_REG_REPAIR_CTRL, 32'h2);
    wait (!busy);
    repeat (2) @(posedge clk);
    check(programs.size() == 0, "a second program wrote records");
    rd_check(SM_REG_REPAIR_STATUS, 32'h12, "status after an empty program");

    // the programmed records load back
    reads.delete();
    power_on();
    wait_loaded();
    rd_check(SM_REG_LOAD_ERR, 32'd0, "LOAD_ERR after reload");
    rd_check(SM_REG_FUSE_USED, 32'd14, "FUSE_USED after reload");
    rd_check(repair_reg(1, 2), entry(100, 1), "slot 1 word 2 after reload");
    rd_check(repair_reg(1, 3), entry(200, 1), "slot 1 word 3 after reload");
    rd_check(repair_reg(1, 4), entry(3, 1), "slot 1 column after reload");
  endtask

  task automatic test_program_timeout();
    int high = 0;
    clear_fuses();
    power_on();
    wait_loaded();
    merge_slot1();

    pgm_latency = -1;
    wr(SM_REG_REPAIR_CTRL, 32'h2);
    wait (fuse_pgm_req);
    while (fuse_pgm_req) begin
      high++;
      @(posedge clk);
      #1;
    end
    check(high == SM_FUSE_PGM_TIMEOUT, $sformatf("request high %0d cycles, expected 4096", high));
    repeat (2) @(posedge clk);
    check(!fuse_pgm_req && !busy, "program went on after the timeout");
    rd_check(SM_REG_REPAIR_STATUS, 32'h42, "status after the timeout");
    rd_check(SM_REG_FUSE_USED, 32'd1, "FUSE_USED after the timeout");
    rd_check(repair_reg(1, 0), entry(100, 0), "slot 1 word 0 not fused");
  endtask

  // one new word in memory 7, merged
  task automatic merge_slot7();
    bira_feasible   = '1;
    bira_col_valid  = '0;
    bira_word_valid = '0;
    bira_word_valid[7*W+:W] = 4'b0001;
    bira_word_addr[(7*W+0)*A+:A] = 14'd3;
    wr(SM_REG_REPAIR_MODE, 32'h2);
    pulse_start(16'h0080);
    wr(SM_REG_REPAIR_CTRL, 32'h1);
    repeat (6) @(posedge clk);
    rd_check(repair_reg(7, 0), entry(3, 0), "slot 7 word 0 merged");
  endtask

  // A second program of the entry, then por_n: the record of the first
  // program, whatever it holds, loads without an error.
  task automatic reprogram_and_load(string what);
    wr(SM_REG_REPAIR_CTRL, 32'h2);
    wait (!busy);
    repeat (2) @(posedge clk);
    rd_check(SM_REG_REPAIR_STATUS, 32'h12, {what, ": status after the second program"});
    rd_check(repair_reg(7, 0), entry(3, 1), {what, ": fused by the second program"});
    rd_check(SM_REG_FUSE_USED, 32'd2, {what, ": FUSE_USED after the second program"});
    check(fuse[1] == record(7, 0, 3), $sformatf("%s: record 1 is %08h", what, fuse[1]));

    power_on();
    wait_loaded();
    rd_check(SM_REG_LOAD_ERR, 32'd0, {what, ": LOAD_ERR"});
    check(!load_alarm, {what, ": load alarm"});
    rd_check(SM_REG_REPAIR_STATUS, 32'h02, {what, ": status after the load"});
    rd_check(SM_REG_FUSE_USED, 32'd2, {what, ": FUSE_USED after the load"});
    rd_check(repair_reg(7, 0), entry(3, 1), {what, ": slot 7 word 0 after the load"});
    for (int k = 1; k < 5; k++) rd_check(repair_reg(7, k), 32'd0, $sformatf("%s: slot 7 entry %0d", what, k));
  endtask

  // A core reset in every cycle from the rise of the first request to the
  // mark, with a withdrawn request programmed by the macro or not
  task automatic test_program_reset();
    int offsets;
    int req_hits;
    int done_hits;
    pgm_latency = 3;
    offsets = 2 * pgm_latency + 6;
    for (int late = 0; late < 2; late++) begin
      req_hits  = 0;
      done_hits = 0;
      for (int d = 0; d < offsets; d++) begin
        string what = $sformatf("reset %0d cycles into the program, withdrawn request %s", d,
                                late ? "programmed" : "lost");
        withdrawn_programs = late[0];
        clear_fuses();
        power_on();
        wait_loaded();
        merge_slot7();

        wr(SM_REG_REPAIR_CTRL, 32'h2);
        wait (fuse_pgm_req);
        repeat (d) @(posedge clk);
        #3;
        req_hits  += int'(fuse_pgm_req);
        done_hits += int'(fuse_pgm_req && fuse_pgm_done);
        rst_n = 1'b0;
        repeat (6) @(posedge clk);
        #2;
        rst_n = 1'b1;
        repeat (2) @(posedge clk);

        check(!busy && !fuse_pgm_req, {what, ": program went on"});
        rd_check(SM_REG_REPAIR_STATUS, 32'h02, {what, ": status after the core reset"});
        rd_check(repair_reg(7, 0), entry(3, 0), {what, ": fused after the core reset"});
        rd_check(SM_REG_FUSE_USED, 32'd1, {what, ": FUSE_USED after the core reset"});
        reprogram_and_load(what);
      end

      // the sweep met both requests in every cycle, their done cycles included
      check(req_hits == 2 * pgm_latency + 4, $sformatf("reset met the requests %0d times", req_hits));
      check(done_hits == 2, $sformatf("reset met a done %0d times", done_hits));
    end
    withdrawn_programs = 1'b0;
  endtask

  // A COMMIT request that times out and is still programmed
  task automatic test_program_late_commit();
    clear_fuses();
    power_on();
    wait_loaded();
    merge_slot7();

    pgm_latency        = 3;
    commit_silent      = 1'b1;
    withdrawn_programs = 1'b1;
    wr(SM_REG_REPAIR_CTRL, 32'h2);
    wait (!busy);
    repeat (2) @(posedge clk);
    commit_silent      = 1'b0;
    withdrawn_programs = 1'b0;
    rd_check(SM_REG_REPAIR_STATUS, 32'h42, "status after the timeout");
    rd_check(repair_reg(7, 0), entry(3, 0), "fused after the timeout");
    check(fuse[0] == record(7, 0, 3), $sformatf("record 0 is %08h", fuse[0]));
    reprogram_and_load("late commit");
  endtask

  task automatic test_program_full();
    clear_fuses();
    fuse[127] = 32'h0000_0100;                      // cut short at the last record
    power_on();
    wait_loaded();
    rd_check(SM_REG_FUSE_USED, 32'h180, "FUSE_USED full");
    merge_slot1();
    wr(SM_REG_REPAIR_CTRL, 32'h2);
    wait (!busy);
    repeat (2) @(posedge clk);
    check(programs.size() == 0, "program request with a full array");
    rd_check(SM_REG_REPAIR_STATUS, 32'h22, "status on a full array");
    rd_check(repair_reg(1, 0), entry(100, 0), "slot 1 word 0 not fused");
  endtask

  task automatic test_regs();
    bit [31:0] data;
    bit        err;
    clear_fuses();
    power_on();
    wait_loaded();

    // read-only and unmapped
    wr(SM_REG_REPAIR_STATUS, 32'h0, 1'b1);
    wr(SM_REG_LOAD_ERR, 32'h0, 1'b1);
    wr(SM_REG_FUSE_USED, 32'h0, 1'b1);
    wr(repair_reg(15, 7), 32'h0, 1'b1);
    wr(12'h21C, 32'h0, 1'b1);
    wr(12'h23C, 32'h0, 1'b1);
    wr(12'h21C, 32'h0, 1'b0, 4'h0);
    access(1'b0, 12'h21C, 32'd0, 4'h0, data, err);
    check(err && data == 0, "read of 0x21C not refused");
    rd_check(repair_reg(15, 7), 32'd0, "REPAIR[15][7]");
    rd_check(SM_REG_REPAIR_CTRL, 32'd0, "REPAIR_CTRL");

    // commands
    wr(SM_REG_REPAIR_CTRL, 32'h3, 1'b1);
    wr(SM_REG_REPAIR_CTRL, 32'h6, 1'b1);
    wr(SM_REG_REPAIR_CTRL, 32'h0);
    wr(SM_REG_REPAIR_CTRL, 32'h1, 1'b0, 4'hE);
    check(!busy, "command taken without its byte lane");
    run_busy = 1'b1;
    wr(SM_REG_REPAIR_CTRL, 32'h4, 1'b1);
    wr(SM_REG_REPAIR_MODE, 32'h3, 1'b1);
    rd_check(SM_REG_REPAIR_MODE, 32'h0, "REPAIR_MODE written while busy");
    run_busy = 1'b0;
    te_busy  = 1'b1;
    wr(SM_REG_REPAIR_CTRL, 32'h2, 1'b1);
    wr(SM_REG_REPAIR_MODE, 32'h3);
    te_busy  = 1'b0;
    rd_check(SM_REG_REPAIR_MODE, 32'h3, "REPAIR_MODE");
    check(raw && bira_en, "mode outputs");
    wr(SM_REG_REPAIR_MODE, 32'h0, 1'b0, 4'h2);
    rd_check(SM_REG_REPAIR_MODE, 32'h3, "REPAIR_MODE after a write without its lane");

    // command refused while a program runs
    pgm_latency = 40;
    setup_analyzers();
    pulse_start(16'h0002);
    wr(SM_REG_REPAIR_CTRL, 32'h1);
    repeat (6) @(posedge clk);
    wr(SM_REG_REPAIR_CTRL, 32'h2);
    wr(SM_REG_REPAIR_CTRL, 32'h4, 1'b1);
    wr(SM_REG_REPAIR_CTRL, 32'h2, 1'b1);
    wait (!busy);
    rd_check(SM_REG_REPAIR_STATUS, 32'h12, "status after the program");
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    if (!$value$plusargs("TEST=%s", name)) name = "repair_load";
    case (name)
      "repair_load":            test_load();
      "repair_load_reset":      test_load_reset();
      "repair_load_duplicate":  test_load_duplicate();
      "repair_merge":           test_merge();
      "repair_merge_unfit":     test_merge_unfit();
      "repair_program":         test_program();
      "repair_program_timeout": test_program_timeout();
      "repair_program_full":    test_program_full();
      "repair_program_reset":   test_program_reset();
      "repair_program_late_commit": test_program_late_commit();
      "repair_regs":            test_regs();
      default: error($sformatf("unknown test %s", name));
    endcase
    repeat (4) @(posedge clk);
    if (errors == 0) $display("TEST %s PASSED", name);
    else $display("TEST %s FAILED (%0d errors)", name, errors);
    $finish;
  end

endmodule
