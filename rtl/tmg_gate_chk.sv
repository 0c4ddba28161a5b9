// assertions sample the reset that the flops use asynchronously
/* verilator lint_off SYNCASYNCNET */
module tmg_gate_chk #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             gate_en_i,
    input logic             bank_write_i,
    input logic [WIDTH-1:0] bank_i
);

  // every write of the bank falls in a cycle with the gate open
  a_write_open :
  assert property (@(posedge clk) disable iff (!rst_n) bank_write_i |-> gate_en_i);

  // no register of the bank changes while the gate is closed
  a_closed_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !gate_en_i |=> $stable(bank_i));

  c_gate_close :
  cover property (@(posedge clk) disable iff (!rst_n) gate_en_i ##1 !gate_en_i);

endmodule
/* verilator lint_on SYNCASYNCNET */
