// ============================================================================
// sm_sys_node.sv : one sm_top with its macros, owners and fuses
// ============================================================================
`timescale 1ns/1ps

module sm_sys_node
  import sm_tb_pkg::*;
  import sm_tb_mem_pkg::*;
  import sm_tb_owner_pkg::*;
(
    input  logic                clk,
    input  logic                tck,
    input  logic                por_n,
    input  logic                rst_n,
    input  logic                trst_n,
    sm_apb_if                   apb,
    input  logic                tms,
    input  logic                tdi,
    output wire                 tdo,
    output wire                 tdo_en,
    output wire                 pwr_req,
    output wire [SM_TOK_W-1:0]  pwr_req_count,
    input  logic                pwr_grant,
    output wire                 pwr_rel,
    output wire [SM_TOK_W-1:0]  pwr_rel_count,
    output wire                 irq,
    output wire                 run_done,
    output wire                 run_pass,
    output wire [SM_SLOTS-1:0]  quiesce_req
);
  localparam int S = SM_SLOTS;

  // ==========================================================================
  // Nets
  // ==========================================================================
  wire  [S-1:0]             func_req;
  wire  [S-1:0]             func_we;
  wire  [S*SM_ADDR_W-1:0]   func_addr;
  wire  [S*SM_DATA_W-1:0]   func_wdata;
  wire  [S*SM_BE_W-1:0]     func_be;
  wire  [S-1:0]             func_ready;
  wire  [S-1:0]             func_rvalid;
  wire  [S*SM_DATA_W-1:0]   func_rdata;
  wire  [S-1:0]             func_b_req;
  wire  [S-1:0]             func_b_we;
  wire  [S*SM_ADDR_W-1:0]   func_b_addr;
  wire  [S*SM_DATA_W-1:0]   func_b_wdata;
  wire  [S*SM_BE_W-1:0]     func_b_be;
  wire  [S-1:0]             func_b_ready;
  wire  [S-1:0]             func_b_rvalid;
  wire  [S*SM_DATA_W-1:0]   func_b_rdata;
  wire  [S-1:0]             func_corr;
  wire  [S-1:0]             func_uncorr;
  wire  [S-1:0]             func_b_corr;
  wire  [S-1:0]             func_b_uncorr;

  wire  [S-1:0]             mem_en;
  wire  [S-1:0]             mem_we;
  wire  [S*SM_ADDR_W-1:0]   mem_addr;
  wire  [S*SM_PHYS_W-1:0]   mem_wdata;
  wire  [S*SM_PHYS_W-1:0]   mem_wmask;
  wire  [S*SM_PHYS_W-1:0]   mem_rdata;
  wire  [S-1:0]             mem_b_en;
  wire  [S-1:0]             mem_b_we;
  wire  [S*SM_ADDR_W-1:0]   mem_b_addr;
  wire  [S*SM_PHYS_W-1:0]   mem_b_wdata;
  wire  [S*SM_PHYS_W-1:0]   mem_b_wmask;
  wire  [S*SM_PHYS_W-1:0]   mem_b_rdata;

  wire  [S-1:0]             quiesce_mode;
  wire  [S-1:0]             quiesce_ack;

  wire                      fuse_rd_req;
  wire  [6:0]               fuse_rd_addr;
  wire  [31:0]              fuse_rd_data;
  wire                      fuse_rd_valid;
  wire                      fuse_pgm_req;
  wire  [6:0]               fuse_pgm_addr;
  wire  [31:0]              fuse_pgm_data;
  wire                      fuse_pgm_done;
  wire                      infield_alarm;

`include "tb_rom.svh"

  sm_tb_fuse u_fuse (
      .clk          (clk),
      .por_n        (por_n),
      .rst_n        (rst_n),
      .fuse_rd_req  (fuse_rd_req),
      .fuse_rd_addr (fuse_rd_addr),
      .fuse_rd_data (fuse_rd_data),
      .fuse_rd_valid(fuse_rd_valid),
      .fuse_pgm_req (fuse_pgm_req),
      .fuse_pgm_addr(fuse_pgm_addr),
      .fuse_pgm_data(fuse_pgm_data),
      .fuse_pgm_done(fuse_pgm_done)
  );

  // Fuse load finished: read request low for 16 cycles
  int fuse_quiet;

  always @(posedge clk) begin
    if (por_n !== 1'b1 || fuse_rd_req !== 1'b0 || fuse_rd_valid !== 1'b0) fuse_quiet <= 0;
    else if (fuse_quiet < 16) fuse_quiet <= fuse_quiet + 1;
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================
  sm_top dut (
      .clk           (clk),
      .por_n         (por_n),
      .rst_n         (rst_n),
      .tck           (tck),
      .trst_n        (trst_n),
      .psel          (apb.psel),
      .penable       (apb.penable),
      .pwrite        (apb.pwrite),
      .paddr         (apb.paddr),
      .pwdata        (apb.pwdata),
      .pstrb         (apb.pstrb),
      .pprot         (apb.pprot),
      .prdata        (apb.prdata),
      .pready        (apb.pready),
      .pslverr       (apb.pslverr),
      .tms           (tms),
      .tdi           (tdi),
      .tdo           (tdo),
      .tdo_en        (tdo_en),
      .func_req      (func_req),
      .func_we       (func_we),
      .func_addr     (func_addr),
      .func_wdata    (func_wdata),
      .func_be       (func_be),
      .func_ready    (func_ready),
      .func_rvalid   (func_rvalid),
      .func_rdata    (func_rdata),
      .func_b_req    (func_b_req),
      .func_b_we     (func_b_we),
      .func_b_addr   (func_b_addr),
      .func_b_wdata  (func_b_wdata),
      .func_b_be     (func_b_be),
      .func_b_ready  (func_b_ready),
      .func_b_rvalid (func_b_rvalid),
      .func_b_rdata  (func_b_rdata),
      .func_corr     (func_corr),
      .func_uncorr   (func_uncorr),
      .func_b_corr   (func_b_corr),
      .func_b_uncorr (func_b_uncorr),
      .mem_en        (mem_en),
      .mem_we        (mem_we),
      .mem_addr      (mem_addr),
      .mem_wdata     (mem_wdata),
      .mem_wmask     (mem_wmask),
      .mem_rdata     (mem_rdata),
      .mem_b_en      (mem_b_en),
      .mem_b_we      (mem_b_we),
      .mem_b_addr    (mem_b_addr),
      .mem_b_wdata   (mem_b_wdata),
      .mem_b_wmask   (mem_b_wmask),
      .mem_b_rdata   (mem_b_rdata),
      .quiesce_req   (quiesce_req),
      .quiesce_mode  (quiesce_mode),
      .quiesce_ack   (quiesce_ack),
      .rom_req       (rom_req),
      .rom_addr      (rom_addr),
      .rom_ready     (rom_ready),
      .rom_rvalid    (rom_rvalid),
      .rom_rdata     (rom_rdata),
      .rom_mem_en    (rom_mem_en),
      .rom_mem_addr  (rom_mem_addr),
      .rom_mem_rdata (rom_mem_rdata),
      .rom_quiesce_req (rom_quiesce_req),
      .rom_quiesce_mode(rom_quiesce_mode),
      .rom_quiesce_ack (rom_quiesce_ack),
      .pwr_req       (pwr_req),
      .pwr_req_count (pwr_req_count),
      .pwr_grant     (pwr_grant),
      .pwr_rel       (pwr_rel),
      .pwr_rel_count (pwr_rel_count),
      .fuse_rd_req   (fuse_rd_req),
      .fuse_rd_addr  (fuse_rd_addr),
      .fuse_rd_data  (fuse_rd_data),
      .fuse_rd_valid (fuse_rd_valid),
      .fuse_pgm_req  (fuse_pgm_req),
      .fuse_pgm_addr (fuse_pgm_addr),
      .fuse_pgm_data (fuse_pgm_data),
      .fuse_pgm_done (fuse_pgm_done),
      .irq           (irq),
      .run_done      (run_done),
      .run_pass      (run_pass),
      .infield_alarm (infield_alarm)
  );

  // ==========================================================================
  // Macros and owners
  // ==========================================================================
  // The shared models also register themselves in package arrays indexed by
  // slot. Both nodes write those arrays, so tests reach a node's macros only
  // through the handles below.
  sm_mem_store stores[S];
  sm_owner     owners[S];

  for (genvar s = 0; s < S; s++) begin : g_slot
    sm_tb_mem #(
        .SLOT(s)
    ) u_mem (
        .clk        (clk),
        .por_n      (por_n),
        .mem_en     (mem_en[s]),
        .mem_we     (mem_we[s]),
        .mem_addr   (mem_addr[s*SM_ADDR_W +: SM_ADDR_W]),
        .mem_wdata  (mem_wdata[s*SM_PHYS_W +: SM_PHYS_W]),
        .mem_wmask  (mem_wmask[s*SM_PHYS_W +: SM_PHYS_W]),
        .mem_rdata  (mem_rdata[s*SM_PHYS_W +: SM_PHYS_W]),
        .mem_b_en   (mem_b_en[s]),
        .mem_b_we   (mem_b_we[s]),
        .mem_b_addr (mem_b_addr[s*SM_ADDR_W +: SM_ADDR_W]),
        .mem_b_wdata(mem_b_wdata[s*SM_PHYS_W +: SM_PHYS_W]),
        .mem_b_wmask(mem_b_wmask[s*SM_PHYS_W +: SM_PHYS_W]),
        .mem_b_rdata(mem_b_rdata[s*SM_PHYS_W +: SM_PHYS_W])
    );

    sm_tb_owner #(
        .SLOT(s)
    ) u_owner (
        .clk           (clk),
        .por_n         (por_n),
        .rst_n         (rst_n),
        .func_req      (func_req[s]),
        .func_we       (func_we[s]),
        .func_addr     (func_addr[s*SM_ADDR_W +: SM_ADDR_W]),
        .func_wdata    (func_wdata[s*SM_DATA_W +: SM_DATA_W]),
        .func_be       (func_be[s*SM_BE_W +: SM_BE_W]),
        .func_ready    (func_ready[s]),
        .func_rvalid   (func_rvalid[s]),
        .func_rdata    (func_rdata[s*SM_DATA_W +: SM_DATA_W]),
        .func_b_req    (func_b_req[s]),
        .func_b_we     (func_b_we[s]),
        .func_b_addr   (func_b_addr[s*SM_ADDR_W +: SM_ADDR_W]),
        .func_b_wdata  (func_b_wdata[s*SM_DATA_W +: SM_DATA_W]),
        .func_b_be     (func_b_be[s*SM_BE_W +: SM_BE_W]),
        .func_b_ready  (func_b_ready[s]),
        .func_b_rvalid (func_b_rvalid[s]),
        .func_b_rdata  (func_b_rdata[s*SM_DATA_W +: SM_DATA_W]),
        .quiesce_req   (quiesce_req[s]),
        .quiesce_mode  (quiesce_mode[s]),
        .quiesce_ack   (quiesce_ack[s])
    );

    // The models make their handles at time 0. Verilator never wakes a wait
    // on another module's class handle, so they are taken at the first edge.
    initial begin
      @(posedge clk);
      stores[s] = u_mem.store;
      owners[s] = u_owner.h;
      if (stores[s] == null || owners[s] == null)
        tb_error($sformatf("%m slot %0d models have no handle at the first clk edge", s));
    end
  end

  // ==========================================================================
  // Fuse load and the owners
  // ==========================================================================
  // The fuse load holds the functional ports until its last record, which
  // the owners are told.
  longint fuse_last_read = -1;

  always @(posedge clk) begin
    if (por_n !== 1'b1) fuse_last_read = -1;
    else if (fuse_rd_valid === 1'b1 && fuse_rd_addr === 7'd127) fuse_last_read = longint'(cycle);
    for (int s = 0; s < S; s++)
      if (owners[s] != null)
        owners[s].fuse_loading = (fuse_last_read < 0) || (longint'(cycle) < fuse_last_read + 4);
  end

  // ==========================================================================
  // Output checks
  // ==========================================================================
  // Reads flagged corrected or uncorrectable, per slot
  int unsigned ecc_flags[S];

  always @(posedge clk) begin
    for (int s = 0; s < S; s++)
      if ((func_rvalid[s] === 1'b1 && (func_corr[s] === 1'b1 || func_uncorr[s] === 1'b1)) ||
          (func_b_rvalid[s] === 1'b1 && (func_b_corr[s] === 1'b1 || func_b_uncorr[s] === 1'b1)))
        ecc_flags[s]++;
    if (armed) begin
      if ($isunknown({func_corr, func_uncorr, func_b_corr, func_b_uncorr}))
        tb_error($sformatf("%m ECC read flags unknown"));
      if ($isunknown({irq, run_done, run_pass, infield_alarm}))
        tb_error($sformatf("%m status output unknown: irq=%b done=%b pass=%b alarm=%b", irq,
                           run_done, run_pass, infield_alarm));
      if ($isunknown({pwr_req, pwr_rel}) || $isunknown(quiesce_req))
        tb_error($sformatf("%m power or quiesce request unknown"));
      if ($isunknown({fuse_rd_req, fuse_pgm_req}))
        tb_error($sformatf("%m fuse request unknown"));
    end
  end

endmodule
