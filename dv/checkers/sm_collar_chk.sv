// ============================================================================
// sm_collar_chk.sv : bound assertions for the memory collar
// ============================================================================
module sm_collar_chk (
    clk,
    por_n,
    rst_n,
    core_block,
    sel,
    test_mode,
    transparent,
    bus_valid,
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
    mem_b_en,
    mem_b_we,
    mem_b_addr,
    mem_b_wdata,
    mem_b_wmask,
    dir_req,
    dir_op,
    dir_port,
    dir_addr,
    dir_wdata,
    dir_be,
    dir_ready,
    dir_rvalid,
    fail_valid,
    bira_valid,
    fq_valid,
    fq_pop,
    fq_flush,
    fq_hiwater,
    fq_push,
    fq_level,
    rep_col_valid,
    rep_col_bit,
    rep_loading,
    live,
    eng_en,
    eng_dir,
    eng_op,
    eng_port,
    eng_addr,
    rec_pending,
    rec_serving,
    rec_fix,
    rec_addr,
    spare_a_match,
    spare_b_match,
    enc_path,
    rep_raw,
    func_corr,
    func_uncorr,
    func_b_corr,
    func_b_uncorr,
    ecc_partial,
    dir_corr,
    dir_uncorr,
    ecc_enc_fail,
    part_a,
    part_b,
    rword_a,
    rword_b,
    merge_a,
    merge_b,
    keep_a,
    keep_b,
    eng_we,
    eng_wdata,
    code_a,
    code_b
);

  parameter SLOT = 0;

  // verilog_format: off
`include "sm_defs.vh"
`include "sm_config.vh"
`include "sm_ecc.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input logic                      clk;
  input logic                      por_n;
  input logic                      rst_n;
  input logic                      core_block;
  input logic                      sel;
  input logic                      test_mode;
  input logic                      transparent;
  input logic                      bus_valid;
  input logic                      func_req;
  input logic                      func_we;
  input logic [SM_ADDR_W-1:0]      func_addr;
  input logic [SM_DATA_W-1:0]      func_wdata;
  input logic [SM_BE_W-1:0]        func_be;
  input logic                      func_ready;
  input logic                      func_rvalid;
  input logic [SM_DATA_W-1:0]      func_rdata;
  input logic                      func_b_req;
  input logic                      func_b_we;
  input logic [SM_ADDR_W-1:0]      func_b_addr;
  input logic [SM_DATA_W-1:0]      func_b_wdata;
  input logic [SM_BE_W-1:0]        func_b_be;
  input logic                      func_b_ready;
  input logic                      func_b_rvalid;
  input logic [SM_DATA_W-1:0]      func_b_rdata;
  input logic                      mem_en;
  input logic                      mem_we;
  input logic [SM_ADDR_W-1:0]      mem_addr;
  input logic [SM_PHYS_W-1:0]      mem_wdata;
  input logic [SM_PHYS_W-1:0]      mem_wmask;
  input logic                      mem_b_en;
  input logic                      mem_b_we;
  input logic [SM_ADDR_W-1:0]      mem_b_addr;
  input logic [SM_PHYS_W-1:0]      mem_b_wdata;
  input logic [SM_PHYS_W-1:0]      mem_b_wmask;
  input logic                      dir_req;
  input logic [SM_DOP_W-1:0]       dir_op;
  input logic                      dir_port;
  input logic [SM_ADDR_W-1:0]      dir_addr;
  input logic [SM_DATA_W-1:0]      dir_wdata;
  input logic [SM_BE_W-1:0]        dir_be;
  input logic                      dir_ready;
  input logic                      dir_rvalid;
  input logic                      fail_valid;
  input logic                      bira_valid;
  input logic                      fq_valid;
  input logic                      fq_pop;
  input logic                      fq_flush;
  input logic                      fq_hiwater;
  input logic                      fq_push;
  input logic [SM_FQ_LVL_W-1:0]    fq_level;
  input logic                      rep_col_valid;
  input logic [SM_BIT_W-1:0]       rep_col_bit;
  input logic                      rep_loading;

  // internal state, read through the bind
  input logic                      live;
  input logic                      eng_en;
  input logic                      eng_dir;
  input logic [SM_DOP_W-1:0]       eng_op;
  input logic                      eng_port;
  input logic [SM_ADDR_W-1:0]      eng_addr;
  input logic                      rec_pending;
  input logic                      rec_serving;
  input logic                      rec_fix;
  input logic [SM_ADDR_W-1:0]      rec_addr;
  input logic [SM_SPARE_WORDS-1:0] spare_a_match;
  input logic [SM_SPARE_WORDS-1:0] spare_b_match;

  // SECDED ports and internal state
  input logic                      enc_path;
  input logic                      rep_raw;
  input logic                      func_corr;
  input logic                      func_uncorr;
  input logic                      func_b_corr;
  input logic                      func_b_uncorr;
  input logic                      ecc_partial;
  input logic                      dir_corr;
  input logic                      dir_uncorr;
  input logic                      ecc_enc_fail;
  input logic                      part_a;
  input logic                      part_b;
  input logic [SM_DATA_W-1:0]      rword_a;
  input logic [SM_DATA_W-1:0]      rword_b;
  input logic                      merge_a;
  input logic                      merge_b;
  input logic                      keep_a;
  input logic                      keep_b;
  input logic                      eng_we;
  input logic [SM_PHYS_W-1:0]      eng_wdata;
  input logic [SM_DATA_W-1:0]      code_a;
  input logic [SM_DATA_W-1:0]      code_b;
  // verilog_format: on

  localparam WIDTH = sm_cfg_width(SLOT);
  localparam TWO_PORT = sm_cfg_two_port(SLOT);
  localparam RD_LAT = sm_cfg_rd_lat(SLOT);
  localparam ECC = sm_cfg_ecc(SLOT);
  localparam FUNC_LAT = RD_LAT + ((ECC != 0) ? 1 : 0);
  localparam DATA_BITS = sm_cfg_data_bits(SLOT);
  localparam LANES = (DATA_BITS + 7) / 8;
  localparam logic [SM_ECC_TABLE_W-1:0] COLUMNS = sm_ecc_columns(WIDTH);

  // engine operation at each port's pins in this cycle
  wire eng_a = eng_en && eng_dir && !test_mode && !eng_port && !core_block;
  wire eng_b = eng_en && eng_dir && !test_mode && eng_port && !core_block;

  // ==========================================================================
  // Mode isolation
  // ==========================================================================
  // Each written as one expression with no reset term, so that the same
  // property can be proved formally. Mission mode is neither test mode nor
  // transparent mode, nor a restore owed after a core reset.
  property p_no_test_write_in_mission;
    @(posedge clk) !(mem_en && mem_we && !test_mode && !transparent && !rec_fix &&
                     !(func_req && func_ready && func_we && (mem_addr == func_addr)));
  endproperty
  a_no_test_write_in_mission :
  assert property (p_no_test_write_in_mission);

  property p_no_test_write_in_mission_b;
    @(posedge clk) !(mem_b_en && mem_b_we && !test_mode && !transparent && !rec_fix &&
                     !(func_b_req && func_b_ready && func_b_we && (mem_b_addr == func_b_addr)));
  endproperty
  a_no_test_write_in_mission_b :
  assert property (p_no_test_write_in_mission_b);

  // The physical bit left out by the steering is the repaired column, or
  // the spare column without one. A functional write never sets it.
  wire [SM_BIT_W-1:0] cut = rep_col_valid ? rep_col_bit : SM_BIT_W'(WIDTH);

  a_mission_cut_untouched :
  assert property (@(posedge clk) !(mem_en && mem_we && !test_mode && mem_wmask[cut]));

  a_mission_cut_untouched_b :
  assert property (@(posedge clk) !(mem_b_en && mem_b_we && !test_mode && mem_b_wmask[cut]));

  a_block_pins :
  assert property (@(posedge clk) core_block |-> !mem_en && !mem_we && !mem_b_en && !mem_b_we);

  // The state behind these sits on por_n, which also guards them, so a
  // random start state is not checked before its first reset.
  a_func_ready_mode :
  assert property (
    @(posedge clk) disable iff (!por_n)
    func_ready |-> !test_mode && !core_block && rst_n && !rep_loading && !rec_fix);

  a_func_b_ready_mode :
  assert property (
    @(posedge clk) disable iff (!por_n) func_b_ready |->
      (TWO_PORT != 0) && !test_mode && !core_block && rst_n && !rep_loading && !rec_fix);

  a_dir_ready_mode :
  assert property (
    @(posedge clk) disable iff (!por_n)
    dir_ready |-> (test_mode && !sel || transparent) && !core_block && rst_n);

  // ==========================================================================
  // Port share in transparent mode
  // ==========================================================================
  a_engine_not_back_to_back :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    dir_req && dir_ready && !test_mode |=> !(dir_req && dir_ready));

  a_engine_port_not_ready :
  assert property (@(posedge clk) !(eng_a && func_ready) && !(eng_b && func_b_ready));

  // A functional request waits at most one extra cycle for the engine.
  wire shared_open = transparent && !test_mode && !rep_loading && !rec_fix && live &&
                     !core_block && rst_n;

  a_func_wait_one :
  assert property (
    @(posedge clk) shared_open && func_req && !func_ready |=> !shared_open || func_ready);

  a_func_b_wait_one :
  assert property (
    @(posedge clk) (TWO_PORT != 0) && shared_open && func_b_req && !func_b_ready |=>
      !shared_open || func_b_ready);

  // ==========================================================================
  // Word in flight
  // ==========================================================================
  // While the record stands for the word, no functional write reaches the
  // array at its address, only the engine's own complement and restore.
  property p_flight_no_func_write;
    @(posedge clk) !(rec_serving && mem_en && mem_we && (mem_addr == rec_addr) && !eng_a);
  endproperty
  a_flight_no_func_write :
  assert property (p_flight_no_func_write);

  property p_flight_no_func_write_b;
    @(posedge clk) !(rec_serving && mem_b_en && mem_b_we && (mem_b_addr == rec_addr) && !eng_b);
  endproperty
  a_flight_no_func_write_b :
  assert property (p_flight_no_func_write_b);

  // After a core reset that caught a returned value in the record both ports
  // stay not ready until the collar has written the saved value.
  a_fix_holds_ports :
  assert property (@(posedge clk) disable iff (!por_n) rec_fix |-> !func_ready && !func_b_ready);

  a_fix_is_pending :
  assert property (@(posedge clk) disable iff (!por_n) rec_fix |-> rec_pending);

  // Engine operations reach the pins in word order on either port. The
  // record is free when an ARM arrives, so the RESTORE of the last word has
  // already been at the pins, and CPL and CHECK find v returned.
  logic [SM_DOP_W-1:0] pin_next_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_next_op <= SM_DOP_ARM;
    end else if (eng_a || eng_b) begin
      pin_next_op <= (eng_op == SM_DOP_RESTORE) ? SM_DOP_ARM : eng_op + 1'b1;
    end
  end

  a_pin_order :
  assert property (@(posedge clk) disable iff (!rst_n) (eng_a || eng_b) |-> eng_op == pin_next_op)
  else $error("collar %0d engine op %0d at the pins, expected %0d", SLOT, eng_op, pin_next_op);

  a_pin_arm_record_free :
  assert property (@(posedge clk) disable iff (!por_n)
    (eng_a || eng_b) && eng_op == SM_DOP_ARM |-> !rec_pending);

  a_pin_word_served :
  assert property (@(posedge clk) disable iff (!por_n)
    (eng_a || eng_b) && (eng_op == SM_DOP_CPL || eng_op == SM_DOP_CHECK || eng_op == SM_DOP_RESTORE)
      |-> rec_serving && eng_addr == rec_addr);

  c_pin_arm_after_restore :
  cover property (@(posedge clk) disable iff (!rst_n)
    (eng_a || eng_b) && eng_op == SM_DOP_RESTORE ##2 (eng_a || eng_b) && eng_op == SM_DOP_ARM);

  c_pin_arm_other_port :
  cover property (@(posedge clk) disable iff (!rst_n)
    eng_a && eng_op == SM_DOP_RESTORE ##2 eng_b && eng_op == SM_DOP_ARM);

  // Saved value rebuilt from the ports alone: v as the port returns it, the
  // functional writes of the read window laid over it, and the writes merged
  // up to the restore. The restore must write exactly that word.
  // A functional write as the array takes it: on an ECC slot the codeword of
  // the data under a whole-word mask, or no bit at all unless every data lane
  // is set.
  function automatic logic [SM_DATA_W-1:0] code_of(logic [SM_DATA_W-1:0] data);
    logic [SM_DATA_W-1:0]        w;
    logic [SM_ECC_CHECK_MAX-1:0] check;
    w     = '0;
    check = '0;
    for (int j = 0; j < DATA_BITS; j++) begin
      w[j] = data[j];
      if (data[j]) check ^= COLUMNS[SM_ECC_COL_W*j+:SM_ECC_CHECK_MAX];
    end
    for (int i = 0; i < WIDTH - DATA_BITS; i++) w[DATA_BITS+i] = check[i];
    return w;
  endfunction

  function automatic bit lanes_whole(logic [SM_BE_W-1:0] be);
    return &be[LANES-1:0];
  endfunction

  function automatic bit lanes_partial(logic [SM_BE_W-1:0] be);
    return !(&be[LANES-1:0]) && (|be[LANES-1:0]);
  endfunction

  function automatic logic [SM_DATA_W-1:0] byte_bits(logic [SM_BE_W-1:0] be);
    logic [SM_DATA_W-1:0] m;
    for (int i = 0; i < SM_DATA_W; i++)
      m[i] = ((ECC != 0) ? lanes_whole(be) : be[i/8]) && (i < WIDTH);
    return m;
  endfunction

  function automatic logic [SM_DATA_W-1:0] func_word(logic [SM_DATA_W-1:0] wdata);
    return (ECC != 0) ? code_of(wdata) : wdata;
  endfunction

  function automatic logic [SM_PHYS_W-1:0] place(logic [SM_DATA_W-1:0] v);
    logic [SM_PHYS_W-1:0] p;
    p = '0;
    for (int i = 0; i < WIDTH; i++) p[(i < cut) ? i : i + 1] = v[i];
    return p;
  endfunction

  logic                 ck_armed;
  logic                 ck_have;
  logic                 ck_port;
  int                   ck_age;
  logic [SM_ADDR_W-1:0] ck_addr;
  logic [SM_DATA_W-1:0] ck_data;
  logic [SM_DATA_W-1:0] ck_mask;

  wire                  take_a = func_req && func_ready;
  wire                  take_b = func_b_req && func_b_ready;

  always @(posedge clk or negedge por_n) begin
    logic [SM_ADDR_W-1:0] word;
    logic [SM_DATA_W-1:0] saved;
    logic [SM_DATA_W-1:0] v;
    if (!por_n) begin
      ck_armed <= 1'b0;
      ck_have  <= 1'b0;
    end else if (core_block) begin
      // A record whose value has returned holds merged writes that never
      // reached the array, so the macro block must keep it.
      a_keep_returned :
      assert (!(ck_armed && ck_have) || rec_pending)
      else $error("collar %0d dropped the record of %0d across a core reset after its value returned",
                  SLOT, ck_addr);
      ck_armed <= ck_armed && rec_pending;
    end else if (rec_fix && ck_armed) begin
      // the collar's own restore, in the first unblocked cycle
      a_fix_value :
      assert (mem_en && mem_we && mem_addr == ck_addr && mem_wmask == place('1) &&
              (mem_wdata & mem_wmask) == place(ck_data))
      else $error("collar %0d restore of %0d after a core reset wrote %h under %h, saved value %h",
                  SLOT, ck_addr, mem_wdata, mem_wmask, place(ck_data));
      ck_armed <= 1'b0;
    end else begin
      word  = (eng_a || eng_b) && eng_op == SM_DOP_ARM ? eng_addr : ck_addr;
      saved = ck_data;
      if (ck_armed && !ck_have && ck_age == RD_LAT) begin
        v     = ck_port ? rword_b : rword_a;
        saved = (v & ~ck_mask) | (ck_data & ck_mask);
      end
      if (take_a && func_we && func_addr == word)
        saved = (saved & ~byte_bits(func_be)) | (func_word(func_wdata) & byte_bits(func_be));
      if (take_b && func_b_we && func_b_addr == word)
        saved = (saved & ~byte_bits(func_b_be)) | (func_word(func_b_wdata) & byte_bits(func_b_be));

      if ((eng_a || eng_b) && eng_op == SM_DOP_ARM) begin
        ck_armed <= 1'b1;
        ck_have  <= 1'b0;
        ck_port  <= eng_b;
        ck_age   <= 1;
        ck_addr  <= eng_addr;
        ck_data  <= saved & ((take_a && func_we && func_addr == word ? byte_bits(func_be) : '0) |
                             (take_b && func_b_we && func_b_addr == word ? byte_bits(func_b_be) : '0));
        ck_mask  <= (take_a && func_we && func_addr == word ? byte_bits(func_be) : '0) |
                    (take_b && func_b_we && func_b_addr == word ? byte_bits(func_b_be) : '0);
      end else if (ck_armed && !ck_have && ck_age < RD_LAT) begin
        ck_age  <= ck_age + 1;
        ck_data <= saved;
        ck_mask <= ck_mask | (take_a && func_we && func_addr == word ? byte_bits(func_be) : '0) |
                   (take_b && func_b_we && func_b_addr == word ? byte_bits(func_b_be) : '0);
      end else if (ck_armed) begin
        ck_have <= 1'b1;
        ck_data <= saved;
        if ((eng_a || eng_b) && eng_op == SM_DOP_RESTORE) begin
          ck_armed <= 1'b0;
          if (eng_a)
            a_restore_value :
            assert ((mem_wdata & mem_wmask) == place(saved) && mem_wmask == place('1) &&
                    mem_addr == ck_addr)
            else $error("collar %0d restore of %0d wrote %h under %h, saved value %h", SLOT,
                        ck_addr, mem_wdata, mem_wmask, place(saved));
          else
            a_restore_value_b :
            assert ((mem_b_wdata & mem_b_wmask) == place(saved) && mem_b_wmask == place('1) &&
                    mem_b_addr == ck_addr)
            else $error("collar %0d restore of %0d wrote %h under %h on port B, saved value %h",
                        SLOT, ck_addr, mem_b_wdata, mem_b_wmask, place(saved));
        end
      end
    end
  end

  // Once v has returned, functional writes of the word are merged into the
  // record and kept off the array. After such a write the array no longer
  // holds the mission value, so a core reset must keep the record for the
  // collar's own restore.
  logic ck_merged;

  wire  ck_serving = ck_armed && (ck_have || ck_age == RD_LAT);
  wire  ck_hit     = (take_a && func_we && func_addr == ck_addr && !part_a) ||
                     (take_b && func_b_we && func_b_addr == ck_addr && !part_b);

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      ck_merged <= 1'b0;
    end else if (core_block) begin
      ck_merged <= ck_merged && rec_pending;
    end else if (((eng_a || eng_b) && eng_op == SM_DOP_ARM) || !ck_armed) begin
      ck_merged <= 1'b0;
    end else if (ck_serving && ck_hit) begin
      ck_merged <= 1'b1;
    end
  end

  a_flight_kept_over_reset :
  assert property (@(posedge clk) disable iff (!por_n)
    ck_armed && ck_merged && core_block |=> rec_pending && rec_fix)
  else $error("collar %0d dropped the word in flight at %0d across a core reset", SLOT, ck_addr);

  // ==========================================================================
  // Mission writes as steered
  // ==========================================================================
  // Every macro write in mission mode is the functional write of the cycle on
  // that port, with its data and mask placed by the column steering.
  wire mission = !test_mode && !transparent && !rec_fix;

  a_mission_write_a :
  assert property (@(posedge clk)
    !(mission && mem_en && mem_we) ||
    (take_a && func_we && (mem_addr == func_addr) && (mem_wdata == place(func_word(func_wdata))) &&
     (mem_wmask == place(byte_bits(func_be)))))
  else $error("collar %0d wrote %h under %h at %0d in mission mode", SLOT, mem_wdata, mem_wmask, mem_addr);

  a_mission_write_b :
  assert property (@(posedge clk)
    !(mission && mem_b_en && mem_b_we) ||
    (take_b && func_b_we && (mem_b_addr == func_b_addr) &&
     (mem_b_wdata == place(func_word(func_b_wdata))) && (mem_b_wmask == place(byte_bits(func_b_be)))))
  else $error("collar %0d wrote %h under %h at %0d on port B in mission mode", SLOT, mem_b_wdata,
              mem_b_wmask, mem_b_addr);

  // ==========================================================================
  // Spare words
  // ==========================================================================
  a_spare_onehot :
  assert property (
    @(posedge clk) disable iff (!por_n) $onehot0(spare_a_match) && $onehot0(spare_b_match));

  // ==========================================================================
  // Direct-access handshake
  // ==========================================================================
  a_dir_req_held :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    dir_req && !dir_ready |=> dir_req && $stable(dir_op) && $stable(dir_port) &&
                              $stable(dir_addr) && $stable(dir_wdata) && $stable(dir_be));

  a_dir_rvalid_latency :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    dir_req && dir_ready |-> ##SM_DIR_LAT dir_rvalid);

  a_dir_rvalid_cause :
  assert property (@(posedge clk) disable iff (!rst_n) dir_rvalid |-> $past(
      dir_req && dir_ready, SM_DIR_LAT
  ));

  // ==========================================================================
  // Functional read latency
  // ==========================================================================
  // Only por_n drops a taken read. A read taken just before a core reset
  // returns its valid on time, also inside the reset. An ECC slot adds its
  // read register to the macro latency.
  a_func_rvalid_latency :
  assert property (
    @(posedge clk) disable iff (!por_n)
    func_req && func_ready && !func_we |-> ##FUNC_LAT func_rvalid);

  a_func_rvalid_cause :
  assert property (@(posedge clk) disable iff (!por_n) func_rvalid |-> $past(
      func_req && func_ready && !func_we, FUNC_LAT
  ));

  generate
    if (TWO_PORT != 0) begin : g_two_port
      a_func_b_rvalid_latency :
      assert property (
        @(posedge clk) disable iff (!por_n)
        func_b_req && func_b_ready && !func_b_we |-> ##FUNC_LAT func_b_rvalid);
      a_func_b_rvalid_cause :
      assert property (@(posedge clk) disable iff (!por_n) func_b_rvalid |-> $past(
          func_b_req && func_b_ready && !func_b_we, FUNC_LAT
      ));
      c_flight_write_b :
      cover property (@(posedge clk) rec_pending && take_b && func_b_we && func_b_addr == rec_addr);
    end else begin : g_single_port
      a_no_port_b :
      assert property (
        @(posedge clk) !func_b_ready && !func_b_rvalid && !mem_b_en && !mem_b_we);
    end
  endgenerate

  // ==========================================================================
  // Corner cases
  // ==========================================================================
  // functional write to the word in flight while its record is live
  c_flight_write_a :
  cover property (@(posedge clk) rec_pending && take_a && func_we && func_addr == rec_addr);

  // read valid given inside a core reset
  c_func_rvalid_in_reset :
  cover property (@(posedge clk) !rst_n && (func_rvalid || func_b_rvalid));

  // ==========================================================================
  // Compare latency
  // ==========================================================================
  a_fail_cause :
  assert property (@(posedge clk) disable iff (!rst_n) fail_valid |-> $past(
      bus_valid && sel && test_mode, SM_CMP_LAT
  ));

  // An encoder-path fail goes to the fail queue and never to the analyzer.
  a_bira_with_fail :
  assert property (@(posedge clk) disable iff (!rst_n) bira_valid == (fail_valid && !ecc_enc_fail));

  property p_no_bira_on_enc_fail;
    @(posedge clk) !(bira_valid && ecc_enc_fail);
  endproperty
  a_no_bira_on_enc_fail :
  assert property (p_no_bira_on_enc_fail);

  a_enc_fail_is_fail :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_enc_fail |-> fail_valid && (ECC != 0));

  // ==========================================================================
  // Fail queue
  // ==========================================================================
  a_fq_no_overflow :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    !(fq_push && !fq_flush && !fq_pop && (fq_level == SM_FQ_DEPTH)));

  // the queue drops a push that meets it full, so none may
  a_fq_push_room :
  assert property (
    @(posedge clk) disable iff (!rst_n) fq_push && !fq_flush |-> fq_level < SM_FQ_DEPTH);

  a_fq_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fq_pop |-> fq_valid);

  a_fq_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fq_level <= SM_FQ_DEPTH);

  a_fq_valid_level :
  assert property (@(posedge clk) disable iff (!rst_n) fq_valid == (fq_level != 0));

  a_fq_hiwater_level :
  assert property (@(posedge clk) disable iff (!rst_n) fq_hiwater == (fq_level >= SM_FQ_HIWATER));

  // ==========================================================================
  // SECDED
  // ==========================================================================
  // A slot without ECC keeps every new output at 0.
  property p_plain_slot_quiet;
    @(posedge clk) (ECC != 0) || !(func_corr || func_uncorr || func_b_corr || func_b_uncorr ||
                                   ecc_partial || dir_corr || dir_uncorr || ecc_enc_fail);
  endproperty
  a_plain_slot_quiet :
  assert property (p_plain_slot_quiet);

  // Flags only with their valid, and never both at once
  property p_flags_with_rvalid;
    @(posedge clk) !((func_corr || func_uncorr) && !func_rvalid) &&
                   !((func_b_corr || func_b_uncorr) && !func_b_rvalid) &&
                   !((dir_corr || dir_uncorr) && !dir_rvalid);
  endproperty
  a_flags_with_rvalid :
  assert property (p_flags_with_rvalid);

  property p_flags_exclusive;
    @(posedge clk) !(func_corr && func_uncorr) && !(func_b_corr && func_b_uncorr) &&
                   !(dir_corr && dir_uncorr);
  endproperty
  a_flags_exclusive :
  assert property (p_flags_exclusive);

  // The read in its valid cycle is the decode of the codeword that returned
  // one cycle earlier (macro word, spare register or record), flags included.
  function automatic logic [SM_DATA_W+1:0] decode(logic [SM_DATA_W-1:0] w);
    logic [SM_DATA_W-1:0]        recoded;
    logic [SM_ECC_CHECK_MAX-1:0] syn;
    logic [SM_DATA_W-1:0]        data;
    logic                        hit;
    logic                        corr;
    recoded = code_of(w);
    syn     = '0;
    data    = '0;
    for (int i = 0; i < WIDTH - DATA_BITS; i++) syn[i] = recoded[DATA_BITS+i] ^ w[DATA_BITS+i];
    corr = $onehot(syn);
    for (int j = 0; j < DATA_BITS; j++) begin
      hit     = syn == COLUMNS[SM_ECC_COL_W*j+:SM_ECC_CHECK_MAX];
      data[j] = w[j] ^ hit;
      corr    = corr || hit;
    end
    return {(syn != '0) && !corr, corr, data};
  endfunction

  generate
    if (ECC != 0) begin : g_ecc_return
      a_ecc_return_a :
      assert property (@(posedge clk) disable iff (!por_n)
        func_rvalid |-> {func_uncorr, func_corr, func_rdata} == decode($past(code_a)))
      else $error("collar %0d port A read returned %b %b %h, expected the decode of %h", SLOT,
                  func_uncorr, func_corr, func_rdata, $past(code_a));

      a_ecc_return_b :
      assert property (@(posedge clk) disable iff (!por_n)
        func_b_rvalid |-> {func_b_uncorr, func_b_corr, func_b_rdata} == decode($past(code_b)))
      else $error("collar %0d port B read returned %b %b %h, expected the decode of %h", SLOT,
                  func_b_uncorr, func_b_corr, func_b_rdata, $past(code_b));
    end
  endgenerate

  // A partial write is the functional write of its cycle with some but not
  // every data lane, and it is refused whole: no macro cycle on its port,
  // so no spare register is addressed, and nothing merged or kept in the
  // record.
  a_partial_detect :
  assert property (@(posedge clk)
    (part_a == ((ECC != 0) && take_a && func_we && lanes_partial(func_be))) &&
    (part_b == ((ECC != 0) && take_b && func_b_we && lanes_partial(func_b_be))) &&
    (ecc_partial == (part_a || part_b)));

  property p_partial_refused_a;
    @(posedge clk) !(part_a && (mem_en || mem_we || (spare_a_match != '0) || merge_a || keep_a));
  endproperty
  a_partial_refused_a :
  assert property (p_partial_refused_a);

  property p_partial_refused_b;
    @(posedge clk) !(part_b && (mem_b_en || mem_b_we || (spare_b_match != '0) || merge_b || keep_b));
  endproperty
  a_partial_refused_b :
  assert property (p_partial_refused_b);

  // Encoder-path March write: the background's data bits encoded, steered
  // through the repair, or unsteered with the raw spare-column bit under
  // RAW. The pins are checked against the encoding of the registered test
  // data, which the port's own encoder has just produced.
  wire enc_write = (ECC != 0) && enc_path && test_mode && eng_en && eng_we && !eng_dir &&
                   !core_block;

  function automatic logic [SM_PHYS_W-1:0] enc_word(logic [SM_PHYS_W-1:0] pattern);
    logic [SM_PHYS_W-1:0] w;
    w = {1'b0, code_of(pattern[SM_DATA_W-1:0])};
    if (rep_raw) w[WIDTH] = pattern[WIDTH];
    else w = place(code_of(pattern[SM_DATA_W-1:0]));
    return w;
  endfunction

  function automatic logic [SM_PHYS_W-1:0] enc_mask();
    logic [SM_PHYS_W-1:0] m;
    m = '0;
    for (int b = 0; b <= WIDTH; b++) m[b] = 1'b1;
    return rep_raw ? m : place('1);
  endfunction

  property p_enc_write_a;
    @(posedge clk) !(enc_write && !eng_port) ||
                   (mem_en && mem_we && mem_addr == eng_addr && mem_wdata == enc_word(eng_wdata) &&
                    mem_wmask == enc_mask());
  endproperty
  a_enc_write_a :
  assert property (p_enc_write_a)
  else $error("collar %0d encoder-path write on port A: %h under %h, expected %h under %h", SLOT,
              mem_wdata, mem_wmask, enc_word(eng_wdata), enc_mask());

  property p_enc_write_b;
    @(posedge clk) !(enc_write && eng_port) ||
                   (mem_b_en && mem_b_we && mem_b_addr == eng_addr &&
                    mem_b_wdata == enc_word(eng_wdata) && mem_b_wmask == enc_mask());
  endproperty
  a_enc_write_b :
  assert property (p_enc_write_b)
  else $error("collar %0d encoder-path write on port B: %h under %h, expected %h under %h", SLOT,
              mem_b_wdata, mem_b_wmask, enc_word(eng_wdata), enc_mask());

  c_partial_flight :
  cover property (@(posedge clk) rec_serving && part_a && func_addr == rec_addr);

  c_enc_fail :
  cover property (@(posedge clk) ecc_enc_fail);

endmodule

bind sm_collar sm_collar_chk #(
    .SLOT(SLOT)
) u_collar_chk (
    .clk          (clk),
    .por_n        (por_n),
    .rst_n        (rst_n),
    .core_block   (core_block),
    .sel          (sel),
    .test_mode    (test_mode),
    .transparent  (transparent),
    .bus_valid    (bus_valid),
    .func_req     (func_req),
    .func_we      (func_we),
    .func_addr    (func_addr),
    .func_wdata   (func_wdata),
    .func_be      (func_be),
    .func_ready   (func_ready),
    .func_rvalid  (func_rvalid),
    .func_rdata   (func_rdata),
    .func_b_req   (func_b_req),
    .func_b_we    (func_b_we),
    .func_b_addr  (func_b_addr),
    .func_b_wdata (func_b_wdata),
    .func_b_be    (func_b_be),
    .func_b_ready (func_b_ready),
    .func_b_rvalid(func_b_rvalid),
    .func_b_rdata (func_b_rdata),
    .mem_en       (mem_en),
    .mem_we       (mem_we),
    .mem_addr     (mem_addr),
    .mem_wdata    (mem_wdata),
    .mem_wmask    (mem_wmask),
    .mem_b_en     (mem_b_en),
    .mem_b_we     (mem_b_we),
    .mem_b_addr   (mem_b_addr),
    .mem_b_wdata  (mem_b_wdata),
    .mem_b_wmask  (mem_b_wmask),
    .dir_req      (dir_req),
    .dir_op       (dir_op),
    .dir_port     (dir_port),
    .dir_addr     (dir_addr),
    .dir_wdata    (dir_wdata),
    .dir_be       (dir_be),
    .dir_ready    (dir_ready),
    .dir_rvalid   (dir_rvalid),
    .fail_valid   (fail_valid),
    .bira_valid   (bira_valid),
    .fq_valid     (fq_valid),
    .fq_pop       (fq_pop),
    .fq_flush     (fq_flush),
    .fq_hiwater   (fq_hiwater),
    .fq_push      (u_test.col_fq_push),
    .fq_level     (u_test.col_fq_level),
    .rep_col_valid(rep_col_valid),
    .rep_col_bit  (rep_col_bit),
    .rep_loading  (rep_loading),
    .live         (col_live_q),
    .eng_en       (u_test.mac_en),
    .eng_dir      (u_test.mac_dir),
    .eng_op       (u_test.mac_op),
    .eng_port     (u_test.mac_port),
    .eng_addr     (u_test.mac_addr),
    .rec_pending  (col_pending),
    .rec_serving  (col_serving),
    .rec_fix      (col_fix),
    .rec_addr     (col_rec_addr),
    .spare_a_match(u_spare.col_a_match),
    .spare_b_match(u_spare.col_b_match),
    .enc_path     (enc_path),
    .rep_raw      (rep_raw),
    .func_corr    (func_corr),
    .func_uncorr  (func_uncorr),
    .func_b_corr  (func_b_corr),
    .func_b_uncorr(func_b_uncorr),
    .ecc_partial  (ecc_partial),
    .dir_corr     (dir_corr),
    .dir_uncorr   (dir_uncorr),
    .ecc_enc_fail (ecc_enc_fail),
    .part_a       (col_func_a_part),
    .part_b       (col_func_b_part),
    .rword_a      (col_log_rdata_a),
    .rword_b      (col_log_rdata_b),
    .merge_a      (col_merge_a),
    .merge_b      (col_merge_b),
    .keep_a       (u_flight.col_a_keep),
    .keep_b       (u_flight.col_b_keep),
    .eng_we       (u_test.mac_we),
    .eng_wdata    (u_test.mac_wdata),
    .code_a       (col_func_a_rword),
    .code_b       (col_func_b_rword)
);
