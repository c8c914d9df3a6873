// Reset synchronizer

module qd_rst_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync
);

  localparam int unsigned STAGES = 2;

  logic [STAGES-1:0] sync_q;

  // Assert at once, release on the second edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_sync = sync_q[STAGES-1];

endmodule
