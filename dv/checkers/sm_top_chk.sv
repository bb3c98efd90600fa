// ============================================================================
// sm_top_chk.sv : checks and cover points across units
// ============================================================================
module sm_top_chk (
    clk,
    rst_n,
    te_take,
    te_op,
    te_share_w,
    stopped,
    bus_valid,
    tokens_held,
    elem_take,
    elem_active,
    addr_step,
    addr_last,
    fire,
    enc_path,
    enc_fail,
    run_busy,
    te_busy,
    rom_seq_sig,
    rom_te_sig,
    rom_sig_done,
    rom_dir_req,
    rom_test,
    rom_transparent
);
  `include "sm_defs.vh"

  localparam int S = SM_SLOTS;
  localparam int R = SM_ROM_LANES;

  input logic                   clk;
  input logic                   rst_n;
  input logic                   te_take;
  input logic [SM_DOP_W-1:0]    te_op;
  input logic [SM_TE_WIN_W-1:0] te_share_w;
  input logic                   stopped;
  input logic                   bus_valid;
  input logic                   tokens_held;
  input logic                   elem_take;
  input logic                   elem_active;
  input logic                   addr_step;
  input logic                   addr_last;
  input logic                   fire;
  input logic                   enc_path;
  input logic [S-1:0]           enc_fail;
  input logic                   run_busy;
  input logic                   te_busy;
  input logic [R-1:0]           rom_seq_sig;
  input logic [R-1:0]           rom_te_sig;
  input logic [R-1:0]           rom_sig_done;
  input logic [R-1:0]           rom_dir_req;
  input logic [R-1:0]           rom_test;
  input logic [R-1:0]           rom_transparent;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Stop on fail and resume inside an element
  // ==========================================================================
  // The element counts as in its middle once its address has stepped at
  // least once and the current address is not its last.
  logic elem_moved;
  logic stop_mid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elem_moved <= 1'b0;
      stop_mid   <= 1'b0;
    end else begin
      if (elem_take) elem_moved <= 1'b0;
      else if (addr_step) elem_moved <= 1'b1;

      if (elem_take || fire || !elem_active) stop_mid <= 1'b0;
      else if (stopped && elem_moved && !addr_last) stop_mid <= 1'b1;
    end
  end

  c_stop_resume_mid_element : cover property (stop_mid && !stopped && fire);

  // ==========================================================================
  // Stop after the drain
  // ==========================================================================
  // An operation on the bus in cycle t is compared at t + SM_CMP_LAT and
  // counted a cycle later. STOPPED may rise only once the last operation
  // issued before the hold has been counted, and the tokens of a stop hold
  // are released by then.
  logic [7:0] bus_quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bus_quiet <= 8'hFF;
    else if (bus_valid) bus_quiet <= 8'd0;
    else if (bus_quiet != 8'hFF) bus_quiet <= bus_quiet + 8'd1;
  end

  a_stop_after_drain : assert property ($rose(stopped) |-> bus_quiet >= 8'(SM_CMP_LAT + 1))
    else $error("STOPPED %0d cycles after the last issued operation", bus_quiet + 1);
  a_stop_tokens_released : assert property ($rose(stopped) |-> !tokens_held)
    else $error("STOPPED set while the stop hold keeps its tokens");

  c_stop_full_drain : cover property ($rose(stopped) && bus_quiet == 8'(SM_INFLIGHT));

  // ==========================================================================
  // Restore bound
  // ==========================================================================
  // A word's RESTORE is taken at most max(W,5) + 2*max(W,2) cycles after
  // its ARM, so no word is left in flight. The bound needs the collars'
  // direct ports, so it is checked here and not on the engine alone, whose
  // unit bench stalls them at will.
  logic [11:0] word_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_age <= '0;
    end else if (te_take && (te_op == SM_DOP_ARM)) begin
      word_age <= 12'd1;
    end else if (te_take && (te_op == SM_DOP_RESTORE)) begin
      word_age <= '0;
    end else if ((word_age != '0) && (word_age != '1)) begin
      word_age <= word_age + 12'd1;
    end
  end

  wire [11:0] share_w_cpl  = (te_share_w > 10'd5) ? 12'(te_share_w) : 12'd5;
  wire [11:0] share_w_next = (te_share_w > 10'd2) ? 12'(te_share_w) : 12'd2;

  a_restore_bound : assert property (word_age <= share_w_cpl + 12'd2 * share_w_next)
    else $error("word in flight for %0d cycles, window %0d", word_age, te_share_w);

  // ==========================================================================
  // ECC events
  // ==========================================================================
  // The collar checker holds the flags to their valids and to ECC slots. An
  // encoder-path fail needs MODE.ENC_PATH, which only the top sees.
  a_enc_fail_enc_path : assert property (enc_fail != '0 |-> enc_path);

  // ==========================================================================
  // ROM signatures and direct reads
  // ==========================================================================
  // The collars take the OR of both engines' signature pulses, which is
  // safe only while a key-on run and an in-field run never overlap.
  a_rom_sig_key_on : assert property (rom_seq_sig != '0 |-> !te_busy)
    else $error("key-on ROM signature pulse %b during an in-field run", rom_seq_sig);
  a_rom_sig_infield : assert property (rom_te_sig != '0 |-> !run_busy)
    else $error("in-field ROM signature pulse %b during a key-on run", rom_te_sig);

  a_rom_dir_in_mode : assert property ((rom_dir_req & ~(rom_test | rom_transparent)) == '0)
    else $error("ROM direct request %b outside test and transparent mode", rom_dir_req);

  c_rom_compare_key_on : cover property (rom_sig_done != '0 && run_busy);
  c_rom_compare_infield : cover property (rom_sig_done != '0 && te_busy);

endmodule

bind sm_top sm_top_chk u_sm_top_chk (
    .clk        (clk),
    .rst_n      (rst_core_n),
    .te_take    (|(u_tengine.dir_req & u_tengine.dir_ready)),
    .te_op      (u_tengine.dir_op),
    .te_share_w (u_tengine.te_share_w_q),
    .stopped    (fc_stopped),
    .bus_valid  (seq_bus_valid_s0),
    .tokens_held(sch_tokens_held),
    .elem_take  (u_seq.seq_take),
    .elem_active(u_seq.seq_elem_active_q),
    .addr_step  (u_seq.seq_addr_step),
    .addr_last  (u_seq.seq_step_last),
    .fire       (u_seq.seq_fire),
    .enc_path   (rf_enc_path),
    .enc_fail   (col_ecc_enc_fail),
    .run_busy   (rf_run_busy),
    .te_busy    (te_busy),
    .rom_seq_sig(seq_rom_sig_init | seq_rom_sig_cmp),
    .rom_te_sig (te_rom_sig_init | te_rom_sig_cmp),
    .rom_sig_done(rc_sig_done),
    .rom_dir_req(col_dir_req[SM_CANDS-1:SM_SLOTS]),
    .rom_test   (sch_slot_test[SM_CANDS-1:SM_SLOTS]),
    .rom_transparent(sch_slot_transparent[SM_CANDS-1:SM_SLOTS])
);
