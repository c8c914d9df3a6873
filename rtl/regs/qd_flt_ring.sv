// Fault record ring

module qd_flt_ring
  import qd_tag_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(FLT_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Records, lane 0 first
    input logic      [1:0] in_valid,
    input qd_fault_t [1:0] in_record,

    // Oldest record and its removal
    input  logic                    pop,
    output logic      [COUNT_W-1:0] count,
    output logic                    head_valid,
    output qd_fault_t               head,

    // Records written and dropped this cycle
    output logic       written,
    output logic [1:0] dropped
);

  localparam int unsigned PTR_W = $clog2(FLT_ENTRIES);
  localparam int unsigned ROWS = FLT_ENTRIES / 2;
  localparam int unsigned ROW_W = PTR_W - 1;
  localparam int unsigned REC_W = $bits(qd_fault_t);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(FLT_ENTRIES);

  logic [        1:0]            arrive;
  logic [        1:0]            accept;
  logic [        1:0]            write_count;
  logic [COUNT_W-1:0]            count_d;
  logic                          pop_take;
  logic [  PTR_W-1:0]            rd_next;
  logic [  PTR_W-1:0]            wr_next;
  logic [  PTR_W-1:0]            rd_after;
  logic [        1:0][REC_W-1:0] bank_rdata;

  logic [COUNT_W-1:0]            count_q;
  logic [  PTR_W-1:0]            wr_q;
  logic [  PTR_W-1:0]            rd_q;
  logic                          head_valid_q;

  // Take records while there is room, lane 0 first
  assign arrive = {in_valid[1] && in_valid[0], in_valid[0]};
  assign accept[0] = arrive[0] && (count_q != FULL);
  assign accept[1] = arrive[1] && (count_q < FULL - COUNT_W'(1));
  assign write_count = {1'b0, accept[0]} + {1'b0, accept[1]};
  assign pop_take = pop && (count_q != '0);
  assign count_d = count_q + COUNT_W'(write_count) - COUNT_W'(pop_take);
  assign wr_next = wr_q + PTR_W'(1);
  assign rd_next = rd_q + PTR_W'(1);
  assign rd_after = pop_take ? rd_next : rd_q;

  // Record n is in bank n mod 2; each bank reads its oldest record every cycle
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    localparam logic BANK = 1'(bank);

    logic                  wen;
    logic      [ROW_W-1:0] waddr;
    qd_fault_t             wdata;
    logic      [ROW_W-1:0] oldest_row;

    assign wen = (accept[0] && wr_q[0] == BANK) || (accept[1] && wr_next[0] == BANK);
    assign waddr = (wr_q[0] == BANK) ? wr_q[PTR_W-1:1] : wr_next[PTR_W-1:1];
    assign wdata = (wr_q[0] == BANK) ? in_record[0] : in_record[1];
    assign oldest_row = rd_after[PTR_W-1:1] + ROW_W'(rd_after[0] && !BANK);

    qd_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(REC_W)
    ) u_ram (
        .clk  (clk),
        .wen  (wen),
        .waddr(waddr),
        .wdata(wdata),
        .ren  (1'b1),
        .raddr(oldest_row),
        .rdata(bank_rdata[bank])
    );
  end

  // The head read is good once its record was written before the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= '0;
      wr_q         <= '0;
      rd_q         <= '0;
      head_valid_q <= 1'b0;
    end else begin
      count_q      <= count_d;
      wr_q         <= wr_q + PTR_W'(write_count);
      rd_q         <= rd_after;
      head_valid_q <= (count_q - COUNT_W'(pop_take)) != '0;
    end
  end

  assign count = count_q;
  assign head_valid = head_valid_q;
  assign head = qd_fault_t'(bank_rdata[rd_q[0]]);
  assign written = accept[0];
  assign dropped = arrive & ~accept;

endmodule
