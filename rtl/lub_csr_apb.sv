`include "lub_assert.svh"

module lub_csr_apb
  import lub_pkg::*;
(
    input  logic                    pclk_i,
    input  logic                    presetn_i,
    // register port
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    output logic                    pready_o,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pslverr_o,
    // bridge, request side
    output logic                    apb_alive_o,
    output logic                    req_o,
    output logic                    req_write_o,
    output logic [  APB_ADDR_W-1:0] req_addr_o,
    output logic [  APB_DATA_W-1:0] req_wdata_o,
    output logic [APB_DATA_W/8-1:0] req_strb_o,
    input  logic                    ack_i,
    input  logic [  APB_DATA_W-1:0] ack_rdata_i,
    input  logic                    ack_err_i,
    input  logic                    core_ready_i
);

  typedef enum logic [1:0] {
    APB_SYNC    = 2'd0,
    APB_IDLE    = 2'd1,
    APB_REQUEST = 2'd2,
    APB_RELEASE = 2'd3
  } apb_state_e;

  logic rst_n;
  logic ack;
  logic core_ready;
  apb_state_e state_q, state_d;
  logic req_q, req_d;
  logic alive_q;
  logic pready_q, pready_d;
  logic pslverr_q, pslverr_d;
  logic [APB_DATA_W-1:0] prdata_q, prdata_d;
  logic start;
  logic req_write_q;
  logic [APB_ADDR_W-1:0] req_addr_q;
  logic [APB_DATA_W-1:0] req_wdata_q;
  logic [APB_DATA_W/8-1:0] req_strb_q;

  lub_reset_sync u_reset_sync (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .rst_no(rst_n)
  );

  // the acknowledge reads high out of reset, so a stale one is waited out before the first request
  lub_sync2 #(
      .RESET_VALUE(1'b1)
  ) u_ack_sync (
      .clk_i (pclk_i),
      .rst_ni(rst_n),
      .d_i   (ack_i),
      .q_o   (ack)
  );

  lub_sync2 #(
      .RESET_VALUE(1'b0)
  ) u_ready_sync (
      .clk_i (pclk_i),
      .rst_ni(rst_n),
      .d_i   (core_ready_i),
      .q_o   (core_ready)
  );

  // access sequence
  assign start = psel_i && !pready_q;

  always_comb begin
    state_d = state_q;
    req_d = req_q;
    pready_d = 1'b0;
    pslverr_d = 1'b0;
    prdata_d = '0;

    unique case (state_q)
      APB_SYNC: begin
        if (!ack) begin
          state_d = APB_IDLE;
        end
      end

      APB_IDLE: begin
        if (start) begin
          if (core_ready) begin
            state_d = APB_REQUEST;
            req_d   = 1'b1;
          end else begin
            pready_d  = 1'b1;
            pslverr_d = 1'b1;
          end
        end
      end

      APB_REQUEST: begin
        if (ack) begin
          state_d = APB_RELEASE;
          req_d = 1'b0;
          pready_d = 1'b1;
          pslverr_d = ack_err_i;
          prdata_d = ack_rdata_i;
        end else if (!core_ready) begin
          // the core went into reset, so give up without waiting for it
          state_d = APB_RELEASE;
          req_d = 1'b0;
          pready_d = 1'b1;
          pslverr_d = 1'b1;
        end
      end

      APB_RELEASE: begin
        if (!ack) begin
          state_d = APB_IDLE;
        end
      end

      default: state_d = APB_SYNC;
    endcase
  end

  always_ff @(posedge pclk_i or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= APB_SYNC;
      req_q <= 1'b0;
      alive_q <= 1'b0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      state_q <= state_d;
      req_q <= req_d;
      alive_q <= 1'b1;
      pready_q <= pready_d;
      pslverr_q <= pslverr_d;
      prdata_q <= prdata_d;
    end
  end

  // no reset, since the bridge samples the request under its synchronized request and alive
  // flags, which still read high for two core edges after a register-domain reset
  always_ff @(posedge pclk_i) begin
    if (state_q == APB_IDLE && start) begin
      req_write_q <= pwrite_i;
      req_addr_q  <= paddr_i;
      req_wdata_q <= pwdata_i;
      req_strb_q  <= pwrite_i ? pstrb_i : '0;
    end
  end

  assign pready_o = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o = prdata_q;
  assign apb_alive_o = alive_q;
  assign req_o = req_q;
  assign req_write_o = req_write_q;
  assign req_addr_o = req_addr_q;
  assign req_wdata_o = req_wdata_q;
  assign req_strb_o = req_strb_q;

  `LUB_ASSERT(RequestPayloadStable, req_q |=> !req_q || $stable
                                    ({req_write_q, req_addr_q, req_wdata_q, req_strb_q}), pclk_i,
              rst_n)
  `LUB_ASSERT(ReadyOnePulse, pready_q |=> !pready_q, pclk_i, rst_n)
  `LUB_ASSERT(ReadyInAccessPhase, pready_q |-> psel_i && penable_i, pclk_i, rst_n)
  `LUB_ASSERT(RequestPayloadKnown, req_q |-> !$isunknown({req_write_q, req_addr_q, req_wdata_q,
                                                          req_strb_q}), pclk_i, rst_n)
  `LUB_ASSERT(AckPayloadKnown, state_q == APB_REQUEST && ack |-> !$isunknown
                               ({ack_rdata_i, ack_err_i}), pclk_i, rst_n)
  `LUB_ASSERT(RequestOnlyAfterIdle, $rose(req_q) |-> $past(state_q == APB_IDLE && !ack), pclk_i,
              rst_n)

endmodule
