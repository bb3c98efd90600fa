// ============================================================================
// sm_rom_collar.v : ROM collar with signature register
// ============================================================================
module sm_rom_collar (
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
    func_req,
    func_addr,
    func_ready,
    func_rvalid,
    func_rdata,
    mem_en,
    mem_addr,
    mem_rdata,
    dir_req,
    dir_op,
    dir_addr,
    dir_ready,
    dir_rvalid,
    dir_rdata,
    sig_init,
    sig_cmp,
    sig_expected,
    sig_done,
    sig_fail,
    sig_result
);

  parameter ROM = 0;

  // verilog_format: off (constants and ports)
`include "sm_defs.vh"
`include "sm_config.vh"

  // ==========================================================================
  // ROM geometry
  // ==========================================================================
  localparam WORDS  = sm_cfg_rom_words(ROM);
  localparam WIDTH  = sm_cfg_rom_width(ROM);
  localparam RD_LAT = sm_cfg_rom_rd_lat(ROM);

  localparam [SM_WORDS_W-1:0] WORD_COUNT = WORDS[SM_WORDS_W-1:0];
  localparam [SM_DATA_W-1:0]  DATA_MASK  = {SM_DATA_W{1'b1}} >> (SM_DATA_W - WIDTH);

  // ==========================================================================
  // Ports
  // ==========================================================================
  input  wire                 clk;
  input  wire                 por_n;
  input  wire                 rst_n;
  input  wire                 core_block;
  input  wire                 sel;
  input  wire                 test_mode;
  input  wire                 transparent;

  // broadcast bus
  input  wire                 bus_valid;
  input  wire [1:0]           bus_op;
  input  wire [SM_ADDR_W-1:0] bus_addr;

  // functional read port
  input  wire                 func_req;
  input  wire [SM_ADDR_W-1:0] func_addr;
  output wire                 func_ready;
  output wire                 func_rvalid;
  output wire [SM_DATA_W-1:0] func_rdata;

  // macro port, bits from WIDTH up of the read data ignored
  output wire                 mem_en;
  output wire [SM_ADDR_W-1:0] mem_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [SM_DATA_W-1:0] mem_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // direct read port
  input  wire                 dir_req;
  input  wire [SM_DOP_W-1:0]  dir_op;
  input  wire [SM_ADDR_W-1:0] dir_addr;
  output wire                 dir_ready;
  output wire                 dir_rvalid;
  output wire [SM_DATA_W-1:0] dir_rdata;

  // signature
  input  wire                 sig_init;
  input  wire                 sig_cmp;
  input  wire [SM_SIG_W-1:0]  sig_expected;
  output wire                 sig_done;
  output wire                 sig_fail;
  output wire [SM_SIG_W-1:0]  sig_result;
  // verilog_format: on

  // ==========================================================================
  // Build checks
  // ==========================================================================
  // The read stages below are planned for these latencies only.
  generate
    if (SM_CMP_LAT != 6 || SM_DIR_LAT != 4) begin : g_bad_latency
      sm_rom_collar_latency_mismatch u_bad ();
    end
    if (RD_LAT < 1 || RD_LAT > 2) begin : g_bad_rd_lat
      sm_rom_collar_read_latency_unsupported u_bad ();
    end
    if (WIDTH < 8 || WIDTH > SM_DATA_W || WORDS < 1 || WORDS > (1 << SM_ADDR_W)) begin : g_bad_geom
      sm_rom_collar_geometry_unsupported u_bad ();
    end
  endgenerate

  // ==========================================================================
  // Port readiness
  // ==========================================================================
  reg rc_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_live_q <= 1'b0;
    end else begin
      rc_live_q <= 1'b1;
    end
  end

  wire rc_open = rc_live_q && !core_block;

  // The macro input register holds at most one test or direct read, and
  // functional ready is low while it does, so a mission read waits at most
  // one cycle behind a direct read in transparent mode.
  reg  rc_mac_en_s2;
  reg  rc_valid_s1;

  assign func_ready = rc_open && !test_mode && !rc_mac_en_s2;

  // The direct port is not ready while the macro input register holds a
  // direct read, so the engine never takes in two cycles in a row. In test
  // mode it also waits for a bus read that takes the register next. In
  // transparent mode it waits for any read in the register, which keeps the
  // wait of a mission read at one cycle just after test mode ends.
  reg rc_mac_dir_s2;

  assign dir_ready = rc_open && ((test_mode && !rc_valid_s1 && !rc_mac_dir_s2) ||
                                 (transparent && !test_mode && !rc_mac_en_s2));

  wire rc_func_take = func_req && func_ready;
  wire rc_dir_take = dir_req && dir_ready;

  // ==========================================================================
  // Functional read valid
  // ==========================================================================
  // These flops are on por_n. A read taken in the last ready cycle before
  // a core reset still returns its valid while the core is held in reset.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [1:0] rc_func_rd_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      rc_func_rd_q <= 2'b00;
    end else begin
      rc_func_rd_q <= {rc_func_rd_q[0], rc_func_take};
    end
  end

  assign func_rvalid = rc_func_rd_q[RD_LAT-1];
  assign func_rdata  = mem_rdata & DATA_MASK;

  // ==========================================================================
  // Stage 1: bus register
  // ==========================================================================
  // Only reads of the signature program inside the ROM are taken, and they
  // must see sel and test mode again in the next cycle.
  wire                 rc_bus_take = bus_valid && sel && test_mode && (bus_op == SM_BOP_READNC) &&
                                     ({1'b0, bus_addr} < WORD_COUNT);
  reg  [SM_ADDR_W-1:0] rc_addr_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_valid_s1 <= 1'b0;
    end else begin
      rc_valid_s1 <= rc_bus_take;
    end
  end

  always @(posedge clk) begin
    if (rc_bus_take) begin
      rc_addr_s1 <= bus_addr;
    end
  end

  wire rc_test_take_s1 = rc_valid_s1 && sel && test_mode;

  // An in-field read enters the signature, a backdoor read never does.
  wire rc_dir_sig = rc_dir_take && transparent && !test_mode && (dir_op == SM_DOP_SREAD);

  // ==========================================================================
  // Stage 2: macro input register
  // ==========================================================================
  reg                 rc_mac_sig_s2;
  reg [SM_ADDR_W-1:0] rc_mac_addr_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_mac_en_s2  <= 1'b0;
      rc_mac_dir_s2 <= 1'b0;
      rc_mac_sig_s2 <= 1'b0;
    end else begin
      rc_mac_en_s2  <= rc_test_take_s1 || rc_dir_take;
      rc_mac_dir_s2 <= rc_dir_take;
      rc_mac_sig_s2 <= rc_dir_sig;
    end
  end

  always @(posedge clk) begin
    if (rc_dir_take) begin
      rc_mac_addr_s2 <= dir_addr;
    end else if (rc_test_take_s1) begin
      rc_mac_addr_s2 <= rc_addr_s1;
    end
  end

  // ==========================================================================
  // Macro pins
  // ==========================================================================
  // A registered read reaches the pins only in the mode that allows it in
  // this cycle, so no test read reaches the macro in mission mode. The
  // functional request is never ready while the register holds a read.
  wire rc_issue_s2 = rc_mac_en_s2 && !core_block && (test_mode || (rc_mac_dir_s2 && transparent));

  assign mem_en   = rc_issue_s2 || (rc_func_take && !core_block);
  assign mem_addr = rc_mac_en_s2 ? rc_mac_addr_s2 : func_addr;

  // ==========================================================================
  // Stages 3 to 5: read capture and alignment
  // ==========================================================================
  // A read counts only if it reached the macro pins. The direct read valid
  // returns for every take, as the direct port promises.
  reg rc_read_s3;
  reg rc_read_s4;
  reg rc_test_s3;
  reg rc_test_s4;
  reg rc_test_s5;
  reg rc_sig_s3;
  reg rc_sig_s4;
  reg rc_sig_s5;
  reg rc_dir_s3;
  reg rc_dir_s4;
  reg rc_dir_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_read_s3 <= 1'b0;
      rc_read_s4 <= 1'b0;
      rc_test_s3 <= 1'b0;
      rc_test_s4 <= 1'b0;
      rc_test_s5 <= 1'b0;
      rc_sig_s3  <= 1'b0;
      rc_sig_s4  <= 1'b0;
      rc_sig_s5  <= 1'b0;
      rc_dir_s3  <= 1'b0;
      rc_dir_s4  <= 1'b0;
      rc_dir_s5  <= 1'b0;
    end else begin
      rc_read_s3 <= rc_issue_s2;
      rc_read_s4 <= rc_read_s3;
      rc_test_s3 <= rc_issue_s2 && !rc_mac_dir_s2;
      rc_test_s4 <= rc_test_s3;
      rc_test_s5 <= rc_test_s4;
      rc_sig_s3  <= rc_issue_s2 && rc_mac_sig_s2;
      rc_sig_s4  <= rc_sig_s3;
      rc_sig_s5  <= rc_sig_s4;
      rc_dir_s3  <= rc_mac_en_s2 && rc_mac_dir_s2;
      rc_dir_s4  <= rc_dir_s3;
      rc_dir_s5  <= rc_dir_s4;
    end
  end

  reg [WIDTH-1:0] rc_rdata_s5;

  generate
    if (RD_LAT == 1) begin : g_lat1
      reg [WIDTH-1:0] rc_rdata_s4;

      always @(posedge clk) begin
        if (rc_read_s3) begin
          rc_rdata_s4 <= mem_rdata[WIDTH-1:0];
        end
      end

      always @(posedge clk) begin
        if (rc_read_s4) begin
          rc_rdata_s5 <= rc_rdata_s4;
        end
      end
    end else begin : g_lat2
      always @(posedge clk) begin
        if (rc_read_s4) begin
          rc_rdata_s5 <= mem_rdata[WIDTH-1:0];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Stage 6: signature input
  // ==========================================================================
  // A bus read enters the signature one stage after its capture, at the
  // compare stage of a RAM collar. An in-field read enters straight from the
  // capture, in its direct read valid cycle. An in-field read is taken only
  // without test mode, and a bus read reaches the pins only with it, so the
  // two never meet here.
  reg             rc_test_s6;
  reg [WIDTH-1:0] rc_word_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_test_s6 <= 1'b0;
    end else begin
      rc_test_s6 <= rc_test_s5;
    end
  end

  always @(posedge clk) begin
    if (rc_test_s5) begin
      rc_word_s6 <= rc_rdata_s5;
    end
  end

  wire             rc_step = rc_test_s6 || rc_sig_s5;
  wire [WIDTH-1:0] rc_word = rc_sig_s5 ? rc_rdata_s5 : rc_word_s6;

  // ==========================================================================
  // Full-width words
  // ==========================================================================
  // zeros from bit WIDTH up
  wire [SM_DATA_W-1:0] rc_rdata_full_s5;
  wire [SM_DATA_W-1:0] rc_word_full;

  generate
    if (WIDTH < SM_DATA_W) begin : g_pad
      assign rc_rdata_full_s5 = {{(SM_DATA_W - WIDTH) {1'b0}}, rc_rdata_s5};
      assign rc_word_full     = {{(SM_DATA_W - WIDTH) {1'b0}}, rc_word};
    end else begin : g_full
      assign rc_rdata_full_s5 = rc_rdata_s5;
      assign rc_word_full     = rc_word;
    end
  endgenerate

  assign dir_rvalid = rc_dir_s5;
  assign dir_rdata  = rc_rdata_full_s5 & {SM_DATA_W{rc_dir_s5}};

  // ==========================================================================
  // Signature register
  // ==========================================================================
  // S is read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SM_SIG_W-1:0] rc_sig;
  /* verilator lint_on UNUSEDSIGNAL */

  sm_rom_sig #(
      .WIDTH(WIDTH)
  ) u_sig (
      .clk     (clk),
      .rst_n   (rst_n),
      .init    (sig_init),
      .step    (rc_step),
      .word    (rc_word_full),
      .cmp     (sig_cmp),
      .expected(sig_expected),
      .sig     (rc_sig),
      .done    (sig_done),
      .fail    (sig_fail),
      .result  (sig_result)
  );

endmodule
