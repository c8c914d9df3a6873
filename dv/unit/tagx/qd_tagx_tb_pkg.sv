// Tag checker testbench definitions

package qd_tagx_tb_pkg;

  import qd_pkg::*;
  import qd_tag_pkg::*;

  // What the specification predicts for one request
  typedef struct {
    logic               read;
    logic               mem;
    logic               line_write;
    logic [3:0]         opcode;
    logic [LADDR_W-1:0] laddr;
    qd_status_e         status;
    logic [LINE_W-1:0]  data;
    logic [ATAG_W-1:0]  atag;
    longint             seq;
  } expect_t;

  // A lookup the tag cache must see for a line, in line order
  typedef struct {
    logic                store;
    logic [GRANULES-1:0] gmask;
    logic [ATAG_W-1:0]   stag;
  } look_expect_t;

  // A message waiting for its cycle
  typedef struct {
    longint   due;
    logic     read;
    qd_crsp_t cmp;
    qd_cdat_t dat;
  } mc_item_t;

  typedef struct {
    longint    due;
    qd_tdone_t done;
  } done_item_t;

  // A tag-line read or write waiting for its answer
  typedef struct {
    longint             due;
    logic [ADDR_W-1:0]  addr;
    logic [LINE_W-1:0]  data;
  } tl_item_t;

  // Initial line contents, tags and damaged granules, shared by every model
  function automatic logic [63:0] mix(logic [63:0] value);
    logic [63:0] x;
    x = value * 64'h9E37_79B9_7F4A_7C15;
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    return x ^ (x >> 32);
  endfunction

  function automatic logic [LINE_W-1:0] initial_line(logic [LADDR_W-1:0] laddr);
    logic [LINE_W-1:0] line;
    for (int unsigned word = 0; word < LINE_W / 64; word++) begin
      line[word*64+:64] = mix({22'd0, laddr} ^ (64'(word) << 56));
    end
    return line;
  endfunction

  function automatic logic [ATAG_W-1:0] initial_tags(logic [LADDR_W-1:0] laddr);
    return ATAG_W'(mix({22'd0, laddr} ^ 64'h5151));
  endfunction

  function automatic logic [GRANULES-1:0] initial_damage(logic [LADDR_W-1:0] laddr,
                                                         int unsigned rate);
    logic [63:0] x;
    x = mix({22'd0, laddr} ^ 64'hDA3A);
    if (rate != 0 && (x[15:0] % 16'(rate)) == 0) begin
      return GRANULES'(1) << x[17:16];
    end
    return '0;
  endfunction

  function automatic logic [LINE_W-1:0] byte_merge(logic [LINE_W-1:0] old, logic [LINE_W-1:0] data,
                                                   logic [MASK_W-1:0] mask);
    for (int unsigned i = 0; i < MASK_W; i++) begin
      if (mask[i]) begin
        old[8*i+:8] = data[8*i+:8];
      end
    end
    return old;
  endfunction

  function automatic logic [ATAG_W-1:0] clean_tags(logic [ATAG_W-1:0] tags,
                                                   logic [GRANULES-1:0] damage);
    for (int unsigned g = 0; g < GRANULES; g++) begin
      if (damage[g]) begin
        tags[4*g+:4] = '0;
      end
    end
    return tags;
  endfunction

  function automatic logic [ATAG_W-1:0] store_tags(logic [ATAG_W-1:0] tags, logic [ATAG_W-1:0] stag,
                                                   logic [GRANULES-1:0] gmask);
    for (int unsigned g = 0; g < GRANULES; g++) begin
      if (gmask[g]) begin
        tags[4*g+:4] = stag[4*g+:4];
      end
    end
    return tags;
  endfunction

  function automatic qd_dat_op_e read_dat_op(logic [3:0] opcode);
    case (opcode)
      REQ_RD_SHARED: return DAT_RD_S;
      REQ_RD_UNIQUE: return DAT_RD_U;
      default:       return DAT_RD_I;
    endcase
  endfunction

  function automatic logic is_read_op(logic [3:0] opcode);
    return opcode == REQ_RD_SHARED || opcode == REQ_RD_UNIQUE || opcode == REQ_RD_CUR;
  endfunction

endpackage
