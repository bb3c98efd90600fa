// ============================================================================
// regs_tb.sv : register path unit testbench
// ============================================================================

module tb;
  import regs_tb_pkg::*;

`include "sm_defs.vh"

  localparam int S = SM_SLOTS;
  localparam int R = SM_ROMS;
  localparam int C = SM_CANDS;

  // ==========================================================================
  // Clock, reset and bench state
  // ==========================================================================
  logic   clk;
  longint cycle;
  logic   rst_n = 1'b1;

  sm_tb_clock #(.MAX_CYCLES(500_000)) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  reg_model  model;
  fifo_stub  fifo;
  dir_stub   mem;
  int        n_pass = 0;
  int        n_fail = 0;
  bit        stall_en = 0;

  // ==========================================================================
  // Unit ports
  // ==========================================================================
  logic                     psel = 0;
  logic                     penable = 0;
  logic                     pwrite = 0;
  logic [SM_PADDR_W-1:0]    paddr = 0;
  logic [31:0]              pwdata = 0;
  logic [3:0]               pstrb = 0;
  logic [2:0]               pprot = 0;
  wire  [31:0]              prdata;
  wire                      pready;
  wire                      pslverr;

  logic                     tap_valid = 0;
  logic                     tap_write = 0;
  logic [SM_PADDR_W-1:0]    tap_addr = 0;
  logic [31:0]              tap_wdata = 0;
  wire                      tap_rsp_valid;
  wire  [31:0]              tap_rsp_rdata;
  wire                      tap_rsp_err;

  logic                     seq_busy = 0;
  logic                     seq_run_end = 0;
  logic                     seq_aborted = 0;
  logic                     seq_sess_active = 0;
  logic                     te_busy = 0;
  logic [31:0]              seq_sess_cycles = 0;
  logic [31:0]              seq_run_cycles = 0;
  logic [15:0]              seq_sess_count = 0;
  logic                     fc_stopped = 0;
  logic [S-1:0]             fc_slot_fail = 0;
  logic [S*16-1:0]          fc_fail_count = 0;
  logic [SM_REC_W-1:0]      fc_fifo_rdata = 0;
  logic [SM_FIFO_LVL_W-1:0] fc_fifo_level = 0;
  logic                     fc_fifo_overflow = 0;
  logic                     sch_tokens_held = 0;
  logic                     sch_wait_over = 0;
  logic [31:0]              sch_wait_cycles = 0;
  logic [C-1:0]             sch_unsched = 0;
  logic [C-1:0]             sch_qtimed = 0;
  logic [S-1:0]             sch_slot_done = 0;
  logic [C-1:0]             sch_slot_test = 0;
  logic                     te_done_event = 0;
  logic                     te_fail_event = 0;
  logic                     rep_loading = 0;
  logic                     rep_busy = 0;
  logic                     rep_event = 0;
  logic                     rep_bira_en = 0;
  wire                      run_busy;
  logic [SM_ELEM_W-1:0]     prog_idx = 0;

  wire                      apb_req_valid;
  wire                      apb_req_write;
  wire  [SM_PADDR_W-1:0]    apb_req_addr;
  wire  [31:0]              apb_req_wdata;
  wire  [3:0]               apb_req_strb;
  wire  [2:0]               apb_req_prot;
  wire                      apb_rsp_valid;
  wire  [31:0]              apb_rsp_rdata;
  wire                      apb_rsp_err;
  wire                      reg_valid;
  wire                      reg_write;
  wire  [SM_PADDR_W-1:0]    reg_addr;
  wire  [31:0]              reg_wdata;
  wire  [3:0]               reg_strb;
  wire                      reg_ready;
  wire                      reg_rvalid;
  wire  [31:0]              reg_rdata;
  wire                      reg_err;

  wire                      rf_valid;
  wire                      rf_ready;
  wire                      rf_rvalid;
  wire  [31:0]              rf_rdata;
  wire                      rf_err;
  wire                      rep_valid;
  wire                      rep_ready;
  wire                      rep_rvalid;
  wire  [31:0]              rep_rdata;
  wire                      rep_err;
  wire                      te_valid;
  wire                      ecc_valid;
  wire                      ecc_ready;
  wire                      ecc_rvalid;
  wire  [31:0]              ecc_rdata;
  wire                      ecc_err;
  wire                      ecc_event;
  wire                      enc_path;
  wire                      rom_valid;
  wire                      rom_ready;
  wire                      rom_rvalid;
  wire  [31:0]              rom_rdata;
  wire                      rom_err;

  // ROM compares and in-field events, one bit per ROM
  logic                     te_start = 0;
  logic [R-1:0]             te_rom_qtimed = 0;
  logic [R-1:0]             seq_rom_sig_cmp = 0;
  logic [R-1:0]             te_rom_sig_cmp = 0;
  logic [R-1:0]             rc_sig_done = 0;
  logic [R-1:0]             rc_sig_fail = 0;
  logic [R*32-1:0]          rc_sig_result = 0;
  wire  [R-1:0]             rr_rom_enable;
  wire  [R*4-1:0]           rr_rom_weight;
  wire  [R*4-1:0]           rr_rom_group;
  wire  [R*32-1:0]          rr_rom_exp;
  wire  [R-1:0]             rr_rom_te_slots;
  wire                      rr_rom_fail;
  wire                      rr_te_alarm;

  // collar ECC events, one bit per slot
  logic [S-1:0]             ev_corr_a = 0;
  logic [S-1:0]             ev_corr_b = 0;
  logic [S-1:0]             ev_uncorr_a = 0;
  logic [S-1:0]             ev_uncorr_b = 0;
  logic [S-1:0]             ev_partial = 0;
  logic [S-1:0]             ev_enc_fail = 0;

  wire  [C-1:0]             dir_req;
  wire  [SM_DOP_W-1:0]      dir_op;
  wire                      dir_port;
  wire  [SM_ADDR_W-1:0]     dir_addr;
  wire  [SM_DATA_W-1:0]     dir_wdata;
  wire  [SM_BE_W-1:0]       dir_be;
  logic [C-1:0]             dir_stall = 0;
  wire  [C-1:0]             dir_ready = sch_slot_test & ~dir_stall & {C{rst_n}};
  logic [C-1:0]             dir_rvalid;
  logic [C*SM_DATA_W-1:0]   dir_rdata;
  logic [S-1:0]             dir_corr;
  logic [S-1:0]             dir_uncorr;

  wire                      parallel;
  wire                      log_en;
  wire  [1:0]               port_mode;
  wire  [SM_BG_KINDS-1:0]   bg_sel;
  wire  [15:0]              loops;
  wire  [SM_ADDR_W-1:0]     addr_lo;
  wire  [SM_ADDR_W-1:0]     addr_hi;
  wire  [23:0]              pause_len;
  wire  [15:0]              stop_n;
  wire  [SM_TOK_W-1:0]      budget;
  wire  [23:0]              wait_limit;
  wire  [23:0]              hold_limit;
  wire  [15:0]              qtimeout;
  wire                      testmode_en;
  wire  [SM_CAND_W-1:0]     testmode_slot;
  wire  [S*SM_WEIGHT_W-1:0] slot_weight;
  wire  [S*SM_GROUP_W-1:0]  slot_group;
  wire  [S-1:0]             slot_enable;
  wire                      cmd_start;
  wire                      cmd_abort;
  wire                      cmd_resume;
  wire                      cmd_fifo_clr;
  wire                      fifo_pop;
  wire  [31:0]              prog_elem;
  wire  [SM_ELEM_W:0]       prog_count;
  wire                      prog_fast_row;
  wire                      irq;
  wire                      run_done;
  wire                      run_pass;

  // ==========================================================================
  // Units under test
  // ==========================================================================
  sm_apb u_apb (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .req_valid(apb_req_valid),
      .req_write(apb_req_write),
      .req_addr (apb_req_addr),
      .req_wdata(apb_req_wdata),
      .req_strb (apb_req_strb),
      .req_prot (apb_req_prot),
      .rsp_valid(apb_rsp_valid),
      .rsp_rdata(apb_rsp_rdata),
      .rsp_err  (apb_rsp_err)
  );

  sm_access u_access (
      .clk          (clk),
      .rst_n        (rst_n),
      .apb_valid    (apb_req_valid),
      .apb_write    (apb_req_write),
      .apb_addr     (apb_req_addr),
      .apb_wdata    (apb_req_wdata),
      .apb_strb     (apb_req_strb),
      .apb_prot     (apb_req_prot),
      .apb_rsp_valid(apb_rsp_valid),
      .apb_rsp_rdata(apb_rsp_rdata),
      .apb_rsp_err  (apb_rsp_err),
      .tap_valid    (tap_valid),
      .tap_write    (tap_write),
      .tap_addr     (tap_addr),
      .tap_wdata    (tap_wdata),
      .tap_rsp_valid(tap_rsp_valid),
      .tap_rsp_rdata(tap_rsp_rdata),
      .tap_rsp_err  (tap_rsp_err),
      .reg_valid    (reg_valid),
      .reg_write    (reg_write),
      .reg_addr     (reg_addr),
      .reg_wdata    (reg_wdata),
      .reg_strb     (reg_strb),
      .reg_ready    (reg_ready),
      .reg_rvalid   (reg_rvalid),
      .reg_rdata    (reg_rdata),
      .reg_err      (reg_err),
      .busy         (run_busy),
      .slot_test    (sch_slot_test),
      .sess_active  (seq_sess_active),
      .te_busy      (te_busy),
      .dir_req      (dir_req),
      .dir_op       (dir_op),
      .dir_port     (dir_port),
      .dir_addr     (dir_addr),
      .dir_wdata    (dir_wdata),
      .dir_be       (dir_be),
      .dir_ready    (dir_ready),
      .dir_rvalid   (dir_rvalid),
      .dir_rdata    (dir_rdata),
      .dir_corr     (dir_corr),
      .dir_uncorr   (dir_uncorr)
  );

  // The in-field window goes to the register file, as in a build without
  // the engine, and the repair window to a target with no register.
  sm_reg_decode #(
      .TE_PRESENT(0)
  ) u_reg_decode (
      .reg_valid (reg_valid),
      .reg_addr  (reg_addr),
      .reg_ready (reg_ready),
      .reg_rvalid(reg_rvalid),
      .reg_rdata (reg_rdata),
      .reg_err   (reg_err),
      .rf_valid  (rf_valid),
      .rf_ready  (rf_ready),
      .rf_rvalid (rf_rvalid),
      .rf_rdata  (rf_rdata),
      .rf_err    (rf_err),
      .rep_valid (rep_valid),
      .rep_ready (rep_ready),
      .rep_rvalid(rep_rvalid),
      .rep_rdata (rep_rdata),
      .rep_err   (rep_err),
      .te_valid  (te_valid),
      .te_ready  (1'b1),
      .te_rvalid (1'b0),
      .te_rdata  (32'd0),
      .te_err    (1'b0),
      .ecc_valid (ecc_valid),
      .ecc_ready (ecc_ready),
      .ecc_rvalid(ecc_rvalid),
      .ecc_rdata (ecc_rdata),
      .ecc_err   (ecc_err),
      .rom_valid (rom_valid),
      .rom_ready (rom_ready),
      .rom_rvalid(rom_rvalid),
      .rom_rdata (rom_rdata),
      .rom_err   (rom_err)
  );

  sm_rom_regs u_rom_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_valid   (rom_valid),
      .reg_write   (reg_write),
      .reg_addr    (reg_addr),
      .reg_wdata   (reg_wdata),
      .reg_strb    (reg_strb),
      .reg_ready   (rom_ready),
      .reg_rvalid  (rom_rvalid),
      .reg_rdata   (rom_rdata),
      .reg_err     (rom_err),
      .busy        (run_busy),
      .te_busy     (te_busy),
      .start       (cmd_start),
      .te_start    (te_start),
      .unsched     (sch_unsched[C-1:S]),
      .qtimed      (sch_qtimed[C-1:S]),
      .te_qtimed   (te_rom_qtimed),
      .seq_sig_cmp (seq_rom_sig_cmp),
      .te_sig_cmp  (te_rom_sig_cmp),
      .sig_done    (rc_sig_done),
      .sig_fail    (rc_sig_fail),
      .sig_result  (rc_sig_result),
      .rom_enable  (rr_rom_enable),
      .rom_weight  (rr_rom_weight),
      .rom_group   (rr_rom_group),
      .rom_exp     (rr_rom_exp),
      .rom_te_slots(rr_rom_te_slots),
      .rom_fail    (rr_rom_fail),
      .te_alarm    (rr_te_alarm)
  );

  wire [SM_PADDR_W-1:0] rep_word;
  wire                  rep_wr;
  wire [31:0]           rep_lane_mask;
  wire [31:0]           rep_wr_bits;
  wire                  rep_wr_ok;

  sm_reg_target u_rep_stub (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_valid (rep_valid),
      .reg_write (reg_write),
      .reg_addr  (reg_addr),
      .reg_wdata (reg_wdata),
      .reg_strb  (reg_strb),
      .reg_ready (rep_ready),
      .reg_rvalid(rep_rvalid),
      .reg_rdata (rep_rdata),
      .reg_err   (rep_err),
      .word      (rep_word),
      .wr        (rep_wr),
      .lane_mask (rep_lane_mask),
      .wr_bits   (rep_wr_bits),
      .hit       (1'b0),
      .read_only (1'b0),
      .locked    (1'b0),
      .lock      (1'b0),
      .refused   (1'b0),
      .rd_val    (32'd0),
      .wr_ok     (rep_wr_ok)
  );

  sm_ecc_regs u_ecc_regs (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_valid (ecc_valid),
      .reg_write (reg_write),
      .reg_addr  (reg_addr),
      .reg_wdata (reg_wdata),
      .reg_strb  (reg_strb),
      .reg_ready (ecc_ready),
      .reg_rvalid(ecc_rvalid),
      .reg_rdata (ecc_rdata),
      .reg_err   (ecc_err),
      .start     (cmd_start),
      .corr_a    (ev_corr_a),
      .corr_b    (ev_corr_b),
      .uncorr_a  (ev_uncorr_a),
      .uncorr_b  (ev_uncorr_b),
      .partial   (ev_partial),
      .enc_fail  (ev_enc_fail),
      .ecc_event (ecc_event)
  );

  sm_regfile u_regfile (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_valid       (rf_valid),
      .reg_write       (reg_write),
      .reg_addr        (reg_addr),
      .reg_wdata       (reg_wdata),
      .reg_strb        (reg_strb),
      .reg_ready       (rf_ready),
      .reg_rvalid      (rf_rvalid),
      .reg_rdata       (rf_rdata),
      .reg_err         (rf_err),
      .parallel        (parallel),
      .log_en          (log_en),
      .port_mode       (port_mode),
      .enc_path        (enc_path),
      .bg_sel          (bg_sel),
      .loops           (loops),
      .addr_lo         (addr_lo),
      .addr_hi         (addr_hi),
      .pause_len       (pause_len),
      .stop_n          (stop_n),
      .budget          (budget),
      .wait_limit      (wait_limit),
      .hold_limit      (hold_limit),
      .qtimeout        (qtimeout),
      .testmode_en     (testmode_en),
      .testmode_slot   (testmode_slot),
      .slot_weight     (slot_weight),
      .slot_group      (slot_group),
      .slot_enable     (slot_enable),
      .cmd_start       (cmd_start),
      .cmd_abort       (cmd_abort),
      .cmd_resume      (cmd_resume),
      .cmd_fifo_clr    (cmd_fifo_clr),
      .prog_idx        (prog_idx),
      .prog_elem       (prog_elem),
      .prog_count      (prog_count),
      .prog_fast_row   (prog_fast_row),
      .seq_busy        (seq_busy),
      .seq_run_end     (seq_run_end),
      .seq_aborted     (seq_aborted),
      .seq_sess_active (seq_sess_active),
      .seq_sess_cycles (seq_sess_cycles),
      .seq_run_cycles  (seq_run_cycles),
      .seq_sess_count  (seq_sess_count),
      .fc_stopped      (fc_stopped),
      .fc_slot_fail    (fc_slot_fail),
      .fc_fail_count   (fc_fail_count),
      .fc_fifo_rdata   (fc_fifo_rdata),
      .fc_fifo_level   (fc_fifo_level),
      .fc_fifo_overflow(fc_fifo_overflow),
      .fifo_pop        (fifo_pop),
      .sch_tokens_held (sch_tokens_held),
      .sch_wait_over   (sch_wait_over),
      .sch_wait_cycles (sch_wait_cycles),
      .sch_unsched     (sch_unsched),
      .sch_qtimed      (sch_qtimed),
      .sch_slot_done   (sch_slot_done),
      .sch_slot_test   (sch_slot_test),
      .te_busy         (te_busy),
      .te_done_event   (te_done_event),
      .te_fail_event   (te_fail_event),
      .rep_loading     (rep_loading),
      .rep_busy        (rep_busy),
      .rep_event       (rep_event),
      .rep_bira_en     (rep_bira_en),
      .ecc_event       (ecc_event),
      .rr_rom_enable   (rr_rom_enable),
      .rr_rom_fail     (rr_rom_fail),
      .run_busy        (run_busy),
      .irq             (irq),
      .run_done        (run_done),
      .run_pass        (run_pass)
  );

  // ==========================================================================
  // Checking
  // ==========================================================================
  task automatic check(input bit ok, input string what);
    if (ok) n_pass++;
    else begin
      n_fail++;
      if (n_fail <= 40) $display("FAIL @%0d cycle %0d: %s", $time, cycle, what);
    end
  endtask

  // ==========================================================================
  // Fail FIFO stand-in, popped and cleared like the failure capture unit
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      if (fifo_pop) begin
        check(fifo.q.size() > 0, "fifo_pop with an empty FIFO");
        fifo.pop();
      end
      if (cmd_fifo_clr) fifo.clear();
      if (cmd_start) fifo.q.delete();
    end
    fc_fifo_level    <= SM_FIFO_LVL_W'(fifo.q.size());
    fc_fifo_rdata    <= fifo.q.size() ? fifo.q[0] : SM_REC_W'({$urandom, $urandom});
    fc_fifo_overflow <= fifo.overflow;
  end

  // ==========================================================================
  // Direct-access port stand-in
  // ==========================================================================
  // A decoded read returns the decoded data bits and its two flags, which
  // are random in every other cycle.
  logic [SM_DIR_LAT-1:0] dir_pipe  [C];
  logic [SM_DIR_LAT-1:0] dir_dec_pipe [C];
  logic [SM_DATA_W-1:0]  dir_words [C][SM_DIR_LAT];
  logic [1:0]            dir_flags [C][SM_DIR_LAT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < C; s++) begin
        dir_pipe[s]     <= '0;
        dir_dec_pipe[s] <= '0;
      end
    end else begin
      for (int s = 0; s < C; s++) begin
        bit take;
        bit [71:0] word;
        bit corr;
        bit uncorr;
        take   = dir_req[s] & dir_ready[s];
        word   = '0;
        corr   = 0;
        uncorr = 0;
        if (take) begin
          dir_op_t op;
          op.slot  = s;
          op.op    = dir_op;
          op.port  = dir_port;
          op.addr  = dir_addr;
          op.wdata = dir_wdata;
          op.be    = dir_be;
          mem.log.push_back(op);
          if (dir_op == OP_WRITE) mem.write(s, int'(dir_addr), dir_wdata, dir_be);
          else if (dir_op == OP_DREAD) decode(s, mem.read(s, int'(dir_addr)), word, corr, uncorr);
          else word = mem.read(s, int'(dir_addr));
        end
        dir_pipe[s]     <= {dir_pipe[s][SM_DIR_LAT-2:0], take};
        dir_dec_pipe[s] <= {dir_dec_pipe[s][SM_DIR_LAT-2:0], take && (dir_op == OP_DREAD)};
        dir_words[s][0] <= word;
        dir_flags[s][0] <= {uncorr, corr};
        for (int k = 1; k < SM_DIR_LAT; k++) begin
          dir_words[s][k] <= dir_words[s][k-1];
          dir_flags[s][k] <= dir_flags[s][k-1];
        end
      end
    end
  end

  always @* begin
    for (int s = 0; s < C; s++) begin
      dir_rvalid[s] = dir_pipe[s][SM_DIR_LAT-1];
      dir_rdata[s*SM_DATA_W+:SM_DATA_W] = dir_pipe[s][SM_DIR_LAT-1] ? dir_words[s][SM_DIR_LAT-1] :
                                          SM_DATA_W'({$urandom, $urandom, $urandom});
    end
    for (int s = 0; s < S; s++) begin
      if (dir_dec_pipe[s][SM_DIR_LAT-1]) {dir_uncorr[s], dir_corr[s]} = dir_flags[s][SM_DIR_LAT-1];
      else {dir_uncorr[s], dir_corr[s]} = 2'($urandom);
    end
  end

  // Blocking, like the writes of the stall tasks, because Verilator refuses
  // blocking and nonblocking writes to one variable. Only clk's rising edge
  // samples the stalls.
  always @(negedge clk) if (stall_en) dir_stall = C'($urandom);

  // ==========================================================================
  // Command pulse and reset monitors
  // ==========================================================================
  int seen_start = 0;
  int seen_abort = 0;
  int seen_resume = 0;
  int seen_clear = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cmd_start) seen_start++;
      if (cmd_abort) seen_abort++;
      if (cmd_resume) seen_resume++;
      if (cmd_fifo_clr) seen_clear++;
    end else begin
      check(!pready, "pready high while in reset");
      check(!cmd_start && !cmd_abort && !cmd_resume && !cmd_fifo_clr, "command pulse in reset");
      check(dir_req == '0, "dir_req in reset");
    end
  end

  // ==========================================================================
  // Bus masters
  // ==========================================================================
  // Inputs change at the falling edge and outputs are sampled 1 ns before the
  // rising edge that ends the cycle.
  task automatic presample();
    #4;
  endtask

  task automatic apb_xfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                          input bit [3:0] strb, input bit [2:0] prot, output bit [31:0] rdata,
                          output bit err, output int waits, input bit keep = 0);
    @(negedge clk);
    psel    = 1;
    penable = 0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : 32'($urandom);
    pstrb   = write ? strb : 4'd0;
    pprot   = prot;
    presample();
    check(!pready, "pready in a setup phase");
    @(negedge clk);
    penable = 1;
    waits   = 0;
    forever begin
      presample();
      if (pready) break;
      check(!pslverr, "pslverr without pready");
      waits++;
      if (waits > 200) begin
        check(0, $sformatf("APB transfer to %03h never completes", addr));
        break;
      end
      @(negedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    if (!keep) begin
      @(negedge clk);
      psel    = 0;
      penable = 0;
      paddr   = 12'($urandom);
    end
  endtask

  task automatic tap_xfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                          output bit [31:0] rdata, output bit err, output int waits);
    @(negedge clk);
    tap_valid = 1;
    tap_write = write;
    tap_addr  = addr;
    tap_wdata = wdata;
    waits     = 0;
    forever begin
      presample();
      if (tap_rsp_valid) break;
      waits++;
      if (waits > 200) begin
        check(0, $sformatf("TAP access to %03h never completes", addr));
        break;
      end
      @(negedge clk);
    end
    rdata = tap_rsp_rdata;
    err   = tap_rsp_err;
    @(negedge clk);
    tap_valid = 0;
  endtask

  // ==========================================================================
  // Checked accesses
  // ==========================================================================
  function automatic bit [31:0] lane_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic bit is_bd_go(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                                  bit priv);
    return write && priv && {addr[11:2], 2'b00} == A_BD_CMD && strb[0] && wdata[0];
  endfunction

  task automatic check_rsp(input string who, input bit write, input bit [11:0] addr, input rsp_t exp,
                           input bit [31:0] rdata, input bit err);
    check(err == exp.err, $sformatf("%s %s %03h: pslverr %0d, expected %0d", who,
                                    write ? "write" : "read", addr, err, exp.err));
    if (!write && !exp.err)
      check(rdata == exp.data, $sformatf("%s read %03h: %08h, expected %08h", who, addr, rdata,
                                         exp.data));
  endtask

  task automatic check_dir_log();
    check(mem.log.size() == model.dir_expect.size(),
          $sformatf("direct accesses: %0d seen, %0d expected", mem.log.size(), model.dir_expect.size()));
    while (mem.log.size() > 0 && model.dir_expect.size() > 0) begin
      dir_op_t seen;
      dir_op_t want;
      seen = mem.log.pop_front();
      want = model.dir_expect.pop_front();
      check(seen.slot == want.slot && seen.op == want.op && seen.port == want.port &&
            seen.addr == want.addr && seen.be == want.be &&
            (want.op != OP_WRITE || seen.wdata == want.wdata),
            $sformatf("direct access slot %0d op %0d port %0d addr %0h be %0h, expected slot %0d op %0d port %0d addr %0h be %0h",
                      seen.slot, seen.op, seen.port, seen.addr, seen.be, want.slot, want.op, want.port,
                      want.addr, want.be));
    end
    mem.log.delete();
    model.dir_expect.delete();
  endtask

  task automatic apb(input bit write, input bit [11:0] addr, input bit [31:0] wdata = 0,
                     input bit [3:0] strb = 4'hF, input bit [2:0] prot = 3'b001,
                     output bit [31:0] rdata, output bit err);
    rsp_t exp;
    int   waits;
    exp = model.access(write, addr, wdata, strb, prot[0]);
    apb_xfer(write, addr, wdata, strb, prot, rdata, err, waits);
    check_rsp("APB", write, addr, exp, rdata, err);
    if (exp.bd_go)
      check(waits <= SM_DIR_LAT + 4 || stall_en,
            $sformatf("backdoor command took %0d wait states", waits));
    else if (write) check(waits == 0, $sformatf("write %03h took %0d wait states", addr, waits));
    else check(waits == 1, $sformatf("read %03h took %0d wait states", addr, waits));
    check_dir_log();
  endtask

  task automatic wr(input bit [11:0] addr, input bit [31:0] wdata, input bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit        err;
    apb(1, addr, wdata, strb, 3'b001, rdata, err);
  endtask

  task automatic rd(input bit [11:0] addr, output bit [31:0] rdata);
    bit err;
    apb(0, addr, 0, 4'h0, 3'b001, rdata, err);
  endtask

  task automatic rd_check(input bit [11:0] addr);
    bit [31:0] rdata;
    rd(addr, rdata);
  endtask

  task automatic tap(input bit write, input bit [11:0] addr, input bit [31:0] wdata = 0);
    rsp_t      exp;
    bit [31:0] rdata;
    bit        err;
    int        waits;
    exp = model.access(write, addr, wdata, 4'hF, 1'b1);
    tap_xfer(write, addr, wdata, rdata, err, waits);
    check_rsp("TAP", write, addr, exp, rdata, err);
    if (!exp.bd_go) check(waits == 1, $sformatf("TAP access %03h took %0d cycles", addr, waits));
    check_dir_log();
  endtask

  // ==========================================================================
  // Outputs against the model
  // ==========================================================================
  task automatic check_outputs();
    bit [31:0] elem;
    int        count;
    bit        fast_row;
    bit [31:0] tm;
    @(negedge clk);
    prog_idx = SM_ELEM_W'($urandom);
    presample();
    tm = model.get(A_TESTMODE);
    check(parallel == (model.get(A_MODE) & 1), "parallel output");
    check(log_en == (model.get(A_MODE) >> 3 & 1), "log_en output");
    check(port_mode == (model.get(A_MODE) >> 4 & 3), "port_mode output");
    check(enc_path == (model.get(A_MODE) >> 6 & 1), "enc_path output");
    check(run_busy == model.busy(), "run_busy output");
    check(bg_sel == model.get(A_BGSEL), "bg_sel output");
    check(loops == model.get(A_LOOPS), "loops output");
    check(addr_lo == model.get(A_ADDR_LO), "addr_lo output");
    check(addr_hi == model.get(A_ADDR_HI), "addr_hi output");
    check(pause_len == model.get(A_PAUSE), "pause_len output");
    check(stop_n == model.get(A_STOP_N), "stop_n output");
    check(budget == model.get(A_BUDGET), "budget output");
    check(wait_limit == model.get(A_WAIT_LIMIT), "wait_limit output");
    check(hold_limit == model.get(A_HOLD_LIMIT), "hold_limit output");
    check(qtimeout == model.get(A_QTIMEOUT), "qtimeout output");
    check(testmode_en == tm[8] && testmode_slot == SM_CAND_W'(model.tm_cand()),
          $sformatf("testmode outputs %0d/%0d, expected %0d/%0d", testmode_en, testmode_slot, tm[8],
                    model.tm_cand()));
    for (int r = 0; r < R; r++) begin
      bit [31:0] cfg;
      cfg = model.store[A_ROM_CFG+4*r];
      check(rr_rom_weight[r*4+:4] == cfg[3:0] && rr_rom_group[r*4+:4] == cfg[7:4] &&
            rr_rom_enable[r] == cfg[8] && rr_rom_exp[r*32+:32] == model.store[A_ROM_EXP+4*r] &&
            rr_rom_te_slots[r] == model.store[A_ROM_TE_SLOTS][r],
            $sformatf("ROM %0d setting outputs", r));
    end
    check(rr_rom_fail == (model.rom_fail != 0), "rom_fail output");
    check(rr_te_alarm == (model.rom_te_fail != 0), "te_alarm output");
    for (int s = 0; s < S; s++) begin
      bit [31:0] cfg;
      cfg = model.store[A_SLOT_CFG+4*s];
      check(slot_weight[s*4+:4] == cfg[3:0] && slot_group[s*4+:4] == cfg[7:4] &&
            slot_enable[s] == cfg[8], $sformatf("slot %0d configuration outputs", s));
    end
    check(irq == ((model.int_st & model.get(A_INT_EN)) != 0), "irq output");
    check(run_done == model.done, "run_done output");
    check(run_pass == (model.done && model.pass()), "run_pass output");
    model.prog_read(int'(prog_idx), elem, count, fast_row);
    check(prog_elem == elem, $sformatf("prog_elem[%0d] %08h, expected %08h", prog_idx, prog_elem, elem));
    check(prog_count == count, $sformatf("prog_count %0d, expected %0d", prog_count, count));
    check(prog_fast_row == fast_row, "prog_fast_row output");
    check(seen_start == model.n_start, $sformatf("cmd_start pulses %0d, expected %0d", seen_start,
                                                 model.n_start));
    check(seen_abort == model.n_abort, $sformatf("cmd_abort pulses %0d, expected %0d", seen_abort,
                                                 model.n_abort));
    check(seen_resume == model.n_resume, $sformatf("cmd_resume pulses %0d, expected %0d", seen_resume,
                                                   model.n_resume));
    check(seen_clear == model.n_clear, $sformatf("cmd_fifo_clr pulses %0d, expected %0d", seen_clear,
                                                 model.n_clear));
    check(fifo.q.size() == model.fifo.size(), $sformatf("FIFO level %0d, expected %0d", fifo.q.size(),
                                                       model.fifo.size()));
  endtask

  // ==========================================================================
  // Status drivers
  // ==========================================================================
  // Every change is applied at a falling edge and given two cycles to reach
  // the interrupt edge detectors before the next access.
  task automatic settle();
    repeat (2) @(negedge clk);
  endtask

  task automatic drive_status();
    @(negedge clk);
    seq_busy        = model.seq_busy;
    seq_sess_active = model.sess_active;
    te_busy         = model.te_busy;
    seq_sess_cycles = model.sess_cycles;
    seq_run_cycles  = model.run_cycles;
    seq_sess_count  = model.sess_count;
    fc_stopped      = model.stopped;
    fc_slot_fail    = model.slot_fail;
    for (int s = 0; s < S; s++) fc_fail_count[s*16+:16] = model.fail_count[s];
    sch_tokens_held = model.tokens_held;
    sch_wait_over   = model.wait_over_in;
    sch_wait_cycles = model.wait_cycles;
    sch_unsched     = C'(model.unsched);
    sch_qtimed      = C'(model.qtimed);
    sch_slot_done   = model.slot_done;
    sch_slot_test   = C'(model.slot_test);
    fifo.overflow   = model.overflow;
    rep_loading     = model.rep_loading;
    rep_busy        = model.rep_busy;
    rep_bira_en     = model.bira_en;
    settle();
  endtask

  task automatic run_end(input bit was_aborted);
    @(negedge clk);
    seq_run_end = 1;
    seq_aborted = was_aborted;
    model.run_end(was_aborted);
    @(negedge clk);
    seq_run_end = 0;
    seq_aborted = 0;
    settle();
  endtask

  // one-cycle event pulse: 5 repair, 6 in-field done, 7 in-field fail
  task automatic unit_event(input int bit_index);
    @(negedge clk);
    case (bit_index)
      5: rep_event = 1;
      6: te_done_event = 1;
      default: te_fail_event = 1;
    endcase
    model.unit_event(bit_index);
    @(negedge clk);
    rep_event     = 0;
    te_done_event = 0;
    te_fail_event = 0;
    settle();
  endtask

  task automatic push_records(input int count);
    for (int i = 0; i < count; i++) begin
      bit [45:0] rec;
      rec = {$urandom, $urandom};
      if (model.fifo.size() < FIFO_DEPTH) begin
        model.fifo.push_back(rec);
        fifo.push(rec);
      end
    end
    model.fifo_changed();
    settle();
  endtask

  // A ROM compare: sig_cmp of the key-on or in-field engine, then the
  // collar's answer in the next cycle, as sm_rom_collar gives it.
  task automatic rom_compare(input int rom, input bit in_field, input bit fail,
                             input bit [31:0] sig);
    @(negedge clk);
    if (in_field) te_rom_sig_cmp[rom] = 1;
    else seq_rom_sig_cmp[rom] = 1;
    @(negedge clk);
    seq_rom_sig_cmp = 0;
    te_rom_sig_cmp  = 0;
    rc_sig_done[rom] = 1;
    rc_sig_fail[rom] = fail;
    rc_sig_result[rom*32+:32] = sig;
    if (rst_n) model.rom_compare(rom, in_field, fail, sig);
    @(negedge clk);
    rc_sig_done   = 0;
    rc_sig_fail   = R'($urandom);
    rc_sig_result = {R{$urandom}};
  endtask

  // one-cycle in-field events: TE START accepted, ROM quiesce timeouts
  task automatic te_events(input bit start_pulse, input bit [R-1:0] timed_out);
    @(negedge clk);
    te_start      = start_pulse;
    te_rom_qtimed = timed_out;
    if (rst_n) begin
      if (start_pulse) model.te_start();
      model.rom_te_qtimed |= 4'(timed_out);
    end
    @(negedge clk);
    te_start      = 0;
    te_rom_qtimed = 0;
  endtask

  task automatic random_rom_event();
    case ($urandom_range(0, 5))
      0, 1, 2: rom_compare($urandom_range(0, R - 1), $urandom_range(0, 1), $urandom_range(0, 2) == 0,
                           $urandom);
      3: te_events(1, R'($urandom) & R'($urandom));
      4: te_events(0, R'(1) << $urandom_range(0, R - 1));
      default: te_events(1, 0);
    endcase
  endtask

  task automatic random_status();
    if ($urandom_range(0, 5) == 0) begin
      unit_event($urandom_range(5, 7));
      return;
    end
    if ($urandom_range(0, 4) == 0) begin
      random_rom_event();
      return;
    end
    case ($urandom_range(0, 12))
      0: model.sess_cycles = $urandom;
      1: model.run_cycles = $urandom;
      2: model.sess_count = 16'($urandom);
      3: model.set_stopped(1'($urandom));
      4: model.slot_fail = 16'($urandom) & 16'($urandom);
      5: model.fail_count[$urandom_range(0, S - 1)] = 16'($urandom);
      6: model.tokens_held = 1'($urandom);
      7: model.set_wait_over(1'($urandom));
      8: model.wait_cycles = $urandom;
      9: model.unsched = C'($urandom) & C'($urandom) & C'($urandom);
      10: model.set_qtimed(model.qtimed | (32'(1) << $urandom_range(0, C - 1)));
      11: begin
        model.te_busy     = ($urandom_range(0, 5) == 0);
        model.rep_loading = ($urandom_range(0, 7) == 0);
        model.rep_busy    = ($urandom_range(0, 7) == 0);
      end
      default: model.slot_done = 16'($urandom);
    endcase
    drive_status();
  endtask

  task automatic do_reset(input int cycles = 4);
    @(posedge clk);
    #1 rst_n = 0;
    model.reset();
    fifo.clear();
    mem.log.delete();
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1;
  endtask

  // ==========================================================================
  // Directed tests
  // ==========================================================================
  bit [11:0] all_addrs[$];

  task automatic t_reset_values();
    for (int a = 0; a < MAP_END; a += 4) rd_check(12'(a));
    for (int a = ROM_LO; a < ROM_END; a += 4) rd_check(12'(a));
    rd_check(12'h200);
    rd_check(12'h3FC);
    rd_check(12'hFFC);
    rd_check(12'h8A0);
    check_outputs();
  endtask

  task automatic t_read_write();
    bit [31:0] value;
    foreach (all_addrs[i]) begin
      kind_e     kind;
      bit [31:0] mask;
      bit [31:0] rst;
      reg_info(all_addrs[i], kind, mask, rst);
      if (kind == K_RW || kind == K_RWL || kind == K_RWLT || kind == K_BD || kind == K_RWT) begin
        wr(all_addrs[i], 32'hFFFF_FFFF);
        rd_check(all_addrs[i]);
        wr(all_addrs[i], 32'h0);
        rd_check(all_addrs[i]);
        wr(all_addrs[i], $urandom);
        rd_check(all_addrs[i]);
      end else if (kind == K_RO || kind == K_STICKY) begin
        wr(all_addrs[i], $urandom);
        rd_check(all_addrs[i]);
      end
    end
    // low address bits are ignored
    wr(A_LOOPS | 12'h3, 32'h1234);
    rd(A_LOOPS | 12'h1, value);
    check_outputs();
  endtask

  task automatic t_pstrb();
    for (int i = 0; i < 200; i++) begin
      bit [11:0] addr;
      addr = all_addrs[$urandom_range(0, all_addrs.size() - 1)];
      if (addr == A_CTRL || addr == A_BD_CMD) continue;
      wr(addr, $urandom, 4'($urandom));
      rd_check(addr);
    end
    // no lanes: nothing written, OKAY even where a write would be refused
    wr(A_ID, 32'hFFFF_FFFF, 4'h0);
    wr(12'h200, 32'hFFFF_FFFF, 4'h0);
    wr(A_MODE, 32'hFFFF_FFFF, 4'h0);
    rd_check(A_MODE);
    check_outputs();
  endtask

  task automatic t_pslverr();
    bit [31:0] rdata;
    bit        err;
    // unmapped
    bit [11:0] holes[9] = '{12'h090, 12'h0BC, 12'h200, 12'h290, 12'h2A0, 12'h2BC, 12'h400, 12'h8C0,
                            12'hFFC};
    foreach (holes[i]) begin
      wr(holes[i], 32'h1);
      rd_check(holes[i]);
    end
    // read-only
    wr(A_ID, 0);
    wr(A_STATUS, 32'hFFFF_FFFF);
    wr(A_GEOM + 8, 0);
    wr(A_ROM + 4, 0);
    wr(A_FIFO_DATA1, 0);
    // write-only registers read as zero
    rd_check(A_CTRL);
    rd_check(A_BD_CMD);
    // BD_FLAGS and ECC_GEOM are read-only
    wr(A_BD_FLAGS, 32'h103);
    tap(1, A_BD_FLAGS, 32'h103);
    wr(A_BD_FLAGS, 32'h103, 4'h0);
    wr(A_ECC_GEOM, 32'h0);
    wr(A_ECC_GEOM + 12'h3C, 32'h0);
    // unprivileged writes refused, reads allowed
    apb(1, A_MODE, 32'h3, 4'hF, 3'b000, rdata, err);
    apb(1, A_INT_EN, 32'h1F, 4'hF, 3'b010, rdata, err);
    apb(1, A_BD_DATA0, 32'h5, 4'hF, 3'b110, rdata, err);
    apb(1, A_CTRL, 32'h8, 4'hF, 3'b000, rdata, err);
    apb(0, A_ID, 0, 4'h0, 3'b000, rdata, err);
    apb(0, A_BUDGET, 0, 4'h0, 3'b100, rdata, err);
    // more than one of START, ABORT, RESUME
    wr(A_CTRL, 32'h3);
    wr(A_CTRL, 32'h5);
    wr(A_CTRL, 32'h6);
    wr(A_CTRL, 32'hF);
    check_outputs();
  endtask

  task automatic set_good_config();
    wr(A_MODE, 32'h0);
    wr(A_BGSEL, 32'h1);
    wr(A_ADDR_LO, 0);
    wr(A_ADDR_HI, 32'h3FFF);
    wr(A_TESTMODE, 0);
    wr(A_SLOT_CFG, 32'h101);
  endtask

  task automatic finish_run(input bit was_aborted = 0);
    run_end(was_aborted);
    check_outputs();
  endtask

  task automatic t_start_rules();
    bit [31:0] value;
    set_good_config();

    // START refused for a busy in-field engine or repair unit alone
    for (int unit = 0; unit < 3; unit++) begin
      model.te_busy     = (unit == 0);
      model.rep_loading = (unit == 1);
      model.rep_busy    = (unit == 2);
      drive_status();
      wr(A_CTRL, 1);
      rd_check(A_STATUS);
      check_outputs();
    end
    model.te_busy     = 0;
    model.rep_loading = 0;
    model.rep_busy    = 0;
    drive_status();

    // each refusal rule alone
    wr(A_BGSEL, 0);
    wr(A_CTRL, 1);
    wr(A_BGSEL, 32'h1F);
    wr(A_ADDR_LO, 32'h100);
    wr(A_ADDR_HI, 32'h0FF);
    wr(A_CTRL, 1);
    wr(A_ADDR_HI, 32'h100);
    wr(A_TESTMODE, 32'h103);
    wr(A_CTRL, 1);
    wr(A_TESTMODE, 32'h003);
    for (int s = 0; s < S; s++) wr(A_SLOT_CFG + 12'(4 * s), 32'h0F1);
    wr(A_CTRL, 1);
    wr(A_SLOT_CFG + 12'(4 * 9), 32'h1F1);
    wr(A_MODE, 32'h6);
    wr(A_CTRL, 1);

    // microcode rules
    wr(A_MODE, 32'h4);
    wr(A_PROG, 0);
    wr(A_CTRL, 1);
    wr(A_PROG, 17);
    wr(A_CTRL, 1);
    wr(A_PROG, 2);
    wr(A_UCODE, 32'h0100_000A);
    wr(A_UCODE + 4, 32'h3000_0002);
    wr(A_CTRL, 1);
    wr(A_UCODE + 4, 32'h4000_0002);
    wr(A_CTRL, 1);
    wr(A_UCODE + 4, 32'h0200_0182);
    wr(A_CTRL, 1);
    // a pause alone is fine, an unused element is not checked
    wr(A_UCODE + 4, 32'h0000_0006);
    wr(A_UCODE + 8, 32'hF000_0000);
    check_outputs();
    wr(A_CTRL, 1);
    check_outputs();

    // busy: START refused, config locked, ABORT taken
    wr(A_CTRL, 1);
    foreach (all_addrs[i]) begin
      kind_e     kind;
      bit [31:0] mask;
      bit [31:0] rst;
      reg_info(all_addrs[i], kind, mask, rst);
      if (kind == K_RWL || kind == K_RWLT) wr(all_addrs[i], $urandom);
    end
    wr(A_INT_EN, 32'hFF);
    wr(A_CTRL, 32'h2);
    check_outputs();
    finish_run(1);
    rd_check(A_STATUS);

    // an ABORT taken while BUSY counts even when the run ends normally
    wr(A_CTRL, 1);
    wr(A_CTRL, 32'h2);
    finish_run(0);
    rd_check(A_STATUS);

    // ops past the count may hold anything
    wr(A_UCODE + 4, 32'h01FF_FF1A);
    wr(A_CTRL, 1);
    rd_check(A_STATUS);
    finish_run(0);
    rd_check(A_STATUS);

    // lock follows the sequencer busy input too
    model.seq_busy = 1;
    drive_status();
    wr(A_MODE, 32'h1);
    wr(A_CTRL, 1);
    wr(A_CTRL, 2);
    rd_check(A_STATUS);
    model.seq_busy = 0;
    drive_status();
    wr(A_CTRL, 2);
    wr(A_MODE, 32'h1);
    rd(A_MODE, value);
    check_outputs();

    // an in-field run locks the budget, the hold limit and the slot settings
    model.te_busy = 1;
    drive_status();
    foreach (all_addrs[i]) begin
      kind_e     kind;
      bit [31:0] mask;
      bit [31:0] rst;
      reg_info(all_addrs[i], kind, mask, rst);
      if (kind == K_RWL || kind == K_RWLT) begin
        wr(all_addrs[i], $urandom);
        rd_check(all_addrs[i]);
      end
    end
    check_outputs();
    model.te_busy = 0;
    drive_status();
    wr(A_BUDGET, 32'h12);
    wr(A_HOLD_LIMIT, 32'h345);
    wr(A_SLOT_CFG + 4 * 7, 32'h1A3);
    rd_check(A_BUDGET);
    rd_check(A_SLOT_CFG + 4 * 7);
    check_outputs();
  endtask

  task automatic t_commands();
    set_good_config();
    // RESUME only while stopped, FIFO_CLR any time
    wr(A_CTRL, 32'h4);
    model.set_stopped(1);
    drive_status();
    wr(A_CTRL, 32'h4);
    wr(A_CTRL, 32'h8);
    wr(A_CTRL, 32'hC);
    model.set_stopped(0);
    drive_status();
    // START with FIFO_CLR, ABORT with FIFO_CLR
    push_records(3);
    wr(A_CTRL, 32'h9);
    rd_check(A_FIFO_STAT);
    wr(A_CTRL, 32'hA);
    // command bits outside byte lane 0 are not written
    wr(A_CTRL, 32'h1, 4'hE);
    check_outputs();
    finish_run(1);
    rd_check(A_STATUS);
  endtask

  task automatic t_rom();
    bit [31:0] rdata;
    for (int n = 0; n < 16; n++) rd_check(A_ROM + 12'(4 * n));
    // program read for both ROM algorithms and microcode
    for (int algo = 0; algo < 4; algo++) begin
      wr(A_MODE, 32'(algo << 1));
      for (int i = 0; i < 16; i++) begin
        @(negedge clk);
        prog_idx = SM_ELEM_W'(i);
        presample();
        begin
          bit [31:0] elem;
          int        count;
          bit        fast_row;
          model.prog_read(i, elem, count, fast_row);
          check(prog_elem == elem && prog_count == count && prog_fast_row == fast_row,
                $sformatf("algo %0d element %0d: %08h/%0d/%0d, expected %08h/%0d/%0d", algo, i,
                          prog_elem, prog_count, prog_fast_row, elem, count, fast_row));
        end
      end
    end
    // fast row in a used microcode element only
    wr(A_MODE, 32'h4);
    wr(A_PROG, 3);
    wr(A_UCODE + 12, 32'h1000_0000);
    check_outputs();
    wr(A_UCODE + 8, 32'h1000_0000);
    check_outputs();
    wr(A_MODE, 0);
    rd(A_ROM, rdata);
  endtask

  task automatic t_interrupts();
    wr(A_INT_STATUS, 32'hFF);
    wr(A_INT_EN, 32'h0);
    set_good_config();
    wr(A_CTRL, 1);
    finish_run(0);
    rd_check(A_INT_STATUS);
    check_outputs();
    wr(A_INT_EN, 32'h1);
    check_outputs();
    model.set_stopped(1);
    drive_status();
    model.set_wait_over(1);
    drive_status();
    model.set_qtimed(16'h0010);
    drive_status();
    model.set_qtimed(16'h0030);
    drive_status();
    push_records(FIFO_DEPTH);
    rd_check(A_INT_STATUS);
    for (int b = 5; b < 8; b++) begin
      unit_event(b);
      rd_check(A_INT_STATUS);
    end
    wr(A_INT_EN, 32'hE0);
    check_outputs();
    wr(A_INT_STATUS, 32'h60);
    rd_check(A_INT_STATUS);
    check_outputs();
    wr(A_INT_EN, 32'h1);
    rd_check(A_STATUS);
    rd_check(A_FIFO_STAT);
    // W1C by lane and bit
    wr(A_INT_STATUS, 32'h2, 4'h1);
    rd_check(A_INT_STATUS);
    wr(A_INT_STATUS, 32'h1D, 4'hE);
    rd_check(A_INT_STATUS);
    wr(A_INT_STATUS, 32'hFD);
    rd_check(A_INT_STATUS);
    check_outputs();
    // an event in the cycle of its clear wins
    wr(A_INT_EN, 32'hFF);
    model.set_stopped(0);
    drive_status();
    fork
      wr(A_INT_STATUS, 32'hFF);
      begin
        @(negedge clk);
        fc_stopped = 1;
      end
    join
    model.set_stopped(1);
    settle();
    rd_check(A_INT_STATUS);
    fork
      wr(A_INT_STATUS, 32'h80);
      begin
        @(negedge clk);
        te_fail_event = 1;
        @(negedge clk);
        te_fail_event = 0;
      end
    join
    model.unit_event(7);
    settle();
    rd_check(A_INT_STATUS);
    check_outputs();
    // START clears DONE, ABORTED and WAIT_OVER but no interrupt status
    model.set_wait_over(0);
    model.set_qtimed(0);
    model.set_stopped(0);
    drive_status();
    wr(A_CTRL, 1);
    rd_check(A_STATUS);
    rd_check(A_INT_STATUS);
    finish_run(0);
    rd_check(A_STATUS);
    wr(A_INT_STATUS, 32'hFF);
    wr(A_INT_EN, 0);
    check_outputs();
  endtask

  task automatic t_fifo();
    bit [31:0] rdata;
    wr(A_CTRL, 32'h8);
    rd_check(A_FIFO_DATA0);
    rd_check(A_FIFO_DATA1);
    rd_check(A_FIFO_STAT);
    push_records(5);
    for (int i = 0; i < 7; i++) begin
      rd_check(A_FIFO_STAT);
      rd_check(A_FIFO_DATA0);
      rd_check(A_FIFO_DATA0);
      rd_check(A_FIFO_DATA1);
    end
    model.overflow = 1;
    drive_status();
    rd_check(A_FIFO_STAT);
    push_records(FIFO_DEPTH);
    rd_check(A_FIFO_STAT);
    wr(A_CTRL, 32'h8);
    rd_check(A_FIFO_STAT);
    rd(A_FIFO_DATA0, rdata);
    check_outputs();
  endtask

  // TAP and APB presented in the same cycle
  task automatic pair(input bit tap_write_in, input bit [11:0] tap_addr_in, input bit [31:0] tap_data,
                      input bit apb_write_in, input bit [11:0] apb_addr_in, input bit [31:0] apb_data);
    rsp_t      tap_exp;
    rsp_t      apb_exp;
    bit [31:0] tap_rdata;
    bit [31:0] apb_rdata;
    bit        tap_err;
    bit        apb_err;
    int        tap_waits;
    int        apb_waits;
    tap_exp = model.access(tap_write_in, tap_addr_in, tap_data, 4'hF, 1'b1);
    apb_exp = model.access(apb_write_in, apb_addr_in, apb_data, 4'hF, 1'b1);
    fork
      tap_xfer(tap_write_in, tap_addr_in, tap_data, tap_rdata, tap_err, tap_waits);
      apb_xfer(apb_write_in, apb_addr_in, apb_data, 4'hF, 3'b001, apb_rdata, apb_err, apb_waits);
    join
    check_rsp("TAP", tap_write_in, tap_addr_in, tap_exp, tap_rdata, tap_err);
    check_rsp("APB", apb_write_in, apb_addr_in, apb_exp, apb_rdata, apb_err);
    if (!tap_exp.bd_go && !apb_exp.bd_go) begin
      check(tap_waits == 1, $sformatf("TAP beside APB took %0d cycles", tap_waits));
      check(apb_waits == (apb_write_in ? 1 : 2),
            $sformatf("APB %s beside TAP took %0d wait states", apb_write_in ? "write" : "read",
                      apb_waits));
    end
    check_dir_log();
  endtask

  task automatic t_arbitration();
    set_good_config();
    pair(1, A_MODE, 32'h2, 1, A_MODE, 32'h8);
    rd_check(A_MODE);
    pair(1, A_BGSEL, 32'h0, 1, A_CTRL, 32'h1);
    rd_check(A_STATUS);
    pair(1, A_BGSEL, 32'h3, 1, A_CTRL, 32'h1);
    rd_check(A_STATUS);
    pair(1, A_CTRL, 32'h2, 1, A_LOOPS, 32'h7);
    check_outputs();
    finish_run(1);
    pair(1, A_CTRL, 32'h1, 1, A_LOOPS, 32'h9);
    check_outputs();
    finish_run(0);
    push_records(4);
    pair(0, A_FIFO_DATA1, 0, 0, A_FIFO_DATA1, 0);
    pair(0, A_FIFO_DATA0, 0, 0, A_FIFO_DATA1, 0);
    pair(0, A_STATUS, 0, 1, A_INT_EN, 32'h3);
    pair(1, A_INT_EN, 32'h5, 0, A_INT_EN, 0);
    check_outputs();
  endtask

  task automatic bd_setup(input int slot, input int addr);
    wr(A_BD_ADDR, 32'(slot << 16 | addr));
  endtask

  task automatic t_backdoor();
    bit [31:0] rdata;
    set_good_config();
    // refused: slot not in test mode, busy, session running
    bd_setup(3, 12);
    wr(A_BD_CMD, 32'h1);
    wr(A_BD_CMD, 32'h1FF3);
    model.slot_test = 16'h0008;
    drive_status();
    model.seq_busy = 1;
    drive_status();
    wr(A_BD_CMD, 32'h1);
    model.seq_busy = 0;
    model.sess_active = 1;
    drive_status();
    wr(A_BD_CMD, 32'h1);
    model.sess_active = 0;
    model.te_busy = 1;
    drive_status();
    wr(A_BD_CMD, 32'h1);
    model.te_busy = 0;
    drive_status();
    rd_check(A_STATUS);
    // GO clear does nothing
    wr(A_BD_CMD, 32'h1FF2);

    // served: read, write by lanes, read back
    wr(A_BD_CMD, 32'h1);
    rd_check(A_BD_DATA0);
    rd_check(A_BD_DATA1);
    rd_check(A_BD_DATA2);
    wr(A_BD_DATA0, 32'h0123_4567);
    wr(A_BD_DATA1, 32'h89AB_CDEF);
    wr(A_BD_DATA2, 32'hFFFF_FF5A);
    wr(A_BD_CMD, 32'h0A53);
    wr(A_BD_CMD, 32'h1);
    rd_check(A_BD_DATA0);
    rd_check(A_BD_DATA1);
    rd_check(A_BD_DATA2);

    // every slot, random addresses and lanes, from both masters
    for (int i = 0; i < 60; i++) begin
      int slot;
      slot = $urandom_range(0, S - 1);
      model.slot_test = 16'(1) << slot;
      drive_status();
      rd_check(A_STATUS);
      bd_setup(slot, $urandom_range(0, sm_cfg_words(slot) - 1));
      if ($urandom_range(0, 1)) begin
        wr(A_BD_DATA0, $urandom);
        wr(A_BD_DATA1, $urandom);
        wr(A_BD_DATA2, $urandom);
        if ($urandom_range(0, 1)) wr(A_BD_CMD, {19'd0, 9'($urandom), 2'd0, 2'b11});
        else tap(1, A_BD_CMD, {19'd0, 9'($urandom), 2'd0, 2'b11});
      end
      if ($urandom_range(0, 1)) wr(A_BD_CMD, 32'h1);
      else tap(1, A_BD_CMD, 32'h1);
      rd_check(A_BD_DATA0);
      rd_check(A_BD_DATA1);
      rd_check(A_BD_DATA2);
    end

    // TAP beside a backdoor command from APB: the TAP waits its turn
    model.slot_test = 16'h0001;
    drive_status();
    bd_setup(0, 77);
    pair(1, A_INT_EN, 32'h4, 1, A_BD_CMD, 32'h1);
    pair(1, A_BD_CMD, 32'h1, 0, A_BD_DATA1, 0);

    // slot stalls, then the slot leaves test mode while the request waits
    dir_stall_hold(0, 1);
    fork
      begin
        bit [31:0] rd_value;
        bit        err;
        int        waits;
        apb_xfer(1, A_BD_CMD, 32'h1, 4'hF, 3'b001, rd_value, err, waits);
        check(err, "backdoor command whose slot left test mode completes without error");
      end
      begin
        repeat (4) @(negedge clk);
        sch_slot_test = 0;
      end
    join
    model.slot_test = 0;
    dir_stall_hold(0, 0);
    drive_status();
    check(mem.log.size() == 0, "dropped backdoor command reached the port");
    mem.log.delete();

    // random stalls
    stall_en = 1;
    model.slot_test = 16'h0400;
    drive_status();
    for (int i = 0; i < 10; i++) begin
      bd_setup(10, $urandom_range(0, 776));
      wr(A_BD_CMD, {19'd0, 9'($urandom), 2'd0, 2'($urandom_range(1, 3) | 1)});
      rd(A_BD_DATA0, rdata);
    end
    stall_en = 0;
    @(negedge clk);
    dir_stall = 0;
    model.slot_test = 0;
    drive_status();
    check_outputs();
  endtask

  task automatic dir_stall_hold(input int slot, input bit value);
    @(negedge clk);
    dir_stall[slot] = value;
  endtask

  // ==========================================================================
  // ECC events, sticky bits and backdoor
  // ==========================================================================
  // One cycle of collar events, bit m for slot m. The task returns so that
  // the next access starts its setup phase exactly three cycles after the
  // event cycle, the earliest read that must see it.
  task automatic ecc_events(input bit [S-1:0] corr_a, input bit [S-1:0] corr_b,
                            input bit [S-1:0] uncorr_a, input bit [S-1:0] uncorr_b,
                            input bit [S-1:0] partial, input bit [S-1:0] enc_fail);
    @(negedge clk);
    ev_corr_a   = corr_a;
    ev_corr_b   = corr_b;
    ev_uncorr_a = uncorr_a;
    ev_uncorr_b = uncorr_b;
    ev_partial  = partial;
    ev_enc_fail = enc_fail;
    if (rst_n) begin
      model.ecc_event(EV_CORR, corr_a | corr_b);
      model.ecc_event(EV_UNCORR, uncorr_a | uncorr_b);
      model.ecc_event(EV_PARTIAL, partial);
      model.ecc_event(EV_ENC_FAIL, enc_fail);
    end
    @(negedge clk);
    ev_corr_a   = 0;
    ev_corr_b   = 0;
    ev_uncorr_a = 0;
    ev_uncorr_b = 0;
    ev_partial  = 0;
    ev_enc_fail = 0;
    @(negedge clk);
  endtask

  task automatic ecc_one(input int kind, input int slot, input bit port_b);
    bit [S-1:0] hot;
    hot = S'(1) << slot;
    case (kind)
      EV_CORR:    ecc_events(port_b ? '0 : hot, port_b ? hot : '0, '0, '0, '0, '0);
      EV_UNCORR:  ecc_events('0, '0, port_b ? '0 : hot, port_b ? hot : '0, '0, '0);
      EV_PARTIAL: ecc_events('0, '0, '0, '0, hot, '0);
      default:    ecc_events('0, '0, '0, '0, '0, hot);
    endcase
  endtask

  task automatic ecc_read_all();
    rd_check(A_ECC_CORR);
    rd_check(A_ECC_UNCORR);
    rd_check(A_ECC_PARTIAL);
    rd_check(A_ECC_ENC_FAIL);
    rd_check(A_INT_STATUS);
  endtask

  task automatic t_ecc_regs();
    bit [15:0] ecc_mask;
    ecc_mask = model.ecc_slots();
    wr(A_INT_STATUS, 32'h1FF);
    wr(A_INT_EN, 32'h100);
    for (int n = 0; n < 16; n++) rd_check(A_ECC_GEOM + 12'(4 * n));
    for (int n = 0; n < 16; n++) rd_check(A_GEOM + 12'(4 * n));
    ecc_read_all();
    check_outputs();

    // each event kind on each slot and port, read at the earliest cycle
    for (int kind = 0; kind < 4; kind++) begin
      for (int slot = 0; slot < S; slot++) begin
        for (int port_b = 0; port_b < 2; port_b++) begin
          ecc_one(kind, slot, port_b[0]);
          rd_check(A_ECC_CORR + 12'(4 * kind));
          rd_check(A_INT_STATUS);
          check_outputs();
          wr(A_INT_STATUS, 32'h100);
        end
      end
      // W1C by lane and bit
      wr(A_ECC_CORR + 12'(4 * kind), 32'h0000_0004);
      rd_check(A_ECC_CORR + 12'(4 * kind));
      wr(A_ECC_CORR + 12'(4 * kind), 32'hFFFF_FFFF, 4'h2);
      rd_check(A_ECC_CORR + 12'(4 * kind));
      wr(A_ECC_CORR + 12'(4 * kind), 32'hFFFF_FFFF, 4'hC);
      rd_check(A_ECC_CORR + 12'(4 * kind));
      wr(A_ECC_CORR + 12'(4 * kind), 32'hFFFF_FFFF);
      rd_check(A_ECC_CORR + 12'(4 * kind));
    end

    // every slot at once, and every kind in one cycle
    ecc_events('1, '0, '0, '1, '1, '1);
    ecc_read_all();
    ecc_events('0, '1, '1, '0, '0, '0);
    ecc_read_all();

    // the interrupt is raised again while the sticky bit is still set
    wr(A_INT_STATUS, 32'h100);
    rd_check(A_INT_STATUS);
    check_outputs();
    ecc_one(EV_CORR, 0, 1);
    rd_check(A_INT_STATUS);
    check_outputs();
    wr(A_INT_STATUS, 32'h100);
    ecc_one(EV_ENC_FAIL, 2, 0);
    rd_check(A_INT_STATUS);
    check_outputs();

    // an event in the cycle before the write that clears it, in its setup
    // cycle, where the write is taken, or in its access cycle stays set
    for (int at = 0; at < 3; at++) begin
      fork
        begin
          if (at == 0) @(negedge clk);
          wr(A_ECC_UNCORR, 32'hFFFF);
        end
        begin
          @(negedge clk);
          if (at == 2) @(negedge clk);
          ev_uncorr_b = 16'h0004;
          @(negedge clk);
          ev_uncorr_b = 16'h0;
        end
      join
      model.ecc_event(EV_UNCORR, 16'h0004);
      settle();
      rd_check(A_ECC_UNCORR);
      rd_check(A_INT_STATUS);
    end

    // an accepted START clears ECC_ENC_FAIL alone, a refused one nothing
    ecc_events('1, '0, '1, '0, '1, '1);
    set_good_config();
    wr(A_BGSEL, 32'h0);
    wr(A_CTRL, 1);
    ecc_read_all();
    wr(A_BGSEL, 32'h1);
    wr(A_CTRL, 1);
    ecc_read_all();
    ecc_one(EV_ENC_FAIL, 6, 0);
    rd_check(A_ECC_ENC_FAIL);
    finish_run(0);
    rd_check(A_ECC_ENC_FAIL);

    // bursts in consecutive cycles, then the core reset clears every bit
    for (int i = 0; i < 40; i++) begin
      @(negedge clk);
      ev_corr_a   = S'($urandom) & S'($urandom);
      ev_corr_b   = S'($urandom) & S'($urandom);
      ev_uncorr_a = S'($urandom) & S'($urandom) & S'($urandom);
      ev_uncorr_b = S'($urandom) & S'($urandom) & S'($urandom);
      ev_partial  = S'($urandom) & S'($urandom) & S'($urandom);
      ev_enc_fail = S'($urandom) & S'($urandom);
      model.ecc_event(EV_CORR, ev_corr_a | ev_corr_b);
      model.ecc_event(EV_UNCORR, ev_uncorr_a | ev_uncorr_b);
      model.ecc_event(EV_PARTIAL, ev_partial);
      model.ecc_event(EV_ENC_FAIL, ev_enc_fail);
      if (i % 8 == 7) begin
        ecc_events('0, '0, '0, '0, '0, '0);
        ecc_read_all();
        wr(A_ECC_CORR + 12'(4 * $urandom_range(0, 3)), $urandom);
        wr(A_INT_STATUS, 32'h100);
      end
    end
    ecc_events('0, '0, '0, '0, '0, '0);
    ecc_read_all();
    check_outputs();
    do_reset(4);
    ecc_read_all();
    check_outputs();
    check(ecc_mask != 0, "the delivered table has no ECC slot");
  endtask

  task automatic t_ecc_start();
    set_good_config();
    model.bira_en = 0;
    drive_status();

    // encoder path: refused without the walking background or with BIRA_EN
    wr(A_MODE, 32'h40);
    check_outputs();
    for (int bg = 0; bg < 32; bg++) begin
      wr(A_BGSEL, 32'(bg));
      wr(A_CTRL, 1);
      rd_check(A_STATUS);
      if (model.run_busy) finish_run(0);
    end
    model.bira_en = 1;
    drive_status();
    wr(A_BGSEL, 32'h10);
    wr(A_CTRL, 1);
    wr(A_BGSEL, 32'h1F);
    wr(A_CTRL, 1);
    rd_check(A_STATUS);

    // without the encoder path neither rule applies
    wr(A_MODE, 32'h0);
    wr(A_BGSEL, 32'h1);
    wr(A_CTRL, 1);
    rd_check(A_STATUS);
    // MODE, with ENC_PATH, is locked while busy
    wr(A_MODE, 32'h40);
    check_outputs();
    finish_run(0);
    model.bira_en = 0;
    drive_status();
    wr(A_MODE, 32'h48);
    wr(A_BGSEL, 32'h11);
    wr(A_CTRL, 1);
    check_outputs();
    finish_run(0);
    wr(A_MODE, 32'h0);
    wr(A_BGSEL, 32'h1);
    check_outputs();
  endtask

  // raw codeword into a memory word through the backdoor
  task automatic bd_raw_write(input int slot, input int addr, input bit [71:0] word,
                              input bit use_tap = 0);
    bd_setup(slot, addr);
    wr(A_BD_DATA0, word[31:0]);
    wr(A_BD_DATA1, word[63:32]);
    wr(A_BD_DATA2, {24'd0, word[71:64]});
    if (use_tap) tap(1, A_BD_CMD, 32'h1FF3);
    else wr(A_BD_CMD, 32'h1FF3);
  endtask

  task automatic bd_decoded(input int slot, input int addr, input bit port_b, input bit use_tap = 0);
    bd_setup(slot, addr);
    if (use_tap) tap(1, A_BD_CMD, port_b ? 32'hD : 32'h5);
    else wr(A_BD_CMD, port_b ? 32'hD : 32'h5);
    rd_check(A_BD_DATA0);
    rd_check(A_BD_DATA1);
    rd_check(A_BD_DATA2);
    rd_check(A_BD_FLAGS);
  endtask

  task automatic t_ecc_backdoor();
    int ecc_two_port[$];
    int ecc_one_port[$];
    int plain_two_port[$];
    int plain_one_port[$];
    set_good_config();
    for (int slot = 0; slot < S; slot++) begin
      if (slot_ecc(slot) && slot_two_port(slot)) ecc_two_port.push_back(slot);
      else if (slot_ecc(slot)) ecc_one_port.push_back(slot);
      else if (slot_two_port(slot)) plain_two_port.push_back(slot);
      else plain_one_port.push_back(slot);
    end
    check(ecc_two_port.size() > 0 && ecc_one_port.size() > 0 && plain_two_port.size() > 0 &&
          plain_one_port.size() > 0, "the delivered table lacks a slot kind for the backdoor test");
    if (n_fail != 0) return;

    // every combination of WRITE, DECODE and PORT on each kind of slot, in
    // test mode, and GO clear with them
    begin
      int        kinds[4];
      bit [31:0] cmds[$];
      kinds = '{ecc_two_port[0], ecc_one_port[0], plain_two_port[0], plain_one_port[0]};
      for (int bits = 0; bits < 8; bits++) cmds.push_back(32'h1 | 32'(bits << 1));
      cmds.push_back(32'h1FFF);
      cmds.push_back(32'h1FFE);
      foreach (kinds[k]) begin
        model.slot_test = 16'(1) << kinds[k];
        drive_status();
        bd_setup(kinds[k], k + 1);
        foreach (cmds[c]) begin
          if (c % 3 == 2) tap(1, A_BD_CMD, cmds[c]);
          else wr(A_BD_CMD, cmds[c]);
          rd_check(A_BD_FLAGS);
        end
      end
    end

    // STATUS.BUSY refuses the backdoor from the START on, before the
    // sequencer reports busy
    model.slot_test = 16'(1) << ecc_two_port[0];
    drive_status();
    bd_setup(ecc_two_port[0], 5);
    wr(A_CTRL, 1);
    wr(A_BD_CMD, 32'hD);
    tap(1, A_BD_CMD, 32'h1);
    finish_run(0);
    wr(A_BD_CMD, 32'hD);
    rd_check(A_BD_FLAGS);

    // a decoded read of a slot not in test mode is refused as before
    model.slot_test = 16'(1) << ecc_one_port[0];
    drive_status();
    bd_setup(ecc_two_port[0], 0);
    wr(A_BD_CMD, 32'hD);
    rd_check(A_BD_FLAGS);

    // codewords with no, one and two flipped bits on every ECC slot and port
    for (int slot = 0; slot < S; slot++) begin
      int width;
      if (!slot_ecc(slot)) continue;
      width = sm_cfg_width(slot);
      model.slot_test = 16'(1) << slot;
      drive_status();
      for (int i = 0; i < 24; i++) begin
        bit [71:0] data;
        bit [71:0] word;
        int        addr;
        int        flips;
        data  = {$urandom, $urandom, $urandom} & ((72'd1 << data_bits(slot)) - 1);
        word  = encode(slot, data);
        flips = i % 3;
        for (int f = 0; f < flips; f++) word[$urandom_range(0, width - 1)] ^= 1'b1;
        addr = $urandom_range(0, sm_cfg_words(slot) - 1);
        bd_raw_write(slot, addr, word, i[2]);
        bd_decoded(slot, addr, slot_two_port(slot) && i[0], i[3]);
        // a raw read after it clears the flags
        if (i % 6 == 5) begin
          wr(A_BD_CMD, 32'h1);
          rd_check(A_BD_FLAGS);
          rd_check(A_BD_DATA2);
        end
      end
    end

    // a single flip at every position of one codeword, on each port
    begin
      int slot;
      int width;
      bit [71:0] data;
      slot  = ecc_two_port[0];
      width = sm_cfg_width(slot);
      data  = {$urandom, $urandom, $urandom} & ((72'd1 << data_bits(slot)) - 1);
      model.slot_test = 16'(1) << slot;
      drive_status();
      for (int b = 0; b < width; b++) begin
        bit [71:0] word;
        word    = encode(slot, data);
        word[b] = ~word[b];
        bd_raw_write(slot, 9, word);
        bd_decoded(slot, 9, b[0]);
      end
    end

    // a write completes with the flags cleared
    bd_decoded(ecc_two_port[0], 9, 0);
    wr(A_BD_CMD, 32'h1FF3);
    rd_check(A_BD_FLAGS);
    model.slot_test = 0;
    drive_status();
    check_outputs();
  endtask

  task automatic t_reset_traffic();
    bit [31:0] rdata;
    bit        err;
    int        waits;
    rsp_t      exp;

    // reset in the access phase of a write: it completes after reset
    wr(A_BUDGET, 32'h12);
    fork
      apb_xfer(1, A_MODE, 32'h9, 4'hF, 3'b001, rdata, err, waits);
      begin
        @(negedge clk);
        @(negedge clk);
        #1 rst_n = 0;
        model.reset();
        fifo.clear();
        repeat (4) @(posedge clk);
        #1 rst_n = 1;
      end
    join
    exp = model.access(1, A_MODE, 32'h9, 4'hF, 1);
    check(!err, "write held over reset completes with an error");
    rd_check(A_MODE);
    rd_check(A_BUDGET);

    // reset in the wait state of a read
    wr(A_INT_EN, 32'h7);
    fork
      apb_xfer(0, A_INT_EN, 0, 4'h0, 3'b001, rdata, err, waits);
      begin
        @(negedge clk);
        @(negedge clk);
        @(posedge clk);
        #1 rst_n = 0;
        model.reset();
        fifo.clear();
        repeat (5) @(posedge clk);
        #1 rst_n = 1;
      end
    join
    exp = model.access(0, A_INT_EN, 0, 4'h0, 1);
    check(!err && rdata == exp.data, $sformatf("read held over reset returns %08h", rdata));

    // reset during a backdoor command
    model.slot_test = 16'h0002;
    drive_status();
    bd_setup(1, 5);
    fork
      apb_xfer(1, A_BD_CMD, 32'h1, 4'hF, 3'b001, rdata, err, waits);
      begin
        repeat (3) @(negedge clk);
        #1 rst_n = 0;
        model.reset();
        fifo.clear();
        mem.log.delete();
        repeat (4) @(posedge clk);
        #1 rst_n = 1;
      end
    join
    exp = model.access(1, A_BD_CMD, 32'h1, 4'hF, 1);
    check(err == exp.err, "backdoor command held over reset");
    check_dir_log();
    model.slot_test = 0;
    drive_status();

    // an access in the first cycle after reset, then one from the TAP
    @(posedge clk);
    #1 rst_n = 0;
    model.reset();
    fifo.clear();
    repeat (4) @(posedge clk);
    #1 rst_n = 1;
    wr(A_LOOPS, 32'h55);
    rd_check(A_LOOPS);

    @(posedge clk);
    #1 rst_n = 0;
    model.reset();
    repeat (4) @(posedge clk);
    #1 rst_n = 1;
    rd_check(A_LOOPS);

    @(posedge clk);
    #1 rst_n = 0;
    model.reset();
    repeat (4) @(posedge clk);
    #1 rst_n = 1;
    tap(1, A_PAUSE, 32'h77);
    rd_check(A_PAUSE);
    check_outputs();
  endtask

  // ==========================================================================
  // ROM slot window
  // ==========================================================================
  task automatic rom_read_all();
    for (int a = ROM_LO; a < ROM_END; a += 4) rd_check(12'(a));
    rd_check(A_STATUS);
    rd_check(A_INT_STATUS);
  endtask

  task automatic t_rom_window();
    bit [31:0] rdata;
    bit [31:0] refused_targets[3] = '{32'h12_0007, 32'h13_0007, 32'h01_0007};
    set_good_config();
    wr(A_INT_STATUS, 32'h1FF);

    // settings, absent ROM 3 refused, absent mask bits ignored
    for (int r = 0; r < ROM_MAX; r++) begin
      wr(A_ROM_CFG + 12'(4 * r), 32'hFFFF_F000 | 32'(r * 16 + 3));
      wr(A_ROM_EXP + 12'(4 * r), $urandom);
      wr(A_ROM_EXP + 12'(4 * r), $urandom, 4'($urandom));
    end
    wr(A_ROM_TE_SLOTS, 32'hFFFF_FFFF);
    wr(A_ROM_TE_SLOTS, 32'h0000_0002, 4'h1);
    wr(A_ROM_TE_SLOTS, 32'h0000_0005, 4'h2);
    rom_read_all();
    check_outputs();

    // unmapped words of the window and read-only words
    wr(12'h51C, 32'h1);
    rd_check(12'h51C);
    rd_check(12'h570);
    wr(12'h570, 32'h1);
    rd_check(12'h5FC);
    wr(A_ROM_DONE, 32'hF);
    wr(A_ROM_GEOM, 32'h0);
    wr(A_ROM_SIG + 4, 32'h0);
    wr(A_ROM_TE_SIG + 8, 32'h0);
    wr(A_ROM_GEOM + 12, 32'h0, 4'h0);

    // START with nothing enabled, then with a ROM alone whatever the
    // pattern registers hold
    for (int slot = 0; slot < S; slot++) wr(A_SLOT_CFG + 12'(4 * slot), 32'h001);
    for (int r = 0; r < R; r++) wr(A_ROM_CFG + 12'(4 * r), 32'h001);
    wr(A_CTRL, 1);
    rd_check(A_STATUS);
    wr(A_BGSEL, 0);
    wr(A_ADDR_LO, 32'h200);
    wr(A_ADDR_HI, 32'h100);
    wr(A_MODE, 32'h46);
    model.bira_en = 1;
    drive_status();
    wr(A_ROM_CFG + 12'(4 * (R - 1)), 32'h123);
    wr(A_CTRL, 1);
    rd_check(A_STATUS);
    check_outputs();

    // locked while BUSY except ROM_TE_SLOTS
    wr(A_ROM_CFG, 32'h1FF);
    wr(A_ROM_EXP + 4, 32'h1234_5678);
    wr(A_ROM_TE_SLOTS, 32'h6);
    rd_check(A_ROM_TE_SLOTS);
    wr(A_TESTMODE, 32'h010);

    // verdicts of key-on compares: the first failing signature is kept
    rom_compare(0, 0, 0, 32'hAE4F_B2A7);
    rom_read_all();
    rom_compare(1, 0, 1, 32'h1111_1111);
    rom_compare(1, 0, 0, 32'h2222_2222);
    rom_compare(1, 0, 1, 32'h3333_3333);
    rom_compare(2, 0, 0, 32'h4444_4444);
    rom_compare(2, 0, 0, 32'h5555_5555);
    rom_read_all();
    check_outputs();
    finish_run(0);
    rom_read_all();

    // a ROM dropped or skipped by the scheduler fails the run and raises
    // QTIMEOUT
    model.set_qtimed(32'(1) << (S + 2));
    drive_status();
    rom_read_all();
    model.set_qtimed(0);
    model.unsched = 32'(1) << (S + 1);
    drive_status();
    rom_read_all();
    model.unsched = 0;
    drive_status();

    // START clears the key-on verdicts, not the in-field ones
    rom_compare(2, 1, 1, 32'h6666_6666);
    te_events(0, 3'b101);
    wr(A_CTRL, 1);
    rom_read_all();
    check_outputs();
    rom_compare(0, 0, 0, 32'h7777_7777);
    finish_run(0);
    rom_read_all();
    check_outputs();

    // in-field compares: every signature is kept, TE START clears
    rom_compare(0, 1, 0, 32'h8888_8888);
    rom_compare(1, 1, 1, 32'h9999_9999);
    rom_compare(1, 1, 0, 32'hAAAA_AAAA);
    rom_read_all();
    check_outputs();
    te_events(1, 0);
    rom_read_all();
    check_outputs();

    // an in-field run locks ROM_TE_SLOTS, ROM_CFG and ROM_EXP
    model.te_busy = 1;
    drive_status();
    wr(A_ROM_TE_SLOTS, 32'h1);
    wr(A_ROM_CFG + 4, 32'h1F1);
    wr(A_ROM_EXP, 32'h1);
    rd_check(A_ROM_TE_SLOTS);
    wr(A_CTRL, 1);
    te_events(1, 3'b010);
    rom_read_all();
    model.te_busy = 0;
    drive_status();
    check_outputs();

    // TESTMODE naming a ROM: candidate index, refusal of an absent ROM
    wr(A_TESTMODE, 32'h110);
    check_outputs();
    model.slot_test = 32'(1) << S;
    drive_status();
    rd_check(A_STATUS);
    wr(A_TESTMODE, 32'h113);
    wr(A_TESTMODE, 32'h11F);
    wr(A_TESTMODE, 32'h11E);
    rd_check(A_TESTMODE);
    check_outputs();
    wr(A_TESTMODE, 32'h01B);
    check_outputs();
    wr(A_TESTMODE, 32'h100, 4'h2);
    rd_check(A_TESTMODE);
    wr(A_TESTMODE, 32'h002);
    check_outputs();
    wr(A_TESTMODE, 32'h112);
    model.slot_test = 32'(1) << (S + 2);
    drive_status();
    rd_check(A_STATUS);

    // backdoor reads of a ROM in test mode
    for (int i = 0; i < 12; i++) begin
      int r;
      r = $urandom_range(0, R - 1);
      model.slot_test = 32'(1) << (S + r);
      drive_status();
      wr(A_BD_ADDR, 32'h10_0000 | 32'(r) << 16 | 32'($urandom_range(0, 3)) << 18 |
         32'($urandom_range(0, sm_cfg_rom_words(r) - 1)));
      if ($urandom_range(0, 1)) wr(A_BD_CMD, 32'h1);
      else tap(1, A_BD_CMD, 32'h1);
      rd_check(A_BD_DATA0);
      rd_check(A_BD_DATA1);
      rd_check(A_BD_DATA2);
      rd_check(A_BD_FLAGS);
    end
    // refused: WRITE, DECODE, PORT, another ROM, an absent ROM, a RAM slot
    // of the same number, busy
    model.slot_test = 32'(1) << (S + 1);
    drive_status();
    wr(A_BD_ADDR, 32'h11_0007);
    wr(A_BD_CMD, 32'h1FF3);
    wr(A_BD_CMD, 32'h5);
    wr(A_BD_CMD, 32'hD);
    wr(A_BD_CMD, 32'h9);
    foreach (refused_targets[i]) begin
      wr(A_BD_ADDR, refused_targets[i]);
      wr(A_BD_CMD, 32'h1);
    end
    wr(A_BD_ADDR, 32'h11_0007);
    model.sess_active = 1;
    drive_status();
    wr(A_BD_CMD, 32'h1);
    model.sess_active = 0;
    drive_status();
    wr(A_BD_CMD, 32'h1);
    rd_check(A_BD_DATA0);
    rd_check(A_BD_ADDR);
    model.slot_test = 0;
    drive_status();
    wr(A_TESTMODE, 32'h0);

    // a core reset returns every ROM register to its reset value
    rom_compare(1, 0, 1, 32'hBBBB_BBBB);
    rom_compare(1, 1, 1, 32'hCCCC_CCCC);
    do_reset();
    drive_status();
    rom_read_all();
    check_outputs();
    model.bira_en = 0;
    drive_status();
    set_good_config();
    rd(A_STATUS, rdata);
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  function automatic bit [11:0] pick_addr();
    if ($urandom_range(0, 9) < 8) return all_addrs[$urandom_range(0, all_addrs.size() - 1)];
    return 12'($urandom);
  endfunction

  function automatic bit [31:0] pick_data(bit [11:0] addr);
    bit [11:0] w;
    w = {addr[11:2], 2'b00};
    if (w == A_CTRL) return 32'($urandom_range(0, 15));
    if (w == A_MODE) return 32'($urandom_range(0, 127)) & ($urandom_range(0, 3) ? 32'h3B : 32'h7F);
    if (w == A_BGSEL) return $urandom_range(0, 4) ? 32'h1F : 32'($urandom_range(0, 31));
    if (w == A_PROG) return 32'($urandom_range(0, 18));
    if (w == A_TESTMODE) begin
      case ($urandom_range(0, 5))
        0: return 32'h100;
        1: return 32'h110 | 32'($urandom_range(0, 15));
        2: return 32'h010 | 32'($urandom_range(0, 15));
        default: return 32'(slot_pick());
      endcase
    end
    if (w == A_ROM_TE_SLOTS) return 32'($urandom_range(0, 15)) | ($urandom_range(0, 7) ? 0 : $urandom);
    if (w >= A_ROM_CFG && w < A_ROM_EXP)
      return $urandom_range(0, 1) ? 32'($urandom_range(0, 511)) : $urandom;
    if (w >= A_UCODE && w < A_ROM) return $urandom_range(0, 3) ? ($urandom & 32'h4F00_0249) : $urandom;
    if (w == A_ADDR_LO) return 32'($urandom_range(0, 40));
    if (w == A_BD_ADDR)
      return ($urandom_range(0, 3) ? 0 : 32'h10_0000 | 32'($urandom_range(0, 3)) << 18) |
          32'(slot_pick() << 16 | $urandom_range(0, 63));
    if (w == A_BD_CMD) return {19'd0, 9'($urandom), 2'($urandom_range(0, 2) ? 0 : $urandom),
                               2'($urandom_range(0, 3) | ($urandom_range(0, 3) ? 1 : 0))};
    return $urandom;
  endfunction

  function automatic int slot_pick();
    return $urandom_range(0, S - 1);
  endfunction

  task automatic t_random(input int count);
    for (int i = 0; i < count; i++) begin
      int choice;
      choice = $urandom_range(0, 99);
      if (choice < 50) begin
        bit [11:0] addr;
        bit        write;
        bit [3:0]  strb;
        bit [2:0]  prot;
        bit [31:0] rdata;
        bit        err;
        addr  = pick_addr();
        write = $urandom_range(0, 1);
        strb  = $urandom_range(0, 3) ? 4'hF : 4'($urandom);
        prot  = 3'($urandom) | ($urandom_range(0, 7) ? 3'b001 : 3'b000);
        apb(write, addr, pick_data(addr), strb, prot, rdata, err);
      end else if (choice < 62) begin
        bit [11:0] addr;
        addr = pick_addr();
        tap($urandom_range(0, 1), addr, pick_data(addr));
      end else if (choice < 72) begin
        bit [11:0] tap_a;
        bit [11:0] apb_a;
        tap_a = pick_addr();
        apb_a = pick_addr();
        pair($urandom_range(0, 1), tap_a, pick_data(tap_a), $urandom_range(0, 1), apb_a, pick_data(apb_a));
      end else if (choice < 82) random_status();
      else if (choice < 86) begin
        model.seq_busy = $urandom_range(0, 3) == 0;
        model.sess_active = $urandom_range(0, 3) == 0;
        model.te_busy = $urandom_range(0, 3) == 0;
        model.slot_test = $urandom_range(0, 1) ? 32'(1) << $urandom_range(0, C - 1) : C'($urandom);
        drive_status();
      end else if (choice < 88) push_records($urandom_range(1, 12));
      else if (choice < 90) begin
        if ($urandom_range(0, 3) == 0) begin
          model.bira_en = $urandom_range(0, 1);
          drive_status();
        end else begin
          ecc_events(S'($urandom) & S'($urandom), S'($urandom) & S'($urandom),
                     S'($urandom) & S'($urandom), S'($urandom) & S'($urandom),
                     S'($urandom) & S'($urandom), S'($urandom) & S'($urandom));
        end
      end
      else if (choice < 94) begin
        if (model.run_busy) finish_run($urandom_range(0, 1));
      end else if (choice < 99) check_outputs();
      else begin
        do_reset($urandom_range(3, 6));
        drive_status();
      end
    end
    check_outputs();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  task automatic phase(input string name);
    $display("-- %s at cycle %0d", name, cycle);
  endtask

  initial begin
    model = new();
    fifo  = new();
    mem   = new();
    if (R != ROMS || S != SLOTS) $fatal(1, "the bench model is written for the delivered table");
    begin
      bit [11:0] words[$];
      map_words(words);
      foreach (words[i]) begin
        kind_e     kind;
        bit [31:0] mask;
        bit [31:0] rst;
        reg_info(words[i], kind, mask, rst);
        if (kind != K_NONE) all_addrs.push_back(words[i]);
      end
    end
    $display("regs unit testbench, %0d mapped words", all_addrs.size());

    #1 rst_n = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1;

    phase("reset_values");
    t_reset_values();
    phase("read_write");
    t_read_write();
    phase("pstrb");
    t_pstrb();
    phase("pslverr");
    t_pslverr();
    phase("start_rules");
    t_start_rules();
    phase("commands");
    t_commands();
    phase("rom");
    t_rom();
    phase("interrupts");
    t_interrupts();
    phase("fifo");
    t_fifo();
    phase("arbitration");
    t_arbitration();
    phase("backdoor");
    t_backdoor();
    phase("ecc_regs");
    t_ecc_regs();
    phase("ecc_start");
    t_ecc_start();
    phase("ecc_backdoor");
    t_ecc_backdoor();
    phase("rom_window");
    t_rom_window();
    phase("reset_traffic");
    t_reset_traffic();
    phase("random");
    t_random(3000);
    phase("reset_values");
    t_reset_values();

    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "regs unit testbench failed");
    $finish;
  end

endmodule
