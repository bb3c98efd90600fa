// ============================================================================
// sm_collar_ecc.v : SECDED codec of the collar's functional ports
// ============================================================================
module sm_collar_ecc (
    clk,
    por_n,
    rst_n,
    enc_path,
    test_mode,
    raw,
    col_valid,
    col_bit,
    mac_en,
    mac_we,
    mac_dir,
    mac_port,
    mac_op,
    mac_wdata,
    mac_wmask,
    a_take,
    a_we,
    a_wdata,
    a_be,
    a_word,
    a_lmask,
    a_partial,
    a_steer_data,
    a_steer_mask,
    a_test_wdata,
    a_test_wmask,
    a_phys_rdata,
    a_test_rdata,
    a_return,
    a_rword,
    a_late_phys,
    a_early_word,
    a_early_sel,
    a_rvalid,
    a_rdata,
    a_corr,
    a_uncorr,
    b_take,
    b_we,
    b_wdata,
    b_be,
    b_word,
    b_lmask,
    b_partial,
    b_steer_data,
    b_steer_mask,
    b_test_wdata,
    b_test_wmask,
    b_phys_rdata,
    b_test_rdata,
    b_return,
    b_rword,
    b_late_phys,
    b_early_word,
    b_early_sel,
    b_rvalid,
    b_rdata,
    b_corr,
    b_uncorr,
    dir_read,
    dir_phys_rdata,
    dir_log_rdata,
    dir_rdata,
    dir_corr,
    dir_uncorr
);

  parameter SLOT = 0;

  // verilog_format: off (constants and ports)
`include "sm_defs.vh"
`include "sm_config.vh"
`include "sm_ecc.vh"

  // ==========================================================================
  // Slot geometry
  // ==========================================================================
  localparam ECC       = sm_cfg_ecc(SLOT);
  localparam WIDTH     = sm_cfg_width(SLOT);
  localparam TWO_PORT  = sm_cfg_two_port(SLOT);
  localparam RD_LAT    = sm_cfg_rd_lat(SLOT);
  localparam DATA_BITS = sm_cfg_data_bits(SLOT);
  localparam LANES     = (DATA_BITS + 7) / 8;

  // codeword bits
  localparam [SM_DATA_W-1:0] CODE_MASK = {SM_DATA_W{1'b1}} >> (SM_DATA_W - WIDTH);

  // A decoded backdoor read carries its flags above every data bit.
  localparam [SM_DATA_W-1:0] DATA_MASK = {SM_DATA_W{1'b1}} >> (SM_DATA_W - DATA_BITS);
  localparam CORR_BIT   = SM_PHYS_W - 2;
  localparam UNCORR_BIT = SM_PHYS_W - 1;

  // ==========================================================================
  // Ports
  // ==========================================================================
  // A slot without ECC passes every word through, and a single-port slot
  // leaves the port B side unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire                 clk;
  input  wire                 por_n;
  input  wire                 rst_n;
  input  wire                 enc_path;
  input  wire                 test_mode;
  input  wire                 raw;
  input  wire                 col_valid;
  input  wire [SM_BIT_W-1:0]  col_bit;

  // macro input register of the test pipeline
  input  wire                 mac_en;
  input  wire                 mac_we;
  input  wire                 mac_dir;
  input  wire                 mac_port;
  input  wire [SM_DOP_W-1:0]  mac_op;
  input  wire [SM_PHYS_W-1:0] mac_wdata;
  input  wire [SM_PHYS_W-1:0] mac_wmask;

  // port A write: request, logical word and mask, steered word
  input  wire                 a_take;
  input  wire                 a_we;
  input  wire [SM_DATA_W-1:0] a_wdata;
  input  wire [SM_BE_W-1:0]   a_be;
  output wire [SM_DATA_W-1:0] a_word;
  output wire [SM_DATA_W-1:0] a_lmask;
  output wire                 a_partial;
  input  wire [SM_PHYS_W-1:0] a_steer_data;
  input  wire [SM_PHYS_W-1:0] a_steer_mask;
  output wire [SM_PHYS_W-1:0] a_test_wdata;
  output wire [SM_PHYS_W-1:0] a_test_wmask;

  // port A read: physical word to the test pipeline, logical word decoded
  // in its return cycle and given to the port with its valid
  input  wire [SM_PHYS_W-1:0] a_phys_rdata;
  output wire [SM_PHYS_W-1:0] a_test_rdata;
  input  wire                 a_return;
  input  wire [SM_DATA_W-1:0] a_rword;
  input  wire [SM_PHYS_W-1:0] a_late_phys;
  input  wire [SM_DATA_W-1:0] a_early_word;
  input  wire                 a_early_sel;
  output wire                 a_rvalid;
  output wire [SM_DATA_W-1:0] a_rdata;
  output wire                 a_corr;
  output wire                 a_uncorr;

  // port B, the same
  input  wire                 b_take;
  input  wire                 b_we;
  input  wire [SM_DATA_W-1:0] b_wdata;
  input  wire [SM_BE_W-1:0]   b_be;
  output wire [SM_DATA_W-1:0] b_word;
  output wire [SM_DATA_W-1:0] b_lmask;
  output wire                 b_partial;
  input  wire [SM_PHYS_W-1:0] b_steer_data;
  input  wire [SM_PHYS_W-1:0] b_steer_mask;
  output wire [SM_PHYS_W-1:0] b_test_wdata;
  output wire [SM_PHYS_W-1:0] b_test_wmask;
  input  wire [SM_PHYS_W-1:0] b_phys_rdata;
  output wire [SM_PHYS_W-1:0] b_test_rdata;
  input  wire                 b_return;
  input  wire [SM_DATA_W-1:0] b_rword;
  input  wire [SM_PHYS_W-1:0] b_late_phys;
  input  wire [SM_DATA_W-1:0] b_early_word;
  input  wire                 b_early_sel;
  output wire                 b_rvalid;
  output wire [SM_DATA_W-1:0] b_rdata;
  output wire                 b_corr;
  output wire                 b_uncorr;

  // direct read return at the last stage
  input  wire                 dir_read;
  input  wire [SM_PHYS_W-1:0] dir_phys_rdata;
  input  wire [SM_DATA_W-1:0] dir_log_rdata;
  output wire [SM_DATA_W-1:0] dir_rdata;
  output wire                 dir_corr;
  output wire                 dir_uncorr;
  /* verilator lint_on UNUSEDSIGNAL */
  // verilog_format: on

  genvar b;
  generate
    if (ECC == 0) begin : g_plain

      // ======================================================================
      // Plain slot: words pass through
      // ======================================================================
      for (b = 0; b < SM_DATA_W; b = b + 1) begin : g_lanes
        assign a_lmask[b] = a_be[b/8];
        assign b_lmask[b] = b_be[b/8];
      end

      assign a_word       = a_wdata;
      assign b_word       = b_wdata;
      assign a_partial    = 1'b0;
      assign b_partial    = 1'b0;
      assign a_test_wdata = mac_wdata;
      assign a_test_wmask = mac_wmask;
      assign b_test_wdata = mac_wdata;
      assign b_test_wmask = mac_wmask;
      assign a_test_rdata = a_phys_rdata;
      assign b_test_rdata = b_phys_rdata;
      assign a_rvalid     = a_return;
      assign b_rvalid     = b_return;
      assign a_rdata      = a_rword;
      assign b_rdata      = b_rword;
      assign a_corr       = 1'b0;
      assign a_uncorr     = 1'b0;
      assign b_corr       = 1'b0;
      assign b_uncorr     = 1'b0;
      assign dir_rdata    = dir_read ? dir_log_rdata : {SM_DATA_W{1'b0}};
      assign dir_corr     = 1'b0;
      assign dir_uncorr   = 1'b0;

    end else begin : g_code

      // ======================================================================
      // Write lanes
      // ======================================================================
      // A write with some data lanes but not all is taken and dropped,
      // because a whole codeword would overwrite the lanes left out.
      wire ecc_a_whole = &a_be[LANES-1:0];
      wire ecc_a_none = ~|a_be[LANES-1:0];

      // encoder-path March write on each port
      wire ecc_test_s2 = enc_path && test_mode && mac_en && mac_we && !mac_dir;
      wire ecc_a_test_s2 = ecc_test_s2 && !mac_port;

      // ======================================================================
      // Encoders
      // ======================================================================
      // The test data is selected in front of the port's own encoder, so the
      // encoder-path March tests the encoder that mission writes use.
      wire [SM_DATA_W-1:0] ecc_a_code;
      wire [SM_DATA_W-1:0] ecc_a_in = ecc_a_test_s2 ? mac_wdata[SM_DATA_W-1:0] : a_wdata;

      sm_ecc_enc #(
          .WIDTH(WIDTH)
      ) u_enc_a (
          .data(ecc_a_in),
          .code(ecc_a_code)
      );

      assign a_word    = ecc_a_code;
      assign a_lmask   = CODE_MASK & {SM_DATA_W{ecc_a_test_s2 || ecc_a_whole}};
      assign a_partial = a_take && a_we && !ecc_a_whole && !ecc_a_none;

      // With RAW set the codeword is not steered and the spare column takes
      // its raw background bit.
      wire [SM_PHYS_W-1:0] ecc_a_raw_word = sm_ecc_raw_word(ecc_a_code, mac_wdata, WIDTH);

      assign a_test_wdata = !ecc_a_test_s2 ? mac_wdata : raw ? ecc_a_raw_word : a_steer_data;
      assign a_test_wmask = !ecc_a_test_s2 ? mac_wmask : raw ? mac_wmask : a_steer_mask;

      if (TWO_PORT != 0) begin : g_enc_b
        wire                 ecc_b_whole = &b_be[LANES-1:0];
        wire                 ecc_b_none = ~|b_be[LANES-1:0];
        wire                 ecc_b_test_s2 = ecc_test_s2 && mac_port;
        wire [SM_DATA_W-1:0] ecc_b_code;
        wire [SM_DATA_W-1:0] ecc_b_in = ecc_b_test_s2 ? mac_wdata[SM_DATA_W-1:0] : b_wdata;

        sm_ecc_enc #(
            .WIDTH(WIDTH)
        ) u_enc_b (
            .data(ecc_b_in),
            .code(ecc_b_code)
        );

        wire [SM_PHYS_W-1:0] ecc_b_raw_word = sm_ecc_raw_word(ecc_b_code, mac_wdata, WIDTH);

        assign b_word       = ecc_b_code;
        assign b_lmask      = CODE_MASK & {SM_DATA_W{ecc_b_test_s2 || ecc_b_whole}};
        assign b_partial    = b_take && b_we && !ecc_b_whole && !ecc_b_none;
        assign b_test_wdata = !ecc_b_test_s2 ? mac_wdata : raw ? ecc_b_raw_word : b_steer_data;
        assign b_test_wmask = !ecc_b_test_s2 ? mac_wmask : raw ? mac_wmask : b_steer_mask;
      end else begin : g_no_enc_b
        assign b_word       = {SM_DATA_W{1'b0}};
        assign b_lmask      = {SM_DATA_W{1'b0}};
        assign b_partial    = 1'b0;
        assign b_test_wdata = mac_wdata;
        assign b_test_wmask = mac_wmask;
      end

      // ======================================================================
      // Decoders
      // ======================================================================
      // Each port's decoder sits behind the record's serve mux, so a read of
      // the word in flight is decoded from the saved codeword.
      wire [SM_DATA_W-1:0] ecc_a_data;
      wire [SM_DATA_W-1:0] ecc_b_data;
      wire                 ecc_a_corr;
      wire                 ecc_a_uncorr;
      wire                 ecc_b_corr;
      wire                 ecc_b_uncorr;

      sm_ecc_dec #(
          .WIDTH(WIDTH)
      ) u_dec_a (
          .code      (a_rword),
          .col_valid (col_valid),
          .col_bit   (col_bit),
          .late_phys (a_late_phys),
          .early_code(a_early_word),
          .early_sel (a_early_sel),
          .data      (ecc_a_data),
          .corr      (ecc_a_corr),
          .uncorr    (ecc_a_uncorr)
      );

      if (TWO_PORT != 0) begin : g_dec_b
        sm_ecc_dec #(
            .WIDTH(WIDTH)
        ) u_dec_b (
            .code      (b_rword),
            .col_valid (col_valid),
            .col_bit   (col_bit),
            .late_phys (b_late_phys),
            .early_code(b_early_word),
            .early_sel (b_early_sel),
            .data      (ecc_b_data),
            .corr      (ecc_b_corr),
            .uncorr    (ecc_b_uncorr)
        );
      end else begin : g_no_dec_b
        assign ecc_b_data   = {SM_DATA_W{1'b0}};
        assign ecc_b_corr   = 1'b0;
        assign ecc_b_uncorr = 1'b0;
      end

      // ======================================================================
      // Read return register
      // ======================================================================
      // The decoded word and flags are registered in the return cycle, because
      // the macro data arrives too late for the decoder to reach the port in
      // the same cycle. Valid and flags are on por_n like the valid stages in
      // front of them, so a read taken just before a core reset returns inside
      // it.
      reg [1:0]           ecc_valid_q;
      reg [1:0]           ecc_corr_q;
      reg [1:0]           ecc_uncorr_q;
      reg [SM_DATA_W-1:0] ecc_a_data_q;
      reg [SM_DATA_W-1:0] ecc_b_data_q;

      always @(posedge clk or negedge por_n) begin
        if (!por_n) begin
          ecc_valid_q  <= 2'b00;
          ecc_corr_q   <= 2'b00;
          ecc_uncorr_q <= 2'b00;
        end else begin
          ecc_valid_q  <= {b_return, a_return};
          ecc_corr_q   <= {b_return && ecc_b_corr, a_return && ecc_a_corr};
          ecc_uncorr_q <= {b_return && ecc_b_uncorr, a_return && ecc_a_uncorr};
        end
      end

      always @(posedge clk) begin
        if (a_return) begin
          ecc_a_data_q <= ecc_a_data;
        end
        if (b_return) begin
          ecc_b_data_q <= ecc_b_data;
        end
      end

      assign a_rvalid = ecc_valid_q[0];
      assign a_rdata  = ecc_a_data_q;
      assign a_corr   = ecc_corr_q[0];
      assign a_uncorr = ecc_uncorr_q[0];
      assign b_rvalid = ecc_valid_q[1];
      assign b_rdata  = ecc_b_data_q;
      assign b_corr   = ecc_corr_q[1];
      assign b_uncorr = ecc_uncorr_q[1];

      // ======================================================================
      // Decoded backdoor read
      // ======================================================================
      // The word comes back on the selected port and through that port's
      // decoder. Data and flags then take the place of the physical word in
      // the test pipeline's read capture, which holds it to the last stage.
      reg  [2:0] ecc_dread_a_q;
      reg  [2:0] ecc_dread_b_q;
      wire       ecc_dread_s2 = mac_en && mac_dir && (mac_op == SM_DOP_DREAD);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ecc_dread_a_q <= 3'b000;
          ecc_dread_b_q <= 3'b000;
        end else begin
          ecc_dread_a_q <= {ecc_dread_a_q[1:0], ecc_dread_s2 && !mac_port};
          ecc_dread_b_q <= {ecc_dread_b_q[1:0], ecc_dread_s2 && mac_port};
        end
      end

      wire [SM_PHYS_W-1:0] ecc_a_dread_word = {ecc_a_uncorr, ecc_a_corr, ecc_a_data[SM_DATA_W-2:0]};
      wire [SM_PHYS_W-1:0] ecc_b_dread_word = {ecc_b_uncorr, ecc_b_corr, ecc_b_data[SM_DATA_W-2:0]};

      assign a_test_rdata = ecc_dread_a_q[RD_LAT-1] ? ecc_a_dread_word : a_phys_rdata;
      assign b_test_rdata = ecc_dread_b_q[RD_LAT-1] ? ecc_b_dread_word : b_phys_rdata;

      wire ecc_dread_s5 = dir_read && (ecc_dread_a_q[2] || ecc_dread_b_q[2]);

      assign dir_rdata = ecc_dread_s5 ? (dir_phys_rdata[SM_DATA_W-1:0] & DATA_MASK) :
                         dir_read ? dir_log_rdata : {SM_DATA_W{1'b0}};
      assign dir_corr   = ecc_dread_s5 && dir_phys_rdata[CORR_BIT];
      assign dir_uncorr = ecc_dread_s5 && dir_phys_rdata[UNCORR_BIT];

    end
  endgenerate

endmodule
