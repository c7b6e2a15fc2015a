// one egress stream of a port as the MAC takes it: beats are checked and gathered into frames,
// and a frame goes to the scoreboard when its last beat is taken
class lub_stream_sink;
  lub_scoreboard scoreboard;
  int port;
  stream_e stream;
  int bytes_per_beat;
  bit presented;
  bit identified;
  longint present_cycle;
  bit [15:0] first_tuser;
  byte unsigned data[$];
  int beats;
  longint beats_seen;
  longint frames_seen;
  longint bytes_seen;
  longint aborted;

  function new(int port, stream_e stream, lub_scoreboard scoreboard);
    this.port = port;
    this.stream = stream;
    this.scoreboard = scoreboard;
    bytes_per_beat = port < NumRu ? 8 : 64;
  endfunction

  function string name();
    return stream == STREAM_EXPRESS ? "egress" : "preemptable egress";
  endfunction

  // a core reset ends the frame on the stream without tlast
  function void cut();
    if (beats > 0) aborted++;
    data.delete();
    beats = 0;
    presented = 1'b0;
    identified = 1'b0;
  endfunction

  function void present(bit [15:0] tuser);
    if (presented) return;
    presented = 1'b1;
    scoreboard.egress_started(port, stream);
    present_cycle = cycle_count;
    first_tuser = tuser;
  endfunction

  // returns the bytes of the beat
  function int take(bit [511:0] tdata, bit [63:0] tkeep, bit tlast, bit [15:0] tuser,
                    bit backpressure);
    bit contiguous;
    int bytes;
    if (bytes_per_beat == 8) tkeep[63:8] = '0;
    if (beats > 0 && tuser != 0) begin
      fail($sformatf("port %0d %s tuser %0d on a beat other than the first", port, name(), tuser));
    end
    if (!tlast && tkeep != (bytes_per_beat == 8 ? 64'hFF : '1)) begin
      fail($sformatf("port %0d %s tkeep %h on a beat other than the last", port, name(), tkeep));
    end
    contiguous = tkeep[0];
    for (int i = 1; i < bytes_per_beat; i++) if (tkeep[i] && !tkeep[i-1]) contiguous = 1'b0;
    if (!contiguous) fail($sformatf("port %0d %s tkeep %h not contiguous", port, name(), tkeep));
    bytes = 0;
    for (int i = 0; i < bytes_per_beat; i++) begin
      if (tkeep[i]) begin
        data.push_back(tdata[8*i+:8]);
        bytes++;
      end
    end
    if (!identified && data.size() >= 12) begin
      identified = 1'b1;
      scoreboard.egress_identified(port, stream, {data[8], data[9], data[10], data[11]});
    end
    beats++;
    beats_seen++;
    bytes_seen += bytes;
    if (tlast) begin
      frames_seen++;
      scoreboard.egress(port, data, first_tuser, present_cycle, cycle_count, backpressure, stream);
      data.delete();
      beats = 0;
      presented = 1'b0;
      identified = 1'b0;
    end
    return bytes;
  endfunction

  function bit idle();
    return beats == 0 && !presented;
  endfunction
endclass

typedef enum int {
  MAC_PREEMPT,
  MAC_NO_PREEMPT,
  MAC_EARLY_LAST
} mac_mode_e;

typedef enum int {
  WIRE_IDLE,
  WIRE_EXPRESS,
  WIRE_PREEMPT
} wire_state_e;

// the MAC merge sublayer of one egress port: it takes the express and the preemptable stream
// onto one wire at line rate (or, without line_rate, as fast as the block offers beats).
// A frame costs its length plus 20 bytes, and each preemption 24 bytes more (the 4-byte mCRC of
// the fragment, 8 bytes of preamble, SMD-C and fragment count before the continuation, and 12
// bytes of gap).
class lub_mac_merge;
  virtual lub_port_if vif;
  lub_scoreboard scoreboard;
  int port;
  int bytes_per_beat;
  lub_stream_sink express;
  lub_stream_sink preempt;

  // knobs
  mac_mode_e mode;
  int add_frag_size;
  bit line_rate;
  int ready_percent;
  int preempt_ready_percent;
  bit resume_hold;

  // wire, in 1/128 byte
  int rate;
  longint backlog;
  wire_state_e sending;
  bit preempt_open;
  int fragment_bytes;
  int fragments;
  bit early;

  // statistics
  longint beats_seen;
  longint express_hold;
  longint preemptions;
  longint hold_ends;
  longint early_lasts;
  longint wire_bytes;

  function new(virtual lub_port_if vif, int port, lub_scoreboard scoreboard);
    string state;
    this.vif = vif;
    this.port = port;
    this.scoreboard = scoreboard;
    bytes_per_beat = port < NumRu ? 8 : 64;
    rate = port < NumRu ? 1000 : 4000;

    // the sinks are made without drawing on the caller's random state, so that the frames of
    // every test stay those it had with one monitor object per port
    state = process::self().get_randstate();
    express = new(port, STREAM_EXPRESS, scoreboard);
    preempt = new(port, STREAM_PREEMPT, scoreboard);
    process::self().set_randstate(state);
    mode = MAC_PREEMPT;
    add_frag_size = 0;
    line_rate = 1'b0;
    ready_percent = 100;
    preempt_ready_percent = 100;
    resume_hold = 1'b0;
    restart();
  endfunction

  function void restart();
    backlog = 0;
    sending = WIRE_IDLE;
    preempt_open = 1'b0;
    fragment_bytes = 0;
    fragments = 0;
    early = 1'b0;
  endfunction

  function void set_ready(int percent);
    ready_percent = percent;
  endfunction

  function int min_fragment();
    return 64 * (1 + add_frag_size);
  endfunction

  function bit idle();
    return express.idle() && preempt.idle() && !preempt_open;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        express.cut();
        preempt.cut();
        restart();
        vif.m_tready  <= 1'b1;
        vif.pm_tready <= 1'b0;
      end else begin
        cycle();
      end
    end
  endtask

  function void start_wire(wire_state_e state);
    sending = state;
    backlog += 20 * 128;
    wire_bytes += 20;
  endfunction

  function void cycle();
    bit express_valid;
    bit express_taken;
    bit preempt_valid;
    bit preempt_taken;
    bit express_ready;
    bit preempt_ready;
    bit pace;
    bit backpressure;
    bit hold;
    int bytes;
    hold = vif.hold === 1'b1;
    scoreboard.gates.hold_seen(port, hold);
    express_valid = vif.m_tvalid;
    preempt_valid = vif.pm_tvalid;
    express_taken = express_valid && vif.m_tready;
    preempt_taken = preempt_valid && vif.pm_tready;
    backpressure  = ready_percent < 100;

    // MAC time of the express stream
    if (express_valid && !vif.m_tready) begin
      express_hold++;
      scoreboard.express_held(port, cycle_count);
    end
    if (express_valid) express.present(vif.m_tuser);
    if (preempt_valid) preempt.present(vif.pm_tuser);

    // beats taken at this edge
    if (express_taken) begin
      no_express_in_fragment_a :
      assert (sending != WIRE_PREEMPT)
      else fail($sformatf("MAC of port %0d took an express beat inside a preemptable fragment", port));
      if (sending == WIRE_IDLE) start_wire(WIRE_EXPRESS);
      bytes = express.take(vif.m_tdata, vif.m_tkeep, vif.m_tlast, vif.m_tuser, backpressure);
      beats_seen++;
      backlog += bytes * 128;
      wire_bytes += bytes;
      if (vif.m_tlast) sending = WIRE_IDLE;
    end
    if (preempt_taken) begin
      preempt_in_fragment_a :
      assert (sending == WIRE_PREEMPT && preempt_open)
      else fail($sformatf("MAC of port %0d took a preemptable beat outside a fragment", port));
      scoreboard.gates.preempt_taken(port, preempt.beats == 0);
      scoreboard.gates.fragments[port] = fragments;
      bytes = preempt.take(vif.pm_tdata, vif.pm_tkeep, vif.pm_tlast, vif.pm_tuser, backpressure);
      beats_seen++;
      backlog += bytes * 128;
      wire_bytes += bytes;
      fragment_bytes += bytes;
      if (vif.pm_tlast) begin
        if (early) early_lasts++;
        scoreboard.coverage.sample_fragments(port, fragments, early);
        preempt_open = 1'b0;
        early = 1'b0;
        sending = WIRE_IDLE;
      end
    end
    if (line_rate) backlog = backlog > rate ? backlog - rate : 0;
    pace = !line_rate || backlog <= 2 * bytes_per_beat * 128;

    // what the wire carries next: an express frame goes first, then the preemptable frame left
    // off, then a new one. Right after an express frame the next one may not be offered yet, so
    // the preemptable stream waits a cycle. With resume_hold the wire stays with express traffic,
    // as under an express load that never pauses.
    if (sending == WIRE_IDLE && !(express_taken && vif.m_tlast)) begin
      if (express_valid && !express_taken) start_wire(WIRE_EXPRESS);
      else if (resume_hold || hold) sending = WIRE_IDLE;
      else if (preempt_open) begin
        sending = WIRE_PREEMPT;
        fragment_bytes = 0;
      end else if (preempt_valid && !preempt_taken) begin
        start_wire(WIRE_PREEMPT);
        preempt_open = 1'b1;
        fragment_bytes = 0;
        fragments = 1;
      end
    end

    // preemption once the fragment is long enough, never after the last beat was taken
    if (sending == WIRE_PREEMPT && express_valid && !express_taken && mode == MAC_PREEMPT &&
        fragment_bytes >= min_fragment()) begin
      preemption_allowed_a :
      assert (preempt_open && !preempt.idle())
      else fail($sformatf("MAC of port %0d preempted no open frame", port));
      preemptions++;
      fragments++;
      backlog += 24 * 128;
      wire_bytes += 24;
      start_wire(WIRE_EXPRESS);
    end
    if (sending == WIRE_PREEMPT && express_valid && mode == MAC_EARLY_LAST) early = 1'b1;

    // under hold the fragment ends as soon as it is long enough, and the wire takes express
    // frames only
    if (sending == WIRE_PREEMPT && hold && fragment_bytes >= min_fragment() && preempt_open &&
        !preempt.idle()) begin
      hold_ends++;
      fragments++;
      backlog += 24 * 128;
      wire_bytes += 24;
      sending = WIRE_IDLE;
    end

    case (sending)
      WIRE_EXPRESS: begin
        express_ready = pace;
        preempt_ready = 1'b0;
      end
      WIRE_PREEMPT: begin
        express_ready = 1'b0;
        preempt_ready = pace || early;
      end
      default: begin
        express_ready = pace;
        preempt_ready = 1'b0;
      end
    endcase
    if (ready_percent < 100) begin
      express_ready &= $urandom_range(99) < ready_percent;
      preempt_ready &= $urandom_range(99) < ready_percent;
    end
    if (preempt_ready_percent < 100) preempt_ready &= $urandom_range(99) < preempt_ready_percent;
    vif.m_tready  <= express_ready;
    vif.pm_tready <= preempt_ready;
  endfunction

  function void report();
    if (preempt.frames_seen == 0 && preemptions == 0 && express_hold == 0) return;
    $display(
        "MAC port %0d: express %0d frames, preemptable %0d frames, %0d preemptions, %0d fragments ended by hold, %0d early last beats, express held %0d cycles",
        port, express.frames_seen, preempt.frames_seen, preemptions, hold_ends, early_lasts,
        express_hold);
  endfunction
endclass
