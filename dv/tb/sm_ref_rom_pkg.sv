// ============================================================================
// sm_ref_rom_pkg.sv : ROM read streams and CRC signature model
// ============================================================================
package sm_ref_rom_pkg;

`include "sm_defs.vh"
`include "sm_config.vh"

  typedef bit [SM_DATA_W-1:0] rom_word_t;
  typedef bit [31:0]          rom_sig_t;

  // Written out from the interface text, not taken from the include files
  localparam rom_sig_t ROM_SIG_INIT = 32'hFFFF_FFFF;
  localparam rom_sig_t ROM_CRC_POLY = 32'h04C1_1DB7;

  // ==========================================================================
  // Geometry
  // ==========================================================================
  function automatic int rom_count();
    return SM_CFG_ROMS;
  endfunction

  function automatic int rom_words(int rom);
    return sm_cfg_rom_words(rom);
  endfunction

  function automatic int rom_width(int rom);
    return sm_cfg_rom_width(rom);
  endfunction

  function automatic int rom_rd_lat(int rom);
    return sm_cfg_rom_rd_lat(rom);
  endfunction

  function automatic rom_word_t rom_data_mask(int rom);
    rom_word_t mask = '0;
    for (int i = 0; i < rom_width(rom); i++) mask[i] = 1'b1;
    return mask;
  endfunction

  // ==========================================================================
  // Signature
  // ==========================================================================
  // Bit-serial, bit 0 of the word first
  function automatic rom_sig_t crc_word(rom_sig_t sig, rom_word_t data, int width);
    for (int i = 0; i < width; i++) begin
      bit feedback = sig[31] ^ data[i];
      sig = sig << 1;
      if (feedback) sig ^= ROM_CRC_POLY;
    end
    return sig;
  endfunction

  function automatic rom_sig_t stream_signature(const ref rom_word_t words[], const ref int stream[$],
                                                input int width);
    rom_sig_t sig = ROM_SIG_INIT;
    foreach (stream[i]) sig = crc_word(sig, words[stream[i]], width);
    return sig;
  endfunction

  // ==========================================================================
  // Read streams
  // ==========================================================================
  // Bus addresses of the signature program over a sweep of length sweep
  function automatic void sweep_addresses(int sweep, ref int addrs[$]);
    addrs.delete();
    for (int a = 0; a < sweep; a++) addrs.push_back(a);
    for (int a = sweep - 1; a >= 0; a--) addrs.push_back(a);
  endfunction

  // Words a ROM of `words` reads in a session of that sweep length
  function automatic void session_stream(int words, int sweep, ref int stream[$]);
    int addrs[$];
    sweep_addresses(sweep, addrs);
    stream.delete();
    foreach (addrs[i]) if (addrs[i] < words) stream.push_back(addrs[i]);
  endfunction

  // Words an in-field ROM pass reads
  function automatic void pass_stream(int words, ref int stream[$]);
    session_stream(words, words, stream);
  endfunction

  // Expected value of a ROM image, as software computes it
  function automatic rom_sig_t image_signature(const ref rom_word_t words[], input int width);
    int stream[$];
    pass_stream(words.size(), stream);
    return stream_signature(words, stream, width);
  endfunction

  // ==========================================================================
  // Independent form for whole bytes
  // ==========================================================================
  // The CRC-32 register of zlib, right-shifting over bytes, before its final
  // inversion. Bit-reversed, it equals S for widths that are whole bytes.
  function automatic rom_sig_t zlib_step(rom_sig_t register, bit [7:0] data);
    register ^= {24'h0, data};
    for (int k = 0; k < 8; k++) register = register[0] ? (register >> 1) ^ 32'hEDB8_8320 : register >> 1;
    return register;
  endfunction

  function automatic rom_sig_t bit_reverse(rom_sig_t value);
    rom_sig_t reversed;
    for (int i = 0; i < 32; i++) reversed[i] = value[31-i];
    return reversed;
  endfunction

  // ==========================================================================
  // Self-check
  // ==========================================================================
  // The worked example of the signature section and the ROM tables
  function automatic int self_check();
    int        errors = 0;
    rom_word_t words[] = new[3];
    int        stream[$];
    int        order[6] = '{0, 1, 2, 2, 1, 0};
    rom_sig_t  after[6] = '{32'hA8E2_82D1, 32'hD49B_9C42, 32'h10BB_823C, 32'h7E2B_1A79,
                            32'h161E_3219, 32'hAE4F_B2A7};
    rom_sig_t  sig = ROM_SIG_INIT;
    int        widths[4] = '{8, 24, 40, 72};

    words[0] = 'hA5;
    words[1] = 'h3C;
    words[2] = 'h0F;
    pass_stream(3, stream);
    if (stream.size() != 6) begin
      errors++;
      $display("FAIL ROM model: a pass of 3 words reads %0d words", stream.size());
    end
    foreach (order[i]) begin
      if (i < stream.size() && stream[i] != order[i]) begin
        errors++;
        $display("FAIL ROM model: read %0d of the example is word %0d, expected %0d", i + 1,
                 stream[i], order[i]);
      end
      sig = crc_word(sig, words[order[i]], 8);
      if (sig != after[i]) begin
        errors++;
        $display("FAIL ROM model: S after read %0d is 0x%08h, expected 0x%08h", i + 1, sig,
                 after[i]);
      end
    end
    if (image_signature(words, 8) != 32'hAE4F_B2A7) begin
      errors++;
      $display("FAIL ROM model: example signature 0x%08h, expected 0xAE4FB2A7",
               image_signature(words, 8));
    end

    // Against the byte form, on a fixed pseudo-random stream of each width
    foreach (widths[w]) begin
      rom_sig_t    serial = ROM_SIG_INIT;
      rom_sig_t    register = 32'hFFFF_FFFF;
      int unsigned state = 32'h1234_5678 + w;
      for (int n = 0; n < 64; n++) begin
        rom_word_t word = '0;
        for (int k = 0; k < SM_DATA_W; k += 8) begin
          state = state * 1664525 + 1013904223;
          word  = (word << 8) | rom_word_t'(state[31:24]);
        end
        serial = crc_word(serial, word, widths[w]);
        for (int k = 0; k < widths[w]; k += 8) register = zlib_step(register, word[k+:8]);
      end
      if (serial != bit_reverse(register)) begin
        errors++;
        $display("FAIL ROM model: width %0d gives 0x%08h, the byte form 0x%08h", widths[w],
                 serial, bit_reverse(register));
      end
    end

    // A longer sweep reads only the words below the count
    session_stream(3, 5, stream);
    if (stream.size() != 6 || stream[2] != 2 || stream[3] != 2) begin
      errors++;
      $display("FAIL ROM model: a sweep of 5 over 3 words reads %p", stream);
    end

    // ROM table of the interface, where the four-slot tables but one share
    // the four-slot ROM row
`ifdef SM_CONFIG_NOROM
    if (rom_count() != 0) begin
      errors++;
      $display("FAIL ROM model: the table without ROM rows has %0d", rom_count());
    end
`else
    if (SM_SLOTS == 4) begin
      if (rom_count() != 1 || rom_words(0) != 300 || rom_width(0) != 40 || rom_rd_lat(0) != 1) begin
        errors++;
        $display("FAIL ROM model: four-slot ROM table differs from the interface");
      end
    end else if (rom_count() != 3 ||
        rom_words(0) != 16384 || rom_width(0) != 72 || rom_rd_lat(0) != 2 ||
        rom_words(1) != 1000  || rom_width(1) != 24 || rom_rd_lat(1) != 1 ||
        rom_words(2) != 256   || rom_width(2) != 8  || rom_rd_lat(2) != 2) begin
      errors++;
      $display("FAIL ROM model: default ROM table differs from the interface");
    end
`endif
    return errors;
  endfunction

  // ==========================================================================
  // Session forming on the candidate list
  // ==========================================================================
  // RAM slots 0 to SM_SLOTS-1 come first, then ROM r as candidate
  // SM_SLOTS + r. A session holds one kind, decided by its first member.
  localparam int ROM_CANDS = SM_SLOTS + SM_ROMS;

  typedef struct {
    bit        parallel;
    int        budget;
    int        loops;
    bit        fast_row;             // RAM program holds a fast-row element
    bit [15:0] ram_enable;
    int        ram_weight[SM_SLOTS];
    int        ram_group[SM_SLOTS];
    bit [15:0] ram_no_ack;           // owners that never acknowledge
    bit [3:0]  rom_enable;
    int        rom_weight[SM_ROM_MAX];
    int        rom_group[SM_ROM_MAX];
    bit [3:0]  rom_no_ack;
  } cand_cfg_t;

  typedef struct {
    bit        is_rom;
    bit [15:0] ram;                  // members, quiesce requests raised together
    bit [3:0]  roms;
    bit [15:0] ram_dropped;          // timed out
    bit [3:0]  rom_dropped;
    int        tokens;               // token request, -1 when none
    int        sweep;                // ROM sessions: largest word count of the tested members
    int        loop_idx;
    bit        skipped;              // every member timed out
  } cand_sess_t;

  typedef struct {
    cand_sess_t sessions[$];
    bit [15:0]  unsched;
    bit [15:0]  qtimed;
    bit [15:0]  done;
    bit [3:0]   rom_unsched;
    bit [3:0]   rom_qtimed;
    bit [3:0]   rom_done;
    int         completed;           // sessions counted in SESS_COUNT
  } cand_plan_t;

  function automatic cand_cfg_t cand_default();
    cand_cfg_t cfg;
    cfg.parallel   = 1'b1;
    cfg.budget     = 255;
    cfg.loops      = 1;
    cfg.fast_row   = 1'b0;
    cfg.ram_enable = '0;
    cfg.ram_no_ack = '0;
    cfg.rom_enable = '0;
    cfg.rom_no_ack = '0;
    foreach (cfg.ram_weight[m]) begin
      cfg.ram_weight[m] = 1;
      cfg.ram_group[m]  = 0;
    end
    foreach (cfg.rom_weight[r]) begin
      cfg.rom_weight[r] = 1;
      cfg.rom_group[r]  = 0;
    end
    return cfg;
  endfunction

  function automatic bit cand_is_rom(int c);
    return c >= SM_SLOTS;
  endfunction

  function automatic int cand_weight(const ref cand_cfg_t cfg, input int c);
    return cand_is_rom(c) ? cfg.rom_weight[c-SM_SLOTS] : cfg.ram_weight[c];
  endfunction

  function automatic int cand_group(const ref cand_cfg_t cfg, input int c);
    return cand_is_rom(c) ? cfg.rom_group[c-SM_SLOTS] : cfg.ram_group[c];
  endfunction

  function automatic int cand_fold(int c);
    return cand_is_rom(c) ? 0 : sm_cfg_fold_log2(c);
  endfunction

  // Sessions of a whole run, rr at 0 from START and kept across loop passes
  function automatic void cand_plan(const ref cand_cfg_t cfg, output cand_plan_t plan);
    bit [ROM_CANDS-1:0] pending;
    bit [ROM_CANDS-1:0] enabled;
    bit [ROM_CANDS-1:0] unsched;
    bit [ROM_CANDS-1:0] qtimed;
    bit [ROM_CANDS-1:0] no_ack;
    int                 rr = 0;

    enabled = '0;
    no_ack  = '0;
    for (int m = 0; m < SM_SLOTS; m++) begin
      enabled[m] = cfg.ram_enable[m];
      no_ack[m]  = cfg.ram_no_ack[m];
    end
    for (int r = 0; r < SM_ROMS; r++) begin
      enabled[SM_SLOTS+r] = cfg.rom_enable[r];
      no_ack[SM_SLOTS+r]  = cfg.rom_no_ack[r];
    end
    unsched = '0;
    qtimed  = '0;
    for (int c = 0; c < ROM_CANDS; c++)
      if (enabled[c] && cand_weight(cfg, c) > cfg.budget) unsched[c] = 1'b1;
    plan.sessions.delete();
    plan.done      = '0;
    plan.rom_done  = '0;
    plan.completed = 0;

    for (int loop = 0; loop < (cfg.loops == 0 ? 1 : cfg.loops); loop++) begin
      pending = enabled & ~unsched & ~qtimed;
      while (pending != '0) begin
        cand_sess_t         session;
        bit [ROM_CANDS-1:0] members;
        bit [15:0]          groups_used;
        int                 first = -1;
        int                 remaining;

        // first member at or after rr, wrapping
        for (int i = 0; i < ROM_CANDS; i++) begin
          int c = (rr + i) % ROM_CANDS;
          if (pending[c] && first < 0) first = c;
        end
        members        = '0;
        members[first] = 1'b1;
        groups_used    = '0;
        remaining      = cfg.budget - cand_weight(cfg, first);
        if (cand_group(cfg, first) != 0) groups_used[cand_group(cfg, first)] = 1'b1;

        // one scan from the first member plus one, same kind only
        if (cfg.parallel)
          for (int i = 1; i < ROM_CANDS; i++) begin
            int c = (first + i) % ROM_CANDS;
            if (!pending[c] || cand_is_rom(c) != cand_is_rom(first)) continue;
            if (cand_weight(cfg, c) > remaining) continue;
            if (cand_group(cfg, c) != 0 && groups_used[cand_group(cfg, c)]) continue;
            if (!cand_is_rom(c) && cfg.fast_row && cand_fold(c) != cand_fold(first)) continue;
            members[c] = 1'b1;
            remaining -= cand_weight(cfg, c);
            if (cand_group(cfg, c) != 0) groups_used[cand_group(cfg, c)] = 1'b1;
          end
        rr = (first + 1) % ROM_CANDS;
        pending &= ~members;

        session.is_rom      = cand_is_rom(first);
        session.ram         = '0;
        session.roms        = '0;
        session.ram_dropped = '0;
        session.rom_dropped = '0;
        session.tokens      = 0;
        session.sweep       = 0;
        session.loop_idx    = loop;
        for (int c = 0; c < ROM_CANDS; c++) begin
          if (!members[c]) continue;
          if (no_ack[c]) qtimed[c] = 1'b1;
          else session.tokens += cand_weight(cfg, c);
          if (cand_is_rom(c)) begin
            session.roms[c-SM_SLOTS]        = 1'b1;
            session.rom_dropped[c-SM_SLOTS] = no_ack[c];
            if (!no_ack[c] && rom_words(c - SM_SLOTS) > session.sweep)
              session.sweep = rom_words(c - SM_SLOTS);
          end else begin
            session.ram[c]         = 1'b1;
            session.ram_dropped[c] = no_ack[c];
          end
        end
        session.skipped = (session.ram == session.ram_dropped) &&
                          (session.roms == session.rom_dropped);
        if (session.tokens == 0) session.tokens = -1;
        if (!session.skipped) plan.completed++;
        plan.done     |= session.ram & ~session.ram_dropped;
        plan.rom_done |= session.roms & ~session.rom_dropped;
        plan.sessions.push_back(session);
      end
    end
    plan.unsched     = 16'(unsched[SM_SLOTS-1:0]);
    plan.qtimed      = 16'(qtimed[SM_SLOTS-1:0]);
    plan.rom_unsched = 4'(unsched >> SM_SLOTS);
    plan.rom_qtimed  = 4'(qtimed >> SM_SLOTS);
  endfunction

  function automatic string cand_sess_text(cand_sess_t s);
    return $sformatf("%s ram %04h rom %01h dropped %04h/%01h tokens %0d", s.is_rom ? "ROM" : "RAM",
                     s.ram, s.roms, s.ram_dropped, s.rom_dropped, s.tokens);
  endfunction

  // Session cycle bound of a ROM session over sweep N
  function automatic longint rom_session_bound(int sweep);
    return 2 * longint'(sweep) + 8 * 2 + 32;
  endfunction

endpackage
