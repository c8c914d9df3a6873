// Checker for qd_ram_1p_copy

module qd_ram_1p_copy_chk #(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic              ren_next,
    input logic [ADDR_W-1:0] raddr_next
);

  logic              announced_q;
  logic [ADDR_W-1:0] announced_addr_q;
  logic              held_back_q;

  // Remember the read announced for this cycle, and whether a write is still held back by announced reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      announced_q <= 1'b0;
      held_back_q <= 1'b0;
    end else begin
      announced_q <= ren_next;
      held_back_q <= ((en && we) || held_back_q) && ren_next;
    end
  end

  always_ff @(posedge clk) begin
    announced_addr_q <= raddr_next;
  end

  // Every read was announced in the cycle before, at the same address, since the macros read from copies
  // loaded then. A read in the first cycle after reset therefore fails.
  a_read_announced :
  assert property (@(posedge clk) disable iff (!rst_n) en && !we |-> announced_q);

  a_read_address_announced :
  assert property (@(posedge clk) disable iff (!rst_n) en && !we |-> addr == announced_addr_q);

  // The wrapper holds one write back, so a second write would overwrite it
  a_one_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) en && we |-> !held_back_q);

endmodule
