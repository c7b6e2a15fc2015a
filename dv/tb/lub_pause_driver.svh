class lub_pause_driver;
  virtual lub_port_if vif[NumPorts];
  lub_scoreboard scoreboard;
  bit [7:0] value[NumPorts];

  function new(lub_scoreboard scoreboard);
    this.scoreboard = scoreboard;
  endfunction

  task set(int port, bit [7:0] mask);
    @(posedge vif[port].clk);
    vif[port].pause <= mask;
    value[port] = mask;
    scoreboard.pause_changed(port, mask, cycle_count + 1);
  endtask

  task set_bit(int port, int prio, bit paused);
    bit [7:0] mask;
    mask = value[port];
    mask[prio] = paused;
    set(port, mask);
  endtask

  function void clear_all();
    foreach (vif[p]) begin
      vif[p].pause <= '0;
      value[p] = '0;
      scoreboard.pause_changed(p, 8'h00, cycle_count + 1);
    end
  endfunction
endclass

// random pause and resume of chosen priorities on one port
class lub_pause_sequence;
  rand int on_cycles;
  rand int off_cycles;
  rand bit [7:0] mask;
  bit [7:0] allowed;
  int port;
  int rounds;

  constraint timing_c {
    on_cycles inside {[20 : 400]};
    off_cycles inside {[20 : 600]};
    (mask & ~allowed) == 0;
    mask != 0;
  }

  task run(lub_pause_driver driver);
    repeat (rounds) begin
      if (!randomize()) fail("pause sequence randomize failed");
      driver.set(port, mask);
      repeat (on_cycles) @(posedge driver.vif[port].clk);
      driver.set(port, 8'h00);
      repeat (off_cycles) @(posedge driver.vif[port].clk);
    end
  endtask
endclass
