// Unpacker half-flit decode

module qd_rxup_half
  import qd_pkg::*;
#(
    parameter logic AXI_STR_EN = 1'b0,
    localparam int unsigned HALF_POS = 2 * HALF_SLOTS,
    localparam int unsigned CNT_W = 5,
    localparam int unsigned ORD_W = 4,
    localparam int unsigned GRAN_W = TAG_W + SLOT_W
) (
    input logic              clk,
    input logic              rst_n,
    input logic              lsm_up_valid_r1,
    input logic              lsm_up_half1_r1,
    input logic [HALF_W-1:0] lsm_up_data_r1,
    input logic              lsm_up_flush,

    // Half 0
    output logic [ HALF_SLOTS-1:0][SLOT_W-1:0]            h0_slot_r1,
    output logic [      SLOTS-1:0]                        h0_map_r1,
    output logic [POOLS*RET_W-1:0]                        h0_crd_r1,
    output logic [ HALF_SLOTS-1:0][       1:0][POOLS-1:0] h0_cls_r1,
    output logic [ HALF_SLOTS-1:0][       1:0]            h0_line_r1,
    output logic [ HALF_SLOTS-1:0]                        h0_partial_r1,
    output logic                                          h0_err_kind_r1,
    output logic                                          h0_err_mask_r1,
    output logic [      SLOTS-1:0][ ORD_W-1:0]            h0_ord_r1,
    output logic [      ORD_W-1:0]                        h0_dtot_r1,

    // Half 1 and the whole flit
    output logic                                           flit_valid_r2,
    output logic [HALF_SLOTS-1:0][  SLOT_W-1:0]            h1_slot_r2,
    output logic [HALF_SLOTS-1:0][         1:0][POOLS-1:0] h1_cls_r2,
    output logic [HALF_SLOTS-1:0][         1:0]            h1_line_r2,
    output logic [HALF_SLOTS-1:0]                          h1_partial_r2,
    output logic                                           h1_mask_out_r2,
    output logic                                           h1_err_kind_r2,
    output logic                                           h1_err_mask_r2,
    output logic [     SLOTS-1:0][  GRAN_W-1:0]            cmp_gran_r2,
    output logic [     POOLS-1:0][HALF_POS-1:0][CNT_W-1:0] h0_cls_pre_r2,
    output logic [     POOLS-1:0][   CNT_W-1:0]            h0_cls_tot_r2,
    output logic [  HALF_POS-1:0][   CNT_W-1:0]            h0_line_pre_r2,
    output logic [     CNT_W-1:0]                          h0_line_tot_r2
);

  function automatic logic [CNT_W-1:0] count_below(logic [HALF_POS-1:0] bits, int unsigned pos);
    logic [HALF_POS-1:0] below;
    below = (HALF_POS'(1) << pos) - HALF_POS'(1);
    count_below = CNT_W'($countones(bits & below));
  endfunction

  // Decode half 0

  logic                                            h0_load;
  qd_hdr_t                                         h0_hdr;
  logic    [HALF_SLOTS-1:0][SLOT_W-1:0]            h0_slot;
  logic    [HALF_SLOTS-1:0][ TAG_W-1:0]            h0_tag;
  logic    [HALF_SLOTS-1:0][       1:0][POOLS-1:0] h0_cls;
  logic    [HALF_SLOTS-1:0][       1:0]            h0_line;
  logic    [HALF_SLOTS-1:0]                        h0_partial;
  logic                                            h0_mask_out;
  logic                                            h0_err_kind;
  logic                                            h0_err_mask;
  logic    [     SLOTS-1:0][ ORD_W-1:0]            h0_ord;
  logic    [     ORD_W-1:0]                        h0_dtot;
  logic    [     SLOTS-1:0][ SLOTS-1:0]            h0_csel;

  logic    [HALF_SLOTS-1:0][ TAG_W-1:0]            h0_tag_r1;
  logic                                            h0_mask_out_r1;
  logic    [     SLOTS-1:0][ SLOTS-1:0]            h0_csel_r1;

  assign h0_load = lsm_up_valid_r1 && !lsm_up_half1_r1;
  assign h0_hdr  = qd_hdr_t'(lsm_up_data_r1[HDR_W-1:0]);

  // Slice half 0
  always_comb begin
    for (int unsigned s = 0; s < HALF_SLOTS; s++) begin
      h0_slot[s] = lsm_up_data_r1[SLOT0_LSB+SLOT_W*s+:SLOT_W];
      h0_tag[s]  = lsm_up_data_r1[TAGA_LSB+TAG_W*s+:TAG_W];
    end
  end

  qd_rxup_dec #(
      .AXI_STR_EN(AXI_STR_EN)
  ) u_dec_h0 (
      .dec_slot    (h0_slot),
      .dec_data    (h0_hdr.slot_map[HALF_SLOTS-1:0]),
      .dec_mask_in (1'b0),
      .dec_cls     (h0_cls),
      .dec_line    (h0_line),
      .dec_partial (h0_partial),
      .dec_mask_out(h0_mask_out),
      .dec_err_kind(h0_err_kind),
      .dec_err_mask(h0_err_mask)
  );

  // Number the data slots in slot order
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      h0_ord[s] = ORD_W'($countones(h0_hdr.slot_map & ((SLOTS'(1) << s) - SLOTS'(1))));
    end
    h0_dtot = ORD_W'($countones(h0_hdr.slot_map));
    for (int unsigned t = 0; t < SLOTS; t++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        h0_csel[t][s] = h0_hdr.slot_map[s] && (h0_ord[s] == ORD_W'(t));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (h0_load) begin
      h0_slot_r1     <= h0_slot;
      h0_tag_r1      <= h0_tag;
      h0_map_r1      <= h0_hdr.slot_map;
      h0_crd_r1      <= h0_hdr.crd;
      h0_cls_r1      <= h0_cls;
      h0_line_r1     <= h0_line;
      h0_partial_r1  <= h0_partial;
      h0_mask_out_r1 <= h0_mask_out;
      h0_err_kind_r1 <= h0_err_kind;
      h0_err_mask_r1 <= h0_err_mask;
      h0_ord_r1      <= h0_ord;
      h0_dtot_r1     <= h0_dtot;
      h0_csel_r1     <= h0_csel;
    end
  end

  // Decode half 1 and gather data slots

  logic                                           h1_load;
  logic [HALF_SLOTS-1:0][  SLOT_W-1:0]            h1_slot;
  logic [HALF_SLOTS-1:0][   TAG_W-1:0]            h1_tag;
  logic [HALF_SLOTS-1:0][         1:0][POOLS-1:0] h1_cls;
  logic [HALF_SLOTS-1:0][         1:0]            h1_line;
  logic [HALF_SLOTS-1:0]                          h1_partial;
  logic                                           h1_mask_out;
  logic                                           h1_err_kind;
  logic                                           h1_err_mask;
  logic [     SLOTS-1:0][  GRAN_W-1:0]            flit_gran;
  logic [     SLOTS-1:0][  GRAN_W-1:0]            cmp_gran;

  logic                                           h0_valid_r1;

  logic [     POOLS-1:0][HALF_POS-1:0]            h0_cls_bits;
  logic [  HALF_POS-1:0]                          h0_line_bits;
  logic [     POOLS-1:0][HALF_POS-1:0][CNT_W-1:0] h0_cls_pre;
  logic [     POOLS-1:0][   CNT_W-1:0]            h0_cls_tot;
  logic [  HALF_POS-1:0][   CNT_W-1:0]            h0_line_pre;
  logic [     CNT_W-1:0]                          h0_line_tot;

  assign h1_load = lsm_up_valid_r1 && lsm_up_half1_r1;

  // Slice half 1
  always_comb begin
    for (int unsigned s = 0; s < HALF_SLOTS; s++) begin
      h1_slot[s] = lsm_up_data_r1[SLOT_W*s+:SLOT_W];
      h1_tag[s]  = lsm_up_data_r1[TAGB_LSB+TAG_W*s+:TAG_W];
    end
  end

  qd_rxup_dec #(
      .AXI_STR_EN(AXI_STR_EN)
  ) u_dec_h1 (
      .dec_slot    (h1_slot),
      .dec_data    (h0_map_r1[SLOTS-1:HALF_SLOTS]),
      .dec_mask_in (h0_mask_out_r1),
      .dec_cls     (h1_cls),
      .dec_line    (h1_line),
      .dec_partial (h1_partial),
      .dec_mask_out(h1_mask_out),
      .dec_err_kind(h1_err_kind),
      .dec_err_mask(h1_err_mask)
  );

  // Gather the data slots of the flit in order
  always_comb begin
    for (int unsigned s = 0; s < HALF_SLOTS; s++) begin
      flit_gran[s]            = {h0_tag_r1[s], h0_slot_r1[s]};
      flit_gran[HALF_SLOTS+s] = {h1_tag[s], h1_slot[s]};
    end
    for (int unsigned t = 0; t < SLOTS; t++) begin
      cmp_gran[t] = '0;
      for (int unsigned s = t; s < SLOTS; s++) begin
        cmp_gran[t] = cmp_gran[t] | ({GRAN_W{h0_csel_r1[t][s]}} & flit_gran[s]);
      end
    end
  end

  // A flush drops a flit that is only partly received
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h0_valid_r1 <= 1'b0;
    end else if (lsm_up_flush) begin
      h0_valid_r1 <= 1'b0;
    end else if (h0_load) begin
      h0_valid_r1 <= 1'b1;
    end else if (h1_load) begin
      h0_valid_r1 <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_valid_r2 <= 1'b0;
    end else begin
      flit_valid_r2 <= h1_load && h0_valid_r1 && !lsm_up_flush;
    end
  end

  // Count the messages and lines of half 0 in the cycle that half 1 arrives in. The next cycle then
  // counts across half 1 alone, to keep the header selection within one cycle.
  always_comb begin
    for (int unsigned s = 0; s < HALF_SLOTS; s++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        h0_line_bits[2*s+k] = h0_line_r1[s][k];
        for (int unsigned p = 0; p < POOLS; p++) begin
          h0_cls_bits[p][2*s+k] = h0_cls_r1[s][k][p];
        end
      end
    end
    for (int unsigned p = 0; p < POOLS; p++) begin
      for (int unsigned h = 0; h < HALF_POS; h++) begin
        h0_cls_pre[p][h] = count_below(h0_cls_bits[p], h);
      end
      h0_cls_tot[p] = CNT_W'($countones(h0_cls_bits[p]));
    end
    for (int unsigned h = 0; h < HALF_POS; h++) begin
      h0_line_pre[h] = count_below(h0_line_bits, h);
    end
    h0_line_tot = CNT_W'($countones(h0_line_bits));
  end

  always_ff @(posedge clk) begin
    if (h1_load) begin
      h1_slot_r2     <= h1_slot;
      h1_cls_r2      <= h1_cls;
      h1_line_r2     <= h1_line;
      h1_partial_r2  <= h1_partial;
      h1_mask_out_r2 <= h1_mask_out;
      h1_err_kind_r2 <= h1_err_kind;
      h1_err_mask_r2 <= h1_err_mask;
      cmp_gran_r2    <= cmp_gran;
      h0_cls_pre_r2  <= h0_cls_pre;
      h0_cls_tot_r2  <= h0_cls_tot;
      h0_line_pre_r2 <= h0_line_pre;
      h0_line_tot_r2 <= h0_line_tot;
    end
  end


  // Tie off unused bits
  logic unused_ok;
  assign unused_ok = ^{lsm_up_data_r1[CRC_LSB+:CRC_W],
                       lsm_up_data_r1[TAGA_LSB+TAG_W*HALF_SLOTS+:TAGA_W-TAG_W*HALF_SLOTS],
                       h0_hdr.rsvd,
                       h0_hdr.stream,
                       h0_hdr.seq,
                       h0_hdr.ack,
                       h0_hdr.nak};

endmodule
