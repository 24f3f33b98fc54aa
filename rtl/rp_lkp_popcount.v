// ============================================================================
// rp_lkp_popcount.v : population count as an adder tree
// ============================================================================

module rp_lkp_popcount #(
    parameter WIDTH   = 126,
    parameter COUNT_W = $clog2(WIDTH + 1)
) (
    input  wire [  WIDTH-1:0] bits,
    output wire [COUNT_W-1:0] count
);

  localparam LEAVES = 1 << $clog2(WIDTH);

  // Heap order: node n adds nodes 2n+1 and 2n+2, leaves from LEAVES-1 up
  wire [COUNT_W-1:0] node[0:2*LEAVES-2];

  genvar n;
  generate
    for (n = 0; n < LEAVES; n = n + 1) begin : g_leaf
      if (n < WIDTH) begin : g_bit
        assign node[LEAVES-1+n] = {{(COUNT_W - 1) {1'b0}}, bits[n]};
      end else begin : g_pad
        assign node[LEAVES-1+n] = {COUNT_W{1'b0}};
      end
    end

    for (n = 0; n < LEAVES - 1; n = n + 1) begin : g_sum
      assign node[n] = node[2*n+1] + node[2*n+2];
    end
  endgenerate

  assign count = node[0];

endmodule
