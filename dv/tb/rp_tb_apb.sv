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

  int n_access;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // ==========================================================================
  // Transfers
  // ==========================================================================
  task automatic access_strobed(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                                input bit [3:0] strobe, output logic [31:0] rdata, output bit err,
                                output bit timeout);
    int wait_cycles = 0;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? wdata : 32'h0;
    pstrb   <= write ? strobe : 4'h0;
    pprot   <= 3'b000;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready && wait_cycles < TIMEOUT) begin
      wait_cycles++;
      @(posedge clk);
    end
    timeout = !pready;
    rdata   = prdata;
    err     = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    n_access++;
  endtask

  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output bit err, output bit timeout);
    access_strobed(write, addr, wdata, 4'hf, rdata, err, timeout);
  endtask

  // Setup phase and the first access cycle, left open for a reset to cut
  task automatic open_write(input logic [15:0] addr, input logic [31:0] data);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= 4'hf;
    pprot   <= 3'b000;
    @(posedge clk);
    penable <= 1'b1;
  endtask

  task automatic abandon();
    psel    <= 1'b0;
    penable <= 1'b0;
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
