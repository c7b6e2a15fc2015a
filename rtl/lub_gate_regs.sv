`include "lub_assert.svh"

module lub_gate_regs
  import lub_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // register window
    input lub_gate_req_t req_i,
    output logic rsp_valid_o,
    output logic [APB_DATA_W-1:0] rsp_rdata_o,
    output logic rsp_err_o,
    // registers of each port
    output logic [NUM_PORTS-1:0] enable_o,
    output logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] admin_gates_o,
    output logic [NUM_PORTS-1:0][1:0][TOD_W-1:0] base_o,
    output logic [NUM_PORTS-1:0][1:0][GATE_NS_W-1:0] cycle_o,
    output logic [NUM_PORTS-1:0][1:0][GATE_LEN_W-1:0] length_o,
    output logic [NUM_PORTS-1:0][GATE_NS_W-1:0] hold_advance_o,
    output logic [NUM_PORTS-1:0][GATE_HOLD_BYTES_W-1:0] hold_bytes_o,
    output logic [NUM_PORTS-1:0][GATE_RATE_W-1:0] rate_o,
    output logic [NUM_PORTS-1:0][GATE_BYTES_W-1:0] allowance_o,
    output logic [NUM_PORTS-1:0] change_o,
    // state of the schedules
    input logic [NUM_PORTS-1:0] oper_bank_i,
    input logic [NUM_PORTS-1:0] pending_i,
    input logic [NUM_PORTS-1:0] step_pending_i,
    input logic [NUM_PORTS-1:0] time_known_i,
    input logic [NUM_PORTS-1:0] running_i,
    input logic [NUM_PORTS-1:0] hold_i,
    input logic [NUM_PORTS-1:0][GATE_ENTRY_W-1:0] entry_i,
    input logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] gates_i,
    input logic [NUM_PORTS-1:0][TOD_W-1:0] change_time_i,
    input logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] short_gates_i,
    input logic [NUM_PORTS-1:0] changed_i,
    input logic [NUM_PORTS-1:0] change_done_i,
    input logic [NUM_PORTS-1:0] stepped_i,
    input logic [NUM_PORTS-1:0] overrun_i,
    output logic [3:0] event_o,
    // administrative lists: a write, or a read whose word comes in the next cycle
    output logic list_write_o,
    output logic list_read_o,
    output logic [PORT_W-1:0] list_port_o,
    output logic list_bank_o,
    output logic [GATE_ENTRY_W-1:0] list_entry_o,
    output logic list_interval_o,
    output logic [APB_DATA_W/8-1:0] list_strb_o,
    output logic [APB_DATA_W-1:0] list_data_o,
    input lub_gate_entry_t list_word_i
);

  localparam int unsigned BLOCK_W = 9;
  localparam int unsigned OFFSET_W = BLOCK_W - 2;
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

  function automatic logic [APB_DATA_W-1:0] merge(
      logic [APB_DATA_W-1:0] old, logic [APB_DATA_W-1:0] data, logic [APB_DATA_W/8-1:0] strb);
    logic [APB_DATA_W-1:0] result;
    for (int i = 0; i < APB_DATA_W / 8; i++) begin
      result[8*i+:8] = strb[i] ? data[8*i+:8] : old[8*i+:8];
    end
    return result;
  endfunction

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

  // the registers of the port addressed, chosen by compare so that a port past the last reads none
  logic sel_enable;
  logic [NUM_PRIOS-1:0] sel_admin_gates;
  logic [1:0][TOD_W-1:0] sel_base;
  logic [1:0][GATE_NS_W-1:0] sel_cycle;
  logic [1:0][GATE_LEN_W-1:0] sel_length;
  logic [1:0][GATE_ENTRIES-1:0] sel_short;
  lub_gate_status_e sel_code;
  logic sel_oper_bank;
  logic sel_pending;
  logic sel_step_pending;
  logic sel_time_known;
  logic sel_running;
  logic sel_hold;
  logic [GATE_ENTRY_W-1:0] sel_entry;
  logic [NUM_PRIOS-1:0] sel_gates;
  logic [TOD_W-1:0] sel_change_time;
  logic [GATE_NS_W-1:0] sel_hold_advance;
  logic [GATE_HOLD_BYTES_W-1:0] sel_hold_bytes;
  logic [GATE_RATE_W-1:0] sel_rate;
  logic [GATE_BYTES_W-1:0] sel_allowance;
  logic [31:0] sel_overruns;
  logic [NUM_PRIOS-1:0] sel_short_gates;
  logic [3:0] sel_events;

  always_comb begin
    sel_enable = 1'b0;
    sel_admin_gates = '0;
    sel_base = '0;
    sel_cycle = '0;
    sel_length = '0;
    sel_short = '0;
    sel_code = GATE_CHG_NONE;
    sel_oper_bank = 1'b0;
    sel_pending = 1'b0;
    sel_step_pending = 1'b0;
    sel_time_known = 1'b0;
    sel_running = 1'b0;
    sel_hold = 1'b0;
    sel_entry = '0;
    sel_gates = '0;
    sel_change_time = '0;
    sel_hold_advance = '0;
    sel_hold_bytes = '0;
    sel_rate = '0;
    sel_allowance = '0;
    sel_overruns = '0;
    sel_short_gates = '0;
    sel_events = '0;
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      if (acc_port == PORT_W'(p)) begin
        sel_enable = enable_q[p];
        sel_admin_gates = admin_gates_q[p];
        sel_base = base_q[p];
        sel_cycle = cycle_q[p];
        sel_length = length_q[p];
        sel_short = short_q[p];
        sel_code = code_q[p];
        sel_oper_bank = oper_bank_i[p];
        sel_pending = pending_i[p];
        sel_step_pending = step_pending_i[p];
        sel_time_known = time_known_i[p];
        sel_running = running_i[p];
        sel_hold = hold_i[p];
        sel_entry = entry_i[p];
        sel_gates = gates_i[p];
        sel_change_time = change_time_i[p];
        sel_hold_advance = hold_advance_q[p];
        sel_hold_bytes = hold_bytes_q[p];
        sel_rate = rate_q[p];
        sel_allowance = allowance_q[p];
        sel_overruns = overruns_q[p];
        sel_short_gates = short_gates_i[p];
        sel_events = events_q[p];
      end
    end
  end

  assign admin_bank = !sel_oper_bank;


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
  assign acc_err = !acc_mapped || (acc_write_q && (acc_ro || (acc_admin && sel_pending)));
  assign do_write = acc_valid_q && acc_write_q && !acc_err;
  assign do_list_read = acc_valid_q && !acc_write_q && !acc_err && acc_in_list;
  assign change_req = do_write && !acc_in_list && acc_word == REG_CONFIG_CHANGE && acc_wdata_q[0];

  // read data of the plain registers
  always_comb begin
    reg_rdata = '0;
    case (acc_word)
      REG_CTRL: begin
        reg_rdata[0] = sel_enable;
        reg_rdata[15:8] = sel_admin_gates;
      end
      REG_ADMIN_BASE_LO: reg_rdata = sel_base[admin_bank][31:0];
      REG_ADMIN_BASE_HI: reg_rdata = sel_base[admin_bank][63:32];
      REG_ADMIN_CYCLE: reg_rdata = sel_cycle[admin_bank];
      REG_ADMIN_LENGTH: reg_rdata[GATE_LEN_W-1:0] = sel_length[admin_bank];
      REG_CHANGE_STATUS: begin
        reg_rdata[3:0] = sel_code;
        reg_rdata[4]   = sel_pending;
        reg_rdata[5]   = sel_time_known;
      end
      REG_OPER_STATE: begin
        reg_rdata[GATE_ENTRY_W-1:0] = sel_entry;
        reg_rdata[8] = sel_running;
        reg_rdata[9] = sel_hold;
        reg_rdata[10] = sel_step_pending;
        reg_rdata[23:16] = sel_gates;
      end
      REG_OPER_BASE_LO: reg_rdata = sel_base[sel_oper_bank][31:0];
      REG_OPER_BASE_HI: reg_rdata = sel_base[sel_oper_bank][63:32];
      REG_OPER_CYCLE: reg_rdata = sel_cycle[sel_oper_bank];
      REG_OPER_LENGTH: reg_rdata[GATE_LEN_W-1:0] = sel_length[sel_oper_bank];
      REG_CHANGE_TIME_LO: reg_rdata = sel_change_time[31:0];
      REG_CHANGE_TIME_HI: reg_rdata = sel_change_time[63:32];
      REG_HOLD_ADVANCE: reg_rdata = sel_hold_advance;
      REG_HOLD_BYTES: reg_rdata[GATE_HOLD_BYTES_W-1:0] = sel_hold_bytes;
      REG_RATE: reg_rdata[GATE_RATE_W-1:0] = sel_rate;
      REG_ALLOWANCE: reg_rdata[GATE_BYTES_W-1:0] = sel_allowance;
      REG_GATE_OVERRUNS: reg_rdata = sel_overruns;
      REG_SHORT_GATES: reg_rdata[NUM_PRIOS-1:0] = sel_short_gates;
      REG_GATE_EVENTS: reg_rdata[3:0] = sel_events;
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
      for (int p = 0; p < int'(NUM_PORTS); p++) begin
        if (acc_port == PORT_W'(p)) begin
          case (acc_word)
            REG_CTRL: begin
              enable_q[p] <= new_word[0];
              admin_gates_q[p] <= new_word[15:8];
            end
            REG_ADMIN_BASE_LO: base_q[p][admin_bank][31:0] <= new_word;
            REG_ADMIN_BASE_HI: base_q[p][admin_bank][63:32] <= new_word;
            REG_ADMIN_CYCLE: cycle_q[p][admin_bank] <= new_word;
            REG_ADMIN_LENGTH: length_q[p][admin_bank] <= new_word[GATE_LEN_W-1:0];
            REG_HOLD_ADVANCE: hold_advance_q[p] <= new_word;
            REG_HOLD_BYTES: hold_bytes_q[p] <= new_word[GATE_HOLD_BYTES_W-1:0];
            REG_RATE: rate_q[p] <= new_word[GATE_RATE_W-1:0];
            REG_ALLOWANCE: allowance_q[p] <= new_word[GATE_BYTES_W-1:0];
            default: ;
          endcase
        end
      end
    end
  end

  // Each byte lane of an interval keeps a flag of its own contribution to 64 or more, so that a
  // write with partial strobes keeps the check exact and a change is checked at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_q <= '0;
    end else if (do_write && acc_in_list && acc_interval) begin
      for (int p = 0; p < int'(NUM_PORTS); p++) begin
        for (int lane = 0; lane < int'(LANES); lane++) begin
          if (acc_port == PORT_W'(p) && acc_strb_q[lane]) begin
            long_q[p][admin_bank][acc_entry][lane] <= (lane == 0) ?
                (acc_wdata_q[7:6] != '0) : (acc_wdata_q[8*lane+:8] != '0);
          end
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
      length_mask[i] = (i < int'(sel_length[admin_bank]));
    end
  end

  always_comb begin
    if (sel_pending || sel_step_pending) begin
      change_code = GATE_CHG_REFUSED_PENDING;
    end else if (!sel_enable) begin
      change_code = GATE_CHG_REFUSED_DISABLED;
    end else if (sel_length[admin_bank] == '0 || 32'(sel_length[admin_bank]) > GATE_ENTRIES) begin
      change_code = GATE_CHG_REFUSED_LENGTH;
    end else if ((sel_short[admin_bank] & length_mask) != '0) begin
      change_code = GATE_CHG_REFUSED_INTERVAL;
    end else if (sel_cycle[admin_bank] < GATE_NS_W'(GATE_MIN_NS)) begin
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
        end else if (pending_i[p] && !enable_q[p]) begin
          // the port cancels the change in this cycle
          code_q[p] <= GATE_CHG_REFUSED_DISABLED;
        end else if (change_done_i[p]) begin
          code_q[p] <= GATE_CHG_DONE;
        end
      end
    end
  end

  // events and overruns, where an event in the cycle of a clear is kept
  logic [NUM_PORTS-1:0][3:0] event_set;
  logic [3:0] event_any;

  always_comb begin
    event_any = '0;
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      event_set[p] = '0;
      event_set[p][EVENT_CHANGED] = changed_i[p];
      event_set[p][EVENT_REFUSED] = change_req && acc_port == PORT_W'(p)
          && change_code != GATE_CHG_PENDING;
      event_set[p][EVENT_STEP] = stepped_i[p];
      event_set[p][EVENT_OVERRUN] = overrun_i[p];
      event_any = event_any | event_set[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q   <= '0;
      overruns_q <= '0;
      event_o    <= '0;
    end else begin
      event_o <= event_any;
      for (int p = 0; p < int'(NUM_PORTS); p++) begin
        logic [3:0] clear;
        logic clear_count;
        clear = (do_write && !acc_in_list && acc_word == REG_GATE_EVENTS
                 && acc_port == PORT_W'(p) && acc_strb_q[0]) ? acc_wdata_q[3:0] : '0;
        clear_count = do_write && !acc_in_list && acc_word == REG_GATE_OVERRUNS
            && acc_port == PORT_W'(p);
        events_q[p] <= (events_q[p] & ~clear) | event_set[p];
        if (clear_count) begin
          overruns_q[p] <= '0;
        end else if (overrun_i[p]) begin
          overruns_q[p] <= overruns_q[p] + 1'b1;
        end
      end
    end
  end

  assign enable_o = enable_q;
  assign admin_gates_o = admin_gates_q;
  assign base_o = base_q;
  assign cycle_o = cycle_q;
  assign length_o = length_q;
  assign hold_advance_o = hold_advance_q;
  assign hold_bytes_o = hold_bytes_q;
  assign rate_o = rate_q;
  assign allowance_o = allowance_q;

  always_comb begin
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      change_o[p] = change_accept && acc_port == PORT_W'(p);
    end
  end

  // the administrative list of the port addressed
  assign list_write_o = do_write && acc_in_list;
  assign list_read_o = do_list_read;
  assign list_port_o = acc_port;
  assign list_bank_o = admin_bank;
  assign list_entry_o = acc_entry;
  assign list_interval_o = acc_interval;
  assign list_strb_o = acc_strb_q;
  assign list_data_o = acc_wdata_q;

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
        rsp_err_q <= 1'b0;
        rsp_rdata_q <= list_interval_q ? list_word_i.interval :
            APB_DATA_W'({list_word_i.op, list_word_i.gates});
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

  `LUB_ASSUME(OneAccessAtATime, req_i.valid |-> (!busy_q || rsp_valid_o))
  `LUB_ASSERT(ResponseToRequest, rsp_valid_o |-> busy_q)
  `LUB_ASSERT(ResponseInTime, req_i.valid |-> ##[1:4] rsp_valid_o)
  `LUB_ASSERT(ErrorReadsZero, (rsp_valid_o && rsp_err_o) |-> rsp_rdata_o == '0)
  `LUB_ASSERT_KNOWN(ResponseKnown, {rsp_valid_o, event_o})
  // hold is registered in the port, so it falls in the cycle after ENABLE
  `LUB_ASSERT(HoldOnlyEnabled, (hold_i & ~$past(enable_q)) == '0)

endmodule
