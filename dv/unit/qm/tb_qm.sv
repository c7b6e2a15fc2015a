module tb_qm
  import lub_pkg::*;
  import tb_qm_pkg::*;
  import tb_qm_mcast_pkg::*;
#(
    parameter int unsigned NUM_OUT = NUM_DU,
    parameter int unsigned QUEUE_BASE = NUM_DL_QUEUES,
    parameter bit MCAST_EN = 1'b0,
    parameter int unsigned CELLS = 64,
    parameter int unsigned COPY_SLOTS = 1024,
    parameter int unsigned CYCLES = 6000
);

  localparam int unsigned NQ = NUM_OUT * NUM_PRIOS;
  localparam int unsigned LQ_W = $clog2(NQ);
  localparam int unsigned WATCHDOG = 20 * CYCLES + 20000;

  tb_qm_if bus ();

  logic       [NQ-1:0]       head_valid;
  lub_frame_t [NQ-1:0]       head;
  logic       [NQ-1:0][15:0] enq_frames;
  logic       [NQ-1:0][15:0] deq_frames;
  logic       [NQ-1:0][15:0] queue_frames;

  always_comb begin
    for (int q = 0; q < int'(bus.MAX_NQ); q++) begin
      bus.head_valid[q]   = (q < int'(NQ)) ? head_valid[q] : 1'b0;
      bus.head[q]         = (q < int'(NQ)) ? head[q] : '0;
      bus.enq_frames[q]   = (q < int'(NQ)) ? enq_frames[q] : '0;
      bus.deq_frames[q]   = (q < int'(NQ)) ? deq_frames[q] : '0;
      bus.queue_frames[q] = (q < int'(NQ)) ? queue_frames[q] : '0;
    end
  end

  lub_qm #(
      .NUM_OUT   (NUM_OUT),
      .QUEUE_BASE(QUEUE_BASE),
      .MCAST_EN  (MCAST_EN),
      .CELLS     (CELLS),
      .COPY_SLOTS(COPY_SLOTS)
  ) dut (
      .clk_i             (bus.clk),
      .rst_ni            (bus.rst_n),
      .init_done_o       (bus.init_done),
      .ev_valid_i        (bus.ev_valid),
      .ev_i              (bus.ev),
      .head_valid_o      (head_valid),
      .head_o            (head),
      .pop_valid_i       (bus.pop_valid),
      .pop_queue_i       (bus.pop_queue[LQ_W-1:0]),
      .chain_rd_valid_i  (bus.chain_rd_valid),
      .chain_rd_ptr_i    (bus.chain_rd_ptr),
      .chain_rd_data_o   (bus.chain_rd_data),
      .rel_valid_i       (bus.rel_valid),
      .rel_i             (bus.rel),
      .rel_members_i     (bus.rel_members),
      .ret_valid_i       (bus.ret_valid),
      .ret_frame_i       (bus.ret_frame),
      .free_valid_o      (bus.free_valid),
      .free_ptr_o        (bus.free_ptr),
      .chg_valid_o       (bus.chg_valid),
      .chg_o             (bus.chg),
      .flush_valid_i     (bus.flush_valid),
      .flush_queue_i     (bus.flush_queue[LQ_W-1:0]),
      .flush_ready_o     (bus.flush_ready),
      .walker_idle_o     (bus.walker_idle),
      .hold_i            (bus.hold),
      .hold_release_i    (bus.hold_release),
      .hold_parked_o     (bus.hold_parked),
      .done_valid_o      (bus.done_valid),
      .done_port_o       (bus.done_port),
      .done_epoch_o      (bus.done_epoch),
      .done_queue_o      (bus.done_queue),
      .done_queue_valid_o(bus.done_queue_valid),
      .done_drop_o       (bus.done_drop),
      .done_lossless_o   (bus.done_lossless),
      .done_len_o        (bus.done_len),
      .enq_frames_o      (enq_frames),
      .deq_frames_o      (deq_frames),
      .queue_frames_o    (queue_frames),
      .cells_held_o      (bus.cells_held),
      .copy_rel_valid_o  (bus.copy_rel_valid),
      .copy_rel_o        (bus.copy_rel)
  );

  // clock
  initial begin
    bus.clk = 1'b0;
    forever #1 bus.clk = !bus.clk;
  end

  // watchdog
  int unsigned cycle_count;

  initial begin
    cycle_count = 0;
    forever begin
      @(posedge bus.clk);
      cycle_count++;
      if (cycle_count > WATCHDOG) begin
        $error("watchdog: no end after %0d cycles", WATCHDOG);
        $finish;
      end
    end
  end

  // test
  qm_mcast_env env;

  initial begin
    qm_cfg cfg;
    cfg            = new();
    cfg.nq         = NQ;
    cfg.queue_base = QUEUE_BASE;
    cfg.in_base    = (NUM_OUT == NUM_RU) ? NUM_RU : 0;
    cfg.num_in     = (NUM_OUT == NUM_RU) ? NUM_DU : NUM_RU;
    cfg.cells      = CELLS;
    cfg.cycles     = CYCLES;
    cfg.mcast      = MCAST_EN && (NUM_OUT == NUM_RU);
    cfg.copy_slots = COPY_SLOTS;
    env            = new(bus, cfg);
    env.run();
    $finish;
  end

endmodule
