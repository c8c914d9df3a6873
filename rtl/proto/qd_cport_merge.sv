// Port merge of queued and generated messages

module qd_cport_merge #(
    parameter type payload_t = logic
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic     [1:0] queue_valid,
    input  payload_t [1:0] queue_data,
    output logic     [1:0] queue_pop,
    input  logic     [1:0] gen_valid,
    input  payload_t [1:0] gen_data,
    output logic           gen_take,
    output logic     [1:0] port_valid,
    output payload_t [1:0] port_data,
    input  logic           port_ready
);

  logic select_gen;
  logic take;
  logic both;

  logic hold_q;
  logic hold_gen_q;
  logic turn_gen_q;

  // Keep a waiting source on the port, otherwise alternate between the two
  assign both = queue_valid[0] && gen_valid[0];

  always_comb begin
    if (hold_q) begin
      select_gen = hold_gen_q;
    end else if (both) begin
      select_gen = turn_gen_q;
    end else begin
      select_gen = gen_valid[0];
    end
  end

  assign port_valid = select_gen ? gen_valid : queue_valid;
  assign port_data = select_gen ? gen_data : queue_data;
  assign take = port_valid[0] && port_ready;
  assign queue_pop = (take && !select_gen) ? queue_valid : 2'b00;
  assign gen_take = take && select_gen;

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q     <= 1'b0;
      hold_gen_q <= 1'b0;
      turn_gen_q <= 1'b0;
    end else begin
      hold_q     <= port_valid[0] && !port_ready;
      hold_gen_q <= select_gen;
      if (take && both) begin
        turn_gen_q <= !select_gen;
      end
    end
  end

endmodule
