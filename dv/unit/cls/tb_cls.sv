module tb_cls;
  import lub_pkg::*;
  import tb_cls_pkg::*;

  localparam int unsigned MAX_CYCLES = 200000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tb_cls_if bus (.clk(clk));

  lub_cls u_dut (
      .clk_i             (clk),
      .rst_ni            (bus.rst_n),
      .init_done_o       (bus.init_done),
      .epoch_i           (bus.epoch),
      .in_valid_i        (bus.in_valid),
      .in_cell_i         (bus.in_cell),
      .in_ready_o        (bus.in_ready),
      .out_valid_o       (bus.out_valid),
      .out_cell_o        (bus.out_cell),
      .out_res_o         (bus.out_res),
      .out_ready_i       (bus.out_ready),
      .stage_valid_i     (bus.stage_valid),
      .stage_req_i       (bus.stage_req),
      .stage_busy_o      (bus.stage_busy),
      .stage_done_o      (bus.stage_done),
      .stage_err_o       (bus.stage_err),
      .log_count_o       (bus.log_count),
      .staged_ports_o    (bus.staged_ports),
      .log_rd_idx_i      (bus.log_rd_idx),
      .log_rd_pcp_o      (bus.log_rd_pcp),
      .log_rd_key_o      (bus.log_rd_key),
      .log_rd_old_o      (bus.log_rd_old),
      .log_rd_old_valid_o(bus.log_rd_old_valid),
      .log_rd_new_o      (bus.log_rd_new),
      .log_rd_new_valid_o(bus.log_rd_new_valid),
      .commit_pending_i  (bus.commit_pending),
      .replay_i          (bus.replay),
      .replay_done_o     (bus.replay_done)
  );

  // cycle watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  initial begin
    cls_env env;
    env = new(bus);
    env.run();
    $finish;
  end

endmodule
