// qd_ram_1p test case

module qd_ram_1p_tb_case #(
    parameter int unsigned DEPTH        = 64,
    parameter int unsigned WIDTH        = 32,
    parameter int          EXPECT_SHAPE = -1,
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
  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic              ren_next;
  logic [ADDR_W-1:0] raddr_next;

  logic shape_ok;
  logic copies;

  if (PIN_COPIES) begin : g_copy
    qd_ram_1p_copy #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .en        (en),
        .we        (we),
        .addr      (addr),
        .wdata     (wdata),
        .ren_next  (ren_next),
        .raddr_next(raddr_next),
        .rdata     (rdata)
    );

    assign copies = u_dut.COPIES;

    // Make sure the RAM really is built of the expected macro with copied pins where it should be
    if (EXPECT_SHAPE >= 0) begin : g_shape
      assign shape_ok = (int'(u_dut.SHAPE) == EXPECT_SHAPE) && (u_dut.COPIES == EXPECT_COPIES);
    end else begin : g_flops
      assign shape_ok = !u_dut.COPIES;
    end
  end else begin : g_plain
    qd_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    assign copies = 1'b0;

    // Make sure the RAM really is built of macros where it should be
    if (EXPECT_SHAPE >= 0) begin : g_shape
      assign shape_ok = (int'(u_dut.g_macro.SHAPE) == EXPECT_SHAPE);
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
    logic                    read_known;
    int unsigned             reads;
    int unsigned             waits;
    int unsigned             bypasses;
    logic                    announced;
    logic                    held_back;
    logic        [ADDR_W-1:0] held_addr;

    rng = new(64'(SEED));
    tally = new($sformatf("qd_ram_1p D%0d W%0d", DEPTH, WIDTH));
    done = 1'b0;
    reads = 0;
    waits = 0;
    bypasses = 0;
    announced = 1'b0;
    held_back = 1'b0;
    held_addr = '0;
    read_known = 1'b0;
    rst_n = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    ren_next = 1'b0;
    raddr_next = '0;
    @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    tally.check(shape_ok, "built of the expected macro");

    // Fill every word so that later reads are known
    for (int unsigned a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = ADDR_W'(a);
      wdata = random_data(rng);
      model[a] = wdata;
    end

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Read data holds until the next read
      if (read_known) tally.check(rdata == read_expected, "read data");

      en = rng.chance(80);
      we = rng.chance(50);
      addr = ADDR_W'(rng.below(DEPTH));
      wdata = random_data(rng);

      // With copied pins a read must have been announced at its address in the cycle before, and a write
      // must not arrive while an earlier one is held back by announced reads. Announce often, at the
      // held-back write's word now and then, and leave some announced reads unused.
      if (PIN_COPIES) begin
        if (announced && en && !we) addr = raddr_next;
        if (en && !we && !announced) en = 1'b0;
        if (en && we && held_back) en = 1'b0;
        if (en && !we && held_back && addr == held_addr) bypasses++;
        if (en && we) held_addr = addr;
        ren_next = rng.chance(55);
        raddr_next = rng.chance(40) ? held_addr : ADDR_W'(rng.below(DEPTH));
        held_back = ((en && we) || held_back) && ren_next;
        if (held_back) waits++;
        announced = ren_next;
      end

      if (en && we) begin
        model[addr] = wdata;
      end else if (en) begin
        read_expected = model[addr];
        read_known = 1'b1;
        reads++;
      end
    end

    @(negedge clk);
    en = 1'b0;
    ren_next = 1'b0;
    tally.check(rdata == read_expected, "read data");
    if (copies) tally.check(waits > 0 && bypasses > 0, "writes held back and read");
    $display("qd_ram_1p D%0d W%0d: %0d reads, %0d writes held back, %0d reads of a held write, %0d passed, %0d failed",
             DEPTH, WIDTH, reads, waits, bypasses, tally.passed, tally.failed);
    passed = tally.passed;
    failed = tally.failed;
    done   = 1'b1;
  end

endmodule
