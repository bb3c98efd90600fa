// ============================================================================
// te_collar_model.sv : direct-access port model of the collars
// ============================================================================
`timescale 1ns / 1ps

// The model keeps its own state with blocking assignments inside the clocked
// block, as a cycle model.
/* verilator lint_off BLKSEQ */
module te_collar_model #(
    parameter int SLOTS = 16
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [SLOTS-1:0]              dir_req,
    input  logic [2:0]                    dir_op,
    input  logic                          dir_port,
    input  logic [13:0]                   dir_addr,
    input  logic [71:0]                   dir_wdata,
    input  logic [8:0]                    dir_be,
    output logic [SLOTS-1:0]              dir_ready,
    output logic [SLOTS-1:0]              dir_rvalid,
    output logic [SLOTS*72-1:0]           dir_rdata,
    input  logic [SLOTS-1:0]              transparent
);

`include "sm_defs.vh"
`include "sm_config.vh"

  localparam int S = SLOTS;

  typedef struct {
    int         slot;
    int         addr;
    int         bit_index;
    logic       value;
  } fault_t;

  typedef struct {
    longint     due;
    int         slot;
    logic [71:0] data;
  } reply_t;

  // ==========================================================================
  // Settings from the testbench
  // ==========================================================================
  int          ready_pct;       // chance that a slot is ready in a cycle
  int          share_n;         // the share the run was started with
  int          share_w;
  int          run_port;        // TE_CTRL.PORT of the run
  bit          exact_check;     // a take delayed by the share comes at once
  int          errors;

  // ==========================================================================
  // Memories and word state
  // ==========================================================================
  logic [71:0] mem      [S][];
  logic [71:0] original [S][];
  fault_t      faults   [$];
  reply_t      replies  [$];

  int          next_op    [S];  // 0 ARM .. 3 RESTORE
  int          next_addr  [S];
  logic [71:0] saved      [S];
  int          word_port  [S];
  int          words_done [S];

  longint      cycle;
  longint      take_times [$];   // kept across runs, whose takes share no window
  longint      arm_times  [$];   // ARM takes of the current run
  longint      exact_base;      // takes before this are left out of the exactness check
  longint      last_take;
  int          takes;
  int          arm_takes;
  int          shared_takes;    // takes that waited for the share

  function automatic void error(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR %0t collar model: %s", $time, msg);
  endfunction

  function automatic logic [71:0] width_mask(input int slot);
    return {72{1'b1}} >> (72 - sm_cfg_width(slot));
  endfunction

  // value seen by a read, with stuck bits applied
  function automatic logic [71:0] visible(input int slot, input int addr, input logic [71:0] word);
    logic [71:0] value;
    value = word;
    foreach (faults[k]) begin
      if (faults[k].slot == slot && faults[k].addr == addr) value[faults[k].bit_index] = faults[k].value;
    end
    return value & width_mask(slot);
  endfunction

  function automatic int expected_port(input int slot, input int addr);
    if (sm_cfg_two_port(slot) == 0) return 0;
    case (run_port)
      1:       return 1;
      2:       return addr % 2;
      default: return 0;
    endcase
  endfunction

  // ==========================================================================
  // Testbench calls
  // ==========================================================================
  function automatic void fill(input int slot);
    int words;
    words          = sm_cfg_words(slot);
    mem[slot]      = new[words];
    original[slot] = new[words];
    for (int a = 0; a < words; a++) begin
      mem[slot][a]      = {$urandom, $urandom, $urandom} & width_mask(slot);
      original[slot][a] = mem[slot][a];
    end
  endfunction

  function automatic void new_run();
    for (int s = 0; s < S; s++) begin
      next_op[s]    = 0;
      next_addr[s]  = 0;
      words_done[s] = 0;
    end
    exact_base   = cycle;
    arm_times.delete();
    last_take    = -10;
    takes        = 0;
    arm_takes    = 0;
    shared_takes = 0;
  endfunction

  function automatic void add_fault(input int slot, input int addr, input int bit_index,
                                    input logic value);
    fault_t f;
    f.slot      = slot;
    f.addr      = addr;
    f.bit_index = bit_index;
    f.value     = value;
    faults.push_back(f);
  endfunction

  // faults removed between runs leave their values behind as the new contents
  function automatic void clear_faults();
    faults.delete();
    for (int s = 0; s < S; s++) begin
      for (int a = 0; a < mem[s].size(); a++) original[s][a] = mem[s][a];
    end
  endfunction

  // every word reads back as it did before the run
  function automatic void check_intact(input int slot);
    int bad;
    bad = 0;
    for (int a = 0; a < mem[slot].size(); a++) begin
      if (visible(slot, a, mem[slot][a]) !== visible(slot, a, original[slot][a])) begin
        bad++;
        if (bad <= 3)
          error($sformatf("slot %0d word %0d is %h, was %h", slot, a, mem[slot][a],
                          original[slot][a]));
      end
    end
    if (next_op[slot] != 0) error($sformatf("slot %0d left a word open after op %0d", slot,
                                            next_op[slot] - 1));
  endfunction

  // ==========================================================================
  // Port behaviour
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      dir_ready  <= '0;
      dir_rvalid <= '0;
      dir_rdata  <= '0;
      replies.delete();
    end else begin
      int taken;
      taken = -1;
      for (int s = 0; s < S; s++) if (dir_req[s] && dir_ready[s]) taken = s;
      if ($countones(dir_req) > 1) error("requests to several slots");

      if (taken >= 0) begin
        automatic int          s    = taken;
        automatic int          addr = int'(dir_addr);
        automatic logic [71:0] mask = width_mask(s);
        automatic reply_t      reply;

        if (!transparent[s]) error($sformatf("take on slot %0d outside its session", s));
        if (cycle == last_take + 1) error("takes in consecutive cycles");

        // share over the sliding window ending in this cycle
        take_times.push_back(cycle);
        begin
          automatic int in_window = 0;
          foreach (take_times[k]) if (take_times[k] > cycle - share_w) in_window++;
          if (in_window > share_n)
            error($sformatf("%0d takes in the %0d cycles up to %0d, share %0d", in_window, share_w,
                            cycle, share_n));
        end
        while (take_times.size() > 0 && take_times[0] <= cycle - 1100) void'(take_times.pop_front());

        // a take that had to wait for the share comes in the first cycle it may
        if (exact_check && take_times.size() > share_n) begin
          automatic longint oldest  = take_times[take_times.size() - 1 - share_n];
          automatic longint allowed = oldest + share_w;
          if (oldest >= exact_base && allowed > last_take + 8) begin
            shared_takes++;
            if (cycle != allowed)
              error($sformatf("take at %0d, the share allowed it at %0d", cycle, allowed));
          end
        end
        last_take = cycle;
        takes++;

        // word order
        if (int'(dir_op) != SM_DOP_ARM + next_op[s])
          error($sformatf("slot %0d word %0d: op %0d, expected %0d", s, addr, dir_op,
                          SM_DOP_ARM + next_op[s]));
        if (addr != next_addr[s])
          error($sformatf("slot %0d: op on word %0d, expected word %0d", s, addr, next_addr[s]));
        if (int'(dir_port) != expected_port(s, addr))
          error($sformatf("slot %0d word %0d on port %0d, expected %0d", s, addr, dir_port,
                          expected_port(s, addr)));
        if (addr >= mem[s].size()) begin
          error($sformatf("slot %0d: word %0d beyond the memory", s, addr));
        end else begin
          case (int'(dir_op))
            SM_DOP_ARM: begin
              saved[s]     = visible(s, addr, mem[s][addr]);
              word_port[s] = dir_port;
              reply.data   = saved[s];
              arm_takes++;
              arm_times.push_back(cycle);
            end
            SM_DOP_CPL: begin
              if ((dir_wdata & mask) !== (~saved[s] & mask))
                error($sformatf("slot %0d word %0d: CPL data %h, expected %h", s, addr,
                                dir_wdata & mask, ~saved[s] & mask));
              if (dir_be !== '1) error($sformatf("slot %0d word %0d: CPL byte enables %b", s, addr,
                                                 dir_be));
              mem[s][addr] = dir_wdata & mask;
            end
            SM_DOP_CHECK: reply.data = visible(s, addr, mem[s][addr]);
            default: begin
              mem[s][addr] = saved[s];
              next_addr[s]++;
              words_done[s]++;
            end
          endcase
          if (dir_op == SM_DOP_ARM || dir_op == SM_DOP_CHECK) begin
            reply.due  = cycle + SM_DIR_LAT;
            reply.slot = s;
            replies.push_back(reply);
          end
        end
        next_op[s] = (next_op[s] + 1) % 4;
      end

      // read data for the next cycle
      dir_rvalid <= '0;
      dir_rdata  <= '0;
      if (replies.size() > 0 && replies[0].due == cycle + 1) begin
        automatic reply_t reply = replies.pop_front();
        dir_rvalid[reply.slot]             <= 1'b1;
        dir_rdata[reply.slot*72+:72]        <= reply.data;
        for (int s = 0; s < S; s++) if (s != reply.slot) dir_rdata[s*72+:72] <= {$urandom, $urandom, $urandom};
      end

      for (int s = 0; s < S; s++) dir_ready[s] <= ($urandom_range(0, 99) < ready_pct);
      cycle++;
    end
  end

  initial begin
    ready_pct   = 100;
    share_n     = 8;
    share_w     = 64;
    run_port    = 0;
    exact_check = 0;
    errors      = 0;
    cycle       = 0;
    last_take   = -10;
    for (int s = 0; s < S; s++) fill(s);
    new_run();
  end

endmodule
