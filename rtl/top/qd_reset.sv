// Reset and strap

module qd_reset
  import qd_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic role_home,
    output logic rst_n_unit,
    output logic role
);

  logic rst_n_sync;
  logic strap_done;
  logic role_q;

  qd_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // Capture the strap in the first cycle after release; the units leave reset one cycle later
  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      strap_done <= 1'b0;
      role_q     <= ROLE_HOST;
    end else if (!strap_done) begin
      strap_done <= 1'b1;
      role_q     <= role_home;
    end
  end

  // Assert the units' reset with the synchronized reset itself, so it never waits for a clock edge
  assign rst_n_unit = strap_done && rst_n_sync;
  assign role       = role_q;

endmodule
