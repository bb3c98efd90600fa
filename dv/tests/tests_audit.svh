// ============================================================================
// tests_audit.svh : first access after each reset alone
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
  p.fuse_rd_req   = (fuse_rd_req === 1'b1);
  p.fuse_rd_addr  = fuse_rd_addr;
  p.fuse_rd_valid = (fuse_rd_valid === 1'b1);
  return p;
endfunction

// Samples of every edge while recording, index 0 unused
bit          rst_rec_on;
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
    int          lat = slot_rd_lat(s);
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
  for (int i = 0; i < 4; i++)
    rst_first_case(kind, phases[i], phases[(i + 2) % 4], kind == RK_POR ? 10 + i : 12 + i, i % 2);
endtask

// ----------------------------------------------------------------------------
// Dispatcher
// ----------------------------------------------------------------------------
task automatic run_audit_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "rst_core_first_access": rst_first_access(RK_CORE);
    "rst_por_first_access":  rst_first_access(RK_POR);
    default:                 found = 1'b0;
  endcase
endtask
