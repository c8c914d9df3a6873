// qd_ram_1r1w test case

module qd_ram_1r1w_tb_case #(
    parameter int unsigned DEPTH        = 64,
    parameter int unsigned WIDTH        = 32,
    parameter int          EXPECT_ROWS  = -1,
    parameter int unsigned SEED         = 1,
    parameter int unsigned CYCLES       = 8000
) (
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);

  import qd_tb_pkg::*;

  localparam int unsigned ADDR_W = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1;

  logic              clk;
  logic              wen;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              ren;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  qd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  function automatic logic [WIDTH-1:0] random_data(qd_tb_rng rng);
    logic [WIDTH-1:0] data;
    logic [31:0] word;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0) word = rng.next();
      data[i] = word[i%32];
    end
    return data;
  endfunction

  // Make sure the RAM really is built of macros where it should be
  logic shape_ok;
  if (EXPECT_ROWS >= 0) begin : g_shape
    assign shape_ok = (int'(u_dut.g_macro.ROWS) == EXPECT_ROWS);
  end else begin : g_flops
    assign shape_ok = 1'b1;
  end

  initial begin
    qd_tb_rng                rng;
    qd_tb_tally              tally;
    logic        [WIDTH-1:0] model         [DEPTH];
    logic        [WIDTH-1:0] read_expected;
    logic                    read_due;
    int unsigned             reads;
    int unsigned             collisions;

    rng = new(64'(SEED));
    tally = new($sformatf("qd_ram_1r1w D%0d W%0d", DEPTH, WIDTH));
    done = 1'b0;
    reads = 0;
    collisions = 0;
    read_due = 1'b0;
    wen = 1'b0;
    ren = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    @(posedge clk);
    tally.check(shape_ok, "built of the expected macro");

    // Fill every word so that later reads are known
    for (int unsigned a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      wen = 1'b1;
      waddr = ADDR_W'(a);
      wdata = random_data(rng);
      model[a] = wdata;
    end

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Read data arrives the cycle after the read
      if (read_due) tally.check(rdata == read_expected, "read data");

      // Aim many reads at the word being written to see the old contents
      wen = rng.chance(60);
      ren = rng.chance(60);
      waddr = ADDR_W'(rng.below(DEPTH));
      raddr = rng.chance(30) ? waddr : ADDR_W'(rng.below(DEPTH));
      wdata = random_data(rng);
      read_due = ren;
      if (ren) begin
        read_expected = model[raddr];
        reads++;
        if (wen && waddr == raddr) collisions++;
      end
      if (wen) model[waddr] = wdata;
    end

    @(negedge clk);
    wen = 1'b0;
    ren = 1'b0;
    if (read_due) tally.check(rdata == read_expected, "read data");
    tally.check(collisions > 0, "reads met writes to the same word");
    $display("qd_ram_1r1w D%0d W%0d: %0d reads, %0d beside a write, %0d passed, %0d failed", DEPTH,
             WIDTH, reads, collisions, tally.passed, tally.failed);
    passed = tally.passed;
    failed = tally.failed;
    done   = 1'b1;
  end

endmodule
