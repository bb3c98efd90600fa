// ============================================================================
// sm_top_chk.sv : cover points that span several units
// ============================================================================
module sm_top_chk (
    input logic clk,
    input logic rst_n,
    input logic stopped,
    input logic elem_take,
    input logic elem_active,
    input logic addr_step,
    input logic addr_last,
    input logic fire
);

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

endmodule

bind sm_top sm_top_chk u_sm_top_chk (
    .clk        (clk),
    .rst_n      (rst_core_n),
    .stopped    (fc_stopped),
    .elem_take  (u_seq.seq_take),
    .elem_active(u_seq.seq_elem_active_q),
    .addr_step  (u_seq.seq_addr_step),
    .addr_last  (u_seq.seq_step_last),
    .fire       (u_seq.seq_fire)
);
