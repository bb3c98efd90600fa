// ============================================================================
// fv_rom_mission.sv : formal harness, no test read of a ROM in mission mode
// ============================================================================
module fv_rom_mission #(
    parameter ROM = 2
) (
    input wire        clk,
    input wire        por_n,
    input wire        rst_n,
    input wire        sel,
    input wire        test_mode,
    input wire        transparent,
    input wire        bus_valid,
    input wire [ 1:0] bus_op,
    input wire [13:0] bus_addr,
    input wire        func_req,
    input wire [13:0] func_addr,
    input wire [71:0] mem_rdata,
    input wire        dir_req,
    input wire [ 2:0] dir_op,
    input wire [13:0] dir_addr,
    input wire        sig_init,
    input wire        sig_cmp,
    input wire [31:0] sig_expected
);

  // ==========================================================================
  // Reset sequencing and collar
  // ==========================================================================
  wire fv_por_rst_n;
  wire fv_core_rst_n;
  wire fv_core_block;

  sm_reset_ctrl u_reset (
      .clk       (clk),
      .por_n     (por_n),
      .rst_n     (rst_n),
      .por_rst_n (fv_por_rst_n),
      .core_rst_n(fv_core_rst_n),
      .core_block(fv_core_block)
  );

  wire        func_ready;
  wire        mem_en;
  wire [13:0] mem_addr;

  /* verilator lint_off PINCONNECTEMPTY */
  sm_rom_collar #(
      .ROM(ROM)
  ) u_collar (
      .clk         (clk),
      .por_n       (fv_por_rst_n),
      .rst_n       (fv_core_rst_n),
      .core_block  (fv_core_block),
      .sel         (sel),
      .test_mode   (test_mode),
      .transparent (transparent),
      .bus_valid   (bus_valid),
      .bus_op      (bus_op),
      .bus_addr    (bus_addr),
      .func_req    (func_req),
      .func_addr   (func_addr),
      .func_ready  (func_ready),
      .func_rvalid (),
      .func_rdata  (),
      .mem_en      (mem_en),
      .mem_addr    (mem_addr),
      .mem_rdata   (mem_rdata),
      .dir_req     (dir_req),
      .dir_op      (dir_op),
      .dir_addr    (dir_addr),
      .dir_ready   (),
      .dir_rvalid  (),
      .dir_rdata   (),
      .sig_init    (sig_init),
      .sig_cmp     (sig_cmp),
      .sig_expected(sig_expected),
      .sig_done    (),
      .sig_fail    (),
      .sig_result  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Environment
  // ==========================================================================
  // E1 power-on reset once, at the start
  reg fv_started_q = 1'b0;

  always @(posedge clk) begin
    fv_started_q <= 1'b1;
  end

  always @* begin
    assume (por_n == fv_started_q);
  end

  // ==========================================================================
  // Property
  // ==========================================================================
  // The modes, the bus and the direct port are free in every cycle, so a
  // read taken in one mode may still sit in the collar when the mode falls.
  // In mission mode the macro sees only the functional read of the cycle.
  wire fv_mission = !test_mode && !transparent;
  wire fv_func_ok = func_req && func_ready && (mem_addr == func_addr);

  always @* begin
    if (fv_started_q) begin
      p1_rom : assert (!(fv_mission && mem_en) || fv_func_ok);
    end
  end

endmodule
