  // time of day of the testbench, in pieces: from cycle piece_cycle on, tod reads
  // piece_ns + (piece_fs + cycles * piece_period) / 1e6, so a piece starts at a rate change or a step
  class lub_tod_model;
    localparam longint FsPerNs = 1_000_000;
    localparam longint NominalPeriod = 2_500_000;

    longint piece_cycle[$];
    longint piece_ns[$];
    longint piece_fs[$];
    longint piece_period[$];
    longint steps[$];

    function new(longint start_ns = 0);
      piece_cycle.push_back(0);
      piece_ns.push_back(start_ns);
      piece_fs.push_back(0);
      piece_period.push_back(NominalPeriod);
    endfunction

    function int piece_of(longint cycle);
      for (int i = piece_cycle.size() - 1; i > 0; i--) if (piece_cycle[i] <= cycle) return i;
      return 0;
    endfunction

    function longint at(longint cycle);
      int i;
      longint fs;
      i  = piece_of(cycle);
      fs = piece_fs[i] + (cycle - piece_cycle[i]) * piece_period[i];
      return piece_ns[i] + fs / FsPerNs;
    endfunction

    // a new piece from cycle on, continuous with the one before unless jump is given
    function void split(longint cycle, longint period, longint jump);
      int i;
      longint fs;
      while (piece_cycle.size() > 1 && piece_cycle[$] >= cycle) begin
        void'(piece_cycle.pop_back());
        void'(piece_ns.pop_back());
        void'(piece_fs.pop_back());
        void'(piece_period.pop_back());
      end
      i  = piece_of(cycle);
      fs = piece_fs[i] + (cycle - piece_cycle[i]) * piece_period[i];
      piece_cycle.push_back(cycle);
      piece_ns.push_back(piece_ns[i] + fs / FsPerNs + jump);
      piece_fs.push_back(fs % FsPerNs);
      piece_period.push_back(period);
    endfunction

    // rate in parts per billion off the nominal 2.5 ns a cycle
    function void set_rate(longint cycle, int ppb);
      split(cycle, NominalPeriod + NominalPeriod * ppb / 1_000_000_000, 0);
    endfunction

    function void step(longint cycle, longint delta_ns);
      split(cycle, piece_period[piece_of(cycle)], delta_ns);
      steps.push_back(cycle);
    endfunction

    // a time step between two cycles of the range
    function bit step_within(longint from, longint to);
      foreach (steps[i]) if (steps[i] > from && steps[i] <= to) return 1'b1;
      return 1'b0;
    endfunction

    // the first cycle in [from, to] whose tod is at or past t, or -1
    function longint first_at(longint t, longint from, longint to);
      for (int i = piece_of(from); i < piece_cycle.size(); i++) begin
        longint low;
        longint high;
        longint need;
        longint cycles;
        low  = piece_cycle[i] > from ? piece_cycle[i] : from;
        high = i + 1 < piece_cycle.size() ? piece_cycle[i+1] - 1 : to;
        if (high > to) high = to;
        if (low > high) continue;
        if (at(high) < t) continue;
        if (at(low) >= t) return low;
        need   = (t - piece_ns[i]) * FsPerNs - piece_fs[i];
        cycles = (need + piece_period[i] - 1) / piece_period[i];
        if (piece_cycle[i] + cycles < low) return low;
        return piece_cycle[i] + cycles;
      end
      return -1;
    endfunction
  endclass
