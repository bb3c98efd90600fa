// ============================================================================
// tb_tap.sv : TAP and crossing unit testbench
// ============================================================================
`timescale 1ns/1ps

module tb;
  import sm_tb_pkg::*;
  import sm_tb_jtag_pkg::*;

  localparam real CLK_PERIOD = 15.625;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  // tck runs near 16 MHz with a period drawn per seed, so its edges drift
  // across the clk phase and the crossings are met at every offset.
  logic clk;
  logic tck;
  logic por_n;
  logic rst_n;
  logic trst_n;
  real  tck_period;

  sm_tb_clock #(
      .PERIOD    (CLK_PERIOD),
      .MAX_CYCLES(2_000_000)
  ) u_clock (
      .clk  (clk),
      .cycle()
  );

  initial begin
    tck        = 1'b0;
    tck_period = 62.5 + real'($urandom_range(300, 0)) / 100.0 - 1.5;
    #(real'($urandom_range(6000, 100)) / 100.0);
    forever #(tck_period / 2.0) tck = ~tck;
  end

  // reporting count of the bench package
  always @(posedge clk) cycle++;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  sm_jtag_if jtag_bus (.tck(tck));

  wire        por_rst_n;
  wire        core_rst_n;
  wire        core_block;
  wire        tap_por_n;
  wire        post;
  wire        post_write;
  wire [11:0] post_addr;
  wire [31:0] post_wdata;
  wire        status_capture;
  wire        acc_done;
  wire [1:0]  acc_status;
  wire [31:0] acc_rdata;
  wire        pending;
  wire        core_reset;
  wire        tap_valid;
  wire        tap_write;
  wire [11:0] tap_addr;
  wire [31:0] tap_wdata;
  logic       tap_rsp_valid;
  logic [31:0] tap_rsp_rdata;
  logic       tap_rsp_err;

  sm_reset_ctrl u_reset (
      .clk       (clk),
      .por_n     (por_n),
      .rst_n     (rst_n),
      .por_rst_n (por_rst_n),
      .core_rst_n(core_rst_n),
      .core_block(core_block)
  );

  sm_reset_sync u_tap_por_sync (
      .clk      (tck),
      .arst_n   (por_n),
      .rst_n_out(tap_por_n)
  );

  sm_tap u_tap (
      .tck           (tck),
      .trst_n        (trst_n),
      .por_n         (tap_por_n),
      .tms           (jtag_bus.tms),
      .tdi           (jtag_bus.tdi),
      .tdo           (jtag_bus.tdo),
      .tdo_en        (jtag_bus.tdo_en),
      .post          (post),
      .post_write    (post_write),
      .post_addr     (post_addr),
      .post_wdata    (post_wdata),
      .status_capture(status_capture),
      .acc_done      (acc_done),
      .acc_status    (acc_status),
      .acc_rdata     (acc_rdata),
      .pending       (pending),
      .core_reset    (core_reset)
  );

  sm_tap_cdc u_tap_cdc (
      .tck           (tck),
      .tck_rst_n     (tap_por_n),
      .post          (post),
      .post_write    (post_write),
      .post_addr     (post_addr),
      .post_wdata    (post_wdata),
      .status_capture(status_capture),
      .acc_done      (acc_done),
      .acc_status    (acc_status),
      .acc_rdata     (acc_rdata),
      .pending       (pending),
      .core_reset    (core_reset),
      .clk           (clk),
      .por_rst_n     (por_rst_n),
      .core_rst_n    (core_rst_n),
      .tap_valid     (tap_valid),
      .tap_write     (tap_write),
      .tap_addr      (tap_addr),
      .tap_wdata     (tap_wdata),
      .tap_rsp_valid (tap_rsp_valid),
      .tap_rsp_rdata (tap_rsp_rdata),
      .tap_rsp_err   (tap_rsp_err)
  );

  // ==========================================================================
  // Register target on the core side
  // ==========================================================================
  // The target stands for the access manager. It takes the access in the
  // first cycle tap_valid is high, answers after a latency drawn from
  // [lat_min, lat_max] and holds tap_valid's access to be answered exactly
  // once. Addresses with [11:10] = 3 answer with an error. The core reset
  // clears the registers and drops an access in progress.
  typedef struct {
    bit        write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit [31:0] rdata;
    bit        err;
    realtime   at;
  } exec_t;

  exec_t          execs[$];
  bit [31:0]      target_regs[bit [11:0]];
  int             lat_min = 1;
  int             lat_max = 4;
  int             target_wait;
  bit             target_busy;
  bit             target_seen_valid;
  exec_t          target_cur;

  function automatic bit [31:0] reg_reset_value(bit [11:0] addr);
    return {addr, 4'hA, addr, 4'h5} ^ 32'h1357_9BDF;
  endfunction

  function automatic bit [31:0] reg_value(bit [11:0] addr);
    if (target_regs.exists(addr)) return target_regs[addr];
    return reg_reset_value(addr);
  endfunction

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      target_busy       <= 1'b0;
      target_seen_valid <= 1'b0;
      tap_rsp_valid     <= 1'b0;
      tap_rsp_rdata     <= 32'($urandom);
      tap_rsp_err       <= 1'($urandom);
      target_regs.delete();
    end else begin
      tap_rsp_valid <= 1'b0;
      tap_rsp_rdata <= 32'($urandom);
      tap_rsp_err   <= 1'($urandom);
      if (tap_valid === 1'b1 && !target_busy && !target_seen_valid) begin
        exec_t e;
        e.write = tap_write;
        e.addr  = tap_addr;
        e.wdata = tap_wdata;
        e.at    = $realtime;
        e.err   = (tap_addr[11:10] == 2'b11);
        if (e.err) e.rdata = e.write ? 32'd0 : 32'($urandom);
        else if (e.write) begin
          e.rdata = 32'd0;
          target_regs[tap_addr] = tap_wdata;
        end else e.rdata = reg_value(tap_addr);
        execs.push_back(e);
        target_cur  = e;
        target_busy <= 1'b1;
        target_wait = $urandom_range(lat_max, lat_min) - 1;
        if (target_wait == 0) begin
          target_busy   <= 1'b0;
          tap_rsp_valid <= 1'b1;
          tap_rsp_rdata <= e.rdata;
          tap_rsp_err   <= e.err;
        end
        target_seen_valid <= 1'b1;
      end else if (target_busy) begin
        if (tap_valid !== 1'b1) tb_error("tap_valid fell before the answer");
        target_wait--;
        if (target_wait == 0) begin
          target_busy   <= 1'b0;
          tap_rsp_valid <= 1'b1;
          tap_rsp_rdata <= target_cur.rdata;
          tap_rsp_err   <= target_cur.err;
        end
      end
      // the crossing drops tap_valid with the answer
      if (tap_valid !== 1'b1) target_seen_valid <= 1'b0;
      else if (tap_rsp_valid) target_seen_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Posts and their outcomes
  // ==========================================================================
  // Every post carries a write data value of its own, so each execution is
  // traced back to one post.
  typedef struct {
    bit        write;
    bit [11:0] addr;
    bit [31:0] wdata;
    realtime   at;
    realtime   ended_at;
    bit        ended;
    bit [1:0]  status;
    bit [31:0] rdata;
    bit        refused;
  } post_t;

  post_t     posts[$];
  realtime   core_resets[$];
  realtime   por_times[$];
  int unsigned post_serial;

  always @(negedge core_rst_n) if (por_n === 1'b1) core_resets.push_back($realtime);
  always @(negedge por_n) por_times.push_back($realtime);

  sm_jtag_driver jtag;

  function automatic bit [31:0] fresh_wdata();
    post_serial++;
    return {post_serial[15:0], 16'($urandom)};
  endfunction

  function automatic bit [11:0] random_addr(bit allow_err);
    bit [11:0] addr;
    addr = {$urandom_range(allow_err ? 3 : 2, 0), 10'($urandom)};
    return {addr[11:2], 2'b00};
  endfunction

  // Post without waiting; returns the index of the post. A post with chain
  // set must be followed at once by another scan.
  task automatic post_access(bit write, bit [11:0] addr, output int index,
                             input bit chain = 1'b0);
    post_t p;
    access_capture_t prior;
    p.write   = write;
    p.addr    = addr;
    p.wdata   = fresh_wdata();
    p.ended   = 1'b0;
    p.refused = 1'b0;
    jtag.post(write, addr, p.wdata, prior, chain);
    p.at = jtag.last_update;
    posts.push_back(p);
    index = posts.size() - 1;
  endtask

  int status_count[string];

  task automatic finish_post(int index, access_capture_t result);
    status_count[status_name(result.status)]++;
    posts[index].ended    = 1'b1;
    posts[index].ended_at = $realtime;
    posts[index].status   = result.status;
    posts[index].rdata  = result.rdata;
  endtask

  // Post, wait for DONE and record the outcome
  task automatic full_access(bit write, bit [11:0] addr, output int index);
    access_capture_t result;
    post_access(write, addr, index, jtag.chance());
    jtag.wait_done(200, result);
    finish_post(index, result);
  endtask

  function automatic int exec_count(bit [31:0] wdata, output exec_t found);
    int count;
    count = 0;
    foreach (execs[i]) begin
      if (execs[i].wdata == wdata) begin
        count++;
        found = execs[i];
      end
    end
    return count;
  endfunction

  function automatic realtime last_reset_before(realtime at);
    realtime last;
    last = 1.0e18;
    foreach (core_resets[i]) if (core_resets[i] < at) last = core_resets[i];
    return last;
  endfunction

  function automatic realtime first_por_after(realtime at);
    foreach (por_times[i]) if (por_times[i] > at) return por_times[i];
    return 1.0e18;
  endfunction

  // Every post's outcome against its executions at the target
  function automatic void check_post(int index);
    post_t p;
    exec_t e;
    int    count;
    string who;
    p     = posts[index];
    count = exec_count(p.wdata, e);
    who   = $sformatf("post %0d (%s 0x%03h data %h)", index, p.write ? "write" : "read",
                      p.addr, p.wdata);
    if (count > 1) tb_error($sformatf("%s ran %0d times", who, count));
    if (count == 1 && (e.write !== p.write || e.addr !== p.addr))
      tb_error($sformatf("%s ran as %s 0x%03h", who, e.write ? "write" : "read", e.addr));
    if (count == 1 && e.at < p.at) tb_error($sformatf("%s ran before its post", who));
    if (!p.ended) begin
      if (count == 1 && e.at > first_por_after(p.at))
        tb_error($sformatf("%s ran after a power-on reset", who));
      return;
    end
    case (p.status)
      ST_OK, ST_ERROR: begin
        if (count != 1) tb_error($sformatf("%s ended %s but never ran", who,
                                           status_name(p.status)));
        else begin
          if ((p.status == ST_ERROR) != e.err)
            tb_error($sformatf("%s ended %s, the target answered err=%b", who,
                               status_name(p.status), e.err));
          if (p.rdata !== (p.write ? 32'd0 : e.rdata))
            tb_error($sformatf("%s returned %h, the target answered %h", who, p.rdata,
                               p.write ? 32'd0 : e.rdata));
        end
      end
      ST_BUSY: if (count != 0) tb_error($sformatf("%s ended BUSY but ran", who));
      default: begin
        // the reset that ended it may have started before the post, when
        // the TAP had not yet seen it
        if (count == 1 && e.at > last_reset_before(p.ended_at))
          tb_error($sformatf("%s ended RESET and ran after the core reset", who));
        // a refused post leaves the read data of the access before it
        if (!p.refused && p.rdata !== 32'd0)
          tb_error($sformatf("%s ended RESET with read data %h", who, p.rdata));
      end
    endcase
  endfunction

  // Every execution belongs to one post
  function automatic void check_execs();
    foreach (execs[i]) begin
      bit owned;
      owned = 1'b0;
      foreach (posts[j]) if (posts[j].wdata == execs[i].wdata) owned = 1'b1;
      if (!owned) tb_error($sformatf("target ran an access nobody posted: data %h",
                                     execs[i].wdata));
    end
  endfunction

  // ==========================================================================
  // Reset helpers
  // ==========================================================================
  task automatic wait_clk(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // trst_n low for a few tck cycles at a random point of the cycle, released
  // with tms high
  task automatic pulse_trst();
    #(real'($urandom_range(6000, 0)) / 100.0);
    jtag_bus.tms <= 1'b1;
    trst_n = 1'b0;
    #(tck_period * real'($urandom_range(3, 1)) + real'($urandom_range(5000, 0)) / 100.0);
    trst_n = 1'b1;
    jtag.forget();
  endtask

  task automatic pulse_rst();
    #(real'($urandom_range(1500, 0)) / 100.0);
    rst_n = 1'b0;
    #(CLK_PERIOD * real'($urandom_range(6, 2)) + real'($urandom_range(1500, 0)) / 100.0);
    rst_n = 1'b1;
  endtask

  task automatic pulse_por();
    #(real'($urandom_range(1500, 0)) / 100.0);
    por_n = 1'b0;
    #(CLK_PERIOD * real'($urandom_range(6, 2)) + real'($urandom_range(1500, 0)) / 100.0);
    por_n = 1'b1;
    jtag.forget();
    // the TAP leaves reset two tck edges after por_n rises
    repeat (3) @(posedge tck);
  endtask

  task automatic wait_core_ready();
    wait (core_rst_n === 1'b1);
    @(posedge clk);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_idcode_bypass();
    bit [63:0] out;
    bit [63:0] data;
    bit [31:0] id;
    bit [3:0]  captured;
    bit [3:0]  codes[$] = '{4'h0, 4'h2, 4'h7, 4'hA, 4'hE, 4'hF};
    int        runs_before;

    runs_before = execs.size();

    // IDCODE straight after Test-Logic-Reset, without an instruction scan
    jtag.reset_tlr();
    jtag.scan_dr(64'($urandom), 32, out);
    tb_check_eq(out[31:0], 32'h1534_D001, "IDCODE after reset");

    jtag.read_idcode(id);
    tb_check_eq(id, 32'h1534_D001, "IDCODE selected");

    // register lengths: what goes in comes out after the length
    data = {$urandom, $urandom};
    jtag.scan_dr(data, 48, out);
    tb_check_eq(out[31:0], 32'h1534_D001, "IDCODE before the shifted bits");
    tb_check_eq(out[47:32], data[15:0], "IDCODE is 32 bits long");

    foreach (codes[i]) begin
      jtag.scan_ir(codes[i], captured);
      tb_check_eq(captured, 4'b0101, "Capture-IR");
      data = {$urandom, $urandom};
      jtag.scan_dr(data, 40, out);
      tb_check_eq(out[0], 0, $sformatf("BYPASS capture under IR %h", codes[i]));
      tb_check_eq(out[39:1], data[38:0], $sformatf("BYPASS is 1 bit under IR %h", codes[i]));
    end

    // STATUS is 8 bits
    jtag.select(IR_STATUS);
    data = {$urandom, $urandom};
    jtag.scan_dr(data, 16, out);
    tb_check_eq(out[15:8], data[7:0], "STATUS is 8 bits long");
    tb_check_eq(out[7:2], 0, "STATUS upper bits");

    // ACCESS is 46 bits; GO ends up as data bit 14, which is 0
    jtag.select(IR_ACCESS);
    data = {$urandom, $urandom};
    data[14] = 1'b0;
    jtag.scan_dr(data, 60, out);
    tb_check_eq(out[59:46], data[13:0], "ACCESS is 46 bits long");

    // Test-Logic-Reset by tms selects IDCODE again
    jtag.select(IR_BYPASS);
    jtag.reset_tlr();
    jtag.scan_dr(64'($urandom), 32, out);
    tb_check_eq(out[31:0], 32'h1534_D001, "IDCODE after five tms ones");

    // trst_n does the same
    jtag.select(IR_BYPASS);
    pulse_trst();
    jtag.scan_dr(64'($urandom), 32, out);
    tb_check_eq(out[31:0], 32'h1534_D001, "IDCODE after trst_n");
    if (execs.size() != runs_before) tb_error("an access ran without GO");
  endtask

  task automatic test_access(int count);
    int index;
    for (int i = 0; i < count; i++) begin
      lat_min = 1;
      lat_max = ($urandom_range(3, 0) == 0) ? 40 : 4;
      jtag.idle_max = $urandom_range(3, 0);
      full_access(1'($urandom), random_addr(1'b1), index);
      check_post(index);
      if (posts[index].status inside {ST_BUSY, ST_RESET})
        tb_error($sformatf("post %0d ended %s with no reset and no access in flight", index,
                           status_name(posts[index].status)));
    end
    // written values read back
    for (int i = 0; i < 8; i++) begin
      bit [11:0] addr;
      int        write_index;
      int        read_index;
      addr = random_addr(1'b0);
      full_access(1'b1, addr, write_index);
      full_access(1'b0, addr, read_index);
      check_post(write_index);
      check_post(read_index);
      tb_check_eq(posts[read_index].rdata, posts[write_index].wdata, "read after write");
    end
  endtask

  // DONE within 8 tck cycles plus n + 16 clk cycles, n the answer latency.
  // A one-bit scan captures DONE at the third rising edge of its six.
  task automatic test_done_time();
    int              index;
    bit              done;
    realtime         bound;
    realtime         captured_at;
    access_capture_t result;
    jtag.idle_max = 0;
    for (int i = 0; i < 24; i++) begin
      lat_min = $urandom_range(6, 1);
      lat_max = lat_min;
      post_access(1'($urandom), random_addr(1'b0), index);
      bound = posts[index].at + 8.0 * tck_period + real'(lat_min + 16) * CLK_PERIOD;
      repeat ($urandom_range(3, 0)) jtag.idle(1);
      do begin
        jtag.peek_done(done);
        captured_at = $realtime - 3.0 * tck_period;
        if (!done && captured_at >= bound) begin
          tb_error($sformatf("post %0d with latency %0d: DONE still 0 %0.1f ns after the post",
                             index, lat_min, captured_at - posts[index].at));
          break;
        end
      end while (!done);
      jtag.read_access(result);
      finish_post(index, result);
      check_post(index);
    end
  endtask

  task automatic test_busy();
    int              first;
    int              second;
    access_capture_t result;
    for (int i = 0; i < 6; i++) begin
      lat_min = 900;
      lat_max = 900;
      post_access(1'($urandom), random_addr(1'b0), first);
      post_access(1'($urandom), random_addr(1'b0), second);
      jtag.read_access(result);
      tb_check(!result.done, "DONE while the first access is outstanding");
      tb_check_eq(result.status, ST_BUSY, "status after a post while busy");
      posts[second].ended    = 1'b1;
      posts[second].ended_at = $realtime;
      posts[second].status   = result.status;
      lat_min = 1;
      lat_max = 4;
      jtag.wait_done(400, result);
      finish_post(first, result);
      check_post(first);
      check_post(second);
      if (result.status != ST_OK) tb_error("first access did not end OK");
    end
    // a refused post in the middle of a normal stream leaves no trace
    full_access(1'b0, random_addr(1'b0), first);
    check_post(first);
  endtask

  // Where a reset met its access: run or not yet, answered or not yet. The
  // answer is judged later from the capture, so this looks at the target.
  int outcome_count[string];

  function automatic string outcome_of(int index, bit do_por);
    exec_t e;
    int    count;
    count = exec_count(posts[index].wdata, e);
    if (count == 0) return "not run";
    if (do_por) return "run, then por_n";
    return "run before the reset";
  endfunction

  // One post, a reset of the chosen domains after a delay in clk cycles,
  // then the first access after the reset
  task automatic reset_case(bit do_trst, bit do_rst, bit do_por, int delay, int latency);
    int              index;
    int              next_index;
    access_capture_t result;
    realtime update_in;
    lat_min = latency;
    lat_max = latency;
    jtag.select(IR_ACCESS);
    fork
      post_access(1'($urandom), random_addr(1'b0), index);
      begin
        // The post leaves Update-DR two rising edges after the last bit. A
        // TAP reset starts after it, or the post itself would be lost.
        @(jtag.shift_end);
        update_in = 2.0 * tck_period;
        fork
          if (do_trst) begin
            #(update_in + real'(delay < 0 ? 0 : delay) * CLK_PERIOD);
            pulse_trst();
          end
          if (do_rst) begin
            if (update_in + real'(delay) * CLK_PERIOD > 0.0)
              #(update_in + real'(delay) * CLK_PERIOD);
            pulse_rst();
          end
          if (do_por) begin
            #(update_in + real'(delay < 0 ? 0 : delay) * CLK_PERIOD);
            pulse_por();
          end
        join
      end
    join
    lat_min = 1;
    lat_max = 4;

    if (do_rst || do_por) wait_core_ready();
    outcome_count[outcome_of(index, do_por)]++;
    if (do_trst && !do_rst && !do_por) begin
      // trst_n alone: the access in flight completes
      jtag.wait_done(200, result);
      finish_post(index, result);
      check_post(index);
      if (result.status != ST_OK)
        tb_error($sformatf("trst_n at %0d cycles: access ended %s", delay,
                           status_name(result.status)));
    end else if (do_por) begin
      // power-on reset: nothing of the access is left at the TAP
      jtag.read_access(result);
      tb_check(result.done, "DONE after por_n");
      tb_check_eq(result.status, ST_OK, "status after por_n");
      tb_check_eq(result.rdata, 0, "read data after por_n");
      check_post(index);
    end else begin
      jtag.wait_done(200, result);
      finish_post(index, result);
      check_post(index);
      // the next post before STATUS is captured is refused
      full_access(1'b0, random_addr(1'b0), next_index);
      posts[next_index].refused = 1'b1;
      check_post(next_index);
      tb_check_eq(posts[next_index].status, ST_RESET, "post before CORE_RESET is captured");
    end

    // the first access after the reset runs normally
    if (do_rst || do_por) jtag.clear_core_reset();
    full_access(1'($urandom), random_addr(1'b0), next_index);
    check_post(next_index);
    tb_check_eq(posts[next_index].status, ST_OK, "first access after the reset");
  endtask

  task automatic test_reset_sweep(bit do_trst, bit do_rst, bit do_por);
    for (int delay = -30; delay < 48; delay += (do_por ? 3 : 1)) begin
      reset_case(do_trst, do_rst, do_por, delay, (delay % 3 == 0) ? 1 : $urandom_range(12, 1));
    end
  endtask

  task automatic test_random(int rounds);
    int index;
    for (int i = 0; i < rounds; i++) begin
      case ($urandom_range(9, 0))
        0: reset_case(1'b1, 1'b0, 1'b0, $urandom_range(90, 0) - 30, $urandom_range(20, 1));
        1: reset_case(1'b0, 1'b1, 1'b0, $urandom_range(90, 0) - 30, $urandom_range(20, 1));
        2: reset_case(1'b1, 1'b1, 1'b0, $urandom_range(90, 0) - 30, $urandom_range(20, 1));
        3: reset_case(1'b0, 1'b0, 1'b1, $urandom_range(90, 0) - 30, $urandom_range(20, 1));
        default: begin
          lat_min = 1;
          lat_max = $urandom_range(30, 1);
          jtag.idle_max = $urandom_range(4, 0);
          full_access(1'($urandom), random_addr(1'b1), index);
          check_post(index);
        end
      endcase
    end
  endtask

  // ==========================================================================
  // Resets in Pause-xR
  // ==========================================================================
  // A scan is held in Pause-xR before a drawn bit while one reset is applied.
  // trst_n and por_n end the scan where it stands, so nothing is updated. A
  // core reset leaves the TAP alone, and the held scan then goes on.
  task automatic paused_post_case(string which);
    int              earlier;
    int              index;
    exec_t           e;
    access_capture_t result;

    lat_min = 1;
    lat_max = 4;
    full_access(1'b0, random_addr(1'b0), earlier);
    check_post(earlier);
    jtag.select(IR_ACCESS);
    jtag.pause_at   = $urandom_range(ACCESS_W - 1, 0);
    jtag.pause_hold = 1'b1;
    fork
      post_access(1'($urandom), random_addr(1'b0), index);
      begin
        @(jtag.pause_entered);
        repeat ($urandom_range(6, 1)) @(posedge tck);
        if (which == "rst") begin
          pulse_rst();
          wait_core_ready();
          // CORE_RESET crosses back before the update
          repeat (24) @(posedge tck);
          jtag.pause_hold = 1'b0;
        end else begin
          jtag.pause_abandon = 1'b1;
          jtag.pause_hold    = 1'b0;
          repeat (2) @(posedge tck);
          if (which == "trst") pulse_trst();
          else begin
            jtag_bus.tms <= 1'b1;
            pulse_por();
          end
        end
      end
    join
    if (which == "por") wait_core_ready();

    if (which == "rst") begin
      // the update came after the core reset, so the post is refused
      jtag.wait_done(200, result);
      finish_post(index, result);
      posts[index].refused = 1'b1;
      check_post(index);
      tb_check_eq(result.status, ST_RESET, "post updated from Pause-DR after a core reset");
      tb_check_eq(result.rdata, posts[earlier].rdata, "read data after a refused post");
      jtag.clear_core_reset();
    end else begin
      jtag.read_access(result);
      tb_check(result.done, $sformatf("DONE after %s in Pause-DR", which));
      tb_check_eq(result.status, ST_OK, $sformatf("status after %s in Pause-DR", which));
      tb_check_eq(result.rdata, (which == "por") ? 32'd0 : posts[earlier].rdata,
                  $sformatf("read data after %s in Pause-DR", which));
      if (which == "por") jtag.clear_core_reset();
    end
    wait_clk(40);
    if (which != "rst" && exec_count(posts[index].wdata, e) != 0)
      tb_error($sformatf("post abandoned in Pause-DR by %s ran", which));

    full_access(1'($urandom), random_addr(1'b0), index);
    check_post(index);
    tb_check_eq(posts[index].status, ST_OK, $sformatf("first access after %s in Pause-DR", which));
  endtask

  // STATUS captured, then a core reset while the scan waits in Pause-DR: the
  // capture saw no reset, and the next one does
  task automatic paused_status_case();
    bit [63:0] out;
    bit        core_reset;
    bit        pending;

    jtag.select(IR_STATUS);
    jtag.pause_at   = $urandom_range(STATUS_W - 1, 0);
    jtag.pause_hold = 1'b1;
    fork
      jtag.scan_dr(64'($urandom), STATUS_W, out);
      begin
        @(jtag.pause_entered);
        pulse_rst();
        wait_core_ready();
        repeat (24) @(posedge tck);
        jtag.pause_hold = 1'b0;
      end
    join
    tb_check_eq(out[1:0], 2'b00, "STATUS captured before a core reset in Pause-DR");
    jtag.read_status(core_reset, pending);
    tb_check(core_reset, "CORE_RESET after a core reset in Pause-DR");
    tb_check(!pending, "PENDING after a core reset with no access");
    jtag.clear_core_reset();
  endtask

  // trst_n while an instruction scan waits in Pause-IR selects IDCODE
  task automatic paused_ir_case();
    bit [3:0]  captured;
    bit [63:0] out;

    jtag.select(IR_BYPASS);
    jtag.pause_at   = $urandom_range(3, 0);
    jtag.pause_hold = 1'b1;
    fork
      jtag.scan_ir(IR_ACCESS, captured);
      begin
        @(jtag.pause_entered);
        repeat ($urandom_range(4, 1)) @(posedge tck);
        jtag.pause_abandon = 1'b1;
        jtag.pause_hold    = 1'b0;
        repeat (2) @(posedge tck);
        pulse_trst();
      end
    join
    jtag.scan_dr(64'($urandom), IDCODE_W, out);
    tb_check_eq(out[31:0], 32'h1534_D001, "IDCODE after trst_n in Pause-IR");
  endtask

  // Every register and reset check again with detours at three rates
  task automatic test_paths();
    int    rates[3] = '{100, 50, 20};
    string kinds[$] = '{"capture_exit1", "pause", "exit2_shift", "exit2_update",
                        "update_select"};

    foreach (rates[k]) begin
      jtag.detour_pct = rates[k];
      test_idcode_bypass();
      test_access(6);
      repeat (2) begin
        paused_post_case("trst");
        paused_post_case("rst");
        paused_post_case("por");
        paused_status_case();
        paused_ir_case();
      end
    end
    foreach (kinds[i]) begin
      tb_check(jtag.detours_taken({kinds[i], "_dr"}) > 0, {"no detour ", kinds[i], "_dr"});
      tb_check(jtag.detours_taken({kinds[i], "_ir"}) > 0, {"no detour ", kinds[i], "_ir"});
    end
  endtask

  // ==========================================================================
  // trst_n around the end of Update-DR and Capture-DR
  // ==========================================================================
  // trst_n falls at an offset from the rising edge E that ends Update-DR of
  // a post, or Capture-DR of STATUS. The offsets run in eighths of a tck
  // period from just after the edge that enters the state to a period and a
  // half after E, with extra points 50 ps to either side of E and of the
  // falling edge between. A short pulse ends before the next tck edge of
  // either kind, and a long one spans several rising edges and ends with
  // tms high. Before E the post is dropped and CORE_RESET stays set, after
  // E the post runs whole and CORE_RESET is cleared, and at E itself either
  // may happen.
  real trst_offsets[$];
  int  trst_outcomes[string];

  function automatic void make_trst_offsets();
    trst_offsets.delete();
    for (int eighth = -7; eighth <= 12; eighth++) trst_offsets.push_back(tck_period * eighth / 8.0);
    // the edge entering the state, the falling edge in it and E
    for (int edge_index = 0; edge_index < 3; edge_index++) begin
      real edge_at;
      edge_at = tck_period * (edge_index - 2) / 2.0;
      if (edge_index > 0) trst_offsets.push_back(edge_at - 0.05);
      trst_offsets.push_back(edge_at + 0.05);
    end
  endfunction

  // Time from an offset to the next tck edge of either kind, or 0 where a
  // short pulse does not fit
  function automatic real short_room(real offset);
    real half;
    real room;
    half = tck_period / 2.0;
    room = half - (offset - half * $floor(offset / half));
    return room > 0.6 ? room : 0.0;
  endfunction

  // Delays are rounded to whole picoseconds, the precision of the bench.
  function automatic real whole_ps(real ns);
    return real'(longint'(ns * 1000.0)) / 1000.0;
  endfunction

  // trst_n falls at offset from the edge one period after the call
  task automatic trst_pulse_at(real offset, bit short_pulse);
    real room;
    #(whole_ps(tck_period + offset));
    trst_n = 1'b0;
    if (short_pulse) begin
      room = short_room(offset);
      #(whole_ps(0.3 + (room - 0.6) * real'($urandom_range(1000, 0)) / 1000.0));
      trst_n = 1'b1;
    end
  endtask

  // A long pulse ends here with tms high. The driver then walks the TAP to
  // Test-Logic-Reset from wherever a short pulse left it.
  task automatic trst_end();
    if (trst_n !== 1'b1) begin
      jtag_bus.tms <= 1'b1;
      repeat ($urandom_range(3, 1)) @(posedge tck);
      @(negedge tck);
      #(real'($urandom_range(2000, 200)) / 100.0);
      trst_n = 1'b1;
    end
    jtag.forget();
    jtag.reset_tlr();
  endtask

  task automatic trst_post_case(real offset, bit short_pulse);
    int              index;
    int              count;
    exec_t           e;
    access_capture_t earlier_capture;
    access_capture_t later_capture;

    lat_min = $urandom_range(4, 1);
    lat_max = lat_min;
    jtag.read_access(earlier_capture);
    tb_check(earlier_capture.done, "DONE before a post with trst_n");
    fork
      post_access(1'($urandom), random_addr(1'b1), index, 1'b1);
      begin
        @(jtag.shift_end);
        @(posedge tck);
        trst_pulse_at(offset, short_pulse);
      end
    join
    trst_end();
    wait_clk(80);

    count = exec_count(posts[index].wdata, e);
    if (offset < 0.0 && count != 0)
      tb_error($sformatf("trst_n %0.2f ns before the end of Update-DR: the post ran", -offset));
    if (offset > 0.0 && count != 1)
      tb_error($sformatf("trst_n %0.2f ns after the end of Update-DR: the post did not run", offset));
    trst_outcomes[$sformatf("post %s", count != 0 ? "run" : "dropped")]++;

    if (count == 0) begin
      jtag.read_access(later_capture);
      tb_check(later_capture.done, "DONE after a dropped post");
      tb_check_eq(later_capture.status, earlier_capture.status, "status after a dropped post");
      tb_check_eq(later_capture.rdata, earlier_capture.rdata, "read data after a dropped post");
    end else begin
      jtag.wait_done(200, later_capture);
      finish_post(index, later_capture);
    end
    check_post(index);
  endtask

  task automatic trst_status_case(real offset, bit short_pulse);
    bit        core_reset;
    bit        pending;
    bit [63:0] out;

    pulse_rst();
    wait_core_ready();
    repeat (24) @(posedge tck);
    jtag.select(IR_STATUS);
    jtag.pause_at   = 0;
    jtag.pause_hold = 1'b1;
    fork
      jtag.scan_dr(64'($urandom), STATUS_W, out);
      begin
        @(jtag.pause_entered);
        repeat (2) @(posedge tck);
        jtag.pause_abandon = 1'b1;
        jtag.pause_hold    = 1'b0;
      end
      begin
        wait (u_tap.tap_state_q == 4'h6);
        trst_pulse_at(offset, short_pulse);
      end
    join
    trst_end();

    jtag.read_status(core_reset, pending);
    if (offset < 0.0 && !core_reset)
      tb_error($sformatf("trst_n %0.2f ns before the end of Capture-DR: CORE_RESET cleared", -offset));
    if (offset > 0.0 && core_reset)
      tb_error($sformatf("trst_n %0.2f ns after the end of Capture-DR: CORE_RESET kept", offset));
    trst_outcomes[$sformatf("CORE_RESET %s", core_reset ? "kept" : "cleared")]++;
    tb_check(!pending, "PENDING with no access");
  endtask

  task automatic test_trst_update();
    int              index;
    bit              done;
    access_capture_t result;

    make_trst_offsets();
    foreach (trst_offsets[i]) begin
      trst_post_case(trst_offsets[i], 1'b0);
      if (short_room(trst_offsets[i]) > 0.0) trst_post_case(trst_offsets[i], 1'b1);
    end
    foreach (trst_offsets[i]) begin
      trst_status_case(trst_offsets[i], 1'b0);
      if (short_room(trst_offsets[i]) > 0.0) trst_status_case(trst_offsets[i], 1'b1);
    end
    jtag.clear_core_reset();

    // The capture at the second rising edge after the post sees it pending
    for (int i = 0; i < 8; i++) begin
      lat_min = 1;
      lat_max = 4;
      post_access(1'($urandom), random_addr(1'b0), index, 1'b1);
      jtag.peek_done(done);
      tb_check(!done, "DONE in the first capture after a post");
      jtag.wait_done(200, result);
      finish_post(index, result);
      check_post(index);
    end
    foreach (trst_outcomes[key]) tb_note($sformatf("trst_n near the update: %s, %0d times", key,
                                                  trst_outcomes[key]));
  endtask

  // ==========================================================================
  // STATUS captures while the core-reset flag crosses
  // ==========================================================================
  // Two STATUS scans start a drawn number of tck cycles after a core reset,
  // so that over the sweep the clear of a capture meets the flag at every
  // edge. Every reset must be reported by one of the scans or by the scan
  // after the flag has returned, and the checker holds CORE_RESET set past
  // a clear that meets the flag.
  int clear_with_flag;

  always @(posedge tck) begin
    if (u_tap_cdc.status_capture === 1'b1 && u_tap_cdc.tap_flag_seen_q === 1'b1)
      clear_with_flag++;
  end

  task automatic test_status_flag();
    bit core_reset;
    bit pending;
    bit reported;

    for (int delay = 0; delay < 48; delay++) begin
      jtag.clear_core_reset();
      jtag.select(IR_STATUS);
      reported = 1'b0;
      fork
        pulse_rst();
        begin
          repeat (delay / 2) @(posedge tck);
          #(whole_ps(tck_period * (delay % 2) / 2.0));
          repeat (2) begin
            jtag.read_status(core_reset, pending);
            reported |= core_reset;
          end
        end
      join
      wait_core_ready();
      repeat (24) @(posedge tck);
      jtag.read_status(core_reset, pending);
      reported |= core_reset;
      tb_check(reported, $sformatf("core reset %0d tck cycles before STATUS never reported",
                                   delay / 2));
    end
    jtag.clear_core_reset();
    tb_note($sformatf("STATUS clears that met the flag: %0d", clear_with_flag));

    // posts run normally after the sweep
    repeat (2) begin
      int index;
      full_access(1'($urandom), random_addr(1'b0), index);
      check_post(index);
      tb_check_eq(posts[index].status, ST_OK, "access after the STATUS sweep");
    end
    tb_check(clear_with_flag > 0, "no STATUS clear met the core-reset flag");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  // The resets fall 1 ns after time 0, so that a design started from random
  // register values sees a falling edge on its asynchronous resets.
  initial begin
    por_n  = 1'b1;
    rst_n  = 1'b1;
    trst_n = 1'b1;
    #1.0;
    por_n  = 1'b0;
    rst_n  = 1'b0;
    trst_n = 1'b0;
  end

  initial begin
    string name;
    jtag = new(jtag_bus);
    if (!$value$plusargs("TEST=%s", name)) name = "tap_access";
    test_name = name;

    wait_clk(6);
    #(real'($urandom_range(1400, 100)) / 100.0);
    por_n  = 1'b1;
    rst_n  = 1'b1;
    trst_n = 1'b1;
    wait_clk(12);
    armed = 1'b1;
    tb_note($sformatf("tck period %0.2f ns", tck_period));

    // after power-on CORE_RESET is set and refuses the first post
    begin
      int index;
      full_access(1'b0, random_addr(1'b0), index);
      posts[index].refused = 1'b1;
      check_post(index);
      tb_check_eq(posts[index].status, ST_RESET, "post before CORE_RESET is captured");
      jtag.clear_core_reset();
    end

    case (name)
      "tap_idcode_bypass":   test_idcode_bypass();
      "tap_access":          test_access(60);
      "tap_done_time":       test_done_time();
      "tap_busy":            test_busy();
      "tap_trst_mid":        test_reset_sweep(1'b1, 1'b0, 1'b0);
      "tap_core_reset_mid":  test_reset_sweep(1'b0, 1'b1, 1'b0);
      "tap_both_reset_mid":  test_reset_sweep(1'b1, 1'b1, 1'b0);
      "tap_por_mid":         test_reset_sweep(1'b0, 1'b0, 1'b1);
      "tap_random":          test_random(60);
      "tap_paths":           test_paths();
      "tap_trst_update":     test_trst_update();
      "tap_status_flag":     test_status_flag();
      default:               tb_error($sformatf("no test named %s", name));
    endcase

    wait_clk(200);
    foreach (posts[i]) check_post(i);
    check_execs();
    if (name != "tap_idcode_bypass" && posts.size() < 2) tb_error("fewer than two posts were made");

    foreach (outcome_count[key]) tb_note($sformatf("reset met its access: %s, %0d times", key,
                                                  outcome_count[key]));
    foreach (status_count[key]) tb_note($sformatf("posts ended %s: %0d", key, status_count[key]));
    tb_note({"TAP detours:", jtag.detour_summary()});
    if (errors == 0) begin
      $display("TEST %s PASSED (%0d posts, %0d accesses run)", name, posts.size(),
               execs.size());
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", name, errors);
      $fatal(1, "TEST %s FAILED", name);
    end
  end

endmodule
