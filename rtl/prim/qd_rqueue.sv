// Two-lane receive queue behind RAM banks

module qd_rqueue #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          flush,
    input  logic [        1:0]            in_valid,
    input  logic [        1:0][WIDTH-1:0] in_data,
    output logic [        1:0]            out_valid,
    output logic [        1:0][WIDTH-1:0] out_data,
    input  logic [        1:0]            out_pop,
    output logic [COUNT_W-1:0]            free,
    output logic                          overflow
);

  localparam int unsigned PTR_W = unsigned'($clog2(DEPTH));
  localparam int unsigned BANK_DEPTH = DEPTH / 2;
  localparam int unsigned BANK_ADDR_W = PTR_W - 1;
  localparam int unsigned STAGE = 4;
  localparam int unsigned STAGE_W = unsigned'($clog2(STAGE + 1));
  localparam logic [COUNT_W-1:0] EMPTY_FREE = COUNT_W'(DEPTH);
  localparam logic [COUNT_W-1:0] COUNT_ONE = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] COUNT_TWO = COUNT_W'(2);
  localparam logic [STAGE_W-1:0] STAGE_ONE = STAGE_W'(1);

  // Check the parameters
  if (DEPTH < 8 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("qd_rqueue needs a power-of-two DEPTH of at least 8");
  end

  logic [        1:0]              accept;
  logic [        1:0]              push_count;
  logic [        1:0]              pop_count;
  logic [        2:0][STAGE_W-1:0] kept_by_pop;
  logic [        2:0][STAGE_W-1:0] room_by_pop;
  logic [        2:0][        1:0] read_by_pop;
  logic [STAGE_W-1:0]              kept;
  logic [STAGE_W-1:0]              stage_room;
  logic                            bypass_open;
  logic [        1:0]              bypass_count;
  logic [        1:0]              write_count;
  logic [        1:0]              read_count;
  logic [        1:0]              arrive_count;
  logic [        1:0][  WIDTH-1:0] arrive_data;
  logic [        1:0][  WIDTH-1:0] write_data;
  logic [        1:0][  WIDTH-1:0] bank_rdata;
  logic [STAGE_W-1:0]              stage_count_d;

  logic [STAGE_W-1:0]              stage_count_q;
  logic [        1:0]              out_valid_q;
  logic [  STAGE-1:0][  WIDTH-1:0] stage_q;
  logic [        1:0]              flight_count_q;
  logic                            flight_bank_q;
  logic [  PTR_W-1:0]              wr_q;
  logic [  PTR_W-1:0]              wr_next_q;
  logic [  PTR_W-1:0]              rd_q;
  logic [  PTR_W-1:0]              rd_next_q;
  logic [COUNT_W-1:0]              ram_count_q;
  logic [COUNT_W-1:0]              free_q;
  logic                            overflow_q;

  // Accept what fits, lane 0 first. A lane without room is dropped and flagged.
  assign accept[0]  = in_valid[0] && !flush && (free_q != '0);
  assign accept[1]  = in_valid[1] && accept[0] && (free_q > COUNT_ONE);
  assign push_count = {1'b0, accept[0]} + {1'b0, accept[1]};
  assign pop_count  = {1'b0, out_pop[0]} + {1'b0, out_pop[1]};

  // Work out the stage room and the reads for each pop count from flops alone, so that
  // out_pop only selects and stays a short path to the RAM read enables
  always_comb begin
    for (int unsigned p = 0; p < 3; p++) begin
      logic [STAGE_W-1:0] read_room;
      kept_by_pop[p] = stage_count_q - STAGE_W'(p);
      room_by_pop[p] = STAGE_W'(STAGE) - kept_by_pop[p];
      read_room = room_by_pop[p] - STAGE_W'(flight_count_q);
      read_by_pop[p] = 2'd2;
      if (ram_count_q < COUNT_TWO) begin
        read_by_pop[p] = ram_count_q[1:0];
      end
      if (read_room < STAGE_W'(read_by_pop[p])) begin
        read_by_pop[p] = read_room[1:0];
      end
    end
  end

  // Select by the pop count, with no index that could pass the third case
  always_comb begin
    if (&out_pop) begin
      kept       = kept_by_pop[2];
      stage_room = room_by_pop[2];
      read_count = read_by_pop[2];
    end else if (|out_pop) begin
      kept       = kept_by_pop[1];
      stage_room = room_by_pop[1];
      read_count = read_by_pop[1];
    end else begin
      kept       = kept_by_pop[0];
      stage_room = room_by_pop[0];
      read_count = read_by_pop[0];
    end
    if (flush) begin
      read_count = '0;
    end
  end

  // Bypass the RAM only when nothing older sits in it or in flight from it
  assign bypass_open = (ram_count_q == '0) && (flight_count_q == '0);

  always_comb begin
    bypass_count = '0;
    if (bypass_open) begin
      bypass_count = (stage_room < STAGE_W'(push_count)) ? stage_room[1:0] : push_count;
    end
    write_count = push_count - bypass_count;
  end

  // Order the lanes written to the RAM, oldest first
  assign write_data[0] = (bypass_count == 2'd1) ? in_data[1] : in_data[0];
  assign write_data[1] = in_data[1];

  // Take arrivals from last cycle's RAM reads or from the bypass
  always_comb begin
    if (flight_count_q != '0) begin
      arrive_count   = flight_count_q;
      arrive_data[0] = bank_rdata[flight_bank_q];
      arrive_data[1] = bank_rdata[!flight_bank_q];
    end else begin
      arrive_count   = bypass_count;
      arrive_data[0] = in_data[0];
      arrive_data[1] = in_data[1];
    end
  end

  assign stage_count_d = kept + STAGE_W'(arrive_count);

  // Interleave the banks by entry parity
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                   write_first;
    logic                   read_first;
    logic                   wen;
    logic                   ren;
    logic [BANK_ADDR_W-1:0] waddr;
    logic [BANK_ADDR_W-1:0] raddr;

    assign write_first = (wr_q[0] == b[0]);
    assign read_first = (rd_q[0] == b[0]);
    assign wen = write_first ? (write_count != '0) : (write_count == 2'd2);
    assign ren = read_first ? (read_count != '0) : (read_count == 2'd2);
    assign waddr = write_first ? wr_q[PTR_W-1:1] : wr_next_q[PTR_W-1:1];
    assign raddr = read_first ? rd_q[PTR_W-1:1] : rd_next_q[PTR_W-1:1];

    qd_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .wen  (wen),
        .waddr(waddr),
        .wdata(write_first ? write_data[0] : write_data[1]),
        .ren  (ren),
        .raddr(raddr),
        .rdata(bank_rdata[b])
    );
  end

  // Update the control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_count_q  <= '0;
      out_valid_q    <= '0;
      flight_count_q <= '0;
      flight_bank_q  <= 1'b0;
      wr_q           <= '0;
      wr_next_q      <= PTR_W'(1);
      rd_q           <= '0;
      rd_next_q      <= PTR_W'(1);
      ram_count_q    <= '0;
      free_q         <= EMPTY_FREE;
      overflow_q     <= 1'b0;
    end else if (flush) begin
      stage_count_q  <= '0;
      out_valid_q    <= '0;
      flight_count_q <= '0;
      flight_bank_q  <= 1'b0;
      wr_q           <= '0;
      wr_next_q      <= PTR_W'(1);
      rd_q           <= '0;
      rd_next_q      <= PTR_W'(1);
      ram_count_q    <= '0;
      free_q         <= EMPTY_FREE;
      overflow_q     <= 1'b0;
    end else begin
      stage_count_q  <= stage_count_d;
      out_valid_q    <= {stage_count_d > STAGE_ONE, stage_count_d != '0};
      flight_count_q <= read_count;
      if (read_count != '0) begin
        flight_bank_q <= rd_q[0];
      end
      if (write_count != '0) begin
        wr_q      <= wr_q + PTR_W'(write_count);
        wr_next_q <= wr_next_q + PTR_W'(write_count);
      end
      if (read_count != '0) begin
        rd_q      <= rd_q + PTR_W'(read_count);
        rd_next_q <= rd_next_q + PTR_W'(read_count);
      end
      ram_count_q <= ram_count_q + COUNT_W'(write_count) - COUNT_W'(read_count);
      free_q      <= free_q - COUNT_W'(push_count) + COUNT_W'(pop_count);
      overflow_q  <= (in_valid[0] && !accept[0]) || (in_valid[1] && !accept[1]);
    end
  end

  // Shift the pops out of the output stage, then append the arrivals
  for (genvar i = 0; i < STAGE; i++) begin : g_stage
    localparam logic [STAGE_W-1:0] INDEX = STAGE_W'(i);

    logic             shift;
    logic             fill;
    logic [WIDTH-1:0] shift_data;
    logic [WIDTH-1:0] fill_data;

    assign shift = (pop_count != '0) && (INDEX < kept);
    assign fill = (INDEX >= kept) && (INDEX < stage_count_d);
    assign fill_data = (INDEX == kept) ? arrive_data[0] : arrive_data[1];

    if (i + 2 < int'(STAGE)) begin : g_two
      assign shift_data = (pop_count == 2'd2) ? stage_q[i+2] : stage_q[i+1];
    end else if (i + 1 < int'(STAGE)) begin : g_one
      assign shift_data = stage_q[i+1];
    end else begin : g_none
      assign shift_data = stage_q[i];
    end

    always_ff @(posedge clk) begin
      if (shift || fill) begin
        stage_q[i] <= shift ? shift_data : fill_data;
      end
    end
  end

  assign out_valid = out_valid_q;
  assign out_data[0] = stage_q[0];
  assign out_data[1] = stage_q[1];
  assign free = free_q;
  assign overflow = overflow_q;

endmodule
