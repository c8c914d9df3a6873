// One-read one-write RAM with copied macro pins

module qd_ram_1r1w_copy #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              wen,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              ren,
    input  logic [ADDR_W-1:0] raddr,
    input  logic              ren_next,
    input  logic [ADDR_W-1:0] raddr_next,
    output logic [ WIDTH-1:0] rdata
);

  // The ports behave as those of qd_ram_1r1w, and every read must also be announced on ren_next and
  // raddr_next in the cycle before.

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_WIDTH = 64;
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

    qd_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .wen  (wen),
        .waddr(waddr),
        .wdata(wdata),
        .ren  (ren),
        .raddr(raddr),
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

    // Each group of up to 16 macros of a row gets its own copy of the addresses and enables, and each group of
    // up to 16 rows its own copy of the write data. No logic reads a copy, and the keep attribute stops synthesis
    // from joining equal copies back into one flop that fans out to the whole array.
    (* keep *)logic [ROWS-1:0][GROUPS-1:0]                   wen_copy_q;
    (* keep *)logic [ROWS-1:0][GROUPS-1:0][MACRO_ADDR_W-1:0] waddr_copy_q;
    (* keep *)logic [ROWS-1:0][GROUPS-1:0]                   ren_copy_q;
    (* keep *)logic [ROWS-1:0][GROUPS-1:0][MACRO_ADDR_W-1:0] raddr_copy_q;
    (* keep *)logic [DATA_COPIES-1:0][WIDTH-1:0]             wdata_copy_q;

    // The same values for the wrapper's own logic
    (* keep *)logic                                          write_pending_q;
    (* keep *)logic [ADDR_W-1:0]                             write_addr_q;
    (* keep *)logic [WIDTH-1:0]                              write_data_q;
    (* keep *)logic                                          read_pending_q;
    (* keep *)logic [ADDR_W-1:0]                             read_addr_q;
    (* keep *)logic [ROWS-1:0]                               read_row_hot_q;

    // Drop the padding columns of the last macro. The read address is the announced one, and only the bound
    // checker compares the two.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0] read_pad;
    logic             unused_raddr;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_raddr = ^raddr;

    always_comb begin
      waddr_full = '0;
      raddr_full = '0;
      waddr_full[ADDR_W-1:0] = waddr;
      raddr_full[ADDR_W-1:0] = raddr_next;
    end

    assign write_word = waddr_full[MACRO_ADDR_W-1:0];
    assign read_word  = raddr_full[MACRO_ADDR_W-1:0];
    assign write_row  = waddr_full[MACRO_ADDR_W+:ROW_W];
    assign read_row   = raddr_full[MACRO_ADDR_W+:ROW_W];

    // Load the write copies. The write reaches the macros a cycle late.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wen_copy_q      <= '0;
        write_pending_q <= 1'b0;
      end else begin
        for (int unsigned r = 0; r < ROWS; r++) begin
          wen_copy_q[r] <= {GROUPS{wen && (write_row == ROW_W'(r))}};
        end
        write_pending_q <= wen;
      end
    end

    // Load the address and data copies in every cycle, because a hold would put a multiplexer on their
    // outputs. Only the enable copies decide what the macros do.
    always_ff @(posedge clk) begin
      waddr_copy_q <= {(ROWS * GROUPS) {write_word}};
      wdata_copy_q <= {DATA_COPIES{wdata}};
      write_addr_q <= waddr;
      write_data_q <= wdata;
    end

    // Load the read copies from the announced read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ren_copy_q     <= '0;
        read_pending_q <= 1'b0;
      end else begin
        for (int unsigned r = 0; r < ROWS; r++) begin
          ren_copy_q[r] <= {GROUPS{ren_next && (read_row == ROW_W'(r))}};
        end
        read_pending_q <= ren_next;
      end
    end

    always_ff @(posedge clk) begin
      raddr_copy_q <= {(ROWS * GROUPS) {read_word}};
      read_addr_q  <= raddr_next;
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

    // Answer a read of the word that the late write is filling from the write's own data
    assign bypass = read_pending_q && write_pending_q && (read_addr_q == write_addr_q);

    // Hold the last answer when the macros read without a read at the port. A read at the port always has its
    // macro read, which the bound checker asserts.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        use_held_q <= 1'b0;
      end else if (ren) begin
        use_held_q <= bypass;
      end else if (read_pending_q) begin
        use_held_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (ren && bypass) begin
        held_q <= write_data_q;
      end else if (!ren && read_pending_q) begin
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

        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (ren_copy_q[r][GROUP]),
            .raddr_in (raddr_copy_q[r][GROUP]),
            .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (wen_copy_q[r][GROUP]),
            .waddr_in (waddr_copy_q[r][GROUP]),
            .wdata_in (pin_wdata[DATA][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1)
        );
      end
    end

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
