// One-read one-write RAM

module qd_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1
) (
    input  logic              clk,
    input  logic              wen,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              ren,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // A read and a write of the same address in one cycle return the old contents. Every build,
  // flops or macros, behaves this way, and callers that need the new data must forward it.

  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Tile with fakeregfile_64x64 only. A deeper array stacks them in rows, because the abstract of
  // fakeregfile_128x64 puts its M4 power stripes inside its pins and cannot be routed clean.
  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_WIDTH = 64;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (wen) begin
        mem_q[waddr] <= wdata;
      end
      if (ren) begin
        rdata_q <= mem_q[raddr];
      end
    end

    assign rdata = rdata_q;
  end else begin : g_macro
    localparam int unsigned MACRO_ADDR_W = unsigned'($clog2(MACRO_DEPTH));
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? unsigned'($clog2(ROWS)) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

    logic [ROW_W+MACRO_ADDR_W-1:0]            waddr_full;
    logic [ROW_W+MACRO_ADDR_W-1:0]            raddr_full;
    logic [      MACRO_ADDR_W-1:0]            write_word;
    logic [      MACRO_ADDR_W-1:0]            read_word;
    logic [             ROW_W-1:0]            write_row;
    logic [             ROW_W-1:0]            read_row;
    logic [             PAD_W-1:0]            wdata_pad;
    logic [              ROWS-1:0][PAD_W-1:0] row_rdata;
    logic [              ROWS-1:0]            read_hot_q;

    always_comb begin
      waddr_full = '0;
      raddr_full = '0;
      waddr_full[ADDR_W-1:0] = waddr;
      raddr_full[ADDR_W-1:0] = raddr;
    end

    assign write_word = waddr_full[MACRO_ADDR_W-1:0];
    assign read_word  = raddr_full[MACRO_ADDR_W-1:0];
    assign write_row  = waddr_full[MACRO_ADDR_W+:ROW_W];
    assign read_row   = raddr_full[MACRO_ADDR_W+:ROW_W];
    assign wdata_pad  = PAD_W'(wdata);

    // Remember which row answers the read, one-hot, so that no decode sits between the flops and the
    // select of every data bit
    always_ff @(posedge clk) begin
      if (ren) begin
        for (int unsigned r = 0; r < ROWS; r++) begin
          read_hot_q[r] <= (read_row == ROW_W'(r));
        end
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      localparam logic [ROW_W-1:0] ROW = ROW_W'(r);

      logic write_select;
      logic read_select;

      assign write_select = wen && (write_row == ROW);
      assign read_select  = ren && (read_row == ROW);

      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (read_select),
            .raddr_in (read_word),
            .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (write_select),
            .waddr_in (write_word),
            .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1)
        );
      end
    end

    // Drop the padding columns of the last macro
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0] read_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // Select the answering row
    always_comb begin
      read_pad = '0;
      for (int unsigned r = 0; r < ROWS; r++) begin
        read_pad = read_pad | (row_rdata[r] & {PAD_W{read_hot_q[r]}});
      end
    end

    assign rdata = read_pad[WIDTH-1:0];
  end

endmodule
