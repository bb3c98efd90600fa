// ============================================================================
// tb.sv : in-field engine unit testbench
// ============================================================================
`timescale 1ns / 1ps

/* verilator lint_off BLKSEQ */
module tb;

`include "sm_defs.vh"
`include "sm_config.vh"

  localparam int  S      = SM_SLOTS;
  localparam int  R      = SM_ROMS;
  localparam int  C      = SM_CANDS;
  localparam real PERIOD = 15.625;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                  clk;
  logic                  rst_n;
  logic                  reg_valid;
  logic                  reg_write;
  logic [11:0]           reg_addr;
  logic [31:0]           reg_wdata;
  logic [3:0]            reg_strb;
  wire                   reg_ready;
  wire                   reg_rvalid;
  wire  [31:0]           reg_rdata;
  wire                   reg_err;
  logic                  march_busy;
  logic                  testmode_en;
  logic                  repair_loading;
  logic                  repair_busy;
  logic                  log_en;
  logic                  fifo_clr;
  logic [7:0]            budget;
  logic [S*4-1:0]        slot_weight;
  logic [S-1:0]          slot_enable;
  logic [R-1:0]          rom_te_slots;
  logic [R-1:0]          rom_enable;
  logic [R*4-1:0]        rom_weight;
  wire                   sess_req;
  wire  [4:0]            sess_slot;
  logic                  sess_grant;
  logic                  sess_qtimed;
  logic                  sess_hold;
  wire                   word_idle;
  wire                   sess_done;
  wire  [C-1:0]          dir_req;
  wire  [2:0]            dir_op;
  wire                   dir_port;
  wire  [13:0]           dir_addr;
  wire  [71:0]           dir_wdata;
  wire  [8:0]            dir_be;
  wire  [C-1:0]          dir_ready;
  wire  [C-1:0]          dir_rvalid;
  wire  [C*72-1:0]       dir_rdata;
  wire  [R-1:0]          rom_sig_init;
  wire  [R-1:0]          rom_sig_cmp;
  wire  [R-1:0]          sig_done;
  wire  [R-1:0]          sig_fail;
  wire                   rec_valid;
  wire  [45:0]           rec_data;
  logic                  rec_ready;
  wire                   busy;
  wire                   te_start;
  wire  [R-1:0]          rom_qtimed;
  wire                   done_event;
  wire                   fail_event;
  wire                   alarm;
  logic [C-1:0]          transparent;

  // scheduler answers, from the model or from the scheduler's own slot
  bit                    slot_on = 1'b0;
  wire                   slot_grant;
  wire                   slot_qtimed;
  wire                   slot_hold;
  wire  [C-1:0]          slot_transparent;
  wire                   dut_grant       = slot_on ? slot_grant : sess_grant;
  wire                   dut_qtimed      = slot_on ? slot_qtimed : sess_qtimed;
  wire                   dut_hold        = slot_on ? slot_hold : sess_hold;
  wire  [C-1:0]          dut_transparent = slot_on ? slot_transparent : transparent;

  sm_tb_clock #(
      .PERIOD    (PERIOD),
      .MAX_CYCLES(4_000_000)
  ) u_clock (
      .clk  (clk),
      .cycle()
  );

  sm_tengine u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_valid     (reg_valid),
      .reg_write     (reg_write),
      .reg_addr      (reg_addr),
      .reg_wdata     (reg_wdata),
      .reg_strb      (reg_strb),
      .reg_ready     (reg_ready),
      .reg_rvalid    (reg_rvalid),
      .reg_rdata     (reg_rdata),
      .reg_err       (reg_err),
      .march_busy    (march_busy),
      .testmode_en   (testmode_en),
      .repair_loading(repair_loading),
      .repair_busy   (repair_busy),
      .log_en        (log_en),
      .fifo_clr      (fifo_clr),
      .budget        (budget),
      .slot_weight   (slot_weight),
      .slot_enable   (slot_enable),
      .rom_te_slots  (rom_te_slots),
      .rom_enable    (rom_enable),
      .rom_weight    (rom_weight),
      .sess_req      (sess_req),
      .sess_slot     (sess_slot),
      .sess_grant    (dut_grant),
      .sess_qtimed   (dut_qtimed),
      .sess_hold     (dut_hold),
      .word_idle     (word_idle),
      .sess_done     (sess_done),
      .dir_req       (dir_req),
      .dir_op        (dir_op),
      .dir_port      (dir_port),
      .dir_addr      (dir_addr),
      .dir_wdata     (dir_wdata),
      .dir_be        (dir_be),
      .dir_ready     (dir_ready),
      .dir_rvalid    (dir_rvalid),
      .dir_rdata     (dir_rdata),
      .rom_sig_init  (rom_sig_init),
      .rom_sig_cmp   (rom_sig_cmp),
      .sig_done      (sig_done),
      .sig_fail      (sig_fail),
      .rec_valid     (rec_valid),
      .rec_data      (rec_data),
      .rec_ready     (rec_ready),
      .busy          (busy),
      .te_start      (te_start),
      .rom_qtimed    (rom_qtimed),
      .done_event    (done_event),
      .fail_event    (fail_event),
      .alarm         (alarm)
  );

  te_collar_model #(.SLOTS(S)) u_collar (
      .clk        (clk),
      .rst_n      (rst_n),
      .dir_req    (dir_req[S-1:0]),
      .dir_op     (dir_op),
      .dir_port   (dir_port),
      .dir_addr   (dir_addr),
      .dir_wdata  (dir_wdata),
      .dir_be     (dir_be),
      .dir_ready  (dir_ready[S-1:0]),
      .dir_rvalid (dir_rvalid[S-1:0]),
      .dir_rdata  (dir_rdata[S*72-1:0]),
      .transparent(dut_transparent[S-1:0])
  );

  te_rom_model #(.ROMS(R)) u_rom (
      .clk        (clk),
      .rst_n      (rst_n),
      .dir_req    (dir_req[C-1:S]),
      .dir_op     (dir_op),
      .dir_addr   (dir_addr),
      .dir_ready  (dir_ready[C-1:S]),
      .dir_rvalid (dir_rvalid[C-1:S]),
      .dir_rdata  (dir_rdata[C*72-1:S*72]),
      .transparent(dut_transparent[C-1:S]),
      .sig_init   (rom_sig_init),
      .sig_cmp    (rom_sig_cmp),
      .sig_done   (sig_done),
      .sig_fail   (sig_fail),
      .any_take   ((dir_req & dir_ready) != '0),
      .run_start  (te_start),
      .grant      (dut_grant),
      .hold       (dut_hold)
  );

  // ==========================================================================
  // Errors and counters
  // ==========================================================================
  int     errors;
  longint cycle;
  int     done_events;
  int     fail_events;
  int     sess_dones;
  int     start_pulses;
  int     rom_timeouts [R];
  logic [45:0] records [$];

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 30) $display("ERROR %0t: %s", $time, msg);
  endfunction

  // ==========================================================================
  // Scheduler model
  // ==========================================================================
  localparam int SCH_IDLE     = 0;
  localparam int SCH_WAIT     = 1;
  localparam int SCH_LIVE     = 2;
  localparam int SCH_HOLD     = 3;
  localparam int SCH_RELEASED = 4;
  localparam int SCH_DONE     = 5;
  localparam int SCH_TIMED    = 6;
  localparam int SCH_TIMED2   = 7;

  int          grant_delay_min;
  int          grant_delay_max;
  logic [C-1:0] qtimeout_mask;
  int          hold_permille;
  bit          hold_now;         // raise the hold at the next edge in a live session
  int          release_min;      // cycles without the grant after a hold's release, less 1
  int          release_max;
  int          sch_state;
  int          sch_count;
  int          sch_slot;
  longint      hold_start;
  int          holds;
  int          hold_worst;
  int          slot_order [$];   // memories in the order they were requested

  always @(posedge clk) begin
    if (!rst_n) begin
      sess_grant  <= 1'b0;
      sess_qtimed <= 1'b0;
      sess_hold   <= 1'b0;
      transparent <= '0;
      sch_state    = SCH_IDLE;
    end else if (slot_on) begin
      if (sess_done) sess_dones++;
      sess_grant  <= 1'b0;
      sess_qtimed <= 1'b0;
      sess_hold   <= 1'b0;
      transparent <= '0;
      sch_state    = SCH_IDLE;
    end else begin
      sess_qtimed <= 1'b0;
      if (sess_done) sess_dones++;

      if (sch_state != SCH_IDLE && sch_state != SCH_DONE && sch_state != SCH_TIMED2
          && sess_req && int'(sess_slot) != sch_slot)
        fail($sformatf("session slot changed from %0d to %0d", sch_slot, sess_slot));

      if ((sch_state == SCH_LIVE || sch_state == SCH_HOLD || sch_state == SCH_RELEASED
           || sch_state == SCH_WAIT) && sess_done) begin
        sess_grant  <= 1'b0;
        sess_hold   <= 1'b0;
        transparent <= '0;
        sch_state    = SCH_DONE;
      end else begin
        case (sch_state)
          SCH_IDLE: begin
            if (sess_done) fail("session done without a request");
            if (sess_req) begin
              sch_slot  = int'(sess_slot);
              sch_count = $urandom_range(grant_delay_min, grant_delay_max);
              slot_order.push_back(sch_slot);
              sch_state = SCH_WAIT;
            end
          end

          SCH_WAIT: begin
            if (!sess_req) fail("request fell before its grant");
            sch_count--;
            if (sch_count <= 0) begin
              if (qtimeout_mask[sch_slot]) begin
                sess_qtimed <= 1'b1;
                sch_state    = SCH_TIMED;
              end else begin
                sess_grant             <= 1'b1;
                transparent[sch_slot]  <= 1'b1;
                sch_state               = SCH_LIVE;
              end
            end
          end

          SCH_LIVE: begin
            if (hold_now || (hold_permille > 0 && $urandom_range(0, 999) < hold_permille)) begin
              hold_now   = 1'b0;
              sess_hold <= 1'b1;
              hold_start = cycle;
              sch_state  = SCH_HOLD;
            end
          end

          // tokens are released once the word in flight has finished
          SCH_HOLD: begin
            if (sess_hold && word_idle) begin
              if (cycle - hold_start > hold_worst) hold_worst = int'(cycle - hold_start);
              if (cycle - hold_start > 4 * u_collar.share_w + 16)
                fail($sformatf("word idle %0d cycles after the hold", cycle - hold_start));
              sess_grant <= 1'b0;
              sch_count   = $urandom_range(release_min, release_max);
              holds++;
              sch_state   = SCH_RELEASED;
            end
          end

          SCH_RELEASED: begin
            if ((dir_req & dir_ready) != '0) fail("take while the tokens are released");
            sch_count--;
            if (sch_count < 0) begin
              sess_grant <= 1'b1;
              sess_hold  <= 1'b0;
              sch_state   = SCH_LIVE;
            end
          end

          SCH_DONE: begin
            if (sess_req) fail("request still high after the done pulse");
            sch_state = SCH_IDLE;
          end

          SCH_TIMED: sch_state = SCH_TIMED2;

          SCH_TIMED2: begin
            if (sess_req) fail("request still high after the quiesce timeout");
            if (sess_done) fail("done pulse after a quiesce timeout");
            sch_state = SCH_IDLE;
          end

          default: sch_state = SCH_IDLE;
        endcase
      end
    end
  end

  // ==========================================================================
  // Scheduler slot, token keeper, owners and power manager
  // ==========================================================================
  // With slot_on the engine is answered by the scheduler's in-field slot and
  // token keeper instead of the model above. The owners acknowledge a
  // quiesce request ack_delay cycles after it rises and drop the
  // acknowledgement in the cycle after it falls. The power manager grants a
  // request pm_delay cycles after it rises.
  int           ack_delay = 3;
  int           pm_delay  = 6;
  logic [C-1:0] slot_ack;
  logic         pm_grant;
  int           req_age [C];
  int           pm_age;
  wire  [C-1:0] slot_quiesce_req;
  /* verilator lint_off UNUSEDSIGNAL */
  wire  [C-1:0] slot_quiesce_mode;
  wire  [C-1:0] slot_test;
  wire  [C-1:0] slot_tm_qtimed;
  wire          slot_waiting;
  wire          slot_held;
  wire  [7:0]   slot_held_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire          slot_tok_active;
  wire          slot_tok_want;
  wire  [7:0]   slot_tok_count;
  wire          slot_granted;
  wire          pwr_req;
  wire  [7:0]   pwr_req_count;
  wire          pwr_rel;
  wire  [7:0]   pwr_rel_count;

  sm_sched_slot u_slot (
      .clk             (clk),
      .rst_n           (rst_n),
      .hold_limit      (24'd0),
      .qtimeout        (16'd200),
      .slot_weight     ({rom_weight, slot_weight}),
      .testmode_en     (1'b0),
      .testmode_slot   (5'd0),
      .march_idle      (1'b1),
      .quiesce_ack     (slot_ack),
      .te_busy         (busy && slot_on),
      .te_sess_req     (sess_req && slot_on),
      .te_sess_slot    (sess_slot),
      .te_sess_done    (sess_done),
      .te_word_idle    (word_idle),
      .tok_granted     (slot_granted),
      .te_tok_active   (slot_tok_active),
      .te_tok_want     (slot_tok_want),
      .te_tok_count    (slot_tok_count),
      .te_grant        (slot_grant),
      .te_qtimed       (slot_qtimed),
      .te_hold         (slot_hold),
      .quiesce_req     (slot_quiesce_req),
      .quiesce_mode    (slot_quiesce_mode),
      .slot_test       (slot_test),
      .slot_transparent(slot_transparent),
      .tm_qtimed       (slot_tm_qtimed)
  );

  sm_token u_token (
      .clk          (clk),
      .por_n        (rst_n),
      .want         (slot_tok_want),
      .want_count   (slot_tok_count),
      .granted      (slot_granted),
      .waiting      (slot_waiting),
      .held         (slot_held),
      .held_count   (slot_held_count),
      .pwr_req      (pwr_req),
      .pwr_req_count(pwr_req_count),
      .pwr_grant    (pm_grant),
      .pwr_rel      (pwr_rel),
      .pwr_rel_count(pwr_rel_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_ack <= '0;
      pm_grant <= 1'b0;
      pm_age    = 0;
      foreach (req_age[m]) req_age[m] = 0;
    end else begin
      for (int m = 0; m < C; m++) begin
        if (slot_quiesce_req[m]) begin
          req_age[m]++;
          if (req_age[m] >= ack_delay) slot_ack[m] <= 1'b1;
        end else begin
          req_age[m] = 0;
          slot_ack[m] <= 1'b0;
        end
      end
      pm_grant <= 1'b0;
      if (pwr_req && !pm_grant) begin
        pm_age++;
        if (pm_age >= pm_delay) begin
          pm_grant <= 1'b1;
          pm_age    = 0;
        end
      end
    end
  end

  // ==========================================================================
  // Fail FIFO side and events
  // ==========================================================================
  int rec_pct;
  int last_arm_slot = -1;
  int last_arm_addr = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_ready <= 1'b0;
    end else begin
      if (rec_valid && rec_ready) records.push_back(rec_data);
      // Records wait only for their own word's RESTORE, and the next word
      // never starts while the previous word's record waits.
      if (rec_valid) begin
        automatic int rec_slot = int'(rec_data[25:22]);
        automatic int rec_addr = int'(rec_data[13:0]);
        if (u_collar.next_addr[rec_slot] <= rec_addr)
          fail($sformatf("record of slot %0d word %0d offered before its RESTORE", rec_slot, rec_addr));
        if ((dir_req & dir_ready) != '0 && dir_op == SM_DOP_ARM && rec_slot == last_arm_slot
            && rec_addr == last_arm_addr)
          fail($sformatf("word started while the record of slot %0d word %0d waits", rec_slot,
                         rec_addr));
      end
      if ((dir_req & dir_ready) != '0 && dir_op == SM_DOP_ARM) begin
        for (int s = 0; s < S; s++) if (dir_req[s]) last_arm_slot = s;
        last_arm_addr = int'(dir_addr);
      end
      if (done_event) done_events++;
      if (fail_event) fail_events++;
      if (fail_event && !busy) fail("TE_FAIL event after the run ended");
      if (te_start) start_pulses++;
      for (int r = 0; r < R; r++) if (rom_qtimed[r]) rom_timeouts[r]++;
      rec_ready <= ($urandom_range(0, 99) < rec_pct);
      cycle++;
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================
  task automatic reg_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    @(negedge clk);
    reg_valid = 1'b1;
    reg_write = write;
    reg_addr  = addr;
    reg_wdata = data;
    reg_strb  = strb;
    @(negedge clk);
    reg_valid = 1'b0;
    reg_write = 1'b0;
    if (!reg_rvalid) fail($sformatf("no response to the access at %h", addr));
    if (!reg_ready) fail("target not ready");
    rdata = reg_rdata;
    err   = reg_err;
  endtask

  function automatic string hex(input logic [31:0] value);
    return $sformatf("%h", value);
  endfunction

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit          err;
    reg_access(1'b1, addr, data, 4'hF, rdata, err);
    if (err) fail($sformatf("write of %h to %h refused", data, addr));
  endtask

  task automatic write_err(input logic [11:0] addr, input logic [31:0] data, input bit expect_err,
                           input string what, input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit          err;
    reg_access(1'b1, addr, data, strb, rdata, err);
    if (err !== expect_err) fail($sformatf("%s: PSLVERR %0b, expected %0b", what, err, expect_err));
    if (rdata !== 32'd0) fail($sformatf("%s: write returned data %h", what, rdata));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] value);
    bit err;
    reg_access(1'b0, addr, 32'd0, 4'h0, value, err);
    if (err) fail($sformatf("read of %h refused", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] got;
    read_reg(addr, got);
    if (got !== value) fail($sformatf("%s: read %h, expected %h", what, got, value));
  endtask

  // ==========================================================================
  // Expected results from the specification
  // ==========================================================================
  typedef struct {
    int          slot;
    int          addr;
    int          port;
    int          low_bit;
    bit          multi;
  } mismatch_t;

  // TE_CTRL.PORT of a run, and the port of a word
  int run_port;

  function automatic int word_port(input int slot, input int addr);
    if (sm_cfg_two_port(slot) == 0) return 0;
    if (run_port == 1) return 1;
    if (run_port == 2) return addr % 2;
    return 0;
  endfunction

  // every stuck bit inside the width differs in CHECK, which expects ~v
  function automatic void expected_mismatches(input logic [S-1:0] slots, input logic [S-1:0] timed,
                                              output mismatch_t list[$]);
    list.delete();
    for (int s = 0; s < S; s++) begin
      if (!slots[s] || timed[s]) continue;
      for (int a = 0; a < sm_cfg_words(s); a++) begin
        int low;
        int count;
        low   = 100;
        count = 0;
        foreach (u_collar.faults[k]) begin
          if (u_collar.faults[k].slot == s && u_collar.faults[k].addr == a
              && u_collar.faults[k].bit_index < sm_cfg_width(s)) begin
            count++;
            if (u_collar.faults[k].bit_index < low) low = u_collar.faults[k].bit_index;
          end
        end
        if (count > 0) begin
          mismatch_t m;
          m.slot    = s;
          m.addr    = a;
          m.port    = word_port(s, a);
          m.low_bit = low;
          m.multi   = (count > 1);
          list.push_back(m);
        end
      end
    end
  endfunction

  function automatic logic [45:0] record_of(input mismatch_t m);
    logic [31:0] word0;
    logic [13:0] word1;
    word0 = {1'b1, 1'(m.port), 4'd15, 4'(m.slot), m.multi, 7'(m.low_bit), 14'(m.addr)};
    word1 = {11'd0, 3'd2};
    return {word1, word0};
  endfunction

  // ==========================================================================
  // Run helpers
  // ==========================================================================
  int done_before;
  int fail_before;
  int sess_before;

  task automatic prepare(input int port, input int n, input int w, input int ready_pct);
    run_port              = port;
    u_collar.run_port     = port;
    u_collar.share_n      = n;
    u_collar.share_w      = w;
    u_collar.ready_pct    = ready_pct;
    u_collar.new_run();
    records.delete();
    slot_order.delete();
    done_before = done_events;
    fail_before = fail_events;
    sess_before = sess_dones;
    write_ok(SM_REG_TE_SHARE, {6'd0, 10'(w), 11'd0, 5'(n)});
  endtask

  task automatic start(input logic [S-1:0] slots, input int port);
    write_ok(SM_REG_TE_SLOTS, {16'd0, slots});
    write_ok(SM_REG_TE_CTRL, 32'(port << 4) | 32'd1);
  endtask

  task automatic wait_idle(input longint limit, input string what);
    logic [31:0] status;
    longint      start_cycle;
    start_cycle = cycle;
    do begin
      repeat (50) @(negedge clk);
      read_reg(SM_REG_TE_STATUS, status);
    end while (status[0] && cycle - start_cycle < limit);
    if (status[0]) fail($sformatf("%s: still busy after %0d cycles", what, limit));
    repeat (5) @(negedge clk);
  endtask

  // checks of a finished run against the specification
  task automatic check_run(input logic [S-1:0] slots, input logic [S-1:0] timed, input bit logged,
                           input bit aborted, input string what);
    mismatch_t   list [$];
    logic [S-1:0] failed;
    logic [31:0] first;
    logic [31:0] status;
    int          last;

    expected_mismatches(slots, timed, list);
    failed = '0;
    foreach (list[k]) failed[list[k].slot] = 1'b1;
    first = 32'd0;
    if (list.size() > 0)
      first = {1'b1, 5'd0, 1'(list[0].port), 4'(list[0].slot), 7'(list[0].low_bit), 14'(list[0].addr)};
    last = -1;
    foreach (slot_order[k]) last = slot_order[k];

    if (!aborted) begin
      read_reg(SM_REG_TE_STATUS, status);
      if (status[4:0] !== {1'b0, 1'b0, (list.size() > 0), 1'b1, 1'b0})
        fail($sformatf("%s: TE_STATUS %h", what, status));
      if (last >= 0 && status[11:8] !== 4'(last))
        fail($sformatf("%s: TE_STATUS.SLOT %0d, last memory %0d", what, status[11:8], last));
      expect_reg(SM_REG_TE_FAIL, {16'd0, failed}, {what, ": TE_FAIL"});
      expect_reg(SM_REG_TE_FAIL_ADDR, first, {what, ": TE_FAIL_ADDR"});
      expect_reg(SM_REG_TE_QTIMED, {16'd0, timed}, {what, ": TE_QTIMED"});
      if (fail_events - fail_before != list.size())
        fail($sformatf("%s: %0d TE_FAIL events, %0d mismatches", what, fail_events - fail_before,
                       list.size()));
      if (alarm !== (failed != '0)) fail($sformatf("%s: alarm %0b", what, alarm));
      if (logged) begin
        if (records.size() != list.size())
          fail($sformatf("%s: %0d records, expected %0d", what, records.size(), list.size()));
        foreach (list[k]) begin
          if (k < records.size() && records[k] !== record_of(list[k]))
            fail($sformatf("%s: record %0d is %h, expected %h", what, k, records[k],
                           record_of(list[k])));
        end
      end else if (records.size() != 0) begin
        fail($sformatf("%s: %0d records with LOG_EN clear", what, records.size()));
      end
      for (int s = 0; s < S; s++) begin
        int expect_words;
        expect_words = (slots[s] && !timed[s]) ? sm_cfg_words(s) : 0;
        if (u_collar.words_done[s] != expect_words)
          fail($sformatf("%s: slot %0d tested %0d words, expected %0d", what, s,
                         u_collar.words_done[s], expect_words));
      end
    end else begin
      read_reg(SM_REG_TE_STATUS, status);
      if (status[4:0] !== {1'b0, 1'b1, 1'b0, 1'b1, 1'b0})
        fail($sformatf("%s: TE_STATUS %h after ABORT", what, status));
    end
    if (done_events - done_before != 1)
      fail($sformatf("%s: %0d TE_DONE events", what, done_events - done_before));
    if (sess_req || busy || dir_req != '0) fail($sformatf("%s: engine not idle", what));
    for (int s = 0; s < S; s++) u_collar.check_intact(s);
  endtask

  // ==========================================================================
  // Share window alone
  // ==========================================================================
  // A second share window is driven from power-on without a clear, which the
  // engine never does, so its rule is also checked from the reset state.
  logic                   alone_clear = 1'b0;
  logic [SM_TE_N_W-1:0]   alone_n     = '0;
  logic [SM_TE_WIN_W-1:0] alone_w     = '0;
  logic                   alone_take  = 1'b0;
  wire                    alone_allow;

  sm_te_share u_share_alone (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (alone_clear),
      .share_n(alone_n),
      .share_w(alone_w),
      .take   (alone_take),
      .allow  (alone_allow)
  );

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "tests.svh"
  `include "tests_rom.svh"

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "basic";
    errors          = 0;
    cycle           = 0;
    done_events     = 0;
    fail_events     = 0;
    sess_dones      = 0;
    start_pulses    = 0;
    foreach (rom_timeouts[r]) rom_timeouts[r] = 0;
    grant_delay_min = 1;
    grant_delay_max = 8;
    qtimeout_mask   = '0;
    hold_permille   = 0;
    hold_now        = 1'b0;
    release_min     = 0;
    release_max     = 30;
    holds           = 0;
    hold_worst      = 0;
    rec_pct         = 100;
    run_port        = 0;
    reg_valid       = 1'b0;
    reg_write       = 1'b0;
    reg_addr        = '0;
    reg_wdata       = '0;
    reg_strb        = '0;
    march_busy      = 1'b0;
    testmode_en     = 1'b0;
    repair_loading  = 1'b0;
    repair_busy     = 1'b0;
    log_en          = 1'b1;
    fifo_clr        = 1'b0;
    budget          = 8'd16;
    slot_enable     = '1;
    rom_te_slots    = '0;
    rom_enable      = '1;
    for (int r = 0; r < R; r++) rom_weight[r*4+:4] = 4'(1 + r % 3);
    for (int s = 0; s < S; s++) slot_weight[s*4+:4] = 4'(1 + s % 3);
    u_clock.pulse_low(rst_n, 4);
    repeat (2) @(negedge clk);

    run_test(name);

    errors += u_collar.errors;
    if (errors == 0) $display("TEST %s PASSED", name);
    else $display("TEST %s FAILED (%0d errors)", name, errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    if (errors != 0) $fatal(1, "test failed");
    $finish;
  end

endmodule
