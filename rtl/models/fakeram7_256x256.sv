// Simulation model of fakeram7_256x256

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem_q[256];

  // Write, or read into the output register, which holds between reads
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end
  end

`ifdef QD_RAM_INJECT
  // Flip one stored bit, for error injection by a testbench that defines QD_RAM_INJECT
  function automatic void fakeram7_256x256_flip(input int row, input int bit_index);
    mem_q[row[7:0]][bit_index[7:0]] ^= 1'b1;
  endfunction

  export "DPI-C" function fakeram7_256x256_flip;
`endif

endmodule
