`timescale 1ns / 1ps

interface lub_ctrl_if (
    input logic clk
);
  logic rst_n;
  logic init_done;
  logic [63:0] tod;

  // a falling edge at the start resets the asynchronous flops before the first clock
  initial begin
    rst_n = 1'b1;
    init_done = 1'b0;
    #0.5 rst_n = 1'b0;
  end

  // set by the environment once STATUS.INIT_DONE is read, cleared by every core reset
  always @(negedge rst_n) init_done = 1'b0;
endinterface
