class lub_apb_driver;
  virtual lub_apb_if vif;
  int timeout_cycles;
  int poll_limit;
  bit busy;
  longint accesses;
  bit last_error;
  bit last_aborted;
  int last_log_count;

  function new(virtual lub_apb_if vif);
    this.vif = vif;
    timeout_cycles = 2000;
    poll_limit = 400;
  endfunction

  // one APB4 transfer; aborted when the register-domain reset comes first
  task transfer(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                output bit [31:0] rdata, output bit error, output bit aborted,
                input bit release_reset = 1'b0, input bit [2:0] prot = 3'h0);
    int waited;
    busy = 1'b1;
    rdata = '0;
    error = 1'b0;
    aborted = 1'b0;
    @(posedge vif.pclk);
    if (release_reset) vif.presetn <= 1'b1;
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= write ? wdata : 32'h0;
    vif.pstrb   <= write ? strb : 4'h0;
    vif.pprot   <= prot;
    @(posedge vif.pclk);
    if (!vif.presetn) aborted = 1'b1;
    else begin
      vif.penable <= 1'b1;
      waited = 0;
      do begin
        @(posedge vif.pclk);
        waited++;
        if (!vif.presetn) aborted = 1'b1;
        if (waited > timeout_cycles) begin
          fail($sformatf("register access to %h got no PREADY in %0d cycles", addr, timeout_cycles
               ));
          aborted = 1'b1;
        end
      end while (!vif.pready && !aborted);
      if (!aborted) begin
        rdata = vif.prdata;
        error = vif.pslverr;
      end
    end
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    accesses++;
    last_error = error;
    last_aborted = aborted;
    busy = 1'b0;
  endtask

  task reg_read(bit [15:0] addr, output bit [31:0] data, input bit error_ok = 1'b0);
    bit error;
    bit aborted;
    transfer(1'b0, addr, '0, '0, data, error, aborted);
    if (error && !error_ok) fail($sformatf("register read of %h answered PSLVERR", addr));
  endtask

  task reg_write(bit [15:0] addr, bit [31:0] data, input bit [3:0] strb = 4'hF,
                 input bit error_ok = 1'b0);
    bit [31:0] unused;
    bit error;
    bit aborted;
    transfer(1'b1, addr, data, strb, unused, error, aborted);
    if (error && !error_ok)
      fail($sformatf("register write of %h to %h answered PSLVERR", data, addr));
  endtask

  // 64-bit counter: the low word latches the high word
  task read_counter(bit [15:0] addr, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    reg_read(addr, low);
    reg_read(addr + 16'd4, high);
    value = {high, low};
  endtask

  task poll_stage(output bit [31:0] status);
    int polls;
    polls = 0;
    do begin
      reg_read(RegStageStatus, status);
      polls++;
    end while (status[0] && polls < poll_limit);
    if (status[0]) fail("STAGE_STATUS.BUSY never cleared");
  endtask

  task stage_entry(int command, bit [19:0] key, kind_e kind, int dest, int cls, int group,
                   bit remove, output int error);
    bit [31:0] status;
    bit [31:0] dest_word;
    dest_word = {remove, 7'd0, 4'(group), 1'b0, 3'(cls), 1'b0, 7'(dest), 6'd0, 2'(kind)};
    reg_write(RegStageKey, {12'd0, key});
    reg_write(RegStageDest, dest_word);
    reg_write(RegStageCmd, command);
    poll_stage(status);
    error = status[7:4];
    last_log_count = status[13:8];
  endtask

  task stage_flow(int port, int flow, kind_e kind, int dest, int cls, int group, output int error,
                  input bit remove = 1'b0);
    stage_entry(1, {4'(port), 16'(flow)}, kind, dest, cls, group, remove, error);
  endtask

  task stage_pcp(int port, int pcp, kind_e kind, int dest, int cls, int group, output int error);
    stage_entry(2, {4'(port), 13'd0, 3'(pcp)}, kind, dest, cls, group, 1'b0, error);
  endtask

  task abort_staging(output int error);
    bit [31:0] status;
    reg_write(RegStageCmd, 3);
    poll_stage(status);
    error = status[7:4];
  endtask

  // commit: the new epoch, or the error code with OVER and OVER_INDEX
  task commit(bit [9:0] ports, output int epoch, output int error, output int over,
              output int over_index);
    bit [31:0] status;
    int polls;
    reg_write(RegCommit, {22'd0, ports});
    polls = 0;
    do begin
      reg_read(RegCommitStatus, status);
      polls++;
    end while (status[30] && polls < poll_limit);
    if (status[30]) fail("COMMIT_STATUS.CHECKING never cleared");
    epoch = status[15:0];
    error = status[19:16];
    over = status[22:20];
    over_index = status[29:23];
  endtask

  task wait_applied(int epoch, output int polls);
    bit [31:0] value;
    polls = 0;
    do begin
      reg_read(RegAppliedEpoch, value);
      polls++;
    end while (!epoch_at_or_past(
        value[15:0], 16'(epoch)
    ) && polls < poll_limit);
    if (!epoch_at_or_past(value[15:0], 16'(epoch))) begin
      fail($sformatf("APPLIED_EPOCH stayed at %0d, waiting for %0d", value[15:0], epoch));
    end
  endtask

  task wait_commit_done(output bit done);
    bit [31:0] status;
    int polls;
    polls = 0;
    do begin
      reg_read(RegCommitStatus, status);
      polls++;
    end while (status[31] && polls < poll_limit);
    done = !status[31];
    if (!done) fail("COMMIT_STATUS.BUSY never cleared");
  endtask
endclass
