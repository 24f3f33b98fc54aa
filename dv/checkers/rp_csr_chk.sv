// ============================================================================
// rp_csr_chk.sv : register bus assertions
// ============================================================================

module rp_csr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic [15:0] addr_reg,
    input logic [11:0] hit_reg,
    input logic        addr_mapped_reg,
    input logic        addr_read_only_reg
);

  localparam MAX_WAITS = 1;

  // ==========================================================================
  // Wait-state count
  // ==========================================================================
  logic [1:0] wait_count;

  always_ff @(posedge clk) begin
    if (!rst_n) wait_count <= '0;
    else if (s_apb_psel && s_apb_penable && !s_apb_pready) wait_count <= wait_count + 1'b1;
    else wait_count <= '0;
  end

  // ==========================================================================
  // Slave response
  // ==========================================================================
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable |-> wait_count <= MAX_WAITS)
  else $error("rp_csr: PREADY later than %0d wait state", MAX_WAITS);

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |-> s_apb_psel && s_apb_penable)
  else $error("rp_csr: PREADY outside an access phase");

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready)
  else $error("rp_csr: PSLVERR without PREADY");

  // Checked from the cycle after each reset edge, because the unit's flops
  // are unknown before the first one; the top level gates PREADY with rst_n.
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_apb_pready)
  else $error("rp_csr: PREADY during reset");

  // ==========================================================================
  // Registered decode
  // ==========================================================================
  // The flags are a function of addr_reg, and the array blocks are disjoint.
  // $stable in the first cycle after a reset of one cycle compares with
  // the values from before the reset, so that cycle is left out.
  logic first_cycle;

  always_ff @(posedge clk) first_cycle <= !rst_n;

  a_decode_with_addr :
  assert property (@(posedge clk) disable iff (!rst_n) !first_cycle && $stable(
      addr_reg
  ) |-> $stable(
      {hit_reg, addr_mapped_reg, addr_read_only_reg}
  ))
  else $error("rp_csr: decode flags changed without a new address");

  a_decode_one_block :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit_reg))
  else $error("rp_csr: address decoded into two register blocks");

  a_decode_mapped :
  assert property (@(posedge clk) disable iff (!rst_n) |hit_reg |-> addr_mapped_reg)
  else $error("rp_csr: array hit on an unmapped address");

  a_decode_array_writable :
  assert property (@(posedge clk) disable iff (!rst_n) |hit_reg |-> !addr_read_only_reg)
  else $error("rp_csr: array hit marked read-only");

  // ==========================================================================
  // Master protocol
  // ==========================================================================
  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable && !$past(
      s_apb_penable
  ) |-> $past(
      s_apb_psel
  ))
  else $error("rp_csr: access phase without a setup phase");

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && !s_apb_pready |=> s_apb_psel && s_apb_penable)
  else $error("rp_csr: access phase ended before PREADY");

endmodule

bind rp_csr rp_csr_chk u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_apb_psel        (s_apb_psel),
    .s_apb_penable     (s_apb_penable),
    .s_apb_pready      (s_apb_pready),
    .s_apb_pslverr     (s_apb_pslverr),
    .addr_reg          (addr_reg),
    .hit_reg           (hit_reg),
    .addr_mapped_reg   (addr_mapped_reg),
    .addr_read_only_reg(addr_read_only_reg)
);
