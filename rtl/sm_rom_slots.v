// ============================================================================
// sm_rom_slots.v : ROM collars of every ROM row
// ============================================================================
module sm_rom_slots (
    clk,
    por_n,
    rst_n,
    core_block,
    sel,
    test_mode,
    transparent,
    bus_valid,
    bus_op,
    bus_addr,
    rom_req,
    rom_addr,
    rom_ready,
    rom_rvalid,
    rom_rdata,
    rom_mem_en,
    rom_mem_addr,
    rom_mem_rdata,
    dir_req,
    dir_op,
    dir_addr,
    dir_ready,
    dir_rvalid,
    dir_rdata,
    seq_sig_init,
    seq_sig_cmp,
    te_sig_init,
    te_sig_cmp,
    sig_expected,
    sig_done,
    sig_fail,
    sig_result
);

  `include "sm_defs.vh"

  localparam R = SM_ROM_LANES;

  // verilog_format: off (port table)
  input  wire                          clk;
  input  wire                          por_n;
  input  wire                          rst_n;
  input  wire                          core_block;
  input  wire [R-1:0]                  sel;
  input  wire [R-1:0]                  test_mode;
  input  wire [R-1:0]                  transparent;

  // broadcast bus
  input  wire                          bus_valid;
  input  wire [1:0]                    bus_op;
  input  wire [SM_ADDR_W-1:0]          bus_addr;

  // functional read ports
  input  wire [R-1:0]                  rom_req;
  input  wire [R*SM_ADDR_W-1:0]        rom_addr;
  output wire [R-1:0]                  rom_ready;
  output wire [R-1:0]                  rom_rvalid;
  output wire [R*SM_DATA_W-1:0]        rom_rdata;

  // macro ports
  output wire [R-1:0]                  rom_mem_en;
  output wire [R*SM_ADDR_W-1:0]        rom_mem_addr;
  input  wire [R*SM_DATA_W-1:0]        rom_mem_rdata;

  // direct read ports
  input  wire [R-1:0]                  dir_req;
  input  wire [SM_DOP_W-1:0]           dir_op;
  input  wire [SM_ADDR_W-1:0]          dir_addr;
  output wire [R-1:0]                  dir_ready;
  output wire [R-1:0]                  dir_rvalid;
  output wire [R*SM_DATA_W-1:0]        dir_rdata;

  // signatures
  input  wire [R-1:0]                  seq_sig_init;
  input  wire [R-1:0]                  seq_sig_cmp;
  input  wire [R-1:0]                  te_sig_init;
  input  wire [R-1:0]                  te_sig_cmp;
  input  wire [R*SM_SIG_W-1:0]         sig_expected;
  output wire [R-1:0]                  sig_done;
  output wire [R-1:0]                  sig_fail;
  output wire [R*SM_SIG_W-1:0]         sig_result;
  // verilog_format: on

  // ==========================================================================
  // Signature controls
  // ==========================================================================
  // A key-on run and an in-field run never overlap, so the two engines'
  // pulses never meet and an OR serves as the mux.
  wire [R-1:0] rc_sig_init = seq_sig_init | te_sig_init;
  wire [R-1:0] rc_sig_cmp = seq_sig_cmp | te_sig_cmp;

  // ==========================================================================
  // Collars
  // ==========================================================================
  genvar rom;
  generate
    for (rom = 0; rom < SM_ROMS; rom = rom + 1) begin : g_rom
      sm_rom_collar #(
          .ROM(rom)
      ) u_collar (
          .clk         (clk),
          .por_n       (por_n),
          .rst_n       (rst_n),
          .core_block  (core_block),
          .sel         (sel[rom]),
          .test_mode   (test_mode[rom]),
          .transparent (transparent[rom]),
          .bus_valid   (bus_valid),
          .bus_op      (bus_op),
          .bus_addr    (bus_addr),
          .func_req    (rom_req[rom]),
          .func_addr   (rom_addr[rom*SM_ADDR_W+:SM_ADDR_W]),
          .func_ready  (rom_ready[rom]),
          .func_rvalid (rom_rvalid[rom]),
          .func_rdata  (rom_rdata[rom*SM_DATA_W+:SM_DATA_W]),
          .mem_en      (rom_mem_en[rom]),
          .mem_addr    (rom_mem_addr[rom*SM_ADDR_W+:SM_ADDR_W]),
          .mem_rdata   (rom_mem_rdata[rom*SM_DATA_W+:SM_DATA_W]),
          .dir_req     (dir_req[rom]),
          .dir_op      (dir_op),
          .dir_addr    (dir_addr),
          .dir_ready   (dir_ready[rom]),
          .dir_rvalid  (dir_rvalid[rom]),
          .dir_rdata   (dir_rdata[rom*SM_DATA_W+:SM_DATA_W]),
          .sig_init    (rc_sig_init[rom]),
          .sig_cmp     (rc_sig_cmp[rom]),
          .sig_expected(sig_expected[rom*SM_SIG_W+:SM_SIG_W]),
          .sig_done    (sig_done[rom]),
          .sig_fail    (sig_fail[rom]),
          .sig_result  (sig_result[rom*SM_SIG_W+:SM_SIG_W])
      );
    end

    // The lane of a table without a ROM row has no collar.
    if (SM_ROMS == 0) begin : g_no_rom
      assign rom_ready    = 1'b0;
      assign rom_rvalid   = 1'b0;
      assign rom_rdata    = {SM_DATA_W{1'b0}};
      assign rom_mem_en   = 1'b0;
      assign rom_mem_addr = {SM_ADDR_W{1'b0}};
      assign dir_ready    = 1'b0;
      assign dir_rvalid   = 1'b0;
      assign dir_rdata    = {SM_DATA_W{1'b0}};
      assign sig_done     = 1'b0;
      assign sig_fail     = 1'b0;
      assign sig_result   = {SM_SIG_W{1'b0}};

      /* verilator lint_off UNUSEDSIGNAL */
      wire rc_unused = ^{clk, por_n, rst_n, core_block, sel, test_mode, transparent, bus_valid,
          bus_op, bus_addr, rom_req, rom_addr, rom_mem_rdata, dir_req, dir_op, dir_addr,
          rc_sig_init, rc_sig_cmp, sig_expected};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
