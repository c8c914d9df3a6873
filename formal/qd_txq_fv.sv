// Formal harness for qd_txq

module qd_txq_fv #(
    parameter  int unsigned WIDTH   = 2,
    parameter  int unsigned FIT_W   = 1,
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned PATCH_W = 1,
    parameter  bit          LATE_CHECK = 1'b1,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    flush,
    input logic [1:0]              in_valid,
    input logic [1:0][  WIDTH-1:0] in_data,
    input logic [1:0][  FIT_W-1:0] in_fit,
    input logic [1:0]              in_refuse,
    input logic [1:0]              in_check,
    input logic [1:0]              late_refuse,
    input logic [1:0]              late_pass,
    input logic [1:0]              late_patch_valid,
    input logic [1:0][PATCH_W-1:0] late_patch,
    input logic [1:0]              out_pop
);

  localparam int unsigned INDEX_W = COUNT_W + 1;
  localparam logic [WIDTH-1:0] PATCH_MASK = WIDTH'((1 << PATCH_W) - 1);

  logic                          in_ready;
  logic [        3:0]            out_valid;
  logic [        3:0][FIT_W-1:0] out_fit;
  logic [        1:0][WIDTH-1:0] out_data;
  logic [COUNT_W-1:0]            count;

  logic [        1:0]            push;
  logic [        1:0]            pop_live;
  logic [        1:0]            popped;
  logic [        1:0]            head_valid;
  logic                          drop;
  logic [INDEX_W-1:0]            leave_total;
  logic [INDEX_W-1:0]            place;
  logic [        1:0]            push_watch;
  logic [        1:0]            pop_watch;
  logic                          drop_watch;
  logic                          refused_now;
  logic [  WIDTH-1:0]            data_now;
  logic [  WIDTH-1:0]            push_data;

  logic                          started_q = 1'b0;
  logic                          flush_late_q;
  logic [        1:0]            push_q;
  logic [        1:0]            head_valid_q;
  logic [INDEX_W-1:0]            pushed_q;
  logic [INDEX_W-1:0]            left_q;
  logic [INDEX_W-1:0]            watch_q;
  logic                          held_q;
  logic                          fresh_q;
  logic                          lane_q;
  logic                          refused_q;
  logic                          checked_q;
  logic [  WIDTH-1:0]            data_q;
  logic [  FIT_W-1:0]            fit_q;

  qd_txq #(
      .WIDTH   (WIDTH),
      .FIT_W   (FIT_W),
      .DEPTH   (DEPTH),
      .IN_LANES(2),
      .PATCH_W   (PATCH_W),
      .LATE_CHECK(LATE_CHECK)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .in_valid        (in_valid),
      .in_ready        (in_ready),
      .in_data         (in_data),
      .in_fit          (in_fit),
      .in_refuse       (in_refuse),
      .in_check        (in_check),
      .late_refuse     (late_refuse),
      .late_pass       (late_pass),
      .late_patch_valid(late_patch_valid),
      .late_patch      (late_patch),
      .out_valid       (out_valid),
      .out_fit         (out_fit),
      .out_data        (out_data),
      .out_pop         (out_pop),
      .count           (count)
  );

  // Start in reset
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Take the lanes' pushes
  assign push[0] = in_valid[0] && in_ready;
  assign push[1] = in_valid[1] && push[0];

  // Find the heads behind the pop. A pop that follows a flush takes nothing.
  assign pop_live = flush_late_q ? 2'b00 : out_pop;
  assign popped = 2'(pop_live[0]) + 2'(pop_live[1]);
  assign head_valid = {out_valid[popped+2'd1], out_valid[popped]};

  // Keep the rules of the packer and the source. The packer pops only heads that it saw shown in the cycle before,
  // and the source refuses or patches late only what it pushed in the cycle before. The checks and the pass flags
  // are free, but for a queue without late checks, whose source sets no check.
  always_comb begin
    if (rst_n) begin
      assume (LATE_CHECK || in_check == '0);
      assume (!in_valid[1] || in_valid[0]);
      assume (!out_pop[1] || out_pop[0]);
      assume ((out_pop & ~head_valid_q) == '0);
      assume ((late_refuse & ~push_q) == '0);
      assume ((late_patch_valid & ~push_q) == '0);
    end
  end

  // Count a held entry behind the pop that is not shown as refused, so it leaves with the pop
  assign drop = INDEX_W'(count) > INDEX_W'(popped) && !out_valid[popped];
  assign leave_total = INDEX_W'(popped) + INDEX_W'(drop);

  // Pick the watched push number at random. It has no initial value and keeps it, so the proof covers every choice.
  always_ff @(posedge clk) watch_q <= watch_q;

  // Follow the watched entry, with this cycle's late refusal and patch applied
  assign place = watch_q - left_q;
  assign push_watch[0] = push[0] && pushed_q == watch_q;
  assign push_watch[1] = push[1] && pushed_q + INDEX_W'(1) == watch_q;
  assign pop_watch[0] = pop_live[0] && left_q == watch_q;
  assign pop_watch[1] = pop_live[1] && left_q + INDEX_W'(1) == watch_q;
  assign drop_watch = drop && left_q + INDEX_W'(popped) == watch_q;
  assign push_data = push_watch[1] ? in_data[1] : in_data[0];

  always_comb begin
    refused_now = refused_q;
    data_now = data_q;
    if (fresh_q && (late_refuse[lane_q] || (checked_q && !late_pass[lane_q]))) begin
      refused_now = 1'b1;
    end
    if (fresh_q && late_patch_valid[lane_q]) begin
      data_now = (data_q & ~PATCH_MASK) | (WIDTH'(late_patch[lane_q]) & PATCH_MASK);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_late_q <= 1'b0;
      push_q       <= '0;
      head_valid_q <= '0;
      pushed_q     <= '0;
      left_q       <= '0;
      held_q       <= 1'b0;
      fresh_q      <= 1'b0;
    end else if (flush) begin
      flush_late_q <= 1'b1;
      push_q       <= push;
      head_valid_q <= head_valid;
      pushed_q     <= '0;
      left_q       <= '0;
      held_q       <= 1'b0;
      fresh_q      <= 1'b0;
    end else begin
      flush_late_q <= 1'b0;
      push_q       <= push;
      head_valid_q <= head_valid;
      pushed_q     <= pushed_q + INDEX_W'(push[0]) + INDEX_W'(push[1]);
      left_q       <= left_q + leave_total;
      fresh_q      <= push_watch != '0;
      if (push_watch != '0) begin
        held_q <= 1'b1;
      end else if (pop_watch != '0 || drop_watch) begin
        held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_watch != '0) begin
      lane_q    <= push_watch[1];
      refused_q <= push_watch[1] ? in_refuse[1] : in_refuse[0];
      checked_q <= push_watch[1] ? in_check[1] : in_check[0];
      data_q    <= push_data;
      fit_q     <= push_watch[1] ? in_fit[1] : in_fit[0];
    end else begin
      refused_q <= refused_now;
      data_q    <= data_now;
    end
  end

  // Occupancy matches pushes less leaves, and no view shows a place that is not held
  always_comb begin
    if (rst_n) begin
      assert (INDEX_W'(count) == pushed_q - left_q);
      assert (count <= COUNT_W'(DEPTH));
      for (int unsigned view = 0; view < 4; view++) begin
        if (32'(count) <= view) assert (!out_valid[view]);
      end
    end
  end

  // The watched entry is shown in its place exactly when it is not refused, with its fit, and its payload is
  // right at the heads from the cycle after its push
  always_comb begin
    if (rst_n && held_q) begin
      assert (place < INDEX_W'(count));
      for (int unsigned view = 0; view < 4; view++) begin
        if (place == INDEX_W'(view)) begin
          assert (out_valid[view] == !refused_now);
          if (!refused_now) assert (out_fit[view] == fit_q);
          if (view < 2 && !refused_now && !fresh_q) assert (out_data[view] == data_now);
        end
      end
    end
  end

  // A popped watched entry was shown and its payload is at its lane, and a dropped one was refused
  always_comb begin
    if (rst_n) begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (pop_watch[lane]) begin
          assert (held_q && !fresh_q && !refused_now);
          assert (out_data[lane] == data_now);
        end
      end
      if (drop_watch) assert (held_q && refused_now);
    end
  end

endmodule
