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
    end
  endfunction

  // ==========================================================================
  // Geometry
  // ==========================================================================
  typedef struct {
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
    g.words    = sm_cfg_words(slot);
    g.width    = sm_cfg_width(slot);
    g.two_port = sm_cfg_two_port(slot) != 0;
    g.rd_lat   = sm_cfg_rd_lat(slot);
    g.fold     = 1 << sm_cfg_fold_log2(slot);
    g.twist    = sm_cfg_xor(slot);
    g.mirror   = sm_cfg_mirror(slot) != 0;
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

endpackage
