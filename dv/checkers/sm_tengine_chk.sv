// ============================================================================
// sm_tengine_chk.sv : in-field engine assertions
// ============================================================================
module sm_tengine_chk (
    clk,
    rst_n,
    run_start,
    aborting,
    abort_accept,
    share_n,
    share_w,
    sess_req,
    sess_slot,
    sess_grant,
    sess_hold,
    word_idle,
    sess_done,
    dir_req,
    dir_op,
    dir_port,
    dir_addr,
    dir_wdata,
    dir_be,
    dir_ready,
    dir_rvalid,
    rom_sig_init,
    rom_sig_cmp,
    sig_done,
    sig_fail,
    rec_valid,
    rec_data,
    rec_ready,
    fifo_clr,
    log_en,
    fail_event,
    busy
);

`include "sm_defs.vh"
`include "sm_config.vh"

  localparam int SLOTS   = SM_SLOTS;
  localparam int ROMS    = SM_ROM_LANES;
  localparam int CANDS   = SM_CANDS;
  localparam int WIN_MAX = 1 << SM_TE_WIN_W;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input logic                      clk;
  input logic                      rst_n;
  input logic                      run_start;
  input logic                      aborting;
  input logic                      abort_accept;
  input logic [SM_TE_N_W-1:0]      share_n;
  input logic [SM_TE_WIN_W-1:0]    share_w;
  input logic                      sess_req;
  input logic [SM_CAND_W-1:0]      sess_slot;
  input logic                      sess_grant;
  input logic                      sess_hold;
  input logic                      word_idle;
  input logic                      sess_done;
  input logic [CANDS-1:0]          dir_req;
  input logic [SM_DOP_W-1:0]       dir_op;
  input logic                      dir_port;
  input logic [SM_ADDR_W-1:0]      dir_addr;
  input logic [SM_DATA_W-1:0]      dir_wdata;
  input logic [SM_BE_W-1:0]        dir_be;
  input logic [CANDS-1:0]          dir_ready;
  input logic [CANDS-1:0]          dir_rvalid;
  input logic [ROMS-1:0]           rom_sig_init;
  input logic [ROMS-1:0]           rom_sig_cmp;
  input logic [ROMS-1:0]           sig_done;
  input logic [ROMS-1:0]           sig_fail;
  input logic                      rec_valid;
  input logic [SM_REC_W-1:0]       rec_data;
  input logic                      rec_ready;
  input logic                      fifo_clr;
  input logic                      log_en;
  input logic                      fail_event;
  input logic                      busy;

  // Every take counts in the share. The word rules below hold for the RAM
  // slots' takes, and the ROM reads have rules of their own.
  logic te_take;
  logic te_ram_take;
  logic te_rom_take;

  assign te_take     = (dir_req & dir_ready) != '0;
  assign te_ram_take = (dir_req[SLOTS-1:0] & dir_ready[SLOTS-1:0]) != '0;
  assign te_rom_take = (dir_req[CANDS-1:SLOTS] & dir_ready[CANDS-1:SLOTS]) != '0;

  // ==========================================================================
  // Takes in the last W cycles
  // ==========================================================================
  // te_hist_q[k] holds the take of k+1 cycles ago, so the count of the window
  // ending in this cycle drops the take of W cycles ago. Both restart with
  // the run, as the engine's share does.
  logic [WIN_MAX-1:0] te_hist_q;
  int                 te_win_count_q;
  int                 te_win_count;
  int                 te_since_take_q;

  assign te_win_count = te_win_count_q + int'(te_take)
                      - ((share_w == 0) ? 0 : int'(te_hist_q[share_w-1]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_hist_q      <= '0;
      te_win_count_q <= 0;
    end else if (run_start) begin
      te_hist_q      <= '0;
      te_win_count_q <= 0;
    end else begin
      te_hist_q      <= {te_hist_q[WIN_MAX-2:0], te_take};
      te_win_count_q <= te_win_count;
    end
  end

  // cycles since the last take and the first take of a run, across runs
  logic te_fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_since_take_q <= WIN_MAX;
      te_fresh_q      <= 1'b0;
    end else begin
      te_since_take_q <= te_take ? 1 : (te_since_take_q < WIN_MAX ? te_since_take_q + 1 : WIN_MAX);
      if (run_start) te_fresh_q <= 1'b1;
      else if (te_take) te_fresh_q <= 1'b0;
    end
  end

  a_share_window :
  assert property (@(posedge clk) disable iff (!rst_n || run_start)
    te_take |-> (te_win_count <= int'(share_n)));

  // The window restarts with the run, so the first take of a run keeps W
  // cycles from the last take of the one before.
  a_run_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    (te_take && te_fresh_q) |-> (te_since_take_q >= int'(share_w)));

  a_no_consecutive_takes :
  assert property (@(posedge clk) disable iff (!rst_n) te_take |=> !te_take);

  a_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dir_req));

  // An ARM not yet taken may be dropped, by ABORT, a hold, the grant or the
  // record rule. Every other request waits for its take.
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || run_start)
    ((dir_req[SLOTS-1:0] != '0) && !te_take && (dir_op != SM_DOP_ARM)) |=>
      (dir_req == $past(dir_req) && dir_op == $past(dir_op) && dir_port == $past(dir_port)
       && dir_addr == $past(dir_addr) && dir_wdata == $past(dir_wdata) && dir_be == $past(dir_be)));

  // ==========================================================================
  // Operations of a word
  // ==========================================================================
  logic                 te_open_q;
  logic [SM_DOP_W-1:0]  te_next_op_q;
  logic [SM_ADDR_W-1:0] te_word_addr_q;
  logic                 te_word_port_q;
  logic [CANDS-1:0]     te_word_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_open_q      <= 1'b0;
      te_next_op_q   <= SM_DOP_ARM;
      te_word_addr_q <= '0;
      te_word_port_q <= 1'b0;
      te_word_slot_q <= '0;
    end else if (te_ram_take) begin
      case (dir_op)
        SM_DOP_ARM: begin
          te_open_q      <= 1'b1;
          te_next_op_q   <= SM_DOP_CPL;
          te_word_addr_q <= dir_addr;
          te_word_port_q <= dir_port;
          te_word_slot_q <= dir_req;
        end
        SM_DOP_CPL:   te_next_op_q <= SM_DOP_CHECK;
        SM_DOP_CHECK: te_next_op_q <= SM_DOP_RESTORE;
        default: begin
          te_open_q    <= 1'b0;
          te_next_op_q <= SM_DOP_ARM;
        end
      endcase
    end
  end

  a_op_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    te_ram_take |-> (dir_op == te_next_op_q));

  a_same_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    (te_ram_take && te_open_q) |->
      (dir_addr == te_word_addr_q && dir_port == te_word_port_q && dir_req == te_word_slot_q));

  // CPL waits for v, which returns SM_DIR_LAT cycles after the ARM and is
  // registered once.
  int te_since_arm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) te_since_arm_q <= WIN_MAX;
    else if (te_ram_take && dir_op == SM_DOP_ARM) te_since_arm_q <= 1;
    else if (te_since_arm_q < WIN_MAX) te_since_arm_q <= te_since_arm_q + 1;
  end

  a_cpl_after_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    (te_ram_take && dir_op == SM_DOP_CPL) |-> (te_since_arm_q > SM_DIR_LAT));

  a_cpl_full_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    (te_ram_take && dir_op == SM_DOP_CPL) |-> (dir_be == '1));

  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
    (te_take && (dir_op == SM_DOP_ARM || dir_op == SM_DOP_CHECK || dir_op == SM_DOP_SREAD)) |->
      ##SM_DIR_LAT ((dir_rvalid & $past(dir_req, SM_DIR_LAT)) != '0));

  // ==========================================================================
  // Word idle level
  // ==========================================================================
  // Low from the ARM take to the RESTORE's macro cycle, which is the cycle
  // after its take, and high in every other cycle.
  logic te_restore_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) te_restore_s1_q <= 1'b0;
    else te_restore_s1_q <= te_ram_take && (dir_op == SM_DOP_RESTORE);
  end

  // A ROM read counts from its take to its dir_rvalid cycle, in which its
  // data enters the signature.
  logic [SM_DIR_LAT-1:0] te_rom_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) te_rom_pipe_q <= '0;
    else te_rom_pipe_q <= {te_rom_pipe_q[SM_DIR_LAT-2:0], te_rom_take};
  end

  // reads of the current pass, counted from its signature start
  int te_rom_reads_q;
  logic te_rom_cmp_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_rom_reads_q    <= 0;
      te_rom_cmp_seen_q <= 1'b0;
    end else if (rom_sig_init != '0) begin
      te_rom_reads_q    <= 0;
      te_rom_cmp_seen_q <= 1'b0;
    end else begin
      if (te_rom_take) te_rom_reads_q <= te_rom_reads_q + 1;
      if (sig_done != '0) te_rom_cmp_seen_q <= 1'b1;
    end
  end

  function automatic int stream_length(input logic [SM_CAND_W-1:0] cand);
    if (int'(cand) < SLOTS || int'(cand) >= CANDS) return 0;
    return 2 * sm_cfg_rom_words(int'(cand) - SLOTS);
  endfunction

  // A ROM pass whose every read was taken keeps its word-idle level low
  // until its done pulse, also after its reads have returned.
  logic te_rom_closing;

  assign te_rom_closing = sess_req && !sess_done && (rom_sig_init == '0) && (int'(sess_slot) >= SLOTS)
                        && (te_rom_reads_q == stream_length(sess_slot));

  // session granted, from the cycle after the grant is first seen
  logic te_granted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) te_granted_q <= 1'b0;
    else if (!sess_req || sess_done) te_granted_q <= 1'b0;
    else if (sess_grant) te_granted_q <= 1'b1;
  end

  // A session, granted or still waiting for its grant, keeps its word-idle
  // level low from the cycle an ABORT is accepted to its done pulse. A
  // hold's drain then never ends after the ABORT, and a session not yet
  // granted asks for no tokens after it.
  logic te_abort_closing;

  assign te_abort_closing = sess_req && !sess_done && (abort_accept || aborting);

  a_word_idle_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_idle == !(te_open_q || te_restore_s1_q || (te_ram_take && dir_op == SM_DOP_ARM)
                   || te_rom_take || (te_rom_pipe_q != '0) || te_rom_closing || te_abort_closing));

  a_abort_closing_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n) te_abort_closing |-> !word_idle);

  a_rom_closing_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n) te_rom_closing |-> !word_idle);

  a_open_in_session :
  assert property (@(posedge clk) disable iff (!rst_n) te_open_q |-> (sess_req && !sess_done && busy));

  // A word starts only while the session is granted and not held, and
  // never after an ABORT has been accepted.
  a_arm_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
    (te_ram_take && dir_op == SM_DOP_ARM) |-> (sess_grant && !sess_hold && !aborting));

  a_idle_falls_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
    $fell(word_idle) |-> ((sess_grant && !sess_hold) || abort_accept || aborting));

  a_hold_keeps_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sess_hold && word_idle) |=> (word_idle || !sess_hold || abort_accept || aborting));

  a_session_end_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    sess_done |-> (word_idle && !te_open_q));

  // The scheduler ends a hold's drain on the first word-idle cycle after the
  // hold's first cycle, and asks for tokens again in the next cycle unless
  // the done pulse comes in it. A done pulse later in the same hold would
  // leave a request whose grant goes back unused. Only an ABORT accepted
  // after the drain has ended may end the session later, because it comes
  // after the release and stops the new request or finds it outstanding.
  logic te_hold_q;
  logic te_drain_over_q;
  logic te_drain_late_q;
  logic te_drain_abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_hold_q        <= 1'b0;
      te_drain_over_q  <= 1'b0;
      te_drain_late_q  <= 1'b0;
      te_drain_abort_q <= 1'b0;
    end else begin
      te_hold_q        <= sess_hold;
      te_drain_over_q  <= sess_hold && (te_drain_over_q || (te_hold_q && word_idle));
      te_drain_late_q  <= sess_hold && te_drain_over_q;
      te_drain_abort_q <= sess_hold && (te_drain_abort_q || (te_drain_over_q && abort_accept));
    end
  end

  a_no_done_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    sess_done |-> (!te_drain_late_q || te_drain_abort_q));

  // a pass ending inside a hold, with and without its drain ended
  c_rom_end_in_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
    sess_done && sess_hold && (int'(sess_slot) >= SLOTS));

  c_rom_end_after_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
    sess_done && te_drain_over_q && (int'(sess_slot) >= SLOTS));

  // ABORT accepted in a hold before and after its drain has ended
  c_abort_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
    abort_accept && te_granted_q && te_hold_q && sess_hold && !te_drain_over_q);

  c_abort_after_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
    abort_accept && te_granted_q && te_drain_over_q && !te_drain_late_q);

  // ABORT accepted while the session waits for its first grant
  c_abort_before_grant :
  cover property (@(posedge clk) disable iff (!rst_n)
    abort_accept && sess_req && !sess_done && !te_granted_q && !sess_grant);

  // ==========================================================================
  // Compares and record registers
  // ==========================================================================
  // The model counts words by their ARM and tags each record with the word
  // of its CHECK. A compare is pending for five cycles after the CHECK take.
  int te_word_count_q;
  int te_restore_count_q;
  int te_check_word_q;
  int te_since_check_q;
  int te_compare_word_q;
  int te_waiting_q [$];

  // A ROM mismatch is reported in the cycle after the result of the
  // engine's own compare, and makes no record.
  logic [ROMS-1:0] te_rom_cmp_q;
  logic            te_rom_fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_rom_cmp_q  <= '0;
      te_rom_fail_q <= 1'b0;
    end else begin
      te_rom_cmp_q  <= rom_sig_cmp;
      te_rom_fail_q <= (sig_done & sig_fail & te_rom_cmp_q) != '0;
    end
  end

  wire te_ram_fail = fail_event && !te_rom_fail_q;

  wire te_compare_end = (te_since_check_q == SM_DIR_LAT + 1);
  wire te_check_pending = (te_since_check_q >= 1) && (te_since_check_q <= SM_DIR_LAT + 1);
  wire te_rec_push = te_ram_fail && log_en && !fifo_clr;
  wire te_rec_pop = rec_valid && rec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_word_count_q    <= 0;
      te_restore_count_q <= 0;
      te_check_word_q    <= 0;
      te_since_check_q   <= WIN_MAX;
      te_compare_word_q  <= 0;
      te_waiting_q.delete();
    end else begin
      if (te_ram_take && dir_op == SM_DOP_ARM) te_word_count_q <= te_word_count_q + 1;
      if (te_ram_take && dir_op == SM_DOP_RESTORE) te_restore_count_q <= te_restore_count_q + 1;
      if (te_ram_take && dir_op == SM_DOP_CHECK) begin
        te_check_word_q  <= te_word_count_q;
        te_since_check_q <= 1;
      end else if (te_since_check_q < WIN_MAX) begin
        te_since_check_q <= te_since_check_q + 1;
      end
      if (te_compare_end) te_compare_word_q <= te_check_word_q;

      if (run_start || fifo_clr) begin
        te_waiting_q.delete();
      end else begin
        if (te_rec_pop && te_waiting_q.size() > 0) void'(te_waiting_q.pop_front());
        if (te_rec_push) te_waiting_q.push_back(te_check_word_q);
      end
    end
  end

  a_fail_at_compare :
  assert property (@(posedge clk) disable iff (!rst_n) te_ram_fail |-> te_compare_end);

  a_rom_fail_reported :
  assert property (@(posedge clk) disable iff (!rst_n) te_rom_fail_q |-> fail_event);

  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n || run_start)
    te_rec_push |-> (te_waiting_q.size() - int'(te_rec_pop && te_waiting_q.size() > 0) < 2));

  a_pop_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || run_start)
    te_rec_pop |-> (te_waiting_q.size() > 0));

  a_record_after_restore :
  assert property (@(posedge clk) disable iff (!rst_n || run_start)
    rec_valid |-> (te_waiting_q.size() > 0 && te_waiting_q[0] <= te_restore_count_q));

  // Word k+1 starts before word k's compare is known only while no record
  // waits, and never while word k's own record waits.
  a_arm_record_rule :
  assert property (@(posedge clk) disable iff (!rst_n || run_start)
    (te_ram_take && dir_op == SM_DOP_ARM) |->
      !(te_waiting_q.size() > 0 &&
        (te_check_pending || te_waiting_q[te_waiting_q.size() - 1] == te_compare_word_q)));

  // A run ends only after its last compare and record.
  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    $fell(busy) |-> (!te_check_pending && te_waiting_q.size() == 0 && word_idle && !te_open_q));

  // ==========================================================================
  // Session and record handshakes
  // ==========================================================================
  a_done_in_request :
  assert property (@(posedge clk) disable iff (!rst_n) sess_done |-> sess_req);

  a_request_falls :
  assert property (@(posedge clk) disable iff (!rst_n) sess_done |=> !sess_req);

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n || run_start)
    (rec_valid && !rec_ready && !fifo_clr) |=> (rec_valid && $stable(rec_data)));

  a_record_marked :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> rec_data[31]);

  // ==========================================================================
  // ROM passes
  // ==========================================================================
  // A ROM read is taken only inside a granted session of that ROM, with no
  // hold and no ABORT accepted before this cycle.
  logic [ROMS-1:0] te_rom_taken;

  assign te_rom_taken = dir_req[CANDS-1:SLOTS] & dir_ready[CANDS-1:SLOTS];

  a_rom_read_op :
  assert property (@(posedge clk) disable iff (!rst_n) te_rom_take |-> (dir_op == SM_DOP_SREAD));

  a_rom_read_in_session :
  assert property (@(posedge clk) disable iff (!rst_n)
    te_rom_take |-> (sess_req && sess_grant && !sess_hold && !aborting
                     && (int'(sess_slot) >= SLOTS) && te_rom_taken[int'(sess_slot) - SLOTS]));

  // The first read of a session waits for the cycle after the grant is
  // first seen.
  a_rom_read_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) te_rom_take |-> te_granted_q);

  a_rom_stream_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    te_rom_take |-> (te_rom_reads_q < stream_length(sess_slot)));

  a_rom_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rom_sig_init != '0) |-> ($onehot(rom_sig_init) && !te_rom_take && (te_rom_pipe_q == '0)));

  // The compare waits one cycle after the last read's data valid, and only
  // a whole stream is compared.
  a_rom_compare_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rom_sig_cmp != '0) |->
      ($onehot(rom_sig_cmp) && !te_rom_take && (te_rom_pipe_q == '0)
       && ((dir_rvalid[CANDS-1:SLOTS] & rom_sig_cmp) == '0)
       && (te_rom_reads_q == stream_length(sess_slot))));

  // A pass whose every read was taken ends after its compare result.
  a_rom_end_compared :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sess_done && (int'(sess_slot) >= SLOTS) && (te_rom_reads_q == stream_length(sess_slot)))
      |-> te_rom_cmp_seen_q);

endmodule

bind sm_tengine sm_tengine_chk u_sm_tengine_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .run_start (te_start),
    .aborting  (te_abort_q),
    .abort_accept(te_abort),
    .share_n   (te_share_n_q),
    .share_w   (te_share_w_q),
    .sess_req  (sess_req),
    .sess_slot (sess_slot),
    .sess_grant(sess_grant),
    .sess_hold (sess_hold),
    .word_idle (word_idle),
    .sess_done (sess_done),
    .dir_req   (dir_req),
    .dir_op    (dir_op),
    .dir_port  (dir_port),
    .dir_addr  (dir_addr),
    .dir_wdata (dir_wdata),
    .dir_be    (dir_be),
    .dir_ready (dir_ready),
    .dir_rvalid(dir_rvalid),
    .rom_sig_init(rom_sig_init),
    .rom_sig_cmp(rom_sig_cmp),
    .sig_done  (sig_done),
    .sig_fail  (sig_fail),
    .rec_valid (rec_valid),
    .rec_data  (rec_data),
    .rec_ready (rec_ready),
    .fifo_clr  (fifo_clr),
    .log_en    (log_en),
    .fail_event(fail_event),
    .busy      (busy)
);
