module tb_qm_count
  import lub_pkg::*;
#(
    parameter int unsigned CELLS  = 64,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned COPIES_W = $clog2(NUM_RU + 1);
  localparam int unsigned LATENCY = 8;

  logic                        clk = 1'b0;
  logic                        rst_n;
  logic                        init_done;
  logic                        rel_valid;
  lub_release_t                rel;
  logic         [  NUM_RU-1:0] rel_members;
  logic                        walk_valid;
  lub_ptr_t                    walk_ptr;
  logic         [COPIES_W-1:0] walk_copies;
  lub_charge_t                 walk_charge;
  logic                        walk_room;
  logic                        idle;
  logic                        free_valid;
  lub_ptr_t                    free_ptr;
  lub_charge_t                 free_chg;
  logic                        walk_free_valid;
  lub_ptr_t                    walk_free_ptr;
  lub_charge_t                 walk_free_chg;

  always #1 clk = !clk;

  lub_qm_count #(
      .CELLS(CELLS)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_done_o      (init_done),
      .rel_valid_i      (rel_valid),
      .rel_i            (rel),
      .rel_members_i    (rel_members),
      .walk_valid_i     (walk_valid),
      .walk_ptr_i       (walk_ptr),
      .walk_copies_i    (walk_copies),
      .walk_charge_i    (walk_charge),
      .walk_room_o      (walk_room),
      .idle_o           (idle),
      .free_valid_o     (free_valid),
      .free_ptr_o       (free_ptr),
      .chg_o            (free_chg),
      .walk_free_valid_o(walk_free_valid),
      .walk_free_ptr_o  (walk_free_ptr),
      .walk_chg_o       (walk_free_chg)
  );

  // cells of the model: copies of a multicast cell, or 0 for a cell freed at once
  int          copies       [CELLS];
  int          issued       [CELLS];
  bit          live         [CELLS];
  lub_charge_t charge       [CELLS];
  int          due_cycle    [CELLS];
  int          due_port     [CELLS];
  int          free_cells   [    $];
  int          errors;
  int          cycle;
  int          frees        [    2];
  int          walk_sent;
  int          walk_wanted;
  int          walk_refused;
  int          meets;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic logic [NUM_RU-1:0] mask_of(int count);
    logic [NUM_RU-1:0] mask;
    int ports[$];
    for (int p = 0; p < int'(NUM_RU); p++) ports.push_back(p);
    ports.shuffle();
    mask = '0;
    for (int i = 0; i < count; i++) mask[ports[i]] = 1'b1;
    return mask;
  endfunction

  // a few cells at a time, so that both lanes often meet on one cell or one bank
  function automatic int open_cell(bit counted);
    int pick;
    int c;
    if (free_cells.size() == 0) return -1;
    pick = $urandom_range(free_cells.size() - 1);
    c = free_cells[pick];
    free_cells.delete(pick);
    copies[c] = counted ? $urandom_range(NUM_RU, 1) : 0;
    issued[c] = 0;
    live[c] = 1'b1;
    charge[c] = lub_charge_t'({$urandom, $urandom});
    due_cycle[c] = -1;
    return c;
  endfunction

  int open_list[$];

  function automatic int pick_read(bit other_lane_cell, int other);
    if (other_lane_cell && other >= 0 && live[other] && copies[other] > issued[other]) begin
      return other;
    end
    foreach (open_list[i]) begin
      int c;
      c = open_list[i];
      if (live[c] && copies[c] > issued[c] && $urandom_range(1) == 0) return c;
    end
    return -1;
  endfunction

  // one read of cell c by a lane; port 0 is the release lane, port 1 the walk lane
  function automatic void read_cell(int c, int port);
    issued[c]++;
    if (issued[c] == copies[c]) begin
      due_cycle[c] = cycle;
      due_port[c]  = port;
      foreach (open_list[i]) begin
        if (open_list[i] == c) begin
          open_list.delete(i);
          break;
        end
      end
    end
  endfunction

  function automatic void check_free(int port, lub_ptr_t ptr, lub_charge_t chg);
    int c;
    c = int'(ptr);
    if (c >= int'(CELLS) || !live[c] || due_cycle[c] < 0) begin
      fail($sformatf("port %0d freed cell %0d, which is not due", port, c));
      return;
    end
    if (copies[c] == 0 && due_port[c] != port) begin
      fail($sformatf("cell %0d without copies freed on port %0d", c, port));
    end
    if (chg != charge[c]) fail($sformatf("cell %0d freed with another charge", c));
    live[c] = 1'b0;
    frees[port]++;
    free_cells.push_back(c);
  endfunction

  initial begin
    int release_cell;
    int walk_cell;
    int lane_meets;
    errors = 0;
    cycle = 0;
    walk_sent = 0;
    walk_wanted = 0;
    walk_refused = 0;
    meets = 0;
    frees = '{0, 0};
    for (int c = 0; c < int'(CELLS); c++) begin
      live[c] = 1'b0;
      free_cells.push_back(c);
    end
    walk_cell = -1;
    lane_meets = 0;
    rst_n = 1'b0;
    rel_valid = 1'b0;
    rel = '0;
    rel_members = '0;
    walk_valid = 1'b0;
    walk_ptr = '0;
    walk_copies = '0;
    walk_charge = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);

    for (int n = 0; n < int'(CYCLES); n++) begin
      @(negedge clk);
      cycle++;

      // frees of the last cycle
      if (free_valid) check_free(0, free_ptr, free_chg);
      if (walk_free_valid) check_free(1, walk_free_ptr, walk_free_chg);
      for (int c = 0; c < int'(CELLS); c++) begin
        if (live[c] && due_cycle[c] >= 0 && cycle - due_cycle[c] > int'(LATENCY)) begin
          fail($sformatf("cell %0d not freed %0d cycles after its last read", c, LATENCY));
          live[c] = 1'b0;
          free_cells.push_back(c);
        end
      end
      while (open_list.size() < 6 && free_cells.size() > 8) begin
        open_list.push_back(open_cell(1'b1));
      end

      // a release in every cycle, of a multicast cell when one is open
      rel_valid = 1'b1;
      rel = lub_release_t'({$urandom, $urandom});
      // the cell the walker sent in the last cycle reaches the counts with this release
      release_cell = pick_read($urandom_range(1) == 0, walk_cell);
      if (release_cell < 0 || $urandom_range(9) == 0) begin
        release_cell = open_cell(1'b0);
      end
      if (release_cell < 0) begin
        fail("no cell left to release");
        rel_valid = 1'b0;
      end else begin
        rel.ptr = lub_ptr_t'(release_cell);
        rel.budget = charge[release_cell].budget;
        rel.acct = charge[release_cell].acct;
        rel.mcast = copies[release_cell] != 0;
        rel_members = mask_of(copies[release_cell]);
        if (copies[release_cell] == 0) begin
          due_cycle[release_cell] = cycle;
          due_port[release_cell]  = 0;
        end else begin
          read_cell(release_cell, 0);
        end
      end

      if (release_cell >= 0 && release_cell == walk_cell && copies[release_cell] != 0) lane_meets++;

      // the walker sends a cell whenever the counts have room, often the released one
      walk_valid = 1'b0;
      walk_cell  = -1;
      walk_wanted++;
      if (!walk_room) begin
        walk_refused++;
      end else begin
        walk_cell = pick_read($urandom_range(3) == 0, release_cell);
        if (walk_cell == release_cell && walk_cell >= 0) meets++;
        if (walk_cell < 0) walk_cell = -1;
        if (walk_cell < 0 || $urandom_range(9) == 0) walk_cell = open_cell(1'b0);
        if (walk_cell >= 0) begin
          walk_valid = 1'b1;
          walk_ptr = lub_ptr_t'(walk_cell);
          walk_copies = COPIES_W'(copies[walk_cell]);
          walk_charge = charge[walk_cell];
          walk_sent++;
          if (copies[walk_cell] == 0) begin
            due_cycle[walk_cell] = cycle;
            due_port[walk_cell]  = 1;
          end else begin
            read_cell(walk_cell, 1);
          end
        end
      end
    end

    // drain
    @(negedge clk);
    rel_valid  = 1'b0;
    walk_valid = 1'b0;
    repeat (int'(LATENCY) + 4) begin
      cycle++;
      if (free_valid) check_free(0, free_ptr, free_chg);
      if (walk_free_valid) check_free(1, walk_free_ptr, walk_free_chg);
      @(negedge clk);
    end
    for (int c = 0; c < int'(CELLS); c++) begin
      if (live[c] && due_cycle[c] >= 0) fail($sformatf("cell %0d never freed", c));
    end
    if (!idle) fail("counts not idle at the end");

    $display("releases: %0d cycles in a row, walked cells sent: %0d of %0d cycles", CYCLES,
             walk_sent, walk_wanted);
    $display(
        "frees: %0d by the release lane, %0d by the walk lane, %0d cells sent after a read, %0d read in the cycle of their count",
        frees[0], frees[1], meets, lane_meets);
    if (walk_refused != 0)
      fail($sformatf("the walker waited %0d cycles for the counts", walk_refused));
    if (meets == 0 || lane_meets == 0 || frees[1] == 0) begin
      fail("the lanes never met or the walk lane never freed");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
