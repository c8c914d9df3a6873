// Damaged-word table of one bank

module qd_tagc_dmg
  import qd_pkg::*;
  import qd_tag_pkg::*;
  import qd_tagc_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(TC_DMG_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Damaged nibbles of the tag line in t4
    input  logic [  TLINE_NUM_W-1:0] view_tline_t4,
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
  logic [  TLINE_NUM_W-1:0] clear_tline_t5;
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

  always_ff @(posedge clk) begin
    if (update_t4) begin
      clear_tline_t5    <= clear_tline_t4;
      clear_nibbles_t5  <= clear_nibbles_t4;
      insert_tline_t5   <= insert_tline_t4;
      insert_nibbles_t5 <= insert_nibbles_t4;
    end
  end

  // Clear stored nibbles, then add new damage to the entry of its word or to a free entry
  entry_t [ENTRIES-1:0] entry_d;
  logic   [  WORDS-1:0] word_new;
  logic   [  WORDS-1:0] word_held;

  always_comb begin
    logic [ENTRIES-1:0] free;
    logic [ENTRIES-1:0] taken;
    int unsigned        free_rank;
    int unsigned        new_rank;

    entry_d  = entry_q;
    new_rank = 0;
    free     = '0;
    taken    = '0;
    word_new = '0;

    for (int e = 0; e < ENTRIES; e++) begin
      free[e] = !entry_q[e].valid;
      if (update_t5 && entry_q[e].valid && entry_q[e].tline == clear_tline_t5) begin
        entry_d[e].nibbles = entry_q[e].nibbles & ~clear_nibbles_t5[entry_q[e].word*WORD_NIBBLES+:WORD_NIBBLES];
      end
    end

    for (int k = 0; k < WORDS; k++) begin
      logic [WORD_NIBBLES-1:0] add;
      add         = insert_nibbles_t5[k*WORD_NIBBLES+:WORD_NIBBLES];
      word_new[k] = update_t5 && add != '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (update_t5 && entry_q[e].valid && entry_q[e].tline == insert_tline_t5 &&
            entry_q[e].word == WORD_SEL_W'(k)) begin
          entry_d[e].nibbles = entry_d[e].nibbles | add;
          word_new[k]        = 1'b0;
        end
      end
    end

    // The n-th new word takes the n-th free entry
    word_held = ~word_new;
    free_rank = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (free[e]) begin
        new_rank = 0;
        for (int k = 0; k < WORDS; k++) begin
          if (word_new[k]) begin
            if (new_rank == free_rank) begin
              entry_d[e].tline   = insert_tline_t5;
              entry_d[e].word    = WORD_SEL_W'(k);
              entry_d[e].nibbles = insert_nibbles_t5[k*WORD_NIBBLES+:WORD_NIBBLES];
              word_held[k]       = 1'b1;
              taken[e]           = 1'b1;
            end
            new_rank++;
          end
        end
        free_rank++;
      end
    end

    for (int e = 0; e < ENTRIES; e++) begin
      entry_d[e].valid = entry_d[e].nibbles != '0 && (entry_q[e].valid || taken[e]);
    end
  end

  assign not_held_t5 = word_held != '1;

  // Count the entries in use
  logic [COUNT_W-1:0] count_d;

  always_comb begin
    count_d = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      count_d = count_d + COUNT_W'(entry_d[e].valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      count_q <= '0;
    end else if (update_t5) begin
      for (int e = 0; e < ENTRIES; e++) begin
        valid_q[e] <= entry_d[e].valid;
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

  // Read the entries of the tag line, with the update of t5 applied, since it is written as t4 reads
  logic [TLINE_NIBBLES-1:0] held_nibbles;
  logic [TLINE_NIBBLES-1:0] added_nibbles;

  always_comb begin
    held_nibbles  = '0;
    added_nibbles = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_q[e].valid && entry_q[e].tline == view_tline_t4) begin
        held_nibbles[entry_q[e].word*WORD_NIBBLES+:WORD_NIBBLES] = entry_q[e].nibbles;
      end
    end
    if (update_t5 && clear_tline_t5 == view_tline_t4) begin
      held_nibbles = held_nibbles & ~clear_nibbles_t5;
    end
    for (int k = 0; k < WORDS; k++) begin
      added_nibbles[k*WORD_NIBBLES+:WORD_NIBBLES] =
          word_held[k] ? insert_nibbles_t5[k*WORD_NIBBLES+:WORD_NIBBLES] : '0;
    end
    if (update_t5 && insert_tline_t5 == view_tline_t4) begin
      held_nibbles = held_nibbles | added_nibbles;
    end
  end

  assign view_nibbles_t4 = held_nibbles;

endmodule
