`timescale 1ns / 1ps

interface lub_ctrl_if (
    input logic clk
);
  logic rst_n;

  // a falling edge at the start resets the asynchronous flops before the first clock
  initial begin
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
  end
endinterface
