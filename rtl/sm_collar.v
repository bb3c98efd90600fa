// ============================================================================
// sm_collar.v : memory collar with test pipeline and compare
// ============================================================================
module sm_collar (
    clk,
    rst_n,
    core_block,
    sel,
    test_mode,
    addr_lo,
    addr_hi,
    log_en,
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
    func_b_req,
    func_b_we,
    func_b_addr,
    func_b_wdata,
    func_b_be,
    func_b_ready,
    func_b_rvalid,
    func_b_rdata,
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
    dir_we,
    dir_addr,
    dir_wdata,
    dir_be,
    dir_ready,
    dir_rvalid,
    dir_rdata,
    fail_valid,
    fq_valid,
    fq_data,
    fq_pop,
    fq_flush,
    fq_hiwater,
    bira_valid,
    bira_addr,
    bira_vec
);

  parameter SLOT = 0;

  // verilog_format: off
`include "sm_defs.vh"
`include "sm_config.vh"

  // ==========================================================================
  // Slot geometry
  // ==========================================================================
  localparam WIDTH    = sm_cfg_width(SLOT);
  localparam TWO_PORT = sm_cfg_two_port(SLOT);
  localparam RD_LAT   = sm_cfg_rd_lat(SLOT);
  localparam FQ_W     = SM_TAG_W + SM_BIT_W + 1;

  localparam [0:0]           IS_TWO_PORT = TWO_PORT[0];
  localparam [SM_DATA_W-1:0] DATA_MASK   = {SM_DATA_W{1'b1}} >> (SM_DATA_W - WIDTH);
  localparam [SM_PHYS_W-1:0] PHYS_MASK   = {SM_PHYS_W{1'b1}} >> (SM_PHYS_W - WIDTH - 1);

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                   clk;
  input  wire                   rst_n;
  input  wire                   core_block;
  input  wire                   sel;
  input  wire                   test_mode;
  input  wire [SM_ADDR_W-1:0]   addr_lo;
  input  wire [SM_ADDR_W-1:0]   addr_hi;
  input  wire                   log_en;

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
  input  wire                   func_b_req;
  input  wire                   func_b_we;
  input  wire [SM_ADDR_W-1:0]   func_b_addr;
  input  wire [SM_DATA_W-1:0]   func_b_wdata;
  input  wire [SM_BE_W-1:0]     func_b_be;
  output wire                   func_b_ready;
  output wire                   func_b_rvalid;
  output wire [SM_DATA_W-1:0]   func_b_rdata;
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
  input  wire                   dir_we;
  input  wire [SM_ADDR_W-1:0]   dir_addr;
  input  wire [SM_DATA_W-1:0]   dir_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [SM_BE_W-1:0]     dir_be;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire                   dir_ready;
  output wire                   dir_rvalid;
  output wire [SM_DATA_W-1:0]   dir_rdata;

  // fail summary and queue
  output wire                   fail_valid;
  output wire                   fq_valid;
  output wire [FQ_W-1:0]        fq_data;
  input  wire                   fq_pop;
  input  wire                   fq_flush;
  output wire                   fq_hiwater;

  // analyzer feed
  output wire                   bira_valid;
  output reg  [SM_ADDR_W-1:0]   bira_addr;
  output wire [SM_PHYS_W-1:0]   bira_vec;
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
  wire                 col_func_a_take;
  wire                 col_func_b_take;
  wire [SM_PHYS_W-1:0] col_func_a_mask;
  wire [SM_PHYS_W-1:0] col_func_b_mask;
  wire [SM_PHYS_W-1:0] col_func_a_data;
  wire [SM_PHYS_W-1:0] col_func_b_data;

  assign func_ready      = col_open && !test_mode;
  assign func_b_ready    = IS_TWO_PORT && col_open && !test_mode;

  assign col_func_a_take = func_req && func_ready;
  assign col_func_b_take = func_b_req && func_b_ready;
  assign col_func_a_data = {1'b0, func_wdata & DATA_MASK};
  assign col_func_b_data = {1'b0, func_b_wdata & DATA_MASK};

  // byte enables to bit masks
  genvar b;
  generate
    for (b = 0; b < SM_PHYS_W; b = b + 1) begin : g_func_mask
      if (b < WIDTH) begin : g_data_bit
        assign col_func_a_mask[b] = func_be[b/8];
        assign col_func_b_mask[b] = func_b_be[b/8];
      end else begin : g_spare_bit
        assign col_func_a_mask[b] = 1'b0;
        assign col_func_b_mask[b] = 1'b0;
      end
    end
  endgenerate

  // read valid after the macro latency
  /* verilator lint_off UNUSEDSIGNAL */
  reg [1:0] col_func_a_rd_q;
  reg [1:0] col_func_b_rd_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_func_a_rd_q <= 2'b00;
      col_func_b_rd_q <= 2'b00;
    end else begin
      col_func_a_rd_q <= {col_func_a_rd_q[0], col_func_a_take && !func_we};
      col_func_b_rd_q <= {col_func_b_rd_q[0], col_func_b_take && !func_b_we};
    end
  end

  assign func_rvalid = col_func_a_rd_q[RD_LAT-1];
  assign func_rdata  = mem_rdata[SM_DATA_W-1:0] & DATA_MASK;

  generate
    if (TWO_PORT != 0) begin : g_port_b_read
      assign func_b_rvalid = col_func_b_rd_q[RD_LAT-1];
      assign func_b_rdata  = mem_b_rdata[SM_DATA_W-1:0] & DATA_MASK;
    end else begin : g_no_port_b_read
      assign func_b_rvalid = 1'b0;
      assign func_b_rdata  = {SM_DATA_W{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Stage 1: bus register
  // ==========================================================================
  // An operation is taken when sel and test_mode are high in the cycle it is
  // on the bus and again in the next one, so a test access and a direct access
  // (which needs sel low) never meet at the macro register.
  wire                  col_bus_take = bus_valid && sel && test_mode;

  reg                   col_valid_s1;
  reg  [           1:0] col_op_s1;
  reg  [ SM_ADDR_W-1:0] col_addr_s1;
  reg                   col_mirror_s1;
  reg                   col_complement_s1;
  reg  [  SM_BGK_W-1:0] col_bg_kind_s1;
  reg  [SM_BGIDX_W-1:0] col_bg_idx_s1;
  reg                   col_pol_s1;
  reg                   col_port_s1;
  reg  [  SM_TAG_W-1:0] col_tag_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_valid_s1 <= 1'b0;
    end else begin
      col_valid_s1 <= col_bus_take;
    end
  end

  always @(posedge clk) begin
    if (col_bus_take) begin
      col_op_s1         <= bus_op;
      col_addr_s1       <= bus_addr;
      col_mirror_s1     <= bus_mirror;
      col_complement_s1 <= bus_complement;
      col_bg_kind_s1    <= bus_bg_kind;
      col_bg_idx_s1     <= bus_bg_idx;
      col_pol_s1        <= bus_pol;
      col_port_s1       <= bus_port;
      col_tag_s1        <= bus_tag;
    end
  end

  // ==========================================================================
  // Stage 1: qualify, map and expand
  // ==========================================================================
  wire                 col_range_s1;
  wire [SM_ADDR_W-1:0] col_log_addr_s1;
  wire                 col_row_odd_s1;
  wire                 col_column_odd_s1;
  wire [SM_PHYS_W-1:0] col_pattern_s1;

  sm_addr_map #(
      .SLOT(SLOT)
  ) u_addr_map (
      .step_addr (col_addr_s1),
      .mirror    (col_mirror_s1),
      .complement(col_complement_s1),
      .addr_lo   (addr_lo),
      .addr_hi   (addr_hi),
      .in_range  (col_range_s1),
      .log_addr  (col_log_addr_s1),
      .row_odd   (col_row_odd_s1),
      .col_odd   (col_column_odd_s1)
  );

  sm_data_expand #(
      .SLOT(SLOT)
  ) u_write_expand (
      .bg_kind(col_bg_kind_s1),
      .bg_idx (col_bg_idx_s1),
      .pol    (col_pol_s1),
      .row_odd(col_row_odd_s1),
      .col_odd(col_column_odd_s1),
      .data   (col_pattern_s1)
  );

  // A single-port slot runs every operation on port A.
  wire col_test_take_s1 = col_valid_s1 && sel && test_mode && col_range_s1;
  wire col_test_write_s1 = col_test_take_s1 && (col_op_s1 == SM_BOP_WRITE);
  wire col_test_cmp_s1 = col_test_take_s1 && (col_op_s1 == SM_BOP_READ);
  wire col_test_read_s1 = col_test_take_s1 && ((col_op_s1 == SM_BOP_READ) || (col_op_s1 == SM_BOP_READNC));
  wire col_test_port_s1 = IS_TWO_PORT && col_port_s1;

  assign dir_ready = col_open && test_mode && !sel;

  wire                  col_dir_take = dir_req && dir_ready;
  wire                  col_dir_write = col_dir_take && dir_we;
  wire                  col_dir_read = col_dir_take && !dir_we;

  // ==========================================================================
  // Stage 2: macro input register
  // ==========================================================================
  reg                   col_mac_en_s2;
  reg                   col_mac_we_s2;
  reg                   col_mac_port_s2;
  reg                   col_mac_dir_s2;
  reg  [ SM_ADDR_W-1:0] col_mac_addr_s2;
  reg  [ SM_PHYS_W-1:0] col_mac_wdata_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [   SM_BE_W-1:0] col_mac_be_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                   col_read_s2;
  reg                   col_cmp_s2;
  reg                   col_dir_read_s2;
  reg  [  SM_BGK_W-1:0] col_bg_kind_s2;
  reg  [SM_BGIDX_W-1:0] col_bg_idx_s2;
  reg                   col_pol_s2;
  reg                   col_row_odd_s2;
  reg                   col_column_odd_s2;
  reg  [  SM_TAG_W-1:0] col_tag_s2;

  wire                  col_any_read_s1 = col_test_read_s1 || col_dir_read;

  // The backdoor uses port A.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_mac_en_s2   <= 1'b0;
      col_mac_we_s2   <= 1'b0;
      col_mac_port_s2 <= 1'b0;
      col_mac_dir_s2  <= 1'b0;
      col_read_s2     <= 1'b0;
      col_cmp_s2      <= 1'b0;
      col_dir_read_s2 <= 1'b0;
    end else begin
      col_mac_en_s2   <= col_test_write_s1 || col_dir_write || col_any_read_s1;
      col_mac_we_s2   <= col_test_write_s1 || col_dir_write;
      col_mac_port_s2 <= col_test_port_s1 && !col_dir_take;
      col_mac_dir_s2  <= col_dir_take;
      col_read_s2     <= col_any_read_s1;
      col_cmp_s2      <= col_test_cmp_s1;
      col_dir_read_s2 <= col_dir_read;
    end
  end

  always @(posedge clk) begin
    if (col_dir_take) begin
      col_mac_addr_s2  <= dir_addr;
      col_mac_wdata_s2 <= {1'b0, dir_wdata & DATA_MASK};
      col_mac_be_s2    <= dir_be;
    end else if (col_test_take_s1) begin
      col_mac_addr_s2  <= col_log_addr_s1;
      col_mac_wdata_s2 <= col_pattern_s1;
    end
  end

  always @(posedge clk) begin
    if (col_test_take_s1) begin
      col_bg_kind_s2    <= col_bg_kind_s1;
      col_bg_idx_s2     <= col_bg_idx_s1;
      col_pol_s2        <= col_pol_s1;
      col_row_odd_s2    <= col_row_odd_s1;
      col_column_odd_s2 <= col_column_odd_s1;
      col_tag_s2        <= col_tag_s1;
    end
  end

  // direct writes use the byte lanes below the width, test writes every bit
  wire [SM_PHYS_W-1:0] col_dir_mask_s2;

  generate
    for (b = 0; b < SM_PHYS_W; b = b + 1) begin : g_dir_mask
      if (b < WIDTH) begin : g_data_bit
        assign col_dir_mask_s2[b] = col_mac_be_s2[b/8];
      end else begin : g_spare_bit
        assign col_dir_mask_s2[b] = 1'b0;
      end
    end
  endgenerate

  wire [SM_PHYS_W-1:0] col_test_mask_s2 = col_mac_dir_s2 ? col_dir_mask_s2 : PHYS_MASK;

  // ==========================================================================
  // Macro pins
  // ==========================================================================
  // Test mode selects the registered test path, mission mode the functional
  // path, so no test or direct write can reach the macro in mission mode.
  wire col_test_a_s2 = col_mac_en_s2 && !col_mac_port_s2;
  wire col_test_b_s2 = col_mac_en_s2 && col_mac_port_s2;

  assign mem_en    = !core_block && (test_mode ? col_test_a_s2 : col_func_a_take);
  assign mem_we    = !core_block && (test_mode ? (col_test_a_s2 && col_mac_we_s2) :
                                                 (col_func_a_take && func_we));
  assign mem_addr  = test_mode ? col_mac_addr_s2 : func_addr;
  assign mem_wdata = test_mode ? col_mac_wdata_s2 : col_func_a_data;
  assign mem_wmask = test_mode ? col_test_mask_s2 : col_func_a_mask;

  // port B of a single-port slot stays at 0
  wire col_b_live = IS_TWO_PORT && !core_block;

  assign mem_b_en    = col_b_live && (test_mode ? col_test_b_s2 : col_func_b_take);
  assign mem_b_we    = col_b_live && (test_mode ? (col_test_b_s2 && col_mac_we_s2) :
                                                  (col_func_b_take && func_b_we));
  assign mem_b_addr  = !IS_TWO_PORT ? {SM_ADDR_W{1'b0}} : test_mode ? col_mac_addr_s2 : func_b_addr;
  assign mem_b_wdata = !IS_TWO_PORT ? {SM_PHYS_W{1'b0}} : test_mode ? col_mac_wdata_s2 : col_func_b_data;
  assign mem_b_wmask = !IS_TWO_PORT ? {SM_PHYS_W{1'b0}} : test_mode ? col_test_mask_s2 : col_func_b_mask;

  // ==========================================================================
  // Stages 3 to 5: read capture and alignment
  // ==========================================================================
  // A read counts only if it reached the macro pins, so a compare never sees
  // data from an access that the mode or the reset sequencing blocked.
  wire col_issued_s2 = test_mode && !core_block;

  reg  col_read_s3;
  reg  col_read_s4;
  reg  col_rport_s3;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  col_rport_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  col_cmp_s3;
  reg  col_cmp_s4;
  reg  col_cmp_s5;
  reg  col_dir_s3;
  reg  col_dir_s4;
  reg  col_dir_s5;
  reg  col_dir_read_s3;
  reg  col_dir_read_s4;
  reg  col_dir_read_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_read_s3     <= 1'b0;
      col_read_s4     <= 1'b0;
      col_rport_s3    <= 1'b0;
      col_rport_s4    <= 1'b0;
      col_cmp_s3      <= 1'b0;
      col_cmp_s4      <= 1'b0;
      col_cmp_s5      <= 1'b0;
      col_dir_s3      <= 1'b0;
      col_dir_s4      <= 1'b0;
      col_dir_s5      <= 1'b0;
      col_dir_read_s3 <= 1'b0;
      col_dir_read_s4 <= 1'b0;
      col_dir_read_s5 <= 1'b0;
    end else begin
      col_read_s3     <= col_read_s2 && col_issued_s2;
      col_read_s4     <= col_read_s3;
      col_rport_s3    <= col_mac_port_s2;
      col_rport_s4    <= col_rport_s3;
      col_cmp_s3      <= col_cmp_s2 && col_issued_s2;
      col_cmp_s4      <= col_cmp_s3;
      col_cmp_s5      <= col_cmp_s4;
      col_dir_s3      <= col_mac_dir_s2;
      col_dir_s4      <= col_dir_s3;
      col_dir_s5      <= col_dir_s4;
      col_dir_read_s3 <= col_dir_read_s2;
      col_dir_read_s4 <= col_dir_read_s3;
      col_dir_read_s5 <= col_dir_read_s4;
    end
  end

  reg [SM_PHYS_W-1:0] col_rdata_s5;

  generate
    if (RD_LAT == 1) begin : g_lat1
      reg [SM_PHYS_W-1:0] col_rdata_s4;

      always @(posedge clk) begin
        if (col_read_s3) begin
          col_rdata_s4 <= col_rport_s3 ? mem_b_rdata : mem_rdata;
        end
      end

      always @(posedge clk) begin
        if (col_read_s4) begin
          col_rdata_s5 <= col_rdata_s4;
        end
      end
    end else begin : g_lat2
      always @(posedge clk) begin
        if (col_read_s4) begin
          col_rdata_s5 <= col_rport_s4 ? mem_b_rdata : mem_rdata;
        end
      end
    end
  endgenerate

  // expected-data descriptor, expanded again at the compare
  localparam DESC_W = SM_BGK_W + SM_BGIDX_W + 3 + SM_TAG_W + SM_ADDR_W;

  wire [DESC_W-1:0] col_desc_s2 = {
    col_bg_kind_s2,
    col_bg_idx_s2,
    col_pol_s2,
    col_row_odd_s2,
    col_column_odd_s2,
    col_tag_s2,
    col_mac_addr_s2
  };
  reg [DESC_W-1:0] col_desc_s3;
  reg [DESC_W-1:0] col_desc_s4;
  reg [DESC_W-1:0] col_desc_s5;

  wire [SM_BGK_W-1:0] col_bg_kind_s5;
  wire [SM_BGIDX_W-1:0] col_bg_idx_s5;
  wire col_pol_s5;
  wire col_row_odd_s5;
  wire col_column_odd_s5;
  wire [SM_TAG_W-1:0] col_tag_s5;
  wire [SM_ADDR_W-1:0] col_addr_s5;

  always @(posedge clk) begin
    if (col_cmp_s2) begin
      col_desc_s3 <= col_desc_s2;
    end
    if (col_cmp_s3) begin
      col_desc_s4 <= col_desc_s3;
    end
    if (col_cmp_s4) begin
      col_desc_s5 <= col_desc_s4;
    end
  end

  assign {col_bg_kind_s5, col_bg_idx_s5, col_pol_s5, col_row_odd_s5, col_column_odd_s5,
          col_tag_s5, col_addr_s5} = col_desc_s5;

  assign dir_rvalid = col_dir_s5;
  assign dir_rdata = col_dir_read_s5 ? (col_rdata_s5[SM_DATA_W-1:0] & DATA_MASK) : {SM_DATA_W{1'b0}};

  // ==========================================================================
  // Stages 5 and 6: compare and fail summary
  // ==========================================================================
  // Every physical bit of the slot is compared, the spare column included.
  wire [SM_PHYS_W-1:0] col_expect_s5;
  wire [SM_PHYS_W-1:0] col_cmp_mask_s5 = PHYS_MASK;
  wire [SM_PHYS_W-1:0] col_fail_vec_s6;
  wire [ SM_BIT_W-1:0] col_fail_bit_s6;
  wire                 col_fail_multi_s6;
  wire                 col_fail_s6;

  sm_data_expand #(
      .SLOT(SLOT)
  ) u_expect_expand (
      .bg_kind(col_bg_kind_s5),
      .bg_idx (col_bg_idx_s5),
      .pol    (col_pol_s5),
      .row_odd(col_row_odd_s5),
      .col_odd(col_column_odd_s5),
      .data   (col_expect_s5)
  );

  sm_collar_cmp u_cmp (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmp_en     (col_cmp_s5),
      .rdata      (col_rdata_s5),
      .expect_data(col_expect_s5),
      .cmp_mask   (col_cmp_mask_s5),
      .fail_valid (col_fail_s6),
      .fail_vec   (col_fail_vec_s6),
      .fail_bit   (col_fail_bit_s6),
      .fail_multi (col_fail_multi_s6)
  );

  reg [SM_TAG_W-1:0] col_tag_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_tag_s6 <= {SM_TAG_W{1'b0}};
      bira_addr  <= {SM_ADDR_W{1'b0}};
    end else if (col_cmp_s5) begin
      col_tag_s6 <= col_tag_s5;
      bira_addr  <= col_addr_s5;
    end
  end

  assign fail_valid = col_fail_s6;
  assign bira_valid = col_fail_s6;
  assign bira_vec   = col_fail_vec_s6;

  // ==========================================================================
  // Fail queue
  // ==========================================================================
  // The level is read by the bound checker only.
  wire                   col_fq_push = col_fail_s6 && log_en;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SM_FQ_LVL_W-1:0] col_fq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  sm_fail_queue #(
      .WIDTH(FQ_W)
  ) u_fail_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (col_fq_push),
      .push_data({col_tag_s6, col_fail_bit_s6, col_fail_multi_s6}),
      .pop      (fq_pop),
      .flush    (fq_flush),
      .valid    (fq_valid),
      .head     (fq_data),
      .level    (col_fq_level),
      .hiwater  (fq_hiwater)
  );

endmodule
