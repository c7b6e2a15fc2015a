`include "lub_assert.svh"

module lub_qm_slots #(
    parameter  int unsigned SLOTS  = 1024,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // slot taken in this cycle, and whether one can be taken in the next
    input  logic              take_i,
    output logic [SLOT_W-1:0] take_slot_o,
    output logic              avail_o,
    // slot given back
    input  logic              put_i,
    input  logic [SLOT_W-1:0] put_slot_i
);

  localparam int unsigned COUNT_W = SLOT_W + 1;
  localparam int unsigned NUM_STAGED = 2;

  // slots never handed out
  logic [COUNT_W-1:0] fresh_q;
  logic               fresh_left;

  assign fresh_left = (32'(fresh_q) < SLOTS);

  // slots given back, in a memory queue
  function automatic logic [SLOT_W-1:0] advance(logic [SLOT_W-1:0] ptr);
    return (32'(ptr) == SLOTS - 1) ? '0 : ptr + SLOT_W'(1);
  endfunction

  logic [ SLOT_W-1:0] wr_ptr_q;
  logic [ SLOT_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] stored_q;
  logic               stored_rd;
  logic [ SLOT_W-1:0] stored_data;

  lub_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(SLOT_W)
  ) u_returned (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (put_i),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(put_slot_i),
      .rd_en_i  (stored_rd),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(stored_data)
  );

  // two staged slots, refilled one per cycle from the fresh range or the memory
  logic [NUM_STAGED-1:0][SLOT_W-1:0] staged_q;
  logic [NUM_STAGED-1:0][SLOT_W-1:0] staged_d;
  logic [           1:0]             staged_count_q;
  logic [           1:0]             staged_count_d;
  logic                              fill;
  logic                              fill_q;
  logic                              fill_fresh_q;
  logic [    SLOT_W-1:0]             fill_slot_q;
  logic [           1:0]             after_take;
  logic [    SLOT_W-1:0]             arrival;

  assign after_take  = staged_count_q + 2'(fill_q) - 2'(take_i);
  assign avail_o     = (after_take != '0);
  assign take_slot_o = staged_q[0];
  assign fill        = (after_take < 2'(NUM_STAGED)) && (fresh_left || (stored_q != '0));
  assign stored_rd   = fill && !fresh_left;
  assign arrival     = fill_fresh_q ? fill_slot_q : stored_data;

  always_comb begin
    logic [1:0] kept;
    staged_d = staged_q;
    kept     = staged_count_q;
    if (take_i) begin
      staged_d[0] = staged_q[1];
      kept        = kept - 2'd1;
    end
    staged_count_d = kept;
    if (fill_q) begin
      staged_d[kept[0]] = arrival;
      staged_count_d    = kept + 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q        <= '0;
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      stored_q       <= '0;
      staged_count_q <= '0;
      fill_q         <= 1'b0;
      fill_fresh_q   <= 1'b0;
    end else begin
      staged_count_q <= staged_count_d;
      fill_q         <= fill;
      fill_fresh_q   <= fresh_left;
      if (fill && fresh_left) begin
        fresh_q <= fresh_q + COUNT_W'(1);
      end
      if (put_i) begin
        wr_ptr_q <= advance(wr_ptr_q);
      end
      if (stored_rd) begin
        rd_ptr_q <= advance(rd_ptr_q);
      end
      stored_q <= stored_q + COUNT_W'(put_i) - COUNT_W'(stored_rd);
    end
  end

  always_ff @(posedge clk_i) begin
    staged_q    <= staged_d;
    fill_slot_q <= fresh_q[SLOT_W-1:0];
  end

  `LUB_ASSERT(TakeHasSlot, take_i |-> (staged_count_q != '0))
  `LUB_ASSERT(StagedFits, 32'(staged_count_q) <= NUM_STAGED)
  `LUB_ASSERT(StoredWereHandedOut, stored_q <= fresh_q)
  `LUB_ASSERT(FreshInRange, 32'(fresh_q) <= SLOTS)
  `LUB_ASSERT(PutInRange, put_i |-> (32'(put_slot_i) < SLOTS))

`ifndef SYNTHESIS
  // a slot is handed out only while nobody holds it, and given back only by its holder
  logic [SLOTS-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      if (take_i) begin
        held_q[take_slot_o] <= 1'b1;
      end
      if (put_i) begin
        held_q[put_slot_i] <= 1'b0;
      end
    end
  end

  `LUB_ASSERT(TakeOfFreeSlot, take_i |-> !held_q[take_slot_o])
  `LUB_ASSERT(PutOfHeldSlot, put_i |-> held_q[put_slot_i])
`endif

endmodule
