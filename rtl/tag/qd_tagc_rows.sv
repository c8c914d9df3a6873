// Tag cache row arrays of one bank

module qd_tagc_rows
  import qd_tag_pkg::*;
  import qd_tagc_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // Read issued in t3, given in t2
    input  logic                          read_load_t2,
    input  logic                          read_next_t2,
    input  logic [            BROW_W-1:0] read_row_next_t2,
    output logic [             ROW_W-1:0] data_rdata_t4,
    output logic [        MASK_ROW_W-1:0] mask_rdata_t4,
    // Write made in t5, given in t4, and its check bits encoded in t5
    input  logic                          write_load_t4,
    input  logic                          write_next_t4,
    input  logic [            BROW_W-1:0] write_row_next_t4,
    input  logic [           TLINE_W-1:0] data_wdata_next_t4,
    input  logic [     TLINE_NIBBLES-1:0] mask_wdata_next_t4,
    input  logic [     WORDS*CHECK_W-1:0] data_check_t5,
    input  logic [WORDS*MASK_CHECK_W-1:0] mask_check_t5
);

  // Pin registers. Each data part and the mask have enable and address registers of their own,
  // loaded from the same next state as the pipeline's registers and read by its macros alone. The keep
  // attribute stops synthesis from joining them with each other and with the pipeline's registers,
  // which would put every macro of the bank behind one address flop.
  (* keep *) logic [      TLINE_W-1:0] data_wdata_t5;
  (* keep *) logic [TLINE_NIBBLES-1:0] mask_wdata_t5;

  always_ff @(posedge clk) begin
    if (write_load_t4) begin
      data_wdata_t5 <= data_wdata_next_t4;
      mask_wdata_t5 <= mask_wdata_next_t4;
    end
  end

  // Join the check bits, which are encoded in t5 from the row registers of the pipeline. They reach their
  // pins through the encoder, because encoding them in t4 put the encoder behind the decode and the merge,
  // which missed the clock.
  logic [     ROW_W-1:0] data_row_t5;
  logic [MASK_ROW_W-1:0] mask_row_t5;

  assign data_row_t5 = {data_check_t5, data_wdata_t5};
  assign mask_row_t5 = {mask_check_t5, mask_wdata_t5};

  // Data parts
  for (genvar p = 0; p < DATA_PARTS; p++) begin : g_data
    localparam int unsigned LSB = p * DATA_PART_W;
    localparam int unsigned WIDTH = (ROW_W - LSB < DATA_PART_W) ? ROW_W - LSB : DATA_PART_W;

    (* keep *) logic              read_en_t3;
    (* keep *) logic [BROW_W-1:0] read_addr_t3;
    (* keep *) logic              write_en_t5;
    (* keep *) logic [BROW_W-1:0] write_addr_t5;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_en_t3  <= 1'b0;
        write_en_t5 <= 1'b0;
      end else begin
        read_en_t3  <= read_next_t2;
        write_en_t5 <= write_next_t4;
      end
    end

    always_ff @(posedge clk) begin
      if (read_load_t2) begin
        read_addr_t3 <= read_row_next_t2;
      end
      if (write_load_t4) begin
        write_addr_t5 <= write_row_next_t4;
      end
    end

    qd_ram_1r1w #(
        .DEPTH(BROWS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .wen  (write_en_t5),
        .waddr(write_addr_t5),
        .wdata(data_row_t5[LSB+:WIDTH]),
        .ren  (read_en_t3),
        .raddr(read_addr_t3),
        .rdata(data_rdata_t4[LSB+:WIDTH])
    );
  end

  // Mask
  (* keep *) logic              mask_read_en_t3;
  (* keep *) logic [BROW_W-1:0] mask_read_addr_t3;
  (* keep *) logic              mask_write_en_t5;
  (* keep *) logic [BROW_W-1:0] mask_write_addr_t5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_read_en_t3  <= 1'b0;
      mask_write_en_t5 <= 1'b0;
    end else begin
      mask_read_en_t3  <= read_next_t2;
      mask_write_en_t5 <= write_next_t4;
    end
  end

  always_ff @(posedge clk) begin
    if (read_load_t2) begin
      mask_read_addr_t3 <= read_row_next_t2;
    end
    if (write_load_t4) begin
      mask_write_addr_t5 <= write_row_next_t4;
    end
  end

  qd_ram_1r1w #(
      .DEPTH(BROWS),
      .WIDTH(MASK_ROW_W)
  ) u_mask (
      .clk  (clk),
      .wen  (mask_write_en_t5),
      .waddr(mask_write_addr_t5),
      .wdata(mask_row_t5),
      .ren  (mask_read_en_t3),
      .raddr(mask_read_addr_t3),
      .rdata(mask_rdata_t4)
  );

endmodule
