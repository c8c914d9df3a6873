// Shared definitions

package qd_pkg;

  // Roles
  localparam logic ROLE_HOST = 1'b0;
  localparam logic ROLE_HOME = 1'b1;

  // Flit geometry
  localparam int unsigned HALF_W = 1024;
  localparam int unsigned HALF_BYTES = 128;
  localparam int unsigned HDR_W = 64;
  localparam int unsigned SLOTS = 14;
  localparam int unsigned HALF_SLOTS = 7;
  localparam int unsigned SLOT_W = 128;
  localparam int unsigned HSLOT_W = 64;
  localparam int unsigned SLOT_IDX_W = 4;
  localparam int unsigned TAGA_LSB = 960;
  localparam int unsigned TAGA_W = 32;
  localparam int unsigned TAGB_LSB = 896;
  localparam int unsigned TAGB_W = 96;
  localparam int unsigned CRC_LSB = 992;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned SLOT0_LSB = 64;

  // Lines and tags
  localparam int unsigned LINE_W = 512;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_SLOTS = 4;
  localparam int unsigned GRANULES = 4;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned ATAG_W = 16;
  localparam int unsigned MASK_W = 64;

  // Addresses and identifiers
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned LADDR_W = 42;
  localparam int unsigned CID_W = 8;
  localparam int unsigned SID_W = 6;
  localparam int unsigned C_IDS = 256;
  localparam int unsigned S_IDS = 64;

  // Link layer
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned RPLY_FLITS = 64;
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned CRD_W = 9;
  localparam int unsigned RET_W = 3;
  localparam int unsigned DEBIT_W = 3;
  localparam int unsigned AVAIL_W = 4;
  localparam int unsigned HELD_W = 4;
  localparam int unsigned CLASS_MAX = 4;

  // AXI4 and APB4
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = 32;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_OFFSET_W = 6;
  localparam int unsigned AXI_SHAPE_W = 3;
  localparam int unsigned APB_ADDR_W = 12;

  // Sideband
  localparam int unsigned SB_W = 32;
  localparam logic [3:0] PROTO_VERSION = 4'd1;

  // Credit pools
  localparam int unsigned POOLS = 10;
  typedef enum logic [3:0] {
    POOL_C_REQ = 4'd0,
    POOL_C_WD  = 4'd1,
    POOL_C_SNP = 4'd2,
    POOL_C_RSP = 4'd3,
    POOL_C_DAT = 4'd4,
    POOL_A_REQ = 4'd5,
    POOL_A_WD  = 4'd6,
    POOL_A_RSP = 4'd7,
    POOL_A_DAT = 4'd8,
    POOL_S_DAT = 4'd9
  } qd_pool_e;

  // Transmit sources, in the order the packer sees them
  localparam int unsigned SRCS = 8;
  localparam int unsigned C_SRCS = 4;
  typedef enum logic [2:0] {
    SRC_C_REQ = 3'd0,
    SRC_C_SNP = 3'd1,
    SRC_C_RSP = 3'd2,
    SRC_C_DAT = 3'd3,
    SRC_A_REQ = 3'd4,
    SRC_A_RSP = 3'd5,
    SRC_A_DAT = 3'd6,
    SRC_S_DAT = 3'd7
  } qd_src_e;

  // Protocols for the top level of the weighted arbiter
  localparam int unsigned PROTOS = 3;
  localparam int unsigned PROTO_COH = 0;
  localparam int unsigned PROTO_AXI = 1;
  localparam int unsigned PROTO_STR = 2;
  localparam int unsigned WEIGHT_W = 4;

  // Flit header, bytes 0 to 7 of half 0
  typedef enum logic [1:0] {
    STREAM_IDLE    = 2'd0,
    STREAM_PAYLOAD = 2'd1,
    STREAM_RSVD2   = 2'd2,
    STREAM_RSVD3   = 2'd3
  } qd_stream_e;

  typedef struct packed {
    logic                    rsvd;
    logic [POOLS*RET_W-1:0]  crd;
    logic [SLOTS-1:0]        slot_map;
    logic                    nak;
    logic [SEQ_W-1:0]        ack;
    logic [SEQ_W-1:0]        seq;
    qd_stream_e              stream;
  } qd_hdr_t;

  localparam int unsigned HDR_ACK_LSB = 10;
  localparam int unsigned HDR_NAK_BIT = 18;
  localparam int unsigned HDR_SEQ_LSB = 2;

  // Message kinds, bits [3:0] of every slot and half-slot
  typedef enum logic [3:0] {
    MK_NONE   = 4'h0,
    MK_C_REQ  = 4'h1,
    MK_C_WREQ = 4'h2,
    MK_C_SNP  = 4'h3,
    MK_A_RREQ = 4'h4,
    MK_A_WREQ = 4'h5,
    MK_C_RSP  = 4'h8,
    MK_C_DAT  = 4'h9,
    MK_A_RSP  = 4'hA,
    MK_A_DAT  = 4'hB,
    MK_S_DAT  = 4'hC
  } qd_kind_e;

  // Tag ops
  typedef enum logic [1:0] {
    TAGOP_NONE  = 2'd0,
    TAGOP_CHECK = 2'd1,
    TAGOP_FETCH = 2'd2,
    TAGOP_STORE = 2'd3
  } qd_tagop_e;

  // Coherent request opcodes
  typedef enum logic [3:0] {
    REQ_RD_SHARED = 4'h0,
    REQ_RD_UNIQUE = 4'h1,
    REQ_RD_CUR    = 4'h2,
    REQ_WR_LINE   = 4'h4,
    REQ_WR_TAGS   = 4'h5,
    REQ_EVICT     = 4'h6
  } qd_req_op_e;

  // Snoop opcodes
  typedef enum logic [3:0] {
    SNP_INV    = 4'h0,
    SNP_SHARED = 4'h1,
    SNP_CUR    = 4'h2
  } qd_snp_op_e;

  // Response opcodes
  typedef enum logic [3:0] {
    RSP_CMP   = 4'h0,
    RSP_SNP_I = 4'h1,
    RSP_SNP_S = 4'h2
  } qd_rsp_op_e;

  // Data opcodes
  typedef enum logic [3:0] {
    DAT_RD_S    = 4'h0,
    DAT_RD_U    = 4'h1,
    DAT_RD_I    = 4'h2,
    DAT_SNP_I   = 4'h3,
    DAT_SNP_S   = 4'h4
  } qd_dat_op_e;

  // Completion status
  typedef enum logic [2:0] {
    ST_OK       = 3'd0,
    ST_ERR      = 3'd1,
    ST_TAG_MISM = 3'd2,
    ST_UNKNOWN  = 3'd3,
    ST_TAG_ERR  = 3'd4
  } qd_status_e;

  // Coherent messages at the ports
  typedef struct packed {
    logic [3:0]         opcode;
    logic [CID_W-1:0]   id;
    logic [LADDR_W-1:0] laddr;
    logic [TAG_W-1:0]   ptag;
    qd_tagop_e          tagop;
    logic [GRANULES-1:0] gmask;
    logic [MASK_W-1:0]  mask;
    logic [ATAG_W-1:0]  atag;
    logic [LINE_W-1:0]  data;
  } qd_creq_t;

  typedef struct packed {
    logic [3:0]         opcode;
    logic [SID_W-1:0]   id;
    logic [LADDR_W-1:0] laddr;
  } qd_csnp_t;

  typedef struct packed {
    logic [3:0]       opcode;
    logic [CID_W-1:0] id;
    qd_status_e       status;
  } qd_crsp_t;

  typedef struct packed {
    logic [3:0]        opcode;
    logic [CID_W-1:0]  id;
    qd_status_e        status;
    logic [ATAG_W-1:0] atag;
    logic [LINE_W-1:0] data;
  } qd_cdat_t;

  // Full-slot request image
  typedef struct packed {
    logic [42:0]         rsvd;
    logic [ATAG_W-1:0]   atag;
    logic                partial;
    logic [GRANULES-1:0] gmask;
    qd_tagop_e           tagop;
    logic [TAG_W-1:0]    ptag;
    logic [LADDR_W-1:0]  laddr;
    logic [CID_W-1:0]    id;
    logic [3:0]          opcode;
    qd_kind_e            kind;
  } qd_slot_req_t;

  // Full-slot snoop image
  typedef struct packed {
    logic [69:0]        rsvd;
    logic [LADDR_W-1:0] laddr;
    logic [1:0]         rsvd_id;
    logic [SID_W-1:0]   id;
    logic [3:0]         opcode;
    qd_kind_e           kind;
  } qd_slot_snp_t;

  // Half-slot response and data header image
  typedef struct packed {
    logic [44:0]      rsvd;
    qd_status_e       status;
    logic [CID_W-1:0] id;
    logic [3:0]       opcode;
    qd_kind_e         kind;
  } qd_hslot_rsp_t;

  // AXI attributes, also the allocation tag of an AXI write line
  typedef struct packed {
    logic [3:0] region;
    logic [3:0] qos;
    logic [2:0] prot;
    logic [3:0] cache;
    logic       lock;
  } qd_axattr_t;

  // Shapes of an AXI line request
  typedef enum logic [AXI_SHAPE_W-1:0] {
    SHAPE_FIXED_STOP = 3'd0,
    SHAPE_FIXED_FULL = 3'd1,
    SHAPE_INCR_STOP  = 3'd2,
    SHAPE_INCR_END   = 3'd3,
    SHAPE_WRAP_2     = 3'd4,
    SHAPE_WRAP_4     = 3'd5,
    SHAPE_WRAP_8     = 3'd6,
    SHAPE_WRAP_16    = 3'd7
  } qd_shape_e;

  // Full-slot AXI line request image. Bits 127:64 are the byte mask of a write, or the read fields below.
  typedef struct packed {
    logic [MASK_W-1:0]        mask;
    qd_shape_e                shape;
    logic [AXI_SIZE_W-1:0]    size;
    logic [AXI_OFFSET_W-1:0]  offset;
    logic [LADDR_W-1:0]       laddr;
    logic [AXI_ID_W-1:0]      id;
    qd_kind_e                 kind;
  } qd_slot_areq_t;

  typedef struct packed {
    logic [41:0]             rsvd;
    logic [AXI_OFFSET_W-1:0] stop;
    qd_axattr_t              attr;
  } qd_areq_read_t;

  // Half-slot AXI response and read-data header image
  typedef struct packed {
    logic [48:0]         rsvd;
    logic                two;
    logic [1:0]          resp_second;
    logic [1:0]          resp;
    logic [AXI_ID_W-1:0] id;
    qd_kind_e            kind;
  } qd_hslot_arsp_t;

  // Check that both forms of the AXI line request fit: the read fields in the mask half of the slot, and the
  // write's attributes in its line's allocation tag
  localparam bit AREQ_FITS = ($bits(qd_slot_areq_t) == SLOT_W) && ($bits(qd_areq_read_t) == MASK_W) &&
      ($bits(qd_axattr_t) == ATAG_W) && ($bits(qd_hslot_arsp_t) == HSLOT_W);

  // Half-slot stream header image
  typedef struct packed {
    logic [51:0] rsvd;
    logic [6:0]  bytes;
    logic        last;
    qd_kind_e    kind;
  } qd_hslot_sdat_t;

  // Message offered to the packer by a transmit queue
  typedef struct packed {
    logic              full;
    logic              line;
    logic              ext;
    logic [SLOT_W-1:0] head;
    logic [MASK_W-1:0] mask;
    logic [ATAG_W-1:0] atag;
    logic [LINE_W-1:0] data;
  } qd_txmsg_t;

  // Fields of a queued message that the packer's fit reads, kept in flops of their own at the source
  typedef struct packed {
    logic line;
    logic ext;
  } qd_txfit_t;

  // Entries of a transmit queue that the packer sees: the four oldest for the fit, the two oldest for the payload
  localparam int unsigned FIT_VIEWS = 4;

  // Message committed into a receive queue
  typedef struct packed {
    logic [SLOT_W-1:0] head;
    logic [MASK_W-1:0] mask;
    logic [ATAG_W-1:0] atag;
    logic [LINE_W-1:0] data;
  } qd_rxent_t;

  // Sideband messages
  typedef enum logic [3:0] {
    SB_NONE     = 4'h0,
    SB_PARAM    = 4'h1,
    SB_SEQ_SYNC = 4'h2,
    SB_DRAINED  = 4'h3,
    SB_CRD_INIT = 4'h4,
    SB_CRD_DONE = 4'h5,
    SB_LP_REQ   = 4'h6,
    SB_LP_ACK   = 4'h7,
    SB_LP_NAK   = 4'h8,
    SB_ERROR    = 4'h9
  } qd_sb_type_e;

  typedef struct packed {
    qd_sb_type_e        mtype;
    logic [EPOCH_W-1:0] epoch;
    logic [23:0]        payload;
  } qd_sb_msg_t;

  typedef struct packed {
    logic [15:0] rsvd;
    logic        x8_ok;
    logic        x16_ok;
    logic [3:0]  version;
    logic        peer_seen;
    logic        role;
  } qd_sb_param_t;

  typedef struct packed {
    logic [10:0]      rsvd;
    logic [CRD_W-1:0] count;
    qd_pool_e         pool;
  } qd_sb_crd_t;

  // Fatal causes carried by ERROR
  typedef enum logic [3:0] {
    FATAL_NONE       = 4'd0,
    FATAL_RB_UNCORR  = 4'd1,
    FATAL_ENCODING   = 4'd2,
    FATAL_CRD_OVF    = 4'd3,
    FATAL_RETRAIN    = 4'd4,
    FATAL_PEER_RESET = 4'd5,
    FATAL_PEER_ERROR = 4'd6,
    FATAL_CONFIG     = 4'd7
  } qd_fatal_e;

  // Link states
  typedef enum logic [3:0] {
    LS_RESET   = 4'd0,
    LS_PARAM   = 4'd1,
    LS_RESYNC  = 4'd2,
    LS_ACTIVE  = 4'd3,
    LS_RETRAIN = 4'd4,
    LS_LP_DRAIN = 4'd5,
    LS_LP      = 4'd6,
    LS_LRESET  = 4'd7
  } qd_lstate_e;

  // Replay events, one-cycle pulses
  typedef struct packed {
    logic crc_err_h0;
    logic crc_err_h1;
    logic nak_rcvd;
    logic replay;
    logic timer_expiry;
    logic retrain_req;
    logic rb_corrected;
    logic rb_uncorrectable;
  } qd_rp_evt_t;

  // Link events, one-cycle pulses
  typedef struct packed {
    logic retrain;
    logic retrain_fail;
    logic link_reset;
    logic proto_err;
    logic crd_overflow;
    logic peer_reset;
    logic link_up;
    logic lp;
    logic nak_sent;
  } qd_ls_evt_t;

  // Low-power attempt tag in LP_REQ, LP_ACK, LP_NAK and a drain's DRAINED: requester role, request number
  localparam int unsigned LP_TAG_W = 4;

  // Outcome of the last low-power attempt
  typedef enum logic [2:0] {
    LP_NONE    = 3'd0,
    LP_ENTERED = 3'd1,
    LP_REFUSED = 3'd2,
    LP_TIMEOUT = 3'd3,
    LP_PORT    = 3'd4,
    LP_PEER    = 3'd5,
    LP_WOKEN   = 3'd6
  } qd_lp_result_e;

  // Register-driven configuration
  typedef struct packed {
    logic [15:0]                      rp_timeout;
    logic [3:0]                       retrain_limit;
    logic                             sw_retrain;
    logic                             sw_link_reset;
    logic                             lp_req;
    logic                             lp_wake;
    logic [15:0]                      lp_idle;
    logic [15:0]                      lp_drain;
    logic [PROTOS-1:0][WEIGHT_W-1:0]  weight_proto;
    logic [C_SRCS-1:0][WEIGHT_W-1:0]  weight_coh;
  } qd_cfg_t;

  // Link status for the registers
  typedef struct packed {
    qd_lstate_e         state;
    logic               link_up;
    logic               width_x8;
    logic [EPOCH_W-1:0] epoch;
    qd_fatal_e          last_fatal;
    qd_lp_result_e      lp_result;
  } qd_ls_sts_t;

  // Pool a kind debits first
  function automatic qd_pool_e kind_pool(qd_kind_e kind);
    case (kind)
      MK_C_REQ, MK_C_WREQ: kind_pool = POOL_C_REQ;
      MK_C_SNP:            kind_pool = POOL_C_SNP;
      MK_A_RREQ, MK_A_WREQ: kind_pool = POOL_A_REQ;
      MK_C_RSP:            kind_pool = POOL_C_RSP;
      MK_C_DAT:            kind_pool = POOL_C_DAT;
      MK_A_RSP:            kind_pool = POOL_A_RSP;
      MK_A_DAT:            kind_pool = POOL_A_DAT;
      default:             kind_pool = POOL_S_DAT;
    endcase
  endfunction

  // Kind classification
  function automatic logic kind_valid(logic [3:0] kind);
    case (qd_kind_e'(kind))
      MK_C_REQ, MK_C_WREQ, MK_C_SNP, MK_A_RREQ, MK_A_WREQ, MK_C_RSP, MK_C_DAT, MK_A_RSP, MK_A_DAT,
      MK_S_DAT: kind_valid = 1'b1;
      default:  kind_valid = 1'b0;
    endcase
  endfunction

  function automatic logic kind_full(logic [3:0] kind);
    kind_full = (kind != 4'h0) && !kind[3];
  endfunction

  function automatic logic kind_line(logic [3:0] kind);
    case (qd_kind_e'(kind))
      MK_C_WREQ, MK_A_WREQ, MK_C_DAT, MK_A_DAT, MK_S_DAT: kind_line = 1'b1;
      default: kind_line = 1'b0;
    endcase
  endfunction

  // Line pool of a request kind that carries a line
  function automatic qd_pool_e kind_line_pool(qd_kind_e kind);
    case (kind)
      MK_C_WREQ: kind_line_pool = POOL_C_WD;
      MK_A_WREQ: kind_line_pool = POOL_A_WD;
      default:   kind_line_pool = kind_pool(kind);
    endcase
  endfunction

  // Receive queue sizes at the die that takes each pool at full rate
  function automatic logic [CRD_W-1:0] pool_entries(qd_pool_e pool, logic role);
    case (pool)
      POOL_C_REQ: pool_entries = (role == ROLE_HOME) ? 9'd256 : 9'd0;
      POOL_C_WD:  pool_entries = (role == ROLE_HOME) ? 9'd256 : 9'd0;
      POOL_C_SNP: pool_entries = (role == ROLE_HOST) ? 9'd64 : 9'd0;
      POOL_C_RSP: pool_entries = (role == ROLE_HOST) ? 9'd256 : 9'd64;
      POOL_C_DAT: pool_entries = (role == ROLE_HOST) ? 9'd256 : 9'd64;
      POOL_A_REQ, POOL_A_WD, POOL_A_RSP, POOL_A_DAT: pool_entries = 9'd128;
      POOL_S_DAT: pool_entries = 9'd256;
      default:    pool_entries = 9'd0;
    endcase
  endfunction

endpackage
