// ============================================================================
// sm_ecc_regs_chk.sv : ECC sticky bit and interrupt checks
// ============================================================================
module sm_ecc_regs_chk #(
    parameter int S = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic [S-1:0] ecc_mask,
    input logic         start,
    input logic [S-1:0] corr_a,
    input logic [S-1:0] corr_b,
    input logic [S-1:0] uncorr_a,
    input logic [S-1:0] uncorr_b,
    input logic [S-1:0] partial,
    input logic [S-1:0] enc_fail,
    input logic [S-1:0] corr_ev_q,
    input logic [S-1:0] uncorr_ev_q,
    input logic [S-1:0] partial_ev_q,
    input logic [S-1:0] enc_fail_ev_q,
    input logic [S-1:0] corr_q,
    input logic [S-1:0] uncorr_q,
    input logic [S-1:0] partial_q,
    input logic [S-1:0] enc_fail_q,
    input logic [S-1:0] clr_corr,
    input logic [S-1:0] clr_uncorr,
    input logic [S-1:0] clr_partial,
    input logic [S-1:0] clr_enc_fail,
    input logic         ecc_event
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Event stage
  // ==========================================================================
  // The sampled reset keeps the edge that releases the reset out, because the
  // event stage still sees its reset at that edge.
  a_corr_stage : assert property (rst_n |=> corr_ev_q == $past((corr_a | corr_b) & ecc_mask));

  a_uncorr_stage : assert property (rst_n |=> uncorr_ev_q == $past((uncorr_a | uncorr_b) & ecc_mask));

  a_partial_stage : assert property (rst_n |=> partial_ev_q == $past(partial & ecc_mask));

  a_enc_fail_stage : assert property (rst_n |=> enc_fail_ev_q == $past(enc_fail & ecc_mask));

  a_int_source : assert property (ecc_event == ((corr_ev_q | uncorr_ev_q | partial_ev_q) != 0));

  // ==========================================================================
  // Sticky bits
  // ==========================================================================
  // Each bit is set by its event stage and falls only on its W1C write, or on
  // an accepted START for the encoder-path bits.
  a_corr_next : assert property (rst_n |=> corr_q == (($past(corr_q) & ~$past(clr_corr)) | $past(corr_ev_q)));

  a_uncorr_next :
  assert property (rst_n |=> uncorr_q == (($past(uncorr_q) & ~$past(clr_uncorr)) | $past(uncorr_ev_q)));

  a_partial_next :
  assert property (rst_n |=> partial_q == (($past(partial_q) & ~$past(clr_partial)) | $past(partial_ev_q)));

  a_enc_fail_next :
  assert property (rst_n |=> enc_fail_q == ($past(start) ? $past(enc_fail_ev_q) :
                                           (($past(enc_fail_q) & ~$past(clr_enc_fail)) | $past(enc_fail_ev_q))));

  a_ecc_slots_only :
  assert property (((corr_q | uncorr_q | partial_q | enc_fail_q) & ~ecc_mask) == '0);

  // An event is in its sticky bit two cycles later, before any read that
  // starts three cycles after it.
  a_corr_visible :
  assert property (((corr_a | corr_b) & ecc_mask) != '0 |-> ##2
                   (corr_q & $past((corr_a | corr_b) & ecc_mask, 2)) == $past((corr_a | corr_b) & ecc_mask, 2));

  a_uncorr_visible :
  assert property (((uncorr_a | uncorr_b) & ecc_mask) != '0 |-> ##2
                   (uncorr_q & $past((uncorr_a | uncorr_b) & ecc_mask, 2)) ==
                   $past((uncorr_a | uncorr_b) & ecc_mask, 2));

  a_partial_visible :
  assert property ((partial & ecc_mask) != '0 |-> ##2
                   (partial_q & $past(partial & ecc_mask, 2)) == $past(partial & ecc_mask, 2));

  a_enc_fail_visible :
  assert property ((enc_fail & ecc_mask) != '0 |-> ##2
                   (enc_fail_q & $past(enc_fail & ecc_mask, 2)) == $past(enc_fail & ecc_mask, 2));

  c_event_in_clear :
  cover property (((corr_ev_q & clr_corr) | (uncorr_ev_q & clr_uncorr) | (partial_ev_q & clr_partial) |
                   (enc_fail_ev_q & clr_enc_fail)) != '0);
  c_port_b_event : cover property (((corr_b | uncorr_b) & ecc_mask) != '0);
  c_start_clears : cover property (start && enc_fail_q != '0);

endmodule

bind sm_ecc_regs sm_ecc_regs_chk #(
    .S(S)
) u_sm_ecc_regs_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ecc_mask     (ecc_mask),
    .start        (start),
    .corr_a       (corr_a),
    .corr_b       (corr_b),
    .uncorr_a     (uncorr_a),
    .uncorr_b     (uncorr_b),
    .partial      (partial),
    .enc_fail     (enc_fail),
    .corr_ev_q    (ecc_corr_ev_q),
    .uncorr_ev_q  (ecc_uncorr_ev_q),
    .partial_ev_q (ecc_partial_ev_q),
    .enc_fail_ev_q(ecc_enc_fail_ev_q),
    .corr_q       (ecc_corr_q),
    .uncorr_q     (ecc_uncorr_q),
    .partial_q    (ecc_partial_q),
    .enc_fail_q   (ecc_enc_fail_q),
    .clr_corr     (ecc_clr_corr),
    .clr_uncorr   (ecc_clr_uncorr),
    .clr_partial  (ecc_clr_partial),
    .clr_enc_fail (ecc_clr_enc_fail),
    .ecc_event    (ecc_event)
);
