// Packer slot decode

module qd_txpk_slot
  import qd_pkg::*;
  import qd_txpk_pkg::*;
(
    input  qd_pk_base_t                  base,
    output qd_pk_sel_t  [     SLOTS-1:0] slot_sel,
    output logic        [     SLOTS-1:0] slot_map,
    output logic        [LINE_IDX_W-1:0] slot_last
);

  assign slot_last = base.rank_line[LINE_IDX_W'(base.lines-LINE_CNT_W'(1))];

  // Choose the content of each slot
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      logic [POS_W-1:0] pos;
      logic [POS_W-1:0] low;
      logic [POS_W-1:0] high;
      logic [POS_W-1:0] offset;

      pos = POS_W'(slot);
      low = POS_W'(2 * slot);
      high = POS_W'(2 * slot + 1);
      slot_sel[slot] = '0;

      // Data slots
      if (pos < POS_W'(base.carry)) begin
        slot_sel[slot].kind = SEL_CARRY;
        slot_sel[slot].gran = GRAN_W'(pos + POS_W'(LINE_SLOTS) - POS_W'(base.carry));
      end
      offset = pos - base.data_base;
      if ((pos >= base.data_base) && (offset < POS_W'(LINE_SLOTS) * POS_W'(base.lines))) begin
        slot_sel[slot].kind = SEL_LINE;
        slot_sel[slot].line = base.rank_line[offset[LINE_IDX_W+GRAN_W-1:GRAN_W]];
        slot_sel[slot].gran = offset[GRAN_W-1:0];
      end

      // Full-slot messages and masks
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (CNT_W'(entry) < base.req_count) begin
          if (pos == base.req_slot[entry]) begin
            slot_sel[slot].kind = SEL_FULL;
            slot_sel[slot].src  = SRC_W'(SRC_MASKED);
            slot_sel[slot].ent  = ENT_W'(entry);
          end
          if (base.req_ext[entry] && (pos == base.req_slot[entry] + POS_W'(1))) begin
            slot_sel[slot].kind = SEL_MASK;
            slot_sel[slot].ent  = ENT_W'(entry);
          end
        end
      end
      for (int unsigned index = 1; index < FULL_SRCS; index++) begin
        offset = pos - base.full_base[index];
        if ((pos >= base.full_base[index]) && (pos < base.full_base[index+1])) begin
          slot_sel[slot].kind = SEL_FULL;
          slot_sel[slot].src  = SRC_W'(FULL_ORDER[index]);
          slot_sel[slot].ent  = offset[ENT_W-1:0];
        end
      end

      // Half-slot messages
      for (int unsigned index = 0; index < HALF_SRCS; index++) begin
        offset = low - base.half_base[index];
        if ((low >= base.half_base[index]) && (low < base.half_base[index+1])) begin
          slot_sel[slot].kind = SEL_HALF;
          slot_sel[slot].src  = SRC_W'(HALF_ORDER[index]);
          slot_sel[slot].ent  = offset[ENT_W-1:0];
        end
        offset = high - base.half_base[index];
        if ((high >= base.half_base[index]) && (high < base.half_base[index+1])) begin
          slot_sel[slot].hi_valid = 1'b1;
          slot_sel[slot].hi_src   = SRC_W'(HALF_ORDER[index]);
          slot_sel[slot].hi_ent   = offset[ENT_W-1:0];
        end
      end

      slot_map[slot] = (slot_sel[slot].kind == SEL_CARRY) || (slot_sel[slot].kind == SEL_LINE);
    end
  end

endmodule
