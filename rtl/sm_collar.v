// ============================================================================
// sm_collar.v : memory collar, functional ports and macro pins
// ============================================================================
module sm_collar (
    clk,
    por_n,
    rst_n,
    core_block,
    sel,
    test_mode,
    transparent,
    addr_lo,
    addr_hi,
    log_en,
    enc_path,
    bus_valid,
    bus_op,
    bus_addr,
    bus_mirror,
    bus_complement,
    bus_bg_kind,
    bus_bg_idx,
    bus_pol,
    bus_port,
    bus_tag,
    func_req,
    func_we,
    func_addr,
    func_wdata,
    func_be,
    func_ready,
    func_rvalid,
    func_rdata,
    func_corr,
    func_uncorr,
    func_b_req,
    func_b_we,
    func_b_addr,
    func_b_wdata,
    func_b_be,
    func_b_ready,
    func_b_rvalid,
    func_b_rdata,
    func_b_corr,
    func_b_uncorr,
    ecc_partial,
    mem_en,
    mem_we,
    mem_addr,
    mem_wdata,
    mem_wmask,
    mem_rdata,
    mem_b_en,
    mem_b_we,
    mem_b_addr,
    mem_b_wdata,
    mem_b_wmask,
    mem_b_rdata,
    dir_req,
    dir_op,
    dir_port,
    dir_addr,
    dir_wdata,
    dir_be,
    dir_ready,
    dir_rvalid,
    dir_rdata,
    dir_corr,
    dir_uncorr,
    fail_valid,
    ecc_enc_fail,
    fq_valid,
    fq_data,
    fq_pop,
    fq_flush,
    fq_hiwater,
    bira_valid,
    bira_addr,
    bira_vec,
    rep_word_valid,
    rep_word_addr,
    rep_col_valid,
    rep_col_bit,
    rep_raw,
    rep_loading
);

  parameter SLOT = 0;

  // verilog_format: off (constants and ports)
`include "sm_defs.vh"
`include "sm_config.vh"

  // ==========================================================================
  // Slot geometry
  // ==========================================================================
  localparam TWO_PORT = sm_cfg_two_port(SLOT);
  localparam RD_LAT   = sm_cfg_rd_lat(SLOT);
  localparam FQ_W     = SM_TAG_W + SM_BIT_W + 1;

  localparam [0:0]           IS_TWO_PORT = TWO_PORT[0];
  localparam [SM_DATA_W-1:0] DATA_MASK   = {SM_DATA_W{1'b1}} >> (SM_DATA_W - sm_cfg_width(SLOT));

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                   clk;
  input  wire                   por_n;
  input  wire                   rst_n;
  input  wire                   core_block;
  input  wire                   sel;
  input  wire                   test_mode;
  input  wire                   transparent;
  input  wire [SM_ADDR_W-1:0]   addr_lo;
  input  wire [SM_ADDR_W-1:0]   addr_hi;
  input  wire                   log_en;
  input  wire                   enc_path;

  // broadcast bus
  input  wire                   bus_valid;
  input  wire [1:0]             bus_op;
  input  wire [SM_ADDR_W-1:0]   bus_addr;
  input  wire                   bus_mirror;
  input  wire                   bus_complement;
  input  wire [SM_BGK_W-1:0]    bus_bg_kind;
  input  wire [SM_BGIDX_W-1:0]  bus_bg_idx;
  input  wire                   bus_pol;
  input  wire                   bus_port;
  input  wire [SM_TAG_W-1:0]    bus_tag;

  // functional ports A and B
  // Byte enables above the width and port B of a single-port slot are not
  // used.
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire                   func_req;
  input  wire                   func_we;
  input  wire [SM_ADDR_W-1:0]   func_addr;
  input  wire [SM_DATA_W-1:0]   func_wdata;
  input  wire [SM_BE_W-1:0]     func_be;
  output wire                   func_ready;
  output wire                   func_rvalid;
  output wire [SM_DATA_W-1:0]   func_rdata;
  output wire                   func_corr;
  output wire                   func_uncorr;
  input  wire                   func_b_req;
  input  wire                   func_b_we;
  input  wire [SM_ADDR_W-1:0]   func_b_addr;
  input  wire [SM_DATA_W-1:0]   func_b_wdata;
  input  wire [SM_BE_W-1:0]     func_b_be;
  output wire                   func_b_ready;
  output wire                   func_b_rvalid;
  output wire [SM_DATA_W-1:0]   func_b_rdata;
  output wire                   func_b_corr;
  output wire                   func_b_uncorr;
  output wire                   ecc_partial;
  /* verilator lint_on UNUSEDSIGNAL */

  // macro ports A and B
  output wire                   mem_en;
  output wire                   mem_we;
  output wire [SM_ADDR_W-1:0]   mem_addr;
  output wire [SM_PHYS_W-1:0]   mem_wdata;
  output wire [SM_PHYS_W-1:0]   mem_wmask;
  input  wire [SM_PHYS_W-1:0]   mem_rdata;
  output wire                   mem_b_en;
  output wire                   mem_b_we;
  output wire [SM_ADDR_W-1:0]   mem_b_addr;
  output wire [SM_PHYS_W-1:0]   mem_b_wdata;
  output wire [SM_PHYS_W-1:0]   mem_b_wmask;
  input  wire [SM_PHYS_W-1:0]   mem_b_rdata;

  // direct access
  input  wire                   dir_req;
  input  wire [SM_DOP_W-1:0]    dir_op;
  input  wire                   dir_port;
  input  wire [SM_ADDR_W-1:0]   dir_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [SM_DATA_W-1:0]   dir_wdata;
  input  wire [SM_BE_W-1:0]     dir_be;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire                   dir_ready;
  output wire                   dir_rvalid;
  output wire [SM_DATA_W-1:0]   dir_rdata;
  output wire                   dir_corr;
  output wire                   dir_uncorr;

  // fail summary and queue
  output wire                   fail_valid;
  output wire                   ecc_enc_fail;
  output wire                   fq_valid;
  output wire [FQ_W-1:0]        fq_data;
  input  wire                   fq_pop;
  input  wire                   fq_flush;
  output wire                   fq_hiwater;

  // analyzer feed
  output wire                   bira_valid;
  output wire [SM_ADDR_W-1:0]   bira_addr;
  output wire [SM_PHYS_W-1:0]   bira_vec;

  // current repair
  input  wire [SM_SPARE_WORDS-1:0]           rep_word_valid;
  input  wire [SM_SPARE_WORDS*SM_ADDR_W-1:0] rep_word_addr;
  input  wire                                rep_col_valid;
  input  wire [SM_BIT_W-1:0]                 rep_col_bit;
  input  wire                                rep_raw;
  input  wire                                rep_loading;
  // verilog_format: on

  // ==========================================================================
  // Build checks
  // ==========================================================================
  // The stage count below is fixed: bus register, macro register, three read
  // stages, compare. A change of either latency needs a new stage plan.
  generate
    if (SM_CMP_LAT != 6 || SM_DIR_LAT != 4) begin : g_bad_latency
      sm_collar_latency_mismatch u_bad ();
    end
    if (RD_LAT < 1 || RD_LAT > 2) begin : g_bad_rd_lat
      sm_collar_read_latency_unsupported u_bad ();
    end
  endgenerate

  // ==========================================================================
  // Port readiness
  // ==========================================================================
  reg col_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_live_q <= 1'b0;
    end else begin
      col_live_q <= 1'b1;
    end
  end

  wire col_open = col_live_q && !core_block;

  // ==========================================================================
  // Functional ports
  // ==========================================================================
  // Ready depends on state only. The fuse load holds both ports, because an
  // unrepaired memory would return wrong data.
  wire                 col_func_a_take;
  wire                 col_func_b_take;
  wire                 col_func_a_part;
  wire                 col_func_b_part;
  wire [SM_DATA_W-1:0] col_func_a_word;
  wire [SM_DATA_W-1:0] col_func_b_word;
  wire [SM_DATA_W-1:0] col_func_a_lmask;
  wire [SM_DATA_W-1:0] col_func_b_lmask;
  wire [SM_PHYS_W-1:0] col_func_a_mask;
  wire [SM_PHYS_W-1:0] col_func_b_mask;
  wire [SM_PHYS_W-1:0] col_func_a_data;
  wire [SM_PHYS_W-1:0] col_func_b_data;

  // The engine's operation takes its port for the macro cycle, which the
  // macro input register already holds, so ready stays a function of state.
  wire                 col_fix;
  wire                 col_eng_a_s2;
  wire                 col_eng_b_s2;
  wire                 col_serve_a;
  wire [SM_DATA_W-1:0] col_serve_a_data;
  wire                 col_serve_b;
  wire [SM_DATA_W-1:0] col_serve_b_data;
  wire col_func_open = col_open && !test_mode && !rep_loading && !col_fix;

  assign func_ready      = col_func_open && !col_eng_a_s2;
  assign func_b_ready    = IS_TWO_PORT && col_func_open && !col_eng_b_s2;

  assign col_func_a_take = func_req && func_ready;
  assign col_func_b_take = func_b_req && func_b_ready;

  // read return after the macro latency
  // These flops are on por_n. A read taken in the last ready cycle before
  // a core reset still returns its valid while the core is held in reset.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [1:0] col_func_a_rd_q;
  reg [1:0] col_func_b_rd_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      col_func_a_rd_q <= 2'b00;
      col_func_b_rd_q <= 2'b00;
    end else begin
      col_func_a_rd_q <= {col_func_a_rd_q[0], col_func_a_take && !func_we};
      col_func_b_rd_q <= {col_func_b_rd_q[0], col_func_b_take && !func_b_we};
    end
  end

  // ==========================================================================
  // Repair steering
  // ==========================================================================
  // Every functional and direct access is steered. The spare registers see
  // the macro pins, so a spare word follows exactly what reached the macro.
  wire [SM_PHYS_W-1:0] col_rdata_a;
  wire [SM_PHYS_W-1:0] col_rdata_b;
  wire [SM_DATA_W-1:0] col_log_rdata_a;
  wire [SM_DATA_W-1:0] col_log_rdata_b;
  wire [SM_DATA_W-1:0] col_dir_lmask;
  wire [SM_PHYS_W-1:0] col_dir_data;
  wire [SM_PHYS_W-1:0] col_dir_mask;
  wire [SM_PHYS_W-1:0] col_cmp_mask;
  wire [SM_PHYS_W-1:0] col_dir_rdata_s5;
  wire [SM_DATA_W-1:0] col_dir_log_rdata_s5;

  genvar b;
  generate
    for (b = 0; b < SM_DATA_W; b = b + 1) begin : g_dir_mask
      assign col_dir_lmask[b] = dir_be[b/8];
    end
  endgenerate

  /* verilator lint_off PINCONNECTEMPTY */
  sm_col_steer #(
      .SLOT(SLOT)
  ) u_steer_a (
      .col_valid (rep_col_valid),
      .col_bit   (rep_col_bit),
      .raw       (rep_raw),
      .log_wdata (col_func_a_word),
      .log_mask  (col_func_a_lmask),
      .phys_wdata(col_func_a_data),
      .phys_wmask(col_func_a_mask),
      .phys_rdata(col_rdata_a),
      .log_rdata (col_log_rdata_a),
      .cmp_mask  ()
  );

  sm_col_steer #(
      .SLOT(SLOT)
  ) u_steer_b (
      .col_valid (rep_col_valid),
      .col_bit   (rep_col_bit),
      .raw       (rep_raw),
      .log_wdata (col_func_b_word),
      .log_mask  (col_func_b_lmask),
      .phys_wdata(col_func_b_data),
      .phys_wmask(col_func_b_mask),
      .phys_rdata(col_rdata_b),
      .log_rdata (col_log_rdata_b),
      .cmp_mask  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  sm_col_steer #(
      .SLOT(SLOT)
  ) u_steer_dir (
      .col_valid (rep_col_valid),
      .col_bit   (rep_col_bit),
      .raw       (rep_raw),
      .log_wdata (dir_wdata),
      .log_mask  (col_dir_lmask),
      .phys_wdata(col_dir_data),
      .phys_wmask(col_dir_mask),
      .phys_rdata(col_dir_rdata_s5),
      .log_rdata (col_dir_log_rdata_s5),
      .cmp_mask  (col_cmp_mask)
  );

  // ==========================================================================
  // SECDED codec
  // ==========================================================================
  // The codec works on logical codewords, so the steering, the spare words
  // and the record all hold raw codewords. An ECC slot registers the decoded
  // read one cycle after the macro latency, and a slot without ECC passes
  // through.
  wire [SM_DATA_W-1:0] col_func_a_rword = col_serve_a ? col_serve_a_data : col_log_rdata_a;
  wire [SM_DATA_W-1:0] col_func_b_rword = col_serve_b ? col_serve_b_data : col_log_rdata_b;

  // The registered sources (record, spare word) reach the decoder apart from
  // the macro data, and its syndrome selects between them after its XOR
  // trees. The macro read path is the slowest input of the block.
  wire                 col_spare_a_rd;
  wire                 col_spare_b_rd;
  wire [SM_PHYS_W-1:0] col_spare_a_data;
  wire [SM_PHYS_W-1:0] col_spare_b_data;
  wire [SM_DATA_W-1:0] col_spare_a_word;
  wire [SM_DATA_W-1:0] col_spare_b_word;

  sm_col_gather #(
      .SLOT(SLOT)
  ) u_gather_spare_a (
      .col_valid(rep_col_valid),
      .col_bit  (rep_col_bit),
      .phys     (col_spare_a_data),
      .logical  (col_spare_a_word)
  );

  sm_col_gather #(
      .SLOT(SLOT)
  ) u_gather_spare_b (
      .col_valid(rep_col_valid),
      .col_bit  (rep_col_bit),
      .phys     (col_spare_b_data),
      .logical  (col_spare_b_word)
  );

  wire                 col_early_a = col_serve_a || col_spare_a_rd;
  wire                 col_early_b = col_serve_b || col_spare_b_rd;
  wire [SM_DATA_W-1:0] col_early_a_word = col_serve_a ? col_serve_a_data : col_spare_a_word;
  wire [SM_DATA_W-1:0] col_early_b_word = col_serve_b ? col_serve_b_data : col_spare_b_word;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 col_func_b_rvalid;
  wire [SM_DATA_W-1:0] col_func_b_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SM_PHYS_W-1:0] col_test_a_wdata;
  wire [SM_PHYS_W-1:0] col_test_a_wmask;
  wire [SM_PHYS_W-1:0] col_test_b_wdata;
  wire [SM_PHYS_W-1:0] col_test_b_wmask;
  wire [SM_PHYS_W-1:0] col_test_rdata_a;
  wire [SM_PHYS_W-1:0] col_test_rdata_b;
  wire                 col_mac_en_s2;
  wire                 col_mac_we_s2;
  wire                 col_mac_port_s2;
  wire                 col_mac_dir_s2;
  wire [SM_DOP_W-1:0]  col_mac_op_s2;
  wire [SM_PHYS_W-1:0] col_mac_wdata_s2;
  wire [SM_PHYS_W-1:0] col_mac_wmask_s2;
  wire                 col_dir_read_s5;

  sm_collar_ecc #(
      .SLOT(SLOT)
  ) u_ecc (
      .clk           (clk),
      .por_n         (por_n),
      .rst_n         (rst_n),
      .enc_path      (enc_path),
      .test_mode     (test_mode),
      .raw           (rep_raw),
      .col_valid     (rep_col_valid),
      .col_bit       (rep_col_bit),
      .mac_en        (col_mac_en_s2),
      .mac_we        (col_mac_we_s2),
      .mac_dir       (col_mac_dir_s2),
      .mac_port      (col_mac_port_s2),
      .mac_op        (col_mac_op_s2),
      .mac_wdata     (col_mac_wdata_s2),
      .mac_wmask     (col_mac_wmask_s2),
      .a_take        (col_func_a_take),
      .a_we          (func_we),
      .a_wdata       (func_wdata),
      .a_be          (func_be),
      .a_word        (col_func_a_word),
      .a_lmask       (col_func_a_lmask),
      .a_partial     (col_func_a_part),
      .a_steer_data  (col_func_a_data),
      .a_steer_mask  (col_func_a_mask),
      .a_test_wdata  (col_test_a_wdata),
      .a_test_wmask  (col_test_a_wmask),
      .a_phys_rdata  (col_rdata_a),
      .a_test_rdata  (col_test_rdata_a),
      .a_return      (col_func_a_rd_q[RD_LAT-1]),
      .a_rword       (col_func_a_rword),
      .a_late_phys   (mem_rdata),
      .a_early_word  (col_early_a_word),
      .a_early_sel   (col_early_a),
      .a_rvalid      (func_rvalid),
      .a_rdata       (func_rdata),
      .a_corr        (func_corr),
      .a_uncorr      (func_uncorr),
      .b_take        (col_func_b_take),
      .b_we          (func_b_we),
      .b_wdata       (func_b_wdata),
      .b_be          (func_b_be),
      .b_word        (col_func_b_word),
      .b_lmask       (col_func_b_lmask),
      .b_partial     (col_func_b_part),
      .b_steer_data  (col_func_b_data),
      .b_steer_mask  (col_func_b_mask),
      .b_test_wdata  (col_test_b_wdata),
      .b_test_wmask  (col_test_b_wmask),
      .b_phys_rdata  (col_rdata_b),
      .b_test_rdata  (col_test_rdata_b),
      .b_return      (col_func_b_rd_q[RD_LAT-1]),
      .b_rword       (col_func_b_rword),
      .b_late_phys   (mem_b_rdata),
      .b_early_word  (col_early_b_word),
      .b_early_sel   (col_early_b),
      .b_rvalid      (col_func_b_rvalid),
      .b_rdata       (col_func_b_rdata),
      .b_corr        (func_b_corr),
      .b_uncorr      (func_b_uncorr),
      .dir_read      (col_dir_read_s5),
      .dir_phys_rdata(col_dir_rdata_s5),
      .dir_log_rdata (col_dir_log_rdata_s5),
      .dir_rdata     (dir_rdata),
      .dir_corr      (dir_corr),
      .dir_uncorr    (dir_uncorr)
  );

  assign ecc_partial = col_func_a_part || col_func_b_part;

  generate
    if (TWO_PORT != 0) begin : g_port_b_read
      assign func_b_rvalid = col_func_b_rvalid;
      assign func_b_rdata  = col_func_b_rdata;
    end else begin : g_no_port_b_read
      assign func_b_rvalid = 1'b0;
      assign func_b_rdata  = {SM_DATA_W{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Test pipeline and direct access
  // ==========================================================================
  // The backdoor needs test mode, the engine transparent mode. The engine
  // never gets the port in two consecutive cycles.
  assign dir_ready = col_open && ((test_mode && !sel) ||
                                  (transparent && !test_mode && !col_mac_dir_s2 && !col_fix));

  wire                  col_dir_take = dir_req && dir_ready;
  wire [ SM_ADDR_W-1:0] col_mac_addr_s2;

  // The backdoor uses port A. A read counts only if it reached the macro pins.
  sm_collar_test #(
      .SLOT(SLOT)
  ) u_test (
      .clk           (clk),
      .rst_n         (rst_n),
      .sel           (sel),
      .test_mode     (test_mode),
      .addr_lo       (addr_lo),
      .addr_hi       (addr_hi),
      .log_en        (log_en),
      .enc_path      (enc_path),
      .col_valid     (rep_col_valid),
      .col_bit       (rep_col_bit),
      .raw           (rep_raw),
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
      .dir_take      (col_dir_take),
      .dir_op        (dir_op),
      .dir_port      (dir_port),
      .dir_addr      (dir_addr),
      .dir_wdata     (col_dir_data),
      .dir_wmask     (col_dir_mask),
      .mac_en        (col_mac_en_s2),
      .mac_we        (col_mac_we_s2),
      .mac_port      (col_mac_port_s2),
      .mac_dir       (col_mac_dir_s2),
      .mac_op        (col_mac_op_s2),
      .mac_addr      (col_mac_addr_s2),
      .mac_wdata     (col_mac_wdata_s2),
      .mac_wmask     (col_mac_wmask_s2),
      .mac_issued    (!core_block && (test_mode || col_mac_dir_s2)),
      .rdata_a       (col_test_rdata_a),
      .rdata_b       (col_test_rdata_b),
      .cmp_mask      (col_cmp_mask),
      .dir_rvalid    (dir_rvalid),
      .dir_read      (col_dir_read_s5),
      .dir_rdata     (col_dir_rdata_s5),
      .fail_valid    (fail_valid),
      .fail_enc      (ecc_enc_fail),
      .fq_valid      (fq_valid),
      .fq_data       (fq_data),
      .fq_pop        (fq_pop),
      .fq_flush      (fq_flush),
      .fq_hiwater    (fq_hiwater),
      .bira_addr     (bira_addr),
      .bira_vec      (bira_vec)
  );

  // Encoder-path fails never reach the analyzer, so an encoder fault is
  // never repaired with a spare.
  assign bira_valid = fail_valid && !ecc_enc_fail;

  // ==========================================================================
  // Word in flight
  // ==========================================================================
  // pending and serving are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 col_pending;
  wire                 col_serving;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 col_fix_now;
  wire [SM_ADDR_W-1:0] col_rec_addr;
  wire [SM_DATA_W-1:0] col_rec_data;
  wire                 col_merge_a;
  wire                 col_merge_b;
  wire [SM_PHYS_W-1:0] col_rec_pdata;
  wire [SM_PHYS_W-1:0] col_rec_pmask;
  wire                 col_eng_s2 = col_mac_en_s2 && col_mac_dir_s2 && !test_mode;

  assign col_eng_a_s2 = col_eng_s2 && !col_mac_port_s2;
  assign col_eng_b_s2 = col_eng_s2 && col_mac_port_s2;

  sm_collar_flight #(
      .SLOT(SLOT)
  ) u_flight (
      .clk         (clk),
      .por_n       (por_n),
      .core_block  (core_block),
      .eng_valid   (col_eng_s2 && !core_block),
      .eng_op      (col_mac_op_s2),
      .eng_port    (col_mac_port_s2),
      .eng_addr    (col_mac_addr_s2),
      .a_take      (col_func_a_take && !col_func_a_part),
      .a_we        (func_we),
      .a_addr      (func_addr),
      .a_wdata     (col_func_a_word & DATA_MASK),
      .a_mask      (col_func_a_lmask),
      .b_take      (col_func_b_take && !col_func_b_part),
      .b_we        (func_b_we),
      .b_addr      (func_b_addr),
      .b_wdata     (col_func_b_word & DATA_MASK),
      .b_mask      (col_func_b_lmask),
      .rdata_a     (col_log_rdata_a),
      .rdata_b     (col_log_rdata_b),
      .pending     (col_pending),
      .serving     (col_serving),
      .fix         (col_fix),
      .fix_now     (col_fix_now),
      .addr        (col_rec_addr),
      .wdata       (col_rec_data),
      .a_merge     (col_merge_a),
      .b_merge     (col_merge_b),
      .a_serve     (col_serve_a),
      .a_serve_data(col_serve_a_data),
      .b_serve     (col_serve_b),
      .b_serve_data(col_serve_b_data)
  );

  // the saved value goes back as a whole logical word
  /* verilator lint_off PINCONNECTEMPTY */
  sm_col_steer #(
      .SLOT(SLOT)
  ) u_steer_rec (
      .col_valid (rep_col_valid),
      .col_bit   (rep_col_bit),
      .raw       (rep_raw),
      .log_wdata (col_rec_data),
      .log_mask  (DATA_MASK),
      .phys_wdata(col_rec_pdata),
      .phys_wmask(col_rec_pmask),
      .phys_rdata({SM_PHYS_W{1'b0}}),
      .log_rdata (),
      .cmp_mask  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Macro pins
  // ==========================================================================
  // A port carries the registered test or engine operation, the collar's
  // own restore after a core reset, or the functional request of the cycle.
  // Functional ready is low whenever one of the others holds the port, and
  // test and engine operations need test or transparent mode, so no test or
  // direct write can reach the macro in mission mode. A functional write to
  // the word in flight is merged into the record and kept off the array.
  wire col_op_a_s2 = col_mac_en_s2 && !col_mac_port_s2 && (test_mode || col_mac_dir_s2);
  wire col_op_b_s2 = col_mac_en_s2 && col_mac_port_s2 && (test_mode || col_mac_dir_s2);
  wire col_rest_s2 = col_eng_s2 && (col_mac_op_s2 == SM_DOP_RESTORE);
  wire col_rec_a = col_fix_now || (col_rest_s2 && !col_mac_port_s2);
  wire col_rec_b = col_rest_s2 && col_mac_port_s2;
  wire col_func_a_en = col_func_a_take && !col_merge_a && !col_func_a_part;
  wire col_func_b_en = col_func_b_take && !col_merge_b && !col_func_b_part;

  assign mem_en    = !core_block && (col_fix_now || col_op_a_s2 || col_func_a_en);
  assign mem_we    = !core_block && (col_fix_now || (col_op_a_s2 && col_mac_we_s2) ||
                                     (col_func_a_en && func_we));
  assign mem_addr  = col_fix_now ? col_rec_addr : col_op_a_s2 ? col_mac_addr_s2 : func_addr;
  assign mem_wdata = col_rec_a ? col_rec_pdata : col_op_a_s2 ? col_test_a_wdata : col_func_a_data;
  assign mem_wmask = col_rec_a ? col_rec_pmask : col_op_a_s2 ? col_test_a_wmask : col_func_a_mask;

  // port B of a single-port slot stays at 0
  wire col_b_live = IS_TWO_PORT && !core_block;

  assign mem_b_en    = col_b_live && (col_op_b_s2 || col_func_b_en);
  assign mem_b_we    = col_b_live && ((col_op_b_s2 && col_mac_we_s2) || (col_func_b_en && func_b_we));
  assign mem_b_addr  = !IS_TWO_PORT ? {SM_ADDR_W{1'b0}} : col_op_b_s2 ? col_mac_addr_s2 : func_b_addr;
  assign mem_b_wdata = !IS_TWO_PORT ? {SM_PHYS_W{1'b0}} :
                       col_rec_b ? col_rec_pdata : col_op_b_s2 ? col_test_b_wdata : col_func_b_data;
  assign mem_b_wmask = !IS_TWO_PORT ? {SM_PHYS_W{1'b0}} :
                       col_rec_b ? col_rec_pmask : col_op_b_s2 ? col_test_b_wmask : col_func_b_mask;

  // ==========================================================================
  // Spare words
  // ==========================================================================
  // A raw March operation is not steered, so it reaches the macro word even
  // at a spare-word address.
  wire col_raw_a = rep_raw && test_mode && col_mac_en_s2 && !col_mac_dir_s2 && !col_mac_port_s2;
  wire col_raw_b = rep_raw && test_mode && col_mac_en_s2 && !col_mac_dir_s2 && col_mac_port_s2;

  /* verilator lint_off PINCONNECTEMPTY */
  sm_collar_spare #(
      .SLOT(SLOT)
  ) u_spare (
      .clk       (clk),
      .por_n     (por_n),
      .word_valid(rep_word_valid),
      .word_addr (rep_word_addr),
      .a_en      (mem_en),
      .a_we      (mem_we),
      .a_addr    (mem_addr),
      .a_wdata   (mem_wdata),
      .a_wmask   (mem_wmask),
      .a_steer   (!col_raw_a),
      .a_hit     (),
      .a_rd_hit  (col_spare_a_rd),
      .a_rd_data (col_spare_a_data),
      .b_en      (mem_b_en),
      .b_we      (mem_b_we),
      .b_addr    (mem_b_addr),
      .b_wdata   (mem_b_wdata),
      .b_wmask   (mem_b_wmask),
      .b_steer   (!col_raw_b),
      .b_hit     (),
      .b_rd_hit  (col_spare_b_rd),
      .b_rd_data (col_spare_b_data)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign col_rdata_a = col_spare_a_rd ? col_spare_a_data : mem_rdata;
  assign col_rdata_b = col_spare_b_rd ? col_spare_b_data : mem_b_rdata;

endmodule
