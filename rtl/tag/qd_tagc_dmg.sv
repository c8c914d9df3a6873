// Damaged-word table of one bank

module qd_tagc_dmg
  import qd_tag_pkg::*;
  import qd_tagc_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(TC_DMG_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Damaged nibbles of the tag line of t4, which the table compares while it is in t3
    input  logic                     view_load_t3,
    input  logic [  TLINE_NUM_W-1:0] view_tline_t3,
    output logic [TLINE_NIBBLES-1:0] view_nibbles_t4,

    // Update of the operation in t4, written at the end of t5
    input logic                     update_t4,
    input logic [  TLINE_NUM_W-1:0] clear_tline_t4,
    input logic [TLINE_NIBBLES-1:0] clear_nibbles_t4,
    input logic [  TLINE_NUM_W-1:0] insert_tline_t4,
    input logic [TLINE_NIBBLES-1:0] insert_nibbles_t4,

    // Words of the update in t5 that found no free entry
    output logic not_held_t5,

    output logic [COUNT_W-1:0] count
);

  localparam int unsigned ENTRIES = TC_DMG_ENTRIES;

  typedef struct packed {
    logic                    valid;
    logic [TLINE_NUM_W-1:0]  tline;
    logic [ WORD_SEL_W-1:0]  word;
    logic [WORD_NIBBLES-1:0] nibbles;
  } entry_t;

  entry_t [ENTRIES-1:0] data_q;
  entry_t [ENTRIES-1:0] entry_q;
  logic   [ENTRIES-1:0] valid_q;
  logic   [COUNT_W-1:0] count_q;

  // Keep the valid bits in reset flops of their own
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_q[e]       = data_q[e];
      entry_q[e].valid = valid_q[e];
    end
  end

  // Register the update
  logic                     update_t5;
  logic [TLINE_NIBBLES-1:0] clear_nibbles_t5;
  logic [  TLINE_NUM_W-1:0] insert_tline_t5;
  logic [TLINE_NIBBLES-1:0] insert_nibbles_t5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_t5 <= 1'b0;
    end else begin
      update_t5 <= update_t4;
    end
  end

  // Plan the update a cycle ahead, against the entries as the update of this cycle leaves them: which
  // entries hold its tag lines, which of its words are new and which entry is the lowest free one. The
  // lowest new word of an update takes that entry. Only one new word is taken an update, which keeps the
  // choice to a priority encoder, and any other new word of the update is not held.
  entry_t [ENTRIES-1:0] entry_d;
  logic   [ENTRIES-1:0] clear_match_d;
  logic   [ENTRIES-1:0] insert_match_d;
  logic   [ENTRIES-1:0] free_first_d;
  logic   [  WORDS-1:0] word_new_d;

  always_comb begin
    logic below;

    for (int e = 0; e < ENTRIES; e++) begin
      clear_match_d[e]  = entry_d[e].valid && entry_d[e].tline == clear_tline_t4;
      insert_match_d[e] = entry_d[e].valid && entry_d[e].tline == insert_tline_t4;
    end

    for (int k = 0; k < WORDS; k++) begin
      word_new_d[k] = insert_nibbles_t4[k*WORD_NIBBLES+:WORD_NIBBLES] != '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (insert_match_d[e] && entry_d[e].word == WORD_SEL_W'(k)) word_new_d[k] = 1'b0;
      end
    end

    below = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      free_first_d[e] = !entry_d[e].valid && !below;
      below           = below || !entry_d[e].valid;
    end
  end

  logic [ENTRIES-1:0] clear_match_t5;
  logic [ENTRIES-1:0] insert_match_t5;
  logic [ENTRIES-1:0] free_first_t5;
  logic [  WORDS-1:0] word_new_t5;

  // Load the plan in every cycle, without the update's enable. Its enable and the new words come late from
  // the double-error flags of t4, so only the new words are registered from them, and their priority is
  // taken in t5. The entry selects need no update gate either: in a cycle without an update the nibbles to
  // clear and to insert are zero, and the entries pass unchanged.
  always_ff @(posedge clk) begin
    clear_nibbles_t5  <= clear_nibbles_t4;
    insert_tline_t5   <= insert_tline_t4;
    insert_nibbles_t5 <= insert_nibbles_t4;
    clear_match_t5    <= clear_match_d;
    insert_match_t5   <= insert_match_d;
    free_first_t5     <= free_first_d;
    word_new_t5       <= word_new_d;
  end

  // Take the lowest new word, and hold it when a free entry was planned
  logic [WORDS-1:0] word_first_t5;
  logic [WORDS-1:0] word_held_t5;

  always_comb begin
    logic below;

    below = 1'b0;
    for (int k = 0; k < WORDS; k++) begin
      word_first_t5[k] = word_new_t5[k] && !below;
      below            = below || word_new_t5[k];
    end

    word_held_t5 = ~word_new_t5 | (free_first_t5 != '0 ? word_first_t5 : '0);
  end

  // Clear stored nibbles, then add new damage to the entry of its word or to the planned free entry. A
  // select of update_t5 here drove every entry field and missed the clock.
  always_comb begin
    logic [ENTRIES-1:0] taken;

    entry_d = entry_q;
    taken   = '0;

    for (int e = 0; e < ENTRIES; e++) begin
      if (clear_match_t5[e]) begin
        entry_d[e].nibbles = entry_q[e].nibbles & ~clear_nibbles_t5[entry_q[e].word*WORD_NIBBLES+:WORD_NIBBLES];
      end
      if (insert_match_t5[e]) begin
        entry_d[e].nibbles = entry_d[e].nibbles | insert_nibbles_t5[entry_q[e].word*WORD_NIBBLES+:WORD_NIBBLES];
      end
      if (free_first_t5[e] && word_new_t5 != '0) begin
        taken[e]           = 1'b1;
        entry_d[e].tline   = insert_tline_t5;
        entry_d[e].word    = '0;
        entry_d[e].nibbles = '0;
        for (int k = 0; k < WORDS; k++) begin
          if (word_first_t5[k]) begin
            entry_d[e].word    = WORD_SEL_W'(k);
            entry_d[e].nibbles = insert_nibbles_t5[k*WORD_NIBBLES+:WORD_NIBBLES];
          end
        end
      end
    end

    for (int e = 0; e < ENTRIES; e++) begin
      entry_d[e].valid = entry_d[e].nibbles != '0 && (entry_q[e].valid || taken[e]);
    end
  end

  assign not_held_t5 = update_t5 && word_held_t5 != '1;

  // Count the entries in use a cycle late, as a status
  logic [COUNT_W-1:0] count_d;

  always_comb begin
    count_d = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      count_d = count_d + COUNT_W'(valid_q[e]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      count_q <= '0;
    end else begin
      if (update_t5) begin
        for (int e = 0; e < ENTRIES; e++) begin
          valid_q[e] <= entry_d[e].valid;
        end
      end
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk) begin
    if (update_t5) begin
      data_q <= entry_d;
    end
  end

  assign count = count_q;

  // Compare the tag line of t3 with the entries as the update of this cycle leaves them, and with the lines
  // of the update that t4 sends, so that t4 reads the entries without a compare of its own
  logic [ENTRIES-1:0] match_t4;
  logic               clear_same_t4;
  logic               insert_same_t4;

  always_ff @(posedge clk) begin
    if (view_load_t3) begin
      for (int e = 0; e < ENTRIES; e++) begin
        match_t4[e] <= entry_d[e].valid && entry_d[e].tline == view_tline_t3;
      end
      clear_same_t4  <= clear_tline_t4 == view_tline_t3;
      insert_same_t4 <= insert_tline_t4 == view_tline_t3;
    end
  end

  // Read the entries of the tag line, with the update of t5 applied, since it is written as t4 reads
  logic [TLINE_NIBBLES-1:0] held_nibbles;
  logic [TLINE_NIBBLES-1:0] added_nibbles;

  always_comb begin
    held_nibbles  = '0;
    added_nibbles = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (match_t4[e]) begin
        held_nibbles[entry_q[e].word*WORD_NIBBLES+:WORD_NIBBLES] = entry_q[e].nibbles;
      end
    end
    if (clear_same_t4) begin
      held_nibbles = held_nibbles & ~clear_nibbles_t5;
    end
    for (int k = 0; k < WORDS; k++) begin
      added_nibbles[k*WORD_NIBBLES+:WORD_NIBBLES] =
          word_held_t5[k] ? insert_nibbles_t5[k*WORD_NIBBLES+:WORD_NIBBLES] : '0;
    end
    if (insert_same_t4) begin
      held_nibbles = held_nibbles | added_nibbles;
    end
  end

  assign view_nibbles_t4 = held_nibbles;

endmodule
