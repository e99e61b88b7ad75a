`timescale 1ns / 1ps

module dsc_apb_master (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        hold,     // no access may start while set
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  bit          busy;
  bit          starting;   // an access was requested for the next edge
  int unsigned accesses;
  int unsigned last_wait_states;
  int unsigned max_wait_states;

  initial begin
    busy = 0;
    starting = 0;
    accesses = 0;
    last_wait_states = 0;
    max_wait_states = 0;
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= '0;
    pwdata <= '0;
    pstrb <= '0;
    pprot <= '0;
  end

  // Reset ends any access in flight
  always @(posedge clk) begin
    if (!rst_n && !busy) begin
      psel    <= 1'b0;
      penable <= 1'b0;
    end
  end

  // ACCESS
  // `immediate` starts the setup phase without waiting for an edge, for the
  // access in the first cycle after reset. Callers hand the access to one
  // process that drives the pins, because Verilator copies a task into each
  // call site and every copy of a delayed pin assignment is checked on every
  // clock.
  bit        request;
  bit        request_write;
  bit        request_immediate;
  bit [15:0] request_addr;
  bit [31:0] request_wdata;
  bit [ 3:0] request_strb;
  bit [ 2:0] request_prot;
  bit [31:0] reply_rdata;
  bit        reply_err;

  initial request = 0;

  task automatic access(input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                        input bit [3:0] strb, output bit [31:0] rdata, output bit err,
                        input bit immediate = 0);
    while (busy) @(posedge clk);
    busy = 1;
    request_write = write;
    request_immediate = immediate;
    request_addr = addr;
    request_wdata = write ? wdata : $urandom();
    request_strb = write ? strb : 4'b0000;
    request_prot = 3'($urandom_range(7));
    request = 1;
    wait (!request);
    rdata = reply_rdata;
    err = reply_err;
  endtask

  initial begin
    int unsigned waits;
    forever begin
      wait (request);
      if (!request_immediate) begin
        @(posedge clk);
        while (hold || !rst_n) @(posedge clk);
      end
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= request_write;
      paddr   <= request_addr;
      pwdata  <= request_wdata;
      pstrb   <= request_strb;
      pprot   <= request_prot;
      @(posedge clk);
      penable <= 1'b1;
      waits = 0;
      @(posedge clk);
      while (!pready && rst_n) begin
        waits++;
        @(posedge clk);
      end
      reply_rdata = prdata;
      reply_err = pslverr && rst_n;
      psel    <= 1'b0;
      penable <= 1'b0;
      pwrite  <= 1'b0;
      pstrb   <= 4'b0000;
      accesses++;
      last_wait_states = waits;
      if (waits > max_wait_states) max_wait_states = waits;
      busy = 0;
      request = 0;
    end
  end

  task automatic write(input bit [15:0] addr, input bit [31:0] data, output bit err,
                       input bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    access(1, addr, data, strb, unused, err);
  endtask

  task automatic read(input bit [15:0] addr, output bit [31:0] data, output bit err);
    access(0, addr, 32'h0, 4'h0, data, err);
  endtask

endmodule
