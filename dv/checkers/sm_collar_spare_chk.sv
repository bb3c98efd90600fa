// ============================================================================
// sm_collar_spare_chk.sv : spare-word register hit checks
// ============================================================================
module sm_collar_spare_chk #(
    parameter int W = 4
) (
    input logic         clk,
    input logic         por_n,
    input logic [W-1:0] a_match,
    input logic [W-1:0] b_match,
    input logic         a_hit,
    input logic         b_hit,
    input logic         a_en,
    input logic         b_en
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!por_n);

  a_hit_one_a : assert property ($onehot0(a_match));

  a_hit_one_b : assert property ($onehot0(b_match));

  a_hit_needs_en : assert property ((a_hit |-> a_en) and (b_hit |-> b_en));

endmodule

bind sm_collar_spare sm_collar_spare_chk u_sm_collar_spare_chk (
    .clk    (clk),
    .por_n  (por_n),
    .a_match(col_a_match),
    .b_match(col_b_match),
    .a_hit  (a_hit),
    .b_hit  (b_hit),
    .a_en   (a_en),
    .b_en   (b_en)
);
