// Head flags of a transmit queue

module qd_cport_head #(
    parameter  int unsigned FLAGS   = 1,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [        1:0]            push,
    input  logic [        1:0][FLAGS-1:0] in_flags,
    input  logic [COUNT_W-1:0]            count,
    input  logic [        1:0]            out_pop,
    output logic [        1:0][FLAGS-1:0] out_flags
);

  logic [DEPTH-1:0][FLAGS-1:0] held;
  logic [DEPTH-1:0][FLAGS-1:0] flags_d;

  logic [      1:0][FLAGS-1:0] head_d;

  logic [DEPTH-1:0][FLAGS-1:0] flags_q;
  logic [      1:0]            pop_q;
  logic [      1:0][FLAGS-1:0] head_q;

  // Keep the entries as they were before last cycle's pops and apply those pops as the entries are read, so the
  // late pops from the packer load only the two head lanes and a register here
  for (genvar k = 0; k < DEPTH; k++) begin : g_held
    if (k + 2 < DEPTH) begin : g_two
      assign held[k] = pop_q[1] ? flags_q[k+2] : (pop_q[0] ? flags_q[k+1] : flags_q[k]);
    end else if (k + 1 < DEPTH) begin : g_one
      assign held[k] = pop_q[0] ? flags_q[k+1] : flags_q[k];
    end else begin : g_none
      assign held[k] = flags_q[k];
    end
  end

  // Append the pushes behind the held entries
  for (genvar k = 0; k < DEPTH; k++) begin : g_next
    localparam logic [COUNT_W:0] AT = (COUNT_W + 1)'(k);

    always_comb begin
      flags_d[k] = held[k];
      if (AT == {1'b0, count} && push[0]) begin
        flags_d[k] = in_flags[0];
      end else if (AT == {1'b0, count} + 1'b1 && push[1]) begin
        flags_d[k] = in_flags[1];
      end
    end
  end

  // Shift the two head lanes by this cycle's pops, so the packer reads them straight from flops
  for (genvar lane = 0; lane < 2; lane++) begin : g_head
    assign head_d[lane] = out_pop[1] ? flags_d[lane+2] : (out_pop[0] ? flags_d[lane+1] : flags_d[lane]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q <= '0;
      pop_q   <= '0;
      head_q  <= '0;
    end else begin
      flags_q <= flags_d;
      pop_q   <= out_pop;
      head_q  <= head_d;
    end
  end

  assign out_flags = head_q;

endmodule
