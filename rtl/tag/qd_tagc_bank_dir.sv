// Tag cache bank directory

module qd_tagc_bank_dir
  import qd_tag_pkg::*;
  import qd_tagc_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // Operation dispatched in t0
    input  logic               read_t0,
    input  logic [ BSET_W-1:0] set_t0,
    // Compare and allocation of t2
    input  logic               busy_t2,
    input  logic               look_t2,
    input  logic               walk_t2,
    input  logic [ BSET_W-1:0] set_t2,
    input  logic [ DTAG_W-1:0] tag_t2,
    input  logic [TC_WAYS-1:0] valid_t2,
    input  logic [TC_WAYS-1:0] dirty_t2,
    input  logic [TC_WAYS-1:0] busy_ways_t2,
    input  logic               alloc_t2,
    input  logic [TC_WAYS-1:0] alloc_hot_t2,
    output logic [TC_WAYS-1:0] hit_ways_t2,
    output logic [  DIR_W-1:0] view_t2,
    output logic               repair_t2,
    // Later operations seen by t2, with the compares made a cycle ahead
    input  logic               set_t3_t2_q,
    input  logic               set_t4_t2_q,
    input  logic               set_t5_t2_q,
    input  logic               match_t3_t2,
    input  logic               match_t4_t2,
    input  logic [TC_WAYS-1:0] fwd_hot_t3,
    input  logic [ DTAG_W-1:0] tag_t3,
    input  logic [TC_WAYS-1:0] way_hot_t4,
    input  logic [ DTAG_W-1:0] tag_t4,
    // Repair of t3
    input  logic               busy_t3,
    input  logic [ BSET_W-1:0] set_t3,
    output logic [  DIR_W-1:0] view_t3,
    output logic               repair_t3,
    output logic               blocked_t3,
    output logic [TC_WAYS-1:0] drop_t3,
    // What the repair found, for the counters of t5
    output logic               corrected_t4,
    output logic [TC_WAYS-1:0] drop_t4,
    output logic [TC_WAYS-1:0] dirty_t4,
    output logic               fix_t5
);

  // Directory pins. The read registers copy busy_t1 and the set of op_t1, and the write registers
  // take an allocation of t2 or a repair of t3. Only the macros read them, and the keep attribute
  // stops synthesis from joining them with the pipeline's registers.
  (* keep *) logic                 dir_ren_t1;
  (* keep *) logic [   BSET_W-1:0] dir_raddr_t1;
  (* keep *) logic                 dir_wen_q;
  (* keep *) logic [   BSET_W-1:0] dir_waddr_q;
  (* keep *) logic [DIR_ROW_W-1:0] dir_wdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_ren_t1 <= 1'b0;
    end else begin
      dir_ren_t1 <= read_t0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_t0) begin
      dir_raddr_t1 <= set_t0;
    end
  end

  // Directory array
  logic [DIR_ROW_W-1:0] dir_raw_t2;

  qd_ram_1r1w #(
      .DEPTH(BSETS),
      .WIDTH(DIR_ROW_W)
  ) u_ram (
      .clk  (clk),
      .wen  (dir_wen_q),
      .waddr(dir_waddr_q),
      .wdata(dir_wdata_q),
      .ren  (dir_ren_t1),
      .raddr(dir_raddr_t1),
      .rdata(dir_raw_t2)
  );

  // ---------------------------------------------------------------- t2
  logic dir_wen_t4;
  logic dir_fwd_t3;

  // Split the directory row into tags and check bits
  logic [  DIR_W-1:0]                  dir_rdata_t2;
  logic [TC_WAYS-1:0][DIR_CHECK_W-1:0] dir_check_t2;
  logic [TC_WAYS-1:0]                  dir_error_t2;

  for (genvar w = 0; w < TC_WAYS; w++) begin : g_dir_split
    logic [DIR_CHECK_W-1:0] expected;

    assign dir_rdata_t2[w*DTAG_W+:DTAG_W] = dir_raw_t2[w*DIR_ENTRY_W+:DTAG_W];
    assign dir_check_t2[w] = dir_raw_t2[w*DIR_ENTRY_W+DTAG_W+:DIR_CHECK_W];

    qd_secded_enc #(
        .DATA_W(DTAG_W)
    ) u_check (
        .data_in  (dir_rdata_t2[w*DTAG_W+:DTAG_W]),
        .check_out(expected)
    );

    assign dir_error_t2[w] = expected != dir_check_t2[w];
  end

  // Compare every way with the array, and with the tags allocated in t3 and t4 where they apply
  logic same_t4_t2;

  assign same_t4_t2 = dir_wen_t4 && set_t4_t2_q;

  always_comb begin
    view_t2 = dir_rdata_t2;
    for (int w = 0; w < TC_WAYS; w++) begin
      if (same_t4_t2 && way_hot_t4[w]) begin
        view_t2[w*DTAG_W+:DTAG_W] = tag_t4;
      end
      if (fwd_hot_t3[w]) begin
        view_t2[w*DTAG_W+:DTAG_W] = tag_t3;
      end
    end
  end

  for (genvar w = 0; w < TC_WAYS; w++) begin : g_hit
    logic read_match;

    assign read_match = dir_rdata_t2[w*DTAG_W+:DTAG_W] == tag_t2;

    always_comb begin
      hit_ways_t2[w] = read_match;
      if (same_t4_t2 && way_hot_t4[w]) hit_ways_t2[w] = match_t4_t2;
      if (fwd_hot_t3[w]) hit_ways_t2[w] = match_t3_t2;
      hit_ways_t2[w] = hit_ways_t2[w] && valid_t2[w];
    end
  end

  // Build the directory row of an allocation in t2: the entries as read, those of t3 and t4
  // forwarded, and the new entry in the way that a miss would take. A hit writes nothing, so the
  // row does not wait for the tag compare. A valid way with an error makes the lookup repair
  // instead, so the other entries keep the check bits they were read with.
  logic [DIR_CHECK_W-1:0] new_check_t2;
  logic [DIR_CHECK_W-1:0] fwd_check_t3;
  logic [DIR_CHECK_W-1:0] fwd_check_t4;
  logic [  DIR_ROW_W-1:0] dir_alloc_row_t2;

  qd_secded_enc #(
      .DATA_W(DTAG_W)
  ) u_new_check (
      .data_in  (tag_t2),
      .check_out(new_check_t2)
  );

  qd_secded_enc #(
      .DATA_W(DTAG_W)
  ) u_fwd_check_t3 (
      .data_in  (tag_t3),
      .check_out(fwd_check_t3)
  );

  qd_secded_enc #(
      .DATA_W(DTAG_W)
  ) u_fwd_check_t4 (
      .data_in  (tag_t4),
      .check_out(fwd_check_t4)
  );

  always_comb begin
    dir_alloc_row_t2 = dir_raw_t2;
    for (int w = 0; w < TC_WAYS; w++) begin
      if (same_t4_t2 && way_hot_t4[w]) begin
        dir_alloc_row_t2[w*DIR_ENTRY_W+:DIR_ENTRY_W] = {fwd_check_t4, tag_t4};
      end
      if (fwd_hot_t3[w]) begin
        dir_alloc_row_t2[w*DIR_ENTRY_W+:DIR_ENTRY_W] = {fwd_check_t3, tag_t3};
      end
      if (alloc_hot_t2[w]) begin
        dir_alloc_row_t2[w*DIR_ENTRY_W+:DIR_ENTRY_W] = {new_check_t2, tag_t2};
      end
    end
  end

  // Find the directory errors of the valid ways that t2 read from the array. They only reach flops, so the
  // choice of t2 and the forwarding into it never wait for the decode.
  logic [TC_WAYS-1:0] dir_bad_t2;

  for (genvar w = 0; w < TC_WAYS; w++) begin : g_dir_bad
    assign dir_bad_t2[w] = dir_error_t2[w] && valid_t2[w] && !fwd_hot_t3[w] &&
        !(same_t4_t2 && way_hot_t4[w]);
  end

  assign repair_t2 = (look_t2 || walk_t2) && dir_bad_t2 != '0;

  // ---------------------------------------------------------------- t3
  logic                                dir_fix_t4;
  logic                                dir_fix_t6;
  logic [TC_WAYS-1:0]                  dir_bad_t3;
  logic [TC_WAYS-1:0][DIR_CHECK_W-1:0] dir_check_t3;
  logic [TC_WAYS-1:0]                  busy_ways_t3;
  logic [TC_WAYS-1:0]                  dir_dirty_t3;
  logic [TC_WAYS-1:0]                  dir_single_t3;
  logic [TC_WAYS-1:0]                  dir_double_t3;
  logic [  DIR_W-1:0]                  dir_fixed_t3;
  logic                                ahead_set_t3;
  logic                                ahead2_set_t3;
  logic                                ahead3_set_t3;

  // Select the directory write by a copy of repair_t3 of its own. The shared flop drove the 301 selects
  // of the write registers besides the choice of t2, and came within 100 ps of the clock.
  (* keep *) logic repair_write_t3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_t3       <= 1'b0;
      repair_write_t3 <= 1'b0;
      dir_fwd_t3      <= 1'b0;
    end else begin
      repair_t3       <= repair_t2;
      repair_write_t3 <= repair_t2;
      dir_fwd_t3      <= alloc_t2 && !repair_t2;
    end
  end

  always_ff @(posedge clk) begin
    if (busy_t2) begin
      view_t3       <= view_t2;
      dir_bad_t3    <= dir_bad_t2;
      dir_check_t3  <= dir_check_t2;
      busy_ways_t3  <= busy_ways_t2;
      // A way whose dirty bit may change before t3 is pinned, and is never dropped
      dir_dirty_t3  <= dirty_t2;
      ahead_set_t3  <= set_t3_t2_q;
      ahead2_set_t3 <= set_t4_t2_q;
      ahead3_set_t3 <= set_t5_t2_q;
    end
  end

  // Correct the directory entries that t2 found in error, and write them in t4. The operation then
  // acts on nothing and runs again. The three operations behind read the row before this write, so
  // each skips its own repair when one ahead of it repaired the same set.

  for (genvar w = 0; w < TC_WAYS; w++) begin : g_dir_fix
    logic [DTAG_W-1:0] corrected;

    qd_secded_dec #(
        .DATA_W(DTAG_W)
    ) u_dec (
        .data_in     (view_t3[w*DTAG_W+:DTAG_W]),
        .check_in    (dir_check_t3[w]),
        .data_out    (corrected),
        .single_error(dir_single_t3[w]),
        .double_error(dir_double_t3[w])
    );

    assign dir_fixed_t3[w*DTAG_W+:DTAG_W] = dir_bad_t3[w] ? corrected : view_t3[w*DTAG_W+:DTAG_W];
  end

  assign blocked_t3 = (dir_fix_t4 && ahead_set_t3) || (fix_t5 && ahead2_set_t3) ||
      (dir_fix_t6 && ahead3_set_t3) || ((dir_bad_t3 & dir_double_t3 & busy_ways_t3) != '0);
  assign drop_t3 = dir_bad_t3 & dir_double_t3;

  // Encode the repaired row
  logic [DIR_ROW_W-1:0] dir_row_t3;

  for (genvar w = 0; w < TC_WAYS; w++) begin : g_dir_enc
    logic [DIR_CHECK_W-1:0] check;

    qd_secded_enc #(
        .DATA_W(DTAG_W)
    ) u_enc (
        .data_in  (dir_fixed_t3[w*DTAG_W+:DTAG_W]),
        .check_out(check)
    );

    assign dir_row_t3[w*DIR_ENTRY_W+:DIR_ENTRY_W] = {check, dir_fixed_t3[w*DTAG_W+:DTAG_W]};
  end

  // Load the directory write: the repair of t3, or else the allocation of t2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_wen_q <= 1'b0;
    end else begin
      dir_wen_q <= (repair_t3 && !blocked_t3) || (alloc_t2 && !repair_t2);
    end
  end

  always_ff @(posedge clk) begin
    if (repair_write_t3) begin
      dir_waddr_q <= set_t3;
      dir_wdata_q <= dir_row_t3;
    end else if (look_t2) begin
      dir_waddr_q <= set_t2;
      dir_wdata_q <= dir_alloc_row_t2;
    end
  end

  // Keep what the repair found for the counters of t5
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_wen_t4 <= 1'b0;
      dir_fix_t4 <= 1'b0;
      fix_t5     <= 1'b0;
      dir_fix_t6 <= 1'b0;
    end else begin
      dir_wen_t4 <= dir_fwd_t3;
      dir_fix_t4 <= repair_t3 && !blocked_t3;
      fix_t5     <= dir_fix_t4;
      dir_fix_t6 <= fix_t5;
    end
  end

  always_ff @(posedge clk) begin
    if (busy_t3) begin
      corrected_t4 <= (dir_bad_t3 & dir_single_t3) != '0;
      drop_t4      <= drop_t3;
      dirty_t4     <= dir_dirty_t3;
    end
  end

endmodule
