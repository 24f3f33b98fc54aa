// ============================================================================
// rp_lkp_tb_apb.sv : APB4 master for the lookup registers
// ============================================================================
`include "rp_lkp_defs.vh"

`timescale 1ns / 1ps

module rp_lkp_tb_apb (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  import rp_lkp_tb_pkg::*;

  localparam int TIMEOUT = 256;
  localparam realtime DRIVE_DELAY = 0.2ns;

  // verilog_format: off
  longint unsigned accesses;
  longint unsigned wait_cycles;
  int              last_waits;
  longint unsigned last_done;
  longint unsigned last_command;
  bit              abort;
  // verilog_format: on

  initial begin
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    pstrb       = '0;
    pprot       = '0;
    accesses    = 0;
    wait_cycles = 0;
    abort       = 0;
  end

  // ==========================================================================
  // Transfers
  // ==========================================================================
  // Drives change 200 ps after a rising edge and inputs are taken at the
  // falling edge, so a task may start right where the last one ended and
  // the next setup phase follows the last access phase with no idle cycle.
  task automatic setup_phase(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                             input bit [3:0] strobe);
    #(DRIVE_DELAY);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strobe : 4'h0;
    pprot   = 3'($urandom);
    @(posedge clk);
    #(DRIVE_DELAY);
    penable = 1'b1;
  endtask

  // Runs ahead of the next setup phase in the same cycle
  task automatic finish_phase();
    #(DRIVE_DELAY / 2);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // Leaves the bus idle from the next cycle unless another access starts
  task automatic access (input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                         input bit [3:0] strobe, output logic [31:0] rdata, output bit err,
                         output int waits);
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
    end while (!ready && cycles <= TIMEOUT && !abort);

    // A reset may cut an access that waits
    if (abort && !ready) begin
      err = 0;
      finish_phase();
      return;
    end

    waits = cycles - 1;
    last_waits = waits;
    accesses++;
    wait_cycles += longint'(waits);
    last_done = cycle;
    if (!ready) tb_error($sformatf("APB access to %h had no PREADY in %0d cycles", addr, TIMEOUT));
    if (write && ready && !err && {addr[11:2], 2'b00} == `RP_LKP_REG_CMD) begin
      cmd_pushed++;
      last_command = cycle;
    end
    fork
      finish_phase();
    join_none
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    int waits;
    access (1'b1, addr, data, 4'hF, rdata, err, waits);
    if (err) tb_error($sformatf("APB write of %h to %h got PSLVERR", data, addr));
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    int waits;
    access (1'b0, addr, 32'h0, 4'h0, data, err, waits);
    if (err) tb_error($sformatf("APB read of %h got PSLVERR", addr));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected,
                             input string what, input logic [31:0] mask = '1);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      tb_error($sformatf(
               "%s: read %h at %h, expected %h (mask %h)", what, data, addr, expected, mask));
  endtask

  // An access that must end with PSLVERR and one wait state
  task automatic expect_error(input bit write, input logic [11:0] addr, input logic [31:0] data,
                              input string what);
    logic [31:0] rdata;
    bit err;
    int waits;
    access (write, addr, data, 4'hF, rdata, err, waits);
    if (!err)
      tb_error($sformatf("%s: no PSLVERR for %s of %h", what, write ? "write" : "read", addr));
    if (waits != 1) tb_error($sformatf("%s: %0d wait states, expected 1", what, waits));
    if (!write && rdata != 0) tb_error($sformatf("%s: read data %h, expected 0", what, rdata));
  endtask

endmodule
