module tb_formal_adm
  import lub_pkg::*;
#(
    parameter int unsigned CYCLES = 20000,
    parameter bit MCAST_EN = 1'b1,
    parameter int unsigned RU_PORTS = NUM_RU,
    parameter int unsigned DU_PORTS = NUM_DU,
    parameter int unsigned PRIOS = NUM_PRIOS,
    parameter int unsigned GROUPS = NUM_RGROUPS,
    parameter int unsigned CELLS = NUM_CELLS
);
  localparam int unsigned QUEUES = (RU_PORTS + DU_PORTS) * PRIOS;
  localparam int unsigned PORT_PRIOS = (RU_PORTS + DU_PORTS) * PRIOS;
  localparam int unsigned DL_QUEUES = RU_PORTS * PRIOS;
  localparam int unsigned FEWER_PORTS = (RU_PORTS < DU_PORTS) ? RU_PORTS : DU_PORTS;
  localparam int unsigned USED_QUEUES = (FEWER_PORTS * PRIOS < 4) ? FEWER_PORTS * PRIOS : 4;
  localparam int unsigned USED_GROUPS = (GROUPS < 4) ? GROUPS : 4;

  localparam int unsigned SLOTS = 8;
  localparam int unsigned QUIET = 4;
  localparam int unsigned LIMIT_W = 2;
  localparam int unsigned NUM_REL = 2 * NUM_DIRS;
  localparam int unsigned SLOT_W = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_DIRS-1:0] in_valid = '0;
  logic [NUM_DIRS-1:0][PORT_W-1:0] in_port = '0;
  logic [NUM_DIRS-1:0] in_last = '0;
  logic [NUM_DIRS-1:0] in_bad = '0;
  logic [NUM_DIRS-1:0][PRIO_W-1:0] in_cls = '0;
  logic [NUM_DIRS-1:0][QUEUE_W-1:0] in_queue = '0;
  logic [NUM_DIRS-1:0][RGROUP_W-1:0] in_group = '0;
  logic [NUM_DIRS-1:0] alloc_valid = '0;
  logic [NUM_DIRS-1:0] wr_ready = '0;
  logic [NUM_REL-1:0] rel_valid = '0;
  logic [NUM_REL-1:0][SLOT_W-1:0] rel_slot = '0;
  logic [PRIOS-1:0] lossless = '0;
  logic [QUEUES-1:0][ALPHA_W-1:0] alpha = '0;
  logic [QUEUES-1:0][LIMIT_W-1:0] queue_min = '0;
  logic [QUEUES-1:0][POOL_W-1:0] queue_pool = '0;
  logic [GROUPS-1:0][LIMIT_W-1:0] resv = '0;
  logic [GROUPS-1:0][POOL_W-1:0] resv_pool = '0;
  logic [PORT_PRIOS-1:0][LIMIT_W-1:0] headroom = '0;
  logic [NUM_POOLS-1:0][LIMIT_W+1:0] pool_size = '0;

  always #1 clk = !clk;

  formal_adm #(
      .MCAST_EN(MCAST_EN),
      .RU_PORTS(RU_PORTS),
      .DU_PORTS(DU_PORTS),
      .PRIOS   (PRIOS),
      .GROUPS  (GROUPS),
      .CELLS   (CELLS),
      .SLOTS   (SLOTS),
      .QUIET   (QUIET),
      .LIMIT_W (LIMIT_W)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .in_valid_i   (in_valid),
      .in_port_i    (in_port),
      .in_last_i    (in_last),
      .in_bad_i     (in_bad),
      .in_cls_i     (in_cls),
      .in_queue_i   (in_queue),
      .in_group_i   (in_group),
      .alloc_valid_i(alloc_valid),
      .wr_ready_i   (wr_ready),
      .rel_valid_i  (rel_valid),
      .rel_slot_i   (rel_slot),
      .lossless_i   (lossless),
      .alpha_i      (alpha),
      .queue_min_i  (queue_min),
      .queue_pool_i (queue_pool),
      .resv_i       (resv),
      .resv_pool_i  (resv_pool),
      .headroom_i   (headroom),
      .pool_size_i  (pool_size),
      .watch_pp_i   ('0),
      .watch_queue_i('0),
      .watch_group_i('0)
  );

  // what the run went through
  int unsigned written;
  int unsigned lossless_written;
  int unsigned headroom_charged;
  int unsigned headroom_full;
  int unsigned released;
  int unsigned quiet_checks;

  // one cycle of stimulus; a stalled cell keeps its fields
  task automatic drive(int unsigned phase);
    logic [SLOTS-1:0] taken;
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      if (!u_harness.stall_q[d]) begin
        in_valid[d] = (phase == 0) && ($urandom_range(99) < 70);
        in_port[d] = PORT_W'($urandom_range(1));
        in_last[d] = $urandom_range(99) < 40;
        in_bad[d] = $urandom_range(99) < 5;
        in_cls[d] = PRIO_W'($urandom_range(PRIOS - 1));
        in_group[d] = RGROUP_W'($urandom_range(USED_GROUPS - 1));
        in_queue[d] = (d == int'(DIR_UL)) ? QUEUE_W'(DL_QUEUES + $urandom_range(USED_QUEUES - 1)) :
            QUEUE_W'($urandom_range(USED_QUEUES - 1));
      end
      alloc_valid[d] = (phase == 2 || $urandom_range(99) < 80) && u_harness.slot_free[d];
      wr_ready[d] = (phase == 2) || ($urandom_range(99) < 85);
    end
    taken = '0;
    for (int r = 0; r < int'(NUM_REL); r++) begin
      int slot;
      slot = $urandom_range(SLOTS - 1);
      rel_slot[r] = SLOT_W'(slot);
      rel_valid[r] = (phase != 2) && ($urandom_range(99) < ((phase == 1) ? 60 : 15)) &&
          u_harness.held_q[slot] && !taken[slot];
      if (rel_valid[r]) begin
        taken[slot] = 1'b1;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      count();
    end
  end

  function automatic void count();
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      if (u_harness.ev_valid[d] && !u_harness.ev[d].abort) begin
        written++;
        lossless_written += int'(u_harness.ev[d].charge.acct.lossless);
        headroom_charged += int'(u_harness.ev[d].charge.budget == BUDGET_HEADROOM);
      end
    end
    for (int p = 0; p < int'(PORT_PRIOS); p++) begin
      headroom_full += int'((headroom[p] != '0) && (32'(u_harness.pp_headroom[p]) == 32'(headroom[p])));
    end
    released += $countones(rel_valid);
    quiet_checks += int'((32'(u_harness.quiet_q) >= QUIET) && (u_harness.shadow_pp != '0));
  endfunction

  initial begin
    written = 0;
    lossless_written = 0;
    headroom_charged = 0;
    headroom_full = 0;
    released = 0;
    quiet_checks = 0;
    lossless = PRIOS'($urandom());
    if (lossless == '0) begin
      lossless[$urandom_range(PRIOS-1)] = 1'b1;
    end
    for (int q = 0; q < int'(QUEUES); q++) begin
      alpha[q] = ALPHA_W'($urandom_range(ALPHA_MAX));
      queue_min[q] = LIMIT_W'($urandom());
      queue_pool[q] = POOL_W'($urandom());
    end
    for (int g = 0; g < int'(GROUPS); g++) begin
      resv[g] = LIMIT_W'($urandom());
      resv_pool[g] = POOL_W'($urandom());
    end
    for (int p = 0; p < int'(PORT_PRIOS); p++) begin
      headroom[p] = LIMIT_W'($urandom());
    end
    for (int k = 0; k < int'(NUM_POOLS); k++) begin
      pool_size[k] = (LIMIT_W + 2)'($urandom());
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // busy, then releases only, then quiet
      int unsigned step;
      step = cycle % 60;
      drive((step < 40) ? 0 : (step < 50) ? 1 : 2);
      @(negedge clk);
    end
    $display("formal_adm: %0d cells written, %0d lossless, %0d on headroom, %0d released", written,
             lossless_written, headroom_charged, released);
    $display("formal_adm: %0d cycles with a full headroom, %0d quiet checks with lossless cells",
             headroom_full, quiet_checks);
    if (written == 0 || lossless_written == 0 || headroom_charged == 0 || headroom_full == 0
        || released == 0 || quiet_checks == 0) begin
      $error("the run missed a case it is meant to cover");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
