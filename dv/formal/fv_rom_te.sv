// ============================================================================
// fv_rom_te.sv : formal harness, in-field ROM pass against its collar
// ============================================================================
module fv_rom_te #(
    parameter ROM    = 2,
    parameter LEMMAS = 1
) (
    input wire        clk,
    input wire        por_n,
    input wire        rst_n,
    input wire        reg_valid,
    input wire        reg_write,
    input wire [11:0] reg_addr,
    input wire [31:0] reg_wdata,
    input wire [3:0]  reg_strb,
    input wire [7:0]  budget,
    input wire [3:0]  rom_te_slots,
    input wire [3:0]  rom_enable,
    input wire [15:0] rom_weight,
    input wire        sess_grant,
    input wire        sess_qtimed,
    input wire        sess_hold,
    input wire        transparent,
    input wire        func_req,
    input wire [13:0] func_addr,
    input wire [71:0] mem_rdata,
    input wire [31:0] sig_expected
);

`include "sm_defs.vh"
`include "sm_config.vh"

  localparam S     = SM_SLOTS;
  localparam R     = SM_ROMS;
  localparam C     = SM_CANDS;
  localparam WORDS = sm_cfg_rom_words(ROM);
  localparam [SM_CAND_W-1:0] CAND = S + ROM;

  // ==========================================================================
  // Reset sequencing, engine and collar
  // ==========================================================================
  wire fv_por_rst_n;
  wire fv_core_rst_n;
  wire fv_core_block;

  sm_reset_ctrl u_reset (
      .clk       (clk),
      .por_n     (por_n),
      .rst_n     (rst_n),
      .por_rst_n (fv_por_rst_n),
      .core_rst_n(fv_core_rst_n),
      .core_block(fv_core_block)
  );

  wire                 sess_req;
  wire [SM_CAND_W-1:0] sess_slot;
  wire                 word_idle;
  wire                 sess_done;
  wire [C-1:0]         dir_req;
  wire [SM_DOP_W-1:0]  dir_op;
  wire [SM_ADDR_W-1:0] dir_addr;
  wire [R-1:0]         sig_init;
  wire [R-1:0]         sig_cmp;
  wire                 col_dir_ready;
  wire                 col_dir_rvalid;
  wire [SM_DATA_W-1:0] col_dir_rdata;
  wire                 col_sig_done;
  wire                 col_sig_fail;

  // Only this ROM's collar answers. No RAM slot is enabled, so every run
  // the engine accepts is a run of ROM passes.
  wire [C-1:0]           fv_dir_ready  = {{(C - 1) {1'b0}}, col_dir_ready} << CAND;
  wire [C-1:0]           fv_dir_rvalid = {{(C - 1) {1'b0}}, col_dir_rvalid} << CAND;
  wire [C*SM_DATA_W-1:0] fv_dir_rdata  = {{((C - 1) * SM_DATA_W) {1'b0}}, col_dir_rdata} <<
                                         (CAND * SM_DATA_W);
  wire [R-1:0]           fv_sig_done   = {{(R - 1) {1'b0}}, col_sig_done} << ROM;
  wire [R-1:0]           fv_sig_fail   = {{(R - 1) {1'b0}}, col_sig_fail} << ROM;

  /* verilator lint_off PINCONNECTEMPTY */
  sm_tengine u_engine (
      .clk           (clk),
      .rst_n         (fv_core_rst_n),
      .reg_valid     (reg_valid),
      .reg_write     (reg_write),
      .reg_addr      (reg_addr),
      .reg_wdata     (reg_wdata),
      .reg_strb      (reg_strb),
      .reg_ready     (),
      .reg_rvalid    (),
      .reg_rdata     (),
      .reg_err       (),
      .march_busy    (1'b0),
      .testmode_en   (1'b0),
      .repair_loading(1'b0),
      .repair_busy   (1'b0),
      .log_en        (1'b0),
      .fifo_clr      (1'b0),
      .budget        (budget),
      .slot_weight   ({(S * SM_WEIGHT_W) {1'b0}}),
      .slot_enable   ({S{1'b0}}),
      .rom_te_slots  (rom_te_slots[R-1:0]),
      .rom_enable    (rom_enable[R-1:0]),
      .rom_weight    (rom_weight[R*SM_WEIGHT_W-1:0]),
      .sess_req      (sess_req),
      .sess_slot     (sess_slot),
      .sess_grant    (sess_grant),
      .sess_qtimed   (sess_qtimed),
      .sess_hold     (sess_hold),
      .word_idle     (word_idle),
      .sess_done     (sess_done),
      .dir_req       (dir_req),
      .dir_op        (dir_op),
      .dir_port      (),
      .dir_addr      (dir_addr),
      .dir_wdata     (),
      .dir_be        (),
      .dir_ready     (fv_dir_ready),
      .dir_rvalid    (fv_dir_rvalid),
      .dir_rdata     (fv_dir_rdata),
      .rom_sig_init  (sig_init),
      .rom_sig_cmp   (sig_cmp),
      .sig_done      (fv_sig_done),
      .sig_fail      (fv_sig_fail),
      .rec_valid     (),
      .rec_data      (),
      .rec_ready     (1'b1),
      .busy          (),
      .te_start      (),
      .rom_qtimed    (),
      .done_event    (),
      .fail_event    (),
      .alarm         ()
  );

  sm_rom_collar #(
      .ROM(ROM)
  ) u_collar (
      .clk         (clk),
      .por_n       (fv_por_rst_n),
      .rst_n       (fv_core_rst_n),
      .core_block  (fv_core_block),
      .sel         (1'b0),
      .test_mode   (1'b0),
      .transparent (transparent),
      .bus_valid   (1'b0),
      .bus_op      (2'd0),
      .bus_addr    ({SM_ADDR_W{1'b0}}),
      .func_req    (func_req),
      .func_addr   (func_addr),
      .func_ready  (),
      .func_rvalid (),
      .func_rdata  (),
      .mem_en      (),
      .mem_addr    (),
      .mem_rdata   (mem_rdata),
      .dir_req     (dir_req[CAND]),
      .dir_op      (dir_op),
      .dir_addr    (dir_addr),
      .dir_ready   (col_dir_ready),
      .dir_rvalid  (col_dir_rvalid),
      .dir_rdata   (col_dir_rdata),
      .sig_init    (sig_init[ROM]),
      .sig_cmp     (sig_cmp[ROM]),
      .sig_expected(sig_expected),
      .sig_done    (col_sig_done),
      .sig_fail    (col_sig_fail),
      .sig_result  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Environment
  // ==========================================================================
  reg fv_started_q = 1'b0;
  reg fv_grant_q;
  reg fv_transparent_q;
  reg fv_word_idle_q;

  always @(posedge clk) begin
    fv_started_q     <= 1'b1;
    fv_grant_q       <= sess_grant;
    fv_transparent_q <= transparent;
    fv_word_idle_q   <= word_idle;
  end

  always @* begin
    // E1 power-on reset once, at the start
    assume (por_n == fv_started_q);

    // B2 transparent mode only for the engine's session on this ROM, and
    // always while it is granted
    if (transparent) assume (sess_req && (sess_slot == CAND));
    if (sess_grant && (sess_slot == CAND)) assume (transparent);
    if (sess_grant) assume (sess_req);

    // B3 a quiesce timeout only ends a session that is not granted
    if (sess_qtimed) assume (sess_req && !sess_grant);

    // B4 grant and transparent mode stay while a read is in flight, unless
    // the core reset blocks the macro
    if (fv_started_q && !fv_core_block && !fv_word_idle_q) begin
      assume (!(fv_grant_q && !sess_grant));
      assume (!(fv_transparent_q && !transparent));
    end
  end

  // ==========================================================================
  // Reads and the signature, as seen at the collar
  // ==========================================================================
  // A direct read is in the collar from its macro register to its valid.
  // fv_taken_q counts the takes of the pass and fv_entered_q the words that
  // have entered S, both from the pass's signature start.
  wire fv_take     = dir_req[CAND] && col_dir_ready;
  wire fv_s2       = u_collar.rc_mac_dir_s2;
  wire fv_s3       = u_collar.rc_dir_s3;
  wire fv_s4       = u_collar.rc_dir_s4;
  wire fv_s5       = u_collar.rc_dir_s5;
  wire fv_inflight = fv_s2 || fv_s3 || fv_s4 || fv_s5;
  wire fv_enter    = u_collar.rc_sig_s5;

  reg [15:0] fv_taken_q;
  reg [15:0] fv_entered_q;
  reg        fv_done_q;
  reg        fv_mine_q;

  always @(posedge clk or negedge fv_core_rst_n) begin
    if (!fv_core_rst_n) begin
      fv_taken_q   <= 16'd0;
      fv_entered_q <= 16'd0;
      fv_done_q    <= 1'b0;
      fv_mine_q    <= 1'b0;
    end else if (sig_init[ROM]) begin
      fv_taken_q   <= 16'd0;
      fv_entered_q <= 16'd0;
      fv_done_q    <= 1'b0;
      fv_mine_q    <= 1'b1;
    end else begin
      if (fv_take) fv_taken_q <= fv_taken_q + 16'd1;
      if (fv_enter) fv_entered_q <= fv_entered_q + 16'd1;
      if (col_sig_done) fv_done_q <= 1'b1;
      if (u_engine.te_start || (sig_init != {R{1'b0}})) fv_mine_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @* begin
    if (fv_started_q) begin
      // word idle is low while a read is short of S, so its quiesce and
      // tokens stay
      p6_read_held : assert (!(fv_inflight && word_idle));

      // every read reaches the macro pins in transparent mode
      p6_read_at_pins : assert (!(fv_s2 && !fv_core_block && !transparent));

      // the compare sees every word of the stream in S, and nothing more
      p6_compare_whole : assert (!sig_cmp[ROM] || (!fv_inflight && !fv_take &&
                                                   (fv_entered_q == 2 * WORDS)));
      p6_stream_length : assert (fv_taken_q <= 2 * WORDS);

      // a pass with every read taken ends after its compare result
      p6_end_compared : assert (!(sess_done && (sess_slot == CAND) && fv_mine_q &&
                                  (fv_taken_q == 2 * WORDS)) || (fv_done_q && !fv_inflight));
    end
  end

  // ==========================================================================
  // Lemmas
  // ==========================================================================
  // The engine's delay line of the takes is the collar's read pipeline, and
  // the stream position counts the takes of the pass.
  wire [13:0] fv_addr      = u_engine.u_rom.te_addr_q;
  wire        fv_down      = u_engine.u_rom.te_down_q;
  wire        fv_all_taken = u_engine.u_rom.te_all_taken_q;
  wire [15:0] fv_position  = fv_all_taken ? 16'(2 * WORDS) :
                             fv_down ? 16'(2 * WORDS - 1) - {2'd0, fv_addr} : {2'd0, fv_addr};
  wire [2:0]  fv_out       = {2'd0, fv_s2} + {2'd0, fv_s3} + {2'd0, fv_s4} + {2'd0, fv_s5};
  wire        fv_this_rom  = u_engine.te_rom_sess_q && (u_engine.te_rom_q == ROM);
  wire        fv_live      = fv_mine_q && fv_this_rom && !u_engine.te_rom_begin_q;
  wire        fv_session   = (u_engine.te_state_q == 3'd2) || (u_engine.te_state_q == 3'd3) ||
                             (u_engine.te_state_q == 3'd4);

  always @* begin
    if (fv_started_q && LEMMAS != 0) begin
      l_state_busy : assert ((u_engine.te_state_q != 3'd0) == u_engine.te_busy_q);
      l_no_ram : assert ((u_engine.te_left_q == {S{1'b0}}) && u_engine.u_word.te_idle_q &&
                         (u_engine.u_word.te_op_q == 2'd0) && !u_engine.u_word.te_restore_s1_q);
      l_pipe : assert (u_engine.u_rom.te_read_pipe_q == {fv_s5, fv_s4, fv_s3, fv_s2});
      l_macro : assert ((u_collar.rc_mac_en_s2 == fv_s2) && (u_collar.rc_mac_sig_s2 == fv_s2) &&
                        !u_collar.rc_valid_s1);
      l_signed : assert ((u_collar.rc_sig_s3 == fv_s3) && (u_collar.rc_sig_s4 == fv_s4) &&
                         (u_collar.rc_sig_s5 == fv_s5));
      l_count : assert (fv_taken_q == fv_entered_q + {13'd0, fv_out});
      l_reads_mine : assert (!fv_inflight || (fv_live && (u_engine.te_state_q == 3'd3)));
      l_run_mine : assert (!(fv_session && fv_this_rom) || fv_mine_q || u_engine.te_rom_begin_q);
      l_other : assert (fv_live ||
                        ((!fv_all_taken || u_engine.u_rom.te_cmp_sent_q) && !u_engine.u_rom.te_cmp_wait_q));
      l_position : assert (!fv_live ||
                           ((fv_taken_q == fv_position) && (fv_addr < WORDS)));
      l_compare : assert (!fv_live ||
                          ((u_engine.u_rom.te_cmp_sent_q == (u_engine.u_rom.te_cmp_wait_q ||
                                                             u_engine.u_rom.te_compared_q)) &&
                           (!u_engine.u_rom.te_cmp_sent_q || (fv_all_taken && !fv_inflight)) &&
                           (u_engine.u_rom.te_compared_q == fv_done_q) &&
                           !(u_engine.u_rom.te_cmp_wait_q && u_engine.u_rom.te_compared_q)));
      l_wait_done : assert ((col_sig_done == u_engine.u_rom.te_cmp_wait_q) &&
                            (!u_engine.u_rom.te_cmp_wait_q || !fv_done_q));
      l_begin : assert (!u_engine.te_rom_begin_q || (u_engine.te_state_q == 3'd2));
    end
  end

endmodule
