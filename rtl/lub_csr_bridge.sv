`include "lub_assert.svh"

module lub_csr_bridge
  import lub_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    init_done_i,
    output logic                    core_ready_o,
    // bridge, acknowledge side
    input  logic                    apb_alive_i,
    input  logic                    req_i,
    input  logic                    req_write_i,
    input  logic [  APB_ADDR_W-1:0] req_addr_i,
    input  logic [  APB_DATA_W-1:0] req_wdata_i,
    input  logic [APB_DATA_W/8-1:0] req_strb_i,
    output logic                    ack_o,
    output logic [  APB_DATA_W-1:0] ack_rdata_o,
    output logic                    ack_err_o,
    // register file
    output logic                    acc_valid_o,
    output logic                    acc_write_o,
    output logic [  APB_ADDR_W-1:0] acc_addr_o,
    output logic [  APB_DATA_W-1:0] acc_wdata_o,
    output logic [APB_DATA_W/8-1:0] acc_strb_o,
    input  logic                    rsp_valid_i,
    input  logic [  APB_DATA_W-1:0] rsp_rdata_i,
    input  logic                    rsp_err_i
);

  typedef enum logic [2:0] {
    BRIDGE_SYNC     = 3'd0,
    BRIDGE_IDLE     = 3'd1,
    BRIDGE_BUSY     = 3'd2,
    BRIDGE_ACK      = 3'd3,
    BRIDGE_WAIT_LOW = 3'd4
  } bridge_state_e;

  logic req;
  logic apb_alive;
  bridge_state_e state_q, state_d;
  logic ack_q, ack_d;
  logic ready_q;
  logic low_seen_q, low_seen_d;
  logic gone_seen_q, gone_seen_d;
  logic acc_valid_q, acc_valid_d;
  logic acc_write_q;
  logic [APB_ADDR_W-1:0] acc_addr_q;
  logic [APB_DATA_W-1:0] acc_wdata_q;
  logic [APB_DATA_W/8-1:0] acc_strb_q;
  logic [APB_DATA_W-1:0] ack_rdata_q;
  logic ack_err_q;

  // the request reads high out of reset, so only a fresh rising edge starts an access
  lub_sync2 #(
      .RESET_VALUE(1'b1)
  ) u_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (req_i),
      .q_o   (req)
  );

  lub_sync2 #(
      .RESET_VALUE(1'b0)
  ) u_alive_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (apb_alive_i),
      .q_o   (apb_alive)
  );

  // handshake
  always_comb begin
    state_d = state_q;
    ack_d = 1'b0;
    acc_valid_d = 1'b0;
    low_seen_d = low_seen_q || !req;
    gone_seen_d = gone_seen_q || !apb_alive;

    unique case (state_q)
      BRIDGE_SYNC, BRIDGE_WAIT_LOW: begin
        if (!req) begin
          state_d = BRIDGE_IDLE;
        end
      end

      BRIDGE_IDLE: begin
        if (req) begin
          if (apb_alive) begin
            state_d = BRIDGE_BUSY;
            acc_valid_d = 1'b1;
            low_seen_d = 1'b0;
            gone_seen_d = 1'b0;
          end else begin
            state_d = BRIDGE_WAIT_LOW;
          end
        end
      end

      BRIDGE_BUSY: begin
        if (rsp_valid_i) begin
          // an abandoned request completes here and its response is dropped
          if (low_seen_d) begin
            state_d = BRIDGE_IDLE;
          end else if (gone_seen_d) begin
            state_d = BRIDGE_WAIT_LOW;
          end else begin
            state_d = BRIDGE_ACK;
            ack_d   = 1'b1;
          end
        end
      end

      BRIDGE_ACK: begin
        if (!req) begin
          state_d = BRIDGE_IDLE;
        end else if (!apb_alive) begin
          state_d = BRIDGE_WAIT_LOW;
        end else begin
          ack_d = 1'b1;
        end
      end

      default: state_d = BRIDGE_SYNC;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BRIDGE_SYNC;
      ack_q <= 1'b0;
      ready_q <= 1'b0;
      low_seen_q <= 1'b0;
      gone_seen_q <= 1'b0;
      acc_valid_q <= 1'b0;
      acc_write_q <= 1'b0;
      acc_addr_q <= '0;
      acc_wdata_q <= '0;
      acc_strb_q <= '0;
    end else begin
      state_q <= state_d;
      ack_q <= ack_d;
      ready_q <= init_done_i && (state_q != BRIDGE_SYNC);
      low_seen_q <= low_seen_d;
      gone_seen_q <= gone_seen_d;
      acc_valid_q <= acc_valid_d;
      if (acc_valid_d) begin
        acc_write_q <= req_write_i;
        acc_addr_q  <= req_addr_i;
        acc_wdata_q <= req_wdata_i;
        acc_strb_q  <= req_strb_i;
      end
    end
  end

  // no reset, since the register side samples the response under its synchronized acknowledge,
  // which still reads high for two of its edges after a core reset
  always_ff @(posedge clk_i) begin
    if (state_q == BRIDGE_BUSY && rsp_valid_i) begin
      ack_rdata_q <= rsp_rdata_i;
      ack_err_q   <= rsp_err_i;
    end
  end

  assign core_ready_o = ready_q;
  assign ack_o = ack_q;
  assign ack_rdata_o = ack_rdata_q;
  assign ack_err_o = ack_err_q;
  assign acc_valid_o = acc_valid_q;
  assign acc_write_o = acc_write_q;
  assign acc_addr_o = acc_addr_q;
  assign acc_wdata_o = acc_wdata_q;
  assign acc_strb_o = acc_strb_q;

  `LUB_ASSERT(ResponseOnlyWhenBusy, rsp_valid_i |-> state_q == BRIDGE_BUSY)
  `LUB_ASSERT(AckHeldUntilRelease, ack_q && req && apb_alive |=> ack_q)
  `LUB_ASSERT(AckDataStable, ack_q |=> !ack_q || $stable({ack_rdata_q, ack_err_q}))
  `LUB_ASSERT(OneAccessAtATime, acc_valid_q |-> state_q == BRIDGE_BUSY)
  `LUB_ASSERT(AckPayloadKnown, ack_q |-> !$isunknown({ack_rdata_q, ack_err_q}))
  `LUB_ASSERT(RequestPayloadKnown, acc_valid_d |-> !$isunknown({req_write_i, req_addr_i,
                                                                req_wdata_i, req_strb_i}))

endmodule
