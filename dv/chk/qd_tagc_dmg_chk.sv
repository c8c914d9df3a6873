// Checker for the damaged-word table

module qd_tagc_dmg_chk
  import qd_pkg::*;
  import qd_tag_pkg::*;
  import qd_tagc_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(TC_DMG_ENTRIES + 1),
    localparam int unsigned ENTRY_W = 1 + TLINE_NUM_W + WORD_SEL_W + WORD_NIBBLES
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [TC_DMG_ENTRIES-1:0]              valid_q,
    input logic [TC_DMG_ENTRIES-1:0][ENTRY_W-1:0] data_q,
    input logic [       COUNT_W-1:0]              count
);

  // Same layout as the table's entries
  typedef struct packed {
    logic                    valid;
    logic [TLINE_NUM_W-1:0]  tline;
    logic [ WORD_SEL_W-1:0]  word;
    logic [WORD_NIBBLES-1:0] nibbles;
  } held_t;

  held_t [TC_DMG_ENTRIES-1:0] held;

  assign held = data_q;

  // A held word has damaged granules and one entry of its own, and the count follows the entries a cycle late
  for (genvar e = 0; e < TC_DMG_ENTRIES; e++) begin : g_entry
    dmg_nonzero_a :
    assert property (@(posedge clk) disable iff (!rst_n) valid_q[e] |-> held[e].nibbles != '0);

    for (genvar f = e + 1; f < TC_DMG_ENTRIES; f++) begin : g_other
      dmg_unique_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid_q[e] && valid_q[f] |-> held[e].tline != held[f].tline ||
          held[e].word != held[f].word);
    end
  end

  dmg_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == COUNT_W'($countones($past(valid_q))));

endmodule

bind qd_tagc_dmg qd_tagc_dmg_chk u_qd_tagc_dmg_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_q(valid_q),
    .data_q (data_q),
    .count  (count_q)
);
