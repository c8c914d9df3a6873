// One-port RAM with copied macro pins

module qd_ram_1p_copy
  import qd_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              ren_next,
    input  logic [ADDR_W-1:0] raddr_next,
    output logic [ WIDTH-1:0] rdata
);

  // The ports behave as those of qd_ram_1p, and every read must also be announced on ren_next and
  // raddr_next in the cycle before. A write reaches the macros in the first cycle after it that has no
  // announced read, so a second write must not arrive while the first is still held back.

  localparam int unsigned FLOP_MAX_BITS = 4096;

  localparam int unsigned SHAPE = ram_1p_shape(DEPTH, WIDTH);
  localparam int unsigned MACRO_DEPTH = RAM_1P_DEPTH[SHAPE];
  localparam int unsigned MACRO_WIDTH = RAM_1P_WIDTH[SHAPE];
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

  // Copy the pins of an array of more than four macros, at most 16 macros to a copy
  localparam int unsigned COPY_MIN_MACROS = 5;
  localparam int unsigned COPY_PINS = 16;
  localparam bit COPIES = (DEPTH * WIDTH > FLOP_MAX_BITS) && (ROWS * COLS >= COPY_MIN_MACROS);

  if (!COPIES) begin : g_plain
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_next;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_next = rst_n ^ ren_next ^ (^raddr_next);

    qd_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_macro
    localparam int unsigned MACRO_ADDR_W = unsigned'($clog2(MACRO_DEPTH));
    localparam int unsigned ROW_W = (ROWS > 1) ? unsigned'($clog2(ROWS)) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
    localparam int unsigned GROUPS = (COLS + COPY_PINS - 1) / COPY_PINS;
    localparam int unsigned GROUP_COLS = (COLS + GROUPS - 1) / GROUPS;
    localparam int unsigned DATA_COPIES = (ROWS + COPY_PINS - 1) / COPY_PINS;
    localparam int unsigned DATA_ROWS = (ROWS + DATA_COPIES - 1) / DATA_COPIES;

    logic                                     port_read;
    logic                                     port_write;
    logic                                     write_want;
    logic [            ADDR_W-1:0]            write_addr;
    logic [             WIDTH-1:0]            write_data;
    logic [ROW_W+MACRO_ADDR_W-1:0]            waddr_full;
    logic [ROW_W+MACRO_ADDR_W-1:0]            raddr_full;
    logic [      MACRO_ADDR_W-1:0]            write_word;
    logic [      MACRO_ADDR_W-1:0]            read_word;
    logic [             ROW_W-1:0]            write_row;
    logic [             ROW_W-1:0]            read_row;
    logic [              ROWS-1:0][PAD_W-1:0] row_rdata;
    logic [       DATA_COPIES-1:0][PAD_W-1:0] pin_wdata;
    logic [              ROWS-1:0]            read_hot_q;
    logic                                     bypass;
    logic                                     use_held_q;
    logic [             WIDTH-1:0]            held_q;

    // Each group of up to 16 macros of a row gets its own copy of the enable, write enable and address,
    // and each group of up to 16 rows its own copy of the write data. No logic reads a copy, and the keep
    // attribute stops synthesis from joining equal copies back into one flop.
    (* keep *)logic [ROWS-1:0][GROUPS-1:0]                   ce_copy_q;
    (* keep *)logic [ROWS-1:0][GROUPS-1:0]                   we_copy_q;
    (* keep *)logic [ROWS-1:0][GROUPS-1:0][MACRO_ADDR_W-1:0] addr_copy_q;
    (* keep *)logic [DATA_COPIES-1:0][WIDTH-1:0]             wdata_copy_q;

    // The same values for the wrapper's own logic
    (* keep *)logic                                          wait_q;
    (* keep *)logic [ADDR_W-1:0]                             wait_addr_q;
    (* keep *)logic [WIDTH-1:0]                              wait_data_q;
    (* keep *)logic                                          read_pending_q;
    (* keep *)logic [ROWS-1:0]                               read_row_hot_q;

    assign port_read  = en && !we;
    assign port_write = en && we;

    // Take the new write, or the one held back
    assign write_want = port_write || wait_q;
    assign write_addr = port_write ? addr : wait_addr_q;
    assign write_data = port_write ? wdata : wait_data_q;

    always_comb begin
      waddr_full = '0;
      raddr_full = '0;
      waddr_full[ADDR_W-1:0] = write_addr;
      raddr_full[ADDR_W-1:0] = raddr_next;
    end

    assign write_word = waddr_full[MACRO_ADDR_W-1:0];
    assign read_word  = raddr_full[MACRO_ADDR_W-1:0];
    assign write_row  = waddr_full[MACRO_ADDR_W+:ROW_W];
    assign read_row   = raddr_full[MACRO_ADDR_W+:ROW_W];

    // Load the enable copies. An announced read takes the macros in the next cycle and holds the write
    // back, because a write can wait and a read cannot.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ce_copy_q      <= '0;
        we_copy_q      <= '0;
        wait_q         <= 1'b0;
        read_pending_q <= 1'b0;
      end else begin
        for (int unsigned r = 0; r < ROWS; r++) begin
          ce_copy_q[r] <= {GROUPS{ren_next ? (read_row == ROW_W'(r)) :
              (write_want && (write_row == ROW_W'(r)))}};
          we_copy_q[r] <= {GROUPS{!ren_next}};
        end
        wait_q         <= write_want && ren_next;
        read_pending_q <= ren_next;
      end
    end

    // Load the address and data copies in every cycle, because a hold would put a multiplexer on their
    // outputs. Only the enable copies decide what the macros do.
    always_ff @(posedge clk) begin
      addr_copy_q  <= {(ROWS * GROUPS) {ren_next ? read_word : write_word}};
      wdata_copy_q <= {DATA_COPIES{write_data}};
      wait_addr_q  <= write_addr;
      wait_data_q  <= write_data;
      for (int unsigned r = 0; r < ROWS; r++) begin
        read_row_hot_q[r] <= (read_row == ROW_W'(r));
      end
    end

    // Remember which row the macros answer from
    always_ff @(posedge clk) begin
      if (read_pending_q) begin
        read_hot_q <= read_row_hot_q;
      end
    end

    // Answer a read of the word that a held-back write is to fill from the write's own data
    assign bypass = port_read && wait_q && (addr == wait_addr_q);

    // Hold the last answer when the macros read without a read at the port. A read at the port always has
    // its macro read, which the bound checker asserts.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        use_held_q <= 1'b0;
      end else if (port_read) begin
        use_held_q <= bypass;
      end else if (read_pending_q) begin
        use_held_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (port_read && bypass) begin
        held_q <= wait_data_q;
      end else if (!port_read && read_pending_q) begin
        held_q <= rdata;
      end
    end

    for (genvar d = 0; d < DATA_COPIES; d++) begin : g_data
      assign pin_wdata[d] = PAD_W'(wdata_copy_q[d]);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        localparam int unsigned GROUP = c / GROUP_COLS;
        localparam int unsigned DATA = r / DATA_ROWS;

        if (SHAPE == 0) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (ce_copy_q[r][GROUP]),
              .we_in  (we_copy_q[r][GROUP]),
              .addr_in(addr_copy_q[r][GROUP]),
              .wd_in  (pin_wdata[DATA][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == 1) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (ce_copy_q[r][GROUP]),
              .we_in  (we_copy_q[r][GROUP]),
              .addr_in(addr_copy_q[r][GROUP]),
              .wd_in  (pin_wdata[DATA][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (ce_copy_q[r][GROUP]),
              .we_in  (we_copy_q[r][GROUP]),
              .addr_in(addr_copy_q[r][GROUP]),
              .wd_in  (pin_wdata[DATA][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Drop the padding columns of the last macro
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0] read_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // Select the answering row, or the held answer
    always_comb begin
      read_pad = '0;
      for (int unsigned r = 0; r < ROWS; r++) begin
        read_pad = read_pad | (row_rdata[r] & {PAD_W{read_hot_q[r]}});
      end
    end

    assign rdata = use_held_q ? held_q : read_pad[WIDTH-1:0];
  end

endmodule
