// Tag checker tickets and results

module qd_tagx_trk_res
  import qd_pkg::*;
  import qd_tag_pkg::*;
  import qd_tagx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active,

    // Requests taken by the tracker
    input logic          [1:0]            take,
    input logic          [1:0]            lane_bank,
    input logic          [1:0]            lane_tagged,
    input logic          [1:0][CID_W-1:0] lane_id,
    input qd_trk_field_t [1:0]            lane_field,

    // Lookups taken from the pick registers
    input  logic [1:0]                  tick_take,
    input  logic [1:0][      CID_W-1:0] pick_id,
    input  logic [1:0][TRK_ENTRY_W-1:0] pick_entry,
    input  logic [1:0]                  pick_read,
    output logic [1:0][   TICKET_W-1:0] tick_cand_q,
    output logic                        tick_ok_q,

    // Tag cache acceptances and results
    input logic      [1:0]               tc_tx_done_valid,
    input qd_tdone_t [1:0]               tc_tx_done,
    input logic      [1:0]               tc_tx_acc_valid,
    input logic      [1:0][TICKET_W-1:0] tc_tx_acc,

    // Results for the entries
    output logic [TRK_ENTRIES-1:0]                  answer_set,
    output logic [            1:0][TRK_ENTRIES-1:0] result_write_q,
    output logic [            1:0][      RES_W-1:0] done_res,
    output logic [            1:0]                  mismatch_event,

    // Read results by identifier
    output logic [1:0]             trk_rd_done_valid,
    output logic [1:0][ CID_W-1:0] trk_rd_done_id,
    output logic [1:0][ RES_W-1:0] trk_rd_done_res,
    output logic [1:0][ATAG_W-1:0] trk_rd_done_atag,

    // Faults
    output logic      [1:0] tx_flt_fault_valid,
    output qd_fault_t [1:0] tx_flt_fault
);

  localparam int unsigned FIELD_W = $bits(qd_trk_field_t);

  // Tickets
  logic      [TAG_TICKETS-1:0]                  tick_taken;
  logic      [TAG_TICKETS-1:0]                  tick_returned;
  logic      [TAG_TICKETS-1:0]                  tick_offered;
  logic      [TAG_TICKETS-1:0]                  tick_left;
  logic      [            1:0]                  tick_found_d;
  logic      [            1:0][   TICKET_W-1:0] tick_cand_d;

  // Lookup results
  logic      [            1:0][      CID_W-1:0] done_id;
  logic      [            1:0][TRK_ENTRY_W-1:0] done_entry;
  logic      [            1:0]                  done_read;
  logic      [            1:0][    FIELD_W-1:0] field_rdata   [2];
  logic      [            1:0]                  done_err;
  logic      [            1:0]                  done_mism;
  logic      [            1:0][   GRANULES-1:0] done_bad;
  logic      [            1:0][   GRANULES-1:0] done_diff;
  logic      [            1:0][     ATAG_W-1:0] done_atag;
  logic      [            1:0]                  fault_valid;
  qd_fault_t [            1:0]                  fault;

  // Ticket and result state
  logic      [            1:0]                  done_valid_q;
  qd_tdone_t [            1:0]                  done_q;
  logic      [            1:0]                  acc_valid_q;
  logic      [            1:0][   TICKET_W-1:0] acc_q;
  qd_tdone_t [            1:0]                  result_q;
  logic      [            1:0]                  result_valid_q;
  logic      [            1:0]                  result_read_q;
  logic      [            1:0][      CID_W-1:0] result_id_q;
  logic      [            1:0]                  result_bank_q;
  logic      [TAG_TICKETS-1:0]                  tick_free_q;
  logic      [            1:0]                  tick_take_q;
  logic      [            1:0][   TICKET_W-1:0] tick_prev_q;
  logic      [TAG_TICKETS-1:0][      CID_W-1:0] tick_id_q;
  logic      [TAG_TICKETS-1:0][TRK_ENTRY_W-1:0] tick_entry_q;
  logic      [TAG_TICKETS-1:0]                  tick_read_q;
  logic      [TAG_TICKETS-1:0]                  tick_bound_q;
  logic      [            1:0]                  fault_valid_q;
  qd_fault_t [            1:0]                  fault_q;

  // Keep the compare and fault fields of every tagged request by identifier, one pair of
  // copies a bank, so that each result lane has a read port of each bank. The write is registered
  // first, because the take and the range decode come late from the port, and the fields are read
  // only once the request's lookup has returned.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    localparam logic BANK = 1'(bank);

    logic                field_lane;
    logic                field_wen_q;
    logic [  CID_W-1:0]  field_id_q;
    logic [FIELD_W-1:0]  field_data_q;

    assign field_lane = (lane_bank[0] == BANK) ? 1'b0 : 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        field_wen_q <= 1'b0;
      end else begin
        field_wen_q <= take[field_lane] && lane_tagged[field_lane] && lane_bank[field_lane] == BANK;
      end
    end

    always_ff @(posedge clk) begin
      field_id_q   <= lane_id[field_lane];
      field_data_q <= lane_field[field_lane];
    end

    for (genvar lane = 0; lane < 2; lane++) begin : g_field
      qd_ram_1r1w #(
          .DEPTH(C_IDS),
          .WIDTH(FIELD_W)
      ) u_field (
          .clk  (clk),
          .wen  (field_wen_q),
          .waddr(field_id_q),
          .wdata(field_data_q),
          .ren  (done_valid_q[lane]),
          .raddr(done_id[lane]),
          .rdata(field_rdata[bank][lane])
      );
    end
  end

  // Pick two free tickets a cycle ahead, leaving out the two offered now whether or not they
  // are taken, so the choice never waits for the lookup picks. A taken ticket leaves the free
  // vector a cycle later, because the take arrives late with the tag cache's ready.
  always_comb begin
    tick_taken = '0;
    tick_returned = '0;
    tick_offered = '0;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (tick_take_q[lane]) begin
        tick_taken[tick_prev_q[lane]] = 1'b1;
      end
      if (done_valid_q[lane]) begin
        tick_returned[done_q[lane].ticket] = 1'b1;
      end
      if (tick_ok_q) begin
        tick_offered[tick_cand_q[lane]] = 1'b1;
      end
    end
  end

  assign tick_left = tick_free_q & ~tick_offered & ~tick_taken;
  assign {tick_found_d[0], tick_cand_d[0]} = ticket_lowest(tick_left);
  assign {tick_found_d[1], tick_cand_d[1]} = ticket_highest(tick_left);

  // Find the entry and identifier of each acceptance and result from its ticket
  always_comb begin
    answer_set = '0;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      logic [TICKET_W-1:0] acc_ticket;
      logic [TICKET_W-1:0] done_ticket;
      acc_ticket = acc_q[lane];
      done_ticket = done_q[lane].ticket;
      done_id[lane] = tick_id_q[done_ticket];
      done_entry[lane] = tick_entry_q[done_ticket];
      done_read[lane] = tick_read_q[done_ticket];
      if (acc_valid_q[lane] && tick_bound_q[acc_ticket] && tick_read_q[acc_ticket]) begin
        answer_set[tick_entry_q[acc_ticket]] = 1'b1;
      end
      if (done_valid_q[lane] && tick_bound_q[done_ticket] && done_read[lane]) begin
        answer_set[done_entry[lane]] = 1'b1;
      end
    end
  end

  // Compare the results with the fields kept by identifier. Both banks' fields are compared and the
  // entry's bank picks the outcome afterwards, because the bank bit reaches every field bit and, through
  // the outcome, the write flags of all 64 entries.
  for (genvar lane = 0; lane < 2; lane++) begin : g_done
    logic [1:0][GRANULES-1:0] bank_bad;
    logic [1:0][GRANULES-1:0] bank_diff;
    logic [1:0]               bank_err;
    logic [1:0]               bank_mism;
    logic [1:0][   RES_W-1:0] bank_res;

    // The record takes the selected bank's fields, and each bank's check only some of its own
    /* verilator lint_off UNUSEDSIGNAL */
    qd_trk_field_t            m;
    /* verilator lint_on UNUSEDSIGNAL */

    assign m = qd_trk_field_t'(field_rdata[result_bank_q[lane]][lane]);

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank_check
      /* verilator lint_off UNUSEDSIGNAL */
      qd_trk_field_t f;
      /* verilator lint_on UNUSEDSIGNAL */

      assign f = qd_trk_field_t'(field_rdata[bank][lane]);

      always_comb begin
        bank_bad[bank] = result_q[lane].uncorr & (f.fetch ? {GRANULES{1'b1}} : f.gmask);
        for (int unsigned g = 0; g < GRANULES; g++) begin
          bank_diff[bank][g] = f.gmask[g] && !result_q[lane].uncorr[g] &&
              (result_q[lane].atag[g*TAG_W+:TAG_W] != f.ptag);
        end
      end

      assign bank_err[bank] = bank_bad[bank] != '0;
      assign bank_mism[bank] = f.check && (bank_diff[bank] != '0) && !bank_err[bank];
      assign bank_res[bank] = bank_err[bank] ? RES_ERR : (bank_mism[bank] && f.sync) ? RES_MISM : RES_OK;
    end

    always_comb begin
      for (int unsigned g = 0; g < GRANULES; g++) begin
        done_atag[lane][g*TAG_W+:TAG_W] = result_q[lane].uncorr[g] ? '0 : result_q[lane].atag[g*TAG_W+:TAG_W];
      end
    end

    assign done_bad[lane] = bank_bad[result_bank_q[lane]];
    assign done_diff[lane] = bank_diff[result_bank_q[lane]];
    assign done_err[lane] = bank_err[result_bank_q[lane]];
    assign done_mism[lane] = bank_mism[result_bank_q[lane]];
    assign done_res[lane] = bank_res[result_bank_q[lane]];
    assign mismatch_event[lane] = result_valid_q[lane] && done_mism[lane];

    assign fault_valid[lane] = result_valid_q[lane] && (done_err[lane] || done_mism[lane]);
    assign fault[lane].laddr = m.laddr;
    assign fault[lane].gfail = done_err[lane] ? done_bad[lane] : done_diff[lane];
    assign fault[lane].id = result_id_q[lane];
    assign fault[lane].ptag = m.ptag;
    assign fault[lane].atag = done_atag[lane];
    assign fault[lane].opcode = m.opcode;
    assign fault[lane].tagop = m.tagop;
    assign fault[lane].sync = m.sync;
    assign fault[lane].uncorr = done_err[lane];

    assign trk_rd_done_valid[lane] = result_valid_q[lane] && result_read_q[lane];
    assign trk_rd_done_id[lane] = result_id_q[lane];
    assign trk_rd_done_res[lane] = done_res[lane];
    assign trk_rd_done_atag[lane] = (m.fetch && !done_err[lane]) ? done_atag[lane] : '0;
  end

  // Ticket and result control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q   <= '0;
      acc_valid_q    <= '0;
      result_valid_q <= '0;
      result_write_q <= '0;
      tick_free_q    <= '1;
      tick_cand_q    <= '0;
      tick_ok_q      <= 1'b0;
      tick_take_q    <= '0;
      tick_bound_q   <= '0;
      fault_valid_q  <= '0;
    end else begin
      done_valid_q <= tc_tx_done_valid;
      acc_valid_q <= tc_tx_acc_valid;
      result_valid_q <= done_valid_q;

      // Decode the entry of a write's result a stage early
      for (int unsigned lane = 0; lane < 2; lane++) begin
        result_write_q[lane] <= '0;
        if (done_valid_q[lane] && !done_read[lane]) begin
          result_write_q[lane][done_entry[lane]] <= 1'b1;
        end
      end
      tick_free_q <= (tick_free_q & ~tick_taken) | tick_returned;
      tick_cand_q <= tick_cand_d;
      tick_take_q <= tick_take;
      tick_ok_q <= active && (&tick_found_d) && (tick_cand_d[0] != tick_cand_d[1]);
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (acc_valid_q[lane] && tick_read_q[acc_q[lane]]) begin
          tick_bound_q[acc_q[lane]] <= 1'b0;
        end
        if (done_valid_q[lane]) begin
          tick_bound_q[done_q[lane].ticket] <= 1'b0;
        end
      end
      // Fill a ticket's row from the pick register a cycle after the take, which keeps the tag
      // cache's ready and the tracker search off the table. The lookup leaves a cycle later still.
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (tick_take_q[bank]) begin
          tick_bound_q[tick_prev_q[bank]] <= 1'b1;
        end
      end
      fault_valid_q <= {&fault_valid, |fault_valid};
    end
  end

  // Ticket and result payload
  always_ff @(posedge clk) begin
    done_q <= tc_tx_done;
    acc_q <= tc_tx_acc;
    result_q <= done_q;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      result_bank_q[lane] <= done_entry[lane][0];
    end
    result_id_q <= done_id;
    result_read_q <= done_read;
    tick_prev_q <= tick_cand_q;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      if (tick_take_q[bank]) begin
        tick_id_q[tick_prev_q[bank]]    <= pick_id[bank];
        tick_entry_q[tick_prev_q[bank]] <= pick_entry[bank];
        tick_read_q[tick_prev_q[bank]]  <= pick_read[bank];
      end
    end
    fault_q[0] <= fault_valid[0] ? fault[0] : fault[1];
    fault_q[1] <= fault[1];
  end

  assign tx_flt_fault_valid = fault_valid_q;
  assign tx_flt_fault = fault_q;

endmodule
