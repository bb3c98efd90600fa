// ============================================================================
// collar_slot_env.sv : one collar with its macro, traffic and scoreboard
// ============================================================================
module collar_slot_env #(
    parameter int SLOT = 0
) (
    input  logic        clk,
    input  logic        por_n,
    input  logic        rst_n,
    input  logic        core_block,
    input  int          cycle,
    input  logic        sel,
    input  logic        test_mode,
    input  logic [13:0] addr_lo,
    input  logic [13:0] addr_hi,
    input  logic        log_en,
    input  logic        bus_valid,
    input  logic [ 1:0] bus_op,
    input  logic [13:0] bus_addr,
    input  logic        bus_mirror,
    input  logic        bus_complement,
    input  logic [ 2:0] bus_bg_kind,
    input  logic [ 6:0] bus_bg_idx,
    input  logic        bus_pol,
    input  logic        bus_port,
    input  logic [ 5:0] bus_tag,
    input  logic        fq_flush,
    input  int          func_rate,
    input  int          func_bank,
    input  int          func_hot,
    input  int          dir_rate,
    input  int          pop_rate,
    input  logic        repair_on,
    input  logic        raw,
    input  logic        transparent,
    input  logic        eng_on,
    input  logic        enc_path,
    input  logic        col_on,
    input  int          ecc_step,
    output logic        ecc_done,
    output logic        hiwater,
    output logic        dir_busy,
    output int          fq_size
);

  import collar_ref_pkg::*;

  localparam int WORDS = sm_cfg_words(SLOT);
  localparam int WIDTH = sm_cfg_width(SLOT);
  localparam bit TWO_PORT = sm_cfg_two_port(SLOT) != 0;
  localparam int RD_LAT = sm_cfg_rd_lat(SLOT);
  localparam int FUNC_LAT = sm_tb_pkg::slot_func_lat(SLOT);

  geom_t        g;
  logic  [72:0] pmask;
  logic  [71:0] dmask;

  // ==========================================================================
  // Collar and macro
  // ==========================================================================
  logic         func_req;
  logic         func_we;
  logic  [13:0] func_addr;
  logic  [71:0] func_wdata;
  logic  [ 8:0] func_be;
  logic         func_ready;
  logic         func_rvalid;
  logic  [71:0] func_rdata;
  logic         func_corr;
  logic         func_uncorr;
  logic         func_b_req;
  logic         func_b_we;
  logic  [13:0] func_b_addr;
  logic  [71:0] func_b_wdata;
  logic  [ 8:0] func_b_be;
  logic         func_b_ready;
  logic         func_b_rvalid;
  logic  [71:0] func_b_rdata;
  logic         func_b_corr;
  logic         func_b_uncorr;
  logic         ecc_partial;
  logic         mem_en;
  logic         mem_we;
  logic  [13:0] mem_addr;
  logic  [72:0] mem_wdata;
  logic  [72:0] mem_wmask;
  logic  [72:0] mem_rdata;
  logic         mem_b_en;
  logic         mem_b_we;
  logic  [13:0] mem_b_addr;
  logic  [72:0] mem_b_wdata;
  logic  [72:0] mem_b_wmask;
  logic  [72:0] mem_b_rdata;
  logic         dir_req;
  logic         dir_we;
  logic         dir_dec;
  logic  [ 2:0] dir_op;
  logic         dir_port;
  logic  [13:0] dir_addr;
  logic  [71:0] dir_wdata;
  logic  [ 8:0] dir_be;
  logic         dir_ready;
  logic         dir_rvalid;
  logic  [71:0] dir_rdata;
  logic         dir_corr;
  logic         dir_uncorr;
  logic         fail_valid;
  logic         ecc_enc_fail;
  logic         fq_valid;
  logic  [13:0] fq_data;
  logic         fq_pop;
  logic         fq_hiwater;
  logic         bira_valid;
  logic  [13:0] bira_addr;
  logic  [72:0] bira_vec;
  logic  [ 3:0] rep_word_valid;
  logic  [55:0] rep_word_addr;
  logic         rep_col_valid;
  logic  [ 6:0] rep_col_bit;
  logic         rep_raw;
  logic         rep_loading = 1'b0;

  sm_collar #(
      .SLOT(SLOT)
  ) u_dut (
      .clk           (clk),
      .por_n         (por_n),
      .rst_n         (rst_n),
      .core_block    (core_block),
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
      .func_rvalid   (func_rvalid),
      .func_rdata    (func_rdata),
      .func_corr     (func_corr),
      .func_uncorr   (func_uncorr),
      .func_b_req    (func_b_req),
      .func_b_we     (func_b_we),
      .func_b_addr   (func_b_addr),
      .func_b_wdata  (func_b_wdata),
      .func_b_be     (func_b_be),
      .func_b_ready  (func_b_ready),
      .func_b_rvalid (func_b_rvalid),
      .func_b_rdata  (func_b_rdata),
      .func_b_corr   (func_b_corr),
      .func_b_uncorr (func_b_uncorr),
      .ecc_partial   (ecc_partial),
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
      .dir_rvalid    (dir_rvalid),
      .dir_rdata     (dir_rdata),
      .dir_corr      (dir_corr),
      .dir_uncorr    (dir_uncorr),
      .fail_valid    (fail_valid),
      .ecc_enc_fail  (ecc_enc_fail),
      .fq_valid      (fq_valid),
      .fq_data       (fq_data),
      .fq_pop        (fq_pop),
      .fq_flush      (fq_flush),
      .fq_hiwater    (fq_hiwater),
      .bira_valid    (bira_valid),
      .bira_addr     (bira_addr),
      .bira_vec      (bira_vec),
      .rep_word_valid(rep_word_valid),
      .rep_word_addr (rep_word_addr),
      .rep_col_valid (rep_col_valid),
      .rep_col_bit   (rep_col_bit),
      .rep_raw       (rep_raw),
      .rep_loading   (rep_loading)
  );

  collar_macro #(
      .WORDS   (WORDS),
      .WIDTH   (WIDTH),
      .TWO_PORT(TWO_PORT),
      .RD_LAT  (RD_LAT)
  ) u_macro (
      .clk        (clk),
      .mem_en     (mem_en),
      .mem_we     (mem_we),
      .mem_addr   (mem_addr),
      .mem_wdata  (mem_wdata),
      .mem_wmask  (mem_wmask),
      .mem_rdata  (mem_rdata),
      .mem_b_en   (mem_b_en),
      .mem_b_we   (mem_b_we),
      .mem_b_addr (mem_b_addr),
      .mem_b_wdata(mem_b_wdata),
      .mem_b_wmask(mem_b_wmask),
      .mem_b_rdata(mem_b_rdata)
  );

  assign hiwater = fq_hiwater;

  // ==========================================================================
  // Reference state
  // ==========================================================================
  logic [72:0] shadow     [WORDS];
  logic [72:0] fault_mask [int];
  logic [72:0] fault_value[int];

  function automatic logic [72:0] model_read(int a);
    logic [72:0] v;
    v = shadow[a];
    if (fault_mask.exists(a)) v = (v & ~fault_mask[a]) | (fault_value[a] & fault_mask[a]);
    return v;
  endfunction

  function automatic int pick_addr();
    int r;
    r = $urandom_range(99);
    if (r < 35) return $urandom_range(31);
    if (r < 50) return WORDS - 1 - $urandom_range(31);
    return $urandom_range(WORDS - 1);
  endfunction

  // Stuck cells in the low and high words, one of them in the spare column
  // and one word with two stuck bits.
  task automatic add_fault(int a, int b, bit v);
    logic [72:0] m;
    m              = fault_mask.exists(a) ? fault_mask[a] : '0;
    m[b]           = 1'b1;
    fault_mask[a]  = m;
    m              = fault_value.exists(a) ? fault_value[a] : '0;
    m[b]           = v;
    fault_value[a] = m;
  endtask

  initial begin
    logic [72:0] v;
    int          a;
    g     = geom(SLOT);
    pmask = phys_mask(g);
    dmask = data_mask(g);
    for (int i = 0; i < WORDS; i++) begin
      v                = {$urandom, $urandom, $urandom};
      shadow[i]        = v & pmask;
      u_macro.store[i] = v & pmask;
    end
    add_fault(3, $urandom_range(WIDTH), $urandom_range(1));
    add_fault(WORDS - 2, $urandom_range(WIDTH), $urandom_range(1));
    add_fault(7, WIDTH, $urandom_range(1));
    a = 12 + $urandom_range(10);
    add_fault(a, 0, 1'b1);
    add_fault(a, WIDTH, 1'b0);
    add_fault(WORDS / 2, $urandom_range(WIDTH), $urandom_range(1));
    foreach (fault_mask[i]) begin
      u_macro.stuck_mask[i]  = fault_mask[i];
      u_macro.stuck_value[i] = fault_value[i];
    end
  end

  // ==========================================================================
  // Repair
  // ==========================================================================
  // Three spare words in the hot address range, and a column at a random
  // bit while the testbench asks for one. The model keeps its own spare
  // registers.
  int          spare_addr  [4];
  bit          spare_valid [4];
  logic [72:0] spare_model [4];
  int          col_at;

  initial begin
    spare_addr  = '{2, 13, WORDS - 3, 0};
    spare_valid = '{1'b1, 1'b1, 1'b1, 1'b0};
    foreach (spare_model[k]) spare_model[k] = '0;
    col_at = $urandom_range(WIDTH - 1);
  end

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      rep_word_valid[k]        = repair_on && spare_valid[k];
      rep_word_addr[k*14+:14]  = 14'(spare_addr[k]);
    end
    rep_col_valid = repair_on && col_on;
    rep_col_bit   = 7'(col_at);
    rep_raw       = raw;
  end

  function automatic int cut();
    return steer_cut(g, repair_on && col_on, col_at);
  endfunction

  function automatic int spare_hit(int a, bit steer);
    if (!steer || !repair_on) return -1;
    foreach (spare_addr[k]) if (spare_valid[k] && spare_addr[k] == a) return k;
    return -1;
  endfunction

  // Physical word as a steered or raw read sees it
  function automatic logic [72:0] phys_read(int a, bit steer);
    int k = spare_hit(a, steer);
    return (k >= 0) ? spare_model[k] : model_read(a);
  endfunction

  function automatic void phys_write(int a, bit steer, logic [72:0] d, logic [72:0] m);
    int k = spare_hit(a, steer);
    shadow[a] = (shadow[a] & ~m) | (d & m);
    if (k >= 0) spare_model[k] = (spare_model[k] & ~m) | (d & m);
  endfunction

  // ==========================================================================
  // Functional, direct and queue traffic
  // ==========================================================================
  // The directed ECC tasks drive the functional and direct ports themselves.
  logic dir_taken;
  bit   directed = 1'b0;

  // An ECC slot mostly gets whole-word writes, some with no data lane and
  // some partial ones. The lanes above the data bits stay random.
  function automatic logic [8:0] pick_be();
    logic [8:0] be;
    int         r;
    be = 9'($urandom);
    if (!g.ecc) return be;
    r = $urandom_range(99);
    for (int l = 0; l < (g.data_bits + 7) / 8; l++) begin
      if (r < 60) be[l] = 1'b1;
      else if (r < 70) be[l] = 1'b0;
    end
    return be;
  endfunction

  initial begin
    func_req     = 1'b0;
    func_we      = 1'b0;
    func_addr    = '0;
    func_wdata   = '0;
    func_be      = '0;
    func_b_req   = 1'b0;
    func_b_we    = 1'b0;
    func_b_addr  = '0;
    func_b_wdata = '0;
    func_b_be    = '0;
    dir_req      = 1'b0;
    dir_we       = 1'b0;
    dir_dec      = 1'b0;
    dir_port     = 1'b0;
    dir_addr     = '0;
    dir_wdata    = '0;
    dir_be       = '0;
    fq_pop       = 1'b0;
  end

  // Both ports never write one address in the same cycle.
  always @(negedge clk) begin
    logic        a_we;
    logic [13:0] a_addr;
    logic        b_we;
    logic [13:0] b_addr;
    int          kind;
    if (directed) begin
      fq_pop <= fq_valid && ($urandom_range(99) < pop_rate);
    end else begin
    a_we       = $urandom_range(1);
    a_addr     = (func_bank > 0) ? $urandom_range(func_bank - 1) : pick_addr();
    if (eng_busy && $urandom_range(99) < func_hot) a_addr = dir_addr;
    func_req   <= ($urandom_range(99) < func_rate);
    func_we    <= a_we;
    func_addr  <= a_addr;
    func_wdata <= {$urandom, $urandom, $urandom};
    func_be    <= pick_be();
    if (TWO_PORT) begin
      b_we   = $urandom_range(1);
      b_addr = (func_bank > 0) ? $urandom_range(func_bank - 1) : pick_addr();
      if (eng_busy && $urandom_range(99) < func_hot) b_addr = dir_addr;
      if ($urandom_range(99) < 10) b_addr = a_addr;
      if (a_we && b_addr == a_addr) b_we = 1'b0;
      func_b_req   <= ($urandom_range(99) < func_rate);
      func_b_we    <= b_we;
      func_b_addr  <= b_addr;
      func_b_wdata <= {$urandom, $urandom, $urandom};
      func_b_be    <= pick_be();
    end

    // a request is held with its fields until it is taken
    // raw read, raw write, or on an ECC slot a decoded read on either port
    if (!eng_on && !eng_busy && (!dir_req || dir_taken)) begin
      kind = $urandom_range(g.ecc ? 2 : 1);
      dir_req   <= ($urandom_range(99) < dir_rate);
      dir_we    <= kind == 1;
      dir_dec   <= kind == 2;
      dir_port  <= (kind == 2) && TWO_PORT && ($urandom_range(1) == 1);
      dir_addr  <= pick_addr();
      dir_wdata <= {$urandom, $urandom, $urandom};
      dir_be    <= $urandom;
    end

    fq_pop <= fq_valid && ($urandom_range(99) < pop_rate);
    end
  end

  assign dir_busy = dir_req && !dir_taken;

  // ==========================================================================
  // In-field engine model
  // ==========================================================================
  // Four operations per word on the direct port at the engine's peak: CPL
  // once v is back, CHECK, RESTORE and the next ARM two cycles after the take
  // before. The CHECK data is checked while the RESTORE goes out.
  logic [ 2:0] eng_op;
  logic [71:0] eng_v       [int];
  logic [71:0] arm_expect  [int];
  int          n_eng_words = 0;
  int          n_merged    = 0;
  int          n_eng_cut   = 0;
  bit          eng_busy    = 1'b0;

  assign dir_op = (eng_on || eng_busy) ? eng_op :
                  dir_dec ? SM_DOP_DREAD : (dir_we ? SM_DOP_WRITE : SM_DOP_READ);

  // A core reset ends the word, as it resets the engine. The request falls
  // with the reset and the rest of the word is not issued.
  bit eng_reset_seen = 1'b0;
  int eng_resets = 0;

  always @(negedge rst_n) begin
    eng_reset_seen = 1'b1;
    eng_resets++;
    if (eng_on || eng_busy) dir_req <= 1'b0;
  end

  task automatic eng_issue(logic [2:0] op, bit port, int a, logic [71:0] wdata, logic [8:0] be);
    @(negedge clk);
    if (eng_reset_seen || !rst_n) return;
    dir_req   <= 1'b1;
    eng_op    <= op;
    dir_port  <= port;
    dir_addr  <= 14'(a);
    dir_wdata <= wdata;
    dir_be    <= be;
    @(posedge clk);
    while (!dir_ready && !eng_reset_seen) @(posedge clk);
    @(negedge clk);
    if (!eng_reset_seen) dir_req <= 1'b0;
  endtask

  // read data of the operation just taken, SM_DIR_LAT cycles after its take
  task automatic eng_read(output logic [71:0] data);
    repeat (SM_DIR_LAT - 1) @(negedge clk);
    @(posedge clk);
    data = dir_rdata;
  endtask

  // CHECK data, sampled SM_DIR_LAT clock edges after the operation's take
  typedef struct {
    int          wait_edges;
    int          word;
    logic [71:0] value;
    int          resets;
  } check_t;

  check_t eng_checks[$];

  always @(posedge clk) begin
    foreach (eng_checks[k]) eng_checks[k].wait_edges--;
    while (eng_checks.size() > 0 && eng_checks[0].wait_edges == 0) begin
      automatic check_t pending = eng_checks.pop_front();
      if (pending.resets == eng_resets && rst_n)
        check(((dir_rdata ^ ~pending.value) & fault_free(pending.word)) == '0, tagline(
              $sformatf("CHECK of %0d read %h, complement %h", pending.word, dir_rdata,
                        ~pending.value & dmask)));
    end
  end

  function automatic logic [71:0] fault_free(int a);
    logic [72:0] stuck;
    stuck = fault_mask.exists(a) ? fault_mask[a] : '0;
    return ~gather(g, cut(), stuck) & dmask;
  endfunction

  initial begin
    eng_op = 3'd0;
    forever begin
      @(negedge clk);
      if (eng_on) begin
        for (int w = 0; w < 24 && w < WORDS && eng_on; w++) begin
          bit          port;
          logic [71:0] v;
          port           = TWO_PORT && $urandom_range(1);
          eng_busy       = 1'b1;
          eng_reset_seen = !rst_n;
          eng_issue(SM_DOP_ARM, port, w, '0, '0);
          eng_read(v);
          if (!eng_reset_seen)
            check(((v ^ arm_expect[w]) & fault_free(w)) == '0, tagline(
                  $sformatf("ARM of %0d read %h, mission value %h", w, v, arm_expect[w])));
          eng_issue(SM_DOP_CPL, port, w, ~v, 9'h1FF);
          eng_issue(SM_DOP_CHECK, port, w, '0, '0);
          if (!eng_reset_seen)
            eng_checks.push_back('{wait_edges: SM_DIR_LAT, word: w, value: v, resets: eng_resets});
          eng_issue(SM_DOP_RESTORE, port, w, '0, '0);
          eng_busy = 1'b0;
          if (eng_reset_seen) begin
            n_eng_cut++;
            while (!rst_n) @(negedge clk);
          end
          repeat ($urandom_range(3)) @(negedge clk);
          n_eng_words++;
        end
      end
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  typedef struct {
    bit          write;
    bit          port;
    bit          is_dir;
    bit          cmp;
    int          addr;
    logic [72:0] data;
    logic [72:0] mask;
    int          tag;
    bit          dec;
    bit          enc;
  } access_t;

  typedef struct {
    logic [72:0] vec;
    int          addr;
    int          tag;
    bit          enc;
  } fail_t;

  typedef struct {
    bit          is_read;
    bit          known;
    logic [71:0] data;
    bit          dec;
    bit          corr;
    bit          uncorr;
  } dir_rsp_t;

  // Expected functional read: data under its care mask, and the flags when
  // flag_care is set
  typedef struct {
    logic [71:0] data;
    logic [71:0] care;
    bit          corr;
    bit          uncorr;
    bit          flag_care;
  } func_rsp_t;

  typedef struct {
    bit         valid;
    logic [1:0] op;
    int         step;
    bit         mirror;
    bit         complement;
    int         kind;
    int         idx;
    bit         pol;
    bit         port;
    int         tag;
  } bus_t;

  int              n_test_write = 0;
  int              n_test_cmp = 0;
  int              n_fails = 0;
  int              n_multi = 0;
  int              n_pair = 0;
  int              n_pushes = 0;
  int              n_dir_read = 0;
  int              n_dir_write = 0;
  int              n_func_read = 0;
  int              n_func_write = 0;
  int              n_qual_skip = 0;
  int              n_test_b = 0;
  int              n_func_b = 0;
  int              n_spare = 0;
  int              n_corr = 0;
  int              n_uncorr = 0;
  int              n_b_corr = 0;
  int              n_b_uncorr = 0;
  int              n_partial = 0;
  int              n_partial_spare = 0;
  int              n_partial_flight = 0;
  int              n_partial_served = 0;
  int              n_whole = 0;
  int              n_dread = 0;
  int              n_dread_b = 0;
  int              n_dread_flag = 0;
  int              n_enc_write = 0;
  int              n_enc_cmp = 0;
  int              n_enc_fail = 0;
  int              n_directed = 0;
  logic     [71:0] mission          [int];
  bit              eng_arm_prev;
  int              eng_arm_addr;
  bit              was_transparent;

  access_t         exp_pin          [int];
  fail_t           exp_fail         [int];
  dir_rsp_t        exp_dir          [int];
  func_rsp_t       exp_func_rd      [int];
  func_rsp_t       exp_port_b_rd    [int];
  logic     [13:0] fq_model         [$];
  bus_t            prev_op;
  logic            live;

  assign fq_size = fq_model.size();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  function automatic string tagline(string what);
    return $sformatf("slot%0d cycle %0d: %s", SLOT, cycle, what);
  endfunction

  // A functional write as the array takes it: on an ECC slot the codeword,
  // under a whole-word mask or none
  function automatic logic [71:0] func_word(logic [71:0] wdata);
    return g.ecc ? encode(g, wdata) : wdata;
  endfunction

  function automatic logic [71:0] func_bits(logic [8:0] be);
    if (!g.ecc) return byte_bits(be);
    return (data_lanes(g, be) == 2) ? code_mask(g) : '0;
  endfunction

  function automatic bit func_partial(bit take, bit we, logic [8:0] be);
    return g.ecc && take && we && (data_lanes(g, be) == 1);
  endfunction

  // Expected functional read of a logical word
  function automatic func_rsp_t func_expect(logic [71:0] word, logic [71:0] care, bit flags_known);
    func_rsp_t r;
    decoded_t  d;
    r.care = care;
    if (g.ecc) begin
      d           = decode(g, word);
      r.data      = d.data;
      r.corr      = d.corr;
      r.uncorr    = d.uncorr;
      r.flag_care = flags_known;
    end else begin
      r.data      = word;
      r.corr      = 1'b0;
      r.uncorr    = 1'b0;
      r.flag_care = 1'b1;
    end
    return r;
  endfunction

  // Test and direct accesses in test mode, functional ones in mission mode.
  task automatic check_pins(int c, bit port_open);
    access_t        p;
    logic    [72:0] r;
    logic    [72:0] r_b;
    logic    [72:0] lanes;
    logic    [72:0] lanes_b;
    logic           en;
    logic           we;
    logic    [13:0] addr;
    logic    [72:0] wdata;
    logic    [72:0] wmask;
    logic           other_en;
    bit             a_take;
    bit             b_take;
    bit             a_part;
    bit             b_part;
    decoded_t       d;
    if (test_mode) begin
      if (exp_pin.exists(c) && !core_block) begin
        p        = exp_pin[c];
        en       = p.port ? mem_b_en : mem_en;
        we       = p.port ? mem_b_we : mem_we;
        addr     = p.port ? mem_b_addr : mem_addr;
        wdata    = p.port ? mem_b_wdata : mem_wdata;
        wmask    = p.port ? mem_b_wmask : mem_wmask;
        other_en = p.port ? (mem_en || mem_we) : (mem_b_en || mem_b_we);
        check(!other_en, tagline($sformatf("port %s idle during a port %s access",
                                           p.port ? "A" : "B", p.port ? "B" : "A")));
        if (p.write) begin
          check(
              en && we && addr == p.addr && wmask == p.mask &&
                ((wdata & p.mask) == (p.data & p.mask)),
              tagline(
              $sformatf(
                  "%s write port %0d a=%0d pins en%0b we%0b a=%0d d=%h m=%h exp d=%h m=%h",
                  p.is_dir ? "direct" : "test",
                  p.port,
                  p.addr,
                  en,
                  we,
                  addr,
                  wdata,
                  wmask,
                  p.data,
                  p.mask)
              ));
          if (!p.is_dir) check(wdata == p.data, tagline("test write data above the width"));
          phys_write(p.addr, p.is_dir || !raw, p.data, p.mask);
          if (p.is_dir) n_dir_write++;
          else n_test_write++;
          n_enc_write += p.enc;
          if (p.is_dir)
            exp_dir[c+3] = '{
                is_read: 1'b0,
                known: 1'b1,
                data: '0,
                dec: 1'b0,
                corr: 1'b0,
                uncorr: 1'b0
            };
        end else begin
          check(en && !we && addr == p.addr, tagline(
                $sformatf("read port %0d a=%0d pins en%0b we%0b a=%0d", p.port, p.addr, en, we,
                          addr)));
          r = phys_read(p.addr, p.is_dir || !raw);
          if (p.is_dir) n_dir_read++;
          else if (p.cmp) n_test_cmp++;
          if (p.port) n_test_b++;
          if (spare_hit(p.addr, p.is_dir || !raw) >= 0) n_spare++;
          if (p.is_dir && p.dec) begin
            d = decode(g, gather(g, cut(), r));
            exp_dir[c+3] = '{
                is_read: 1'b1,
                known: 1'b1,
                data: d.data,
                dec: 1'b1,
                corr: d.corr,
                uncorr: d.uncorr
            };
            n_dread++;
            n_dread_b += p.port;
            n_dread_flag += d.corr || d.uncorr;
          end else if (p.is_dir) begin
            exp_dir[c+3] = '{
                is_read: 1'b1,
                known: 1'b1,
                data: gather(g, cut(), r),
                dec: 1'b0,
                corr: 1'b0,
                uncorr: 1'b0
            };
          end else if (p.cmp) begin
            exp_fail[c+4] = '{
                vec: (r ^ p.data) & steer_cmp_mask(g, raw, cut()),
                addr: p.addr,
                tag: p.tag,
                enc: p.enc
            };
            n_enc_cmp += p.enc;
          end
        end
      end else begin
        check(!mem_en && !mem_we && !mem_b_en && !mem_b_we, tagline("macro idle in test mode"));
        if (exp_pin.exists(c) && exp_pin[c].is_dir)
          exp_dir[c+3] = '{
              is_read: !exp_pin[c].write,
              known: 1'b0,
              data: '0,
              dec: exp_pin[c].dec,
              corr: 1'b0,
              uncorr: 1'b0
          };
      end
    end else begin
      // A partial write to an ECC slot is taken but never reaches the pins.
      a_take  = func_req && port_open;
      b_take  = TWO_PORT && func_b_req && port_open;
      a_part  = func_partial(a_take, func_we, func_be);
      b_part  = func_partial(b_take, func_b_we, func_b_be);
      lanes   = place(g, cut(), func_bits(func_be));
      lanes_b = place(g, cut(), func_bits(func_b_be));
      check(mem_en == (a_take && !a_part) && mem_we == (a_take && !a_part && func_we) &&
              mem_b_en == (b_take && !b_part) && mem_b_we == (b_take && !b_part && func_b_we),
            tagline(
            $sformatf(
                "functional pins en%0b we%0b b_en%0b b_we%0b exp %0b%0b%0b%0b",
                mem_en,
                mem_we,
                mem_b_en,
                mem_b_we,
                a_take && !a_part,
                a_take && !a_part && func_we,
                b_take && !b_part,
                b_take && !b_part && func_b_we)
            ));
      if (a_take && !a_part) begin
        check(mem_addr == func_addr, tagline("functional port A address"));
        if (func_we)
          check(mem_wmask == lanes &&
                  ((mem_wdata & lanes) == (place(g, cut(), func_word(func_wdata)) & lanes)),
                tagline($sformatf("functional port A write pins %h under %h", mem_wdata, mem_wmask)));
      end
      if (b_take && !b_part) begin
        check(mem_b_addr == func_b_addr, tagline("functional port B address"));
        if (func_b_we)
          check(mem_b_wmask == lanes_b &&
                  ((mem_b_wdata & lanes_b) == (place(g, cut(), func_word(func_b_wdata)) & lanes_b)),
                tagline($sformatf("functional port B write pins %h under %h", mem_b_wdata,
                                  mem_b_wmask)));
      end

      // both reads see the word before the writes of the same cycle
      if (a_take && !func_we) begin
        r                     = phys_read(func_addr, 1'b1);
        exp_func_rd[c+FUNC_LAT] = func_expect(gather(g, cut(), r), '1, 1'b1);
        n_spare += (spare_hit(func_addr, 1'b1) >= 0);
      end
      if (b_take && !func_b_we) begin
        r_b                     = phys_read(func_b_addr, 1'b1);
        exp_port_b_rd[c+FUNC_LAT] = func_expect(gather(g, cut(), r_b), '1, 1'b1);
        n_spare += (spare_hit(func_b_addr, 1'b1) >= 0);
      end
      if (a_take && func_we && !a_part)
        phys_write(func_addr, 1'b1, place(g, cut(), func_word(func_wdata)), lanes);
      if (b_take && func_b_we && !b_part)
        phys_write(func_b_addr, 1'b1, place(g, cut(), func_word(func_b_wdata)), lanes_b);
      n_partial_spare += (a_part && spare_hit(func_addr, 1'b1) >= 0) +
          (b_part && spare_hit(func_b_addr, 1'b1) >= 0);
      n_whole += (g.ecc && a_take && func_we && !a_part) + (g.ecc && b_take && func_b_we && !b_part);
      n_func_read += (a_take && !func_we) + (b_take && !func_b_we);
      n_func_write += (a_take && func_we) + (b_take && func_b_we);
      n_func_b += b_take;
      if (exp_pin.exists(c) && exp_pin[c].is_dir)
        exp_dir[c+3] = '{
            is_read: !exp_pin[c].write,
            known: 1'b0,
            data: '0,
            dec: exp_pin[c].dec,
            corr: 1'b0,
            uncorr: 1'b0
        };
    end
    exp_pin.delete(c);
  endtask

  // In transparent mode the owner's view is checked, not the pins: every
  // functional read returns the current mission value, whatever the engine
  // is doing to the word. The macro and spare models follow the pins.
  // Stuck bits are left out of the compare, since the array never took the
  // writes there. The model holds no X, so its care mask names every bit
  // that is not compared, and a two-state simulator checks the same bits.
  // An ECC slot's mission value is its codeword. A stuck bit there may be
  // corrected, so the flags are only compared on a word without one.
  function automatic func_rsp_t mission_read(int a);
    if (!mission.exists(a)) return func_expect('0, '0, 1'b0);
    return func_expect(mission[a], fault_free(a) | ~dmask, fault_free(a) == dmask);
  endfunction

  task automatic transparent_cycle(int c);
    logic [72:0] lanes;
    bit          a_take;
    bit          b_take;
    if (!was_transparent)
      for (int a = 0; a < WORDS && a < 64; a++) mission[a] = gather(g, cut(), phys_read(a, 1'b1));

    // the mission value at the ARM's macro cycle, before its writes
    if (eng_arm_prev) arm_expect[eng_arm_addr] = mission[eng_arm_addr];
    eng_arm_prev = dir_req && dir_ready && dir_op == SM_DOP_ARM;
    eng_arm_addr = dir_addr;

    a_take = func_req && func_ready;
    b_take = TWO_PORT && func_b_req && func_b_ready;
    if (a_take && !func_we) begin
      exp_func_rd[c+FUNC_LAT] = mission_read(func_addr);
      n_func_read++;
    end
    if (b_take && !func_b_we) begin
      exp_port_b_rd[c+FUNC_LAT] = mission_read(func_b_addr);
      n_func_read++;
    end
    if (a_take && func_we && mission.exists(func_addr)) begin
      lanes = func_bits(func_be) & dmask;
      mission[func_addr] = (mission[func_addr] & ~lanes) | (func_word(func_wdata) & lanes);
      n_func_write++;
      n_merged += (func_addr < 24);
    end
    if (b_take && func_b_we && mission.exists(func_b_addr)) begin
      lanes = func_bits(func_b_be) & dmask;
      mission[func_b_addr] = (mission[func_b_addr] & ~lanes) | (func_word(func_b_wdata) & lanes);
      n_func_write++;
    end
    n_partial_flight += (func_partial(a_take, func_we, func_be) && u_dut.col_pending &&
                         func_addr == u_dut.col_rec_addr) +
        (func_partial(b_take, func_b_we, func_b_be) && u_dut.col_pending &&
         func_b_addr == u_dut.col_rec_addr);
    n_partial_served += (func_partial(a_take, func_we, func_be) && u_dut.col_serving &&
                         func_addr == u_dut.col_rec_addr) +
        (func_partial(b_take, func_b_we, func_b_be) && u_dut.col_serving &&
         func_b_addr == u_dut.col_rec_addr);

    // macro and spare models from the pins
    if (!core_block && mem_en && mem_we) phys_write(mem_addr, 1'b1, mem_wdata, mem_wmask);
    if (!core_block && mem_b_en && mem_b_we) phys_write(mem_b_addr, 1'b1, mem_b_wdata, mem_b_wmask);
    exp_pin.delete(c);
  endtask

  // Every word ends with its current mission value.
  task automatic transparent_end();
    logic [71:0] seen;
    foreach (mission[a]) begin
      seen = gather(g, cut(), phys_read(a, 1'b1));
      check(((seen ^ mission[a]) & fault_free(a)) == '0, tagline(
            $sformatf("word %0d holds %h after the in-field run, mission value %h", a, seen,
                      mission[a])));
    end
    mission.delete();
  endtask

  task automatic check_outputs(int c, output bit failed, output fail_t f);
    failed = exp_fail.exists(c) && (exp_fail[c].vec != '0);
    if (exp_fail.exists(c)) f = exp_fail[c];
    else f.enc = 1'b0;
    check(fail_valid == failed && bira_valid == (failed && !f.enc) &&
            ecc_enc_fail == (failed && f.enc), tagline(
          $sformatf("fail_valid %0b bira_valid %0b ecc_enc_fail %0b, expected fail %0b encoder path %0b",
                    fail_valid, bira_valid, ecc_enc_fail, failed, f.enc)));
    if (failed) begin
      n_fails++;
      n_enc_fail += f.enc;
      n_multi += multi_bit(f.vec);
      check(bira_vec == f.vec, tagline($sformatf("fail vector %h expected %h", bira_vec, f.vec)));
      check(bira_addr == f.addr, tagline(
            $sformatf("fail address %0d expected %0d", bira_addr, f.addr)));
    end
    exp_fail.delete(c);

    check(dir_rvalid == exp_dir.exists(c), tagline($sformatf("dir_rvalid %0b", dir_rvalid)));
    if (exp_dir.exists(c) && exp_dir[c].is_read && exp_dir[c].known)
      check(dir_rdata == exp_dir[c].data, tagline(
            $sformatf("direct read %h expected %h", dir_rdata, exp_dir[c].data)));
    if (!exp_dir.exists(c))
      check(!dir_corr && !dir_uncorr, tagline("decoder flags without a direct read valid"));
    else if (exp_dir[c].known || !exp_dir[c].dec)
      check(dir_corr == (exp_dir[c].dec && exp_dir[c].corr) &&
              dir_uncorr == (exp_dir[c].dec && exp_dir[c].uncorr), tagline(
            $sformatf("direct read flags %0b%0b expected %0b%0b", dir_corr, dir_uncorr,
                      exp_dir[c].corr, exp_dir[c].uncorr)));
    exp_dir.delete(c);
    check_func_reads(c);
  endtask

  // Functional reads, also inside a core reset: a read taken before the
  // reset returns on time.
  task automatic check_read(string port, bit expected, func_rsp_t e, bit valid, logic [71:0] data,
                            bit corr, bit uncorr);
    check(valid == expected, tagline($sformatf("%s read valid %0b", port, valid)));
    if (expected) begin
      check(!$isunknown(e.data & e.care), tagline({"model word of a ", port, " read unknown"}));
      check(((data ^ e.data) & e.care) == '0, tagline(
            $sformatf("%s read %h expected %h", port, data, e.data)));
      if (e.flag_care)
        check(corr == e.corr && uncorr == e.uncorr, tagline(
              $sformatf("%s read flags %0b%0b expected %0b%0b", port, corr, uncorr, e.corr,
                        e.uncorr)));
    end else begin
      check(!corr && !uncorr, tagline({port, " flags without a read valid"}));
    end
  endtask

  task automatic check_func_reads(int c);
    func_rsp_t none;
    none = func_expect('0, '0, 1'b0);
    check_read("port A", exp_func_rd.exists(c), exp_func_rd.exists(c) ? exp_func_rd[c] : none,
               func_rvalid, func_rdata, func_corr, func_uncorr);
    check_read("port B", exp_port_b_rd.exists(c), exp_port_b_rd.exists(c) ? exp_port_b_rd[c] : none,
               func_b_rvalid, func_b_rdata, func_b_corr, func_b_uncorr);
    if (!TWO_PORT) check(func_b_rdata == '0, tagline("port B read data of a single-port slot"));
    n_corr     += func_corr;
    n_uncorr   += func_uncorr;
    n_b_corr   += func_b_corr;
    n_b_uncorr += func_b_uncorr;
    exp_func_rd.delete(c);
    exp_port_b_rd.delete(c);
  endtask

  task automatic check_queue(bit failed, fail_t f);
    logic [13:0] entry;
    check(fq_valid == (fq_model.size() != 0), tagline("fq_valid"));
    check(fq_hiwater == (fq_model.size() >= SM_FQ_HIWATER), tagline("fq_hiwater"));
    if (fq_model.size() != 0)
      check(fq_data == fq_model[0], tagline(
            $sformatf("fq_data %h expected %h", fq_data, fq_model[0])));
    if (fq_flush) begin
      fq_model.delete();
    end else begin
      if (fq_pop && fq_model.size() != 0) void'(fq_model.pop_front());
      if (failed && log_en) begin
        entry = {f.tag[5:0], 7'(first_bit(f.vec)), multi_bit(f.vec)};
        check(fq_model.size() < SM_FQ_DEPTH, tagline("fail queue overflow in the model"));
        fq_model.push_back(entry);
        n_pushes++;
      end
    end
  endtask

  always @(posedge clk) begin
    int    c;
    bit    port_open;
    bit    failed;
    fail_t f;
    int    a;
    bit    enc_op;
    bit    a_part;
    bit    b_part;
    logic  [72:0] pattern;
    c = cycle;
    if (!rst_n) begin
      check(
          !fail_valid && !fq_valid && !dir_rvalid && !func_ready && !func_b_ready &&
            !dir_ready && !mem_en && !mem_we && !mem_b_en && !mem_b_we && !ecc_partial &&
            !ecc_enc_fail && !dir_corr && !dir_uncorr,
          tagline("outputs idle in reset"));
      check_func_reads(c);
      exp_pin.delete();
      exp_fail.delete();
      exp_dir.delete();
      fq_model.delete();
      prev_op.valid = 1'b0;
      dir_taken <= 1'b0;
    end else begin
      port_open = live && !core_block;
      if (!transparent) begin
        check(func_ready == (port_open && !test_mode), tagline(
              $sformatf("func_ready %0b", func_ready)));
        check(func_b_ready == (TWO_PORT && port_open && !test_mode), tagline("func_b_ready"));
        check(dir_ready == (port_open && test_mode && !sel), tagline(
              $sformatf("dir_ready %0b", dir_ready)));
      end
      if (core_block)
        check(!mem_en && !mem_we && !mem_b_en && !mem_b_we, tagline("macro blocked"));

      // a partial write to an ECC slot is reported in its cycle, in any mode
      a_part = func_partial(func_req && func_ready, func_we, func_be);
      b_part = func_partial(TWO_PORT && func_b_req && func_b_ready, func_b_we, func_b_be);
      check(ecc_partial == (a_part || b_part), tagline(
            $sformatf("ecc_partial %0b expected %0b", ecc_partial, a_part || b_part)));
      n_partial += a_part + b_part;

      if (transparent) transparent_cycle(c);
      else check_pins(c, port_open);
      if (was_transparent && !transparent) transparent_end();
      was_transparent = transparent;
      check_outputs(c, failed, f);
      check_queue(failed, f);

      // the operation on the bus last cycle is taken if still selected
      if (prev_op.valid && sel && test_mode) begin
        a = qualify(g, prev_op.step, prev_op.mirror, prev_op.complement, addr_lo, addr_hi);
        if (a < 0) n_qual_skip++;
        if (a >= 0 && prev_op.mirror) n_pair++;
        if (a >= 0 && prev_op.op != 2'd3) begin
          enc_op  = g.ecc && enc_path;
          pattern = pattern_word(g, a, prev_op.kind, prev_op.idx, prev_op.pol);
          exp_pin[c+1] = '{
              write: prev_op.op == 2'd0,
              port: TWO_PORT && prev_op.port,
              is_dir: 1'b0,
              cmp: prev_op.op == 2'd1,
              addr: a,
              data: enc_op ? enc_test_word(g, pattern, raw, cut()) : pattern,
              mask: enc_op ? enc_test_mask(g, raw, cut()) : pmask,
              tag: prev_op.tag,
              dec: 1'b0,
              enc: enc_op
          };
        end
      end
      if (dir_req && dir_ready && transparent) begin
        exp_dir[c+SM_DIR_LAT] = '{
            is_read: dir_op == SM_DOP_ARM || dir_op == SM_DOP_CHECK,
            known: 1'b0,
            data: '0,
            dec: 1'b0,
            corr: 1'b0,
            uncorr: 1'b0
        };
      end else if (dir_req && dir_ready) begin
        check(!exp_pin.exists(c + 1), tagline("direct access meets a test access"));
        exp_pin[c+1] = '{
            write: dir_we,
            port: dir_dec && dir_port,
            is_dir: 1'b1,
            cmp: 1'b0,
            addr: dir_addr,
            data: place(g, cut(), dir_wdata),
            mask: place(g, cut(), byte_bits(dir_be)),
            tag: 0,
            dec: dir_dec,
            enc: 1'b0
        };
      end
      dir_taken <= dir_req && dir_ready;

      prev_op = '{
          valid: bus_valid && sel && test_mode,
          op: bus_op,
          step: bus_addr,
          mirror: bus_mirror,
          complement: bus_complement,
          kind: bus_bg_kind,
          idx: bus_bg_idx,
          pol: bus_pol,
          port: bus_port,
          tag: bus_tag
      };
    end
  end

  // ==========================================================================
  // Directed ECC cases
  // ==========================================================================
  // Each case checks its own expectation as well as the scoreboard's: the
  // data written, and the flag that the number of flipped bits calls for.
  // Words 40 to 63 hold no stuck cell and no spare word in any slot.
  localparam int CLEAN_WORD = 40;

  int n_partial_pins = 0;

  always @(posedge clk) n_partial_pins += ecc_partial;

  task automatic directed_begin();
    directed = 1'b1;
    @(negedge clk);
    func_req   <= 1'b0;
    func_b_req <= 1'b0;
    dir_req    <= 1'b0;
    dir_dec    <= 1'b0;
    @(negedge clk);
  endtask

  task automatic directed_end();
    repeat (4) @(negedge clk);
    directed = 1'b0;
  endtask

  function automatic logic [71:0] random_data();
    logic [71:0] data;
    data = {$urandom, $urandom, $urandom};
    return data & ((72'(1) << g.data_bits) - 1);
  endfunction

  function automatic logic [8:0] whole_be();
    logic [8:0] be;
    be = 9'($urandom);
    for (int l = 0; l < (g.data_bits + 7) / 8; l++) be[l] = 1'b1;
    return be;
  endfunction

  // some data lanes set and some clear
  function automatic logic [8:0] partial_be();
    logic [8:0] be;
    do be = 9'($urandom); while (data_lanes(g, be) != 1);
    return be;
  endfunction

  // A codeword with one or two bits flipped, placed straight into the macro
  // and the model at a clean word
  task automatic poke(int a, logic [71:0] code);
    u_macro.store[a] = place(g, cut(), code);
    shadow[a]        = place(g, cut(), code);
  endtask

  // one read on port A, port B or both in the same cycle
  task automatic func_read(bit on_a, bit on_b, int a, output func_rsp_t got_a,
                           output func_rsp_t got_b);
    @(negedge clk);
    func_req    <= on_a;
    func_we     <= 1'b0;
    func_addr   <= 14'(a);
    func_b_req  <= on_b;
    func_b_we   <= 1'b0;
    func_b_addr <= 14'(a);
    @(negedge clk);
    func_req   <= 1'b0;
    func_b_req <= 1'b0;
    repeat (FUNC_LAT - 1) @(negedge clk);
    check(func_rvalid == on_a && func_b_rvalid == on_b, tagline("directed read valid"));
    got_a = '{data: func_rdata, care: '1, corr: func_corr, uncorr: func_uncorr, flag_care: 1'b1};
    got_b = '{
        data: func_b_rdata,
        care: '1,
        corr: func_b_corr,
        uncorr: func_b_uncorr,
        flag_care: 1'b1
    };
  endtask

  task automatic func_write(bit on_b, int a, logic [71:0] data, logic [8:0] be);
    @(negedge clk);
    if (on_b) begin
      func_b_req   <= 1'b1;
      func_b_we    <= 1'b1;
      func_b_addr  <= 14'(a);
      func_b_wdata <= data | ({$urandom, $urandom, $urandom} & ~((72'(1) << g.data_bits) - 1));
      func_b_be    <= be;
    end else begin
      func_req   <= 1'b1;
      func_we    <= 1'b1;
      func_addr  <= 14'(a);
      func_wdata <= data | ({$urandom, $urandom, $urandom} & ~((72'(1) << g.data_bits) - 1));
      func_be    <= be;
    end
    @(negedge clk);
    func_req   <= 1'b0;
    func_b_req <= 1'b0;
  endtask

  // Read a word back on every port and check data and flags
  task automatic expect_word(int a, logic [71:0] data, bit corr, bit uncorr, string what);
    func_rsp_t got_a;
    func_rsp_t got_b;
    func_read(1'b1, TWO_PORT, a, got_a, got_b);
    check(got_a.data == data && got_a.corr == corr && got_a.uncorr == uncorr, tagline(
          $sformatf("%s: port A read %h flags %0b%0b, expected %h flags %0b%0b", what,
                    got_a.data, got_a.corr, got_a.uncorr, data, corr, uncorr)));
    if (TWO_PORT)
      check(got_b.data == data && got_b.corr == corr && got_b.uncorr == uncorr, tagline(
            $sformatf("%s: port B read %h flags %0b%0b, expected %h flags %0b%0b", what,
                      got_b.data, got_b.corr, got_b.uncorr, data, corr, uncorr)));
    n_directed++;
  endtask

  // Every single flipped bit of the codeword, then 40 double flips and 8
  // clean words, read on port A, port B or both at once
  task automatic codec_test();
    logic [71:0] data;
    logic [71:0] code;
    int          flips;
    int          p;
    int          q;
    int          a;
    bit          on_a;
    bit          on_b;
    func_rsp_t   got_a;
    func_rsp_t   got_b;
    logic [71:0] expect_data;
    directed_begin();
    for (int n = 0; n < g.width + 48; n++) begin
      data  = random_data();
      code  = encode(g, data);
      flips = (n < g.width) ? 1 : (n < g.width + 40) ? 2 : 0;
      p     = (n < g.width) ? n : $urandom_range(g.width - 1);
      do q = $urandom_range(g.width - 1); while (q == p);
      if (flips >= 1) code[p] = !code[p];
      if (flips == 2) code[q] = !code[q];
      expect_data = (flips == 2) ? (code & ((72'(1) << g.data_bits) - 1)) : data;
      a = CLEAN_WORD + n % 8;
      poke(a, code);
      on_a = !TWO_PORT || (n % 3 != 2);
      on_b = TWO_PORT && (n % 3 != 0);
      func_read(on_a, on_b, a, got_a, got_b);
      if (on_a)
        check(got_a.data == expect_data && got_a.corr == (flips == 1) &&
                got_a.uncorr == (flips == 2), tagline(
              $sformatf("codeword %h (%0d flipped) on port A read %h flags %0b%0b", code, flips,
                        got_a.data, got_a.corr, got_a.uncorr)));
      if (on_b)
        check(got_b.data == expect_data && got_b.corr == (flips == 1) &&
                got_b.uncorr == (flips == 2), tagline(
              $sformatf("codeword %h (%0d flipped) on port B read %h flags %0b%0b", code, flips,
                        got_b.data, got_b.corr, got_b.uncorr)));
      n_directed++;
    end
    directed_end();
  endtask

  // Whole, partial and empty writes on each port, at a clean word and at a
  // spare word. A partial write leaves the word as it was.
  task automatic partial_test();
    int          words[2];
    int          pulses;
    logic [71:0] first;
    logic [71:0] second;
    directed_begin();
    words = '{CLEAN_WORD + 9, spare_addr[0]};
    foreach (words[w]) begin
      for (int port = 0; port <= int'(TWO_PORT); port++) begin
        first = random_data();
        func_write(port[0], words[w], first, whole_be());
        expect_word(words[w], first, 1'b0, 1'b0, "whole write");

        pulses = n_partial_pins;
        second = random_data();
        func_write(port[0], words[w], second, partial_be());
        @(negedge clk);
        check(n_partial_pins == pulses + 1, tagline("partial write not reported once"));
        expect_word(words[w], first, 1'b0, 1'b0, "after a partial write");

        pulses = n_partial_pins;
        func_write(port[0], words[w], second, whole_be() & ~9'((1 << ((g.data_bits + 7) / 8)) - 1));
        @(negedge clk);
        check(n_partial_pins == pulses, tagline("write without data lanes reported"));
        expect_word(words[w], first, 1'b0, 1'b0, "after a write without data lanes");

        func_write(port[0], words[w], second, whole_be());
        expect_word(words[w], second, 1'b0, 1'b0, "second whole write");
      end
    end
    directed_end();
  endtask

  // one direct access: 0 raw read, 1 raw write, 2 decoded read
  task automatic dir_run(int kind, bit port, int a, logic [71:0] wdata, output logic [71:0] rdata,
                         output bit corr, output bit uncorr);
    @(negedge clk);
    check(dir_ready, tagline("direct port not ready for a directed access"));
    dir_req   <= 1'b1;
    dir_we    <= kind == 1;
    dir_dec   <= kind == 2;
    dir_port  <= port;
    dir_addr  <= 14'(a);
    dir_wdata <= wdata;
    dir_be    <= 9'h1FF;
    @(negedge clk);
    dir_req <= 1'b0;
    dir_dec <= 1'b0;
    dir_we  <= 1'b0;
    repeat (SM_DIR_LAT - 1) @(negedge clk);
    check(dir_rvalid, tagline("directed access without its direct read valid"));
    rdata  = dir_rdata;
    corr   = dir_corr;
    uncorr = dir_uncorr;
  endtask

  // Raw codewords with no, one and two flipped bits written by the backdoor
  // and read back decoded on each port, at a clean word and a spare word
  task automatic dread_test();
    int          words[2];
    logic [71:0] data;
    logic [71:0] code;
    logic [71:0] rdata;
    logic [71:0] expect_data;
    bit          corr;
    bit          uncorr;
    int          flips;
    int          p;
    int          q;
    directed_begin();
    words = '{CLEAN_WORD + 17, spare_addr[0]};
    foreach (words[w]) begin
      for (int n = 0; n < g.width + 24; n++) begin
        data  = random_data();
        code  = encode(g, data);
        flips = (n < g.width) ? 1 : (n < g.width + 20) ? 2 : 0;
        p     = (n < g.width) ? n : $urandom_range(g.width - 1);
        do q = $urandom_range(g.width - 1); while (q == p);
        if (flips >= 1) code[p] = !code[p];
        if (flips == 2) code[q] = !code[q];
        expect_data = (flips == 2) ? (code & ((72'(1) << g.data_bits) - 1)) : data;
        dir_run(1, 1'b0, words[w], code, rdata, corr, uncorr);
        check(!corr && !uncorr, tagline("flags on a raw backdoor write"));
        for (int port = 0; port <= int'(TWO_PORT); port++) begin
          dir_run(2, port[0], words[w], '0, rdata, corr, uncorr);
          check(rdata == expect_data && corr == (flips == 1) && uncorr == (flips == 2), tagline(
                $sformatf("decoded read on port %0d of %h (%0d flipped): %h flags %0b%0b", port,
                          code, flips, rdata, corr, uncorr)));
          n_directed++;
        end
        if (n % 8 == 0) begin
          dir_run(0, 1'b0, words[w], '0, rdata, corr, uncorr);
          check(rdata == code && !corr && !uncorr, tagline(
                $sformatf("raw read of %h returned %h", code, rdata)));
        end
      end
    end
    directed_end();
  endtask

  initial begin
    ecc_done = 1'b1;
    forever begin
      wait (ecc_step != 0);
      ecc_done = 1'b0;
      if (g.ecc) begin
        case (ecc_step)
          1:       codec_test();
          2:       partial_test();
          3:       dread_test();
          default: check(1'b0, tagline($sformatf("unknown ECC step %0d", ecc_step)));
        endcase
      end
      ecc_done = 1'b1;
      wait (ecc_step == 0);
    end
  end

  final begin
    $display(
        "slot%0d: %0d test writes, %0d compares, %0d fails (%0d multi-bit), %0d queued, %0d pair halves, %0d skipped, direct %0d/%0d, functional %0d/%0d (read/write), port B %0d test reads, %0d functional, %0d spare-word reads",
        SLOT, n_test_write, n_test_cmp, n_fails, n_multi, n_pushes, n_pair, n_qual_skip,
        n_dir_read, n_dir_write, n_func_read, n_func_write, n_test_b, n_func_b, n_spare);
    if (TWO_PORT) check(n_test_b > 0 && n_func_b > 0, tagline("port B never used"));
    $display("slot%0d: %0d words tested in transparent mode, %0d of them cut by a core reset",
             SLOT, n_eng_words, n_eng_cut);
    check(n_eng_words > 0, tagline("no word tested in transparent mode"));
    check(u_macro.protocol_errors == 0, tagline("macro protocol errors"));
    if (g.ecc) begin
      $display(
          "slot%0d: ECC %0d+%0d, reads flagged %0d/%0d corrected/uncorrectable on port A, %0d/%0d on port B, %0d whole and %0d partial writes (%0d at a spare word, %0d at the word in flight, %0d of them after v returned), %0d decoded backdoor reads (%0d on port B, %0d flagged), encoder path %0d writes, %0d compares, %0d fails, %0d directed checks",
          SLOT, g.data_bits, g.check, n_corr, n_uncorr, n_b_corr, n_b_uncorr, n_whole, n_partial,
          n_partial_spare, n_partial_flight, n_partial_served, n_dread, n_dread_b, n_dread_flag, n_enc_write,
          n_enc_cmp, n_enc_fail, n_directed);
      check(n_corr > 0 && n_uncorr > 0 && n_whole > 0 && n_partial > 0 && n_partial_spare > 0 &&
              n_partial_served > 0 && n_dread_flag > 0 && n_enc_write > 0 && n_enc_cmp > 0 &&
              n_enc_fail > 0 && n_directed > 0, tagline("an ECC case was never reached"));
      if (TWO_PORT)
        check(n_b_corr > 0 && n_b_uncorr > 0 && n_dread_b > 0, tagline(
              "an ECC case of port B was never reached"));
    end
  end

endmodule
