// Tag checker definitions

package qd_tagx_pkg;

  import qd_pkg::*;
  import qd_tag_pkg::*;

  // Tag result of a request
  localparam int unsigned RES_W = 2;
  localparam logic [RES_W-1:0] RES_OK = 2'd0;
  localparam logic [RES_W-1:0] RES_MISM = 2'd1;
  localparam logic [RES_W-1:0] RES_ERR = 2'd2;

  // Read data waiting for its tag result, one line for every identifier
  localparam int unsigned RDAT_DEPTH = C_IDS;

  // Completions made by the checker
  localparam int unsigned CMP_DEPTH = 8;

  // Tracker banks
  localparam int unsigned TRK_ROWS = TRK_ENTRIES / 2;
  localparam int unsigned TRK_ROW_W = TRK_ENTRY_W - 1;

  // Fields that the tracker's compare and fault record need, kept by identifier
  typedef struct packed {
    logic [LADDR_W-1:0]  laddr;
    logic [3:0]          opcode;
    qd_tagop_e           tagop;
    logic [TAG_W-1:0]    ptag;
    logic [GRANULES-1:0] gmask;
    logic                check;
    logic                fetch;
    logic                sync;
  } qd_trk_field_t;

  // Lowest set bit of a bank vector as {found, index}, by a tree of pairs rather than a ripple
  function automatic logic [TRK_ROW_W:0] first_set(logic [TRK_ROWS-1:0] vector);
    logic [TRK_ROWS-1:0]                found;
    logic [TRK_ROWS-1:0][TRK_ROW_W-1:0] index;
    found = vector;
    index = '0;
    for (int unsigned level = 0; (TRK_ROWS >> level) > 1; level++) begin
      for (int unsigned k = 0; k < (TRK_ROWS >> (level + 1)); k++) begin
        index[k] = found[2*k] ? index[2*k] : (index[2*k+1] | (TRK_ROW_W'(1) << level));
        found[k] = found[2*k] | found[2*k+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  // Unsigned a < b as a tree of (less, equal) pairs, log-deep rather than a ripple
  function automatic logic less_than(logic [RANGE_W-1:0] a, logic [RANGE_W-1:0] b);
    logic [RANGE_W-1:0] less;
    logic [RANGE_W-1:0] equal;
    less  = ~a & b;
    equal = ~(a ^ b);
    for (int unsigned width = RANGE_W; width > 1; width = width / 2) begin
      for (int unsigned k = 0; k < width / 2; k++) begin
        less[k]  = less[2*k+1] | (equal[2*k+1] & less[2*k]);
        equal[k] = equal[2*k+1] & equal[2*k];
      end
    end
    return less[0];
  endfunction

  function automatic qd_status_e res_status(logic [RES_W-1:0] res);
    case (res)
      RES_MISM: res_status = ST_TAG_MISM;
      RES_ERR:  res_status = ST_TAG_ERR;
      default:  res_status = ST_OK;
    endcase
  endfunction

endpackage
