// ============================================================================
// rp_mcast_cover.sv : copy unit cover points
// ============================================================================

`include "rp_tm_defs.vh"

module rp_mcast_cover #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            m_app_valid,
    input logic                            m_app_ready,
    input logic                            m_dsc_valid,
    input logic                            m_dsc_ready,
    input logic                            s_cpf_valid,
    input logic [$clog2(COPY_ENTRIES)-1:0] s_cpf_copy,
    input logic                            s_crd_valid,
    input logic                            s_crd_ready,
    input logic [$clog2(COPY_ENTRIES)-1:0] s_crd_copy,
    input logic                            s_wcr_valid,
    input logic [                     1:0] cprel_count
);

  logic append;

  assign append = m_app_valid && m_app_ready;

  cp_copy_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_dsc_valid && m_dsc_ready && append ##1 append ##1 append)
    rp_cover_pkg::hit("cp_copy_burst");

  cp_copy_read_meets_walker :
  cover property (@(posedge clk) disable iff (!rst_n) s_crd_valid && s_wcr_valid)
    rp_cover_pkg::hit("cp_copy_read_meets_walker");

  cp_copy_read_refused :
  cover property (@(posedge clk) disable iff (!rst_n) s_crd_valid && !s_crd_ready)
    rp_cover_pkg::hit("cp_copy_read_refused");

  cp_copy_link_same_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_cpf_valid && s_crd_valid && s_cpf_copy[1:0] == s_crd_copy[1:0])
    rp_cover_pkg::hit("cp_copy_link_same_bank");

  cp_two_copies_released :
  cover property (@(posedge clk) disable iff (!rst_n) cprel_count == 2'd2)
    rp_cover_pkg::hit("cp_two_copies_released");

endmodule

bind rp_mcast rp_mcast_cover #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .m_app_valid(m_app_valid),
    .m_app_ready(m_app_ready),
    .m_dsc_valid(m_dsc_valid),
    .m_dsc_ready(m_dsc_ready),
    .s_cpf_valid(s_cpf_valid),
    .s_cpf_copy (s_cpf_copy),
    .s_crd_valid(s_crd_valid),
    .s_crd_ready(s_crd_ready),
    .s_crd_copy (s_crd_copy),
    .s_wcr_valid(s_wcr_valid),
    .cprel_count(cprel_count)
);
