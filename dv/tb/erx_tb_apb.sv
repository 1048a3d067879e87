package erx_tb_apb_pkg;

  class erx_tb_apb_request;
    bit write;
    bit [11:0] address;
    bit [31:0] wdata;
    bit [3:0] strobe;
    bit [2:0] protection;
    bit [31:0] rdata;
    bit slverr;
    bit done;
    bit timed_out;
    int waits;
    event finished;
  endclass

  // APB4 MASTER
  // One process owns the bus. It drives on the falling edge and samples on
  // the rising edge. idle_cycles is the gap between the end of one transfer
  // and the setup of the next, and 0 gives back-to-back transfers.
  class erx_tb_apb_master;
    virtual erx_tb_apb_if bus;
    int idle_cycles;
    int max_wait;
    int transfers;
    int errors;
    int hangs;
    local erx_tb_apb_request pending[$];

    function new(virtual erx_tb_apb_if bus);
      this.bus = bus;
      idle_cycles = 0;
      max_wait = 1024;
      transfers = 0;
      errors = 0;
      hangs = 0;
    endfunction

    function void idle_bus();
      bus.psel = 0;
      bus.penable = 0;
      bus.pwrite = 0;
      bus.paddr = '0;
      bus.pwdata = '0;
      bus.pstrb = '0;
      bus.pprot = '0;
    endfunction

    task run();
      erx_tb_apb_request current;
      int gap;
      int waited;
      bit access;
      current = null;
      gap = 1 << 20;
      access = 0;
      idle_bus();
      @(negedge bus.clk);
      forever begin
        // drive
        if (current == null) begin
          if (pending.size() > 0 && gap >= idle_cycles) begin
            current = pending.pop_front();
            bus.psel = 1;
            bus.penable = 0;
            bus.pwrite = current.write;
            bus.paddr = current.address;
            bus.pwdata = current.write ? current.wdata : 32'h0;
            bus.pstrb = current.write ? current.strobe : 4'h0;
            bus.pprot = current.protection;
            access = 0;
            waited = 0;
          end else begin
            idle_bus();
            if (gap < (1 << 20)) gap++;
          end
        end else if (!access) begin
          bus.penable = 1;
          access = 1;
        end

        // sample
        @(posedge bus.clk);
        if (current != null && access) begin
          if (bus.pready === 1'b1) begin
            if (bus.pslverr !== 1'b0 && bus.pslverr !== 1'b1)
              $fatal(1, "APB: PSLVERR unknown at address %h", current.address);
            current.rdata = bus.prdata;
            current.slverr = bus.pslverr;
            current.waits = waited;
            current.done = 1;
            transfers++;
            if (current.slverr) errors++;
            ->current.finished;
            current = null;
            gap = 0;
          end else begin
            waited++;

            // Abandon a hung transfer so the test can go on and report it.
            if (waited > max_wait) begin
              $display("ERROR APB: no PREADY within %0d cycles at address %h", max_wait, current.address);
              current.timed_out = 1;
              current.slverr = 1;
              current.done = 1;
              hangs++;
              ->current.finished;
              current = null;
              gap = 0;
            end
          end
        end
        @(negedge bus.clk);
      end
    endtask

    function erx_tb_apb_request post(bit write, bit [11:0] address, bit [31:0] wdata = 32'h0, bit [3:0] strobe = 4'hf,
                                     bit [2:0] protection = 3'b000);
      erx_tb_apb_request request;
      request = new();
      request.write = write;
      request.address = address;
      request.wdata = wdata;
      request.strobe = strobe;
      request.protection = protection;
      request.done = 0;
      request.timed_out = 0;
      pending.push_back(request);
      return request;
    endfunction

    task wait_done(erx_tb_apb_request request);
      if (!request.done) @(request.finished);
    endtask

    task write(input bit [11:0] address, input bit [31:0] data, output bit slverr, input bit [3:0] strobe = 4'hf,
               input bit [2:0] protection = 3'b000);
      erx_tb_apb_request request;
      request = post(1, address, data, strobe, protection);
      wait_done(request);
      slverr = request.slverr;
    endtask

    task read(input bit [11:0] address, output bit [31:0] data, output bit slverr,
              input bit [2:0] protection = 3'b000);
      erx_tb_apb_request request;
      request = post(0, address, 32'h0, 4'h0, protection);
      wait_done(request);
      data = request.rdata;
      slverr = request.slverr;
    endtask
  endclass

endpackage
