// =============================================================================
// sbk_tb_apb.svh : APB4 master with random idle cycles
// =============================================================================

class sbk_apb_driver;
  virtual sbk_tb_apb_if vif;
  virtual sbk_tb_sys_if sys;
  int                   max_idle     = 3;
  int                   ready_limit  = 20000;
  bit                   busy;
  longint unsigned      transfers;
  longint unsigned      setup_cycle;
  longint unsigned      ready_cycle;

  function new(virtual sbk_tb_apb_if vif, virtual sbk_tb_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  function void idle_pins();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
  endfunction

  task automatic transfer(input bit write, input bit [15:0] address, input bit [31:0] wdata,
                          output bit [31:0] rdata, output bit error, input bit no_idle = 1'b0);
    int waited;

    // one transfer at a time
    while (busy) @(posedge vif.clk);
    busy = 1'b1;

    if (!no_idle) repeat ($urandom_range(max_idle, 0)) @(posedge vif.clk);

    // setup phase
    setup_cycle  = sbk_hub::core_cycle;
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= address;
    vif.pwdata  <= write ? wdata : 32'($urandom);
    vif.pstrb   <= write ? 4'($urandom) : 4'h0;
    vif.pprot   <= 3'($urandom);
    @(posedge vif.clk);

    // access phase
    vif.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
      if (waited > ready_limit) begin
        $fatal(1, "APB transfer to 0x%04h got no PREADY in %0d cycles", address, ready_limit);
      end
    end while (vif.pready !== 1'b1);

    ready_cycle = sbk_hub::core_cycle;
    rdata       = vif.prdata;
    error = vif.pslverr;
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    transfers++;
    busy = 1'b0;
  endtask

  task automatic write(input bit [15:0] address, input bit [31:0] data, output bit error);
    bit [31:0] unused;
    transfer(1'b1, address, data, unused, error);
  endtask

  task automatic read(input bit [15:0] address, output bit [31:0] data, output bit error);
    transfer(1'b0, address, 32'h0, data, error);
  endtask

  // Write that must complete without PSLVERR
  task automatic write_ok(input bit [15:0] address, input bit [31:0] data);
    bit error;
    write(address, data, error);
    if (error) $error("APB write 0x%08h to 0x%04h refused with PSLVERR", data, address);
  endtask

  task automatic read_ok(input bit [15:0] address, output bit [31:0] data);
    bit error;
    read(address, data, error);
    if (error) $error("APB read of 0x%04h refused with PSLVERR", address);
  endtask
endclass
