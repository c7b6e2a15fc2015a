`timescale 1ns / 1ps

interface lub_port_if (
    input logic clk,
    input logic rst_n
);
  localparam int MaxBytes = 64;

  // ingress stream
  logic [8*MaxBytes-1:0] s_tdata;
  logic [  MaxBytes-1:0] s_tkeep;
  logic                  s_tlast;
  logic                  s_tuser;
  logic                  s_tvalid;
  logic                  s_tready;

  // egress stream
  logic [8*MaxBytes-1:0] m_tdata;
  logic [  MaxBytes-1:0] m_tkeep;
  logic                  m_tlast;
  logic [          15:0] m_tuser;
  logic                  m_tvalid;
  logic                  m_tready;

  // preemptable egress stream
  logic [8*MaxBytes-1:0] pm_tdata;
  logic [  MaxBytes-1:0] pm_tkeep;
  logic                  pm_tlast;
  logic [          15:0] pm_tuser;
  logic                  pm_tvalid;
  logic                  pm_tready;

  // flow control
  logic [           7:0] pause;
  logic [           7:0] xoff;

  // hold request to the MAC merge sublayer
  logic                  hold;

  initial begin
    s_tdata  = '0;
    s_tkeep  = '0;
    s_tlast  = 1'b0;
    s_tuser  = 1'b0;
    s_tvalid = 1'b0;
    m_tready = 1'b1;
    pm_tready = 1'b1;
    pause    = '0;
  end
endinterface
