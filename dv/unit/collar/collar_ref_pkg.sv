// ============================================================================
// collar_ref_pkg.sv : collar reference rules and test counters
// ============================================================================
package collar_ref_pkg;

  `include "sm_defs.vh"
  `include "sm_config.vh"

  // ==========================================================================
  // Counters
  // ==========================================================================
  int n_pass = 0;
  int n_fail = 0;
  int n_shown = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_shown < 40) begin
        n_shown++;
        $display("%0t FAIL %s", $time, what);
      end
      // Mutant runs end at the first failure, which decides their verdict
      if ($test$plusargs("STOP_AT_FAIL")) $fatal(1, "run stopped at its first failure");
    end
  endfunction

  // ==========================================================================
  // Geometry
  // ==========================================================================
  typedef struct {
    bit ecc;
    int check;
    int data_bits;
    int words;
    int width;
    bit two_port;
    int rd_lat;
    int fold;
    int twist;
    bit mirror;
  } geom_t;

  function automatic geom_t geom(int slot);
    geom_t g;
    g.ecc      = sm_cfg_ecc(slot) != 0;
    g.words    = sm_cfg_words(slot);
    g.width    = sm_cfg_width(slot);
    g.two_port = sm_cfg_two_port(slot) != 0;
    g.rd_lat   = sm_cfg_rd_lat(slot);
    g.fold     = 1 << sm_cfg_fold_log2(slot);
    g.twist    = sm_cfg_xor(slot);
    g.mirror   = sm_cfg_mirror(slot) != 0;
    g.check    = 0;
    if (g.ecc) begin
      g.check = 1;
      while (g.width > (1 << (g.check - 1))) g.check++;
    end
    g.data_bits = g.width - g.check;
    return g;
  endfunction

  // ==========================================================================
  // Sweep qualification
  // ==========================================================================
  // Returns the logical address of a bus step for this slot, or -1 when the
  // slot skips it: steps past the word count, complement first halves at or
  // beyond ceil(N/2), pair halves whose address N-1-i is not above i, and
  // addresses outside the window.
  function automatic int qualify(geom_t g, int step, bit mirror, bit complement, int lo, int hi);
    int a;
    if (mirror) begin
      a = g.words - 1 - step;
      if (a <= step) return -1;
    end else begin
      if (step >= g.words) return -1;
      if (complement && (2 * step >= g.words)) return -1;
      a = step;
    end
    if (a < lo || a > hi) return -1;
    return a;
  endfunction

  // ==========================================================================
  // Data backgrounds on the physical topology
  // ==========================================================================
  function automatic bit pattern_bit(geom_t g, int a, int b, int kind, int idx, bit pol);
    int p;
    int r;
    int c;
    int column;
    bit v;
    p      = a ^ g.twist;
    r      = p / g.fold;
    c      = p % g.fold;
    column = b * g.fold + c;
    case (kind)
      1:       v = ((r + column) % 2) == 1;
      2:       v = (r % 2) == 1;
      3:       v = (column % 2) == 1;
      4:       v = (b == idx);
      default: v = 1'b0;
    endcase
    v = v ^ pol;
    if (g.mirror && (r % 2 == 1)) v = !v;
    return v;
  endfunction

  function automatic logic [72:0] pattern_word(geom_t g, int a, int kind, int idx, bit pol);
    logic [72:0] w;
    w = '0;
    for (int b = 0; b <= g.width; b++) begin
      w[b] = pattern_bit(g, a, b, kind, idx, pol);
    end
    return w;
  endfunction

  function automatic logic [72:0] phys_mask(geom_t g);
    logic [72:0] m;
    m = '0;
    for (int b = 0; b <= g.width; b++) m[b] = 1'b1;
    return m;
  endfunction

  function automatic logic [71:0] data_mask(geom_t g);
    logic [71:0] m;
    m = '0;
    for (int b = 0; b < g.width; b++) m[b] = 1'b1;
    return m;
  endfunction

  function automatic logic [72:0] lane_mask(geom_t g, logic [8:0] be);
    logic [72:0] m;
    m = '0;
    for (int b = 0; b < g.width; b++) m[b] = be[b/8];
    return m;
  endfunction

  // ==========================================================================
  // Fail summary
  // ==========================================================================
  function automatic int first_bit(logic [72:0] v);
    for (int b = 0; b < 73; b++) begin
      if (v[b]) return b;
    end
    return 0;
  endfunction

  function automatic bit multi_bit(logic [72:0] v);
    int n;
    n = 0;
    for (int b = 0; b < 73; b++) n += v[b];
    return n > 1;
  endfunction

  // --------------------------------------------------------------------------
  // Repair steering
  // --------------------------------------------------------------------------
  // Logical bit i sits on physical bit i below the cut and on i+1 from the
  // cut up. The cut is the repaired column, or the spare column without one.
  function automatic int steer_cut(geom_t g, bit col_valid, int col_bit);
    return col_valid ? col_bit : g.width;
  endfunction

  function automatic logic [72:0] place(geom_t g, int cut, logic [71:0] v);
    logic [72:0] p;
    p = '0;
    for (int i = 0; i < g.width; i++) p[(i < cut) ? i : i + 1] = v[i];
    return p;
  endfunction

  function automatic logic [71:0] gather(geom_t g, int cut, logic [72:0] p);
    logic [71:0] v;
    v = '0;
    for (int i = 0; i < g.width; i++) v[i] = p[(i < cut) ? i : i + 1];
    return v;
  endfunction

  function automatic logic [71:0] byte_bits(logic [8:0] be);
    logic [71:0] m;
    for (int i = 0; i < 72; i++) m[i] = be[i/8];
    return m;
  endfunction

  // Bits compared by a March read: all with a raw test, otherwise all but
  // the cut.
  function automatic logic [72:0] steer_cmp_mask(geom_t g, bit raw, int cut);
    logic [72:0] m;
    m = phys_mask(g);
    if (!raw) m[cut] = 1'b0;
    return m;
  endfunction

  // ==========================================================================
  // SECDED code
  // ==========================================================================
  // Check columns of data bits 0 up, as the code table of the interface
  // specification lists them for the codeword widths of the slots under test.
  localparam string COLUMNS_72 = {
    "07 0B 0D 0E 13 15 16 19 1A 1C 23 25 26 29 2A 2C 31 32 34 38 43 45 46 49 ",
    "4A 4C 51 52 54 58 61 62 64 68 70 83 85 86 89 8A 8C 91 92 94 98 A1 A2 A4 ",
    "A8 B0 C1 C2 C4 C8 D0 E0 1F 3E 7C 8F C7 E3 F1 F8"
  };
  localparam string COLUMNS_64 = {
    "07 0B 0D 0E 13 15 16 19 1A 1C 23 25 26 29 2A 2C 31 32 34 38 43 45 46 49 ",
    "4A 4C 51 52 54 58 61 62 64 68 70 1F 2F 37 3B 3D 3E 4F 57 5B 5D 5E 67 6B ",
    "6D 6E 73 75 76 79 7A 7C 7F"
  };
  localparam string COLUMNS_40 = {
    "07 0B 0D 0E 13 15 16 19 1A 1C 23 25 26 29 2A 2C 31 34 38 43 45 46 4A 4C ",
    "51 52 54 58 61 62 64 68 70"
  };

  typedef struct {
    logic [71:0] data;
    bit          corr;
    bit          uncorr;
  } decoded_t;

  function automatic int column(geom_t g, int j);
    string table_text;
    int    value;
    case (g.width)
      72:      table_text = COLUMNS_72;
      64:      table_text = COLUMNS_64;
      40:      table_text = COLUMNS_40;
      default: $fatal(1, "no code table for width %0d", g.width);
    endcase
    value = table_text.substr(3 * j, 3 * j + 1).atohex();
    return value;
  endfunction

  function automatic logic [7:0] check_of(geom_t g, logic [71:0] data);
    logic [7:0] c;
    c = '0;
    for (int j = 0; j < g.data_bits; j++) if (data[j]) c ^= 8'(column(g, j));
    return c;
  endfunction

  // Logical codeword: data bits 0 to k-1, check bit i at k+i
  function automatic logic [71:0] encode(geom_t g, logic [71:0] data);
    logic [71:0] w;
    logic [ 7:0] c;
    w = '0;
    for (int j = 0; j < g.data_bits; j++) w[j] = data[j];
    c = check_of(g, data);
    for (int i = 0; i < g.check; i++) w[g.data_bits+i] = c[i];
    return w;
  endfunction

  function automatic decoded_t decode(geom_t g, logic [71:0] code);
    decoded_t   d;
    logic [7:0] s;
    int         ones;
    d.data   = '0;
    d.corr   = 1'b0;
    d.uncorr = 1'b0;
    for (int j = 0; j < g.data_bits; j++) d.data[j] = code[j];
    s = check_of(g, code);
    for (int i = 0; i < g.check; i++) s[i] ^= code[g.data_bits+i];
    ones = $countones(s);
    if (s == 0) return d;
    for (int j = 0; j < g.data_bits; j++) begin
      if (s == 8'(column(g, j))) begin
        d.data[j] = !d.data[j];
        d.corr    = 1'b1;
        return d;
      end
    end
    if (ones == 1) d.corr = 1'b1;
    else d.uncorr = 1'b1;
    return d;
  endfunction

  // Byte lanes of a functional write to an ECC slot: 0 none, 1 some, 2 all
  function automatic int data_lanes(geom_t g, logic [8:0] be);
    int lanes;
    int set;
    lanes = (g.data_bits + 7) / 8;
    set   = 0;
    for (int l = 0; l < lanes; l++) set += be[l];
    return (set == 0) ? 0 : (set == lanes) ? 2 : 1;
  endfunction

  function automatic logic [71:0] code_mask(geom_t g);
    logic [71:0] m;
    m = '0;
    for (int b = 0; b < g.width; b++) m[b] = 1'b1;
    return m;
  endfunction

  // Physical word and mask of an encoder-path March write: the background's
  // data bits encoded, steered through the cut, or with RAW set unsteered
  // with the spare column's own background bit.
  function automatic logic [72:0] enc_test_word(geom_t g, logic [72:0] pattern, bit raw, int cut);
    logic [72:0] w;
    logic [71:0] code;
    code = encode(g, pattern[71:0]);
    if (raw) begin
      w           = {1'b0, code};
      w[g.width] = pattern[g.width];
    end else begin
      w = place(g, cut, code);
    end
    return w;
  endfunction

  function automatic logic [72:0] enc_test_mask(geom_t g, bit raw, int cut);
    return raw ? phys_mask(g) : place(g, cut, code_mask(g));
  endfunction

endpackage
