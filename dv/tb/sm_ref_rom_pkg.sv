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

    // ROM table of the interface
`ifdef SM_CONFIG_REDUCED
    if (rom_count() != 1 || rom_words(0) != 300 || rom_width(0) != 40 || rom_rd_lat(0) != 1) begin
      errors++;
      $display("FAIL ROM model: four-slot ROM table differs from the interface");
    end
`else
    if (rom_count() != 3 ||
        rom_words(0) != 16384 || rom_width(0) != 72 || rom_rd_lat(0) != 2 ||
        rom_words(1) != 1000  || rom_width(1) != 24 || rom_rd_lat(1) != 1 ||
        rom_words(2) != 256   || rom_width(2) != 8  || rom_rd_lat(2) != 2) begin
      errors++;
      $display("FAIL ROM model: default ROM table differs from the interface");
    end
`endif
    return errors;
  endfunction

endpackage
