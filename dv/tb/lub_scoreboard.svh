class lub_egress_record;
  int port;
  int queue;
  int id;
  int length;
  bit lossless;
  stream_e stream;
  longint present_cycle;
  longint end_cycle;
  longint in_cycle;

  // the residence bound it was checked against, or -1
  int bound = -1;
endclass

typedef struct {
  longint rx_frames;
  longint rx_bytes;
  longint rx_errors;
  longint rx_drops;
  longint rx_drops_extra;
  longint tx_frames;
  longint tx_bytes;
  longint txp_frames;
  longint txp_bytes;
} port_counts_t;

typedef struct {
  longint enq_frames;
  longint deq_frames;
  longint drop_frames;
  longint drop_frames_extra;
  longint enq_bytes;
  longint either_frames;
  longint either_bytes;
} queue_counts_t;

class lub_scoreboard;
  localparam int HistoryDepth = 256;

  lub_model model;
  lub_coverage coverage;
  lub_gate_checker gates;

  lub_frame sent[int];
  lub_frame active[int];

  // frames the model admits or may admit that have not yet left every queue
  bit open_frames[int];
  lub_frame pending[$];

  // flushed copies that the design may not have made, by frame and queue
  bit flushed_maybe[longint];
  bit window_open;
  longint window_start;

  // egress streams between a first beat and a last, the last beat of each port, and ingress
  // frames that ended lately
  bit egress_busy[NumPorts][NumStreams];
  int egress_id[NumPorts][NumStreams];
  longint last_egress[NumPorts];
  int recent_ends[$];

  // order checks
  int expected[int][$];
  int awaited[int][$];
  int last_queue_arrival[int];
  int last_flow_arrival[longint];

  // every copy of a frame leaves under the epoch of its first copy
  lub_outcome copy_outcome[int];
  int multicast_flow_checked;

  // copies seen at egress by frame and port, counted apart from the model's record of them, and
  // copies that a later frame showed were refused, by frame and queue
  int copies_seen[longint];
  bit copies_refused[longint];
  int copies_checked;

  // egress history per port
  lub_egress_record history[NumPorts][$];
  longint pause_cycle[NumPorts][$];
  bit [7:0] pause_value[NumPorts][$];

  // first beat presented and last beat taken, by frame
  longint start_of[int];
  longint end_of[int];
  int stream_checked;
  int stream_slack;

  // A register write changes the design's streams during its access, and the model only when it
  // ends, so a frame that fails the stream check while one is in flight is checked again after it.
  bit write_in_flight;
  lub_model_frame deferred_result[$];
  lub_frame deferred_frame[$];
  int deferred_port[$];
  stream_e deferred_stream[$];
  longint deferred_present[$];

  // cycles in which a MAC held an offered express beat, as runs of cycles
  longint held_from[NumPorts][$];
  longint held_to[NumPorts][$];
  bit held_trimmed[NumPorts];

  // residence and checks
  bit bound_check;
  int bound_checked;
  int bound_unknown;
  int bound_worst_margin;
  int tuser_checked;
  longint delivered_frames;
  longint delivered_bytes[NumPorts];
  longint queue_bytes[NumQueues];
  longint queue_frames[NumQueues];
  int lossless_drops;
  int admission_drops;
  bit resync_due[NumPorts];
  longint keep_fault_bytes[NumPorts];
  int bad_frames[NumPorts];

  longint histogram[NumPrios][16];

  // first era whose counters are compared
  int count_era;

  // byte logs for the throughput windows
  bit log_rates;
  int offered_port[$];
  int offered_bytes[$];
  longint offered_cycle[$];
  int sent_port[$];
  int sent_queue[$];
  int sent_bytes[$];
  longint sent_cycle[$];

  function new(lub_model model, lub_coverage coverage);
    this.model = model;
    this.coverage = coverage;
    begin
      string state;
      state = process::self().get_randstate();
      gates = new(model, coverage);
      process::self().set_randstate(state);
    end
    gates.scoreboard = this;
    bound_check = 1'b1;
    bound_worst_margin = 1 << 30;
    stream_slack = 16;
    foreach (pause_cycle[p]) begin
      pause_cycle[p].push_back(0);
      pause_value[p].push_back(8'h00);
    end
    foreach (last_egress[p]) last_egress[p] = -(longint'(1) << 40);
    clear_statistics();
  endfunction

  function void clear_statistics();
    delivered_frames = 0;
    foreach (delivered_bytes[p]) delivered_bytes[p] = 0;
    foreach (queue_bytes[q]) begin
      queue_bytes[q]  = 0;
      queue_frames[q] = 0;
    end
  endfunction

  // ingress side
  function void frame_started(lub_frame frame);
    model.epochs_now(frame.epochs);
    active[frame.id] = frame;
  endfunction

  function void frame_ended(lub_frame frame);
    active.delete(frame.id);
    sent[frame.id] = frame;
    if (frame.cut) return;

    // the first frame to end on a port after a core reset is the one the port discards
    frame.resync = resync_due[frame.port];
    resync_due[frame.port] = 1'b0;
    if (window_open) pending.push_back(frame);
    else process(frame);
  endfunction

  function void process(lub_frame frame);
    lub_model_frame result;
    byte unsigned bytes[$];
    int key;
    frame.presented(bytes);
    note_open(frame);
    result = model.ingress(
        frame.id,
        frame.port,
        frame.bytes_per_beat,
        frame.keeps,
        bytes,
        frame.tuser,
        frame.epochs,
        frame.first_cycle,
        frame.last_cycle,
        frame.resync
    );
    if (!frame.resync) coverage.sample_frame(frame);
    if (result.verdict == VERDICT_MAYBE && result.drop == DROP_ADMISSION &&
        result.outcomes.size() == 1) begin
      int read_ids[$];
      int credit;
      credit = release_credit(frame, read_ids);
      model.sure_drop(result, credit, read_ids);
    end
    recent_ends.push_back(frame.id);
    while (model.frames.exists(recent_ends[0]) &&
           model.frames[recent_ends[0]].last_cycle + 64 < frame.last_cycle) begin
      void'(recent_ends.pop_front());
    end
    if (result.verdict == VERDICT_DROP) begin
      coverage.sample_drop(result.drop);
      // the verdict alone fails a frame that comes out, so its bytes are not kept
      frame.data.delete();
      frame.keeps.delete();
      return;
    end
    open_frames[frame.id] = 1'b1;
    if (log_rates) begin
      foreach (result.outcomes[0].queues[i]) begin
        offered_port.push_back(result.outcomes[0].queues[i] / NumPrios);
        offered_bytes.push_back(result.length);
        offered_cycle.push_back(frame.last_cycle);
      end
    end
    foreach (result.outcomes[i]) begin
      foreach (result.outcomes[i].queues[j]) begin
        awaited[frame.port*128+result.outcomes[i].queues[j]].push_back(frame.id);
      end
    end
    if (result.outcomes.size() == 1 && result.verdict == VERDICT_ADMIT && !model.held(
            result.outcomes[0], frame.first_cycle
        )) begin
      foreach (result.outcomes[0].queues[i]) begin
        if (result.copy_maybe.exists(result.outcomes[0].queues[i])) continue;
        key = frame.port * 128 + result.outcomes[0].queues[i];
        expected[key].push_back(frame.id);
      end
    end
  endfunction

  // what the design may have freed, or never taken, by the time a frame's last cell was decided
  // and the model still counts: the frame on the wire of each egress port (read_ids when known,
  // a whole frame otherwise) and one that may have started behind it, and the last cells of
  // frames whose ends came close enough to be decided after this one
  function int release_credit(lub_frame frame, ref int read_ids[$]);
    int credit;
    bit may_start[NumPorts];
    credit = model.admission_slack;
    read_ids.delete();
    foreach (egress_busy[p, s]) begin
      if (!egress_busy[p][s]) continue;
      if (egress_id[p][s] >= 0 && model.frames.exists(egress_id[p][s]))
        read_ids.push_back(egress_id[p][s]);
      else credit += cells_of(MaxFrame);
    end
    foreach (may_start[p]) may_start[p] = 1'b0;
    foreach (open_frames[id]) begin
      lub_model_frame result;
      result = model.frames[id];
      if (result.reset_era != model.reset_era || result.last_cycle > frame.last_cycle) continue;
      foreach (result.outcomes[i]) begin
        foreach (result.outcomes[i].queues[j]) begin
          int queue;
          queue = result.outcomes[i].queues[j];
          if (result.sent_queues.exists(queue) || result.flushed.exists(queue)) continue;
          if (!paused_throughout(queue / NumPrios, queue % NumPrios, result.last_cycle,
                                 frame.last_cycle))
            may_start[queue/NumPrios] = 1'b1;
        end
      end
    end
    foreach (may_start[p]) if (may_start[p]) credit += cells_of(MaxFrame);
    foreach (recent_ends[i]) begin
      if (model.frames.exists(recent_ends[i]) &&
          model.frames[recent_ends[i]].last_cycle + 24 >= frame.last_cycle) begin
        credit += 2;
      end
    end
    return credit;
  endfunction

  // frames that had begun by the end of this one and that the model has not yet charged
  function void note_open(lub_frame frame);
    model.clear_open();
    foreach (active[id]) begin
      if (id != frame.id && active[id].first_cycle <= frame.last_cycle)
        add_open(active[id], frame.last_cycle);
    end
    foreach (pending[i]) begin
      if (pending[i].id != frame.id && pending[i].first_cycle <= frame.last_cycle)
        add_open(pending[i], frame.last_cycle);
    end
  endfunction

  // a port takes at most one beat a cycle, so an open frame holds no more than it could have sent
  function void add_open(lub_frame frame, longint horizon);
    byte unsigned header[$];
    longint reach;
    int position;
    if (frame.resync || frame.cut) return;

    // the classification fields lie in the first cell
    position = 0;
    foreach (frame.keeps[b]) begin
      for (int i = 0; i < frame.bytes_per_beat; i++) begin
        if (frame.keeps[b][i])
          header.push_back(position + i < frame.data.size() ? frame.data[position+i] : 8'h00);
      end
      position += frame.bytes_per_beat;
      if (header.size() >= CellBytes) break;
    end
    reach = (horizon - frame.first_cycle + 1) * frame.bytes_per_beat;
    if (reach > frame.data.size()) reach = frame.data.size();
    model.add_open(frame.port, header, int'(reach), frame.epochs);
  endfunction

  // commit window: frames that begin in it may take either epoch
  function void open_window();
    window_open = 1'b1;
    window_start = cycle_count;
    model.commit_window = 1'b1;
  endfunction

  function void close_window(bit accepted);
    int old_epoch;
    model.commit_window = 1'b0;
    window_open = 1'b0;
    if (accepted) model.commit_accept(window_start);
    else begin
      old_epoch = model.epoch;
      foreach (active[id]) prune(active[id], old_epoch);
      foreach (pending[i]) prune(pending[i], old_epoch);
    end
    while (pending.size() > 0) process(pending.pop_front());
  endfunction

  function void prune(lub_frame frame, int keep_epoch);
    int kept[$];
    foreach (frame.epochs[i]) if (frame.epochs[i] == keep_epoch) kept.push_back(keep_epoch);
    if (kept.size() == 0) kept.push_back(keep_epoch);
    frame.epochs = kept;
  endfunction

  // a core reset loses every frame in flight
  function void core_reset();
    foreach (active[id]) active[id].cut = 1'b1;
    while (pending.size() > 0) process(pending.pop_front());
    window_open = 1'b0;
    open_frames.delete();
    expected.delete();
    awaited.delete();
    last_queue_arrival.delete();
    last_flow_arrival.delete();
    copy_outcome.delete();
    copies_seen.delete();
    copies_refused.delete();
    foreach (history[p]) history[p].delete();
    foreach (egress_busy[p, s]) egress_busy[p][s] = 1'b0;
    recent_ends.delete();
    foreach (histogram[c, b]) histogram[c][b] = 0;
    foreach (resync_due[p]) resync_due[p] = 1'b1;
    model.core_reset();
    begin
      string state;
      state = process::self().get_randstate();
      foreach (model.gate[p]) model.gate[p].core_reset(cycle_count);
      process::self().set_randstate(state);
    end
    count_era = model.reset_era;
  endfunction

  // pause history
  function void pause_changed(int port, bit [7:0] value, longint cycle);
    pause_cycle[port].push_back(cycle);
    pause_value[port].push_back(value);
    if (pause_cycle[port].size() > 256) begin
      void'(pause_cycle[port].pop_front());
      void'(pause_value[port].pop_front());
    end
  endfunction

  function bit paused_throughout(int port, int prio, longint from, longint to);
    bit [7:0] value;
    int start;
    if (to < from) return 1'b0;
    start = 0;
    for (int i = 0; i < pause_cycle[port].size(); i++) if (pause_cycle[port][i] <= from) start = i;
    value = pause_value[port][start];
    if (!value[prio]) return 1'b0;
    for (int i = start + 1; i < pause_cycle[port].size(); i++) begin
      if (pause_cycle[port][i] > to) break;
      if (!pause_value[port][i][prio]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit paused_during(int port, longint from, longint to);
    for (int i = 0; i < pause_cycle[port].size(); i++) begin
      if (pause_cycle[port][i] >= from && pause_cycle[port][i] <= to) return 1'b1;
    end
    for (int i = pause_cycle[port].size() - 1; i >= 0; i--) begin
      if (pause_cycle[port][i] <= from) return pause_value[port][i] != 0;
    end
    return 1'b0;
  endfunction

  // egress side
  function void egress_started(int port, stream_e stream = STREAM_EXPRESS);
    egress_busy[port][stream] = 1'b1;
    egress_id[port][stream] = -1;
  endfunction

  function void egress_identified(int port, stream_e stream, int id);
    int other;
    int queue;
    egress_id[port][stream] = id;

    // a queue has open frames on one stream at a time
    other = egress_id[port][1-stream];
    if (!egress_busy[port][1-stream] || other < 0) return;
    queue = only_queue(id, port);
    if (queue >= 0 && queue == only_queue(other, port)) begin
      fail($sformatf("port %0d started frame %0d of queue %0d on the %s stream while frame %0d of that queue was open on the other",
                     port, id, queue, stream == STREAM_EXPRESS ? "express" : "preemptable", other));
    end
  endfunction

  // the one queue of a port that a frame can leave from, or -1
  function int only_queue(int id, int port);
    int found;
    found = -1;
    if (!model.frames.exists(id)) return -1;
    foreach (model.frames[id].outcomes[i]) begin
      if (model.frames[id].outcomes[i].drop != DROP_NONE) continue;
      foreach (model.frames[id].outcomes[i].queues[j]) begin
        int queue;
        queue = model.frames[id].outcomes[i].queues[j];
        if (queue / NumPrios != port) continue;
        if (found >= 0 && found != queue) return -1;
        found = queue;
      end
    end
    return found;
  endfunction

  // MAC time: an express beat offered and not taken
  function void express_held(int port, longint cycle);
    if (held_to[port].size() > 0 && held_to[port][$] == cycle - 1) held_to[port][$] = cycle;
    else begin
      held_from[port].push_back(cycle);
      held_to[port].push_back(cycle);
      if (held_from[port].size() > 16384) begin
        void'(held_from[port].pop_front());
        void'(held_to[port].pop_front());
        held_trimmed[port] = 1'b1;
      end
    end
  endfunction

  // MAC time of a port's express stream in a span of cycles, or -1 when the runs kept do not
  // reach back that far
  function int express_held_between(int port, longint from, longint to);
    int total;
    if (held_trimmed[port] && (held_from[port].size() == 0 || held_from[port][0] > from)) return -1;
    total = 0;
    for (int i = held_from[port].size() - 1; i >= 0; i--) begin
      longint first;
      longint last;
      if (held_to[port][i] < from) break;
      first = held_from[port][i] > from ? held_from[port][i] : from;
      last  = held_to[port][i] < to ? held_to[port][i] : to;
      if (last >= first) total += int'(last - first + 1);
    end
    return total;
  endfunction

  // a queue is selected only while its stream is the configured one, so a frame leaves on a
  // stream that one of its possible queues on the port was configured for between its arrival
  // and its first beat; stream_slack covers the cycles the design takes to see a change
  function void check_stream(int port, lub_model_frame result, stream_e stream, lub_frame frame,
                             longint present_cycle);
    bit [NumStreams-1:0] allowed;
    longint from;
    int queues[$];
    from = frame.last_cycle - stream_slack;
    allowed = '0;
    foreach (result.outcomes[i]) begin
      if (result.outcomes[i].drop != DROP_NONE) continue;
      if (copy_outcome.exists(result.id) && copy_outcome[result.id] != result.outcomes[i]) continue;
      foreach (result.outcomes[i].queues[j]) begin
        int queue;
        queue = result.outcomes[i].queues[j];
        if (queue / NumPrios != port) continue;
        queues.push_back(queue);
        allowed |= model.streams_configured(queue, from, present_cycle);
      end
    end
    if (!allowed[stream] && write_in_flight) begin
      deferred_result.push_back(result);
      deferred_frame.push_back(frame);
      deferred_port.push_back(port);
      deferred_stream.push_back(stream);
      deferred_present.push_back(present_cycle);
      return;
    end
    stream_checked++;
    if (!allowed[stream]) begin
      fail($sformatf(
           "port %0d sent %s from queues %p on the %s stream, configured %s since %0d (strict %0d, PREEMPT %h)",
           port, frame.describe(), queues, stream == STREAM_EXPRESS ? "express" : "preemptable",
           allowed[STREAM_EXPRESS] ? "express" : "preemptable", from,
           queues.size() > 0 ? model.strict[queues[0]] : 0,
           {model.preempt_active[port], model.preempt_mask[port]}));
    end
  endfunction

  function void write_started();
    write_in_flight = 1'b1;
  endfunction

  // after the model has taken the write
  function void write_ended();
    write_in_flight = 1'b0;
    while (deferred_result.size() > 0) begin
      check_stream(deferred_port.pop_front(), deferred_result.pop_front(), deferred_stream.pop_front(),
                   deferred_frame.pop_front(), deferred_present.pop_front());
    end
  endfunction

  function void egress(int port, byte unsigned data[$], bit [15:0] tuser, longint present_cycle,
                       longint end_cycle, bit backpressure, stream_e stream = STREAM_EXPRESS);
    int id;
    lub_frame frame;
    lub_model_frame result;
    lub_outcome outcome;
    int queue;
    int key;
    longint flow_key;
    longint residence;
    lub_egress_record record;
    lub_egress_record previous;
    bit held;
    bit chosen_in_order;
    bit bound_applies;

    egress_busy[port][stream] = 1'b0;
    last_egress[port] = end_cycle;
    if (data.size() < 12) begin
      fail($sformatf("port %0d sent a frame of %0d bytes, too short to identify", port, data.size()
           ));
      return;
    end
    id = {data[8], data[9], data[10], data[11]};
    copies_seen[longint'(id) * NumPorts + port]++;
    if (copies_seen[longint'(id) * NumPorts + port] > 1) begin
      fail($sformatf("port %0d sent frame %0d %0d times, and a port sends one copy of a frame",
                     port, id, copies_seen[longint'(id) * NumPorts + port]));
    end
    if (!model.frames.exists(id)) begin
      // a frame still in the commit window is classified now
      foreach (pending[i]) begin
        if (pending[i].id == id) begin
          process(pending[i]);
          pending.delete(i);
          break;
        end
      end
    end
    if (!sent.exists(id) || !model.frames.exists(id)) begin
      if (sent.exists(id) && sent[id].cut) begin
        fail($sformatf("port %0d sent frame %0d, which a core reset cut at ingress", port, id));
      end else begin
        fail($sformatf("port %0d sent unknown frame id %0d", port, id));
      end
      return;
    end
    frame  = sent[id];
    result = model.frames[id];
    if (result.reset_era != model.reset_era) begin
      fail($sformatf("port %0d sent frame %0d from before a core reset", port, id));
      return;
    end
    if (result.verdict == VERDICT_DROP) begin
      fail($sformatf(
           "port %0d sent %s, which should be dropped (%s %s)",
           port,
           frame.describe(),
           result.status.name(),
           result.drop.name()
           ));
      return;
    end

    // payload
    if (data.size() != frame.data.size()) begin
      fail($sformatf("port %0d sent %s with %0d bytes", port, frame.describe(), data.size()));
    end else begin
      foreach (data[i]) begin
        if (data[i] != frame.data[i]) begin
          fail($sformatf(
               "port %0d sent %s with byte %0d = %h, expected %h",
               port,
               frame.describe(),
               i,
               data[i],
               frame.data[i]
               ));
          break;
        end
      end
    end

    // port and queue; of two epochs' queues on this port, the one that keeps the order
    outcome = null;
    queue = -1;
    chosen_in_order = 1'b0;
    bound_applies = 1'b1;
    foreach (result.outcomes[i]) begin
      if (result.outcomes[i].drop != DROP_NONE) continue;
      if (copy_outcome.exists(id) && copy_outcome[id] != result.outcomes[i]) continue;
      foreach (result.outcomes[i].queues[j]) begin
        int candidate;
        bit in_order;
        candidate = result.outcomes[i].queues[j];
        if (candidate / NumPrios != port) continue;
        if (!result.outcomes[i].lossless || !model.strict[candidate] ||
            model.held(result.outcomes[i], frame.first_cycle)) begin
          bound_applies = 1'b0;
        end
        key = frame.port * 128 + candidate;
        in_order = !last_queue_arrival.exists(key) || last_queue_arrival[key] < result.arrival ||
            model.held(result.outcomes[i], frame.first_cycle);
        if (outcome == null || (in_order && !chosen_in_order)) begin
          outcome = result.outcomes[i];
          queue = candidate;
          chosen_in_order = in_order;
        end
      end
    end
    // The first copy fixes the epoch of a frame of the commit window, and when both epochs place
    // a copy on its port the choice may be wrong. A later copy on a port that only the other epoch
    // names then moves the frame to that epoch, if every copy seen fits it.
    if (outcome == null && copy_outcome.exists(id)) begin
      foreach (result.outcomes[i]) begin
        if (result.outcomes[i].drop == DROP_NONE && result.outcomes[i] != copy_outcome[id] &&
            fits(id, result.outcomes[i])) begin
          repin(id, result, result.outcomes[i]);
          outcome = result.outcomes[i];
          queue = queue_on(outcome, port);
          bound_applies = 1'b0;
          break;
        end
      end
    end
    if (outcome == null) begin
      fail($sformatf("port %0d sent %s, which goes to no queue of that port", port, frame.describe()
           ));
      return;
    end
    foreach (result.sent_queues[sent_queue]) begin
      if (sent_queue / NumPrios == port) begin
        fail($sformatf("port %0d sent %s twice", port, frame.describe()));
        return;
      end
    end
    result.sent_queues[queue] = 1'b1;
    result.sent_stream[queue] = stream;
    start_of[id] = present_cycle;
    end_of[id] = end_cycle;
    check_stream(port, result, stream, frame, present_cycle);

    // a frame of the commit window has as many copies as the epoch it took gives it, and a copy
    // that may have been refused counts once it is seen
    model.release_copy(result, queue);
    if (result.copy_maybe.exists(queue)) result.copy_maybe.delete(queue);
    if (!copy_outcome.exists(id)) begin
      copy_outcome[id] = outcome;
      result.taken = outcome;
    end
    result.copies_left = copies_expected(result, outcome);
    begin
      string late;
      late = model.frame_left(result, queue, end_cycle);
      if (late != "") fail($sformatf("port %0d: %s", port, late));
    end
    if (result.flushed.exists(queue)) begin
      fail($sformatf(
           "port %0d sent %s after its queue %0d was flushed", port, frame.describe(), queue));
    end

    // order per ingress port and queue, except for frames a remap hold may have kept back
    key  = frame.port * 128 + queue;
    held = model.held(outcome, frame.first_cycle);
    if (!held && last_queue_arrival.exists(key) && result.arrival <= last_queue_arrival[key]) begin
      fail($sformatf(
           "port %0d sent %s out of order in queue %0d (arrival %0d after %0d)",
           port,
           frame.describe(),
           queue,
           result.arrival,
           last_queue_arrival[key]
           ));
      report_hold(outcome, frame.first_cycle);
    end
    if (!held) begin
      last_queue_arrival[key] = result.arrival;
      learn(key, queue, result, outcome);
    end
    if (expected.exists(key) && !held) begin
      while (expected[key].size() > 0 && model.frames[expected[key][0]].arrival < result.arrival) begin
        int missing;
        missing = expected[key].pop_front();
        if (!model.frames[missing].flushed.exists(queue)) begin
          fail($sformatf(
               "queue %0d lost or reordered frame %0d of port %0d before frame %0d",
               queue,
               missing,
               frame.port,
               id
               ));
        end
      end
      if (expected[key].size() > 0 && expected[key][0] == id) void'(expected[key].pop_front());
    end

    // order per flow; a frame with a flow identifier keeps its flow and PCP whether or not it hit
    // the flow table
    flow_key = (longint'(port) << 40) | (longint'(frame.port) << 24) | longint'(outcome.key);
    if (outcome.flow_valid)
      flow_key = (longint'(port) << 40) | (longint'(frame.port) << 24) | (longint'(1) << 23) |
          (longint'(result.pcp) << 20) | longint'(outcome.flow_key);
    if (last_flow_arrival.exists(flow_key) && result.arrival <= last_flow_arrival[flow_key]) begin
      fail($sformatf("port %0d sent %s out of flow order", port, frame.describe()));
    end
    last_flow_arrival[flow_key] = result.arrival;
    if (outcome.entry.kind == KIND_MULTICAST) multicast_flow_checked++;

    // residence stamp
    residence = present_cycle - frame.last_cycle;
    if (residence > 65535) residence = 65535;
    tuser_checked++;
    if (tuser != 16'(residence)) begin
      fail($sformatf(
           "port %0d sent %s with residence %0d, measured %0d",
           port,
           frame.describe(),
           tuser,
           residence
           ));
    end

    // pause: the frame must have started at a time its priority was not paused
    previous = history[port].size() > 0 ? history[port][$] : null;
    if (paused_throughout(
            port,
            queue % NumPrios,
            previous != null ? previous.present_cycle - 40 : present_cycle - 200,
            present_cycle - 2
        )) begin
      fail($sformatf(
           "port %0d started %s of priority %0d while it was paused",
           port,
           frame.describe(),
           queue % NumPrios
           ));
    end

    record = new();
    record.port = port;
    record.queue = queue;
    record.id = id;
    record.length = data.size();
    record.lossless = outcome.lossless;
    record.stream = stream;
    record.present_cycle = present_cycle;
    record.end_cycle = end_cycle;
    record.in_cycle = frame.last_cycle;
    gates.frame(port, queue, id, stream, data.size(), frame.last_cycle, present_cycle, end_cycle);

    // residence bound of a lossless frame, only where each epoch the frame may have taken gives
    // one, since a frame in the commit window may have waited in a hold of the new epoch
    if (outcome.lossless && model.strict[queue] && !held && bound_applies && bound_check &&
        !backpressure &&
        !paused_during(
            port, frame.last_cycle, present_cycle
        )) begin
      check_bound(record);
    end
    history[port].push_back(record);
    if (history[port].size() > HistoryDepth) void'(history[port].pop_front());

    // histogram bin of the reported residence time
    begin
      int width;
      int bin;
      width = model.hist_bin_width == 0 ? 1 : model.hist_bin_width;
      bin   = tuser / width;
      histogram[outcome.entry.cls][bin>15?15 : bin]++;
    end

    // statistics and release
    if (log_rates) begin
      sent_port.push_back(port);
      sent_queue.push_back(queue);
      sent_bytes.push_back(data.size());
      sent_cycle.push_back(present_cycle);
    end
    result.delivered_copies++;
    delivered_frames++;
    delivered_bytes[port] += data.size();
    queue_bytes[queue] += data.size();
    queue_frames[queue]++;
    coverage.sample_egress(port, queue, outcome.lossless, outcome.entry.kind == KIND_MULTICAST);
    coverage.sample_stream(port, stream);
    if (result.delivered_copies + result.flushed.size() >= result.copies_left) done(result);
  endfunction

  // the queue of an outcome on a port, or -1
  function int queue_on(lub_outcome outcome, int port);
    foreach (outcome.queues[i]) if (outcome.queues[i] / NumPrios == port) return outcome.queues[i];
    return -1;
  endfunction

  // every port that sent a copy of the frame has a queue under the outcome
  function bit fits(int id, lub_outcome outcome);
    for (int p = 0; p < NumPorts; p++) begin
      if (copies_seen.exists(longint'(id) * NumPorts + p) && queue_on(outcome, p) < 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // every queue of the outcome has sent its copy, had it flushed, or may have refused it
  function bit complete_under(int id, lub_model_frame result, lub_outcome outcome);
    foreach (outcome.queues[i]) begin
      int queue;
      queue = outcome.queues[i];
      if (!copies_seen.exists(longint'(id) * NumPorts + queue / NumPrios) &&
          !result.flushed.exists(queue) && !result.copy_maybe.exists(queue))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // another epoch that the copies seen fit, and under which the frame has sent every copy, or null
  function lub_outcome complete_elsewhere(int id, lub_model_frame result);
    if (!copy_outcome.exists(id)) return null;
    foreach (result.outcomes[i]) begin
      if (result.outcomes[i].drop == DROP_NONE && result.outcomes[i] != copy_outcome[id] &&
          fits(id, result.outcomes[i]) && complete_under(id, result, result.outcomes[i]))
        return result.outcomes[i];
    end
    return null;
  endfunction

  // the copies already sent move to the queues of the other epoch on their ports
  function void repin(int id, lub_model_frame result, lub_outcome outcome);
    bit moved[int];
    stream_e streams[int];
    foreach (result.sent_queues[queue]) begin
      int other;
      other = queue_on(outcome, queue / NumPrios);
      moved[other] = 1'b1;
      streams[other] = STREAM_EXPRESS;
      if (result.sent_stream.exists(queue)) streams[other] = result.sent_stream[queue];
    end
    result.sent_queues = moved;
    result.sent_stream = streams;
    copy_outcome[id] = outcome;
    result.taken = outcome;
    result.copies_left = copies_expected(result, outcome);
  endfunction

  function int copies_expected(lub_model_frame result, lub_outcome outcome);
    int count;
    count = 0;
    foreach (outcome.queues[i]) if (!result.copy_maybe.exists(outcome.queues[i])) count++;
    return count;
  endfunction

  // a frame of a port sent from a queue shows that the earlier frames of that port which never
  // reached the queue were not enqueued there, and that this one was kept
  function void learn(int key, int queue, lub_model_frame sent_frame, lub_outcome outcome);
    while (awaited.exists(key) && awaited[key].size() > 0 &&
           model.frames[awaited[key][0]].arrival < sent_frame.arrival) begin
      lub_model_frame passed;
      lub_outcome passed_outcome;
      passed = model.frames[awaited[key].pop_front()];
      if (passed.sent_queues.exists(queue) || passed.flushed.exists(queue)) continue;
      passed_outcome = model.outcome_for(passed, queue);
      if (passed_outcome != null && model.held(passed_outcome, passed.first_cycle)) continue;
      model.frame_gone(passed, cycle_count, queue);

      // a copy that may have been refused was, and the frame's other copies may still come
      if (passed.copy_maybe.exists(queue)) begin
        model.release_copy(passed, queue);
        passed.copy_maybe.delete(queue);
        copies_refused[longint'(passed.id) * NumQueues + queue] = 1'b1;
        continue;
      end
      if (passed.outcomes.size() == 1 && passed.verdict == VERDICT_MAYBE &&
          passed.copy_maybe.size() == 0 &&
          passed.delivered_copies == 0 && open_frames.exists(passed.id)) begin
        model.learn_dropped(passed);
        done(passed);
      end
    end
    if (awaited.exists(key) && awaited[key].size() > 0 && awaited[key][0] == sent_frame.id)
      void'(awaited[key].pop_front());
    if (sent_frame.verdict == VERDICT_MAYBE &&
        sent_frame.delivered_copies + 1 + sent_frame.flushed.size() < sent_frame.copies_left) begin
      model.learn_kept(sent_frame, outcome);
    end
  endfunction

  // the last copy has left or was flushed: the charges return and the bytes are no longer needed,
  // unless a copy that may have been refused can still come
  function void done(lub_model_frame result);
    model.release_frame(result, cycle_count);
    open_frames.delete(result.id);
    copy_outcome.delete(result.id);
    if (sent.exists(result.id) && result.copy_maybe.size() == 0) begin
      sent[result.id].data.delete();
      sent[result.id].keeps.delete();
      sent[result.id].idle_after.delete();
    end
  endfunction

  function void check_bound(lub_egress_record record);
    int ahead[$];
    int lower;
    int bound;
    int mac;
    longint residence;
    lower = 0;

    // a port that sent more frames than the history holds since the frame came in gives no bound
    if (history[record.port].size() >= HistoryDepth &&
        history[record.port][0].end_cycle >= record.in_cycle) begin
      bound_unknown++;
      return;
    end
    for (int i = 0; i < history[record.port].size(); i++) begin
      lub_egress_record other;
      other = history[record.port][i];
      if (other.end_cycle >= record.in_cycle) begin
        if (other.lossless) ahead.push_back(other.length);
        else if (other.length > lower) lower = other.length;
      end
    end
    mac = express_held_between(record.port, record.in_cycle, record.present_cycle);
    if (mac < 0) begin
      bound_unknown++;
      return;
    end

    // the schedule time of its gate counts as MAC time
    mac += gates.schedule_cycles(record.port, record.queue, record.length, record.in_cycle,
                                 record.present_cycle);
    bound = model.residence_bound(record.port, ahead, lower, mac);
    record.bound = bound;
    residence = record.present_cycle - record.in_cycle;
    bound_checked++;
    if (bound - residence < bound_worst_margin) bound_worst_margin = bound - residence;
    if (residence > bound) begin
      fail($sformatf(
           "port %0d sent lossless frame %0d (%0d bytes) after %0d cycles, bound %0d with %0d cycles of MAC time",
           record.port,
           record.id,
           record.length,
           residence,
           bound,
           mac
           ));
    end
  endfunction

  // delivered over offered bytes of a port in a window
  function real window_ratio(int port, longint from, longint to, output longint offered,
                             output longint sent);
    offered = 0;
    sent = 0;
    foreach (offered_port[i]) begin
      if (offered_port[i] == port && offered_cycle[i] >= from && offered_cycle[i] < to) begin
        offered += offered_bytes[i];
      end
    end
    foreach (sent_port[i]) begin
      if (sent_port[i] == port && sent_cycle[i] >= from && sent_cycle[i] < to)
        sent += sent_bytes[i];
    end
    return offered == 0 ? 0.0 : real'(sent) / real'(offered);
  endfunction

  // a queue named by every outcome that the frame may have taken, an epoch under which it is
  // dropped at classification naming none
  function bit named_by_every_outcome(lub_model_frame result, int queue);
    foreach (result.outcomes[i]) begin
      bit named;
      if (result.outcomes[i].drop != DROP_NONE) return 1'b0;
      named = 1'b0;
      foreach (result.outcomes[i].queues[j]) if (result.outcomes[i].queues[j] == queue) named = 1'b1;
      if (!named) return 1'b0;
    end
    return 1'b1;
  endfunction

  // a frame with no copy out whose admission the model leaves open, or that may have taken an
  // epoch under which it is dropped at classification, may not have been enqueued at all
  function bit may_be_dropped(lub_model_frame result);
    return result.verdict != VERDICT_ADMIT && result.delivered_copies == 0;
  endfunction

  // frames of a queue flushed by a drain or a disabled queue
  function void flush_queue(int queue);
    lub_model_frame finished[$];
    foreach (open_frames[id]) begin
      lub_model_frame result;
      result = model.frames[id];
      if (result.reset_era != model.reset_era || result.verdict == VERDICT_DROP) continue;
      foreach (result.outcomes[i]) begin
        foreach (result.outcomes[i].queues[j]) begin
          if (result.outcomes[i].queues[j] == queue && result.delivered_copies < result.copies_left &&
              !result.flushed.exists(
                  queue
              )) begin
            result.flushed[queue] = 1'b1;
            model.release_copy(result, queue);

            // the copy may never have been made, since its budget may have refused it, the
            // frame may have taken an epoch without it, or admission may have dropped the frame
            if (result.copy_maybe.exists(queue) || !named_by_every_outcome(result, queue) ||
                may_be_dropped(result))
              flushed_maybe[longint'(id) * NumQueues + queue] = 1'b1;
            if (result.copy_maybe.exists(queue)) begin
              result.copy_maybe.delete(queue);
              result.copies_left++;
            end
            model.frame_gone(result, cycle_count);
            if (result.delivered_copies + result.flushed.size() >= result.copies_left) begin
              finished.push_back(result);
            end
          end
        end
      end
    end
    foreach (finished[i]) done(finished[i]);
  endfunction

  // a frame with a copy out was admitted, so its copies not possibly refused must follow
  function bit surely_kept(lub_model_frame result);
    return result.verdict == VERDICT_ADMIT || result.delivered_copies > 0;
  endfunction

  // frames still expected somewhere
  function int outstanding();
    int count;
    count = active.size() + pending.size();
    foreach (open_frames[id]) begin
      lub_model_frame result;
      result = model.frames[id];
      if (result.reset_era == model.reset_era && surely_kept(result) &&
          result.delivered_copies + result.flushed.size() < result.copies_left &&
          complete_elsewhere(id, result) == null) begin
        count++;
      end
    end
    return count;
  endfunction

  // copies that the model does not count on and that may still leave a port which has sent within
  // the last quiet cycles: those of a frame that admission may have dropped and that has no copy
  // out yet, and those that their copy budget may have refused
  function int may_still_leave(int quiet);
    int count;
    count = 0;
    foreach (open_frames[id]) begin
      lub_model_frame result;
      result = model.frames[id];
      if (result.reset_era != model.reset_era) continue;
      foreach (result.outcomes[i]) begin
        if (result.outcomes[i].drop != DROP_NONE) continue;
        if (copy_outcome.exists(id) && copy_outcome[id] != result.outcomes[i]) continue;
        foreach (result.outcomes[i].queues[j]) begin
          int queue;
          int port;
          queue = result.outcomes[i].queues[j];
          port  = queue / NumPrios;
          if (result.sent_queues.exists(queue) || result.flushed.exists(queue)) continue;
          if (surely_kept(result) && !result.copy_maybe.exists(queue) &&
              complete_elsewhere(id, result) == null)
            continue;
          if (egress_busy[port][STREAM_EXPRESS] || egress_busy[port][STREAM_PREEMPT] ||
              cycle_count - last_egress[port] < quiet)
            count++;
        end
      end
    end
    return count;
  endfunction

  // after a drain, a frame that may have been dropped and never left was dropped: its charges
  // return in the model
  function void settle_dropped();
    lub_model_frame finished[$];
    foreach (open_frames[id]) begin
      lub_model_frame result;
      result = model.frames[id];
      if (result.verdict == VERDICT_MAYBE && result.delivered_copies == 0 &&
          result.flushed.size() == 0) begin
        finished.push_back(result);
      end
    end
    foreach (finished[i]) begin
      model.frame_gone(finished[i], cycle_count);
      done(finished[i]);
    end
  endfunction

  // the remap history of a frame's key, for the report of an order fault
  function void report_hold(lub_outcome outcome, longint first_cycle);
    $display("key %h of the frame: epoch %0d, first beat at %0d", outcome.key, outcome.epoch,
             first_cycle);
    if (model.remap_epochs.exists(model.outcome_key(outcome)))
      $display("  remapped at epochs %p", model.remap_epochs[model.outcome_key(outcome)]);
    if (model.hold_end.exists(model.outcome_key(outcome)))
      $display("  holds seen ended %p", model.hold_end[model.outcome_key(outcome)]);
  endfunction

  // the frames still expected in a queue, for the report of a refused commit
  function void report_queue(int queue, int limit = 6);
    int shown;
    shown = 0;
    foreach (open_frames[id]) begin
      lub_model_frame result;
      result = model.frames[id];
      foreach (result.outcomes[i]) begin
        if (queue inside {result.outcomes[i].queues} && !result.sent_queues.exists(queue) &&
            shown++ < limit) begin
          $display("  queue %0d still expects frame %0d of port %0d, in at %0d, epoch %0d, verdict %s",
                   queue, id, result.port, result.last_cycle, result.outcomes[i].epoch,
                   result.verdict.name());
        end
      end
    end
  endfunction

  // a few of the frames still expected, for the report of a drain that did not finish
  function void report_outstanding(int limit = 8);
    int shown;
    shown = 0;
    foreach (open_frames[id]) begin
      lub_model_frame result;
      result = model.frames[id];
      if (result.reset_era != model.reset_era || !surely_kept(result)) continue;
      if (result.delivered_copies + result.flushed.size() >= result.copies_left) continue;
      if (shown++ >= limit) break;
      $display("outstanding: frame %0d of port %0d, %0d bytes, in at %0d, queue %0d of epoch %0d, %0d of %0d copies sent",
               id, result.port, result.length, result.last_cycle, result.outcomes[0].queues.size() > 0 ?
               result.outcomes[0].queues[0] : -1, result.outcomes[0].epoch, result.delivered_copies,
               result.copies_left);
    end
  endfunction

  // every frame accounted for, and the expected counters
  function void final_check(ref port_counts_t ports[NumPorts], ref queue_counts_t queues[NumQueues],
                            input bit quiet = 0);
    foreach (ports[p]) ports[p] = '{default: 0};
    foreach (queues[q]) queues[q] = '{default: 0};
    lossless_drops  = 0;
    admission_drops = 0;
    foreach (keep_fault_bytes[p]) begin
      keep_fault_bytes[p] = 0;
      bad_frames[p] = 0;
    end
    foreach (model.frames[id]) begin
      lub_model_frame result;
      lub_outcome outcome;
      bit dropped;
      int counted_bytes;
      result = model.frames[id];
      if (result.reset_era != count_era) continue;

      // an oversize frame and the fragment discarded after a reset count 9,216 bytes at most
      counted_bytes = result.length > MaxFrame ? MaxFrame : result.length;
      ports[result.port].rx_frames++;
      ports[result.port].rx_bytes += counted_bytes;
      if (result.status == FRAME_RESYNC) begin
        ports[result.port].rx_errors++;
        continue;
      end

      // bad frames count in RX_DROPS and in no queue
      if (result.status != FRAME_OK) begin
        ports[result.port].rx_errors++;
        ports[result.port].rx_drops++;
        bad_frames[result.port]++;
        if (result.status == FRAME_TKEEP) keep_fault_bytes[result.port] += counted_bytes;
        continue;
      end
      if (result.verdict == VERDICT_DROP && result.drop == DROP_ADMISSION) begin
        ports[result.port].rx_drops++;
        admission_drops++;
        outcome = result.outcomes[0];

        // a multicast frame dropped by admission counts in no queue
        if (outcome.entry.kind != KIND_MULTICAST) queues[outcome.charge_queue].drop_frames++;
        if (outcome.lossless) lossless_drops++;
        continue;
      end
      if (result.verdict == VERDICT_DROP) begin
        ports[result.port].rx_drops++;
        continue;
      end
      dropped = result.delivered_copies == 0 && result.flushed.size() == 0;
      outcome = result.taken != null ? result.taken : model.charged_outcome(result);
      if (dropped) begin
        if (result.verdict == VERDICT_ADMIT && !quiet) begin
          fail($sformatf("frame %0d of port %0d was never sent", id, result.port));
        end
        ports[result.port].rx_drops++;
        admission_drops++;
        if (!quiet) coverage.sample_drop(DROP_ADMISSION);
        if (outcome != null) begin
          if (outcome.entry.kind != KIND_MULTICAST) queues[outcome.charge_queue].drop_frames++;
          if (outcome.lossless) lossless_drops++;
        end
        continue;
      end
      if (!quiet && !complete_under(id, result, outcome) && complete_elsewhere(id, result) != null)
      begin
        outcome = complete_elsewhere(id, result);
        repin(id, result, outcome);
      end
      if (!quiet) check_copies(id, result, outcome);

      // a frame that was only flushed counts as a drop either way when it may have been dropped
      // instead, at admission or at classification under the other epoch of a commit window
      if (may_be_dropped(result)) begin
        ports[result.port].rx_drops_extra++;
        if (outcome.entry.kind == KIND_UNICAST) queues[outcome.charge_queue].drop_frames_extra++;
        else queues[outcome.charge_queue].either_bytes += result.length;
      end
      if (result.delivered_copies + result.flushed.size() < result.copies_left &&
          result.verdict == VERDICT_ADMIT && !quiet) begin
        fail($sformatf(
             "frame %0d of port %0d sent %0d of %0d copies",
             id,
             result.port,
             result.delivered_copies,
             result.copies_left
             ));
      end
      foreach (result.sent_queues[queue]) begin
        queues[queue].enq_frames++;
        queues[queue].deq_frames++;
        if (outcome.entry.kind == KIND_UNICAST) queues[queue].enq_bytes += result.length;
        if (result.sent_stream.exists(queue) && result.sent_stream[queue] == STREAM_PREEMPT) begin
          ports[queue/NumPrios].txp_frames++;
          ports[queue/NumPrios].txp_bytes += result.length;
        end else begin
          ports[queue/NumPrios].tx_frames++;
          ports[queue/NumPrios].tx_bytes += result.length;
        end

        // a frame of the commit window that either epoch sends from this port names either queue
        foreach (result.outcomes[i]) begin
          foreach (result.outcomes[i].queues[j]) begin
            int other;
            other = result.outcomes[i].queues[j];
            if (result.outcomes[i].drop == DROP_NONE && other != queue && other / NumPrios == queue / NumPrios) begin
              queues[queue].either_frames++;
              queues[queue].either_bytes += result.length;
              queues[other].either_frames++;
              queues[other].either_bytes += result.length;
            end
          end
        end
      end
      foreach (result.flushed[queue]) begin
        queues[queue].enq_frames++;
        queues[queue].deq_frames++;
        if (outcome.entry.kind == KIND_UNICAST) queues[queue].enq_bytes += result.length;

        // a copy that may not have been made counts in its queue either way
        if (flushed_maybe.exists(longint'(id) * NumQueues + queue)) begin
          queues[queue].either_frames++;
          if (outcome.entry.kind == KIND_UNICAST) queues[queue].either_bytes += result.length;
        end
      end

      // a multicast frame counts its bytes once, in the queue it is charged to
      if (outcome.entry.kind == KIND_MULTICAST)
        queues[outcome.charge_queue].enq_bytes += result.length;
    end
    if (!quiet) report_band();
  endfunction

  // copies of a frame that left: each member queue of its epoch sent its copy once or had it
  // flushed, and no other queue sent one
  function void check_copies(int id, lub_model_frame result, lub_outcome outcome);
    int ports_seen;
    copies_checked++;
    ports_seen = 0;
    for (int p = 0; p < NumPorts; p++) begin
      if (copies_seen.exists(longint'(id) * NumPorts + p)) ports_seen++;
    end
    if (ports_seen != result.sent_queues.num()) begin
      fail($sformatf("frame %0d was seen at egress on %0d ports and counted in %0d queues", id,
                     ports_seen, result.sent_queues.num()));
    end
    foreach (result.sent_queues[queue]) begin
      if (!(queue inside {outcome.queues})) begin
        fail($sformatf("queue %0d sent frame %0d, whose copies under epoch %0d are in queues %p",
                       queue, id, outcome.epoch, outcome.queues));
      end
      if (copies_refused.exists(longint'(id) * NumQueues + queue)) begin
        fail($sformatf("queue %0d sent frame %0d after a later frame of port %0d had left it",
                       queue, id, result.port));
      end
      if (result.flushed.exists(queue)) begin
        fail($sformatf("queue %0d both sent and flushed its copy of frame %0d", queue, id));
      end
    end

    // a frame of the commit window whose copies were all flushed shows no epoch
    if (result.taken == null && result.outcomes.size() > 1) return;
    foreach (outcome.queues[i]) begin
      int queue;
      queue = outcome.queues[i];
      if (!result.sent_queues.exists(queue) && !result.flushed.exists(queue) &&
          !result.copy_maybe.exists(queue) &&
          !copies_refused.exists(longint'(id) * NumQueues + queue)) begin
        fail($sformatf("queue %0d neither sent nor flushed its copy of frame %0d (%0d of %0d sent)",
                       queue, id, result.delivered_copies, result.copies_left));
      end
    end
  endfunction

  // lossy frames by admission verdict, and how many of each were sent
  function void report_band();
    int total[3];
    int delivered[3];
    foreach (total[i]) begin
      total[i] = 0;
      delivered[i] = 0;
    end
    foreach (model.frames[id]) begin
      lub_model_frame result;
      lub_outcome outcome;
      int kind;
      result = model.frames[id];
      if (result.reset_era != count_era || result.verdict == VERDICT_DROP) continue;
      outcome = model.charged_outcome(result);
      if (outcome == null || outcome.lossless) continue;
      kind = result.verdict == VERDICT_ADMIT ? 0 : result.open_band ? 1 : 2;
      total[kind]++;
      if (result.delivered_copies > 0 || result.flushed.size() > 0) delivered[kind]++;
    end
    $display(
        "lossy frames expected %0d, in the open-frame band %0d (sent %0d), past the margin %0d (sent %0d)",
        total[0], total[1], delivered[1], total[2], delivered[2]);
  endfunction
endclass
