// qd_ram_1r1w test case

module qd_ram_1r1w_tb_case #(
    parameter int unsigned DEPTH        = 64,
    parameter int unsigned WIDTH        = 32,
    parameter int          EXPECT_ROWS  = -1,
    parameter int unsigned SEED         = 1,
    parameter int unsigned CYCLES       = 8000,
    parameter bit          PIN_COPIES   = 1'b0,
    parameter bit          EXPECT_COPIES = 1'b0
) (
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);

  import qd_tb_pkg::*;

  localparam int unsigned ADDR_W = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1;

  logic              clk;
  logic              rst_n;
  logic              wen;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              ren;
  logic [ADDR_W-1:0] raddr;
  logic              ren_next;
  logic [ADDR_W-1:0] raddr_next;
  logic [ WIDTH-1:0] rdata;

  logic shape_ok;

  if (PIN_COPIES) begin : g_copy
    qd_ram_1r1w_copy #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .wen       (wen),
        .waddr     (waddr),
        .wdata     (wdata),
        .ren       (ren),
        .raddr     (raddr),
        .ren_next  (ren_next),
        .raddr_next(raddr_next),
        .rdata     (rdata)
    );

    // Make sure the RAM really is built of macros with copied pins where it should be
    if (EXPECT_ROWS >= 0) begin : g_shape
      assign shape_ok = (int'(u_dut.ROWS) == EXPECT_ROWS) && (u_dut.COPIES == EXPECT_COPIES);
    end else begin : g_flops
      assign shape_ok = !u_dut.COPIES;
    end
  end else begin : g_plain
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

    // Make sure the RAM really is built of macros where it should be
    if (EXPECT_ROWS >= 0) begin : g_shape
      assign shape_ok = (int'(u_dut.g_macro.ROWS) == EXPECT_ROWS);
    end else begin : g_flops
      assign shape_ok = 1'b1;
    end
  end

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


  initial begin
    qd_tb_rng                rng;
    qd_tb_tally              tally;
    logic        [WIDTH-1:0] model         [DEPTH];
    logic        [WIDTH-1:0] read_expected;
    logic                    read_due;
    logic                    read_seen;
    logic                    last_wen;
    logic        [ADDR_W-1:0] last_waddr;
    int unsigned             reads;
    int unsigned             collisions;
    int unsigned             late_hits;
    int unsigned             holds;

    rng = new(64'(SEED));
    tally = new($sformatf("qd_ram_1r1w D%0d W%0d", DEPTH, WIDTH));
    done = 1'b0;
    reads = 0;
    collisions = 0;
    late_hits = 0;
    holds = 0;
    read_due = 1'b0;
    read_seen = 1'b0;
    last_wen = 1'b0;
    last_waddr = '0;
    rst_n = 1'b0;
    wen = 1'b0;
    ren = 1'b0;
    waddr = '0;
    raddr = '0;
    ren_next = 1'b0;
    raddr_next = '0;
    wdata = '0;
    @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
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

      // Read data arrives the cycle after the read and holds until the next read
      if (read_due) begin
        tally.check(rdata == read_expected, "read data");
      end else if (read_seen) begin
        tally.check(rdata == read_expected, "held read data");
        holds++;
      end

      // Aim many reads at the word being written to see the old contents. With copied pins every read is
      // announced a cycle ahead, not every announced read happens, and many reads hit the word written in the
      // cycle before, which the macros take a cycle late.
      wen = rng.chance(60);
      if (PIN_COPIES) begin
        ren = ren_next && rng.chance(75);
        raddr = raddr_next;
        waddr = rng.chance(30) ? raddr : ADDR_W'(rng.below(DEPTH));
        ren_next = rng.chance(70);
        raddr_next = rng.chance(40) ? waddr : ADDR_W'(rng.below(DEPTH));
      end else begin
        ren = rng.chance(60);
        waddr = ADDR_W'(rng.below(DEPTH));
        raddr = rng.chance(30) ? waddr : ADDR_W'(rng.below(DEPTH));
      end
      wdata = random_data(rng);
      read_due = ren;
      if (ren) begin
        read_expected = model[raddr];
        read_seen = 1'b1;
        reads++;
        if (wen && waddr == raddr) collisions++;
        if (last_wen && last_waddr == raddr) late_hits++;
      end
      last_wen = wen;
      last_waddr = waddr;
      if (wen) model[waddr] = wdata;
    end

    @(negedge clk);
    wen = 1'b0;
    ren = 1'b0;
    ren_next = 1'b0;
    if (read_due) tally.check(rdata == read_expected, "read data");
    tally.check(collisions > 0, "reads met writes to the same word");
    tally.check(late_hits > 0, "reads followed writes to the same word");
    tally.check(holds > 0, "read data was held");
    $display("qd_ram_1r1w D%0d W%0d%s: %0d reads, %0d beside a write, %0d after one, %0d held, %0d passed, %0d failed",
             DEPTH, WIDTH, PIN_COPIES ? " copied pins" : "", reads, collisions, late_hits, holds, tally.passed,
             tally.failed);
    passed = tally.passed;
    failed = tally.failed;
    done   = 1'b1;
  end

endmodule
