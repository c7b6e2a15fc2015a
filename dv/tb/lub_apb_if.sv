`timescale 1ns / 1ps

interface lub_apb_if (
    input logic pclk
);
  logic        presetn;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        irq;

  // pclk at 10 ns in place of 7 ns
  bit          slow_clock;

  // a falling edge at the start resets the asynchronous flops before the first clock
  initial begin
    presetn = 1'b1;
    #0.5 presetn = 1'b0;
  end

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end
endinterface
