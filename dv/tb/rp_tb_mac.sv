// ============================================================================
// rp_tb_mac.sv : behavioral egress MAC with a 16-cell FIFO
// ============================================================================

`timescale 1ns / 1ps

// Counts and times mix int and longint, and widen exactly as written.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module rp_tb_mac #(
    parameter int PORT   = 0,
    parameter int PORT_W = 5
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              m_deq_valid,
    input  logic              m_deq_ready,
    input  logic [PORT_W-1:0] m_deq_port,
    input  logic              m_deq_last,
    input  logic [       8:0] m_deq_bytes,
    output logic              credit_return
);

  import rp_tb_pkg::*;

  localparam int DEPTH = 16;

  int     fifo_bytes[$];
  bit     fifo_last [$];
  longint budget;

  // ==========================================================================
  // Fill and drain
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_bytes.delete();
      fifo_last.delete();
      budget        <= 0;
      credit_return <= 1'b0;
    end else begin
      automatic bit     drained = 0;
      automatic longint next_budget = budget;
      automatic int     held = fifo_bytes.size();

      // A frame of L bytes takes L + 20 bytes of wire time
      if (fifo_bytes.size() > 0) begin
        automatic
        longint
        cost = longint'(fifo_bytes[0] + (fifo_last[0] ? WIRE_OVERHEAD : 0)) * RATE_ONE;
        if (mac_unlimited[PORT]) begin
          drained = 1;
        end else begin
          next_budget = budget + mac_rate[PORT];
          if (next_budget >= cost) begin
            drained     = 1;
            next_budget = next_budget - cost;
          end
        end
        if (drained) begin
          mac_wire_bytes[PORT] += fifo_bytes[0] + (fifo_last[0] ? WIRE_OVERHEAD : 0);
          mac_cells[PORT]++;
          void'(fifo_bytes.pop_front());
          void'(fifo_last.pop_front());
        end
      end else begin
        // An idle link banks no wire time
        next_budget = 0;
      end
      budget        <= next_budget;
      credit_return <= drained;

      if (m_deq_valid && m_deq_ready && m_deq_port == PORT[PORT_W-1:0]) begin
        if (held >= DEPTH) begin
          mac_errors++;
          tb_error($sformatf("MAC %0d FIFO overflow: a cell was sent without a credit", PORT));
        end
        fifo_bytes.push_back(int'(m_deq_bytes));
        fifo_last.push_back(m_deq_last);
      end
    end
  end

endmodule
