// ============================================================================
// tests_ecc_march.svh : ECC slots, raw and encoder-path March runs
// ============================================================================

localparam bit [4:0] EM_WALK = 5'h1 << SM_BG_WALK;

// ============================================================================
// Set-up helpers
// ============================================================================
function automatic march_cfg_t em_cfg(bit [15:0] slots, int lo, int hi, bit [4:0] bgsel, bit enc);
  march_cfg_t c;
  c          = new();
  c.parallel = 1'b1;
  c.log_en   = 1'b1;
  c.algo     = SM_ALGO_MARCHC;
  c.bgsel    = bgsel;
  c.addr_lo  = lo;
  c.addr_hi  = hi;
  c.enc_path = enc;
  foreach (c.enable[n]) c.enable[n] = slots[n];
  return c;
endfunction

task automatic em_repair_mode(march_cfg_t c, bit raw, bit bira_en = 1'b0);
  c.raw     = raw;
  c.bira_en = bira_en;
  reg_write(SM_REG_REPAIR_MODE, {30'd0, bira_en, raw});
endtask

function automatic march_word_t em_encode(int s, bit [SM_DATA_W-1:0] data);
  return sm_ref_pkg::ecc_codeword(slot_width(s), march_word_t'(data & slot_func_mask(s)));
endfunction

// Random data whose codeword holds value at logical bit b
function automatic bit [SM_DATA_W-1:0] em_data_with(int s, int b, bit value);
  bit [SM_DATA_W-1:0] data;
  for (int tries = 0; tries < 200; tries++) begin
    data = random_data() & slot_func_mask(s);
    if (em_encode(s, data)[b] == value) return data;
  end
  tb_error($sformatf("slot %0d: no data word gives codeword bit %0d the value %0d", s, b, value));
  return data;
endfunction

// Faults of every class listed in words lo .. hi of each slot, placed in the
// macro models and the model alike
function automatic void em_place(march_model_t m, bit [15:0] slots, int lo, int hi, int classes[$],
                                 ref fault_t placed[$]);
  for (int s = 0; s < S; s++) begin
    bit used[int];
    if (!slots[s]) continue;
    used.delete();
    foreach (classes[i]) begin
      fault_t f;
      bit     ok;
      if (classes[i] >= sm_ref_pkg::FC_CHK_SAF)
        ok = sm_ref_pkg::draw_check_fault(classes[i], s, lo, hi, used, f);
      else ok = sm_ref_pkg::draw_fault(classes[i], s, lo, hi, 0, 0, used, f);
      if (!ok) begin
        tb_error($sformatf("could not place a %s fault in slot %0d",
                           sm_ref_pkg::fault_class_name(classes[i]), s));
        continue;
      end
      march_fault(m, f);
      placed.push_back(f);
    end
  end
endfunction

// ============================================================================
// Check bits at the macro pins
// ============================================================================
// Values each check bit of each ECC slot was written with in encoder-path
// runs, read from the macro accesses of the last run
bit em_check_seen[S][8][2];

function automatic void em_clear_check_seen();
  foreach (em_check_seen[s, i, v]) em_check_seen[s][i][v] = 1'b0;
endfunction

function automatic void em_note_check_writes(march_cfg_t c, march_model_t m);
  for (int s = 0; s < S; s++) begin
    int col;
    if (slot_check_bits(s) == 0 || !c.enable[s]) continue;
    col = (!c.raw && m.rep_col_valid[s]) ? m.rep_col_bit[s] : -1;
    for (int n = 0; n < march_mon[s].size(); n++) begin
      if (!march_mon[s][n].we) continue;
      for (int i = 0; i < slot_check_bits(s); i++) begin
        int p;
        p = slot_data_bits(s) + i;
        if (col >= 0 && p >= col) p++;
        if (march_mon[s][n].mask[p]) em_check_seen[s][i][march_mon[s][n].data[p]] = 1'b1;
      end
    end
  end
endfunction

task automatic em_expect_check_seen(bit [15:0] slots, string what);
  for (int s = 0; s < S; s++) begin
    string missing;
    if (!slots[s] || slot_check_bits(s) == 0) continue;
    missing = "";
    for (int i = 0; i < slot_check_bits(s); i++)
      for (int v = 0; v < 2; v++)
        if (!em_check_seen[s][i][v]) missing = {missing, $sformatf(" c%0d=%0d", i, v)};
    if (missing != "")
      tb_error($sformatf("%s: slot %0d check bits never written as%s", what, s, missing));
  end
endtask

// ============================================================================
// Functional reads with their flags
// ============================================================================
typedef struct {
  bit [SM_DATA_W-1:0] data;
  bit                 corr;
  bit                 uncorr;
} em_read_t;

bit       em_read_mon_en;
em_read_t em_reads[S][2][$];

always @(posedge clk) begin
  if (em_read_mon_en)
    for (int s = 0; s < S; s++) begin
      if (func_rvalid[s] === 1'b1)
        em_reads[s][0].push_back('{data: func_rdata[s*SM_DATA_W +: SM_DATA_W],
                                   corr: func_corr[s] === 1'b1,
                                   uncorr: func_uncorr[s] === 1'b1});
      if (slot_two_port(s) != 0 && func_b_rvalid[s] === 1'b1)
        em_reads[s][1].push_back('{data: func_b_rdata[s*SM_DATA_W +: SM_DATA_W],
                                   corr: func_b_corr[s] === 1'b1,
                                   uncorr: func_b_uncorr[s] === 1'b1});
    end
end

task automatic em_write(int s, int addr, bit [SM_DATA_W-1:0] data);
  owner[s].push_write(addr, data, 9'h1FF);
  owner_drain_one(s);
endtask

// One read on a port, its data and flags against the reference decode of
// the codeword the macro model holds. Returns the corrected flag seen.
task automatic em_read_check(int s, int addr, bit port_b, string what, output bit corrected);
  owner_req_t                  req;
  em_read_t                    seen;
  march_word_t                 stored;
  sm_ref_ecc_pkg::ecc_result_t expected;

  req.port_b  = port_b;
  req.we      = 1'b0;
  req.addr    = addr;
  req.data    = '0;
  req.be      = '0;
  req.anytime = 1'b0;
  em_reads[s][port_b].delete();
  owner[s].directed.push_back(req);
  owner_drain_one(s);
  corrected = 1'b0;
  if (em_reads[s][port_b].size() != 1) begin
    tb_error($sformatf("%s: %0d read valids on port %s, expected one", what,
                       em_reads[s][port_b].size(), port_b ? "B" : "A"));
    return;
  end
  seen      = em_reads[s][port_b][0];
  stored    = mem[s].peek(addr);
  expected  = sm_ref_ecc_pkg::ecc_decode(slot_width(s), stored[sm_ref_ecc_pkg::ECC_WORD_W-1:0]);
  corrected = seen.corr;
  if (seen.data !== SM_DATA_W'(expected.data) || seen.corr !== expected.corrected ||
      seen.uncorr !== expected.uncorrectable)
    tb_error($sformatf("%s: port %s read of word %0d holding %h gave %h corr %0d uncorr %0d, expected %h corr %0d uncorr %0d",
                       what, port_b ? "B" : "A", addr, stored, seen.data, seen.corr, seen.uncorr,
                       expected.data, expected.corrected, expected.uncorrectable));
endtask

// The macro word holds the codeword of data, except at most the victim bit
task automatic em_check_stored(int s, int addr, bit [SM_DATA_W-1:0] data, int victim, string what);
  march_word_t stored;
  march_word_t code;
  march_word_t diff;
  stored = mem[s].peek(addr);
  code   = em_encode(s, data);
  diff   = (stored ^ code) & march_word_t'(slot_data_mask(s));
  if (victim >= 0) diff[victim] = 1'b0;
  if (diff != 0)
    tb_error($sformatf("%s: word %0d holds %h, the codeword of %h is %h", what, addr, stored,
                       data, code));
endtask

// ============================================================================
// Raw March over the check bits, then functional reads of the same faults
// ============================================================================
task automatic ecc_raw_checkbits();
  bit [15:0]     ecc;
  int            classes[$];
  fault_t        placed[$];
  int            lo;
  int            hi;
  int            corrected[S];
  march_cfg_t    c;
  march_model_t  m;
  march_result_t r;

  ecc     = march_ecc_slots();
  classes = '{sm_ref_pkg::FC_CHK_SAF, sm_ref_pkg::FC_CHK_TF, sm_ref_pkg::FC_CHK_CFIN_WORD,
              sm_ref_pkg::FC_CHK_CFID};
  lo      = $urandom_range(40, 0);
  hi      = lo + 23;

  // raw March C- with solid, checkerboard and walking backgrounds
  c = em_cfg(ecc, lo, hi, 5'h13, 1'b0);
  m = new();
  march_load(m, 1'b1);
  em_place(m, ecc, lo, hi, classes, placed);
  em_repair_mode(c, 1'b0);
  march_execute(c, m, march_default_opts(), r);

  // every fault found at its victim cell
  foreach (placed[i]) begin
    bit found;
    found = 1'b0;
    foreach (m.recs[n])
      if (m.recs[n].mem == placed[i].slot && m.recs[n].addr == placed[i].addr &&
          m.recs[n].bit_idx == placed[i].bit_idx)
        found = 1'b1;
    tb_note($sformatf("raw March: %s %s", fault_name(placed[i]), found ? "found" : "MISSED"));
    if (!found) tb_error($sformatf("raw March gives no record of %s", fault_name(placed[i])));
  end
  for (int s = 0; s < S; s++)
    if (ecc[s] && !r.slot_fail[s]) tb_error($sformatf("SLOT_FAIL clear for ECC slot %0d", s));
  tb_check_eq(r.enc_fail, 0, "ECC_ENC_FAIL after a raw run");

  // mission mode: each fault made to corrupt its check bit, then read
  reg_write(SM_REG_ECC_CORR, 32'hFFFF);
  reg_write(SM_REG_ECC_UNCORR, 32'hFFFF);
  reg_write(SM_REG_INT_STATUS, 32'h1 << SM_INT_ECC);
  foreach (corrected[s]) corrected[s] = 0;
  em_read_mon_en = 1'b1;
  foreach (placed[i]) begin
    fault_t             f;
    int                 s;
    bit [SM_DATA_W-1:0] data;
    string              what;
    f    = placed[i];
    s    = f.slot;
    what = $sformatf("functional reads of %s", fault_name(f));
    owner[s].forget();
    owner[s].reset_counters();
    case (f.kind)
      FK_SAF: begin
        data = em_data_with(s, f.bit_idx, ~f.value);
        em_write(s, f.addr, data);
      end
      FK_TF: begin
        em_write(s, f.addr, em_data_with(s, f.bit_idx, ~f.value));
        data = em_data_with(s, f.bit_idx, f.value);
        em_write(s, f.addr, data);
      end
      FK_CFIN: begin
        bit [SM_DATA_W-1:0] first;
        first              = random_data() & slot_func_mask(s);
        first[f.aggr_bit]  = ~f.value;
        data               = random_data() & slot_func_mask(s);
        data[f.aggr_bit]   = f.value;
        em_write(s, f.addr, first);
        em_write(s, f.addr, data);
      end
      default: begin
        data = em_data_with(s, f.bit_idx, ~f.value2);
        em_write(s, f.addr, data);
        if (f.aggr_bit < slot_width(s)) begin
          em_write(s, f.aggr_addr, em_data_with(s, f.aggr_bit, ~f.value));
          em_write(s, f.aggr_addr, em_data_with(s, f.aggr_bit, f.value));
        end
      end
    endcase
    em_check_stored(s, f.addr, data, f.bit_idx, what);
    if (mem[s].peek(f.addr) == em_encode(s, data) && !(f.kind == FK_CFID && f.aggr_bit >= slot_width(s)))
      tb_error($sformatf("%s: the fault left the codeword intact", what));
    for (int port = 0; port <= slot_two_port(s); port++) begin
      bit corr;
      em_read_check(s, f.addr, port[0], what, corr);
      if (corr) corrected[s]++;
    end
    tb_check(owner[s].mismatches == 0, $sformatf("%s: %0d owner reads wrong", what,
                                                 owner[s].mismatches));
  end
  em_read_mon_en = 1'b0;

  // sticky bits and interrupt of the corrected reads
  check_ecc_status("after the corrected reads");
  reg_check(SM_REG_ECC_CORR, 32'(ecc), "ECC_CORR after the corrected reads");
  reg_check(SM_REG_ECC_UNCORR, 32'h0, "ECC_UNCORR after the corrected reads");
  reg_check(SM_REG_INT_STATUS, 32'h1 << SM_INT_ECC, "INT_STATUS.ECC after the corrected reads",
            32'h1 << SM_INT_ECC);
  for (int s = 0; s < S; s++)
    if (ecc[s])
      $display("raw check bits: slot %0d, %0d faults, %0d corrected functional reads", s,
               classes.size(), corrected[s]);
endtask

// ============================================================================
// Encoder-path runs on good arrays
// ============================================================================
// Every ECC slot with two plain slots, over several port modes, programs and
// backgrounds, REPAIR_MODE.RAW clear and set
task automatic ecc_enc_good();
  bit [15:0] slots;
  bit [15:0] ecc;
  ecc   = march_ecc_slots();
  slots = ecc | 16'h0028;
  em_clear_check_seen();
  for (int run = 0; run < 5; run++) begin
    march_cfg_t    c;
    march_model_t  m;
    march_result_t r;
    int            lo;
    lo = $urandom_range(200, 0);
    c  = em_cfg(slots, lo, lo + $urandom_range(15, 8), EM_WALK, 1'b1);
    case (run)
      0: c.bgsel = 5'h1F;
      1: begin
        c.port_mode = SM_PORTM_A;
        c.algo      = SM_ALGO_MATS;
      end
      2: begin
        c.port_mode = SM_PORTM_B;
        c.bgsel     = 5'h13;
      end
      3: begin
        c.port_mode = SM_PORTM_A_B;
        c.bgsel     = 5'h16;
      end
      default: begin
        bit [31:0] prog[$];
        prog.push_back(uc("up col w1 A"));
        prog.push_back(uc("down col r1 w0 B"));
        prog.push_back(uc("up col r0 w1 r1 n1 A"));
        prog.push_back(uc("down col w0 r0 B"));
        c.set_program(prog);
        c.bgsel = 5'h18;
      end
    endcase
    m = new();
    march_load(m, 1'b1);
    em_repair_mode(c, run == 2 || run == 4);
    march_execute(c, m, march_default_opts(), r);
    em_note_check_writes(c, m);
    tb_check(m.pass && r.slot_fail == 0 && r.enc_fail == 0,
             $sformatf("run %0d: SLOT_FAIL %04h ECC_ENC_FAIL %04h on good arrays", run,
                       r.slot_fail, r.enc_fail));
    $display("encoder path, good arrays: run %0d, %s, %0d operations", run, c.describe(),
             m.total_ops);
  end
  reg_write(SM_REG_REPAIR_MODE, 32'h0);
  em_expect_check_seen(ecc, "encoder-path runs");
endtask

// ============================================================================
// Encoder-path runs on faulty arrays
// ============================================================================
task automatic ecc_enc_faulty();
  bit [15:0] ecc;
  bit [15:0] slots;
  bit [31:0] verdicts[2];
  bit [31:0] allocs[S][3];
  ecc   = march_ecc_slots();
  slots = ecc | 16'h0028;

  reg_read(SM_REG_REPAIRABLE, verdicts[0]);
  reg_read(SM_REG_UNREPAIRABLE, verdicts[1]);
  for (int s = 0; s < S; s++)
    for (int k = 0; k < 3; k++) reg_read(rp_reg(s, 5 + k), allocs[s][k]);

  for (int run = 0; run < 4; run++) begin
    march_cfg_t    c;
    march_model_t  m;
    march_result_t r;
    march_opts_t   o;
    fault_t        placed[$];
    int            classes[$];
    int            lo;
    int            hi;
    lo = $urandom_range(100, 0);
    hi = lo + 15;
    c  = em_cfg(slots, lo, hi, (run == 1) ? EM_WALK : 5'h11, 1'b1);
    o  = march_default_opts();
    case (run)
      1: c.port_mode = SM_PORTM_A_B;
      2: begin
        c.stop_n = 7;
        o.pop_gap = 4;
      end
      3: c.port_mode = SM_PORTM_B;
      default: ;
    endcase
    m = new();
    march_load(m, 1'b1);
    classes.delete();
    for (int n = 0; n < 3; n++) classes.push_back($urandom_range(sm_ref_pkg::FC_CFID_WORD, 0));
    for (int n = 0; n < 2; n++)
      classes.push_back($urandom_range(sm_ref_pkg::FC_CHK_CFID, sm_ref_pkg::FC_CHK_SAF));
    em_place(m, ecc, lo, hi, classes, placed);
    classes.delete();
    classes.push_back(sm_ref_pkg::FC_SAF);
    em_place(m, slots & ~ecc, lo, hi, classes, placed);
    foreach (placed[i]) tb_note($sformatf("run %0d fault %s", run, fault_name(placed[i])));
    em_repair_mode(c, run == 1 || run == 3);
    march_execute(c, m, o, r);
    tb_check(m.enc_fail != 0 && (m.enc_fail & ~ecc) == 0,
             $sformatf("run %0d: model ECC_ENC_FAIL %04h", run, m.enc_fail));
    if (c.raw) tb_check((m.slot_fail & ~ecc) != 0, $sformatf("run %0d: no plain slot fails", run));
    $display("encoder path, faulty arrays: run %0d, %0d faults, %0d records, SLOT_FAIL %04h ECC_ENC_FAIL %04h",
             run, placed.size(), r.recs_seen, r.slot_fail, r.enc_fail);
  end
  reg_write(SM_REG_REPAIR_MODE, 32'h0);

  // the analyzers took nothing
  reg_check(SM_REG_REPAIRABLE, verdicts[0], "REPAIRABLE after encoder-path runs");
  reg_check(SM_REG_UNREPAIRABLE, verdicts[1], "UNREPAIRABLE after encoder-path runs");
  for (int s = 0; s < S; s++)
    for (int k = 0; k < 3; k++)
      reg_check(rp_reg(s, 5 + k), allocs[s][k], $sformatf("REPAIR[%0d][%0d] after encoder-path runs",
                                                         s, 5 + k));
endtask

// ============================================================================
// Encoder-path runs through a loaded repair
// ============================================================================
// Slot 2 has its spare column on check bit 3, slot 6 on data bit 5 and slot
// 7 on its top check bit, so that bit moves into the spare column. Slot 0
// has spare words only.
task automatic ecc_enc_repair();
  int        col_slots[3] = '{2, 6, 7};
  int        col_bits [3];
  int        word_slots[5] = '{0, 0, 2, 6, 7};
  int        word_addrs[5];
  int        record;
  int        lo;
  int        hi;
  bit [15:0] ecc;

  ecc      = march_ecc_slots();
  lo       = $urandom_range(60, 0);
  hi       = lo + 19;
  col_bits = '{slot_data_bits(2) + 3, 5, slot_width(7) - 1};
  foreach (word_addrs[i]) word_addrs[i] = lo + 2 + 4 * i;
  word_addrs[1] = lo + 3;

  fuse.clear();
  record = 0;
  foreach (col_slots[i]) begin
    fuse.preload(record, fuse_record(col_slots[i], 1'b1, col_bits[i]));
    record++;
  end
  foreach (word_slots[i]) begin
    fuse.preload(record, fuse_record(word_slots[i], 1'b0, word_addrs[i]));
    record++;
  end
  rp_por_reload("encoder path through the repair");

  for (int faulty = 0; faulty < 2; faulty++)
    for (int raw = 0; raw < 2; raw++) begin
      march_cfg_t    c;
      march_model_t  m;
      march_result_t r;
      fault_t        f;
      string         what;
      what = $sformatf("%s array, RAW %s", faulty ? "faulty" : "good", raw ? "set" : "clear");
      c    = em_cfg(ecc | 16'h0008, lo, hi, (raw != 0) ? EM_WALK : 5'h13, 1'b1);
      m    = new();
      for (int s = 0; s < S; s++) cov_model_repair(m, s, rp_block.slot[s]);
      march_load(m, 1'b1, 32'h5EED_0000 + 32'(faulty));
      if (faulty) begin
        f.aggr_addr = 0;
        f.aggr_bit  = 0;
        f.value2    = 1'b0;
        f.delay     = 0;
        f.kind      = FK_SAF;
        // a repaired column cell and a spare word's macro word, compared
        // only in the raw run
        foreach (col_slots[i]) begin
          f.slot    = col_slots[i];
          f.addr    = lo + 1;
          f.bit_idx = col_bits[i];
          f.value   = 1'($urandom);
          march_fault(m, f);
        end
        f.slot    = 0;
        f.addr    = word_addrs[0];
        f.bit_idx = slot_data_bits(0) + 2;
        f.value   = 1'($urandom);
        march_fault(m, f);
        // the spare column of a slot without a column, compared raw only
        f.addr    = lo + 5;
        f.bit_idx = slot_width(0);
        march_fault(m, f);
        // check bits above and below a repaired column, and a data bit
        f.slot    = 2;
        f.addr    = lo + 7;
        f.bit_idx = slot_data_bits(2) + 1;
        march_fault(m, f);
        f.addr    = lo + 9;
        f.bit_idx = slot_data_bits(2) + 5;
        march_fault(m, f);
        f.kind     = FK_TF;
        f.slot     = 6;
        f.addr     = lo + 11;
        f.bit_idx  = slot_data_bits(6) + 4;
        march_fault(m, f);
        f.slot     = 7;
        f.addr     = lo + 13;
        f.bit_idx  = 20;
        march_fault(m, f);
      end
      em_repair_mode(c, raw[0]);
      march_execute(c, m, march_default_opts(), r);
      if (!faulty)
        tb_check(r.slot_fail == 0 && r.enc_fail == 0,
                 $sformatf("%s: SLOT_FAIL %04h ECC_ENC_FAIL %04h", what, r.slot_fail, r.enc_fail));
      else tb_check(m.enc_fail == (ecc & (raw ? 16'h00C5 : 16'h00C4)),
                    $sformatf("%s: model ECC_ENC_FAIL %04h", what, m.enc_fail));
      $display("encoder path through the repair, %s: %0d records, SLOT_FAIL %04h ECC_ENC_FAIL %04h",
               what, r.recs_seen, r.slot_fail, r.enc_fail);
    end
  reg_write(SM_REG_REPAIR_MODE, 32'h0);
endtask

// ============================================================================
// START refusals of the encoder-path mode
// ============================================================================
// A refused START returns PSLVERR and changes nothing: no access, no quiesce,
// the last run's status and ECC_ENC_FAIL kept.
task automatic em_start_refused(march_cfg_t c, bit expect_refused, string what);
  bit [31:0] regs_before[4];
  bit [31:0] regs_after[4];
  int        accesses;
  reg_write(SM_REG_REPAIR_MODE, {30'd0, c.bira_en, c.raw});
  march_program(c);
  tb_check(c.start_allowed() == !expect_refused,
           $sformatf("%s: the model %s the START", what, c.start_allowed() ? "accepts" : "refuses"));
  reg_read(SM_REG_STATUS, regs_before[0]);
  reg_read(SM_REG_SLOT_FAIL, regs_before[1]);
  reg_read(SM_REG_ECC_ENC_FAIL, regs_before[2]);
  reg_read(SM_REG_RUN_CYC, regs_before[3]);
  accesses = march_total_accesses();
  reg_write_expect(SM_REG_CTRL, 32'h1 << SM_CMD_START, expect_refused, {what, ": START"});
  if (!expect_refused) return;
  for (int n = 0; n < 200; n++) begin
    @(posedge clk);
    if (quiesce_req !== '0) begin
      tb_error($sformatf("%s: quiesce request %04h after a refused START", what, quiesce_req));
      break;
    end
  end
  reg_read(SM_REG_STATUS, regs_after[0]);
  reg_read(SM_REG_SLOT_FAIL, regs_after[1]);
  reg_read(SM_REG_ECC_ENC_FAIL, regs_after[2]);
  reg_read(SM_REG_RUN_CYC, regs_after[3]);
  tb_check(regs_after[0] == regs_before[0] && !regs_after[0][SM_ST_BUSY],
           $sformatf("%s: STATUS %08h, before %08h", what, regs_after[0], regs_before[0]));
  tb_check_eq(regs_after[1], regs_before[1], {what, ": SLOT_FAIL kept"});
  tb_check_eq(regs_after[2], regs_before[2], {what, ": ECC_ENC_FAIL kept"});
  tb_check_eq(regs_after[3], regs_before[3], {what, ": RUN_CYC kept"});
  tb_check(march_total_accesses() == accesses,
           $sformatf("%s: %0d macro accesses after a refused START", what,
                     march_total_accesses() - accesses));
endtask

task automatic ecc_enc_refusals();
  bit [15:0]     ecc;
  march_cfg_t    c;
  march_model_t  m;
  march_result_t r;
  fault_t        placed[$];
  int            classes[$];
  bit [4:0]      no_walk[3] = '{5'h01, 5'h0F, 5'h06};

  ecc = march_ecc_slots();

  // an encoder-path run that fails, so that its status can be seen kept
  c = em_cfg(ecc, 0, 7, EM_WALK, 1'b1);
  m = new();
  march_load(m, 1'b1);
  classes = '{sm_ref_pkg::FC_CHK_SAF};
  em_place(m, 16'h0001, 0, 7, classes, placed);
  em_repair_mode(c, 1'b0);
  march_execute(c, m, march_default_opts(), r);
  tb_check(r.enc_fail == 16'h0001, $sformatf("failing run: ECC_ENC_FAIL %04h", r.enc_fail));
  for (int s = 0; s < S; s++) mem[s].reset_counters();

  // analyzers enabled, with and without the walking background
  c.bgsel   = 5'h11;
  c.bira_en = 1'b1;
  em_start_refused(c, 1'b1, "ENC_PATH with BIRA_EN and the walking background");
  c.raw = 1'b1;
  em_start_refused(c, 1'b1, "ENC_PATH with BIRA_EN and RAW");
  c.raw   = 1'b0;
  c.bgsel = 5'h0F;
  em_start_refused(c, 1'b1, "ENC_PATH with BIRA_EN, no walking background");

  // no walking background
  c.bira_en = 1'b0;
  foreach (no_walk[i]) begin
    c.bgsel = no_walk[i];
    em_start_refused(c, 1'b1, $sformatf("ENC_PATH with BGSEL %02h", no_walk[i]));
  end

  // walking background alone, then with others: accepted on a good array,
  // and START clears the ECC_ENC_FAIL bit of the failing run
  for (int run = 0; run < 2; run++) begin
    c = em_cfg(ecc | 16'h0002, 8, 15, (run == 0) ? EM_WALK : 5'h1F, 1'b1);
    m = new();
    march_load(m, 1'b1);
    em_repair_mode(c, 1'b0);
    march_execute(c, m, march_default_opts(), r);
    tb_check(m.pass && r.slot_fail == 0 && r.enc_fail == 0,
             $sformatf("accepted run with BGSEL %02h: SLOT_FAIL %04h ECC_ENC_FAIL %04h", c.bgsel,
                       r.slot_fail, r.enc_fail));
  end

  // the refused set-ups are taken without ENC_PATH
  c.enc_path = 1'b0;
  c.bira_en  = 1'b1;
  c.bgsel    = 5'h0F;
  em_start_refused(c, 1'b0, "BIRA_EN without ENC_PATH");
  wait_done_quiet("BIRA_EN without ENC_PATH");
  reg_check(SM_REG_ECC_ENC_FAIL, 32'h0, "ECC_ENC_FAIL after a raw run with fails");
  reg_write(SM_REG_REPAIR_MODE, 32'h0);
endtask

task automatic wait_done_quiet(string what);
  bit [31:0] st;
  longint    t0;
  t0 = longint'(cycle);
  do begin
    wait_clk(100);
    reg_read(SM_REG_STATUS, st);
  end while (!(st[SM_ST_DONE] && !st[SM_ST_BUSY]) && longint'(cycle) - t0 < 400000);
  if (!st[SM_ST_DONE] || st[SM_ST_BUSY])
    tb_error($sformatf("%s: run not done (STATUS %08h)", what, st));
endtask

// ============================================================================
// Encoder-path run after a raw run with the analyzers
// ============================================================================
// The raw run's verdicts and allocations stay, and MERGE spends the spares
// of the raw fails only.
task automatic ecc_enc_bira_kept();
  bit [15:0]     ecc;
  bit [15:0]     repairable;
  bit [31:0]     verdicts[2];
  bit [31:0]     allocs[S][3];
  rr_alloc       alloc[S];
  int            order[S][$];
  fault_t        faults[$];
  march_cfg_t    c;
  march_model_t  m;
  march_result_t r;

  ecc = march_ecc_slots();
  rp_setup("analyzer verdicts kept");

  // slot 0: two cells of one word; slot 2: check bit 4 in six words; slot
  // 6: six words with cells in six bits; slot 7: no fault
  foreach (rp_maps[s]) rp_maps[s] = new(s);
  for (int n = 0; n < 2; n++) faults.push_back('{kind: FK_SAF, slot: 0, addr: 40,
                                                  bit_idx: 3 + 60 * n, aggr_addr: 0, aggr_bit: 0,
                                                  value: 1'(n), value2: 1'b0, delay: 0});
  for (int n = 0; n < 6; n++) begin
    faults.push_back('{kind: FK_SAF, slot: 2, addr: 20 + 7 * n, bit_idx: slot_data_bits(2) + 4,
                       aggr_addr: 0, aggr_bit: 0, value: 1'(n), value2: 1'b0, delay: 0});
    faults.push_back('{kind: FK_SAF, slot: 6, addr: 3 + 9 * n, bit_idx: 2 + 6 * n,
                       aggr_addr: 0, aggr_bit: 0, value: 1'(n + 1), value2: 1'b0, delay: 0});
  end
  foreach (faults[i]) begin
    mem[faults[i].slot].add_fault(faults[i]);
    rp_maps[faults[i].slot].add(faults[i].addr, faults[i].bit_idx,
                                faults[i].value ? RR_STUCK1 : RR_STUCK0);
  end

  // raw March C- with the analyzers
  rp_march(ecc, 1'b1, 1'b1, "raw test with the analyzers", 800000);
  rp_check_run(ecc, 1'b1, 1'b1, "raw test with the analyzers", alloc, order, repairable);
  tb_check(repairable == 16'h0085, $sformatf("raw test: REPAIRABLE %04h, expected 0085", repairable));
  reg_read(SM_REG_REPAIRABLE, verdicts[0]);
  reg_read(SM_REG_UNREPAIRABLE, verdicts[1]);
  for (int s = 0; s < S; s++)
    for (int k = 0; k < 3; k++) reg_read(rp_reg(s, 5 + k), allocs[s][k]);

  // encoder-path run over the same cells and a new one in slot 7
  faults.push_back('{kind: FK_SAF, slot: 7, addr: 5, bit_idx: slot_data_bits(7) + 6,
                     aggr_addr: 0, aggr_bit: 0, value: 1'b1, value2: 1'b0, delay: 0});
  c = em_cfg(ecc, 0, 63, EM_WALK, 1'b1);
  m = new();
  march_load(m, 1'b1);
  foreach (faults[i]) march_fault(m, faults[i]);
  em_repair_mode(c, 1'b0);
  march_execute(c, m, march_default_opts(), r);
  tb_check(m.enc_fail == 16'h00C5, $sformatf("encoder path: model ECC_ENC_FAIL %04h, expected 00C5",
                                             m.enc_fail));

  reg_check(SM_REG_REPAIRABLE, verdicts[0], "REPAIRABLE kept by the encoder-path run");
  reg_check(SM_REG_UNREPAIRABLE, verdicts[1], "UNREPAIRABLE kept by the encoder-path run");
  for (int s = 0; s < S; s++)
    for (int k = 0; k < 3; k++)
      reg_check(rp_reg(s, 5 + k), allocs[s][k],
                $sformatf("REPAIR[%0d][%0d] kept by the encoder-path run", s, 5 + k));

  // MERGE takes the raw allocations
  rp_merge(repairable, alloc, order, "after the encoder-path run");
  reg_write(SM_REG_REPAIR_MODE, 32'h0);
endtask

// ============================================================================
// Test time of encoder-path sessions
// ============================================================================
task automatic em_time_run(string label, bit [15:0] slots, int lo, int hi);
  march_cfg_t    c;
  march_model_t  m;
  march_result_t r;
  march_opts_t   o;
  march_sess_t   s;
  longint        bound;
  int            words;
  c             = em_cfg(slots, lo, hi, EM_WALK, 1'b1);
  o             = march_default_opts();
  o.check_bound = 1'b1;
  m             = new();
  march_load(m, 1'b0);
  em_repair_mode(c, 1'b0);
  march_execute(c, m, o, r);
  if (m.sessions.size() != 1) begin
    tb_error($sformatf("%s: model formed %0d sessions, expected one", label, m.sessions.size()));
    return;
  end
  s = m.sessions[0];

  // N is the words the window leaves of the largest member
  words = 0;
  for (int n = 0; n < S; n++)
    if (slots[n]) begin
      int top;
      top = (hi < slot_words(n) - 1) ? hi : slot_words(n) - 1;
      if (top - lo + 1 > words) words = top - lo + 1;
    end
  bound = 10 * longint'(words) * s.backgrounds + 8 * s.elements + 32;
  if (r.sess_cyc > bound)
    tb_error($sformatf("%s: SESS_CYC %0d over the bound %0d of N %0d", label, r.sess_cyc, bound,
                       words));
  $display("test time %s N %5d B %2d E %3d  SESS_CYC %7d  bound %8d  overhead %4d %s",
           march_pad(label, 20), words, s.backgrounds, s.elements, r.sess_cyc, bound,
           longint'(r.sess_cyc) - s.issue_cycles, (r.sess_cyc <= bound) ? "ok" : "OVER");
endtask

// Encoder faults do not depend on the address and the bound holds for any
// window, so only slots of up to ENC_TIME_WORDS words run whole. The
// 16,384-word slot 0 keeps a window of 256 words from word 1,000, and a
// larger slot runs its top ENC_TIME_WORDS words, so that the sweeps still
// turn at the last word. A whole walking run takes about 12 million cycles
// on slot 0 and 2.7 million on slot 2. +ENC_TIME_SLOTS=<hex> selects the
// slots of one run, and the joint session goes with slot 0.
localparam int ENC_TIME_WORDS = 512;

task automatic ecc_enc_time();
  bit [15:0] selected;
  if (!$value$plusargs("ENC_TIME_SLOTS=%h", selected)) selected = march_ecc_slots();
  for (int n = 0; n < S; n++) begin
    if (sm_cfg_ecc(n) == 0 || !selected[n]) continue;
    if (slot_words(n) > 4096)
      em_time_run($sformatf("slot%0d window", n), 16'h1 << n, 1000, 1255);
    else if (slot_words(n) > ENC_TIME_WORDS)
      em_time_run($sformatf("slot%0d top window", n), 16'h1 << n,
                  slot_words(n) - ENC_TIME_WORDS, slot_words(n) - 1);
    else
      em_time_run($sformatf("slot%0d", n), 16'h1 << n, 0, slot_words(n) - 1);
  end
  if (selected[0]) em_time_run("slots 0,2,3,6,7", march_ecc_slots() | 16'h0008, 64, 127);
  if ((selected & march_ecc_slots()) == '0) tb_error("ENC_TIME_SLOTS selects no ECC slot");
  reg_write(SM_REG_REPAIR_MODE, 32'h0);
endtask

// ============================================================================
// Encoder-path runs with a repair on a plain slot and an ECC slot
// ============================================================================
// Slot 3 has no ECC and slot 6 has, and each has two spare words and its
// spare column, slot 6's on a check bit. Faults in a repaired column and in
// a spare word's macro word are seen in the raw runs only, the others in
// both, and only slot 6 sets ECC_ENC_FAIL.
function automatic void em_add_saf(march_model_t m, int s, int addr, int bit_idx);
  fault_t f;
  f.kind      = FK_SAF;
  f.slot      = s;
  f.addr      = addr;
  f.bit_idx   = bit_idx;
  f.aggr_addr = 0;
  f.aggr_bit  = 0;
  f.value     = 1'($urandom);
  f.value2    = 1'b0;
  f.delay     = 0;
  march_fault(m, f);
endfunction

// Words of a slot with a fail record in the model, as a sorted list
function automatic string em_fail_words(march_model_t m, int s);
  bit    seen[int];
  string text;
  foreach (m.recs[n]) if (m.recs[n].mem == s) seen[m.recs[n].addr] = 1'b1;
  text = "";
  foreach (seen[a]) text = {text, $sformatf(" %0d", a)};
  return text;
endfunction

function automatic string em_word_list(int words[$]);
  string text;
  words.sort();
  text = "";
  foreach (words[i]) text = {text, $sformatf(" %0d", words[i])};
  return text;
endfunction

task automatic ecc_enc_plain_repair();
  int        plain = 3;
  int        coded = 6;
  int        lo;
  int        hi;
  int        plain_col;
  int        coded_col;
  int        plain_bit;
  int        plain_words[2];
  int        coded_words[2];
  int        record;
  bit [15:0] slots;

  tb_check(!march_ecc_slots()[plain] && march_ecc_slots()[coded],
           "slot 3 must be plain and slot 6 an ECC slot");
  slots       = (16'h1 << plain) | (16'h1 << coded);
  lo          = $urandom_range(60, 0);
  hi          = lo + 15;
  plain_col   = $urandom_range(slot_width(plain) - 1, 0);
  coded_col   = slot_data_bits(coded) + $urandom_range(slot_check_bits(coded) - 1, 0);
  plain_words = '{lo + 2, lo + 6};
  coded_words = '{lo + 4, lo + 10};
  do plain_bit = $urandom_range(slot_width(plain), 0); while (plain_bit == plain_col);

  fuse.clear();
  record = 0;
  foreach (plain_words[i]) begin
    fuse.preload(record, fuse_record(plain, 1'b0, plain_words[i]));
    fuse.preload(record + 1, fuse_record(coded, 1'b0, coded_words[i]));
    record += 2;
  end
  fuse.preload(record, fuse_record(plain, 1'b1, plain_col));
  fuse.preload(record + 1, fuse_record(coded, 1'b1, coded_col));
  rp_por_reload("encoder path with a repaired plain slot");
  tb_check(rp_block.slot[plain].col_valid && rp_block.slot[coded].col_valid &&
           rp_block.slot[plain].word_valid[1] && rp_block.slot[coded].word_valid[1],
           "both slots repaired after the load");

  for (int faulty = 0; faulty < 2; faulty++)
    for (int raw = 0; raw < 2; raw++) begin
      march_cfg_t    c;
      march_model_t  m;
      march_result_t r;
      string         what;
      int            plain_fails[$];
      int            coded_fails[$];
      what = $sformatf("%s arrays, RAW %s", faulty ? "faulty" : "good", raw ? "set" : "clear");
      c    = em_cfg(slots, lo, hi, (raw != 0) ? EM_WALK : (EM_WALK | 5'h03), 1'b1);
      c.port_mode = (faulty != 0) ? SM_PORTM_A_B : SM_PORTM_ELEM;
      m    = new();
      for (int s = 0; s < S; s++) cov_model_repair(m, s, rp_block.slot[s]);
      march_load(m, 1'b1);
      if (faulty) begin
        // repaired column cells and spare words' macro words
        em_add_saf(m, plain, lo + 1, plain_col);
        em_add_saf(m, plain, plain_words[0], 1);
        em_add_saf(m, coded, lo + 5, coded_col);
        em_add_saf(m, coded, coded_words[0], 2);
        // cells in use in both modes: a plain bit, a check bit and the spare
        // column, which holds the top logical bit of slot 6
        em_add_saf(m, plain, lo + 3, plain_bit);
        em_add_saf(m, coded, lo + 7, slot_data_bits(coded) +
                                      ((coded_col == slot_data_bits(coded)) ? 1 : 0));
        em_add_saf(m, coded, lo + 9, slot_width(coded));
        plain_fails = '{lo + 3};
        coded_fails = '{lo + 7, lo + 9};
        if (raw) begin
          plain_fails.push_back(lo + 1);
          plain_fails.push_back(plain_words[0]);
          coded_fails.push_back(lo + 5);
          coded_fails.push_back(coded_words[0]);
        end
      end
      em_repair_mode(c, raw[0]);
      march_execute(c, m, march_default_opts(), r);
      tb_check(m.sessions.size() == 1 && m.sessions[0].members == slots,
               $sformatf("%s: model formed %0d sessions", what, m.sessions.size()));
      tb_check(em_fail_words(m, plain) == em_word_list(plain_fails),
               $sformatf("%s: slot %0d fails at words%s, expected%s", what, plain,
                         em_fail_words(m, plain), em_word_list(plain_fails)));
      tb_check(em_fail_words(m, coded) == em_word_list(coded_fails),
               $sformatf("%s: slot %0d fails at words%s, expected%s", what, coded,
                         em_fail_words(m, coded), em_word_list(coded_fails)));
      tb_check(r.enc_fail == (faulty ? (16'h1 << coded) : 16'h0) &&
               r.slot_fail == (faulty ? slots : 16'h0),
               $sformatf("%s: SLOT_FAIL %04h ECC_ENC_FAIL %04h", what, r.slot_fail, r.enc_fail));
      $display("encoder path with a repaired plain slot, %s: %0d records, SLOT_FAIL %04h ECC_ENC_FAIL %04h",
               what, r.recs_seen, r.slot_fail, r.enc_fail);
    end
  reg_write(SM_REG_REPAIR_MODE, 32'h0);
endtask

// ============================================================================
// Encoder-path March C- on every slot of the table
// ============================================================================
// A passing run, then a stuck check-bit cell in each ECC slot, which the
// walking background writes both ways
task automatic ecc_enc_four_slot();
  bit [15:0] ecc;
  bit [15:0] slots;
  int        lo;
  int        hi;

  ecc   = march_ecc_slots();
  slots = 16'((32'h1 << S) - 1);
  tb_check(ecc != '0, "no ECC slot in this table");
  lo = $urandom_range(40, 0);
  hi = lo + 7;
  for (int faulty = 0; faulty < 2; faulty++) begin
    march_cfg_t    c;
    march_model_t  m;
    march_result_t r;
    fault_t        placed[$];
    int            classes[$];
    c = em_cfg(slots, lo, hi, EM_WALK, 1'b1);
    m = new();
    march_load(m, 1'b1);
    if (faulty) begin
      classes = '{sm_ref_pkg::FC_CHK_SAF};
      em_place(m, ecc, lo, hi, classes, placed);
    end
    em_repair_mode(c, 1'b0);
    march_execute(c, m, march_default_opts(), r);
    if (!faulty) begin
      tb_check(m.pass && r.slot_fail == 0 && r.enc_fail == 0,
               $sformatf("passing run: SLOT_FAIL %04h ECC_ENC_FAIL %04h", r.slot_fail, r.enc_fail));
    end else begin
      tb_check(m.enc_fail == ecc && r.enc_fail == ecc && r.slot_fail == ecc,
               $sformatf("check-bit faults: SLOT_FAIL %04h ECC_ENC_FAIL %04h, model %04h",
                         r.slot_fail, r.enc_fail, m.enc_fail));
      foreach (placed[i]) begin
        bit found;
        found = 1'b0;
        foreach (m.recs[n])
          if (m.recs[n].mem == placed[i].slot && m.recs[n].addr == placed[i].addr &&
              m.recs[n].bit_idx == placed[i].bit_idx)
            found = 1'b1;
        tb_check(found, $sformatf("no record of %s", fault_name(placed[i])));
        $display("encoder path on the table: %s %s", fault_name(placed[i]),
                 found ? "found" : "MISSED");
      end
    end
    $display("encoder path on the table: %s run, %0d operations, %0d records, SLOT_FAIL %04h ECC_ENC_FAIL %04h",
             faulty ? "faulty" : "passing", m.total_ops, r.recs_seen, r.slot_fail, r.enc_fail);
  end
  reg_write(SM_REG_REPAIR_MODE, 32'h0);
endtask

// ============================================================================
// Random encoder-path runs
// ============================================================================
// Issue cycles that a draw takes at least, from the geometry alone. A
// session costs at least what its largest member costs alone, and a
// sequential run has one session per memory. It keeps the scratch model
// off the many draws that are far over the budget.
function automatic longint em_issue_floor(march_cfg_t c);
  bit [31:0] prog[$];
  longint    floor;
  int        loops;
  c.get_program(prog);
  loops = (c.loops == 0) ? 1 : c.loops;
  floor = 0;
  for (int s = 0; s < S; s++) begin
    longint cost;
    int     backgrounds;
    int     top;
    int     window;
    if (!c.enable[s] || c.weight[s] > c.budget) continue;
    backgrounds = 0;
    for (int k = 0; k < SM_BG_KINDS; k++)
      if (c.bgsel[k]) backgrounds += (k == SM_BG_WALK) ? slot_width(s) + 1 : 1;
    top    = (c.addr_hi < slot_words(s) - 1) ? c.addr_hi : slot_words(s) - 1;
    window = (top >= c.addr_lo) ? top - c.addr_lo + 1 : 0;
    cost   = 0;
    foreach (prog[n]) begin
      if (sm_ref_pkg::uc_is_pause(prog[n])) cost += c.pause;
      else if (prog[n][SM_UC_SWEEP_LSB+:2] == SM_SWEEP_COL)
        cost += longint'(window) * sm_ref_pkg::uc_nops(prog[n]);
      else cost += longint'(slot_words(s)) * sm_ref_pkg::uc_nops(prog[n]);
    end
    cost *= longint'(backgrounds) * loops;
    if (c.port_mode == SM_PORTM_A_B && slot_two_port(s) != 0) cost *= 2;
    if (c.parallel) floor = (cost > floor) ? cost : floor;
    else floor += cost;
  end
  return floor;
endfunction

// Verdicts of a draw against the budget and the session rules
localparam int EM_FITS       = 0;
localparam int EM_OVER       = 1;
localparam int EM_NO_SESSION = 2;

// Issue cycles of one random run. A draw over it is cut down rather than
// drawn again, so runs come close to it, and it is half the budget of the
// other random March tests to keep the run time. A program with a row or
// complement sweep gets twice the budget, because one operation of such an
// element takes some 18,700 cycles on the 256-word ECC slot with the
// walking background.
localparam int EM_RAND_ISSUE = 20000;

function automatic bit em_whole_sweeps(march_cfg_t c);
  bit [31:0] prog[$];
  c.get_program(prog);
  foreach (prog[n])
    if (!sm_ref_pkg::uc_is_pause(prog[n]) && prog[n][SM_UC_SWEEP_LSB+:2] != SM_SWEEP_COL)
      return 1'b1;
  return 1'b0;
endfunction

// A draw fits when its issue cycles are within the budget and, with
// ENC_PATH, some session tests an ECC slot. A parallel draw without a row
// sweep must also put an ECC slot and a plain one in a session. A row
// sweep keeps a session to one column fold, and no small plain slot shares
// the fold of the small ECC slot.
function automatic int em_rand_fits(march_cfg_t c, longint max_issue);
  march_model_t scratch;
  longint       total;
  bit           tested;
  bit           mixed;
  bit [15:0]    ecc;
  if (em_whole_sweeps(c)) max_issue *= 2;
  if (em_issue_floor(c) > max_issue) return EM_OVER;
  ecc     = march_ecc_slots();
  scratch = new();
  scratch.run(c);
  total  = 0;
  tested = 1'b0;
  mixed  = 1'b0;
  foreach (scratch.sessions[n]) begin
    bit [15:0] members;
    members = scratch.sessions[n].members;
    total += scratch.sessions[n].issue_cycles;
    if ((members & ecc) != 0) tested = 1'b1;
    if ((members & ecc) != 0 && (members & ~ecc) != 0) mixed = 1'b1;
  end
  if (total > max_issue) return EM_OVER;
  if (c.enc_path && !(tested && (mixed || !c.parallel || scratch.prog_fast_row)))
    return EM_NO_SESSION;
  return EM_FITS;
endfunction

// A draw over the budget has its window cut to 256 words and then halved
// until it fits, which keeps the rest of the draw. Row and complement
// sweeps run over whole arrays whatever the window, so such a draw may
// still be given up.
function automatic bit em_rand_shrink(march_cfg_t c, longint max_issue);
  forever begin
    int verdict;
    verdict = em_rand_fits(c, max_issue);
    if (verdict != EM_OVER) return verdict == EM_FITS;
    if (c.addr_hi == c.addr_lo) return 1'b0;
    if (c.addr_hi - c.addr_lo > 255) c.addr_hi = c.addr_lo + 255;
    else c.addr_hi = c.addr_lo + (c.addr_hi - c.addr_lo) / 2;
  end
endfunction

// Slots a run may enable: every slot, every slot but the 16,384-word slot
// 0, or the slots of 256 words or fewer, whose whole arrays let row and
// complement sweeps fit the budget beside the walking background
function automatic bit [15:0] em_rand_allowed();
  bit [15:0] few_words;
  for (int s = 0; s < S; s++) few_words[s] = slot_words(s) <= 256;
  case ($urandom_range(3, 0))
    0: return 16'hFFFF;
    1:
      if ((few_words & march_ecc_slots()) != 0 && (few_words & ~march_ecc_slots()) != 0)
        return few_words;
      else return 16'hFFFE;
    default: return 16'hFFFE;
  endcase
endfunction

// MATS+ over the run's window, cut to 256 words, with the analyzers, RAW
// set or clear at random
function automatic march_cfg_t em_prime_cfg(march_cfg_t c);
  march_cfg_t prime;
  prime         = em_cfg(c.enable_mask(), c.addr_lo, c.addr_hi, 5'h01, 1'b0);
  prime.algo    = SM_ALGO_MATS;
  prime.raw     = 1'($urandom_range(1, 0));
  prime.bira_en = 1'b1;
  if (prime.addr_hi > prime.addr_lo + 255) prime.addr_hi = prime.addr_lo + 255;
  return prime;
endfunction

// Gives the analyzers verdicts for the encoder-path run to keep, checked
// against the exhaustive search over the model's fails
task automatic em_rand_verdicts(march_cfg_t prime, march_model_t m, int run);
  march_result_t r;
  rr_alloc       alloc[S];
  int            order[S][$];
  bit [15:0]     repairable;
  reg_write(SM_REG_REPAIR_MODE, {30'd0, 1'b1, prime.raw});
  m.fail_vec_en = 1'b1;
  march_execute(prime, m, march_default_opts(), r);
  cov_check_verdicts(m, prime.enable_mask(), prime.raw,
                     $sformatf("random run %0d, %s test with the analyzers", run,
                               prime.raw ? "raw" : "repaired"), alloc, order, repairable);
  m.fail_vec_en = 1'b0;
endtask

// Most stops and fail records of one run. Each stop takes over 200 cycles
// to drain and check, which the run's time limit leaves out, and a stuck
// cell read in every walking pass can give over 10,000 records.
localparam int EM_STOPS_MAX   = 24;
localparam int EM_RECORDS_MAX = 4000;

// STOP_N raised to keep the stops within EM_STOPS_MAX, and LOG_EN and
// STOP_N cleared above EM_RECORDS_MAX fails, from a scratch model given the
// run's contents, repair and faults
function automatic void em_log_cap(march_cfg_t c, march_cfg_t prime, fault_t faults[$]);
  march_model_t scratch;
  longint       fails;
  if (!c.log_en && c.stop_n == 0) return;
  scratch = new();
  for (int s = 0; s < S; s++) cov_model_repair(scratch, s, rp_block.slot[s]);
  cov_model_load(scratch, march_content_seed, faults);
  scratch.run(prime);
  scratch.run(c);
  fails = scratch.total_fails;
  if (fails > EM_RECORDS_MAX) begin
    c.log_en = 1'b0;
    c.stop_n = 0;
  end else if (c.stop_n != 0 && fails > longint'(c.stop_n) * EM_STOPS_MAX) begin
    c.stop_n = int'((fails + EM_STOPS_MAX - 1) / EM_STOPS_MAX);
  end
endfunction

// REPAIRABLE, UNREPAIRABLE and every allocation word
task automatic em_read_verdicts(output bit [31:0] verdicts[2 + 3 * S]);
  reg_read(SM_REG_REPAIRABLE, verdicts[0]);
  reg_read(SM_REG_UNREPAIRABLE, verdicts[1]);
  for (int s = 0; s < S; s++)
    for (int k = 0; k < 3; k++) reg_read(rp_reg(s, 5 + k), verdicts[2 + 3 * s + k]);
endtask

task automatic em_check_verdicts(bit [31:0] kept[2 + 3 * S], string what);
  bit [31:0] seen[2 + 3 * S];
  em_read_verdicts(seen);
  tb_check_eq(seen[0], kept[0], {what, ": REPAIRABLE kept"});
  tb_check_eq(seen[1], kept[1], {what, ": UNREPAIRABLE kept"});
  for (int s = 0; s < S; s++)
    for (int k = 0; k < 3; k++)
      tb_check_eq(seen[2 + 3 * s + k], kept[2 + 3 * s + k],
                  $sformatf("%s: REPAIR[%0d][%0d] kept", what, s, 5 + k));
endtask

// Each run loads a new repair, sets verdicts by a run with the analyzers,
// tries the START of a draw that breaks a rule, then runs the draw. The
// first eight runs fix ENC_PATH, RAW, the break and the repair kind, so
// that every combination is seen whatever the seed, and leave the other
// fields to the draw. Later runs draw them too.
task automatic ecc_enc_rand();
  sm_tb_cfg_pkg::sm_run_cfg   rc;
  sm_tb_cfg_pkg::sm_fault_map fm;
  int                         runs;
  int                         breaks[8] = '{0, 1, 0, 2, 0, 3, 0, 1};
  bit [31:0]                  sweeps;

  if (!$value$plusargs("RUNS=%d", runs)) runs = 8;
  sweeps = march_sweeps;
  if ($value$plusargs("MARCH_SWEEPS=%d", sweeps) && sweeps[2:0] == 0) sweeps = 7;
  rc = new();
  fm = new();
  rc.sweep_mask = sweeps[2:0];
  rc.port_draw  = 1'b1;
  rc.c_source.constraint_mode(0);
  rc.c_log.constraint_mode(0);
  rc.c_stop.constraint_mode(0);
  rc.c_order.constraint_mode(0);
  rc.c_enc.constraint_mode(0);
  rc.c_enc_short.constraint_mode(0);
  fm.check_classes = 1'b1;

  for (int run = 0; run < runs; run++) begin
    march_cfg_t    c;
    march_cfg_t    prime;
    march_model_t  m;
    march_result_t r;
    march_opts_t   o;
    bit [31:0]     verdicts[2 + 3 * S];
    int            tries;
    int            kind;
    bit            drawn;
    string         what;

    o           = march_default_opts();
    o.max_issue = EM_RAND_ISSUE;
    rc.allowed  = em_rand_allowed();
    if (run < 8) begin
      rc.force_enc   = 1;
      rc.force_raw   = run % 2;
      rc.force_break = breaks[run];
    end else begin
      rc.force_enc   = -1;
      rc.force_raw   = -1;
      rc.force_break = -1;
    end
    tries = 0;
    drawn = 1'b0;
    while (!drawn && tries < 200) begin
      tries++;
      if (rc.randomize() == 0) begin
        tb_error("run set-up constraints cannot be met");
        break;
      end
      drawn = em_rand_shrink(rc.ref_cfg, longint'(o.max_issue));
    end
    if (!drawn) begin
      tb_error($sformatf("random run %0d: no draw within the issue budget in %0d tries", run,
                         tries));
      continue;
    end
    c    = rc.ref_cfg;
    what = $sformatf("random run %0d", run);

    // repair, contents and faults
    kind = (run < 8) ? (run / 2) % 4 : $urandom_range(3, 0);
    rand_load_repair(c, kind);
    m = new();
    for (int s = 0; s < S; s++) cov_model_repair(m, s, rp_block.slot[s]);
    march_load(m, 1'b1);
    fm.slots   = c.enable_mask();
    fm.addr_lo = c.addr_lo;
    fm.addr_hi = c.addr_hi;
    if (fm.randomize() == 0) begin
      tb_error("fault-map constraints cannot be met");
      continue;
    end
    foreach (fm.faults[i]) march_fault(m, fm.faults[i]);
    prime = em_prime_cfg(c);
    em_log_cap(c, prime, fm.faults);
    tb_note($sformatf("%s, draw %0d, repair kind %0d, %0d faults: %s", what, tries, kind,
                      fm.faults.size(), c.describe()));

    // verdicts kept by the refused START and by the run
    em_rand_verdicts(prime, m, run);
    em_read_verdicts(verdicts);
    if (rc.refused_draw()) begin
      rand_refused_start(rc, c, run);
      em_check_verdicts(verdicts, {what, ", refused START"});
    end
    em_repair_mode(c, c.raw);
    march_execute(c, m, o, r);
    em_check_verdicts(verdicts, what);
    $display("%s: %s %s port mode %0d, window %0d words, %0d sessions, %0d operations, %0d records, SLOT_FAIL %04h ECC_ENC_FAIL %04h",
             what, c.enc_path ? "encoder path" : "raw path", c.parallel ? "parallel" : "sequential",
             c.port_mode, c.addr_hi - c.addr_lo + 1, m.sessions.size(), m.total_ops,
             m.recs.size(), r.slot_fail, r.enc_fail);
  end
  reg_write(SM_REG_REPAIR_MODE, 32'h0);
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_ecc_march_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ecc_raw_checkbits": ecc_raw_checkbits();
    "ecc_enc_good":      ecc_enc_good();
    "ecc_enc_faulty":    ecc_enc_faulty();
    "ecc_enc_repair":    ecc_enc_repair();
    "ecc_enc_refusals":  ecc_enc_refusals();
    "ecc_enc_bira_kept": ecc_enc_bira_kept();
    "ecc_enc_time":      ecc_enc_time();
    "ecc_enc_plain_repair": ecc_enc_plain_repair();
    "ecc_enc_four_slot": ecc_enc_four_slot();
    "ecc_enc_rand":      ecc_enc_rand();
    default:             found = 1'b0;
  endcase
endtask
