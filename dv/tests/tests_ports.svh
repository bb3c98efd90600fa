// ============================================================================
// tests_ports.svh : port level of two-port memories
// ============================================================================

localparam bit [15:0] PORTS_ONE_PORT = 16'h1002;   // slots 1 and 12 ride along

function automatic bit [15:0] ports_two_port_slots();
  bit [15:0] slots;
  slots = '0;
  for (int s = 0; s < S; s++) slots[s] = slot_two_port(s) != 0;
  return slots;
endfunction

function automatic string ports_mode_name(int mode);
  case (mode)
    SM_PORTM_ELEM: return "per element";
    SM_PORTM_A:    return "A only";
    SM_PORTM_B:    return "B only";
    default:       return "A then B";
  endcase
endfunction

// One port fault in every two-port memory, inside the address window
function automatic fault_t ports_fault(fault_kind_e kind, int slot, int lo, int hi);
  fault_t f;
  f = make_fault(kind, slot, 0, $urandom_range(slot_width(slot), 0), .value(1'($urandom)));
  if (kind == FK_B_AF) begin
    f.addr = $urandom_range(hi, lo);
    do f.aggr_addr = $urandom_range(hi, lo); while (f.aggr_addr == f.addr);
    f.bit_idx = 0;
  end
  return f;
endfunction

// ----------------------------------------------------------------------------
// Port-B faults: found by the default program, missed by a port-A run
// ----------------------------------------------------------------------------
task automatic ports_b_faults();
  fault_kind_e kinds[3] = '{FK_B_AF, FK_B_RD, FK_B_WD};
  bit [15:0]   two_port;
  two_port = ports_two_port_slots();
  foreach (kinds[n]) begin
    fault_t      faults[S];
    int unsigned seed;
    int          lo;
    int          found[2];
    seed = $urandom;
    lo   = $urandom_range(40, 0);
    for (int s = 0; s < S; s++) if (two_port[s]) faults[s] = ports_fault(kinds[n], s, lo, lo + 15);
    for (int pass = 0; pass < 2; pass++) begin
      march_cfg_t    c;
      march_model_t  m;
      march_result_t r;
      c           = new();
      m           = new();
      c.parallel  = 1'b1;
      c.log_en    = 1'b1;
      c.algo      = SM_ALGO_MARCHC;
      c.port_mode = (pass == 0) ? SM_PORTM_ELEM : SM_PORTM_A;
      c.bgsel     = 5'($urandom_range(15, 1));
      c.addr_lo   = lo;
      c.addr_hi   = lo + 15;
      foreach (c.enable[s]) c.enable[s] = two_port[s] || PORTS_ONE_PORT[s];
      march_load(m, 1'b1, seed);
      for (int s = 0; s < S; s++) if (two_port[s]) march_fault(m, faults[s]);
      // raw, so that a fault in the spare column is compared as well
      c.raw = 1'b1;
      reg_write(SM_REG_REPAIR_MODE, 32'h1);
      march_execute(c, m, march_default_opts(), r);
      reg_write(SM_REG_REPAIR_MODE, 32'h0);
      found[pass] = 0;
      for (int s = 0; s < S; s++) begin
        if (!two_port[s]) continue;
        if (r.slot_fail[s]) found[pass]++;
        if (pass == 0 && !m.slot_fail[s])
          tb_error($sformatf("model: March C- per element misses %s", fault_name(faults[s])));
        if (pass == 1 && m.slot_fail[s])
          tb_error($sformatf("model: port-A March C- finds %s", fault_name(faults[s])));
        if (r.slot_fail[s] != m.slot_fail[s])
          tb_error($sformatf("%s run: mem%0d SLOT_FAIL %0d, model %0d for %s",
                             ports_mode_name(c.port_mode), s, r.slot_fail[s], m.slot_fail[s],
                             fault_name(faults[s])));
      end
      if ((r.slot_fail & PORTS_ONE_PORT) != 0)
        tb_error($sformatf("single-port memories failed: %04h", r.slot_fail & PORTS_ONE_PORT));
    end
    $display("port-B %s faults: per element found %0d of %0d, A only found %0d",
             kinds[n] == FK_B_AF ? "decoder" : kinds[n] == FK_B_RD ? "read path" : "write driver",
             found[0], $countones(two_port), found[1]);
  end
endtask

// ----------------------------------------------------------------------------
// Every port mode against the model, one mixed session
// ----------------------------------------------------------------------------
task automatic ports_modes();
  for (int mode = 0; mode < 4; mode++) begin
    march_cfg_t    c;
    march_model_t  m;
    march_result_t r;
    c           = new();
    m           = new();
    c.parallel  = 1'b1;
    c.log_en    = 1'b1;
    c.algo      = SM_ALGO_MARCHC;
    c.port_mode = mode;
    c.bgsel     = 5'h03;
    c.addr_lo   = 0;
    c.addr_hi   = 39;
    foreach (c.enable[s]) c.enable[s] = (s inside {3, 9, 12, 14});
    march_load(m, 1'b1);
    void'(march_random_faults(m, c.enable_mask(), c.addr_lo, c.addr_hi, 2));
    march_fault(m, ports_fault(FK_B_RD, 9, 0, 39));
    march_execute(c, m, march_default_opts(), r);
    $display("port mode %s: %0d operations, %0d of them on port B, %0d records, SESS_CYC %0d",
             ports_mode_name(mode), m.total_ops, m.acc_b[3] + m.acc_b[9] + m.acc_b[14],
             r.recs_seen, r.sess_cyc);
  end
endtask

// ----------------------------------------------------------------------------
// A then B does every operation twice
// ----------------------------------------------------------------------------
task automatic ports_a_then_b_time();
  int sess[2];
  for (int pass = 0; pass < 2; pass++) begin
    march_cfg_t    c;
    march_model_t  m;
    march_result_t r;
    march_opts_t   o;
    march_sess_t   s;
    longint        twice;
    c           = new();
    m           = new();
    c.parallel  = 1'b1;
    c.log_en    = 1'b1;
    c.algo      = SM_ALGO_MARCHC;
    c.port_mode = (pass == 0) ? SM_PORTM_ELEM : SM_PORTM_A_B;
    foreach (c.enable[n]) c.enable[n] = (n == 2);
    o             = march_default_opts();
    o.check_bound = (pass == 0);
    march_load(m, 1'b0);
    march_execute(c, m, o, r);
    s     = m.sessions[0];
    twice = 2 * 10 * longint'(s.words) * s.backgrounds + 8 * s.elements + 32;
    sess[pass] = r.sess_cyc;
    $display("test time slot2 %s N %0d B %0d P %0d E %0d  SESS_CYC %0d  bound %0d  twice the operations %0d",
             march_pad(ports_mode_name(c.port_mode), 12), s.words, s.backgrounds, s.port_passes, s.elements,
             r.sess_cyc, s.bound, twice);
    if (pass == 1) begin
      if (s.port_passes != 2) tb_error("model ran one port pass in A then B");
      if (r.sess_cyc > twice)
        tb_error($sformatf("A then B: SESS_CYC %0d over 2 x 10*N*B + 8*E + 32 = %0d", r.sess_cyc,
                           twice));
    end
  end
  $display("A then B takes %0.2f times the per-element session", real'(sess[1]) / real'(sess[0]));
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_ports_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ports_b_faults":       ports_b_faults();
    "ports_modes":          ports_modes();
    "ports_a_then_b_time":  ports_a_then_b_time();
    default:                found = 1'b0;
  endcase
endtask
