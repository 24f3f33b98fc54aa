// ============================================================================
// rp_regfile_model.sv : behavioral model of a 1R1W register file
// ============================================================================

module rp_regfile_model #(
    parameter int WORDS  = 128,
    parameter int ADDR_W = 7,
    parameter int BITS   = 64
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] raddr_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [  BITS-1:0] wdata_in,
    input  logic [  BITS-1:0] wmask_in,
    output logic [  BITS-1:0] rdata_out
);

  logic [BITS-1:0] mem    [WORDS];
  logic [BITS-1:0] written[WORDS];

  initial foreach (written[i]) written[i] = '0;

  // rdata_out is X in every cycle that does not follow a read and in bits
  // never written. A read that meets a write to the same word gets X in the
  // bits being written and the stored value in the others.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      // Every macro adds to the one shared count in the same time step, so
      // the update must be blocking.
      // verilator lint_off BLKSEQ
      rp_sim_stats::ram_enables += 1;
      // verilator lint_on BLKSEQ
      if ($isunknown(raddr_in)) begin
        rdata_out <= 'x;
      end else begin
        for (int b = 0; b < BITS; b++) begin
          if (!written[raddr_in][b]) rdata_out[b] <= 1'bx;
          else if (wen_in !== 1'b0 && waddr_in === raddr_in && wmask_in[b] !== 1'b0)
            rdata_out[b] <= 1'bx;
          else rdata_out[b] <= mem[raddr_in][b];
        end
      end
    end else begin
      rdata_out <= 'x;
    end
  end

  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      // verilator lint_off BLKSEQ
      rp_sim_stats::ram_enables += 1;
      // verilator lint_on BLKSEQ
      for (int b = 0; b < BITS; b++) begin
        if (wmask_in[b] === 1'b1) begin
          mem[waddr_in][b]     <= wdata_in[b];
          written[waddr_in][b] <= 1'b1;
        end
      end
    end
  end

endmodule
