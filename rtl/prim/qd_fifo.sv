// Flop FIFO with a registered head

module qd_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  // Keep the oldest entry in the head register and the rest in the ring
  localparam int unsigned RING = DEPTH - 1;
  localparam int unsigned RING_PTR_W = (RING > 1) ? unsigned'($clog2(RING)) : 1;
  localparam logic [RING_PTR_W-1:0] RING_LAST = RING_PTR_W'(RING - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  // Check the parameters
  if (DEPTH < 2) begin : g_depth_check
    $error("qd_fifo needs DEPTH of at least 2");
  end

  logic                  push;
  logic                  pop;
  logic                  ring_empty;
  logic                  head_free;
  logic                  head_from_ring;
  logic                  head_from_in;
  logic                  ring_write;
  logic                  head_valid_d;
  logic [   COUNT_W-1:0] count_d;
  logic [   COUNT_W-1:0] ring_count_d;

  logic                  ready_q;
  logic                  head_valid_q;
  logic [     WIDTH-1:0] head_data_q;
  logic [   COUNT_W-1:0] count_q;
  logic [   COUNT_W-1:0] ring_count_q;
  logic [RING_PTR_W-1:0] ring_wr_q;
  logic [RING_PTR_W-1:0] ring_rd_q;
  logic [     WIDTH-1:0] ring_q         [RING];
  logic [     WIDTH-1:0] ring_head;

  // Take a push and a pop
  assign push = in_valid && ready_q;
  assign pop = head_valid_q && out_ready;

  // Steer the write to the head or the ring
  assign ring_empty = (ring_count_q == '0);
  assign head_free = !head_valid_q || pop;
  assign head_from_ring = head_free && !ring_empty;
  assign head_from_in = head_free && ring_empty && push;
  assign ring_write = push && !head_from_in;
  assign head_valid_d = (head_valid_q && !pop) || head_from_ring || head_from_in;

  // Count the entries
  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end

    ring_count_d = ring_count_q;
    if (ring_write && !head_from_ring) begin
      ring_count_d = ring_count_q + 1'b1;
    end else if (head_from_ring && !ring_write) begin
      ring_count_d = ring_count_q - 1'b1;
    end
  end

  // Update the control state. A flush drops a push of the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      head_valid_q <= 1'b0;
      count_q      <= '0;
      ring_count_q <= '0;
      ring_wr_q    <= '0;
      ring_rd_q    <= '0;
    end else if (flush) begin
      ready_q      <= 1'b1;
      head_valid_q <= 1'b0;
      count_q      <= '0;
      ring_count_q <= '0;
      ring_wr_q    <= '0;
      ring_rd_q    <= '0;
    end else begin
      ready_q      <= (count_d != FULL);
      head_valid_q <= head_valid_d;
      count_q      <= count_d;
      ring_count_q <= ring_count_d;
      if (ring_write) begin
        ring_wr_q <= (ring_wr_q == RING_LAST) ? '0 : ring_wr_q + 1'b1;
      end
      if (head_from_ring) begin
        ring_rd_q <= (ring_rd_q == RING_LAST) ? '0 : ring_rd_q + 1'b1;
      end
    end
  end

  // Read the ring's oldest entry, with a defined value for a pointer past the last entry
  always_comb begin
    ring_head = '0;
    for (int unsigned r = 0; r < RING; r++) begin
      if (ring_rd_q == RING_PTR_W'(r)) begin
        ring_head = ring_q[r];
      end
    end
  end

  // Store the data
  always_ff @(posedge clk) begin
    if (ring_write) begin
      ring_q[ring_wr_q] <= in_data;
    end
    if (head_from_ring || head_from_in) begin
      head_data_q <= head_from_ring ? ring_head : in_data;
    end
  end

  assign in_ready  = ready_q;
  assign out_valid = head_valid_q;
  assign out_data  = head_data_q;
  assign count     = count_q;

endmodule
