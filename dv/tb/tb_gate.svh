// ============================================================================
// tb_gate.svh : port gating around each reset
// ============================================================================

class tb_gate;

  // Checks on, and the reset being watched
  bit          enable;
  bit          prev_rst_n;
  longint      fall_cycle;
  longint      release_cycle;
  int unsigned falls;

  // Closed window of each port, from its first closed cycle up to but not
  // including the first cycle in which it may open again
  longint      closed_from     [PORTS];
  longint      closed_until    [PORTS];

  // Each port in the previous cycle, and its first open cycle after the
  // last release
  bit          prev_open       [PORTS];
  bit          prev_partner    [PORTS];
  longint      first_open      [PORTS];

  // Traffic met at each fall of i_rst_n, summed over the resets
  int unsigned open_at_fall    [PORTS];
  int unsigned partner_at_fall [PORTS];
  int unsigned errors_seen;

  function new();
    prev_rst_n = 1'b1;
    foreach (first_open[p]) begin
      first_open[p]   = -1;
      closed_from[p]  = -1;
      closed_until[p] = -1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // One clock edge: the values of cycle c. A port is open when its ready
  // (input ports) or its valid (output ports) is high, and its partner is
  // the valid or ready on the other side.
  // --------------------------------------------------------------------------
  function void step(longint c, bit rst_n, bit open[PORTS], bit partner[PORTS]);
    if (!rst_n && prev_rst_n) begin
      fall_cycle = c;
      falls++;
      foreach (open[p]) begin
        if (!in_window(p, c)) begin
          closed_from[p] = c + longint'(GATE_FALL[p]);
        end
        closed_until[p] = -1;
        open_at_fall[p] += int'(prev_open[p]);
        partner_at_fall[p] += int'(partner[p] || prev_partner[p]);
      end
    end
    if (rst_n && !prev_rst_n) begin
      release_cycle = c;
      foreach (open[p]) begin
        closed_until[p] = c + longint'(OPEN_RELEASE[p]);
        first_open[p]   = -1;
      end
    end

    foreach (open[p]) begin
      if (enable && open[p] && in_window(p, c)) begin
        errors_seen++;
        tb_error($sformatf("%s %s in cycle %0d, %s", PORT_NAMES[p], PORT_SIGNALS[p], c,
                           where(p, c)));
      end
      if (rst_n && open[p] && first_open[p] < 0) begin
        first_open[p] = c;
      end
      prev_open[p]    = open[p];
      prev_partner[p] = partner[p];
    end
    prev_rst_n = rst_n;
  endfunction

  function bit in_window(int p, longint c);
    return closed_from[p] >= 0 && c >= closed_from[p] && (closed_until[p] < 0 ||
                                                          c < closed_until[p]);
  endfunction

  function string where(int p, longint c);
    if (closed_until[p] < 0) begin
      return $sformatf("%0d cycles after i_rst_n fell in cycle %0d, closed from %0d after the fall",
                       c - fall_cycle, fall_cycle, GATE_FALL[p]);
    end
    return $sformatf("%0d cycles after the release in cycle %0d, closed up to %0d after it",
                     c - release_cycle, release_cycle, OPEN_RELEASE[p]);
  endfunction

  function void report(string label);
    string text = "";
    foreach (open_at_fall[p]) begin
      text = {text, $sformatf(" %s %0d/%0d", PORT_NAMES[p], open_at_fall[p], partner_at_fall[p])};
    end
    $display("MEASURE %s resets=%0d open before the fall/partner active at it:%s", label, falls,
             text);
  endfunction

endclass
