// Coherent port queue entries

package qd_cport_pkg;

  import qd_pkg::*;

  // Slot image bits that can be non-zero
  localparam int unsigned REQ_HEAD_W = 85;
  localparam int unsigned SNP_HEAD_W = 58;
  localparam int unsigned RSP_HEAD_W = 19;

  // Receive queue depths
  localparam int unsigned REQ_DEPTH = 256;
  localparam int unsigned LINE_DEPTH = 256;
  localparam int unsigned SNP_DEPTH = 64;
  localparam int unsigned RSP_DEPTH = 256;
  localparam int unsigned HOME_DAT_DEPTH = 64;

  // Entries the home advertises for C_RSP out of its response queue
  localparam int unsigned HOME_RSP_ENTRIES = 64;

  // Transmit queue depths; line-bearing queues stay under the flop limit at 6
  localparam int unsigned TX_LINE_DEPTH = 6;
  localparam int unsigned TX_HEAD_DEPTH = 8;

  // Request with its optional line and mask
  typedef struct packed {
    logic                  line;
    logic                  ext;
    logic [REQ_HEAD_W-1:0] head;
    logic [MASK_W-1:0]     mask;
    logic [ATAG_W-1:0]     atag;
    logic [LINE_W-1:0]     data;
  } qd_cp_req_t;

  // Received request and its byte mask
  typedef struct packed {
    logic [REQ_HEAD_W-1:0] head;
    logic [MASK_W-1:0]     mask;
  } qd_cp_rxreq_t;

  // Data header with its line, also a bare write line
  typedef struct packed {
    logic [RSP_HEAD_W-1:0] head;
    logic [ATAG_W-1:0]     atag;
    logic [LINE_W-1:0]     data;
  } qd_cp_line_t;

  // Data waiting to be sent. The zero flag, status and tags sit in the low bits, where the queue writes the tag
  // checker's outcome a cycle after the push, and a set zero flag clears the data above them.
  localparam int unsigned STATUS_W = $bits(qd_status_e);
  localparam int unsigned DAT_PATCH_W = 1 + STATUS_W + ATAG_W;

  typedef struct packed {
    logic [RSP_HEAD_W-STATUS_W-1:0] head;
    logic [LINE_W-1:0]              data;
    logic                           zero;
    qd_status_e                     status;
    logic [ATAG_W-1:0]              atag;
  } qd_cp_txdat_t;

  typedef struct packed {
    logic              zero;
    qd_status_e        status;
    logic [ATAG_W-1:0] atag;
  } qd_cp_patch_t;

  // Identifier sets of two lanes
  function automatic logic [C_IDS-1:0] cid_set(logic [1:0] valid, logic [1:0][CID_W-1:0] id);
    cid_set = (C_IDS'(valid[0]) << id[0]) | (C_IDS'(valid[1]) << id[1]);
  endfunction

  function automatic logic [S_IDS-1:0] sid_set(logic [1:0] valid, logic [1:0][SID_W-1:0] id);
    sid_set = (S_IDS'(valid[0]) << id[0]) | (S_IDS'(valid[1]) << id[1]);
  endfunction

  function automatic logic [1:0] lane_count(logic [1:0] lanes);
    lane_count = {1'b0, lanes[0]} + {1'b0, lanes[1]};
  endfunction

  // Encoders and decoders build or read whole slot images and use only the fields they need
  /* verilator lint_off UNUSEDSIGNAL */

  // Encode a request slot
  function automatic qd_cp_req_t req_encode(qd_creq_t req);
    qd_slot_req_t slot;
    logic         write_line;
    logic         partial;

    write_line = (req.opcode == REQ_WR_LINE);
    partial = write_line && (req.mask != '1);

    slot = '0;
    slot.kind = write_line ? MK_C_WREQ : MK_C_REQ;
    slot.opcode = req.opcode;
    slot.id = req.id;
    slot.laddr = req.laddr;
    slot.ptag = req.ptag;
    slot.tagop = req.tagop;
    slot.gmask = req.gmask;
    slot.partial = partial;
    slot.atag = (req.opcode == REQ_WR_TAGS) ? req.atag : '0;

    req_encode.line = write_line;
    req_encode.ext = partial;
    req_encode.head = slot[REQ_HEAD_W-1:0];
    req_encode.mask = req.mask;
    req_encode.atag = req.atag;
    req_encode.data = req.data;
  endfunction

  // Encode a snoop slot
  function automatic logic [SNP_HEAD_W-1:0] snp_encode(qd_csnp_t snp);
    qd_slot_snp_t slot;

    slot = '0;
    slot.kind = MK_C_SNP;
    slot.opcode = snp.opcode;
    slot.id = snp.id;
    slot.laddr = snp.laddr;
    snp_encode = slot[SNP_HEAD_W-1:0];
  endfunction

  // Encode a response or data half slot
  function automatic logic [RSP_HEAD_W-1:0] rsp_encode(qd_kind_e kind, logic [3:0] opcode, logic [CID_W-1:0] id,
                                                       qd_status_e status);
    qd_hslot_rsp_t slot;

    slot = '0;
    slot.kind = kind;
    slot.opcode = opcode;
    slot.id = id;
    slot.status = status;
    rsp_encode = slot[RSP_HEAD_W-1:0];
  endfunction

  function automatic logic [RSP_HEAD_W-1:0] rsp_head(qd_crsp_t rsp);
    rsp_head = rsp_encode(MK_C_RSP, rsp.opcode, rsp.id, rsp.status);
  endfunction

  function automatic qd_cp_line_t dat_encode(qd_cdat_t dat);
    dat_encode.head = rsp_encode(MK_C_DAT, dat.opcode, dat.id, dat.status);
    dat_encode.atag = dat.atag;
    dat_encode.data = dat.data;
  endfunction

  // Offer queue entries to the packer
  function automatic qd_txmsg_t req_txmsg(qd_cp_req_t entry);
    req_txmsg = '0;
    req_txmsg.full = 1'b1;
    req_txmsg.line = entry.line;
    req_txmsg.ext = entry.ext;
    req_txmsg.head = SLOT_W'(entry.head);
    req_txmsg.mask = entry.mask;
    req_txmsg.atag = entry.atag;
    req_txmsg.data = entry.data;
  endfunction

  function automatic qd_txmsg_t snp_txmsg(logic [SNP_HEAD_W-1:0] head);
    snp_txmsg = '0;
    snp_txmsg.full = 1'b1;
    snp_txmsg.head = SLOT_W'(head);
  endfunction

  function automatic qd_txmsg_t rsp_txmsg(logic [RSP_HEAD_W-1:0] head);
    rsp_txmsg = '0;
    rsp_txmsg.head = SLOT_W'(head);
  endfunction

  function automatic qd_cp_txdat_t txdat_of(qd_cp_line_t line);
    txdat_of.head   = line.head[RSP_HEAD_W-STATUS_W-1:0];
    txdat_of.data   = line.data;
    txdat_of.status = qd_status_e'(line.head[RSP_HEAD_W-1-:STATUS_W]);
    txdat_of.atag   = line.atag;
    txdat_of.zero   = 1'b0;
  endfunction

  function automatic qd_txmsg_t dat_txmsg(qd_cp_txdat_t entry);
    dat_txmsg = '0;
    dat_txmsg.line = 1'b1;
    dat_txmsg.head = SLOT_W'({entry.status, entry.head});
    dat_txmsg.atag = entry.atag;
    dat_txmsg.data = entry.data;
  endfunction

  // Decode receive entries for the ports
  function automatic qd_crsp_t rsp_decode(logic [RSP_HEAD_W-1:0] head);
    qd_hslot_rsp_t slot;

    slot = qd_hslot_rsp_t'(HSLOT_W'(head));
    rsp_decode.opcode = slot.opcode;
    rsp_decode.id = slot.id;
    rsp_decode.status = slot.status;
  endfunction

  // Snoop answers carry the snoop identifier in the low bits of id
  function automatic logic [SID_W-1:0] rsp_sid(logic [RSP_HEAD_W-1:0] head);
    qd_hslot_rsp_t slot;

    slot = qd_hslot_rsp_t'(HSLOT_W'(head));
    rsp_sid = slot.id[SID_W-1:0];
  endfunction

  function automatic qd_cdat_t dat_decode(qd_cp_line_t entry);
    qd_crsp_t header;

    header = rsp_decode(entry.head);
    dat_decode.opcode = header.opcode;
    dat_decode.id = header.id;
    dat_decode.status = header.status;
    dat_decode.atag = entry.atag;
    dat_decode.data = entry.data;
  endfunction

  function automatic qd_csnp_t snp_decode(logic [SNP_HEAD_W-1:0] head);
    qd_slot_snp_t slot;

    slot = qd_slot_snp_t'(SLOT_W'(head));
    snp_decode.opcode = slot.opcode;
    snp_decode.id = slot.id;
    snp_decode.laddr = slot.laddr;
  endfunction

  // A write takes its allocation tag and data from its line
  function automatic qd_creq_t req_decode(qd_cp_rxreq_t entry, qd_cp_line_t line);
    qd_slot_req_t slot;
    logic         write_line;

    slot = qd_slot_req_t'(SLOT_W'(entry.head));
    write_line = (slot.kind == MK_C_WREQ);
    req_decode.opcode = slot.opcode;
    req_decode.id = slot.id;
    req_decode.laddr = slot.laddr;
    req_decode.ptag = slot.ptag;
    req_decode.tagop = slot.tagop;
    req_decode.gmask = slot.gmask;
    req_decode.mask = entry.mask;
    req_decode.atag = write_line ? line.atag : slot.atag;
    req_decode.data = write_line ? line.data : '0;
  endfunction

  function automatic logic req_has_line(qd_cp_rxreq_t entry);
    req_has_line = (entry.head[3:0] == MK_C_WREQ);
  endfunction

  function automatic logic [CID_W-1:0] req_id_of(qd_cp_rxreq_t entry);
    qd_slot_req_t slot;

    slot = qd_slot_req_t'(SLOT_W'(entry.head));
    req_id_of = slot.id;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
