// ============================================================================
// sm_collar_test.v : collar test pipeline, read capture and compare
// ============================================================================
module sm_collar_test (
    clk,
    rst_n,
    sel,
    test_mode,
    addr_lo,
    addr_hi,
    log_en,
    enc_path,
    col_valid,
    col_bit,
    raw,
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
    dir_take,
    dir_op,
    dir_port,
    dir_addr,
    dir_wdata,
    dir_wmask,
    mac_en,
    mac_we,
    mac_port,
    mac_dir,
    mac_op,
    mac_addr,
    mac_wdata,
    mac_wmask,
    mac_issued,
    rdata_a,
    rdata_b,
    cmp_mask,
    dir_rvalid,
    dir_read,
    dir_rdata,
    fail_valid,
    fail_enc,
    fq_valid,
    fq_data,
    fq_pop,
    fq_flush,
    fq_hiwater,
    bira_addr,
    bira_vec
);

  parameter SLOT = 0;

  // verilog_format: off (constants and ports)
`include "sm_defs.vh"
`include "sm_config.vh"
`include "sm_ecc.vh"

  // ==========================================================================
  // Slot geometry
  // ==========================================================================
  localparam ECC      = sm_cfg_ecc(SLOT);
  localparam WIDTH    = sm_cfg_width(SLOT);
  localparam TWO_PORT = sm_cfg_two_port(SLOT);
  localparam RD_LAT   = sm_cfg_rd_lat(SLOT);
  localparam FQ_W     = SM_TAG_W + SM_BIT_W + 1;

  localparam [0:0]           IS_TWO_PORT = TWO_PORT[0];
  localparam [SM_PHYS_W-1:0] PHYS_MASK   = {SM_PHYS_W{1'b1}} >> (SM_PHYS_W - WIDTH - 1);

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                   clk;
  input  wire                   rst_n;
  input  wire                   sel;
  input  wire                   test_mode;
  input  wire [SM_ADDR_W-1:0]   addr_lo;
  input  wire [SM_ADDR_W-1:0]   addr_hi;
  input  wire                   log_en;

  // encoder-path compare and the steering it follows, ECC slots only
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire                   enc_path;
  input  wire                   col_valid;
  input  wire [SM_BIT_W-1:0]    col_bit;
  input  wire                   raw;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // direct access, taken by the parent, data already placed on the bits
  input  wire                   dir_take;
  input  wire [SM_DOP_W-1:0]    dir_op;
  input  wire                   dir_port;
  input  wire [SM_ADDR_W-1:0]   dir_addr;
  input  wire [SM_PHYS_W-1:0]   dir_wdata;
  input  wire [SM_PHYS_W-1:0]   dir_wmask;

  // macro input register
  output reg                    mac_en;
  output reg                    mac_we;
  output reg                    mac_port;
  output reg                    mac_dir;
  output reg  [SM_DOP_W-1:0]    mac_op;
  output reg  [SM_ADDR_W-1:0]   mac_addr;
  output reg  [SM_PHYS_W-1:0]   mac_wdata;
  output reg  [SM_PHYS_W-1:0]   mac_wmask;
  input  wire                   mac_issued;

  // physical read data of both ports, spare words substituted
  input  wire [SM_PHYS_W-1:0]   rdata_a;
  input  wire [SM_PHYS_W-1:0]   rdata_b;
  input  wire [SM_PHYS_W-1:0]   cmp_mask;

  // direct read return, physical word
  output wire                   dir_rvalid;
  output wire                   dir_read;
  output wire [SM_PHYS_W-1:0]   dir_rdata;

  // fail summary, queue and analyzer feed
  output wire                   fail_valid;
  output wire                   fail_enc;
  output wire                   fq_valid;
  output wire [FQ_W-1:0]        fq_data;
  input  wire                   fq_pop;
  input  wire                   fq_flush;
  output wire                   fq_hiwater;
  output reg  [SM_ADDR_W-1:0]   bira_addr;
  output wire [SM_PHYS_W-1:0]   bira_vec;
  // verilog_format: on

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

  // direct operations that write
  wire col_dir_write = dir_take && ((dir_op == SM_DOP_WRITE) || (dir_op == SM_DOP_CPL) ||
                                    (dir_op == SM_DOP_RESTORE));
  wire col_dir_read = dir_take && !col_dir_write;

  // ==========================================================================
  // Stage 2: macro input register
  // ==========================================================================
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_en          <= 1'b0;
      mac_we          <= 1'b0;
      mac_port        <= 1'b0;
      mac_dir         <= 1'b0;
      col_read_s2     <= 1'b0;
      col_cmp_s2      <= 1'b0;
      col_dir_read_s2 <= 1'b0;
    end else begin
      mac_en          <= col_test_write_s1 || col_dir_write || col_any_read_s1;
      mac_we          <= col_test_write_s1 || col_dir_write;
      mac_port        <= dir_take ? (IS_TWO_PORT && dir_port) : col_test_port_s1;
      mac_dir         <= dir_take;
      col_read_s2     <= col_any_read_s1;
      col_cmp_s2      <= col_test_cmp_s1;
      col_dir_read_s2 <= col_dir_read;
    end
  end

  always @(posedge clk) begin
    if (dir_take) begin
      mac_op    <= dir_op;
      mac_addr  <= dir_addr;
      mac_wdata <= dir_wdata;
      mac_wmask <= dir_wmask;
    end else if (col_test_take_s1) begin
      mac_op    <= SM_DOP_READ;
      mac_addr  <= col_log_addr_s1;
      mac_wdata <= col_pattern_s1;
      mac_wmask <= PHYS_MASK;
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

  // ==========================================================================
  // Stages 3 to 5: read capture and alignment
  // ==========================================================================
  // A read counts only if it reached the macro pins, so a compare never sees
  // data from an access that the mode or the reset sequencing blocked.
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
      col_read_s3     <= col_read_s2 && mac_issued;
      col_read_s4     <= col_read_s3;
      col_rport_s3    <= mac_port;
      col_rport_s4    <= col_rport_s3;
      col_cmp_s3      <= col_cmp_s2 && mac_issued;
      col_cmp_s4      <= col_cmp_s3;
      col_cmp_s5      <= col_cmp_s4;
      col_dir_s3      <= mac_dir;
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
          col_rdata_s4 <= col_rport_s3 ? rdata_b : rdata_a;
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
          col_rdata_s5 <= col_rport_s4 ? rdata_b : rdata_a;
        end
      end
    end
  endgenerate

  // expected-data descriptor
  localparam DESC_W = SM_BGK_W + SM_BGIDX_W + 3 + SM_TAG_W + SM_ADDR_W;

  wire [DESC_W-1:0] col_desc_s2 = {
    col_bg_kind_s2,
    col_bg_idx_s2,
    col_pol_s2,
    col_row_odd_s2,
    col_column_odd_s2,
    col_tag_s2,
    mac_addr
  };
  reg [DESC_W-1:0] col_desc_s3;
  reg [DESC_W-1:0] col_desc_s4;
  reg [DESC_W-1:0] col_desc_s5;

  // The background fields are read at this stage by slots without ECC only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SM_BGK_W-1:0] col_bg_kind_s5;
  wire [SM_BGIDX_W-1:0] col_bg_idx_s5;
  wire col_pol_s5;
  wire col_row_odd_s5;
  wire col_column_odd_s5;
  /* verilator lint_on UNUSEDSIGNAL */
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
  assign dir_read   = col_dir_read_s5;
  assign dir_rdata  = col_dir_read_s5 ? col_rdata_s5 : {SM_PHYS_W{1'b0}};

  // ==========================================================================
  // Stages 4 and 5: expected word
  // ==========================================================================
  // An ECC slot expands the background one stage early and registers the
  // expected word, raw or through the second encoder, so the compare stage
  // keeps its depth and SM_CMP_LAT stays. The encoded word is steered like
  // the write.
  wire [SM_PHYS_W-1:0] col_expect_s5;
  wire [SM_PHYS_W-1:0] col_fail_vec_s6;
  wire [ SM_BIT_W-1:0] col_fail_bit_s6;
  wire                 col_fail_multi_s6;
  wire                 col_fail_s6;

  generate
    if (ECC != 0) begin : g_enc_expect
      wire [  SM_BGK_W-1:0] col_bg_kind_s4;
      wire [SM_BGIDX_W-1:0] col_bg_idx_s4;
      wire                  col_pol_s4;
      wire                  col_row_odd_s4;
      wire                  col_column_odd_s4;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [  SM_TAG_W-1:0] col_tag_s4;
      wire [ SM_ADDR_W-1:0] col_addr_s4;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ SM_PHYS_W-1:0] col_bg_s4;
      wire [ SM_DATA_W-1:0] col_code_s4;
      wire [ SM_PHYS_W-1:0] col_placed_s4;
      reg  [ SM_PHYS_W-1:0] col_word_s5;
      reg                   col_enc_s5;
      reg                   col_enc_s6;

      assign {col_bg_kind_s4, col_bg_idx_s4, col_pol_s4, col_row_odd_s4, col_column_odd_s4,
              col_tag_s4, col_addr_s4} = col_desc_s4;

      sm_data_expand #(
          .SLOT(SLOT)
      ) u_expect_expand (
          .bg_kind(col_bg_kind_s4),
          .bg_idx (col_bg_idx_s4),
          .pol    (col_pol_s4),
          .row_odd(col_row_odd_s4),
          .col_odd(col_column_odd_s4),
          .data   (col_bg_s4)
      );

      sm_ecc_enc #(
          .WIDTH(WIDTH)
      ) u_expect_enc (
          .data(col_bg_s4[SM_DATA_W-1:0]),
          .code(col_code_s4)
      );

      /* verilator lint_off PINCONNECTEMPTY */
      sm_col_steer #(
          .SLOT(SLOT)
      ) u_expect_steer (
          .col_valid (col_valid),
          .col_bit   (col_bit),
          .raw       (raw),
          .log_wdata (col_code_s4),
          .log_mask  ({SM_DATA_W{1'b1}}),
          .phys_wdata(col_placed_s4),
          .phys_wmask(),
          .phys_rdata({SM_PHYS_W{1'b0}}),
          .log_rdata (),
          .cmp_mask  ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      // With RAW set the codeword is not steered and the spare column
      // expects its raw background bit.
      wire [SM_PHYS_W-1:0] col_raw_word_s4 = sm_ecc_raw_word(col_code_s4, col_bg_s4, WIDTH);

      always @(posedge clk) begin
        if (col_cmp_s4) begin
          col_word_s5 <= !enc_path ? col_bg_s4 : raw ? col_raw_word_s4 : col_placed_s4;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          col_enc_s5 <= 1'b0;
          col_enc_s6 <= 1'b0;
        end else begin
          if (col_cmp_s4) begin
            col_enc_s5 <= enc_path;
          end
          if (col_cmp_s5) begin
            col_enc_s6 <= col_enc_s5;
          end
        end
      end

      assign col_expect_s5 = col_word_s5;
      assign fail_enc      = col_fail_s6 && col_enc_s6;
    end else begin : g_raw_expect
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

      assign fail_enc = 1'b0;
    end
  endgenerate

  // ==========================================================================
  // Stages 5 and 6: compare and fail summary
  // ==========================================================================
  sm_collar_cmp u_cmp (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmp_en     (col_cmp_s5),
      .rdata      (col_rdata_s5),
      .expect_data(col_expect_s5),
      .cmp_mask   (cmp_mask),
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
