// Checker for qd_axib_rd

module qd_axib_rd_chk
  import qd_pkg::*;
  import qd_axib_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       run_load,
    input logic       sel_err,
    input logic       sel_two,
    input qd_ax_dat_t rxq_rd_dat
);

  // A read-data message carries as many beats as the run it answers has left, up to two
  a_pair_count :
  assert property (@(posedge clk) disable iff (!rst_n) run_load && !sel_err |-> rxq_rd_dat.two == sel_two);

endmodule

bind qd_axib_rd qd_axib_rd_chk u_qd_axib_rd_chk (.*);
