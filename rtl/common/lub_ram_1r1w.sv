`include "lub_assert.svh"

module lub_ram_1r1w #(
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
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // arrays up to this size stay in registers
  localparam int unsigned FLOP_BITS = 4096;

  if (!MACROS || (DEPTH * WIDTH <= FLOP_BITS)) begin : g_flops

    // behavioural model
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    // read-during-write of one address returns the old word
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= (32'(rd_addr_i) < DEPTH) ? mem_q[rd_addr_i] : '0;
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_macros
`ifdef LUB_RAM_MACROS

    // register files of the platform, abstract areas in thousandths of a square micron
    localparam int unsigned LARGE_DEPTH = 64;
    localparam int unsigned LARGE_WIDTH = 64;
    localparam int unsigned LARGE_AREA = 234080;
    localparam int unsigned SMALL_DEPTH = 32;
    localparam int unsigned SMALL_WIDTH = 46;
    localparam int unsigned SMALL_AREA = 102144;

    localparam int unsigned LARGE_TILES =
        ((DEPTH + LARGE_DEPTH - 1) / LARGE_DEPTH) * ((WIDTH + LARGE_WIDTH - 1) / LARGE_WIDTH);
    localparam int unsigned SMALL_TILES =
        ((DEPTH + SMALL_DEPTH - 1) / SMALL_DEPTH) * ((WIDTH + SMALL_WIDTH - 1) / SMALL_WIDTH);

    // the tiling of least area
    localparam bit SMALL = (SMALL_TILES * SMALL_AREA) < (LARGE_TILES * LARGE_AREA);
    localparam int unsigned TILE_DEPTH = SMALL ? SMALL_DEPTH : LARGE_DEPTH;
    localparam int unsigned TILE_WIDTH = SMALL ? SMALL_WIDTH : LARGE_WIDTH;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned DEPTH_TILES = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned WIDTH_TILES = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned SELECT_W = (DEPTH_TILES > 1) ? $clog2(DEPTH_TILES) : 1;
    localparam int unsigned FULL_ADDR_W = TILE_ADDR_W + SELECT_W;
    localparam int unsigned FULL_WIDTH = WIDTH_TILES * TILE_WIDTH;

    logic [FULL_ADDR_W-1:0] full_wr_addr;
    logic [FULL_ADDR_W-1:0] full_rd_addr;
    logic [TILE_ADDR_W-1:0] tile_wr_addr;
    logic [TILE_ADDR_W-1:0] tile_rd_addr;
    logic [SELECT_W-1:0] wr_select;
    logic [SELECT_W-1:0] rd_select;
    logic [FULL_WIDTH-1:0] full_wr_data;
    logic [FULL_WIDTH-1:0] tile_rd_data[DEPTH_TILES];
    logic [WIDTH-1:0] macro_rd_data;
    logic read_q;
    logic [WIDTH-1:0] held_rd_data_q;

    assign full_wr_addr = FULL_ADDR_W'(wr_addr_i);
    assign full_rd_addr = FULL_ADDR_W'(rd_addr_i);
    assign tile_wr_addr = full_wr_addr[TILE_ADDR_W-1:0];
    assign tile_rd_addr = full_rd_addr[TILE_ADDR_W-1:0];
    assign wr_select = full_wr_addr[FULL_ADDR_W-1:TILE_ADDR_W];
    assign rd_select = full_rd_addr[FULL_ADDR_W-1:TILE_ADDR_W];
    assign full_wr_data = FULL_WIDTH'(wr_data_i);

    for (genvar row = 0; row < DEPTH_TILES; row++) begin : g_row
      logic tile_wr_en;
      logic tile_rd_en;

      assign tile_wr_en = wr_en_i && (32'(wr_select) == row);
      assign tile_rd_en = rd_en_i && (32'(rd_select) == row);

      for (genvar column = 0; column < WIDTH_TILES; column++) begin : g_column
        if (SMALL) begin : g_small
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (tile_rd_en),
              .raddr_in (tile_rd_addr),
              .rdata_out(tile_rd_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk_i),
              .wen_in   (tile_wr_en),
              .waddr_in (tile_wr_addr),
              .wdata_in (full_wr_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_large
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (tile_rd_en),
              .raddr_in (tile_rd_addr),
              .rdata_out(tile_rd_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk_i),
              .wen_in   (tile_wr_en),
              .waddr_in (tile_wr_addr),
              .wdata_in (full_wr_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end

    // the tile read last drives the output
    if (DEPTH_TILES == 1) begin : g_one_row
      assign macro_rd_data = WIDTH'(tile_rd_data[0]);
    end else begin : g_rows
      logic [  SELECT_W-1:0] rd_select_q;
      logic [FULL_WIDTH-1:0] row_rd_data [2**SELECT_W];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_select_q <= '0;
        end else if (rd_en_i) begin
          rd_select_q <= rd_select;
        end
      end

      for (genvar row = 0; row < 2 ** SELECT_W; row++) begin : g_pad
        if (row < DEPTH_TILES) begin : g_tile
          assign row_rd_data[row] = tile_rd_data[row];
        end else begin : g_empty
          assign row_rd_data[row] = '0;
        end
      end

      assign macro_rd_data = WIDTH'(row_rd_data[rd_select_q]);
    end

    // hold the read data between reads, which the macros do not promise
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
      end else begin
        read_q <= rd_en_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        held_rd_data_q <= macro_rd_data;
      end
    end

    assign rd_data_o = read_q ? macro_rd_data : held_rd_data_q;

`else
    $error("lub_ram_1r1w: the macro path needs LUB_RAM_MACROS");
`endif
  end

  `LUB_ASSERT(WrAddrInRange, wr_en_i |-> (32'(wr_addr_i) < DEPTH))
  `LUB_ASSERT(RdAddrInRange, rd_en_i |-> (32'(rd_addr_i) < DEPTH))

endmodule
