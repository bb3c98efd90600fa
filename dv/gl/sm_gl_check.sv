// ============================================================================
// sm_gl_check.sv : control outputs known after reset
// ============================================================================
`timescale 1ns/1ps

module sm_gl_check #(
    parameter int S = 16,
    parameter int R = 3
) (
    input logic         clk,
    input logic         tck,
    input logic         por_n,
    input logic         rst_n,
    input logic         trst_n,
    input logic         pready,
    input logic         pslverr,
    input logic         tdo_en,
    input logic [S-1:0] func_ready,
    input logic [S-1:0] func_rvalid,
    input logic [S-1:0] func_b_ready,
    input logic [S-1:0] func_b_rvalid,
    input logic [S-1:0] func_corr,
    input logic [S-1:0] func_uncorr,
    input logic [S-1:0] func_b_corr,
    input logic [S-1:0] func_b_uncorr,
    input logic [S-1:0] mem_en,
    input logic [S-1:0] mem_we,
    input logic [S-1:0] mem_b_en,
    input logic [S-1:0] mem_b_we,
    input logic [S-1:0] quiesce_req,
    input logic [S-1:0] quiesce_mode,
    input logic [R-1:0] rom_ready,
    input logic [R-1:0] rom_rvalid,
    input logic [R-1:0] rom_mem_en,
    input logic [R-1:0] rom_quiesce_req,
    input logic [R-1:0] rom_quiesce_mode,
    input logic         pwr_req,
    input logic         pwr_rel,
    input logic         fuse_rd_req,
    input logic         fuse_pgm_req,
    input logic         irq,
    input logic         run_done,
    input logic         run_pass,
    input logic         infield_alarm
);

  int unsigned clk_cycles;
  int unsigned tck_cycles;
  int unsigned clk_unknown;
  int unsigned tck_unknown;

  // Core-clock outputs, from the first edge with both resets released
  always @(posedge clk) begin
    if (por_n === 1'b1 && rst_n === 1'b1) begin
      clk_cycles <= clk_cycles + 1;
      if ($isunknown({pready, pslverr, func_ready, func_rvalid, func_b_ready, func_b_rvalid,
                      func_corr, func_uncorr, func_b_corr, func_b_uncorr, mem_en, mem_we, mem_b_en, mem_b_we, quiesce_req, quiesce_mode,
                      rom_ready, rom_rvalid, rom_mem_en, rom_quiesce_req, rom_quiesce_mode,
                      pwr_req, pwr_rel, fuse_rd_req, fuse_pgm_req, irq, run_done,
                      run_pass, infield_alarm})) begin
        clk_unknown <= clk_unknown + 1;
        if (clk_unknown < 8)
          $error("gl check: control output unknown %0d cycles after reset: ready %b %b rvalid %b %b ecc flags %b %b %b %b mem %b %b %b %b quiesce %b %b rom %b %b %b %b %b pwr %b %b fuse %b %b irq %b run %b %b alarm %b pready %b pslverr %b",
                 clk_cycles, func_ready, func_b_ready, func_rvalid, func_b_rvalid, func_corr,
                 func_uncorr, func_b_corr, func_b_uncorr, mem_en,
                 mem_we, mem_b_en, mem_b_we, quiesce_req, quiesce_mode, rom_ready, rom_rvalid,
                 rom_mem_en, rom_quiesce_req, rom_quiesce_mode, pwr_req, pwr_rel,
                 fuse_rd_req, fuse_pgm_req, irq, run_done, run_pass, infield_alarm, pready,
                 pslverr);
      end
    end
  end

  // TAP output, from the first edge with trst_n released
  always @(posedge tck) begin
    if (trst_n === 1'b1 && por_n === 1'b1) begin
      tck_cycles <= tck_cycles + 1;
      if ($isunknown(tdo_en)) begin
        tck_unknown <= tck_unknown + 1;
        if (tck_unknown < 8)
          $error("gl check: tdo_en unknown %0d tck cycles after reset", tck_cycles);
      end
    end
  end

  final begin
    if (clk_cycles == 0 || tck_cycles == 0)
      $error("gl check: the resets were never released");
    $display("gl check: %0d unknown control outputs over %0d clk and %0d tck cycles after reset",
             clk_unknown + tck_unknown, clk_cycles, tck_cycles);
  end

endmodule

bind tb sm_gl_check #(.S(S), .R(SM_ROMS)) u_gl_check (
    .clk          (clk),
    .tck          (tck),
    .por_n        (por_n),
    .rst_n        (rst_n),
    .trst_n       (trst_n),
    .pready       (apb_bus.pready),
    .pslverr      (apb_bus.pslverr),
    .tdo_en       (tdo_en),
    .func_ready   (func_ready),
    .func_rvalid  (func_rvalid),
    .func_b_ready (func_b_ready),
    .func_b_rvalid(func_b_rvalid),
    .func_corr    (func_corr),
    .func_uncorr  (func_uncorr),
    .func_b_corr  (func_b_corr),
    .func_b_uncorr(func_b_uncorr),
    .mem_en       (mem_en),
    .mem_we       (mem_we),
    .mem_b_en     (mem_b_en),
    .mem_b_we     (mem_b_we),
    .quiesce_req  (quiesce_req),
    .quiesce_mode (quiesce_mode),
    .rom_ready    (rom_ready),
    .rom_rvalid   (rom_rvalid),
    .rom_mem_en   (rom_mem_en),
    .rom_quiesce_req(rom_quiesce_req),
    .rom_quiesce_mode(rom_quiesce_mode),
    .pwr_req      (pwr_req),
    .pwr_rel      (pwr_rel),
    .fuse_rd_req  (fuse_rd_req),
    .fuse_pgm_req (fuse_pgm_req),
    .irq          (irq),
    .run_done     (run_done),
    .run_pass     (run_pass),
    .infield_alarm(infield_alarm)
);
