class lub_ingress_driver;
  virtual lub_port_if vif;
  lub_scoreboard scoreboard;
  int port;
  int bytes_per_beat;
  int scale;
  int rate_percent;
  bit honor_xoff;
  bit [2:0] default_prio;
  lub_frame frames[$];
  bit busy;
  bit resync_due;
  int resync_size;
  longint next_start;
  longint beats_sent;
  longint frames_sent;
  longint bytes_sent;

  function new(virtual lub_port_if vif, int port, lub_scoreboard scoreboard);
    this.vif = vif;
    this.port = port;
    this.scoreboard = scoreboard;
    bytes_per_beat = port < 8 ? 8 : 64;
    scale = port < 8 ? 16 : 4;
    rate_percent = 100;
    honor_xoff = 1'b0;
    default_prio = 3'd0;
    next_start = 0;
    resync_size = port < 8 ? 16 : 64;
  endfunction

  function void put(lub_frame frame);
    frames.push_back(frame);
  endfunction

  function bit idle();
    return frames.size() == 0 && !busy && !resync_due;
  endfunction

  // the port discards everything up to the first tlast after a core reset
  task watch_reset();
    forever begin
      @(negedge vif.rst_n);
      resync_due = 1'b1;
      next_start = 0;
    end
  endtask

  task run();
    lub_frame frame;
    fork
      watch_reset();
    join_none
    forever begin
      wait (frames.size() > 0 || resync_due);
      busy = 1'b1;
      if (resync_due) begin
        resync_due = 1'b0;
        frame = make_resync_frame(port, resync_size);
      end else begin
        frame = frames.pop_front();
      end
      send(frame);
      busy = 1'b0;
    end
  endtask

  task send(lub_frame frame);
    int prio;
    longint start;
    prio = frame.has_vlan ? frame.pcp : default_prio;

    // pacing at the line rate and the partner's reaction to XOFF
    while (cycle_count * 125 < next_start || !vif.rst_n ||
           (honor_xoff && !frame.resync && vif.xoff[prio])) begin
      // a reset before the first beat puts the frame back behind the resync frame
      if (resync_due && !frame.resync) begin
        frames.push_front(frame);
        return;
      end
      @(posedge vif.clk);
    end
    start = cycle_count;
    if (next_start < start * 125) next_start = start * 125;
    next_start += longint'(frame.size + 20) * scale * 100 / rate_percent;

    foreach (frame.keeps[b]) begin
      vif.s_tvalid <= 1'b1;
      vif.s_tdata  <= beat_data(frame, b);
      vif.s_tkeep  <= frame.keeps[b];
      vif.s_tlast  <= b == frame.keeps.size() - 1;
      vif.s_tuser  <= (b == frame.keeps.size() - 1) && frame.tuser;
      do begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          cut(frame, b);
          return;
        end
      end while (!vif.s_tready);
      beats_sent++;
      if (b == 0) begin
        frame.first_cycle = cycle_count;
        scoreboard.frame_started(frame);
      end
      if (b == frame.keeps.size() - 1) frame.last_cycle = cycle_count;
      if (frame.idle_after[b] > 0 && b != frame.keeps.size() - 1) begin
        vif.s_tvalid <= 1'b0;
        repeat (frame.idle_after[b]) @(posedge vif.clk);
      end
    end
    vif.s_tvalid <= 1'b0;
    vif.s_tlast  <= 1'b0;
    vif.s_tuser  <= 1'b0;
    if (!frame.resync) begin
      frames_sent++;
      bytes_sent += frame.size;
    end
    scoreboard.frame_ended(frame);
  endtask

  // a core reset in the middle of the frame: the rest is never sent
  function void cut(lub_frame frame, int beat);
    vif.s_tvalid <= 1'b0;
    vif.s_tlast  <= 1'b0;
    vif.s_tuser  <= 1'b0;
    if (beat > 0) begin
      frame.cut = 1'b1;
      scoreboard.frame_ended(frame);
    end else if (!frame.resync) begin
      frames.push_front(frame);
    end
  endfunction

  function bit [511:0] beat_data(lub_frame frame, int beat);
    bit [511:0] value;
    int position;
    value = '0;
    position = beat * bytes_per_beat;
    for (int i = 0; i < bytes_per_beat; i++) begin
      if (position + i < frame.data.size()) value[8*i+:8] = frame.data[position+i];
    end
    return value;
  endfunction
endclass
