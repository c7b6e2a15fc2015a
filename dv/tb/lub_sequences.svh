// one stream of traffic: a port, a destination and the header that reaches it
class lub_flow;
  int port;
  bit ecpri;
  int flow_id;
  bit has_vlan;
  int pcp;
  kind_e kind;
  int dest;
  int cls;
  int group;
  int weight;

  function new(int port, bit ecpri, int flow_id, bit has_vlan, int pcp, kind_e kind, int dest,
               int cls, int group = 0, int weight = 1);
    this.port = port;
    this.ecpri = ecpri;
    this.flow_id = flow_id;
    this.has_vlan = has_vlan;
    this.pcp = pcp;
    this.kind = kind;
    this.dest = dest;
    this.cls = cls;
    this.group = group;
    this.weight = weight;
  endfunction

  function string describe();
    return $sformatf(
        "port %0d %s %h -> %s %0d class %0d",
        port,
        ecpri ? "flow" : "pcp",
        ecpri ? flow_id : pcp,
        kind.name(),
        dest,
        cls
    );
  endfunction
endclass

function automatic lub_flow make_flow(int port, bit ecpri, int flow_id, bit has_vlan, int pcp,
                                      kind_e kind, int dest, int cls, int group = 0,
                                      int weight = 1);
  lub_flow flow;
  flow = new(port, ecpri, flow_id, has_vlan, pcp, kind, dest, cls, group, weight);
  return flow;
endfunction

// constrained frames over a set of flows of one ingress port
class lub_frame_sequence;
  int port;
  int count;
  size_mode_e size_mode;
  int fixed_size;
  int fault_percent;
  int idle_percent;
  lub_flow flows[$];
  int total_weight;

  function new(int port, int count);
    this.port = port;
    this.count = count;
    size_mode = SIZES_ANY;
    fixed_size = 64;
    fault_percent = 0;
    idle_percent = 0;
  endfunction

  function void add_flow(lub_flow flow);
    if (flow.port == port) begin
      flows.push_back(flow);
      total_weight += flow.weight;
    end
  endfunction

  function lub_flow pick();
    int draw;
    draw = $urandom_range(total_weight - 1);
    foreach (flows[i]) begin
      if (draw < flows[i].weight) return flows[i];
      draw -= flows[i].weight;
    end
    return flows[$];
  endfunction

  function lub_frame next();
    lub_frame frame;
    lub_flow  flow;
    flow = pick();
    frame = new();
    frame.port = port;
    frame.bytes_per_beat = port < 8 ? 8 : 64;
    frame.size_mode = size_mode;
    frame.fixed_size = fixed_size;
    frame.fault_percent = fault_percent;
    frame.idle_percent = idle_percent;
    if (!frame.randomize() with {
          ecpri == flow.ecpri;
          has_vlan == (flow.has_vlan || !flow.ecpri);
          pcp == 3'(flow.pcp);
          flow_id == 16'(flow.flow_id);
        }) begin
      fail("frame randomize failed");
    end
    return frame;
  endfunction

  function void start(lub_ingress_driver driver);
    repeat (count) driver.put(next());
  endfunction
endclass

// random remaps of planned flows: stage, commit and wait as register calls
class lub_recfg_sequence;
  rand int flow_index;
  rand int new_prio;
  lub_flow flows[$];
  int rounds;
  int commits;
  int refused;

  constraint pick_c {
    flow_index inside {[0 : flows.size() - 1]};
    new_prio inside {[0 : 7]};
  }

  // each remap keeps the flow on its egress port
  task run(lub_env env);
    lub_flow flow;
    bit accepted;
    repeat (rounds) begin
      if (!randomize()) fail("remap randomize failed");
      flow = flows[flow_index];
      env.remap(flow.port, flow.flow_id, (flow.dest / 8) * 8 + new_prio, new_prio, accepted);
      if (accepted) commits++;
      else refused++;
    end
  endtask
endclass
