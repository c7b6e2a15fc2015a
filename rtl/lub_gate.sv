`include "lub_assert.svh"

module lub_gate
  import lub_pkg::*;
#(
    parameter bit PREEMPT_EN = 1'b1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    output logic                            init_done_o,
    input  logic           [     TOD_W-1:0] tod_i,
    // the shaper, flow and mask fields are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lub_port_cfg_t  [ NUM_PORTS-1:0] port_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // register window
    input  lub_gate_req_t                   req_i,
    output logic                            rsp_valid_o,
    output logic           [APB_DATA_W-1:0] rsp_rdata_o,
    output logic                            rsp_err_o,
    // egress ports
    output lub_gate_view_t [ NUM_PORTS-1:0] view_o,
    output logic           [ NUM_PORTS-1:0] hold_o,
    input  logic           [ NUM_PORTS-1:0] overrun_i,
    output logic           [           3:0] event_o
);

  localparam int unsigned LIST_DEPTH = NUM_PORTS * 2 * GATE_ENTRIES;
  localparam int unsigned LIST_ADDR_W = $clog2(LIST_DEPTH);
  localparam int unsigned LANES = 4;

  // registers of each port
  logic [NUM_PORTS-1:0] enable;
  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] admin_gates;
  logic [NUM_PORTS-1:0][1:0][TOD_W-1:0] base;
  logic [NUM_PORTS-1:0][1:0][GATE_NS_W-1:0] cycle;
  logic [NUM_PORTS-1:0][1:0][GATE_LEN_W-1:0] length;
  logic [NUM_PORTS-1:0][GATE_NS_W-1:0] hold_advance;
  logic [NUM_PORTS-1:0][GATE_HOLD_BYTES_W-1:0] hold_bytes;
  logic [NUM_PORTS-1:0][GATE_RATE_W-1:0] rate;
  logic [NUM_PORTS-1:0][GATE_BYTES_W-1:0] allowance;
  logic [NUM_PORTS-1:0] change;

  // state of the port schedules
  logic [NUM_PORTS-1:0] oper_bank;
  logic [NUM_PORTS-1:0] pending;
  logic [NUM_PORTS-1:0] time_known;
  logic [NUM_PORTS-1:0] running;
  logic [NUM_PORTS-1:0] step_pending;
  logic [NUM_PORTS-1:0][GATE_ENTRY_W-1:0] entry;
  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] gates_now;
  logic [NUM_PORTS-1:0][TOD_W-1:0] change_time;
  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] short_gates;
  logic [NUM_PORTS-1:0] changed;
  logic [NUM_PORTS-1:0] change_done;
  logic [NUM_PORTS-1:0] wire_ready;
  logic [NUM_PORTS-1:0] stepped;

  // register accesses to the lists
  logic reg_list_write;
  logic reg_list_read;
  logic [PORT_W-1:0] reg_list_port;
  logic reg_list_bank;
  logic [GATE_ENTRY_W-1:0] reg_list_entry;
  logic reg_list_interval;
  logic [APB_DATA_W/8-1:0] reg_list_strb;
  logic [APB_DATA_W-1:0] reg_list_data;

  // list memory
  logic init_q;
  logic [LIST_ADDR_W-1:0] init_addr_q;
  logic [LIST_ADDR_W-1:0] list_wr_addr;
  logic [LANES-1:0] interval_wr_lane;
  logic gates_wr_en;
  logic op_wr_en;
  logic [GATE_NS_W-1:0] interval_wr_data;
  logic [NUM_PRIOS-1:0] gates_wr_data;
  logic [1:0] op_wr_data;
  logic list_rd_en;
  logic [LIST_ADDR_W-1:0] list_rd_addr;
  logic [GATE_NS_W-1:0] interval_rd_data;
  logic [NUM_PRIOS-1:0] gates_rd_data;
  logic [1:0] op_rd_data;
  lub_gate_entry_t list_word;

  function automatic logic [LIST_ADDR_W-1:0] list_addr(logic [PORT_W-1:0] port, logic bank,
                                                       logic [GATE_ENTRY_W-1:0] index);
    return LIST_ADDR_W'({port, bank, index});
  endfunction

  // register window
  lub_gate_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_i          (req_i),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_rdata_o    (rsp_rdata_o),
      .rsp_err_o      (rsp_err_o),
      .enable_o       (enable),
      .admin_gates_o  (admin_gates),
      .base_o         (base),
      .cycle_o        (cycle),
      .length_o       (length),
      .hold_advance_o (hold_advance),
      .hold_bytes_o   (hold_bytes),
      .rate_o         (rate),
      .allowance_o    (allowance),
      .change_o       (change),
      .oper_bank_i    (oper_bank),
      .pending_i      (pending),
      .step_pending_i (step_pending),
      .time_known_i   (time_known),
      .running_i      (running),
      .hold_i         (hold_o),
      .entry_i        (entry),
      .gates_i        (gates_now),
      .change_time_i  (change_time),
      .short_gates_i  (short_gates),
      .changed_i      (changed),
      .change_done_i  (change_done),
      .stepped_i      (stepped),
      .overrun_i      (overrun_i),
      .event_o        (event_o),
      .list_write_o   (reg_list_write),
      .list_read_o    (reg_list_read),
      .list_port_o    (reg_list_port),
      .list_bank_o    (reg_list_bank),
      .list_entry_o   (reg_list_entry),
      .list_interval_o(reg_list_interval),
      .list_strb_o    (reg_list_strb),
      .list_data_o    (reg_list_data),
      .list_word_i    (list_word)
  );

  // initialization pass, clears both lists of every port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (32'(init_addr_q) == LIST_DEPTH - 1) begin
        init_q <= 1'b0;
      end
    end
  end

  // the wire times of the ports come from the remainder unit during the initialization pass
  assign init_done_o = !init_q && (wire_ready == '1);

  // list writes, byte lanes of the interval and the gate and operation fields apart
  assign list_wr_addr = init_q ? init_addr_q : list_addr(
      reg_list_port, reg_list_bank, reg_list_entry
  );
  assign interval_wr_data = init_q ? '0 : reg_list_data;
  assign gates_wr_data = init_q ? '0 : reg_list_data[7:0];
  assign op_wr_data = init_q ? '0 : reg_list_data[9:8];
  assign gates_wr_en = init_q || (reg_list_write && !reg_list_interval && reg_list_strb[0]);
  assign op_wr_en = init_q || (reg_list_write && !reg_list_interval && reg_list_strb[1]);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign interval_wr_lane[lane] = init_q
        || (reg_list_write && reg_list_interval && reg_list_strb[lane]);

    lub_ram_1r1w #(
        .DEPTH(LIST_DEPTH),
        .WIDTH(8)
    ) u_interval (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (interval_wr_lane[lane]),
        .wr_addr_i(list_wr_addr),
        .wr_data_i(interval_wr_data[8*lane+:8]),
        .rd_en_i  (list_rd_en),
        .rd_addr_i(list_rd_addr),
        .rd_data_o(interval_rd_data[8*lane+:8])
    );
  end

  lub_ram_1r1w #(
      .DEPTH(LIST_DEPTH),
      .WIDTH(NUM_PRIOS)
  ) u_gates (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (gates_wr_en),
      .wr_addr_i(list_wr_addr),
      .wr_data_i(gates_wr_data),
      .rd_en_i  (list_rd_en),
      .rd_addr_i(list_rd_addr),
      .rd_data_o(gates_rd_data)
  );

  lub_ram_1r1w #(
      .DEPTH(LIST_DEPTH),
      .WIDTH(2)
  ) u_op (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (op_wr_en),
      .wr_addr_i(list_wr_addr),
      .wr_data_i(op_wr_data),
      .rd_en_i  (list_rd_en),
      .rd_addr_i(list_rd_addr),
      .rd_data_o(op_rd_data)
  );

  // time of day, one sample a cycle
  logic tod_valid_q;
  logic tod_q_valid_prev;
  logic [TOD_W-1:0] tod_q;
  logic [TOD_W/2-1:0] tod_hi_next_q;
  logic [TOD_W/2:0] tod_diff_lo_q;
  logic tod_hi_same_q;
  logic tod_hi_next_same_q;
  logic tod_forward;
  logic tod_step;
  logic [6:0] tod_delta;

  // The forward move is split so that no 64-bit carry chain sits in one cycle: the low words
  // are subtracted and the high words compared, and the next cycle joins them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tod_valid_q        <= 1'b0;
      tod_q_valid_prev   <= 1'b0;
      tod_q              <= '0;
      tod_hi_next_q      <= '0;
      tod_diff_lo_q      <= '0;
      tod_hi_same_q      <= 1'b0;
      tod_hi_next_same_q <= 1'b0;
    end else begin
      tod_valid_q        <= 1'b1;
      tod_q_valid_prev   <= tod_valid_q;
      tod_q              <= tod_i;
      tod_hi_next_q      <= tod_i[TOD_W-1:TOD_W/2] + 1'b1;
      tod_diff_lo_q      <= {1'b0, tod_i[TOD_W/2-1:0]} - {1'b0, tod_q[TOD_W/2-1:0]};
      tod_hi_same_q      <= tod_i[TOD_W-1:TOD_W/2] == tod_q[TOD_W-1:TOD_W/2];
      tod_hi_next_same_q <= tod_i[TOD_W-1:TOD_W/2] == tod_hi_next_q;
    end
  end

  assign tod_forward = tod_diff_lo_q[TOD_W/2] ? tod_hi_next_same_q : tod_hi_same_q;
  assign tod_step = tod_valid_q && tod_q_valid_prev && (!tod_forward
      || (tod_diff_lo_q[TOD_W/2-1:0] > (TOD_W/2)'(GATE_STEP_NS)));
  assign tod_delta = tod_diff_lo_q[6:0];

  // port schedules
  logic [NUM_PORTS-1:0] rem_req;
  logic [NUM_PORTS-1:0] rem_wire;
  logic [NUM_PORTS-1:0][TOD_W-1:0] rem_value;
  logic [NUM_PORTS-1:0][TOD_W-1:0] rem_base;
  logic [NUM_PORTS-1:0][GATE_NS_W-1:0] rem_divisor;
  logic [NUM_PORTS-1:0] rem_gnt;
  logic [NUM_PORTS-1:0] rem_done;
  logic [NUM_PORTS-1:0] fetch_req;
  logic [NUM_PORTS-1:0] fetch_bank;
  logic [NUM_PORTS-1:0][GATE_ENTRY_W-1:0] fetch_entry;
  logic [NUM_PORTS-1:0] fetch_gnt;
  logic [NUM_PORTS-1:0] pass_req;
  logic [NUM_PORTS-1:0] pass_urgent;
  logic [NUM_PORTS-1:0] pass_offer;
  logic [NUM_PORTS-1:0] pass_bank;
  logic [NUM_PORTS-1:0] pass_gnt;
  logic [NUM_PORTS-1:0] pass_done;
  lub_gate_result_t result_word;
  lub_gate_summary_t pass_summary;
  logic pass_done_bank;
  logic [TOD_W-1:0] rem_result;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    lub_gate_port #(
        .PREEMPT_EN(PREEMPT_EN),
        .FIFO_BYTES((p < NUM_RU) ? 2 * CELL_BYTES : 8 * CELL_BYTES)
    ) u_port (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .tod_i           (tod_i),
        .now_i           (tod_q),
        .delta_i         (tod_delta),
        .step_i          (tod_step),
        .enable_i        (enable[p]),
        .admin_gates_i   (admin_gates[p]),
        .active_i        (port_cfg_i[p].preempt_active),
        .wire_overhead_i (port_cfg_i[p].wire_overhead),
        .hold_advance_i  (hold_advance[p]),
        .hold_bytes_i    (hold_bytes[p]),
        .rate_i          (rate[p]),
        .allowance_i     (allowance[p]),
        .change_i        (change[p]),
        .base_i          (base[p]),
        .cycle_i         (cycle[p]),
        .length_i        (length[p]),
        .oper_bank_o     (oper_bank[p]),
        .pending_o       (pending[p]),
        .step_pending_o  (step_pending[p]),
        .time_known_o    (time_known[p]),
        .running_o       (running[p]),
        .entry_o         (entry[p]),
        .gates_o         (gates_now[p]),
        .change_time_o   (change_time[p]),
        .short_gates_o   (short_gates[p]),
        .changed_o       (changed[p]),
        .wire_ready_o    (wire_ready[p]),
        .change_done_o   (change_done[p]),
        .rem_req_o       (rem_req[p]),
        .rem_wire_o      (rem_wire[p]),
        .rem_value_o     (rem_value[p]),
        .rem_base_o      (rem_base[p]),
        .rem_divisor_o   (rem_divisor[p]),
        .rem_gnt_i       (rem_gnt[p]),
        .rem_done_i      (rem_done[p]),
        .rem_result_i    (rem_result),
        .fetch_req_o     (fetch_req[p]),
        .fetch_bank_o    (fetch_bank[p]),
        .fetch_entry_o   (fetch_entry[p]),
        .fetch_gnt_i     (fetch_gnt[p]),
        .fetch_entry_i   (list_word),
        .fetch_result_i  (result_word),
        .pass_req_o      (pass_req[p]),
        .pass_urgent_o   (pass_urgent[p]),
        .pass_bank_o     (pass_bank[p]),
        .pass_gnt_i      (pass_gnt[p]),
        .pass_done_i     (pass_done[p]),
        .pass_done_bank_i(pass_done_bank),
        .pass_summary_i  (pass_summary),
        .view_o          (view_o[p]),
        .hold_o          (hold_o[p])
    );

    assign stepped[p] = tod_step && enable[p];
  end

  // remainder unit, change times ahead of wire times
  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);

  logic rem_idle;
  logic rem_start;
  logic [NUM_PORTS-1:0] rem_change_req;
  logic [NUM_PORTS-1:0] rem_offer;
  logic [PORT_IDX_W-1:0] rem_pick;
  logic [PORT_IDX_W-1:0] rem_owner_q;
  logic rem_unit_done;

  assign rem_change_req = rem_req & ~rem_wire;
  assign rem_offer = (rem_change_req != '0) ? rem_change_req : rem_req;

  lub_rr_arb #(
      .N(NUM_PORTS)
  ) u_rem_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rem_offer & {NUM_PORTS{rem_idle}}),
      .advance_i  (rem_start),
      .gnt_o      (rem_gnt),
      .gnt_idx_o  (rem_pick),
      .gnt_valid_o(rem_start)
  );

  // the operands of the port granted, by its grant bit
  logic rem_job_wire;
  logic [TOD_W-1:0] rem_job_value;
  logic [TOD_W-1:0] rem_job_base;
  logic [GATE_NS_W-1:0] rem_job_divisor;

  always_comb begin
    rem_job_wire = 1'b0;
    rem_job_value = '0;
    rem_job_base = '0;
    rem_job_divisor = '0;
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      if (rem_gnt[p]) begin
        rem_job_wire = rem_wire[p];
        rem_job_value = rem_value[p];
        rem_job_base = rem_base[p];
        rem_job_divisor = rem_divisor[p];
      end
    end
  end

  lub_gate_rem u_rem (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (rem_start),
      .wire_i   (rem_job_wire),
      .value_i  (rem_job_value),
      .base_i   (rem_job_base),
      .divisor_i(rem_job_divisor),
      .idle_o   (rem_idle),
      .done_o   (rem_unit_done),
      .result_o (rem_result)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_owner_q <= '0;
    end else if (rem_start) begin
      rem_owner_q <= rem_pick;
    end
  end

  always_comb begin
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      rem_done[p] = rem_unit_done && rem_owner_q == PORT_IDX_W'(p);
    end
  end

  // pass unit, one port at a time
  logic pass_idle;
  logic pass_start;
  logic [PORT_IDX_W-1:0] pass_pick;
  logic [PORT_IDX_W-1:0] pass_owner_q;
  logic pass_owner_bank_q;
  logic pass_rd_req;
  logic [GATE_ENTRY_W-1:0] pass_rd_entry;
  logic pass_rd_gnt;
  logic pass_wr_en;
  logic [GATE_ENTRY_W-1:0] pass_wr_entry;
  lub_gate_result_t pass_wr_data;
  logic pass_unit_done;

  // passes for a pending change go ahead of those for a new rate or allowance
  assign pass_offer = ((pass_req & pass_urgent) != '0) ? (pass_req & pass_urgent) : pass_req;

  lub_rr_arb #(
      .N(NUM_PORTS)
  ) u_pass_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pass_offer & {NUM_PORTS{pass_idle}}),
      .advance_i  (pass_start),
      .gnt_o      (pass_gnt),
      .gnt_idx_o  (pass_pick),
      .gnt_valid_o(pass_start)
  );

  logic pass_job_bank;
  logic [GATE_LEN_W-1:0] pass_job_length;
  logic [GATE_NS_W-1:0] pass_job_cycle;
  logic [GATE_RATE_W-1:0] pass_job_rate;
  logic [7:0] pass_job_overhead;
  logic [GATE_BYTES_W-1:0] pass_job_allowance;

  always_comb begin
    pass_job_bank = 1'b0;
    pass_job_length = '0;
    pass_job_cycle = '0;
    pass_job_rate = '0;
    pass_job_overhead = '0;
    pass_job_allowance = '0;
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      if (pass_gnt[p]) begin
        pass_job_bank = pass_bank[p];
        pass_job_length = length[p][pass_bank[p]];
        pass_job_cycle = cycle[p][pass_bank[p]];
        pass_job_rate = rate[p];
        pass_job_overhead = port_cfg_i[p].wire_overhead;
        pass_job_allowance = allowance[p];
      end
    end
  end

  lub_gate_pass u_pass (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (pass_start),
      .length_i       (pass_job_length),
      .cycle_i        (pass_job_cycle),
      .rate_i         (pass_job_rate),
      .wire_overhead_i(pass_job_overhead),
      .allowance_i    (pass_job_allowance),
      .idle_o         (pass_idle),
      .rd_req_o       (pass_rd_req),
      .rd_entry_o     (pass_rd_entry),
      .rd_gnt_i       (pass_rd_gnt),
      .rd_data_i      (list_word),
      .wr_en_o        (pass_wr_en),
      .wr_entry_o     (pass_wr_entry),
      .wr_data_o      (pass_wr_data),
      .done_o         (pass_unit_done),
      .summary_o      (pass_summary)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_owner_q      <= '0;
      pass_owner_bank_q <= 1'b0;
    end else if (pass_start) begin
      pass_owner_q      <= pass_pick;
      pass_owner_bank_q <= pass_job_bank;
    end
  end

  assign pass_done_bank = pass_owner_bank_q;

  always_comb begin
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      pass_done[p] = pass_unit_done && pass_owner_q == PORT_IDX_W'(p);
    end
  end

  // read port of the lists: register reads, then the schedules in turn, then the pass
  logic fetch_any;
  logic fetch_job_bank;
  logic [GATE_ENTRY_W-1:0] fetch_job_entry;
  logic [PORT_IDX_W-1:0] fetch_pick;
  logic fetch_go;

  lub_rr_arb #(
      .N(NUM_PORTS)
  ) u_fetch_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (fetch_req & {NUM_PORTS{!reg_list_read}}),
      .advance_i  (fetch_go),
      .gnt_o      (fetch_gnt),
      .gnt_idx_o  (fetch_pick),
      .gnt_valid_o(fetch_go)
  );

  assign fetch_any = (fetch_req != '0);

  always_comb begin
    fetch_job_bank  = 1'b0;
    fetch_job_entry = '0;
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      if (fetch_gnt[p]) begin
        fetch_job_bank  = fetch_bank[p];
        fetch_job_entry = fetch_entry[p];
      end
    end
  end
  assign pass_rd_gnt = pass_rd_req && !reg_list_read && !fetch_any;

  always_comb begin
    if (reg_list_read) begin
      list_rd_addr = list_addr(reg_list_port, reg_list_bank, reg_list_entry);
    end else if (fetch_go) begin
      list_rd_addr = list_addr(PORT_W'(fetch_pick), fetch_job_bank, fetch_job_entry);
    end else begin
      list_rd_addr = list_addr(PORT_W'(pass_owner_q), pass_owner_bank_q, pass_rd_entry);
    end
  end

  assign list_rd_en = reg_list_read || fetch_go || pass_rd_gnt;
  assign list_word.op = lub_gate_op_e'(op_rd_data);
  assign list_word.gates = gates_rd_data;
  assign list_word.interval = interval_rd_data;

  // results of the pass
  logic result_wr_en;
  logic [LIST_ADDR_W-1:0] result_wr_addr;
  lub_gate_result_t result_wr_data;

  assign result_wr_en = init_q || pass_wr_en;
  assign result_wr_addr = init_q ? init_addr_q : list_addr(
      PORT_W'(pass_owner_q), pass_owner_bank_q, pass_wr_entry
  );
  assign result_wr_data = init_q ? '0 : pass_wr_data;

  lub_ram_1r1w #(
      .DEPTH(LIST_DEPTH),
      .WIDTH($bits(lub_gate_result_t))
  ) u_results (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (result_wr_en),
      .wr_addr_i(result_wr_addr),
      .wr_data_i(result_wr_data),
      .rd_en_i  (list_rd_en),
      .rd_addr_i(list_rd_addr),
      .rd_data_o(result_word)
  );

  `LUB_ASSERT(OneReader, $onehot0({reg_list_read, fetch_go, pass_rd_gnt}))
  `LUB_ASSERT(PassOwnerSteady, (!pass_idle && $past(!pass_idle)) |-> $stable(pass_owner_q))

  `LUB_ASSERT_KNOWN(OutputsKnown, {init_done_o, view_o, hold_o, event_o})

endmodule
