// Watched-entry order check for queue harnesses

module qd_order_watch_fv #(
    parameter int unsigned WIDTH   = 2,
    parameter int unsigned LANES   = 2,
    parameter int unsigned INDEX_W = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic [  LANES-1:0]            push,
    input  logic [  LANES-1:0][WIDTH-1:0] push_data,
    input  logic [  LANES-1:0]            pop,
    input  logic [  LANES-1:0][WIDTH-1:0] pop_data,
    output logic [INDEX_W-1:0]            pushed_q,
    output logic [INDEX_W-1:0]            popped_q
);

  logic [INDEX_W-1:0] push_total;
  logic [INDEX_W-1:0] pop_total;
  logic [  LANES-1:0] push_watch;
  logic [  LANES-1:0] pop_watch;
  logic [  WIDTH-1:0] watch_data;

  logic [INDEX_W-1:0] watch_q;
  logic               held_q;
  logic [  WIDTH-1:0] held_data_q;

  // Pick the watched entry at random. The watched number has no initial value and keeps it, so the proof
  // covers every choice.
  always_ff @(posedge clk) watch_q <= watch_q;

  // Number the lanes in order, lane 0 first
  always_comb begin
    push_total = '0;
    pop_total  = '0;
    watch_data = push_data[0];
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      push_total = push_total + INDEX_W'(push[lane]);
      pop_total = pop_total + INDEX_W'(pop[lane]);
      push_watch[lane] = push[lane] && (pushed_q + INDEX_W'(lane) == watch_q);
      pop_watch[lane] = pop[lane] && (popped_q + INDEX_W'(lane) == watch_q);
    end
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (push_watch[lane]) watch_data = push_data[lane];
    end
  end

  // Follow the watched entry from its push to its pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      popped_q <= '0;
      held_q   <= 1'b0;
    end else if (clear) begin
      pushed_q <= '0;
      popped_q <= '0;
      held_q   <= 1'b0;
    end else begin
      pushed_q <= pushed_q + push_total;
      popped_q <= popped_q + pop_total;
      if (push_watch != '0) begin
        held_q <= 1'b1;
      end else if (pop_watch != '0) begin
        held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_watch != '0) begin
      held_data_q <= watch_data;
    end
  end

  // The watched pop returns the watched push
  always_comb begin
    if (rst_n) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (pop_watch[lane]) begin
          assert (held_q);
          assert (pop_data[lane] == held_data_q);
        end
      end
    end
  end

endmodule
