// ============================================================================
// bira_lane.sv : one analyzer, its driver and its scoreboard
// ============================================================================
`timescale 1ns/1ps

module bira_lane
  import sm_tb_pkg::*;
  import sm_ref_repair_pkg::*;
#(
    parameter int SLOT = 0
) (
    input logic clk
);
  localparam int WIDTH = sm_cfg_width(SLOT);
  localparam int WORDS = sm_cfg_words(SLOT);

  // ==========================================================================
  // Analyzer ports
  // ==========================================================================
  logic                                rst_n;
  logic                                enable;
  logic                                raw;
  logic                                clear;
  logic [SM_SPARE_WORDS-1:0]           prior_word_valid;
  logic [SM_SPARE_WORDS*SM_ADDR_W-1:0] prior_word_addr;
  logic                                prior_col_valid;
  logic [SM_BIT_W-1:0]                 prior_col_bit;
  logic                                fail_valid;
  logic [SM_ADDR_W-1:0]                fail_addr;
  logic [SM_PHYS_W-1:0]                fail_vec;
  wire                                 feasible;
  wire                                 col_valid;
  wire  [SM_BIT_W-1:0]                 col_bit;
  wire  [SM_SPARE_WORDS-1:0]           word_valid;
  wire  [SM_SPARE_WORDS*SM_ADDR_W-1:0] word_addr;

`ifdef SM_BIRA_DUT
  localparam bit HAVE_DUT = 1'b1;

  sm_bira #(
      .SLOT(SLOT)
  ) u_bira (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .enable          (enable),
      .raw             (raw),
      .fail_valid      (fail_valid),
      .fail_addr       (fail_addr),
      .fail_vec        (fail_vec),
      .prior_word_valid(prior_word_valid),
      .prior_word_addr (prior_word_addr),
      .prior_col_valid (prior_col_valid),
      .prior_col_bit   (prior_col_bit),
      .feasible        (feasible),
      .col_valid       (col_valid),
      .col_bit         (col_bit),
      .word_valid      (word_valid),
      .word_addr       (word_addr)
  );
`else
  // Built without the analyzer: every comparison fails
  localparam bit HAVE_DUT = 1'b0;

  assign feasible   = 1'bx;
  assign col_valid  = 1'bx;
  assign col_bit    = 'x;
  assign word_valid = 'x;
  assign word_addr  = 'x;
`endif

  // ==========================================================================
  // Figures
  // ==========================================================================
  int    maps;
  int    unsound;
  int    agree;
  int    misses;
  int    errors;
  int    cases;
  int    repairable;
  int    with_column;
  longint fail_count;
  bit    done;
  int    unsound_print_limit = 100;

  initial begin
    rst_n            = 1'b0;
    enable           = 1'b0;
    raw              = 1'b0;
    clear            = 1'b0;
    prior_word_valid = '0;
    prior_word_addr  = '0;
    prior_col_valid  = 1'b0;
    prior_col_bit    = '0;
    fail_valid       = 1'b0;
    fail_addr        = '0;
    fail_vec         = '0;
  end

  // ==========================================================================
  // Driving
  // ==========================================================================
  task automatic reset_unit();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic set_prior(rr_prior prior);
    for (int k = 0; k < SM_SPARE_WORDS; k++) begin
      prior_word_valid[k]                       = prior.word_valid[k];
      prior_word_addr[k*SM_ADDR_W +: SM_ADDR_W] = SM_ADDR_W'(prior.word_addr[k]);
    end
    prior_col_valid = prior.col_valid;
    prior_col_bit   = SM_BIT_W'(prior.col_bit);
  endtask

  // Prior repair and clear pulse, then the fails one per cycle, gaps
  // optional, then four idle cycles before the outputs count
  task automatic run_stream(rr_prior prior, bit raw_mode, const ref rr_fail_t fails[$],
                            input int gap_pct = 0, input bit en = 1'b1);
    @(negedge clk);
    set_prior(prior);
    raw     = raw_mode;
    enable = en;
    clear   = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    foreach (fails[i]) begin
      fail_valid = 1'b1;
      fail_addr  = SM_ADDR_W'(fails[i].addr);
      fail_vec   = fails[i].vec;
      raw        = fails[i].raw;
      @(negedge clk);
      if (gap_pct > 0 && $urandom_range(99, 0) < gap_pct) begin
        fail_valid = 1'b0;
        fail_addr  = SM_ADDR_W'($urandom_range(WORDS - 1, 0));
        fail_vec   = '1;
        @(negedge clk);
      end
    end
    fail_valid = 1'b0;
    fail_addr  = '0;
    fail_vec   = '0;
    repeat (4) @(negedge clk);
    fail_count += fails.size();
  endtask

  function automatic rr_alloc read_outputs(output string bad);
    rr_alloc a;
    a   = new();
    bad = "";
    if ($isunknown({feasible, col_valid, col_bit, word_valid, word_addr})) begin
      bad = "outputs unknown";
      return a;
    end
    a.feasible  = feasible;
    a.col_valid = col_valid;
    a.col_bit   = int'(col_bit);
    for (int k = 0; k < SM_SPARE_WORDS; k++) begin
      if (word_valid[k]) a.words.push_back(int'(word_addr[k*SM_ADDR_W +: SM_ADDR_W]));
      else if (k + 1 < SM_SPARE_WORDS && word_valid[k+1]) bad = "new words not packed from 0";
    end
    if (!a.feasible && (a.col_valid || a.words.size() != 0))
      bad = "allocation shown without a feasible verdict";
    return a;
  endfunction

  // ==========================================================================
  // Scoring
  // ==========================================================================
  // Unsound: called repairable with no feasible candidate, or with an
  // allocation that leaves a fail uncovered. Miss: any other difference.
  task automatic score(string what, rr_prior prior, const ref rr_fail_t fails[$],
                       input bit is_map = 1'b1);
    rr_alloc expected;
    rr_alloc seen;
    string   bad;
    string   unsafe;

    expected = repair_search(WIDTH, prior, fails);
    seen     = read_outputs(bad);
    if (bad == "") unsafe = check_alloc(WIDTH, prior, fails, seen, fails_all_raw(fails, prior));
    else unsafe = "";
    if (bad == "" && seen.feasible && !expected.feasible) unsafe = "no candidate is feasible";

    if (is_map) maps++;
    else cases++;
    if (expected.feasible) repairable++;
    if (expected.feasible && expected.col_valid) with_column++;

    if (bad != "" || unsafe != "") begin
      if (is_map) unsound++;
      errors++;
      if (!is_map || unsound <= unsound_print_limit)
        $display("FAIL bira slot %0d %s: %s%s, expected %s, seen %s", SLOT, what, bad, unsafe,
                 expected.describe(), seen.describe());
    end else if (!seen.same(expected)) begin
      if (is_map) misses++;
      else errors++;
      $display("%s bira slot %0d %s: expected %s, seen %s", is_map ? "MISS" : "FAIL", SLOT, what,
                 expected.describe(), seen.describe());
    end else if (is_map) agree++;
  endtask

  // ==========================================================================
  // Random maps
  // ==========================================================================
  task automatic run_maps(int count, int gap_pct);
    rr_fail_t fails[$];
    for (int n = 0; n < count; n++) begin
      rr_map m;
      m = random_map(SLOT);
      march_cminus_fails(m, fails);
      run_stream(m.prior, m.raw, fails, ($urandom_range(9, 0) == 0) ? gap_pct : 0);
      score($sformatf("map %0d, %s, %0d fails", n, m.describe(), fails.size()), m.prior, fails);
    end
  endtask

  function automatic real agree_pct();
    if (maps == 0) return 0.0;
    return 100.0 * real'(agree) / real'(maps);
  endfunction

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  function automatic rr_fail_t mk_fail(int addr, pvec_t vec, bit raw_mode = 1'b1);
    rr_fail_t f;
    f.addr = addr % WORDS;
    f.vec  = vec;
    f.raw  = raw_mode;
    return f;
  endfunction

  function automatic pvec_t onebit(int b);
    pvec_t v = '0;
    v[b] = 1'b1;
    return v;
  endfunction

  // Six words failing at six different bits leave five outside any one
  // column, so no candidate fits in four spare words
  task automatic case_unrepairable();
    rr_prior  prior = new();
    rr_fail_t fails[$];
    for (int i = 0; i < 6; i++) fails.push_back(mk_fail(3 * i + 1, onebit(i % WIDTH)));
    if (WIDTH >= 6) begin
      run_stream(prior, 1'b1, fails);
      score("six words at six bits", prior, fails, 1'b0);
    end

    // five words at one bit in a repaired test, where no new column is allowed
    fails.delete();
    for (int i = 0; i < 5; i++) fails.push_back(mk_fail(7 * i + 2, onebit(WIDTH - 1), 1'b0));
    run_stream(prior, 1'b0, fails);
    score("five words at one bit, repaired test", prior, fails, 1'b0);

    // five whole words: column cannot help
    fails.delete();
    for (int i = 0; i < 5; i++) fails.push_back(mk_fail(5 * i, slot_phys_mask(SLOT)));
    run_stream(prior, 1'b1, fails);
    score("five whole words", prior, fails, 1'b0);
  endtask

  task automatic case_spare_col_raw();
    rr_prior  prior = new();
    rr_fail_t fails[$];

    // spare column alone stays unused, so its fails need nothing
    for (int i = 0; i < 8; i++) fails.push_back(mk_fail(11 * i, onebit(WIDTH)));
    run_stream(prior, 1'b1, fails);
    score("spare column fails alone", prior, fails, 1'b0);

    // a data column then makes the spare column live: its words need spares
    fails.delete();
    fails.push_back(mk_fail(66, onebit(WIDTH)));
    fails.push_back(mk_fail(77, onebit(WIDTH)));
    for (int i = 0; i < 6; i++) fails.push_back(mk_fail(11 * i + 3, onebit(WIDTH / 2)));
    run_stream(prior, 1'b1, fails);
    score("spare column at two words with a data column", prior, fails, 1'b0);

    // spare column and data bit in one word
    fails.delete();
    fails.push_back(mk_fail(9, onebit(WIDTH) | onebit(0)));
    run_stream(prior, 1'b1, fails);
    score("spare and data bit in one word", prior, fails, 1'b0);
  endtask

  task automatic case_prior_repair();
    rr_prior  prior = new();
    rr_fail_t fails[$];
    int       c0 = WIDTH > 2 ? 2 : 0;

    prior.word_valid[0] = 1'b1;
    prior.word_addr[0]  = 4 % WORDS;
    prior.word_valid[2] = 1'b1;
    prior.word_addr[2]  = 40 % WORDS;
    prior.col_valid     = 1'b1;
    prior.col_bit       = c0;

    // the repaired column's bit is ignored in every word
    for (int i = 0; i < 10; i++) fails.push_back(mk_fail(13 * i + 1, onebit(c0)));
    run_stream(prior, 1'b1, fails);
    score("fails at the prior column", prior, fails, 1'b0);

    // the spare column is live: its fails use the two words left
    fails.push_back(mk_fail(21, onebit(WIDTH)));
    fails.push_back(mk_fail(22, onebit(WIDTH)));
    run_stream(prior, 1'b1, fails);
    score("live spare column with two spares left", prior, fails, 1'b0);

    fails.push_back(mk_fail(23, onebit(WIDTH)));
    run_stream(prior, 1'b1, fails);
    score("three words with two spares left", prior, fails, 1'b0);

    // repaired test with the column in use
    fails.delete();
    fails.push_back(mk_fail(30, onebit(WIDTH - 1), 1'b0));
    run_stream(prior, 1'b0, fails);
    score("repaired test with prior column", prior, fails, 1'b0);

    // all four words used and the column free: only a new column helps
    prior = new();
    for (int k = 0; k < SM_SPARE_WORDS; k++) begin
      prior.word_valid[k] = 1'b1;
      prior.word_addr[k]  = (50 + k) % WORDS;
    end
    fails.delete();
    fails.push_back(mk_fail(1, onebit(1)));
    fails.push_back(mk_fail(2, onebit(1)));
    run_stream(prior, 1'b1, fails);
    score("no spare word left, one column", prior, fails, 1'b0);

    fails.push_back(mk_fail(3, onebit(0)));
    run_stream(prior, 1'b1, fails);
    score("no spare word left, two columns", prior, fails, 1'b0);
  endtask

  task automatic case_prior_word_ignored();
    rr_prior  prior = new();
    rr_fail_t fails[$];
    prior.word_valid[1] = 1'b1;
    prior.word_addr[1]  = 17 % WORDS;
    prior.word_valid[3] = 1'b1;
    prior.word_addr[3]  = 18 % WORDS;

    // whole-word fails at the spare-word addresses, repeated
    for (int r = 0; r < 5; r++) begin
      fails.push_back(mk_fail(17, slot_phys_mask(SLOT)));
      fails.push_back(mk_fail(18, slot_phys_mask(SLOT)));
    end
    run_stream(prior, 1'b1, fails);
    score("fails at replaced words only", prior, fails, 1'b0);

    // two more words fit in the two entries left
    fails.push_back(mk_fail(100, onebit(0) | onebit(WIDTH - 1)));
    fails.push_back(mk_fail(101, slot_phys_mask(SLOT)));
    run_stream(prior, 1'b1, fails);
    score("two new words beside replaced words", prior, fails, 1'b0);
  endtask

  // Tie of two columns of equal cost: the lower bit wins
  task automatic case_ties();
    rr_prior  prior = new();
    rr_fail_t fails[$];
    int       hi = WIDTH - 1;
    for (int i = 0; i < 3; i++) fails.push_back(mk_fail(2 * i, onebit(hi)));
    for (int i = 0; i < 3; i++) fails.push_back(mk_fail(2 * i + 1, onebit(1)));
    run_stream(prior, 1'b1, fails);
    score("two columns of equal cost", prior, fails, 1'b0);

    // four words at four bits: four words cost as much as a column and three
    fails.delete();
    for (int i = 0; i < 4; i++) fails.push_back(mk_fail(i + 60, onebit(i)));
    run_stream(prior, 1'b1, fails);
    score("no column before a column of equal cost", prior, fails, 1'b0);
  endtask

  // Fails offered with BIRA_EN low are not taken. Then clear after an
  // unrepairable map, and the core reset.
  task automatic case_enable_clear();
    rr_prior  prior = new();
    rr_fail_t fails[$];
    rr_fail_t none[$];
    for (int i = 0; i < 6; i++) fails.push_back(mk_fail(3 * i, slot_phys_mask(SLOT)));
    run_stream(prior, 1'b1, fails, 0, 1'b0);
    score("fails with the analyzer disabled", prior, none, 1'b0);

    run_stream(prior, 1'b1, fails);
    score("unrepairable before clear", prior, fails, 1'b0);
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    repeat (4) @(negedge clk);
    score("after clear", prior, none, 1'b0);

    run_stream(prior, 1'b1, fails);
    reset_unit();
    score("after the core reset", prior, none, 1'b0);
  endtask

  // One fail from a repaired test rules out a new column for the rest of
  // the analysis. Fails without a bit set are not taken at all.
  task automatic case_mixed_raw();
    rr_prior  prior = new();
    rr_fail_t fails[$];
    for (int i = 0; i < 5; i++) fails.push_back(mk_fail(4 * i + 1, onebit(2)));
    run_stream(prior, 1'b1, fails);
    score("five words at one bit, raw", prior, fails, 1'b0);

    fails.push_back(mk_fail(40, onebit(2), 1'b0));
    run_stream(prior, 1'b1, fails);
    score("then one fail from a repaired test", prior, fails, 1'b0);

    fails.delete();
    for (int i = 0; i < 5; i++) fails.push_back(mk_fail(4 * i + 1, onebit(2)));
    for (int i = 0; i < 6; i++) fails.push_back(mk_fail(50 + i, '0, 1'b0));
    run_stream(prior, 1'b1, fails);
    score("empty fails from a repaired test", prior, fails, 1'b0);
  endtask

  task automatic run_directed();
    case_unrepairable();
    case_spare_col_raw();
    case_prior_repair();
    case_prior_word_ignored();
    case_ties();
    case_mixed_raw();
    case_enable_clear();
  endtask

endmodule
