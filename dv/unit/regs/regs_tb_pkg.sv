// ============================================================================
// regs_tb_pkg.sv : register path reference model and stubs
// ============================================================================
package regs_tb_pkg;

`include "sm_config.vh"
`include "sm_ecc_table.vh"

  // ==========================================================================
  // Constants typed from the register table
  // ==========================================================================
  localparam int SLOTS = 16;
  localparam int ROMS = 3;
  localparam int ROM_MAX = 4;
  localparam int DIR_LAT = 4;
  localparam int FIFO_DEPTH = 64;
  localparam int MAP_END = 12'h300;
  localparam int ROM_LO = 12'h500;
  localparam int ROM_END = 12'h570;

  localparam bit [11:0] A_ID         = 12'h000;
  localparam bit [11:0] A_CTRL       = 12'h004;
  localparam bit [11:0] A_MODE       = 12'h008;
  localparam bit [11:0] A_PROG       = 12'h00C;
  localparam bit [11:0] A_BGSEL      = 12'h010;
  localparam bit [11:0] A_LOOPS      = 12'h014;
  localparam bit [11:0] A_ADDR_LO    = 12'h018;
  localparam bit [11:0] A_ADDR_HI    = 12'h01C;
  localparam bit [11:0] A_PAUSE      = 12'h020;
  localparam bit [11:0] A_STOP_N     = 12'h024;
  localparam bit [11:0] A_BUDGET     = 12'h028;
  localparam bit [11:0] A_WAIT_LIMIT = 12'h030;
  localparam bit [11:0] A_HOLD_LIMIT = 12'h034;
  localparam bit [11:0] A_QTIMEOUT   = 12'h038;
  localparam bit [11:0] A_TESTMODE   = 12'h03C;
  localparam bit [11:0] A_STATUS     = 12'h040;
  localparam bit [11:0] A_SLOT_FAIL  = 12'h044;
  localparam bit [11:0] A_SLOT_DONE  = 12'h048;
  localparam bit [11:0] A_UNSCHED    = 12'h04C;
  localparam bit [11:0] A_QTIMED     = 12'h050;
  localparam bit [11:0] A_INT_EN     = 12'h054;
  localparam bit [11:0] A_INT_STATUS = 12'h058;
  localparam bit [11:0] A_SESS_CYC   = 12'h05C;
  localparam bit [11:0] A_RUN_CYC    = 12'h060;
  localparam bit [11:0] A_WAIT_CYC   = 12'h064;
  localparam bit [11:0] A_SESS_COUNT = 12'h068;
  localparam bit [11:0] A_FIFO_STAT  = 12'h06C;
  localparam bit [11:0] A_FIFO_DATA0 = 12'h070;
  localparam bit [11:0] A_FIFO_DATA1 = 12'h074;
  localparam bit [11:0] A_BD_ADDR    = 12'h078;
  localparam bit [11:0] A_BD_CMD     = 12'h07C;
  localparam bit [11:0] A_BD_DATA0   = 12'h080;
  localparam bit [11:0] A_BD_DATA1   = 12'h084;
  localparam bit [11:0] A_BD_DATA2   = 12'h088;
  localparam bit [11:0] A_BD_FLAGS   = 12'h08C;
  localparam bit [11:0] A_FAIL_CNT   = 12'h0C0;
  localparam bit [11:0] A_GEOM       = 12'h100;
  localparam bit [11:0] A_SLOT_CFG   = 12'h140;
  localparam bit [11:0] A_UCODE      = 12'h180;
  localparam bit [11:0] A_ROM        = 12'h1C0;
  localparam bit [11:0] A_ECC_CORR   = 12'h280;
  localparam bit [11:0] A_ECC_UNCORR = 12'h284;
  localparam bit [11:0] A_ECC_PARTIAL = 12'h288;
  localparam bit [11:0] A_ECC_ENC_FAIL = 12'h28C;
  localparam bit [11:0] A_ECC_GEOM   = 12'h2C0;
  localparam bit [11:0] A_ROM_DONE   = 12'h500;
  localparam bit [11:0] A_ROM_FAIL   = 12'h504;
  localparam bit [11:0] A_ROM_UNSCHED = 12'h508;
  localparam bit [11:0] A_ROM_QTIMED = 12'h50C;
  localparam bit [11:0] A_ROM_TE_SLOTS = 12'h510;
  localparam bit [11:0] A_ROM_TE_FAIL = 12'h514;
  localparam bit [11:0] A_ROM_TE_QTIMED = 12'h518;
  localparam bit [11:0] A_ROM_GEOM   = 12'h520;
  localparam bit [11:0] A_ROM_CFG    = 12'h530;
  localparam bit [11:0] A_ROM_EXP    = 12'h540;
  localparam bit [11:0] A_ROM_SIG    = 12'h550;
  localparam bit [11:0] A_ROM_TE_SIG = 12'h560;

  // direct-port operations
  localparam bit [2:0] OP_READ  = 3'd0;
  localparam bit [2:0] OP_WRITE = 3'd1;
  localparam bit [2:0] OP_DREAD = 3'd6;

  // ECC events, in the order of the sticky registers
  localparam int EV_CORR     = 0;
  localparam int EV_UNCORR   = 1;
  localparam int EV_PARTIAL  = 2;
  localparam int EV_ENC_FAIL = 3;

  typedef enum int {
    K_NONE,
    K_RO,
    K_CTRL,
    K_RW,
    K_RWL,
    K_RWLT,
    K_W1C,
    K_BD,
    K_BDCMD,
    K_STICKY,
    K_RWT
  } kind_e;

  typedef struct {
    bit [31:0] data;
    bit        err;
    bit        bd_go;
  } rsp_t;

  typedef struct {
    int        slot;
    bit [2:0]  op;
    bit        port;
    bit [13:0] addr;
    bit [71:0] wdata;
    bit [8:0]  be;
  } dir_op_t;

  // ==========================================================================
  // Register table
  // ==========================================================================
  function automatic void reg_info(input bit [11:0] addr, output kind_e kind, output bit [31:0] mask,
                                   output bit [31:0] rst);
    bit [11:0] w;
    w    = {addr[11:2], 2'b00};
    kind = K_NONE;
    mask = 0;
    rst  = 0;
    case (w)
      A_ID:         kind = K_RO;
      A_CTRL:       kind = K_CTRL;
      A_MODE:       begin kind = K_RWL; mask = 32'h0000_007F; end
      A_PROG:       begin kind = K_RWL; mask = 32'h0000_001F; end
      A_BGSEL:      begin kind = K_RWL; mask = 32'h0000_001F; rst = 32'h01; end
      A_LOOPS:      begin kind = K_RWL; mask = 32'h0000_FFFF; rst = 32'd1; end
      A_ADDR_LO:    begin kind = K_RWL; mask = 32'h0000_3FFF; end
      A_ADDR_HI:    begin kind = K_RWL; mask = 32'h0000_3FFF; rst = 32'h3FFF; end
      A_PAUSE:      begin kind = K_RWL; mask = 32'h00FF_FFFF; end
      A_STOP_N:     begin kind = K_RWL; mask = 32'h0000_FFFF; end
      A_BUDGET:     begin kind = K_RWLT; mask = 32'h0000_00FF; rst = 32'hFF; end
      A_WAIT_LIMIT: begin kind = K_RWL; mask = 32'h00FF_FFFF; rst = 32'hFF_FFFF; end
      A_HOLD_LIMIT: begin kind = K_RWLT; mask = 32'h00FF_FFFF; end
      A_QTIMEOUT:   begin kind = K_RWL; mask = 32'h0000_FFFF; rst = 32'd1024; end
      A_TESTMODE:   begin kind = K_RWL; mask = 32'h0000_011F; end
      A_STATUS, A_SLOT_FAIL, A_SLOT_DONE, A_UNSCHED, A_QTIMED: kind = K_RO;
      A_INT_EN:     begin kind = K_RW; mask = 32'h1FF; end
      A_INT_STATUS: begin kind = K_W1C; mask = 32'h1FF; end
      A_SESS_CYC, A_RUN_CYC, A_WAIT_CYC, A_SESS_COUNT, A_FIFO_STAT, A_FIFO_DATA0, A_FIFO_DATA1:
      kind = K_RO;
      A_BD_ADDR:    begin kind = K_BD; mask = 32'h001F_3FFF; end
      A_BD_CMD:     kind = K_BDCMD;
      A_BD_DATA0:   begin kind = K_BD; mask = 32'hFFFF_FFFF; end
      A_BD_DATA1:   begin kind = K_BD; mask = 32'hFFFF_FFFF; end
      A_BD_DATA2:   begin kind = K_BD; mask = 32'h0000_00FF; end
      A_BD_FLAGS:   kind = K_RO;
      A_ECC_CORR, A_ECC_UNCORR, A_ECC_PARTIAL, A_ECC_ENC_FAIL: begin
        kind = K_STICKY;
        mask = 32'h0000_FFFF;
      end
      A_ROM_DONE, A_ROM_FAIL, A_ROM_UNSCHED, A_ROM_QTIMED, A_ROM_TE_FAIL, A_ROM_TE_QTIMED:
      kind = K_RO;
      A_ROM_TE_SLOTS: begin kind = K_RWT; mask = (32'd1 << ROMS) - 1; end
      default: begin
        if (w >= A_FAIL_CNT && w < A_SLOT_CFG) kind = K_RO;
        else if (w >= A_SLOT_CFG && w < A_UCODE) begin
          kind = K_RWLT;
          mask = 32'h1FF;
          rst  = 32'h101;
        end else if (w >= A_UCODE && w < A_ROM) begin
          kind = K_RWL;
          mask = 32'hFFFF_FFFF;
        end else if (w >= A_ROM && w < 12'h200) kind = K_RO;
        else if (w >= A_ECC_GEOM && w < MAP_END) kind = K_RO;
        else if (w >= A_ROM_GEOM && w < ROM_END) begin
          // settings of an absent ROM read 0 and refuse writes
          if (w >= A_ROM_CFG && w < A_ROM_SIG && int'(w[3:2]) < ROMS) begin
            kind = K_RWLT;
            mask = (w < A_ROM_EXP) ? 32'h1FF : 32'hFFFF_FFFF;
            rst  = (w < A_ROM_EXP) ? 32'h001 : 32'h0;
          end else kind = K_RO;
        end
      end
    endcase
  endfunction

  // ==========================================================================
  // March notation encoder
  // ==========================================================================
  // Turns text such as "up(w0); up(r0,w1); down(r1,w0)" into element words.
  function automatic void march_encode(input string text, output bit [31:0] elems[$]);
    string     item;
    int        pos;
    elems.delete();
    pos = 0;
    while (pos < text.len()) begin
      int stop;
      stop = pos;
      while (stop < text.len() && text[stop] != ";") stop++;
      item = text.substr(pos, stop - 1);
      pos  = stop + 1;
      begin
        bit [31:0] word;
        bit        down;
        int        ops;
        int        i;
        int        open_at;
        word = 0;
        ops  = 0;
        open_at = -1;
        for (i = 0; i < item.len(); i++) if (item[i] == "(") begin open_at = i; break; end
        if (open_at < 0) continue;
        down = 0;
        for (i = 0; i + 3 < open_at; i++) if (item.substr(i, i + 3) == "down") down = 1;
        i = open_at + 1;
        while (i < item.len() && item[i] != ")") begin
          if (item[i] == "w" || item[i] == "r") begin
            bit [2:0] op;
            op[2:1] = (item[i] == "w") ? 2'd0 : 2'd1;
            op[0]   = (item[i+1] == "1");
            word[3*ops+:3] = op;
            ops++;
            i += 2;
          end else i++;
        end
        word[26:24] = 3'(ops - 1);
        word[27]    = down;
        // the port letter follows the closing parenthesis
        for (int j = i + 1; j < item.len(); j++) if (item[j] == "B") word[30] = 1'b1;
        elems.push_back(word);
      end
    end
  endfunction

  // ==========================================================================
  // Memory contents seen by the backdoor
  // ==========================================================================
  function automatic bit [71:0] mem_seed(int slot, int addr);
    bit [31:0] h;
    h = 32'(addr) * 32'h9E37_79B1 ^ (32'(slot) << 20) ^ 32'h5A5A_0F0F;
    return {h[7:0] ^ 8'hC3, h ^ 32'hFFFF_0000, ~h};
  endfunction

  // a candidate index: RAM slots, then ROM slots
  function automatic int cand_width(int cand);
    return (cand < SLOTS) ? sm_cfg_width(cand) : sm_cfg_rom_width(cand - SLOTS);
  endfunction

  function automatic bit [71:0] width_mask(int slot);
    bit [71:0] m;
    m = 0;
    for (int b = 0; b < cand_width(slot); b++) m[b] = 1'b1;
    return m;
  endfunction

  // every mapped word of the register map
  function automatic void map_words(output bit [11:0] words[$]);
    words.delete();
    for (int a = 0; a < MAP_END; a += 4) words.push_back(12'(a));
    for (int a = ROM_LO; a < ROM_END; a += 4) words.push_back(12'(a));
  endfunction

  // ==========================================================================
  // SECDED code of ECC slots
  // ==========================================================================
  function automatic bit slot_ecc(int slot);
    return (slot < SLOTS) && (sm_cfg_ecc(slot) != 0);
  endfunction

  function automatic bit slot_two_port(int slot);
    return (slot < SLOTS) && (sm_cfg_two_port(slot) != 0);
  endfunction

  function automatic int check_bits(int width);
    int c;
    c = 1;
    while (width > (1 << (c - 1))) c++;
    return c;
  endfunction

  function automatic int data_bits(int slot);
    return slot_ecc(slot) ? sm_cfg_width(slot) - check_bits(sm_cfg_width(slot)) : sm_cfg_width(slot);
  endfunction

  function automatic bit [7:0] code_column(int width, int bit_index);
    bit [511:0] columns;
    columns = sm_ecc_columns(width);
    return columns[8*bit_index+:8];
  endfunction

  function automatic bit [7:0] check_of(int slot, bit [71:0] data);
    bit [7:0] check;
    check = 0;
    for (int j = 0; j < data_bits(slot); j++) if (data[j]) check ^= code_column(sm_cfg_width(slot), j);
    return check;
  endfunction

  // codeword of the data bits: data in 0 .. k-1, check bits from k
  function automatic bit [71:0] encode(int slot, bit [71:0] data);
    bit [71:0] word;
    bit [7:0]  check;
    int        k;
    k     = data_bits(slot);
    word  = 0;
    check = check_of(slot, data);
    for (int j = 0; j < k; j++) word[j] = data[j];
    for (int i = 0; i < check_bits(sm_cfg_width(slot)); i++) word[k+i] = check[i];
    return word;
  endfunction

  // decoded data bits and the two flags, as section 17.1 gives them
  function automatic void decode(int slot, bit [71:0] word, output bit [71:0] data, output bit corr,
                                 output bit uncorr);
    bit [7:0] syndrome;
    int       k;
    int       c;
    k        = data_bits(slot);
    c        = check_bits(sm_cfg_width(slot));
    data     = 0;
    corr     = 0;
    uncorr   = 0;
    for (int j = 0; j < k; j++) data[j] = word[j];
    syndrome = check_of(slot, data);
    for (int i = 0; i < c; i++) syndrome[i] ^= word[k+i];
    if (syndrome == 0) return;
    if ($countones(syndrome) == 1) begin
      corr = 1;
      return;
    end
    for (int j = 0; j < k; j++) begin
      if (syndrome == code_column(sm_cfg_width(slot), j)) begin
        data[j] = ~data[j];
        corr    = 1;
        return;
      end
    end
    uncorr = 1;
  endfunction

  // ==========================================================================
  // Fail FIFO stand-in
  // ==========================================================================
  class fifo_stub;
    bit [45:0] q[$];
    bit        overflow;

    function void push(bit [45:0] rec);
      if (q.size() < FIFO_DEPTH) q.push_back(rec);
    endfunction

    function void pop();
      if (q.size() > 0) void'(q.pop_front());
    endfunction

    function void clear();
      q.delete();
      overflow = 0;
    endfunction
  endclass

  // ==========================================================================
  // Direct-access port stand-in
  // ==========================================================================
  class dir_stub;
    bit [71:0] mem[int];
    dir_op_t   log[$];

    function bit [71:0] read(int slot, int addr);
      int key;
      key = slot * 16384 + addr;
      if (!mem.exists(key)) mem[key] = mem_seed(slot, addr);
      return mem[key] & width_mask(slot);
    endfunction

    function void write(int slot, int addr, bit [71:0] data, bit [8:0] be);
      bit [71:0] lanes;
      bit [71:0] old;
      int        key;
      key   = slot * 16384 + addr;
      old   = read(slot, addr);
      lanes = 0;
      for (int b = 0; b < 9; b++) if (be[b]) lanes[b*8+:8] = 8'hFF;
      lanes    = lanes & width_mask(slot);
      mem[key] = (old & ~lanes) | (data & lanes);
    endfunction
  endclass

  // ==========================================================================
  // Register model
  // ==========================================================================
  class reg_model;
    // inputs from the other units
    bit        seq_busy;
    bit        sess_active;
    bit        te_busy;            // TE_STATUS.BUSY, refuses the backdoor and START
    bit [31:0] sess_cycles;
    bit [31:0] run_cycles;
    bit [15:0] sess_count;
    bit        stopped;
    bit [15:0] slot_fail;
    bit [15:0] fail_count[SLOTS];
    bit        tokens_held;
    bit        wait_over_in;
    bit [31:0] wait_cycles;
    bit [31:0] unsched;            // candidate vectors: RAM slots, then ROMs
    bit [31:0] qtimed;
    bit [15:0] slot_done;
    bit [31:0] slot_test;
    bit        overflow;
    bit        rep_loading;
    bit        rep_busy;
    bit        bira_en;            // REPAIR_MODE.BIRA_EN of the repair unit
    bit [45:0] fifo[$];

    // register state
    bit [31:0] store[int];
    bit        run_busy;
    bit        done;
    bit        aborted;
    bit        abort_taken;        // ABORT accepted while BUSY in this run
    bit        wait_over;
    bit [8:0]  int_st;
    bit        full_seen;
    bit [15:0] sticky[4];          // ECC_CORR, ECC_UNCORR, ECC_PARTIAL, ECC_ENC_FAIL
    bit [31:0] bd_flags;

    // backdoor memory and expected port operations
    bit [71:0] shadow[int];
    dir_op_t   dir_expect[$];

    // accepted commands
    int        n_start;
    int        n_abort;
    int        n_resume;
    int        n_clear;

    bit [31:0] rom_words[16];

    // ROM slot verdicts
    bit [3:0]  rom_done;
    bit [3:0]  rom_fail;
    bit [3:0]  rom_te_fail;
    bit [3:0]  rom_te_qtimed;
    bit [31:0] rom_sig[ROM_MAX];
    bit [31:0] rom_te_sig[ROM_MAX];

    function new();
      bit [31:0] elems[$];
      foreach (rom_words[i]) rom_words[i] = 0;
      march_encode("up(w0) A; up(r0,w1) A; down(r1,w0) A", elems);
      foreach (elems[i]) rom_words[i] = elems[i];
      march_encode("up(w0) A; up(r0,w1) A; up(r1,w0) B; down(r0,w1) B; down(r1,w0) A; up(r0) B", elems);
      foreach (elems[i]) rom_words[8+i] = elems[i];
      reset();
    endfunction

    // ------------------------------------------------------------------------
    // Reset
    // ------------------------------------------------------------------------
    function void reset();
      kind_e     kind;
      bit [31:0] mask;
      bit [31:0] rst;
      bit [11:0] words[$];
      store.delete();
      map_words(words);
      foreach (words[i]) begin
        reg_info(words[i], kind, mask, rst);
        if (kind == K_RW || kind == K_RWL || kind == K_RWLT || kind == K_BD || kind == K_RWT)
          store[int'(words[i])] = rst;
      end
      rom_done      = 0;
      rom_fail      = 0;
      rom_te_fail   = 0;
      rom_te_qtimed = 0;
      foreach (rom_sig[i]) begin
        rom_sig[i]    = 0;
        rom_te_sig[i] = 0;
      end
      run_busy  = 0;
      done      = 0;
      aborted   = 0;
      abort_taken = 0;
      wait_over = 0;
      int_st    = 0;
      foreach (sticky[i]) sticky[i] = 0;
      bd_flags  = 0;
      dir_expect.delete();
      fifo.delete();
      overflow  = 0;
      full_seen = 0;
      // edge detectors restart at zero, so inputs held high rise again
      if (stopped) int_st[1] = 1;
      if (qtimed != 0) int_st[3] = 1;
      if (wait_over_in) begin
        int_st[4] = 1;
        wait_over = 1;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Views
    // ------------------------------------------------------------------------
    function bit busy();
      return run_busy | seq_busy;
    endfunction

    function bit pass();
      return done && !aborted && slot_fail == 0 && unsched == 0 && qtimed == 0 && rom_fail == 0;
    endfunction

    function bit [3:0] rom_enable();
      bit [3:0] m;
      m = 0;
      for (int r = 0; r < ROMS; r++) m[r] = store[A_ROM_CFG+4*r][8];
      return m;
    endfunction

    // TESTMODE as a candidate index, 31 where it names no built memory
    function int tm_cand();
      bit [31:0] tm;
      tm = get(A_TESTMODE);
      if (tm[4]) return (int'(tm[1:0]) < ROMS) ? SLOTS + int'(tm[1:0]) : 31;
      return (int'(tm[3:0]) < SLOTS) ? int'(tm[3:0]) : 31;
    endfunction

    function bit [31:0] rom_geom(int rom);
      bit [31:0] g;
      g        = 0;
      g[14:0]  = 15'(sm_cfg_rom_words(rom));
      g[21:15] = 7'(sm_cfg_rom_width(rom));
      g[24:23] = 2'(sm_cfg_rom_rd_lat(rom));
      return g;
    endfunction

    function bit [31:0] get(bit [11:0] a);
      return store[int'({a[11:2], 2'b00})];
    endfunction

    function bit [31:0] geom(int slot);
      bit [31:0] g;
      g        = 0;
      g[14:0]  = 15'(sm_cfg_words(slot));
      g[21:15] = 7'(sm_cfg_width(slot));
      g[22]    = 1'(sm_cfg_two_port(slot));
      g[24:23] = 2'(sm_cfg_rd_lat(slot));
      g[27:25] = 3'(sm_cfg_fold_log2(slot));
      g[28]    = 1'(sm_cfg_mirror(slot));
      g[29]    = 1'(sm_cfg_ecc(slot));
      return g;
    endfunction

    function bit [31:0] ecc_geom(int slot);
      bit [31:0] g;
      g        = 0;
      g[6:0]   = 7'(data_bits(slot));
      g[11:8]  = slot_ecc(slot) ? 4'(check_bits(sm_cfg_width(slot))) : 4'd0;
      g[16]    = slot_ecc(slot);
      return g;
    endfunction

    function bit [15:0] ecc_slots();
      bit [15:0] m;
      for (int s = 0; s < SLOTS; s++) m[s] = slot_ecc(s);
      return m;
    endfunction

    function bit tm_active();
      bit [31:0] tm;
      tm = get(A_TESTMODE);
      return slot_test[tm_cand()] && !busy() && !sess_active;
    endfunction

    function bit [31:0] status();
      bit [31:0] s;
      s    = 0;
      s[0] = busy();
      s[1] = done;
      s[2] = pass();
      s[3] = stopped;
      s[4] = aborted;
      s[5] = wait_over;
      s[6] = tokens_held;
      s[7] = sess_active;
      s[8] = tm_active();
      return s;
    endfunction

    function bit [31:0] ro_value(bit [11:0] a);
      bit [11:0] w;
      int        n;
      w = {a[11:2], 2'b00};
      n = int'(w[5:2]);
      case (w)
        A_ID:         return 32'h534D_0300;
        A_BD_FLAGS:   return bd_flags;
        A_STATUS:     return status();
        A_SLOT_FAIL:  return {16'd0, slot_fail};
        A_SLOT_DONE:  return {16'd0, slot_done};
        A_UNSCHED:    return {16'd0, unsched[15:0]};
        A_QTIMED:     return {16'd0, qtimed[15:0]};
        A_ROM_DONE:   return {28'd0, rom_done};
        A_ROM_FAIL:   return {28'd0, rom_fail};
        A_ROM_UNSCHED: return 32'(unsched[SLOTS+:ROMS]);
        A_ROM_QTIMED: return 32'(qtimed[SLOTS+:ROMS]);
        A_ROM_TE_FAIL: return {28'd0, rom_te_fail};
        A_ROM_TE_QTIMED: return {28'd0, rom_te_qtimed};
        A_SESS_CYC:   return sess_cycles;
        A_RUN_CYC:    return run_cycles;
        A_WAIT_CYC:   return wait_cycles;
        A_SESS_COUNT: return {16'd0, sess_count};
        A_FIFO_STAT: begin
          bit [31:0] f;
          f       = 0;
          f[6:0]  = 7'(fifo.size());
          f[8]    = (fifo.size() == 0);
          f[9]    = (fifo.size() == FIFO_DEPTH);
          f[10]   = overflow;
          return f;
        end
        A_FIFO_DATA0: return fifo.size() ? {1'b1, fifo[0][30:0]} : 32'd0;
        A_FIFO_DATA1: return fifo.size() ? {18'd0, fifo[0][45:32]} : 32'd0;
        default: begin
          if (w >= A_ROM_GEOM) begin
            int r;
            r = int'(w[3:2]);
            if (r >= ROMS) return 0;
            if (w < A_ROM_CFG) return rom_geom(r);
            if (w >= A_ROM_TE_SIG) return rom_te_sig[r];
            if (w >= A_ROM_SIG) return rom_sig[r];
            return 0;
          end
          if (w >= A_FAIL_CNT && w < A_GEOM) return {16'd0, fail_count[n]};
          if (w >= A_GEOM && w < A_SLOT_CFG) return geom(n);
          if (w >= A_ECC_GEOM) return ecc_geom(n);
          if (w >= A_ROM) return rom_words[n];
          return 32'hDEAD_BEEF;
        end
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // START checks
    // ------------------------------------------------------------------------
    function bit start_ok();
      bit [31:0] mode;
      bit [31:0] count;
      bit [1:0]  algo;
      mode = get(A_MODE);
      algo = mode[2:1];
      if (busy()) return 0;
      if (get(A_TESTMODE) & 32'h100) return 0;
      if (te_busy || rep_loading || rep_busy) return 0;
      begin
        bit any;
        any = 0;
        for (int s = 0; s < SLOTS; s++) if (store[A_SLOT_CFG+4*s] & 32'h100) any = 1;
        // a run of ROM slots alone skips every pattern rule
        if (!any) return rom_enable() != 0;
      end
      if (get(A_BGSEL) == 0) return 0;
      if (get(A_ADDR_LO) > get(A_ADDR_HI)) return 0;
      if (algo == 3) return 0;
      if (mode[6]) begin
        bit [31:0] bgsel;
        bgsel = get(A_BGSEL);
        if (bira_en || !bgsel[4]) return 0;
      end
      if (algo == 2) begin
        count = get(A_PROG);
        if (count == 0 || count > 16) return 0;
        for (int e = 0; e < count; e++) begin
          bit [31:0] word;
          int        ops;
          word = store[A_UCODE+4*e];
          if (word[29:28] == 2'd3) return 0;
          if (word[31] != 0) return 0;
          ops = int'(word[26:24]) + 1;
          if (ops > 1) for (int k = 0; k < ops; k++) if (word[3*k+1+:2] == 2'd3) return 0;
        end
      end
      return 1;
    endfunction

    // ------------------------------------------------------------------------
    // Program read
    // ------------------------------------------------------------------------
    function void prog_read(int idx, output bit [31:0] elem, output int count, output bit fast_row);
      bit [31:0] mode;
      mode     = get(A_MODE);
      elem     = 0;
      count    = 0;
      fast_row = 0;
      case (mode[2:1])
        2'd0: begin
          count = 3;
          if (idx < 8) elem = rom_words[idx];
          for (int e = 0; e < 3; e++) if (rom_words[e][29:28] == 1) fast_row = 1;
        end
        2'd1: begin
          count = 6;
          if (idx < 8) elem = rom_words[8+idx];
          for (int e = 0; e < 6; e++) if (rom_words[8+e][29:28] == 1) fast_row = 1;
        end
        2'd2: begin
          count = int'(get(A_PROG));
          elem  = store[A_UCODE+4*idx];
          for (int e = 0; e < count && e < 16; e++) if (store[A_UCODE+4*e][29:28] == 1) fast_row = 1;
        end
        default: ;
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // Events from the other units
    // ------------------------------------------------------------------------
    function void run_end(bit was_aborted);
      done      = 1;
      aborted   = was_aborted || abort_taken;
      run_busy  = 0;
      int_st[0] = 1;
    endfunction

    // one-cycle events of the repair unit (bit 5) and the in-field engine
    // (bits 6 and 7)
    function void unit_event(int bit_index);
      int_st[bit_index] = 1;
    endfunction

    function void set_stopped(bit value);
      if (value && !stopped) int_st[1] = 1;
      stopped = value;
    endfunction

    function void set_qtimed(bit [31:0] value);
      if ((value & ~qtimed) != 0) int_st[3] = 1;
      qtimed = value;
    endfunction

    function void set_wait_over(bit value);
      if (value && !wait_over_in) begin
        int_st[4] = 1;
        wait_over = 1;
      end
      wait_over_in = value;
    endfunction

    // one-cycle collar events: bit m of mask for slot m
    function void ecc_event(int kind, bit [15:0] mask);
      bit [15:0] seen;
      seen = mask & ecc_slots();
      sticky[kind] |= seen;
      if (kind != EV_ENC_FAIL && seen != 0) int_st[8] = 1;
    endfunction

    // ROM compares: a key-on or in-field verdict of one ROM
    function void rom_compare(int rom, bit in_field, bit fail, bit [31:0] sig);
      if (in_field) begin
        if (fail) rom_te_fail[rom] = 1;
        rom_te_sig[rom] = sig;
      end else begin
        rom_done[rom] = 1;
        if (!rom_fail[rom]) rom_sig[rom] = sig;
        if (fail) rom_fail[rom] = 1;
      end
    endfunction

    function void te_start();
      rom_te_fail   = 0;
      rom_te_qtimed = 0;
      foreach (rom_te_sig[i]) rom_te_sig[i] = 0;
    endfunction

    function void fifo_changed();
      bit full;
      full = (fifo.size() == FIFO_DEPTH);
      if (full && !full_seen) int_st[2] = 1;
      full_seen = full;
    endfunction

    // ------------------------------------------------------------------------
    // Backdoor memory
    // ------------------------------------------------------------------------
    function bit [71:0] mem_read(int slot, int addr);
      int key;
      key = slot * 16384 + addr;
      if (!shadow.exists(key)) shadow[key] = mem_seed(slot, addr);
      return shadow[key] & width_mask(slot);
    endfunction

    function void mem_write(int slot, int addr, bit [71:0] data, bit [8:0] be);
      bit [71:0] word;
      int        width;
      word  = mem_read(slot, addr);
      width = sm_cfg_width(slot);
      for (int b = 0; b < width; b++) if (be[b/8]) word[b] = data[b];
      shadow[slot*16384+addr] = word;
    endfunction

    // ------------------------------------------------------------------------
    // One register access
    // ------------------------------------------------------------------------
    function rsp_t access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, bit priv);
      rsp_t      r;
      kind_e     kind;
      bit [31:0] mask;
      bit [31:0] rst;
      bit [31:0] lanes;
      bit [31:0] bits;
      int        w;
      r.data  = 0;
      r.err   = 0;
      r.bd_go = 0;
      reg_info(addr, kind, mask, rst);
      w = int'({addr[11:2], 2'b00});
      lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      bits  = wdata & lanes;

      // reads
      if (!write) begin
        case (kind)
          K_NONE: r.err = 1;
          K_RO: begin
            r.data = ro_value(addr);
            if (w == A_FIFO_DATA1 && fifo.size() > 0) begin
              void'(fifo.pop_front());
              fifo_changed();
            end
          end
          K_RW, K_RWL, K_RWLT, K_BD, K_RWT: r.data = store[w];
          K_W1C: r.data = {23'd0, int_st};
          K_STICKY: r.data = {16'd0, sticky[(w-A_ECC_CORR)/4]};
          default: r.data = 0;
        endcase
        return r;
      end

      // writes
      if (!priv) begin
        r.err = 1;
        return r;
      end
      if (strb == 0) return r;
      case (kind)
        K_NONE, K_RO: r.err = 1;
        K_RWL: begin
          bit [31:0] next;
          next = ((store[w] & ~lanes) | bits) & mask;
          if (busy()) r.err = 1;
          else if (w == A_TESTMODE && next[8] && next[4] && int'(next[1:0]) >= ROMS) r.err = 1;
          else store[w] = next;
        end
        K_RWT: begin
          if (te_busy) r.err = 1;
          else store[w] = ((store[w] & ~lanes) | bits) & mask;
        end
        K_RWLT: begin
          if (busy() || te_busy) r.err = 1;
          else store[w] = ((store[w] & ~lanes) | bits) & mask;
        end
        K_RW, K_BD: store[w] = ((store[w] & ~lanes) | bits) & mask;
        K_W1C: int_st = int_st & ~bits[8:0];
        K_STICKY: sticky[(w-A_ECC_CORR)/4] &= ~bits[15:0];
        K_CTRL: begin
          int picks;
          picks = int'(bits[0]) + int'(bits[1]) + int'(bits[2]);
          if (picks > 1) r.err = 1;
          else if (bits[0] && !start_ok()) r.err = 1;
          else begin
            if (bits[1] && busy()) begin
              n_abort++;
              abort_taken = 1;
            end
            if (bits[2] && stopped) n_resume++;
            if (bits[3]) begin
              n_clear++;
              fifo.delete();
              overflow = 0;
              fifo_changed();
            end
            if (bits[0]) begin
              n_start++;
              run_busy  = 1;
              done      = 0;
              aborted   = 0;
              abort_taken = 0;
              wait_over = 0;
              sticky[EV_ENC_FAIL] = 0;
              rom_done = 0;
              rom_fail = 0;
              foreach (rom_sig[i]) rom_sig[i] = 0;
              fifo.delete();
              fifo_changed();
            end
          end
        end
        K_BDCMD: begin
          if (bits[0]) begin
            bit [31:0] bd_addr;
            int        slot;
            bit        we;
            bit        dec;
            bit        port;
            bit        rom;
            r.bd_go = 1;
            bd_addr = store[A_BD_ADDR];
            slot    = int'(bd_addr[19:16]);
            rom     = bd_addr[20];
            we      = bits[1];
            dec     = bits[2];
            port    = bits[3];
            if (rom) slot = (int'(bd_addr[17:16]) < ROMS) ? SLOTS + int'(bd_addr[17:16]) : 31;
            if (busy() || sess_active || te_busy || slot == 31 || !slot_test[slot]) r.err = 1;
            else if (rom && (we || dec || port)) r.err = 1;
            else if (dec && we) r.err = 1;
            else if (dec && !slot_ecc(slot)) r.err = 1;
            else if (port && (!dec || !slot_two_port(slot))) r.err = 1;
            else begin
              dir_op_t op;
              op.slot  = slot;
              op.op    = we ? OP_WRITE : (dec ? OP_DREAD : OP_READ);
              op.port  = port;
              op.addr  = bd_addr[13:0];
              op.wdata = {store[A_BD_DATA2][7:0], store[A_BD_DATA1], store[A_BD_DATA0]};
              op.be    = bits[12:4];
              dir_expect.push_back(op);
              bd_flags = 0;
              if (we) mem_write(slot, op.addr, op.wdata, op.be);
              else begin
                bit [71:0] data;
                data = mem_read(slot, op.addr);
                if (dec) begin
                  bit [71:0] raw;
                  bit        corr;
                  bit        uncorr;
                  raw = data;
                  decode(slot, raw, data, corr, uncorr);
                  bd_flags = {23'd0, 1'b1, 6'd0, uncorr, corr};
                end
                store[A_BD_DATA0] = data[31:0];
                store[A_BD_DATA1] = data[63:32];
                store[A_BD_DATA2] = {24'd0, data[71:64]};
              end
            end
          end
        end
        default: ;
      endcase
      return r;
    endfunction
  endclass

endpackage
