module tb_formal_gate_hold
  import lub_pkg::*;
#(
    parameter int unsigned CYCLES = 20000,
    // cycles of pipeline that hold may take after time reaches its instant
    parameter int unsigned PIPE_CYCLES = 3,
    // largest move of the time of day between two cycles
    parameter int unsigned TOD_MOVE_NS = GATE_STEP_NS
);

  // one RU and one DU port run a list each
  localparam int unsigned LISTS = 2;
  localparam int unsigned MAX_LENGTH = 4;
  // shortest interval and gap between a hold and the next release lead, longer than three
  // cycles of the fastest time of day
  localparam int unsigned MIN_RUN_NS = 256;
  localparam int unsigned BLOCK_BYTES = 'h200;
  localparam logic [7:0] OVERHEAD = 8'd20;

  // register offsets within a port block
  localparam int unsigned GATE_CTRL = 'h000;
  localparam int unsigned ADMIN_BASE_LO = 'h004;
  localparam int unsigned ADMIN_BASE_HI = 'h008;
  localparam int unsigned ADMIN_CYCLE = 'h00C;
  localparam int unsigned ADMIN_LENGTH = 'h010;
  localparam int unsigned CONFIG_CHANGE = 'h014;
  localparam int unsigned CHANGE_STATUS = 'h018;
  localparam int unsigned HOLD_ADVANCE = 'h038;
  localparam int unsigned ENTRY_GATES = 'h100;
  localparam int unsigned ENTRY_INTERVAL = 'h104;

  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  logic                                 init_done;
  logic          [         TOD_W-1:0]   tod = '0;
  lub_port_cfg_t [     NUM_PORTS-1:0]   port_cfg;
  lub_gate_req_t                        req = '0;
  logic                                 rsp_valid;
  logic          [    APB_DATA_W-1:0]   rsp_rdata;
  logic                                 rsp_err;
  logic          [     NUM_PORTS-1:0]   hold;
  logic          [         LISTS-1:0]   expect_high = '0;
  logic          [         LISTS-1:0]   expect_low = '0;

  always #1 clk = !clk;

  always_comb begin
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      port_cfg[p] = port_cfg_reset();
      port_cfg[p].wire_overhead = OVERHEAD;
      port_cfg[p].preempt_active = 1'b1;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  lub_gate #(
      .PREEMPT_EN(1'b1)
  ) u_gate (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .init_done_o(init_done),
      .tod_i      (tod),
      .port_cfg_i (port_cfg),
      .req_i      (req),
      .rsp_valid_o(rsp_valid),
      .rsp_rdata_o(rsp_rdata),
      .rsp_err_o  (rsp_err),
      .view_o     (),
      .hold_o     (hold),
      .overrun_i  ('0),
      .event_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // the list of each port as the reference runs it
  int unsigned port_of[LISTS];
  int unsigned length[LISTS];
  int unsigned interval[LISTS][MAX_LENGTH];
  lub_gate_op_e op[LISTS][MAX_LENGTH];
  longint unsigned cycle_ns[LISTS];
  longint unsigned advance[LISTS];
  longint unsigned change[LISTS];
  bit state_at_wrap[LISTS];
  bit running[LISTS];

  // time of day of the cycles before, newest first
  longint unsigned tod_past[PIPE_CYCLES];
  logic [NUM_PORTS-1:0] hold_q = '0;
  int unsigned checked_high[LISTS];
  int unsigned checked_low[LISTS];
  int unsigned rises[LISTS];

  // one register access, held until its response
  task automatic access(input bit write, input int unsigned addr, input logic [31:0] data,
                        output logic [31:0] rdata, output logic err);
    @(negedge clk);
    req.valid = 1'b1;
    req.write = write;
    req.addr  = GATE_WINDOW_W'(addr);
    req.wdata = data;
    req.strb  = '1;
    @(negedge clk);
    req = '0;
    while (!rsp_valid) begin
      @(negedge clk);
    end
    rdata = rsp_rdata;
    err = rsp_err;
  endtask

  task automatic write_reg(int unsigned port, int unsigned offset, logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    access(1'b1, port * BLOCK_BYTES + offset, data, rdata, err);
    if (err) begin
      $error("write of 0x%0h to port %0d failed", offset, port);
    end
  endtask

  task automatic read_reg(int unsigned port, int unsigned offset, output logic [31:0] data);
    logic err;
    access(1'b0, port * BLOCK_BYTES + offset, '0, data, err);
    if (err) begin
      $error("read of 0x%0h from port %0d failed", offset, port);
    end
  endtask

  // start times of entry i in the cycle that starts at zero
  function automatic longint unsigned entry_start(int l, int i);
    longint unsigned start;
    start = 0;
    for (int j = 0; j < i; j++) begin
      start += interval[l][j];
    end
    return start;
  endfunction

  // a release starts at least MIN_RUN_NS before the lead of the next hold, across the wrap too
  function automatic bit lead_clear(int l);
    for (int h = 0; h < int'(length[l]); h++) begin
      if (op[l][h] != GATE_OP_HOLD) begin
        continue;
      end
      for (int r = 0; r < int'(length[l]); r++) begin
        longint signed gap;
        if (op[l][r] != GATE_OP_RELEASE) begin
          continue;
        end
        gap = longint'(entry_start(l, h)) - longint'(entry_start(l, r));
        while (gap <= 0) begin
          gap += longint'(cycle_ns[l]);
        end
        if (gap < longint'(advance[l] + MIN_RUN_NS)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  task automatic draw_list(int l);
    longint unsigned sum;
    do begin
      int unsigned held;
      int unsigned released;
      length[l] = $urandom_range(2, MAX_LENGTH);
      sum = 0;
      for (int i = 0; i < int'(length[l]); i++) begin
        interval[l][i] = $urandom_range(MIN_RUN_NS, 2000);
        op[l][i] = lub_gate_op_e'($urandom_range(0, 2));
        sum += interval[l][i];
      end
      held = $urandom_range(0, length[l] - 1);
      released = (held + $urandom_range(1, length[l] - 1)) % length[l];
      op[l][held] = GATE_OP_HOLD;
      op[l][released] = GATE_OP_RELEASE;
      cycle_ns[l] = sum + $urandom_range(0, 500);
      advance[l] = $urandom_range(0, 2500);
    end while (!lead_clear(l));
    // the hold state at the end of a cycle, which the next cycle starts from
    state_at_wrap[l] = 1'b0;
    for (int i = 0; i < int'(length[l]); i++) begin
      if (op[l][i] == GATE_OP_HOLD) begin
        state_at_wrap[l] = 1'b1;
      end else if (op[l][i] == GATE_OP_RELEASE) begin
        state_at_wrap[l] = 1'b0;
      end
    end
  endtask

  // Hold as the list asks for it at time t: 0 low, 1 high, 2 either. A hold whose lead starts
  // before the change time may rise at the change or at its entry, so it is left open.
  function automatic int hold_at(int l, longint unsigned t);
    longint unsigned k;
    longint unsigned cycle_start;
    longint unsigned start;
    int state;
    if (!running[l] || t < change[l]) begin
      return 0;
    end
    k = (t - change[l]) / cycle_ns[l];
    cycle_start = change[l] + k * cycle_ns[l];
    state = (k == 0) ? 0 : int'(state_at_wrap[l]);
    for (int i = 0; i < int'(length[l]); i++) begin
      if (cycle_start + entry_start(l, i) <= t) begin
        if (op[l][i] == GATE_OP_HOLD) begin
          state = 1;
        end else if (op[l][i] == GATE_OP_RELEASE) begin
          state = 0;
        end
      end
    end
    // the lead of a hold entry within the advance, in this cycle or a later one
    for (longint unsigned c = cycle_start; c <= t + advance[l]; c += cycle_ns[l]) begin
      for (int i = 0; i < int'(length[l]); i++) begin
        start = c + entry_start(l, i);
        if (op[l][i] == GATE_OP_HOLD && start > t && start <= t + advance[l] && state != 1) begin
          state = (start >= change[l] + advance[l]) ? 1 : 2;
        end
      end
    end
    return state;
  endfunction

  // Hold must be high when the list asked for it over the last three cycles of time, and low
  // when it asked for none then and asks for none within one more move of time, so that a rise
  // a little ahead of its instant is not taken for a fault.
  always @(negedge clk) begin
    for (int l = 0; l < int'(LISTS); l++) begin
      int then_state;
      int now_state;
      int next_state;
      then_state = hold_at(l, tod_past[PIPE_CYCLES-1]);
      now_state = hold_at(l, tod);
      next_state = hold_at(l, tod + GATE_STEP_NS);
      expect_high[l] = rst_n && (then_state == 1) && (now_state == 1);
      expect_low[l] = rst_n && (then_state == 0) && (now_state == 0) && (next_state == 0);
    end
  end

  always @(posedge clk) begin
    for (int i = PIPE_CYCLES - 1; i > 0; i--) begin
      tod_past[i] <= tod_past[i-1];
    end
    tod_past[0] <= tod;
    hold_q <= hold;
    if (rst_n) begin
      for (int l = 0; l < int'(LISTS); l++) begin
        checked_high[l] += 32'(expect_high[l]);
        checked_low[l] += 32'(expect_low[l] && running[l] && tod >= change[l]);
        rises[l] += 32'(hold[port_of[l]] && !hold_q[port_of[l]]);
      end
    end
  end

  for (genvar l = 0; l < LISTS; l++) begin : g_check
    HoldLeadsHeldEntry :
    assert property (@(posedge clk) disable iff (!rst_n) expect_high[l] |-> hold[port_of[l]]);
    HoldLowOutsideHold :
    assert property (@(posedge clk) disable iff (!rst_n) expect_low[l] |-> !hold[port_of[l]]);
  end

  // time of day moves 0 to 64 ns a cycle, never a step
  always @(posedge clk) begin
    if (rst_n) begin
      tod <= tod + TOD_W'($urandom_range(0, TOD_MOVE_NS));
    end
  end

  initial begin
    logic [31:0] status;
    port_of[0] = $urandom_range(0, NUM_RU - 1);
    port_of[1] = NUM_RU + $urandom_range(0, NUM_DU - 1);
    for (int l = 0; l < int'(LISTS); l++) begin
      running[l] = 1'b0;
      checked_high[l] = 0;
      checked_low[l] = 0;
      rises[l] = 0;
      change[l] = 0;
    end
    for (int i = 0; i < int'(PIPE_CYCLES); i++) begin
      tod_past[i] = 0;
    end
    tod = {8'h0, $urandom(), 24'h0};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (init_done);

    // the lists start far enough ahead that the change time is their base time
    for (int l = 0; l < int'(LISTS); l++) begin
      longint unsigned base;
      draw_list(l);
      write_reg(port_of[l], HOLD_ADVANCE, 32'(advance[l]));
      for (int i = 0; i < int'(length[l]); i++) begin
        write_reg(port_of[l], ENTRY_GATES + 8 * i, {22'h0, op[l][i], 8'($urandom())});
        write_reg(port_of[l], ENTRY_INTERVAL + 8 * i, interval[l][i]);
      end
      base = tod + 64'd40000 + 64'($urandom_range(0, 4000));
      write_reg(port_of[l], ADMIN_BASE_LO, base[31:0]);
      write_reg(port_of[l], ADMIN_BASE_HI, base[63:32]);
      write_reg(port_of[l], ADMIN_CYCLE, 32'(cycle_ns[l]));
      write_reg(port_of[l], ADMIN_LENGTH, length[l]);
      write_reg(port_of[l], GATE_CTRL, 32'h0000_FF01);
      write_reg(port_of[l], CONFIG_CHANGE, 32'h1);
      read_reg(port_of[l], CHANGE_STATUS, status);
      if (status[3:0] != 4'(GATE_CHG_PENDING)) begin
        $error("the change of port %0d was not accepted (status 0x%0h)", port_of[l], status);
      end
      change[l] = base;
      running[l] = 1'b1;
      $display("formal_gate_hold: port %0d, %0d entries, cycle %0d ns, advance %0d ns",
               port_of[l], length[l], cycle_ns[l], advance[l]);
      for (int i = 0; i < int'(length[l]); i++) begin
        $display("formal_gate_hold:   entry %0d %s %0d ns", i, op[l][i].name(), interval[l][i]);
      end
    end

    repeat (CYCLES) @(negedge clk);
    for (int l = 0; l < int'(LISTS); l++) begin
      $display("formal_gate_hold: port %0d held in %0d checked cycles, released in %0d, %0d rises",
               port_of[l], checked_high[l], checked_low[l], rises[l]);
    end
    if (checked_high[0] == 0 || checked_high[1] == 0 || rises[0] < 2 || rises[1] < 2) begin
      $error("the run missed a case it is meant to cover");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
