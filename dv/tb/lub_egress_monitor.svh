class lub_egress_monitor;
  virtual lub_port_if vif;
  lub_scoreboard scoreboard;
  int port;
  int bytes_per_beat;
  int ready_percent;
  bit presented;
  bit identified;
  longint present_cycle;
  bit [15:0] first_tuser;
  byte unsigned data[$];
  int beats;
  longint beats_seen;
  longint frames_seen;
  longint aborted;

  function new(virtual lub_port_if vif, int port, lub_scoreboard scoreboard);
    this.vif = vif;
    this.port = port;
    this.scoreboard = scoreboard;
    bytes_per_beat = port < 8 ? 8 : 64;
    ready_percent = 100;
  endfunction

  function void set_ready(int percent);
    ready_percent = percent;
    if (percent >= 100) vif.m_tready <= 1'b1;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        // a core reset ends the frame on the wire without tlast
        if (beats > 0) aborted++;
        data.delete();
        beats = 0;
        presented = 1'b0;
        identified = 1'b0;
      end else begin
        sample ();
      end
      if (ready_percent < 100) vif.m_tready <= $urandom_range(99) < ready_percent;
    end
  endtask

  function void sample ();
    bit [63:0] keep;
    bit contiguous;
    if (vif.m_tvalid && !presented) begin
      presented = 1'b1;
      scoreboard.egress_started(port);
      present_cycle = cycle_count;
      first_tuser = vif.m_tuser;
    end
    if (!(vif.m_tvalid && vif.m_tready)) return;
    keep = vif.m_tkeep;
    if (bytes_per_beat == 8) keep[63:8] = '0;
    if (beats > 0 && vif.m_tuser != 0) begin
      fail($sformatf("port %0d egress tuser %0d on a beat other than the first", port, vif.m_tuser
           ));
    end
    if (!vif.m_tlast && keep != (bytes_per_beat == 8 ? 64'hFF : '1)) begin
      fail($sformatf("port %0d egress tkeep %h on a beat other than the last", port, keep));
    end
    contiguous = keep[0];
    for (int i = 1; i < bytes_per_beat; i++) if (keep[i] && !keep[i-1]) contiguous = 1'b0;
    if (!contiguous) fail($sformatf("port %0d egress tkeep %h not contiguous", port, keep));
    for (int i = 0; i < bytes_per_beat; i++) begin
      if (keep[i]) data.push_back(vif.m_tdata[8*i+:8]);
    end
    if (!identified && data.size() >= 12) begin
      identified = 1'b1;
      scoreboard.egress_identified(port, {data[8], data[9], data[10], data[11]});
    end
    beats++;
    beats_seen++;
    if (vif.m_tlast) begin
      frames_seen++;
      scoreboard.egress(port, data, first_tuser, present_cycle, cycle_count, ready_percent < 100);
      data.delete();
      beats = 0;
      presented = 1'b0;
      identified = 1'b0;
    end
  endfunction

  function bit idle();
    return beats == 0 && !presented;
  endfunction
endclass
