// Fault record ring

module qd_flt_ring
  import qd_tag_pkg::*;
#(
    localparam int unsigned LANES   = 3,
    localparam int unsigned COUNT_W = $clog2(FLT_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Records in lane order: the tag checker's two lanes, then the tag cache
    input logic        [LANES-1:0] in_valid,
    input qd_flt_rec_t [LANES-1:0] in_record,

    // Oldest record and its removal
    input  logic                      pop,
    output logic        [COUNT_W-1:0] count,
    output logic                      head_valid,
    output qd_flt_rec_t               head,

    // Records written and dropped this cycle
    output logic             written,
    output logic [LANES-1:0] dropped
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned PTR_W = $clog2(FLT_ENTRIES);
  localparam int unsigned ROWS = FLT_ENTRIES / BANKS;
  localparam int unsigned ROW_W = PTR_W - BANK_W;
  localparam int unsigned REC_W = $bits(qd_flt_rec_t);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(FLT_ENTRIES);

  logic [LANES-1:0]                        arrive;
  logic [LANES-1:0]                        accept;
  logic [LANES-1:0][  BANK_W-1:0]          rank;
  logic [  BANK_W-1:0]                     write_count;
  logic [ COUNT_W-1:0]                     count_d;
  logic                                    pop_take;
  logic [   PTR_W-1:0]                     rd_after;
  logic [   BANKS-1:0][   REC_W-1:0]       bank_rdata;

  logic [ COUNT_W-1:0]                     count_q;
  logic [   PTR_W-1:0]                     wr_q;
  logic [   PTR_W-1:0]                     rd_q;
  logic                                    head_valid_q;

  // Take records while there is room, in lane order. Lane 1 of the tag checker comes only with lane 0.
  assign arrive = {in_valid[2], in_valid[1] && in_valid[0], in_valid[0]};

  always_comb begin
    logic [BANK_W-1:0] ahead;
    ahead = '0;
    for (int l = 0; l < LANES; l++) begin
      rank[l]   = ahead;
      accept[l] = arrive[l] && (count_q + COUNT_W'(ahead) < FULL);
      ahead    = ahead + BANK_W'(arrive[l]);
    end
  end

  always_comb begin
    write_count = '0;
    for (int l = 0; l < LANES; l++) begin
      write_count = write_count + BANK_W'(accept[l]);
    end
  end

  assign pop_take = pop && (count_q != '0);
  assign count_d  = count_q + COUNT_W'(write_count) - COUNT_W'(pop_take);
  assign rd_after = pop_take ? rd_q + PTR_W'(1) : rd_q;

  // Record n is in bank n mod 4; each bank reads its oldest record every cycle
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam logic [BANK_W-1:0] BANK = BANK_W'(bank);

    logic                  wen;
    logic      [ROW_W-1:0] waddr;
    qd_flt_rec_t           wdata;
    logic      [ROW_W-1:0] oldest_row;

    always_comb begin
      logic [PTR_W-1:0] slot;
      wen   = 1'b0;
      waddr = '0;
      wdata = in_record[0];
      for (int l = 0; l < LANES; l++) begin
        slot = wr_q + PTR_W'(rank[l]);
        if (accept[l] && slot[BANK_W-1:0] == BANK) begin
          wen   = 1'b1;
          waddr = slot[PTR_W-1:BANK_W];
          wdata = in_record[l];
        end
      end
    end

    assign oldest_row = ROW_W'((rd_after + PTR_W'(BANK - rd_after[BANK_W-1:0])) >> BANK_W);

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

  // The head read is good once its record was written ahead the read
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
  assign head = qd_flt_rec_t'(bank_rdata[rd_q[BANK_W-1:0]]);
  assign written = accept != '0;
  assign dropped = arrive & ~accept;

endmodule
