// ============================================================================
// rp_wbuf_chk.sv : write buffer slot assertions
// ============================================================================

module rp_wbuf_chk #(
    parameter int ADDR_W  = 14,
    parameter int DATA_W  = 38,
    parameter int BANK_W  = 3,
    parameter int WRITERS = 2,
    parameter int READERS = 3
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [       WRITERS-1:0] wr_take,
    input logic [     WRITERS*4-1:0] wr_slot,
    input logic [WRITERS*ADDR_W-1:0] wr_addr,
    input logic [     WRITERS*4-1:0] wr_match,
    input logic [     READERS*4-1:0] rd_match,
    input logic [               3:0] slot_valid,
    input logic [               3:0] drain_now,
    input logic [        ADDR_W-1:0] slot_addr [4]
);

  localparam int DEPTH = 4;

  // ==========================================================================
  // One slot per address
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int a = 0; a < DEPTH; a++) begin
        for (int b = a + 1; b < DEPTH; b++) begin
          a_unique_addr :
          assert (!(slot_valid[a] && slot_valid[b] && slot_addr[a] == slot_addr[b]))
          else $error("rp_wbuf: slots %0d and %0d both hold address %0d", a, b, slot_addr[a]);
        end
      end
    end
  end

  // ==========================================================================
  // Matches and writes
  // ==========================================================================
  genvar r, w;
  generate
    for (r = 0; r < READERS; r++) begin : g_reader
      a_read_match_one :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_match[r*DEPTH+:DEPTH]))
      else $error("rp_wbuf: reader %0d matches two slots", r);
    end

    for (w = 0; w < WRITERS; w++) begin : g_writer
      a_write_slot_one :
      assert property (@(posedge clk) disable iff (!rst_n) wr_take[w] |-> $onehot(
          wr_slot[w*DEPTH+:DEPTH]
      ))
      else $error("rp_wbuf: writer %0d names no slot or two", w);

      // A write to a buffered address goes to the slot that holds it
      a_write_to_match :
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_take[w] && |wr_match[w*DEPTH+:DEPTH] |->
          wr_slot[w*DEPTH+:DEPTH] == wr_match[w*DEPTH+:DEPTH])
      else $error("rp_wbuf: writer %0d bypasses the slot of its address", w);

      // A write to a new address takes a free slot or one that drains now
      a_write_to_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_take[w] && !(|wr_match[w*DEPTH+:DEPTH]) |->
          !(|(wr_slot[w*DEPTH+:DEPTH] & slot_valid & ~drain_now)))
      else $error("rp_wbuf: writer %0d overwrites a slot of another address", w);
    end
  endgenerate

endmodule

bind rp_wbuf rp_wbuf_chk #(
    .ADDR_W (ADDR_W),
    .DATA_W (DATA_W),
    .BANK_W (BANK_W),
    .WRITERS(WRITERS),
    .READERS(READERS)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .wr_take   (wr_take),
    .wr_slot   (wr_slot),
    .wr_addr   (wr_addr),
    .wr_match  (wr_match),
    .rd_match  (rd_match),
    .slot_valid(slot_valid),
    .drain_now (drain),
    .slot_addr (addr_reg)
);
