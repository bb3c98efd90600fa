// ============================================================================
// tb.sv : column steering and spare-word register bench
// ============================================================================
`timescale 1ns/1ps

module tb;

  localparam int STEER_SLOTS = 3;
  localparam int STEER_SLOT[STEER_SLOTS] = '{0, 11, 5};
  localparam int STEER_WIDTH[STEER_SLOTS] = '{72, 9, 8};

  // ==========================================================================
  // Clock, watchdog, reporting
  // ==========================================================================
  logic   clk;
  longint cycle;
  logic   por_n = 1'b0;
  int     errors = 0;
  string  name;

  sm_tb_clock #(.MAX_CYCLES(100_000)) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  task automatic check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("[%0d] FAIL %s", cycle, what);
    end
  endtask

  // ==========================================================================
  // Column steering, one instance per geometry
  // ==========================================================================
  logic        st_col_valid;
  logic [6:0]  st_col_bit;
  logic        st_raw;
  logic [71:0] st_log_wdata;
  logic [71:0] st_log_mask;
  logic [72:0] st_phys_rdata;
  wire  [72:0] st_phys_wdata[STEER_SLOTS];
  wire  [72:0] st_phys_wmask[STEER_SLOTS];
  wire  [71:0] st_log_rdata[STEER_SLOTS];
  wire  [72:0] st_cmp_mask[STEER_SLOTS];

  for (genvar g = 0; g < STEER_SLOTS; g++) begin : g_steer
    sm_col_steer #(
        .SLOT(STEER_SLOT[g])
    ) u_steer (
        .col_valid (st_col_valid),
        .col_bit   (st_col_bit),
        .raw       (st_raw),
        .log_wdata (st_log_wdata),
        .log_mask  (st_log_mask),
        .phys_wdata(st_phys_wdata[g]),
        .phys_wmask(st_phys_wmask[g]),
        .phys_rdata(st_phys_rdata),
        .log_rdata (st_log_rdata[g]),
        .cmp_mask  (st_cmp_mask[g])
    );
  end

  // Placement written out bit by bit from the rule: logical bit i at physical
  // i below c and at i+1 from c up, physical c unused; no column puts c at D.
  task automatic steer_case(int g, bit valid, int c, bit raw);
    int          width = STEER_WIDTH[g];
    int          cut = valid ? c : width;
    bit   [72:0] exp_wdata = '0;
    bit   [72:0] exp_wmask = '0;
    bit   [71:0] exp_rdata = '0;
    bit   [72:0] exp_cmp = '0;
    st_col_valid  = valid;
    st_col_bit    = 7'(c);
    st_raw        = raw;
    st_log_wdata  = {$urandom, $urandom, $urandom};
    st_log_mask   = {$urandom, $urandom, $urandom};
    st_phys_rdata = {$urandom, $urandom, $urandom};
    for (int i = 0; i < width; i++) begin
      int p = (i < cut) ? i : i + 1;
      exp_wdata[p] = st_log_wdata[i];
      exp_wmask[p] = st_log_mask[i];
      exp_rdata[i] = st_phys_rdata[p];
    end
    for (int p = 0; p <= width; p++) exp_cmp[p] = raw || (p != cut);
    #1;
    check(st_phys_wdata[g] == exp_wdata,
          $sformatf("slot %0d col %b/%0d: wdata %h, expected %h", STEER_SLOT[g], valid, c,
                    st_phys_wdata[g], exp_wdata));
    check(st_phys_wmask[g] == exp_wmask,
          $sformatf("slot %0d col %b/%0d: wmask %h, expected %h", STEER_SLOT[g], valid, c,
                    st_phys_wmask[g], exp_wmask));
    check(st_log_rdata[g] == exp_rdata,
          $sformatf("slot %0d col %b/%0d: rdata %h, expected %h", STEER_SLOT[g], valid, c,
                    st_log_rdata[g], exp_rdata));
    check(st_cmp_mask[g] == exp_cmp,
          $sformatf("slot %0d col %b/%0d raw %b: cmp %h, expected %h", STEER_SLOT[g], valid, c,
                    raw, st_cmp_mask[g], exp_cmp));
  endtask

  task automatic test_steer();
    for (int g = 0; g < STEER_SLOTS; g++)
      for (int rep = 0; rep < 4; rep++) begin
        steer_case(g, 1'b0, $urandom_range(72), rep[0]);
        for (int c = 0; c < STEER_WIDTH[g]; c++) steer_case(g, 1'b1, c, rep[0]);
      end
  endtask

  // ==========================================================================
  // Spare-word registers: slot 3 (two-port, latency 2), slot 2 (latency 1)
  // ==========================================================================
  localparam int SP = 2;
  localparam int SP_SLOT[SP] = '{3, 2};
  localparam int SP_LAT[SP] = '{2, 1};
  localparam int SP_WIDTH[SP] = '{72, 64};

  logic [3:0]  sp_word_valid = '0;
  logic [55:0] sp_word_addr = '0;
  logic        a_en[SP], a_we[SP], a_steer[SP], b_en[SP], b_we[SP], b_steer[SP];
  logic [13:0] a_addr[SP], b_addr[SP];
  logic [72:0] a_wdata[SP], a_wmask[SP], b_wdata[SP], b_wmask[SP];
  wire         a_hit[SP], a_rd_hit[SP], b_hit[SP], b_rd_hit[SP];
  wire  [72:0] a_rd_data[SP], b_rd_data[SP];

  for (genvar g = 0; g < SP; g++) begin : g_spare
    sm_collar_spare #(
        .SLOT(SP_SLOT[g])
    ) u_spare (
        .clk       (clk),
        .por_n     (por_n),
        .word_valid(sp_word_valid),
        .word_addr (sp_word_addr),
        .a_en      (a_en[g]),
        .a_we      (a_we[g]),
        .a_addr    (a_addr[g]),
        .a_wdata   (a_wdata[g]),
        .a_wmask   (a_wmask[g]),
        .a_steer   (a_steer[g]),
        .a_hit     (a_hit[g]),
        .a_rd_hit  (a_rd_hit[g]),
        .a_rd_data (a_rd_data[g]),
        .b_en      (b_en[g]),
        .b_we      (b_we[g]),
        .b_addr    (b_addr[g]),
        .b_wdata   (b_wdata[g]),
        .b_wmask   (b_wmask[g]),
        .b_steer   (b_steer[g]),
        .b_hit     (b_hit[g]),
        .b_rd_hit  (b_rd_hit[g]),
        .b_rd_data (b_rd_data[g])
    );
  end

  task automatic idle_ports(int g);
    a_en[g] = 1'b0; a_we[g] = 1'b0; a_steer[g] = 1'b1; a_addr[g] = '0;
    a_wdata[g] = '0; a_wmask[g] = '0;
    b_en[g] = 1'b0; b_we[g] = 1'b0; b_steer[g] = 1'b1; b_addr[g] = '0;
    b_wdata[g] = '0; b_wmask[g] = '0;
  endtask

  // one cycle of accesses, then back to idle
  task automatic cycle_a(int g, bit we, int addr, bit [72:0] data = '0, bit [72:0] mask = '1);
    a_en[g] = 1'b1; a_we[g] = we; a_addr[g] = 14'(addr); a_wdata[g] = data; a_wmask[g] = mask;
  endtask

  task automatic cycle_b(int g, bit we, int addr, bit [72:0] data = '0, bit [72:0] mask = '1);
    b_en[g] = 1'b1; b_we[g] = we; b_addr[g] = 14'(addr); b_wdata[g] = data; b_wmask[g] = mask;
  endtask

  task automatic step(int g);
    @(posedge clk);
    #1;
    idle_ports(g);
  endtask

  // read data expected from port A or B, `lat` cycles after the take
  task automatic expect_read(int g, bit port_b, bit hit, bit [72:0] data, string what);
    bit        seen_hit = port_b ? b_rd_hit[g] : a_rd_hit[g];
    bit [72:0] seen = port_b ? b_rd_data[g] : a_rd_data[g];
    bit [72:0] used = {73{1'b1}} >> (72 - SP_WIDTH[g]);
    check(seen_hit == hit, $sformatf("slot %0d %s: hit %b, expected %b", SP_SLOT[g], what,
                                     seen_hit, hit));
    check(seen == (hit ? data & used : '0),
          $sformatf("slot %0d %s: data %h, expected %h", SP_SLOT[g], what, seen, data & used));
  endtask

  task automatic test_spare(int g);
    int        lat = SP_LAT[g];
    bit [72:0] d1 = {$urandom, $urandom, $urandom};
    bit [72:0] d2 = {$urandom, $urandom, $urandom};
    bit [72:0] d3 = {$urandom, $urandom, $urandom};
    bit [72:0] m = {$urandom, $urandom, $urandom};

    idle_ports(g);
    sp_word_valid = 4'b0101;
    sp_word_addr  = {14'd0, 14'd77, 14'd0, 14'd10};
    step(g);

    // write entry 0, read it back on both ports
    cycle_a(g, 1'b1, 10, d1);
    #1;
    check(a_hit[g], "write hit not seen");
    step(g);
    cycle_a(g, 1'b0, 10);
    cycle_b(g, 1'b0, 77);
    step(g);
    repeat (lat - 1) @(posedge clk);
    #1;
    expect_read(g, 1'b0, 1'b1, d1, "read after write");
    expect_read(g, 1'b1, 1'b1, '0, "read of an unwritten entry");

    // a read followed by a write of the same word returns the old value
    cycle_a(g, 1'b0, 10);
    step(g);
    cycle_b(g, 1'b1, 10, d2);
    step(g);
    if (lat == 2) expect_read(g, 1'b0, 1'b1, d1, "read before a later write");

    // a read and a write of one word in one cycle return the old value
    step(g);
    cycle_a(g, 1'b0, 10);
    cycle_b(g, 1'b1, 10, d3, m);
    step(g);
    repeat (lat - 1) @(posedge clk);
    #1;
    expect_read(g, 1'b0, 1'b1, d2, "read beside a write");
    cycle_b(g, 1'b0, 10);
    step(g);
    repeat (lat - 1) @(posedge clk);
    #1;
    expect_read(g, 1'b1, 1'b1, (d2 & ~m) | (d3 & m), "masked write");

    // both ports write one word: port A is kept
    cycle_a(g, 1'b1, 77, d1);
    cycle_b(g, 1'b1, 77, d2);
    step(g);
    cycle_b(g, 1'b0, 77);
    step(g);
    repeat (lat - 1) @(posedge clk);
    #1;
    expect_read(g, 1'b1, 1'b1, d1, "two writes in one cycle");

    // no hit: other address, invalid entry, steering off, no enable
    cycle_a(g, 1'b0, 11);
    cycle_b(g, 1'b0, 0);
    #1;
    check(!a_hit[g] && !b_hit[g], "hit without a valid entry");
    step(g);
    cycle_a(g, 1'b0, 10);
    a_steer[g] = 1'b0;
    #1;
    check(!a_hit[g], "hit with steering off");
    step(g);
    repeat (lat) @(posedge clk);
    #1;
    expect_read(g, 1'b0, 1'b0, '0, "read without a hit");

    // a write without steering leaves the register alone
    cycle_a(g, 1'b1, 10, d3);
    a_steer[g] = 1'b0;
    step(g);
    cycle_a(g, 1'b0, 10);
    step(g);
    repeat (lat - 1) @(posedge clk);
    #1;
    expect_read(g, 1'b0, 1'b1, (d2 & ~m) | (d3 & m), "write with steering off");

    // por_n clears the registers
    por_n = 1'b0;
    #3;
    por_n = 1'b1;
    #1;
    check(!a_rd_hit[g] && !b_rd_hit[g], "read hit after por_n without a read");
    cycle_a(g, 1'b0, 10);
    step(g);
    check(!b_rd_hit[g], "port B read hit after por_n without a read");
    repeat (lat - 1) @(posedge clk);
    #1;
    expect_read(g, 1'b0, 1'b1, '0, "read after por_n");
    expect_read(g, 1'b1, 1'b0, '0, "port B idle after por_n");
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    if (!$value$plusargs("TEST=%s", name)) name = "spare_steer";
    for (int g = 0; g < SP; g++) idle_ports(g);
    repeat (2) @(posedge clk);
    #2;
    por_n = 1'b1;
    case (name)
      "spare_steer":     test_steer();
      "spare_registers": for (int g = 0; g < SP; g++) test_spare(g);
      default:           check(1'b0, $sformatf("unknown test %s", name));
    endcase
    repeat (4) @(posedge clk);
    if (errors == 0) $display("TEST %s PASSED", name);
    else $display("TEST %s FAILED (%0d errors)", name, errors);
    $finish;
  end

endmodule
