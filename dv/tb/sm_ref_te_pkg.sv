// ============================================================================
// sm_ref_te_pkg.sv : reference model of the in-field engine
// ============================================================================
package sm_ref_te_pkg;

  import sm_fault_pkg::*;
  import sm_ref_pkg::*;

`include "sm_defs.vh"
`include "sm_config.vh"

  // ==========================================================================
  // Register fields
  // ==========================================================================
  localparam int TE_CTRL_START    = 0;
  localparam int TE_CTRL_ABORT    = 1;
  localparam int TE_CTRL_PORT_LSB = 4;

  localparam int TE_ST_BUSY       = 0;
  localparam int TE_ST_DONE       = 1;
  localparam int TE_ST_FAIL       = 2;
  localparam int TE_ST_ABORTED    = 3;
  localparam int TE_ST_SESSION    = 4;
  localparam int TE_ST_SLOT_LSB   = 8;

  localparam int TE_PORT_RSVD     = 3;

  // Element and phase fields of an in-field fail record
  localparam int TE_REC_ELEM      = 15;
  localparam int TE_REC_PHASE     = 2;

  // ==========================================================================
  // Operations of one word
  // ==========================================================================
  localparam int TE_ARM     = 0;
  localparam int TE_CPL     = 1;
  localparam int TE_CHECK   = 2;
  localparam int TE_RESTORE = 3;

  typedef struct {
    int    slot;
    int    addr;
    int    op;
    bit    port;
    bit    we;
    word_t data;
    word_t mask;
  } te_op_t;

  function automatic string te_op_name(int op);
    case (op)
      TE_ARM:   return "ARM";
      TE_CPL:   return "CPL";
      TE_CHECK: return "CHECK";
      default:  return "RESTORE";
    endcase
  endfunction

  function automatic bit [31:0] te_share_word(int n, int w);
    return {6'd0, 10'(w), 11'd0, 5'(n)};
  endfunction

  function automatic bit [31:0] te_ctrl_word(bit start, bit abort, int port);
    bit [31:0] v;
    v                         = '0;
    v[TE_CTRL_START]          = start;
    v[TE_CTRL_ABORT]          = abort;
    v[TE_CTRL_PORT_LSB+:2]    = 2'(port);
    return v;
  endfunction

  // ==========================================================================
  // Issue rules and peak rate
  // ==========================================================================
  // At the peak a word's operations are taken at a, a+5, a+7 and a+9, and the
  // next ARM at a+11, at either read latency.
  localparam int TE_PEAK_CYCLES = 11;
  localparam int TE_CPL_DELAY   = 5;

  function automatic bit te_peak_take(int offset);
    int phase;
    phase = offset % TE_PEAK_CYCLES;
    return phase == 0 || phase == 5 || phase == 7 || phase == 9;
  endfunction

  // Most operations the peak pattern places in any w consecutive cycles
  function automatic int te_peak_ops(int w);
    int best;
    best = 0;
    for (int start = 0; start < TE_PEAK_CYCLES; start++) begin
      int count;
      count = 0;
      for (int t = start; t < start + w; t++) if (te_peak_take(t)) count++;
      if (count > best) best = count;
    end
    return best;
  endfunction

  function automatic bit te_share_above_peak(int n, int w);
    return n >= te_peak_ops(w);
  endfunction

  // Longest ARM to RESTORE take distance with the collars ready
  function automatic int te_restore_bound(int w);
    return (w > 5 ? w : 5) + 2 * (w > 2 ? w : 2);
  endfunction

  // Earliest take of the engine's next operation from the takes before it:
  // fewer than n takes in the previous w-1 cycles, none in the previous
  // cycle, and a CPL no earlier than five cycles after its ARM
  class sm_te_issue;
    int     n;
    int     w;
    longint takes[$];
    longint arm_take;

    function new(int n, int w);
      this.n   = n;
      this.w   = w;
      arm_take = 0;
    endfunction

    function longint earliest(int op);
      longint e;
      int     size;
      size = takes.size();
      e    = (size > 0) ? takes[size-1] + 2 : 0;
      if (size >= n && takes[size-n] + w > e) e = takes[size-n] + w;
      if (op == TE_CPL && arm_take + TE_CPL_DELAY > e) e = arm_take + TE_CPL_DELAY;
      return e;
    endfunction

    function void take(int op, longint t);
      if (op == TE_ARM) arm_take = t;
      takes.push_back(t);
      if (takes.size() > n + 1) void'(takes.pop_front());
    endfunction
  endclass

  // ==========================================================================
  // Run configuration
  // ==========================================================================
  class sm_ref_te_cfg;
    bit [15:0] slots;
    int        port;
    int        share_n;
    int        share_w;
    bit        log_en;
    int        budget;
    bit        enable[SM_SLOTS];
    int        weight[SM_SLOTS];

    // state of the other units that refuses a start
    bit        march_busy;
    bit        testmode_en;
    bit        repair_busy;
    bit        te_busy;

    function new();
      slots   = '0;
      port    = SM_TE_PORT_A;
      share_n = 8;
      share_w = 64;
      log_en  = 1'b0;
      budget  = 8'hFF;
      for (int m = 0; m < SM_SLOTS; m++) begin
        enable[m] = 1'b1;
        weight[m] = 1;
      end
      march_busy  = 1'b0;
      testmode_en = 1'b0;
      repair_busy = 1'b0;
      te_busy     = 1'b0;
    endfunction

    function bit start_allowed();
      if (te_busy || march_busy || testmode_en || repair_busy) return 0;
      if (slots == 0) return 0;
      for (int m = 0; m < SM_SLOTS; m++)
        if (slots[m] && (!enable[m] || weight[m] > budget)) return 0;
      if (share_n == 0 || share_n > SM_TE_SHARE_MAX || share_w < share_n) return 0;
      if (port == TE_PORT_RSVD) return 0;
      return 1;
    endfunction

    function string describe();
      return $sformatf("slots %04h port %0d share %0d in %0d log %0d", slots, port, share_n,
                       share_w, log_en);
    endfunction
  endclass

  // ==========================================================================
  // In-field run on quiet memories
  // ==========================================================================
  // Without mission traffic every operation and every result is fixed by the
  // array contents, so the model gives the whole operation stream.
  class sm_ref_te_model;
    int         g_words[SM_SLOTS];
    int         g_width[SM_SLOTS];
    int         g_two_port[SM_SLOTS];
    word_t      g_data_mask[SM_SLOTS];
    sm_ref_mem  mem[SM_SLOTS];

    // results
    te_op_t     ops[$];
    fail_rec_t  recs[$];
    int         order[$];          // memories tested, in order
    bit [15:0]  te_fail;
    bit [31:0]  fail_addr;
    int         last_slot;         // memory of the last session request
    int         mismatches;

    function new();
      for (int m = 0; m < SM_SLOTS; m++) begin
        g_words[m]     = sm_cfg_words(m);
        g_width[m]     = sm_cfg_width(m);
        g_two_port[m]  = sm_cfg_two_port(m);
        g_data_mask[m] = '0;
        for (int b = 0; b < g_width[m]; b++) g_data_mask[m][b] = 1'b1;
        mem[m] = new(g_words[m], g_width[m]);
      end
    endfunction

    function bit word_port(int m, int addr, int port);
      if (g_two_port[m] == 0) return SM_PORT_A;
      case (port)
        SM_TE_PORT_A: return SM_PORT_A;
        SM_TE_PORT_B: return SM_PORT_B;
        default:      return addr[0];
      endcase
    endfunction

    function void push_op(int m, int addr, int op, bit port, bit we, word_t data);
      te_op_t o;
      o.slot = m;
      o.addr = addr;
      o.op   = op;
      o.port = port;
      o.we   = we;
      o.data = data & g_data_mask[m];
      o.mask = we ? g_data_mask[m] : '0;
      ops.push_back(o);
    endfunction

    // One word: ARM, CPL, CHECK, RESTORE. Logical writes leave the spare
    // column alone and the check looks at data bits only.
    function void run_word(sm_ref_te_cfg c, int m, int addr);
      bit    port;
      word_t v;
      word_t seen;
      word_t diff;
      port = word_port(m, addr, c.port);
      v    = mem[m].read(addr, 0, 0, port) & g_data_mask[m];
      push_op(m, addr, TE_ARM, port, 1'b0, '0);
      mem[m].write(addr, ~v, g_data_mask[m], 0, 0, port);
      push_op(m, addr, TE_CPL, port, 1'b1, ~v);
      seen = mem[m].read(addr, 0, 0, port);
      push_op(m, addr, TE_CHECK, port, 1'b0, '0);
      diff = (seen ^ ~v) & g_data_mask[m];
      if (diff != 0) begin
        int first;
        int count;
        first = -1;
        count = 0;
        for (int b = 0; b < g_width[m]; b++)
          if (diff[b]) begin
            if (first < 0) first = b;
            count++;
          end
        mismatches++;
        te_fail[m] = 1'b1;
        if (!fail_addr[31]) begin
          fail_addr        = '0;
          fail_addr[13:0]  = 14'(addr);
          fail_addr[20:14] = 7'(first);
          fail_addr[24:21] = 4'(m);
          fail_addr[25]    = port;
          fail_addr[31]    = 1'b1;
        end
        if (c.log_en) begin
          fail_rec_t r;
          r          = '{default: 0};
          r.addr     = addr;
          r.bit_idx  = first;
          r.multi    = count > 1;
          r.mem      = m;
          r.elem     = TE_REC_ELEM;
          r.port     = port;
          r.phase    = TE_REC_PHASE;
          r.op_seq   = ops.size() - 1;
          recs.push_back(r);
        end
      end
      mem[m].write(addr, v, g_data_mask[m], 0, 0, port);
      push_op(m, addr, TE_RESTORE, port, 1'b1, v);
    endfunction

    // Memories of TE_SLOTS in increasing order, the timed-out ones skipped
    function void run(sm_ref_te_cfg c, bit [15:0] qtimed = '0);
      ops.delete();
      recs.delete();
      order.delete();
      te_fail    = '0;
      fail_addr  = '0;
      last_slot  = 0;
      mismatches = 0;
      // SLOT follows the session requests, a timed-out memory included
      for (int m = 0; m < SM_SLOTS; m++) begin
        if (!c.slots[m]) continue;
        last_slot = m;
        if (qtimed[m]) continue;
        order.push_back(m);
        for (int a = 0; a < g_words[m]; a++) run_word(c, m, a);
      end
    endfunction

    function bit [31:0] status_word(bit aborted);
      bit [31:0] v;
      v                      = '0;
      v[TE_ST_DONE]          = 1'b1;
      v[TE_ST_FAIL]          = te_fail != 0;
      v[TE_ST_ABORTED]       = aborted;
      v[TE_ST_SLOT_LSB+:4]   = 4'(last_slot);
      return v;
    endfunction

    function string op_str(int n);
      te_op_t o;
      o = ops[n];
      return $sformatf("mem%0d %s a%0d port %s%s", o.slot, te_op_name(o.op), o.addr,
                       o.port ? "B" : "A", o.we ? $sformatf(" data %h", o.data) : "");
    endfunction
  endclass

  // ==========================================================================
  // Record of the word in flight
  // ==========================================================================
  // The saved value is v with the functional writes of the word laid over in
  // the order taken, from the ARM's macro cycle to the RESTORE's. A write of
  // an ECC slot comes as the codeword of its data under the whole word, or
  // not at all when it is refused.
  class sm_te_record;
    word_t mask;
    word_t saved;
    int    merged;
    int    refused;

    function new(int slot, word_t v);
      mask = '0;
      for (int b = 0; b < sm_cfg_width(slot); b++) mask[b] = 1'b1;
      saved   = v & mask;
      merged  = 0;
      refused = 0;
    endfunction

    function void write(word_t data, word_t bits);
      bits  = bits & mask;
      saved = (saved & ~bits) | (data & bits);
      if (bits != '0) merged++;
    endfunction

    function void refuse();
      refused++;
    endfunction
  endclass

  // ==========================================================================
  // Share of the port
  // ==========================================================================
  // Sliding count of engine operations over the last W cycles
  class sm_te_window;
    int     width;
    int     limit;
    longint times[$];
    int     worst;
    int     total;
    int     violations;

    function new(int limit, int width);
      this.limit = limit;
      this.width = width;
      worst      = 0;
      total      = 0;
      violations = 0;
    endfunction

    // ops engine operations in cycle t; returns the count in [t-W+1, t]
    function int add(longint t, int ops);
      while (times.size() > 0 && times[0] <= t - width) void'(times.pop_front());
      for (int k = 0; k < ops; k++) times.push_back(t);
      total += ops;
      if (times.size() > worst) worst = times.size();
      if (times.size() > limit) violations++;
      return times.size();
    endfunction
  endclass

endpackage
