// ============================================================================
// tb_rom.svh : ROM macros, owners and monitors of one node
// ============================================================================
  // A table without a ROM row keeps one tied-off lane at the ports.
  localparam int R = SM_ROM_LANES;

  // ==========================================================================
  // ROM nets
  // ==========================================================================
  wire  [R-1:0]             rom_req;
  wire  [R*SM_ADDR_W-1:0]   rom_addr;
  wire  [R-1:0]             rom_ready;
  wire  [R-1:0]             rom_rvalid;
  wire  [R*SM_DATA_W-1:0]   rom_rdata;
  wire  [R-1:0]             rom_mem_en;
  wire  [R*SM_ADDR_W-1:0]   rom_mem_addr;
  wire  [R*SM_DATA_W-1:0]   rom_mem_rdata;
  wire  [R-1:0]             rom_quiesce_req;
  wire  [R-1:0]             rom_quiesce_mode;
  wire  [R-1:0]             rom_quiesce_ack;

  // ==========================================================================
  // Macro models and owners
  // ==========================================================================
  // The models also register in package arrays indexed by ROM, which both
  // nodes of the two-instance bench write, so tests take the handles below.
  sm_tb_rom_pkg::sm_rom_store       rom_stores[R];
  sm_tb_rom_owner_pkg::sm_rom_owner rom_owners[R];

  if (SM_ROMS == 0) begin : g_no_rom
    assign rom_req         = '0;
    assign rom_addr        = '0;
    assign rom_mem_rdata   = '0;
    assign rom_quiesce_ack = '0;
  end

  for (genvar r = 0; r < SM_ROMS; r++) begin : g_rom
    bit qreq_prev;

    sm_tb_rom #(
        .ROM(r)
    ) u_rom (
        .clk      (clk),
        .mem_en   (rom_mem_en[r]),
        .mem_addr (rom_mem_addr[r*SM_ADDR_W +: SM_ADDR_W]),
        .mem_rdata(rom_mem_rdata[r*SM_DATA_W +: SM_DATA_W])
    );

    sm_tb_rom_owner #(
        .ROM(r)
    ) u_owner (
        .clk             (clk),
        .por_n           (por_n),
        .rst_n           (rst_n),
        .rom_req         (rom_req[r]),
        .rom_addr        (rom_addr[r*SM_ADDR_W +: SM_ADDR_W]),
        .rom_ready       (rom_ready[r]),
        .rom_rvalid      (rom_rvalid[r]),
        .rom_rdata       (rom_rdata[r*SM_DATA_W +: SM_DATA_W]),
        .rom_quiesce_req (rom_quiesce_req[r]),
        .rom_quiesce_mode(rom_quiesce_mode[r]),
        .rom_quiesce_ack (rom_quiesce_ack[r])
    );

    // A rising quiesce request starts a session or pass of the ROM, which
    // the indexed fault classes count from
    always @(posedge clk) begin
      if (rom_quiesce_req[r] === 1'b1 && !qreq_prev && rom_stores[r] != null)
        rom_stores[r].session_start();
      qreq_prev = (rom_quiesce_req[r] === 1'b1);
    end

    initial begin
      @(posedge clk);
      rom_stores[r] = u_rom.store;
      rom_owners[r] = u_owner.h;
      if (rom_stores[r] == null || rom_owners[r] == null)
        tb_error($sformatf("%m ROM %0d models have no handle at the first clk edge", r));
    end
  end

  // ==========================================================================
  // Monitor settings and counts
  // ==========================================================================
  bit          rom_stream_check = 1'b1;  // test reads follow the signature stream
  int          rom_share_n;              // transparent share, 0 leaves it unchecked
  int          rom_share_w;

  int unsigned rom_test_reads[SM_ROM_MAX];       // since the last quiesce rise
  int unsigned rom_test_reads_total[SM_ROM_MAX];
  int unsigned rom_sessions_seen[SM_ROM_MAX];    // quiesce rises
  int unsigned rom_complete_streams[SM_ROM_MAX]; // sessions whose stream was read whole
  longint      rom_last_test_read[SM_ROM_MAX];
  longint      rom_transparent_reads[SM_ROM_MAX][$];

  // Quiesce rises of both kinds, in order, with the token request that
  // followed them
  typedef struct {
    longint    cycle;
    bit [15:0] ram;
    bit [3:0]  roms;
    bit        mode;
    bit [15:0] ram_dropped;
    bit [3:0]  rom_dropped;
    int        tokens;
  } rom_rise_t;

  rom_rise_t   rom_rises[$];

  // Outputs of the run, sampled every cycle
  int unsigned rom_pass_high_cycles;

  function automatic void rom_monitor_clear();
    rom_rises.delete();
    rom_pass_high_cycles = 0;
    for (int r = 0; r < SM_ROM_MAX; r++) begin
      rom_test_reads[r]       = 0;
      rom_test_reads_total[r] = 0;
      rom_sessions_seen[r]    = 0;
      rom_complete_streams[r] = 0;
      rom_transparent_reads[r].delete();
    end
  endfunction

  // Address of read k (from 0) of the stream of ROM r, -1 beyond its end
  function automatic int rom_stream_addr(int r, int unsigned k);
    int n = sm_ref_rom_pkg::rom_words(r);
    if (k < n) return int'(k);
    if (k < 2 * n) return 2 * n - 1 - int'(k);
    return -1;
  endfunction

  // ==========================================================================
  // Test reads at the macro pins
  // ==========================================================================
  // A test read is an enable that matches no functional take of the same
  // cycle at its address. It is allowed only while the request and the
  // acknowledgement of its ROM are both high, that is in test or
  // transparent mode and never after the request has fallen.
  bit [R-1:0]  rom_qreq_prev;
  bit [S-1:0]  ram_qreq_prev;
  bit [R-1:0]  rom_qack_prev;
  bit [S-1:0]  ram_qack_prev;
  bit          rom_pwr_req_prev;

  always @(posedge clk) begin
    bit [15:0] ram_rise;
    bit [3:0]  rom_rise;
    bit [S-1:0] ram_rise_now;
    bit [R-1:0] rom_rise_now;
    bit [S-1:0] ram_fall_now;
    bit [R-1:0] rom_fall_now;
    bit        ram_destructive;
    bit        rom_destructive;

    if (armed && por_n === 1'b1) begin
      for (int r = 0; r < R; r++) begin
        automatic bit func_take;
        automatic bit test_read;
        automatic int addr;
        func_take = rom_req[r] === 1'b1 && rom_ready[r] === 1'b1 &&
                    rom_addr[r*SM_ADDR_W +: SM_ADDR_W] === rom_mem_addr[r*SM_ADDR_W +: SM_ADDR_W];
        test_read = rom_mem_en[r] === 1'b1 && !func_take;
        addr      = int'(rom_mem_addr[r*SM_ADDR_W +: SM_ADDR_W]);
        if (!test_read) continue;
        rom_test_reads_total[r]++;
        if (rom_quiesce_req[r] !== 1'b1 || rom_quiesce_ack[r] !== 1'b1)
          tb_error($sformatf("rom%0d test read of %0d with quiesce request %b, ack %b", r, addr,
                             rom_quiesce_req[r], rom_quiesce_ack[r]));
        if (rom_stream_check) begin
          automatic int expected;
          expected = rom_stream_addr(r, rom_test_reads[r]);
          if (addr != expected)
            tb_error($sformatf("rom%0d test read %0d of the session at %0d, stream gives %0d", r,
                               rom_test_reads[r], addr, expected));
          else if (int'(rom_test_reads[r]) == 2 * sm_ref_rom_pkg::rom_words(r) - 1)
            rom_complete_streams[r]++;
        end
        rom_test_reads[r]++;

        // share of a transparent pass
        if (rom_quiesce_mode[r] === 1'b1) begin
          if (rom_last_test_read[r] == longint'(cycle) - 1)
            tb_error($sformatf("rom%0d transparent test reads in consecutive cycles", r));
          rom_transparent_reads[r].push_back(longint'(cycle));
          if (rom_share_w > 0) begin
            while (rom_transparent_reads[r].size() > 0 &&
                   rom_transparent_reads[r][0] <= longint'(cycle) - longint'(rom_share_w))
              void'(rom_transparent_reads[r].pop_front());
            if (rom_transparent_reads[r].size() > 32'(rom_share_n))
              tb_error($sformatf("rom%0d %0d test reads in %0d cycles, share %0d", r,
                                 rom_transparent_reads[r].size(), rom_share_w, rom_share_n));
          end
        end
        rom_last_test_read[r] = longint'(cycle);
      end

      // quiesce rises of one key-on session belong to one kind
      ram_rise_now    = quiesce_req & ~ram_qreq_prev;
      rom_rise_now    = rom_quiesce_req & ~rom_qreq_prev;
      ram_rise        = 16'(ram_rise_now);
      rom_rise        = 4'(rom_rise_now);
      ram_destructive = 1'b0;
      rom_destructive = 1'b0;
      for (int s = 0; s < S; s++) if (ram_rise[s] && quiesce_mode[s] === 1'b0) ram_destructive = 1;
      for (int r = 0; r < R; r++)
        if (rom_rise[r] && rom_quiesce_mode[r] === 1'b0) rom_destructive = 1;
      if (ram_destructive && rom_destructive)
        tb_error($sformatf("quiesce rises of RAM slots %04h and ROMs %01h together", ram_rise,
                           rom_rise));
      for (int r = 0; r < R; r++)
        if (rom_rise[r]) begin
          rom_sessions_seen[r]++;
          rom_test_reads[r] = 0;
        end

      // session log
      if (ram_rise != '0 || rom_rise != '0) begin
        rom_rise_t entry;
        entry.cycle       = longint'(cycle);
        entry.ram         = ram_rise;
        entry.roms        = rom_rise;
        entry.mode        = (rom_rise != '0) ? |(rom_quiesce_mode & rom_rise_now)
                                             : |(quiesce_mode & ram_rise_now);
        entry.ram_dropped = '0;
        entry.rom_dropped = '0;
        entry.tokens      = -1;
        rom_rises.push_back(entry);
      end
      if (rom_rises.size() > 0) begin
        // a request that falls unacknowledged is a time-out
        ram_fall_now             = ram_qreq_prev & ~quiesce_req & ~ram_qack_prev;
        rom_fall_now             = rom_qreq_prev & ~rom_quiesce_req & ~rom_qack_prev;
        rom_rises[$].ram_dropped |= 16'(ram_fall_now) & rom_rises[$].ram;
        rom_rises[$].rom_dropped |= 4'(rom_fall_now) & rom_rises[$].roms;
        if (pwr_req === 1'b1 && !rom_pwr_req_prev && rom_rises[$].tokens < 0)
          rom_rises[$].tokens = int'(pwr_req_count);
      end
    end

    // outputs
    if (run_pass === 1'b1) rom_pass_high_cycles++;

    rom_qreq_prev    = rom_quiesce_req;
    ram_qreq_prev    = quiesce_req;
    rom_qack_prev    = rom_quiesce_ack;
    ram_qack_prev    = quiesce_ack;
    rom_pwr_req_prev = (pwr_req === 1'b1);
  end


  initial begin
    if (sm_ref_rom_pkg::self_check() != 0) tb_error("ROM reference model fails its self-check");
  end
