// ============================================================================
// fv_mission.sv : formal harness, no test write in mission mode
// ============================================================================
module fv_mission #(
    parameter SLOT = 14
) (
    input wire                                clk,
    input wire                                por_n,
    input wire                                rst_n,
    input wire                                sel,
    input wire                                test_mode,
    input wire                                transparent,
    input wire [13:0]                         addr_lo,
    input wire [13:0]                         addr_hi,
    input wire                                log_en,
    input wire                                enc_path,
    input wire                                bus_valid,
    input wire [1:0]                          bus_op,
    input wire [13:0]                         bus_addr,
    input wire                                bus_mirror,
    input wire                                bus_complement,
    input wire [2:0]                          bus_bg_kind,
    input wire [6:0]                          bus_bg_idx,
    input wire                                bus_pol,
    input wire                                bus_port,
    input wire [5:0]                          bus_tag,
    input wire                                func_req,
    input wire                                func_we,
    input wire [13:0]                         func_addr,
    input wire [71:0]                         func_wdata,
    input wire [8:0]                          func_be,
    input wire                                func_b_req,
    input wire                                func_b_we,
    input wire [13:0]                         func_b_addr,
    input wire [71:0]                         func_b_wdata,
    input wire [8:0]                          func_b_be,
    input wire [72:0]                         mem_rdata,
    input wire [72:0]                         mem_b_rdata,
    input wire                                dir_req,
    input wire [2:0]                          dir_op,
    input wire                                dir_port,
    input wire [13:0]                         dir_addr,
    input wire [71:0]                         dir_wdata,
    input wire [8:0]                          dir_be,
    input wire                                fq_pop,
    input wire                                fq_flush,
    input wire [3:0]                          rep_word_valid,
    input wire [55:0]                         rep_word_addr,
    input wire                                rep_col_valid,
    input wire [6:0]                          rep_col_bit,
    input wire                                rep_raw,
    input wire                                rep_loading
);

`include "sm_defs.vh"
`include "sm_config.vh"
`include "sm_ecc.vh"

  localparam ECC       = sm_cfg_ecc(SLOT);
  localparam WIDTH     = sm_cfg_width(SLOT);
  localparam CHECK     = sm_cfg_check_bits(SLOT);
  localparam DATA_BITS = sm_cfg_data_bits(SLOT);
  localparam LANES     = (DATA_BITS + 7) / 8;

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

  wire                 func_ready;
  wire                 func_b_ready;
  wire                 dir_ready;
  wire                 mem_en;
  wire                 mem_we;
  wire [SM_ADDR_W-1:0] mem_addr;
  wire [SM_PHYS_W-1:0] mem_wdata;
  wire [SM_PHYS_W-1:0] mem_wmask;
  wire                 mem_b_en;
  wire                 mem_b_we;
  wire [SM_ADDR_W-1:0] mem_b_addr;
  wire [SM_PHYS_W-1:0] mem_b_wdata;
  wire [SM_PHYS_W-1:0] mem_b_wmask;

  /* verilator lint_off PINCONNECTEMPTY */
  sm_collar #(
      .SLOT(SLOT)
  ) u_collar (
      .clk           (clk),
      .por_n         (fv_por_rst_n),
      .rst_n         (fv_core_rst_n),
      .core_block    (fv_core_block),
      .sel           (sel),
      .test_mode     (test_mode),
      .transparent   (transparent),
      .addr_lo       (addr_lo),
      .addr_hi       (addr_hi),
      .log_en        (log_en),
      .enc_path      (enc_path),
      .bus_valid     (bus_valid),
      .bus_op        (bus_op),
      .bus_addr      (bus_addr),
      .bus_mirror    (bus_mirror),
      .bus_complement(bus_complement),
      .bus_bg_kind   (bus_bg_kind),
      .bus_bg_idx    (bus_bg_idx),
      .bus_pol       (bus_pol),
      .bus_port      (bus_port),
      .bus_tag       (bus_tag),
      .func_req      (func_req),
      .func_we       (func_we),
      .func_addr     (func_addr),
      .func_wdata    (func_wdata),
      .func_be       (func_be),
      .func_ready    (func_ready),
      .func_rvalid   (),
      .func_rdata    (),
      .func_corr     (),
      .func_uncorr   (),
      .func_b_req    (func_b_req),
      .func_b_we     (func_b_we),
      .func_b_addr   (func_b_addr),
      .func_b_wdata  (func_b_wdata),
      .func_b_be     (func_b_be),
      .func_b_ready  (func_b_ready),
      .func_b_rvalid (),
      .func_b_rdata  (),
      .func_b_corr   (),
      .func_b_uncorr (),
      .ecc_partial   (),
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
      .dir_req       (dir_req),
      .dir_op        (dir_op),
      .dir_port      (dir_port),
      .dir_addr      (dir_addr),
      .dir_wdata     (dir_wdata),
      .dir_be        (dir_be),
      .dir_ready     (dir_ready),
      .dir_rvalid    (),
      .dir_rdata     (),
      .dir_corr      (),
      .dir_uncorr    (),
      .fail_valid    (),
      .ecc_enc_fail  (),
      .fq_valid      (),
      .fq_data       (),
      .fq_pop        (fq_pop),
      .fq_flush      (fq_flush),
      .fq_hiwater    (),
      .bira_valid    (),
      .bira_addr     (),
      .bira_vec      (),
      .rep_word_valid(rep_word_valid),
      .rep_word_addr (rep_word_addr),
      .rep_col_valid (rep_col_valid),
      .rep_col_bit   (rep_col_bit),
      .rep_raw       (rep_raw),
      .rep_loading   (rep_loading)
  );

  // ==========================================================================
  // Functional words as steered
  // ==========================================================================
  // A slot without ECC writes the word under its byte enables. An ECC slot
  // writes the whole codeword when every data lane is enabled and nothing
  // otherwise. Its check bits are formed here column by column from the
  // check matrix, apart from the collar's row-wise encoder.
  wire [SM_DATA_W-1:0] fv_a_lmask;
  wire [SM_DATA_W-1:0] fv_b_lmask;
  wire [SM_DATA_W-1:0] fv_a_word;
  wire [SM_DATA_W-1:0] fv_b_word;
  wire [SM_PHYS_W-1:0] fv_a_data;
  wire [SM_PHYS_W-1:0] fv_a_mask;
  wire [SM_PHYS_W-1:0] fv_b_data;
  wire [SM_PHYS_W-1:0] fv_b_mask;

  genvar b;
  generate
    if (ECC == 0) begin : g_plain
      for (b = 0; b < SM_DATA_W; b = b + 1) begin : g_lmask
        assign fv_a_lmask[b] = func_be[b/8];
        assign fv_b_lmask[b] = func_b_be[b/8];
      end

      assign fv_a_word = func_wdata;
      assign fv_b_word = func_b_wdata;
    end else begin : g_code
      localparam [SM_DATA_W-1:0] CODE_MASK = {SM_DATA_W{1'b1}} >> (SM_DATA_W - WIDTH);
      localparam [SM_DATA_W-1:0] DATA_MASK = {SM_DATA_W{1'b1}} >> (SM_DATA_W - DATA_BITS);

      wire [SM_ECC_CHECK_MAX-1:0] fv_a_check [0:DATA_BITS];
      wire [SM_ECC_CHECK_MAX-1:0] fv_b_check [0:DATA_BITS];

      assign fv_a_check[0] = {SM_ECC_CHECK_MAX{1'b0}};
      assign fv_b_check[0] = {SM_ECC_CHECK_MAX{1'b0}};

      for (b = 0; b < DATA_BITS; b = b + 1) begin : g_column
        localparam [SM_ECC_CHECK_MAX-1:0] COLUMN = sm_ecc_column(WIDTH, b);

        assign fv_a_check[b+1] = fv_a_check[b] ^ (func_wdata[b] ? COLUMN : {SM_ECC_CHECK_MAX{1'b0}});
        assign fv_b_check[b+1] = fv_b_check[b] ^ (func_b_wdata[b] ? COLUMN : {SM_ECC_CHECK_MAX{1'b0}});
      end

      assign fv_a_word  = (func_wdata & DATA_MASK) |
                          ({{(SM_DATA_W - CHECK) {1'b0}}, fv_a_check[DATA_BITS][CHECK-1:0]} << DATA_BITS);
      assign fv_b_word  = (func_b_wdata & DATA_MASK) |
                          ({{(SM_DATA_W - CHECK) {1'b0}}, fv_b_check[DATA_BITS][CHECK-1:0]} << DATA_BITS);
      assign fv_a_lmask = (&func_be[LANES-1:0]) ? CODE_MASK : {SM_DATA_W{1'b0}};
      assign fv_b_lmask = (&func_b_be[LANES-1:0]) ? CODE_MASK : {SM_DATA_W{1'b0}};
    end
  endgenerate

  sm_col_steer #(
      .SLOT(SLOT)
  ) u_steer_a (
      .col_valid (rep_col_valid),
      .col_bit   (rep_col_bit),
      .raw       (rep_raw),
      .log_wdata (fv_a_word),
      .log_mask  (fv_a_lmask),
      .phys_wdata(fv_a_data),
      .phys_wmask(fv_a_mask),
      .phys_rdata({SM_PHYS_W{1'b0}}),
      .log_rdata (),
      .cmp_mask  ()
  );

  sm_col_steer #(
      .SLOT(SLOT)
  ) u_steer_b (
      .col_valid (rep_col_valid),
      .col_bit   (rep_col_bit),
      .raw       (rep_raw),
      .log_wdata (fv_b_word),
      .log_mask  (fv_b_lmask),
      .phys_wdata(fv_b_data),
      .phys_wmask(fv_b_mask),
      .phys_rdata({SM_PHYS_W{1'b0}}),
      .log_rdata (),
      .cmp_mask  ()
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

  // Cycles since the last direct take, and the mode it was taken in
  reg [2:0] fv_dir_age_q = 3'd7;
  reg       fv_dir_test_q = 1'b0;

  always @(posedge clk) begin
    if (dir_req && dir_ready) begin
      fv_dir_age_q  <= 3'd0;
      fv_dir_test_q <= test_mode;
    end else if (fv_dir_age_q != 3'd7) begin
      fv_dir_age_q <= fv_dir_age_q + 3'd1;
    end
  end

  // M1 a mode that took a direct operation stays in the cycle the operation
  // reaches the macro, unless the core reset blocks the macro first. Reads
  // still returning their data need no mode, because P1 is about writes.
  wire fv_dir_open = (fv_dir_age_q == 3'd0) && !fv_core_block;

  always @* begin
    if (fv_dir_open && fv_dir_test_q) assume (test_mode);
    if (fv_dir_open && !fv_dir_test_q) assume (transparent);
  end

  // ==========================================================================
  // Property
  // ==========================================================================
  // Mission mode is neither test nor transparent mode, nor a restore owed
  // after a core reset. Every macro write in it is the functional write of
  // the cycle, on its port, as steered.
  wire fv_mission = !test_mode && !transparent && !u_collar.u_flight.col_fix_q;

  wire fv_a_ok = func_req && func_ready && func_we && (mem_addr == func_addr) &&
                 (mem_wdata == fv_a_data) && (mem_wmask == fv_a_mask);
  wire fv_b_ok = func_b_req && func_b_ready && func_b_we && (mem_b_addr == func_b_addr) &&
                 (mem_b_wdata == fv_b_data) && (mem_b_wmask == fv_b_mask);

  always @* begin
    if (fv_started_q) begin
      p1_port_a : assert (!(fv_mission && mem_en && mem_we) || fv_a_ok);
      p1_port_b : assert (!(fv_mission && mem_b_en && mem_b_we) || fv_b_ok);
    end
  end

endmodule
