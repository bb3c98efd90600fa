// ============================================================================
// sched_ref_pkg.sv : reference model of session forming
// ============================================================================
package sched_ref_pkg;

  // Candidates: the RAM slots, then the ROM slots from rom_from up
  localparam int SLOTS = 32;

  class sched_ref;

    // configuration
    int       cands    = 16;
    int       rom_from = 16;
    int       weight   [SLOTS];
    int       group    [SLOTS];
    int       fold     [SLOTS];
    bit       enable   [SLOTS];
    int       budget;
    bit       parallel;
    bit       fast_row;

    // run state
    int       rr;
    bit       pending  [SLOTS];
    bit       unsched  [SLOTS];
    bit       qtimed   [SLOTS];

    // how often each rule decided something, so a case can show it was reached
    int       n_forms;
    int       n_group_skips;
    int       n_fold_skips;
    int       n_budget_skips;
    int       n_kind_skips;
    int       n_rom_forms;

    function void start();
      for (int m = 0; m < SLOTS; m++) begin
        pending[m] = 0;
        unsched[m] = 0;
        qtimed[m]  = 0;
      end
      rr = 0;
    endfunction

    function void loop_begin();
      for (int m = 0; m < cands; m++) begin
        if (enable[m] && weight[m] > budget) unsched[m] = 1;
        pending[m] = enable[m] && !unsched[m] && !qtimed[m];
      end
    endfunction

    // Scan the others once from the first member plus one, wrapping. A
    // candidate of the other kind than the first member never joins.
    protected function bit [SLOTS-1:0] scan(int first);
      bit [SLOTS-1:0] mask;
      bit             used [SLOTS];
      int             left;
      int             m;
      mask        = '0;
      mask[first] = 1'b1;
      left        = budget - weight[first];
      foreach (used[g]) used[g] = 0;
      if (group[first] != 0) used[group[first]] = 1;
      for (int j = 1; j < cands; j++) begin
        m = (first + j) % cands;
        if (!pending[m]) continue;
        if ((m >= rom_from) != (first >= rom_from)) begin
          n_kind_skips++;
          continue;
        end
        if (weight[m] > left) begin
          n_budget_skips++;
          continue;
        end
        if (group[m] != 0 && used[group[m]]) begin
          n_group_skips++;
          continue;
        end
        if (fast_row && first < rom_from && fold[m] != fold[first]) begin
          n_fold_skips++;
          continue;
        end
        mask[m] = 1'b1;
        left    = left - weight[m];
        if (group[m] != 0) used[group[m]] = 1;
      end
      return mask;
    endfunction

    // Form one session. Returns 0 when nothing is pending.
    function bit [SLOTS-1:0] form(output int first);
      bit [SLOTS-1:0] mask;
      int             m;
      first = -1;
      for (int k = 0; k < cands; k++) begin
        m = (rr + k) % cands;
        if (pending[m] && first < 0) first = m;
      end
      if (first < 0) return '0;

      n_forms++;
      if (first >= rom_from) n_rom_forms++;
      if (parallel) begin
        mask = scan(first);
      end else begin
        mask        = '0;
        mask[first] = 1'b1;
      end

      for (int i = 0; i < cands; i++) begin
        if (mask[i]) pending[i] = 0;
      end
      rr = (first + 1) % cands;
      return mask;
    endfunction

  endclass

endpackage
