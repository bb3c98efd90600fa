// ============================================================================
// sm_repair_chk.sv : repair register and fuse port checks
// ============================================================================
module sm_repair_chk #(
    parameter int S = 16,
    parameter int W = 4,
    parameter int A = 14,
    parameter int B = 7
) (
    input logic             clk,
    input logic             por_n,
    input logic             rst_n,
    input logic [  S*W-1:0] word_valid,
    input logic [  S*W-1:0] word_fused,
    input logic [S*W*A-1:0] word_addr,
    input logic [    S-1:0] col_valid,
    input logic [    S-1:0] col_fused,
    input logic [  S*B-1:0] col_bit,
    input logic             loading,
    input logic             merge_busy,
    input logic             merge_apply,
    input logic [    S-1:0] repairable,
    input logic [    S-1:0] merge_unfit,
    input logic [  S*W-1:0] alloc_valid,
    input logic             pgm_busy,
    input logic             fuse_rd_req,
    input logic [      6:0] fuse_rd_addr,
    input logic             fuse_rd_valid,
    input logic             fuse_pgm_req,
    input logic [      6:0] fuse_pgm_addr,
    input logic [     31:0] fuse_pgm_data,
    input logic             fuse_pgm_done,
    input logic [      7:0] fuse_used
);

  localparam int TIMEOUT = 4096;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!por_n);

  // ==========================================================================
  // Repair entries
  // ==========================================================================
  a_entries_stable : assert property (
      !loading && !merge_busy |=> $stable({word_valid, word_addr, col_valid, col_bit}));

  a_fused_stable : assert property (
      !loading && !merge_busy && !pgm_busy |=> $stable({word_fused, col_fused}));

  a_fused_valid : assert property (((word_fused & ~word_valid) == '0) && ((col_fused & ~col_valid) == '0));

  // A merge either adds every new word of a memory or, when they do not
  // fit, leaves that memory's entries as they were.
  a_unfit_only_merging : assert property (merge_unfit != '0 |-> merge_apply);

  for (genvar m = 0; m < S; m++) begin : g_merge
    a_merge_adds_all : assert property (
        merge_apply && repairable[m] && !merge_unfit[m] |=>
        $countones(word_valid[m*W+:W]) == $past($countones(word_valid[m*W+:W]) +
                                                $countones(alloc_valid[m*W+:W])));

    a_unfit_keeps : assert property (
        merge_unfit[m] |=> $stable({word_valid[m*W+:W], col_valid[m]}));
  end

  // ==========================================================================
  // Fuse reads
  // ==========================================================================
  a_read_held : assert property (
      fuse_rd_req && !fuse_rd_valid |=> fuse_rd_req && $stable(fuse_rd_addr));

  a_read_only_loading : assert property (fuse_rd_req |-> loading);

  a_no_request_in_reset : assert property (disable iff (1'b0)
      !por_n |-> !fuse_rd_req && !fuse_pgm_req);

  a_one_port_at_a_time : assert property (!(fuse_rd_req && fuse_pgm_req));

  // ==========================================================================
  // Fuse program requests
  // ==========================================================================
  // request cycles before this one
  int unsigned pgm_high;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) pgm_high <= 0;
    else if (fuse_pgm_req) pgm_high <= pgm_high + 1;
    else pgm_high <= 0;
  end

  a_pgm_stable : assert property (disable iff (!por_n || !rst_n)
      fuse_pgm_req && !fuse_pgm_done |=> !fuse_pgm_req ||
                                         ($stable(fuse_pgm_addr) && $stable(fuse_pgm_data)));

  a_pgm_falls_after_done : assert property (disable iff (!por_n || !rst_n)
      fuse_pgm_req && fuse_pgm_done |=> !fuse_pgm_req);

  a_pgm_held_until_done : assert property (disable iff (!por_n || !rst_n)
      fuse_pgm_req && !fuse_pgm_done && pgm_high < TIMEOUT - 1 |=> fuse_pgm_req);

  a_pgm_timeout : assert property (fuse_pgm_req |-> pgm_high < TIMEOUT);

  a_pgm_counted_first : assert property (
      $rose(fuse_pgm_req) |-> fuse_used > {1'b0, fuse_pgm_addr});

  a_pgm_commit_alone : assert property (
      fuse_pgm_req && fuse_pgm_data[31] |-> fuse_pgm_data[30:0] == '0);

  a_pgm_only_busy : assert property (fuse_pgm_req |-> pgm_busy);

  // ==========================================================================
  // Records used
  // ==========================================================================
  a_used_grows : assert property (fuse_used >= $past(fuse_used));

  a_used_bound : assert property (fuse_used <= 8'd128);

  // ==========================================================================
  // Corner cases
  // ==========================================================================
  // reset asserted while the fuse load is active
  c_por_in_load : cover property (disable iff (1'b0) por_n && loading ##1 !por_n);

  c_core_reset_in_load : cover property (disable iff (1'b0) por_n && rst_n && loading ##1 !rst_n);

endmodule

bind sm_repair sm_repair_chk u_sm_repair_chk (
    .clk          (clk),
    .por_n        (por_n),
    .rst_n        (rst_n),
    .word_valid   (rep_wvalid_q),
    .word_fused   (rep_wfused_q),
    .word_addr    (rep_waddr_q),
    .col_valid    (rep_cvalid_q),
    .col_fused    (rep_cfused_q),
    .col_bit      (rep_cbit_q),
    .loading      (rep_loading),
    .merge_busy   (rep_merge_busy_q),
    .merge_apply  (merge_apply),
    .repairable   (rep_repairable),
    .merge_unfit  (rep_merge_unfit),
    .alloc_valid  (bira_word_valid),
    .pgm_busy     (rep_pgm_busy),
    .fuse_rd_req  (fuse_rd_req),
    .fuse_rd_addr (fuse_rd_addr),
    .fuse_rd_valid(fuse_rd_valid),
    .fuse_pgm_req (fuse_pgm_req),
    .fuse_pgm_addr(fuse_pgm_addr),
    .fuse_pgm_data(fuse_pgm_data),
    .fuse_pgm_done(fuse_pgm_done),
    .fuse_used    (rep_fuse_used)
);
