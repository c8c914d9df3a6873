// AXI bridge definitions

package qd_axib_pkg;

  import qd_pkg::*;

  // Burst types and responses
  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  // Widths
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned LEN_W = 8;
  localparam int unsigned SIZE_W = 3;
  localparam int unsigned BEATS_W = 9;
  localparam int unsigned RESP_W = 2;
  localparam int unsigned HI_W = ADDR_W - PAGE_W;
  localparam int unsigned LANES = AXI_STRB_W;
  localparam int unsigned AXI_IDS = 64;
  localparam int unsigned A_SRCS = 3;
  localparam logic [SIZE_W-1:0] SIZE_MAX = 3'd5;

  // Burst tables and outstanding limits
  localparam int unsigned BURSTS = 64;
  localparam int unsigned BURST_IDX_W = 6;
  localparam int unsigned OPEN_W = 7;
  localparam int unsigned MGR_MAX = 256;
  localparam int unsigned MGR_CNT_W = 9;

  // Queue depths
  localparam int unsigned RX_DEPTH = 128;
  localparam int unsigned TX_LINE_DEPTH = 6;
  localparam int unsigned TX_RSP_DEPTH = 8;

  // Address command as taken at AR or AW
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [LEN_W-1:0]    len;
    logic [SIZE_W-1:0]   size;
    logic [1:0]          burst;
    qd_axattr_t          attr;
  } qd_ax_t;

  // Walk state of a burst at its next beat
  typedef struct packed {
    logic [PAGE_W-1:0]  addr;
    logic [SIZE_W-1:0]  size;
    logic [1:0]         burst;
    logic [PAGE_W-1:0]  wrap;
    logic [BEATS_W-1:0] left;
  } qd_walk_t;

  // Beats of one burst in one line request
  typedef struct packed {
    logic [BEATS_W-1:0]      beats;
    logic                    last;
    qd_shape_e               shape;
    logic [AXI_OFFSET_W-1:0] stop;
    qd_walk_t                next;
  } qd_run_t;

  // Where a line request's beats lie, as the far manager needs them
  typedef struct packed {
    logic [AXI_OFFSET_W-1:0] offset;
    logic [SIZE_W-1:0]       size;
    qd_shape_e               shape;
    logic [AXI_OFFSET_W-1:0] stop;
  } qd_ax_geom_t;

  // Line request on its way to the link
  typedef struct packed {
    logic                write;
    logic [AXI_ID_W-1:0] id;
    logic [LADDR_W-1:0]  laddr;
    qd_ax_geom_t         geom;
    qd_axattr_t          attr;
    logic [MASK_W-1:0]   mask;
    logic [LINE_W-1:0]   data;
  } qd_ax_lreq_t;

  // Line request as the packer takes it, with its slot image built before it is queued
  typedef struct packed {
    logic              write;
    logic [SLOT_W-1:0] head;
    logic [ATAG_W-1:0] atag;
    logic [LINE_W-1:0] data;
  } qd_ax_txreq_t;

  // Line request as received, its line kept apart
  typedef struct packed {
    logic                write;
    logic [AXI_ID_W-1:0] id;
    logic [LADDR_W-1:0]  laddr;
    qd_ax_geom_t         geom;
    qd_axattr_t          attr;
    logic [MASK_W-1:0]   mask;
  } qd_ax_rxreq_t;

  // Write line as received, with the attributes from its allocation tag
  typedef struct packed {
    qd_axattr_t        attr;
    logic [LINE_W-1:0] data;
  } qd_ax_wline_t;

  // Response, with or without its line
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [RESP_W-1:0]   resp;
  } qd_ax_rsp_t;

  // Read data: one or two R beats of one transaction, the first in bits 255:0
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic                two;
    logic [RESP_W-1:0]   resp_second;
    logic [RESP_W-1:0]   resp;
    logic [LINE_W-1:0]   data;
  } qd_ax_dat_t;

  // The beat functions take whole commands and walk states and use only the fields they need
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic [PAGE_W-1:0] size_mask(logic [SIZE_W-1:0] size);
    size_mask = PAGE_W'((13'd1 << size) - 13'd1);
  endfunction

  // Carry out of an 8-bit add, as a sum of generate terms rather than an adder, so that the checks for the
  // different sizes share no carry chain
  function automatic logic carry_out(logic [7:0] a, logic [7:0] b);
    logic [7:0] generate_bits;
    logic [7:0] propagate_bits;

    generate_bits = a & b;
    propagate_bits = a | b;
    carry_out = 1'b0;
    for (int unsigned i = 0; i < 8; i++) begin
      carry_out = carry_out | (generate_bits[i] && (&(propagate_bits | ((8'd1 << (i + 1)) - 8'd1))));
    end
  endfunction

  // Unsupported bursts
  function automatic logic ax_bad(qd_ax_t ax);
    logic [(1<<SIZE_W)-1:0] page_cross;
    logic [(1<<SIZE_W)-1:0] unaligned;
    logic [     PAGE_W-1:0] page_addr;

    // Work out the page crossing and the alignment for every size, so the size only selects at the end. A burst
    // of beats of 2^s bytes crosses the page when its first beat number plus the length passes the page's last
    // beat. The length has eight bits, so the beat number's bits above its low eight must all be set and the low
    // eight plus the length must carry.
    page_addr  = ax.addr[PAGE_W-1:0];
    page_cross = '0;
    for (int unsigned s = 0; s < (1 << SIZE_W); s++) begin
      unaligned[s] = (page_addr & size_mask(SIZE_W'(s))) != '0;
    end
    for (int unsigned s = 0; s <= 4; s++) begin
      logic [PAGE_W-1:0] beat_addr;

      beat_addr = page_addr >> s;
      page_cross[s] = (&(beat_addr[PAGE_W-1:8] | ~(PAGE_W - 8)'((1 << (PAGE_W - 8 - s)) - 1))) &&
          carry_out(beat_addr[7:0], ax.len);
    end
    page_cross[5] = ax.len[7] || carry_out({page_addr[PAGE_W-1:5], 1'b0}, {ax.len[6:0], 1'b0});

    ax_bad = 1'b0;
    if (ax.burst == 2'd3 || ax.size > SIZE_MAX) begin
      ax_bad = 1'b1;
    end
    if (ax.burst == BURST_WRAP && ((ax.len != 8'd1 && ax.len != 8'd3 && ax.len != 8'd7 &&
                                    ax.len != 8'd15) || unaligned[ax.size])) begin
      ax_bad = 1'b1;
    end
    if (ax.burst == BURST_INCR && page_cross[ax.size]) begin
      ax_bad = 1'b1;
    end
  endfunction

  // Walk state at the first beat
  function automatic qd_walk_t walk_start(qd_ax_t ax);
    walk_start.addr  = ax.addr[PAGE_W-1:0];
    walk_start.size  = ax.size;
    walk_start.burst = ax.burst;
    walk_start.wrap  = '0;
    if (ax.burst == BURST_WRAP) begin
      walk_start.wrap = PAGE_W'(((13'(ax.len) + 13'd1) << ax.size) - 13'd1);
    end
    walk_start.left = BEATS_W'(ax.len) + BEATS_W'(1);
  endfunction

  // Address after a number of beats
  function automatic logic [PAGE_W-1:0] walk_addr(qd_walk_t walk, logic [BEATS_W-1:0] beats);
    logic [PAGE_W-1:0] aligned;
    logic [PAGE_W-1:0] span;

    aligned = walk.addr & ~size_mask(walk.size);
    span = PAGE_W'({3'd0, beats} << walk.size);
    case (walk.burst)
      BURST_FIXED: walk_addr = walk.addr;
      BURST_WRAP: walk_addr = (aligned & ~walk.wrap) | ((aligned + span) & walk.wrap);
      default: walk_addr = aligned + span;
    endcase
  endfunction

  // Beats of the next line request: up to the end of the current line, or up to 64 bytes of FIXED beats
  function automatic qd_run_t walk_run(qd_walk_t walk);
    logic [ PAGE_W-1:0] aligned;
    logic [        6:0] to_end;
    logic [        6:0] per_line;
    logic [BEATS_W-1:0] rest;
    logic               fits;
    logic               fixed_fits;
    logic [        6:0] end_byte;
    logic [        6:0] fixed_end;
    logic [ PAGE_W-1:0] next_line;

    aligned = walk.addr & ~size_mask(walk.size);
    to_end = (7'd64 - {1'b0, aligned[5:0]}) >> walk.size;
    per_line = 7'd64 >> walk.size;

    // Subtract and compare side by side, since a subtraction behind the compare is too slow for the table
    rest = walk.left - BEATS_W'(to_end);
    fits = (walk.left <= BEATS_W'(to_end));
    fixed_fits = (walk.left <= BEATS_W'(per_line));
    end_byte = {1'b0, aligned[5:0]} + (7'(walk.left) << walk.size);
    fixed_end = 7'(walk.left) << walk.size;

    // A run that leaves beats over ends at its line end, so the next run starts at the next line
    next_line = {walk.addr[PAGE_W-1:6] + 6'd1, 6'd0};
    walk_run.next = walk;
    walk_run.stop = '0;
    if (walk.burst == BURST_FIXED) begin
      walk_run.beats = fixed_fits ? walk.left : BEATS_W'(per_line);
      walk_run.last = fixed_fits;
      walk_run.next.left = fixed_fits ? '0 : walk.left - BEATS_W'(per_line);
      walk_run.shape = SHAPE_FIXED_FULL;
      if (fixed_fits && !fixed_end[6]) begin
        walk_run.shape = SHAPE_FIXED_STOP;
        walk_run.stop  = fixed_end[5:0];
      end
    end else if (walk.burst == BURST_WRAP && walk.wrap < PAGE_W'(LINE_BYTES)) begin
      walk_run.beats = walk.left;
      walk_run.last = 1'b1;
      walk_run.next.left = '0;
      case (walk.left[4:1])
        4'b0001: walk_run.shape = SHAPE_WRAP_2;
        4'b0010: walk_run.shape = SHAPE_WRAP_4;
        4'b0100: walk_run.shape = SHAPE_WRAP_8;
        default: walk_run.shape = SHAPE_WRAP_16;
      endcase
    end else if (fits) begin
      walk_run.beats = walk.left;
      walk_run.last = 1'b1;
      walk_run.next.left = '0;
      walk_run.shape = SHAPE_INCR_END;
      if (!end_byte[6]) begin
        walk_run.shape = SHAPE_INCR_STOP;
        walk_run.stop  = end_byte[5:0];
      end
    end else begin
      walk_run.beats = BEATS_W'(to_end);
      walk_run.last = 1'b0;
      walk_run.next.left = rest;
      walk_run.shape = SHAPE_INCR_END;
    end
    case (walk.burst)
      BURST_FIXED: walk_run.next.addr = walk.addr;
      BURST_WRAP: walk_run.next.addr = (walk.addr & ~walk.wrap) | (next_line & walk.wrap);
      default: walk_run.next.addr = next_line;
    endcase
  endfunction

  // Byte lanes a beat touches
  function automatic logic [LANES-1:0] beat_lanes(logic [PAGE_W-1:0] addr, logic [SIZE_W-1:0] size);
    logic [PAGE_W-1:0] align;
    logic [       4:0] first;
    logic [       4:0] last;
    logic [   LANES:0] upto;
    logic [   LANES:0] below;

    align = size_mask(size);
    first = addr[4:0];
    last = addr[4:0] | align[4:0];
    upto = ((LANES + 1)'(2) << last) - (LANES + 1)'(1);
    below = ((LANES + 1)'(1) << first) - (LANES + 1)'(1);
    beat_lanes = LANES'(upto & ~below);
  endfunction

  // A beat that ends its line request, so the next beat starts another. FIXED beats are packed from byte 0, and
  // pos is the packed position of this beat.
  function automatic logic beat_ends_line(qd_walk_t walk, logic [5:0] pos);
    logic [PAGE_W-1:0] align;

    align = size_mask(walk.size);
    if (walk.left == BEATS_W'(1)) begin
      beat_ends_line = 1'b1;
    end else if (walk.burst == BURST_FIXED) begin
      beat_ends_line = ((pos | align[5:0]) == 6'h3F);
    end else if (walk.burst == BURST_WRAP && walk.wrap < PAGE_W'(LINE_BYTES)) begin
      beat_ends_line = 1'b0;
    end else begin
      beat_ends_line = ((walk.addr[5:0] | align[5:0]) == 6'h3F);
    end
  endfunction

  // Shape and stop of the line request that a beat ends, from that beat alone
  function automatic qd_run_t beat_shape(qd_walk_t walk, logic [5:0] pos);
    logic [PAGE_W-1:0] align;
    logic [       6:0] end_byte;
    logic [PAGE_W-1:0] wrap_beats;

    align = size_mask(walk.size);
    wrap_beats = walk.wrap >> walk.size;
    if (walk.burst == BURST_FIXED) begin
      end_byte = {1'b0, pos} + 7'(align) + 7'd1;
    end else begin
      end_byte = {1'b0, walk.addr[5:0] & ~align[5:0]} + 7'(align) + 7'd1;
    end
    beat_shape = '0;
    if (walk.burst == BURST_WRAP && walk.wrap < PAGE_W'(LINE_BYTES)) begin
      case (wrap_beats[3:0])
        4'd1: beat_shape.shape = SHAPE_WRAP_2;
        4'd3: beat_shape.shape = SHAPE_WRAP_4;
        4'd7: beat_shape.shape = SHAPE_WRAP_8;
        default: beat_shape.shape = SHAPE_WRAP_16;
      endcase
    end else if (end_byte[6]) begin
      beat_shape.shape = (walk.burst == BURST_FIXED) ? SHAPE_FIXED_FULL : SHAPE_INCR_END;
    end else begin
      beat_shape.shape = (walk.burst == BURST_FIXED) ? SHAPE_FIXED_STOP : SHAPE_INCR_STOP;
      beat_shape.stop  = end_byte[5:0];
    end
  endfunction

  // AxBURST and AxLEN of the transaction made from a line request
  function automatic logic [1:0] geom_burst(qd_ax_geom_t geom);
    case (geom.shape)
      SHAPE_FIXED_STOP, SHAPE_FIXED_FULL: geom_burst = BURST_FIXED;
      SHAPE_INCR_STOP, SHAPE_INCR_END: geom_burst = BURST_INCR;
      default: geom_burst = BURST_WRAP;
    endcase
  endfunction

  // A stop is a multiple of the size, so the last beat's index is stop / 2^size - 1, and the length of a run
  // takes one adder
  function automatic logic [LEN_W-1:0] geom_len(qd_ax_geom_t geom);
    logic [5:0] first;
    logic [5:0] stop_beats;
    logic [5:0] full_last;
    logic [5:0] stop_len;
    logic [5:0] end_len;

    first = geom.offset >> geom.size;
    stop_beats = geom.stop >> geom.size;
    full_last = 6'(7'd63 >> geom.size);
    stop_len = stop_beats + ~first;
    end_len = full_last - first;
    case (geom.shape)
      SHAPE_FIXED_STOP: geom_len = LEN_W'(stop_beats - 6'd1);
      SHAPE_FIXED_FULL: geom_len = LEN_W'(full_last);
      SHAPE_INCR_STOP: geom_len = LEN_W'(stop_len);
      SHAPE_INCR_END: geom_len = LEN_W'(end_len);
      SHAPE_WRAP_2: geom_len = LEN_W'(1);
      SHAPE_WRAP_4: geom_len = LEN_W'(3);
      SHAPE_WRAP_8: geom_len = LEN_W'(7);
      default: geom_len = LEN_W'(15);
    endcase
  endfunction

  // Index of the highest set bit, which marks the stop of a write that ends early, in six halving steps
  function automatic logic [5:0] mask_top(logic [MASK_W-1:0] mask);
    logic [MASK_W-1:0] part;

    part = mask;
    for (int step = 5; step >= 0; step--) begin
      mask_top[step] = |(part >> (1 << step));
      if (mask_top[step]) begin
        part = part >> (1 << step);
      end
      part = part & ((MASK_W'(1) << (1 << step)) - MASK_W'(1));
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest set bit, by a prefix OR in log steps, since the carry of ~bits + 1 ripples through the table
  function automatic logic [BURSTS-1:0] lowest_set(logic [BURSTS-1:0] bits);
    logic [BURSTS-1:0] seen;

    seen = bits;
    for (int unsigned step = 1; step < BURSTS; step = step * 2) begin
      seen = seen | (seen << step);
    end
    lowest_set = bits & ~(seen << 1);
  endfunction

  // Index of a one-hot vector
  function automatic logic [BURST_IDX_W-1:0] hot_index(logic [BURSTS-1:0] hot);
    hot_index = '0;
    for (int unsigned e = 0; e < BURSTS; e++) begin
      if (hot[e]) begin
        hot_index = hot_index | BURST_IDX_W'(e);
      end
    end
  endfunction

  function automatic logic [RESP_W-1:0] resp_max(logic [RESP_W-1:0] a, logic [RESP_W-1:0] b);
    resp_max = (a > b) ? a : b;
  endfunction

  function automatic logic [1:0] lane_count(logic [1:0] lanes);
    lane_count = {1'b0, lanes[0]} + {1'b0, lanes[1]};
  endfunction

  // Build a line request's slot image. A write's stop beat is marked in its byte mask, and a read carries its
  // stop and attributes in the mask half of the slot.
  function automatic qd_ax_txreq_t lreq_encode(qd_ax_lreq_t lreq);
    qd_slot_areq_t              slot;
    qd_areq_read_t              read_half;
    logic          [MASK_W-1:0] write_mask;

    slot = '0;
    slot.kind = lreq.write ? MK_A_WREQ : MK_A_RREQ;
    slot.id = lreq.id;
    slot.laddr = lreq.laddr;
    slot.offset = lreq.geom.offset;
    slot.size = lreq.geom.size;
    slot.shape = lreq.geom.shape;
    read_half = '0;
    read_half.stop = lreq.geom.stop;
    read_half.attr = lreq.attr;
    write_mask = lreq.mask;
    if (lreq.geom.shape == SHAPE_FIXED_STOP || lreq.geom.shape == SHAPE_INCR_STOP) begin
      write_mask[lreq.geom.stop] = 1'b1;
    end
    slot.mask = lreq.write ? write_mask : read_half;

    lreq_encode.write = lreq.write;
    lreq_encode.head = slot;
    lreq_encode.atag = lreq.write ? lreq.attr : '0;
    lreq_encode.data = lreq.data;
  endfunction

endpackage
