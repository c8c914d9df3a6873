// Packer half-flit image

module qd_txpk_img
  import qd_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned COUNT_W = 3,
    parameter int unsigned HPOS_W  = 5,
    parameter int unsigned DSLOT_W = 5,
    parameter int unsigned CARRY_W = 3
) (
    input  logic                                 img_half1,
    input  logic                                 img_empty,
    input  logic      [COUNT_W-1:0]              ent_count,
    input  qd_txmsg_t [ENTRIES-1:0]              ent_msg,
    input  logic      [ENTRIES-1:0][ HPOS_W-1:0] ent_hdr,
    input  logic      [ENTRIES-1:0][DSLOT_W-1:0] ent_dslot,
    input  logic      [CARRY_W-1:0]              carry_slots,
    input  logic      [ LINE_W-1:0]              carry_data,
    input  logic      [ ATAG_W-1:0]              carry_atag,
    input  logic      [  POOLS-1:0][  RET_W-1:0] img_crd,
    output logic      [ HALF_W-1:0]              img_data
);

  localparam int unsigned GRAN_W = $clog2(GRANULES);

  logic    [   ENTRIES-1:0]             ent_live;
  logic    [     SLOTS-1:0]             slot_map;
  logic    [HALF_SLOTS-1:0][SLOT_W-1:0] slot_data;
  logic    [HALF_SLOTS-1:0][ TAG_W-1:0] slot_tag;
  qd_hdr_t                              header;

  // Mark the entries in use
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      ent_live[entry] = !img_empty && (COUNT_W'(entry) < ent_count);
    end
  end

  // Map the data slots of the whole flit
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_map[slot] = (slot < 32'(carry_slots)) && !img_empty;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (ent_live[entry] && ent_msg[entry].line && (DSLOT_W'(slot) >= ent_dslot[entry]) &&
            (DSLOT_W'(slot) < ent_dslot[entry] + DSLOT_W'(LINE_SLOTS))) begin
          slot_map[slot] = 1'b1;
        end
      end
    end
  end

  // Select the content of each slot of this half
  always_comb begin
    for (int unsigned index = 0; index < HALF_SLOTS; index++) begin
      logic [DSLOT_W-1:0] slot;
      logic [ HPOS_W-1:0] low_pos;
      logic [ HPOS_W-1:0] high_pos;
      logic [ HPOS_W-1:0] mask_pos;
      logic [ GRAN_W-1:0] granule;
      logic [DSLOT_W-1:0] offset;

      slot = DSLOT_W'(index) + (img_half1 ? DSLOT_W'(HALF_SLOTS) : '0);
      low_pos = HPOS_W'({slot, 1'b0});
      high_pos = HPOS_W'({slot, 1'b1});
      mask_pos = low_pos - HPOS_W'(2);
      granule = '0;
      offset = '0;
      slot_data[index] = '0;
      slot_tag[index] = '0;

      // Continue a straddled line at the start of half 0
      if (!img_half1 && !img_empty && (CARRY_W'(index) < carry_slots)) begin
        granule = GRAN_W'(CARRY_W'(index) + CARRY_W'(LINE_SLOTS) - carry_slots);
        slot_data[index] = carry_data[granule*SLOT_W+:SLOT_W];
        slot_tag[index] = carry_atag[granule*TAG_W+:TAG_W];
      end

      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (ent_live[entry]) begin
          // Place headers and masks
          if (ent_hdr[entry] == low_pos) begin
            slot_data[index][HSLOT_W-1:0] |= ent_msg[entry].head[HSLOT_W-1:0];
            if (ent_msg[entry].full) begin
              slot_data[index][SLOT_W-1:HSLOT_W] |= ent_msg[entry].head[SLOT_W-1:HSLOT_W];
            end
          end
          if (!ent_msg[entry].full && (ent_hdr[entry] == high_pos)) begin
            slot_data[index][SLOT_W-1:HSLOT_W] |= ent_msg[entry].head[HSLOT_W-1:0];
          end
          if (ent_msg[entry].ext && (ent_hdr[entry] == mask_pos) && (slot != '0)) begin
            slot_data[index][HSLOT_W-1:0] |= ent_msg[entry].mask;
          end

          // Place the entry's data slots
          offset = slot - ent_dslot[entry];
          if (ent_msg[entry].line && (slot >= ent_dslot[entry]) &&
              (offset < DSLOT_W'(LINE_SLOTS))) begin
            granule = offset[GRAN_W-1:0];
            slot_data[index] |= ent_msg[entry].data[granule*SLOT_W+:SLOT_W];
            slot_tag[index] |= ent_msg[entry].atag[granule*TAG_W+:TAG_W];
          end
        end
      end
    end
  end

  // Build the header
  always_comb begin
    header = '0;
    header.stream = STREAM_PAYLOAD;
    header.slot_map = slot_map;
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
