// ============================================================================
// sm_rom_collar_chk.sv : bound assertions for the ROM collar
// ============================================================================
module sm_rom_collar_chk #(
    parameter ROM = 0
) (
    input logic        clk,
    input logic        por_n,
    input logic        rst_n,
    input logic        core_block,
    input logic        sel,
    input logic        test_mode,
    input logic        transparent,
    input logic        bus_valid,
    input logic [ 1:0] bus_op,
    input logic [13:0] bus_addr,
    input logic        func_req,
    input logic [13:0] func_addr,
    input logic        func_ready,
    input logic        func_rvalid,
    input logic [71:0] func_rdata,
    input logic        mem_en,
    input logic [13:0] mem_addr,
    input logic [71:0] mem_rdata,
    input logic        dir_req,
    input logic [ 2:0] dir_op,
    input logic [13:0] dir_addr,
    input logic        dir_ready,
    input logic        dir_rvalid,
    input logic [71:0] dir_rdata,
    input logic        sig_init,
    input logic        sig_cmp,
    input logic [31:0] sig_expected,
    input logic        sig_done,
    input logic        sig_fail,
    input logic [31:0] sig_result,

    // internal state, read through the bind
    input logic        live,
    input logic [31:0] sig
);

  `include "sm_defs.vh"
  `include "sm_config.vh"

  localparam int WORDS = sm_cfg_rom_words(ROM);
  localparam int WIDTH = sm_cfg_rom_width(ROM);
  localparam int RD_LAT = sm_cfg_rom_rd_lat(ROM);
  localparam logic [SM_DATA_W-1:0] MASK = {SM_DATA_W{1'b1}} >> (SM_DATA_W - WIDTH);

  // ==========================================================================
  // Signature step, bit-serial
  // ==========================================================================
  function automatic logic [SM_SIG_W-1:0] crc_word(logic [SM_SIG_W-1:0] start,
                                                   logic [SM_DATA_W-1:0] data);
    logic [SM_SIG_W-1:0] s;
    logic                f;
    s = start;
    for (int i = 0; i < WIDTH; i++) begin
      f = s[31] ^ data[i];
      s = s << 1;
      if (f) s = s ^ 32'h04C1_1DB7;
    end
    return s;
  endfunction

  // ==========================================================================
  // Read model from the ports
  // ==========================================================================
  // A bus read qualified in cycle t is at the pins in t+2 and enters S at
  // the end of t+6. A direct read taken in t is at the pins in t+1 and
  // returns in t+4, where an in-field read also enters S.
  wire bus_read = bus_valid && sel && test_mode && bus_op == SM_BOP_READNC && {18'd0, bus_addr} < WORDS;
  wire dir_take = dir_req && dir_ready;
  wire dir_sig = dir_take && dir_op == SM_DOP_SREAD && transparent && !test_mode;
  wire func_take = func_req && func_ready;

  logic [6:1] bus_q;
  logic [4:1] dir_q;
  logic [4:1] dsig_q;
  logic [SM_ADDR_W-1:0] bus_addr_q[1:2];
  logic [SM_ADDR_W-1:0] dir_addr_q;
  logic [SM_DATA_W-1:0] bus_word_q[1:6];
  logic [SM_DATA_W-1:0] dir_word_q[1:4];
  logic [SM_SIG_W-1:0] model_sig;

  // a read counts only once it has reached the pins
  wire bus_pins = bus_q[2] && test_mode && !core_block;
  wire dir_pins = dir_q[1] && (test_mode || transparent) && !core_block;
  wire bus_step = bus_q[6];
  wire dir_step = dsig_q[4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_q     <= '0;
      dir_q     <= '0;
      dsig_q    <= '0;
      model_sig <= SM_SIG_INIT;
    end else begin
      bus_q     <= {bus_q[5:3], bus_pins, bus_q[1] && sel && test_mode, bus_read};
      dir_q     <= {dir_q[3:1], dir_take};
      dsig_q    <= {dsig_q[3:2], dsig_q[1] && dir_pins, dir_sig};
      if (sig_init) model_sig <= SM_SIG_INIT;
      else if (bus_step) model_sig <= crc_word(model_sig, bus_word_q[6]);
      else if (dir_step) model_sig <= crc_word(model_sig, dir_word_q[4]);
    end
  end

  always_ff @(posedge clk) begin
    bus_addr_q[1] <= bus_addr;
    bus_addr_q[2] <= bus_addr_q[1];
    dir_addr_q    <= dir_addr;
    for (int k = 1; k < 6; k++) begin
      bus_word_q[k+1] <= (k == 2 + RD_LAT) ? (mem_rdata & MASK) : bus_word_q[k];
    end
    for (int k = 1; k < 4; k++) begin
      dir_word_q[k+1] <= (k == 1 + RD_LAT) ? (mem_rdata & MASK) : dir_word_q[k];
    end
  end

  // issued direct reads, for their data
  logic [4:2] dir_issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dir_issued_q <= '0;
    else dir_issued_q <= {dir_issued_q[3:2], dir_pins};
  end

  // functional read valid on por_n
  logic [2:1] func_q;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) func_q <= '0;
    else func_q <= {func_q[1], func_take};
  end

  // ==========================================================================
  // Mission mode
  // ==========================================================================
  // One expression with no reset term, the form that the formal harness
  // proves. In mission mode the macro sees only the functional read taken
  // in the cycle, at its address.
  property p_no_test_read_in_mission;
    @(posedge clk) !(mem_en && !test_mode && !transparent &&
                     !(func_req && func_ready && (mem_addr == func_addr)));
  endproperty
  a_no_test_read_in_mission :
  assert property (p_no_test_read_in_mission)
  else $error("ROM %0d: read of %0d at the macro in mission mode", ROM, mem_addr);

  a_block_pins :
  assert property (@(posedge clk) core_block |-> !mem_en);

  // ==========================================================================
  // Port readiness
  // ==========================================================================
  a_func_ready_mode :
  assert property (@(posedge clk) disable iff (!por_n)
    func_ready |-> !test_mode && !core_block && rst_n);

  a_func_ready_register :
  assert property (@(posedge clk) disable iff (!rst_n) bus_q[2] || dir_q[1] |-> !func_ready);

  a_dir_ready_mode :
  assert property (@(posedge clk) disable iff (!por_n)
    dir_ready |-> (test_mode || transparent) && !core_block && rst_n);

  a_dir_no_meeting :
  assert property (@(posedge clk) disable iff (!rst_n) !(dir_take && bus_q[1] && sel && test_mode));

  a_dir_not_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) dir_take |=> !dir_take);

  // A functional request waits at most one cycle for the engine.
  wire shared_open = transparent && !test_mode && live && !core_block && rst_n;

  a_func_wait_one :
  assert property (@(posedge clk)
    shared_open && func_req && !func_ready |=> !shared_open || func_ready)
  else $error("ROM %0d: functional request not ready for two cycles in transparent mode", ROM);

  // ==========================================================================
  // Pins and read returns
  // ==========================================================================
  a_bus_read_pins :
  assert property (@(posedge clk) disable iff (!rst_n)
    bus_pins |-> mem_en && mem_addr == bus_addr_q[2])
  else $error("ROM %0d: bus read of %0d missing at the pins", ROM, bus_addr_q[2]);

  a_dir_read_pins :
  assert property (@(posedge clk) disable iff (!rst_n)
    dir_pins |-> mem_en && mem_addr == dir_addr_q)
  else $error("ROM %0d: direct read of %0d missing at the pins", ROM, dir_addr_q);

  a_func_read_pins :
  assert property (@(posedge clk) func_take && !core_block |-> mem_en && mem_addr == func_addr);

  a_func_rvalid :
  assert property (@(posedge clk) disable iff (!por_n) func_rvalid == func_q[RD_LAT]);

  a_func_rdata :
  assert property (@(posedge clk) disable iff (!por_n)
    func_rvalid |-> func_rdata == (mem_rdata & MASK));

  a_dir_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) dir_rvalid == dir_q[4]);

  a_dir_rdata :
  assert property (@(posedge clk) disable iff (!rst_n)
    dir_rvalid && dir_issued_q[4] |-> dir_rdata == dir_word_q[4])
  else $error("ROM %0d: direct read data %h, macro gave %h", ROM, dir_rdata, dir_word_q[4]);

  // ==========================================================================
  // Signature
  // ==========================================================================
  // The reset net can start low without an edge in two-state runs, so the
  // reset branch first acts at the first clock edge. Check from the next one.
  a_sig_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> sig == SM_SIG_INIT);

  a_sig_changes :
  assert property (@(posedge clk) disable iff (!rst_n)
    sig != $past(sig) |-> $past(sig_init || bus_step || dir_step))
  else $error("ROM %0d: S changed without an init or a test read", ROM);

  a_sig_model :
  assert property (@(posedge clk) disable iff (!rst_n) sig == model_sig)
  else $error("ROM %0d: S is %h, bit-serial model %h", ROM, sig, model_sig);

  a_sig_entries_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(bus_step && dir_step));

  a_done_after_cmp :
  assert property (@(posedge clk) disable iff (!rst_n) sig_cmp |=> sig_done);

  a_done_only_after_cmp :
  assert property (@(posedge clk) disable iff (!rst_n) sig_done |-> $past(sig_cmp));

  a_done_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    sig_cmp |=> sig_result == $past(sig) && sig_fail == ($past(sig) != $past(sig_expected)));

  a_fail_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) sig_fail |-> sig_done);

  c_bus_step :
  cover property (@(posedge clk) disable iff (!rst_n) bus_step);

  c_dir_step :
  cover property (@(posedge clk) disable iff (!rst_n) dir_step);

  c_func_waits :
  cover property (@(posedge clk) shared_open && func_req && !func_ready);

  c_sig_fail :
  cover property (@(posedge clk) disable iff (!rst_n) sig_fail);

endmodule

bind sm_rom_collar sm_rom_collar_chk #(
    .ROM(ROM)
) u_rom_collar_chk (
    .clk         (clk),
    .por_n       (por_n),
    .rst_n       (rst_n),
    .core_block  (core_block),
    .sel         (sel),
    .test_mode   (test_mode),
    .transparent (transparent),
    .bus_valid   (bus_valid),
    .bus_op      (bus_op),
    .bus_addr    (bus_addr),
    .func_req    (func_req),
    .func_addr   (func_addr),
    .func_ready  (func_ready),
    .func_rvalid (func_rvalid),
    .func_rdata  (func_rdata),
    .mem_en      (mem_en),
    .mem_addr    (mem_addr),
    .mem_rdata   (mem_rdata),
    .dir_req     (dir_req),
    .dir_op      (dir_op),
    .dir_addr    (dir_addr),
    .dir_ready   (dir_ready),
    .dir_rvalid  (dir_rvalid),
    .dir_rdata   (dir_rdata),
    .sig_init    (sig_init),
    .sig_cmp     (sig_cmp),
    .sig_expected(sig_expected),
    .sig_done    (sig_done),
    .sig_fail    (sig_fail),
    .sig_result  (sig_result),
    .live        (rc_live_q),
    .sig         (rc_sig)
);
