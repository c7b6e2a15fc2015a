package adm_tb_pkg;
  import lub_pkg::*;

  // one frame as classification hands it over
  class adm_frame;
    int port;
    int cells;
    int bank;
    lub_rx_status_e status;
    lub_cls_res_t res;
    int sent;

    function new(int port, int cells, lub_dest_t dest, int bank, lub_rx_status_e status);
      this.port = port;
      this.cells = cells;
      this.bank = bank;
      this.status = status;
      this.res.dest = dest;
      this.res.flow_hit = 1'($urandom_range(1));
      this.sent = 0;
    endfunction

    function lub_cell_t next_cell();
      lub_cell_t item;
      item.hdr = '0;
      item.hdr.port = PORT_W'(port);
      item.hdr.first = sent == 0;
      item.hdr.last = sent == cells - 1;
      item.hdr.bytes = item.hdr.last ? 8'($urandom_range(CELL_BYTES, 1)) : 8'(CELL_BYTES);
      item.hdr.epoch = {15'($urandom()), 1'(bank)};
      item.hdr.vlan = 1'($urandom_range(1));
      item.hdr.pcp = res.dest.cls;
      item.hdr.flow_valid = 1'b1;
      item.hdr.flow_id = 16'($urandom());
      item.hdr.status = item.hdr.last ? status : RX_OK;
      item.hdr.frame_len = item.hdr.last ? FRAME_LEN_W'(cells * CELL_BYTES) : '0;
      item.hdr.ts = $urandom();
      for (int w = 0; w < CELL_W / 32; w++) begin
        item.data[w*32+:32] = $urandom();
      end
      sent++;
      return item;
    endfunction
  endclass

  // what the unit must report for one cell
  class adm_expect;
    lub_cell_ev_t ev;
    logic [CELL_W-1:0] data;
    bit lossless_drop;
  endclass

  // accounting written from the admission rules, independent of the design
  class adm_model;
    // configuration
    logic [NUM_PRIOS-1:0] lossless;
    int alpha[NUM_QUEUES];
    bit port_enable[2][NUM_PORTS];
    int epoch_bank;
    bit queue_enable[NUM_QUEUES];
    logic [NUM_RU-1:0] mc_groups[2][NUM_MC_GROUPS];
    int xoff_level[NUM_PP];
    int xon_level[NUM_PP];
    int copy_resv[NUM_RU];
    int copy_headroom[NUM_RU];
    int copy_lossy[NUM_RU];

    // partition targets
    int queue_min[NUM_QUEUES];
    int queue_pool[NUM_QUEUES];
    int resv[NUM_RGROUPS];
    int resv_pool[NUM_RGROUPS];
    int headroom[NUM_PP];
    int pool_size[NUM_POOLS];

    // counts
    int qmin_used[NUM_QUEUES];
    int shared_used[NUM_QUEUES];
    int queue_cells[NUM_QUEUES];
    int resv_used[NUM_RGROUPS];
    int pool_shared[NUM_POOLS];
    // pool holding the cells of each minimum and reservation, kept until they are all back
    int qmin_held_pool[NUM_QUEUES];
    int resv_held_pool[NUM_RGROUPS];
    int pp_cells[NUM_PP];
    int pp_headroom[NUM_PP];
    int headroom_used;
    int charged;
    int mc_cells;
    bit cell_xoff[NUM_PP];
    bit copy_xoff[NUM_PP];
    bit xoff[NUM_PP];

    // copies per RU port and lossless copies per DU port-priority
    int copy_resv_used[NUM_RU];
    int copy_headroom_used[NUM_RU];
    int copy_lossy_used[NUM_RU];
    int pp_copies[NUM_PP];
    int pp_copy_headroom[NUM_PP];
    int copy_refused[NUM_RU];
    int copy_refusal_events;
    int refused_without_xoff;

    // frame state per ingress port
    lub_acct_t frame_acct[NUM_PORTS];
    logic [NUM_RU-1:0] frame_members[NUM_PORTS];
    lub_drop_e frame_drop[NUM_PORTS];
    bit out_of_budget[NUM_PORTS];
    int frame_written[NUM_PORTS];
    logic [NUM_RU-1:0] frame_copies[NUM_PORTS];
    logic [NUM_RU-1:0] frame_copy_headroom[NUM_PORTS];
    bit frame_copies_taken[NUM_PORTS];

    // outcomes seen
    int budget_drops;
    int partial_drops;
    int lossless_drops;

    function new();
      lub_partition_t part;
      part = partition_reset();
      load(part);
      for (int p = 0; p < int'(NUM_RU); p++) begin
        copy_resv[p] = int'(COPY_RESV_RESET);
        copy_headroom[p] = int'(COPY_HEADROOM_RESET);
        copy_lossy[p] = int'(COPY_LOSSY_RESET);
      end
    endfunction

    function int copies_used(int p);
      return copy_resv_used[p] + copy_headroom_used[p] + copy_lossy_used[p];
    endfunction

    // copy decisions of one member, in the order of the specification
    function void decide_copy(int p, bit lossless, output bit accept, output bit headroom);
      bit spare;
      accept   = 0;
      headroom = 0;
      if (copies_used(p) >= int'(COPY_DESCS)) return;
      spare = copy_resv_used[p] + copy_lossy_used[p] + copy_headroom[p] < int'(COPY_DESCS);
      if (lossless) begin
        if (spare && copy_resv_used[p] < copy_resv[p]) begin
          accept = 1;
        end else if (copy_headroom_used[p] < copy_headroom[p]) begin
          accept   = 1;
          headroom = 1;
        end
      end else begin
        accept = spare && copy_lossy_used[p] < copy_lossy[p];
      end
    endfunction

    function void count_copy(int p, lub_copy_t chg, int step);
      int pp;
      pp = int'(chg.in_port) * NUM_PRIOS + int'(chg.cls);
      if (chg.headroom) begin
        copy_headroom_used[p] += step;
        pp_copy_headroom[pp] += step;
      end else if (chg.lossless) begin
        copy_resv_used[p] += step;
      end else begin
        copy_lossy_used[p] += step;
      end
      if (chg.lossless) begin
        pp_copies[pp] += step;
      end
      update_xoff();
    endfunction

    function lub_copy_t copy_charge(int port, int p);
      lub_copy_t chg;
      chg.headroom = frame_copy_headroom[port][p];
      chg.lossless = frame_acct[port].lossless;
      chg.in_port = frame_acct[port].in_port;
      chg.cls = frame_acct[port].cls;
      return chg;
    endfunction

    function void frame_copies_count(int port, int step);
      for (int p = 0; p < int'(NUM_RU); p++) begin
        if (frame_copies[port][p]) begin
          count_copy(p, copy_charge(port, p), step);
        end
      end
    endfunction

    function void load(lub_partition_t part);
      for (int q = 0; q < int'(NUM_QUEUES); q++) begin
        queue_min[q]  = int'(part.queue_min[q]);
        queue_pool[q] = int'(part.queue_pool[q]);
      end
      for (int g = 0; g < int'(NUM_RGROUPS); g++) begin
        resv[g] = int'(part.resv[g]);
        resv_pool[g] = int'(part.resv_pool[g]);
      end
      for (int p = 0; p < int'(NUM_PP); p++) begin
        headroom[p] = int'(part.headroom[p]);
      end
      for (int k = 0; k < int'(NUM_POOLS); k++) begin
        pool_size[k] = int'(part.pool_size[k]);
      end
    endfunction

    // a shrunk carve stays while cells still hold it
    function int free_shared(int pool);
      int free;
      free = pool_size[pool] - pool_shared[pool];
      for (int q = 0; q < int'(NUM_QUEUES); q++) begin
        if (queue_pool[q] == pool) begin
          free -= (qmin_used[q] > queue_min[q]) ? qmin_used[q] : queue_min[q];
        end
      end
      for (int g = 0; g < int'(NUM_RGROUPS); g++) begin
        if (resv_pool[g] == pool) begin
          free -= (resv_used[g] > resv[g]) ? resv_used[g] : resv[g];
        end
      end
      return free;
    endfunction

    function lub_budget_e choose(lub_acct_t acct);
      int q;
      int pp;
      int free;
      int code;
      q = int'(acct.queue);
      pp = int'(acct.in_port) * NUM_PRIOS + int'(acct.cls);
      free = free_shared(int'(acct.pool));
      code = (alpha[q] > 9) ? 9 : alpha[q];
      if (qmin_used[q] < queue_min[q]) begin
        return BUDGET_QMIN;
      end
      if (acct.lossless && (resv_used[acct.rgroup] < resv[acct.rgroup])) begin
        return BUDGET_RESV;
      end
      if (!acct.lossless && (free > 0) && (shared_used[q] < ((free << code) >> 6))) begin
        return BUDGET_SHARED;
      end
      if (acct.lossless && (pp_headroom[pp] < headroom[pp])) begin
        return BUDGET_HEADROOM;
      end
      return BUDGET_NONE;
    endfunction

    function void count(lub_charge_t charge, int step);
      int q;
      int pp;
      q  = int'(charge.acct.queue);
      pp = int'(charge.acct.in_port) * NUM_PRIOS + int'(charge.acct.cls);
      if (charge.acct.mcast) begin
        mc_cells += step;
      end else begin
        queue_cells[q] += step;
      end
      charged += step;
      unique case (charge.budget)
        BUDGET_QMIN: begin
          if (qmin_used[q] == 0) begin
            qmin_held_pool[q] = queue_pool[q];
          end
          qmin_used[q] += step;
        end
        BUDGET_RESV: begin
          if (resv_used[charge.acct.rgroup] == 0) begin
            resv_held_pool[charge.acct.rgroup] = resv_pool[charge.acct.rgroup];
          end
          resv_used[charge.acct.rgroup] += step;
        end
        BUDGET_SHARED: begin
          shared_used[q] += step;
          pool_shared[charge.acct.pool] += step;
        end
        BUDGET_HEADROOM: begin
          pp_headroom[pp] += step;
          headroom_used += step;
        end
        default: $error("model: charge without budget");
      endcase
      if (charge.acct.lossless) begin
        pp_cells[pp] += step;
      end
      update_xoff();
    endfunction

    // cells of one budget kind charged to a pool
    function int pool_part(int pool, lub_budget_e budget);
      int used;
      used = 0;
      if (budget == BUDGET_SHARED) begin
        used = pool_shared[pool];
      end
      for (int q = 0; q < int'(NUM_QUEUES); q++) begin
        if (budget == BUDGET_QMIN && qmin_held_pool[q] == pool) begin
          used += qmin_used[q];
        end
      end
      for (int g = 0; g < int'(NUM_RGROUPS); g++) begin
        if (budget == BUDGET_RESV && resv_held_pool[g] == pool) begin
          used += resv_used[g];
        end
      end
      return used;
    endfunction

    // minimums, reservations and shared space, headroom apart
    function int pool_used(int pool);
      return pool_part(pool, BUDGET_QMIN) + pool_part(pool, BUDGET_RESV) +
          pool_part(pool, BUDGET_SHARED);
    endfunction

    function void update_xoff();
      for (int pp = 0; pp < int'(NUM_PP); pp++) begin
        int port;
        int cls;
        bit raise;
        bit clear;
        port  = pp / NUM_PRIOS;
        cls   = pp % NUM_PRIOS;
        raise = (pp_headroom[pp] > 0) || (lossless[cls] && (pp_cells[pp] >= xoff_level[pp]));
        clear = (pp_headroom[pp] == 0) && (!lossless[cls] || (pp_cells[pp] < xon_level[pp]));
        if (!port_enable[epoch_bank][port]) begin
          cell_xoff[pp] = 0;
        end else if (cell_xoff[pp]) begin
          cell_xoff[pp] = !clear;
        end else begin
          cell_xoff[pp] = raise;
        end
        raise = (pp_copy_headroom[pp] > 0) || (pp_copies[pp] >= xoff_level[pp]);
        clear = (pp_copy_headroom[pp] == 0) && (pp_copies[pp] < xon_level[pp]);
        if (!port_enable[epoch_bank][port]) begin
          copy_xoff[pp] = 0;
        end else if (copy_xoff[pp]) begin
          copy_xoff[pp] = !clear;
        end else begin
          copy_xoff[pp] = raise;
        end
        xoff[pp] = cell_xoff[pp] || copy_xoff[pp];
      end
    endfunction

    function void release_charge(lub_charge_t charge);
      count(charge, -1);
    endfunction

    // frame checks at the first cell
    function void start_frame(int dir, lub_cell_t item, lub_cls_res_t res);
      int port;
      int bank;
      int queue;
      int cls;
      lub_drop_e drop;
      logic [NUM_RU-1:0] members;
      port = int'(item.hdr.port);
      bank = int'(item.hdr.epoch[0]);
      queue = int'(res.dest.dest);
      cls = int'(res.dest.cls);
      drop = DROP_NONE;
      members = '0;
      if (!port_enable[bank][port]) begin
        drop = DROP_DISABLED;
      end else if (res.dest.kind == DEST_UNICAST) begin
        if ((dir == int'(DIR_UL)) ? (queue < 64 || queue >= 80) : (queue >= 64)) begin
          drop = DROP_DEST;
        end else if (!queue_enable[queue]) begin
          drop = DROP_DISABLED;
        end
      end else if (res.dest.kind == DEST_MCAST && dir == int'(DIR_DL)) begin
        logic [NUM_RU-1:0] group;
        group = mc_groups[bank][queue%NUM_MC_GROUPS];
        for (int m = 0; m < int'(NUM_RU); m++) begin
          members[m] = group[m] && port_enable[bank][m];
        end
        if (group == '0) begin
          drop = DROP_DEST;
        end else if (members == '0) begin
          drop = DROP_DISABLED;
        end else begin
          for (int m = int'(NUM_RU) - 1; m >= 0; m--) begin
            if (members[m]) begin
              queue = m * NUM_PRIOS + cls;
            end
          end
        end
      end else begin
        drop = DROP_DEST;
      end
      if (drop != DROP_NONE) begin
        queue   = 0;
        members = '0;
      end
      frame_acct[port].queue = QUEUE_W'(queue);
      frame_acct[port].pool = POOL_W'(queue_pool[queue]);
      frame_acct[port].rgroup = res.dest.rgroup;
      frame_acct[port].in_port = item.hdr.port;
      frame_acct[port].cls = res.dest.cls;
      frame_acct[port].lossless = lossless[cls];
      frame_acct[port].mcast = (dir == int'(DIR_DL)) && (res.dest.kind == DEST_MCAST);
      frame_members[port] = members;
      frame_copies[port] = '0;
      frame_copy_headroom[port] = '0;
      frame_copies_taken[port] = 0;
      frame_drop[port] = drop;
      out_of_budget[port] = 0;
      frame_written[port] = 0;
      update_xoff();
    endfunction

    // one cell in arrival order, null when the cell makes no event
    function adm_expect accept(int dir, lub_cell_t item, lub_cls_res_t res);
      adm_expect exp;
      int port;
      lub_budget_e budget;
      bit bad;
      port = int'(item.hdr.port);
      if (item.hdr.first) begin
        start_frame(dir, item, res);
      end
      bad = item.hdr.last && (item.hdr.status != RX_OK);
      budget = BUDGET_NONE;

      // copies first, one member at a time
      if (item.hdr.first && frame_drop[port] == DROP_NONE && !bad && frame_members[port] != '0) begin
        logic [NUM_RU-1:0] refused;
        refused = '0;
        for (int p = 0; p < int'(NUM_RU); p++) begin
          bit accept;
          bit headroom;
          if (frame_members[port][p]) begin
            decide_copy(p, frame_acct[port].lossless, accept, headroom);
            frame_copies[port][p] = accept;
            frame_copy_headroom[port][p] = headroom;
            refused[p] = !accept;
            if (!accept) begin
              copy_refused[p]++;
              if (frame_acct[port].lossless &&
                  !copy_xoff[int'(frame_acct[port].in_port) * NUM_PRIOS + int'(frame_acct[port].cls)]) begin
                refused_without_xoff++;
              end
            end
          end
        end
        if (refused != '0 && frame_acct[port].lossless) begin
          copy_refusal_events++;
        end
        if (frame_copies[port] == '0) begin
          out_of_budget[port] = 1;
          budget_drops++;
          if (frame_acct[port].lossless) begin
            lossless_drops++;
          end
        end
      end

      if (frame_drop[port] == DROP_NONE && !out_of_budget[port] && !bad) begin
        budget = choose(frame_acct[port]);
        if (budget == BUDGET_NONE) begin
          out_of_budget[port] = 1;
          budget_drops++;
          if (frame_written[port] > 0) begin
            partial_drops++;
          end
          if (frame_acct[port].lossless) begin
            lossless_drops++;
          end
        end
      end
      if (budget == BUDGET_NONE && !item.hdr.last) begin
        return null;
      end
      exp = new();
      exp.ev = '0;
      exp.ev.hdr = item.hdr;
      exp.ev.res = res;
      exp.data = item.data;
      if (budget != BUDGET_NONE) begin
        exp.ev.charge.budget = budget;
        exp.ev.charge.acct = frame_acct[port];
        exp.ev.members = frame_copies[port];
        exp.ev.copy_headroom = frame_copy_headroom[port];
        if (item.hdr.first && frame_copies[port] != '0) begin
          frame_copies_taken[port] = 1;
          frame_copies_count(port, 1);
        end
        frame_written[port]++;
        count(exp.ev.charge, 1);
      end else begin
        // copies taken at the first cell come back with the drop
        if (frame_copies_taken[port]) begin
          frame_copies_taken[port] = 0;
          frame_copies_count(port, -1);
        end
        exp.ev.abort = 1'b1;
        if (frame_drop[port] != DROP_NONE) begin
          exp.ev.drop = frame_drop[port];
        end else if (out_of_budget[port]) begin
          exp.ev.drop = DROP_BUDGET;
        end else begin
          exp.ev.drop = DROP_NONE;
        end
        exp.lossless_drop = (exp.ev.drop == DROP_BUDGET) && frame_acct[port].lossless;
      end
      return exp;
    endfunction
  endclass

  // drives both directions, a fake allocator and the releases, and checks every event
  class adm_env;
    virtual adm_if vif;
    adm_model model;
    adm_frame pending[NUM_PORTS][$];
    adm_expect expected[NUM_DIRS][$];
    lub_charge_t outstanding[$];
    lub_charge_t releasing[$];
    // copies of frames still arriving, copies held, and copies being returned, per RU port
    lub_copy_t arriving_copies[NUM_PORTS][NUM_RU][$];
    lub_copy_t held_copies[NUM_RU][$];
    lub_copy_t copy_releasing[NUM_RU][$];
    int refused_seen[NUM_RU];
    lub_cell_t shown_cell[NUM_DIRS];
    lub_cls_res_t shown_res[NUM_DIRS];
    bit shown[NUM_DIRS];
    int shown_port[NUM_DIRS];
    lub_ptr_t next_ptr[NUM_DIRS];
    bit load_now;
    bit always_ready;
    int hold_port;
    int hold_after;
    int idle_percent;
    lub_partition_t load_part;
    int errors;
    int cycle;
    int lossless_pulses;
    // lossless frames dropped for budget in the cycle just observed
    int cycle_lossless_drops;
    int written[BUDGET_HEADROOM+1];
    int aborted[DROP_DISABLED+1];
    int xoff_probe_port;
    int xoff_probe_cls;
    bit xoff_at_last[$];

    function new(virtual adm_if vif);
      this.vif = vif;
      model = new();
      errors = 0;
      cycle = 0;
      lossless_pulses = 0;
      cycle_lossless_drops = 0;
      xoff_probe_port = 0;
      xoff_probe_cls = 7;
      always_ready = 0;
      idle_percent = 20;
      hold_port = -1;
      hold_after = 0;
      for (int b = 0; b <= int'(BUDGET_HEADROOM); b++) begin
        written[b] = 0;
      end
      for (int r = 0; r <= int'(DROP_DISABLED); r++) begin
        aborted[r] = 0;
      end
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        shown[d] = 0;
        next_ptr[d] = lub_ptr_t'(d * 8192);
      end
      for (int p = 0; p < int'(NUM_RU); p++) begin
        refused_seen[p] = 0;
      end
    endfunction

    function void fail(string text);
      errors++;
      $error("cycle %0d: %s", cycle, text);
    endfunction

    function int dir_of(int port);
      return (port < int'(NUM_RU)) ? int'(DIR_UL) : int'(DIR_DL);
    endfunction

    function void add(int port, int cells, lub_dest_t dest, int bank = 0,
                      lub_rx_status_e status = RX_OK);
      adm_frame frame;
      frame = new(port, cells, dest, bank, status);
      pending[port].push_back(frame);
    endfunction

    function lub_dest_t dest(lub_dest_kind_e kind, int queue, int cls, int group = 0);
      lub_dest_t value;
      value.kind = kind;
      value.dest = QUEUE_W'(queue);
      value.cls = PRIO_W'(cls);
      value.rgroup = RGROUP_W'(group);
      return value;
    endfunction

    // configuration mirrored into the model
    function void configure();
      for (int c = 0; c < int'(NUM_PRIOS); c++) begin
        vif.lossless[c] = model.lossless[c];
      end
      for (int q = 0; q < int'(NUM_QUEUES); q++) begin
        vif.queue_cfg[q] = queue_cfg_reset();
        vif.queue_cfg[q].alpha = ALPHA_W'(model.alpha[q]);
        vif.queue_enable[q] = model.queue_enable[q];
      end
      for (int p = 0; p < int'(NUM_PP); p++) begin
        vif.pp_cfg[p].xoff = CNT_W'(model.xoff_level[p]);
        vif.pp_cfg[p].xon  = CNT_W'(model.xon_level[p]);
      end
      for (int p = 0; p < int'(NUM_RU); p++) begin
        vif.copy_cfg[p].resv = COPY_W'(model.copy_resv[p]);
        vif.copy_cfg[p].headroom = COPY_W'(model.copy_headroom[p]);
        vif.copy_cfg[p].lossy = COPY_W'(model.copy_lossy[p]);
      end
      for (int b = 0; b < 2; b++) begin
        for (int p = 0; p < int'(NUM_PORTS); p++) begin
          vif.port_enable[b][p] = model.port_enable[b][p];
          vif.epoch_bank = 1'(model.epoch_bank);
        end
        for (int g = 0; g < int'(NUM_MC_GROUPS); g++) begin
          vif.mc_groups[b][g] = model.mc_groups[b][g];
        end
      end
    endfunction

    function bit ready_port(int port);
      return pending[port].size() > 0 &&
          !(port == hold_port && pending[port][0].sent == hold_after);
    endfunction

    function void pick_cell(int dir);
      int ports[$];
      int port;
      for (int p = 0; p < int'(NUM_PORTS); p++) begin
        if (dir_of(p) == dir && ready_port(p)) begin
          ports.push_back(p);
        end
      end
      if (ports.size() == 0 || $urandom_range(99) < idle_percent) begin
        return;
      end
      port = ports[$urandom_range(ports.size()-1)];
      shown_cell[dir] = pending[port][0].next_cell();
      shown_res[dir] = pending[port][0].res;
      shown_port[dir] = port;
      shown[dir] = 1;
      if (pending[port][0].sent == pending[port][0].cells) begin
        void'(pending[port].pop_front());
      end
    endfunction

    function void drive();
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        if (!shown[d]) begin
          pick_cell(d);
        end
        vif.in_valid[d] = shown[d];
        vif.in_cell[d] = shown[d] ? shown_cell[d] : '0;
        vif.in_res[d] = shown[d] ? shown_res[d] : '0;
        vif.alloc_valid[d] = always_ready || ($urandom_range(9) != 0);
        vif.alloc_ptr[d] = next_ptr[d];
        vif.wr_ready[d] = always_ready || ($urandom_range(9) != 0);
      end
      vif.rel_valid  = '0;
      vif.rel_charge = '0;
      for (int r = 0; r < 2 * int'(NUM_DIRS); r++) begin
        if (releasing.size() > 0 && $urandom_range(3) != 0) begin
          vif.rel_valid[r]  = 1'b1;
          vif.rel_charge[r] = releasing.pop_front();
          model.release_charge(vif.rel_charge[r]);
        end
      end
      vif.copy_rel_valid = '0;
      vif.copy_rel = '0;
      for (int p = 0; p < int'(NUM_RU); p++) begin
        if (copy_releasing[p].size() > 0 && $urandom_range(2) != 0) begin
          vif.copy_rel_valid[p] = 1'b1;
          vif.copy_rel[p] = copy_releasing[p].pop_front();
          model.count_copy(p, vif.copy_rel[p], -1);
        end
      end
      vif.part_load = load_now;
      if (load_now) begin
        vif.part_target = load_part;
        model.load(load_part);
        load_now = 0;
      end
    endfunction

    function void check_event(int dir);
      adm_expect exp;
      lub_cell_ev_t ev;
      ev = vif.ev[dir];
      if (expected[dir].size() == 0) begin
        fail($sformatf("direction %0d: event without a cell", dir));
        return;
      end
      exp = expected[dir].pop_front();
      if (exp.lossless_drop) begin
        cycle_lossless_drops++;
      end
      if (ev.abort !== exp.ev.abort || ev.drop !== exp.ev.drop || ev.hdr !== exp.ev.hdr ||
          ev.res !== exp.ev.res) begin
        fail($sformatf(
             "direction %0d port %0d: event abort %0d drop %0d, expected abort %0d drop %0d",
             dir,
             ev.hdr.port,
             ev.abort,
             ev.drop,
             exp.ev.abort,
             exp.ev.drop
             ));
      end
      if (ev.abort) begin
        aborted[ev.drop]++;
        if (vif.wr_valid[dir] || vif.alloc_take[dir]) begin
          fail($sformatf("direction %0d: aborted cell written", dir));
        end
        for (int p = 0; p < int'(NUM_RU); p++) begin
          arriving_copies[ev.hdr.port][p].delete();
        end
      end else begin
        if (ev.hdr.first) begin
          for (int p = 0; p < int'(NUM_RU); p++) begin
            if (ev.members[p]) begin
              lub_copy_t chg;
              chg.headroom = ev.copy_headroom[p];
              chg.lossless = ev.charge.acct.lossless;
              chg.in_port = ev.charge.acct.in_port;
              chg.cls = ev.charge.acct.cls;
              arriving_copies[ev.hdr.port][p].push_back(chg);
            end
          end
        end
        if (ev.hdr.last) begin
          for (int p = 0; p < int'(NUM_RU); p++) begin
            while (arriving_copies[ev.hdr.port][p].size() > 0) begin
              held_copies[p].push_back(arriving_copies[ev.hdr.port][p].pop_front());
            end
          end
        end
        if (ev.charge !== exp.ev.charge || ev.members !== exp.ev.members ||
            ev.copy_headroom !== exp.ev.copy_headroom) begin
          fail($sformatf(
               "direction %0d port %0d: charge %0d queue %0d, expected %0d queue %0d",
               dir,
               ev.hdr.port,
               ev.charge.budget,
               ev.charge.acct.queue,
               exp.ev.charge.budget,
               exp.ev.charge.acct.queue
               ));
        end
        if (!vif.wr_valid[dir] || !vif.alloc_take[dir] || !vif.alloc_valid[dir] ||
            !vif.wr_ready[dir] || vif.wr_ptr[dir] !== next_ptr[dir] ||
            ev.ptr !== next_ptr[dir] || vif.wr_data[dir] !== exp.data) begin
          fail($sformatf("direction %0d: write does not match the event", dir));
        end
        written[ev.charge.budget]++;
        outstanding.push_back(ev.charge);
        next_ptr[dir]++;
      end
      if (int'(ev.hdr.port) == xoff_probe_port && ev.hdr.last &&
          int'(ev.res.dest.cls) == xoff_probe_cls) begin
        xoff_at_last.push_back(vif.xoff[xoff_probe_port][xoff_probe_cls]);
      end
    endfunction

    function void observe();
      cycle_lossless_drops = 0;
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        if (vif.in_valid[d] && vif.in_ready[d]) begin
          adm_expect exp;
          exp = model.accept(d, shown_cell[d], shown_res[d]);
          if (exp != null) begin
            expected[d].push_back(exp);
          end
          shown[d] = 0;
        end
        if (vif.ev_valid[d]) begin
          check_event(d);
        end else if (vif.wr_valid[d] || vif.alloc_take[d]) begin
          fail($sformatf("direction %0d: write without an event", d));
        end
      end
      if (vif.lossless_drop) begin
        lossless_pulses++;
      end
      for (int p = 0; p < int'(NUM_RU); p++) begin
        refused_seen[p] += int'(vif.copy_status.refused[p]);
      end
    endfunction

    task step();
      @(negedge vif.clk);
      cycle++;
      drive();
      #1;
      observe();
    endtask

    task steps(int count);
      repeat (count) step();
    endtask

    function bit busy();
      for (int p = 0; p < int'(NUM_PORTS); p++) begin
        if (ready_port(p)) begin
          return 1;
        end
      end
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        if (shown[d] || expected[d].size() > 0) begin
          return 1;
        end
      end
      for (int p = 0; p < int'(NUM_RU); p++) begin
        if (copy_releasing[p].size() > 0) begin
          return 1;
        end
      end
      return releasing.size() > 0;
    endfunction

    task settle(string phase);
      int waited;
      waited = 0;
      while (busy() && waited < 20000) begin
        step();
        waited++;
      end
      if (busy()) begin
        fail($sformatf("%s: traffic did not finish", phase));
      end
      steps(8);
    endtask

    task load(lub_partition_t part);
      load_part = part;
      load_now  = 1;
      steps(2);
    endtask

    task wait_carved(string phase);
      int waited;
      waited = 0;
      while (vif.part_pending && waited < 5000) begin
        step();
        waited++;
      end
      if (vif.part_pending) begin
        fail($sformatf("%s: partition still pending", phase));
      end
    endtask

    // hand back the charges that match, in random order
    task release_where(int port, int cls, lub_budget_e budget, int count);
      int picked;
      picked = 0;
      outstanding.shuffle();
      for (int i = outstanding.size() - 1; i >= 0 && picked < count; i--) begin
        if ((port < 0 || int'(outstanding[i].acct.in_port) == port) &&
            (cls < 0 || int'(outstanding[i].acct.cls) == cls) &&
            (budget == BUDGET_NONE || outstanding[i].budget == budget)) begin
          releasing.push_back(outstanding[i]);
          outstanding.delete(i);
          picked++;
        end
      end
      settle("release");
    endtask

    task release_all();
      release_where(-1, -1, BUDGET_NONE, outstanding.size());
      release_copies(-1, 0, NUM_CELLS);
    endtask

    // hand back held copies of one port, or of all ports, those in headroom first when asked
    task release_copies(int port, bit headroom_first, int count);
      for (int p = 0; p < int'(NUM_RU); p++) begin
        int picked;
        if (port >= 0 && p != port) continue;
        picked = 0;
        held_copies[p].shuffle();
        if (headroom_first) begin
          held_copies[p].rsort(c) with (c.headroom);
        end
        while (held_copies[p].size() > 0 && picked < count) begin
          copy_releasing[p].push_back(held_copies[p].pop_front());
          picked++;
        end
      end
      settle("copy release");
    endtask

    function void report();
      $display("cells written: minimum %0d, reservation %0d, shared %0d, headroom %0d",
               written[BUDGET_QMIN], written[BUDGET_RESV], written[BUDGET_SHARED],
               written[BUDGET_HEADROOM]);
      $display("frames aborted: bad %0d, budget %0d, destination %0d, disabled %0d",
               aborted[DROP_NONE], aborted[DROP_BUDGET], aborted[DROP_DEST],
               aborted[DROP_DISABLED]);
      for (int b = int'(BUDGET_QMIN); b <= int'(BUDGET_HEADROOM); b++) begin
        if (written[b] == 0) begin
          fail($sformatf("no cell was charged to budget %0d", b));
        end
      end
      for (int r = int'(DROP_NONE); r <= int'(DROP_DISABLED); r++) begin
        if (aborted[r] == 0) begin
          fail($sformatf("no frame was aborted with reason %0d", r));
        end
      end
    endfunction

    function void check_status(string phase);
      for (int q = 0; q < int'(NUM_QUEUES); q++) begin
        if (int'(vif.queue_cells[q]) != model.queue_cells[q]) begin
          fail($sformatf(
               "%s: queue %0d holds %0d cells, expected %0d",
               phase,
               q,
               vif.queue_cells[q],
               model.queue_cells[q]
               ));
        end
      end
      for (int k = 0; k < int'(NUM_POOLS); k++) begin
        if (int'(vif.pool_used[k]) != model.pool_used(k)) begin
          fail($sformatf(
               "%s: pool %0d uses %0d, expected %0d", phase, k, vif.pool_used[k], model.pool_used(k)
               ));
        end
      end
      for (int p = 0; p < int'(NUM_PP); p++) begin
        if (int'(vif.pp_cells[p]) != model.pp_cells[p] ||
            int'(vif.pp_headroom[p]) != model.pp_headroom[p]) begin
          fail($sformatf(
               "%s: port-priority %0d holds %0d/%0d, expected %0d/%0d",
               phase,
               p,
               vif.pp_cells[p],
               vif.pp_headroom[p],
               model.pp_cells[p],
               model.pp_headroom[p]
               ));
        end
        if (vif.xoff[p/NUM_PRIOS][p%NUM_PRIOS] !== model.xoff[p]) begin
          fail($sformatf(
               "%s: xoff of port-priority %0d is %0d, expected %0d",
               phase,
               p,
               vif.xoff[p/NUM_PRIOS][p%NUM_PRIOS],
               model.xoff[p]
               ));
        end
      end
      for (int p = 0; p < int'(NUM_RU); p++) begin
        if (int'(vif.copy_status.used[p]) != model.copies_used(
                p
            ) || int'(vif.copy_status.headroom[p]) != model.copy_headroom_used[p] ||
                int'(vif.copy_status.lossy[p]) != model.copy_lossy_used[p]) begin
          fail($sformatf(
               "%s: RU port %0d holds %0d copies, %0d in headroom, %0d lossy, expected %0d/%0d/%0d",
               phase,
               p,
               vif.copy_status.used[p],
               vif.copy_status.headroom[p],
               vif.copy_status.lossy[p],
               model.copies_used(
                   p
               ),
               model.copy_headroom_used[p],
               model.copy_lossy_used[p]
               ));
        end
        if (refused_seen[p] != model.copy_refused[p]) begin
          fail($sformatf(
               "%s: RU port %0d refused %0d copies, expected %0d",
               phase,
               p,
               refused_seen[p],
               model.copy_refused[p]
               ));
        end
        if (model.copies_used(p) != held_copies[p].size()) begin
          fail($sformatf(
               "%s: RU port %0d: %0d copies reported, model holds %0d",
               phase,
               p,
               held_copies[p].size(),
               model.copies_used(
                   p
               )
               ));
        end
      end
      for (int i = 0; i < int'(NUM_DL_PP); i++) begin
        int pp;
        pp = int'(NUM_RU * NUM_PRIOS) + i;
        if (int'(vif.copy_status.pp_copies[i]) != model.pp_copies[pp] ||
            int'(vif.copy_status.pp_headroom[i]) != model.pp_copy_headroom[pp]) begin
          fail($sformatf(
               "%s: port-priority %0d holds %0d/%0d copies, expected %0d/%0d",
               phase,
               pp,
               vif.copy_status.pp_copies[i],
               vif.copy_status.pp_headroom[i],
               model.pp_copies[pp],
               model.pp_copy_headroom[pp]
               ));
        end
      end
      if (int'(vif.mc_cells) != model.mc_cells) begin
        fail($sformatf("%s: %0d multicast cells, expected %0d", phase, vif.mc_cells, model.mc_cells
             ));
      end
      if (int'(vif.headroom_used) != model.headroom_used) begin
        fail($sformatf(
             "%s: headroom %0d, expected %0d", phase, vif.headroom_used, model.headroom_used));
      end
      if (int'(vif.charged_cells) != model.charged || outstanding.size() != model.charged) begin
        fail($sformatf(
             "%s: %0d cells charged, expected %0d", phase, vif.charged_cells, model.charged));
      end
    endfunction
  endclass

endpackage
