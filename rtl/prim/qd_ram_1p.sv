// One-port RAM

module qd_ram_1p
  import qd_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem_q[addr] <= wdata;
      end
      if (en && !we) begin
        rdata_q <= mem_q[addr];
      end
    end

    assign rdata = rdata_q;
  end else begin : g_macro
    localparam int unsigned SHAPE = ram_1p_shape(DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = RAM_1P_DEPTH[SHAPE];
    localparam int unsigned MACRO_WIDTH = RAM_1P_WIDTH[SHAPE];
    localparam int unsigned MACRO_ADDR_W = unsigned'($clog2(MACRO_DEPTH));
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? unsigned'($clog2(ROWS)) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

    logic [ROW_W+MACRO_ADDR_W-1:0]            addr_full;
    logic [      MACRO_ADDR_W-1:0]            word;
    logic [             ROW_W-1:0]            row;
    logic [             PAD_W-1:0]            wdata_pad;
    logic [              ROWS-1:0][PAD_W-1:0] row_rdata;
    logic [             ROW_W-1:0]            read_row_q;

    always_comb begin
      addr_full = '0;
      addr_full[ADDR_W-1:0] = addr;
    end

    assign word = addr_full[MACRO_ADDR_W-1:0];
    assign row = addr_full[MACRO_ADDR_W+:ROW_W];
    assign wdata_pad = PAD_W'(wdata);

    // Remember which row answers the read. Read data then holds until the next read, because
    // a macro keeps its output through writes and idle cycles.
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row_q <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      localparam logic [ROW_W-1:0] ROW = ROW_W'(r);

      logic select;

      assign select = en && (row == ROW);

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (SHAPE == 0) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(word),
              .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == 1) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(word),
              .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(word),
              .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Drop the padding columns of the last macro
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0] read_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // Select the answering row, with a defined value for a row past the last
    always_comb begin
      read_pad = '0;
      for (int unsigned r = 0; r < ROWS; r++) begin
        if (read_row_q == ROW_W'(r)) begin
          read_pad = row_rdata[r];
        end
      end
    end

    assign rdata = read_pad[WIDTH-1:0];
  end

endmodule
