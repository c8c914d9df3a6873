// Unpacker slot decode for one half

module qd_rxup_dec
  import qd_pkg::*;
#(
    parameter logic AXI_STR_EN = 1'b0
) (
    input  logic [HALF_SLOTS-1:0][SLOT_W-1:0]            dec_slot,
    input  logic [HALF_SLOTS-1:0]                        dec_data,
    input  logic                                         dec_mask_in,
    output logic [HALF_SLOTS-1:0][       1:0][POOLS-1:0] dec_cls,
    output logic [HALF_SLOTS-1:0][       1:0]            dec_line,
    output logic [HALF_SLOTS-1:0]                        dec_partial,
    output logic                                         dec_mask_out,
    output logic                                         dec_err_kind,
    output logic                                         dec_err_mask
);

  // Kinds accepted in each size
  function automatic logic full_ok(logic [3:0] kind);
    case (qd_kind_e'(kind))
      MK_C_REQ, MK_C_WREQ, MK_C_SNP: full_ok = 1'b1;
      MK_A_RREQ, MK_A_WREQ:          full_ok = AXI_STR_EN;
      default:                       full_ok = 1'b0;
    endcase
  endfunction

  function automatic logic half_ok(logic [3:0] kind);
    case (qd_kind_e'(kind))
      MK_C_RSP, MK_C_DAT:           half_ok = 1'b1;
      MK_A_RSP, MK_A_DAT, MK_S_DAT: half_ok = AXI_STR_EN;
      default:                      half_ok = 1'b0;
    endcase
  endfunction

  function automatic logic [POOLS-1:0] kind_cls(logic [3:0] kind);
    kind_cls = '0;
    kind_cls[kind_pool(qd_kind_e'(kind))] = 1'b1;
  endfunction

  qd_slot_req_t [HALF_SLOTS-1:0]      req_img;
  logic         [HALF_SLOTS-1:0][3:0] kind_lo;
  logic         [HALF_SLOTS-1:0][3:0] kind_hi;
  logic         [HALF_SLOTS-1:0]      lo_full;
  logic         [HALF_SLOTS-1:0]      wreq_part;
  logic         [  HALF_SLOTS:0]      mask_want  /* verilator split_var */;
  logic         [HALF_SLOTS-1:0]      slot_mask;
  logic         [HALF_SLOTS-1:0]      lo_msg;
  logic         [HALF_SLOTS-1:0]      hi_msg;
  logic         [HALF_SLOTS-1:0]      lo_ok;
  logic         [HALF_SLOTS-1:0]      hi_ok;

  // Split kinds
  always_comb begin
    for (int s = 0; s < HALF_SLOTS; s++) begin
      kind_lo[s]   = dec_slot[s][3:0];
      kind_hi[s]   = dec_slot[s][HSLOT_W+3:HSLOT_W];
      lo_full[s]   = kind_full(kind_lo[s]);
      req_img[s]   = qd_slot_req_t'(dec_slot[s]);
      wreq_part[s] = !dec_data[s] && (kind_lo[s] == MK_C_WREQ) && req_img[s].partial;
    end
  end

  // Follow the mask chain, since a mask slot can look like a partial write itself
  assign mask_want[0] = dec_mask_in;

  for (genvar s = 0; s < HALF_SLOTS; s++) begin : g_chain
    assign slot_mask[s]   = mask_want[s] && !dec_data[s];
    assign dec_partial[s] = wreq_part[s] && !slot_mask[s];
    assign mask_want[s+1] = dec_partial[s];
  end

  assign dec_mask_out = mask_want[HALF_SLOTS];
  assign dec_err_mask = |(mask_want[HALF_SLOTS-1:0] & dec_data);

  // Classify each half
  always_comb begin
    for (int s = 0; s < HALF_SLOTS; s++) begin
      lo_msg[s] = !dec_data[s] && !slot_mask[s] && (kind_lo[s] != MK_NONE);
      hi_msg[s] = !dec_data[s] && (slot_mask[s] || !lo_full[s]) && (kind_hi[s] != MK_NONE);
      lo_ok[s] = lo_full[s] ? full_ok(kind_lo[s]) : half_ok(kind_lo[s]);
      hi_ok[s] = half_ok(kind_hi[s]);

      dec_cls[s][0] = (lo_msg[s] && lo_ok[s]) ? kind_cls(kind_lo[s]) : '0;
      dec_cls[s][1] = (hi_msg[s] && hi_ok[s]) ? kind_cls(kind_hi[s]) : '0;
      dec_line[s][0] = lo_msg[s] && lo_ok[s] && kind_line(qd_kind_e'(kind_lo[s]));
      dec_line[s][1] = hi_msg[s] && hi_ok[s] && kind_line(qd_kind_e'(kind_hi[s]));
    end
  end

  assign dec_err_kind = |((lo_msg & ~lo_ok) | (hi_msg & ~hi_ok));

endmodule
