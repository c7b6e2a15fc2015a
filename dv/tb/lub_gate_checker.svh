class lub_gate_frame;
  int port;
  int queue;
  int id;
  stream_e stream;
  int length;
  longint in_cycle;
  longint present_cycle;
  longint end_cycle;
  longint first_taken;
  bit preempted;
endclass

// the gate checks of every port against the gate model: frames inside open windows, overruns,
// hold timing, preemptable data under hold, and frames held back while they fit
class lub_gate_checker;
  // cycles of pipeline on either side of an expected hold edge, and of start latency
  localparam int HoldSlack = 4;

  // cycles from the start decision of a frame to its first beat presented, on top of the three
  // cycles of the gate state; only a start under too_long relies on the state
  localparam int StartSlack = 8;
  localparam int IdleBound = 64;

  lub_model model;
  lub_coverage coverage;
  lub_scoreboard scoreboard;

  bit hold_now[NumPorts];
  longint hold_rise[NumPorts];
  longint edge_cycle[NumPorts][$];
  bit edge_value[NumPorts][$];
  int fragments[NumPorts];
  longint first_taken[NumPorts];
  lub_gate_frame frames[$];

  // results
  int windows_checked;
  int windows_skipped;
  int preempted_skipped;
  int delayed_skipped;
  int overruns_sure[NumPorts];
  int overruns_maybe[NumPorts];
  int hold_cycles_checked;
  int idle_checked;
  int hold_errors[NumPorts];
  int preempt_errors[NumPorts];
  bit checked_final;

  function new(lub_model model, lub_coverage coverage);
    this.model = model;
    this.coverage = coverage;
    foreach (hold_now[p]) begin
      edge_cycle[p].push_back(0);
      edge_value[p].push_back(1'b0);
    end
  endfunction

  function lub_gate_port port_model(int port);
    return model.gate[port];
  endfunction

  // hold output of a port as the MAC samples it, every cycle
  function void hold_seen(int port, bit value);
    if (value == hold_now[port]) return;
    hold_now[port] = value;
    edge_cycle[port].push_back(cycle_count);
    edge_value[port].push_back(value);
    if (value) begin
      hold_rise[port] = cycle_count;
      coverage.sample_gate_hold_streams(port, scoreboard.egress_busy[port][STREAM_EXPRESS],
                                        scoreboard.egress_busy[port][STREAM_PREEMPT]);
    end
  endfunction

  // no preemptable data once HOLD_ADVANCE has passed after hold rose
  function void preempt_taken(int port, bit first);
    lub_gate_segment segment;
    longint since;
    if (first) first_taken[port] = cycle_count;
    if (!hold_now[port]) return;
    segment = port_model(port).segment_at(cycle_count);
    since = model.tod.at(cycle_count) - model.tod.at(hold_rise[port]);
    if (since >= segment.hold_advance && !port_model(port).blurred(hold_rise[port], cycle_count) &&
        !model.tod.step_within(hold_rise[port], cycle_count)) begin
      if (preempt_errors[port]++ < 4) begin
        fail($sformatf("port %0d took preemptable data %0d ns after hold rose (HOLD_ADVANCE %0d)",
                       port, since, segment.hold_advance));
      end
    end
  endfunction

  function void frame(int port, int queue, int id, stream_e stream, int length, longint in_cycle,
                      longint present_cycle, longint end_cycle);
    lub_gate_frame record;
    lub_gate_segment segment;
    segment = port_model(port).segment_at(present_cycle);
    if (!segment.check() && port_model(port).segment_at(end_cycle).kind == GSEG_OFF) return;
    record = new();
    record.port = port;
    record.queue = queue;
    record.id = id;
    record.stream = stream;
    record.length = length;
    record.in_cycle = in_cycle;
    record.present_cycle = present_cycle;
    record.end_cycle = end_cycle;
    record.preempted = stream == STREAM_PREEMPT && fragments[port] > 1;
    record.first_taken = stream == STREAM_PREEMPT ? first_taken[port] : present_cycle;
    frames.push_back(record);
  endfunction

  // bytes at the segment's rate that a frame needs before a close, beyond the frames ahead
  function longint need_ns(lub_gate_segment segment, int length, int ahead);
    return gate_ns_up(length + segment.overhead + ahead + segment.allowance, segment.rate) +
        GateMarginNs;
  endfunction

  // the open run of a gate around a cycle, across segments whose gate stays open: the last
  // cycle of the run and the tod of its close (GateNever when it never closes)
  function void open_run(int port, int g, longint cycle, output bit open, output longint last,
                         output longint close, output bit hard);
    bit check;
    longint stays;
    lub_gate_segment segment;
    lub_gate_port gate;
    gate = port_model(port);
    segment = gate.segment_at(cycle);
    gate.state_at(cycle, g, check, open, stays, hard);
    last = stays;
    close = GateNever;
    if (!open) return;

    // in a list the close is found in tod, so that an entry shorter than a cycle counts, and a
    // run that reaches the end of its segment goes on while the next keeps the gate open
    if (segment.kind == GSEG_LIST) begin
      close = gate.close_after(segment, model.tod.at(cycle), g);
      hard = 1'b0;
      for (int hop = 0; hop < 8; hop++) begin
        lub_gate_segment next;
        longint at;
        at = close < GateNever ?
            model.tod.first_at(close, cycle > segment.from ? cycle : segment.from,
                               segment.to < cycle + 1_000_000_000 ? segment.to :
                                            cycle + 1_000_000_000) : -1;
        if (at >= 0) begin
          last = at - 1;
          return;
        end
        if (segment.to >= GateNever) begin
          last  = GateNever;
          close = GateNever;
          return;
        end
        next = gate.segment_at(segment.to + 1);
        case (next.kind)
          GSEG_LIST: begin
            close = gate.close_after(next, model.tod.at(next.from), g);
            if (close == model.tod.at(next.from)) begin
              last = segment.to;
              return;
            end
            segment = next;
          end
          GSEG_OFF: begin
            last  = GateNever;
            close = GateNever;
            return;
          end
          default: begin
            if (!next.gates[g]) begin
              last  = segment.to;
              close = model.tod.at(next.from);
            end else begin
              last  = next.to;
              close = next.to < GateNever ? model.tod.at(next.to + 1) : GateNever;
              hard  = next.hard_end;
            end
            return;
          end
        endcase
      end
      last = segment.to;
      return;
    end
    while (!hard && stays < GateNever) begin
      bit next_open;
      gate.state_at(stays + 1, g, check, next_open, stays, hard);
      if (!next_open) break;
      last = stays;
    end
    if (last < GateNever) begin
      segment = gate.segment_at(last + 1);
      close = model.tod.at(last + 1);
      if (segment.kind == GSEG_LIST && segment.from == last + 1) close = segment.start;
    end
  endfunction

  // cycles of [from, to] in which a frame of this length could not start for its gate: closed,
  // or open with too little time left, taking one whole frame ahead of it on its stream
  function int schedule_cycles(int port, int queue, int length, longint from, longint to);
    longint c;
    int count;
    int g;
    g = queue % NumPrios;
    c = from;
    count = 0;
    while (c <= to) begin
      bit check;
      bit open;
      bit hard;
      longint stays;
      longint last;
      longint close;
      lub_gate_segment segment;
      segment = port_model(port).segment_at(c);
      if (!segment.check()) begin
        c = segment.to + 1;
        continue;
      end
      port_model(port).state_at(c, g, check, open, stays, hard);
      if (stays > to) stays = to;
      if (!open) count += stays - c + 1;
      else begin
        longint fit_last;
        open_run(port, g, c, open, last, close, hard);
        if (close < GateNever) begin
          fit_last = model.tod.first_at(close - need_ns(segment, length, MaxFrame + segment.overhead) + 1,
                                        c, stays);
          if (fit_last >= 0) count += stays - fit_last + 1;
        end
      end
      c = stays + 1;
    end
    return count;
  endfunction

  function bit too_long(lub_gate_segment segment, int g, int length, int slack);
    longint longest;
    longest = segment.longest_bytes(g);
    if (longest >= GateNever) return 1'b0;
    return length + segment.overhead > longest + slack;
  endfunction

  function void check_window(lub_gate_frame record);
    lub_gate_segment segment;
    lub_gate_port gate;
    int g;
    longint c;
    g = record.queue % NumPrios;
    gate = port_model(record.port);
    segment = gate.segment_at(record.present_cycle);
    if (gate.blurred(record.present_cycle - HoldSlack, record.end_cycle) ||
        model.tod.step_within(record.present_cycle - 1, record.end_cycle)) begin
      windows_skipped++;
      if (segment.check() && record.present_cycle >= gate.overrun_clear_cycle &&
          too_long(segment, g, record.length, -2))
        overruns_maybe[record.port]++;
      return;
    end
    if (!segment.check()) return;
    // A preemptable frame may also start through the relief of a close under hold, and during a
    // restart the room of a frozen gate runs to the restart time, so either start may be no
    // overrun.
    if (record.present_cycle >= gate.overrun_clear_cycle) begin
      if (too_long(segment, g, record.length, 2) && segment.kind == GSEG_LIST &&
          !(record.stream == STREAM_PREEMPT && segment.active && segment.list.has_hold()))
        overruns_sure[record.port]++;
      else if (too_long(segment, g, record.length, -2)) overruns_maybe[record.port]++;
    end

    // the first beat needs an open gate, a few cycles before it for a frame too long for any
    // window
    begin
      bit check;
      bit open;
      bit hard;
      longint stays;
      gate.state_at(record.present_cycle, g, check, open, stays, hard);
      if (!open && too_long(segment, g, record.length, -2)) begin
        for (int back = 1; back <= 3 + StartSlack && !open; back++) begin
          gate.state_at(record.present_cycle - back, g, check, open, stays, hard);
        end
      end
      if (!open) begin
        fail($sformatf(
             "port %0d started frame %0d (%0d bytes, priority %0d, %s) at tod %0d (cycle %0d) with its gate closed, %s",
             record.port, record.id, record.length, g, record.stream.name(),
             model.tod.at(record.present_cycle), record.present_cycle,
             gate.describe(record.present_cycle)));
        return;
      end
    end
    if (too_long(segment, g, record.length, -2)) return;
    if (record.preempted) begin
      preempted_skipped++;
      return;
    end

    // A preemptable frame that hold kept off the wire goes out at the release, so its window
    // starts at its first beat taken. One that waited for express frames on the wire is not
    // checked, since the MAC sends express frames first.
    c = record.present_cycle;
    if (record.stream == STREAM_PREEMPT && record.first_taken > record.present_cycle + 4) begin
      if (hold_within(record.port, record.present_cycle, record.first_taken)) c = record.first_taken;
      else begin
        delayed_skipped++;
        return;
      end
    end

    // open from the first beat presented to the last beat taken, the last cycle being the
    // sampling slack of tod
    windows_checked++;
    begin
      bit open;
      bit hard;
      longint last;
      longint close;
      open_run(record.port, g, c, open, last, close, hard);
      if (!open) begin
        fail($sformatf(
             "port %0d frame %0d (%0d bytes, priority %0d, %s) from tod %0d to %0d: gate closed at tod %0d, %s",
             record.port, record.id, record.length, g, record.stream.name(),
             model.tod.at(record.present_cycle), model.tod.at(record.end_cycle),
             model.tod.at(c), gate.describe(c)));
      end else if (last < record.end_cycle - 1) begin
        fail($sformatf(
             "port %0d frame %0d (%0d bytes, priority %0d, %s) from tod %0d to %0d runs over the %s at tod %0d, %s",
             record.port, record.id, record.length, g, record.stream.name(),
             model.tod.at(record.present_cycle), model.tod.at(record.end_cycle),
             hard ? "restart" : "close of its gate", close >= GateNever ? model.tod.at(last + 1) : close,
             gate.describe(record.present_cycle)));
      end
    end
  endfunction

  // a frame alone on its port, not paused, whose gate was open with room for it for more than
  // IdleBound cycles before it started
  function void check_idle(lub_gate_frame record, longint ready);
    lub_gate_segment segment;
    lub_gate_port gate;
    int g;
    longint c;
    g = record.queue % NumPrios;
    gate = port_model(record.port);
    if (record.present_cycle - ready <= IdleBound) return;
    if (gate.blurred(ready, record.present_cycle) ||
        model.tod.step_within(ready, record.present_cycle) ||
        scoreboard.paused_during(record.port, ready, record.present_cycle))
      return;
    segment = gate.segment_at(ready);
    if (!segment.check() || gate.segment_at(record.present_cycle) != segment) return;
    if (record.stream == STREAM_PREEMPT && segment.active) return;
    if (too_long(segment, g, record.length, -2)) return;
    idle_checked++;
    c = ready;
    while (c < record.present_cycle - IdleBound) begin
      bit open;
      bit hard;
      longint last;
      longint close;
      longint fit_last;
      open_run(record.port, g, c, open, last, close, hard);
      if (open) begin
        fit_last = close >= GateNever ? record.present_cycle :
            model.tod.first_at(close - need_ns(segment, record.length, 0) + 1, c,
                               record.present_cycle) - 1;
        if (fit_last < -1) fit_last = record.present_cycle;
        if (fit_last - c > IdleBound) begin
          fail($sformatf(
               "port %0d held back frame %0d (%0d bytes, priority %0d) from tod %0d to %0d with its gate open and room for it until tod %0d",
               record.port, record.id, record.length, g, model.tod.at(c),
               model.tod.at(record.present_cycle), close));
          return;
        end
      end
      if (last >= GateNever) break;
      c = last + 1;
    end
  endfunction

  // hold against the model over every segment, outside HoldSlack cycles of each expected edge
  function void check_hold(int port, longint last_cycle);
    lub_gate_port gate;
    gate = port_model(port);
    foreach (gate.segments[s]) begin
      lub_gate_segment segment;
      longint c;
      longint to;
      segment = gate.segments[s];
      to = segment.to < last_cycle ? segment.to : last_cycle;

      // the next list may need hold before its change time
      if (segment.to < GateNever) to -= segment.hold_advance * 2 / 5 + HoldSlack;
      c = segment.from;
      while (c <= to && hold_errors[port] < 4) begin
        bit value;
        longint next_time;
        longint stays;
        gate.hold_expect(segment, c, value, next_time);
        stays = to;
        if (next_time < GateNever) begin
          stays = model.tod.first_at(next_time, c, to) - 1;
          if (stays < c - 1) stays = to;
        end
        if (stays < c) stays = c;
        if (segment.kind != GSEG_FROZEN || !segment.active) begin
          trace_check(port, c + HoldSlack, stays - HoldSlack, value);
        end
        c = stays + 1;
      end
    end
  endfunction

  function int edge_index(int port, longint cycle);
    int low;
    int high;
    low  = 0;
    high = edge_cycle[port].size() - 1;
    while (low < high) begin
      int middle;
      middle = (low + high + 1) / 2;
      if (edge_cycle[port][middle] <= cycle) low = middle;
      else high = middle - 1;
    end
    return low;
  endfunction

  // hold was high at some cycle of [from, to]
  function bit hold_within(int port, longint from, longint to);
    int i;
    i = edge_index(port, from);
    if (edge_value[port][i]) return 1'b1;
    return i + 1 < edge_cycle[port].size() && edge_cycle[port][i+1] <= to;
  endfunction

  // the recorded hold over [from, to], outside the cycles whose expected state is not known
  function void trace_check(int port, longint from, longint to, bit value);
    lub_gate_port gate;
    longint c;
    gate = port_model(port);
    c = from;
    while (c <= to) begin
      bit in_blur;
      longint stop;
      in_blur = 1'b0;
      stop = to;
      foreach (gate.blur_from[i]) begin
        if (gate.blur_from[i] <= c && gate.blur_to[i] >= c) begin
          in_blur = 1'b1;
          c = gate.blur_to[i] + 1;
          break;
        end
        if (gate.blur_from[i] > c && gate.blur_from[i] - 1 < stop) stop = gate.blur_from[i] - 1;
      end
      if (in_blur) continue;
      trace_range(port, c, stop, value);
      c = stop + 1;
    end
  endfunction

  function void trace_range(int port, longint from, longint to, bit value);
    int i;
    hold_cycles_checked += to - from + 1;
    i = edge_index(port, from);
    while (i < edge_cycle[port].size() && edge_cycle[port][i] <= to) begin
      if (edge_value[port][i] != value) begin
        longint at;
        at = edge_cycle[port][i] > from ? edge_cycle[port][i] : from;
        hold_errors[port]++;
        fail($sformatf("port %0d hold %0d at tod %0d, expected %0d from tod %0d to %0d", port,
                       edge_value[port][i], model.tod.at(at), value, model.tod.at(from),
                       model.tod.at(to)));
        return;
      end
      i++;
    end
  endfunction

  // every frame and hold checked once the run is over; overruns seen are given by the caller
  function void final_check(longint overruns_seen[NumPorts], bit overruns_read);
    longint ready[NumPorts];
    checked_final = 1'b1;
    foreach (ready[p]) ready[p] = 0;
    foreach (frames[i]) check_window(frames[i]);

    // the wire of a port is free for a frame once the frame before it on the port has ended
    frames.sort(f) with (f.present_cycle);
    foreach (frames[i]) begin
      lub_gate_frame record;
      bit alone;
      record = frames[i];
      alone = 1'b1;
      for (int j = i + 1; j < frames.size() && frames[j].present_cycle <= record.present_cycle +
           IdleBound; j++) begin
        if (frames[j].port == record.port) alone = 1'b0;
      end
      for (int j = i - 1; j >= 0 && j >= i - 64; j--) begin
        if (frames[j].port == record.port && frames[j].end_cycle > record.in_cycle + 40)
          alone = 1'b0;
      end
      if (alone) begin
        longint from;
        from = record.in_cycle + 40 > ready[record.port] ? record.in_cycle + 40 : ready[record.port];
        check_idle(record, from);
      end
      if (record.end_cycle > ready[record.port]) ready[record.port] = record.end_cycle;
    end
    for (int p = 0; p < NumPorts; p++) check_hold(p, cycle_count - 1);
    if (overruns_read) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (overruns_seen[p] < overruns_sure[p] ||
            overruns_seen[p] > overruns_sure[p] + overruns_maybe[p]) begin
          fail($sformatf("port %0d GATE_OVERRUNS %0d, expected %0d to %0d", p, overruns_seen[p],
                         overruns_sure[p], overruns_sure[p] + overruns_maybe[p]));
        end
        if (overruns_seen[p] > 0) coverage.sample_gate_overrun(p);
        if (overruns_seen[p] + overruns_sure[p] + overruns_maybe[p] > 0) begin
          $display("METRIC gate_overruns_port%0d=%0d (model %0d sure, %0d possible)", p,
                   overruns_seen[p], overruns_sure[p], overruns_maybe[p]);
        end
      end
    end
    $display("gate checks: %0d windows checked, %0d skipped near a setting change or step, %0d preempted, %0d preemptable frames behind express frames, %0d idle waits checked, %0d hold cycles checked",
             windows_checked, windows_skipped, preempted_skipped, delayed_skipped, idle_checked,
             hold_cycles_checked);
  endfunction
endclass
