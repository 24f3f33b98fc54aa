// ============================================================================
// fakeram7_2048x39.sv : behavioral model of the 2048x39 RAM macro
// ============================================================================

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  localparam int WORDS = 2048;
  localparam int BITS = 39;

  logic [BITS-1:0] mem    [WORDS];
  bit              written[WORDS];

  // rd_out is X in every cycle that does not follow a read, and after a read
  // of a word that was never written. Two-state simulation turns X into a
  // fixed value, so a caller that relies on it still sees a wrong word.
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      // Every macro adds to the one shared count in the same time step, so
      // the update must be blocking.
      // verilator lint_off BLKSEQ
      rp_sim_stats::ram_enables += 1;
      // verilator lint_on BLKSEQ
      if (we_in === 1'b1) begin
        mem[addr_in]     <= wd_in;
        written[addr_in] <= 1'b1;
        rd_out           <= 'x;
      end else if (we_in === 1'b0 && !$isunknown(addr_in) && written[addr_in]) begin
        rd_out <= mem[addr_in];
      end else begin
        rd_out <= 'x;
      end
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
