// Two-lane receive queue behind RAM banks

module qd_rqueue #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          flush,
    input  logic [        1:0]            in_valid,
    input  logic [        1:0][WIDTH-1:0] in_data,
    input  logic                          in_commit,
    output logic [        1:0]            out_valid,
    output logic [        1:0][WIDTH-1:0] out_data,
    input  logic [        1:0]            out_pop,
    output logic [COUNT_W-1:0]            free,
    output logic                          overflow
);

  localparam int unsigned PTR_W = unsigned'($clog2(DEPTH));
  localparam int unsigned BANK_DEPTH = DEPTH / 2;
  localparam int unsigned BANK_ADDR_W = PTR_W - 1;
  localparam int unsigned STAGE = 6;
  localparam logic [COUNT_W-1:0] EMPTY_FREE = COUNT_W'(DEPTH);
  localparam logic [COUNT_W-1:0] COUNT_ONE = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] COUNT_TWO = COUNT_W'(2);
  localparam int unsigned STEPS = 5;

  // Check the parameters
  if (DEPTH < 8 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("qd_rqueue needs a power-of-two DEPTH of at least 8");
  end

  // Next state for one commit and pop count. The stage and its reads in flight are counted as thermometer codes,
  // so that no plan needs an adder and synthesis has none to share behind the pop.
  typedef struct packed {
    logic [STAGE-1:0] stage_valid;
    logic [STAGE-1:0] stage_spec;
    logic [STAGE-1:0] busy;
    logic [STEPS-1:0] free_step;
    logic [STAGE-1:0] load;
    logic [STAGE-1:0] take_next;
    logic [STAGE-1:0] take_after_next;
    logic [STAGE-1:0] take_first;
    logic [STAGE-1:0] take_second;
  } plan_t;

  // Placement of this cycle's writes for one commit outcome
  typedef struct packed {
    logic [1:0]       accept;
    logic [1:0]       bypass_count;
    logic [1:0]       write_count;
    logic [PTR_W-1:0] base;
    logic [PTR_W-1:0] base_next;
  } place_t;

  logic [1:0] room_by_commit;
  logic [1:0] room_two_by_commit;
  place_t [1:0] place_by_commit;
  logic [1:0][STAGE-1:0] held_by_commit;
  logic [1:0][STAGE-1:0] busy_by_commit;
  place_t place;
  logic commit;
  logic [1:0] push_count;
  logic [1:0][1:0] read_plan_by_commit;
  logic [1:0] read_plan;
  plan_t [1:0][2:0] plan_by_case;
  plan_t plan;
  logic [1:0] read_count;
  logic [1:0][WIDTH-1:0] arrive_data;
  logic [1:0][WIDTH-1:0] write_data;
  logic [1:0][WIDTH-1:0] bank_rdata;
  logic [STEPS-1:0] ram_step;
  logic [STEPS-1:0][COUNT_W-1:0] ram_count_step;
  logic [STEPS-1:0][COUNT_W-1:0] free_count_step;
  logic [COUNT_W-1:0] ram_count_d;
  logic [COUNT_W-1:0] free_d;
  logic [COUNT_W-1:0] free_spec;
  logic [1:0][PTR_W-1:0] rd_step;
  logic [1:0][PTR_W-1:0] rd_next_step;
  logic [2:0][PTR_W-1:0] head_by_count;
  logic [2:0][BANK_ADDR_W-1:0] after_head_by_count;
  logic [2:0][1:0][BANK_ADDR_W-1:0] raddr_by_count;
  logic [1:0][BANK_ADDR_W-1:0] raddr_next;
  logic ram_ahead;

  logic [STAGE-1:0] stage_valid_q;
  logic [STAGE-1:0] stage_spec_q;
  logic [STAGE-1:0] busy_q;
  logic [STAGE-1:0][WIDTH-1:0] stage_q;
  logic [1:0] flight_count_q;
  logic flight_bank_q;
  logic [PTR_W-1:0] wr_q;
  logic [PTR_W-1:0] wr_next_q;
  logic [PTR_W-1:0] wr_spec_q;
  logic [PTR_W-1:0] wr_spec_next_q;
  logic [1:0] spec_count_q;
  logic [1:0] spec_ram_q;
  logic spec_drop_q;
  logic [PTR_W-1:0] rd_q;
  logic [PTR_W-1:0] rd_next_q;
  logic [COUNT_W-1:0] ram_count_q;
  logic [COUNT_W-1:0] free_q;
  logic overflow_q;

  // Extend a thermometer code by zero, one or two entries
  function automatic logic [STAGE-1:0] grow(logic [STAGE-1:0] code, logic [1:0] count);
    case (count)
      2'd1: grow = {code[STAGE-2:0], 1'b1};
      2'd2: grow = {code[STAGE-3:0], 2'b11};
      default: grow = code;
    endcase
  endfunction

  // Mark the step of a count that gains up and loses down, as a table rather than a sum, so that synthesis
  // does not share one adder among the cases behind the pop
  function automatic logic [STEPS-1:0] step_hot(logic [1:0] up, logic [1:0] down);
    case ({
      up, down
    })
      4'b00_10, 4'b01_11: step_hot = 5'b00001;
      4'b00_01, 4'b01_10, 4'b10_11: step_hot = 5'b00010;
      4'b00_00, 4'b01_01, 4'b10_10, 4'b11_11: step_hot = 5'b00100;
      4'b01_00, 4'b10_01, 4'b11_10: step_hot = 5'b01000;
      4'b10_00, 4'b11_01: step_hot = 5'b10000;
      default: step_hot = '0;
    endcase
  endfunction

  // The commit only counts when the queue is not flushed in the same cycle
  assign commit = in_commit && !flush;

  // Count the rows free for this cycle's writes. A committed pair keeps its rows, and one that is not committed
  // gives them back.
  assign free_spec = free_q - COUNT_W'(spec_count_q);
  assign room_by_commit[0] = (free_q != '0);
  assign room_two_by_commit[0] = (free_q > COUNT_ONE);
  assign room_by_commit[1] = (free_q > COUNT_W'(spec_count_q));
  assign room_two_by_commit[1] = (free_q > COUNT_W'(spec_count_q) + COUNT_ONE);

  // Place this cycle's writes behind the committed entries, and behind last cycle's pair when it commits.
  // A write goes into the stage only when nothing older sits in the RAM or is on its way from it.
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      logic ram_clear;

      place_by_commit[k].accept[0] = in_valid[0] && !flush && room_by_commit[k];
      place_by_commit[k].accept[1] = in_valid[1] && place_by_commit[k].accept[0] &&
          room_two_by_commit[k];

      held_by_commit[k] = (k == 1) ? (stage_valid_q | stage_spec_q) : stage_valid_q;
      busy_by_commit[k] = (k == 1) ? (busy_q | stage_spec_q) : busy_q;
      place_by_commit[k].base = (k == 1) ? wr_spec_q : wr_q;
      place_by_commit[k].base_next = (k == 1) ? wr_spec_next_q : wr_next_q;

      ram_clear = (ram_count_q == '0) && (flight_count_q == '0) && !(k == 1 && spec_ram_q != '0);
      place_by_commit[k].bypass_count = '0;
      if (ram_clear) begin
        if (place_by_commit[k].accept[1] && !held_by_commit[k][STAGE-2]) begin
          place_by_commit[k].bypass_count = 2'd2;
        end else if (place_by_commit[k].accept[0] && !held_by_commit[k][STAGE-1]) begin
          place_by_commit[k].bypass_count = 2'd1;
        end
      end
      place_by_commit[k].write_count = {1'b0, place_by_commit[k].accept[0]} +
          {1'b0, place_by_commit[k].accept[1]} - place_by_commit[k].bypass_count;
    end
  end

  assign place = commit ? place_by_commit[1] : place_by_commit[0];
  assign push_count = {1'b0, place.accept[0]} + {1'b0, place.accept[1]};

  // Read the RAM into the room that the stage has before this cycle's pops, so that no RAM pin, count or
  // pointer waits for the pop. The stage holds six entries for this reason, since four would not sustain two
  // pops a cycle. Rows written in the last cycle count once they commit, so an entry that goes through the RAM
  // is read in the cycle of its commit at the earliest.
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      logic [COUNT_W-1:0] ready;

      ready = (k == 1) ? ram_count_q + COUNT_W'(spec_ram_q) : ram_count_q;
      read_plan_by_commit[k] = 2'd0;
      if (ready >= COUNT_TWO && !busy_by_commit[k][STAGE-2]) begin
        read_plan_by_commit[k] = 2'd2;
      end else if (ready != '0 && !busy_by_commit[k][STAGE-1]) begin
        read_plan_by_commit[k] = 2'd1;
      end
    end
  end

  assign read_plan  = commit ? read_plan_by_commit[1] : read_plan_by_commit[0];
  assign read_count = flush ? '0 : read_plan;

  // Prepare the RAM count and the free count for every change from -2 to +2, so that no adder follows the pop.
  // Step s is a change of s - 2.
  for (genvar step = 0; step < STEPS; step++) begin : g_step
    assign ram_count_step[step]  = ram_count_q + COUNT_W'(step) - COUNT_W'(2);
    assign free_count_step[step] = free_q + COUNT_W'(step) - COUNT_W'(2);
  end

  // Prepare the read pointers for one and two reads
  for (genvar step = 0; step < 2; step++) begin : g_read_step
    assign rd_step[step] = rd_q + PTR_W'(step + 1);
    assign rd_next_step[step] = rd_next_q + PTR_W'(step + 1);
  end

  // Plan the output stage for each commit and pop count. The stage shifts out the pops and appends the RAM's
  // arrivals as valid entries or this cycle's writes as entries that wait for their commit.
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      for (int unsigned p = 0; p < 3; p++) begin
        logic [STAGE-1:0] kept;
        logic [STAGE-1:0] first_free;
        logic [STAGE-1:0] second_free;
        logic [1:0] arrive_count;

        kept = held_by_commit[k] >> p;
        first_free = ~kept & {kept[STAGE-2:0], 1'b1};
        second_free = ~{kept[STAGE-2:0], 1'b1} & {kept[STAGE-3:0], 2'b11};
        arrive_count = (flight_count_q != '0) ? flight_count_q : place_by_commit[k].bypass_count;

        plan_by_case[k][p].stage_valid = grow(kept, flight_count_q);
        plan_by_case[k][p].stage_spec = grow(kept, place_by_commit[k].bypass_count) & ~kept;
        plan_by_case[k][p].busy = grow(busy_by_commit[k] >> p, read_plan_by_commit[k]);
        plan_by_case[k][p].free_step = step_hot(2'(p), (k == 1) ? spec_count_q : 2'd0);

        // An arrival fills the entry right behind the kept ones, and a second one the entry after it
        plan_by_case[k][p].take_next = (p == 1) ? kept : '0;
        plan_by_case[k][p].take_after_next = (p == 2) ? kept : '0;
        plan_by_case[k][p].take_first = (arrive_count != '0) ? first_free : '0;
        plan_by_case[k][p].take_second = (arrive_count == 2'd2) ? second_free : '0;
        plan_by_case[k][p].load = plan_by_case[k][p].take_next |
            plan_by_case[k][p].take_after_next | plan_by_case[k][p].take_first |
            plan_by_case[k][p].take_second;
      end
    end
  end

  // Select the plan by the commit and the pops, which come late. Lane 1 is popped only with lane 0.
  always_comb begin
    plan = plan_by_case[commit][0];
    if (out_pop[1]) begin
      plan = plan_by_case[commit][2];
    end else if (out_pop[0]) begin
      plan = plan_by_case[commit][1];
    end
  end

  // Pick the counts by their steps
  assign ram_step = step_hot(commit ? spec_ram_q : 2'd0, read_plan);

  always_comb begin
    ram_count_d = '0;
    free_d = '0;
    for (int unsigned step = 0; step < STEPS; step++) begin
      ram_count_d = ram_count_d | ({COUNT_W{ram_step[step]}} & ram_count_step[step]);
      free_d = free_d | ({COUNT_W{plan.free_step[step]}} & free_count_step[step]);
    end
  end

  // Order the lanes written to the RAM, oldest first
  assign write_data[0] = (place.bypass_count == 2'd1) ? in_data[1] : in_data[0];
  assign write_data[1] = in_data[1];

  always_comb begin
    if (flight_count_q != '0) begin
      arrive_data[0] = bank_rdata[flight_bank_q];
      arrive_data[1] = bank_rdata[!flight_bank_q];
    end else begin
      arrive_data[0] = in_data[0];
      arrive_data[1] = in_data[1];
    end
  end

  // Prepare each bank's read address of the next cycle for every read count, so that the flush only selects on
  // its way to the RAMs' address copies
  assign head_by_count = {rd_step[1], rd_step[0], rd_q};
  assign after_head_by_count = {
    rd_next_step[1][PTR_W-1:1], rd_next_step[0][PTR_W-1:1], rd_next_q[PTR_W-1:1]
  };

  always_comb begin
    for (int unsigned k = 0; k < 3; k++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        raddr_by_count[k][b] = (head_by_count[k][0] == 1'(b)) ? head_by_count[k][PTR_W-1:1] :
            after_head_by_count[k];
      end
    end
  end

  always_comb begin
    raddr_next = raddr_by_count[0];
    if (flush) begin
      raddr_next = '0;
    end else if (read_plan == 2'd2) begin
      raddr_next = raddr_by_count[2];
    end else if (read_plan == 2'd1) begin
      raddr_next = raddr_by_count[1];
    end
  end

  // Let the RAMs read ahead whenever entries may sit in them in the next cycle
  assign ram_ahead = (ram_count_q != '0) || (spec_ram_q != '0) || (place.write_count != '0);

  // Interleave the banks by entry parity
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                   write_first;
    logic                   read_first;
    logic                   wen;
    logic                   ren;
    logic [BANK_ADDR_W-1:0] waddr;
    logic [BANK_ADDR_W-1:0] raddr;

    assign write_first = (place.base[0] == b[0]);
    assign read_first = (rd_q[0] == b[0]);
    assign wen = write_first ? (place.write_count != '0) : (place.write_count == 2'd2);
    assign ren = read_first ? (read_count != '0) : (read_count == 2'd2);
    assign waddr = write_first ? place.base[PTR_W-1:1] : place.base_next[PTR_W-1:1];
    assign raddr = read_first ? rd_q[PTR_W-1:1] : rd_next_q[PTR_W-1:1];

    qd_ram_1r1w_copy #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .wen       (wen),
        .waddr     (waddr),
        .wdata     (write_first ? write_data[0] : write_data[1]),
        .ren       (ren),
        .raddr     (raddr),
        .ren_next  (ram_ahead),
        .raddr_next(raddr_next[b]),
        .rdata     (bank_rdata[b])
    );
  end

  // Update the control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q  <= '0;
      stage_spec_q   <= '0;
      busy_q         <= '0;
      flight_count_q <= '0;
      flight_bank_q  <= 1'b0;
      wr_q           <= '0;
      wr_next_q      <= PTR_W'(1);
      wr_spec_q      <= '0;
      wr_spec_next_q <= PTR_W'(1);
      spec_count_q   <= '0;
      spec_ram_q     <= '0;
      spec_drop_q    <= 1'b0;
      rd_q           <= '0;
      rd_next_q      <= PTR_W'(1);
      ram_count_q    <= '0;
      free_q         <= EMPTY_FREE;
      overflow_q     <= 1'b0;
    end else if (flush) begin
      stage_valid_q  <= '0;
      stage_spec_q   <= '0;
      busy_q         <= '0;
      flight_count_q <= '0;
      flight_bank_q  <= 1'b0;
      wr_q           <= '0;
      wr_next_q      <= PTR_W'(1);
      wr_spec_q      <= '0;
      wr_spec_next_q <= PTR_W'(1);
      spec_count_q   <= '0;
      spec_ram_q     <= '0;
      spec_drop_q    <= 1'b0;
      rd_q           <= '0;
      rd_next_q      <= PTR_W'(1);
      ram_count_q    <= '0;
      free_q         <= EMPTY_FREE;
      overflow_q     <= 1'b0;
    end else begin
      stage_valid_q  <= plan.stage_valid;
      stage_spec_q   <= plan.stage_spec;
      busy_q         <= plan.busy;
      flight_count_q <= read_count;
      if (read_count != '0) begin
        flight_bank_q <= rd_q[0];
      end
      if (commit) begin
        wr_q      <= wr_spec_q;
        wr_next_q <= wr_spec_next_q;
      end
      wr_spec_q      <= place.base + PTR_W'(place.write_count);
      wr_spec_next_q <= place.base_next + PTR_W'(place.write_count);
      spec_count_q   <= push_count;
      spec_ram_q     <= place.write_count;
      spec_drop_q    <= (in_valid & ~place.accept) != '0;
      if (read_count != '0) begin
        rd_q      <= (read_count == 2'd2) ? rd_step[1] : rd_step[0];
        rd_next_q <= (read_count == 2'd2) ? rd_next_step[1] : rd_next_step[0];
      end
      ram_count_q <= ram_count_d;
      free_q      <= free_d;
      overflow_q  <= commit && spec_drop_q;
    end
  end

  // Shift the pops out of the output stage, then append the arrivals
  for (genvar i = 0; i < STAGE; i++) begin : g_stage
    logic [WIDTH-1:0] next_data;
    logic [WIDTH-1:0] after_next_data;

    if (i + 2 < int'(STAGE)) begin : g_two
      assign after_next_data = stage_q[i+2];
    end else begin : g_no_two
      assign after_next_data = '0;
    end
    if (i + 1 < int'(STAGE)) begin : g_one
      assign next_data = stage_q[i+1];
    end else begin : g_no_one
      assign next_data = '0;
    end

    always_ff @(posedge clk) begin
      if (plan.load[i]) begin
        stage_q[i] <= ({WIDTH{plan.take_next[i]}} & next_data) |
            ({WIDTH{plan.take_after_next[i]}} & after_next_data) |
            ({WIDTH{plan.take_first[i]}} & arrive_data[0]) | ({WIDTH{plan.take_second[i]}} & arrive_data[1]);
      end
    end
  end

  // Show written entries from the cycle of their commit
  assign out_valid = stage_valid_q[1:0] | (stage_spec_q[1:0] & {2{in_commit}});
  assign out_data[0] = stage_q[0];
  assign out_data[1] = stage_q[1];
  assign free = in_commit ? free_spec : free_q;
  assign overflow = overflow_q;

endmodule
