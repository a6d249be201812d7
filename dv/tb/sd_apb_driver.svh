// APB4 requester

class sd_apb_driver;
  sd_vif_t vif;
  bit      busy;

  function new(sd_vif_t vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // Every drive happens one time unit after the rising edge and every sample
  // at the falling edge, so the bench never races the design's flops.
  task access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
              input bit [3:0] strb, output bit [31:0] rdata, output bit slverr);
    while (busy) @(posedge vif.clk);
    busy = 1;
    @(posedge vif.clk);
    #1;
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : $urandom;
    vif.pstrb = write ? strb : 4'h0;
    vif.pprot = 3'($urandom);
    @(posedge vif.clk);
    #1;
    vif.penable = 1'b1;
    forever begin
      @(negedge vif.clk);
      if (vif.pready) begin
        rdata = vif.prdata;
        slverr = vif.pslverr;
        break;
      end
      @(posedge vif.clk);
      #1;
    end
    @(posedge vif.clk);
    #1;
    idle();
    busy = 0;
  endtask

  // Writes with no idle cycle between them, each setup phase right after the
  // previous access phase.
  task write_burst(input bit [11:0] addr[$], input bit [31:0] data[$], output bit slverr[$]);
    while (busy) @(posedge vif.clk);
    busy = 1;
    slverr.delete();
    foreach (addr[i]) begin
      @(posedge vif.clk);
      #1;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = 1'b1;
      vif.paddr = addr[i];
      vif.pwdata = data[i];
      vif.pstrb = 4'hF;
      vif.pprot = 3'($urandom);
      @(posedge vif.clk);
      #1;
      vif.penable = 1'b1;
      forever begin
        @(negedge vif.clk);
        if (vif.pready) begin
          slverr.push_back(vif.pslverr);
          break;
        end
        @(posedge vif.clk);
        #1;
      end
    end
    @(posedge vif.clk);
    #1;
    idle();
    busy = 0;
  endtask

  task write(input bit [11:0] addr, input bit [31:0] data, output bit slverr);
    bit [31:0] unused;
    access(1'b1, addr, data, 4'hF, unused, slverr);
  endtask

  task read(input bit [11:0] addr, output bit [31:0] data, output bit slverr);
    access(1'b0, addr, '0, 4'h0, data, slverr);
  endtask

  // Accesses that must succeed
  task write_ok(input bit [11:0] addr, input bit [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    if (slverr) fail($sformatf("PSLVERR on write of %08h to %03h", data, addr));
  endtask

  task read_ok(input bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    read(addr, data, slverr);
    if (slverr) fail($sformatf("PSLVERR on read of %03h", addr));
  endtask

  task write_refused(input bit [11:0] addr, input bit [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    if (!slverr) fail($sformatf("write of %08h to %03h was not refused", data, addr));
  endtask

  task write64(input bit [11:0] addr, input longint unsigned data);
    write_ok(addr, data[31:0]);
    write_ok(addr + 12'd4, data[63:32]);
  endtask

  task read64(input bit [11:0] addr, output longint unsigned data);
    bit [31:0] low, high;
    read_ok(addr, low);
    read_ok(addr + 12'd4, high);
    data = {high, low};
  endtask

  task read_counter(input int number, output longint unsigned value);
    read64(SD_REG_CNT_BASE + 12'(8 * number), value);
  endtask
endclass
