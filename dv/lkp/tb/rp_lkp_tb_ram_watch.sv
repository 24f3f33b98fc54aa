// ============================================================================
// rp_lkp_tb_ram_watch.sv : chip enable watch on every table RAM
// ============================================================================
`timescale 1ns / 1ps

module rp_lkp_tb_ram_watch (
    input logic clk,
    input logic ce
);

  import rp_lkp_tb_pkg::*;

  string path;
  int    unit;

  initial begin
    path = $sformatf("%m");
    unit = ram_unit_of(path);
    if (unit >= 0) ram_instances[unit]++;
  end

  always @(negedge clk) begin
    if (unit >= 0 && ce !== 1'b0) ram_enabled(unit, path);
  end

endmodule

bind rp_ram_sp rp_lkp_tb_ram_watch u_ram_watch (
    .clk(clk),
    .ce (ce)
);
