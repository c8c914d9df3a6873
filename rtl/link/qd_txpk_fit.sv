// Packer slot placement

module qd_txpk_fit
  import qd_pkg::*;
#(
    parameter int unsigned POS_W   = 6,
    parameter int unsigned HPOS_W  = 5,
    parameter int unsigned DSLOT_W = 5,
    parameter int unsigned OWE_W   = 2
) (
    input  logic [POS_W-1:0]              base_pos,
    input  logic [OWE_W-1:0]              base_owe,
    input  logic [      1:0]              msg_full,
    input  logic [      1:0]              msg_line,
    input  logic [      1:0]              msg_ext,
    output logic [      1:0]              lane_fit,
    output logic [      1:0][ HPOS_W-1:0] lane_hdr,
    output logic [      1:0][DSLOT_W-1:0] lane_dslot,
    output logic [      1:0][  POS_W-1:0] lane_pos,
    output logic [      1:0][  OWE_W-1:0] lane_owe
);

  // Positions count half-slots. Data slots of the lines announced in a slot follow that slot as soon as it
  // closes, so the state is the next free half-slot and the lines the open slot still owes.
  localparam logic [POS_W-1:0] FLIT_HALVES = POS_W'(2 * SLOTS);
  localparam logic [POS_W-1:0] LINE_HALVES = POS_W'(2 * LINE_SLOTS);
  localparam logic [POS_W-1:0] LAST_FIRST_LINE = POS_W'(SLOTS - 1 - LINE_SLOTS);

  typedef struct packed {
    logic               fit;
    logic [HPOS_W-1:0]  hdr;
    logic [DSLOT_W-1:0] dslot;
    logic [POS_W-1:0]   pos;
    logic [OWE_W-1:0]   owe;
  } place_t;

  function automatic place_t place(logic [POS_W-1:0] pos, logic [OWE_W-1:0] owe, logic full,
                                   logic line, logic ext);
    place_t             result;
    logic   [POS_W-1:0] slot_pos;
    logic   [POS_W-1:0] next_pos;
    logic   [OWE_W-1:0] next_owe;

    result = '0;
    if (!full) begin
      // Put a half message in the next free half
      result.hdr = pos[HPOS_W-1:0];
      result.dslot = DSLOT_W'(pos[POS_W-1:1]) + DSLOT_W'(1) + DSLOT_W'(owe) * DSLOT_W'(LINE_SLOTS);
      // Keep the first of two lines in one slot complete, so at most one line runs past the flit
      result.fit = (pos < FLIT_HALVES) &&
          !(line && (owe != '0) && (POS_W'(pos[POS_W-1:1]) > LAST_FIRST_LINE));
      next_pos = pos + POS_W'(1);
      next_owe = owe + OWE_W'(line);
      if (pos[0]) begin
        result.pos = next_pos + POS_W'(next_owe) * LINE_HALVES;
        result.owe = '0;
      end else begin
        result.pos = next_pos;
        result.owe = next_owe;
      end
    end else begin
      // Put a full message on a slot boundary, closing an open slot first
      slot_pos   = pos[0] ? (pos + POS_W'(1) + POS_W'(owe) * LINE_HALVES) : pos;
      result.hdr = slot_pos[HPOS_W-1:0];
      if (ext) begin
        result.fit   = slot_pos < (FLIT_HALVES - POS_W'(2));
        result.dslot = DSLOT_W'(slot_pos[POS_W-1:1]) + DSLOT_W'(2);
        result.pos   = slot_pos + POS_W'(3);
        result.owe   = OWE_W'(line);
      end else begin
        result.fit   = slot_pos < FLIT_HALVES;
        result.dslot = DSLOT_W'(slot_pos[POS_W-1:1]) + DSLOT_W'(1);
        result.pos   = slot_pos + POS_W'(2) + (line ? LINE_HALVES : '0);
        result.owe   = '0;
      end
    end
    return result;
  endfunction

  place_t first;
  place_t second;

  // Place lane 0, then lane 1 behind it
  always_comb begin
    first  = place(base_pos, base_owe, msg_full[0], msg_line[0], msg_ext[0]);
    second = place(first.pos, first.owe, msg_full[1], msg_line[1], msg_ext[1]);
  end

  assign lane_fit   = {second.fit && first.fit, first.fit};
  assign lane_hdr   = {second.hdr, first.hdr};
  assign lane_dslot = {second.dslot, first.dslot};
  assign lane_pos   = {second.pos, first.pos};
  assign lane_owe   = {second.owe, first.owe};

endmodule
