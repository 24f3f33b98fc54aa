// ============================================================================
// rp_tb_apb.sv : APB4 master tasks for register access
// ============================================================================

`timescale 1ns / 1ps

module rp_tb_apb (
    input  logic        clk,
    input  logic        rst_n,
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

  import rp_tb_pkg::*;

  localparam int TIMEOUT = 64;
  localparam realtime DRIVE_DELAY = 200ps;

  int         n_access;
  logic [2:0] prot_next;
  logic [3:0] read_strobe;
  int         wait_states;

  initial begin
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    pstrb       = '0;
    pprot       = '0;
    prot_next   = '0;
    read_strobe = '0;
  end

  // ==========================================================================
  // Transfers
  // ==========================================================================
  // Outputs change 200 ps after a rising edge and inputs are taken at the
  // falling edge, so neither meets the slave's flops in one time step.
  // Nonblocking drives at the rising edge raced those flops in the event
  // order of the second simulator.
  task automatic setup_phase(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                             input bit [3:0] strobe);
    #(DRIVE_DELAY);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : 32'h0;
    pstrb   = write ? strobe : read_strobe;
    pprot   = prot_next;
    @(posedge clk);
    #(DRIVE_DELAY);
    penable = 1'b1;
  endtask

  task automatic access_strobed(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                                input bit [3:0] strobe, output logic [31:0] rdata, output bit err,
                                output bit timeout);
    bit ready;
    int cycles = 0;
    setup_phase(write, addr, wdata, strobe);
    do begin
      @(negedge clk);
      ready = pready;
      rdata = prdata;
      err   = pslverr;
      @(posedge clk);
      cycles++;
    end while (!ready && cycles <= TIMEOUT);
    wait_states = cycles - 1;
    timeout     = !ready;
    #(DRIVE_DELAY);
    psel    = 1'b0;
    penable = 1'b0;
    n_access++;
  endtask

  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output bit err, output bit timeout);
    access_strobed(write, addr, wdata, 4'hf, rdata, err, timeout);
  endtask

  // Setup phase and the first access cycle, left open for a reset to cut
  task automatic open_write(input logic [15:0] addr, input logic [31:0] data);
    setup_phase(1'b1, addr, data, 4'hf);
  endtask

  task automatic abandon();
    #(DRIVE_DELAY);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err, timeout;
    access (1'b1, addr, data, rdata, err, timeout);
    if (timeout) tb_error($sformatf("APB write %h timed out", addr));
    else if (err) tb_error($sformatf("APB write %h got PSLVERR", addr));
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data);
    bit err, timeout;
    access (1'b0, addr, 32'h0, data, err, timeout);
    if (timeout) tb_error($sformatf("APB read %h timed out", addr));
    else if (err) tb_error($sformatf("APB read %h got PSLVERR", addr));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      tb_error($sformatf("APB read %h gave %h, expected %h, mask %h", addr, data, expected, mask));
  endtask

  task automatic expect_error(input bit write, input logic [15:0] addr);
    logic [31:0] rdata;
    bit err, timeout;
    access (write, addr, 32'h0, rdata, err, timeout);
    if (timeout) tb_error($sformatf("APB access %h timed out", addr));
    else if (!err) tb_error($sformatf("APB access %h completed without PSLVERR", addr));
  endtask

endmodule
