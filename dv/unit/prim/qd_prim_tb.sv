// Primitive testbench

module qd_prim_tb;

  localparam int unsigned CASES = 35;

  logic [CASES-1:0] done;
  int unsigned passed[CASES];
  int unsigned failed[CASES];

  qd_fifo_tb_case #(
      .WIDTH(16),
      .DEPTH(2),
      .SEED (11)
  ) u_fifo_d2 (
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  qd_fifo_tb_case #(
      .WIDTH(8),
      .DEPTH(5),
      .SEED (12)
  ) u_fifo_d5 (
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  qd_fifo_tb_case #(
      .WIDTH(33),
      .DEPTH(8),
      .SEED (13)
  ) u_fifo_d8 (
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  qd_fifo_2w_tb_case #(
      .WIDTH(16),
      .DEPTH(4),
      .SEED (21)
  ) u_fifo_2w_d4 (
      .done  (done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );

  qd_fifo_2w_tb_case #(
      .WIDTH(512),
      .DEPTH(8),
      .SEED (22)
  ) u_fifo_2w_d8 (
      .done  (done[4]),
      .passed(passed[4]),
      .failed(failed[4])
  );

  // Flop banks
  qd_rqueue_tb_case #(
      .WIDTH(16),
      .DEPTH(256),
      .SEED (31)
  ) u_rqueue_flops (
      .done  (done[5]),
      .passed(passed[5]),
      .failed(failed[5])
  );

  // Banks of one row of fakeregfile_64x64
  qd_rqueue_tb_case #(
      .WIDTH      (160),
      .DEPTH      (64),
      .EXPECT_ROWS(1),
      .SEED       (32)
  ) u_rqueue_64x64 (
      .done  (done[6]),
      .passed(passed[6]),
      .failed(failed[6])
  );

  // Banks of two rows of fakeregfile_64x64
  qd_rqueue_tb_case #(
      .WIDTH      (100),
      .DEPTH      (256),
      .EXPECT_ROWS(2),
      .SEED       (33)
  ) u_rqueue_two_rows (
      .done  (done[7]),
      .passed(passed[7]),
      .failed(failed[7])
  );

  // Banks of two rows of six fakeregfile_64x64, with copied pins
  qd_rqueue_tb_case #(
      .WIDTH      (330),
      .DEPTH      (256),
      .EXPECT_ROWS(2),
      .SEED       (34)
  ) u_rqueue_copies (
      .done  (done[25]),
      .passed(passed[25]),
      .failed(failed[25])
  );

  // One-port flops
  qd_ram_1p_tb_case #(
      .DEPTH(64),
      .WIDTH(32),
      .SEED (41)
  ) u_1p_flops (
      .done  (done[8]),
      .passed(passed[8]),
      .failed(failed[8])
  );

  // Two rows and two columns of fakeram7_256x256, the last column padded
  qd_ram_1p_tb_case #(
      .DEPTH       (320),
      .WIDTH       (300),
      .EXPECT_SHAPE(1),
      .SEED        (42)
  ) u_1p_256x256 (
      .done  (done[9]),
      .passed(passed[9]),
      .failed(failed[9])
  );

  // Three columns of fakeram7_64x256
  qd_ram_1p_tb_case #(
      .DEPTH       (64),
      .WIDTH       (520),
      .EXPECT_SHAPE(0),
      .SEED        (43)
  ) u_1p_64x256 (
      .done  (done[10]),
      .passed(passed[10]),
      .failed(failed[10])
  );

  // One fakeram7_128x64, partly used
  qd_ram_1p_tb_case #(
      .DEPTH       (100),
      .WIDTH       (60),
      .EXPECT_SHAPE(2),
      .SEED        (44)
  ) u_1p_128x64 (
      .done  (done[11]),
      .passed(passed[11]),
      .failed(failed[11])
  );

  // Replay buffer shape
  qd_ram_1p_tb_case #(
      .DEPTH       (128),
      .WIDTH       (1152),
      .EXPECT_SHAPE(1),
      .SEED        (45)
  ) u_1p_replay (
      .done  (done[12]),
      .passed(passed[12]),
      .failed(failed[12])
  );

  // One-read one-write flops
  qd_ram_1r1w_tb_case #(
      .DEPTH(32),
      .WIDTH(64),
      .SEED (46)
  ) u_1r1w_flops (
      .done  (done[13]),
      .passed(passed[13]),
      .failed(failed[13])
  );

  // Two rows and two columns of fakeregfile_64x64
  qd_ram_1r1w_tb_case #(
      .DEPTH      (128),
      .WIDTH      (100),
      .EXPECT_ROWS(2),
      .SEED       (47)
  ) u_1r1w_two_rows (
      .done  (done[14]),
      .passed(passed[14]),
      .failed(failed[14])
  );

  // Two columns of fakeregfile_64x64
  qd_ram_1r1w_tb_case #(
      .DEPTH      (64),
      .WIDTH      (100),
      .EXPECT_ROWS(1),
      .SEED       (48)
  ) u_1r1w_64x64 (
      .done  (done[15]),
      .passed(passed[15]),
      .failed(failed[15])
  );

  // Five rows of fakeregfile_64x64 for a depth short of a power of two
  qd_ram_1r1w_tb_case #(
      .DEPTH      (300),
      .WIDTH      (70),
      .EXPECT_ROWS(5),
      .SEED       (49)
  ) u_1r1w_rows (
      .done  (done[16]),
      .passed(passed[16]),
      .failed(failed[16])
  );

  qd_secded_tb_case #(
      .DATA_W        (64),
      .EXPECT_CHECK_W(8),
      .SEED          (51)
  ) u_secded_64 (
      .done  (done[17]),
      .passed(passed[17]),
      .failed(failed[17])
  );

  qd_secded_tb_case #(
      .DATA_W        (32),
      .EXPECT_CHECK_W(7),
      .SEED          (52)
  ) u_secded_32 (
      .done  (done[18]),
      .passed(passed[18]),
      .failed(failed[18])
  );

  qd_secded_tb_case #(
      .DATA_W        (128),
      .EXPECT_CHECK_W(9),
      .PATTERNS      (6),
      .SEED          (53)
  ) u_secded_128 (
      .done  (done[19]),
      .passed(passed[19]),
      .failed(failed[19])
  );

  qd_rst_sync_tb_case u_rst_sync (
      .done  (done[20]),
      .passed(passed[20]),
      .failed(failed[20])
  );

  // Copied pins on flops, which ignore them
  qd_ram_1r1w_tb_case #(
      .DEPTH     (32),
      .WIDTH     (64),
      .PIN_COPIES(1'b1),
      .SEED      (54)
  ) u_1r1w_copy_flops (
      .done  (done[21]),
      .passed(passed[21]),
      .failed(failed[21])
  );

  // Copied pins on four macros, which keep their direct pins
  qd_ram_1r1w_tb_case #(
      .DEPTH      (128),
      .WIDTH      (100),
      .EXPECT_ROWS(2),
      .PIN_COPIES (1'b1),
      .SEED       (55)
  ) u_1r1w_copy_small (
      .done  (done[22]),
      .passed(passed[22]),
      .failed(failed[22])
  );

  // Copied pins on five rows of two macros
  qd_ram_1r1w_tb_case #(
      .DEPTH        (300),
      .WIDTH        (70),
      .EXPECT_ROWS  (5),
      .PIN_COPIES   (1'b1),
      .EXPECT_COPIES(1'b1),
      .SEED         (56)
  ) u_1r1w_copy_rows (
      .done  (done[23]),
      .passed(passed[23]),
      .failed(failed[23])
  );

  // Copied pins on two rows of 18 macros, two copies a row
  qd_ram_1r1w_tb_case #(
      .DEPTH        (128),
      .WIDTH        (1100),
      .EXPECT_ROWS  (2),
      .PIN_COPIES   (1'b1),
      .EXPECT_COPIES(1'b1),
      .CYCLES       (4000),
      .SEED         (57)
  ) u_1r1w_copy_groups (
      .done  (done[24]),
      .passed(passed[24]),
      .failed(failed[24])
  );

  // One-port copied pins on flops, on the replay buffer's five macros, and on two rows of three
  qd_ram_1p_tb_case #(
      .DEPTH     (64),
      .WIDTH     (32),
      .PIN_COPIES(1'b1),
      .SEED      (46)
  ) u_1p_copy_flops (
      .done  (done[26]),
      .passed(passed[26]),
      .failed(failed[26])
  );

  qd_ram_1p_tb_case #(
      .DEPTH        (128),
      .WIDTH        (1152),
      .EXPECT_SHAPE (1),
      .PIN_COPIES   (1'b1),
      .EXPECT_COPIES(1'b1),
      .CYCLES       (4000),
      .SEED         (47)
  ) u_1p_copy_replay (
      .done  (done[27]),
      .passed(passed[27]),
      .failed(failed[27])
  );

  qd_ram_1p_tb_case #(
      .DEPTH        (512),
      .WIDTH        (600),
      .EXPECT_SHAPE (1),
      .PIN_COPIES   (1'b1),
      .EXPECT_COPIES(1'b1),
      .CYCLES       (4000),
      .SEED         (48)
  ) u_1p_copy_rows (
      .done  (done[28]),
      .passed(passed[28]),
      .failed(failed[28])
  );

  // Transmit queues read with a registered pop
  qd_txq_tb_case #(
      .WIDTH(16),
      .DEPTH(4),
      .SEED (61)
  ) u_txq_d4 (
      .done  (done[29]),
      .passed(passed[29]),
      .failed(failed[29])
  );

  qd_txq_tb_case #(
      .WIDTH     (16),
      .DEPTH     (4),
      .LATE_CHECK(1'b0),
      .SEED      (65)
  ) u_txq_d4_plain (
      .done  (done[30]),
      .passed(passed[30]),
      .failed(failed[30])
  );

  qd_txq_tb_case #(
      .WIDTH  (600),
      .DEPTH  (6),
      .PATCH_W(20),
      .SEED   (62)
  ) u_txq_d6 (
      .done  (done[31]),
      .passed(passed[31]),
      .failed(failed[31])
  );

  qd_txq_tb_case #(
      .WIDTH   (24),
      .DEPTH   (8),
      .IN_LANES(1),
      .SEED    (63)
  ) u_txq_d8_one (
      .done  (done[32]),
      .passed(passed[32]),
      .failed(failed[32])
  );

  qd_txq_tb_case #(
      .WIDTH     (24),
      .DEPTH     (8),
      .IN_LANES  (1),
      .LATE_CHECK(1'b0),
      .SEED      (66)
  ) u_txq_d8_one_plain (
      .done  (done[33]),
      .passed(passed[33]),
      .failed(failed[33])
  );

  qd_txq_tb_case #(
      .WIDTH  (40),
      .DEPTH  (5),
      .PATCH_W(8),
      .SEED   (64)
  ) u_txq_d5_patch (
      .done  (done[34]),
      .passed(passed[34]),
      .failed(failed[34])
  );

  initial begin
    wait (&done);
    $display("%0d passed, %0d failed", passed.sum(), failed.sum());
    if (failed.sum() != 0 || passed.sum() == 0) $fatal(1, "primitive tests failed");
    $finish;
  end

endmodule
