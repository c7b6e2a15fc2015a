package tb_cls_pkg;
  import lub_pkg::*;

  localparam int unsigned WAYS = 4;
  localparam int unsigned CAM_ENTRIES = 16;
  localparam int unsigned LOG_ROWS = 32;
  localparam int unsigned CMD_TIMEOUT = 200;
  localparam int unsigned DRAIN_TIMEOUT = 5000;
  localparam int unsigned REPLAY_TIMEOUT = 2000;

  // bucket of a key: low byte of the flow id, high byte, and the port in both nibbles
  function automatic logic [7:0] model_hash(lub_flow_key_t key);
    logic [ 3:0] port;
    logic [15:0] id;
    port = key[19:16];
    id   = key[15:0];
    return id[7:0] ^ id[15:8] ^ {port, port};
  endfunction

  function automatic lub_dest_t pcp_default(int unsigned prio);
    lub_dest_t dest;
    dest = '0;
    dest.kind = DEST_DROP;
    dest.cls = 3'(prio);
    return dest;
  endfunction

  // queues run to 79 and groups to 63
  function automatic bit dest_out_of_range(lub_dest_t dest);
    case (dest.kind)
      DEST_UNICAST: return int'(dest.dest) >= NUM_QUEUES;
      DEST_MCAST: return int'(dest.dest) >= NUM_MC_GROUPS;
      DEST_DROP: return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  function automatic lub_dest_t random_dest();
    lub_dest_t dest;
    dest.kind = lub_dest_kind_e'($urandom_range(2));
    dest.dest = (dest.kind == DEST_MCAST) ? 7'($urandom_range(NUM_MC_GROUPS - 1)) :
        7'($urandom_range(NUM_QUEUES - 1));
    dest.cls = 3'($urandom);
    dest.rgroup = 4'($urandom);
    return dest;
  endfunction

  typedef struct {
    bit pcp;
    lub_flow_key_t key;
    bit old_valid;
    lub_dest_t old_dest;
    bit new_valid;
    lub_dest_t new_dest;
  } row_t;

  typedef struct {
    lub_dest_t dest;
    bit in_cam;
  } flow_t;

  // tables of both banks and the staging log, from the staging rules
  class cls_model;
    flow_t flows[int];
    lub_dest_t pcp[2][NUM_PORTS][NUM_PRIOS];
    row_t rows[$];

    function new();
      for (int b = 0; b < 2; b++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int c = 0; c < NUM_PRIOS; c++) begin
            pcp[b][p][c] = pcp_default(c);
          end
        end
      end
    endfunction

    function int slot(bit bank, lub_flow_key_t key);
      return (int'(bank) << 20) | int'(key);
    endfunction

    function int bucket_fill(bit bank, logic [7:0] bucket);
      int n = 0;
      foreach (flows[i]) begin
        if ((i >> 20) == int'(bank) && !flows[i].in_cam && model_hash(20'(i)) == bucket) n++;
      end
      return n;
    endfunction

    function int cam_fill(bit bank);
      int n = 0;
      foreach (flows[i]) begin
        if ((i >> 20) == int'(bank) && flows[i].in_cam) n++;
      end
      return n;
    endfunction

    function int find_row(bit is_pcp, lub_flow_key_t key);
      foreach (rows[r]) begin
        if (rows[r].pcp == is_pcp && rows[r].key == key) return r;
      end
      return -1;
    endfunction

    function bit has(bit bank, lub_flow_key_t key);
      return flows.exists(slot(bank, key));
    endfunction

    function bit in_cam(bit bank, lub_flow_key_t key);
      return flows.exists(slot(bank, key)) && flows[slot(bank, key)].in_cam;
    endfunction

    function logic [NUM_PORTS-1:0] staged_ports();
      logic [NUM_PORTS-1:0] ports = '0;
      foreach (rows[r]) ports[rows[r].key[19:16]] = 1'b1;
      return ports;
    endfunction

    // one staging command against the shadow bank
    function lub_stage_err_e stage(lub_stage_req_t req, bit refused, bit shadow);
      lub_port_t port;
      int r;
      port = req.key[19:16];
      if (refused) return STAGE_ERR_BUSY;
      case (req.cmd)
        STAGE_CMD_FLOW: begin
          if (int'(port) >= NUM_PORTS || (!req.remove && dest_out_of_range(req.dest))) begin
            return STAGE_ERR_ARG;
          end
        end
        STAGE_CMD_PCP: begin
          if (int'(port) >= NUM_PORTS || req.key[15:3] != 0 || req.remove || dest_out_of_range(
                  req.dest
              )) begin
            return STAGE_ERR_ARG;
          end
        end
        STAGE_CMD_ABORT: begin
          abort(shadow);
          return STAGE_OK;
        end
        default: return STAGE_ERR_ARG;
      endcase

      if (req.cmd == STAGE_CMD_PCP) begin
        r = find_row(1'b1, req.key);
        if (r < 0 && rows.size() == LOG_ROWS) return STAGE_ERR_LOG;
        if (r < 0) begin
          rows.push_back('{1'b1, req.key, 1'b1, pcp[shadow][port][req.key[2:0]], 1'b1, req.dest});
        end else begin
          rows[r].new_dest = req.dest;
        end
        pcp[shadow][port][req.key[2:0]] = req.dest;
        return STAGE_OK;
      end

      begin
        int   index;
        bit   present;
        bit   to_cam;
        row_t row;
        index   = slot(shadow, req.key);
        present = flows.exists(index);
        to_cam  = 1'b0;
        if (!present && req.remove) return STAGE_ERR_ABSENT;
        if (!present) begin
          if (bucket_fill(shadow, model_hash(req.key)) < WAYS) to_cam = 1'b0;
          else if (cam_fill(shadow) < CAM_ENTRIES) to_cam = 1'b1;
          else return STAGE_ERR_FULL;
        end
        r = find_row(1'b0, req.key);
        if (r < 0 && rows.size() == LOG_ROWS) return STAGE_ERR_LOG;
        row.pcp = 1'b0;
        row.key = req.key;
        row.old_valid = present;
        row.old_dest = present ? flows[index].dest : '0;
        row.new_valid = !req.remove;
        row.new_dest = req.remove ? '0 : req.dest;
        if (r < 0) begin
          rows.push_back(row);
        end else begin
          rows[r].new_valid = row.new_valid;
          rows[r].new_dest  = row.new_dest;
        end
        if (req.remove) flows.delete(index);
        else if (present) flows[index].dest = req.dest;
        else flows[index] = '{req.dest, to_cam};
        return STAGE_OK;
      end
    endfunction

    // abort puts the old contents of every logged entry back into the shadow bank
    function void abort(bit shadow);
      foreach (rows[r]) begin
        if (rows[r].pcp) begin
          pcp[shadow][rows[r].key[19:16]][rows[r].key[2:0]] = rows[r].old_dest;
        end else if (rows[r].old_valid) begin
          flows[slot(shadow, rows[r].key)] = flows[slot(!shadow, rows[r].key)];
          if (flows[slot(shadow, rows[r].key)].dest != rows[r].old_dest)
            $error("model: old contents of key %05h differ from the active bank", rows[r].key);
        end else begin
          flows.delete(slot(shadow, rows[r].key));
        end
      end
      rows.delete();
    endfunction

    // replay writes the new contents of every logged entry into the bank left behind
    function void replay(bit active);
      bit other = !active;
      foreach (rows[r]) begin
        if (rows[r].pcp) begin
          pcp[other][rows[r].key[19:16]][rows[r].key[2:0]] = rows[r].new_dest;
        end else if (rows[r].new_valid) begin
          flows[slot(other, rows[r].key)] = flows[slot(active, rows[r].key)];
        end else begin
          flows.delete(slot(other, rows[r].key));
        end
      end
      rows.delete();
      check_banks_equal();
    endfunction

    function void check_banks_equal();
      foreach (flows[i]) begin
        int twin = i ^ (1 << 20);
        if (!flows.exists(
                twin
            ) || flows[twin].dest != flows[i].dest || flows[twin].in_cam != flows[i].in_cam)
          $error("model: banks differ at key %05h after replay", 20'(i));
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_PRIOS; c++) begin
          if (pcp[0][p][c] != pcp[1][p][c]) $error("model: pcp banks differ after replay");
        end
      end
    endfunction

    function lub_cls_res_t lookup(bit bank, lub_cell_hdr_t hdr, output bit from_cam);
      lub_cls_res_t  res;
      lub_flow_key_t key;
      key = {hdr.port, hdr.flow_id};
      from_cam = 1'b0;
      if (hdr.flow_valid && has(bank, key)) begin
        res.dest = flows[slot(bank, key)].dest;
        res.flow_hit = 1'b1;
        from_cam = flows[slot(bank, key)].in_cam;
      end else begin
        res.dest = pcp[bank][hdr.port][hdr.pcp];
        res.flow_hit = 1'b0;
      end
      return res;
    endfunction
  endclass

  // state shared by the control sequence and the traffic of both directions
  class cls_shared;
    lub_epoch_t epoch;
    bit stop;
    int ready_pct;
    int load_pct;
    bit saturate;
    lub_flow_key_t pool[NUM_PORTS][$];
    int errors;
    int flow_hits[2];
    int cam_hits;
    int stalls;

    function void add_key(lub_flow_key_t key);
      if (int'(key[19:16]) < NUM_PORTS) pool[key[19:16]].push_back(key);
    endfunction
  endclass

  // frames of one direction: generator, driver and scoreboard
  class cls_traffic;
    virtual tb_cls_if vif;
    cls_model model;
    cls_shared shared;
    int dir;
    int first_port;
    int num_ports;

    bit open[NUM_PORTS];
    int cells_left[NUM_PORTS];
    lub_cell_hdr_t frame_hdr[NUM_PORTS];
    lub_cls_res_t frame_res[NUM_PORTS];
    bit holding;
    lub_cell_t offered;
    lub_cell_t expect_cell[$];
    lub_cls_res_t expect_res[$];
    int cells_in;
    int cells_out;

    function new(virtual tb_cls_if vif, cls_model model, cls_shared shared, int dir);
      this.vif = vif;
      this.model = model;
      this.shared = shared;
      this.dir = dir;
      first_port = (dir == DIR_UL) ? 0 : NUM_RU;
      num_ports = (dir == DIR_UL) ? NUM_RU : NUM_DU;
    endfunction

    function bit idle();
      foreach (open[p]) if (open[p]) return 1'b0;
      return !holding && expect_cell.size() == 0;
    endfunction

    // frames of an epoch other than the current one still in the unit or not finished
    function bit holds_old_epoch(lub_epoch_t epoch);
      foreach (open[p]) if (open[p] && frame_hdr[p].epoch != epoch) return 1'b1;
      if (holding && offered.hdr.epoch != epoch) return 1'b1;
      foreach (expect_cell[i]) if (expect_cell[i].hdr.epoch != epoch) return 1'b1;
      return 1'b0;
    endfunction

    function void start_frame(int port);
      lub_cell_hdr_t hdr;
      hdr = '0;
      hdr.port = 4'(port);
      hdr.epoch = shared.epoch;
      hdr.vlan = 1'($urandom_range(1));
      hdr.pcp = 3'($urandom);
      hdr.flow_valid = shared.saturate || ($urandom_range(99) < 85);
      if (shared.pool[port].size() > 0 && $urandom_range(99) < 75) begin
        hdr.flow_id = shared.pool[port][$urandom_range(shared.pool[port].size()-1)][15:0];
      end else begin
        hdr.flow_id = 16'($urandom);
      end
      open[port] = 1'b1;
      cells_left[port] = (shared.saturate || $urandom_range(99) < 50) ? 1 : 1 + $urandom_range(3);
      frame_hdr[port] = hdr;
    endfunction

    function bit next_cell();
      int port;
      port = first_port + $urandom_range(num_ports - 1);
      if (!open[port]) begin
        if (shared.stop || (!shared.saturate && $urandom_range(99) >= shared.load_pct)) return 1'b0;
        start_frame(port);
        offered.hdr = frame_hdr[port];
        offered.hdr.first = 1'b1;
      end else begin
        offered.hdr = frame_hdr[port];
        offered.hdr.first = 1'b0;
      end
      cells_left[port]--;
      offered.hdr.last = (cells_left[port] == 0);
      offered.hdr.bytes = offered.hdr.last ? 8'(1 + $urandom_range(127)) : 8'(CELL_BYTES);
      offered.hdr.status = offered.hdr.last ?
          lub_rx_status_e'(($urandom_range(1) == 1) ? 0 : $urandom_range(5)) : RX_OK;
      offered.hdr.frame_len = offered.hdr.last ? 14'($urandom) : '0;
      offered.hdr.ts = offered.hdr.last ? $urandom : '0;
      for (int i = 0; i < CELL_W / 32; i++) offered.data[i*32+:32] = $urandom;
      if (offered.hdr.last) open[port] = 1'b0;
      return 1'b1;
    endfunction

    function void accepted();
      lub_cls_res_t res;
      bit from_cam;
      int port = int'(offered.hdr.port);
      if (offered.hdr.first) begin
        res = model.lookup(offered.hdr.epoch[0], offered.hdr, from_cam);
        frame_res[port] = res;
        if (res.flow_hit) shared.flow_hits[offered.hdr.epoch[0]]++;
        if (from_cam) shared.cam_hits++;
      end
      expect_cell.push_back(offered);
      expect_res.push_back(frame_res[port]);
      cells_in++;
    endfunction

    function void delivered();
      lub_cell_t want_cell;
      lub_cls_res_t want_res;
      if (expect_cell.size() == 0) begin
        $error("dir %0d: cell delivered with none expected", dir);
        shared.errors++;
        return;
      end
      want_cell = expect_cell.pop_front();
      want_res  = expect_res.pop_front();
      cells_out++;
      if (vif.out_cell[dir] !== want_cell) begin
        $error("dir %0d cell %0d: port %0d first %0b out of order or changed", dir, cells_out,
               vif.out_cell[dir].hdr.port, vif.out_cell[dir].hdr.first);
        shared.errors++;
      end
      if (vif.out_res[dir] !== want_res) begin
        $error("dir %0d cell %0d: port %0d flow %04h epoch %04h result %h, model %h", dir,
               cells_out, want_cell.hdr.port, want_cell.hdr.flow_id, want_cell.hdr.epoch,
               vif.out_res[dir], want_res);
        shared.errors++;
      end
    endfunction

    task run();
      vif.in_valid[dir]  = 1'b0;
      vif.out_ready[dir] = 1'b0;
      forever begin
        @(negedge vif.clk);
        if (!holding) holding = next_cell();
        vif.in_valid[dir]  = holding;
        vif.in_cell[dir]   = offered;
        vif.out_ready[dir] = shared.saturate || ($urandom_range(99) < shared.ready_pct);
        #1;
        if (vif.out_valid[dir] && !vif.out_ready[dir]) shared.stalls++;
        if (vif.in_valid[dir] && vif.in_ready[dir]) begin
          accepted();
          holding = 1'b0;
        end
        if (vif.out_valid[dir] && vif.out_ready[dir]) delivered();
      end
    endtask
  endclass

  // reset, staging sequences, commits and the final report
  class cls_env;
    virtual tb_cls_if vif;
    cls_model model;
    cls_shared shared;
    cls_traffic traffic[NUM_DIRS];
    bit pending;
    int err_count[6];
    int aborts;
    int replays;
    int commands;

    function new(virtual tb_cls_if vif);
      this.vif = vif;
      model = new();
      shared = new();
      for (int d = 0; d < NUM_DIRS; d++) traffic[d] = new(vif, model, shared, d);
    endfunction

    function void fail(string what);
      $error("%s", what);
      shared.errors++;
    endfunction

    function bit shadow();
      return !shared.epoch[0];
    endfunction

    task cycle();
      @(negedge vif.clk);
    endtask

    task reset();
      int cycles;
      vif.rst_n = 1'b0;
      vif.epoch = 16'($urandom);
      shared.epoch = vif.epoch;
      vif.stage_valid = 1'b0;
      vif.stage_req = '0;
      vif.log_rd_idx = '0;
      vif.commit_pending = 1'b0;
      vif.replay = 1'b0;
      vif.in_valid = '0;
      vif.out_ready = '0;
      repeat (3) cycle();
      vif.rst_n = 1'b1;
      cycles = 0;
      while (!vif.init_done) begin
        cycle();
        #1;
        if (!vif.init_done && vif.in_ready != '0) fail("in_ready before the end of initialization");
        if (!vif.init_done && !vif.stage_busy) fail("stage_busy low during initialization");
        cycles++;
        if (cycles > 300) begin
          $fatal(1, "initialization did not end within 300 cycles");
        end
      end
      if (cycles < FLOW_BUCKETS) fail($sformatf("initialization took only %0d cycles", cycles));
      $display("initialization took %0d cycles", cycles);
    endtask

    // one command; the model decides the outcome
    task stage(lub_stage_req_t req, bit race = 1'b0, int race_kind = 0);
      lub_stage_err_e want;
      int waited;
      while (vif.stage_busy) cycle();
      vif.stage_valid = 1'b1;
      vif.stage_req   = req;
      cycle();
      vif.stage_valid = 1'b0;
      if (race) begin
        // the epoch moves in the cycle after the request was taken
        shared.epoch = shared.epoch + 1'b1;
        vif.epoch = shared.epoch;
        if (race_kind == 0) vif.commit_pending = 1'b1;
        pending = 1'b1;
      end
      want = model.stage(req, pending, race ? !shadow() : shadow());
      #1;
      if (!vif.stage_busy) fail("stage_busy low after a request");
      waited = 0;
      while (!vif.stage_done) begin
        cycle();
        if (race) vif.commit_pending = 1'b1;
        #1;
        if (++waited > CMD_TIMEOUT) $fatal(1, "staging command did not end");
      end
      if (vif.stage_err !== want) begin
        fail($sformatf(
             "stage cmd %0d key %05h remove %0b: error %s, model %s",
             req.cmd,
             req.key,
             req.remove,
             vif.stage_err.name(),
             want.name()
             ));
      end
      err_count[int'(want)]++;
      commands++;
      if (req.cmd == STAGE_CMD_ABORT && want == STAGE_OK) aborts++;
      cycle();
      #1;
      if (vif.stage_busy) fail("stage_busy high after stage_done");
      check_log();
    endtask

    task check_log();
      if (vif.log_count !== (STAGE_LOG_W + 1)'(model.rows.size())) begin
        fail($sformatf("log count %0d, model %0d", vif.log_count, model.rows.size()));
      end
      if (vif.staged_ports !== model.staged_ports()) begin
        fail($sformatf("staged ports %b, model %b", vif.staged_ports, model.staged_ports()));
      end
      foreach (model.rows[r]) begin
        row_t row = model.rows[r];
        cycle();
        vif.log_rd_idx = STAGE_LOG_W'(r);
        #1;
        if (vif.log_rd_pcp !== row.pcp || vif.log_rd_key !== row.key
            || vif.log_rd_old_valid !== row.old_valid || vif.log_rd_new_valid !== row.new_valid
            || (row.old_valid && vif.log_rd_old !== row.old_dest)
            || (row.new_valid && vif.log_rd_new !== row.new_dest)) begin
          fail($sformatf(
               "log row %0d: pcp %0b key %05h old %0b/%h new %0b/%h, model %p",
               r,
               vif.log_rd_pcp,
               vif.log_rd_key,
               vif.log_rd_old_valid,
               vif.log_rd_old,
               vif.log_rd_new_valid,
               vif.log_rd_new,
               row
               ));
        end
      end
    endtask

    function lub_stage_req_t flow_req(lub_flow_key_t key, bit remove = 1'b0);
      lub_stage_req_t req;
      req.cmd = STAGE_CMD_FLOW;
      req.key = key;
      req.remove = remove;
      req.dest = remove ? lub_dest_t'($urandom) : random_dest();
      return req;
    endfunction

    function lub_stage_req_t pcp_req(int port, int prio);
      lub_stage_req_t req;
      req.cmd = STAGE_CMD_PCP;
      req.key = {4'(port), 13'd0, 3'(prio)};
      req.remove = 1'b0;
      req.dest = random_dest();
      return req;
    endfunction

    function lub_stage_req_t abort_req();
      lub_stage_req_t req;
      req = '0;
      req.cmd = STAGE_CMD_ABORT;
      req.key = 20'($urandom);
      return req;
    endfunction

    // a key of a given port whose bucket is the given one
    function lub_flow_key_t colliding_key(logic [7:0] bucket, int port);
      logic [7:0] high;
      high = 8'($urandom);
      return {4'(port), high, bucket ^ high ^ {4'(port), 4'(port)}};
    endfunction

    function lub_flow_key_t fresh_key(logic [7:0] bucket, int port);
      lub_flow_key_t key;
      do
      key = colliding_key(bucket, port);
      while (model.has(
          0, key
      ) || model.has(
          1, key
      ) || model.find_row(
          1'b0, key
      ) >= 0);
      return key;
    endfunction

    // commit: new epoch, old frames drain, then replay
    task commit(bit try_stage = 1'b0, bit race = 1'b0, int race_kind = 0, bit early_release = 1'b0);
      lub_epoch_t old_epoch;
      lub_stage_req_t late_req;
      bit late_done;
      int waited;
      while (vif.stage_busy) cycle();
      old_epoch = shared.epoch;
      if (race) begin
        stage(flow_req(fresh_key(8'($urandom), $urandom_range(NUM_PORTS - 1))), 1'b1, race_kind);
      end else begin
        cycle();
        shared.epoch = shared.epoch + 1'b1;
        vif.epoch = shared.epoch;
        vif.commit_pending = 1'b1;
        pending = 1'b1;
      end
      if (try_stage) begin
        stage(flow_req(fresh_key(8'($urandom), $urandom_range(NUM_PORTS - 1))));
        stage(abort_req());
        stage(pcp_req($urandom_range(NUM_PORTS - 1), $urandom_range(7)));
      end
      waited = 0;
      while (traffic[DIR_UL].holds_old_epoch(
          shared.epoch
      ) || traffic[DIR_DL].holds_old_epoch(
          shared.epoch
      )) begin
        cycle();
        #1;
        if (++waited > DRAIN_TIMEOUT) $fatal(1, "frames of epoch %04h did not drain", old_epoch);
      end
      while (vif.stage_busy) cycle();
      cycle();
      vif.replay = 1'b1;

      // a request in the cycle of the replay pulse, with the commit already released, is refused
      late_done  = !early_release;
      if (early_release) begin
        late_req = flow_req(fresh_key(8'($urandom), $urandom_range(NUM_PORTS - 1)));
        vif.commit_pending = 1'b0;
        vif.stage_valid = 1'b1;
        vif.stage_req = late_req;
      end
      cycle();
      vif.replay = 1'b0;
      vif.stage_valid = 1'b0;
      waited = 0;
      do begin
        cycle();
        #1;
        if (!vif.stage_busy && !vif.replay_done) fail("stage_busy low during replay");
        if (vif.stage_done) begin
          if (late_done) fail("stage_done during replay");
          if (vif.stage_err !== STAGE_ERR_BUSY)
            fail($sformatf("request at the replay pulse ended with %s", vif.stage_err.name()));
          late_done = 1'b1;
          err_count[int'(STAGE_ERR_BUSY)]++;
        end
        if (++waited > REPLAY_TIMEOUT) $fatal(1, "replay did not end");
      end while (!vif.replay_done);
      if (!late_done) fail("no stage_done for the request at the replay pulse");
      model.replay(shared.epoch[0]);
      replays++;
      cycle();
      #1;
      if (vif.replay_done) fail("replay_done longer than one cycle");
      check_log();
      vif.commit_pending = 1'b0;
      pending = 1'b0;
    endtask

    task directed();
      lub_flow_key_t bucket_keys[$];
      lub_flow_key_t key;
      logic [7:0] full_bucket;
      lub_stage_req_t req;

      // argument errors and an absent remove
      stage(flow_req({4'd10, 16'($urandom)}));
      stage(flow_req({4'd15, 16'($urandom)}));
      req = pcp_req(2, 3);
      req.key[9] = 1'b1;
      stage(req);
      req = pcp_req(9, 1);
      req.remove = 1'b1;
      stage(req);
      req = '0;
      stage(req);
      stage(flow_req(fresh_key(8'h00, 1), 1'b1));

      // pcp entries, one of them staged twice
      stage(pcp_req(0, 5));
      stage(pcp_req(8, 0));
      stage(pcp_req(0, 5));

      // four ways of one bucket, then the whole cam with keys of the same bucket
      full_bucket = 8'($urandom);
      for (int i = 0; i < WAYS + CAM_ENTRIES; i++) begin
        key = fresh_key(full_bucket, $urandom_range(NUM_PORTS - 1));
        bucket_keys.push_back(key);
        shared.add_key(key);
        stage(flow_req(key));
      end
      if (model.cam_fill(shadow()) != CAM_ENTRIES) fail("directed fill did not reach a full cam");
      stage(flow_req(fresh_key(full_bucket, 3)));
      stage(flow_req(fresh_key(full_bucket ^ 8'h01, 9)));

      // update in place and remove of a cam entry, then fill the log
      stage(flow_req(bucket_keys[WAYS+2]));
      stage(flow_req(bucket_keys[1]));
      while (model.rows.size() < LOG_ROWS) begin
        key = fresh_key(8'($urandom), $urandom_range(NUM_PORTS - 1));
        shared.add_key(key);
        stage(flow_req(key));
      end
      stage(flow_req(fresh_key(full_bucket ^ 8'h80, 4)));
      stage(pcp_req(7, 7));
      stage(flow_req(bucket_keys[WAYS+5], 1'b1));
      stage(flow_req(bucket_keys[WAYS+5]));
      stage(flow_req(bucket_keys[WAYS+5], 1'b1));
      stage(flow_req(fresh_key(full_bucket, 0)));

      // refused while the commit is pending, then replay
      commit(1'b1);

      // the cam slot freed above takes one more key of the full bucket
      key = fresh_key(full_bucket, 6);
      shared.add_key(key);
      stage(flow_req(key));
      stage(flow_req(fresh_key(full_bucket, 7)));
      commit();

      // a removed cam entry staged again after its commit counts as added
      stage(flow_req(bucket_keys[WAYS+3], 1'b1));
      commit();
      stage(flow_req(bucket_keys[WAYS+3]));
      commit();

      // abort, then a commit with nothing staged shows the shadow bank restored
      stage(flow_req(bucket_keys[0], 1'b1));
      stage(flow_req(bucket_keys[WAYS]));
      stage(pcp_req(8, 0));
      stage(flow_req(fresh_key(full_bucket ^ 8'h22, 5)));
      stage(abort_req());
      repeat (50) cycle();
      commit();
      repeat (100) cycle();

      // a first cell in every cycle of both directions leaves the replay no idle read port
      for (int i = 0; i < 12; i++) begin
        key = fresh_key(8'($urandom), $urandom_range(NUM_PORTS - 1));
        shared.add_key(key);
        stage(flow_req(key));
      end
      shared.saturate = 1'b1;
      commit();
      shared.saturate = 1'b0;

      // a commit taken in the cycle after a request refuses it
      commit(1'b0, 1'b1, 0);
      commit(1'b0, 1'b1, 1);
      stage(flow_req(fresh_key(8'($urandom), 2)));
      commit(1'b0, 1'b0, 0, 1'b1);
    endtask

    task random_phase(int steps);
      lub_flow_key_t key;
      int port;
      int pick;
      for (int s = 0; s < steps; s++) begin
        if (s % 40 == 0) begin
          shared.ready_pct = 20 + $urandom_range(80);
          shared.load_pct  = 30 + $urandom_range(70);
        end
        pick = $urandom_range(99);
        port = $urandom_range(NUM_PORTS - 1);
        if (pick < 45) begin
          if (shared.pool[port].size() > 0 && $urandom_range(1) == 1) begin
            key = shared.pool[port][$urandom_range(shared.pool[port].size()-1)];
          end else begin
            key = fresh_key(($urandom_range(1) == 1) ? 8'($urandom_range(3)) : 8'($urandom), port);
            shared.add_key(key);
          end
          stage(flow_req(key, $urandom_range(99) < 25));
        end else if (pick < 55) begin
          stage(pcp_req(port, $urandom_range(7)));
        end else if (pick < 60) begin
          stage(flow_req({4'(10 + $urandom_range(5)), 16'($urandom)}));
        end else if (pick < 65) begin
          stage(abort_req());
        end else if (pick < 78) begin
          commit($urandom_range(3) == 0);
        end else begin
          repeat ($urandom_range(20)) cycle();
        end
      end
    endtask

    task run();
      reset();
      shared.ready_pct = 70;
      shared.load_pct  = 90;
      fork
        traffic[DIR_UL].run();
        traffic[DIR_DL].run();
      join_none
      directed();
      random_phase(500);
      commit();

      // no new frames, everything delivered
      shared.stop = 1'b1;
      shared.ready_pct = 100;
      repeat (5000) begin
        cycle();
        if (traffic[DIR_UL].idle() && traffic[DIR_DL].idle()) break;
      end
      repeat (5) cycle();
      for (int d = 0; d < NUM_DIRS; d++) begin
        if (!traffic[d].idle())
          fail($sformatf("dir %0d: %0d cells not delivered", d, traffic[d].expect_cell.size()));
        $display("dir %0d: %0d cells in, %0d out", d, traffic[d].cells_in, traffic[d].cells_out);
      end
      report();
    endtask

    task report();
      string names[6] = '{"OK", "FULL", "LOG", "BUSY", "ARG", "ABSENT"};
      $display(
          "commands %0d, aborts %0d, replays %0d, flow hits bank0 %0d bank1 %0d, cam hits %0d, stalls %0d",
          commands, aborts, replays, shared.flow_hits[0], shared.flow_hits[1], shared.cam_hits,
          shared.stalls);
      for (int e = 0; e < 6; e++) begin
        $display("  %s %0d", names[e], err_count[e]);
        if (err_count[e] == 0) fail($sformatf("no command ended with %s", names[e]));
      end
      if (aborts < 2) fail("fewer than two aborts");
      if (replays < 5) fail("fewer than five replays");
      if (shared.flow_hits[0] == 0 || shared.flow_hits[1] == 0) fail("flow hits missing in a bank");
      if (shared.cam_hits == 0) fail("no lookup hit the cam");
      if (shared.stalls == 0) fail("no output stall");
      if (traffic[DIR_UL].cells_out < 1000 || traffic[DIR_DL].cells_out < 1000)
        fail("too little traffic");
      if (shared.errors == 0) $display("TEST PASSED");
      else $fatal(1, "TEST FAILED with %0d errors", shared.errors);
    endtask
  endclass

endpackage
