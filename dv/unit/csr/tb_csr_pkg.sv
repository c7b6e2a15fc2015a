package tb_csr_pkg;

  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_WO,
    ACC_W1C,
    ACC_CLEAR
  } tb_access_e;

  // one 32-bit register as the register map gives it
  typedef struct {
    bit [15:0] addr;
    tb_access_e access;
    bit [31:0] reset;
    bit [31:0] mask;
    bit staged;
    bit fixed;
  } tb_reg_t;

  class tb_reg_map;
    tb_reg_t regs[$];
    int index[int];

    local function void add(bit [15:0] addr, tb_access_e access, bit [31:0] reset, bit [31:0] mask,
                            bit staged = 0, bit fixed = 1);
      tb_reg_t r;
      r.addr = addr;
      r.access = access;
      r.reset = reset;
      r.mask = mask;
      r.staged = staged;
      r.fixed = fixed;
      index[int'(addr)] = regs.size();
      regs.push_back(r);
    endfunction

    function void build(bit preempt_en);
      // global
      add(16'h0000, ACC_RO, 32'h4C55_4254, 0);
      add(16'h0004, ACC_RO, 32'h0001_0001, 0);
      add(16'h0008, ACC_RO, preempt_en ? 32'h0000_001F : 32'h0000_0017, 0);
      add(16'h000C, ACC_RO, 32'h0000_0001, 0);
      add(16'h0010, ACC_RO, 16384, 0);
      add(16'h0014, ACC_RO, 0, 0);
      add(16'h0018, ACC_RO, 0, 0, 0, 0);
      add(16'h001C, ACC_RO, 0, 0);
      add(16'h0020, ACC_W1C, 0, 32'hFF);
      add(16'h0024, ACC_RW, 0, 32'hFF);
      add(16'h0030, ACC_RW, 32'hAEFE, 32'hFFFF);
      add(16'h0034, ACC_RW, 0, 32'hFF);
      add(16'h0038, ACC_RW, 4, 32'hFFFF);
      // staging and commit
      add(16'h0100, ACC_RW, 0, 32'h000F_FFFF);
      add(16'h0104, ACC_RW, 0, 32'h80F7_7F03);
      add(16'h0108, ACC_WO, 0, 0);
      add(16'h010C, ACC_RO, 0, 0);
      add(16'h0110, ACC_WO, 0, 0);
      add(16'h0114, ACC_RO, 0, 0);
      add(16'h0118, ACC_RO, 0, 0);
      add(16'h011C, ACC_RO, 0, 0);
      add(16'h0120, ACC_RW, 32'h3FF, 32'h3FF, 1);
      add(16'h0124, ACC_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1);
      add(16'h0128, ACC_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1);
      add(16'h012C, ACC_RW, 32'h0000_FFFF, 32'h0000_FFFF, 1);
      for (int p = 0; p < 10; p++) add(16'(16'h0140 + 4 * p), ACC_RO, 32'hFFFF, 0);
      // partition
      for (int k = 0; k < 4; k++)
      add(16'(16'h0200 + 4 * k), ACC_RW, (k == 0) ? 16384 : 0, 32'h7FFF, 1);
      add(16'h0210, ACC_RW, 0, 32'h7FFF, 1);
      for (int g = 0; g < 16; g++) add(16'(16'h0240 + 4 * g), ACC_RW, 0, 32'h0003_7FFF, 1);
      for (int k = 0; k < 4; k++) add(16'(16'h0280 + 4 * k), ACC_RO, 0, 0);
      add(16'h0290, ACC_RO, 0, 0);
      add(16'h0294, ACC_RO, 0, 0);
      add(16'h0298, ACC_RO, 0, 0);
      for (int i = 0; i < 3; i++) add(16'(16'h02A0 + 4 * i), ACC_RO, 0, 0);
      for (int k = 0; k < 4; k++) add(16'(16'h02C0 + 4 * k), ACC_CLEAR, 0, 0);
      // multicast groups
      for (int g = 0; g < 64; g++) add(16'(16'h0300 + 4 * g), ACC_RW, 0, 32'hFF, 1);
      // multicast copy budgets
      for (int p = 0; p < 8; p++) begin
        bit [15:0] base;
        base = 16'(16'h0400 + 16'h20 * p);
        add(base + 16'h00, ACC_RW, 512, 32'h7FF);
        add(base + 16'h04, ACC_RW, 256, 32'h7FF);
        add(base + 16'h08, ACC_RW, 256, 32'h7FF);
        add(base + 16'h0C, ACC_RO, 0, 0);
        add(base + 16'h10, ACC_RO, 0, 0);
        add(base + 16'h14, ACC_CLEAR, 0, 0);
      end
      // ports
      for (int p = 0; p < 10; p++) begin
        bit [15:0] base;
        base = 16'(16'h1000 + 16'h40 * p);
        add(base + 16'h00, ACC_RW, 32'h0014_0004, 32'h00FF_073F);
        add(base + 16'h04, ACC_RW, 0, 32'h00FF_FFFF);
        add(base + 16'h08, ACC_RW, 16384, 32'h000F_FFFF);
        add(base + 16'h0C, ACC_RO, 0, 0);
        for (int w = 4; w < 16; w++) add(base + 16'(4 * w), ACC_RO, 0, 0);
      end
      // preemption, which reads zero and takes no write in a build without it
      for (int p = 0; p < 10; p++) begin
        bit [15:0] base;
        base = 16'(16'h1800 + 16'h20 * p);
        add(base + 16'h00, ACC_RW, 0, preempt_en ? 32'h1FF : 0);
        for (int w = 2; w < 6; w++) add(base + 16'(4 * w), ACC_RO, 0, 0);
      end
      // queues
      for (int q = 0; q < 80; q++) begin
        bit [15:0] base;
        base = 16'(16'h2000 + 16'h40 * q);
        add(base + 16'h00, ACC_RW, 32'h60, 32'hF1);
        add(base + 16'h04, ACC_RW, 2048, 32'hFFFF);
        add(base + 16'h08, ACC_RW, 0, 32'h00FF_FFFF);
        add(base + 16'h0C, ACC_RW, 16384, 32'h000F_FFFF);
        add(base + 16'h10, ACC_RW, 0, 32'h0003_7FFF, 1);
        add(base + 16'h14, ACC_RO, 0, 0);
        add(base + 16'h18, ACC_RO, 0, 0);
        add(base + 16'h1C, ACC_CLEAR, 0, 0);
        for (int w = 8; w < 16; w++) add(base + 16'(4 * w), ACC_RO, 0, 0);
      end
      // port-priorities
      for (int i = 0; i < 80; i++) begin
        bit [15:0] base;
        base = 16'(16'h4000 + 16'h10 * i);
        add(base + 16'h0, ACC_RW, 0, 32'h7FFF, 1);
        add(base + 16'h4, ACC_RW, 32'h0100_0200, 32'h7FFF_7FFF);
        add(base + 16'h8, ACC_RO, 0, 0);
        add(base + 16'hC, ACC_RO, 0, 0);
      end
      // histogram
      for (int e = 0; e < 128; e++) add(16'(16'h5000 + 4 * e), ACC_CLEAR, 0, 0);
    endfunction

    function bit mapped(bit [15:0] addr);
      return index.exists(int'(addr));
    endfunction

    // the value a write leaves, from the field list of the register
    function bit [31:0] written(tb_reg_t r, bit [31:0] old, bit [31:0] data, bit [3:0] strb);
      bit [31:0] value;
      for (int b = 0; b < 4; b++) value[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
      value &= r.mask;
      // queue alpha codes above 9 read as 9
      if (r.addr >= 16'h2000 && r.addr < 16'h3400 && r.addr[5:0] == 6'h00 && value[7:4] > 9) begin
        value[7:4] = 9;
      end
      return value;
    endfunction
  endclass

  class tb_apb_master;
    virtual tb_csr_apb_if vif;
    int unsigned transfers;

    function new(virtual tb_csr_apb_if vif);
      this.vif  = vif;
      transfers = 0;
    endfunction

    function void idle();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
      vif.pprot <= '0;
    endfunction

    // one transfer, starting at the next clock edge or, when aligned, at this one
    task automatic transfer(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                            bit aligned, output bit [31:0] rdata, output bit err,
                            output bit abandoned);
      if (!aligned) @(posedge vif.pclk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : 32'($urandom);
      vif.pstrb <= write ? strb : 4'h0;
      vif.pprot <= 3'($urandom);
      @(posedge vif.pclk);
      vif.penable <= 1'b1;
      abandoned = 1'b0;
      forever begin
        @(posedge vif.pclk);
        if (!vif.presetn) begin
          abandoned = 1'b1;
          break;
        end
        if (vif.pready) break;
      end
      rdata = vif.prdata;
      err   = vif.pslverr;
      transfers++;
      idle();
    endtask

    task automatic read(bit [15:0] addr, output bit [31:0] data, output bit err);
      bit abandoned;
      transfer(1'b0, addr, '0, '0, 1'b0, data, err, abandoned);
    endtask

    task automatic write(bit [15:0] addr, bit [31:0] data, output bit err,
                         input bit [3:0] strb = 4'hF);
      bit [31:0] unused;
      bit abandoned;
      transfer(1'b1, addr, data, strb, 1'b0, unused, err, abandoned);
    endtask
  endclass

endpackage
