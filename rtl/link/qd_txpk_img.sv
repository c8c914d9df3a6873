// Packer half-flit image

module qd_txpk_img
  import qd_pkg::*;
  import qd_txpk_pkg::*;
(
    input  logic                                              img_half1,
    input  logic                                              img_empty,
    input  qd_pk_sel_t [  SLOTS-1:0]                          img_sel,
    input  logic       [  SLOTS-1:0]                          img_map,
    input  logic       [   SRCS-1:0][ENTRIES-1:0][SLOT_W-1:0] ent_head,
    input  logic       [ENTRIES-1:0][ MASK_W-1:0]             ent_mask,
    input  logic       [  LINES-1:0][ LINE_W-1:0]             line_data,
    input  logic       [  LINES-1:0][ ATAG_W-1:0]             line_atag,
    input  logic       [ LINE_W-1:0]                          carry_data,
    input  logic       [ ATAG_W-1:0]                          carry_atag,
    input  logic       [  POOLS-1:0][  RET_W-1:0]             img_crd,
    output logic       [ HALF_W-1:0]                          img_data
);

  logic    [HALF_SLOTS-1:0][SLOT_W-1:0] slot_data;
  logic    [HALF_SLOTS-1:0][ TAG_W-1:0] slot_tag;
  qd_hdr_t                              header;

  // Select the content of each slot of this half
  always_comb begin
    for (int unsigned index = 0; index < HALF_SLOTS; index++) begin
      qd_pk_sel_t sel;

      sel = img_half1 ? img_sel[index+HALF_SLOTS] : img_sel[index];
      if (img_empty) begin
        sel = '0;
      end
      slot_data[index] = '0;
      slot_tag[index]  = '0;

      case (sel.kind)
        SEL_CARRY: begin
          slot_data[index] = carry_data[sel.gran*SLOT_W+:SLOT_W];
          slot_tag[index]  = carry_atag[sel.gran*TAG_W+:TAG_W];
        end
        SEL_LINE: begin
          slot_data[index] = line_data[sel.line][sel.gran*SLOT_W+:SLOT_W];
          slot_tag[index]  = line_atag[sel.line][sel.gran*TAG_W+:TAG_W];
        end
        SEL_FULL: begin
          for (int unsigned order = 0; order < FULL_SRCS; order++) begin
            if (sel.src == SRC_W'(FULL_ORDER[order])) begin
              slot_data[index] = ent_head[FULL_ORDER[order]][sel.ent];
            end
          end
        end
        SEL_MASK: begin
          slot_data[index][HSLOT_W-1:0] = ent_mask[sel.ent];
        end
        SEL_HALF: begin
          for (int unsigned order = 0; order < HALF_SRCS; order++) begin
            if (sel.src == SRC_W'(HALF_ORDER[order])) begin
              slot_data[index][HSLOT_W-1:0] = ent_head[HALF_ORDER[order]][sel.ent][HSLOT_W-1:0];
            end
            if (sel.hi_valid && (sel.hi_src == SRC_W'(HALF_ORDER[order]))) begin
              slot_data[index][SLOT_W-1:HSLOT_W] = ent_head[HALF_ORDER[order]][sel.hi_ent][HSLOT_W-1:0];
            end
          end
        end
        default: begin
          slot_data[index] = '0;
        end
      endcase
    end
  end

  // Build the header
  always_comb begin
    header = '0;
    header.stream = STREAM_PAYLOAD;
    header.slot_map = img_empty ? '0 : img_map;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      header.crd[pool*RET_W+:RET_W] = img_crd[pool];
    end
  end

  // Assemble the half
  always_comb begin
    img_data = '0;
    if (!img_half1) begin
      img_data[HDR_W-1:0] = header;
      for (int unsigned index = 0; index < HALF_SLOTS; index++) begin
        img_data[SLOT0_LSB+index*SLOT_W+:SLOT_W] = slot_data[index];
        img_data[TAGA_LSB+index*TAG_W+:TAG_W] = slot_tag[index];
      end
    end else begin
      for (int unsigned index = 0; index < HALF_SLOTS; index++) begin
        img_data[index*SLOT_W+:SLOT_W] = slot_data[index];
        img_data[TAGB_LSB+index*TAG_W+:TAG_W] = slot_tag[index];
      end
    end
  end

endmodule
