// ============================================================================
// sm_ref_pkg.sv : transaction-level reference model of the March engine
// ============================================================================
package sm_ref_pkg;

  import sm_fault_pkg::*;

`include "sm_defs.vh"
`include "sm_config.vh"

  typedef bit [SM_PHYS_W-1:0] word_t;

  // ==========================================================================
  // Timing bounds used for retention faults
  // ==========================================================================
  // The model counts issue cycles exactly (t_lo). The upper clock (t_hi) adds
  // the largest element gap and session overhead, and a large step wherever
  // the design may wait for an unbounded time (owners, tokens, holds).
  localparam int     REF_ELEM_GAP      = 8;
  localparam int     REF_SESS_OVERHEAD = 32;
  localparam longint REF_UNBOUNDED     = 64'd1 << 40;

  // ==========================================================================
  // Records and sessions
  // ==========================================================================
  typedef struct {
    int     addr;
    int     bit_idx;
    bit     multi;
    int     mem;
    int     elem;
    bit     port;
    int     phase;
    int     bg_kind;
    int     walk_idx;
    bit     pair;
    longint op_seq;
    int     session;
    int     loop_idx;
  } fail_rec_t;

  typedef struct {
    bit [15:0] members;
    int        first;
    int        words;
    int        phys_width;
    int        fold_log2;
    int        backgrounds;
    int        elements;
    int        port_passes;
    longint    issue_cycles;
    longint    bound;
    int        loop_idx;
    int        first_rec;
    int        num_recs;
    longint    first_op;
    longint    num_ops;
  } session_t;

  // Every differing bit of one failing compare, as the analyzer takes it
  typedef struct {
    int     mem;
    int     addr;
    word_t  vec;
  } fail_vec_t;

  typedef struct {
    longint op_seq;
    int     slot;
    int     addr;
    int     kind;
    bit     pair;
    int     elem;
    int     phase;
    bit     port;
    word_t  data;
    word_t  mask;
  } access_t;

  function automatic bit [31:0] rec_word0(fail_rec_t r);
    bit [31:0] w;
    w        = '0;
    w[13:0]  = r.addr[13:0];
    w[20:14] = r.bit_idx[6:0];
    w[21]    = r.multi;
    w[25:22] = r.mem[3:0];
    w[29:26] = r.elem[3:0];
    w[30]    = r.port;
    w[31]    = 1'b1;
    return w;
  endfunction

  function automatic bit [31:0] rec_word1(fail_rec_t r);
    bit [31:0] w;
    w        = '0;
    w[2:0]   = r.phase[2:0];
    w[5:3]   = r.bg_kind[2:0];
    w[12:6]  = r.walk_idx[6:0];
    w[13]    = r.pair;
    return w;
  endfunction

  function automatic string rec_fields(bit [31:0] w0, bit [31:0] w1);
    return $sformatf("slot%0d a%0d bit%0d multi%0d elem%0d port%0d phase%0d bg%0d walk%0d pair%0d",
                     w0[25:22], w0[13:0], w0[20:14], w0[21], w0[29:26], w0[30],
                     w1[2:0], w1[5:3], w1[12:6], w1[13]);
  endfunction

  function automatic string rec_str(fail_rec_t r);
    return rec_fields(rec_word0(r), rec_word1(r));
  endfunction

  // ==========================================================================
  // Microcode helpers
  // ==========================================================================
  function automatic bit [2:0] uc_op(int kind, bit pol);
    return {kind[1:0], pol};
  endfunction

  // Element from text such as "up col r0 w1", "down cpl r1 w0 n1 B", "pause".
  // Tokens: up, down, col, row, cpl, wP, rP, nP (read without compare), p,
  // and A or B for the element's port.
  function automatic bit [31:0] uc_elem(string text);
    bit [31:0] e;
    int        nops;
    string     tok;
    int        i;
    e    = '0;
    nops = 0;
    i    = 0;
    while (i <= text.len()) begin
      if (i == text.len() || text.getc(i) == " ") begin
        if (tok.len() > 0) begin
          if (tok == "up") e[SM_UC_DOWN_BIT] = 1'b0;
          else if (tok == "down") e[SM_UC_DOWN_BIT] = 1'b1;
          else if (tok == "col") e[SM_UC_SWEEP_LSB+:2] = SM_SWEEP_COL;
          else if (tok == "row") e[SM_UC_SWEEP_LSB+:2] = SM_SWEEP_ROW;
          else if (tok == "cpl") e[SM_UC_SWEEP_LSB+:2] = SM_SWEEP_CPL;
          else if (tok == "A") e[SM_UC_PORT_BIT] = SM_PORT_A;
          else if (tok == "B") e[SM_UC_PORT_BIT] = SM_PORT_B;
          else if (tok == "p" || tok == "pause") begin
            e[3*nops+:3] = uc_op(SM_OPK_PAUSE, 1'b0);
            nops++;
          end else begin
            int kind;
            case (tok.getc(0))
              "w": kind = SM_OPK_WRITE;
              "r": kind = SM_OPK_READ;
              default: kind = SM_OPK_READNC;
            endcase
            e[3*nops+:3] = uc_op(kind, tok.getc(1) == "1");
            nops++;
          end
        end
        tok = "";
      end else begin
        tok = {tok, string'(text.getc(i))};
      end
      i++;
    end
    if (nops > 0) e[SM_UC_OPCNT_LSB+:3] = 3'(nops - 1);
    return e;
  endfunction

  function automatic int uc_nops(bit [31:0] e);
    return int'(e[SM_UC_OPCNT_LSB+:3]) + 1;
  endfunction

  function automatic int uc_kind(bit [31:0] e, int k);
    return int'(e[3*k+1+:2]);
  endfunction

  function automatic bit uc_pol(bit [31:0] e, int k);
    return e[3*k];
  endfunction

  function automatic bit uc_is_pause(bit [31:0] e);
    return uc_nops(e) == 1 && uc_kind(e, 0) == SM_OPK_PAUSE;
  endfunction

  function automatic string uc_str(bit [31:0] e);
    string s;
    string names[4] = '{"w", "r", "n", "p"};
    if (e[SM_UC_DOWN_BIT]) s = "down";
    else s = "up";
    case (e[SM_UC_SWEEP_LSB+:2])
      SM_SWEEP_COL: s = {s, " col"};
      SM_SWEEP_ROW: s = {s, " row"};
      SM_SWEEP_CPL: s = {s, " cpl"};
      default:      s = {s, " rsvd"};
    endcase
    for (int k = 0; k < uc_nops(e); k++)
      s = {s, $sformatf(" %s%0d", names[uc_kind(e, k)], uc_pol(e, k))};
    if (e[SM_UC_PORT_BIT]) s = {s, " B"};
    return s;
  endfunction

  // Only the fields an element uses, for comparing ROM contents
  function automatic bit [31:0] uc_used_mask(bit [31:0] e);
    bit [31:0] m;
    m = 32'hFF00_0000;
    for (int k = 0; k < uc_nops(e); k++) m[3*k+:3] = 3'b111;
    return m;
  endfunction

  function automatic void rom_program(int algo, ref bit [31:0] prog[$]);
    prog.delete();
    if (algo == SM_ALGO_MATS) begin
      prog.push_back(uc_elem("up col w0"));
      prog.push_back(uc_elem("up col r0 w1"));
      prog.push_back(uc_elem("down col r1 w0"));
    end else begin
      prog.push_back(uc_elem("up col w0 A"));
      prog.push_back(uc_elem("up col r0 w1 A"));
      prog.push_back(uc_elem("up col r1 w0 B"));
      prog.push_back(uc_elem("down col r0 w1 B"));
      prog.push_back(uc_elem("down col r1 w0 A"));
      prog.push_back(uc_elem("up col r0 B"));
    end
  endfunction

  // ==========================================================================
  // Run configuration, as programmed into the registers
  // ==========================================================================
  class sm_ref_cfg;
    bit        parallel;
    int        algo;
    bit        log_en;
    int        port_mode;
    int        elem_count;
    bit [31:0] ucode[SM_ELEMS];
    bit [4:0]  bgsel;
    int        loops;
    int        addr_lo;
    int        addr_hi;
    int        pause;
    int        stop_n;
    int        budget;
    int        weight[SM_SLOTS];
    int        group[SM_SLOTS];
    bit        enable[SM_SLOTS];
    bit        raw;          // REPAIR_MODE.RAW, the spare column is compared
    bit        bira_en;      // REPAIR_MODE.BIRA_EN, for the START rules only
    bit        enc_path;     // MODE.ENC_PATH

    function new();
      parallel   = 0;
      algo       = SM_ALGO_MATS;
      log_en     = 0;
      port_mode  = SM_PORTM_ELEM;
      elem_count = 0;
      foreach (ucode[n]) ucode[n] = '0;
      bgsel      = 5'h01;
      loops      = 1;
      addr_lo    = 0;
      addr_hi    = (1 << SM_ADDR_W) - 1;
      pause      = 0;
      stop_n     = 0;
      budget     = 8'hFF;
      raw        = 0;
      bira_en    = 0;
      enc_path   = 0;
      for (int n = 0; n < SM_SLOTS; n++) begin
        weight[n] = 1;
        group[n]  = 0;
        enable[n] = 1;
      end
    endfunction

    function bit [31:0] mode_word();
      bit [31:0] w;
      w                      = '0;
      w[SM_MODE_PARALLEL]    = parallel;
      w[SM_MODE_ALGO_LSB+:2] = algo[1:0];
      w[SM_MODE_LOG_EN]      = log_en;
      w[SM_MODE_PORT_LSB+:2] = port_mode[1:0];
      w[SM_MODE_ENC_PATH]    = enc_path;
      return w;
    endfunction

    function bit [31:0] slot_cfg_word(int n);
      bit [31:0] w;
      w      = '0;
      w[3:0] = weight[n][3:0];
      w[7:4] = group[n][3:0];
      w[8]   = enable[n];
      return w;
    endfunction

    function void set_program(bit [31:0] prog[$]);
      elem_count = prog.size();
      foreach (ucode[n]) ucode[n] = (n < prog.size()) ? prog[n] : '0;
      algo = SM_ALGO_UCODE;
    endfunction

    function void get_program(ref bit [31:0] prog[$]);
      if (algo == SM_ALGO_UCODE) begin
        prog.delete();
        for (int n = 0; n < elem_count && n < SM_ELEMS; n++) prog.push_back(ucode[n]);
      end else begin
        rom_program(algo, prog);
      end
    endfunction

    function bit [15:0] enable_mask();
      bit [15:0] m;
      foreach (enable[n]) m[n] = enable[n];
      return m;
    endfunction

    // START refusal rules that depend on the configuration alone
    function bit start_allowed();
      if (bgsel == 0) return 0;
      if (addr_lo > addr_hi) return 0;
      if (enable_mask() == 0) return 0;
      if (algo == SM_ALGO_RSVD) return 0;
      if (enc_path && (bira_en || !bgsel[SM_BG_WALK])) return 0;
      if (algo == SM_ALGO_UCODE) begin
        if (elem_count == 0 || elem_count > SM_ELEMS) return 0;
        for (int n = 0; n < elem_count; n++) begin
          if (ucode[n][SM_UC_SWEEP_LSB+:2] == SM_SWEEP_RSVD) return 0;
          if ((ucode[n] & SM_UC_RSVD_MASK) != 0) return 0;
          if (uc_nops(ucode[n]) > 1)
            for (int k = 0; k < uc_nops(ucode[n]); k++)
              if (uc_kind(ucode[n], k) == SM_OPK_PAUSE) return 0;
        end
      end
      return 1;
    endfunction

    function string describe();
      bit [31:0] prog[$];
      string     s;
      string     order;
      get_program(prog);
      if (parallel) order = "par";
      else order = "seq";
      s = $sformatf("%s port%0d algo%0d log%0d bg%05b loops%0d win[%0d,%0d] pause%0d stop%0d budget%0d en%04h",
                    order, port_mode, algo, log_en, bgsel, loops, addr_lo, addr_hi,
                    pause, stop_n, budget, enable_mask());
      if (raw) s = {s, " raw"};
      if (enc_path) s = {s, " encoder-path"};
      foreach (prog[n]) s = {s, $sformatf(" | %s", uc_str(prog[n]))};
      return s;
    endfunction
  endclass

  // ==========================================================================
  // Random faults by class
  // ==========================================================================
  localparam int FC_SAF       = 0;
  localparam int FC_TF        = 1;
  localparam int FC_AF        = 2;
  localparam int FC_CFIN      = 3;
  localparam int FC_CFIN_WORD = 4;
  localparam int FC_CFID      = 5;
  localparam int FC_CFID_WORD = 6;
  localparam int FC_DRF       = 7;
  localparam int FC_CLASSES   = 8;

  // Victims in the check-bit columns of ECC slots
  localparam int FC_CHK_SAF       = 8;
  localparam int FC_CHK_TF        = 9;
  localparam int FC_CHK_CFIN_WORD = 10;
  localparam int FC_CHK_CFID      = 11;
  localparam int FC_CHK_DRF       = 12;
  localparam int FC_ALL_CLASSES   = 13;

  function automatic string fault_class_name(int cls);
    case (cls)
      FC_SAF:           return "stuck-at";
      FC_TF:            return "transition";
      FC_AF:            return "address-decoder";
      FC_CFIN:          return "inversion-coupling";
      FC_CFIN_WORD:     return "inversion-coupling-in-word";
      FC_CFID:          return "idempotent-coupling";
      FC_CFID_WORD:     return "idempotent-coupling-in-word";
      FC_DRF:           return "data-retention";
      FC_CHK_SAF:       return "check-bit stuck-at";
      FC_CHK_TF:        return "check-bit transition";
      FC_CHK_CFIN_WORD: return "check-bit inversion-coupling-in-word";
      FC_CHK_CFID:      return "check-bit idempotent-coupling";
      default:          return "check-bit data-retention";
    endcase
  endfunction

  // ==========================================================================
  // SECDED code of ECC slots
  // ==========================================================================
  function automatic int slot_check_bits(int slot);
    return (sm_cfg_ecc(slot) != 0) ? sm_ref_ecc_pkg::ecc_check_bits(sm_cfg_width(slot)) : 0;
  endfunction

  function automatic int slot_data_bits(int slot);
    return sm_cfg_width(slot) - slot_check_bits(slot);
  endfunction

  // Logical codeword of data bits 0 .. k-1, check bit i at bit k+i
  function automatic word_t ecc_codeword(int width, word_t data);
    return word_t'(sm_ref_ecc_pkg::ecc_encode(width, data[sm_ref_ecc_pkg::ECC_WORD_W-1:0]));
  endfunction

  function automatic int draw_addr(int lo, int hi, ref bit used[int]);
    int a;
    for (int tries = 0; tries < 1000; tries++) begin
      a = $urandom_range(hi, lo);
      if (!used.exists(a)) begin
        used[a] = 1'b1;
        return a;
      end
    end
    return -1;
  endfunction

  // One fault of a class in words lo .. hi of a slot; addresses already in
  // used are avoided so that faults of one slot never interact.
  function automatic bit draw_fault(int cls, int slot, int lo, int hi, int delay_lo, int delay_hi,
                                    ref bit used[int], output fault_t f);
    int words;
    int width;
    words = sm_cfg_words(slot);
    width = sm_cfg_width(slot);
    if (hi > words - 1) hi = words - 1;
    if (lo > hi) return 0;
    f.slot      = slot;
    f.bit_idx   = $urandom_range(width, 0);
    f.aggr_addr = 0;
    f.aggr_bit  = 0;
    f.value     = 1'($urandom);
    f.value2    = 1'($urandom);
    f.delay     = 0;
    f.addr      = draw_addr(lo, hi, used);
    if (f.addr < 0) return 0;
    case (cls)
      FC_SAF: f.kind = FK_SAF;
      FC_TF:  f.kind = FK_TF;
      FC_AF: begin
        f.kind      = FK_AF;
        f.aggr_addr = draw_addr(lo, hi, used);
        if (f.aggr_addr < 0) return 0;
      end
      FC_CFIN, FC_CFID: begin
        f.kind      = (cls == FC_CFIN) ? FK_CFIN : FK_CFID;
        f.aggr_addr = draw_addr(lo, hi, used);
        f.aggr_bit  = $urandom_range(width, 0);
        if (f.aggr_addr < 0) return 0;
      end
      FC_CFIN_WORD, FC_CFID_WORD: begin
        f.kind      = (cls == FC_CFIN_WORD) ? FK_CFIN : FK_CFID;
        f.aggr_addr = f.addr;
        f.aggr_bit  = (f.bit_idx + $urandom_range(width, 1)) % (width + 1);
      end
      default: begin
        f.kind  = FK_DRF;
        f.delay = $urandom_range(delay_hi, delay_lo);
      end
    endcase
    return 1;
  endfunction

  // One fault whose victim is a check-bit cell of an ECC slot. The in-word
  // coupling takes its aggressor among the data bits, the other coupling
  // another word's cell anywhere in the codeword or the spare column. A
  // negative check bit draws one, otherwise the victim is check bit
  // check_bit. The retention delay follows the rule of retention_elements.
  function automatic bit draw_check_fault(int cls, int slot, int lo, int hi, ref bit used[int],
                                          output fault_t f, input int check_bit = -1,
                                          input int delay_lo = 0, input int delay_hi = 0);
    int cell_class;
    int data_bits;
    if (slot_check_bits(slot) == 0) return 0;
    if (check_bit >= slot_check_bits(slot)) return 0;
    case (cls)
      FC_CHK_SAF:       cell_class = FC_SAF;
      FC_CHK_TF:        cell_class = FC_TF;
      FC_CHK_CFIN_WORD: cell_class = FC_CFIN_WORD;
      FC_CHK_DRF:       cell_class = FC_DRF;
      default:          cell_class = FC_CFID;
    endcase
    if (!draw_fault(cell_class, slot, lo, hi, delay_lo, delay_hi, used, f)) return 0;
    data_bits = slot_data_bits(slot);
    if (check_bit < 0) f.bit_idx = $urandom_range(sm_cfg_width(slot) - 1, data_bits);
    else f.bit_idx = data_bits + check_bit;
    if (cls == FC_CHK_CFIN_WORD) f.aggr_bit = $urandom_range(data_bits - 1, 0);
    return 1;
  endfunction

  // Elements that find a retention fault. A cell that loses its value after
  // more cycles without a write than any gap between two accesses inside the
  // elements, but fewer than a pause, keeps it through every element and is
  // found only by the compare that starts the first element after a pause.
  // That compare reads what the last write before the pause left, so a
  // program needs such a read of each polarity to find either lost value.
  // The indices are positions in the program, pauses included.
  function automatic void retention_elements(bit [31:0] prog[$], output int elems[$]);
    elems.delete();
    for (int n = 0; n + 1 < prog.size(); n++)
      if (uc_is_pause(prog[n]) && !uc_is_pause(prog[n+1]) &&
          uc_kind(prog[n+1], 0) == SM_OPK_READ)
        elems.push_back(n + 1);
  endfunction

  // ==========================================================================
  // Fault-injecting memory
  // ==========================================================================
  class sm_ref_mem;
    int     words;
    int     phys;
    word_t  phys_mask;
    word_t  data[];
    fault_t faults[$];
    bit     marked[];
    int     af_target[int];
    int     b_af_target[int];
    fault_t b_read[$];
    fault_t b_write[$];
    longint drf_wr_lo[$];
    longint drf_wr_hi[$];
    longint uncertain;

    function new(int words_in, int width_in);
      words     = words_in;
      phys      = width_in + 1;
      phys_mask = '0;
      for (int b = 0; b < phys; b++) phys_mask[b] = 1'b1;
      data      = new[words];
      marked    = new[words];
      uncertain = 0;
    endfunction

    function void fill(word_t value);
      foreach (data[a]) data[a] = value & phys_mask;
      foreach (faults[i]) settle_load(faults[i].addr);
    endfunction

    function void load(int addr, word_t value);
      data[addr] = value & phys_mask;
      if (marked[addr]) settle_load(addr);
    endfunction

    function word_t peek(int addr);
      return data[addr];
    endfunction

    function void add_fault(fault_t f);
      faults.push_back(f);
      drf_wr_lo.push_back(0);
      drf_wr_hi.push_back(-REF_UNBOUNDED);
      if (f.kind == FK_B_RD || f.kind == FK_B_WD) begin
        if (f.kind == FK_B_RD) b_read.push_back(f);
        else b_write.push_back(f);
        return;
      end
      if (f.kind == FK_B_AF) begin
        b_af_target[f.addr] = f.aggr_addr;
        return;
      end
      marked[f.addr] = 1'b1;
      if (f.kind == FK_AF) af_target[f.addr] = f.aggr_addr;
      if (f.kind == FK_CFIN || f.kind == FK_CFID) marked[f.aggr_addr] = 1'b1;
      settle_load(f.addr);
    endfunction

    // Stuck cells show their value from the start; retention clocks of a
    // loaded word are unknown, so the first write sets them.
    function void settle_load(int addr);
      foreach (faults[i]) begin
        if (faults[i].addr != addr) continue;
        if (faults[i].kind == FK_SAF) data[addr][faults[i].bit_idx] = faults[i].value;
        if (faults[i].kind == FK_DRF) begin
          drf_wr_lo[i] = 0;
          drf_wr_hi[i] = -REF_UNBOUNDED;
        end
      end
    endfunction

    // Port B's own decoder fault comes first, then the array's
    function int loc_of(int addr, bit port = SM_PORT_A);
      if (port == SM_PORT_B && b_af_target.exists(addr)) return b_af_target[addr];
      if (marked[addr] && af_target.exists(addr)) return af_target[addr];
      return addr;
    endfunction

    // A bit about to be overwritten needs no decision, so skip marks it.
    function void settle_retention(int loc, longint t_lo, longint t_hi, word_t skip);
      foreach (faults[i]) begin
        longint lower;
        longint upper;
        if (faults[i].kind != FK_DRF || faults[i].addr != loc) continue;
        if (skip[faults[i].bit_idx]) continue;
        if (data[loc][faults[i].bit_idx] != faults[i].value) continue;
        lower = t_lo - drf_wr_lo[i];
        upper = t_hi - drf_wr_hi[i];
        if (lower >= faults[i].delay) data[loc][faults[i].bit_idx] = ~faults[i].value;
        else if (upper >= faults[i].delay) begin
          uncertain++;
          if (uncertain <= 4)
            $display("sm_ref: retention of %s undecided, %0d to %0d cycles since its write",
                     fault_name(faults[i]), lower, upper);
        end
      end
    endfunction

    function word_t read(int addr, longint t_lo, longint t_hi, bit port = SM_PORT_A);
      int    loc;
      word_t value;
      loc = loc_of(addr, port);
      if (marked[loc]) settle_retention(loc, t_lo, t_hi, '0);
      value = data[loc];
      if (port == SM_PORT_B) foreach (b_read[i]) value[b_read[i].bit_idx] = b_read[i].value;
      return value;
    endfunction

    function void write(int addr, word_t value, word_t mask, longint t_lo, longint t_hi,
                        bit port = SM_PORT_A);
      int    loc;
      word_t old;
      word_t stored;
      word_t changed;
      loc = loc_of(addr, port);
      if (port == SM_PORT_B)
        foreach (b_write[i]) if (mask[b_write[i].bit_idx]) value[b_write[i].bit_idx] = b_write[i].value;
      if (!marked[loc]) begin
        data[loc] = ((data[loc] & ~mask) | (value & mask)) & phys_mask;
        return;
      end

      // store with per-bit faults
      settle_retention(loc, t_lo, t_hi, mask);
      old    = data[loc];
      stored = ((old & ~mask) | (value & mask)) & phys_mask;
      foreach (faults[i]) begin
        int b;
        if (faults[i].addr != loc) continue;
        b = faults[i].bit_idx;
        case (faults[i].kind)
          FK_SAF: stored[b] = faults[i].value;
          FK_TF:
            if (mask[b] && old[b] != faults[i].value && stored[b] == faults[i].value)
              stored[b] = old[b];
          FK_DRF:
            if (mask[b]) begin
              drf_wr_lo[i] = t_lo;
              drf_wr_hi[i] = t_hi;
            end
          default: ;
        endcase
      end
      data[loc] = stored;

      // coupling from aggressor bits that changed
      changed = old ^ stored;
      foreach (faults[i]) begin
        int    ab;
        int    victim;
        if (faults[i].kind != FK_CFIN && faults[i].kind != FK_CFID) continue;
        if (faults[i].aggr_addr != loc) continue;
        ab = faults[i].aggr_bit;
        if (!changed[ab] || stored[ab] != faults[i].value) continue;
        victim = faults[i].addr;
        if (faults[i].kind == FK_CFIN) data[victim][faults[i].bit_idx] = ~data[victim][faults[i].bit_idx];
        else data[victim][faults[i].bit_idx] = faults[i].value2;
        foreach (faults[j])
          if (faults[j].kind == FK_SAF && faults[j].addr == victim)
            data[victim][faults[j].bit_idx] = faults[j].value;
      end
    endfunction
  endclass

  // ==========================================================================
  // March interpreter and scheduler
  // ==========================================================================
  class sm_ref_model;
    // geometry
    int        g_words[SM_SLOTS];
    int        g_width[SM_SLOTS];
    int        g_two_port[SM_SLOTS];
    int        g_rd_lat[SM_SLOTS];
    int        g_fold_log2[SM_SLOTS];
    int        g_xor[SM_SLOTS];
    bit        g_mirror[SM_SLOTS];
    bit        g_ecc[SM_SLOTS];
    int        g_data_bits[SM_SLOTS];
    word_t     g_phys_mask[SM_SLOTS];
    word_t     pat_checker[SM_SLOTS][2][2];
    word_t     pat_colstr[SM_SLOTS][2];

    sm_ref_mem mem[SM_SLOTS];
    sm_ref_cfg cfg;

    // current repair, applied in runs without REPAIR_MODE.RAW
    bit        rep_word_valid[SM_SLOTS][SM_SPARE_WORDS];
    int        rep_word_addr[SM_SLOTS][SM_SPARE_WORDS];
    bit        rep_col_valid[SM_SLOTS];
    int        rep_col_bit[SM_SLOTS];
    word_t     spare_data[SM_SLOTS][SM_SPARE_WORDS];

    // results
    fail_rec_t recs[$];
    session_t  sessions[$];
    bit [15:0] slot_fail;
    bit [15:0] slot_done;
    bit [15:0] unsched;
    int        fail_cnt[SM_SLOTS];
    int        acc_writes[SM_SLOTS];
    int        acc_reads[SM_SLOTS];
    int        acc_b[SM_SLOTS];        // of these, operations on port B
    int        acc_spare_reads[SM_SLOTS];
    bit [15:0] enc_fail;               // ECC_ENC_FAIL
    bit        pass;
    longint    total_ops;
    longint    total_fails;

    // tracing, off for speed
    bit        trace_en;
    access_t   trace[$];
    bit        fail_vec_en;
    fail_vec_t fail_vecs[$];

    // run state
    int        rr;
    longint    op_seq;
    longint    t_lo;
    longint    t_hi;
    bit        hold_possible;
    bit [31:0] prog[$];
    bit        prog_fast_row;

    function new();
      for (int m = 0; m < SM_SLOTS; m++) begin
        g_words[m]     = sm_cfg_words(m);
        g_width[m]     = sm_cfg_width(m);
        g_two_port[m]  = sm_cfg_two_port(m);
        g_rd_lat[m]    = sm_cfg_rd_lat(m);
        g_fold_log2[m] = sm_cfg_fold_log2(m);
        g_xor[m]       = sm_cfg_xor(m);
        g_mirror[m]    = sm_cfg_mirror(m) != 0;
        g_ecc[m]       = sm_cfg_ecc(m) != 0;
        g_data_bits[m] = slot_data_bits(m);
      end
      trace_en    = 0;
      fail_vec_en = 0;
      reset_memories();
      clear_repair();
    endfunction

    // ------------------------------------------------------------------------
    // Repair steering
    // ------------------------------------------------------------------------
    function void clear_repair();
      for (int m = 0; m < SM_SLOTS; m++) begin
        for (int k = 0; k < SM_SPARE_WORDS; k++) begin
          rep_word_valid[m][k] = 1'b0;
          rep_word_addr[m][k]  = 0;
          spare_data[m][k]     = '0;
        end
        rep_col_valid[m] = 1'b0;
        rep_col_bit[m]   = 0;
      end
    endfunction

    function void set_spare_word(int m, int k, bit valid, int addr);
      rep_word_valid[m][k] = valid;
      rep_word_addr[m][k]  = addr;
    endfunction

    function void set_spare_col(int m, bit valid, int col_bit);
      rep_col_valid[m] = valid;
      rep_col_bit[m]   = col_bit;
    endfunction

    // Spare-word entry serving a test access, -1 for the macro
    function int spare_index(int m, int addr);
      if (cfg.raw) return -1;
      for (int k = 0; k < SM_SPARE_WORDS; k++)
        if (rep_word_valid[m][k] && rep_word_addr[m][k] == addr) return k;
      return -1;
    endfunction

    // Physical bits a test compare checks: a repaired test leaves out the
    // repaired column, or the spare column while no column is repaired
    function word_t compare_mask(int m);
      word_t mask;
      mask = g_phys_mask[m];
      if (!cfg.raw) mask[rep_col_valid[m] ? rep_col_bit[m] : g_width[m]] = 1'b0;
      return mask;
    endfunction

    // Logical word to physical bits around the repaired column
    function word_t steer(int m, word_t logical);
      word_t phys;
      phys = '0;
      for (int i = 0; i < g_width[m]; i++)
        phys[(rep_col_valid[m] && i >= rep_col_bit[m]) ? i + 1 : i] = logical[i];
      return phys;
    endfunction

    // Encoder-path write of an ECC memory: the background's data bits with
    // their check bits, placed through the repair unless the run is raw,
    // where the spare column keeps its background bit
    function word_t enc_placed(int m, word_t bg, output word_t mask);
      word_t data;
      word_t code;
      data = '0;
      for (int i = 0; i < g_data_bits[m]; i++) data[i] = bg[i];
      code = ecc_codeword(g_width[m], data);
      mask = g_phys_mask[m];
      if (cfg.raw) begin
        code[g_width[m]] = bg[g_width[m]];
        return code & g_phys_mask[m];
      end
      mask[rep_col_valid[m] ? rep_col_bit[m] : g_width[m]] = 1'b0;
      return steer(m, code) & mask;
    endfunction

    // Geometry override, for benches that need a tiny memory
    function void set_geometry(int m, int words, int width, int fold_log2, int xor_mask, bit mirror,
                               bit ecc = 1'b0);
      g_words[m]     = words;
      g_width[m]     = width;
      g_fold_log2[m] = fold_log2;
      g_xor[m]       = xor_mask;
      g_mirror[m]    = mirror;
      g_ecc[m]       = ecc;
      g_data_bits[m] = ecc ? sm_ref_ecc_pkg::ecc_data_bits(width) : width;
      mem[m]         = new(words, width);
      prepare_patterns(m);
    endfunction

    function void reset_memories();
      for (int m = 0; m < SM_SLOTS; m++) begin
        mem[m] = new(g_words[m], g_width[m]);
        prepare_patterns(m);
      end
    endfunction

    function void prepare_patterns(int m);
      int f;
      f              = 1 << g_fold_log2[m];
      g_phys_mask[m] = '0;
      for (int b = 0; b <= g_width[m]; b++) g_phys_mask[m][b] = 1'b1;
      for (int rp = 0; rp < 2; rp++)
        for (int cp = 0; cp < 2; cp++) begin
          pat_checker[m][rp][cp] = '0;
          for (int b = 0; b <= g_width[m]; b++) pat_checker[m][rp][cp][b] = 1'((rp + b * f + cp) % 2);
        end
      for (int cp = 0; cp < 2; cp++) begin
        pat_colstr[m][cp] = '0;
        for (int b = 0; b <= g_width[m]; b++) pat_colstr[m][cp][b] = 1'((b * f + cp) % 2);
      end
    endfunction

    function void add_fault(fault_t f);
      mem[f.slot].add_fault(f);
    endfunction

    function longint uncertain_retention();
      longint n;
      n = 0;
      foreach (mem[m]) n += mem[m].uncertain;
      return n;
    endfunction

    // ------------------------------------------------------------------------
    // Data backgrounds and scramble
    // ------------------------------------------------------------------------
    function word_t background(int m, int addr, int kind, int walk_idx, bit pol);
      int    p;
      int    r;
      int    c;
      bit    rpar;
      bit    cpar;
      word_t w;
      p    = addr ^ g_xor[m];
      r    = p >> g_fold_log2[m];
      c    = p & ((1 << g_fold_log2[m]) - 1);
      rpar = r[0];
      cpar = c[0];
      case (kind)
        SM_BG_SOLID:   w = '0;
        SM_BG_CHECKER: w = pat_checker[m][rpar][cpar];
        SM_BG_ROWSTR:  w = rpar ? ~word_t'(0) : word_t'(0);
        SM_BG_COLSTR:  w = pat_colstr[m][cpar];
        default: begin
          w = '0;
          if (walk_idx <= g_width[m]) w[walk_idx] = 1'b1;
        end
      endcase
      if (pol) w = ~w;
      if (g_mirror[m] && rpar) w = ~w;
      return w & g_phys_mask[m];
    endfunction

    // ------------------------------------------------------------------------
    // Session composition
    // ------------------------------------------------------------------------
    function bit [15:0] form_session(bit [15:0] pending, output int first);
      bit [15:0] members;
      bit [15:0] groups;
      int        remaining;
      first = -1;
      for (int k = 0; k < SM_SLOTS; k++) begin
        int s;
        s = (rr + k) % SM_SLOTS;
        if (!pending[s]) continue;
        if (first < 0) first = s;
      end
      members        = '0;
      members[first] = 1'b1;
      if (cfg.parallel) begin
        remaining = cfg.budget - cfg.weight[first];
        groups    = '0;
        if (cfg.group[first] != 0) groups[cfg.group[first]] = 1'b1;
        for (int k = 1; k < SM_SLOTS; k++) begin
          int s;
          s = (first + k) % SM_SLOTS;
          if (!pending[s]) continue;
          if (cfg.weight[s] > remaining) continue;
          if (cfg.group[s] != 0 && groups[cfg.group[s]]) continue;
          if (prog_fast_row && g_fold_log2[s] != g_fold_log2[first]) continue;
          members[s] = 1'b1;
          remaining -= cfg.weight[s];
          if (cfg.group[s] != 0) groups[cfg.group[s]] = 1'b1;
        end
      end
      rr = (first + 1) % SM_SLOTS;
      return members;
    endfunction

    // ------------------------------------------------------------------------
    // One operation on every member that takes it
    // ------------------------------------------------------------------------
    // Port of an operation on memory m, by PORT_MODE, element and port pass
    function bit op_port(int m, bit [31:0] e, int port_pass);
      if (g_two_port[m] == 0) return SM_PORT_A;
      case (cfg.port_mode)
        SM_PORTM_ELEM: return e[SM_UC_PORT_BIT];
        SM_PORTM_A:    return SM_PORT_A;
        SM_PORTM_B:    return SM_PORT_B;
        default:       return port_pass[0];
      endcase
    endfunction

    function void issue_op(int members[$], int addrs[SM_SLOTS], bit take[SM_SLOTS], int kind,
                           bit pol, int elem, int phase, int bg_kind, int walk_idx, bit pair,
                           int sess_idx, int loop_idx, bit [31:0] e = '0, int port_pass = 0);
      op_seq++;
      t_lo++;
      t_hi++;
      if (hold_possible) t_hi += REF_UNBOUNDED;
      foreach (members[j]) begin
        int    m;
        word_t exp;
        word_t got;
        word_t diff;
        word_t wmask;
        bit    port;
        bit    enc;
        int    spare;
        m = members[j];
        if (!take[m]) continue;
        port  = op_port(m, e, port_pass);
        enc   = cfg.enc_path && g_ecc[m];
        exp   = background(m, addrs[m], bg_kind, walk_idx, pol);
        wmask = g_phys_mask[m];
        if (enc) exp = enc_placed(m, exp, wmask);
        spare = spare_index(m, addrs[m]);
        // A spare word is written beside its macro word and read alone
        if (kind == SM_OPK_WRITE) begin
          mem[m].write(addrs[m], exp, wmask, t_lo, t_hi, port);
          if (spare >= 0)
            spare_data[m][spare] = ((spare_data[m][spare] & ~wmask) | (exp & wmask)) & g_phys_mask[m];
          acc_writes[m]++;
          if (port == SM_PORT_B) acc_b[m]++;
          got = exp;
        end else begin
          got = mem[m].read(addrs[m], t_lo, t_hi, port);
          if (spare >= 0) begin
            got = spare_data[m][spare];
            acc_spare_reads[m]++;
          end
          acc_reads[m]++;
          if (port == SM_PORT_B) acc_b[m]++;
        end
        if (trace_en)
          trace.push_back('{op_seq: op_seq - 1, slot: m, addr: addrs[m], kind: kind, pair: pair,
                            elem: elem, phase: phase, port: port, data: got,
                            mask: (kind == SM_OPK_WRITE) ? wmask : word_t'(0)});
        if (kind != SM_OPK_READ) continue;
        diff = (got ^ exp) & compare_mask(m);
        if (diff == 0) continue;
        // encoder-path fails never reach the analyzers
        if (fail_vec_en && !enc) fail_vecs.push_back('{mem: m, addr: addrs[m], vec: diff});

        // failing compare
        total_fails++;
        slot_fail[m] = 1'b1;
        if (enc) enc_fail[m] = 1'b1;
        if (fail_cnt[m] < 16'hFFFF) fail_cnt[m]++;
        if (cfg.log_en || cfg.stop_n != 0) hold_possible = 1'b1;
        if (cfg.log_en) begin
          fail_rec_t r;
          int        first_bit;
          int        nbits;
          first_bit = -1;
          nbits     = 0;
          for (int b = 0; b <= g_width[m]; b++)
            if (diff[b]) begin
              if (first_bit < 0) first_bit = b;
              nbits++;
            end
          r.addr     = addrs[m];
          r.bit_idx  = first_bit;
          r.multi    = nbits > 1;
          r.mem      = m;
          r.elem     = elem;
          r.port     = port;
          r.phase    = phase;
          r.bg_kind  = bg_kind;
          r.walk_idx = (bg_kind == SM_BG_WALK) ? walk_idx : 0;
          r.pair     = pair;
          r.op_seq   = op_seq - 1;
          r.session  = sess_idx;
          r.loop_idx = loop_idx;
          recs.push_back(r);
        end
      end
    endfunction

    function void issue_step(int members[$], int addrs[SM_SLOTS], bit take[SM_SLOTS],
                             bit [31:0] e, int elem, int bg_kind, int walk_idx, bit pair,
                             int sess_idx, int loop_idx, int port_pass);
      for (int k = 0; k < uc_nops(e); k++)
        issue_op(members, addrs, take, uc_kind(e, k), uc_pol(e, k), elem, k, bg_kind, walk_idx,
                 pair, sess_idx, loop_idx, e, port_pass);
    endfunction

    function bit in_window(int a);
      return a >= cfg.addr_lo && a <= cfg.addr_hi;
    endfunction

    // ------------------------------------------------------------------------
    // One element over the session's sweep
    // ------------------------------------------------------------------------
    function longint run_element(int members[$], int words, int fold_log2, bit [31:0] e,
                                 int elem, int bg_kind, int walk_idx, int sess_idx, int loop_idx,
                                 int port_pass = 0);
      int     addrs[SM_SLOTS];
      bit     take[SM_SLOTS];
      bit     down;
      int     sweep;
      longint start;
      start = op_seq;
      if (uc_is_pause(e)) begin
        t_lo += cfg.pause;
        t_hi += cfg.pause;
        return cfg.pause;
      end
      down  = e[SM_UC_DOWN_BIT];
      sweep = int'(e[SM_UC_SWEEP_LSB+:2]);
      foreach (take[m]) take[m] = 1'b0;

      case (sweep)
        SM_SWEEP_ROW: begin
          int f;
          int seq[$];
          f = 1 << fold_log2;
          for (int c = 0; c < f; c++)
            for (int a = c; a <= words - 1; a += f) seq.push_back(a);
          for (int n = 0; n < seq.size(); n++) begin
            int a;
            a = down ? seq[seq.size() - 1 - n] : seq[n];
            foreach (members[j]) begin
              int m;
              m        = members[j];
              addrs[m] = a;
              take[m]  = in_window(a) && a < g_words[m];
            end
            issue_step(members, addrs, take, e, elem, bg_kind, walk_idx, 1'b0, sess_idx, loop_idx,
                       port_pass);
          end
        end

        SM_SWEEP_CPL: begin
          int steps;
          steps = (words + 1) / 2;
          for (int n = 0; n < steps; n++) begin
            int i;
            i = down ? steps - 1 - n : n;
            foreach (members[j]) begin
              int m;
              m        = members[j];
              addrs[m] = i;
              take[m]  = i < (g_words[m] + 1) / 2 && in_window(i);
            end
            issue_step(members, addrs, take, e, elem, bg_kind, walk_idx, 1'b0, sess_idx, loop_idx,
                       port_pass);
            if (words - 1 - i > i) begin
              foreach (members[j]) begin
                int m;
                m        = members[j];
                addrs[m] = g_words[m] - 1 - i;
                take[m]  = i < (g_words[m] + 1) / 2 && addrs[m] > i && in_window(addrs[m]);
              end
              issue_step(members, addrs, take, e, elem, bg_kind, walk_idx, 1'b1, sess_idx, loop_idx,
                         port_pass);
            end
          end
        end

        default: begin
          int last;
          last = (cfg.addr_hi < words - 1) ? cfg.addr_hi : words - 1;
          for (int n = 0; n <= last - cfg.addr_lo; n++) begin
            int a;
            a = down ? last - n : cfg.addr_lo + n;
            foreach (members[j]) begin
              int m;
              m        = members[j];
              addrs[m] = a;
              take[m]  = a < g_words[m];
            end
            issue_step(members, addrs, take, e, elem, bg_kind, walk_idx, 1'b0, sess_idx, loop_idx,
                       port_pass);
          end
        end
      endcase
      return op_seq - start;
    endfunction

    // ------------------------------------------------------------------------
    // One session
    // ------------------------------------------------------------------------
    function void run_session(bit [15:0] members_mask, int first, int loop_idx);
      session_t s;
      int       members[$];
      int       sess_idx;
      s.members      = members_mask;
      s.first        = first;
      s.words        = 0;
      s.phys_width   = 0;
      s.fold_log2    = g_fold_log2[first];
      s.backgrounds  = 0;
      s.elements     = 0;
      s.port_passes  = 1;
      s.issue_cycles = 0;
      s.loop_idx     = loop_idx;
      s.first_rec    = recs.size();
      s.first_op     = op_seq;
      for (int m = 0; m < SM_SLOTS; m++)
        if (members_mask[m]) begin
          members.push_back(m);
          if (g_words[m] > s.words) s.words = g_words[m];
          if (g_width[m] + 1 > s.phys_width) s.phys_width = g_width[m] + 1;
          if (g_two_port[m] != 0 && cfg.port_mode == SM_PORTM_A_B) s.port_passes = 2;
        end
      sess_idx = sessions.size();
      t_hi += REF_UNBOUNDED + REF_SESS_OVERHEAD;

      for (int kind = 0; kind < SM_BG_KINDS; kind++) begin
        int passes;
        if (!cfg.bgsel[kind]) continue;
        passes = (kind == SM_BG_WALK) ? s.phys_width : 1;
        for (int idx = 0; idx < passes; idx++) begin
          s.backgrounds++;
          for (int port_pass = 0; port_pass < s.port_passes; port_pass++)
            foreach (prog[n]) begin
              t_hi += REF_ELEM_GAP;
              s.elements++;
              s.issue_cycles += run_element(members, s.words, s.fold_log2, prog[n], n, kind,
                                            idx, sess_idx, loop_idx, port_pass);
            end
        end
      end

      s.bound    = 10 * longint'(s.words) * s.backgrounds + 8 * s.elements + 32;
      s.num_recs = recs.size() - s.first_rec;
      s.num_ops  = op_seq - s.first_op;
      slot_done |= members_mask;
      sessions.push_back(s);
    endfunction

    // ------------------------------------------------------------------------
    // Whole run, from an accepted START
    // ------------------------------------------------------------------------
    function void run(sm_ref_cfg c);
      int loops;
      cfg = c;
      cfg.get_program(prog);
      prog_fast_row = 0;
      foreach (prog[n])
        if (!uc_is_pause(prog[n]) && prog[n][SM_UC_SWEEP_LSB+:2] == SM_SWEEP_ROW) prog_fast_row = 1;

      recs.delete();
      sessions.delete();
      trace.delete();
      fail_vecs.delete();
      slot_fail     = '0;
      slot_done     = '0;
      unsched       = '0;
      enc_fail      = '0;
      total_ops     = 0;
      total_fails   = 0;
      op_seq        = 0;
      t_lo          = 0;
      t_hi          = 0;
      hold_possible = 0;
      rr            = 0;
      foreach (fail_cnt[m]) begin
        fail_cnt[m]   = 0;
        acc_writes[m] = 0;
        acc_reads[m]  = 0;
        acc_b[m]      = 0;
        acc_spare_reads[m] = 0;
      end
      for (int m = 0; m < SM_SLOTS; m++)
        if (cfg.enable[m] && cfg.weight[m] > cfg.budget) unsched[m] = 1'b1;

      loops = (cfg.loops == 0) ? 1 : cfg.loops;
      for (int l = 0; l < loops; l++) begin
        bit [15:0] pending;
        pending = cfg.enable_mask() & ~unsched;
        while (pending != 0) begin
          bit [15:0] members;
          int        first;
          members = form_session(pending, first);
          pending &= ~members;
          run_session(members, first, l);
        end
      end
      total_ops = op_seq;
      pass      = (slot_fail == 0) && (unsched == 0);
    endfunction

    function string session_str(int n);
      session_t s;
      s = sessions[n];
      return $sformatf("session %0d loop %0d members %04h N %0d W %0d fold %0d B %0d P %0d E %0d issue %0d bound %0d recs %0d",
                       n, s.loop_idx, s.members, s.words, s.phys_width, 1 << s.fold_log2,
                       s.backgrounds, s.port_passes, s.elements, s.issue_cycles, s.bound, s.num_recs);
    endfunction
  endclass

endpackage
