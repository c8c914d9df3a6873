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
    .WIDTH  (WIDTH),
    .FIT_W  (FIT_W),
    .DEPTH  (DEPTH),
    .PATCH_W(PATCH_W),
    .CLEAR_W(CLEAR_W)
) u_qd_txq_order_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .in_valid        (in_valid),
    .in_ready        (in_ready),
    .in_data         (in_data),
    .in_fit          (in_fit),
    .in_refuse       (in_refuse),
    .in_check        (in_check),
    .late_refuse     (late_refuse),
    .late_pass       (late_pass),
    .late_patch_valid(late_patch_valid),
    .late_patch      (late_patch),
    .out_valid       (out_valid),
    .out_fit         (out_fit),
    .out_data        (out_data),
    .out_pop         (out_pop),
    .count           (count)
);
