// ============================================================================
// fv_restore.sv : formal harness, every word restored and served
// ============================================================================
module fv_restore #(
    parameter SLOT   = 14,
    parameter CHECK  = 0,
    parameter LEMMAS = 1,
    parameter ENGINE = 0
) (
    input wire        clk,
    input wire        por_n,
    input wire        rst_n,
    input wire [13:0] watch,
    input wire        word_start,
    input wire [13:0] word_addr,
    input wire        word_port,
    input wire        op_go,
    input wire        reg_valid,
    input wire        reg_write,
    input wire [11:0] reg_addr,
    input wire [31:0] reg_wdata,
    input wire [3:0]  reg_strb,
    input wire        log_en,
    input wire        fifo_clr,
    input wire        rec_ready,
    input wire [7:0]  budget,
    input wire [63:0] slot_weight,
    input wire [15:0] slot_enable,
    input wire        sess_grant,
    input wire        sess_qtimed,
    input wire        sess_hold,
    input wire        transparent,
    input wire        func_req,
    input wire        func_we,
    input wire [13:0] func_addr,
    input wire [71:0] func_wdata,
    input wire [8:0]  func_be,
    input wire        func_b_req,
    input wire        func_b_we,
    input wire [13:0] func_b_addr,
    input wire [71:0] func_b_wdata,
    input wire [8:0]  func_b_be,
    input wire [72:0] other_rdata,
    input wire [72:0] other_b_rdata
);

`include "sm_defs.vh"
`include "sm_config.vh"

  localparam S        = SM_SLOTS;
  localparam R        = SM_ROMS;
  localparam C        = SM_CANDS;
  localparam WIDTH    = sm_cfg_width(SLOT);
  localparam RD_LAT   = sm_cfg_rd_lat(SLOT);
  localparam TWO_PORT = sm_cfg_two_port(SLOT);

  localparam [1:0] OP_ARM     = 2'd0;
  localparam [1:0] OP_CPL     = 2'd1;
  localparam [1:0] OP_CHECK   = 2'd2;
  localparam [1:0] OP_RESTORE = 2'd3;

  // ==========================================================================
  // Reset sequencing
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

  // ==========================================================================
  // In-field engine, as specified (ENGINE 0) or its RTL (ENGINE 1)
  // ==========================================================================
  wire                 dir_req;
  wire [SM_DOP_W-1:0]  dir_op;
  wire                 dir_port;
  wire [SM_ADDR_W-1:0] dir_addr;
  wire [SM_DATA_W-1:0] dir_wdata;
  wire [SM_BE_W-1:0]   dir_be;
  wire                 word_idle;
  wire [1:0]           fv_op;
  wire                 fv_v_back;

  wire                 col_dir_ready;
  wire                 col_dir_rvalid;
  wire [SM_DATA_W-1:0] col_dir_rdata;

  wire                 fv_take     = dir_req && col_dir_ready;
  wire                 fv_arm_take = fv_take && (fv_op == OP_ARM);

  // The operation taken in the cycle before, with its word's address and
  // port, which the engine RTL has already moved past after a RESTORE.
  reg                  fv_mac_q;
  reg  [1:0]           fv_mac_op_q;
  reg  [SM_ADDR_W-1:0] fv_mac_addr_q;
  reg                  fv_mac_port_q;
  reg                  fv_v_back_q;

  always @(posedge clk or negedge fv_core_rst_n) begin
    if (!fv_core_rst_n) begin
      fv_mac_q      <= 1'b0;
      fv_mac_op_q   <= OP_ARM;
      fv_mac_addr_q <= {SM_ADDR_W{1'b0}};
      fv_mac_port_q <= 1'b0;
      fv_v_back_q   <= 1'b0;
    end else begin
      fv_mac_q    <= fv_take;
      fv_v_back_q <= fv_v_back;
      if (fv_take) begin
        fv_mac_op_q   <= fv_op;
        fv_mac_addr_q <= dir_addr;
        fv_mac_port_q <= dir_port;
      end
    end
  end

  wire                 fv_mac_restore = fv_mac_q && (fv_mac_op_q == OP_RESTORE);
  wire [SM_ADDR_W-1:0] fv_word_addr   = fv_mac_restore ? fv_mac_addr_q : dir_addr;
  wire                 fv_word_port   = fv_mac_restore ? fv_mac_port_q : dir_port;

  // model state
  reg                  fv_word_q;
  reg  [1:0]           fv_op_q;
  reg  [2:0]           fv_vwait_q;
  reg  [SM_ADDR_W-1:0] fv_addr_q;
  reg                  fv_port_q;
  reg  [WIDTH-1:0]     fv_value_q;

  // engine RTL state
  wire [2:0]           fv_rtl_state;
  wire                 fv_rtl_busy;
  wire [SM_SLOT_W-1:0] fv_rtl_slot;
  wire [3:0]           fv_rtl_arm_pipe;
  wire                 fv_rtl_v_ready;
  wire                 fv_rtl_idle;
  wire                 fv_rtl_restore_s1;
  wire                 fv_rtl_no_rom;

  generate
    if (ENGINE == 0) begin : g_model
      // ARM, CPL, CHECK and RESTORE of one word, then the next word's ARM,
      // each in any cycle that op_go allows, which covers every share, hold
      // and record wait. The collar's ready keeps two takes apart. CPL waits
      // for v, which returns SM_DIR_LAT cycles after the ARM and is
      // registered first. The port and address of each word are free, so
      // the alternating-port mode is covered.
      assign fv_op     = fv_op_q;
      assign fv_v_back = (fv_vwait_q == 3'd1);
      assign dir_req   = fv_word_q && op_go && ((fv_op_q != OP_CPL) || (fv_vwait_q == 3'd0));
      assign dir_port  = fv_port_q;
      assign dir_addr  = fv_addr_q;
      assign dir_op    = (fv_op_q == OP_ARM) ? SM_DOP_ARM :
                         (fv_op_q == OP_CPL) ? SM_DOP_CPL :
                         (fv_op_q == OP_CHECK) ? SM_DOP_CHECK : SM_DOP_RESTORE;
      assign dir_wdata = (fv_op_q == OP_CPL) ? {{(SM_DATA_W - WIDTH) {1'b1}}, ~fv_value_q} :
                                               {SM_DATA_W{1'b0}};
      assign dir_be    = (fv_op_q == OP_CPL) ? {SM_BE_W{1'b1}} : {SM_BE_W{1'b0}};

      // Word idle is low from the cycle an ARM is taken up to the macro
      // cycle of the word's RESTORE.
      assign word_idle = !fv_arm_take && !(fv_word_q && (fv_op_q != OP_ARM)) && !fv_mac_restore;

      always @(posedge clk or negedge fv_core_rst_n) begin
        if (!fv_core_rst_n) begin
          fv_word_q  <= 1'b0;
          fv_op_q    <= OP_ARM;
          fv_vwait_q <= 3'd0;
          fv_addr_q  <= {SM_ADDR_W{1'b0}};
          fv_port_q  <= 1'b0;
          fv_value_q <= {WIDTH{1'b0}};
        end else begin
          if (fv_v_back) begin
            fv_value_q <= col_dir_rdata[WIDTH-1:0];
          end

          if (fv_arm_take) begin
            fv_vwait_q <= SM_DIR_LAT[2:0];
          end else if (fv_vwait_q != 3'd0) begin
            fv_vwait_q <= fv_vwait_q - 3'd1;
          end

          if (!fv_word_q) begin
            if (word_start) begin
              fv_word_q <= 1'b1;
              fv_op_q   <= OP_ARM;
              fv_addr_q <= word_addr;
              fv_port_q <= word_port && (TWO_PORT != 0);
            end
          end else if (fv_take) begin
            fv_op_q <= fv_op_q + 2'd1;
            if (fv_op_q == OP_RESTORE) begin
              fv_word_q <= 1'b0;
            end
          end
        end
      end
    end else begin : g_rtl
      // Registers, scheduler answers, logging and the START checks are free.
      // Only this slot's collar answers the direct port, so a session on any
      // other memory never takes an operation.
      // No ROM is in the in-field list, so no ROM pass runs.
      wire [C-1:0]           eng_dir_req;
      wire [C-1:0]           eng_dir_ready  = {{(C - 1) {1'b0}}, col_dir_ready} << SLOT;
      wire [C-1:0]           eng_dir_rvalid = {{(C - 1) {1'b0}}, col_dir_rvalid} << SLOT;
      wire [C*SM_DATA_W-1:0] eng_dir_rdata  = {{((C - 1) * SM_DATA_W) {1'b0}}, col_dir_rdata} <<
                                              (SLOT * SM_DATA_W);

      /* verilator lint_off PINCONNECTEMPTY */
      sm_tengine u_engine (
          .clk           (clk),
          .rst_n         (fv_core_rst_n),
          .reg_valid     (reg_valid),
          .reg_write     (reg_write),
          .reg_addr      (reg_addr),
          .reg_wdata     (reg_wdata),
          .reg_strb      (reg_strb),
          .reg_ready     (),
          .reg_rvalid    (),
          .reg_rdata     (),
          .reg_err       (),
          .march_busy    (1'b0),
          .testmode_en   (1'b0),
          .repair_loading(1'b0),
          .repair_busy   (1'b0),
          .log_en        (log_en),
          .fifo_clr      (fifo_clr),
          .budget        (budget),
          .slot_weight   (slot_weight),
          .slot_enable   (slot_enable),
          .rom_te_slots  ({R{1'b0}}),
          .rom_enable    ({R{1'b0}}),
          .rom_weight    ({(R * SM_WEIGHT_W) {1'b0}}),
          .sess_req      (),
          .sess_slot     (),
          .sess_grant    (sess_grant),
          .sess_qtimed   (sess_qtimed),
          .sess_hold     (sess_hold),
          .word_idle     (word_idle),
          .sess_done     (),
          .dir_req       (eng_dir_req),
          .dir_op        (dir_op),
          .dir_port      (dir_port),
          .dir_addr      (dir_addr),
          .dir_wdata     (dir_wdata),
          .dir_be        (dir_be),
          .dir_ready     (eng_dir_ready),
          .dir_rvalid    (eng_dir_rvalid),
          .dir_rdata     (eng_dir_rdata),
          .rom_sig_init  (),
          .rom_sig_cmp   (),
          .sig_done      ({R{1'b0}}),
          .sig_fail      ({R{1'b0}}),
          .rec_valid     (),
          .rec_data      (),
          .rec_ready     (rec_ready),
          .busy          (),
          .te_start      (),
          .rom_qtimed    (),
          .done_event    (),
          .fail_event    (),
          .alarm         ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign dir_req           = eng_dir_req[SLOT];
      assign fv_op             = u_engine.u_word.te_op_q;
      assign fv_v_back         = u_engine.u_word.te_arm_pipe_q[SM_DIR_LAT-1];
      assign fv_rtl_state      = u_engine.te_state_q;
      assign fv_rtl_busy       = u_engine.te_busy_q;
      assign fv_rtl_slot       = u_engine.te_slot_q;
      assign fv_rtl_arm_pipe   = u_engine.u_word.te_arm_pipe_q;
      assign fv_rtl_v_ready    = u_engine.u_word.te_v_ready_q;
      assign fv_rtl_idle       = u_engine.u_word.te_idle_q;
      assign fv_rtl_restore_s1 = u_engine.u_word.te_restore_s1_q;

      // With no ROM in the list the ROM pass state never leaves its reset
      // value.
      assign fv_rtl_no_rom = !u_engine.te_rom_sess_q && (u_engine.te_rom_left_q == {R{1'b0}}) &&
                             (u_engine.u_rom.te_read_pipe_q == {SM_DIR_LAT{1'b0}});
    end
  endgenerate

  // ==========================================================================
  // Collar, no repair, no March traffic
  // ==========================================================================
  wire                 func_ready;
  wire                 func_rvalid;
  wire [SM_DATA_W-1:0] func_rdata;
  wire                 func_b_ready;
  wire                 func_b_rvalid;
  wire [SM_DATA_W-1:0] func_b_rdata;
  wire                 mem_en;
  wire                 mem_we;
  wire [SM_ADDR_W-1:0] mem_addr;
  wire [SM_PHYS_W-1:0] mem_wdata;
  wire [SM_PHYS_W-1:0] mem_wmask;
  wire [SM_PHYS_W-1:0] mem_rdata;
  wire                 mem_b_en;
  wire                 mem_b_we;
  wire [SM_ADDR_W-1:0] mem_b_addr;
  wire [SM_PHYS_W-1:0] mem_b_wdata;
  wire [SM_PHYS_W-1:0] mem_b_wmask;
  wire [SM_PHYS_W-1:0] mem_b_rdata;

  /* verilator lint_off PINCONNECTEMPTY */
  sm_collar #(
      .SLOT(SLOT)
  ) u_collar (
      .clk           (clk),
      .por_n         (fv_por_rst_n),
      .rst_n         (fv_core_rst_n),
      .core_block    (fv_core_block),
      .sel           (1'b0),
      .test_mode     (1'b0),
      .transparent   (transparent),
      .addr_lo       ({SM_ADDR_W{1'b0}}),
      .addr_hi       ({SM_ADDR_W{1'b1}}),
      .log_en        (1'b0),
      .enc_path      (1'b0),
      .bus_valid     (1'b0),
      .bus_op        (2'd0),
      .bus_addr      ({SM_ADDR_W{1'b0}}),
      .bus_mirror    (1'b0),
      .bus_complement(1'b0),
      .bus_bg_kind   ({SM_BGK_W{1'b0}}),
      .bus_bg_idx    ({SM_BGIDX_W{1'b0}}),
      .bus_pol       (1'b0),
      .bus_port      (1'b0),
      .bus_tag       ({SM_TAG_W{1'b0}}),
      .func_req      (func_req),
      .func_we       (func_we),
      .func_addr     (func_addr),
      .func_wdata    (func_wdata),
      .func_be       (func_be),
      .func_ready    (func_ready),
      .func_rvalid   (func_rvalid),
      .func_rdata    (func_rdata),
      .func_corr     (),
      .func_uncorr   (),
      .func_b_req    (func_b_req),
      .func_b_we     (func_b_we),
      .func_b_addr   (func_b_addr),
      .func_b_wdata  (func_b_wdata),
      .func_b_be     (func_b_be),
      .func_b_ready  (func_b_ready),
      .func_b_rvalid (func_b_rvalid),
      .func_b_rdata  (func_b_rdata),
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
      .dir_ready     (col_dir_ready),
      .dir_rvalid    (col_dir_rvalid),
      .dir_rdata     (col_dir_rdata),
      .dir_corr      (),
      .dir_uncorr    (),
      .fail_valid    (),
      .ecc_enc_fail  (),
      .fq_valid      (),
      .fq_data       (),
      .fq_pop        (1'b0),
      .fq_flush      (1'b0),
      .fq_hiwater    (),
      .bira_valid    (),
      .bira_addr     (),
      .bira_vec      (),
      .rep_word_valid({SM_SPARE_WORDS{1'b0}}),
      .rep_word_addr ({(SM_SPARE_WORDS * SM_ADDR_W) {1'b0}}),
      .rep_col_valid (1'b0),
      .rep_col_bit   ({SM_BIT_W{1'b0}}),
      .rep_raw       (1'b0),
      .rep_loading   (1'b0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Watched word of the macro and of the mission owner
  // ==========================================================================
  // One word at a free address stands for every word. Reads of other words
  // return free data.
  reg                  fv_started_q = 1'b0;
  reg  [SM_ADDR_W-1:0] fv_watch_q;
  reg  [WIDTH-1:0]     fv_macro_q;
  reg  [WIDTH-1:0]     fv_owner_q;

  wire [WIDTH-1:0]     fv_a_bits;
  wire [WIDTH-1:0]     fv_b_bits;

  genvar b;
  generate
    for (b = 0; b < WIDTH; b = b + 1) begin : g_bits
      assign fv_a_bits[b] = func_be[b/8];
      assign fv_b_bits[b] = func_b_be[b/8];
    end
  endgenerate

  wire fv_take_a  = func_req && func_ready;
  wire fv_take_b  = func_b_req && func_b_ready;
  wire fv_own_a   = fv_take_a && func_we && (func_addr == watch);
  wire fv_own_b   = fv_take_b && func_b_we && (func_b_addr == watch);
  wire fv_mac_wa  = mem_en && mem_we && (mem_addr == watch);
  wire fv_mac_wb  = mem_b_en && mem_b_we && (mem_b_addr == watch);
  wire fv_mac_ra  = mem_en && !mem_we && (mem_addr == watch);
  wire fv_mac_rb  = mem_b_en && !mem_b_we && (mem_b_addr == watch);

  // Without a column repair logical bit i is physical bit i.
  wire [WIDTH-1:0] fv_macro_a = fv_mac_wa ? ((fv_macro_q & ~mem_wmask[WIDTH-1:0]) |
                                             (mem_wdata[WIDTH-1:0] & mem_wmask[WIDTH-1:0])) : fv_macro_q;
  wire [WIDTH-1:0] fv_macro_d = fv_mac_wb ? ((fv_macro_a & ~mem_b_wmask[WIDTH-1:0]) |
                                             (mem_b_wdata[WIDTH-1:0] & mem_b_wmask[WIDTH-1:0])) : fv_macro_a;
  wire [WIDTH-1:0] fv_owner_a = fv_own_a ? ((fv_owner_q & ~fv_a_bits) | (func_wdata[WIDTH-1:0] & fv_a_bits)) :
                                           fv_owner_q;
  wire [WIDTH-1:0] fv_owner_d = fv_own_b ? ((fv_owner_a & ~fv_b_bits) | (func_b_wdata[WIDTH-1:0] & fv_b_bits)) :
                                           fv_owner_a;

  always @(posedge clk) begin
    fv_started_q <= 1'b1;
    fv_watch_q   <= watch;
    fv_macro_q   <= fv_macro_d;
    fv_owner_q   <= fv_owner_d;
  end

  // macro read data at the read latency, old data on a same-cycle write
  reg [1:0]           fv_rd_a_q;
  reg [1:0]           fv_rd_b_q;
  reg [WIDTH-1:0]     fv_rd_a_data_0_q;
  reg [WIDTH-1:0]     fv_rd_a_data_1_q;
  reg [WIDTH-1:0]     fv_rd_b_data_0_q;
  reg [WIDTH-1:0]     fv_rd_b_data_1_q;

  always @(posedge clk) begin
    fv_rd_a_q        <= {fv_rd_a_q[0], fv_mac_ra};
    fv_rd_b_q        <= {fv_rd_b_q[0], fv_mac_rb};
    fv_rd_a_data_0_q <= fv_macro_q;
    fv_rd_a_data_1_q <= fv_rd_a_data_0_q;
    fv_rd_b_data_0_q <= fv_macro_q;
    fv_rd_b_data_1_q <= fv_rd_b_data_0_q;
  end

  wire [WIDTH-1:0] fv_rd_a_data = (RD_LAT == 1) ? fv_rd_a_data_0_q : fv_rd_a_data_1_q;
  wire [WIDTH-1:0] fv_rd_b_data = (RD_LAT == 1) ? fv_rd_b_data_0_q : fv_rd_b_data_1_q;

  assign mem_rdata   = fv_rd_a_q[RD_LAT-1] ? {other_rdata[SM_PHYS_W-1:WIDTH], fv_rd_a_data} : other_rdata;
  assign mem_b_rdata = fv_rd_b_q[RD_LAT-1] ? {other_b_rdata[SM_PHYS_W-1:WIDTH], fv_rd_b_data} : other_b_rdata;

  // ==========================================================================
  // Environment
  // ==========================================================================
  always @* begin
    // E1 power-on reset once, at the start
    assume (por_n == fv_started_q);

    // R1 the macro starts with the owner's contents
    if (!fv_started_q) assume (fv_macro_q == fv_owner_q);
    if (fv_started_q) assume (watch == fv_watch_q);

    // R2 no writes of both ports to one word in one cycle
    assume (!(fv_take_a && func_we && fv_take_b && func_b_we && (func_addr == func_b_addr)));
  end

  // R3 transparent mode stays while a word is in flight, unless the core
  // reset blocks the macro
  reg fv_transparent_q;
  reg fv_word_idle_q;

  always @(posedge clk) begin
    fv_transparent_q <= transparent;
    fv_word_idle_q   <= word_idle;
  end

  always @* begin
    if (fv_started_q && !fv_core_block && !fv_word_idle_q) begin
      assume (!(fv_transparent_q && !transparent));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire fv_flight = u_collar.u_flight.col_pend_q && (u_collar.u_flight.col_addr_q == watch);

  reg  fv_block_q = 1'b1;

  always @(posedge clk) begin
    fv_block_q <= fv_core_block;
  end

  // Outside its own word in flight, and once the macro is unblocked, the
  // word holds exactly its mission value.
  generate
    if (CHECK == 0) begin : g_word
      always @* begin
        if (fv_started_q && !fv_core_block && !fv_block_q && !fv_flight) begin
          p2_word_restored : assert (fv_macro_q == fv_owner_q);
        end
      end
    end
  endgenerate

  // Every functional read of the word returns its mission value of the
  // read's cycle, unless a core reset falls inside the read.
  reg [1:0]           fv_fr_a_q;
  reg [1:0]           fv_fr_b_q;
  reg [1:0]           fv_fr_block_q;
  reg [WIDTH-1:0]     fv_fr_a_data_0_q;
  reg [WIDTH-1:0]     fv_fr_a_data_1_q;
  reg [WIDTH-1:0]     fv_fr_b_data_0_q;
  reg [WIDTH-1:0]     fv_fr_b_data_1_q;

  always @(posedge clk) begin
    fv_fr_a_q         <= {fv_fr_a_q[0], fv_take_a && !func_we && (func_addr == watch)};
    fv_fr_b_q         <= {fv_fr_b_q[0], fv_take_b && !func_b_we && (func_b_addr == watch)};
    fv_fr_block_q     <= {fv_fr_block_q[0] || fv_core_block, fv_core_block};
    fv_fr_a_data_0_q  <= fv_owner_q;
    fv_fr_a_data_1_q  <= fv_fr_a_data_0_q;
    fv_fr_b_data_0_q  <= fv_owner_q;
    fv_fr_b_data_1_q  <= fv_fr_b_data_0_q;
  end

  wire fv_fr_clean = fv_started_q && !fv_fr_block_q[RD_LAT-1] && !fv_core_block;

  wire [WIDTH-1:0] fv_fr_a_data = (RD_LAT == 1) ? fv_fr_a_data_0_q : fv_fr_a_data_1_q;
  wire [WIDTH-1:0] fv_fr_b_data = (RD_LAT == 1) ? fv_fr_b_data_0_q : fv_fr_b_data_1_q;

  generate
    if (CHECK == 1) begin : g_read
      always @* begin
        if (fv_fr_clean && fv_fr_a_q[RD_LAT-1]) begin
          p2_read_a : assert (func_rvalid && (func_rdata == {{(SM_DATA_W - WIDTH) {1'b0}}, fv_fr_a_data}));
        end
        if (fv_fr_clean && fv_fr_b_q[RD_LAT-1] && (TWO_PORT != 0)) begin
          p2_read_b : assert (func_b_rvalid && (func_b_rdata == {{(SM_DATA_W - WIDTH) {1'b0}}, fv_fr_b_data}));
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Reach of the engine
  // ==========================================================================
  // Every cover must be reached, to show that the proofs above do not hold
  // only because the engine never gets that far.
  reg [2:0] fv_since_restore_q;
  reg       fv_restore_port_q;

  always @(posedge clk or negedge fv_core_rst_n) begin
    if (!fv_core_rst_n) begin
      fv_since_restore_q <= 3'd7;
      fv_restore_port_q  <= 1'b0;
    end else begin
      if (fv_take && (fv_op == OP_RESTORE)) begin
        fv_since_restore_q <= 3'd1;
        fv_restore_port_q  <= dir_port;
      end else if (fv_since_restore_q != 3'd7) begin
        fv_since_restore_q <= fv_since_restore_q + 3'd1;
      end
    end
  end

  wire fv_watched = (dir_addr == watch);

  generate
    if (CHECK == 2) begin : g_reach
      always @* begin
        if (fv_started_q) begin
          c_cpl_first : cover (fv_take && (fv_op == OP_CPL) && fv_v_back_q && fv_watched);
          c_restore_merge : cover (fv_mac_restore && (fv_mac_addr_q == watch) && (fv_own_a || fv_own_b));
          c_next_arm_other_port : cover (fv_arm_take && fv_watched && (fv_since_restore_q == 3'd2) &&
                                         (fv_restore_port_q != dir_port));
          c_served_read : cover (fv_fr_clean && fv_flight && fv_fr_b_q[RD_LAT-1] && func_b_rvalid);
          c_fix_write : cover (u_collar.u_flight.fix_now && (u_collar.u_flight.col_addr_q == watch));
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Lemmas
  // ==========================================================================
  // Invariants that tie the engine, the macro input register, the record and
  // the two models together. They are proved with the properties and
  // strengthen the induction.
  wire                 fv_pend      = u_collar.u_flight.col_pend_q;
  wire                 fv_have      = u_collar.u_flight.col_have_q;
  wire                 fv_fix       = u_collar.u_flight.col_fix_q;
  wire [SM_ADDR_W-1:0] fv_raddr     = u_collar.u_flight.col_addr_q;
  wire                 fv_rport     = u_collar.u_flight.col_port_q;
  wire [WIDTH-1:0]     fv_rdata     = u_collar.u_flight.col_data_q[WIDTH-1:0];
  wire                 fv_mac_op    = u_collar.u_test.mac_en && u_collar.u_test.mac_dir;
  wire [2:0]           fv_rst_state = {u_reset.rst_leave_q, u_reset.rst_block_q, u_reset.rst_core_q};

  wire [SM_DOP_W-1:0] fv_mac_dop = (fv_mac_op_q == OP_ARM)   ? SM_DOP_ARM :
                                   (fv_mac_op_q == OP_CPL)   ? SM_DOP_CPL :
                                   (fv_mac_op_q == OP_CHECK) ? SM_DOP_CHECK : SM_DOP_RESTORE;

  // A word is recorded from the macro cycle of its ARM to that of its
  // RESTORE, and its v has returned once the collar's read latency has
  // passed since the ARM's macro cycle.
  wire fv_open     = (fv_op != OP_ARM) && ((ENGINE != 0) || fv_word_q);
  wire fv_recorded = (fv_open && !(fv_mac_q && (fv_mac_op_q == OP_ARM))) || fv_mac_restore;
  wire fv_waiting  = (ENGINE == 0) ? (fv_vwait_q > 3'd3 - RD_LAT[2:0]) : (|fv_rtl_arm_pipe[RD_LAT:0]);
  wire fv_returned = fv_recorded && !((fv_op == OP_CPL) && fv_waiting);

  always @* begin
    if (fv_started_q && LEMMAS != 0) begin
      l_reset_state : assert (fv_rst_state == 3'b001 || fv_rst_state == 3'b011 || fv_rst_state == 3'b010 ||
                              fv_rst_state == 3'b111);
      l_mac_word : assert (!(fv_mac_q && !fv_mac_restore) ||
                           ((fv_mac_addr_q == dir_addr) && (fv_mac_port_q == dir_port)));
      l_have_pend : assert (!fv_have || fv_pend);
      l_record_width : assert ((u_collar.u_flight.col_data_q >> WIDTH) == {SM_DATA_W{1'b0}});
      l_mac_engine : assert (!fv_mac_op || (fv_mac_q && (u_collar.u_test.mac_op == fv_mac_dop) &&
                                            (u_collar.u_test.mac_addr == fv_mac_addr_q) &&
                                            (u_collar.u_test.mac_port == fv_mac_port_q)));
      l_engine_mac : assert (!(fv_mac_q && fv_core_rst_n) || fv_mac_op);
      l_v_back : assert (!fv_v_back || col_dir_rvalid);
      l_engine_record : assert (!fv_recorded || (fv_pend && !fv_fix && (fv_raddr == fv_word_addr) &&
                                                 (fv_rport == fv_word_port)));
      l_record_engine : assert (!(fv_pend && !fv_fix) || fv_recorded);
      l_engine_returned : assert (!fv_returned || fv_have);
      l_fix_idle : assert (!fv_fix || (!fv_recorded && !fv_mac_q && fv_pend && fv_have &&
                                       (fv_core_block || fv_block_q)));
      l_saved_owner : assert (!(fv_pend && fv_have && (fv_raddr == watch)) || (fv_rdata == fv_owner_q));
      l_window_owner : assert (!(fv_pend && !fv_have && (fv_raddr == watch)) || (fv_macro_q == fv_owner_q));
      l_word_owner : assert (!(!(fv_pend && (fv_raddr == watch)) && fv_started_q) || (fv_macro_q == fv_owner_q));
    end
  end

  // engine phases of the model, and of the RTL's issue order, read pipeline
  // and run state
  generate
    if (ENGINE == 0) begin : g_model_lemmas
      always @* begin
        if (fv_started_q && LEMMAS != 0) begin
          l_engine_state : assert ((fv_vwait_q <= SM_DIR_LAT[2:0]) &&
                                   ((fv_vwait_q == 3'd0) || (fv_word_q && (fv_op_q == OP_CPL))) &&
                                   (fv_word_q || (fv_op_q == OP_ARM)));
          l_engine_macro : assert (!fv_mac_q ||
                                   ((fv_mac_op_q == OP_ARM) && fv_word_q && (fv_op_q == OP_CPL) &&
                                    (fv_vwait_q == SM_DIR_LAT[2:0])) ||
                                   ((fv_mac_op_q == OP_CPL) && fv_word_q && (fv_op_q == OP_CHECK)) ||
                                   ((fv_mac_op_q == OP_CHECK) && fv_word_q && (fv_op_q == OP_RESTORE)) ||
                                   ((fv_mac_op_q == OP_RESTORE) && !fv_word_q));
        end
      end
    end else begin : g_rtl_lemmas
      always @* begin
        if (fv_started_q && LEMMAS != 0) begin
          l_no_rom : assert (fv_rtl_no_rom);
          l_state_busy : assert ((fv_rtl_state != 3'd0) == fv_rtl_busy);
          l_open_run : assert (!(fv_open || fv_mac_restore) || ((fv_rtl_state == 3'd3) && (fv_rtl_slot == SLOT)));
          l_idle_reg : assert (fv_rtl_idle == !(fv_open || fv_mac_restore));
          l_restore_reg : assert (fv_rtl_restore_s1 == fv_mac_restore);
          l_arm_pipe : assert (((fv_rtl_arm_pipe & (fv_rtl_arm_pipe - 4'd1)) == 4'd0) &&
                               ((fv_op == OP_CPL) == ((fv_rtl_arm_pipe != 4'd0) ^ fv_rtl_v_ready)) &&
                               ((fv_rtl_arm_pipe == 4'd0) || (fv_op == OP_CPL)) &&
                               (!fv_rtl_v_ready || (fv_op == OP_CPL)));
          l_engine_macro : assert (!fv_mac_q ||
                                   ((fv_mac_op_q == OP_ARM) && (fv_op == OP_CPL) && (fv_rtl_arm_pipe == 4'd1)) ||
                                   ((fv_mac_op_q == OP_CPL) && (fv_op == OP_CHECK)) ||
                                   ((fv_mac_op_q == OP_CHECK) && (fv_op == OP_RESTORE)) ||
                                   ((fv_mac_op_q == OP_RESTORE) && (fv_op == OP_ARM)));
        end
      end
    end
  endgenerate

endmodule
