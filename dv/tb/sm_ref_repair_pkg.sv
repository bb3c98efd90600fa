// ============================================================================
// sm_ref_repair_pkg.sv : fault maps and exhaustive repair search
// ============================================================================
`timescale 1ns/1ps
package sm_ref_repair_pkg;
  import sm_tb_pkg::*;

  typedef bit [SM_PHYS_W-1:0] pvec_t;

  // ==========================================================================
  // Defects and prior repair
  // ==========================================================================
  // A defective cell sits at (logical word, physical bit). Bit D_m is the
  // spare column. STUCK cells read their value, BAD cells read the complement
  // of every expected value.
  typedef enum int {
    RR_STUCK0 = 0,
    RR_STUCK1 = 1,
    RR_BAD    = 2
  } rr_defect_e;

  typedef struct {
    int         addr;
    int         bit_idx;
    rr_defect_e kind;
  } rr_defect_t;

  typedef struct {
    int    addr;
    pvec_t vec;
    bit    raw;
  } rr_fail_t;

  class rr_prior;
    bit word_valid[SM_SPARE_WORDS];
    int word_addr[SM_SPARE_WORDS];
    bit col_valid;
    int col_bit;

    function new();
      foreach (word_valid[k]) begin
        word_valid[k] = 1'b0;
        word_addr[k]  = 0;
      end
      col_valid = 1'b0;
      col_bit   = 0;
    endfunction

    function int words_used();
      int n = 0;
      foreach (word_valid[k]) if (word_valid[k]) n++;
      return n;
    endfunction

    function bit holds(int addr);
      foreach (word_valid[k]) if (word_valid[k] && word_addr[k] == addr) return 1'b1;
      return 1'b0;
    endfunction

    function string describe();
      string s = "prior words {";
      foreach (word_valid[k]) if (word_valid[k]) s = {s, $sformatf(" %0d", word_addr[k])};
      s = {s, " }"};
      if (col_valid) s = {s, $sformatf(" column %0d", col_bit)};
      return s;
    endfunction
  endclass

  // ==========================================================================
  // Allocation
  // ==========================================================================
  class rr_alloc;
    bit feasible;
    bit col_valid;
    int col_bit;
    int words[$];
    int cost;

    function new();
      feasible  = 1'b0;
      col_valid = 1'b0;
      col_bit   = 0;
      cost      = 0;
    endfunction

    function bit has_word(int addr);
      foreach (words[i]) if (words[i] == addr) return 1'b1;
      return 1'b0;
    endfunction

    // Same verdict, column and set of new words
    function bit same(rr_alloc other);
      if (feasible != other.feasible) return 1'b0;
      if (!feasible) return 1'b1;
      if (col_valid != other.col_valid) return 1'b0;
      if (col_valid && col_bit != other.col_bit) return 1'b0;
      if (words.size() != other.words.size()) return 1'b0;
      foreach (words[i]) if (!other.has_word(words[i])) return 1'b0;
      return 1'b1;
    endfunction

    function string describe();
      string s;
      if (!feasible) return "unrepairable";
      s = "repairable";
      if (col_valid) s = {s, $sformatf(" column %0d", col_bit)};
      s = {s, " words {"};
      foreach (words[i]) s = {s, $sformatf(" %0d", words[i])};
      return {s, " }"};
    endfunction
  endclass

  // ==========================================================================
  // Fault map of one memory
  // ==========================================================================
  class rr_map;
    int         slot;
    int         words;
    int         width;
    int         fold_log2;
    int         xor_mask;
    bit         mirror;
    bit         raw;
    rr_defect_t defects[$];
    rr_prior    prior;
    string      story;

    function new(int slot);
      this.slot = slot;
      words     = slot_words(slot);
      width     = slot_width(slot);
      fold_log2 = slot_fold_log2(slot);
      xor_mask  = slot_xor(slot);
      mirror    = slot_mirror(slot) != 0;
      raw       = 1'b1;
      prior     = new();
      story     = "";
    endfunction

    function void add(int addr, int bit_idx, rr_defect_e kind);
      rr_defect_t d;
      d.addr    = addr;
      d.bit_idx = bit_idx;
      d.kind    = kind;
      defects.push_back(d);
    endfunction

    // Physical row parity decides the inversion of mirrored rows
    function bit row_inverted(int addr);
      int row = (addr ^ xor_mask) >> fold_log2;
      return mirror && row[0];
    endfunction

    // Compare mask of the run the fails come from
    function pvec_t compare_mask();
      pvec_t m = slot_phys_mask(slot);
      if (raw) return m;
      if (prior.col_valid) m[prior.col_bit] = 1'b0;
      else m[width] = 1'b0;
      return m;
    endfunction

    function string describe();
      string s = $sformatf("slot %0d %s %s, %0d defects", slot, raw ? "raw" : "repaired",
                           prior.describe(), defects.size());
      if (story != "") s = {s, " (", story, ")"};
      return s;
    endfunction
  endclass

  // ==========================================================================
  // March C- fail stream
  // ==========================================================================
  // Read elements in order as (expected polarity, descending):
  // up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) up(r0). The solid background
  // is used, so a cell expects the polarity, inverted on mirrored rows.
  function automatic void march_cminus_fails(rr_map m, ref rr_fail_t fails[$]);
    bit    read_pol[5]  = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0};
    bit    read_down[5] = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b0};
    pvec_t stuck0[int];
    pvec_t stuck1[int];
    pvec_t bad[int];
    int    addrs[$];
    pvec_t mask;

    fails.delete();
    mask = m.compare_mask();

    foreach (m.defects[i]) begin
      int a = m.defects[i].addr;
      if (!stuck0.exists(a)) begin
        stuck0[a] = '0;
        stuck1[a] = '0;
        bad[a]    = '0;
        addrs.push_back(a);
      end
      case (m.defects[i].kind)
        RR_STUCK0: stuck0[a][m.defects[i].bit_idx] = 1'b1;
        RR_STUCK1: stuck1[a][m.defects[i].bit_idx] = 1'b1;
        default:   bad[a][m.defects[i].bit_idx] = 1'b1;
      endcase
    end
    addrs.sort();

    for (int e = 0; e < 5; e++) begin
      for (int n = 0; n < addrs.size(); n++) begin
        int       a = read_down[e] ? addrs[addrs.size() - 1 - n] : addrs[n];
        bit       expect_one;
        pvec_t    vec;
        rr_fail_t f;

        // a repaired test reads a spare-word address from its spare register
        if (!m.raw && m.prior.holds(a)) continue;

        expect_one = read_pol[e] ^ m.row_inverted(a);
        vec        = bad[a] | (expect_one ? stuck0[a] : stuck1[a]);
        vec &= mask;
        if (vec == '0) continue;
        f.addr = a;
        f.vec  = vec;
        f.raw  = m.raw;
        fails.push_back(f);
      end
    end
  endfunction

  // ==========================================================================
  // Exhaustive repair search
  // ==========================================================================
  // Every candidate is evaluated in full: the existing column, or no column
  // and a new column at every data bit. Candidates are visited in the order
  // of preference, so the first of lowest cost wins.
  function automatic rr_alloc repair_search(int width, rr_prior prior, const ref rr_fail_t fails[$]);
    pvec_t   failing[int];
    bit      all_raw;
    int      spare_left;
    pvec_t   data_bits;
    rr_alloc best;
    int      cand_col[$];

    best       = new();
    all_raw    = 1'b1;
    spare_left = SM_SPARE_WORDS - prior.words_used();
    data_bits  = '0;
    for (int b = 0; b < width; b++) data_bits[b] = 1'b1;

    // failing bits per word, replaced words left out
    foreach (fails[i]) begin
      if (prior.holds(fails[i].addr) || fails[i].vec == '0) continue;
      if (!fails[i].raw) all_raw = 1'b0;
      if (!failing.exists(fails[i].addr)) failing[fails[i].addr] = '0;
      failing[fails[i].addr] |= fails[i].vec;
    end

    // candidates as column bit, -1 for no column
    if (prior.col_valid) cand_col.push_back(prior.col_bit);
    else begin
      cand_col.push_back(-1);
      if (all_raw) for (int c = 0; c < width; c++) cand_col.push_back(c);
    end

    foreach (cand_col[n]) begin
      int    c = cand_col[n];
      pvec_t keep;
      int    need[$];
      int    cost;

      if (c < 0) keep = data_bits;
      else begin
        keep    = slot_mask_bits(width);
        keep[c] = 1'b0;
      end

      foreach (failing[a]) begin
        if ((failing[a] & keep) != '0) need.push_back(a);
        if (need.size() > spare_left) break;
      end
      if (need.size() > spare_left) continue;

      cost = need.size() + ((c >= 0 && !prior.col_valid) ? 1 : 0);
      if (!best.feasible || cost < best.cost) begin
        best.feasible  = 1'b1;
        best.cost      = cost;
        best.col_valid = (c >= 0 && !prior.col_valid);
        best.col_bit   = best.col_valid ? c : 0;
        best.words     = need;
      end
    end
    return best;
  endfunction

  // Bits 0 .. width, the spare column included
  function automatic pvec_t slot_mask_bits(int width);
    pvec_t m = '0;
    for (int b = 0; b <= width; b++) m[b] = 1'b1;
    return m;
  endfunction

  // An allocation is sound when it fits the spares left and leaves no
  // failing bit uncovered under the rule of its own column choice.
  function automatic string check_alloc(int width, rr_prior prior, rr_fail_t fails[$],
                                        rr_alloc alloc, bit all_raw);
    pvec_t keep;
    if (!alloc.feasible) return "";
    if (alloc.words.size() > SM_SPARE_WORDS - prior.words_used())
      return $sformatf("%0d new words with %0d spares left", alloc.words.size(),
                       SM_SPARE_WORDS - prior.words_used());
    foreach (alloc.words[i]) begin
      if (prior.holds(alloc.words[i]))
        return $sformatf("new word %0d is already replaced", alloc.words[i]);
      for (int j = 0; j < i; j++)
        if (alloc.words[j] == alloc.words[i])
          return $sformatf("new word %0d given twice", alloc.words[i]);
    end
    if (alloc.col_valid && prior.col_valid) return "new column with the column in use";
    if (alloc.col_valid && !all_raw) return "new column from a repaired test";
    if (alloc.col_valid && alloc.col_bit >= width)
      return $sformatf("new column at bit %0d of a %0d-bit memory", alloc.col_bit, width);

    if (prior.col_valid || alloc.col_valid) begin
      keep = slot_mask_bits(width);
      keep[prior.col_valid ? prior.col_bit : alloc.col_bit] = 1'b0;
    end else begin
      keep = '0;
      for (int b = 0; b < width; b++) keep[b] = 1'b1;
    end
    foreach (fails[i]) begin
      if (prior.holds(fails[i].addr) || alloc.has_word(fails[i].addr)) continue;
      if ((fails[i].vec & keep) != '0)
        return $sformatf("word %0d fails at %h and is not repaired", fails[i].addr,
                         fails[i].vec & keep);
    end
    return "";
  endfunction

  function automatic bit fails_all_raw(const ref rr_fail_t fails[$], rr_prior prior);
    foreach (fails[i])
      if (!prior.holds(fails[i].addr) && fails[i].vec != '0 && !fails[i].raw) return 1'b0;
    return 1'b1;
  endfunction

  // ==========================================================================
  // Random fault maps
  // ==========================================================================
  function automatic int pick(int lo, int hi);
    return $urandom_range(hi, lo);
  endfunction

  function automatic rr_defect_e pick_kind();
    case (pick(0, 3))
      0:       return RR_STUCK0;
      1:       return RR_STUCK1;
      default: return RR_BAD;
    endcase
  endfunction

  // Words of one physical row, or of one column-mux position over a range
  // of rows, as the scramble places them
  function automatic void row_words(rr_map m, int row, ref int list[$]);
    int fold = 1 << m.fold_log2;
    list.delete();
    for (int c = 0; c < fold; c++) begin
      int a = ((row << m.fold_log2) | c) ^ m.xor_mask;
      if (a < m.words) list.push_back(a);
    end
  endfunction

  function automatic void column_words(rr_map m, int mux, int row_lo, int row_hi, ref int list[$]);
    list.delete();
    for (int r = row_lo; r <= row_hi; r++) begin
      int a = ((r << m.fold_log2) | mux) ^ m.xor_mask;
      if (a < m.words) list.push_back(a);
    end
  endfunction

  // One random map. Clusters are drawn so that maps fall on both sides of
  // the four-word limit, and long column defects stay rare to bound the
  // length of the fail stream.
  function automatic rr_map random_map(int slot, bit allow_repaired = 1'b1);
    rr_map m;
    int    clusters;
    int    rows;
    int    list[$];
    int    hot[$];

    m    = new(slot);
    rows = ((m.words - 1) >> m.fold_log2) + 1;

    // prior repair
    if (pick(0, 99) < 30) begin
      int n = pick(1, 4);
      for (int k = 0; k < n; k++) begin
        m.prior.word_valid[k] = 1'b1;
        m.prior.word_addr[k]  = pick(0, m.words - 1);
        for (int j = 0; j < k; j++)
          if (m.prior.word_addr[j] == m.prior.word_addr[k]) m.prior.word_valid[k] = 1'b0;
      end
    end
    if (pick(0, 99) < 20) begin
      m.prior.col_valid = 1'b1;
      m.prior.col_bit   = pick(0, m.width - 1);
    end
    m.raw = allow_repaired ? (pick(0, 99) < 75) : 1'b1;

    clusters = pick(0, 6);
    for (int n = 0; n < clusters; n++) begin
      int sel = pick(0, 99);
      int a   = pick(0, m.words - 1);
      if (hot.size() > 0 && pick(0, 3) == 0) a = hot[pick(0, hot.size() - 1)];
      hot.push_back(a);

      if (sel < 38) begin
        // single cell, sometimes on the spare column or the prior column
        int b = pick(0, m.width - 1);
        if (pick(0, 7) == 0) b = m.width;
        else if (m.prior.col_valid && pick(0, 5) == 0) b = m.prior.col_bit;
        m.add(a, b, pick_kind());
        m.story = {m.story, "c"};
      end else if (sel < 56) begin
        // several bits of one word
        int nb = pick(2, 4);
        for (int k = 0; k < nb; k++) m.add(a, pick(0, m.width), pick_kind());
        m.story = {m.story, "m"};
      end else if (sel < 66) begin
        // whole physical row
        row_words(m, pick(0, rows - 1), list);
        foreach (list[i]) for (int b = 0; b <= m.width; b++) m.add(list[i], b, RR_BAD);
        m.story = {m.story, "r"};
      end else if (sel < 84) begin
        // bit-line segment or whole bit line of one data bit
        int b   = pick(0, m.width - 1);
        int mux = pick(0, (1 << m.fold_log2) - 1);
        int lo  = pick(0, rows - 1);
        int hi  = (pick(0, 9) == 0) ? lo + pick(13, 200) : lo + pick(1, 12);
        if (m.prior.col_valid && pick(0, 2) == 0) b = m.prior.col_bit;
        if (pick(0, 9) == 0) lo = 0;
        if (hi >= rows) hi = rows - 1;
        column_words(m, mux, lo, hi, list);
        foreach (list[i]) m.add(list[i], b, pick_kind());
        m.story = {m.story, "l"};
      end else if (sel < 92) begin
        // spare column cells or a spare bit-line segment
        int mux = pick(0, (1 << m.fold_log2) - 1);
        int lo  = pick(0, rows - 1);
        int hi  = lo + pick(0, 6);
        if (hi >= rows) hi = rows - 1;
        column_words(m, mux, lo, hi, list);
        foreach (list[i]) m.add(list[i], m.width, pick_kind());
        m.story = {m.story, "s"};
      end else if (sel < 97) begin
        // a failing word at a prior spare-word address
        for (int k = 0; k < SM_SPARE_WORDS; k++)
          if (m.prior.word_valid[k]) a = m.prior.word_addr[k];
        m.add(a, pick(0, m.width), RR_BAD);
        m.story = {m.story, "p"};
      end else begin
        // whole bit column of every word, or of every row at one mux
        // position on a deep memory, to bound the stream
        int b = pick(0, m.width);
        if (m.words <= 1024) for (int i = 0; i < m.words; i++) m.add(i, b, RR_BAD);
        else begin
          column_words(m, pick(0, (1 << m.fold_log2) - 1), 0, rows - 1, list);
          foreach (list[i]) m.add(list[i], b, RR_BAD);
        end
        m.story = {m.story, "C"};
      end
    end
    return m;
  endfunction

  // ==========================================================================
  // Repair registers of the block
  // ==========================================================================
  class rr_entry_set;
    bit word_valid[SM_SPARE_WORDS];
    int word_addr[SM_SPARE_WORDS];
    bit word_fused[SM_SPARE_WORDS];
    bit col_valid;
    int col_bit;
    bit col_fused;

    function new();
      foreach (word_valid[k]) begin
        word_valid[k] = 1'b0;
        word_addr[k]  = 0;
        word_fused[k] = 1'b0;
      end
      col_valid = 1'b0;
      col_bit   = 0;
      col_fused = 1'b0;
    endfunction

    function rr_prior as_prior();
      rr_prior p = new();
      foreach (word_valid[k]) begin
        p.word_valid[k] = word_valid[k];
        p.word_addr[k]  = word_addr[k];
      end
      p.col_valid = col_valid;
      p.col_bit   = col_bit;
      return p;
    endfunction

    // REPAIR[m][k] words 0 to 4
    function bit [31:0] reg_word(int k);
      bit [31:0] w = '0;
      if (k < SM_SPARE_WORDS) begin
        if (word_valid[k]) w[13:0] = 14'(word_addr[k]);
        w[16] = word_valid[k];
        w[17] = word_fused[k];
      end else begin
        if (col_valid) w[6:0] = 7'(col_bit);
        w[16] = col_valid;
        w[17] = col_fused;
      end
      return w;
    endfunction

    function string describe();
      string s = "words {";
      foreach (word_valid[k])
        if (word_valid[k]) s = {s, $sformatf(" %0d%s", word_addr[k], word_fused[k] ? "f" : "")};
      s = {s, " }"};
      if (col_valid) s = {s, $sformatf(" column %0d%s", col_bit, col_fused ? "f" : "")};
      return s;
    endfunction
  endclass

  class rr_block;
    rr_entry_set slot[SM_SLOTS];
    bit [15:0]   load_err;
    int          fuse_used;

    function new();
      foreach (slot[m]) slot[m] = new();
      load_err  = '0;
      fuse_used = 0;
    endfunction

    // Merge of one memory's new allocation: words into free entries in
    // increasing order, the column into the column entry, not fused
    function void merge(int m, rr_alloc a, int word_order[$]);
      int next = 0;
      if (!a.feasible) return;
      foreach (word_order[i]) begin
        while (next < SM_SPARE_WORDS && slot[m].word_valid[next]) next++;
        if (next >= SM_SPARE_WORDS) begin
          tb_error($sformatf("merge of memory %0d has no free spare-word entry", m));
          return;
        end
        slot[m].word_valid[next] = 1'b1;
        slot[m].word_addr[next]  = word_order[i];
        slot[m].word_fused[next] = 1'b0;
      end
      if (a.col_valid) begin
        slot[m].col_valid = 1'b1;
        slot[m].col_bit   = a.col_bit;
        slot[m].col_fused = 1'b0;
      end
    endfunction
  endclass

  // ==========================================================================
  // Fuse records
  // ==========================================================================
  function automatic int zeros26(bit [25:0] info);
    int n = 0;
    for (int i = 0; i < 26; i++) if (!info[i]) n++;
    return n;
  endfunction

  function automatic bit [31:0] fuse_record(int slot, bit kind, int index);
    bit [25:0] info;
    info        = '0;
    info[25:22] = 4'(slot);
    info[21]    = kind;
    info[13:0]  = 14'(index);
    return {1'b1, 5'(zeros26(info)), info};
  endfunction

  // Load of the array at por_n release, record 0 first
  function automatic rr_block fuse_load(bit [31:0] cells[SM_FUSE_RECORDS]);
    rr_block b = new();
    for (int r = 0; r < SM_FUSE_RECORDS; r++) begin
      bit [31:0]   w    = cells[r];
      int          m    = int'(w[25:22]);
      bit          kind = w[21];
      int          idx  = int'(w[13:0]);
      rr_entry_set e;
      bit          bad;
      int          free_k;

      if (w == '0) continue;
      b.fuse_used = r + 1;
      if (!w[31]) continue;

      // a slot that the table does not build has no spares and no error bit
      if (m >= SM_SLOTS) continue;

      e   = b.slot[m];
      bad = (int'(w[30:26]) != zeros26(w[25:0])) || (w[20:14] != '0);
      if (!kind && idx >= slot_words(m)) bad = 1'b1;
      if (kind && (w[13:7] != '0 || idx >= slot_width(m))) bad = 1'b1;
      if (bad) begin
        b.load_err[m] = 1'b1;
        continue;
      end

      // A duplicate is ignored without an error, and it is found before the
      // room test, so a word loaded before still passes with every entry full.
      // A committed record whose entry stayed not fused and the later record
      // of the same entry load clean this way.
      if (!kind) begin
        bit duplicate = 1'b0;
        free_k = -1;
        for (int k = 0; k < SM_SPARE_WORDS; k++) begin
          if (e.word_valid[k] && e.word_addr[k] == idx) duplicate = 1'b1;
          if (!e.word_valid[k] && free_k < 0) free_k = k;
        end
        if (duplicate) continue;
        if (free_k < 0) b.load_err[m] = 1'b1;
        else begin
          e.word_valid[free_k] = 1'b1;
          e.word_addr[free_k]  = idx;
          e.word_fused[free_k] = 1'b1;
        end
      end else begin
        if (e.col_valid && e.col_bit == idx) continue;
        if (e.col_valid) b.load_err[m] = 1'b1;
        else begin
          e.col_valid = 1'b1;
          e.col_bit   = idx;
          e.col_fused = 1'b1;
        end
      end
    end
    return b;
  endfunction

  typedef struct {
    int        addr;
    bit [31:0] data;
  } rr_pgm_t;

  // Program requests for every valid entry that is not fused, in memory
  // order, words 0 to 3 then the column. Returns 1 when the array filled.
  function automatic bit fuse_program(rr_block b, ref rr_pgm_t reqs[$]);
    reqs.delete();
    for (int m = 0; m < SM_SLOTS; m++) begin
      for (int k = 0; k <= SM_SPARE_WORDS; k++) begin
        bit        need;
        bit [31:0] rec;
        rr_pgm_t   p;
        if (k < SM_SPARE_WORDS) begin
          need = b.slot[m].word_valid[k] && !b.slot[m].word_fused[k];
          rec  = fuse_record(m, 1'b0, b.slot[m].word_addr[k]);
        end else begin
          need = b.slot[m].col_valid && !b.slot[m].col_fused;
          rec  = fuse_record(m, 1'b1, b.slot[m].col_bit);
        end
        if (!need) continue;
        if (b.fuse_used >= SM_FUSE_RECORDS) return 1'b1;
        p.addr = b.fuse_used;
        p.data = rec & ~(32'h1 << SM_FR_COMMIT);
        reqs.push_back(p);
        p.data = 32'h1 << SM_FR_COMMIT;
        reqs.push_back(p);
        b.fuse_used++;
        if (k < SM_SPARE_WORDS) b.slot[m].word_fused[k] = 1'b1;
        else b.slot[m].col_fused = 1'b1;
      end
    end
    return 1'b0;
  endfunction

endpackage
