// Order checker bindings for the queues

bind qd_fifo qd_fifo_order_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_qd_fifo_order_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind qd_fifo_2w qd_fifo_2w_order_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_qd_fifo_2w_order_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_data (out_data),
    .out_pop  (out_pop),
    .count    (count)
);

bind qd_rqueue qd_rqueue_order_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_qd_rqueue_order_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_data  (in_data),
    .in_commit(in_commit),
    .out_valid(out_valid),
    .out_data (out_data),
    .out_pop  (out_pop),
    .free     (free)
);

bind qd_txq qd_txq_order_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_qd_txq_order_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_data (out_data),
    .out_pop  (out_pop),
    .out_drop (out_drop),
    .count    (count)
);
