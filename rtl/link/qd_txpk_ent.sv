// Packer frame entries

module qd_txpk_ent
  import qd_pkg::*;
  import qd_txpk_pkg::*;
#(
    parameter int unsigned BUFS = 2
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             lsm_tx_adv,
    input  logic      [   SRCS-1:0][        1:0]             take,
    input  logic                                             take_fast,
    input  logic      [   SRCS-1:0][  CNT_W-1:0]             base_count,
    input  logic                                             target_buf,
    input  logic      [        1:0]                          head_ext,
    input  qd_txmsg_t [   SRCS-1:0][        1:0]             src_pk_msg,
    input  logic                                             plan_buf,
    input  logic      [   BUFS-1:0][  LINES-1:0][LINE_W-1:0] line_data,
    input  logic      [   BUFS-1:0][  LINES-1:0][ATAG_W-1:0] line_atag,
    output logic      [   BUFS-1:0][ENTRIES-1:0]             ent_ext,
    output logic      [   SRCS-1:0][ENTRIES-1:0][SLOT_W-1:0] view_head,
    output logic      [ENTRIES-1:0][ MASK_W-1:0]             view_mask,
    output logic      [  LINES-1:0][ LINE_W-1:0]             view_data,
    output logic      [  LINES-1:0][ ATAG_W-1:0]             view_atag
);

  localparam int unsigned CHUNK_W = 64;
  localparam int unsigned HEAD_CHUNKS = SLOT_W / CHUNK_W;
  localparam int unsigned LINE_CHUNKS = LINE_W / CHUNK_W;

  logic [BUFS-1:0][SRCS-1:0][ENTRIES-1:0][SLOT_W-1:0] ent_head_q;
  logic [BUFS-1:0][ENTRIES-1:0][MASK_W-1:0] ent_mask_q;
  logic [BUFS-1:0][ENTRIES-1:0] ent_ext_q;
  logic [SRCS-1:0] take_lead;

  // Payload writes of the last take, decoded from copies of the take, its base counts and its frame
  (* keep *) logic [SRCS-1:0][1:0] write_take_q;
  (* keep *) logic [SRCS-1:0][ENTRIES-1:0][HEAD_CHUNKS-1:0] write_first_q;
  (* keep *) logic [SRCS-1:0][ENTRIES-1:0][HEAD_CHUNKS-1:0] ent_lane_q;
  (* keep *) logic [BUFS-1:0][SRCS-1:0][ENTRIES-1:0][HEAD_CHUNKS-1:0] write_buf_q;
  logic [BUFS-1:0][SRCS-1:0][ENTRIES-1:0][HEAD_CHUNKS-1:0] ent_write;
  logic [BUFS-1:0][ENTRIES-1:0] mask_write;
  (* keep *) logic [ENTRIES-1:0] mask_lane_q;
  (* keep *) logic [SRCS-1:0][HEAD_CHUNKS-1:0] fast_head_q;
  (* keep *) logic fast_mask_q;
  (* keep *) logic [SRCS-1:0][LINE_CHUNKS:0] fast_line_q;
  (* keep *) logic [LINE_CHUNKS:0] fast_any_q;

  always_comb begin
    for (int unsigned source = 0; source < SRCS; source++) begin
      take_lead[source] = take[source][0];
    end
  end

  // Note the mask flags at the take, because the plan of the next cycle reads them. Entries past the count
  // are free, so the next two entries are written whatever is taken.
  always_ff @(posedge clk) begin
    if (lsm_tx_adv) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          if (CNT_W'(entry) == base_count[SRC_MASKED] + CNT_W'(lane)) begin
            ent_ext_q[target_buf][entry] <= head_ext[lane];
          end
        end
      end
    end
  end

  // Register where the payload of each taken lane goes. The sources show the taken entries as their two
  // oldest in the next cycle, so lane k is written from src_pk_msg[s][k] with no select by the pop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_take_q  <= '0;
      write_first_q <= '0;
      write_buf_q   <= '0;
      ent_lane_q    <= '0;
      mask_lane_q   <= '0;
      fast_head_q  <= '0;
      fast_mask_q  <= 1'b0;
      fast_line_q  <= '0;
      fast_any_q   <= '0;
    end else begin
      write_take_q <= take;
      for (int unsigned source = 0; source < SRCS; source++) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          write_first_q[source][entry] <= {HEAD_CHUNKS{CNT_W'(entry) == base_count[source]}};
          ent_lane_q[source][entry] <= {HEAD_CHUNKS{CNT_W'(entry) == base_count[source] + CNT_W'(1)}};
          for (int unsigned frame = 0; frame < BUFS; frame++) begin
            write_buf_q[frame][source][entry] <= {HEAD_CHUNKS{target_buf == 1'(frame)}};
          end
        end
      end
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        mask_lane_q[entry] <= CNT_W'(entry) == base_count[SRC_MASKED] + CNT_W'(1);
      end
      fast_mask_q <= take_fast && take[SRC_MASKED][0];
      for (int unsigned source = 0; source < SRCS; source++) begin
        fast_head_q[source] <= {HEAD_CHUNKS{take_fast && take[source][0]}};
        fast_line_q[source] <= {(LINE_CHUNKS + 1) {take_fast && take[source][0] && SRC_LINE[source]}};
      end
      fast_any_q <= {(LINE_CHUNKS + 1) {take_fast && ((take_lead & SRC_LINE) != '0)}};
    end
  end

  // Decode the payload writes of the last take
  always_comb begin
    for (int unsigned frame = 0; frame < BUFS; frame++) begin
      for (int unsigned source = 0; source < SRCS; source++) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          for (int unsigned chunk = 0; chunk < HEAD_CHUNKS; chunk++) begin
            ent_write[frame][source][entry][chunk] = write_buf_q[frame][source][entry][chunk] &&
                ((write_take_q[source][0] && write_first_q[source][entry][chunk]) ||
                (write_take_q[source][1] && ent_lane_q[source][entry][chunk]));
          end
        end
      end
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        mask_write[frame][entry] = ent_write[frame][SRC_MASKED][entry][0];
      end
    end
  end

  // Write the payload of the last take into its frame
  always_ff @(posedge clk) begin
    for (int unsigned frame = 0; frame < BUFS; frame++) begin
      for (int unsigned source = 0; source < SRCS; source++) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          for (int unsigned chunk = 0; chunk < HEAD_CHUNKS; chunk++) begin
            if (ent_write[frame][source][entry][chunk]) begin
              ent_head_q[frame][source][entry][chunk*CHUNK_W+:CHUNK_W] <= ent_lane_q[source][entry][chunk] ?
                  src_pk_msg[source][1].head[chunk*CHUNK_W+:CHUNK_W] :
                  src_pk_msg[source][0].head[chunk*CHUNK_W+:CHUNK_W];
            end
          end
        end
      end
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (mask_write[frame][entry]) begin
          ent_mask_q[frame][entry] <= mask_lane_q[entry] ? src_pk_msg[SRC_MASKED][1].mask :
              src_pk_msg[SRC_MASKED][0].mask;
        end
      end
    end
  end

  // Read the lone message of the idle fast path straight from its source in the cycle after its take, which is
  // when its half is built at x16. Its payload is written into the frame in that cycle, so a half built
  // later reads it from there.
  always_comb begin
    view_head = ent_head_q[plan_buf];
    view_mask = ent_mask_q[plan_buf];
    view_data = line_data[plan_buf];
    view_atag = line_atag[plan_buf];
    for (int unsigned source = 0; source < SRCS; source++) begin
      for (int unsigned chunk = 0; chunk < HEAD_CHUNKS; chunk++) begin
        if (fast_head_q[source][chunk]) begin
          view_head[source][0][chunk*CHUNK_W+:CHUNK_W] = src_pk_msg[source][0].head[chunk*CHUNK_W+:CHUNK_W];
        end
      end
    end
    if (fast_mask_q) begin
      view_mask[0] = src_pk_msg[SRC_MASKED][0].mask;
    end
    for (int unsigned chunk = 0; chunk < LINE_CHUNKS; chunk++) begin
      if (fast_any_q[chunk]) begin
        view_data[0][chunk*CHUNK_W+:CHUNK_W] = '0;
        for (int unsigned source = 0; source < SRCS; source++) begin
          if (SRC_LINE[source] && fast_line_q[source][chunk]) begin
            view_data[0][chunk*CHUNK_W+:CHUNK_W] |= src_pk_msg[source][0].data[chunk*CHUNK_W+:CHUNK_W];
          end
        end
      end
    end
    if (fast_any_q[LINE_CHUNKS]) begin
      view_atag[0] = '0;
      for (int unsigned source = 0; source < SRCS; source++) begin
        if (SRC_LINE[source] && fast_line_q[source][LINE_CHUNKS]) begin
          view_atag[0] |= src_pk_msg[source][0].atag;
        end
      end
    end
  end

  assign ent_ext = ent_ext_q;

endmodule
