`include "lub_assert.svh"

module lub_adm_copies
  import lub_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // configuration
    input  lub_copy_cfg_t  [   NUM_RU-1:0]                copy_cfg_i,
    input  lub_pp_cfg_t    [NUM_DL_PP-1:0]                pp_cfg_i,
    input  logic           [   NUM_DU-1:0]                port_on_i,
    // copies decided by the downlink pipeline
    input  lub_copy_ev_t                                  copy_i,
    // descriptors freed by the queue manager, one per port and cycle
    input  logic           [   NUM_RU-1:0]                rel_valid_i,
    input  lub_copy_t      [   NUM_RU-1:0]                rel_i,
    // room for one more copy of each kind
    output lub_copy_room_t                                room_o,
    output lub_copies_t                                   status_o,
    output logic           [   NUM_DU-1:0][NUM_PRIOS-1:0] xoff_o
);

  localparam int unsigned DL_PP_W = $clog2(NUM_DL_PP);
  localparam int unsigned SUM_W = $clog2(NUM_RU + 1);

  typedef logic [COPY_W-1:0] copies_t;
  typedef logic [PP_COPY_W-1:0] pp_copies_t;

  function automatic logic [DL_PP_W-1:0] dl_pp(lub_port_t in_port, logic [PRIO_W-1:0] cls);
    return DL_PP_W'({in_port - lub_port_t'(NUM_RU), cls});
  endfunction

  function automatic logic [SUM_W-1:0] ones(logic [NUM_RU-1:0] mask);
    logic [SUM_W-1:0] total;
    total = '0;
    for (int m = 0; m < int'(NUM_RU); m++) begin
      total += SUM_W'(mask[m]);
    end
    return total;
  endfunction

  // releases, registered before they reach the counts
  logic      [NUM_RU-1:0] rel_valid_q;
  lub_copy_t [NUM_RU-1:0] rel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q <= '0;
      rel_q       <= '0;
    end else begin
      rel_valid_q <= rel_valid_i;
      rel_q       <= rel_i;
    end
  end

  // counts per RU port
  copies_t [NUM_RU-1:0] used_q;
  copies_t [NUM_RU-1:0] resv_q;
  copies_t [NUM_RU-1:0] headroom_q;
  copies_t [NUM_RU-1:0] lossy_q;
  copies_t [NUM_RU-1:0] outside_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q     <= '0;
      resv_q     <= '0;
      headroom_q <= '0;
      lossy_q    <= '0;
      outside_q  <= '0;
    end else begin
      for (int p = 0; p < int'(NUM_RU); p++) begin
        logic take;
        logic ret;
        logic rel;
        take = copy_i.take && copy_i.take_members[p];
        ret  = copy_i.ret && copy_i.ret_members[p];
        rel  = rel_valid_q[p];

        used_q[p] <= used_q[p] + copies_t'(take) - copies_t'(ret) - copies_t'(rel);
        resv_q[p] <= resv_q[p]
            + copies_t'(take && copy_i.chg.lossless && !copy_i.take_headroom[p])
            - copies_t'(ret && copy_i.chg.lossless && !copy_i.ret_headroom[p])
            - copies_t'(rel && rel_q[p].lossless && !rel_q[p].headroom);
        headroom_q[p] <= headroom_q[p] + copies_t'(take && copy_i.take_headroom[p])
            - copies_t'(ret && copy_i.ret_headroom[p]) - copies_t'(rel && rel_q[p].headroom);
        lossy_q[p] <= lossy_q[p] + copies_t'(take && !copy_i.chg.lossless)
            - copies_t'(ret && !copy_i.chg.lossless) - copies_t'(rel && !rel_q[p].lossless);
        outside_q[p] <= outside_q[p] + copies_t'(take && !copy_i.take_headroom[p])
            - copies_t'(ret && !copy_i.ret_headroom[p]) - copies_t'(rel && !rel_q[p].headroom);
      end
    end
  end

  // descriptors left to copies outside copy headroom, registered off the decision path
  copies_t [NUM_RU-1:0] outside_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outside_limit_q <= '0;
    end else begin
      for (int p = 0; p < int'(NUM_RU); p++) begin
        outside_limit_q[p] <= '0;
        if (copy_cfg_i[p].headroom < copies_t'(COPY_DESCS)) begin
          outside_limit_q[p] <= copies_t'(COPY_DESCS) - copy_cfg_i[p].headroom;
        end
      end
    end
  end

  // Every copy needs a free descriptor, and a copy outside copy headroom must also leave one for
  // each copy that the headroom can still take. Held copies plus unused headroom below 1,024 is
  // the same as copies outside headroom plus COPY_HEADROOM below 1,024 with a free descriptor.
  always_comb begin
    for (int p = 0; p < int'(NUM_RU); p++) begin
      logic free;
      logic spare;
      free = used_q[p] < copies_t'(COPY_DESCS);
      spare = outside_q[p] < outside_limit_q[p];
      room_o.resv[p] = free && spare && (resv_q[p] < copy_cfg_i[p].resv);
      room_o.headroom[p] = free && (headroom_q[p] < copy_cfg_i[p].headroom);
      room_o.lossy[p] = free && spare && (lossy_q[p] < copy_cfg_i[p].lossy);
    end
  end

  // lossless copies per DU port-priority
  pp_copies_t [NUM_DL_PP-1:0] pp_copies_q;
  pp_copies_t [NUM_DL_PP-1:0] pp_headroom_q;
  logic [DL_PP_W-1:0] chg_pp;
  logic [SUM_W-1:0] take_copies;
  logic [SUM_W-1:0] take_headroom;
  logic [SUM_W-1:0] ret_copies;
  logic [SUM_W-1:0] ret_headroom;

  assign chg_pp = dl_pp(copy_i.chg.in_port, copy_i.chg.cls);
  assign take_copies = (copy_i.take && copy_i.chg.lossless) ? ones(copy_i.take_members) : '0;
  assign take_headroom = copy_i.take ? ones(copy_i.take_headroom) : '0;
  assign ret_copies = (copy_i.ret && copy_i.chg.lossless) ? ones(copy_i.ret_members) : '0;
  assign ret_headroom = copy_i.ret ? ones(copy_i.ret_headroom) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pp_copies_q   <= '0;
      pp_headroom_q <= '0;
    end else begin
      for (int i = 0; i < int'(NUM_DL_PP); i++) begin
        logic [SUM_W-1:0] rel_copies;
        logic [SUM_W-1:0] rel_headroom;
        pp_copies_t copies_in;
        pp_copies_t copies_out;
        pp_copies_t headroom_in;
        pp_copies_t headroom_out;
        rel_copies   = '0;
        rel_headroom = '0;
        for (int p = 0; p < int'(NUM_RU); p++) begin
          if (rel_valid_q[p] && (dl_pp(rel_q[p].in_port, rel_q[p].cls) == DL_PP_W'(i))) begin
            rel_copies += SUM_W'(rel_q[p].lossless);
            rel_headroom += SUM_W'(rel_q[p].headroom);
          end
        end
        copies_in = '0;
        copies_out = pp_copies_t'(rel_copies);
        headroom_in = '0;
        headroom_out = pp_copies_t'(rel_headroom);
        if (chg_pp == DL_PP_W'(i)) begin
          copies_in   = pp_copies_t'(take_copies);
          headroom_in = pp_copies_t'(take_headroom);
          copies_out += pp_copies_t'(ret_copies);
          headroom_out += pp_copies_t'(ret_headroom);
        end
        pp_copies_q[i]   <= pp_copies_q[i] + copies_in - copies_out;
        pp_headroom_q[i] <= pp_headroom_q[i] + headroom_in - headroom_out;
      end
    end
  end

  // copy state of each DU port-priority
  logic [NUM_DU-1:0][NUM_PRIOS-1:0] xoff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xoff_q <= '0;
    end else begin
      for (int d = 0; d < int'(NUM_DU); d++) begin
        for (int c = 0; c < int'(NUM_PRIOS); c++) begin
          logic raise;
          logic clear;
          int unsigned i;
          i = d * NUM_PRIOS + c;
          raise = (pp_headroom_q[i] != '0) || (32'(pp_copies_q[i]) >= 32'(pp_cfg_i[i].xoff));
          clear = (pp_headroom_q[i] == '0) && (32'(pp_copies_q[i]) < 32'(pp_cfg_i[i].xon));
          xoff_q[d][c] <= port_on_i[d] && (xoff_q[d][c] ? !clear : raise);
        end
      end
    end
  end

  always_comb begin
    status_o.used        = used_q;
    status_o.headroom    = headroom_q;
    status_o.lossy       = lossy_q;
    status_o.pp_copies   = pp_copies_q;
    status_o.pp_headroom = pp_headroom_q;
    status_o.refused     = copy_i.refused;
  end

  assign xoff_o = xoff_q;

  `LUB_ASSERT(
      TakeWithRoom,
      copy_i.take |-> ((copy_i.take_members & ~room_o.resv & ~room_o.headroom & ~room_o.lossy) == '0))
  `LUB_ASSERT(TakeFromDownlink, copy_i.take || copy_i.ret |-> port_is_du(copy_i.chg.in_port))
  for (genvar p = 0; p < NUM_RU; p++) begin : g_port_check
    `LUB_ASSERT(ReleaseFromDownlink, rel_valid_i[p] |-> port_is_du(rel_i[p].in_port))
    `LUB_ASSERT(UsedIsSum, 32'(used_q[p]) == 32'(resv_q[p]) + 32'(headroom_q[p]) + 32'(lossy_q[p]))
    `LUB_ASSERT(OutsideIsSum, 32'(outside_q[p]) == 32'(resv_q[p]) + 32'(lossy_q[p]))
    `LUB_ASSERT(UsedWithinSlots, 32'(used_q[p]) <= COPY_DESCS)
  end
  for (genvar i = 0; i < NUM_DL_PP; i++) begin : g_pp_check
    `LUB_ASSERT(HeadroomWithinCopies, pp_headroom_q[i] <= pp_copies_q[i])
  end

endmodule
