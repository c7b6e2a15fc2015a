module tb_gate
  import lub_pkg::*;
#(
    parameter bit PREEMPT_EN = 1'b1
);

  `include "tb_gate_model.svh"

  // The view may be formed from a tod sample up to VIEW_LAG cycles old. Room and until_open may read
  // lower than the model by VIEW_LAG cycles x 4 ns at the rate plus 2 bytes of rounding, and never
  // higher than the model at the oldest of those cycles. Hold and the status registers keep the
  // tighter HOLD_LAG. Room, until_open and relief may read 0 for ZERO_WINDOW cycles (the lag and 8
  // cycles) after a gate opens, a change or restart takes effect, a change is accepted or a step is
  // seen. Until the pass has taken RATE, ALLOWANCE, HOLD_ADVANCE or WIRE_OVERHEAD, the view is only
  // bounded above, by the highest of the old and new settings.
  localparam int EVENT_WINDOW = 24;
  localparam int SETTLE = 256;
  localparam int PASS_SETTLE = 2048;
  localparam int QUICK_SETTLE = 4;
  localparam int ZERO_WINDOW = 2 * VIEW_LAG;
  localparam int RSP_LIMIT = 200;
  localparam longint MAX_CYCLES = 400000;
  localparam int PRINTS = 6;

  localparam int OFF_CTRL = 'h000;
  localparam int OFF_BASE_LO = 'h004;
  localparam int OFF_BASE_HI = 'h008;
  localparam int OFF_CYCLE = 'h00C;
  localparam int OFF_LENGTH = 'h010;
  localparam int OFF_CHANGE = 'h014;
  localparam int OFF_STATUS = 'h018;
  localparam int OFF_OPER_STATE = 'h01C;
  localparam int OFF_OPER_BASE_LO = 'h020;
  localparam int OFF_OPER_BASE_HI = 'h024;
  localparam int OFF_OPER_CYCLE = 'h028;
  localparam int OFF_OPER_LENGTH = 'h02C;
  localparam int OFF_TIME_LO = 'h030;
  localparam int OFF_TIME_HI = 'h034;
  localparam int OFF_HOLD_ADVANCE = 'h038;
  localparam int OFF_HOLD_BYTES = 'h03C;
  localparam int OFF_RATE = 'h040;
  localparam int OFF_ALLOWANCE = 'h044;
  localparam int OFF_OVERRUNS = 'h048;
  localparam int OFF_SHORT = 'h04C;
  localparam int OFF_EVENTS = 'h050;
  localparam int OFF_ENTRY = 'h100;

  logic                                  clk;
  logic                                  rst_n;
  logic                                  init_done;
  logic           [TOD_W-1:0]            tod;
  lub_port_cfg_t  [NUM_PORTS-1:0]        port_cfg;
  lub_gate_req_t                         req;
  logic                                  rsp_valid;
  logic           [APB_DATA_W-1:0]       rsp_rdata;
  logic                                  rsp_err;
  lub_gate_view_t [NUM_PORTS-1:0]        view;
  logic           [NUM_PORTS-1:0]        hold;
  logic           [NUM_PORTS-1:0]        overrun;
  logic           [3:0]                  event_pulse;

  lub_gate #(
      .PREEMPT_EN(PREEMPT_EN)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .init_done_o(init_done),
      .tod_i      (tod),
      .port_cfg_i (port_cfg),
      .req_i      (req),
      .rsp_valid_o(rsp_valid),
      .rsp_rdata_o(rsp_rdata),
      .rsp_err_o  (rsp_err),
      .view_o     (view),
      .hold_o     (hold),
      .overrun_i  (overrun),
      .event_o    (event_pulse)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  gate_port_model model[NUM_PORTS];
  longint cycle;
  longint tod_hist[64];
  longint errors;
  int printed[string];

  // tod of the model clock
  longint tod_next;
  longint tod_jump;
  bit tod_jump_set;
  int adjust_percent;

  // register accesses, carried out one at a time by the monitor
  typedef struct {
    bit write;
    int port;
    int offset;
    int unsigned data;
    bit [3:0] strb;
    bit lenient;
  } access_t;
  access_t access_queue[$];
  access_t access_now;
  bit access_busy;
  longint access_req_cycle;
  int accesses_done;
  int accesses_issued;
  int unsigned access_rdata;
  bit access_err;

  // core reset and the other inputs
  int reset_request;
  int reset_left;
  bit modelling;
  int overrun_request[NUM_PORTS];
  bit want_active[NUM_PORTS];
  int want_overhead[NUM_PORTS];

  // a trace of the view of one port
  int trace_port = -1;
  int trace_gate = -1;
  longint trace_from = 0;
  longint trace_to = 0;

  // events expected and seen
  longint expected_events[4][$];
  longint seen_events[4][$];

  // coverage
  int cov_offset_kind;
  bit cov_write;
  bit cov_err;
  int cov_code;
  bit cov_future;
  bit cov_back;
  bit cov_hold_rise;
  bit cov_cut;
  bit cov_extended;
  bit cov_short_last;

  covergroup cg_access;
    kind: coverpoint cov_offset_kind {bins kinds[] = {[0 : 12]};}
    write: coverpoint cov_write;
    err: coverpoint cov_err;
    kind_write: cross kind, write;
  endgroup

  covergroup cg_change;
    code: coverpoint cov_code {
      bins pending = {GATE_CHG_PENDING};
      bins refused_pending = {GATE_CHG_REFUSED_PENDING};
      bins refused_length = {GATE_CHG_REFUSED_LENGTH};
      bins refused_interval = {GATE_CHG_REFUSED_INTERVAL};
      bins refused_cycle = {GATE_CHG_REFUSED_CYCLE};
      bins refused_disabled = {GATE_CHG_REFUSED_DISABLED};
    }
    future: coverpoint cov_future;
  endgroup

  covergroup cg_step;
    back: coverpoint cov_back;
  endgroup

  covergroup cg_hold;
    rise: coverpoint cov_hold_rise;
  endgroup

  covergroup cg_list;
    cut: coverpoint cov_cut;
    extended: coverpoint cov_extended;
    short_last: coverpoint cov_short_last;
  endgroup

  cg_access cov_access = new();
  cg_change cov_change = new();
  cg_step cov_step = new();
  cg_hold cov_hold = new();
  cg_list cov_list = new();

  function automatic void fail(string key, string text);
    errors++;
    if (!printed.exists(key)) printed[key] = 0;
    printed[key]++;
    if (printed[key] <= PRINTS) $error("cycle %0d tod %0d: %s", cycle, tod_hist[cycle % 64], text);
    else if (printed[key] == PRINTS + 1) $display("further failures of kind %s are counted only", key);
  endfunction

  function automatic int offset_kind(int offset);
    if (offset >= OFF_ENTRY && offset < OFF_ENTRY + 8 * GATE_ENTRIES) return 11;
    case (offset)
      OFF_CTRL: return 0;
      OFF_BASE_LO, OFF_BASE_HI, OFF_CYCLE, OFF_LENGTH: return 1;
      OFF_CHANGE: return 2;
      OFF_STATUS: return 3;
      OFF_OPER_STATE, OFF_OPER_BASE_LO, OFF_OPER_BASE_HI, OFF_OPER_CYCLE, OFF_OPER_LENGTH: return 4;
      OFF_TIME_LO, OFF_TIME_HI: return 5;
      OFF_HOLD_ADVANCE, OFF_HOLD_BYTES: return 6;
      OFF_RATE, OFF_ALLOWANCE: return 7;
      OFF_OVERRUNS: return 8;
      OFF_SHORT: return 9;
      OFF_EVENTS: return 10;
      default: return 12;
    endcase
  endfunction

  function automatic bit list_register(int offset);
    return offset == OFF_BASE_LO || offset == OFF_BASE_HI || offset == OFF_CYCLE ||
        offset == OFF_LENGTH || (offset >= OFF_ENTRY && offset < OFF_ENTRY + 8 * GATE_ENTRIES);
  endfunction

  function automatic bit read_only(int offset);
    return offset == OFF_STATUS || offset == OFF_OPER_STATE || offset == OFF_OPER_BASE_LO ||
        offset == OFF_OPER_BASE_HI || offset == OFF_OPER_CYCLE || offset == OFF_OPER_LENGTH ||
        offset == OFF_TIME_LO || offset == OFF_TIME_HI || offset == OFF_SHORT;
  endfunction

  function automatic int unsigned strobed(int unsigned old, int unsigned data, bit [3:0] strb);
    int unsigned mask = 0;
    for (int i = 0; i < 4; i++) if (strb[i]) mask |= 32'hFF << (8 * i);
    return (old & ~mask) | (data & mask);
  endfunction

  function automatic int unsigned list_read(gate_list l, int offset);
    if (offset == OFF_BASE_LO || offset == OFF_OPER_BASE_LO) return l.base[31:0];
    if (offset == OFF_BASE_HI || offset == OFF_OPER_BASE_HI) return l.base[63:32];
    if (offset == OFF_CYCLE || offset == OFF_OPER_CYCLE) return l.cycle[31:0];
    if (offset == OFF_LENGTH || offset == OFF_OPER_LENGTH) return l.length;
    if (offset[2]) return l.interval[(offset-OFF_ENTRY)/8];
    return l.entry_word[(offset-OFF_ENTRY)/8];
  endfunction

  function automatic void list_write(gate_list l, int offset, int unsigned data, bit [3:0] strb);
    int i = (offset - OFF_ENTRY) / 8;
    case (offset)
      OFF_BASE_LO: l.base[31:0] = strobed(l.base[31:0], data, strb);
      OFF_BASE_HI: l.base[63:32] = strobed(l.base[63:32], data, strb);
      OFF_CYCLE: l.cycle[31:0] = strobed(l.cycle[31:0], data, strb);
      OFF_LENGTH: l.length = strobed(l.length, data, strb) & 32'h3F;
      default:
      if (offset[2]) l.interval[i] = strobed(l.interval[i], data, strb);
      else l.entry_word[i] = strobed(l.entry_word[i], data, strb) & 32'h3FF;
    endcase
  endfunction

  // a setting of the view, whose old and new values both count until the pass has taken it
  function automatic void setting_write(access_t a);
    gate_port_model m = model[a.port];
    if (cycle > m.settle_until) m.cfg_olds.delete();
    m.cfg_olds.push_back(m.cfg.copy());
    m.settle_until = INF;
    m.loose_until = INF;
    if (pass_register(a.offset)) m.pass_until = INF;
    case (a.offset)
      OFF_CTRL: begin
        int unsigned word = strobed({16'h0, m.cfg.admin_gates, 7'h0, m.cfg.enable}, a.data, a.strb);
        if (m.cfg.enable && !word[0]) begin
          m.clear_enable();
          m.unchecked_until = INF;
        end
        m.cfg.enable = word[0];
        m.cfg.admin_gates = word[15:8];
      end
      OFF_HOLD_ADVANCE: m.cfg.hold_advance = strobed(m.cfg.hold_advance[31:0], a.data, a.strb);
      OFF_HOLD_BYTES: m.cfg.hold_bytes = strobed(m.cfg.hold_bytes[31:0], a.data, a.strb) & 32'h3FFF;
      OFF_RATE: m.cfg.rate = strobed(m.cfg.rate[31:0], a.data, a.strb) & 32'hFFFF;
      OFF_ALLOWANCE: m.cfg.allowance = strobed(m.cfg.allowance[31:0], a.data, a.strb) & 32'hFFFF;
      default: ;
    endcase
  endfunction

  function automatic bit pass_register(int offset);
    return offset == OFF_HOLD_ADVANCE || offset == OFF_RATE || offset == OFF_ALLOWANCE;
  endfunction

  // when a setting is taken: after the pass for those that start one, else within a few cycles
  function automatic void settle_setting(gate_port_model m, int offset, int extra);
    if (pass_register(offset)) begin
      m.settle_until = cycle + PASS_SETTLE + VIEW_LAG + extra;
      m.pass_until = m.settle_until;
    end else begin
      m.settle_until = cycle + QUICK_SETTLE + VIEW_LAG + extra;
      if (m.pass_until == INF) m.pass_until = cycle;
      if (m.pass_until > m.settle_until) m.settle_until = m.pass_until;
    end
  endfunction

  function automatic bit setting_register(int offset);
    return offset == OFF_CTRL || offset == OFF_HOLD_ADVANCE || offset == OFF_HOLD_BYTES ||
        offset == OFF_RATE || offset == OFF_ALLOWANCE;
  endfunction

  function automatic bit mapped(int offset);
    if (offset[1:0] != 0) return 0;
    if (offset >= OFF_ENTRY && offset < OFF_ENTRY + 8 * GATE_ENTRIES) return 1;
    return offset <= OFF_EVENTS;
  endfunction

  // every set bit may be set and every clear bit may be clear
  function automatic bit bits_allowed(bit [7:0] value, bit [7:0] may_set, bit [7:0] may_clear);
    bit [7:0] wrong_set = value & ~may_set;
    bit [7:0] wrong_clear = ~value & ~may_clear;
    return wrong_set == 0 && wrong_clear == 0;
  endfunction

  function automatic string access_text(access_t a);
    return $sformatf("%s port %0d offset 0x%03h%s", a.write ? "write" : "read", a.port, a.offset,
                     a.write ? $sformatf(" data 0x%08h strobes %b", a.data, a.strb) : "");
  endfunction

  // the response of an access against the model
  function automatic void access_done(access_t a, int unsigned rdata, bit err);
    gate_port_model m = model[a.port];
    view_bounds u = new();
    bit expect_err;
    bit either_err = 0;
    view_bounds uv = new();
    longint first = access_req_cycle - HOLD_LAG - 1;
    string what = access_text(a);

    cov_offset_kind = offset_kind(a.offset);
    cov_write = a.write;
    cov_err = err;
    cov_access.sample();
    m.window(u, first, cycle);
    m.window(uv, access_req_cycle - VIEW_LAG - 1, cycle);

    // errors
    if (!mapped(a.offset)) expect_err = 1;
    else if (a.write && read_only(a.offset)) expect_err = 1;
    else if (a.write && list_register(a.offset)) begin
      expect_err = u.pending_set;
      either_err = u.pending_set && u.pending_clear;
    end else expect_err = 0;
    if (a.lenient) begin
      either_err = 1;
      if (err && a.write && setting_register(a.offset)) begin
        m.cfg = m.cfg_olds[$].copy();
        m.settle_until = cycle;
        m.pass_until = cycle;
      end
    end
    if (!either_err && err != expect_err)
      fail("pslverr", $sformatf("%s: PSLVERR %0d, expected %0d", what, err, expect_err));
    if (err) begin
      if (!a.write && rdata != 0) fail("err_rdata", $sformatf("%s: PSLVERR with read data 0x%08h", what, rdata));
      if (a.write && setting_register(a.offset)) begin
        settle_setting(m, a.offset, 1);
        m.loose_until = cycle + VIEW_LAG + 1;
        if (m.unchecked_until == INF) m.unchecked_until = cycle + SETTLE + VIEW_LAG + 1;
      end
      return;
    end

    if (a.write) begin
      m.loose_until = cycle + VIEW_LAG + 1;
      if (setting_register(a.offset)) begin
        settle_setting(m, a.offset, 1);
        if (m.unchecked_until == INF) m.unchecked_until = cycle + SETTLE + VIEW_LAG + 1;
      end else if (list_register(a.offset)) begin
        list_write(m.admin, a.offset, a.data, a.strb);
      end else if (a.offset == OFF_CHANGE) begin
        if (a.data[0]) begin
          longint t_lo = tod_hist[(access_req_cycle - 1) % 64];
          longint t_hi = tod_hist[cycle % 64];
          int code = m.config_change(t_lo, t_hi);
          cov_code = code;
          cov_future = m.admin.base >= t_hi + m.lead(m.cfg);
          cov_change.sample();
          if (code != GATE_CHG_PENDING) expected_events[1].push_back(cycle);
          else begin
            for (longint k = access_req_cycle; k < cycle; k++)
              if (cycle - k < gate_port_model::HISTORY) m.history[k % gate_port_model::HISTORY].zero_all = 1;
            if (a.port == trace_port) begin
              $display("trace %0d: port %0d list of %0d entries, base %0d, cycle %0d, change time %0d..%0d", cycle,
                       a.port, m.pend_list.length, m.pend_list.base, m.pend_list.cycle, m.c_lo, m.c_hi);
              for (int i = 0; i < int'(m.pend_list.length); i++)
                $display("trace %0d: entry %0d gates %02h op %0d interval %0d", cycle, i,
                         m.pend_list.entry_word[i][7:0], m.pend_list.entry_word[i][9:8], m.pend_list.interval[i]);
            end
            cov_cut = m.pend_list.cut;
            cov_extended = m.pend_list.extended;
            cov_short_last = m.pend_list.short_last;
            cov_list.sample();
          end
        end
      end else if (a.offset == OFF_OVERRUNS) begin
        m.overruns = 0;
      end else if (a.offset == OFF_EVENTS) begin
        if (a.strb[0]) m.events &= ~a.data[3:0];
      end
      return;
    end

    // reads
    begin
      int unsigned want;
      bit check_exact = 1;
      case (a.offset)
        OFF_CTRL: want = {16'h0, m.cfg.admin_gates, 7'h0, m.cfg.enable};
        OFF_CHANGE: want = 0;
        OFF_HOLD_ADVANCE: want = m.cfg.hold_advance[31:0];
        OFF_HOLD_BYTES: want = m.cfg.hold_bytes[31:0];
        OFF_RATE: want = m.cfg.rate[31:0];
        OFF_ALLOWANCE: want = m.cfg.allowance[31:0];
        OFF_STATUS: begin
          check_exact = 0;
          if (!u.codes[rdata[3:0]] || (rdata[4] ? !u.pending_set : !u.pending_clear) || (rdata[5] ? !u.known_set : !u.known_clear) ||
              rdata[31:6] != 0)
            fail("status", $sformatf("%s: CHANGE_STATUS 0x%08h, codes %b pending %b%b time known %b%b",
                                     what, rdata, u.codes, u.pending_set, u.pending_clear, u.known_set, u.known_clear));
        end
        OFF_OPER_STATE: begin
          bit bad = 0;
          check_exact = 0;
          if (!u.any_entry && !u.entries[rdata[4:0]]) bad = 1;
          if (rdata[8] ? !u.running_set : !u.running_clear) bad = 1;
          if (rdata[9] ? !u.hold_set : !u.hold_clear) bad = 1;
          if (rdata[10] ? !u.step_set : !u.step_clear) bad = 1;
          if (!bits_allowed(rdata[23:16], uv.may_open, uv.may_close)) bad = 1;
          if ((rdata & 32'hFF00_F8E0) != 0) bad = 1;
          if (bad)
            fail("oper_state", $sformatf(
                 "%s: OPER_STATE 0x%08h, entries %h running %b%b hold %b%b step %b%b gates open %h closed %h",
                 what, rdata, u.entries, u.running_set, u.running_clear, u.hold_set, u.hold_clear, u.step_set, u.step_clear, uv.may_open, uv.may_close));
        end
        OFF_OPER_BASE_LO, OFF_OPER_BASE_HI, OFF_OPER_CYCLE, OFF_OPER_LENGTH: begin
          bit hit = 0;
          check_exact = 0;
          foreach (u.opers[i]) if (list_read(u.opers[i], a.offset) == rdata) hit = 1;
          if (!hit && !m.oper_unknown)
            fail("oper_list", $sformatf("%s: 0x%08h, expected 0x%08h", what, rdata, list_read(m.oper, a.offset)));
        end
        OFF_TIME_LO, OFF_TIME_HI: begin
          bit hit = 0;
          check_exact = 0;
          foreach (u.change_times[i]) begin
            if (u.change_times[i] < 0) hit = 1;
            else if ((a.offset == OFF_TIME_LO ? u.change_times[i][31:0] : u.change_times[i][63:32]) == rdata) hit = 1;
          end
          if (!hit)
            fail("change_time", $sformatf("%s: 0x%08h, expected the change time %0d", what, rdata, m.change_time));
        end
        OFF_OVERRUNS: begin
          check_exact = 0;
          if (rdata < u.overruns_low[31:0] || rdata > u.overruns_high[31:0])
            fail("overruns", $sformatf("%s: GATE_OVERRUNS %0d, expected %0d..%0d", what, rdata, u.overruns_low, u.overruns_high));
        end
        OFF_SHORT: begin
          check_exact = 0;
          if (!bits_allowed(rdata[7:0], u.short_set, u.short_clear) || rdata[31:8] != 0)
            fail("short_gates", $sformatf("%s: SHORT_GATES 0x%08h, may be set %b, may be clear %b",
                                          what, rdata, u.short_set, u.short_clear));
        end
        OFF_EVENTS: begin
          check_exact = 0;
          if (!bits_allowed({4'h0, rdata[3:0]}, {4'h0, u.events_set}, {4'hF, u.events_clear}) || rdata[31:4] != 0)
            fail("events", $sformatf("%s: GATE_EVENTS 0x%08h, expected 0x%0h", what, rdata, m.events));
        end
        default: begin
          if (!mapped(a.offset)) want = 0;
          else if (list_register(a.offset)) begin
            bit hit = 0;
            check_exact = 0;
            foreach (u.admins[i]) if (list_read(u.admins[i], a.offset) == rdata) hit = 1;
            if (!hit && !m.admin_unknown)
              fail("admin_list", $sformatf("%s: 0x%08h, expected 0x%08h", what, rdata, list_read(m.admin, a.offset)));
          end
        end
      endcase
      if (check_exact && rdata != want)
        fail($sformatf("read_%0h", a.offset), $sformatf("%s: 0x%08h, expected 0x%08h", what, rdata, want));
    end
  endfunction

  // the view of one port against the records of the last cycles
  function automatic void check_view(int p);
    gate_port_model m = model[p];
    view_bounds u = new();
    view_bounds uh = new();
    view_bounds uz = new();
    bit [NUM_PRIOS-1:0] zero_ok;
    bit free;
    lub_gate_view_t v = view[p];
    longint room[NUM_PRIOS];
    longint until_open[NUM_PRIOS];
    longint relief_room[NUM_PRIOS];
    longint longest[NUM_PRIOS];
    longint hold_bytes = longint'(v.hold_bytes);
    string where;
    for (int g = 0; g < NUM_PRIOS; g++) begin
      room[g] = longint'(v.room[g]);
      until_open[g] = longint'(v.until_open[g]);
      relief_room[g] = longint'(v.relief_room[g]);
      longest[g] = longint'(v.longest[g]);
    end
    m.window(u, cycle - VIEW_LAG, cycle);
    m.window(uh, cycle - HOLD_LAG, cycle);

    // conservative zeros after an opening, a change or restart, an accepted change and a step
    m.window(uz, cycle - ZERO_WINDOW, cycle);
    zero_ok = uz.zero_all ? '1 : uz.may_close;
    free = u.loose || u.free_low;
    if (p == trace_port && trace_gate >= 0 && cycle >= trace_from && cycle <= trace_to) begin
      int g = trace_gate;
      $display("gate %0d tod %0d: design %0d room %0d until %0d relief %0d %0d longest %0d hold %0d | model %0d%0d room %0d..%0d until %0d..%0d relief %0d%0d %0d..%0d longest %0d..%0d hold %0d%0d pend %0d restart %0d frozen %0d",
               cycle, tod_hist[cycle % 64], v.open[g], room[g], until_open[g], v.relief[g], relief_room[g], longest[g],
               hold[p], u.may_open[g], u.may_close[g], u.room_low[g], u.room_high[g], u.until_low[g], u.until_high[g], u.may_relief[g], u.may_no_relief[g], u.relief_low[g],
               u.relief_high[g], u.longest_low[g], u.longest_high[g], u.hold_set, u.hold_clear, m.pend, m.restart, m.frozen);
    end else if (p == trace_port && cycle >= trace_from && cycle <= trace_to) begin
      $display("trace %0d tod %0d port %0d: check %0d open %b hold %0d relief %b", cycle, tod_hist[cycle % 64], p,
               v.check, v.open, hold[p], v.relief);
      for (int g = 0; g < NUM_PRIOS; g++)
        $display("trace %0d design gate %0d: room %0d until %0d relief_room %0d longest %0d", cycle, g, room[g],
                 until_open[g], relief_room[g], longest[g]);
      $display("trace %0d model: chk %0d%0d open %b closed %b hold %0d%0d skip %0d loose %0d pend %0d frozen %0d", cycle,
               u.check_set, u.check_clear, u.may_open, u.may_close, u.hold_set, u.hold_clear, u.skip, u.loose, m.pend, m.frozen);
      for (int g = 0; g < NUM_PRIOS; g++)
        $display("trace %0d model gate %0d: room %0d..%0d until %0d..%0d relief %0d%0d %0d..%0d longest %0d..%0d",
                 cycle, g, u.room_low[g], u.room_high[g], u.until_low[g], u.until_high[g], u.may_relief[g], u.may_no_relief[g], u.relief_low[g], u.relief_high[g],
                 u.longest_low[g], u.longest_high[g]);
    end
    if (u.skip || !u.valid) return;
    if (hold[p] ? !uh.hold_set : !uh.hold_clear) fail($sformatf("hold_%0d", p), $sformatf("port %0d: hold %0d", p, hold[p]));
    if (!v.check) begin
      if (!u.check_clear) fail($sformatf("check_%0d", p), $sformatf("port %0d: check clear with ENABLE set", p));
      if (v.open != '1) fail($sformatf("open_%0d", p), $sformatf("port %0d: open %b with check clear", p, v.open));
      return;
    end
    if (!u.check_set) begin
      fail($sformatf("check_%0d", p), $sformatf("port %0d: check set with ENABLE clear", p));
      return;
    end
    if (v.active ? !u.active_set : !u.active_clear) fail($sformatf("active_%0d", p), $sformatf("port %0d: active %0d", p, v.active));
    if (hold_bytes < u.hold_bytes_low || hold_bytes > u.hold_bytes_high)
      fail($sformatf("hold_bytes_%0d", p), $sformatf("port %0d: hold_bytes %0d, expected %0d..%0d", p,
                                                     hold_bytes, u.hold_bytes_low, u.hold_bytes_high));
    for (int g = 0; g < NUM_PRIOS; g++) begin
      where = $sformatf("port %0d gate %0d", p, g);
      if (v.open[g]) begin
        if (!u.may_open[g]) begin
          fail($sformatf("open_%0d", p), $sformatf("%s: open, model closed (until_open %0d..%0d)", where,
                                                   u.until_low[g], u.until_high[g]));
          continue;
        end
        if (room[g] > u.room_high[g])
          fail($sformatf("room_high_%0d", p), $sformatf("%s: room %0d above the model %0d..%0d", where,
                                                        room[g], u.room_low[g], u.room_high[g]));
        else if (!free && room[g] + u.slack < u.room_low[g] && !(room[g] == 0 && zero_ok[g]))
          fail($sformatf("room_low_%0d", p), $sformatf("%s: room %0d below the model %0d..%0d by more than %0d",
                                                       where, room[g], u.room_low[g], u.room_high[g], u.slack));
        if (until_open[g] != room[g])
          fail($sformatf("until_open_%0d", p), $sformatf("%s: open with until_open %0d and room %0d", where,
                                                         until_open[g], room[g]));
        if (!u.loose) begin
          if (v.relief[g] && !u.may_relief[g])
            fail($sformatf("relief_%0d", p), $sformatf("%s: relief set, model clear", where));
          else if (!v.relief[g] && !u.may_no_relief[g] && !zero_ok[g] && !u.free_low)
            fail($sformatf("relief_%0d", p), $sformatf("%s: relief clear, model set (room %0d..%0d)", where,
                                                       u.relief_low[g], u.relief_high[g]));
          else if (v.relief[g] && (relief_room[g] > u.relief_high[g] ||
                                   (!u.free_low && relief_room[g] + 2 < u.relief_low[g])))
            fail($sformatf("relief_room_%0d", p), $sformatf("%s: relief_room %0d, model %0d..%0d", where,
                                                            relief_room[g], u.relief_low[g], u.relief_high[g]));
        end
        if (!v.relief[g] && relief_room[g] != 0)
          fail($sformatf("relief_room_%0d", p), $sformatf("%s: relief_room %0d without relief", where,
                                                          relief_room[g]));
      end else begin
        if (!u.may_close[g]) begin
          fail($sformatf("closed_%0d", p), $sformatf("%s: closed, model open (room %0d..%0d)", where,
                                                     u.room_low[g], u.room_high[g]));
          continue;
        end
        if (room[g] != 0)
          fail($sformatf("room_closed_%0d", p), $sformatf("%s: closed with room %0d", where, room[g]));
        if (v.relief[g] || relief_room[g] != 0)
          fail($sformatf("relief_closed_%0d", p), $sformatf("%s: closed with relief %0d relief_room %0d", where,
                                                            v.relief[g], relief_room[g]));
        if (until_open[g] > u.until_high[g])
          fail($sformatf("until_high_%0d", p), $sformatf("%s: until_open %0d above the model %0d..%0d", where,
                                                         until_open[g], u.until_low[g], u.until_high[g]));
        else if (!free && until_open[g] + u.slack < u.until_low[g] && !(until_open[g] == 0 && zero_ok[g]))
          fail($sformatf("until_low_%0d", p), $sformatf("%s: until_open %0d below the model %0d..%0d by more than %0d",
                                                        where, until_open[g], u.until_low[g], u.until_high[g], u.slack));
      end
      if (longest[g] > u.longest_high[g] || (!free && longest[g] + 2 < u.longest_low[g]))
        fail($sformatf("longest_%0d", p), $sformatf("%s: longest %0d, model %0d..%0d", where, longest[g],
                                                    u.longest_low[g], u.longest_high[g]));
    end
  endfunction

  // one pulse per event near its cycle, where events of one kind in the same cycle may share a pulse
  function automatic void check_events();
    for (int b = 0; b < 4; b++) begin
      longint group_cycle[$];
      int group_events[$];
      int group_pulses[$];
      foreach (expected_events[b][i]) begin
        int n = group_cycle.size();
        if (n > 0 && group_cycle[n-1] == expected_events[b][i]) group_events[n-1]++;
        else begin
          group_cycle.push_back(expected_events[b][i]);
          group_events.push_back(1);
          group_pulses.push_back(0);
        end
      end

      // each pulse to the earliest group near it without a pulse, else to one with an event left
      for (int k = 0; k < seen_events[b].size(); k++) begin
        int hit = -1;
        for (int pass = 0; pass < 2 && hit < 0; pass++)
          for (int i = 0; i < group_cycle.size() && hit < 0; i++)
            if (seen_events[b][k] >= group_cycle[i] - EVENT_WINDOW && seen_events[b][k] <= group_cycle[i] + EVENT_WINDOW &&
                (pass == 0 ? group_pulses[i] == 0 : group_pulses[i] < group_events[i]))
              hit = i;
        if (hit < 0)
          fail($sformatf("event_extra_%0d", b), $sformatf("event_o[%0d] pulsed at cycle %0d without an event of its own",
                                                          b, seen_events[b][k]));
        else group_pulses[hit]++;
      end
      foreach (group_cycle[i])
        if (group_pulses[i] == 0)
          fail($sformatf("event_missing_%0d", b), $sformatf("event_o[%0d] did not pulse for the %0d events of cycle %0d",
                                                            b, group_events[i], group_cycle[i]));
      expected_events[b].delete();
      seen_events[b].delete();
    end
  endfunction

  // the monitor owns every input of the unit and the model
  always @(negedge clk) begin
    longint now;
    longint previous;
    cycle++;
    now = tod;
    previous = tod_hist[(cycle - 1) % 64];
    tod_hist[cycle % 64] = now;

    if (rst_n && modelling) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        automatic bit [3:0] raised = model[p].advance(now, previous);
        for (int b = 0; b < 4; b++) if (raised[b]) expected_events[b].push_back(cycle);
        if (raised[2]) begin
          cov_back = now < previous;
          cov_step.sample();
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        while (model[p].failures.size() > 0) fail($sformatf("model_%0d", p), model[p].failures.pop_front());
      end
    end

    // trace
    if (trace_port >= 0 && cycle >= trace_from && cycle <= trace_to) begin
      if (cycle > 1 && tod_hist[cycle % 64] < tod_hist[(cycle - 1) % 64]) $display("trace %0d: step back", cycle);
      if (req.valid) $display("trace %0d: request %s", cycle, access_text(access_now));
      if (rsp_valid) $display("trace %0d: response 0x%08h err %0d", cycle, rsp_rdata, rsp_err);
      if (event_pulse != 0) $display("trace %0d: event_o %b", cycle, event_pulse);
      if (overrun != 0) $display("trace %0d: overrun_i %b", cycle, overrun);
    end
    // response of the access in flight, after the edges of the start
    if (rsp_valid && cycle > 2) begin
      if (!access_busy) begin
        fail("rsp_extra", "rsp_valid_o without an access");
      end else begin
        access_busy = 0;
        access_rdata = rsp_rdata;
        access_err = rsp_err;
        if (modelling) access_done(access_now, rsp_rdata, rsp_err);
        accesses_done++;
      end
    end else if (access_busy && cycle - access_req_cycle > RSP_LIMIT) begin
      fail("rsp_missing", $sformatf("no response to %s", access_text(access_now)));
      access_busy = 0;
      access_rdata = 0;
      access_err = 1;
      accesses_done++;
    end

    if (rst_n && modelling) begin
      for (int b = 0; b < 4; b++) if (event_pulse[b]) seen_events[b].push_back(cycle);
      for (int p = 0; p < NUM_PORTS; p++) begin
        void'(model[p].record(cycle, now));
        check_view(p);
        if (hold[p] && view[p].active) begin
          cov_hold_rise = !model[p].history[(cycle - 1) % 64].hold_set;
          cov_hold.sample();
        end
      end
    end else if (!rst_n && cycle > 2) begin
      if (hold != '0) fail("hold_reset", $sformatf("hold %b during reset", hold));
    end

    // next inputs
    req.valid = 1'b0;
    overrun = '0;
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n = 1'b1;
        modelling = 1;
      end
    end else if (reset_request > 0) begin
      rst_n = 1'b0;
      reset_left = reset_request;
      reset_request = 0;
      if (access_busy) accesses_done++;
      access_busy = 0;
      check_events();
      for (int p = 0; p < NUM_PORTS; p++) model[p].core_reset(cycle);
      for (int b = 0; b < 4; b++) begin
        expected_events[b].delete();
        seen_events[b].delete();
      end
    end
    if (rst_n && !access_busy && access_queue.size() > 0) begin
      access_now = access_queue.pop_front();
      req.valid = 1'b1;
      req.write = access_now.write;
      req.addr = GATE_WINDOW_W'(access_now.port * 'h200 + access_now.offset);
      req.wdata = access_now.data;
      req.strb = access_now.strb;
      access_busy = 1;
      access_req_cycle = cycle + 1;
      accesses_issued++;
      if (access_now.write && modelling && setting_register(access_now.offset) && mapped(access_now.offset))
        setting_write(access_now);
      if (access_now.write) model[access_now.port].loose_until = INF;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic gate_port_model m = model[p];
      if (rst_n && overrun_request[p] > 0 && $urandom_range(3, 0) == 0) begin
        overrun[p] = 1'b1;
        overrun_request[p]--;
        m.overruns = (m.overruns + 1) & 64'hFFFF_FFFF;
        m.events[3] = 1;
        expected_events[3].push_back(cycle + 1);
      end
      if (port_cfg[p].preempt_active != want_active[p] || port_cfg[p].wire_overhead != want_overhead[p]) begin
        if (cycle > m.settle_until) m.cfg_olds.delete();
        m.cfg_olds.push_back(m.cfg.copy());
        if (port_cfg[p].wire_overhead != want_overhead[p]) begin
          m.settle_until = cycle + PASS_SETTLE + VIEW_LAG + 2;
          m.pass_until = m.settle_until;
        end else if (m.settle_until < cycle + SETTLE + VIEW_LAG + 2) begin
          m.settle_until = cycle + SETTLE + VIEW_LAG + 2;
        end
        m.loose_until = cycle + VIEW_LAG + 2;
        m.cfg.active = want_active[p];
        m.cfg.overhead = want_overhead[p];
        port_cfg[p].preempt_active = want_active[p];
        port_cfg[p].wire_overhead = 8'(want_overhead[p]);
      end
    end
    if (tod_jump_set) begin
      tod_next = now + tod_jump;
      tod_jump_set = 0;
    end else begin
      automatic int step = $urandom_range(1, 0) ? 2 : 3;
      if ($urandom_range(99, 0) < adjust_percent) step = $urandom_range(1, 0) ? 1 : 4;
      tod_next = now + step;
    end
    tod = tod_next;
  end

  initial begin
    #(MAX_CYCLES * 10);
    $error("watchdog: the test did not finish in %0d cycles", MAX_CYCLES);
    $finish;
  end

  // test helpers

  task automatic access(input bit write, input int p, input int offset, input int unsigned data,
                        output int unsigned rdata, output bit err, input bit [3:0] strb = 4'hF,
                        input bit lenient = 0);
    access_t a;
    int id;
    a.write = write;
    a.port = p;
    a.offset = offset;
    a.data = data;
    a.strb = strb;
    a.lenient = lenient;
    access_queue.push_back(a);
    id = accesses_issued + access_queue.size();
    wait (accesses_done >= id);
    rdata = access_rdata;
    err = access_err;
  endtask

  task automatic wr(input int p, input int offset, input int unsigned data, input bit [3:0] strb = 4'hF);
    int unsigned rdata;
    bit err;
    access(1, p, offset, data, rdata, err, strb);
  endtask

  task automatic rd(input int p, input int offset, output int unsigned data);
    bit err;
    access(0, p, offset, 0, data, err);
  endtask

  task automatic look(input int p, input int offset);
    int unsigned data;
    rd(p, offset, data);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_tod(input longint t);
    while (longint'(tod) < t) @(negedge clk);
  endtask

  // until every setting has been taken
  task automatic settle();
    longint limit = cycle + 4 * PASS_SETTLE;
    wait_cycles(SETTLE + 2 * VIEW_LAG + 8);
    for (int p = 0; p < NUM_PORTS; p++)
      while ((model[p].settle_until >= cycle || model[p].pass_until >= cycle) && cycle < limit) @(negedge clk);
    wait_cycles(2 * VIEW_LAG);
  endtask

  function automatic longint now_tod();
    return longint'(tod);
  endfunction

  function automatic gate_list make_list(int n, longint base, longint cycle_ns);
    gate_list l = new();
    l.length = n;
    l.base = base;
    l.cycle = cycle_ns;
    return l;
  endfunction

  function automatic void set_entry(gate_list l, int i, int gates, int op, int unsigned interval);
    l.entry_word[i] = (gates & 'hFF) | ((op & 3) << 8);
    l.interval[i] = interval;
  endfunction

  task automatic write_list(input int p, input gate_list l, input int entries = -1);
    if (entries < 0) entries = l.length > GATE_ENTRIES ? GATE_ENTRIES : l.length;
    wr(p, OFF_BASE_LO, l.base[31:0]);
    wr(p, OFF_BASE_HI, l.base[63:32]);
    wr(p, OFF_CYCLE, l.cycle[31:0]);
    wr(p, OFF_LENGTH, l.length);
    for (int i = 0; i < entries; i++) begin
      wr(p, OFF_ENTRY + 8 * i, l.entry_word[i]);
      wr(p, OFF_ENTRY + 8 * i + 4, l.interval[i]);
    end
  endtask

  task automatic enable(input int p, input int admin_gates = 'hFF);
    wr(p, OFF_CTRL, (admin_gates << 8) | 1);
  endtask

  // a CONFIG_CHANGE and the code read back
  task automatic change(input int p, output int code);
    int unsigned data;
    wr(p, OFF_CHANGE, 1);
    rd(p, OFF_STATUS, data);
    code = data[3:0];
  endtask

  task automatic expect_code(input int p, input int want);
    int code;
    change(p, code);
    if (code != want) fail("change_code", $sformatf("port %0d: CONFIG_CHANGE gave code %0d, expected %0d", p, code, want));
  endtask

  // the change time once the design has computed it, checked and given to the model
  task automatic learn_time(input int p);
    int unsigned status;
    int unsigned lo;
    int unsigned hi;
    gate_port_model m = model[p];
    longint limit;
    if (!m.pend) return;
    limit = m.t0_hi + GATE_WORK_NS + 64;
    if (!m.restart && !m.step_during_change) begin
      rd(p, OFF_STATUS, status);
      while (!status[5] && now_tod() < limit) rd(p, OFF_STATUS, status);
      if (!status[5]) begin
        fail("time_known", $sformatf("port %0d: TIME_KNOWN not set %0d ns after CONFIG_CHANGE", p, GATE_WORK_NS + 64));
        return;
      end
    end else begin
      wait_tod(limit);
    end
    rd(p, OFF_TIME_LO, lo);
    rd(p, OFF_TIME_HI, hi);
    if (m.pend) void'(m.pin({hi, lo}));
  endtask

  // write, change and learn the change time of one list
  task automatic start_list(input int p, input gate_list l);
    int code;
    write_list(p, l);
    change(p, code);
    if (code != GATE_CHG_PENDING) fail("change_code", $sformatf("port %0d: change refused with code %0d", p, code));
  endtask

  task automatic learn_all();
    for (int p = 0; p < NUM_PORTS; p++) learn_time(p);
  endtask

  // until every pending change has taken effect
  task automatic wait_changes();
    longint limit = cycle + 200000;
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (model[p].pend && cycle < limit) wait_cycles(16);
    end
    wait_cycles(VIEW_LAG + 4);
  endtask

  task automatic step_tod(input longint delta);
    tod_jump = delta;
    tod_jump_set = 1;
    wait_cycles(2);
  endtask

  task automatic read_status_all(input int p);
    look(p, OFF_STATUS);
    look(p, OFF_OPER_STATE);
    look(p, OFF_OPER_BASE_LO);
    look(p, OFF_OPER_BASE_HI);
    look(p, OFF_OPER_CYCLE);
    look(p, OFF_OPER_LENGTH);
    look(p, OFF_TIME_LO);
    look(p, OFF_TIME_HI);
    look(p, OFF_SHORT);
    look(p, OFF_EVENTS);
    look(p, OFF_OVERRUNS);
  endtask

  task automatic read_admin(input int p, input int entries = GATE_ENTRIES);
    look(p, OFF_BASE_LO);
    look(p, OFF_BASE_HI);
    look(p, OFF_CYCLE);
    look(p, OFF_LENGTH);
    for (int i = 0; i < entries; i++) begin
      look(p, OFF_ENTRY + 8 * i);
      look(p, OFF_ENTRY + 8 * i + 4);
    end
  endtask

  // runs for a while and reads the state of the given ports now and then
  task automatic run_for(input longint ns, input bit [NUM_PORTS-1:0] ports);
    longint stop = now_tod() + ns;
    while (now_tod() < stop) begin
      for (int p = 0; p < NUM_PORTS; p++) if (ports[p]) look(p, OFF_OPER_STATE);
      wait_cycles($urandom_range(300, 50));
    end
  endtask

  function automatic gate_list random_list(int max_length, longint base);
    int n = $urandom_range(max_length, 1);
    longint sum = 0;
    gate_list l = make_list(n, base, 0);
    for (int i = 0; i < n; i++) begin
      int op = $urandom_range(9, 0);
      int unsigned d = $urandom_range(100, 0) < 10 ? 64 : $urandom_range(3000, 64);
      set_entry(l, i, $urandom, op < 5 ? 0 : op == 5 ? 3 : op < 8 ? 1 : 2, d);
      sum += d;
    end
    case ($urandom_range(3, 0))
      0: l.cycle = sum;
      1: l.cycle = sum + $urandom_range(2000, 1);
      2: l.cycle = (sum > 200) ? sum - $urandom_range(sum / 3, 1) : sum;
      default: l.cycle = sum - l.interval[n-1] + 1;
    endcase
    if (l.cycle < GATE_MIN_NS) l.cycle = GATE_MIN_NS;
    return l;
  endfunction

  // tests

  task automatic test_regs();
    int unsigned data;
    bit err;
    int offsets[$] = '{OFF_CTRL, OFF_BASE_LO, OFF_BASE_HI, OFF_CYCLE, OFF_LENGTH, OFF_CHANGE, OFF_STATUS,
                       OFF_OPER_STATE, OFF_OPER_BASE_LO, OFF_OPER_BASE_HI, OFF_OPER_CYCLE, OFF_OPER_LENGTH,
                       OFF_TIME_LO, OFF_TIME_HI, OFF_HOLD_ADVANCE, OFF_HOLD_BYTES, OFF_RATE, OFF_ALLOWANCE,
                       OFF_OVERRUNS, OFF_SHORT, OFF_EVENTS};
    int unmapped[$] = '{'h054, 'h058, 'h07C, 'h080, 'h0A0, 'h0FC};
    int read_only_offsets[$] = '{OFF_STATUS, OFF_OPER_STATE, OFF_OPER_BASE_LO, OFF_OPER_BASE_HI, OFF_OPER_CYCLE,
                                 OFF_OPER_LENGTH, OFF_TIME_LO, OFF_TIME_HI, OFF_SHORT};
    gate_list l;

    // reset values
    for (int p = 0; p < NUM_PORTS; p++) begin
      foreach (offsets[i]) look(p, offsets[i]);
      read_admin(p);
    end

    // unmapped offsets
    foreach (unmapped[i]) begin
      for (int p = 0; p < NUM_PORTS; p += 4) begin
        look(p, unmapped[i]);
        wr(p, unmapped[i], $urandom);
      end
    end

    // read-write registers, with reserved bits and byte strobes
    for (int p = 0; p < NUM_PORTS; p++) begin
      wr(p, OFF_CTRL, $urandom & ~1);
      wr(p, OFF_BASE_LO, $urandom);
      wr(p, OFF_BASE_HI, $urandom);
      wr(p, OFF_CYCLE, $urandom);
      wr(p, OFF_LENGTH, $urandom);
      wr(p, OFF_HOLD_ADVANCE, $urandom);
      wr(p, OFF_HOLD_BYTES, $urandom);
      wr(p, OFF_RATE, $urandom);
      wr(p, OFF_ALLOWANCE, $urandom);
      for (int i = 0; i < GATE_ENTRIES; i += 5) begin
        wr(p, OFF_ENTRY + 8 * i, $urandom);
        wr(p, OFF_ENTRY + 8 * i + 4, $urandom);
      end
      wr(p, OFF_CYCLE, $urandom, 4'b0101);
      wr(p, OFF_HOLD_ADVANCE, $urandom, 4'b1000);
      wr(p, OFF_RATE, $urandom, 4'b0010);
      foreach (offsets[i]) look(p, offsets[i]);
      read_admin(p);
    end
    settle();

    // read-only and write-only registers
    for (int p = 0; p < NUM_PORTS; p += 3) begin
      foreach (read_only_offsets[i]) wr(p, read_only_offsets[i], $urandom);
      foreach (read_only_offsets[i]) look(p, read_only_offsets[i]);
      look(p, OFF_CHANGE);
      wr(p, OFF_CHANGE, 0);
      look(p, OFF_STATUS);
      look(p, OFF_EVENTS);
    end

    // a refusal sets REFUSED, which only a one clears
    wr(2, OFF_CHANGE, 1);
    look(2, OFF_STATUS);
    look(2, OFF_EVENTS);
    wr(2, OFF_EVENTS, 0);
    look(2, OFF_EVENTS);
    wr(2, OFF_EVENTS, 'hD);
    look(2, OFF_EVENTS);
    wr(2, OFF_EVENTS, 'h2, 4'b0010);
    look(2, OFF_EVENTS);
    wr(2, OFF_EVENTS, 'h2);
    look(2, OFF_EVENTS);

    // overrun counts clear on any write
    for (int p = 0; p < NUM_PORTS; p++) begin
      wr(p, OFF_RATE, p < NUM_RU ? GATE_RATE_RU_RESET : GATE_RATE_DU_RESET);
      wr(p, OFF_ALLOWANCE, 0);
      wr(p, OFF_HOLD_ADVANCE, 0);
      enable(p);
    end
    settle();
    overrun_request[4] = 5;
    overrun_request[9] = 3;
    wait_cycles(80);
    look(4, OFF_OVERRUNS);
    look(9, OFF_OVERRUNS);
    look(4, OFF_EVENTS);
    wr(4, OFF_OVERRUNS, 'h1234);
    look(4, OFF_OVERRUNS);
    look(9, OFF_OVERRUNS);
    wr(4, OFF_EVENTS, 'h8);
    look(4, OFF_EVENTS);

    // list registers refuse writes while a change is pending
    l = make_list(2, now_tod() + 5_000_000, 1000);
    set_entry(l, 0, 'h0F, OP_SET, 500);
    set_entry(l, 1, 'hF0, OP_SET, 500);
    start_list(3, l);
    wr(3, OFF_BASE_LO, $urandom);
    wr(3, OFF_BASE_HI, $urandom);
    wr(3, OFF_CYCLE, $urandom);
    wr(3, OFF_LENGTH, $urandom);
    wr(3, OFF_ENTRY, $urandom);
    wr(3, OFF_ENTRY + 4, $urandom);
    wr(3, OFF_ENTRY + 8 * 31, $urandom);
    wr(3, OFF_ENTRY + 8 * 31 + 4, $urandom);
    wr(3, OFF_HOLD_BYTES, 'h123);
    read_admin(3, 2);
    look(3, OFF_ENTRY + 8 * 31);
    look(3, OFF_STATUS);
    learn_time(3);
    look(3, OFF_TIME_LO);
    look(3, OFF_TIME_HI);

    // clearing ENABLE cancels the change
    wr(3, OFF_CTRL, 'hFF00);
    settle();
    look(3, OFF_STATUS);
    look(3, OFF_OPER_STATE);
    wr(3, OFF_BASE_LO, 'h1234_5678);
    wr(3, OFF_ENTRY + 4, 'h9999);
    read_admin(3, 2);
  endtask

  // the two lists of gate_run
  function automatic gate_list run_list(int p, longint base);
    gate_list l;
    if (p < NUM_RU) begin
      l = make_list(4, base, 6000);
      set_entry(l, 0, 'h0F, OP_SET, 1200);
      set_entry(l, 1, 'hF0, OP_SET, 2400);
      set_entry(l, 2, 'h3C, OP_SET, 800);
      set_entry(l, 3, 'hC3, OP_SET, 1600);
    end else begin
      l = make_list(4, base, 3900);
      set_entry(l, 0, 'hFF, OP_SET, 900);
      set_entry(l, 1, 'h01, OP_SET, 300);
      set_entry(l, 2, 'hFE, OP_SET, 2000);
      set_entry(l, 3, 'h81, OP_SET, 700);
    end
    return l;
  endfunction

  task automatic test_run();
    enable(0, 'hA5);
    enable(8, 'h5A);
    settle();
    start_list(0, run_list(0, now_tod() + 20_000));
    start_list(8, run_list(8, now_tod() + 21_234));
    learn_time(0);
    learn_time(8);
    look(0, OFF_TIME_LO);
    look(8, OFF_TIME_LO);
    wait_changes();
    for (int p = 0; p < NUM_PORTS; p += 8) begin
      read_status_all(p);
      read_admin(p, 4);
    end
    run_for(32_000, 10'b01_0000_0001);
    for (int p = 0; p < NUM_PORTS; p += 8) read_status_all(p);

    // ENABLE cleared under the running list, then set again
    wr(8, OFF_CTRL, 'h5A00);
    settle();
    look(8, OFF_OPER_STATE);
    look(8, OFF_STATUS);
    run_for(2_000, 10'b01_0000_0001);
    enable(8, 'h3C);
    settle();
    look(8, OFF_OPER_STATE);
    run_for(2_000, 10'b01_0000_0001);
  endtask

  task automatic test_cut();
    gate_list l;
    longint base = now_tod() + 30_000;
    for (int p = 1; p <= 9; p++) if (p == 1 || p == 2 || p == 5 || p == 9) enable(p);
    settle();
    // cut to 500 ns
    l = make_list(4, base, 3500);
    set_entry(l, 0, 'h81, OP_SET, 1000);
    set_entry(l, 1, 'h42, OP_SET, 1000);
    set_entry(l, 2, 'h24, OP_SET, 1000);
    set_entry(l, 3, 'h18, OP_SET, 1000);
    start_list(1, l);
    // the last entry cut to 1 ns, under one clock
    l = make_list(4, base + 111, 3001);
    set_entry(l, 0, 'hF0, OP_SET, 1000);
    set_entry(l, 1, 'h0F, OP_SET, 1000);
    set_entry(l, 2, 'hF0, OP_SET, 1000);
    set_entry(l, 3, 'h01, OP_SET, 1000);
    start_list(2, l);
    // one entry beyond the cycle end
    l = make_list(5, base + 222, 3200);
    set_entry(l, 0, 'h01, OP_SET, 1000);
    set_entry(l, 1, 'h03, OP_SET, 1000);
    set_entry(l, 2, 'h07, OP_SET, 1000);
    set_entry(l, 3, 'h0F, OP_SET, 1000);
    set_entry(l, 4, 'h1F, OP_SET, 1000);
    start_list(5, l);
    // the last entry extended to the cycle end
    l = make_list(3, base + 333, 5000);
    set_entry(l, 0, 'h11, OP_SET, 600);
    set_entry(l, 1, 'h22, OP_SET, 700);
    set_entry(l, 2, 'hCC, OP_SET, 800);
    start_list(9, l);
    learn_all();
    wait_changes();
    run_for(25_000, 10'b10_0010_0110);
    for (int p = 1; p <= 9; p++) if (p == 1 || p == 2 || p == 5 || p == 9) read_status_all(p);
  endtask

  task automatic test_change_future();
    gate_list a;
    gate_list b;
    enable(2);
    enable(9);
    settle();
    for (int p = 2; p <= 9; p += 7) begin
      a = make_list(2, now_tod() + 12_000, 2000);
      set_entry(a, 0, 'h0F, OP_SET, 1000);
      set_entry(a, 1, 'hF0, OP_SET, 1000);
      start_list(p, a);
    end
    learn_all();
    wait_changes();
    run_for(5_000, 10'b10_0000_0100);
    // a new list from a future base in the middle of an entry of the old one
    for (int p = 2; p <= 9; p += 7) begin
      b = make_list(3, now_tod() + 30_000 + 777 + 100 * p, 2200);
      set_entry(b, 0, 'h33, OP_SET, 1500);
      set_entry(b, 1, 'hCC, OP_SET, 500);
      set_entry(b, 2, 'h0F, OP_SET, 200);
      start_list(p, b);
      look(p, OFF_OPER_STATE);
    end
    learn_all();
    for (int p = 2; p <= 9; p += 7) begin
      if (model[p].c_lo != model[p].pend_list.base)
        fail("future_base", $sformatf("port %0d: change time %0d, not the base %0d", p, model[p].c_lo,
                                      model[p].pend_list.base));
    end
    run_for(10_000, 10'b10_0000_0100);
    wait_changes();
    for (int p = 2; p <= 9; p += 7) begin
      read_status_all(p);
      read_admin(p, 3);
    end
    run_for(10_000, 10'b10_0000_0100);
    // and back to the first list, rewritten where it changed
    for (int p = 2; p <= 9; p += 7) begin
      a = make_list(2, now_tod() + 20_000 + 13 * p, 2000);
      set_entry(a, 0, 'h0F, OP_SET, 1000);
      set_entry(a, 1, 'hF0, OP_SET, 1000);
      wr(p, OFF_BASE_LO, a.base[31:0]);
      wr(p, OFF_BASE_HI, a.base[63:32]);
      expect_code(p, GATE_CHG_PENDING);
    end
    learn_all();
    wait_changes();
    for (int p = 2; p <= 9; p += 7) begin
      read_status_all(p);
      read_admin(p, 3);
    end
    run_for(8_000, 10'b10_0000_0100);
  endtask

  task automatic test_change_past();
    gate_list l;
    longint cycles_ns[4] = '{2300, 4100, 777, 10_000};
    enable(4);
    enable(8);
    settle();
    for (int round = 0; round < 4; round++) begin
      for (int p = 4; p <= 8; p += 4) begin
        longint period = cycles_ns[(round + p) % 4];
        longint past = (round == 2) ? 0 : now_tod() - $urandom_range(500_000, 1);
        l = make_list(3, past, period);
        set_entry(l, 0, 'h0F ^ (round << 4), OP_SET, period / 3);
        set_entry(l, 1, 'h3C, OP_SET, period / 3);
        set_entry(l, 2, 'hF0 | round, OP_SET, period / 3);
        start_list(p, l);
      end
      learn_all();
      wait_changes();
      look(4, OFF_TIME_LO);
      look(8, OFF_TIME_LO);
      read_status_all(4);
      read_status_all(8);
      run_for(6_000, 10'b01_0001_0000);
    end
  endtask

  task automatic test_change_refused();
    gate_list l;
    int p = 6;
    // disabled, whatever else is wrong
    l = make_list(0, 0, 0);
    write_list(p, l, 0);
    expect_code(p, GATE_CHG_REFUSED_DISABLED);
    look(p, OFF_EVENTS);
    wr(p, OFF_EVENTS, 'h2);
    enable(p);
    enable(7);
    settle();
    // length 0, 33 and 63
    expect_code(p, GATE_CHG_REFUSED_LENGTH);
    wr(p, OFF_LENGTH, 33);
    expect_code(p, GATE_CHG_REFUSED_LENGTH);
    wr(p, OFF_LENGTH, 63);
    expect_code(p, GATE_CHG_REFUSED_LENGTH);
    look(p, OFF_EVENTS);
    wr(p, OFF_EVENTS, 'h2);
    // an interval under 64 in the list, with a bad cycle time as well
    l = make_list(3, now_tod() + 50_000, 63);
    set_entry(l, 0, 'h01, OP_SET, 64);
    set_entry(l, 1, 'h02, OP_SET, 63);
    set_entry(l, 2, 'h04, OP_SET, 1000);
    write_list(p, l, 4);
    expect_code(p, GATE_CHG_REFUSED_INTERVAL);
    wr(p, OFF_ENTRY + 8 * 1 + 4, 0);
    expect_code(p, GATE_CHG_REFUSED_INTERVAL);
    wr(p, OFF_ENTRY + 8 * 2 + 4, 10);
    wr(p, OFF_ENTRY + 8 * 1 + 4, 100);
    expect_code(p, GATE_CHG_REFUSED_INTERVAL);
    wr(p, OFF_ENTRY + 8 * 2 + 4, 64);
    // the cycle time
    expect_code(p, GATE_CHG_REFUSED_CYCLE);
    wr(p, OFF_CYCLE, 0);
    expect_code(p, GATE_CHG_REFUSED_CYCLE);
    // length 0 comes before a bad cycle
    wr(p, OFF_LENGTH, 0);
    expect_code(p, GATE_CHG_REFUSED_LENGTH);
    look(p, OFF_EVENTS);
    wr(p, OFF_EVENTS, 'h2);
    look(p, OFF_EVENTS);
    // accepted with a short interval past the length, then refused while pending
    wr(p, OFF_LENGTH, 3);
    wr(p, OFF_CYCLE, 64 + 100 + 64);
    wr(p, OFF_ENTRY + 8 * 3 + 4, 5);
    expect_code(p, GATE_CHG_PENDING);
    look(p, OFF_EVENTS);
    expect_code(p, GATE_CHG_REFUSED_PENDING);
    look(p, OFF_EVENTS);
    learn_time(p);
    look(p, OFF_STATUS);
    wait_changes();
    look(p, OFF_STATUS);
    look(p, OFF_EVENTS);
    run_for(3_000, 10'b00_0100_0000);
    // refused while a restart after a step is pending
    l = make_list(2, now_tod(), 1000);
    set_entry(l, 0, 'h0F, OP_SET, 500);
    set_entry(l, 1, 'hF0, OP_SET, 500);
    write_list(p, l);
    wr(p, OFF_EVENTS, 'hF);
    step_tod(-3000);
    wait_cycles(20);
    look(p, OFF_OPER_STATE);
    expect_code(p, GATE_CHG_REFUSED_PENDING);
    look(p, OFF_EVENTS);
    look(7, OFF_EVENTS);
    learn_time(p);
    wait_changes();
    look(p, OFF_STATUS);
    run_for(3_000, 10'b00_0100_0000);
  endtask

  task automatic step_lists();
    gate_list l;
    enable(3);
    enable(9);
    enable(7, 'h3C);
    settle();
    l = make_list(3, now_tod() - 77_777, 3000);
    set_entry(l, 0, 'h0F, OP_SET, 1000);
    set_entry(l, 1, 'hF0, OP_SET, 1200);
    set_entry(l, 2, 'h81, OP_SET, 800);
    start_list(3, l);
    l = make_list(2, now_tod() + 9_000, 1700);
    set_entry(l, 0, 'hC3, OP_SET, 900);
    set_entry(l, 1, 'h3C, OP_SET, 800);
    start_list(9, l);
    learn_all();
    wait_changes();
    run_for(4_000, 10'b10_0000_1000);
  endtask

  task automatic step_and_restart(input longint delta);
    step_tod(delta);
    look(3, OFF_OPER_STATE);
    look(9, OFF_OPER_STATE);
    look(7, OFF_EVENTS);
    look(5, OFF_EVENTS);
    learn_time(3);
    learn_time(9);
    look(3, OFF_OPER_STATE);
    wait_changes();
    read_status_all(3);
    read_status_all(9);
    look(7, OFF_OPER_STATE);
    for (int p = 3; p <= 9; p++) wr(p, OFF_EVENTS, 'hF);
    run_for(5_000, 10'b10_0000_1000);
  endtask

  task automatic test_step_back();
    gate_list l;
    step_lists();
    step_and_restart(-5000);
    step_and_restart(-1);
    step_and_restart(-60_000);
    // a step while a change is pending
    l = make_list(1, now_tod() - 5, 500);
    set_entry(l, 0, 'h55, OP_SET, 500);
    start_list(3, l);
    step_tod(-700);
    learn_time(3);
    wait_changes();
    read_status_all(3);
    run_for(3_000, 10'b00_0000_1000);
  endtask

  task automatic test_step_forward();
    step_lists();
    step_tod(64);
    look(3, OFF_EVENTS);
    run_for(2_000, 10'b10_0000_1000);
    step_and_restart(65);
    step_and_restart(1_000_000);
    step_and_restart(123_456_789);
  endtask

  task automatic test_hold();
    gate_list l;
    longint base = now_tod() + 25_000;
    for (int p = 0; p < 3; p++) enable(p);
    enable(8);
    enable(9);
    wr(9, OFF_HOLD_ADVANCE, 300);
    want_active[9] = 1;
    wr(0, OFF_HOLD_ADVANCE, 150);
    wr(1, OFF_HOLD_ADVANCE, 150);
    wr(2, OFF_HOLD_ADVANCE, 700);
    wr(8, OFF_HOLD_ADVANCE, 150);
    want_active[0] = 1;
    want_active[2] = 1;
    want_active[8] = 1;
    settle();
    // release, set, then set-and-hold
    for (int p = 0; p < 2; p++) begin
      l = make_list(3, base + 50 * p, 2000);
      set_entry(l, 0, 'h7F, OP_RELEASE, 800);
      set_entry(l, 1, 'h7F, OP_SET, 100);
      set_entry(l, 2, 'h80, OP_HOLD, 1100);
      start_list(p, l);
    end
    // hold advance across three entries
    l = make_list(5, base + 500, 2200);
    set_entry(l, 0, 'hFF, OP_RELEASE, 1000);
    set_entry(l, 1, 'h0F, OP_SET, 200);
    set_entry(l, 2, 'hF0, OP_SET, 200);
    set_entry(l, 3, 'h0F, OP_SET, 200);
    set_entry(l, 4, 'h80, OP_HOLD, 600);
    start_list(2, l);
    // hold rising before the end of the cycle
    l = make_list(2, base + 900, 2000);
    set_entry(l, 0, 'h80, OP_HOLD, 500);
    set_entry(l, 1, 'h7F, OP_RELEASE, 1500);
    start_list(8, l);
    // a release less than HOLD_ADVANCE before the next set-and-hold entry, so that hold stays up
    l = make_list(4, base + 1300, 1500);
    set_entry(l, 0, 'h80, OP_HOLD, 500);
    set_entry(l, 1, 'h7F, OP_RELEASE, 100);
    set_entry(l, 2, 'h7F, OP_SET, 100);
    set_entry(l, 3, 'h80, OP_HOLD, 800);
    start_list(9, l);
    learn_all();
    wait_changes();
    run_for(12_000, 10'b11_0000_0111);
    // ACTIVE off and on again
    want_active[0] = 0;
    run_for(4_000, 10'b00_0000_0001);
    want_active[0] = 1;
    want_active[1] = 1;
    run_for(8_000, 10'b01_0000_0111);
    wr(2, OFF_HOLD_ADVANCE, 1500);
    run_for(8_000, 10'b00_0000_0100);
    for (int p = 0; p < 3; p++) read_status_all(p);
  endtask

  task automatic test_relief();
    gate_list l;
    longint base = now_tod() + 25_000;
    enable(0);
    enable(8);
    for (int p = 0; p <= 8; p += 8) begin
      wr(p, OFF_HOLD_ADVANCE, 200);
      wr(p, OFF_HOLD_BYTES, 1500);
      want_active[p] = 1;
    end
    settle();
    l = make_list(4, base, 7000);
    set_entry(l, 0, 'hFF, OP_RELEASE, 3000);
    set_entry(l, 1, 'h40, OP_HOLD, 1000);
    set_entry(l, 2, 'h43, OP_RELEASE, 2000);
    set_entry(l, 3, 'hBF, OP_SET, 1000);
    start_list(0, l);
    l = make_list(4, base + 333, 7000);
    set_entry(l, 0, 'hFF, OP_RELEASE, 3000);
    set_entry(l, 1, 'h40, OP_HOLD, 1000);
    set_entry(l, 2, 'h41, OP_RELEASE, 2000);
    set_entry(l, 3, 'hBF, OP_SET, 1000);
    start_list(8, l);
    learn_all();
    wait_changes();
    run_for(20_000, 10'b01_0000_0001);
    wr(0, OFF_ALLOWANCE, 300);
    wr(8, OFF_HOLD_BYTES, 700);
    run_for(10_000, 10'b01_0000_0001);
  endtask

  task automatic test_rate();
    gate_list l;
    longint base = now_tod() + 25_000;
    enable(0);
    enable(8);
    settle();
    for (int p = 0; p <= 8; p += 8) begin
      l = make_list(4, base + 100 * p, 9000);
      set_entry(l, 0, 'h0F, OP_SET, 2000);
      set_entry(l, 1, 'hF0, OP_SET, 4000);
      set_entry(l, 2, 'h3C, OP_SET, 1000);
      set_entry(l, 3, 'h81, OP_SET, 2000);
      start_list(p, l);
    end
    learn_all();
    wait_changes();
    look(0, OFF_SHORT);
    look(8, OFF_SHORT);
    run_for(4_000, 10'b01_0000_0001);
    // slower, then an allowance, then rate 0
    wr(0, OFF_RATE, 'h1900);
    wr(8, OFF_RATE, 'h3200);
    run_for(2_000, 10'b01_0000_0001);
    look(0, OFF_SHORT);
    look(8, OFF_SHORT);
    wr(0, OFF_ALLOWANCE, 2000);
    wr(8, OFF_ALLOWANCE, 9000);
    run_for(2_000, 10'b01_0000_0001);
    look(0, OFF_SHORT);
    look(8, OFF_SHORT);
    want_overhead[0] = 200;
    run_for(2_000, 10'b01_0000_0001);
    look(0, OFF_SHORT);
    wr(0, OFF_RATE, 0);
    wr(8, OFF_RATE, 'hFFFF);
    run_for(3_000, 10'b01_0000_0001);
    look(0, OFF_SHORT);
    look(8, OFF_SHORT);
    // a change under the new settings takes their lead
    wr(0, OFF_RATE, 'h2000);
    wr(0, OFF_ALLOWANCE, 100);
    settle();
    for (int p = 0; p <= 8; p += 8) begin
      l = make_list(2, now_tod() - 1000, 3000);
      set_entry(l, 0, 'h0F, OP_SET, 1000);
      set_entry(l, 1, 'hF0, OP_SET, 2000);
      start_list(p, l);
    end
    learn_all();
    wait_changes();
    run_for(6_000, 10'b01_0000_0001);
  endtask

  task automatic test_overruns();
    for (int p = 0; p < NUM_PORTS; p++) enable(p);
    settle();
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < NUM_PORTS; p++) overrun_request[p] = $urandom_range(12, 0);
      wait_cycles(300);
      for (int p = 0; p < NUM_PORTS; p++) begin
        look(p, OFF_OVERRUNS);
        look(p, OFF_EVENTS);
      end
      for (int p = 0; p < NUM_PORTS; p += 1 + round) begin
        wr(p, OFF_EVENTS, 'h8);
        if (round != 1) wr(p, OFF_OVERRUNS, $urandom);
      end
      for (int p = 0; p < NUM_PORTS; p++) look(p, OFF_OVERRUNS);
    end
  endtask

  task automatic test_all_ports();
    gate_list l;
    for (int p = 0; p < NUM_PORTS; p++) begin
      enable(p, $urandom);
      wr(p, OFF_HOLD_ADVANCE, $urandom_range(600, 0));
      wr(p, OFF_HOLD_BYTES, $urandom_range(2000, 0));
      want_active[p] = $urandom_range(1, 0);
      if (p == 6) wr(p, OFF_ALLOWANCE, 200);
    end
    adjust_percent = 10;
    settle();
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint base = (p % 2) ? now_tod() + 20_000 + $urandom_range(5000, 0) : now_tod() - $urandom_range(1_000_000, 0);
      if (p == 0 || p == 5) begin
        l = make_list(3, base, 2000);
        set_entry(l, 0, 'h7F, OP_RELEASE, 800);
        set_entry(l, 1, 'h7F, OP_SET, 100);
        set_entry(l, 2, 'h80, OP_HOLD, 1100);
      end else if (p == 3 || p == 8) begin
        l = make_list(4, base, 3001);
        set_entry(l, 0, 'hF0, OP_RELEASE, 1000);
        set_entry(l, 1, 'h0F, OP_SET, 1000);
        set_entry(l, 2, 'hF0, OP_HOLD, 1000);
        set_entry(l, 3, 'h01, OP_SET, 1000);
      end else begin
        l = random_list(p == 9 ? 32 : 12, base);
      end
      start_list(p, l);
    end
    learn_all();
    wait_changes();
    run_for(30_000, '1);
    for (int p = 0; p < NUM_PORTS; p++) read_status_all(p);
    // new lists on every port, from past bases
    for (int p = 0; p < NUM_PORTS; p++) begin
      l = random_list(8, now_tod() - $urandom_range(100_000, 0));
      start_list(p, l);
    end
    learn_all();
    wait_changes();
    run_for(20_000, '1);
    step_tod(-10_000);
    learn_all();
    wait_changes();
    run_for(10_000, '1);
    step_tod(500);
    learn_all();
    wait_changes();
    run_for(10_000, '1);
    for (int p = 0; p < NUM_PORTS; p++) read_status_all(p);
  endtask

  task automatic test_reset();
    gate_list l;
    int unsigned data;
    bit err;
    for (int p = 0; p < NUM_PORTS; p += 4) begin
      enable(p);
      wr(p, OFF_HOLD_ADVANCE, 300);
      wr(p, OFF_RATE, 'h2000);
      want_active[p] = 1;
    end
    settle();
    for (int p = 0; p < NUM_PORTS; p += 4) begin
      l = make_list(3, now_tod() - 1000, 2100);
      set_entry(l, 0, 'h0F, OP_RELEASE, 700);
      set_entry(l, 1, 'hF0, OP_SET, 700);
      set_entry(l, 2, 'h80, OP_HOLD, 700);
      start_list(p, l);
    end
    learn_all();
    wait_changes();
    run_for(6_000, 10'b01_0001_0001);
    overrun_request[4] = 3;
    wait_cycles(40);

    // a core reset under the running lists, and a read in the first cycle after it
    access_queue.push_back('{write: 0, port: 0, offset: OFF_CTRL, data: 0, strb: 4'hF, lenient: 1});
    reset_request = 5;
    wait (accesses_done == accesses_issued && access_queue.size() == 0 && rst_n);
    wait_cycles(2);
    begin
      automatic longint limit = cycle + 4 * INIT_CYCLES;
      while (!init_done && cycle < limit) wait_cycles(1);
      if (!init_done) fail("init_done", "init_done_o low 4096 cycles after the core reset");
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      read_status_all(p);
      look(p, OFF_CTRL);
      look(p, OFF_RATE);
      look(p, OFF_HOLD_ADVANCE);
      read_admin(p, 4);
    end
    wait_cycles(200);

    // a write in the first cycle after a second reset
    access_queue.push_back('{write: 1, port: 5, offset: OFF_CTRL, data: 'h3C01, strb: 4'hF, lenient: 1});
    reset_request = 3;
    wait (accesses_done == accesses_issued && access_queue.size() == 0 && rst_n);
    while (!init_done) wait_cycles(1);
    look(5, OFF_CTRL);
    settle();
    look(5, OFF_CTRL);
    enable(5, 'h3C);
    settle();
    l = make_list(2, now_tod() + 15_000, 1000);
    set_entry(l, 0, 'h0F, OP_SET, 500);
    set_entry(l, 1, 'hF0, OP_SET, 500);
    start_list(5, l);
    learn_time(5);
    wait_changes();
    read_admin(5, 2);
    run_for(4_000, 10'b00_0010_0000);
  endtask

  // a list of every entry, whose pass takes longest
  function automatic gate_list long_list(longint base);
    gate_list l = make_list(GATE_ENTRIES, base, 200 * GATE_ENTRIES);
    for (int i = 0; i < GATE_ENTRIES; i++) set_entry(l, i, (i % 2) ? 'hF0 : 'h0F, OP_SET, 200);
    return l;
  endfunction

  task automatic test_change_cancel();
    gate_list l;
    int p = 6;

    // cancelled with its change time known
    enable(p);
    settle();
    l = make_list(2, now_tod() + 50_000_000, 100_000);
    set_entry(l, 0, 'h0F, OP_SET, 50_000);
    set_entry(l, 1, 'hF0, OP_SET, 50_000);
    start_list(p, l);
    learn_time(p);
    look(p, OFF_STATUS);
    wr(p, OFF_CTRL, 'hFF00);
    wait_cycles(10);
    look(p, OFF_STATUS);
    look(p, OFF_TIME_LO);
    look(p, OFF_TIME_HI);
    look(p, OFF_EVENTS);
    look(p, OFF_OPER_STATE);
    read_admin(p, 2);

    // cancelled after a refused request, before its change time is known
    enable(p);
    settle();
    expect_code(p, GATE_CHG_PENDING);
    expect_code(p, GATE_CHG_REFUSED_PENDING);
    wr(p, OFF_EVENTS, 'h2);
    wr(p, OFF_CTRL, 'hFF00);
    wait_cycles(10);
    look(p, OFF_STATUS);
    look(p, OFF_EVENTS);
    wait_cycles(300);
    look(p, OFF_STATUS);
    look(p, OFF_TIME_LO);
    look(p, OFF_TIME_HI);

    // ENABLE cleared under a running list with no change pending, then a change cancelled
    enable(p);
    settle();
    l = make_list(2, now_tod() + 30_000, 4000);
    set_entry(l, 0, 'h0F, OP_SET, 2000);
    set_entry(l, 1, 'hF0, OP_SET, 2000);
    start_list(p, l);
    learn_time(p);
    wait_changes();
    run_for(5_000, 10'b00_0100_0000);
    wr(p, OFF_CTRL, 'hFF00);
    wait_cycles(10);
    read_status_all(p);
    enable(p, 'h3C);
    settle();
    l = make_list(3, now_tod() + 40_000_000, 6000);
    set_entry(l, 0, 'h81, OP_SET, 2000);
    set_entry(l, 1, 'h42, OP_SET, 2000);
    set_entry(l, 2, 'h24, OP_SET, 2000);
    start_list(p, l);
    learn_time(p);
    wr(p, OFF_CTRL, 'h3C00);
    wait_cycles(10);
    read_status_all(p);
    read_admin(p, 3);

    // a restart after a step cancelled
    enable(p);
    settle();
    l = make_list(2, now_tod() + 40_000, 3000);
    set_entry(l, 0, 'h0F, OP_SET, 1000);
    set_entry(l, 1, 'hF0, OP_SET, 2000);
    start_list(p, l);
    learn_time(p);
    wait_changes();
    run_for(4_000, 10'b00_0100_0000);
    step_tod(-5000);
    look(p, OFF_OPER_STATE);
    wr(p, OFF_CTRL, 'hFF00);
    wait_cycles(10);
    read_status_all(p);
    wait_cycles(300);
    read_status_all(p);

    // cancelled while its pass waits behind those of other ports, and the list then rewritten
    // with a length and a cycle time that no pass may take
    for (int q = 0; q < 4; q++) enable(q);
    enable(9);
    settle();
    for (int q = 0; q < 4; q++) write_list(q, long_list(now_tod() + 100_000 + 1000 * q));
    l = make_list(2, now_tod() + 50_000_000, 100_000);
    set_entry(l, 0, 'h0F, OP_SET, 50_000);
    set_entry(l, 1, 'hF0, OP_SET, 50_000);
    write_list(9, l);
    for (int q = 0; q < 4; q++) expect_code(q, GATE_CHG_PENDING);
    expect_code(9, GATE_CHG_PENDING);
    wr(9, OFF_CTRL, 'hFF00);
    expect_code(3, GATE_CHG_REFUSED_PENDING);
    wait_cycles(16);
    wr(9, OFF_LENGTH, 0);
    wr(9, OFF_CYCLE, 0);
    look(9, OFF_STATUS);
    learn_all();
    wait_changes();
    run_for(10_000, 10'b00_0000_1111);

    // the port and the others take changes again
    enable(9);
    settle();
    start_list(9, run_list(9, now_tod() + 30_000));
    start_list(0, run_list(0, now_tod() + 31_000));
    learn_all();
    wait_changes();
    read_status_all(9);
    read_status_all(0);
    run_for(10_000, 10'b10_0000_0001);
  endtask

  task automatic wait_hold(input int p);
    longint limit = cycle + 40_000;
    while (!hold[p] && cycle < limit) wait_cycles(1);
    if (!hold[p]) fail("hold_rise", $sformatf("port %0d: hold still low after 40,000 cycles", p));
  endtask

  function automatic gate_list hold_list(longint base);
    gate_list l = make_list(3, base, 34_000);
    set_entry(l, 0, 'hFF, OP_SET, 2000);
    set_entry(l, 1, 'h80, OP_HOLD, 30_000);
    set_entry(l, 2, 'hFF, OP_RELEASE, 2000);
    return l;
  endfunction

  // ENABLE cleared while hold is high
  task automatic test_hold_disable();
    int ports[2] = '{1, 9};
    foreach (ports[i]) begin
      want_active[ports[i]] = 1;
      enable(ports[i]);
    end
    settle();
    foreach (ports[i]) start_list(ports[i], hold_list(now_tod() + 40_000));
    learn_all();
    wait_changes();

    // under the hold state of a set-and-hold entry
    wait_hold(1);
    wr(1, OFF_CTRL, 'hFF00);
    look(1, OFF_OPER_STATE);
    wait_cycles(100);
    look(1, OFF_OPER_STATE);

    // after PREEMPT.ACTIVE went low and high again under hold
    wait_hold(9);
    want_active[9] = 0;
    wait_cycles(50);
    want_active[9] = 1;
    wait_cycles(20);
    wait_hold(9);
    wr(9, OFF_HOLD_BYTES, 700);
    wr(9, OFF_CTRL, 'hFF00);
    look(9, OFF_OPER_STATE);

    // under a rise ahead of the set-and-hold entry, and set again at once
    enable(1);
    wr(1, OFF_HOLD_ADVANCE, 1000);
    settle();
    start_list(1, hold_list(now_tod() + 40_000));
    learn_time(1);
    wait_changes();
    wait_hold(1);
    wr(1, OFF_CTRL, 'hFF00);
    enable(1);
    look(1, OFF_OPER_STATE);
    settle();
    look(1, OFF_OPER_STATE);
    read_status_all(1);
  endtask

  // test selection

  initial begin
    string name;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    modelling = 0;
    reset_request = 0;
    reset_left = 0;
    access_busy = 0;
    accesses_done = 0;
    accesses_issued = 0;
    adjust_percent = 3;
    tod_jump_set = 0;
    req = '0;
    overrun = '0;
    tod = 64'd1_000_000_000 + 64'($urandom_range(1_000_000, 0));
    foreach (tod_hist[i]) tod_hist[i] = tod;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_cfg[p] = port_cfg_reset();
      want_active[p] = 0;
      want_overhead[p] = WIRE_OVERHEAD_RESET;
      overrun_request[p] = 0;
      model[p] = new(p);
      model[p].cfg.overhead = WIRE_OVERHEAD_RESET;
      model[p].cfg_olds[0].overhead = WIRE_OVERHEAD_RESET;
    end
    if (!$value$plusargs("TEST=%s", name)) name = "gate_unit_regs";
    void'($value$plusargs("TRACE_PORT=%d", trace_port));
    void'($value$plusargs("TRACE_GATE=%d", trace_gate));
    void'($value$plusargs("TRACE_FROM=%d", trace_from));
    void'($value$plusargs("TRACE_TO=%d", trace_to));
    repeat (5) @(negedge clk);
    for (int p = 0; p < NUM_PORTS; p++) model[p].core_reset(cycle);
    rst_n = 1'b1;
    modelling = 1;
    begin
      automatic longint limit = cycle + 4 * INIT_CYCLES;
      while (!init_done && cycle < limit) @(negedge clk);
      if (!init_done) fail("init_done", "init_done_o low 4096 cycles after reset");
    end

    case (name)
      "gate_unit_regs": test_regs();
      "gate_unit_run": test_run();
      "gate_unit_cut": test_cut();
      "gate_unit_change_future": test_change_future();
      "gate_unit_change_past": test_change_past();
      "gate_unit_change_refused": test_change_refused();
      "gate_unit_step_back": test_step_back();
      "gate_unit_step_forward": test_step_forward();
      "gate_unit_hold": test_hold();
      "gate_unit_relief": test_relief();
      "gate_unit_rate": test_rate();
      "gate_unit_overruns": test_overruns();
      "gate_unit_all_ports": test_all_ports();
      "gate_unit_reset": test_reset();
      "gate_unit_change_cancel": test_change_cancel();
      "gate_unit_hold_disable": test_hold_disable();
      default: fail("test", $sformatf("unknown test %s", name));
    endcase
    wait_cycles(2 * EVENT_WINDOW + 8);
    check_events();

    $display("%s: %0d cycles, %0d accesses, %0d failures", name, cycle, accesses_done, errors);
    foreach (printed[key]) $display("failures of kind %s: %0d", key, printed[key]);
    $display("coverage: accesses %0.1f %%, changes %0.1f %%, steps %0.1f %%, hold %0.1f %%, lists %0.1f %%",
             cov_access.get_coverage(), cov_change.get_coverage(), cov_step.get_coverage(),
             cov_hold.get_coverage(), cov_list.get_coverage());
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d failures", errors);
    $finish;
  end

endmodule
