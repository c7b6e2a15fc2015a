`include "lub_assert.svh"

module lub_ram_sp #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
`ifdef LUB_RAM_MACROS
    parameter  bit          MACROS = 1'b1,
`else
    parameter  bit          MACROS = 1'b0,
`endif
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              wr_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // arrays up to this size stay in registers
  localparam int unsigned FLOP_BITS = 4096;

  if (!MACROS || (DEPTH * WIDTH <= FLOP_BITS)) begin : g_flops

    // behavioural model
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (wr_i) begin
          mem_q[addr_i] <= wr_data_i;
        end else begin
          rd_data_q <= (32'(addr_i) < DEPTH) ? mem_q[addr_i] : '0;
        end
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_macros
`ifdef LUB_RAM_MACROS

    // tiles of fakeram7_64x256
    localparam int unsigned TILE_DEPTH = 64;
    localparam int unsigned TILE_WIDTH = 256;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned DEPTH_TILES = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned WIDTH_TILES = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned SELECT_W = (DEPTH_TILES > 1) ? $clog2(DEPTH_TILES) : 1;
    localparam int unsigned FULL_ADDR_W = TILE_ADDR_W + SELECT_W;
    localparam int unsigned FULL_WIDTH = WIDTH_TILES * TILE_WIDTH;

    logic [FULL_ADDR_W-1:0] full_addr;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [SELECT_W-1:0] select;
    logic [FULL_WIDTH-1:0] full_wr_data;
    logic [FULL_WIDTH-1:0] tile_rd_data[DEPTH_TILES];
    logic [WIDTH-1:0] macro_rd_data;
    logic read_q;
    logic [WIDTH-1:0] held_rd_data_q;

    assign full_addr = FULL_ADDR_W'(addr_i);
    assign tile_addr = full_addr[TILE_ADDR_W-1:0];
    assign select = full_addr[FULL_ADDR_W-1:TILE_ADDR_W];
    assign full_wr_data = FULL_WIDTH'(wr_data_i);

    for (genvar row = 0; row < DEPTH_TILES; row++) begin : g_row
      for (genvar column = 0; column < WIDTH_TILES; column++) begin : g_column
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (en_i && (32'(select) == row)),
            .we_in  (wr_i),
            .addr_in(tile_addr),
            .wd_in  (full_wr_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (tile_rd_data[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // the tile read last drives the output
    if (DEPTH_TILES == 1) begin : g_one_row
      assign macro_rd_data = WIDTH'(tile_rd_data[0]);
    end else begin : g_rows
      logic [  SELECT_W-1:0] select_q;
      logic [FULL_WIDTH-1:0] row_rd_data[2**SELECT_W];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          select_q <= '0;
        end else if (en_i && !wr_i) begin
          select_q <= select;
        end
      end

      for (genvar row = 0; row < 2 ** SELECT_W; row++) begin : g_pad
        if (row < DEPTH_TILES) begin : g_tile
          assign row_rd_data[row] = tile_rd_data[row];
        end else begin : g_empty
          assign row_rd_data[row] = '0;
        end
      end

      assign macro_rd_data = WIDTH'(row_rd_data[select_q]);
    end

    // hold the read data between reads, which the macros do not promise
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
      end else begin
        read_q <= en_i && !wr_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        held_rd_data_q <= macro_rd_data;
      end
    end

    assign rd_data_o = read_q ? macro_rd_data : held_rd_data_q;

`else
    $error("lub_ram_sp: the macro path needs LUB_RAM_MACROS");
`endif
  end

  `LUB_ASSERT(AddrInRange, en_i |-> (32'(addr_i) < DEPTH))

endmodule
