// ============================================================================
// sm_seq_chk.sv : bound assertions of the sequencer
// ============================================================================
module sm_seq_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        cmd_start,
    input logic        cmd_abort,
    input logic        loop_begin,
    input logic        sess_valid,
    input logic        sess_ack,
    input logic        sess_done,
    input logic        loop_done,
    input logic        issue_ok,
    input logic        hold,
    input logic        idle,
    input logic        bus_valid,
    input logic [ 1:0] bus_op,
    input logic [ 5:0] bus_tag,
    input logic [ 5:0] issue_tag,
    input logic        bus_port,
    input logic        sess_two_port_q,
    input logic        busy,
    input logic        run_end,
    input logic        aborted,
    input logic        sess_active,
    input logic [31:0] sess_cycles,
    input logic [15:0] sess_count,
    input logic        elem_take,
    input logic        elem_down,
    input logic        elem_cpl,
    input logic        fire,
    input logic [13:0] step_addr,
    input logic        step_mirror,
    input logic [15:0] sess_mask,
    input logic [13:0] addr_lo,
    input logic [13:0] addr_hi,
    input logic        rom_sess,
    input logic        rom_init_any,
    input logic        rom_cmp_any
);

  `include "sm_defs.vh"
  `include "sm_config.vh"

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Issue gating
  // --------------------------------------------------------------------------
  a_hold_stops :
  assert property (hold |=> !bus_valid)
  else $error("bus_valid after hold");

  a_issue_ok_gates :
  assert property (!issue_ok |=> !bus_valid)
  else $error("bus_valid without issue_ok");

  a_abort_stops :
  assert property (cmd_abort |=> !bus_valid)
  else $error("bus_valid after abort");

  a_valid_in_session :
  assert property (bus_valid |-> sess_active && busy)
  else $error("bus_valid outside a session");

  a_op_legal :
  assert property (bus_valid |-> bus_op != 2'd3)
  else $error("illegal bus opcode");

  a_port_single :
  assert property (bus_valid && !sess_two_port_q |-> !bus_port)
  else $error("port B operation in a session without two-port memories");

  // --------------------------------------------------------------------------
  // Tags
  // --------------------------------------------------------------------------
  a_tag_bus :
  assert property (bus_valid |-> bus_tag + 6'd1 == issue_tag)
  else $error("bus_tag does not precede issue_tag");

  a_tag_step :
  assert property (##1 issue_tag == $past(issue_tag) + {5'd0, bus_valid})
  else $error("issue_tag moved by other than one per operation");

  // --------------------------------------------------------------------------
  // Scheduler handshake
  // --------------------------------------------------------------------------
  a_ack_valid :
  assert property (sess_ack |-> sess_valid)
  else $error("sess_ack without sess_valid");

  a_ack_pulse :
  assert property (sess_ack |=> !sess_ack)
  else $error("sess_ack longer than one cycle");

  a_done_pulse :
  assert property (sess_done |=> !sess_done)
  else $error("sess_done longer than one cycle");

  a_done_idle :
  assert property (sess_done |-> idle && sess_active)
  else $error("sess_done before drain");

  a_active_after_ack :
  assert property (sess_ack |-> sess_active)
  else $error("session not active at ack");

  a_active_ends :
  assert property (sess_done |=> !sess_active)
  else $error("session active after sess_done");

  a_active_until_done :
  assert property (sess_active && !sess_done |=> sess_active)
  else $error("session ended without sess_done");

  a_loop_begin_busy :
  assert property (loop_begin |-> busy && !sess_active)
  else $error("loop_begin outside a run or inside a session");

  // --------------------------------------------------------------------------
  // Idle
  // --------------------------------------------------------------------------
  a_idle_quiet :
  assert property (bus_valid |-> (!idle) [* SM_INFLIGHT])
  else $error("idle within the in-flight window");

  a_idle_rises :
  assert property ((!bus_valid) [* SM_INFLIGHT] |-> idle)
  else $error("idle late after the in-flight window");

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  a_run_end_pulse :
  assert property (run_end |-> busy ##1 !busy && !run_end)
  else $error("run_end not a single cycle at the end of busy");

  a_run_end_quiet :
  assert property (run_end |-> !sess_active && idle)
  else $error("run_end with a session or operations in flight");

  a_busy_active :
  assert property (sess_active |-> busy)
  else $error("session outside a run");

  a_abort_flag :
  assert property (busy && cmd_abort && !run_end |=> aborted)
  else $error("abort not flagged");

  a_abort_ends :
  assert property (busy && cmd_abort && !run_end |=> (!bus_valid) until run_end)
  else $error("issue after abort");

  a_sess_cycles_hold :
  assert property (!sess_active && !cmd_start && !sess_valid |=> $stable(sess_cycles))
  else $error("sess_cycles moved outside a session");

  a_sess_count_step :
  assert property (##1 !$past(
      cmd_start
  ) |-> sess_count == $past(
      sess_count
  ) || sess_count == $past(
      sess_count
  ) + 16'd1)
  else $error("sess_count jumped");

  // --------------------------------------------------------------------------
  // ROM sessions
  // --------------------------------------------------------------------------
  a_rom_reads_only :
  assert property (bus_valid && rom_sess |-> bus_op == SM_BOP_READNC && !bus_port)
  else $error("ROM session operation other than a port A read without compare");

  a_rom_init_with_ack :
  assert property (rom_init_any |-> sess_ack && rom_sess)
  else $error("signature start outside the ack of a ROM session");

  a_rom_cmp_in_session :
  assert property (rom_cmp_any |-> sess_active && rom_sess && !bus_valid)
  else $error("signature compare outside a ROM session or beside a read");

  a_rom_cmp_after_reads :
  assert property (bus_valid |=> (!rom_cmp_any) [* SM_CMP_LAT])
  else $error("signature compare before the last read entered the signature");

  a_rom_done_after_cmp :
  assert property (rom_cmp_any |-> !sess_done ##1 !sess_done)
  else $error("ROM session ended before its verdict was final");

  // --------------------------------------------------------------------------
  // Cover
  // --------------------------------------------------------------------------
  c_hold_mid :
  cover property (bus_valid ##1 hold ##1 !hold ##1 bus_valid);
  c_abort_mid :
  cover property (bus_valid && cmd_abort);
  c_back_to_back :
  cover property (bus_valid [* 16]);
  c_rom_cmp_aborted :
  cover property (rom_cmp_any && aborted);
  c_rom_cmp_held :
  cover property (rom_sess && bus_valid ##1 hold ##1 !hold ##[1:$] rom_cmp_any);

  // First operation of a descending element inside a 1,000-word memory, at
  // its top word. The sweep runs over the largest memory of the session, so
  // the element counts as reaching the small memory at its first operation
  // below 1,000 inside the window. Complement sweeps are left out, because
  // their mirrored half lands at a different word in each memory.
  function automatic logic [15:0] small_slots();
    for (int slot = 0; slot < 16; slot++) small_slots[slot] = (sm_cfg_words(slot) == 1000);
  endfunction

  localparam logic [15:0] SMALL = small_slots();

  logic elem_reached;
  wire  in_small = !step_mirror && step_addr < 14'd1000 && step_addr >= addr_lo &&
                   step_addr <= addr_hi;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) elem_reached <= 1'b0;
    else if (elem_take) elem_reached <= 1'b0;
    else if (fire && in_small) elem_reached <= 1'b1;
  end

  c_top_of_1000_descending :
  cover property (fire && in_small && !elem_reached && elem_down && !elem_cpl &&
                  step_addr == 14'd999 && (sess_mask & SMALL) != '0);

endmodule

bind sm_seq sm_seq_chk u_sm_seq_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .cmd_start  (cmd_start),
    .cmd_abort  (cmd_abort),
    .loop_begin (loop_begin),
    .sess_valid (sess_valid),
    .sess_ack   (sess_ack),
    .sess_done  (sess_done),
    .loop_done  (loop_done),
    .issue_ok   (issue_ok),
    .hold       (hold),
    .idle       (idle),
    .bus_valid  (bus_valid),
    .bus_op     (bus_op),
    .bus_tag    (bus_tag),
    .issue_tag  (issue_tag),
    .bus_port   (bus_port),
    .sess_two_port_q(seq_sess_two_port_q),
    .busy       (busy),
    .run_end    (run_end),
    .aborted    (aborted),
    .sess_active(sess_active),
    .sess_cycles(sess_cycles),
    .sess_count (sess_count),
    .elem_take  (seq_take),
    .elem_down  (u_addr_gen.seq_down_q),
    .elem_cpl   (seq_elem_cpl_q),
    .fire       (seq_fire),
    .step_addr  (seq_step_addr),
    .step_mirror(seq_step_mirror),
    .sess_mask  (sess_mask[SM_SLOTS-1:0]),
    .addr_lo    (addr_lo),
    .addr_hi    (addr_hi),
    .rom_sess   (seq_rom_sess),
    .rom_init_any(|rom_sig_init),
    .rom_cmp_any(|rom_sig_cmp)
);
