// ============================================================================
// sm_top.v : Stewartia-MBIST top level
// ============================================================================
module sm_top (
    clk,
    por_n,
    rst_n,
    tck,
    trst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    tms,
    tdi,
    tdo,
    tdo_en,
    func_req,
    func_we,
    func_addr,
    func_wdata,
    func_be,
    func_ready,
    func_rvalid,
    func_rdata,
    func_corr,
    func_uncorr,
    func_b_req,
    func_b_we,
    func_b_addr,
    func_b_wdata,
    func_b_be,
    func_b_ready,
    func_b_rvalid,
    func_b_rdata,
    func_b_corr,
    func_b_uncorr,
    mem_en,
    mem_we,
    mem_addr,
    mem_wdata,
    mem_wmask,
    mem_rdata,
    mem_b_en,
    mem_b_we,
    mem_b_addr,
    mem_b_wdata,
    mem_b_wmask,
    mem_b_rdata,
    quiesce_req,
    quiesce_mode,
    quiesce_ack,
    rom_req,
    rom_addr,
    rom_ready,
    rom_rvalid,
    rom_rdata,
    rom_mem_en,
    rom_mem_addr,
    rom_mem_rdata,
    rom_quiesce_req,
    rom_quiesce_mode,
    rom_quiesce_ack,
    pwr_req,
    pwr_req_count,
    pwr_grant,
    pwr_rel,
    pwr_rel_count,
    fuse_rd_req,
    fuse_rd_addr,
    fuse_rd_data,
    fuse_rd_valid,
    fuse_pgm_req,
    fuse_pgm_addr,
    fuse_pgm_data,
    fuse_pgm_done,
    irq,
    run_done,
    run_pass,
    infield_alarm
);

  `include "sm_defs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  localparam S = SM_SLOTS;
  localparam R = SM_ROM_LANES;
  localparam C = SM_CANDS;

  // verilog_format: off (port table)
  // clocks and resets
  input  wire                          clk;
  input  wire                          por_n;
  input  wire                          rst_n;
  input  wire                          tck;
  input  wire                          trst_n;

  // APB4
  input  wire                          psel;
  input  wire                          penable;
  input  wire                          pwrite;
  input  wire [SM_PADDR_W-1:0]         paddr;
  input  wire [31:0]                   pwdata;
  input  wire [3:0]                    pstrb;
  input  wire [2:0]                    pprot;
  output wire [31:0]                   prdata;
  output wire                          pready;
  output wire                          pslverr;

  // JTAG
  input  wire                          tms;
  input  wire                          tdi;
  output wire                          tdo;
  output wire                          tdo_en;

  // functional port A, per slot
  input  wire [S-1:0]                  func_req;
  input  wire [S-1:0]                  func_we;
  input  wire [S*SM_ADDR_W-1:0]        func_addr;
  input  wire [S*SM_DATA_W-1:0]        func_wdata;
  input  wire [S*SM_BE_W-1:0]          func_be;
  output wire [S-1:0]                  func_ready;
  output wire [S-1:0]                  func_rvalid;
  output wire [S*SM_DATA_W-1:0]        func_rdata;
  output wire [S-1:0]                  func_corr;
  output wire [S-1:0]                  func_uncorr;

  // functional port B, two-port slots
  input  wire [S-1:0]                  func_b_req;
  input  wire [S-1:0]                  func_b_we;
  input  wire [S*SM_ADDR_W-1:0]        func_b_addr;
  input  wire [S*SM_DATA_W-1:0]        func_b_wdata;
  input  wire [S*SM_BE_W-1:0]          func_b_be;
  output wire [S-1:0]                  func_b_ready;
  output wire [S-1:0]                  func_b_rvalid;
  output wire [S*SM_DATA_W-1:0]        func_b_rdata;
  output wire [S-1:0]                  func_b_corr;
  output wire [S-1:0]                  func_b_uncorr;

  // macro port A, per slot
  output wire [S-1:0]                  mem_en;
  output wire [S-1:0]                  mem_we;
  output wire [S*SM_ADDR_W-1:0]        mem_addr;
  output wire [S*SM_PHYS_W-1:0]        mem_wdata;
  output wire [S*SM_PHYS_W-1:0]        mem_wmask;
  input  wire [S*SM_PHYS_W-1:0]        mem_rdata;

  // macro port B, two-port slots
  output wire [S-1:0]                  mem_b_en;
  output wire [S-1:0]                  mem_b_we;
  output wire [S*SM_ADDR_W-1:0]        mem_b_addr;
  output wire [S*SM_PHYS_W-1:0]        mem_b_wdata;
  output wire [S*SM_PHYS_W-1:0]        mem_b_wmask;
  input  wire [S*SM_PHYS_W-1:0]        mem_b_rdata;

  // quiesce, per slot
  output wire [S-1:0]                  quiesce_req;
  output wire [S-1:0]                  quiesce_mode;
  input  wire [S-1:0]                  quiesce_ack;

  // ROM functional read ports
  input  wire [R-1:0]                  rom_req;
  input  wire [R*SM_ADDR_W-1:0]        rom_addr;
  output wire [R-1:0]                  rom_ready;
  output wire [R-1:0]                  rom_rvalid;
  output wire [R*SM_DATA_W-1:0]        rom_rdata;

  // ROM macro ports
  output wire [R-1:0]                  rom_mem_en;
  output wire [R*SM_ADDR_W-1:0]        rom_mem_addr;
  input  wire [R*SM_DATA_W-1:0]        rom_mem_rdata;

  // ROM quiesce
  output wire [R-1:0]                  rom_quiesce_req;
  output wire [R-1:0]                  rom_quiesce_mode;
  input  wire [R-1:0]                  rom_quiesce_ack;

  // power manager
  output wire                          pwr_req;
  output wire [SM_TOK_W-1:0]           pwr_req_count;
  input  wire                          pwr_grant;
  output wire                          pwr_rel;
  output wire [SM_TOK_W-1:0]           pwr_rel_count;

  // fuse macro
  output wire                          fuse_rd_req;
  output wire [6:0]                    fuse_rd_addr;
  input  wire [31:0]                   fuse_rd_data;
  input  wire                          fuse_rd_valid;
  output wire                          fuse_pgm_req;
  output wire [6:0]                    fuse_pgm_addr;
  output wire [31:0]                   fuse_pgm_data;
  input  wire                          fuse_pgm_done;

  // status
  output wire                          irq;
  output wire                          run_done;
  output wire                          run_pass;
  output wire                          infield_alarm;
  // verilog_format: on

  // ==========================================================================
  // Resets
  // ==========================================================================
  wire                                 rst_por_n;
  wire                                 rst_core_n;
  wire                                 rst_block;

  sm_reset_ctrl u_reset (
      .clk       (clk),
      .por_n     (por_n),
      .rst_n     (rst_n),
      .por_rst_n (rst_por_n),
      .core_rst_n(rst_core_n),
      .core_block(rst_block)
  );

  // ==========================================================================
  // ROM slot signals
  // ==========================================================================
  wire [R-1:0]                         rr_rom_enable;
  wire [R*SM_WEIGHT_W-1:0]             rr_rom_weight;
  wire [R*SM_GROUP_W-1:0]              rr_rom_group;
  wire [R*SM_SIG_W-1:0]                rr_rom_exp;
  wire [R-1:0]                         rr_rom_te_slots;
  wire                                 rr_rom_fail;
  wire                                 rr_te_alarm;
  wire                                 rr_reg_ready;
  wire                                 rr_reg_rvalid;
  wire [31:0]                          rr_reg_rdata;
  wire                                 rr_reg_err;
  wire                                 rd_rom_valid;
  wire [R-1:0]                         seq_rom_sig_init;
  wire [R-1:0]                         seq_rom_sig_cmp;
  wire [R-1:0]                         te_rom_sig_init;
  wire [R-1:0]                         te_rom_sig_cmp;
  wire                                 te_start;
  wire [R-1:0]                         te_rom_qtimed;
  wire [R-1:0]                         rc_sig_done;
  wire [R-1:0]                         rc_sig_fail;
  wire [R*SM_SIG_W-1:0]                rc_sig_result;

  // ==========================================================================
  // APB slave, access manager, register file
  // ==========================================================================
  wire                                 apb_req_valid;
  wire                                 apb_req_write;
  wire [SM_PADDR_W-1:0]                apb_req_addr;
  wire [31:0]                          apb_req_wdata;
  wire [3:0]                           apb_req_strb;
  wire [2:0]                           apb_req_prot;
  wire                                 acc_apb_rsp_valid;
  wire [31:0]                          acc_apb_rsp_rdata;
  wire                                 acc_apb_rsp_err;

  wire                                 acc_reg_valid;
  wire                                 acc_reg_write;
  wire [SM_PADDR_W-1:0]                acc_reg_addr;
  wire [31:0]                          acc_reg_wdata;
  wire [3:0]                           acc_reg_strb;
  wire                                 rf_reg_ready;
  wire                                 rf_reg_rvalid;
  wire [31:0]                          rf_reg_rdata;
  wire                                 rf_reg_err;

  // TE_STATUS.BUSY refuses the backdoor
  wire                                 te_busy;

  // register targets
  wire                                 rd_reg_ready;
  wire                                 rd_reg_rvalid;
  wire [31:0]                          rd_reg_rdata;
  wire                                 rd_reg_err;
  wire                                 rd_rf_valid;
  wire                                 rd_rep_valid;
  wire                                 rd_te_valid;
  wire                                 rd_ecc_valid;
  wire                                 rep_reg_ready;
  wire                                 rep_reg_rvalid;
  wire [31:0]                          rep_reg_rdata;
  wire                                 rep_reg_err;

  wire [C-1:0]                         acc_dir_req;
  wire [SM_DOP_W-1:0]                  acc_dir_op;
  wire                                 acc_dir_port;
  wire [SM_ADDR_W-1:0]                 acc_dir_addr;
  wire [SM_DATA_W-1:0]                 acc_dir_wdata;
  wire [SM_BE_W-1:0]                   acc_dir_be;
  wire [C-1:0]                         col_dir_ready;
  wire [C-1:0]                         col_dir_rvalid;
  wire [C*SM_DATA_W-1:0]               col_dir_rdata;
  wire [S-1:0]                         col_dir_corr;
  wire [S-1:0]                         col_dir_uncorr;

  // TAP crossing
  wire                                 tap_req_valid;
  wire                                 tap_req_write;
  wire [SM_PADDR_W-1:0]                tap_req_addr;
  wire [31:0]                          tap_req_wdata;
  wire                                 acc_tap_rsp_valid;
  wire [31:0]                          acc_tap_rsp_rdata;
  wire                                 acc_tap_rsp_err;

  // configuration and commands
  wire                                 rf_parallel;
  wire                                 rf_log_en;
  wire [1:0]                           rf_port_mode;
  wire                                 rf_enc_path;
  wire [SM_BG_KINDS-1:0]               rf_bg_sel;
  wire [15:0]                          rf_loops;
  wire [SM_ADDR_W-1:0]                 rf_addr_lo;
  wire [SM_ADDR_W-1:0]                 rf_addr_hi;
  wire [23:0]                          rf_pause_len;
  wire [15:0]                          rf_stop_n;
  wire [SM_TOK_W-1:0]                  rf_budget;
  wire [23:0]                          rf_wait_limit;
  wire [23:0]                          rf_hold_limit;
  wire [15:0]                          rf_qtimeout;
  wire                                 rf_testmode_en;
  wire [SM_CAND_W-1:0]                 rf_testmode_slot;
  wire [S*SM_WEIGHT_W-1:0]             rf_slot_weight;
  wire [S*SM_GROUP_W-1:0]              rf_slot_group;
  wire [S-1:0]                         rf_slot_enable;
  wire                                 rf_cmd_start;
  wire                                 rf_cmd_abort;
  wire                                 rf_cmd_resume;
  wire                                 rf_cmd_fifo_clr;
  wire                                 rf_run_busy;
  wire                                 rf_fifo_pop;
  wire [SM_ELEM_W-1:0]                 seq_prog_idx;
  wire [31:0]                          rf_prog_elem;
  wire [SM_ELEM_W:0]                   rf_prog_count;
  wire                                 rf_prog_fast_row;

  // status into the register file
  wire                                 seq_busy;
  wire                                 seq_run_end;
  wire                                 seq_aborted;
  wire                                 seq_sess_active;
  wire [31:0]                          seq_sess_cycles;
  wire [31:0]                          seq_run_cycles;
  wire [15:0]                          seq_sess_count;
  wire                                 fc_stopped;
  wire [S-1:0]                         fc_slot_fail;
  wire [S*16-1:0]                      fc_fail_count;
  wire [SM_REC_W-1:0]                  fc_fifo_rdata;
  wire [SM_FIFO_LVL_W-1:0]             fc_fifo_level;
  wire                                 fc_fifo_overflow;
  wire                                 te_rec_valid;
  wire [SM_REC_W-1:0]                  te_rec_data;
  wire                                 fc_te_rec_ready;
  wire                                 sch_tokens_held;
  wire                                 sch_wait_over;
  wire [31:0]                          sch_wait_cycles;
  wire [C-1:0]                         sch_unsched;
  wire [C-1:0]                         sch_qtimed;
  wire [S-1:0]                         sch_slot_done;
  wire [C-1:0]                         sch_slot_test;
  wire                                 te_done_event;
  wire                                 te_fail_event;
  wire                                 rep_loading;
  wire                                 rep_busy;
  wire                                 rep_event;
  wire                                 rep_bira_en;
  wire                                 ecc_event;

  sm_apb u_apb (
      .clk          (clk),
      .rst_n        (rst_core_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .req_valid    (apb_req_valid),
      .req_write    (apb_req_write),
      .req_addr     (apb_req_addr),
      .req_wdata    (apb_req_wdata),
      .req_strb     (apb_req_strb),
      .req_prot     (apb_req_prot),
      .rsp_valid    (acc_apb_rsp_valid),
      .rsp_rdata    (acc_apb_rsp_rdata),
      .rsp_err      (acc_apb_rsp_err)
  );

  sm_access u_access (
      .clk          (clk),
      .rst_n        (rst_core_n),
      .apb_valid    (apb_req_valid),
      .apb_write    (apb_req_write),
      .apb_addr     (apb_req_addr),
      .apb_wdata    (apb_req_wdata),
      .apb_strb     (apb_req_strb),
      .apb_prot     (apb_req_prot),
      .apb_rsp_valid(acc_apb_rsp_valid),
      .apb_rsp_rdata(acc_apb_rsp_rdata),
      .apb_rsp_err  (acc_apb_rsp_err),
      .tap_valid    (tap_req_valid),
      .tap_write    (tap_req_write),
      .tap_addr     (tap_req_addr),
      .tap_wdata    (tap_req_wdata),
      .tap_rsp_valid(acc_tap_rsp_valid),
      .tap_rsp_rdata(acc_tap_rsp_rdata),
      .tap_rsp_err  (acc_tap_rsp_err),
      .reg_valid    (acc_reg_valid),
      .reg_write    (acc_reg_write),
      .reg_addr     (acc_reg_addr),
      .reg_wdata    (acc_reg_wdata),
      .reg_strb     (acc_reg_strb),
      .reg_ready    (rd_reg_ready),
      .reg_rvalid   (rd_reg_rvalid),
      .reg_rdata    (rd_reg_rdata),
      .reg_err      (rd_reg_err),
      .busy         (rf_run_busy),
      .slot_test    (sch_slot_test),
      .sess_active  (seq_sess_active),
      .te_busy      (te_busy),
      .dir_req      (acc_dir_req),
      .dir_op       (acc_dir_op),
      .dir_port     (acc_dir_port),
      .dir_addr     (acc_dir_addr),
      .dir_wdata    (acc_dir_wdata),
      .dir_be       (acc_dir_be),
      .dir_ready    (col_dir_ready),
      .dir_rvalid   (col_dir_rvalid),
      .dir_rdata    (col_dir_rdata),
      .dir_corr     (col_dir_corr),
      .dir_uncorr   (col_dir_uncorr)
  );

  wire                                 te_reg_ready;
  wire                                 te_reg_rvalid;
  wire [31:0]                          te_reg_rdata;
  wire                                 te_reg_err;
  wire                                 ecc_reg_ready;
  wire                                 ecc_reg_rvalid;
  wire [31:0]                          ecc_reg_rdata;
  wire                                 ecc_reg_err;

  sm_reg_decode #(
      .TE_PRESENT(1)
  ) u_reg_decode (
      .reg_valid    (acc_reg_valid),
      .reg_addr     (acc_reg_addr),
      .reg_ready    (rd_reg_ready),
      .reg_rvalid   (rd_reg_rvalid),
      .reg_rdata    (rd_reg_rdata),
      .reg_err      (rd_reg_err),
      .rf_valid     (rd_rf_valid),
      .rf_ready     (rf_reg_ready),
      .rf_rvalid    (rf_reg_rvalid),
      .rf_rdata     (rf_reg_rdata),
      .rf_err       (rf_reg_err),
      .rep_valid    (rd_rep_valid),
      .rep_ready    (rep_reg_ready),
      .rep_rvalid   (rep_reg_rvalid),
      .rep_rdata    (rep_reg_rdata),
      .rep_err      (rep_reg_err),
      .te_valid     (rd_te_valid),
      .te_ready     (te_reg_ready),
      .te_rvalid    (te_reg_rvalid),
      .te_rdata     (te_reg_rdata),
      .te_err       (te_reg_err),
      .ecc_valid    (rd_ecc_valid),
      .ecc_ready    (ecc_reg_ready),
      .ecc_rvalid   (ecc_reg_rvalid),
      .ecc_rdata    (ecc_reg_rdata),
      .ecc_err      (ecc_reg_err),
      .rom_valid    (rd_rom_valid),
      .rom_ready    (rr_reg_ready),
      .rom_rvalid   (rr_reg_rvalid),
      .rom_rdata    (rr_reg_rdata),
      .rom_err      (rr_reg_err)
  );

  sm_regfile u_regfile (
      .clk          (clk),
      .rst_n        (rst_core_n),
      .reg_valid    (rd_rf_valid),
      .reg_write    (acc_reg_write),
      .reg_addr     (acc_reg_addr),
      .reg_wdata    (acc_reg_wdata),
      .reg_strb     (acc_reg_strb),
      .reg_ready    (rf_reg_ready),
      .reg_rvalid   (rf_reg_rvalid),
      .reg_rdata    (rf_reg_rdata),
      .reg_err      (rf_reg_err),
      .parallel     (rf_parallel),
      .log_en       (rf_log_en),
      .port_mode    (rf_port_mode),
      .enc_path     (rf_enc_path),
      .bg_sel       (rf_bg_sel),
      .loops        (rf_loops),
      .addr_lo      (rf_addr_lo),
      .addr_hi      (rf_addr_hi),
      .pause_len    (rf_pause_len),
      .stop_n       (rf_stop_n),
      .budget       (rf_budget),
      .wait_limit   (rf_wait_limit),
      .hold_limit   (rf_hold_limit),
      .qtimeout     (rf_qtimeout),
      .testmode_en  (rf_testmode_en),
      .testmode_slot(rf_testmode_slot),
      .slot_weight  (rf_slot_weight),
      .slot_group   (rf_slot_group),
      .slot_enable  (rf_slot_enable),
      .cmd_start    (rf_cmd_start),
      .cmd_abort    (rf_cmd_abort),
      .cmd_resume   (rf_cmd_resume),
      .cmd_fifo_clr (rf_cmd_fifo_clr),
      .prog_idx     (seq_prog_idx),
      .prog_elem    (rf_prog_elem),
      .prog_count   (rf_prog_count),
      .prog_fast_row(rf_prog_fast_row),
      .seq_busy     (seq_busy),
      .seq_run_end  (seq_run_end),
      .seq_aborted  (seq_aborted),
      .seq_sess_active(seq_sess_active),
      .seq_sess_cycles(seq_sess_cycles),
      .seq_run_cycles(seq_run_cycles),
      .seq_sess_count(seq_sess_count),
      .fc_stopped   (fc_stopped),
      .fc_slot_fail (fc_slot_fail),
      .fc_fail_count(fc_fail_count),
      .fc_fifo_rdata(fc_fifo_rdata),
      .fc_fifo_level(fc_fifo_level),
      .fc_fifo_overflow(fc_fifo_overflow),
      .fifo_pop     (rf_fifo_pop),
      .sch_tokens_held(sch_tokens_held),
      .sch_wait_over(sch_wait_over),
      .sch_wait_cycles(sch_wait_cycles),
      .sch_unsched  (sch_unsched),
      .sch_qtimed   (sch_qtimed),
      .sch_slot_done(sch_slot_done),
      .sch_slot_test(sch_slot_test),
      .te_busy      (te_busy),
      .te_done_event(te_done_event),
      .te_fail_event(te_fail_event),
      .rep_loading  (rep_loading),
      .rep_busy     (rep_busy),
      .rep_event    (rep_event),
      .rep_bira_en  (rep_bira_en),
      .ecc_event    (ecc_event),
      .rr_rom_enable(rr_rom_enable),
      .rr_rom_fail  (rr_rom_fail),
      .run_busy     (rf_run_busy),
      .irq          (irq),
      .run_done     (run_done),
      .run_pass     (run_pass)
  );

  // ==========================================================================
  // ECC sticky bits and code geometry
  // ==========================================================================
  wire [S-1:0]                         col_ecc_partial;
  wire [S-1:0]                         col_ecc_enc_fail;

  sm_ecc_regs u_ecc_regs (
      .clk          (clk),
      .rst_n        (rst_core_n),
      .reg_valid    (rd_ecc_valid),
      .reg_write    (acc_reg_write),
      .reg_addr     (acc_reg_addr),
      .reg_wdata    (acc_reg_wdata),
      .reg_strb     (acc_reg_strb),
      .reg_ready    (ecc_reg_ready),
      .reg_rvalid   (ecc_reg_rvalid),
      .reg_rdata    (ecc_reg_rdata),
      .reg_err      (ecc_reg_err),
      .start        (rf_cmd_start),
      .corr_a       (func_corr),
      .corr_b       (func_b_corr),
      .uncorr_a     (func_uncorr),
      .uncorr_b     (func_b_uncorr),
      .partial      (col_ecc_partial),
      .enc_fail     (col_ecc_enc_fail),
      .ecc_event    (ecc_event)
  );

  // ==========================================================================
  // Session scheduler
  // ==========================================================================
  wire                                 seq_loop_begin;
  wire                                 seq_sess_ack;
  wire                                 seq_sess_done;
  wire                                 seq_idle;
  wire                                 seq_work;
  wire                                 sch_sess_valid;
  wire [C-1:0]                         sch_sess_mask;
  wire                                 sch_sess_rom;
  wire [SM_WORDS_W-1:0]                sch_sess_words;
  wire [SM_BIT_W-1:0]                  sch_sess_width;
  wire [SM_FOLD_W-1:0]                 sch_sess_fold;
  wire                                 sch_sess_two_port;
  wire                                 sch_loop_done;
  wire                                 sch_issue_ok;
  wire [C-1:0]                         sch_slot_sel;
  wire                                 fc_hold;
  wire                                 te_sess_req;
  wire [SM_CAND_W-1:0]                 te_sess_slot;
  wire                                 te_sess_done;
  wire                                 te_word_idle;
  wire                                 sch_te_grant;
  wire                                 sch_te_qtimed;
  wire                                 sch_te_hold;
  wire [C-1:0]                         sch_slot_transparent;
  wire [C-1:0]                         sch_quiesce_req;
  wire [C-1:0]                         sch_quiesce_mode;

  sm_sched u_sched (
      .clk          (clk),
      .rst_n        (rst_core_n),
      .por_n        (rst_por_n),
      .parallel     (rf_parallel),
      .budget       (rf_budget),
      .wait_limit   (rf_wait_limit),
      .hold_limit   (rf_hold_limit),
      .qtimeout     (rf_qtimeout),
      .slot_weight  ({rr_rom_weight, rf_slot_weight}),
      .slot_group   ({rr_rom_group, rf_slot_group}),
      .slot_enable  ({rr_rom_enable, rf_slot_enable}),
      .testmode_en  (rf_testmode_en),
      .testmode_slot(rf_testmode_slot),
      .prog_fast_row(rf_prog_fast_row),
      .cmd_start    (rf_cmd_start),
      .cmd_abort    (rf_cmd_abort),
      .loop_begin   (seq_loop_begin),
      .sess_valid   (sch_sess_valid),
      .sess_mask    (sch_sess_mask),
      .sess_rom     (sch_sess_rom),
      .sess_words   (sch_sess_words),
      .sess_width   (sch_sess_width),
      .sess_fold    (sch_sess_fold),
      .sess_two_port(sch_sess_two_port),
      .sess_ack     (seq_sess_ack),
      .sess_done    (seq_sess_done),
      .loop_done    (sch_loop_done),
      .issue_ok     (sch_issue_ok),
      .hold         (fc_hold),
      .seq_idle     (seq_idle),
      .seq_work     (seq_work),
      .slot_sel     (sch_slot_sel),
      .slot_test    (sch_slot_test),
      .quiesce_req  (sch_quiesce_req),
      .quiesce_mode (sch_quiesce_mode),
      .quiesce_ack  ({rom_quiesce_ack, quiesce_ack}),
      .pwr_req      (pwr_req),
      .pwr_req_count(pwr_req_count),
      .pwr_grant    (pwr_grant),
      .pwr_rel      (pwr_rel),
      .pwr_rel_count(pwr_rel_count),
      .tokens_held  (sch_tokens_held),
      .wait_over    (sch_wait_over),
      .wait_cycles  (sch_wait_cycles),
      .unsched      (sch_unsched),
      .qtimed       (sch_qtimed),
      .slot_done    (sch_slot_done),
      .te_busy      (te_busy),
      .te_sess_req  (te_sess_req),
      .te_sess_slot (te_sess_slot),
      .te_sess_done (te_sess_done),
      .te_word_idle (te_word_idle),
      .te_grant     (sch_te_grant),
      .te_qtimed    (sch_te_qtimed),
      .te_hold      (sch_te_hold),
      .slot_transparent(sch_slot_transparent)
  );

  // ==========================================================================
  // Sequencer with address and background generation
  // ==========================================================================
  wire                                 seq_bus_valid_s0;
  wire [1:0]                           seq_bus_op_s0;
  wire [SM_ADDR_W-1:0]                 seq_bus_addr_s0;
  wire                                 seq_bus_mirror_s0;
  wire                                 seq_bus_complement_s0;
  wire [SM_BGK_W-1:0]                  seq_bus_bg_kind_s0;
  wire [SM_BGIDX_W-1:0]                seq_bus_bg_idx_s0;
  wire                                 seq_bus_pol_s0;
  wire                                 seq_bus_port_s0;
  wire [SM_TAG_W-1:0]                  seq_bus_tag_s0;
  wire [SM_TAG_W-1:0]                  seq_issue_tag;
  wire [SM_TAG_W-1:0]                  fc_ring_tag;
  wire [SM_RING_W-1:0]                 seq_ring_data;

  sm_seq u_seq (
      .clk          (clk),
      .rst_n        (rst_core_n),
      .cmd_start    (rf_cmd_start),
      .cmd_abort    (rf_cmd_abort),
      .bg_sel       (rf_bg_sel),
      .loops        (rf_loops),
      .addr_lo      (rf_addr_lo),
      .addr_hi      (rf_addr_hi),
      .pause_len    (rf_pause_len),
      .port_mode    (rf_port_mode),
      .prog_idx     (seq_prog_idx),
      .prog_elem    (rf_prog_elem),
      .prog_count   (rf_prog_count),
      .loop_begin   (seq_loop_begin),
      .sess_valid   (sch_sess_valid),
      .sess_mask    (sch_sess_mask),
      .sess_rom     (sch_sess_rom),
      .sess_words   (sch_sess_words),
      .sess_width   (sch_sess_width),
      .sess_fold    (sch_sess_fold),
      .sess_two_port(sch_sess_two_port),
      .sess_ack     (seq_sess_ack),
      .sess_done    (seq_sess_done),
      .loop_done    (sch_loop_done),
      .issue_ok     (sch_issue_ok),
      .hold         (fc_hold),
      .idle         (seq_idle),
      .work         (seq_work),
      .bus_valid    (seq_bus_valid_s0),
      .bus_op       (seq_bus_op_s0),
      .bus_addr     (seq_bus_addr_s0),
      .bus_mirror   (seq_bus_mirror_s0),
      .bus_complement(seq_bus_complement_s0),
      .bus_bg_kind  (seq_bus_bg_kind_s0),
      .bus_bg_idx   (seq_bus_bg_idx_s0),
      .bus_pol      (seq_bus_pol_s0),
      .bus_port     (seq_bus_port_s0),
      .bus_tag      (seq_bus_tag_s0),
      .issue_tag    (seq_issue_tag),
      .ring_tag     (fc_ring_tag),
      .ring_data    (seq_ring_data),
      .busy         (seq_busy),
      .run_end      (seq_run_end),
      .aborted      (seq_aborted),
      .sess_active  (seq_sess_active),
      .sess_cycles  (seq_sess_cycles),
      .run_cycles   (seq_run_cycles),
      .sess_count   (seq_sess_count),
      .rom_sig_init (seq_rom_sig_init),
      .rom_sig_cmp  (seq_rom_sig_cmp)
  );

  // ==========================================================================
  // Memory collars
  // ==========================================================================
  localparam FQ_W = SM_TAG_W + SM_BIT_W + 1;

  wire [S-1:0]                         col_fail_valid;
  wire [S-1:0]                         col_fq_valid;
  wire [S*FQ_W-1:0]                    col_fq_data;
  wire [S-1:0]                         col_fq_hiwater;
  wire [S-1:0]                         fc_fq_pop;
  wire                                 fc_fq_flush;

  // analyzer feed
  wire [S-1:0]                         col_bira_valid;
  wire [S*SM_ADDR_W-1:0]               col_bira_addr;
  wire [S*SM_PHYS_W-1:0]               col_bira_vec;

  // repair configuration
  wire [S*SM_SPARE_WORDS-1:0]          rep_word_valid;
  wire [S*SM_SPARE_WORDS*SM_ADDR_W-1:0] rep_word_addr;
  wire [S-1:0]                         rep_col_valid;
  wire [S*SM_BIT_W-1:0]                rep_col_bit;
  wire                                 rep_raw;
  wire                                 rep_bira_clear;
  wire                                 rep_load_alarm;

  // analyzer verdicts and allocations
  wire [S-1:0]                         bira_feasible;
  wire [S-1:0]                         bira_col_valid;
  wire [S*SM_BIT_W-1:0]                bira_col_bit;
  wire [S*SM_SPARE_WORDS-1:0]          bira_word_valid;
  wire [S*SM_SPARE_WORDS*SM_ADDR_W-1:0] bira_word_addr;

  localparam SPARE_ADDR_W = SM_SPARE_WORDS * SM_ADDR_W;

  // Direct-access port of every candidate: the in-field engine while it is
  // busy, otherwise the backdoor. They never meet, as the backdoor needs test
  // mode. The ROM collars take the port at candidates S to C-1.
  wire [C-1:0]                         te_dir_req;
  wire [SM_DOP_W-1:0]                  te_dir_op;
  wire                                 te_dir_port;
  wire [SM_ADDR_W-1:0]                 te_dir_addr;
  wire [SM_DATA_W-1:0]                 te_dir_wdata;
  wire [SM_BE_W-1:0]                   te_dir_be;

  wire [C-1:0]                         col_dir_req   = te_busy ? te_dir_req : acc_dir_req;
  wire [SM_DOP_W-1:0]                  col_dir_op    = te_busy ? te_dir_op : acc_dir_op;
  wire                                 col_dir_port  = te_busy ? te_dir_port : acc_dir_port;
  wire [SM_ADDR_W-1:0]                 col_dir_addr  = te_busy ? te_dir_addr : acc_dir_addr;
  wire [SM_DATA_W-1:0]                 col_dir_wdata = te_busy ? te_dir_wdata : acc_dir_wdata;
  wire [SM_BE_W-1:0]                   col_dir_be    = te_busy ? te_dir_be : acc_dir_be;

  genvar slot;
  generate
    for (slot = 0; slot < S; slot = slot + 1) begin : g_slot
      sm_collar #(
          .SLOT(slot)
      ) u_collar (
          .clk          (clk),
          .por_n        (rst_por_n),
          .rst_n        (rst_core_n),
          .core_block   (rst_block),
          .sel          (sch_slot_sel[slot]),
          .test_mode    (sch_slot_test[slot]),
          .transparent  (sch_slot_transparent[slot]),
          .addr_lo      (rf_addr_lo),
          .addr_hi      (rf_addr_hi),
          .log_en       (rf_log_en),
          .enc_path     (rf_enc_path),
          .bus_valid    (seq_bus_valid_s0),
          .bus_op       (seq_bus_op_s0),
          .bus_addr     (seq_bus_addr_s0),
          .bus_mirror   (seq_bus_mirror_s0),
          .bus_complement(seq_bus_complement_s0),
          .bus_bg_kind  (seq_bus_bg_kind_s0),
          .bus_bg_idx   (seq_bus_bg_idx_s0),
          .bus_pol      (seq_bus_pol_s0),
          .bus_port     (seq_bus_port_s0),
          .bus_tag      (seq_bus_tag_s0),
          .func_req     (func_req[slot]),
          .func_we      (func_we[slot]),
          .func_addr    (func_addr[slot*SM_ADDR_W+:SM_ADDR_W]),
          .func_wdata   (func_wdata[slot*SM_DATA_W+:SM_DATA_W]),
          .func_be      (func_be[slot*SM_BE_W+:SM_BE_W]),
          .func_ready   (func_ready[slot]),
          .func_rvalid  (func_rvalid[slot]),
          .func_rdata   (func_rdata[slot*SM_DATA_W+:SM_DATA_W]),
          .func_corr    (func_corr[slot]),
          .func_uncorr  (func_uncorr[slot]),
          .func_b_req   (func_b_req[slot]),
          .func_b_we    (func_b_we[slot]),
          .func_b_addr  (func_b_addr[slot*SM_ADDR_W+:SM_ADDR_W]),
          .func_b_wdata (func_b_wdata[slot*SM_DATA_W+:SM_DATA_W]),
          .func_b_be    (func_b_be[slot*SM_BE_W+:SM_BE_W]),
          .func_b_ready (func_b_ready[slot]),
          .func_b_rvalid(func_b_rvalid[slot]),
          .func_b_rdata (func_b_rdata[slot*SM_DATA_W+:SM_DATA_W]),
          .func_b_corr  (func_b_corr[slot]),
          .func_b_uncorr(func_b_uncorr[slot]),
          .ecc_partial  (col_ecc_partial[slot]),
          .mem_en       (mem_en[slot]),
          .mem_we       (mem_we[slot]),
          .mem_addr     (mem_addr[slot*SM_ADDR_W+:SM_ADDR_W]),
          .mem_wdata    (mem_wdata[slot*SM_PHYS_W+:SM_PHYS_W]),
          .mem_wmask    (mem_wmask[slot*SM_PHYS_W+:SM_PHYS_W]),
          .mem_rdata    (mem_rdata[slot*SM_PHYS_W+:SM_PHYS_W]),
          .mem_b_en     (mem_b_en[slot]),
          .mem_b_we     (mem_b_we[slot]),
          .mem_b_addr   (mem_b_addr[slot*SM_ADDR_W+:SM_ADDR_W]),
          .mem_b_wdata  (mem_b_wdata[slot*SM_PHYS_W+:SM_PHYS_W]),
          .mem_b_wmask  (mem_b_wmask[slot*SM_PHYS_W+:SM_PHYS_W]),
          .mem_b_rdata  (mem_b_rdata[slot*SM_PHYS_W+:SM_PHYS_W]),
          .dir_req      (col_dir_req[slot]),
          .dir_op       (col_dir_op),
          .dir_port     (col_dir_port),
          .dir_addr     (col_dir_addr),
          .dir_wdata    (col_dir_wdata),
          .dir_be       (col_dir_be),
          .dir_ready    (col_dir_ready[slot]),
          .dir_rvalid   (col_dir_rvalid[slot]),
          .dir_rdata    (col_dir_rdata[slot*SM_DATA_W+:SM_DATA_W]),
          .dir_corr     (col_dir_corr[slot]),
          .dir_uncorr   (col_dir_uncorr[slot]),
          .fail_valid   (col_fail_valid[slot]),
          .ecc_enc_fail (col_ecc_enc_fail[slot]),
          .fq_valid     (col_fq_valid[slot]),
          .fq_data      (col_fq_data[slot*FQ_W+:FQ_W]),
          .fq_pop       (fc_fq_pop[slot]),
          .fq_flush     (fc_fq_flush),
          .fq_hiwater   (col_fq_hiwater[slot]),
          .bira_valid   (col_bira_valid[slot]),
          .bira_addr    (col_bira_addr[slot*SM_ADDR_W+:SM_ADDR_W]),
          .bira_vec     (col_bira_vec[slot*SM_PHYS_W+:SM_PHYS_W]),
          .rep_word_valid(rep_word_valid[slot*SM_SPARE_WORDS+:SM_SPARE_WORDS]),
          .rep_word_addr(rep_word_addr[slot*SPARE_ADDR_W+:SPARE_ADDR_W]),
          .rep_col_valid(rep_col_valid[slot]),
          .rep_col_bit  (rep_col_bit[slot*SM_BIT_W+:SM_BIT_W]),
          .rep_raw      (rep_raw),
          .rep_loading  (rep_loading)
      );

      sm_bira #(
          .SLOT(slot)
      ) u_bira (
          .clk             (clk),
          .rst_n           (rst_core_n),
          .clear           (rep_bira_clear),
          .enable          (rep_bira_en),
          .raw             (rep_raw),
          .fail_valid      (col_bira_valid[slot]),
          .fail_addr       (col_bira_addr[slot*SM_ADDR_W+:SM_ADDR_W]),
          .fail_vec        (col_bira_vec[slot*SM_PHYS_W+:SM_PHYS_W]),
          .prior_word_valid(rep_word_valid[slot*SM_SPARE_WORDS+:SM_SPARE_WORDS]),
          .prior_word_addr (rep_word_addr[slot*SPARE_ADDR_W+:SPARE_ADDR_W]),
          .prior_col_valid (rep_col_valid[slot]),
          .prior_col_bit   (rep_col_bit[slot*SM_BIT_W+:SM_BIT_W]),
          .feasible        (bira_feasible[slot]),
          .col_valid       (bira_col_valid[slot]),
          .col_bit         (bira_col_bit[slot*SM_BIT_W+:SM_BIT_W]),
          .word_valid      (bira_word_valid[slot*SM_SPARE_WORDS+:SM_SPARE_WORDS]),
          .word_addr       (bira_word_addr[slot*SPARE_ADDR_W+:SPARE_ADDR_W])
      );
    end
  endgenerate

  // ==========================================================================
  // ROM slots
  // ==========================================================================
  // Candidates S to C-1 of the scheduler's vectors are the ROM slots, and
  // their quiesce handshakes go to the ROM pins.
  assign quiesce_req      = sch_quiesce_req[S-1:0];
  assign quiesce_mode     = sch_quiesce_mode[S-1:0];
  assign rom_quiesce_req  = sch_quiesce_req[C-1:S];
  assign rom_quiesce_mode = sch_quiesce_mode[C-1:S];

  sm_rom_regs u_rom_regs (
      .clk         (clk),
      .rst_n       (rst_core_n),
      .reg_valid   (rd_rom_valid),
      .reg_write   (acc_reg_write),
      .reg_addr    (acc_reg_addr),
      .reg_wdata   (acc_reg_wdata),
      .reg_strb    (acc_reg_strb),
      .reg_ready   (rr_reg_ready),
      .reg_rvalid  (rr_reg_rvalid),
      .reg_rdata   (rr_reg_rdata),
      .reg_err     (rr_reg_err),
      .busy        (rf_run_busy),
      .te_busy     (te_busy),
      .start       (rf_cmd_start),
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

  sm_rom_slots u_rom_slots (
      .clk          (clk),
      .por_n        (rst_por_n),
      .rst_n        (rst_core_n),
      .core_block   (rst_block),
      .sel          (sch_slot_sel[C-1:S]),
      .test_mode    (sch_slot_test[C-1:S]),
      .transparent  (sch_slot_transparent[C-1:S]),
      .bus_valid    (seq_bus_valid_s0),
      .bus_op       (seq_bus_op_s0),
      .bus_addr     (seq_bus_addr_s0),
      .rom_req      (rom_req),
      .rom_addr     (rom_addr),
      .rom_ready    (rom_ready),
      .rom_rvalid   (rom_rvalid),
      .rom_rdata    (rom_rdata),
      .rom_mem_en   (rom_mem_en),
      .rom_mem_addr (rom_mem_addr),
      .rom_mem_rdata(rom_mem_rdata),
      .dir_req      (col_dir_req[C-1:S]),
      .dir_op       (col_dir_op),
      .dir_addr     (col_dir_addr),
      .dir_ready    (col_dir_ready[C-1:S]),
      .dir_rvalid   (col_dir_rvalid[C-1:S]),
      .dir_rdata    (col_dir_rdata[C*SM_DATA_W-1:S*SM_DATA_W]),
      .seq_sig_init (seq_rom_sig_init),
      .seq_sig_cmp  (seq_rom_sig_cmp),
      .te_sig_init  (te_rom_sig_init),
      .te_sig_cmp   (te_rom_sig_cmp),
      .sig_expected (rr_rom_exp),
      .sig_done     (rc_sig_done),
      .sig_fail     (rc_sig_fail),
      .sig_result   (rc_sig_result)
  );

  // ==========================================================================
  // Repair registers and fuse interface
  // ==========================================================================

  wire te_alarm;

  sm_repair u_repair (
      .clk            (clk),
      .por_n          (rst_por_n),
      .rst_n          (rst_core_n),
      .reg_valid      (rd_rep_valid),
      .reg_write      (acc_reg_write),
      .reg_addr       (acc_reg_addr),
      .reg_wdata      (acc_reg_wdata),
      .reg_strb       (acc_reg_strb),
      .reg_ready      (rep_reg_ready),
      .reg_rvalid     (rep_reg_rvalid),
      .reg_rdata      (rep_reg_rdata),
      .reg_err        (rep_reg_err),
      .run_busy       (rf_run_busy),
      .te_busy        (te_busy),
      .start          (rf_cmd_start),
      .slot_done      (sch_slot_done),
      .fuse_rd_req    (fuse_rd_req),
      .fuse_rd_addr   (fuse_rd_addr),
      .fuse_rd_data   (fuse_rd_data),
      .fuse_rd_valid  (fuse_rd_valid),
      .fuse_pgm_req   (fuse_pgm_req),
      .fuse_pgm_addr  (fuse_pgm_addr),
      .fuse_pgm_data  (fuse_pgm_data),
      .fuse_pgm_done  (fuse_pgm_done),
      .bira_feasible  (bira_feasible),
      .bira_col_valid (bira_col_valid),
      .bira_col_bit   (bira_col_bit),
      .bira_word_valid(bira_word_valid),
      .bira_word_addr (bira_word_addr),
      .word_valid     (rep_word_valid),
      .word_addr      (rep_word_addr),
      .col_valid      (rep_col_valid),
      .col_bit        (rep_col_bit),
      .raw            (rep_raw),
      .loading        (rep_loading),
      .busy           (rep_busy),
      .bira_en        (rep_bira_en),
      .bira_clear     (rep_bira_clear),
      .repair_event   (rep_event),
      .load_alarm     (rep_load_alarm)
  );

  assign infield_alarm = rep_load_alarm | te_alarm | rr_te_alarm;

  // ==========================================================================
  // Failure capture
  // ==========================================================================
  sm_fail_cap u_fail_cap (
      .clk          (clk),
      .rst_n        (rst_core_n),
      .log_en       (rf_log_en),
      .stop_n       (rf_stop_n),
      .cmd_start    (rf_cmd_start),
      .cmd_resume   (rf_cmd_resume),
      .cmd_fifo_clr (rf_cmd_fifo_clr),
      .fail_valid   (col_fail_valid),
      .fq_valid     (col_fq_valid),
      .fq_data      (col_fq_data),
      .fq_pop       (fc_fq_pop),
      .fq_flush     (fc_fq_flush),
      .fq_hiwater   (col_fq_hiwater),
      .issue_tag    (seq_issue_tag),
      .issue_idle   (seq_idle),
      .ring_tag     (fc_ring_tag),
      .ring_data    (seq_ring_data),
      .hold         (fc_hold),
      .stopped      (fc_stopped),
      .fifo_pop     (rf_fifo_pop),
      .fifo_rdata   (fc_fifo_rdata),
      .fifo_level   (fc_fifo_level),
      .fifo_overflow(fc_fifo_overflow),
      .slot_fail    (fc_slot_fail),
      .fail_count   (fc_fail_count),
      .infield_valid(te_rec_valid),
      .infield_data (te_rec_data),
      .infield_ready(fc_te_rec_ready)
  );

  // ==========================================================================
  // TAP and its crossing
  // ==========================================================================
  wire                                 tap_por_n;
  wire                                 tap_post;
  wire                                 tap_post_write;
  wire [SM_PADDR_W-1:0]                tap_post_addr;
  wire [31:0]                          tap_post_wdata;
  wire                                 tap_status_capture;
  wire                                 tap_acc_done;
  wire [1:0]                           tap_acc_status;
  wire [31:0]                          tap_acc_rdata;
  wire                                 tap_pending;
  wire                                 tap_core_reset;

  sm_reset_sync u_tap_por_sync (
      .clk      (tck),
      .arst_n   (por_n),
      .rst_n_out(tap_por_n)
  );

  sm_tap u_tap (
      .tck           (tck),
      .trst_n        (trst_n),
      .por_n         (tap_por_n),
      .tms           (tms),
      .tdi           (tdi),
      .tdo           (tdo),
      .tdo_en        (tdo_en),
      .post          (tap_post),
      .post_write    (tap_post_write),
      .post_addr     (tap_post_addr),
      .post_wdata    (tap_post_wdata),
      .status_capture(tap_status_capture),
      .acc_done      (tap_acc_done),
      .acc_status    (tap_acc_status),
      .acc_rdata     (tap_acc_rdata),
      .pending       (tap_pending),
      .core_reset    (tap_core_reset)
  );

  sm_tap_cdc u_tap_cdc (
      .tck           (tck),
      .tck_rst_n     (tap_por_n),
      .post          (tap_post),
      .post_write    (tap_post_write),
      .post_addr     (tap_post_addr),
      .post_wdata    (tap_post_wdata),
      .status_capture(tap_status_capture),
      .acc_done      (tap_acc_done),
      .acc_status    (tap_acc_status),
      .acc_rdata     (tap_acc_rdata),
      .pending       (tap_pending),
      .core_reset    (tap_core_reset),
      .clk           (clk),
      .por_rst_n     (rst_por_n),
      .core_rst_n    (rst_core_n),
      .tap_valid     (tap_req_valid),
      .tap_write     (tap_req_write),
      .tap_addr      (tap_req_addr),
      .tap_wdata     (tap_req_wdata),
      .tap_rsp_valid (acc_tap_rsp_valid),
      .tap_rsp_rdata (acc_tap_rsp_rdata),
      .tap_rsp_err   (acc_tap_rsp_err)
  );

  // ==========================================================================
  // Transparent in-field engine
  // ==========================================================================
  sm_tengine u_tengine (
      .clk           (clk),
      .rst_n         (rst_core_n),
      .reg_valid     (rd_te_valid),
      .reg_write     (acc_reg_write),
      .reg_addr      (acc_reg_addr),
      .reg_wdata     (acc_reg_wdata),
      .reg_strb      (acc_reg_strb),
      .reg_ready     (te_reg_ready),
      .reg_rvalid    (te_reg_rvalid),
      .reg_rdata     (te_reg_rdata),
      .reg_err       (te_reg_err),
      .march_busy    (rf_run_busy),
      .testmode_en   (rf_testmode_en),
      .repair_loading(rep_loading),
      .repair_busy   (rep_busy),
      .log_en        (rf_log_en),
      .fifo_clr      (rf_cmd_fifo_clr),
      .budget        (rf_budget),
      .slot_weight   (rf_slot_weight),
      .slot_enable   (rf_slot_enable),
      .rom_te_slots  (rr_rom_te_slots),
      .rom_enable    (rr_rom_enable),
      .rom_weight    (rr_rom_weight),
      .sess_req      (te_sess_req),
      .sess_slot     (te_sess_slot),
      .sess_grant    (sch_te_grant),
      .sess_qtimed   (sch_te_qtimed),
      .sess_hold     (sch_te_hold),
      .word_idle     (te_word_idle),
      .sess_done     (te_sess_done),
      .dir_req       (te_dir_req),
      .dir_op        (te_dir_op),
      .dir_port      (te_dir_port),
      .dir_addr      (te_dir_addr),
      .dir_wdata     (te_dir_wdata),
      .dir_be        (te_dir_be),
      .dir_ready     (col_dir_ready),
      .dir_rvalid    (col_dir_rvalid),
      .dir_rdata     (col_dir_rdata),
      .rom_sig_init  (te_rom_sig_init),
      .rom_sig_cmp   (te_rom_sig_cmp),
      .sig_done      (rc_sig_done),
      .sig_fail      (rc_sig_fail),
      .rec_valid     (te_rec_valid),
      .rec_data      (te_rec_data),
      .rec_ready     (fc_te_rec_ready),
      .busy          (te_busy),
      .te_start      (te_start),
      .rom_qtimed    (te_rom_qtimed),
      .done_event    (te_done_event),
      .fail_event    (te_fail_event),
      .alarm         (te_alarm)
  );

endmodule
