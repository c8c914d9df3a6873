// Checker bindings for the primitives

bind qd_fifo qd_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_qd_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind qd_fifo_2w qd_fifo_2w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_qd_fifo_2w_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_data (out_data),
    .out_pop  (out_pop),
    .count    (count)
);

bind qd_rqueue qd_rqueue_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_qd_rqueue_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_commit(in_commit),
    .out_valid(out_valid),
    .out_data (out_data),
    .out_pop  (out_pop),
    .free     (free),
    .overflow (overflow)
);

bind qd_ram_1p qd_ram_1p_chk #(
    .DEPTH(DEPTH)
) u_qd_ram_1p_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);

bind qd_ram_1r1w qd_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_qd_ram_1r1w_chk (
    .clk  (clk),
    .wen  (wen),
    .waddr(waddr),
    .ren  (ren),
    .raddr(raddr)
);

bind qd_ram_1r1w_copy qd_ram_1r1w_copy_chk #(
    .DEPTH(DEPTH)
) u_qd_ram_1r1w_copy_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ren       (ren),
    .raddr     (raddr),
    .ren_next  (ren_next),
    .raddr_next(raddr_next)
);

bind qd_ram_1p_copy qd_ram_1p_copy_chk #(
    .DEPTH(DEPTH)
) u_qd_ram_1p_copy_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .en        (en),
    .we        (we),
    .addr      (addr),
    .ren_next  (ren_next),
    .raddr_next(raddr_next)
);

bind qd_txq qd_txq_chk #(
    .WIDTH     (WIDTH),
    .FIT_W     (FIT_W),
    .DEPTH     (DEPTH),
    .IN_LANES  (IN_LANES),
    .LATE_CHECK(LATE_CHECK)
) u_qd_txq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .in_valid        (in_valid),
    .in_ready        (in_ready),
    .in_check        (in_check),
    .late_refuse     (late_refuse),
    .late_patch_valid(late_patch_valid),
    .out_valid       (out_valid),
    .out_fit         (out_fit),
    .out_data        (out_data),
    .out_pop         (out_pop),
    .count           (count),
    .late_mark       (late_q[3:0]),
    .wait_mark       (wait_q),
    .check_mark      (check_q)
);
