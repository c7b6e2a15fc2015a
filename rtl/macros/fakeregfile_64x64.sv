module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem_q[64];

  // a set mask bit writes its bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
    end
  end

  // a read of the word being written returns the old word, and idle cycles leave the read data
  // unknown, which the platform does not specify
  always_ff @(posedge rclk) begin
    rdata_out <= ren_in ? mem_q[raddr_in] : 'x;
  end

endmodule
