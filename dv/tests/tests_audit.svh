// ============================================================================
// tests_audit.svh : resets against ports, ABORT at a run's end
// ============================================================================

// ----------------------------------------------------------------------------
// Pin samples around a reset
// ----------------------------------------------------------------------------
// One sample per clk edge, taken before the edge's own updates, so sample k
// holds the pins of the cycle that edge k ends.
typedef struct {
  bit [15:0] ready;
  bit [15:0] ready_b;
  bit [15:0] req;
  bit [15:0] req_b;
  bit [15:0] we;
  bit [15:0] we_b;
  bit [15:0] en;
  bit [15:0] en_b;
  bit [15:0] addr_ok;
  bit [15:0] addr_ok_b;
  bit [15:0] rvalid;
  bit [15:0] rvalid_b;
  bit        pready_access;     // pready high in an APB access cycle
  bit        pwr_req;
  bit        pwr_rel;
  bit [7:0]  pwr_rel_count;
  bit        pwr_grant;
  bit [15:0] quiesce;
  bit [15:0] ack;
  bit        fuse_rd_req;
  bit [6:0]  fuse_rd_addr;
  bit        fuse_rd_valid;
} rst_sample_t;

function automatic bit [15:0] rst_two_port_slots();
  bit [15:0] slots = '0;
  for (int s = 0; s < S; s++) slots[s] = (slot_two_port(s) != 0);
  return slots;
endfunction

function automatic rst_sample_t rst_take_sample();
  rst_sample_t p;
  bit [15:0]   two_port = rst_two_port_slots();
  p.ready   = func_ready;
  p.ready_b = func_b_ready & two_port;
  p.req     = func_req;
  p.req_b   = func_b_req & two_port;
  p.we      = func_we;
  p.we_b    = func_b_we;
  p.en      = mem_en;
  p.en_b    = mem_b_en;
  for (int s = 0; s < S; s++) begin
    p.addr_ok[s]   = (mem_addr[s*SM_ADDR_W +: SM_ADDR_W] === func_addr[s*SM_ADDR_W +: SM_ADDR_W]);
    p.addr_ok_b[s] = (mem_b_addr[s*SM_ADDR_W +: SM_ADDR_W] ===
                      func_b_addr[s*SM_ADDR_W +: SM_ADDR_W]);
  end
  p.rvalid        = func_rvalid;
  p.rvalid_b      = func_b_rvalid & two_port;
  p.pready_access = (apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 &&
                     apb_bus.pready === 1'b1);
  p.pwr_req       = (pwr_req === 1'b1);
  p.pwr_rel       = (pwr_rel === 1'b1);
  p.pwr_rel_count = pwr_rel_count;
  p.pwr_grant     = (pwr_grant === 1'b1);
  p.quiesce       = quiesce_req;
  p.ack           = quiesce_ack;
  p.fuse_rd_req   = (fuse_rd_req === 1'b1);
  p.fuse_rd_addr  = fuse_rd_addr;
  p.fuse_rd_valid = (fuse_rd_valid === 1'b1);
  return p;
endfunction

// Samples of every edge while recording, index 0 unused
bit          rst_rec_on = 1'b0;
rst_sample_t rst_rec[$];

always @(posedge clk) if (rst_rec_on) rst_rec.push_back(rst_take_sample());

task automatic rst_rec_start();
  rst_rec.delete();
  rst_rec.push_back('{default: '0});
  rst_rec_on = 1'b1;
endtask

// ----------------------------------------------------------------------------
// Known contents for the owners' reads
// ----------------------------------------------------------------------------
// Every word an owner may touch is first written whole, so each read after
// the reset is compared in full by the owner model.
task automatic rst_fill_windows(int words);
  for (int s = 0; s < S; s++) begin
    owner[s].addr_lo = 0;
    owner[s].addr_hi = (slot_words(s) < words ? slot_words(s) : words) - 1;
    for (int a = 0; a <= owner[s].addr_hi; a++) owner[s].push_write(a, random_data(), 9'h1FF);
  end
  owners_drain(4000);
endtask

// ----------------------------------------------------------------------------
// Checks of the release window
// ----------------------------------------------------------------------------
// Edge first ends the first cycle in which a request may be taken. Every
// port is ready from then on and not before, each held request is taken in
// that cycle and reaches its macro, and no read data appears before the
// latency of those first reads.
function automatic void rst_check_first(string what, ref rst_sample_t rise[$], input int first,
                                        input bit [15:0] must_request);
  bit [15:0] two_port = rst_two_port_slots();
  for (int k = 1; k < first; k++) begin
    if (rise[k].ready != 0 || rise[k].ready_b != 0)
      tb_error($sformatf("%s: ready at edge %0d after release, first expected at %0d: A %04h B %04h",
                         what, k, first, rise[k].ready, rise[k].ready_b));
    if (rise[k].en != 0 || rise[k].en_b != 0)
      tb_error($sformatf("%s: macro enabled at edge %0d after release: A %04h B %04h", what, k,
                         rise[k].en, rise[k].en_b));
  end
  for (int k = first; k < first + 12 && k < rise.size(); k++)
    if (rise[k].ready !== 16'hFFFF || rise[k].ready_b !== two_port)
      tb_error($sformatf("%s: not every port ready at edge %0d after release: A %04h B %04h",
                         what, k, rise[k].ready, rise[k].ready_b));

  for (int s = 0; s < S; s++) begin
    rst_sample_t p   = rise[first];
    int          lat = slot_func_lat(s);
    if (must_request[s] && !p.req[s])
      tb_error($sformatf("%s: owner%0d presented no port A request in the first cycle", what, s));
    if (must_request[s] && two_port[s] && !p.req_b[s])
      tb_error($sformatf("%s: owner%0d presented no port B request in the first cycle", what, s));

    // the macro sees each request taken in that cycle
    if (p.req[s] && p.ready[s] && !(p.en[s] && p.addr_ok[s]))
      tb_error($sformatf("%s: slot %0d port A request of the first cycle not at the macro", what,
                         s));
    if (p.req_b[s] && p.ready_b[s] && !(p.en_b[s] && p.addr_ok_b[s]))
      tb_error($sformatf("%s: slot %0d port B request of the first cycle not at the macro", what,
                         s));

    // read data exactly at the latency, none earlier
    for (int k = 1; k < first + lat && k < rise.size(); k++) begin
      if (rise[k].rvalid[s])
        tb_error($sformatf("%s: slot %0d port A rvalid at edge %0d, no read taken before %0d",
                           what, s, k, first));
      if (rise[k].rvalid_b[s])
        tb_error($sformatf("%s: slot %0d port B rvalid at edge %0d, no read taken before %0d",
                           what, s, k, first));
    end
    if (first + lat >= rise.size()) begin
      tb_error($sformatf("%s: recording ended before the first reads returned", what));
    end else begin
      if (p.req[s] && p.ready[s] && !p.we[s] && !rise[first + lat].rvalid[s])
        tb_error($sformatf("%s: slot %0d port A first read got no rvalid %0d cycles later", what,
                           s, lat));
      if (p.req_b[s] && p.ready_b[s] && !p.we_b[s] && !rise[first + lat].rvalid_b[s])
        tb_error($sformatf("%s: slot %0d port B first read got no rvalid %0d cycles later", what,
                           s, lat));
    end
  end
endfunction

// Reads taken in the last ready cycle before a core reset, by functional
// read latency
int rst_last_reads[4];

// A read taken in the last ready cycle returns its valid exactly R_m edges
// later, inside the reset, and no valid follows it. Valids before it belong
// to reads of earlier cycles.
function automatic void rst_check_last(string what, ref rst_sample_t fall[$]);
  bit [15:0] two_port = rst_two_port_slots();
  for (int s = 0; s < S; s++) begin
    int lat = slot_func_lat(s);
    for (int port = 0; port <= two_port[s]; port++) begin
      int    last;
      string name;
      name = port ? "B" : "A";
      last = -1;
      for (int k = 1; k < fall.size(); k++)
        if (port ? fall[k].ready_b[s] : fall[k].ready[s]) last = k;
      if (last < 0) continue;
      if (port ? !(fall[last].req_b[s] && !fall[last].we_b[s])
               : !(fall[last].req[s] && !fall[last].we[s]))
        continue;
      if (last + lat >= fall.size()) begin
        tb_error($sformatf("%s: recording ended before the slot %0d port %s read returned", what,
                           s, name));
        continue;
      end
      rst_last_reads[lat]++;
      for (int k = last + 1; k < fall.size(); k++) begin
        bit valid;
        valid = port ? fall[k].rvalid_b[s] : fall[k].rvalid[s];
        if (k == last + lat && !valid)
          tb_error($sformatf("%s: slot %0d port %s read of the last ready cycle (edge %0d) got no rvalid at edge %0d",
                             what, s, name, last, k));
        if (k > last + lat && valid)
          tb_error($sformatf("%s: slot %0d port %s rvalid at edge %0d, after the read of the last ready cycle returned",
                             what, s, name, k));
      end
    end
  end
endfunction

// ----------------------------------------------------------------------------
// One reset of one kind in a session, traffic at full rate on every port
// ----------------------------------------------------------------------------
// apb_case 0 starts an ID read in the reset, 1 starts a LOOPS write whose
// setup cycle is the first cycle after the logic behind APB leaves reset.
task automatic rst_first_case(reset_kind_e kind, real assert_ns, real release_ns, int hold,
                              int apb_case);
  string       what = $sformatf("%s at %0.1f ns, %0d edges, APB case %0d",
                                kind == RK_POR ? "por_n" : "rst_n", assert_ns, hold, apb_case);
  rst_sample_t fall[$];
  rst_sample_t rise[$];
  bit [31:0]   data;
  bit          err;
  int          first;
  int          block_edge;
  int          apb_edge;
  int          rel_pulses;
  int          rel_edge;
  int          last_read;
  int          first_read;

  tb_note(what);
  rst_fill_windows(32);

  // registers away from their reset values, so that the reset must clear them
  reg_write(SM_REG_TE_SHARE, sm_ref_te_pkg::te_share_word(5, 100));
  reg_write(SM_REG_TE_SLOTS, 32'h0000_0410);
  reg_write(SM_REG_TE_CTRL, 32'h1 << 4);
  reg_write(SM_REG_REPAIR_MODE, 32'h2);
  reg_write(SM_REG_QTIMEOUT, 32'd2000);
  reg_write(SM_REG_WAIT_LIMIT, 32'h0001_0000);
  reset_setup_run();
  for (int s = 0; s < S; s++) begin
    owner[s].addr_hi  = (slot_words(s) < 32 ? slot_words(s) : 32) - 1;
    owner[s].rate_pct = 100;
  end
  reset_wait_session($urandom_range(300, 10));
  tb_check(pwr.held[0] != 0, {what, ": no tokens held before the reset"});

  // assert mid-traffic, release, and make the first accesses
  @(posedge clk);
  #(assert_ns);
  apply_reset_edge(kind, 1'b0);
  rst_rec_start();
  fork
    if (apb_case == 0) begin
      wait_clk(hold - 3);
      apb.read(SM_REG_ID, data, err);
      tb_check(!err && data === SM_ID_VALUE,
               $sformatf("%s: read started in the reset: err %b data 0x%08h", what, err, data));
    end
    begin
      // the run slots' owners rejoin once the reset has ended their test mode
      wait_clk(8);
      owners_traffic('1, 1'b1);
      wait_clk(hold - 8);
      #(release_ns);
      apply_reset_edge(kind, 1'b1);
      fall = rst_rec;
      rst_rec_start();
      if (apb_case == 1) begin
        repeat (kind == RK_POR ? 4 : 2) @(posedge clk);
        apb.write(SM_REG_LOOPS, 32'h0000_0A5A, 4'hF, PROT_PRIV, err);
        tb_check(!err && apb.last_waits == 0,
                 $sformatf("%s: first write after the reset: err %b, %0d wait states", what,
                           err, apb.last_waits));
        apb.read(SM_REG_LOOPS, data, err);
        tb_check(!err && data === 32'h0A5A && apb.last_waits == 1,
                 $sformatf("%s: LOOPS read after the first write: err %b data 0x%08h, %0d waits",
                           what, err, data, apb.last_waits));
      end
    end
  join

  // por_n: the ports come up once the fuse load has ended
  if (kind == RK_POR) begin
    int count = 0;
    while (func_ready === '0 && count < 20000) begin
      @(posedge clk);
      count++;
    end
  end
  wait_clk(16);
  rst_rec_on = 1'b0;
  rise = rst_rec;

  // pins while the reset is applied
  block_edge = (kind == RK_POR) ? 1 : 4;
  rel_pulses = 0;
  rel_edge   = -1;
  for (int k = 1; k < fall.size(); k++) begin
    rst_sample_t p = fall[k];
    if (k >= block_edge && (p.ready != 0 || p.ready_b != 0 || p.en != 0 || p.en_b != 0))
      tb_error($sformatf("%s: port or macro active %0d edges into the reset", what, k));
    if (k > block_edge && p.quiesce != 0)
      tb_error($sformatf("%s: quiesce %04h %0d edges into the reset", what, p.quiesce, k));
    if (k >= block_edge && p.pready_access)
      tb_error($sformatf("%s: pready in an access cycle %0d edges into the reset", what, k));
    if (kind == RK_POR && (p.pwr_req || p.fuse_rd_req))
      tb_error($sformatf("%s: token or fuse request %0d edges into por_n", what, k));
    if (p.pwr_rel) begin
      rel_pulses++;
      rel_edge = k;
    end
  end
  if (kind == RK_CORE) begin
    rst_check_last(what, fall);
    tb_check(rel_pulses == 1, $sformatf("%s: %0d token releases in the reset", what, rel_pulses));
    tb_check(rel_edge >= 0 && rel_edge <= block_edge + 8,
             $sformatf("%s: tokens released at edge %0d of the reset, expected by %0d", what,
                       rel_edge, block_edge + 8));
  end

  // APB: the core flops leave rst_n at the third edge, and por_n two edges
  // after its own release at the second
  apb_edge = (kind == RK_POR) ? 5 : 3;
  for (int k = 1; k <= apb_edge && k < rise.size(); k++)
    if (rise[k].pready_access)
      tb_error($sformatf("%s: pready at edge %0d after release, still in reset", what, k));

  // first cycle in which the functional ports may take a request
  if (kind == RK_CORE) begin
    first = 5;
  end else begin
    first      = -1;
    last_read  = -1;
    first_read = -1;
    for (int k = 1; k < rise.size(); k++) begin
      if (rise[k].fuse_rd_req && first_read < 0) first_read = k;
      if (rise[k].fuse_rd_valid && rise[k].fuse_rd_addr == 7'd127) last_read = k;
      if (first < 0 && (rise[k].ready != 0 || rise[k].ready_b != 0)) first = k;
    end
    tb_check(first_read > 2 && rise[first_read].fuse_rd_addr == 0,
             $sformatf("%s: fuse load began at edge %0d with record %0d", what, first_read,
                       first_read > 0 ? rise[first_read].fuse_rd_addr : 0));
    if (first < 0 || last_read < 0 || first <= last_read) begin
      tb_error($sformatf("%s: ports ready at edge %0d, last fuse record read at %0d", what, first,
                         last_read));
      first = -1;
    end
  end
  if (first > 0) rst_check_first(what, rise, first, ~RESET_RUN_SLOTS);

  tb_check(pwr.held[0] == 0, $sformatf("%s: %0d tokens held after the reset", what, pwr.held[0]));
  tb_check(rise[rise.size() - 1].pwr_req == 1'b0, $sformatf("%s: token request after the reset",
                                                            what));
  owners_traffic('1, 1'b0);
  owners_drain();
  for (int s = 0; s < S; s++) owner[s].rate_pct = 40;
  reg_write(SM_REG_LOOPS, 32'd1);
  check_reset_values($sformatf("after %s", what));
  for (int s = 0; s < S; s++) check_shadow(s);

  // a run started at once works normally
  short_run(16'h0101);
  tb_check(run_pass === 1'b1, $sformatf("%s: run after the reset did not pass", what));
  reg_write(SM_REG_INT_STATUS, 32'hFF);
endtask

task automatic rst_first_access(reset_kind_e kind);
  real phases[4] = '{0.5, 4.0, 7.8, 15.1};
  rst_last_reads = '{default: 0};
  for (int i = 0; i < 4; i++)
    rst_first_case(kind, phases[i], phases[(i + 2) % 4], kind == RK_POR ? 10 + i : 12 + i, i % 2);
  if (kind != RK_CORE) return;
  $display("reads taken in the last ready cycle: %0d at R_m 1, %0d at R_m 2, %0d at R_m 3",
           rst_last_reads[1], rst_last_reads[2], rst_last_reads[3]);
  for (int lat = 1; lat <= 3; lat++)
    tb_check(rst_last_reads[lat] > 0,
             $sformatf("no read taken in the last ready cycle of a slot with R_m %0d", lat));
endtask

// ----------------------------------------------------------------------------
// Token grant around the end of a core reset
// ----------------------------------------------------------------------------
// The grant of a request kept across the reset is placed in the cycle that
// edge grant_edge ends, counted from the release, or from the fall when
// in_reset is set. It must go back in the next cycle.
task automatic rst_grant_case(int grant_edge, bit in_reset);
  string       what = $sformatf("grant at edge %0d %s", grant_edge,
                                in_reset ? "into rst_n" : "after rst_n rises");
  rst_sample_t samples[$];
  int          count;
  int          grants;
  int          rels;
  int          last_req;

  tb_note(what);
  pwr.reserve(pwr.free_tokens);
  set_slots(16'h1000, 3);
  set_window(0, 15);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MATS, 1'b0));
  start_run();
  count = 0;
  while (pwr_req !== 1'b1 && count < 500) begin
    wait_clk(1);
    count++;
  end
  tb_check(pwr_req === 1'b1 && pwr_req_count === 8'd3, {what, ": no request of 3 tokens"});
  wait_clk($urandom_range(6, 2));

  @(posedge clk);
  #(4.0);
  rst_n = 1'b0;
  rst_rec_start();
  if (in_reset) begin
    repeat (grant_edge - 2) @(posedge clk);
    @(negedge clk);
    pwr.unreserve(pwr.reserved);
    wait_clk(14 - grant_edge);
    #(2.0);
    rst_n = 1'b1;
  end else begin
    wait_clk(12);
    #(2.0);
    rst_n = 1'b1;
    rst_rec_start();
    repeat (grant_edge - 2) @(posedge clk);
    @(negedge clk);
    pwr.unreserve(pwr.reserved);
  end
  wait_clk(24);
  rst_rec_on = 1'b0;
  samples = rst_rec;

  grants   = 0;
  rels     = 0;
  last_req = 0;
  for (int k = 1; k < samples.size(); k++) begin
    if (samples[k].pwr_grant) begin
      grants++;
      tb_check(k == grant_edge, $sformatf("%s: the pool granted at edge %0d", what, k));
    end
    if (samples[k].pwr_rel) begin
      rels++;
      tb_check(k == grant_edge + 1 && samples[k].pwr_rel_count == 8'd3,
               $sformatf("%s: release of %0d tokens at edge %0d, expected 3 at %0d", what,
                         samples[k].pwr_rel_count, k, grant_edge + 1));
    end
    if (samples[k].pwr_req) last_req = k;
  end
  tb_check(grants == 1 && rels == 1, $sformatf("%s: %0d grants and %0d releases", what, grants,
                                               rels));
  tb_check(last_req == grant_edge, $sformatf("%s: request last seen at edge %0d", what,
                                             last_req));
  tb_check(pwr.held[0] == 0, $sformatf("%s: %0d tokens held", what, pwr.held[0]));
  check_reset_values({"after ", what});

  short_run(16'h1000);
  tb_check(run_pass === 1'b1, {what, ": run after the reset did not pass"});
endtask

task automatic rst_token_grant();
  int after[4] = '{2, 4, 5, 6};
  rst_grant_case(7, 1'b1);
  foreach (after[i]) rst_grant_case(after[i], 1'b0);
endtask

// ----------------------------------------------------------------------------
// Shortest core reset in a session, test mode asked in the first cycle after
// ----------------------------------------------------------------------------
// The owner of slot 13 keeps its acknowledgement high for a while after the
// reset has dropped the request, so TESTMODE asks for the slot again while
// the acknowledgement is still high, and the new request must wait for it.
task automatic rst_core_short();
  real phases[4] = '{0.5, 5.0, 9.5, 15.0};
  owner[13].ack_hold = 12;
  for (int i = 0; i < 4; i++) begin
    rst_sample_t samples[$];
    bit [31:0]   status;
    int          rise;
    string       what = $sformatf("rst_n for %0d edge at %0.1f ns", 1 + i % 2, phases[i]);

    tb_note(what);
    set_slots(16'h2202);
    set_window(0, 99);
    reg_write(SM_REG_MODE, mode_word(1'b1, SM_ALGO_MARCHC, 1'b0));
    start_run();
    reset_wait_session($urandom_range(100, 10));
    tb_check(quiesce_ack === quiesce_req && quiesce_req === 16'h2202,
             {what, ": session members not acknowledged"});

    @(posedge clk);
    #(phases[i]);
    rst_n = 1'b0;
    rst_rec_start();
    wait_clk(1 + i % 2);
    #(15.6 - phases[i]);
    rst_n = 1'b1;

    // TESTMODE set up in the cycle after the core flops leave reset
    wait_clk(2 - i % 2);
    reg_write(SM_REG_TESTMODE, 32'h100 | 32'd13);
    wait_status_bit(8, 1'b1, 200, {what, ": test mode of slot 13"});
    rst_rec_on = 1'b0;
    samples = rst_rec;

    // slot 13 falls in the reset and rises again only for test mode
    rise = -1;
    for (int k = 1; k < samples.size(); k++) begin
      if (k >= 6 && rise < 0 && samples[k].quiesce[13] && !samples[k - 1].quiesce[13]) rise = k;
      if (k >= 6 && (samples[k].quiesce & ~16'h2000) != 0)
        tb_error($sformatf("%s: quiesce %04h at edge %0d", what, samples[k].quiesce, k));
    end
    tb_check(rise > 6 && !samples[6].quiesce[13],
             $sformatf("%s: quiesce of slot 13 at edge 6 %b, raised again at edge %0d", what,
                       samples[6].quiesce[13], rise));
    if (rise > 6) begin
      bit held_high = 1'b0;
      for (int k = 6; k < rise; k++) held_high |= samples[k].ack[13];
      tb_check(held_high && !samples[rise - 1].ack[13],
               $sformatf("%s: acknowledgement of slot 13 held %b, %b in the cycle before the new request",
                         what, held_high, samples[rise - 1].ack[13]));
    end
    tb_check(func_ready[13] === 1'b0, {what, ": slot 13 ready in test mode"});
    reg_check(SM_REG_QTIMED, 32'h0, {what, ": QTIMED"});
    read_status(status);
    tb_check(!status[SM_ST_BUSY] && !status[SM_ST_DONE],
             $sformatf("%s: STATUS 0x%03h after the reset", what, status));

    reg_write(SM_REG_TESTMODE, 32'd0);
    wait_status_bit(8, 1'b0, 200, {what, ": test mode off"});
    wait_clk(8);
    tb_check(func_ready === 16'hFFFF, $sformatf("%s: ready %04h after test mode", what,
                                                func_ready));
    short_run(16'h2202);
    tb_check(run_pass === 1'b1, {what, ": run after the reset did not pass"});
    reg_write(SM_REG_INT_STATUS, 32'hFF);
  end
  owner[13].ack_hold = 0;
endtask

// ----------------------------------------------------------------------------
// TAP scans across each reset, first scan in the first tck cycle after
// ----------------------------------------------------------------------------
bit rst_tap_hold;

// Shift-DR held with random data until the reset comes
task automatic rst_tap_shift_until_reset();
  while (!rst_tap_hold) begin
    @(negedge tck);
    if (!rst_tap_hold) begin
      jtag_bus.tms <= 1'b0;
      jtag_bus.tdi <= 1'($urandom);
    end
  end
  @(negedge tck);
  jtag_bus.tms <= 1'b1;
endtask

task automatic rst_tap_case(reset_kind_e kind);
  string     what = kind == RK_POR ? "por_n" : kind == RK_CORE ? "rst_n" : "trst_n";
  bit [63:0] captured;
  bit [31:0] id;
  bit        core_reset;
  bit        pending;
  bit        ok;
  int        tck_edges;

  tb_note({"TAP across ", what});
  tap_start();

  // trst_n must keep a CORE_RESET flag that has not been captured yet
  if (kind == RK_TAP) pulse_rst(3);

  // session and APB traffic on the core while the TAP is reset
  if (kind == RK_TAP) begin
    reset_setup_run();
    reset_wait_session($urandom_range(100, 10));
    reset_apb_stop = 1'b0;
    fork
      reset_apb_traffic();
    join_none
  end

  if (kind == RK_CORE) begin
    // the TAP is not reset: an IDCODE scan across rst_n is whole
    fork
      jtag.read_idcode(id);
      begin
        repeat (12) @(posedge tck);
        pulse_rst(4, real'($urandom_range(1400, 100)) / 100.0, 3.0);
      end
    join
    tb_check(id === 32'h1534_D001, $sformatf("IDCODE across rst_n: %08h", id));
  end else begin
    jtag.select(sm_tb_jtag_pkg::IR_BYPASS);
    jtag.move(1'b1);
    jtag.move(1'b0);
    jtag.move(1'b0);
    rst_tap_hold = 1'b0;
    fork
      rst_tap_shift_until_reset();
      begin
        repeat ($urandom_range(20, 5)) @(posedge tck);
        if (kind == RK_TAP) begin
          #(real'($urandom_range(2000, 200)) / 100.0);
          trst_n = 1'b0;
        end else begin
          @(posedge clk);
          #(real'($urandom_range(1400, 100)) / 100.0);
          por_n = 1'b0;
        end
        rst_tap_hold = 1'b1;
      end
    join

    // tdo_en low from the first falling edge in reset
    repeat (3) begin
      @(posedge tck);
      tb_check(tdo_en === 1'b0, $sformatf("tdo_en %b in %s", tdo_en, what));
    end
    if (kind == RK_TAP) begin
      @(posedge tck);
      #(11.0);
      trst_n = 1'b1;
      tck_edges = 1;
    end else begin
      wait_clk(8);
      #(5.0);
      por_n = 1'b1;
      tck_edges = 2;
    end

    // tms stays high to the edge where the TAP leaves reset, and the scan
    // starts at the next one
    repeat (tck_edges) @(posedge tck);
    jtag.forget();
    jtag.scan_dr(64'($urandom), 32, captured);
    tb_check(captured[31:0] === 32'h1534_D001,
             $sformatf("first scan after %s: %08h, expected IDCODE", what, captured[31:0]));
  end

  // CORE_RESET after por_n and rst_n, and kept by trst_n
  jtag.read_status(core_reset, pending);
  tb_check(core_reset && !pending, $sformatf("after %s: CORE_RESET %b PENDING %b", what,
                                             core_reset, pending));
  jtag.clear_core_reset();
  if (kind == RK_POR) wait_fuse_quiet();
  tap_write_ok(SM_REG_BD_ADDR, 32'h0005_0007, {"first TAP post after ", what});
  tap_check(SM_REG_BD_ADDR, 32'h0005_0007, {"TAP read after ", what});

  if (kind == RK_TAP) begin
    reset_apb_stop = 1'b1;
    wait (reset_apb_idle);
    tb_check(reset_apb_reads > 0, "no APB read across trst_n");
    wait_done(100000, ok);
    tb_check(run_pass === 1'b1, "run disturbed by trst_n");
    owners_traffic('1, 1'b0);
    owners_drain();
    for (int s = 0; s < S; s++) check_shadow(s);
    reg_write(SM_REG_INT_STATUS, 32'hFF);
    reg_write(SM_REG_INT_EN, 32'h0);
  end
  reg_write(SM_REG_BD_ADDR, 32'h0);
  reg_write(SM_REG_LOOPS, 32'd1);
endtask

// trst_n in the fuse load after a power-on reset: the load reads every
// record once, in order, and a TAP scan starts in the first cycle after
task automatic rst_tap_fuse_load();
  bit [63:0] captured;
  int        last;
  int        reads_before;

  tb_note("trst_n in the fuse load");
  rp_por(4);
  rp_wait_reads($urandom_range(60, 10));
  @(posedge tck);
  #(7.0);
  trst_n       = 1'b0;
  reads_before = fuse.reads;
  repeat (3) @(posedge tck);
  tb_check(fuse.reads > reads_before, "fuse load stopped by trst_n");
  #(11.0);
  trst_n = 1'b1;
  @(posedge tck);
  jtag.forget();
  jtag.scan_dr(64'($urandom), 32, captured);
  tb_check(captured[31:0] === 32'h1534_D001,
           $sformatf("first scan after trst_n in the fuse load: %08h", captured[31:0]));

  rp_wait_reads(SM_FUSE_RECORDS);
  wait_fuse_quiet();
  tb_check(fuse.reads == SM_FUSE_RECORDS,
           $sformatf("%0d fuse reads with trst_n in the load", fuse.reads));
  last = -1;
  foreach (fuse.read_addrs[n]) begin
    if (fuse.read_addrs[n] != last + 1) begin
      tb_error($sformatf("fuse read %0d of record %0d after record %0d", n, fuse.read_addrs[n],
                         last));
      break;
    end
    last = fuse.read_addrs[n];
  end
  reg_check(SM_REG_REPAIR_STATUS, 32'h2, "REPAIR_STATUS after the load", 32'h3);
  jtag.clear_core_reset();
endtask

task automatic rst_tap_first_scan();
  rst_tap_case(RK_TAP);
  rst_tap_case(RK_CORE);
  rst_tap_case(RK_POR);
  rst_tap_case(RK_TAP);
  rst_tap_fuse_load();
endtask

// ----------------------------------------------------------------------------
// ABORT in the last cycles of a run
// ----------------------------------------------------------------------------
// An ABORT taken while BUSY is still set ends the run with DONE and ABORTED.
// One taken after DONE has no effect.
longint audit_done_cycle;
bit     audit_done_prev;

always @(posedge clk) begin
  if (run_done === 1'b1 && !audit_done_prev) audit_done_cycle = longint'(cycle);
  audit_done_prev = (run_done === 1'b1);
end

task automatic audit_abort_at_end();
  longint    start;
  longint    length;
  longint    abort_cycle;
  bit [31:0] status;
  bit        ok;
  int        lost;

  set_slots(16'h1000);
  set_window(0, 15);
  reg_write(SM_REG_MODE, mode_word(1'b0, SM_ALGO_MATS, 1'b0));
  start_run();
  start = longint'(cycle);
  wait_done(20000, ok);
  wait_clk(1);
  length = audit_done_cycle - start;
  tb_note($sformatf("run of %0d cycles from the START write to run_done", length));

  lost = 0;
  for (longint offset = length - 16; offset <= length + 2; offset++) begin
    start_run();
    start = longint'(cycle);
    while (longint'(cycle) < start + offset - 2) @(posedge clk);
    reg_write(SM_REG_CTRL, 32'h1 << SM_CMD_ABORT);
    abort_cycle = longint'(cycle);
    wait_done(20000, ok);
    wait_clk(2);
    read_status(status);
    if (!status[SM_ST_ABORTED] && audit_done_cycle > abort_cycle) begin
      lost++;
      tb_error($sformatf("ABORT written %0d cycles after START, before run_done rose %0d cycles later: STATUS 0x%03h",
                         abort_cycle - start, audit_done_cycle - abort_cycle, status));
    end
    if (status[SM_ST_ABORTED] && status[SM_ST_PASS])
      tb_error($sformatf("STATUS 0x%03h: PASS with ABORTED", status));
  end
  tb_note($sformatf("%0d ABORT writes lost at the end of a run", lost));
endtask

// ----------------------------------------------------------------------------
// Dispatcher
// ----------------------------------------------------------------------------
task automatic run_audit_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "rst_core_first_access": rst_first_access(RK_CORE);
    "rst_por_first_access":  rst_first_access(RK_POR);
    "rst_token_grant":       rst_token_grant();
    "rst_core_short":        rst_core_short();
    "rst_tap_first_scan":    rst_tap_first_scan();
    "audit_abort_at_end":    audit_abort_at_end();
    default:                 found = 1'b0;
  endcase
endtask
