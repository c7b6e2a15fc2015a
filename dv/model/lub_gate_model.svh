  // time-aware gates
  localparam int GateEntries = 32;
  localparam bit [15:0] RegGateBase = 16'h6000;
  localparam bit [8:0] GateCtrl = 9'h000;
  localparam bit [8:0] GateAdminBaseLo = 9'h004;
  localparam bit [8:0] GateAdminBaseHi = 9'h008;
  localparam bit [8:0] GateAdminCycle = 9'h00C;
  localparam bit [8:0] GateAdminLength = 9'h010;
  localparam bit [8:0] GateConfigChange = 9'h014;
  localparam bit [8:0] GateChangeStatus = 9'h018;
  localparam bit [8:0] GateOperState = 9'h01C;
  localparam bit [8:0] GateOperBaseLo = 9'h020;
  localparam bit [8:0] GateOperBaseHi = 9'h024;
  localparam bit [8:0] GateOperCycle = 9'h028;
  localparam bit [8:0] GateOperLength = 9'h02C;
  localparam bit [8:0] GateChangeTimeLo = 9'h030;
  localparam bit [8:0] GateChangeTimeHi = 9'h034;
  localparam bit [8:0] GateHoldAdvance = 9'h038;
  localparam bit [8:0] GateHoldBytes = 9'h03C;
  localparam bit [8:0] GateRate = 9'h040;
  localparam bit [8:0] GateAllowance = 9'h044;
  localparam bit [8:0] GateOverruns = 9'h048;
  localparam bit [8:0] GateShortGates = 9'h04C;
  localparam bit [8:0] GateEvents = 9'h050;
  localparam bit [8:0] GateEntryBase = 9'h100;
  localparam longint GateMinNs = 64;
  localparam longint GateStepNs = 64;
  localparam longint GateWorkNs = 4096;
  localparam longint GateMarginNs = 32;
  localparam longint GateNever = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam int GatePassCycles = 256;
  localparam int GateOpSet = 0;
  localparam int GateOpHold = 1;
  localparam int GateOpRelease = 2;

  typedef enum int {
    GATE_CODE_NONE = 0,
    GATE_CODE_PENDING = 1,
    GATE_CODE_DONE = 2,
    GATE_CODE_REFUSED_PENDING = 3,
    GATE_CODE_REFUSED_LENGTH = 4,
    GATE_CODE_REFUSED_INTERVAL = 5,
    GATE_CODE_REFUSED_CYCLE = 6,
    GATE_CODE_REFUSED_DISABLED = 7
  } gate_code_e;

  typedef enum int {
    GSEG_OFF,
    GSEG_ADMIN,
    GSEG_LIST,
    GSEG_FROZEN
  } gate_seg_e;

  function automatic bit [15:0] gate_reg(int port, bit [8:0] offset);
    return RegGateBase + 16'(port * 'h200) + 16'(offset);
  endfunction

  // bytes at a rate of bytes per ns with 12 fraction bits
  function automatic longint gate_bytes(longint ns, int rate);
    if (ns >= GateNever) return GateNever;
    return ns * (rate == 0 ? 1 : rate) / 4096;
  endfunction

  function automatic longint gate_ns_up(longint bytes, int rate);
    int effective;
    effective = rate == 0 ? 1 : rate;
    return (bytes * 4096 + effective - 1) / effective;
  endfunction

  class lub_gate_list;
    longint base;
    longint cycle_time;
    int length;
    bit [7:0] gates[GateEntries];
    int op[GateEntries];
    longint interval[GateEntries];

    function lub_gate_list copy();
      lub_gate_list other;
      other = new();
      other.base = base;
      other.cycle_time = cycle_time;
      other.length = length;
      other.gates = gates;
      other.op = op;
      other.interval = interval;
      return other;
    endfunction

    function longint start_of(int i);
      longint start;
      start = 0;
      for (int j = 0; j < i; j++) start += interval[j];
      return start;
    endfunction

    // the last entry that runs in a cycle; later ones are cut
    function int last_entry();
      longint start;
      int last;
      start = 0;
      last  = 0;
      for (int i = 0; i < length; i++) begin
        if (start >= cycle_time) break;
        last = i;
        start += interval[i];
      end
      return last;
    endfunction

    function int entry_at(longint offset);
      longint start;
      int found;
      start = 0;
      found = 0;
      for (int i = 0; i < length; i++) begin
        if (start > offset || start >= cycle_time) break;
        found = i;
        start += interval[i];
      end
      return found;
    endfunction

    function longint end_of(int i);
      longint next;
      if (i == last_entry()) return cycle_time;
      next = start_of(i + 1);
      return next < cycle_time ? next : cycle_time;
    endfunction

    function int op_of(int i);
      return op[i] == 3 ? GateOpSet : op[i];
    endfunction

    // hold state while entry i runs; it is clear when the list starts
    function bit hold_in(int i, bit first_cycle);
      bit state;
      state = 1'b0;
      if (!first_cycle) begin
        for (int j = 0; j <= last_entry(); j++) begin
          if (op_of(j) == GateOpHold) state = 1'b1;
          if (op_of(j) == GateOpRelease) state = 1'b0;
        end
      end
      for (int j = 0; j <= i; j++) begin
        if (op_of(j) == GateOpHold) state = 1'b1;
        if (op_of(j) == GateOpRelease) state = 1'b0;
      end
      return state;
    endfunction

    function bit has_hold();
      for (int j = 0; j <= last_entry(); j++) if (op_of(j) == GateOpHold) return 1'b1;
      return 1'b0;
    endfunction

    // the longest open run of a gate in ns, over two cycles so that a run across the cycle end
    // counts whole
    function longint longest(int g);
      longint run;
      longint best;
      bit closed;
      run = 0;
      best = 0;
      closed = 1'b0;
      for (int k = 0; k < 2; k++) begin
        for (int i = 0; i <= last_entry(); i++) begin
          if (gates[i][g]) begin
            run += end_of(i) - start_of(i);
            if (run > best) best = run;
          end else begin
            closed = 1'b1;
            run = 0;
          end
        end
      end
      return closed ? best : GateNever;
    endfunction

    // the first cycle start at or after both the base time and x
    function longint change_time(longint x);
      if (base >= x) return base;
      return x + ((cycle_time - ((x - base) % cycle_time)) % cycle_time);
    endfunction
  endclass

  // one stretch of a port's schedule in core cycles, with the settings in force during it
  class lub_gate_segment;
    gate_seg_e kind;
    longint from;
    longint to;
    bit [7:0] gates;
    lub_gate_list list;
    longint start;
    longint close_time;
    bit hard_end;
    bit hold;
    bit active;
    longint hold_advance;
    int rate;
    int allowance;
    int overhead;

    function lub_gate_segment copy();
      lub_gate_segment other;
      other = new();
      other.kind = kind;
      other.from = from;
      other.to = to;
      other.gates = gates;
      other.list = list;
      other.start = start;
      other.close_time = close_time;
      other.hard_end = hard_end;
      other.hold = hold;
      other.active = active;
      other.hold_advance = hold_advance;
      other.rate = rate;
      other.allowance = allowance;
      other.overhead = overhead;
      return other;
    endfunction

    function bit check();
      return kind != GSEG_OFF;
    endfunction

    // longest open run of a gate in bytes, before the allowance and margin
    function longint longest_bytes(int g);
      longint ns;
      if (kind != GSEG_LIST && !(kind == GSEG_FROZEN && list != null)) return GateNever;
      ns = list.longest(g);
      if (ns >= GateNever) return GateNever;
      return gate_bytes(ns, rate) - allowance - gate_bytes(GateMarginNs, rate);
    endfunction
  endclass

  class lub_gate_port;
    int port;
    bit gate_en;
    lub_tod_model tod;

    // registers
    bit enable;
    bit [7:0] admin_gates;
    lub_gate_list admin;
    lub_gate_list oper;
    lub_gate_list next;
    bit running;
    bit ever_ran;
    bit pending;
    bit step_pending;
    bit time_known;
    int code;
    longint change_time;
    longint change_low;
    longint change_high;
    longint hold_advance;
    int hold_bytes;
    int rate;
    int allowance;
    bit [3:0] events;
    int overhead;
    bit active;

    // schedule and the cycles whose state is not known exactly
    lub_gate_segment segments[$];
    longint blur_from[$];
    longint blur_to[$];
    longint last_change_cycle;
    longint search_from;
    longint known_after;
    longint overrun_clear_cycle;
    int changes_done;
    int refusals;
    int steps_seen;
    int restarts;

    function new(int port, bit gate_en, lub_tod_model tod);
      this.port = port;
      this.gate_en = gate_en;
      this.tod = tod;
      overhead = WireOverhead;
      active = 1'b0;
      core_reset(0);
    endfunction

    function void core_reset(longint cycle);
      lub_gate_segment off;
      enable = 1'b0;
      admin_gates = 8'hFF;
      admin = new();
      oper = new();
      next = null;
      running = 1'b0;
      ever_ran = 1'b0;
      pending = 1'b0;
      step_pending = 1'b0;
      time_known = 1'b0;
      code = GATE_CODE_NONE;
      change_time = 0;
      change_low = 0;
      change_high = 0;
      hold_advance = 0;
      hold_bytes = 0;
      rate = port < NumRu ? 'h3200 : 'hC800;
      allowance = 0;
      events = '0;
      active = 1'b0;
      overhead = WireOverhead;
      last_change_cycle = -1000;
      overrun_clear_cycle = cycle;
      if (segments.size() > 0) segments[$].to = cycle - 1;
      off = new();
      off.kind = GSEG_OFF;
      off.from = cycle;
      off.to = GateNever;
      stamp(off);
      segments.push_back(off);
      blur(cycle - 8, cycle + 8);
    endfunction

    function void stamp(lub_gate_segment segment);
      segment.active = active;
      segment.hold_advance = hold_advance;
      segment.rate = rate;
      segment.allowance = allowance;
      segment.overhead = overhead;
    endfunction

    function void blur(longint from, longint to);
      blur_from.push_back(from);
      blur_to.push_back(to);
    endfunction

    function bit blurred(longint from, longint to);
      foreach (blur_from[i]) if (blur_from[i] <= to && blur_to[i] >= from) return 1'b1;
      return 1'b0;
    endfunction

    // a new segment from a cycle on, ending the one before
    function void begin_segment(lub_gate_segment segment, longint cycle);
      while (segments.size() > 1 && segments[$].from >= cycle) void'(segments.pop_back());
      segments[$].to = cycle - 1;
      segment.from = cycle;
      segment.to = GateNever;
      segments.push_back(segment);
    endfunction

    // the settings of the current segment changed from a cycle on
    function void restamp(longint cycle);
      lub_gate_segment segment;
      segment = segments[$].copy();
      stamp(segment);
      segment.hard_end = segments[$].hard_end;
      begin_segment(segment, cycle);
    endfunction

    function string describe(longint cycle);
      lub_gate_segment segment;
      segment = segment_at(cycle);
      return $sformatf("%s segment from cycle %0d to %0d, gates %h, list start %0d cycle %0d",
                       segment.kind.name(), segment.from, segment.to, segment.gates, segment.start,
                       segment.list != null ? segment.list.cycle_time : 0);
    endfunction

    function lub_gate_segment segment_at(longint cycle);
      for (int i = segments.size() - 1; i >= 0; i--) if (segments[i].from <= cycle) return segments[i];
      return segments[0];
    endfunction

    function longint lead();
      longint fifo;
      fifo = port < NumRu ? 2 * 128 : 8 * 128;
      return GateWorkNs + hold_advance + gate_ns_up(MaxFrame + overhead + fifo + allowance, rate);
    endfunction

    // a change or restart takes effect at the first cycle at or past its time
    function void settle(longint cycle);
      longint at;
      lub_gate_segment segment;
      if (!(pending || step_pending) || !time_known) return;
      at = tod.first_at(change_time, search_from > segments[$].from ? search_from : segments[$].from,
                        cycle);
      if (at < 0) return;
      segment = new();
      segment.kind = GSEG_LIST;
      segment.list = next;
      segment.start = change_time;
      stamp(segment);
      begin_segment(segment, at);
      if (pending) begin
        if (ever_ran) admin = oper.copy();
        else admin = new();
        ever_ran = 1'b1;
        code = GATE_CODE_DONE;
        changes_done++;
      end else restarts++;
      oper = next;
      next = null;
      running = 1'b1;
      pending = 1'b0;
      step_pending = 1'b0;
      events[0] = 1'b1;
      last_change_cycle = at;
      blur(at - 4, at + 4);
    endfunction

    function bit admin_register(bit [8:0] offset);
      return offset inside {GateAdminBaseLo, GateAdminBaseHi, GateAdminCycle, GateAdminLength} ||
          offset >= GateEntryBase;
    endfunction

    function bit mapped(bit [8:0] offset);
      return offset <= GateEvents || offset >= GateEntryBase;
    endfunction

    function bit read_only(bit [8:0] offset);
      return offset inside {GateChangeStatus, GateOperState, GateOperBaseLo, GateOperBaseHi,
          GateOperCycle, GateOperLength, GateChangeTimeLo, GateChangeTimeHi, GateShortGates};
    endfunction

    // a register write that took effect at some core cycle of [from, to]; returns PSLVERR
    function bit write(bit [8:0] offset, bit [31:0] data, longint from, longint to);
      int entry;
      settle(from);
      if (!gate_en) return 1'b0;
      if (!mapped(offset) || read_only(offset)) return 1'b1;
      if (admin_register(offset) && pending) return 1'b1;
      entry = (offset - GateEntryBase) / 8;
      if (offset >= GateEntryBase) begin
        if (offset[2]) admin.interval[entry] = data;
        else begin
          admin.gates[entry] = data[7:0];
          admin.op[entry] = data[9:8];
        end
        return 1'b0;
      end
      case (offset)
        GateCtrl: write_ctrl(data, from, to);
        GateAdminBaseLo: admin.base[31:0] = data;
        GateAdminBaseHi: admin.base[63:32] = data;
        GateAdminCycle: admin.cycle_time = data;
        GateAdminLength: admin.length = data[5:0];
        GateConfigChange: if (data[0]) config_change(from, to);
        GateHoldAdvance: begin
          hold_advance = data;
          restamp(to);
          blur(from, to + GatePassCycles);
        end
        GateHoldBytes: hold_bytes = data[13:0];
        GateRate: begin
          rate = data[15:0];
          restamp(to);
          blur(from, to + GatePassCycles);
        end
        GateAllowance: begin
          allowance = data[15:0];
          restamp(to);
          blur(from, to + GatePassCycles);
        end
        GateOverruns: overrun_clear_cycle = to;
        GateEvents: events &= ~data[3:0];
        default: ;
      endcase
      return 1'b0;
    endfunction

    function void write_ctrl(bit [31:0] data, longint from, longint to);
      lub_gate_segment segment;
      bit was_enabled;
      was_enabled = enable;
      enable = data[0];
      admin_gates = data[15:8];
      blur(from, to + GatePassCycles);
      if (!enable) begin
        if (pending) code = GATE_CODE_REFUSED_DISABLED;
        running = 1'b0;
        pending = 1'b0;
        step_pending = 1'b0;
        next = null;
        if (segments[$].kind != GSEG_OFF) begin
          segment = new();
          segment.kind = GSEG_OFF;
          stamp(segment);
          begin_segment(segment, to);
        end
      end else if (!running && !(was_enabled && segments[$].kind == GSEG_FROZEN)) begin
        segment = new();
        segment.kind = GSEG_ADMIN;
        segment.gates = admin_gates;
        stamp(segment);
        begin_segment(segment, to);
      end
    endfunction

    function void config_change(longint from, longint to);
      int refusal;
      refusal = -1;
      if (pending || step_pending) refusal = GATE_CODE_REFUSED_PENDING;
      else if (!enable) refusal = GATE_CODE_REFUSED_DISABLED;
      else if (admin.length == 0 || admin.length > GateEntries) refusal = GATE_CODE_REFUSED_LENGTH;
      else begin
        for (int i = 0; i < admin.length; i++) begin
          if (admin.interval[i] < GateMinNs) refusal = GATE_CODE_REFUSED_INTERVAL;
        end
        if (refusal < 0 && admin.cycle_time < GateMinNs) refusal = GATE_CODE_REFUSED_CYCLE;
      end
      if (refusal >= 0) begin
        code = refusal;
        events[1] = 1'b1;
        refusals++;
        return;
      end
      code = GATE_CODE_PENDING;
      pending = 1'b1;
      next = admin.copy();
      search_from = from;
      change_low = next.change_time(tod.at(from) + lead());
      change_high = next.change_time(tod.at(to) + lead());
      time_known = change_low == change_high;
      change_time = change_low;
      known_after = tod.at(to) + GateWorkNs + 64;
    endfunction

    // CHANGE_TIME as read: it must be the change time of some cycle of the write
    function string learn_change_time(longint value);
      if (!(pending || step_pending)) return "";
      if (time_known) begin
        if (value != change_time)
          return $sformatf("CHANGE_TIME %0d, expected %0d", value, change_time);
        return "";
      end
      if (value < change_low || value > change_high ||
          (value != next.base && (value < next.base || (value - next.base) % next.cycle_time != 0)))
        return $sformatf("CHANGE_TIME %0d, expected a cycle start from %0d to %0d", value, change_low,
                         change_high);
      change_time = value;
      time_known  = 1'b1;
      return "";
    endfunction

    // gate states as the check sees them at a cycle
    function bit [7:0] gates_at(lub_gate_segment segment, longint cycle);
      longint t;
      longint offset;
      case (segment.kind)
        GSEG_OFF: return 8'hFF;
        GSEG_ADMIN, GSEG_FROZEN: return segment.gates;
        default: begin
          t = tod.at(cycle);
          if (t < segment.start) return segment.list.gates[0];
          offset = (t - segment.start) % segment.list.cycle_time;
          return segment.list.gates[segment.list.entry_at(offset)];
        end
      endcase
    endfunction

    // a time step seen at a cycle
    function void step(longint cycle);
      lub_gate_segment segment;
      settle(cycle - 1);
      if (!gate_en || !enable) return;
      events[2] = 1'b1;
      steps_seen++;
      blur(cycle - 4, cycle + 4);
      if (!running && !pending) return;
      if (!pending) begin
        step_pending = 1'b1;
        next = oper.copy();
      end
      change_time = next.change_time(tod.at(cycle) + lead());
      time_known = 1'b1;
      known_after = tod.at(cycle) + GateWorkNs + 64;
      search_from = cycle;
      if (segments[$].kind == GSEG_LIST) begin
        segment = new();
        segment.kind = GSEG_FROZEN;
        segment.list = segments[$].list;
        segment.gates = gates_at(segments[$], cycle - 1);
        segment.hold = hold_at(segments[$], cycle - 1);
        stamp(segment);
        begin_segment(segment, cycle);
      end
      if (segments[$].kind == GSEG_FROZEN) segments[$].hard_end = !pending;
    endfunction

    function void set_active(bit value, longint from, longint to);
      settle(from);
      if (value == active) return;
      active = value;
      restamp(to);
      blur(from, to + 8);
    endfunction

    function void set_overhead(int value, longint from, longint to);
      settle(from);
      if (value == overhead) return;
      overhead = value;
      restamp(to);
      blur(from, to + GatePassCycles);
    endfunction

    // the state of gate g at a cycle, and the last cycle it keeps it within its segment; hard is
    // set when that end is a close of every gate
    function void state_at(longint cycle, int g, output bit check, output bit open,
                           output longint stays, output bit hard);
      lub_gate_segment segment;
      longint t;
      longint offset;
      longint cycle_start;
      longint flip;
      longint at;
      int i;
      bit state;
      segment = segment_at(cycle);
      check = segment.check();
      hard = segment.hard_end;
      stays = segment.to;
      case (segment.kind)
        GSEG_OFF: open = 1'b1;
        GSEG_ADMIN, GSEG_FROZEN: open = segment.gates[g];
        default: begin
          t = tod.at(cycle);
          offset = (t - segment.start) % segment.list.cycle_time;
          cycle_start = t - offset;
          i = segment.list.entry_at(offset);
          state = segment.list.gates[i][g];
          open = state;
          hard = 1'b0;

          // the next entry boundary where the gate changes, at most two cycles on
          flip = GateNever;
          for (int k = 0; k < 3 && flip == GateNever; k++) begin
            for (int j = (k == 0 ? i + 1 : 0); j <= segment.list.last_entry(); j++) begin
              if (segment.list.gates[j][g] != state) begin
                flip = cycle_start + k * segment.list.cycle_time + segment.list.start_of(j);
                break;
              end
            end
          end
          if (flip != GateNever) begin
            at = tod.first_at(flip, cycle, segment.to < cycle + 1_000_000_000 ? segment.to :
                                          cycle + 1_000_000_000);
            if (at >= 0) begin
              stays = at - 1;
              hard  = 1'b0;
            end else hard = segment.hard_end;
          end else hard = segment.hard_end;
        end
      endcase
    endfunction

    // the tod at which gate g next closes in a list segment, from a time at which it is open;
    // an entry shorter than a core cycle closes it too
    function longint close_after(lub_gate_segment segment, longint t, int g);
      longint offset;
      longint cycle_start;
      int i;
      offset = (t - segment.start) % segment.list.cycle_time;
      cycle_start = t - offset;
      i = segment.list.entry_at(offset);
      if (!segment.list.gates[i][g]) return t;
      for (int k = 0; k < 3; k++) begin
        for (int j = (k == 0 ? i + 1 : 0); j <= segment.list.last_entry(); j++) begin
          if (!segment.list.gates[j][g])
            return cycle_start + k * segment.list.cycle_time + segment.list.start_of(j);
        end
      end
      return GateNever;
    endfunction

    // hold as the design should drive it at a cycle, and the next tod at which that may change
    function bit hold_at(lub_gate_segment segment, longint cycle);
      longint next_time;
      bit value;
      hold_expect(segment, cycle, value, next_time);
      return value;
    endfunction

    function void hold_expect(lub_gate_segment segment, longint cycle, output bit value,
                              output longint next_time);
      longint t;
      longint offset;
      longint cycle_start;
      longint first;
      int i;
      bit first_cycle;
      value = 1'b0;
      next_time = GateNever;
      if (segment.kind == GSEG_FROZEN) begin
        value = segment.hold && segment.active;
        return;
      end
      if (segment.kind != GSEG_LIST || !segment.active) return;
      t = tod.at(cycle);
      offset = (t - segment.start) % segment.list.cycle_time;
      cycle_start = t - offset;
      first_cycle = cycle_start == segment.start;
      i = segment.list.entry_at(offset);
      value = segment.list.hold_in(i, first_cycle);
      next_time = cycle_start + segment.list.end_of(i);

      // the rise ahead of a set-and-hold entry, however many entries lie between
      if (segment.list.has_hold()) begin
        for (longint k = 0; k <= segment.hold_advance / segment.list.cycle_time + 1 && k < 4096; k++) begin
          for (int j = (k == 0 ? i + 1 : 0); j <= segment.list.last_entry(); j++) begin
            longint start;
            if (segment.list.op_of(j) != GateOpHold) continue;
            start = cycle_start + k * segment.list.cycle_time + segment.list.start_of(j);
            if (start - segment.hold_advance <= t) value = 1'b1;
            else if (start - segment.hold_advance < next_time) next_time = start - segment.hold_advance;
          end
        end
      end
    endfunction

    // register reads; mask gives the bits that are predicted
    function bit predict(bit [8:0] offset, longint from, longint to, output bit [31:0] value,
                         output bit [31:0] mask);
      int entry;
      lub_gate_segment segment;
      settle(from);
      value = '0;
      mask = '1;
      if (!gate_en) return 1'b1;
      if (!mapped(offset)) return 1'b1;
      entry = (offset - GateEntryBase) / 8;
      if (offset >= GateEntryBase) begin
        if (offset[2]) value = admin.interval[entry];
        else value = {22'd0, 2'(admin.op[entry]), admin.gates[entry]};
        if (last_change_cycle >= from - 8 && last_change_cycle <= to + 8) mask = '0;
        return 1'b1;
      end
      case (offset)
        GateCtrl: value = {16'd0, admin_gates, 7'd0, enable};
        GateAdminBaseLo: value = admin.base[31:0];
        GateAdminBaseHi: value = admin.base[63:32];
        GateAdminCycle: value = admin.cycle_time;
        GateAdminLength: value = admin.length;
        GateConfigChange: value = '0;
        GateChangeStatus: begin
          value = {26'd0, time_known && (pending || step_pending), pending, 4'(code)};
          if ((pending || step_pending) && (!time_known || tod.at(from) < known_after))
            mask = 32'h1F;
        end
        GateOperState: begin
          value = {21'd0, step_pending, 1'b0, running, 8'd0};
          mask = 32'h0000_0500;
        end
        GateOperBaseLo: value = oper.base[31:0];
        GateOperBaseHi: value = oper.base[63:32];
        GateOperCycle: value = oper.cycle_time;
        GateOperLength: value = oper.length;
        GateChangeTimeLo: begin
          value = change_time[31:0];
          if ((!time_known || tod.at(from) < known_after) && (pending || step_pending)) mask = '0;
        end
        GateChangeTimeHi: begin
          value = change_time[63:32];
          if ((!time_known || tod.at(from) < known_after) && (pending || step_pending)) mask = '0;
        end
        GateHoldAdvance: value = hold_advance;
        GateHoldBytes: value = hold_bytes;
        GateRate: value = rate;
        GateAllowance: value = allowance;
        GateOverruns: mask = '0;
        GateShortGates: begin
          segment = segments[$];
          for (int g = 0; g < NumPrios; g++) begin
            value[g] = running && oper.longest(g) < GateNever &&
                gate_bytes(oper.longest(g), rate) < MaxFrame + overhead + allowance;
          end
          mask = 32'hFF;
          if (from < blur_to[$]) mask = '0;
        end
        GateEvents: begin
          value = {28'd0, events};
          mask = 32'h7;
        end
        default: ;
      endcase
      // a change that took effect during the read
      if (last_change_cycle >= from - 8 && last_change_cycle <= to + 8) begin
        if (offset inside {GateChangeStatus, GateOperState, GateOperBaseLo, GateOperBaseHi,
            GateOperCycle, GateOperLength, GateAdminBaseLo, GateAdminBaseHi, GateAdminCycle,
            GateAdminLength, GateEvents}) mask = '0;
      end
      if ((pending || step_pending) && time_known && tod.at(to) + 16 >= change_time &&
          offset inside {GateChangeStatus, GateOperState, GateOperBaseLo, GateOperBaseHi,
          GateOperCycle, GateOperLength, GateAdminBaseLo, GateAdminBaseHi, GateAdminCycle,
          GateAdminLength, GateEvents})
        mask = '0;
      return 1'b1;
    endfunction
  endclass
