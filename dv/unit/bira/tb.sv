// ============================================================================
// tb.sv : redundancy analyzer acceptance bench
// ============================================================================
`timescale 1ns/1ps

module tb;
  import sm_tb_pkg::*;
  import sm_ref_repair_pkg::*;

  // One lane per slot geometry. The five classes of bira_maps and
  // bira_directed are wide and deep, mirrored with a twist, byte wide, odd
  // width, and the smallest memory. The bira_geom tests run every lane.
  localparam int          LANES         = SM_SLOTS;
  localparam bit [15:0]   CLASS_LANES   = 16'h1823;
  localparam bit [15:0]   ALL_LANES     = 16'hFFFF;

  logic   clk;
  longint cycle;

  sm_tb_clock #(.MAX_CYCLES(60_000_000)) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  string  name;
  bit [15:0] active;
  int     map_count;
  int     gap_pct;
  bit     go;
  bit     lane_done[LANES];
  int     total_maps;
  int     total_unsound;
  int     total_agree;
  int     total_misses;
  int     total_errors;
  int     idle_lanes;
  longint total_fails;
  int     failures;

  // ==========================================================================
  // Lanes
  // ==========================================================================
  for (genvar i = 0; i < LANES; i++) begin : g_lane
    bira_lane #(
        .SLOT(i)
    ) u_lane (
        .clk(clk)
    );

    initial begin
      wait (go);
      if (active[i]) begin
        u_lane.reset_unit();
        case (name)
          "bira_maps", "bira_geom_maps": u_lane.run_maps(map_count, gap_pct);
          "bira_directed", "bira_geom_directed": u_lane.run_directed();
          default: ;
        endcase
        if (u_lane.cases > 0)
          $display("bira directed: slot=%0d cases=%0d errors=%0d", i, u_lane.cases,
                   u_lane.errors);
        if (u_lane.maps > 0)
          $display("bira maps: slot=%0d maps=%0d unsound=%0d agree_pct=%0.2f misses=%0d repairable=%0d column=%0d fails=%0d",
                   i, u_lane.maps, u_lane.unsound, u_lane.agree_pct(), u_lane.misses,
                   u_lane.repairable, u_lane.with_column, u_lane.fail_count);
        if (u_lane.maps == 0 && u_lane.cases == 0) idle_lanes++;
      end
      total_maps    += u_lane.maps;
      total_unsound += u_lane.unsound;
      total_agree   += u_lane.agree;
      total_misses  += u_lane.misses;
      total_errors  += u_lane.errors;
      total_fails   += u_lane.fail_count;
      lane_done[i] = 1'b1;
    end
  end

  // ==========================================================================
  // Reference model cases worked by hand
  // ==========================================================================
  function automatic void check(bit cond, string what);
    if (cond) $display("  ok   %s", what);
    else begin
      failures++;
      $display("FAIL %s", what);
    end
  endfunction

  function automatic rr_fail_t fl(int addr, int b, bit raw_mode = 1'b1);
    rr_fail_t f;
    f.addr   = addr;
    f.vec    = '0;
    f.vec[b] = 1'b1;
    f.raw    = raw_mode;
    return f;
  endfunction

  function automatic string fails_str(const ref rr_fail_t fails[$]);
    string s = "";
    foreach (fails[i]) s = {s, $sformatf(" %0d:%0h", fails[i].addr, fails[i].vec)};
    return s;
  endfunction

  function automatic bit alloc_is(rr_alloc a, bit feasible, int col, int words[$]);
    rr_alloc e = new();
    e.feasible  = feasible;
    e.col_valid = col >= 0;
    e.col_bit   = col >= 0 ? col : 0;
    e.words     = words;
    return a.same(e);
  endfunction

  task automatic model_cases();
    rr_map    m;
    rr_fail_t fails[$];
    rr_prior  p;
    rr_alloc  a;
    int       order[$];
    int       expected_order[$];
    int       none[$];

    // stuck cells on a plain memory: 64 x 12, no fold, twist or mirror
    m = new(12);
    m.add(5, 3, RR_STUCK0);
    march_cminus_fails(m, fails);
    check(fails.size() == 2 && fails[0].addr == 5 && fails[0].vec == 73'h8,
          $sformatf("stuck-at-0 fails at the two r1 reads:%s", fails_str(fails)));
    m = new(12);
    m.add(5, 3, RR_STUCK1);
    march_cminus_fails(m, fails);
    check(fails.size() == 3, $sformatf("stuck-at-1 fails at the three r0 reads:%s", fails_str(fails)));
    m = new(12);
    m.add(5, 12, RR_BAD);
    march_cminus_fails(m, fails);
    check(fails.size() == 5 && fails[4].vec == 73'h1000,
          $sformatf("bad spare-column cell fails at every read:%s", fails_str(fails)));

    // March order: up, up, down, down, up
    m = new(12);
    m.add(9, 0, RR_BAD);
    m.add(3, 0, RR_BAD);
    march_cminus_fails(m, fails);
    foreach (fails[i]) order.push_back(fails[i].addr);
    expected_order = '{3, 9, 3, 9, 9, 3, 9, 3, 3, 9};
    check(order == expected_order, $sformatf("read order:%s", fails_str(fails)));

    // mirrored rows: slot 1 has fold 4 and twist 4, so address 0 is on row 1
    m = new(1);
    m.add(0, 0, RR_STUCK0);
    m.add(4, 1, RR_STUCK0);
    march_cminus_fails(m, fails);
    check(fails.size() == 5 && fails[0].addr == 0 && fails[0].vec == 73'h1 &&
          fails[1].addr == 4 && fails[1].vec == 73'h2,
          $sformatf("mirrored row inverts the expected value:%s", fails_str(fails)));

    // repaired test: the prior column and replaced words give no fails
    m = new(12);
    m.raw             = 1'b0;
    m.prior.col_valid = 1'b1;
    m.prior.col_bit   = 2;
    m.prior.word_valid[0] = 1'b1;
    m.prior.word_addr[0]  = 7;
    m.add(1, 2, RR_BAD);
    m.add(7, 0, RR_BAD);
    m.add(8, 12, RR_BAD);
    march_cminus_fails(m, fails);
    check(fails.size() == 5 && fails[0].addr == 8,
          $sformatf("repaired test masks the prior column:%s", fails_str(fails)));
    m.prior.col_valid = 1'b0;
    march_cminus_fails(m, fails);
    check(fails.size() == 5 && fails[0].addr == 1,
          $sformatf("repaired test masks the unused spare column:%s", fails_str(fails)));

    // search: no fails
    p     = new();
    fails.delete();
    a     = repair_search(12, p, fails);
    check(alloc_is(a, 1'b1, -1, none), $sformatf("no fails: %s", a.describe()));

    // four words at four bits: no column and four words
    for (int i = 0; i < 4; i++) fails.push_back(fl(10 + i, i));
    a = repair_search(12, p, fails);
    check(alloc_is(a, 1'b1, -1, '{10, 11, 12, 13}), $sformatf("four words: %s", a.describe()));

    // five words at one bit: column 3 alone
    fails.delete();
    for (int i = 0; i < 5; i++) fails.push_back(fl(i, 3));
    a = repair_search(12, p, fails);
    check(alloc_is(a, 1'b1, 3, none), $sformatf("one column: %s", a.describe()));

    // five words at five bits: column 0 and four words
    fails.delete();
    for (int i = 0; i < 5; i++) fails.push_back(fl(i, i));
    a = repair_search(12, p, fails);
    check(alloc_is(a, 1'b1, 0, '{1, 2, 3, 4}), $sformatf("column and four words: %s", a.describe()));

    // six words at six bits
    fails.push_back(fl(5, 5));
    a = repair_search(12, p, fails);
    check(!a.feasible, $sformatf("six words at six bits: %s", a.describe()));

    // five words at one bit from a repaired test: no new column
    fails.delete();
    for (int i = 0; i < 5; i++) fails.push_back(fl(i, 3, 1'b0));
    a = repair_search(12, p, fails);
    check(!a.feasible, $sformatf("no new column after a repaired test: %s", a.describe()));

    // spare column alone is ignored without a column
    fails.delete();
    for (int i = 0; i < 6; i++) fails.push_back(fl(i, 12));
    a = repair_search(12, p, fails);
    check(alloc_is(a, 1'b1, -1, none), $sformatf("spare column alone: %s", a.describe()));

    // a data column makes two spare-column words need spares
    fails.delete();
    fails.push_back(fl(20, 12));
    fails.push_back(fl(21, 12));
    for (int i = 0; i < 5; i++) fails.push_back(fl(i, 7));
    a = repair_search(12, p, fails);
    check(alloc_is(a, 1'b1, 7, '{20, 21}), $sformatf("live spare column: %s", a.describe()));

    // equal cost columns: lowest bit
    fails.delete();
    for (int i = 0; i < 3; i++) fails.push_back(fl(i, 6));
    for (int i = 0; i < 3; i++) fails.push_back(fl(10 + i, 2));
    a = repair_search(12, p, fails);
    check(alloc_is(a, 1'b1, 2, '{0, 1, 2}), $sformatf("tie to the lowest bit: %s", a.describe()));

    // prior column at 5 and three words used
    p                 = new();
    p.col_valid       = 1'b1;
    p.col_bit         = 5;
    p.word_valid[0]   = 1'b1;
    p.word_addr[0]    = 30;
    p.word_valid[1]   = 1'b1;
    p.word_addr[1]    = 31;
    p.word_valid[3]   = 1'b1;
    p.word_addr[3]    = 32;
    fails.delete();
    for (int i = 0; i < 9; i++) fails.push_back(fl(i, 5));
    fails.push_back(fl(30, 0));
    fails.push_back(fl(31, 12));
    fails.push_back(fl(40, 12));
    a = repair_search(12, p, fails);
    check(alloc_is(a, 1'b1, -1, '{40}), $sformatf("prior column and words: %s", a.describe()));
    fails.push_back(fl(41, 1));
    a = repair_search(12, p, fails);
    check(!a.feasible, $sformatf("two words with one spare left: %s", a.describe()));

    // every word used, column free: a new column only
    p = new();
    foreach (p.word_valid[k]) begin
      p.word_valid[k] = 1'b1;
      p.word_addr[k]  = 50 + k;
    end
    fails.delete();
    fails.push_back(fl(1, 4));
    fails.push_back(fl(2, 4));
    a = repair_search(12, p, fails);
    check(alloc_is(a, 1'b1, 4, none), $sformatf("column with no word left: %s", a.describe()));
    fails.push_back(fl(3, 0));
    a = repair_search(12, p, fails);
    check(!a.feasible, $sformatf("two columns with no word left: %s", a.describe()));

    fuse_cases();

    // the allocation checker refuses a repair that leaves a fail
    p = new();
    a = new();
    a.feasible = 1'b1;
    a.words    = '{1, 2};
    check(check_alloc(12, p, fails, a, 1'b1) != "", "uncovered fail is caught");
  endtask

  // Fuse records: slot 3 word 5 has four ones in [25:0], so CHECK is 22
  task automatic fuse_cases();
    bit [31:0] cells[SM_FUSE_RECORDS];
    rr_block   b;
    rr_pgm_t   reqs[$];
    bit        full;

    check(fuse_record(3, 1'b0, 5) == 32'hD8C0_0005,
          $sformatf("record of slot 3 word 5: %08h", fuse_record(3, 1'b0, 5)));
    check(fuse_record(0, 1'b1, 0) == 32'hE420_0000,
          $sformatf("record of slot 0 column 0: %08h", fuse_record(0, 1'b1, 0)));

    foreach (cells[i]) cells[i] = '0;
    cells[0]  = fuse_record(3, 1'b0, 5);
    cells[1]  = fuse_record(3, 1'b0, 5);                   // duplicate
    cells[2]  = fuse_record(4, 1'b0, 7) ^ 32'h0400_0000;   // wrong check
    cells[3]  = 32'h0000_0300;                             // cut short
    cells[4]  = fuse_record(12, 1'b0, 64);                 // word beyond 64
    cells[5]  = fuse_record(5, 1'b1, 8);                   // bit beyond 8
    cells[6]  = fuse_record(5, 1'b1, 7);
    cells[7]  = fuse_record(5, 1'b1, 6);                   // second column
    for (int k = 0; k < 5; k++) cells[8 + k] = fuse_record(9, 1'b0, 10 + k);
    for (int k = 0; k < 4; k++) cells[13 + k] = fuse_record(10, 1'b0, 1 + k);
    cells[17] = fuse_record(10, 1'b0, 2);                  // duplicate, entries full
    cells[18] = fuse_record(6, 1'b1, 3);
    cells[19] = fuse_record(6, 1'b1, 3);                   // duplicate column
    cells[20] = fuse_record(1, 1'b0, 1) | 32'h0000_4000;   // reserved bit
    b = fuse_load(cells);
    check(b.fuse_used == 21, $sformatf("FUSE_USED after the load: %0d", b.fuse_used));
    check(b.load_err == 16'h1232,
          $sformatf("LOAD_ERR: %04h", b.load_err));
    check(b.slot[3].describe() == "words { 5f }", $sformatf("slot 3 %s", b.slot[3].describe()));
    check(b.slot[5].describe() == "words { } column 7f", $sformatf("slot 5 %s", b.slot[5].describe()));
    check(b.slot[9].describe() == "words { 10f 11f 12f 13f }",
          $sformatf("slot 9 %s", b.slot[9].describe()));
    check(b.slot[10].describe() == "words { 1f 2f 3f 4f }",
          $sformatf("slot 10 %s", b.slot[10].describe()));
    check(b.slot[6].describe() == "words { } column 3f", $sformatf("slot 6 %s", b.slot[6].describe()));

    // two new entries after the cut-short record, then a full array
    b.slot[2].word_valid[0] = 1'b1;
    b.slot[2].word_addr[0]  = 33;
    b.slot[2].col_valid     = 1'b1;
    b.slot[2].col_bit       = 4;
    full = fuse_program(b, reqs);
    check(!full && reqs.size() == 4 && reqs[0].addr == 21 && reqs[2].addr == 22 &&
          reqs[0].data == (fuse_record(2, 1'b0, 33) & 32'h7FFF_FFFF) &&
          reqs[1].data == 32'h8000_0000 && b.fuse_used == 23,
          $sformatf("program of two entries: %0d requests, FUSE_USED %0d", reqs.size(), b.fuse_used));
    b.slot[7].word_valid[1] = 1'b1;
    b.slot[7].word_valid[2] = 1'b1;
    b.fuse_used             = 127;
    full = fuse_program(b, reqs);
    check(full && reqs.size() == 2 && reqs[0].addr == 127 && b.fuse_used == 128,
          $sformatf("program into a full array: %0d requests", reqs.size()));
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    bit all_done;

    if (!$value$plusargs("TEST=%s", name)) name = "bira_model_cases";
    if (!$value$plusargs("MAPS=%d", map_count)) map_count = 20000;
    if (!$value$plusargs("GAP_PCT=%d", gap_pct)) gap_pct = 20;

    active = (name inside {"bira_geom_maps", "bira_geom_directed"}) ? ALL_LANES : CLASS_LANES;

    case (name)
      "bira_model_cases": model_cases();
      "bira_maps", "bira_directed", "bira_geom_maps", "bira_geom_directed": begin
        if (!g_lane[0].u_lane.HAVE_DUT) begin
          failures++;
          $display("FAIL the analyzer is not in this build (define SM_BIRA_DUT)");
        end
        go = 1'b1;
        do begin
          @(posedge clk);
          all_done = 1'b1;
          foreach (lane_done[i]) if (!lane_done[i]) all_done = 1'b0;
        end while (!all_done);
        if (name inside {"bira_maps", "bira_geom_maps"}) begin
          $display("bira maps: total maps=%0d unsound=%0d agree_pct=%0.2f misses=%0d fails=%0d cycles=%0d",
                   total_maps, total_unsound,
                   total_maps > 0 ? 100.0 * real'(total_agree) / real'(total_maps) : 0.0,
                   total_misses, total_fails, cycle);
          if (total_maps == 0) begin
            failures++;
            $display("FAIL no map was run");
          end
          if (total_unsound != 0) begin
            failures++;
            $display("FAIL %0d maps called repairable when they are not", total_unsound);
          end
          if (real'(total_agree) < 0.995 * real'(total_maps)) begin
            failures++;
            $display("FAIL agreement below 99.5 %%");
          end
        end
        if (total_errors != 0) failures++;
        if (idle_lanes != 0) begin
          failures++;
          $display("FAIL %0d selected lanes ran no case", idle_lanes);
        end
      end
      default: begin
        failures++;
        $display("FAIL no test named %s", name);
      end
    endcase

    // The failing branch needs its own else, because Verilator goes on
    // after $finish until the block waits
    if (failures == 0) begin
      $display("TEST %s PASSED", name);
      $finish;
    end else begin
      $display("TEST %s FAILED", name);
      $fatal(1, "TEST %s FAILED", name);
    end
  end

endmodule
