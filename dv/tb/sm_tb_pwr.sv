// ============================================================================
// sm_tb_pwr.sv : chip power manager with a shared token pool
// ============================================================================
`timescale 1ns/1ps

// ============================================================================
// Pool state and settings
// ============================================================================
package sm_tb_pwr_pkg;
  import sm_tb_pkg::*;

  localparam int PWR_PORTS = 2;

  typedef struct {
    int     port;
    int     count;
    longint seen;       // edge the request was first seen
    longint head;       // edge it reached the head of the queue
    int     latency;
  } pwr_request_t;

  typedef struct {
    int     port;
    longint seen;       // edge its request was first seen
    longint grant;      // edge the grant was given
    longint released;   // edge the release was seen
  } pwr_handback_t;

  class sm_pwr;
    // settings
    int     pool        = 255;
    int     latency_min = 1;
    int     latency_max = 1;
    int     budget[PWR_PORTS];    // largest request a port may make

    // state
    int           free_tokens;
    int           reserved;          // held by other consumers of the chip
    int           held[PWR_PORTS];
    pwr_request_t queue[$];
    longint       grant_edge[PWR_PORTS];
    longint       grant_seen[PWR_PORTS];     // edge its request was first seen
    bit           grant_open[PWR_PORTS];     // granted and not yet released

    // edges in which an ABORT or a core reset may act, merged and recent only
    longint       excuse_first[PWR_PORTS][$];
    longint       excuse_last[PWR_PORTS][$];

    // hand-backs still waiting for an excuse
    pwr_handback_t pending[$];

    // statistics
    int unsigned  grants[PWR_PORTS];
    int unsigned  releases[PWR_PORTS];
    int unsigned  requests[PWR_PORTS];
    int unsigned  protocol_errors;
    int unsigned  handbacks[PWR_PORTS];
    int unsigned  handbacks_excused[PWR_PORTS];
    int unsigned  handback_errors;
    int unsigned  run_handbacks[PWR_PORTS];          // whole run, never cleared
    int unsigned  run_handbacks_excused[PWR_PORTS];
    int           max_in_use;
    int           max_held[PWR_PORTS];
    longint       max_wait[PWR_PORTS];
    longint       last_wait[PWR_PORTS];
    int           last_request_count[PWR_PORTS];
    int           last_release_count[PWR_PORTS];

    function new();
      free_tokens = pool;
      foreach (budget[p]) begin
        budget[p]     = 255;
        grant_edge[p] = -10;
        grant_seen[p] = -10;
        grant_open[p] = 1'b0;
      end
    endfunction

    function void set_pool(int tokens);
      int in_use = reserved;
      foreach (held[p]) in_use += held[p];
      pool        = tokens;
      free_tokens = tokens - in_use;
    endfunction

    // Tokens taken by other consumers, to delay grants
    function void reserve(int tokens);
      reserved    += tokens;
      free_tokens -= tokens;
    endfunction

    function void unreserve(int tokens);
      reserved    -= tokens;
      free_tokens += tokens;
    endfunction

    function void reset_stats();
      foreach (grants[p]) begin
        grants[p]    = 0;
        releases[p]  = 0;
        requests[p]  = 0;
        max_held[p]  = 0;
        max_wait[p]  = 0;
        last_wait[p] = 0;
        handbacks[p]         = 0;
        handbacks_excused[p] = 0;
      end
      protocol_errors = 0;
      handback_errors = 0;
      max_in_use      = 0;
    endfunction

    function void protocol_error(string msg);
      protocol_errors++;
      tb_error(msg);
    endfunction

    function bit queued(int port);
      foreach (queue[i]) if (queue[i].port == port) return 1'b1;
      return 1'b0;
    endfunction

    function void forget(int port);
      for (int i = queue.size() - 1; i >= 0; i--) if (queue[i].port == port) queue.delete(i);
      free_tokens += held[port];
      held[port]   = 0;
      grant_open[port] = 1'b0;
    endfunction

    function void excuse(int port, longint first, longint last);
      if (excuse_last[port].size() > 0 && first <= excuse_last[port][$] + 1) begin
        if (first < excuse_first[port][$]) excuse_first[port][$] = first;
        if (last > excuse_last[port][$]) excuse_last[port][$] = last;
      end else begin
        excuse_first[port].push_back(first);
        excuse_last[port].push_back(last);
      end
      while (excuse_first[port].size() > 64) begin
        void'(excuse_first[port].pop_front());
        void'(excuse_last[port].pop_front());
      end
    endfunction

    // The request is outstanding from the edge it is first seen to the edge
    // at which the block takes its grant
    function bit excused(int port, longint seen, longint granted);
      for (int i = 0; i < excuse_first[port].size(); i++)
        if (excuse_first[port][i] <= granted + 1 && excuse_last[port][i] >= seen) return 1'b1;
      return 1'b0;
    endfunction

    // A grant released in its own cycle or the next one was handed back
    // unused, which only an ABORT or a core reset during the request allows
    function void release_check(int port, longint edge_index);
      if (!grant_open[port]) return;
      grant_open[port] = 1'b0;
      if (edge_index > grant_edge[port] + 2) return;
      handbacks[port]++;
      run_handbacks[port]++;
      pending.push_back('{port, grant_seen[port], grant_edge[port], edge_index});
    endfunction

    // An ABORT that acted at the edge taking the grant is seen here one edge
    // after the release, so each hand-back waits that long for its excuse.
    function void settle_handbacks(longint edge_index);
      for (int i = pending.size() - 1; i >= 0; i--) begin
        pwr_handback_t b = pending[i];
        if (excused(b.port, b.seen, b.grant)) begin
          handbacks_excused[b.port]++;
          run_handbacks_excused[b.port]++;
        end else if (edge_index > b.released + 1) begin
          handback_errors++;
          protocol_error($sformatf({"pwr port %0d hands back its grant unused (request seen at ",
                                    "edge %0d, granted %0d, released %0d) with no ABORT or core ",
                                    "reset while the request was outstanding"}, b.port,
                                   b.seen, b.grant + 1, b.released));
        end else begin
          continue;
        end
        pending.delete(i);
      end
    endfunction

  endclass

  sm_pwr pwr;

endpackage

// ============================================================================
// Pin model
// ============================================================================
module sm_tb_pwr
  import sm_tb_pkg::*;
  import sm_tb_pwr_pkg::*;
(
    input  logic                        clk,
    input  logic [PWR_PORTS-1:0]        por_n,
    input  logic [PWR_PORTS-1:0]        pwr_req,
    input  logic [PWR_PORTS*8-1:0]      pwr_req_count,
    output logic [PWR_PORTS-1:0]        pwr_grant,
    input  logic [PWR_PORTS-1:0]        pwr_rel,
    input  logic [PWR_PORTS*8-1:0]      pwr_rel_count,
    input  logic [PWR_PORTS-1:0]        rst_n,
    input  logic [PWR_PORTS-1:0]        abort_done,
    input  logic [PWR_PORTS-1:0]        abort_posted
);
  // Window of the hand-back excuses, in edges. abort_done is a pulse
  // registered at the edge that completes an ABORT write, which acted at the
  // edge before. abort_posted marks a TAP scan that posts an ABORT, seen one
  // tck cycle before Update-DR, and the write acts before DONE, at most 8 tck
  // cycles and 17 clk cycles after Update-DR.
  localparam longint RESET_TAIL = 5;
  localparam longint TAP_LAND   = 60;

  sm_pwr  h;
  longint edge_index;
  logic [PWR_PORTS-1:0] grant_q;

  assign pwr_grant = grant_q;

  initial begin
    h          = new();
    pwr        = h;
    grant_q    = '0;
    edge_index = 0;
  end

  always @(posedge clk) begin
    int in_use;

    edge_index++;
    grant_q <= '0;

    for (int p = 0; p < PWR_PORTS; p++) begin
      logic [7:0] req_count;
      logic [7:0] rel_count;
      req_count = pwr_req_count[p*8 +: 8];
      rel_count = pwr_rel_count[p*8 +: 8];

      // a power-on reset of the instance ends its grants
      if (por_n[p] !== 1'b1) begin
        h.forget(p);
        continue;
      end

      if (armed && ($isunknown(pwr_req[p]) || $isunknown(pwr_rel[p])))
        h.protocol_error($sformatf("pwr port %0d request or release unknown", p));

      // excuses for a grant handed back
      if (rst_n[p] !== 1'b1) h.excuse(p, edge_index, edge_index + RESET_TAIL);
      if (abort_done[p] === 1'b1) h.excuse(p, edge_index - 2, edge_index - 1);
      if (abort_posted[p] === 1'b1) h.excuse(p, edge_index - 1, edge_index + TAP_LAND);

      // release of everything held
      if (pwr_rel[p] === 1'b1) begin
        int amount;
        h.releases[p]++;
        h.last_release_count[p] = int'(rel_count);
        if ($isunknown(rel_count))
          h.protocol_error($sformatf("pwr port %0d release count unknown", p));
        else if (int'(rel_count) > h.held[p])
          h.protocol_error($sformatf("pwr port %0d releases %0d tokens, holds %0d", p,
                                     rel_count, h.held[p]));
        else if (int'(rel_count) != h.held[p])
          h.protocol_error($sformatf("pwr port %0d releases %0d of its %0d tokens", p,
                                     rel_count, h.held[p]));
        h.release_check(p, edge_index);
        amount         = int'(rel_count) > h.held[p] ? h.held[p] : int'(rel_count);
        h.held[p]     -= amount;
        h.free_tokens += amount;
      end

      // request
      if (pwr_req[p] === 1'b1) begin
        if (h.held[p] > 0 && h.grant_edge[p] != edge_index - 1)
          h.protocol_error($sformatf("pwr port %0d requests while holding %0d tokens", p,
                                     h.held[p]));
        else if (h.grant_edge[p] != edge_index - 1) begin
          if (!h.queued(p)) begin
            pwr_request_t r;
            r.port    = p;
            r.count   = int'(req_count);
            r.seen    = edge_index;
            r.head    = edge_index;
            r.latency = $urandom_range(h.latency_max, h.latency_min);
            h.requests[p]++;
            h.last_request_count[p] = r.count;
            if ($isunknown(req_count))
              h.protocol_error($sformatf("pwr port %0d request count unknown", p));
            else if (r.count == 0)
              h.protocol_error($sformatf("pwr port %0d requests zero tokens", p));
            else if (r.count > h.budget[p])
              h.protocol_error($sformatf("pwr port %0d requests %0d tokens over its budget %0d",
                                         p, r.count, h.budget[p]));
            if (h.queue.size() == 0) r.head = edge_index;
            h.queue.push_back(r);
          end else begin
            foreach (h.queue[i])
              if (h.queue[i].port == p && h.queue[i].count != int'(req_count))
                h.protocol_error($sformatf("pwr port %0d request count changed %0d -> %0d", p,
                                           h.queue[i].count, req_count));
          end
        end
      end else if (h.queued(p)) begin
        h.protocol_error($sformatf("pwr port %0d request dropped before its grant", p));
        for (int i = h.queue.size() - 1; i >= 0; i--) if (h.queue[i].port == p) h.queue.delete(i);
      end
    end
    h.settle_handbacks(edge_index);

    // grant in request order, the head blocks the rest
    if (h.queue.size() > 0) begin
      pwr_request_t r;
      r = h.queue[0];
      if (r.count <= h.free_tokens && edge_index - r.head >= longint'(r.latency) &&
          edge_index - r.seen >= longint'(r.latency)) begin
        void'(h.queue.pop_front());
        grant_q[r.port]     <= 1'b1;
        h.grant_edge[r.port] = edge_index;
        h.grant_seen[r.port] = r.seen;
        h.grant_open[r.port] = 1'b1;
        h.held[r.port]      += r.count;
        h.free_tokens       -= r.count;
        h.grants[r.port]++;
        h.last_wait[r.port]  = edge_index - r.seen;
        if (h.last_wait[r.port] > h.max_wait[r.port]) h.max_wait[r.port] = h.last_wait[r.port];
        if (h.held[r.port] > h.max_held[r.port]) h.max_held[r.port] = h.held[r.port];
        if (h.queue.size() > 0) h.queue[0].head = edge_index;
      end
    end

    in_use = h.pool - h.free_tokens;
    if (in_use > h.max_in_use) h.max_in_use = in_use;
    if (h.free_tokens < 0) h.protocol_error("pwr pool overdrawn");
  end

  final begin
    for (int p = 0; p < PWR_PORTS; p++)
      if (h.run_handbacks[p] != 0)
        $display("pwr port %0d: %0d grants handed back, %0d with an ABORT or core reset", p,
                 h.run_handbacks[p], h.run_handbacks_excused[p]);
    if (h.pending.size() != 0)
      $display("FAIL pwr: %0d grants handed back in the last two cycles of the run, not judged",
               h.pending.size());
  end

endmodule
