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

// Whole arrays, except the 16,384-word slot 0. Its walking run takes about
// 12 million cycles, far past the run time-out, and encoder faults do not
// depend on the address, so it keeps a window of 256 words. A 4,096-word
// run takes most of a time-out alone, so +ENC_TIME_SLOTS=<hex> selects the
// slots of one run, and the joint session goes with slot 0.
task automatic ecc_enc_time();
  bit [15:0] selected;
  if (!$value$plusargs("ENC_TIME_SLOTS=%h", selected)) selected = march_ecc_slots();
  for (int n = 0; n < S; n++) begin
    if (sm_cfg_ecc(n) == 0 || !selected[n]) continue;
    if (slot_words(n) > 4096)
      em_time_run($sformatf("slot%0d window", n), 16'h1 << n, 1000, 1255);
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
    "ecc_enc_rand":      march_ucode_rand(1'b1, 1'b0, 1'b1);
    default:             found = 1'b0;
  endcase
endtask
