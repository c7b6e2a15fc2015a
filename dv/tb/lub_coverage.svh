typedef enum int {
  EVENT_PAUSE_MID_FRAME,
  EVENT_PAUSE_HELD_FRAME,
  EVENT_XOFF_SET,
  EVENT_XOFF_CLEAR,
  EVENT_HEADROOM_USED,
  EVENT_CORE_RESET_TRAFFIC,
  EVENT_REG_RESET_ACCESS,
  EVENT_ACCESS_AFTER_CORE_RESET,
  EVENT_ACCESS_AFTER_REG_RESET,
  EVENT_FRAME_AFTER_RESET,
  EVENT_REMAP_UNDER_LOAD,
  EVENT_DRAIN,
  EVENT_BACKPRESSURE
} cover_event_e;

class lub_coverage;
  int size;
  bit du;
  bit has_vlan;
  bit ecpri;
  fault_e fault;
  int prio;
  bit lossless;
  bit multicast;
  int stage_error;
  int commit_error;
  drop_e drop;
  cover_event_e event_kind;
  stream_e stream;
  int fragments;
  bit early_last;

  // gates
  int gate_operation;
  int gate_code;
  int gate_when;
  int gate_step;
  bit gate_hold;
  int gate_hold_stream;
  bit gate_cut;
  bit gate_last_hold;

  covergroup frame_cg;
    size_cp: coverpoint size {
      bins runt = {[1 : 63]};
      bins minimum = {64};
      bins short_size = {[65 : 127]};
      bins one_cell = {128};
      bins two_cells = {129};
      bins mid_size = {[130 : 1518]};
      bins jumbo = {[1519 : 9215]};
      bins maximum = {9216};
      bins oversize = {[9217 : 10000]};
    }
    port_cp: coverpoint du;
    tagged_cp: coverpoint has_vlan;
    ecpri_cp: coverpoint ecpri;
    fault_cp: coverpoint fault {bins kind[] = {[FAULT_NONE : FAULT_KEEP_SHORT]};}
    size_port_x: cross size_cp, port_cp;
    fault_port_x: cross fault_cp, port_cp;
    tagged_ecpri_x: cross tagged_cp, ecpri_cp;
  endgroup

  covergroup egress_cg;
    port_cp: coverpoint du;
    prio_cp: coverpoint prio {bins prio[] = {[0 : 7]};}
    lossless_cp: coverpoint lossless;
    multicast_cp: coverpoint multicast;
    prio_port_x: cross prio_cp, port_cp;
    lossless_port_x: cross lossless_cp, port_cp;
  endgroup

  covergroup recfg_cg;
    stage_cp: coverpoint stage_error {
      bins ok = {0};
      bins full = {1};
      bins log_full = {2};
      bins busy = {3};
      bins arg = {4};
      bins absent = {5};
      bins none = {-1};
    }
    commit_cp: coverpoint commit_error {
      bins ok = {0};
      bins busy = {1};
      bins unnamed_port = {2};
      bins overcommit = {3};
      bins remap_full = {4};
      bins hold_pending = {5};
      bins none = {-1};
    }
  endgroup

  covergroup stream_cg;
    port_cp: coverpoint du;
    stream_cp: coverpoint stream {
      bins express = {STREAM_EXPRESS};
      bins preemptable = {STREAM_PREEMPT};
    }
    stream_port_x: cross stream_cp, port_cp;
  endgroup

  // preemptable frames as the MAC merge sublayer sent them
  covergroup fragment_cg;
    port_cp: coverpoint du;
    fragments_cp: coverpoint fragments {
      bins whole = {1};
      bins preempted_once = {2};
      bins preempted_again = {[3 : 1000]};
    }
    early_last_cp: coverpoint early_last;
    fragments_port_x: cross fragments_cp, port_cp;
  endgroup

  covergroup drop_cg;
    drop_cp: coverpoint drop {bins reason[] = {[DROP_BAD : DROP_ADMISSION]};}
  endgroup

  // gate lists, changes, steps, overruns and hold
  covergroup gate_cg;
    port_cp: coverpoint du;
    operation_cp: coverpoint gate_operation {
      bins set = {0};
      bins hold = {1};
      bins release_op = {2};
      bins set_code3 = {3};
      bins none = {-1};
    }
    code_cp: coverpoint gate_code {
      bins pending = {1};
      bins done = {2};
      bins refused_pending = {3};
      bins refused_length = {4};
      bins refused_interval = {5};
      bins refused_cycle = {6};
      bins refused_disabled = {7};
      bins none = {-1};
    }
    when_cp: coverpoint gate_when {
      bins future_base = {0};
      bins past_base = {1};
      bins none = {-1};
    }
    step_cp: coverpoint gate_step {
      bins backward = {0};
      bins forward = {1};
      bins backward_pending = {2};
      bins forward_pending = {3};
      bins none = {-1};
    }
    hold_cp: coverpoint gate_hold_stream {
      bins rise_idle = {0};
      bins rise_express = {1};
      bins rise_preemptable = {2};
      bins rise_both = {3};
      bins overrun = {4};
      bins none = {-1};
    }
    cut_cp: coverpoint gate_cut iff (gate_code == -2);
    last_hold_cp: coverpoint gate_last_hold iff (gate_code == -2);
    cut_hold_x: cross cut_cp, last_hold_cp;
    code_port_x: cross code_cp, port_cp;
  endgroup

  covergroup event_cg;
    event_cp: coverpoint event_kind {bins kind[] = {[EVENT_PAUSE_MID_FRAME : EVENT_BACKPRESSURE]};}
  endgroup

  function new();
    frame_cg  = new();
    egress_cg = new();
    recfg_cg  = new();
    stream_cg = new();
    fragment_cg = new();
    drop_cg   = new();
    event_cg  = new();
    gate_cg   = new();
  endfunction

  function void clear_gate();
    gate_operation = -1;
    gate_code = -1;
    gate_when = -1;
    gate_step = -1;
    gate_hold_stream = -1;
  endfunction

  // a list written for a change: its operations, and whether an entry is cut or the last entry
  // that runs sets hold
  function void sample_gate_list(int port, int ops[$], bit cut, bit last_hold);
    du = port >= 8;
    foreach (ops[i]) begin
      clear_gate();
      gate_operation = ops[i];
      gate_cg.sample();
    end
    clear_gate();
    gate_code = -2;
    gate_cut = cut;
    gate_last_hold = last_hold;
    gate_cg.sample();
  endfunction

  function void sample_gate_change(int port, int code, int when);
    du = port >= 8;
    clear_gate();
    gate_code = code;
    gate_when = when;
    gate_cg.sample();
  endfunction

  function void sample_gate_step(int port, bit forward, bit pending);
    du = port >= 8;
    clear_gate();
    gate_step = 2 * pending + forward;
    gate_cg.sample();
  endfunction

  // the streams busy on the port when hold rose
  function void sample_gate_hold_streams(int port, bit express_busy, bit preempt_busy);
    du = port >= 8;
    clear_gate();
    gate_hold_stream = 2 * preempt_busy + express_busy;
    gate_cg.sample();
  endfunction

  function void sample_gate_overrun(int port);
    du = port >= 8;
    clear_gate();
    gate_hold_stream = 4;
    gate_cg.sample();
  endfunction

  function void sample_frame(lub_frame frame);
    size = frame.size;
    du = frame.port >= 8;
    has_vlan = frame.has_vlan;
    ecpri = frame.ecpri;
    fault = frame.fault;
    frame_cg.sample();
  endfunction

  function void sample_egress(int port, int queue, bit frame_lossless, bit frame_multicast);
    du = port >= 8;
    prio = queue % 8;
    lossless = frame_lossless;
    multicast = frame_multicast;
    egress_cg.sample();
  endfunction

  function void sample_stream(int port, stream_e frame_stream);
    du = port >= 8;
    stream = frame_stream;
    stream_cg.sample();
  endfunction

  function void sample_fragments(int port, int frame_fragments, bit frame_early_last);
    du = port >= 8;
    fragments = frame_fragments;
    early_last = frame_early_last;
    fragment_cg.sample();
  endfunction

  function void sample_stage(int error);
    stage_error  = error;
    commit_error = -1;
    recfg_cg.sample();
  endfunction

  function void sample_commit(int error);
    stage_error  = -1;
    commit_error = error;
    recfg_cg.sample();
  endfunction

  function void sample_drop(drop_e reason);
    drop = reason;
    drop_cg.sample();
  endfunction

  function void sample_event(cover_event_e kind);
    event_kind = kind;
    event_cg.sample();
  endfunction

  function void report();
    $display("coverage frame %0.1f%% egress %0.1f%% stream %0.1f%% fragment %0.1f%% recfg %0.1f%% drop %0.1f%% event %0.1f%% gate %0.1f%%",
             frame_cg.get_coverage(), egress_cg.get_coverage(), stream_cg.get_coverage(),
             fragment_cg.get_coverage(), recfg_cg.get_coverage(), drop_cg.get_coverage(),
             event_cg.get_coverage(), gate_cg.get_coverage());
  endfunction
endclass
