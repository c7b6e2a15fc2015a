  localparam longint INF = 64'sh3FFF_FFFF_FFFF_FFFF;
  localparam int unsigned BYTES_MAX = 65535;
  localparam int unsigned OP_SET = 0;
  localparam int unsigned OP_HOLD = 1;
  localparam int unsigned OP_RELEASE = 2;
  localparam int VIEW_LAG = 8;
  localparam int HOLD_LAG = 4;
  localparam int TOD_STEP_MAX = 4;

  // a gate control list as its registers hold it, and its cycle cut into segments
  class gate_list;
    int unsigned length;
    longint base;
    longint cycle;
    int unsigned entry_word[GATE_ENTRIES];
    int unsigned interval[GATE_ENTRIES];

    int segments;
    longint seg_start[GATE_ENTRIES];
    longint seg_end[GATE_ENTRIES];
    bit [NUM_PRIOS-1:0] seg_gates[GATE_ENTRIES];
    int seg_op[GATE_ENTRIES];
    int seg_entry[GATE_ENTRIES];

    // times relative to the start of the cycle holding the segment
    longint close_rel[GATE_ENTRIES][NUM_PRIOS];
    longint open_rel[GATE_ENTRIES][NUM_PRIOS];
    bit relief[2][GATE_ENTRIES][NUM_PRIOS];
    longint relief_ns[2][GATE_ENTRIES][NUM_PRIOS];
    bit hold_state[2][GATE_ENTRIES];
    longint next_hold_rel[GATE_ENTRIES];
    longint longest_ns[NUM_PRIOS];
    bit cut;
    bit extended;
    bit short_last;

    function new();
      length = 0;
      base = 0;
      cycle = 0;
      foreach (entry_word[i]) begin
        entry_word[i] = 0;
        interval[i]   = 0;
      end
      segments = 0;
    endfunction

    function gate_list copy();
      gate_list other = new();
      other.length = length;
      other.base = base;
      other.cycle = cycle;
      other.entry_word = entry_word;
      other.interval = interval;
      other.build();
      return other;
    endfunction

    function int op_of(int unsigned word);
      int op = (word >> 8) & 3;
      return (op == 3) ? OP_SET : op;
    endfunction

    function void build();
      longint offset = 0;
      longint period = cycle;
      bit state;
      bit end_state;
      cut = 0;
      extended = 0;
      short_last = 0;
      segments = 0;
      if (length < 1 || length > GATE_ENTRIES || period < GATE_MIN_NS) return;

      // segments of one cycle
      for (int i = 0; i < int'(length); i++) begin
        longint stop;
        if (offset >= period) begin
          cut = 1;
          break;
        end
        if (i == int'(length) - 1) begin
          stop = period;
          if (offset + interval[i] < period) extended = 1;
          if (offset + interval[i] > period) cut = 1;
        end else begin
          stop = (offset + interval[i] < period) ? offset + interval[i] : period;
          if (offset + interval[i] > period) cut = 1;
        end
        seg_start[segments] = offset;
        seg_end[segments] = stop;
        seg_gates[segments] = entry_word[i][NUM_PRIOS-1:0];
        seg_op[segments] = op_of(entry_word[i]);
        seg_entry[segments] = i;
        segments++;
        offset += interval[i];
      end
      if (seg_end[segments-1] - seg_start[segments-1] < 3) short_last = 1;

      // hold state per segment, in the first cycle and in later ones
      end_state = 0;
      for (int j = 0; j < segments; j++) begin
        if (seg_op[j] == OP_HOLD) end_state = 1;
        if (seg_op[j] == OP_RELEASE) end_state = 0;
      end
      for (int first = 0; first < 2; first++) begin
        state = (first == 0) ? 0 : end_state;
        for (int j = 0; j < segments; j++) begin
          if (seg_op[j] == OP_HOLD) state = 1;
          if (seg_op[j] == OP_RELEASE) state = 0;
          hold_state[first][j] = state;
        end
      end

      // runs after each segment
      for (int j = 0; j < segments; j++) begin
        next_hold_rel[j] = INF;
        begin
          longint shift = 0;
          int k = j;
          for (int s = 0; s < segments; s++) begin
            k++;
            if (k == segments) begin
              k = 0;
              shift += period;
            end
            if (seg_op[k] == OP_HOLD) begin
              next_hold_rel[j] = shift + seg_start[k];
              break;
            end
          end
        end
        for (int g = 0; g < NUM_PRIOS; g++) begin
          close_rel[j][g] = seg_gates[j][g] ? find(j, g, 0) : 0;
          open_rel[j][g]  = seg_gates[j][g] ? 0 : find(j, g, 1);
        end
      end

      // relief where an open run ends under hold and the release reopens the gate
      for (int first = 0; first < 2; first++) begin
        for (int j = 0; j < segments; j++) begin
          for (int g = 0; g < NUM_PRIOS; g++) begin
            relief[first][j][g] = 0;
            relief_ns[first][j][g] = 0;
            if (seg_gates[j][g] && close_rel[j][g] != INF) begin
              int close_seg;
              bit same_cycle;
              close_seg = locate_rel(close_rel[j][g], same_cycle);
              if (hold_state[(same_cycle && first == 0) ? 0 : 1][close_seg]) begin
                int k = close_seg;
                for (int s = 0; s < segments; s++) begin
                  k++;
                  if (k == segments) k = 0;
                  if (seg_op[k] == OP_RELEASE) begin
                    if (seg_gates[k][g]) begin
                      relief[first][j][g] = 1;
                      relief_ns[first][j][g] = (close_rel[k][g] == INF) ? INF :
                          close_rel[k][g] - seg_start[k];
                    end
                    break;
                  end
                end
              end
            end
          end
        end
      end

      // longest open run, across the end of the cycle
      for (int g = 0; g < NUM_PRIOS; g++) begin
        int closed_seg = -1;
        for (int j = 0; j < segments; j++) if (!seg_gates[j][g]) closed_seg = j;
        if (closed_seg < 0) begin
          longest_ns[g] = INF;
        end else begin
          longint run = 0;
          int k = closed_seg;
          longest_ns[g] = 0;
          for (int s = 0; s < segments; s++) begin
            k = (k + 1) % segments;
            if (seg_gates[k][g]) begin
              run += seg_end[k] - seg_start[k];
              if (run > longest_ns[g]) longest_ns[g] = run;
            end else begin
              run = 0;
            end
          end
        end
      end
    endfunction

    // start of the first later segment in which gate g is open (want 1) or closed (want 0)
    function longint find(int j, int g, bit want);
      longint shift = 0;
      int k = j;
      for (int s = 0; s < segments; s++) begin
        k++;
        if (k == segments) begin
          k = 0;
          shift += cycle;
        end
        if (seg_gates[k][g] == want) return shift + seg_start[k];
      end
      return INF;
    endfunction

    function int locate_rel(longint rel, output bit same_cycle);
      longint offset = rel % cycle;
      same_cycle = (rel < cycle);
      return locate(offset);
    endfunction

    function int locate(longint offset);
      int j = 0;
      for (int k = 0; k < segments; k++) if (seg_start[k] <= offset) j = k;
      return j;
    endfunction
  endclass

  // the settings of a port that the pass and the view depend on
  class gate_cfg;
    bit enable;
    bit [7:0] admin_gates;
    longint hold_advance;
    longint hold_bytes;
    longint rate;
    longint allowance;
    bit active;
    longint overhead;

    function gate_cfg copy();
      gate_cfg other = new();
      other.enable = enable;
      other.admin_gates = admin_gates;
      other.hold_advance = hold_advance;
      other.hold_bytes = hold_bytes;
      other.rate = rate;
      other.allowance = allowance;
      other.active = active;
      other.overhead = overhead;
      return other;
    endfunction

    function longint rate_used();
      return (rate == 0) ? 1 : rate;
    endfunction

    function longint to_bytes(longint ns);
      if (ns == INF) return INF;
      if (ns <= 0) return 0;
      return (ns * rate_used()) >> GATE_RATE_FRAC_W;
    endfunction

    // bytes at the rate less the allowance, saturated, and all ones for a run that never ends
    function longint view_bytes(longint ns);
      longint bytes;
      if (ns == INF) return BYTES_MAX;
      bytes = to_bytes(ns) - allowance;
      if (bytes < 0) return 0;
      if (bytes > BYTES_MAX) return BYTES_MAX;
      return bytes;
    endfunction
  endclass

  // what the view and the status registers may show in one cycle, as a union of cases
  class view_bounds;
    bit check_set, check_clear;
    bit [NUM_PRIOS-1:0] may_open, may_close, may_relief, may_no_relief, short_set, short_clear;
    longint room_low[NUM_PRIOS], room_high[NUM_PRIOS];
    longint until_low[NUM_PRIOS], until_high[NUM_PRIOS];
    longint relief_low[NUM_PRIOS], relief_high[NUM_PRIOS];
    longint longest_low[NUM_PRIOS], longest_high[NUM_PRIOS];
    bit hold_set, hold_clear, active_set, active_clear, running_set, running_clear, step_set, step_clear, pending_set, pending_clear, known_set, known_clear;
    longint hold_bytes_low, hold_bytes_high;
    bit [GATE_ENTRIES-1:0] entries;
    bit any_entry;
    bit [15:0] codes;
    bit [3:0] events_set, events_clear;
    longint overruns_low, overruns_high;
    longint slack;
    bit loose;
    bit free_low;
    bit zero_all;
    bit skip;
    bit valid;
    gate_list opers[$];
    gate_list admins[$];
    longint change_times[$];

    function new();
      clear();
    endfunction

    function void clear();
      {check_set, check_clear, hold_set, hold_clear, active_set, active_clear, running_set, running_clear, step_set, step_clear, pending_set, pending_clear, known_set, known_clear} = '0;
      {may_open, may_close, may_relief, may_no_relief, short_set, short_clear} = '0;
      for (int g = 0; g < NUM_PRIOS; g++) begin
        room_low[g] = INF;
        room_high[g] = -1;
        until_low[g] = INF;
        until_high[g] = -1;
        relief_low[g] = INF;
        relief_high[g] = -1;
        longest_low[g] = INF;
        longest_high[g] = -1;
      end
      hold_bytes_low = INF;
      hold_bytes_high = -1;
      entries = '0;
      any_entry = 0;
      codes = '0;
      events_set = '0;
      events_clear = '0;
      overruns_low = INF;
      overruns_high = -1;
      slack = 0;
      loose = 0;
      free_low = 0;
      zero_all = 0;
      skip = 0;
      valid = 0;
      opers.delete();
      admins.delete();
      change_times.delete();
    endfunction

    function void span(ref longint lo, ref longint hi, input longint value);
      if (value < lo) lo = value;
      if (value > hi) hi = value;
    endfunction

    function void merge(view_bounds o);
      check_set |= o.check_set;
      check_clear |= o.check_clear;
      may_open |= o.may_open;
      may_close |= o.may_close;
      may_relief |= o.may_relief;
      may_no_relief |= o.may_no_relief;
      short_set |= o.short_set;
      short_clear |= o.short_clear;
      hold_set |= o.hold_set;
      hold_clear |= o.hold_clear;
      active_set |= o.active_set;
      active_clear |= o.active_clear;
      running_set |= o.running_set;
      running_clear |= o.running_clear;
      step_set |= o.step_set;
      step_clear |= o.step_clear;
      pending_set |= o.pending_set;
      pending_clear |= o.pending_clear;
      known_set |= o.known_set;
      known_clear |= o.known_clear;
      for (int g = 0; g < NUM_PRIOS; g++) begin
        if (o.room_high[g] >= 0) begin
          span(room_low[g], room_high[g], o.room_low[g]);
          span(room_low[g], room_high[g], o.room_high[g]);
        end
        if (o.until_high[g] >= 0) begin
          span(until_low[g], until_high[g], o.until_low[g]);
          span(until_low[g], until_high[g], o.until_high[g]);
        end
        if (o.relief_high[g] >= 0) begin
          span(relief_low[g], relief_high[g], o.relief_low[g]);
          span(relief_low[g], relief_high[g], o.relief_high[g]);
        end
        if (o.longest_high[g] >= 0) begin
          span(longest_low[g], longest_high[g], o.longest_low[g]);
          span(longest_low[g], longest_high[g], o.longest_high[g]);
        end
      end
      if (o.hold_bytes_high >= 0) begin
        span(hold_bytes_low, hold_bytes_high, o.hold_bytes_low);
        span(hold_bytes_low, hold_bytes_high, o.hold_bytes_high);
      end
      entries |= o.entries;
      any_entry |= o.any_entry;
      codes |= o.codes;
      events_set |= o.events_set;
      events_clear |= o.events_clear;
      if (o.overruns_high >= 0) begin
        span(overruns_low, overruns_high, o.overruns_low);
        span(overruns_low, overruns_high, o.overruns_high);
      end
      if (o.slack > slack) slack = o.slack;
      loose |= o.loose;
      free_low |= o.free_low;
      zero_all |= o.zero_all;
      skip |= o.skip;
      valid |= o.valid;
      foreach (o.opers[i]) opers.push_back(o.opers[i]);
      foreach (o.admins[i]) admins.push_back(o.admins[i]);
      foreach (o.change_times[i]) change_times.push_back(o.change_times[i]);
    endfunction
  endclass

  // the schedule of one port: registers, lists, changes, steps and the view
  class gate_port_model;
    int port;
    bit du;
    localparam int HISTORY = 64;

    gate_cfg cfg;
    gate_cfg cfg_olds[$];
    longint settle_until;
    longint unchecked_until;
    longint loose_until;
    longint pass_until;
    bit zero_mark;

    gate_list admin;
    gate_list oper;
    bit running;
    bit ran;
    longint oper_start;
    bit oper_unknown;
    bit admin_unknown;

    bit pend;
    bit restart;
    gate_list pend_list;
    longint t0_lo, t0_hi;
    longint x_lo, x_hi;
    longint c_lo, c_hi;
    bit pinned;
    bit frozen;
    bit [NUM_PRIOS-1:0] frozen_may_open, frozen_may_closed;
    bit frozen_may_hold, frozen_may_nohold;
    bit [GATE_ENTRIES-1:0] frozen_entries;
    bit step_during_change;

    int code;
    longint change_time;
    bit [3:0] events;
    longint overruns;

    view_bounds history[HISTORY];

    // exact gate and hold values of the recent cycles, for the state kept over a step
    bit [NUM_PRIOS-1:0] recent_open[VIEW_LAG + 2];
    bit [NUM_PRIOS-1:0] recent_closed[VIEW_LAG + 2];
    bit recent_hold[VIEW_LAG + 2];
    bit recent_nohold[VIEW_LAG + 2];
    bit [GATE_ENTRIES-1:0] recent_entries[VIEW_LAG + 2];

    string failures[$];

    function new(int port);
      this.port = port;
      du = (port >= NUM_RU);
      foreach (history[i]) history[i] = new();
      core_reset(0);
    endfunction

    function void core_reset(longint cycle);
      gate_cfg inputs = cfg;
      cfg = new();
      cfg.enable = 0;
      cfg.admin_gates = 8'hFF;
      cfg.hold_advance = 0;
      cfg.hold_bytes = 0;
      cfg.rate = du ? GATE_RATE_DU_RESET : GATE_RATE_RU_RESET;
      cfg.allowance = 0;
      cfg.active = (inputs != null) ? inputs.active : 0;
      cfg.overhead = (inputs != null) ? inputs.overhead : WIRE_OVERHEAD_RESET;
      cfg_olds = {cfg.copy()};
      settle_until = cycle;
      unchecked_until = cycle;
      loose_until = cycle;
      pass_until = cycle;
      zero_mark = 0;
      admin = new();
      oper = new();
      running = 0;
      ran = 0;
      oper_start = 0;
      oper_unknown = 0;
      admin_unknown = 0;
      pend = 0;
      restart = 0;
      pend_list = null;
      pinned = 0;
      frozen = 0;
      step_during_change = 0;
      code = GATE_CHG_NONE;
      change_time = 0;
      events = 0;
      overruns = 0;
      foreach (history[i]) history[i].clear();
      foreach (recent_open[i]) begin
        recent_open[i] = 0;
        recent_closed[i] = 0;
        recent_hold[i] = 0;
        recent_nohold[i] = 1;
        recent_entries[i] = 0;
      end
    endfunction

    // lead and change time
    function longint lead(gate_cfg c);
      longint bytes = 9216 + c.overhead + (du ? 8 * CELL_BYTES : 2 * CELL_BYTES) + c.allowance;
      longint rate = c.rate_used();
      return GATE_WORK_NS + c.hold_advance + (bytes * (longint'(1) << GATE_RATE_FRAC_W) + rate - 1) / rate;
    endfunction

    function longint first_start(longint x, longint b, longint t);
      if (b >= x) return b;
      return x + ((t - ((x - b) % t)) % t);
    endfunction

    function void note(string text);
      failures.push_back(text);
    endfunction

    // the code of a CONFIG_CHANGE with [0]=1 seen at a tod between t_lo and t_hi
    function int config_change(longint t_lo, longint t_hi);
      int result;
      bit bad_interval = 0;
      for (int i = 0; i < int'(admin.length) && i < GATE_ENTRIES; i++)
        if (admin.interval[i] < GATE_MIN_NS) bad_interval = 1;
      if (pend) result = GATE_CHG_REFUSED_PENDING;
      else if (!cfg.enable) result = GATE_CHG_REFUSED_DISABLED;
      else if (admin.length == 0 || admin.length > GATE_ENTRIES) result = GATE_CHG_REFUSED_LENGTH;
      else if (bad_interval) result = GATE_CHG_REFUSED_INTERVAL;
      else if (admin.cycle < GATE_MIN_NS) result = GATE_CHG_REFUSED_CYCLE;
      else result = GATE_CHG_PENDING;
      code = result;
      if (result != GATE_CHG_PENDING) begin
        events[1] = 1;
        return result;
      end
      pend = 1;
      restart = 0;
      frozen = 0;
      step_during_change = 0;
      pend_list = admin.copy();
      zero_mark = 1;
      start_timing(t_lo, t_hi);
      return result;
    endfunction

    function void start_timing(longint t_lo, longint t_hi);
      longint l = lead(cfg);
      t0_lo = t_lo;
      t0_hi = t_hi;
      x_lo = t_lo + l;
      x_hi = t_hi + l;
      c_lo = first_start(x_lo, pend_list.base, pend_list.cycle);
      c_hi = first_start(x_hi, pend_list.base, pend_list.cycle);
      pinned = 0;
    endfunction

    // the change time read from the design, checked against the candidates
    function bit pin(longint seen);
      bit ok = pend && seen >= c_lo && seen <= c_hi &&
          (seen == pend_list.base || (seen > pend_list.base &&
          (seen - pend_list.base) % pend_list.cycle == 0));
      if (!pend) return 0;
      if (!ok) begin
        note($sformatf("port %0d: CHANGE_TIME 0x%0h, expected %0d..%0d (t0 %0d..%0d, lead %0d, base %0d, cycle %0d)",
                       port, seen, c_lo, c_hi, t0_lo, t0_hi, lead(cfg), pend_list.base, pend_list.cycle));
        seen = c_lo;
      end
      c_lo = seen;
      c_hi = seen;
      pinned = 1;
      return ok;
    endfunction

    // a change cancelled by the clear reads REFUSED_DISABLED, a restart leaves the code
    function void clear_enable();
      if (pend && !restart) code = GATE_CHG_REFUSED_DISABLED;
      running = 0;
      pend = 0;
      restart = 0;
      frozen = 0;
      if (ran) oper_unknown = 1;
    endfunction

    // one core cycle at tod t, with the events it raised
    function bit [3:0] advance(longint t, longint t_prev);
      bit [3:0] raised = 0;
      bit step = (t < t_prev || t - t_prev > GATE_STEP_NS);
      if (step && cfg.enable) begin
        events[2] = 1;
        raised[2] = 1;
        zero_mark = 1;
        if (pend || running) begin
          if (!pend) begin
            pend = 1;
            restart = 1;
            pend_list = oper;
          end else if (!restart) begin
            step_during_change = 1;
          end
          if (!frozen) begin
            frozen = 1;
            frozen_may_open = 0;
            frozen_may_closed = 0;
            frozen_may_hold = 0;
            frozen_may_nohold = 0;
            frozen_entries = 0;
            for (int i = 0; i < VIEW_LAG + 2; i++) begin
              frozen_may_open |= recent_open[i];
              frozen_may_closed |= recent_closed[i];
              if (i < HOLD_LAG + 2) begin
                frozen_may_hold |= recent_hold[i];
                frozen_may_nohold |= recent_nohold[i];
              end
              frozen_entries |= recent_entries[i];
            end
          end
          start_timing(t, t);
          x_hi = x_lo + 8;
          c_hi = first_start(x_hi, pend_list.base, pend_list.cycle);
        end
      end
      if (pend && (pinned || c_lo == c_hi) && t >= c_lo) begin
        if (!restart) begin
          if (ran) admin = oper.copy();
          else admin = new();
          admin_unknown = oper_unknown;
          oper_unknown = 0;
          oper = pend_list;
          code = GATE_CHG_DONE;
        end
        running = 1;
        ran = 1;
        oper_start = c_lo;
        change_time = c_lo;
        pend = 0;
        restart = 0;
        frozen = 0;
        step_during_change = 0;
        events[0] = 1;
        raised[0] = 1;
        zero_mark = 1;
      end else if (pend && !pinned && c_lo != c_hi && t >= c_lo) begin
        note($sformatf("port %0d: the change time is not known to the model at tod %0d", port, t));
        pinned = 1;
      end
      return raised;
    endfunction

    // one case of the view at time t
    function void eval_one(view_bounds b, longint t, gate_cfg c, int mode, longint cut);
      longint rate = c.rate_used();
      longint slack = ((VIEW_LAG * TOD_STEP_MAX * rate) >> GATE_RATE_FRAC_W) + 2;
      int j = 0;
      int first = 0;
      longint start = 0;
      bit [NUM_PRIOS-1:0] opens;
      bit hold_now = 0;
      bit hold_either = 0;

      if (slack > b.slack) b.slack = slack;
      if (!c.enable) begin
        b.check_clear = 1;
        b.may_open = '1;
        b.short_clear = '1;
        b.hold_clear = 1;
        b.running_clear = 1;
        b.any_entry = 1;
        return;
      end
      b.check_set = 1;
      if (c.active) b.active_set = 1;
      else b.active_clear = 1;
      b.span(b.hold_bytes_low, b.hold_bytes_high, c.hold_bytes);

      if (running && mode < 3) begin
        longint k = (t - oper_start) / oper.cycle;
        start = oper_start + k * oper.cycle;
        j = oper.locate(t - start);
        first = (k == 0) ? 0 : 1;
        opens = oper.seg_gates[j];
        b.entries[oper.seg_entry[j]] = 1;
      end else begin
        opens = c.admin_gates;
        if (!running) b.any_entry = 1;
      end
      if (running) b.running_set = 1;
      else b.running_clear = 1;

      for (int g = 0; g < NUM_PRIOS; g++) begin
        longint close_at = INF;
        longint open_at = INF;
        bit may_open = opens[g];
        bit may_closed = !opens[g];
        if (mode == 3 || mode == 4) begin
          may_open = frozen_may_open[g];
          may_closed = frozen_may_closed[g];
          close_at = cut;
          open_at = cut;
          if (mode == 4 && pend_list.seg_gates[0][g])
            close_at = (pend_list.close_rel[0][g] == INF) ? INF : cut + pend_list.close_rel[0][g];
        end else if (running) begin
          if (opens[g]) close_at = (oper.close_rel[j][g] == INF) ? INF : start + oper.close_rel[j][g];
          else open_at = (oper.open_rel[j][g] == INF) ? INF : start + oper.open_rel[j][g];
        end
        if (mode == 1) begin
          if (cut < close_at) close_at = cut;
          if (cut < open_at) open_at = cut;
        end else if (mode == 2) begin
          if (close_at >= cut && pend_list.seg_gates[0][g]) begin
            close_at = (pend_list.close_rel[0][g] == INF) ? INF : cut + pend_list.close_rel[0][g];
          end else if (cut < close_at) begin
            close_at = cut;
          end
          if (cut < open_at) open_at = cut;
        end
        if (may_open) begin
          longint room = c.view_bytes((close_at == INF) ? INF : close_at - t - GATE_MARGIN_NS);
          b.may_open[g] = 1;
          b.span(b.room_low[g], b.room_high[g], room);
          if (mode == 0 && running && oper.relief[first][j][g]) begin
            b.may_relief[g] = 1;
            b.span(b.relief_low[g], b.relief_high[g], c.view_bytes(oper.relief_ns[first][j][g]));
            if (first == 0) b.may_no_relief[g] = 1;
          end else begin
            b.may_no_relief[g] = 1;
          end
        end
        if (may_closed) begin
          b.may_close[g] = 1;
          b.span(b.until_low[g], b.until_high[g], c.view_bytes((open_at == INF) ? INF : open_at - t - GATE_MARGIN_NS));
        end
        if (running) begin
          longint run = oper.longest_ns[g];
          b.span(b.longest_low[g], b.longest_high[g], c.view_bytes((run == INF) ? INF : run - GATE_MARGIN_NS));
          if (run != INF && c.to_bytes(run) < 9216 + c.overhead + c.allowance) b.short_set[g] = 1;
          else b.short_clear[g] = 1;
        end else begin
          b.span(b.longest_low[g], b.longest_high[g], BYTES_MAX);
          b.short_clear[g] = 1;
        end
      end

      // hold
      if (!c.active || !running) begin
        hold_now = 0;
      end else if (mode >= 3) begin
        if (frozen_may_hold) b.hold_set = 1;
        if (frozen_may_nohold) b.hold_clear = 1;
        return;
      end else if (oper.hold_state[first][j]) begin
        hold_now = 1;
      end else if (oper.next_hold_rel[j] != INF) begin
        longint rise = start + oper.next_hold_rel[j] - c.hold_advance;
        hold_now = (t >= rise);
        if (t >= rise - 4 && t < rise + 1) hold_either = 1;
      end
      if ((mode == 1 || mode == 2) && c.active && t + c.hold_advance + 4 >= cut) hold_either = 1;
      if (hold_now || hold_either) b.hold_set = 1;
      if (!hold_now || hold_either) b.hold_clear = 1;
    endfunction

    // every case of this cycle, into a record of the history
    function view_bounds record(longint cycle, longint t);
      view_bounds b = history[cycle % HISTORY];
      gate_cfg cases[$];
      b.clear();
      b.valid = 1;
      cases.push_back(cfg);
      if (cycle <= settle_until) foreach (cfg_olds[i]) cases.push_back(cfg_olds[i]);
      foreach (cases[i]) begin
        if (!pend) begin
          eval_one(b, t, cases[i], 0, INF);
        end else if (frozen) begin
          eval_one(b, t, cases[i], 3, x_lo);
          eval_one(b, t, cases[i], 3, x_hi);
          eval_one(b, t, cases[i], 3, c_lo);
          eval_one(b, t, cases[i], 3, c_hi);
          if (step_during_change) begin
            eval_one(b, t, cases[i], 4, c_lo);
            eval_one(b, t, cases[i], 4, c_hi);
          end
        end else begin
          if (t < t0_hi + GATE_WORK_NS + 16) begin
            eval_one(b, t, cases[i], 1, x_lo);
            eval_one(b, t, cases[i], 1, x_hi);
          end
          eval_one(b, t, cases[i], 2, c_lo);
          eval_one(b, t, cases[i], 2, c_hi);
        end
      end
      if (cycle <= unchecked_until) b.skip = 1;
      if (cycle <= loose_until) b.loose = 1;
      if (zero_mark) b.zero_all = 1;
      zero_mark = 0;

      // until the pass has taken a new setting, any value up to the highest of the settings
      if (cycle <= pass_until) b.free_low = 1;

      // exact values of this cycle for a later step
      for (int i = VIEW_LAG + 1; i > 0; i--) begin
        recent_open[i] = recent_open[i-1];
        recent_closed[i] = recent_closed[i-1];
        recent_hold[i] = recent_hold[i-1];
        recent_nohold[i] = recent_nohold[i-1];
        recent_entries[i] = recent_entries[i-1];
      end
      recent_open[0] = b.may_open;
      recent_closed[0] = b.may_close;
      recent_hold[0] = b.hold_set;
      recent_nohold[0] = b.hold_clear;
      recent_entries[0] = b.entries;

      // status registers
      b.codes[code] = 1;
      if (pend && !restart) b.pending_set = 1;
      else if (pend) {b.pending_set, b.pending_clear} = 2'b11;
      else b.pending_clear = 1;
      if (pend && !restart) begin
        if (t < t0_hi + GATE_WORK_NS + 16) b.known_clear = 1;
        b.known_set = 1;
      end else begin
        {b.known_set, b.known_clear} = 2'b11;
      end
      if (frozen && restart) b.step_set = 1;
      else if (frozen) {b.step_set, b.step_clear} = 2'b11;
      else b.step_clear = 1;
      if (frozen) b.entries |= frozen_entries;
      b.events_set = events;
      b.events_clear = ~events;
      b.overruns_low = overruns;
      b.overruns_high = overruns;
      b.change_times.push_back(pend ? (pinned ? c_lo : -1) : change_time);
      b.opers.push_back(oper);
      b.admins.push_back(admin);
      return b;
    endfunction

    // the union of the records from cycle first to cycle last
    function void window(view_bounds u, longint first, longint last);
      u.clear();
      if (last - first >= HISTORY) first = last - HISTORY + 1;
      for (longint k = first; k <= last; k++) begin
        if (k < 0) continue;
        if (history[k % HISTORY].valid) u.merge(history[k % HISTORY]);
      end
    endfunction
  endclass
