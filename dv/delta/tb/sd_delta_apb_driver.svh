// APB4 requester of the delta engine bench

class sd_delta_apb_driver;
  sd_delta_vif_t vif;
  bit            busy;
  longint        accesses;

  function new(sd_delta_vif_t vif);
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

  // Drives happen one time unit after the rising edge and samples at the
  // falling edge, so the bench never races the design's flops.
  task access(input bit write, input bit [11:0] addr, input bit [31:0] wdata, input bit [3:0] strb,
              output bit [31:0] rdata, output bit slverr);
    while (busy) @(posedge vif.clk);
    busy = 1;
    @(posedge vif.clk);
    #1;
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : $urandom;
    vif.pstrb = strb;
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
    accesses++;
    busy = 0;
  endtask

  task write(input bit [11:0] addr, input bit [31:0] data, output bit slverr);
    bit [31:0] unused;
    access(1'b1, addr, data, 4'hF, unused, slverr);
  endtask

  task read(input bit [11:0] addr, output bit [31:0] data, output bit slverr);
    access(1'b0, addr, '0, 4'h0, data, slverr);
  endtask

  // accesses that must succeed
  task write_ok(input bit [11:0] addr, input bit [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    if (slverr) error($sformatf("PSLVERR on write of %08h to %03h", data, addr));
  endtask

  task read_ok(input bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    read(addr, data, slverr);
    if (slverr) error($sformatf("PSLVERR on read of %03h", addr));
  endtask

  // LO then HI, as the counters need
  task read_counter(input int number, output longint unsigned value);
    bit [31:0] low, high;
    read_ok(SD_DELTA_REG_CNT_BASE + 12'(8 * number), low);
    read_ok(SD_DELTA_REG_CNT_BASE + 12'(8 * number + 4), high);
    value = {high, low};
  endtask
endclass
