`include "lub_assert.svh"

module lub_gate
  import lub_pkg::*;
#(
    parameter bit PREEMPT_EN = 1'b1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    output logic                                  init_done_o,
    input  logic           [         TOD_W-1:0]   tod_i,
    // the shaper, flow and mask fields are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lub_port_cfg_t  [     NUM_PORTS-1:0]   port_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // register window
    input  lub_gate_req_t                         req_i,
    output logic                                  rsp_valid_o,
    output logic           [    APB_DATA_W-1:0]   rsp_rdata_o,
    output logic                                  rsp_err_o,
    // egress ports
    output lub_gate_view_t [     NUM_PORTS-1:0]   view_o,
    output logic           [     NUM_PORTS-1:0]   hold_o,
    input  logic           [     NUM_PORTS-1:0]   overrun_i,
    output logic           [               3:0]   event_o
);

  localparam int unsigned BLOCK_W = 9;
  localparam int unsigned OFFSET_W = BLOCK_W - 2;
  localparam int unsigned LIST_DEPTH = NUM_PORTS * 2 * GATE_ENTRIES;
  localparam int unsigned LIST_ADDR_W = $clog2(LIST_DEPTH);
  localparam int unsigned LANES = 4;

  // word offsets of the port block
  typedef enum logic [OFFSET_W-1:0] {
    REG_CTRL           = 7'h00,
    REG_ADMIN_BASE_LO  = 7'h01,
    REG_ADMIN_BASE_HI  = 7'h02,
    REG_ADMIN_CYCLE    = 7'h03,
    REG_ADMIN_LENGTH   = 7'h04,
    REG_CONFIG_CHANGE  = 7'h05,
    REG_CHANGE_STATUS  = 7'h06,
    REG_OPER_STATE     = 7'h07,
    REG_OPER_BASE_LO   = 7'h08,
    REG_OPER_BASE_HI   = 7'h09,
    REG_OPER_CYCLE     = 7'h0A,
    REG_OPER_LENGTH    = 7'h0B,
    REG_CHANGE_TIME_LO = 7'h0C,
    REG_CHANGE_TIME_HI = 7'h0D,
    REG_HOLD_ADVANCE   = 7'h0E,
    REG_HOLD_BYTES     = 7'h0F,
    REG_RATE           = 7'h10,
    REG_ALLOWANCE      = 7'h11,
    REG_GATE_OVERRUNS  = 7'h12,
    REG_SHORT_GATES    = 7'h13,
    REG_GATE_EVENTS    = 7'h14
  } gate_reg_e;

  typedef enum logic [1:0] {
    EVENT_CHANGED = 2'd0,
    EVENT_REFUSED = 2'd1,
    EVENT_STEP    = 2'd2,
    EVENT_OVERRUN = 2'd3
  } gate_event_e;

  // per-port registers
  logic [NUM_PORTS-1:0] enable_q;
  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] admin_gates_q;
  logic [NUM_PORTS-1:0][1:0][TOD_W-1:0] base_q;
  logic [NUM_PORTS-1:0][1:0][GATE_NS_W-1:0] cycle_q;
  logic [NUM_PORTS-1:0][1:0][GATE_LEN_W-1:0] length_q;
  logic [NUM_PORTS-1:0][1:0][GATE_ENTRIES-1:0][LANES-1:0] long_q;
  logic [NUM_PORTS-1:0][1:0][GATE_ENTRIES-1:0] short_q;
  logic [NUM_PORTS-1:0][GATE_NS_W-1:0] hold_advance_q;
  logic [NUM_PORTS-1:0][GATE_HOLD_BYTES_W-1:0] hold_bytes_q;
  logic [NUM_PORTS-1:0][GATE_RATE_W-1:0] rate_q;
  logic [NUM_PORTS-1:0][GATE_BYTES_W-1:0] allowance_q;
  logic [NUM_PORTS-1:0][31:0] overruns_q;
  logic [NUM_PORTS-1:0][3:0] events_q;
  lub_gate_status_e [NUM_PORTS-1:0] code_q;

  // state of the port schedules
  logic [NUM_PORTS-1:0] oper_bank;
  logic [NUM_PORTS-1:0] pending;
  logic [NUM_PORTS-1:0] time_known;
  logic [NUM_PORTS-1:0] running;
  logic [NUM_PORTS-1:0] step_pending;
  logic [NUM_PORTS-1:0] hold;
  logic [NUM_PORTS-1:0][GATE_ENTRY_W-1:0] entry;
  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] gates_now;
  logic [NUM_PORTS-1:0][TOD_W-1:0] change_time;
  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] short_gates;
  logic [NUM_PORTS-1:0] changed;
  logic [NUM_PORTS-1:0] change_done;
  logic [NUM_PORTS-1:0] wire_ready;
  logic [NUM_PORTS-1:0] stepped;

  // access stages
  logic acc_valid_q;
  logic acc_write_q;
  logic [GATE_WINDOW_W-1:0] acc_addr_q;
  logic [APB_DATA_W-1:0] acc_wdata_q;
  logic [APB_DATA_W/8-1:0] acc_strb_q;
  logic [PORT_W-1:0] acc_port;
  logic [OFFSET_W-1:0] acc_word;
  logic acc_in_list;
  logic [GATE_ENTRY_W-1:0] acc_entry;
  logic acc_interval;
  logic acc_mapped;
  logic acc_admin;
  logic acc_ro;
  logic acc_err;
  logic do_write;
  logic do_list_read;
  logic change_req;
  logic [APB_DATA_W-1:0] reg_rdata;
  logic list_read_q;
  logic list_interval_q;
  logic rsp_valid_q;
  logic rsp_err_q;
  logic [APB_DATA_W-1:0] rsp_rdata_q;
  logic [APB_DATA_W-1:0] old_word;
  logic [APB_DATA_W-1:0] new_word;
  logic admin_bank;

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

  function automatic logic [LIST_ADDR_W-1:0] list_addr(logic [PORT_W-1:0] port, logic bank,
                                                       logic [GATE_ENTRY_W-1:0] index);
    return LIST_ADDR_W'({port, bank, index});
  endfunction

  function automatic logic [APB_DATA_W-1:0] merge(logic [APB_DATA_W-1:0] old,
                                                  logic [APB_DATA_W-1:0] data,
                                                  logic [APB_DATA_W/8-1:0] strb);
    logic [APB_DATA_W-1:0] result;
    for (int i = 0; i < APB_DATA_W / 8; i++) begin
      result[8*i+:8] = strb[i] ? data[8*i+:8] : old[8*i+:8];
    end
    return result;
  endfunction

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

  // request stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
      acc_write_q <= 1'b0;
      acc_addr_q  <= '0;
      acc_wdata_q <= '0;
      acc_strb_q  <= '0;
    end else begin
      acc_valid_q <= req_i.valid;
      if (req_i.valid) begin
        acc_write_q <= req_i.write;
        acc_addr_q  <= req_i.addr;
        acc_wdata_q <= req_i.wdata;
        acc_strb_q  <= req_i.strb;
      end
    end
  end

  // decode
  assign acc_port = acc_addr_q[GATE_WINDOW_W-1:BLOCK_W];
  assign acc_word = acc_addr_q[BLOCK_W-1:2];
  assign acc_in_list = acc_word[OFFSET_W-1];
  assign acc_entry = acc_word[GATE_ENTRY_W:1];
  assign acc_interval = acc_word[0];
  assign admin_bank = !oper_bank[acc_port];

  always_comb begin
    acc_mapped = 1'b0;
    acc_admin  = 1'b0;
    acc_ro     = 1'b0;
    if (32'(acc_port) < NUM_PORTS && acc_addr_q[1:0] == 2'b00) begin
      if (acc_in_list) begin
        acc_mapped = 1'b1;
        acc_admin  = 1'b1;
      end else begin
        case (acc_word)
          REG_CTRL, REG_HOLD_ADVANCE, REG_HOLD_BYTES, REG_RATE, REG_ALLOWANCE, REG_GATE_OVERRUNS,
              REG_GATE_EVENTS, REG_CONFIG_CHANGE: begin
            acc_mapped = 1'b1;
          end
          REG_ADMIN_BASE_LO, REG_ADMIN_BASE_HI, REG_ADMIN_CYCLE, REG_ADMIN_LENGTH: begin
            acc_mapped = 1'b1;
            acc_admin  = 1'b1;
          end
          REG_CHANGE_STATUS, REG_OPER_STATE, REG_OPER_BASE_LO, REG_OPER_BASE_HI, REG_OPER_CYCLE,
              REG_OPER_LENGTH, REG_CHANGE_TIME_LO, REG_CHANGE_TIME_HI, REG_SHORT_GATES: begin
            acc_mapped = 1'b1;
            acc_ro     = 1'b1;
          end
          default: begin
            acc_mapped = 1'b0;
          end
        endcase
      end
    end
  end

  // A write to the administrative list while a change is pending is refused, as is one to a
  // read-only register.
  assign acc_err = !acc_mapped
      || (acc_write_q && (acc_ro || (acc_admin && pending[acc_port])));
  assign do_write = acc_valid_q && acc_write_q && !acc_err;
  assign do_list_read = acc_valid_q && !acc_write_q && !acc_err && acc_in_list;
  assign change_req = do_write && !acc_in_list && acc_word == REG_CONFIG_CHANGE && acc_wdata_q[0];

  // read data of the plain registers
  always_comb begin
    reg_rdata = '0;
    case (acc_word)
      REG_CTRL: begin
        reg_rdata[0] = enable_q[acc_port];
        reg_rdata[15:8] = admin_gates_q[acc_port];
      end
      REG_ADMIN_BASE_LO: reg_rdata = base_q[acc_port][admin_bank][31:0];
      REG_ADMIN_BASE_HI: reg_rdata = base_q[acc_port][admin_bank][63:32];
      REG_ADMIN_CYCLE: reg_rdata = cycle_q[acc_port][admin_bank];
      REG_ADMIN_LENGTH: reg_rdata[GATE_LEN_W-1:0] = length_q[acc_port][admin_bank];
      REG_CHANGE_STATUS: begin
        reg_rdata[3:0] = code_q[acc_port];
        reg_rdata[4] = pending[acc_port];
        reg_rdata[5] = time_known[acc_port];
      end
      REG_OPER_STATE: begin
        reg_rdata[GATE_ENTRY_W-1:0] = entry[acc_port];
        reg_rdata[8] = running[acc_port];
        reg_rdata[9] = hold[acc_port];
        reg_rdata[10] = step_pending[acc_port];
        reg_rdata[23:16] = gates_now[acc_port];
      end
      REG_OPER_BASE_LO: reg_rdata = base_q[acc_port][oper_bank[acc_port]][31:0];
      REG_OPER_BASE_HI: reg_rdata = base_q[acc_port][oper_bank[acc_port]][63:32];
      REG_OPER_CYCLE: reg_rdata = cycle_q[acc_port][oper_bank[acc_port]];
      REG_OPER_LENGTH: reg_rdata[GATE_LEN_W-1:0] = length_q[acc_port][oper_bank[acc_port]];
      REG_CHANGE_TIME_LO: reg_rdata = change_time[acc_port][31:0];
      REG_CHANGE_TIME_HI: reg_rdata = change_time[acc_port][63:32];
      REG_HOLD_ADVANCE: reg_rdata = hold_advance_q[acc_port];
      REG_HOLD_BYTES: reg_rdata[GATE_HOLD_BYTES_W-1:0] = hold_bytes_q[acc_port];
      REG_RATE: reg_rdata[GATE_RATE_W-1:0] = rate_q[acc_port];
      REG_ALLOWANCE: reg_rdata[GATE_BYTES_W-1:0] = allowance_q[acc_port];
      REG_GATE_OVERRUNS: reg_rdata = overruns_q[acc_port];
      REG_SHORT_GATES: reg_rdata[NUM_PRIOS-1:0] = short_gates[acc_port];
      REG_GATE_EVENTS: reg_rdata[3:0] = events_q[acc_port];
      default: reg_rdata = '0;
    endcase
  end

  assign old_word = reg_rdata;
  assign new_word = merge(old_word, acc_wdata_q, acc_strb_q);

  // plain register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q       <= '0;
      admin_gates_q  <= '1;
      base_q         <= '0;
      cycle_q        <= '0;
      length_q       <= '0;
      hold_advance_q <= '0;
      hold_bytes_q   <= '0;
      allowance_q    <= '0;
      for (int p = 0; p < int'(NUM_PORTS); p++) begin
        rate_q[p] <= (p < int'(NUM_RU)) ? GATE_RATE_RU_RESET : GATE_RATE_DU_RESET;
      end
    end else if (do_write && !acc_in_list) begin
      case (acc_word)
        REG_CTRL: begin
          enable_q[acc_port] <= new_word[0];
          admin_gates_q[acc_port] <= new_word[15:8];
        end
        REG_ADMIN_BASE_LO: base_q[acc_port][admin_bank][31:0] <= new_word;
        REG_ADMIN_BASE_HI: base_q[acc_port][admin_bank][63:32] <= new_word;
        REG_ADMIN_CYCLE: cycle_q[acc_port][admin_bank] <= new_word;
        REG_ADMIN_LENGTH: length_q[acc_port][admin_bank] <= new_word[GATE_LEN_W-1:0];
        REG_HOLD_ADVANCE: hold_advance_q[acc_port] <= new_word;
        REG_HOLD_BYTES: hold_bytes_q[acc_port] <= new_word[GATE_HOLD_BYTES_W-1:0];
        REG_RATE: rate_q[acc_port] <= new_word[GATE_RATE_W-1:0];
        REG_ALLOWANCE: allowance_q[acc_port] <= new_word[GATE_BYTES_W-1:0];
        default: ;
      endcase
    end
  end

  // Each byte lane of an interval keeps a flag of its own contribution to 64 or more, so that a
  // write with partial strobes keeps the check exact and a change is checked at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_q <= '0;
    end else if (do_write && acc_in_list && acc_interval) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        if (acc_strb_q[lane]) begin
          long_q[acc_port][admin_bank][acc_entry][lane] <= (lane == 0) ?
              (acc_wdata_q[7:6] != '0) : (acc_wdata_q[8*lane+:8] != '0);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      for (int b = 0; b < 2; b++) begin
        for (int i = 0; i < int'(GATE_ENTRIES); i++) begin
          short_q[p][b][i] = (long_q[p][b][i] == '0);
        end
      end
    end
  end

  // change requests
  lub_gate_status_e change_code;
  logic change_accept;
  logic [GATE_ENTRIES-1:0] length_mask;

  always_comb begin
    length_mask = '0;
    for (int i = 0; i < int'(GATE_ENTRIES); i++) begin
      length_mask[i] = (i < int'(length_q[acc_port][admin_bank]));
    end
  end

  always_comb begin
    if (pending[acc_port] || step_pending[acc_port]) begin
      change_code = GATE_CHG_REFUSED_PENDING;
    end else if (!enable_q[acc_port]) begin
      change_code = GATE_CHG_REFUSED_DISABLED;
    end else if (length_q[acc_port][admin_bank] == '0
                 || 32'(length_q[acc_port][admin_bank]) > GATE_ENTRIES) begin
      change_code = GATE_CHG_REFUSED_LENGTH;
    end else if ((short_q[acc_port][admin_bank] & length_mask) != '0) begin
      change_code = GATE_CHG_REFUSED_INTERVAL;
    end else if (cycle_q[acc_port][admin_bank] < GATE_NS_W'(GATE_MIN_NS)) begin
      change_code = GATE_CHG_REFUSED_CYCLE;
    end else begin
      change_code = GATE_CHG_PENDING;
    end
  end

  assign change_accept = change_req && change_code == GATE_CHG_PENDING;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q <= {NUM_PORTS{GATE_CHG_NONE}};
    end else begin
      for (int p = 0; p < int'(NUM_PORTS); p++) begin
        if (change_req && acc_port == PORT_W'(p)) begin
          code_q[p] <= change_code;
        end else if (change_done[p]) begin
          code_q[p] <= GATE_CHG_DONE;
        end
      end
    end
  end

  // events and overruns; an event in the cycle of a clear is kept
  logic [NUM_PORTS-1:0][3:0] event_set;

  always_comb begin
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      event_set[p] = '0;
      event_set[p][EVENT_CHANGED] = changed[p];
      event_set[p][EVENT_REFUSED] = change_req && acc_port == PORT_W'(p)
          && change_code != GATE_CHG_PENDING;
      event_set[p][EVENT_STEP] = stepped[p];
      event_set[p][EVENT_OVERRUN] = overrun_i[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q   <= '0;
      overruns_q <= '0;
      event_o    <= '0;
    end else begin
      event_o <= '0;
      for (int p = 0; p < int'(NUM_PORTS); p++) begin
        logic [3:0] clear;
        logic clear_count;
        clear = (do_write && !acc_in_list && acc_word == REG_GATE_EVENTS
                 && acc_port == PORT_W'(p) && acc_strb_q[0]) ? acc_wdata_q[3:0] : '0;
        clear_count = do_write && !acc_in_list && acc_word == REG_GATE_OVERRUNS
            && acc_port == PORT_W'(p);
        events_q[p] <= (events_q[p] & ~clear) | event_set[p];
        event_o <= event_o | event_set[p];
        if (clear_count) begin
          overruns_q[p] <= '0;
        end else if (overrun_i[p]) begin
          overruns_q[p] <= overruns_q[p] + 1'b1;
        end
      end
    end
  end

  // list writes, byte lanes of the interval and the gate and operation fields apart
  assign list_wr_addr = init_q ? init_addr_q : list_addr(acc_port, admin_bank, acc_entry);
  assign interval_wr_data = init_q ? '0 : acc_wdata_q;
  assign gates_wr_data = init_q ? '0 : acc_wdata_q[7:0];
  assign op_wr_data = init_q ? '0 : acc_wdata_q[9:8];
  assign gates_wr_en = init_q || (do_write && acc_in_list && !acc_interval && acc_strb_q[0]);
  assign op_wr_en = init_q || (do_write && acc_in_list && !acc_interval && acc_strb_q[1]);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign interval_wr_lane[lane] = init_q
        || (do_write && acc_in_list && acc_interval && acc_strb_q[lane]);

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
  logic [NUM_PORTS-1:0][TOD_W-1:0] rem_first;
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
  lub_gate_entry_t list_word;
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
        .enable_i        (enable_q[p]),
        .admin_gates_i   (admin_gates_q[p]),
        .active_i        (port_cfg_i[p].preempt_active),
        .wire_overhead_i (port_cfg_i[p].wire_overhead),
        .hold_advance_i  (hold_advance_q[p]),
        .hold_bytes_i    (hold_bytes_q[p]),
        .rate_i          (rate_q[p]),
        .allowance_i     (allowance_q[p]),
        .change_i        (change_accept && acc_port == PORT_W'(p)),
        .base_i          (base_q[p]),
        .cycle_i         (cycle_q[p]),
        .length_i        (length_q[p]),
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
        .rem_first_o     (rem_first[p]),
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

    assign hold[p] = hold_o[p];
    assign stepped[p] = tod_step && enable_q[p];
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

  lub_gate_rem u_rem (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (rem_start),
      .wire_i   (rem_wire[rem_pick]),
      .first_i  (rem_first[rem_pick]),
      .base_i   (rem_base[rem_pick]),
      .divisor_i(rem_divisor[rem_pick]),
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

  lub_gate_pass u_pass (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (pass_start),
      .length_i       (length_q[pass_pick][pass_bank[pass_pick]]),
      .cycle_i        (cycle_q[pass_pick][pass_bank[pass_pick]]),
      .rate_i         (rate_q[pass_pick]),
      .wire_overhead_i(port_cfg_i[pass_pick].wire_overhead),
      .allowance_i    (allowance_q[pass_pick]),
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
      pass_owner_bank_q <= pass_bank[pass_pick];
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
  logic [PORT_IDX_W-1:0] fetch_pick;
  logic fetch_go;

  lub_rr_arb #(
      .N(NUM_PORTS)
  ) u_fetch_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (fetch_req & {NUM_PORTS{!do_list_read}}),
      .advance_i  (fetch_go),
      .gnt_o      (fetch_gnt),
      .gnt_idx_o  (fetch_pick),
      .gnt_valid_o(fetch_go)
  );

  assign fetch_any = (fetch_req != '0);
  assign pass_rd_gnt = pass_rd_req && !do_list_read && !fetch_any;

  always_comb begin
    if (do_list_read) begin
      list_rd_addr = list_addr(acc_port, admin_bank, acc_entry);
    end else if (fetch_go) begin
      list_rd_addr = list_addr(PORT_W'(fetch_pick), fetch_bank[fetch_pick],
                               fetch_entry[fetch_pick]);
    end else begin
      list_rd_addr = list_addr(PORT_W'(pass_owner_q), pass_owner_bank_q, pass_rd_entry);
    end
  end

  assign list_rd_en = do_list_read || fetch_go || pass_rd_gnt;
  assign list_word.op = lub_gate_op_e'(op_rd_data);
  assign list_word.gates = gates_rd_data;
  assign list_word.interval = interval_rd_data;

  // results of the pass
  logic result_wr_en;
  logic [LIST_ADDR_W-1:0] result_wr_addr;
  lub_gate_result_t result_wr_data;

  assign result_wr_en = init_q || pass_wr_en;
  assign result_wr_addr = init_q ? init_addr_q :
      list_addr(PORT_W'(pass_owner_q), pass_owner_bank_q, pass_wr_entry);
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

  `LUB_ASSERT(OneReader, $onehot0({do_list_read, fetch_go, pass_rd_gnt}))
  `LUB_ASSERT(PassOwnerSteady, (!pass_idle && $past(!pass_idle)) |-> $stable(pass_owner_q))

  // response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_read_q     <= 1'b0;
      list_interval_q <= 1'b0;
      rsp_valid_q     <= 1'b0;
      rsp_err_q       <= 1'b0;
      rsp_rdata_q     <= '0;
    end else begin
      list_read_q <= do_list_read;
      list_interval_q <= acc_interval;
      rsp_valid_q <= (acc_valid_q && !do_list_read) || list_read_q;
      if (list_read_q) begin
        rsp_err_q   <= 1'b0;
        rsp_rdata_q <= list_interval_q ? interval_rd_data : {22'd0, op_rd_data, gates_rd_data};
      end else if (acc_valid_q) begin
        rsp_err_q   <= acc_err;
        rsp_rdata_q <= (acc_err || acc_write_q) ? '0 : reg_rdata;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_rdata_o = rsp_rdata_q;
  assign rsp_err_o   = rsp_err_q;

  // window handshake
  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (req_i.valid) begin
      busy_q <= 1'b1;
    end else if (rsp_valid_o) begin
      busy_q <= 1'b0;
    end
  end

  `LUB_ASSUME(OneAccessAtATime, req_i.valid |-> !busy_q)
  `LUB_ASSERT(ResponseToRequest, rsp_valid_o |-> busy_q)
  `LUB_ASSERT(ResponseInTime, req_i.valid |-> ##[1:4] rsp_valid_o)
  `LUB_ASSERT(ErrorReadsZero, (rsp_valid_o && rsp_err_o) |-> rsp_rdata_o == '0)
  `LUB_ASSERT_KNOWN(ResponseKnown, {rsp_valid_o, init_done_o, event_o})
  `LUB_ASSERT_KNOWN(ViewKnown, {view_o, hold_o})
  `LUB_ASSERT(HoldOnlyActive, (hold_o & ~enable_q) == '0)

endmodule
