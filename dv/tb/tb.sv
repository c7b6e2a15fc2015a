`timescale 1ns / 1ps

module tb #(
    parameter bit MCAST_EN  = 1'b1,
    parameter bit SHAPER_EN = 1'b1,
    parameter bit HIST_EN   = 1'b1,
    parameter bit PREEMPT_EN = 1'b1,
    parameter bit GATE_EN = 1'b1
);
  import lub_model_pkg::*;
  import lub_tb_pkg::*;

  localparam int RuBytes = 8;
  localparam int DuBytes = 64;

  logic clk;
  logic pclk;

  initial begin
    clk  = 1'b0;
    pclk = 1'b0;
  end

  always #1.25 clk = ~clk;
  always begin
    if (apb.slow_clock) #5 pclk = ~pclk;
    else #3.5 pclk = ~pclk;
  end

  always @(negedge clk) cycle_count <= cycle_count + 1;

  // Time of day of the bench's model clock, a function of the cycle count rather than a process
  // of its own, which would change the random streams of the registered seeds.
  assign ctrl.tod = bench_tod_at(cycle_count);

  lub_ctrl_if ctrl (.clk(clk));
  lub_apb_if apb (.pclk(pclk));
  lub_port_if port[NumPorts] (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );

  // top-level buses
  logic [NumRu-1:0][8*RuBytes-1:0] ru_s_tdata;
  logic [NumRu-1:0][RuBytes-1:0] ru_s_tkeep;
  logic [NumRu-1:0] ru_s_tlast;
  logic [NumRu-1:0] ru_s_tuser;
  logic [NumRu-1:0] ru_s_tvalid;
  logic [NumRu-1:0] ru_s_tready;
  logic [NumRu-1:0][8*RuBytes-1:0] ru_m_tdata;
  logic [NumRu-1:0][RuBytes-1:0] ru_m_tkeep;
  logic [NumRu-1:0] ru_m_tlast;
  logic [NumRu-1:0][15:0] ru_m_tuser;
  logic [NumRu-1:0] ru_m_tvalid;
  logic [NumRu-1:0] ru_m_tready;
  logic [NumRu-1:0][8*RuBytes-1:0] ru_pm_tdata;
  logic [NumRu-1:0][RuBytes-1:0] ru_pm_tkeep;
  logic [NumRu-1:0] ru_pm_tlast;
  logic [NumRu-1:0][15:0] ru_pm_tuser;
  logic [NumRu-1:0] ru_pm_tvalid;
  logic [NumRu-1:0] ru_pm_tready;
  logic [NumRu-1:0][7:0] ru_pause;
  logic [NumRu-1:0][7:0] ru_xoff;
  logic [1:0][8*DuBytes-1:0] du_s_tdata;
  logic [1:0][DuBytes-1:0] du_s_tkeep;
  logic [1:0] du_s_tlast;
  logic [1:0] du_s_tuser;
  logic [1:0] du_s_tvalid;
  logic [1:0] du_s_tready;
  logic [1:0][8*DuBytes-1:0] du_m_tdata;
  logic [1:0][DuBytes-1:0] du_m_tkeep;
  logic [1:0] du_m_tlast;
  logic [1:0][15:0] du_m_tuser;
  logic [1:0] du_m_tvalid;
  logic [1:0] du_m_tready;
  logic [1:0][8*DuBytes-1:0] du_pm_tdata;
  logic [1:0][DuBytes-1:0] du_pm_tkeep;
  logic [1:0] du_pm_tlast;
  logic [1:0][15:0] du_pm_tuser;
  logic [1:0] du_pm_tvalid;
  logic [1:0] du_pm_tready;
  logic [1:0][7:0] du_pause;
  logic [1:0][7:0] du_xoff;
  logic [NumRu-1:0] ru_hold;
  logic [1:0] du_hold;

  for (genvar p = 0; p < NumRu; p++) begin : g_ru
    assign ru_s_tdata[p] = port[p].s_tdata[8*RuBytes-1:0];
    assign ru_s_tkeep[p] = port[p].s_tkeep[RuBytes-1:0];
    assign ru_s_tlast[p] = port[p].s_tlast;
    assign ru_s_tuser[p] = port[p].s_tuser;
    assign ru_s_tvalid[p] = port[p].s_tvalid;
    assign port[p].s_tready = ru_s_tready[p];
    assign port[p].m_tdata = {{(8 * (DuBytes - RuBytes)) {1'b0}}, ru_m_tdata[p]};
    assign port[p].m_tkeep = {{(DuBytes - RuBytes) {1'b0}}, ru_m_tkeep[p]};
    assign port[p].m_tlast = ru_m_tlast[p];
    assign port[p].m_tuser = ru_m_tuser[p];
    assign port[p].m_tvalid = ru_m_tvalid[p];
    assign ru_m_tready[p] = port[p].m_tready;
    assign port[p].pm_tdata = {{(8 * (DuBytes - RuBytes)) {1'b0}}, ru_pm_tdata[p]};
    assign port[p].pm_tkeep = {{(DuBytes - RuBytes) {1'b0}}, ru_pm_tkeep[p]};
    assign port[p].pm_tlast = ru_pm_tlast[p];
    assign port[p].pm_tuser = ru_pm_tuser[p];
    assign port[p].pm_tvalid = ru_pm_tvalid[p];
    assign ru_pm_tready[p] = port[p].pm_tready;
    assign ru_pause[p] = port[p].pause;
    assign port[p].xoff = ru_xoff[p];
    assign port[p].hold = ru_hold[p];
  end

  for (genvar d = 0; d < 2; d++) begin : g_du
    assign du_s_tdata[d] = port[NumRu+d].s_tdata;
    assign du_s_tkeep[d] = port[NumRu+d].s_tkeep;
    assign du_s_tlast[d] = port[NumRu+d].s_tlast;
    assign du_s_tuser[d] = port[NumRu+d].s_tuser;
    assign du_s_tvalid[d] = port[NumRu+d].s_tvalid;
    assign port[NumRu+d].s_tready = du_s_tready[d];
    assign port[NumRu+d].m_tdata = du_m_tdata[d];
    assign port[NumRu+d].m_tkeep = du_m_tkeep[d];
    assign port[NumRu+d].m_tlast = du_m_tlast[d];
    assign port[NumRu+d].m_tuser = du_m_tuser[d];
    assign port[NumRu+d].m_tvalid = du_m_tvalid[d];
    assign du_m_tready[d] = port[NumRu+d].m_tready;
    assign port[NumRu+d].pm_tdata = du_pm_tdata[d];
    assign port[NumRu+d].pm_tkeep = du_pm_tkeep[d];
    assign port[NumRu+d].pm_tlast = du_pm_tlast[d];
    assign port[NumRu+d].pm_tuser = du_pm_tuser[d];
    assign port[NumRu+d].pm_tvalid = du_pm_tvalid[d];
    assign du_pm_tready[d] = port[NumRu+d].pm_tready;
    assign du_pause[d] = port[NumRu+d].pause;
    assign port[NumRu+d].xoff = du_xoff[d];
    assign port[NumRu+d].hold = du_hold[d];
  end

  // the netlist has no parameters, and its build is the default one
`ifdef LUB_NETLIST
  lub_top dut (
`else
  lub_top #(
      .MCAST_EN (MCAST_EN),
      .SHAPER_EN(SHAPER_EN),
      .HIST_EN  (HIST_EN),
      .PREEMPT_EN(PREEMPT_EN),
      .GATE_EN  (GATE_EN)
  ) dut (
`endif
      .clk_i        (clk),
      .rst_ni       (ctrl.rst_n),
      .tod_i        (ctrl.tod),
      .ru_s_tdata_i (ru_s_tdata),
      .ru_s_tkeep_i (ru_s_tkeep),
      .ru_s_tlast_i (ru_s_tlast),
      .ru_s_tuser_i (ru_s_tuser),
      .ru_s_tvalid_i(ru_s_tvalid),
      .ru_s_tready_o(ru_s_tready),
      .ru_m_tdata_o (ru_m_tdata),
      .ru_m_tkeep_o (ru_m_tkeep),
      .ru_m_tlast_o (ru_m_tlast),
      .ru_m_tuser_o (ru_m_tuser),
      .ru_m_tvalid_o(ru_m_tvalid),
      .ru_m_tready_i(ru_m_tready),
      .ru_pm_tdata_o (ru_pm_tdata),
      .ru_pm_tkeep_o (ru_pm_tkeep),
      .ru_pm_tlast_o (ru_pm_tlast),
      .ru_pm_tuser_o (ru_pm_tuser),
      .ru_pm_tvalid_o(ru_pm_tvalid),
      .ru_pm_tready_i(ru_pm_tready),
      .ru_pause_i   (ru_pause),
      .ru_xoff_o    (ru_xoff),
      .ru_hold_o    (ru_hold),
      .du_s_tdata_i (du_s_tdata),
      .du_s_tkeep_i (du_s_tkeep),
      .du_s_tlast_i (du_s_tlast),
      .du_s_tuser_i (du_s_tuser),
      .du_s_tvalid_i(du_s_tvalid),
      .du_s_tready_o(du_s_tready),
      .du_m_tdata_o (du_m_tdata),
      .du_m_tkeep_o (du_m_tkeep),
      .du_m_tlast_o (du_m_tlast),
      .du_m_tuser_o (du_m_tuser),
      .du_m_tvalid_o(du_m_tvalid),
      .du_m_tready_i(du_m_tready),
      .du_pm_tdata_o (du_pm_tdata),
      .du_pm_tkeep_o (du_pm_tkeep),
      .du_pm_tlast_o (du_pm_tlast),
      .du_pm_tuser_o (du_pm_tuser),
      .du_pm_tvalid_o(du_pm_tvalid),
      .du_pm_tready_i(du_pm_tready),
      .du_pause_i   (du_pause),
      .du_xoff_o    (du_xoff),
      .du_hold_o    (du_hold),
      .pclk_i       (pclk),
      .presetn_i    (apb.presetn),
      .psel_i       (apb.psel),
      .penable_i    (apb.penable),
      .pwrite_i     (apb.pwrite),
      .paddr_i      (apb.paddr),
      .pwdata_i     (apb.pwdata),
      .pstrb_i      (apb.pstrb),
      .pprot_i      (apb.pprot),
      .pready_o     (apb.pready),
      .prdata_o     (apb.prdata),
      .pslverr_o    (apb.pslverr),
      .irq_o        (apb.irq)
  );

  // port rules seen from outside
  for (genvar p = 0; p < NumPorts; p++) begin : g_check
    ingress_closed_in_reset_a :
    assert property (@(posedge clk) disable iff (cycle_count < 4) !ctrl.rst_n |-> !port[p].s_tready)
    else fail($sformatf("port %0d ingress ready in core reset", p));

    egress_held_a :
    assert property (@(posedge clk) disable iff (!ctrl.rst_n)
        port[p].m_tvalid && !port[p].m_tready |=> port[p].m_tvalid && $stable(
        port[p].m_tdata
    ) && $stable(
        port[p].m_tkeep
    ) && $stable(
        port[p].m_tlast
    ))
    else fail($sformatf("port %0d egress beat changed before it was taken", p));

    preempt_held_a :
    assert property (@(posedge clk) disable iff (!ctrl.rst_n)
        port[p].pm_tvalid && !port[p].pm_tready |=> port[p].pm_tvalid && $stable(
        port[p].pm_tdata
    ) && $stable(
        port[p].pm_tkeep
    ) && $stable(
        port[p].pm_tlast
    ))
    else fail($sformatf("port %0d preemptable beat changed before it was taken", p));

    preempt_known_a :
    assert property (@(posedge clk) disable iff (!ctrl.rst_n) !$isunknown(port[p].pm_tvalid))
    else fail($sformatf("port %0d preemptable tvalid unknown", p));

    preempt_idle_a :
    assert property (@(posedge clk) disable iff (!ctrl.rst_n) !PREEMPT_EN |-> !port[p].pm_tvalid)
    else fail($sformatf("port %0d preemptable tvalid high in a build without preemption", p));

    egress_known_a :
    assert property (@(posedge clk) disable iff (!ctrl.rst_n) !$isunknown(port[p].m_tvalid))
    else fail($sformatf("port %0d egress tvalid unknown", p));

    hold_known_a :
    assert property (@(posedge clk) disable iff (!ctrl.rst_n) !$isunknown(port[p].hold))
    else fail($sformatf("port %0d hold unknown", p));

    hold_low_a :
    assert property (@(posedge clk) disable iff (!ctrl.rst_n) !(GATE_EN && PREEMPT_EN) |-> !port[p].hold)
    else fail($sformatf("port %0d hold high in a build without gates or preemption", p));

    xoff_known_a :
    assert property (@(posedge clk) disable iff (!ctrl.rst_n) !$isunknown(port[p].xoff))
    else fail($sformatf("port %0d xoff unknown", p));
  end

  apb_held_a :
  assert property (@(posedge pclk) disable iff (!apb.presetn) apb.psel && apb.penable |-> !$isunknown(
      apb.pready
  ))
  else fail("PREADY unknown in an access");

`ifdef LUB_NETLIST
  // control outputs known once reset and initialization are over, for a start from unknown state
  localparam int NumControls = 15;

  logic [NumControls-1:0] control_unknown;
  bit [NumControls-1:0] control_reported;
  longint control_cycles;
  string control_names[NumControls] = '{
      "RU ingress tready",
      "RU egress tvalid",
      "RU egress tlast",
      "RU XOFF",
      "RU preemptable tvalid",
      "RU preemptable tlast",
      "DU ingress tready",
      "DU egress tvalid",
      "DU egress tlast",
      "DU XOFF",
      "DU preemptable tvalid",
      "DU preemptable tlast",
      "PREADY",
      "PSLVERR",
      "interrupt"
  };

  assign control_unknown[0] = $isunknown(ru_s_tready);
  assign control_unknown[1] = $isunknown(ru_m_tvalid);
  assign control_unknown[2] = $isunknown(ru_m_tlast);
  assign control_unknown[3] = $isunknown(ru_xoff);
  assign control_unknown[4] = $isunknown(ru_pm_tvalid);
  assign control_unknown[5] = $isunknown(ru_pm_tlast);
  assign control_unknown[6] = $isunknown(du_s_tready);
  assign control_unknown[7] = $isunknown(du_m_tvalid);
  assign control_unknown[8] = $isunknown(du_m_tlast);
  assign control_unknown[9] = $isunknown(du_xoff);
  assign control_unknown[10] = $isunknown(du_pm_tvalid);
  assign control_unknown[11] = $isunknown(du_pm_tlast);
  assign control_unknown[12] = $isunknown(apb.pready);
  assign control_unknown[13] = $isunknown(apb.pslverr);
  assign control_unknown[14] = $isunknown(apb.irq);

  // outputs of registers read unknown before the first reset edge, which shows the start from X
  initial begin
    #0.25;
    $display("control outputs unknown before reset: %0d of %0d", $countones(control_unknown),
             NumControls);
  end

  // each output is reported at its first unknown cycle only
  always @(posedge clk) begin
    if (ctrl.rst_n === 1'b1 && apb.presetn === 1'b1 && ctrl.init_done) begin
      control_cycles++;
      for (int c = 0; c < NumControls; c++) begin
        if (control_unknown[c] && !control_reported[c]) begin
          fail($sformatf("%s unknown after reset and initialization", control_names[c]));
          control_reported[c] = 1'b1;
        end
      end
    end
  end

  final begin
    $display("control outputs checked on %0d cycles, %0d of %0d unknown at some cycle",
             control_cycles, $countones(control_reported), NumControls);
    if (control_cycles == 0) $error("control outputs never checked");
  end
`endif

  lub_env  env;
  lub_test test;
  string   name;

  initial begin
    if (!$value$plusargs("TEST=%s", name)) name = "smoke_ul";
    env = new(MCAST_EN, SHAPER_EN, HIST_EN, PREEMPT_EN, GATE_EN);
    env.test_name = name;
    env.ctrl_vif = ctrl;
    env.apb_vif = apb;
    env.port_vif[0] = port[0];
    env.port_vif[1] = port[1];
    env.port_vif[2] = port[2];
    env.port_vif[3] = port[3];
    env.port_vif[4] = port[4];
    env.port_vif[5] = port[5];
    env.port_vif[6] = port[6];
    env.port_vif[7] = port[7];
    env.port_vif[8] = port[8];
    env.port_vif[9] = port[9];
    env.build();
    test = make_test(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    $display("running %s, multicast %0d shaper %0d histogram %0d preemption %0d gates %0d", name,
             MCAST_EN, SHAPER_EN, HIST_EN, PREEMPT_EN, GATE_EN);
    if (env.mix > 0) $display("frame mix %0d", env.mix);
    test.run();
  end
endmodule
