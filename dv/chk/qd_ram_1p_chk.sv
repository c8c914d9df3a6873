// Checker for qd_ram_1p

module qd_ram_1p_chk #(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1
) (
    // Only a depth short of a power of two has addresses to check
    /* verilator lint_off UNUSEDSIGNAL */
    input logic              clk,
    input logic              en,
    input logic [ADDR_W-1:0] addr
    /* verilator lint_on UNUSEDSIGNAL */
);

  /* verilator lint_off UNUSEDSIGNAL */
  logic armed;
  /* verilator lint_on UNUSEDSIGNAL */

  // Wait for the first edge, which applies the callers' reset held from time zero
  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  if (DEPTH != (1 << ADDR_W)) begin : g_range
    a_addr_range :
    assert property (@(posedge clk) armed && en |-> addr < ADDR_W'(DEPTH));
  end

endmodule
