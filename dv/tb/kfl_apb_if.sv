`timescale 1ps / 1ps

interface kfl_apb_if (
  input logic clk
);

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  // the tasks stay out of line, because verilator adds a flag tested at every
  // edge for each inlined nonblocking assignment, and thousands of calls made
  // the loop testbench many times slower
  task automatic idle();
    /*verilator no_inline_task*/
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= '0;
    pwdata  <= '0;
    pstrb   <= '0;
    pprot   <= '0;
  endtask

  // inputs are driven just after a rising edge and the responses sampled at
  // the falling edge inside the access tick, to avoid a race with flops that
  // update on the completing edge. The bus is left selected after the access.
  task automatic access(input logic write_access, input logic [11:0] addr,
                        input logic [31:0] data, input logic [3:0] strb,
                        output logic [31:0] rdata, output logic err);
    /*verilator no_inline_task*/
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write_access;
    paddr   <= addr;
    pwdata  <= write_access ? data : '0;
    pstrb   <= write_access ? strb : '0;
    pprot   <= '0;

    @(posedge clk);
    penable <= 1'b1;

    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      @(posedge clk);
    end
    rdata = prdata;
    err   = pslverr;
  endtask

  task automatic transfer(input logic write_access, input logic [11:0] addr,
                          input logic [31:0] data, input logic [3:0] strb,
                          output logic [31:0] rdata, output logic err);
    /*verilator no_inline_task*/
    access(write_access, addr, data, strb, rdata, err);

    @(posedge clk);
    idle();
  endtask

  // a write and then a read with no idle tick between them, so that the read's
  // access phase is the second tick after the write's
  task automatic write_read(input logic [11:0] write_addr, input logic [31:0] data,
                            input logic [3:0] strb, input logic [11:0] read_addr,
                            output logic [31:0] rdata, output logic write_err,
                            output logic read_err);
    /*verilator no_inline_task*/
    logic [31:0] unused_rdata;
    access(1'b1, write_addr, data, strb, unused_rdata, write_err);
    access(1'b0, read_addr, '0, '0, rdata, read_err);

    @(posedge clk);
    idle();
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb, output logic err);
    /*verilator no_inline_task*/
    logic [31:0] unused_rdata;
    transfer(1'b1, addr, data, strb, unused_rdata, err);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data,
                      output logic err);
    /*verilator no_inline_task*/
    transfer(1'b0, addr, '0, '0, data, err);
  endtask

endinterface
