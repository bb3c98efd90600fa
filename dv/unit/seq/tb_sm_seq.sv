// ============================================================================
// tb_sm_seq.sv : unit testbench of the pattern engine
// ============================================================================

module tb;

`include "sm_defs.vh"
`include "sm_config.vh"

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================
  localparam int MAX_SESS = 8;
  localparam int MAX_LEAD = 32;
  localparam int ELEM_BUDGET = 8;
  localparam int SESS_BUDGET = 32;
  localparam int RING_RECENT = 48;

  logic                   clk;
  longint                 cycle;
  logic                   rst_n = 1'b0;

  logic                   cmd_start = 1'b0;
  logic                   cmd_abort = 1'b0;
  logic [SM_BG_KINDS-1:0] bg_sel = 5'b00001;
  logic [15:0]            loops = 16'd1;
  logic [SM_ADDR_W-1:0]   addr_lo = '0;
  logic [SM_ADDR_W-1:0]   addr_hi = '1;
  logic [23:0]            pause_len = '0;
  logic [1:0]             port_mode = SM_PORTM_ELEM;
  logic [SM_ELEM_W-1:0]   prog_idx;
  logic [31:0]            prog_elem;
  logic [SM_ELEM_W:0]     prog_count = 5'd1;
  logic                   loop_begin;
  logic                   sess_valid = 1'b0;
  logic [SM_CANDS-1:0]    sess_mask = '0;
  logic                   sess_rom = 1'b0;
  logic [SM_WORDS_W-1:0]  sess_words = '0;
  logic [SM_BIT_W-1:0]    sess_width = '0;
  logic [SM_FOLD_W-1:0]   sess_fold = '0;
  logic                   sess_two_port = 1'b0;
  logic                   sess_ack;
  logic                   sess_done;
  logic                   loop_done = 1'b0;
  logic                   issue_ok = 1'b0;
  logic                   hold = 1'b0;
  logic                   idle;
  logic                   work;
  logic                   bus_valid;
  logic [1:0]             bus_op;
  logic [SM_ADDR_W-1:0]   bus_addr;
  logic                   bus_mirror;
  logic                   bus_complement;
  logic [SM_BGK_W-1:0]    bus_bg_kind;
  logic [SM_BGIDX_W-1:0]  bus_bg_idx;
  logic                   bus_pol;
  logic                   bus_port;
  logic [SM_TAG_W-1:0]    bus_tag;
  logic [SM_TAG_W-1:0]    issue_tag;
  logic [SM_TAG_W-1:0]    ring_tag = '0;
  logic [SM_RING_W-1:0]   ring_data;
  logic                   busy;
  logic                   run_end;
  logic                   aborted;
  logic                   sess_active;
  logic [31:0]            sess_cycles;
  logic [31:0]            run_cycles;
  logic [15:0]            sess_count;
  logic [SM_ROMS-1:0]     rom_sig_init;
  logic [SM_ROMS-1:0]     rom_sig_cmp;

  logic [31:0]            prog_store[SM_ELEMS];

  assign prog_elem = prog_store[prog_idx];

  sm_tb_clock #(.MAX_CYCLES(5_000_000)) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  sm_seq u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_start  (cmd_start),
      .cmd_abort  (cmd_abort),
      .bg_sel     (bg_sel),
      .loops      (loops),
      .addr_lo    (addr_lo),
      .addr_hi    (addr_hi),
      .pause_len  (pause_len),
      .port_mode  (port_mode),
      .prog_idx   (prog_idx),
      .prog_elem  (prog_elem),
      .prog_count (prog_count),
      .loop_begin (loop_begin),
      .sess_valid (sess_valid),
      .sess_mask  (sess_mask),
      .sess_rom   (sess_rom),
      .sess_words (sess_words),
      .sess_width (sess_width),
      .sess_fold  (sess_fold),
      .sess_two_port(sess_two_port),
      .sess_ack   (sess_ack),
      .sess_done  (sess_done),
      .loop_done  (loop_done),
      .issue_ok   (issue_ok),
      .hold       (hold),
      .idle       (idle),
      .work       (work),
      .bus_valid  (bus_valid),
      .bus_op     (bus_op),
      .bus_addr   (bus_addr),
      .bus_mirror (bus_mirror),
      .bus_complement(bus_complement),
      .bus_bg_kind(bus_bg_kind),
      .bus_bg_idx (bus_bg_idx),
      .bus_pol    (bus_pol),
      .bus_port   (bus_port),
      .bus_tag    (bus_tag),
      .issue_tag  (issue_tag),
      .ring_tag   (ring_tag),
      .ring_data  (ring_data),
      .busy       (busy),
      .run_end    (run_end),
      .aborted    (aborted),
      .sess_active(sess_active),
      .sess_cycles(sess_cycles),
      .run_cycles (run_cycles),
      .sess_count (sess_count),
      .rom_sig_init(rom_sig_init),
      .rom_sig_cmp(rom_sig_cmp)
  );

  // ==========================================================================
  // Address generator on its own
  // ==========================================================================
  logic                   ag_rst_n = 1'b0;
  logic [SM_ADDR_W-1:0]   ag_addr_lo = '0;
  logic [SM_ADDR_W-1:0]   ag_addr_hi = '0;
  logic                   ag_sess_load = 1'b0;
  logic [SM_WORDS_W-1:0]  ag_sess_words = '0;
  logic                   ag_prep = 1'b0;
  logic [1:0]             ag_prep_sweep = '0;
  logic                   ag_prep_down = 1'b0;
  logic                   ag_start = 1'b0;
  logic                   ag_step = 1'b0;
  wire                    ag_prep_empty;
  wire  [SM_ADDR_W-1:0]   ag_addr;
  wire                    ag_mirror;
  wire                    ag_last;

  sm_addr_gen u_addr_alone (
      .clk       (clk),
      .rst_n     (ag_rst_n),
      .addr_lo   (ag_addr_lo),
      .addr_hi   (ag_addr_hi),
      .sess_load (ag_sess_load),
      .sess_words(ag_sess_words),
      .sess_fold (3'd0),
      .prep      (ag_prep),
      .prep_sweep(ag_prep_sweep),
      .prep_down (ag_prep_down),
      .prep_empty(ag_prep_empty),
      .start     (ag_start),
      .step      (ag_step),
      .addr      (ag_addr),
      .mirror    (ag_mirror),
      .last      (ag_last)
  );

  // ==========================================================================
  // Error bookkeeping
  // ==========================================================================
  int errors = 0;
  string test_name = "";

  task automatic fail(input string msg);
    errors++;
    if (errors < 200) begin
      $display("ERROR [%s] cycle %0d: %s", test_name, cycle, msg);
    end
  endtask

  // every operation is issued while the sequencer reports work left
  logic work_last = 1'b0;

  always @(posedge clk) begin
    if (rst_n && bus_valid && !work_last) fail("operation issued without work left");
    work_last <= work;
  end

  // ==========================================================================
  // Program helpers
  // ==========================================================================
  localparam logic [2:0] W0 = 3'b000;
  localparam logic [2:0] W1 = 3'b001;
  localparam logic [2:0] R0 = 3'b010;
  localparam logic [2:0] R1 = 3'b011;
  localparam logic [2:0] N0 = 3'b100;
  localparam logic [2:0] N1 = 3'b101;
  localparam logic [2:0] PS = 3'b110;

  localparam int COL = 0;
  localparam int ROW = 1;
  localparam int CPL = 2;

  function automatic logic [31:0] element(input int sweep, input bit down, input int count,
                                          input logic [2:0] op0, input logic [2:0] op1 = 3'b0,
                                          input logic [2:0] op2 = 3'b0, input logic [2:0] op3 = 3'b0,
                                          input bit port = 1'b0);
    logic [31:0] word;
    word = '0;
    word[30] = port;
    word[2:0] = op0;
    word[5:3] = op1;
    word[8:6] = op2;
    word[11:9] = op3;
    word[26:24] = 3'(count - 1);
    word[27] = down;
    word[29:28] = 2'(sweep);
    return word;
  endfunction

  function automatic logic [31:0] random_element(input int max_ops);
    logic [31:0] word;
    int count;
    word = '0;
    count = 1 + int'($urandom_range(0, max_ops - 1));
    for (int k = 0; k < count; k++) begin
      word[3*k+:3] = {2'($urandom_range(0, 2)), 1'($urandom_range(0, 1))};
    end
    word[26:24] = 3'(count - 1);
    word[27] = 1'($urandom_range(0, 1));
    word[29:28] = 2'($urandom_range(0, 2));
    word[30] = 1'($urandom_range(0, 1));
    return word;
  endfunction

  // ==========================================================================
  // Test configuration
  // ==========================================================================
  int cfg_nsess;
  int cfg_words[MAX_SESS];
  int cfg_width[MAX_SESS];
  int cfg_fold[MAX_SESS];
  bit cfg_two_port[MAX_SESS];
  bit cfg_rom[MAX_SESS];
  logic [SM_ROMS-1:0] cfg_members[MAX_SESS];
  int cfg_hold_pct;
  int cfg_ok_pct;
  int cfg_burst;
  int cfg_abort_at;
  bit cfg_keep_offer;
  bit cfg_offer_after_abort;
  int cfg_offer_gap;
  int cfg_reset_at;
  bit cfg_start_at_reset;

  // ==========================================================================
  // Reference model of the sweep
  // ==========================================================================
  typedef struct {
    int kind;
    int addr;
    int mirror;
    int cpl;
    int pol;
    int bg_kind;
    int bg_idx;
    int elem;
    int phase;
    int port;
    int serial;
  } op_t;

  op_t exp_q[$];
  int  serial_pause[$];
  int  model_elems;
  int  model_pause;
  int  model_ops;

  function automatic void emit_ops(input logic [31:0] word, input int addr, input int mirror,
                                   input int bg_kind, input int bg_idx, input int elem,
                                   input int port, input int serial);
    int count;
    op_t op;
    count = int'(word[26:24]) + 1;
    for (int k = 0; k < count; k++) begin
      op.kind    = int'(word[3*k+1+:2]);
      op.pol     = int'(word[3*k]);
      op.addr    = addr;
      op.mirror  = mirror;
      op.cpl     = (int'(word[29:28]) == 2);
      op.bg_kind = bg_kind;
      op.bg_idx  = bg_idx;
      op.elem    = elem;
      op.phase   = k;
      op.port    = port;
      op.serial  = serial;
      exp_q.push_back(op);
      model_ops++;
    end
  endfunction

  // Every session runs the program once per background pass and port pass,
  // as plain loops.
  function automatic void model_session(input int words, input int width, input int fold,
                                        input bit two_port);
    int serial;
    int passes;
    int fold_n;
    int top;
    int steps[$];
    logic [31:0] word;
    int sweep;
    bit down;
    int half;
    int port_passes;
    int port;

    serial = 0;
    port_passes = (two_port && port_mode == SM_PORTM_A_B) ? 2 : 1;
    model_elems = 0;
    model_pause = 0;
    model_ops = 0;
    serial_pause.delete();
    fold_n = 1 << fold;

    for (int kind = 0; kind < 5; kind++) begin
      if (!bg_sel[kind]) continue;
      passes = (kind == 4) ? ((width < 1) ? 1 : width) : 1;
      for (int pass = 0; pass < passes; pass++) begin
        for (int ppass = 0; ppass < port_passes; ppass++)
        for (int e = 0; e < int'(prog_count); e++) begin
          word = prog_store[e];
          case (port_mode)
            SM_PORTM_ELEM: port = int'(word[30]);
            SM_PORTM_A:    port = 0;
            SM_PORTM_B:    port = 1;
            default:       port = ppass;
          endcase
          if (!two_port) port = 0;
          sweep = int'(word[29:28]);
          down = word[27];
          model_elems++;
          if (word[26:24] == 3'd0 && word[2:1] == 2'd3) begin
            serial_pause.push_back(int'(pause_len));
            model_pause += int'(pause_len);
            serial++;
            continue;
          end
          serial_pause.push_back(0);

          steps.delete();
          if (sweep == ROW) begin
            for (int c = 0; c < fold_n; c++) begin
              for (int r = 0; r * fold_n + c <= words - 1; r++) begin
                steps.push_back(r * fold_n + c);
              end
            end
          end else if (sweep == CPL) begin
            half = (words + 1) / 2;
            for (int i = 0; i < half; i++) steps.push_back(i);
          end else begin
            top = (int'(addr_hi) < words - 1) ? int'(addr_hi) : words - 1;
            for (int a = int'(addr_lo); a <= top; a++) steps.push_back(a);
          end
          if (down) steps.reverse();

          foreach (steps[s]) begin
            if (sweep == CPL) begin
              emit_ops(word, steps[s], 0, kind, (kind == 4) ? pass : 0, e, port, serial);
              if (!((words % 2 == 1) && (steps[s] == (words + 1) / 2 - 1))) begin
                emit_ops(word, steps[s], 1, kind, (kind == 4) ? pass : 0, e, port, serial);
              end
            end else begin
              emit_ops(word, steps[s], 0, kind, (kind == 4) ? pass : 0, e, port, serial);
            end
          end
          serial++;
        end
      end
    end
  endfunction

  // A ROM session reads every word up and then down, whatever the run
  // configuration holds.
  function automatic void model_rom_session(input int words);
    model_elems = 2;
    model_pause = 0;
    model_ops = 0;
    serial_pause.delete();
    serial_pause.push_back(0);
    serial_pause.push_back(0);
    for (int a = 0; a < words; a++) emit_ops(element(COL, 0, 1, N0), a, 0, 0, 0, 0, 0, 0);
    for (int a = words - 1; a >= 0; a--) emit_ops(element(COL, 1, 1, N0), a, 0, 0, 0, 1, 0, 1);
  endfunction

  // ==========================================================================
  // Scheduler stub
  // ==========================================================================
  typedef enum int {
    SCH_IDLE,
    SCH_GAP,
    SCH_OFFER,
    SCH_RUN,
    SCH_LOOP_GAP
  } sch_state_t;

  sch_state_t sch_state = SCH_IDLE;
  int sch_sess;
  int sch_delay;
  bit abort_sent;

  always @(posedge clk) begin
    loop_done <= 1'b0;
    if (!rst_n) begin
      sch_state  <= SCH_IDLE;
      sess_valid <= 1'b0;
    end else begin
      case (sch_state)
        SCH_IDLE: begin
          if (loop_begin && !abort_sent) begin
            sch_sess  <= 0;
            sch_delay <= $urandom_range(0, cfg_offer_gap);
            sch_state <= (cfg_nsess == 0) ? SCH_LOOP_GAP : SCH_GAP;
          end
        end
        SCH_GAP: begin
          if (abort_sent && !cfg_offer_after_abort) begin
            sch_state <= SCH_IDLE;
          end else if (sch_delay == 0) begin
            sess_valid <= 1'b1;
            sess_rom   <= cfg_rom[sch_sess];
            sess_mask  <= cfg_rom[sch_sess] ? SM_CANDS'(cfg_members[sch_sess]) << SM_SLOTS :
                                              SM_CANDS'(1) << sch_sess;
            sess_words <= 15'(cfg_words[sch_sess]);
            sess_width <= 7'(cfg_width[sch_sess]);
            sess_fold  <= 3'(cfg_fold[sch_sess]);
            sess_two_port <= cfg_two_port[sch_sess];
            sch_state  <= SCH_OFFER;
          end else begin
            sch_delay <= sch_delay - 1;
          end
        end
        SCH_OFFER: begin
          if (sess_ack) begin
            sess_valid <= 1'b0;
            sess_rom   <= 1'($urandom);
            sess_mask  <= SM_CANDS'({$urandom, $urandom});
            sess_words <= 15'($urandom);
            sess_width <= 7'($urandom);
            sess_fold  <= 3'($urandom);
            sess_two_port <= 1'($urandom);
            sch_state  <= SCH_RUN;
          end else if (cmd_abort && !cfg_keep_offer) begin
            sess_valid <= 1'b0;
            sch_state  <= SCH_IDLE;
          end
        end
        SCH_RUN: begin
          if (sess_done) begin
            sch_delay <= $urandom_range(0, cfg_offer_gap);
            if (abort_sent) begin
              sch_state <= SCH_IDLE;
            end else if (sch_sess + 1 == cfg_nsess) begin
              sch_state <= SCH_LOOP_GAP;
            end else begin
              sch_sess  <= sch_sess + 1;
              sch_state <= SCH_GAP;
            end
          end
        end
        SCH_LOOP_GAP: begin
          if (abort_sent) begin
            sch_state <= SCH_IDLE;
          end else if (sch_delay == 0) begin
            loop_done <= 1'b1;
            sch_state <= SCH_IDLE;
          end else begin
            sch_delay <= sch_delay - 1;
          end
        end
        default: sch_state <= SCH_IDLE;
      endcase
    end
  end

  // random stalls, in bursts
  int hold_left = 0;
  int stall_left = 0;

  always @(posedge clk) begin
    if (hold_left > 0) begin
      hold_left <= hold_left - 1;
      hold      <= 1'b1;
    end else if (cfg_hold_pct > 0 && $urandom_range(0, 99) < cfg_hold_pct) begin
      hold_left <= $urandom_range(0, cfg_burst);
      hold      <= 1'b1;
    end else begin
      hold <= 1'b0;
    end

    if (stall_left > 0) begin
      stall_left <= stall_left - 1;
      issue_ok   <= 1'b0;
    end else if (cfg_ok_pct > 0 && $urandom_range(0, 99) < cfg_ok_pct) begin
      stall_left <= $urandom_range(0, cfg_burst);
      issue_ok   <= 1'b0;
    end else begin
      issue_ok <= 1'b1;
    end
  end

  // ==========================================================================
  // Monitor
  // ==========================================================================
  // Everything is sampled at the rising edge, so each check sees one cycle.
  int  tag_expected = 0;
  int  ops_seen = 0;
  int  run_start_cycle;
  bit  run_ended;
  bit  run_aborted;
  bit  abort_expected;
  int  sessions_done;
  int  sessions_completed;
  int  stall_total = 0;
  bit  prev_gate_open = 1'b0;
  int  last_valid_cycle = -1000;

  logic [SM_RING_W-1:0] ring_expect[SM_RING_DEPTH];
  int  ring_issued = 0;
  bit  ring_pending[2] = '{1'b0, 1'b0};
  logic [SM_RING_W-1:0] ring_value[2];
  int  abort_cycle_seen = -1;
  int  ring_checks = 0;

  // per-session measurement
  bit  in_session = 1'b0;
  bit  cur_rom;
  logic [SM_ROMS-1:0] cur_members;
  bit  cmp_seen;
  int  cmp_cycle;
  int  ack_cycle;
  int  ack_stall;
  int  first_op_cycle;
  int  first_op_stall;
  int  last_op_cycle;
  int  last_op_stall;
  int  last_serial;
  int  first_serial;
  int  session_ops;
  int  session_stall_start;

  // results
  int  gap_max = 0;
  int  gap_max_clean = 0;
  int  overhead_max = 0;
  int  overhead_max_clean = 0;
  int  start_max_clean = 0;
  int  end_max_clean = 0;
  int  sessions_total = 0;
  int  elements_total = 0;
  longint ops_total = 0;
  bit  session_clean;
  int  rom_sessions = 0;
  int  rom_compared = 0;
  int  rom_abort_complete = 0;
  int  rom_abort_cut = 0;
  int  rom_over_max = 0;
  int  rom_cmp_lat_max = 0;
  int  rom_done_gap_min = 1000;

  function automatic int pause_between(input int from_serial, input int to_serial);
    int sum;
    sum = 0;
    for (int s = from_serial + 1; s < to_serial; s++) sum += serial_pause[s];
    return sum;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // ---------------- handshake ----------------
      if (sess_ack) begin
        if (!sess_valid) fail("sess_ack while sess_valid is low");
        if (in_session) fail("sess_ack inside a session");
        in_session = 1'b1;
        ack_cycle = cycle;
        ack_stall = stall_total;
        session_ops = 0;
        first_op_cycle = -1;
        session_clean = 1'b1;
        session_stall_start = stall_total;
        exp_q.delete();
        cur_rom = sess_rom;
        cur_members = sess_mask[SM_CANDS-1:SM_SLOTS];
        cmp_seen = 1'b0;
        if (cur_rom) model_rom_session(int'(sess_words));
        else model_session(int'(sess_words), int'(sess_width), int'(sess_fold), sess_two_port);
        if (abort_sent) exp_q.delete();
      end

      // ---------------- bus ----------------
      if (bus_valid) begin
        op_t exp;
        if (!prev_gate_open) fail("operation issued while hold or not issue_ok");
        if (!in_session) fail("operation outside a session");
        if (abort_cycle_seen >= 0 && cycle > abort_cycle_seen) fail("operation after abort");
        if (exp_q.size() == 0) begin
          fail($sformatf("unexpected operation op %0d addr %0d", bus_op, bus_addr));
        end else begin
          exp = exp_q.pop_front();
          if (int'(bus_op) != exp.kind || int'(bus_addr) != exp.addr ||
              int'(bus_mirror) != exp.mirror || int'(bus_complement) != exp.cpl ||
              int'(bus_pol) != exp.pol ||
              int'(bus_bg_kind) != exp.bg_kind || int'(bus_bg_idx) != exp.bg_idx ||
              int'(bus_port) != exp.port || int'(bus_tag) != (tag_expected % 64)) begin
            fail($sformatf({"op %0d: seen op %0d addr %0d mir %0d pol %0d bg %0d/%0d port %0d tag %0d,",
                            " expected op %0d addr %0d mir %0d pol %0d bg %0d/%0d port %0d tag %0d",
                            " (elem %0d phase %0d)"},
                           ops_seen, bus_op, bus_addr, bus_mirror, bus_pol, bus_bg_kind,
                           bus_bg_idx, bus_port, bus_tag, exp.kind, exp.addr, exp.mirror, exp.pol,
                           exp.bg_kind, exp.bg_idx, exp.port, tag_expected % 64, exp.elem,
                           exp.phase));
          end
          ring_expect[tag_expected%64] = {
            3'(exp.phase), 1'(exp.port), 7'(exp.bg_idx), 3'(exp.bg_kind), 4'(exp.elem),
            1'(exp.mirror), 14'(exp.addr)
          };

          // gaps, counted in cycles the issue gate was open
          if (first_op_cycle < 0) begin
            first_op_cycle = cycle;
            first_op_stall = stall_total;
            first_serial = exp.serial;
            if (exp.serial > MAX_LEAD) fail("too many leading empty elements");
          end else begin
            int gap;
            gap = cycle - last_op_cycle - 1 - (stall_total - last_op_stall);
            if (exp.serial == last_serial) begin
              if (gap != 0) fail($sformatf("bubble of %0d cycles inside an element", gap));
            end else begin
              gap = gap - pause_between(last_serial, exp.serial);
              if (gap > ELEM_BUDGET * (exp.serial - last_serial)) begin
                fail($sformatf("element gap %0d over %0d elements", gap,
                               exp.serial - last_serial));
              end
              if (exp.serial - last_serial == 1) begin
                if (gap > gap_max) gap_max = gap;
                if (session_clean && gap > gap_max_clean) gap_max_clean = gap;
              end
            end
          end
          last_op_cycle = cycle;
          last_op_stall = stall_total;
          last_serial = exp.serial;
        end
        tag_expected++;
        ops_seen++;
        session_ops++;
        ring_issued++;
      end

      // ---------------- signature pulses ----------------
      // The start pulse goes with the ack, for the members of a ROM session
      // that was offered before any abort.
      begin
        logic [SM_ROMS-1:0] exp_init;
        exp_init = (sess_ack && cur_rom && abort_cycle_seen < 0) ? cur_members : '0;
        if (rom_sig_init !== exp_init) begin
          fail($sformatf("rom_sig_init %b, expected %b", rom_sig_init, exp_init));
        end
      end
      if (rom_sig_cmp !== '0) begin
        if (!in_session || !cur_rom) begin
          fail($sformatf("rom_sig_cmp %b outside a ROM session", rom_sig_cmp));
        end else if (cmp_seen) begin
          fail("second rom_sig_cmp in a session");
        end else begin
          if (rom_sig_cmp !== cur_members) begin
            fail($sformatf("rom_sig_cmp %b, members %b", rom_sig_cmp, cur_members));
          end
          if (session_ops != model_ops) begin
            fail($sformatf("rom_sig_cmp after %0d of %0d reads", session_ops, model_ops));
          end else if (cycle - last_op_cycle < SM_CMP_LAT + 1) begin
            fail($sformatf("rom_sig_cmp %0d cycles after the last read", cycle - last_op_cycle));
          end
          if (cycle - last_op_cycle > rom_cmp_lat_max) rom_cmp_lat_max = cycle - last_op_cycle;
        end
        cmp_seen = 1'b1;
        cmp_cycle = cycle;
      end

      // ---------------- ring ----------------
      // ring_tag of cycle x is answered in cycle x+1
      if (ring_pending[1]) begin
        ring_checks++;
        if (ring_data !== ring_value[1]) begin
          fail($sformatf("ring read: seen %h expected %h", ring_data, ring_value[1]));
        end
      end
      ring_pending[1] = ring_pending[0];
      ring_value[1] = ring_value[0];
      ring_pending[0] = 1'b0;

      // ---------------- idle ----------------
      if (bus_valid) last_valid_cycle = cycle;
      if (idle !== (cycle - last_valid_cycle >= SM_INFLIGHT)) begin
        fail($sformatf("idle %0d with the last operation %0d cycles ago", idle,
                       cycle - last_valid_cycle));
      end

      // ---------------- session end ----------------
      if (sess_done) begin
        int length;
        int overhead;
        int lead;
        int trail;
        int stalls;
        if (!in_session) fail("sess_done outside a session");
        if (!idle) fail("sess_done before idle");
        length = cycle - ack_cycle + 1;
        if (int'(sess_cycles) != length) begin
          fail($sformatf("sess_cycles %0d, session lasted %0d", sess_cycles, length));
        end
        stalls = stall_total - session_stall_start;

        // A ROM stream is compared exactly when all its reads were issued,
        // and the session ends two cycles after the compare at the earliest.
        if (cur_rom) begin
          bit complete;
          complete = (model_ops > 0) && (session_ops == model_ops);
          rom_sessions++;
          if (complete && !cmp_seen) fail("complete ROM stream not compared");
          if (cmp_seen) begin
            if (cycle - cmp_cycle < 2) begin
              fail($sformatf("sess_done %0d cycles after rom_sig_cmp", cycle - cmp_cycle));
            end
            if (cycle - cmp_cycle < rom_done_gap_min) rom_done_gap_min = cycle - cmp_cycle;
            rom_compared++;
            sessions_completed++;
          end
          if (abort_cycle_seen >= 0 && abort_cycle_seen < cycle - 1 && model_ops > 0) begin
            if (complete) rom_abort_complete++;
            else rom_abort_cut++;
          end
          if (stalls == 0 && abort_cycle_seen < 0 && length - model_ops > rom_over_max) begin
            rom_over_max = length - model_ops;
          end
        end
        // A session whose drain ended before an abort was seen is complete.
        // abort_sent is set by the stimulus in the same time step as this
        // sample, so the monitor's own abort cycle decides instead.
        if (abort_cycle_seen < 0 || abort_cycle_seen >= cycle - 1) begin
          if (exp_q.size() != 0) fail($sformatf("%0d operations missing", exp_q.size()));
          if (length > model_ops + model_pause + stalls + ELEM_BUDGET * model_elems + SESS_BUDGET)
            fail($sformatf("session %0d cycles over budget (ops %0d, pause %0d, elements %0d)",
                           length, model_ops, model_pause, model_elems));
          if (first_op_cycle < 0) begin
            overhead = length - model_pause - stalls;
            lead = model_elems;
            trail = 0;
          end else begin
            lead = first_serial;
            trail = model_elems - 1 - last_serial;
            overhead = (first_op_cycle - ack_cycle - 1) - (first_op_stall - ack_stall)
                       - pause_between(-1, first_serial) + (cycle - last_op_cycle + 1);
            overhead = overhead - pause_between(last_serial, model_elems);
            // a trailing pause only counts the cycles its gate was open
            if (trail > 0) overhead = overhead - (stall_total - last_op_stall);
            if (session_clean && lead == 0 && trail == 0) begin
              int start_cost;
              start_cost = first_op_cycle - ack_cycle - 1;
              if (start_cost > start_max_clean) start_max_clean = start_cost;
              if (cycle - last_op_cycle + 1 > end_max_clean)
                end_max_clean = cycle - last_op_cycle + 1;
            end
          end
          if (overhead > SESS_BUDGET + ELEM_BUDGET * (lead + trail)) begin
            fail($sformatf("session overhead %0d (lead %0d, trail %0d)", overhead, lead, trail));
          end
          if (lead == 0 && trail == 0) begin
            if (overhead > overhead_max) overhead_max = overhead;
            if (session_clean && overhead > overhead_max_clean) overhead_max_clean = overhead;
          end
          if (!cur_rom) sessions_completed++;
          elements_total += model_elems;
        end
        sessions_total++;
        sessions_done++;
        in_session = 1'b0;
      end

      // ---------------- run end ----------------
      if (run_end) begin
        if (!busy) fail("run_end while not busy");
        if (in_session) fail("run_end inside a session");
        if (aborted !== abort_expected) begin
          fail($sformatf("aborted %0d, expected %0d", aborted, abort_expected));
        end
        if (int'(run_cycles) != cycle - run_start_cycle) begin
          fail($sformatf("run_cycles %0d, run lasted %0d", run_cycles, cycle - run_start_cycle));
        end
        if (int'(sess_count) != sessions_completed) begin
          fail($sformatf("sess_count %0d, completed %0d", sess_count, sessions_completed));
        end
        run_ended = 1'b1;
      end

      // ---------------- work left ----------------
      if (work && !in_session) fail("work left outside a session");
      if (work && abort_cycle_seen >= 0 && cycle > abort_cycle_seen) fail("work left after the ABORT");

      // ---------------- abort ----------------
      if (cmd_abort && busy && !run_end) begin
        abort_expected = 1'b1;
        abort_cycle_seen = cycle;
      end

      // stall bookkeeping for the cycle just sampled
      if (in_session && (hold || !issue_ok)) begin
        stall_total++;
        session_clean = 1'b0;
      end
      prev_gate_open = issue_ok && !hold && !cmd_abort;
      ops_total += bus_valid;

      // next ring read: a tag issued recently enough to be intact
      if (ring_issued > 0) begin
        int back;
        int pick;
        back = $urandom_range(1, (ring_issued < RING_RECENT) ? ring_issued : RING_RECENT);
        pick = (tag_expected - back) % 64;
        if (pick < 0) pick += 64;
        ring_tag <= 6'(pick);
        ring_value[0] = ring_expect[pick];
        ring_pending[0] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Test sequencing
  // ==========================================================================
  int passed = 0;
  int failed = 0;

  task automatic set_defaults();
    cfg_nsess = 1;
    cfg_hold_pct = 0;
    cfg_ok_pct = 0;
    cfg_burst = 0;
    cfg_abort_at = -1;
    cfg_keep_offer = 1'b0;
    cfg_offer_after_abort = 1'b0;
    cfg_offer_gap = 4;
    cfg_reset_at = -1;
    cfg_start_at_reset = 1'b0;
    bg_sel = 5'b00001;
    loops = 16'd1;
    addr_lo = '0;
    addr_hi = '1;
    pause_len = '0;
    port_mode = SM_PORTM_ELEM;
    for (int s = 0; s < MAX_SESS; s++) begin
      cfg_two_port[s] = 1'b0;
      cfg_rom[s] = 1'b0;
      cfg_members[s] = '0;
    end
    prog_count = 5'd1;
    for (int e = 0; e < SM_ELEMS; e++) prog_store[e] = '0;
  endtask

  task automatic session_from_slot(input int index, input int slot);
    cfg_words[index] = sm_cfg_words(slot);
    cfg_width[index] = sm_cfg_width(slot) + 1;
    cfg_fold[index]  = sm_cfg_fold_log2(slot);
    cfg_two_port[index] = (sm_cfg_two_port(slot) != 0);
  endtask

  // A parallel session: largest words and width, fold of the first member.
  task automatic session_from_mask(input int index, input logic [15:0] mask);
    bit first;
    first = 1'b1;
    cfg_words[index] = 1;
    cfg_width[index] = 1;
    cfg_two_port[index] = 1'b0;
    for (int s = 0; s < SM_SLOTS; s++) begin
      if (mask[s]) begin
        if (sm_cfg_words(s) > cfg_words[index]) cfg_words[index] = sm_cfg_words(s);
        if (sm_cfg_width(s) + 1 > cfg_width[index]) cfg_width[index] = sm_cfg_width(s) + 1;
        if (first) cfg_fold[index] = sm_cfg_fold_log2(s);
        if (sm_cfg_two_port(s) != 0) cfg_two_port[index] = 1'b1;
        first = 1'b0;
      end
    end
  endtask

  // A ROM session: the largest word count of its members. Width, fold and
  // the two-port flag are drawn, because a ROM session must ignore them.
  task automatic session_from_roms(input int index, input logic [SM_ROMS-1:0] members);
    cfg_rom[index] = 1'b1;
    cfg_members[index] = members;
    cfg_words[index] = 1;
    for (int r = 0; r < SM_ROMS; r++) begin
      if (members[r] && sm_cfg_rom_words(r) > cfg_words[index]) cfg_words[index] = sm_cfg_rom_words(r);
    end
    cfg_width[index] = $urandom_range(1, 73);
    cfg_fold[index] = $urandom_range(0, 4);
    cfg_two_port[index] = 1'($urandom);
  endtask

  // Run registers that a ROM session must ignore, drawn wide: an empty or
  // inverted window, no background, no elements, any port level and pause.
  task automatic scramble_run_config();
    bg_sel = 5'($urandom_range(0, 31));
    addr_lo = 14'($urandom);
    addr_hi = 14'($urandom);
    port_mode = 2'($urandom_range(0, 3));
    pause_len = 24'($urandom_range(0, 50));
    program_random($urandom_range(1, 16), 8, 30);
    if ($urandom_range(0, 3) == 0) prog_count = '0;
  endtask

  function automatic int smallest_rom();
    int pick;
    pick = 0;
    for (int r = 1; r < SM_ROMS; r++) if (sm_cfg_rom_words(r) < sm_cfg_rom_words(pick)) pick = r;
    return pick;
  endfunction

  function automatic longint estimate_cycles();
    longint total;
    total = 0;
    for (int s = 0; s < cfg_nsess; s++) begin
      longint passes;
      if (cfg_rom[s]) begin
        total += 8 * cfg_words[s] + 128;
        continue;
      end
      passes = 0;
      for (int k = 0; k < 4; k++) passes += bg_sel[k];
      if (bg_sel[4]) passes += cfg_width[s];
      if (port_mode == SM_PORTM_A_B) passes = 2 * passes;
      total += passes * (int'(prog_count) * (8 * cfg_words[s] + 16 + int'(pause_len))) + 64;
    end
    total = total * ((loops == 0) ? 1 : loops);
    if (cfg_hold_pct + cfg_ok_pct > 0) total = total * (4 + cfg_burst);
    return total + 1000;
  endfunction

  // Reset in the middle of anything, with every output checked while it is
  // held. With start_after the run starts in the first cycle out of reset.
  task automatic apply_reset(input bit start_after);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    if (busy || bus_valid || sess_ack || sess_done || loop_begin || run_end || sess_active ||
        aborted || !idle || issue_tag != '0 || sess_cycles != '0 || run_cycles != '0 ||
        sess_count != '0 || rom_sig_init != '0 || rom_sig_cmp != '0) begin
      fail("outputs not at their reset values during reset");
    end
    rst_n <= 1'b1;
    cmd_start <= start_after;
    tag_expected = 0;
    in_session = 1'b0;
    exp_q.delete();
    ring_issued = 0;
    ring_pending = '{1'b0, 1'b0};
    last_valid_cycle = -1000;
    abort_cycle_seen = -1;
  endtask

  task automatic run_test(input string name);
    longint limit;
    longint waited;
    int errors_before;
    int abort_cycle;
    int reset_cycle;
    bit reset_hit;

    test_name = name;
    errors_before = errors;
    run_ended = 1'b0;
    abort_expected = 1'b0;
    abort_sent = 1'b0;
    abort_cycle_seen = -1;
    sessions_done = 0;
    sessions_completed = 0;
    limit = estimate_cycles();

    @(posedge clk);
    if (cfg_start_at_reset) apply_reset(1'b1);
    else cmd_start <= 1'b1;
    @(posedge clk);
    run_start_cycle = cycle;
    cmd_start <= 1'b0;
    abort_cycle = (cfg_abort_at >= 0) ? cycle + cfg_abort_at : -1;
    reset_cycle = (cfg_reset_at >= 0) ? cycle + cfg_reset_at : -1;
    reset_hit = 1'b0;

    waited = 0;
    while (!run_ended && waited < limit) begin
      @(posedge clk);
      waited++;
      if (cycle == reset_cycle) begin
        apply_reset(1'b0);
        reset_hit = 1'b1;
        break;
      end
      if (cycle == abort_cycle) begin
        cmd_abort <= 1'b1;
        abort_sent = 1'b1;
      end else begin
        cmd_abort <= 1'b0;
      end
    end
    cmd_abort <= 1'b0;

    if (!run_ended && !reset_hit) begin
      fail($sformatf("run did not end within %0d cycles", limit));
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      tag_expected = 0;
      in_session = 1'b0;
      ring_issued = 0;
      ring_pending = '{1'b0, 1'b0};
      last_valid_cycle = -1000;
    end
    @(posedge clk);
    if (busy) fail("busy after run_end");
    if (!abort_sent && !reset_hit && sessions_done != cfg_nsess * ((loops == 0) ? 1 : int'(loops))) begin
      fail($sformatf("%0d sessions done, expected %0d", sessions_done,
                     cfg_nsess * ((loops == 0) ? 1 : int'(loops))));
    end
    repeat ($urandom_range(0, 3)) @(posedge clk);

    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic program_marchc();
    prog_store[0] = element(COL, 0, 1, W0);
    prog_store[1] = element(COL, 0, 2, R0, W1);
    prog_store[2] = element(COL, 0, 2, R1, W0);
    prog_store[3] = element(COL, 1, 2, R0, W1);
    prog_store[4] = element(COL, 1, 2, R1, W0);
    prog_store[5] = element(COL, 0, 1, R0);
    prog_count = 5'd6;
  endtask

  task automatic program_sweeps();
    prog_store[0] = element(ROW, 0, 1, W0);
    prog_store[1] = element(ROW, 1, 2, R0, W1);
    prog_store[2] = element(CPL, 0, 2, R1, W0);
    prog_store[3] = element(CPL, 1, 1, N0);
    prog_store[4] = element(COL, 0, 1, R0);
    prog_store[5] = element(COL, 1, 2, N0, W1);
    prog_count = 5'd6;
  endtask

  task automatic program_random(input int count, input int max_ops, input int pause_pct);
    for (int e = 0; e < count; e++) begin
      if ($urandom_range(0, 99) < pause_pct) prog_store[e] = element(COL, 0, 1, PS);
      else prog_store[e] = random_element(max_ops);
    end
    prog_count = 5'(count);
  endtask

  task automatic test_mats_full();
    set_defaults();
    prog_store[0] = element(COL, 0, 1, W0);
    prog_store[1] = element(COL, 0, 2, R0, W1);
    prog_store[2] = element(COL, 1, 2, R1, W0);
    prog_count = 5'd3;
    session_from_slot(0, 0);
    run_test("mats_full_16384");
  endtask

  task automatic test_marchc_window();
    set_defaults();
    program_marchc();
    bg_sel = 5'b01111;
    addr_lo = 14'd990;
    addr_hi = 14'd1030;
    cfg_nsess = 4;
    session_from_slot(0, 0);
    session_from_slot(1, 1);
    session_from_mask(2, 16'h0206);
    session_from_slot(3, 9);
    run_test("marchc_window");
  endtask

  task automatic test_sweeps_slot(input int slot, input bit stalls);
    set_defaults();
    program_sweeps();
    addr_lo = 14'($urandom_range(0, 40));
    addr_hi = addr_lo + 14'($urandom_range(0, 60));
    session_from_slot(0, slot);
    if (stalls) begin
      cfg_hold_pct = 5;
      cfg_ok_pct = 3;
      cfg_burst = 6;
    end
    run_test($sformatf("sweeps_slot%0d_words%0d_fold%0d%s", slot, cfg_words[0],
                       1 << cfg_fold[0], stalls ? "_stalls" : ""));
  endtask

  task automatic test_full_window(input int slot);
    set_defaults();
    prog_store[0] = element(COL, 0, 1, W0);
    prog_store[1] = element(COL, 1, 1, R0);
    prog_count = 5'd2;
    session_from_slot(0, slot);
    run_test($sformatf("col_full_slot%0d_words%0d", slot, cfg_words[0]));
  endtask

  task automatic test_walking();
    set_defaults();
    prog_store[0] = element(COL, 0, 1, W1);
    prog_store[1] = element(CPL, 1, 2, R1, W0);
    prog_store[2] = element(ROW, 0, 1, R0);
    prog_count = 5'd3;
    bg_sel = 5'b11111;
    cfg_nsess = 2;
    session_from_slot(0, 12);
    session_from_slot(1, 14);
    run_test("walking_all_backgrounds");
  endtask

  task automatic test_pause();
    set_defaults();
    prog_store[0] = element(COL, 0, 1, W0);
    prog_store[1] = element(COL, 0, 1, PS);
    prog_store[2] = element(COL, 1, 2, R0, W1);
    prog_store[3] = element(COL, 0, 1, PS);
    prog_store[4] = element(COL, 0, 1, PS);
    prog_store[5] = element(CPL, 0, 1, R1);
    prog_count = 5'd6;
    pause_len = 24'd37;
    bg_sel = 5'b00011;
    session_from_slot(0, 9);
    run_test("pause_elements");
    pause_len = 24'd0;
    run_test("pause_zero_length");
    pause_len = 24'd1;
    prog_store[0] = element(COL, 0, 1, PS);
    prog_store[5] = element(COL, 0, 1, PS);
    run_test("pause_first_and_last");
  endtask

  task automatic test_loops();
    set_defaults();
    program_marchc();
    loops = 16'd3;
    cfg_nsess = 3;
    session_from_slot(0, 12);
    session_from_slot(1, 14);
    session_from_slot(2, 9);
    cfg_hold_pct = 3;
    cfg_ok_pct = 3;
    cfg_burst = 3;
    run_test("loops_three");
    loops = 16'd0;
    run_test("loops_zero_counts_one");
  endtask

  task automatic test_empty_window();
    set_defaults();
    prog_store[0] = element(COL, 0, 1, W0);
    prog_store[1] = element(ROW, 0, 1, R0);
    prog_store[2] = element(COL, 1, 1, R0);
    prog_store[3] = element(COL, 0, 1, W1);
    prog_count = 5'd4;
    addr_lo = 14'd200;
    addr_hi = 14'd300;
    cfg_nsess = 2;
    session_from_slot(0, 9);
    session_from_slot(1, 14);
    run_test("window_beyond_words");
    prog_store[1] = element(COL, 0, 1, R0);
    run_test("session_without_operations");
  endtask

  task automatic test_random(input int index, input bit stalls, input bit do_abort,
                             input bit with_rom = 1'b0);
    set_defaults();
    program_random($urandom_range(1, 16), 8, 10);
    pause_len = 24'($urandom_range(0, 12));
    bg_sel = 5'($urandom_range(1, 31));
    if (bg_sel[4] && $urandom_range(0, 1) == 1) bg_sel = 5'b10000;
    loops = 16'($urandom_range(1, 2));
    addr_lo = 14'($urandom_range(0, 120));
    addr_hi = addr_lo + 14'($urandom_range(0, 200));
    cfg_nsess = $urandom_range(1, 3);
    if (bg_sel[4]) prog_count = 5'($urandom_range(1, 6));
    port_mode = 2'($urandom_range(0, 3));
    for (int s = 0; s < cfg_nsess; s++) begin
      cfg_words[s] = $urandom_range(1, bg_sel[4] ? 48 : 300);
      cfg_width[s] = $urandom_range(9, bg_sel[4] ? 13 : 73);
      cfg_fold[s]  = $urandom_range(0, 4);
      cfg_two_port[s] = 1'($urandom_range(0, 1));
      if (with_rom && $urandom_range(0, 2) == 0) begin
        logic [SM_ROMS-1:0] members;
        members = SM_ROMS'($urandom);
        if (members == '0) members = SM_ROMS'(1) << smallest_rom();
        session_from_roms(s, members);
      end
    end
    if (stalls) begin
      cfg_hold_pct = $urandom_range(1, 20);
      cfg_ok_pct = $urandom_range(0, 10);
      cfg_burst = $urandom_range(0, 12);
    end
    cfg_offer_gap = $urandom_range(0, 6);
    if (do_abort) begin
      cfg_abort_at = $urandom_range(0, 3 * int'(estimate_cycles() / ((stalls ? 4 + cfg_burst : 1) * 2)));
      cfg_keep_offer = 1'($urandom_range(0, 1));
    end
    run_test($sformatf("random%0d%s%s%s", index, with_rom ? "_rom" : "", stalls ? "_stalls" : "",
                       do_abort ? "_abort" : ""));
  endtask

  // March C- with its elements on ports A A B B A B, in every port mode, for
  // a two-port session, a single-port session and a mixed one
  task automatic test_ports();
    set_defaults();
    program_marchc();
    for (int e = 0; e < 6; e++) prog_store[e][30] = (e == 2 || e == 3 || e == 5);
    bg_sel = 5'b00011;
    cfg_nsess = 3;
    session_from_slot(0, 9);
    session_from_slot(1, 12);
    session_from_mask(2, 16'h1200);
    for (int mode = 0; mode < 4; mode++) begin
      port_mode = 2'(mode);
      run_test($sformatf("port_mode_%0d", mode));
    end
    port_mode = SM_PORTM_A_B;
    cfg_hold_pct = 10;
    cfg_ok_pct = 5;
    cfg_burst = 4;
    run_test("port_mode_3_stalls");
  endtask

  // The address generator at its own ports. No element is prepared after
  // reset, so prep_empty is low until the first prep, and a prepared
  // fast-column element is empty exactly when ADDR_LO is above the last
  // address of the window. A started element then sweeps that window.
  task automatic test_addr_gen_ports();
    int errors_before;
    int words;
    int top;
    bit exp_empty;
    int exp_addr;
    test_name = "addr_gen_ports";
    errors_before = errors;
    for (int iter = 0; iter < 24; iter++) begin
      ag_rst_n <= 1'b0;
      ag_addr_lo <= 14'($urandom_range(0, 60));
      ag_addr_hi <= 14'($urandom_range(0, 60));
      ag_prep <= 1'b0;
      ag_start <= 1'b0;
      ag_step <= 1'b0;
      repeat (2) begin
        @(posedge clk);
        if (ag_prep_empty !== 1'b0) fail("prep_empty high during reset");
      end
      ag_rst_n <= 1'b1;
      words = $urandom_range(1, 50);
      ag_sess_words <= 15'(words);
      ag_sess_load <= 1'b1;
      @(posedge clk);
      if (ag_prep_empty !== 1'b0) fail("prep_empty high before any prep");
      ag_sess_load <= 1'b0;
      repeat ($urandom_range(2, 6)) begin
        @(posedge clk);
        if (ag_prep_empty !== 1'b0) fail("prep_empty high before any prep");
      end

      top = (int'(ag_addr_hi) < words - 1) ? int'(ag_addr_hi) : words - 1;
      exp_empty = (int'(ag_addr_lo) > top);
      ag_prep_sweep <= SM_SWEEP_COL;
      ag_prep_down <= 1'($urandom_range(0, 1));
      ag_prep <= 1'b1;
      @(posedge clk);
      ag_prep <= 1'b0;
      @(posedge clk);
      if (ag_prep_empty !== exp_empty) begin
        fail($sformatf("prep_empty %0b for window [%0d, %0d] of %0d words", ag_prep_empty,
                       ag_addr_lo, ag_addr_hi, words));
      end
      if (exp_empty) continue;

      ag_start <= 1'b1;
      @(posedge clk);
      ag_start <= 1'b0;
      for (int n = 0; n <= top - int'(ag_addr_lo); n++) begin
        exp_addr = ag_prep_down ? top - n : int'(ag_addr_lo) + n;
        #1;
        if (int'(ag_addr) != exp_addr || ag_mirror !== 1'b0 ||
            ag_last !== (n == top - int'(ag_addr_lo))) begin
          fail($sformatf("step %0d: addr %0d last %0b, expected %0d last %0b", n, ag_addr,
                         ag_last, exp_addr, n == top - int'(ag_addr_lo)));
        end
        ag_step <= 1'b1;
        @(posedge clk);
        ag_step <= 1'b0;
      end
    end
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, errors - errors_before);
    end
  endtask

  task automatic test_reset();
    set_defaults();
    program_marchc();
    cfg_nsess = 2;
    session_from_slot(0, 12);
    session_from_slot(1, 14);
    cfg_hold_pct = 10;
    cfg_ok_pct = 5;
    cfg_burst = 4;
    for (int i = 0; i < 6; i++) begin
      cfg_reset_at = $urandom_range(0, 1200);
      run_test($sformatf("reset_mid_run_%0d", cfg_reset_at));
      cfg_reset_at = -1;
      cfg_start_at_reset = 1'b1;
      run_test("start_first_cycle_after_reset");
      cfg_start_at_reset = 1'b0;
    end
  endtask

  task automatic test_abort_directed();
    set_defaults();
    program_marchc();
    cfg_nsess = 2;
    session_from_slot(0, 12);
    session_from_slot(1, 9);
    for (int at = 0; at < 40; at += 3) begin
      cfg_abort_at = at;
      cfg_keep_offer = at[0];
      run_test($sformatf("abort_at_%0d", at));
    end
    cfg_hold_pct = 30;
    cfg_burst = 5;
    cfg_abort_at = 300;
    run_test("abort_mid_element_held");
  endtask

  // --------------------------------------------------------------------------
  // ROM sessions
  // --------------------------------------------------------------------------
  task automatic test_rom_each();
    for (int r = 0; r < SM_ROMS; r++) begin
      set_defaults();
      scramble_run_config();
      session_from_roms(0, SM_ROMS'(1) << r);
      run_test($sformatf("rom%0d_words%0d", r, cfg_words[0]));
    end
  endtask

  task automatic test_rom_parallel();
    set_defaults();
    scramble_run_config();
    session_from_roms(0, '1);
    run_test("rom_all_members");
    cfg_hold_pct = 10;
    cfg_ok_pct = 5;
    cfg_burst = 6;
    run_test("rom_all_members_stalls");
  endtask

  // RAM and ROM sessions in one pass, two passes: each pass starts every
  // signature again
  task automatic test_rom_mixed();
    set_defaults();
    program_marchc();
    bg_sel = 5'b00011;
    loops = 16'd2;
    cfg_nsess = 4;
    session_from_slot(0, 12);
    session_from_roms(1, SM_ROMS'(1) << smallest_rom());
    session_from_slot(2, 9);
    session_from_roms(3, '1);
    run_test("rom_mixed_loops_two");
    cfg_hold_pct = 8;
    cfg_ok_pct = 4;
    cfg_burst = 5;
    run_test("rom_mixed_loops_two_stalls");
  endtask

  // ABORT around the last read of a ROM session: the stream is compared
  // exactly when its last read was issued before the abort took effect
  task automatic test_rom_abort();
    int words;
    set_defaults();
    session_from_roms(0, SM_ROMS'(1) << smallest_rom());
    cfg_offer_gap = 0;
    words = cfg_words[0];
    rom_abort_complete = 0;
    rom_abort_cut = 0;
    for (int at = 2 * words - 6; at < 2 * words + 20; at++) begin
      cfg_abort_at = at;
      cfg_keep_offer = at[0];
      run_test($sformatf("rom_abort_at_%0d", at));
    end
    // an abort before or at the offer, so the session is taken after it
    cfg_keep_offer = 1'b1;
    cfg_offer_after_abort = 1'b1;
    for (int at = 0; at < 6; at++) begin
      cfg_abort_at = at;
      run_test($sformatf("rom_abort_at_offer_%0d", at));
    end
    cfg_offer_after_abort = 1'b0;
    for (int i = 0; i < 6; i++) begin
      cfg_abort_at = $urandom_range(0, 2 * words);
      run_test($sformatf("rom_abort_at_%0d", cfg_abort_at));
    end
    test_name = "rom_abort_both_sides";
    if (rom_abort_complete == 0 || rom_abort_cut == 0) begin
      fail($sformatf("abort sweep hit %0d complete and %0d cut ROM sessions", rom_abort_complete,
                     rom_abort_cut));
      failed++;
      $display("FAIL %s", test_name);
    end else begin
      passed++;
      $display("PASS %s (%0d complete, %0d cut)", test_name, rom_abort_complete, rom_abort_cut);
    end
  endtask

  task automatic test_rom_reset();
    set_defaults();
    cfg_nsess = 2;
    session_from_roms(0, SM_ROMS'(1) << smallest_rom());
    session_from_roms(1, '1);
    for (int i = 0; i < 4; i++) begin
      cfg_reset_at = $urandom_range(0, 2 * cfg_words[0] + 40);
      run_test($sformatf("rom_reset_mid_run_%0d", cfg_reset_at));
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    set_defaults();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    test_addr_gen_ports();
    test_mats_full();
    test_marchc_window();
    for (int slot = 0; slot < SM_SLOTS; slot++) test_sweeps_slot(slot, slot % 3 == 2);
    test_full_window(1);
    test_full_window(10);
    test_walking();
    test_pause();
    test_loops();
    test_empty_window();
    test_abort_directed();
    test_ports();
    test_reset();
    for (int i = 0; i < 48; i++) test_random(i, i % 2 == 1, 1'b0);
    for (int i = 0; i < 32; i++) test_random(i, i % 2 == 1, 1'b1);
    test_rom_each();
    test_rom_parallel();
    test_rom_mixed();
    test_rom_abort();
    test_rom_reset();
    for (int i = 0; i < 16; i++) test_random(i, i % 2 == 1, i % 4 >= 2, 1'b1);

    $display("operations %0d, sessions %0d, elements %0d, ring reads %0d", ops_total,
             sessions_total, elements_total, ring_checks);
    $display("element gap: max %0d cycles (stall-free sessions %0d), limit %0d", gap_max,
             gap_max_clean, ELEM_BUDGET);
    $display("session overhead: max %0d cycles (stall-free sessions %0d: start %0d, drain %0d), limit %0d",
             overhead_max, overhead_max_clean, start_max_clean, end_max_clean, SESS_BUDGET);
    $display("ROM sessions %0d, compared %0d, aborted complete %0d, aborted cut %0d", rom_sessions,
             rom_compared, rom_abort_complete, rom_abort_cut);
    $display("ROM session: max %0d cycles over its reads without stalls, bound %0d", rom_over_max,
             8 * 2 + 32);
    $display("ROM compare: %0d cycles after the last read, sess_done %0d or more after it",
             rom_cmp_lat_max, rom_done_gap_min);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit test failures");
    $finish;
  end

endmodule
