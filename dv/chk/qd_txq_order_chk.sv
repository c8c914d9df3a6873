// Order checker for qd_txq

module qd_txq_order_chk #(
    parameter  int unsigned WIDTH        = 8,
    parameter  int unsigned FIT_W        = 2,
    parameter  int unsigned DEPTH        = 4,
    parameter  int unsigned PATCH_W      = 0,
    parameter  int unsigned CLEAR_W      = 0,
    localparam int unsigned COUNT_W      = unsigned'($clog2(DEPTH + 1)),
    localparam int unsigned PATCH_PORT_W = (PATCH_W > 0) ? PATCH_W : 1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 flush,
    input logic [        1:0]                   in_valid,
    input logic                                 in_ready,
    input logic [        1:0][       WIDTH-1:0] in_data,
    input logic [        1:0][       FIT_W-1:0] in_fit,
    input logic [        1:0]                   in_refuse,
    input logic [        1:0]                   in_check,
    input logic [        1:0]                   late_refuse,
    input logic [        1:0]                   late_pass,
    input logic [        1:0]                   late_patch_valid,
    input logic [        1:0][PATCH_PORT_W-1:0] late_patch,
    input logic [        3:0]                   out_valid,
    input logic [        3:0][       FIT_W-1:0] out_fit,
    input logic [        1:0][       WIDTH-1:0] out_data,
    input logic [        1:0]                   out_pop,
    input logic [COUNT_W-1:0]                   count
);

  localparam logic [WIDTH-1:0] PATCH_MASK = ~({WIDTH{1'b1}} << PATCH_W);
  localparam logic [WIDTH-1:0] CLEAR_MASK = ~({WIDTH{1'b1}} << CLEAR_W) << PATCH_W;

  typedef struct packed {
    logic [WIDTH-1:0] data;
    logic [FIT_W-1:0] fit;
    logic             refused;
    logic             checked;
    logic             fresh;
    logic             lane;
  } qd_txq_ent_t;

  logic        [1:0]            push;
  logic                         flush_late;
  int unsigned                  popped;
  int unsigned                  held;
  qd_txq_ent_t                  model      [$];
  qd_txq_ent_t                  now        [$];
  logic        [3:0]            shown;
  logic        [1:0]            fresh;
  logic        [1:0]            refused;
  logic        [3:0][FIT_W-1:0] fit;
  logic        [1:0][WIDTH-1:0] data;

  assign push[0] = in_valid[0] && in_ready;
  assign push[1] = in_valid[1] && push[0];

  // Apply this cycle's late refusals and patches to the entries pushed in the cycle before. An entry pushed with
  // its check set is refused when the pass flag of its lane is low.
  always_comb begin
    now = model;
    for (int unsigned place = 0; place < unsigned'(now.size()); place++) begin
      if (now[place].fresh) begin
        if (late_refuse[now[place].lane] || (now[place].checked && !late_pass[now[place].lane])) begin
          now[place].refused = 1'b1;
        end
        if (PATCH_W > 0 && late_patch_valid[now[place].lane]) begin
          now[place].data = (now[place].data & ~PATCH_MASK) | (WIDTH'(late_patch[now[place].lane]) & PATCH_MASK);
          // A set top bit of the patch clears the bits above it
          if (CLEAR_W > 0 && late_patch[now[place].lane][PATCH_PORT_W-1]) begin
            now[place].data = now[place].data & ~CLEAR_MASK;
          end
        end
      end
    end
    popped = flush_late ? 0 : 32'(out_pop[0]) + 32'(out_pop[1]);
    held = unsigned'(now.size());
    shown = '0;
    fresh = '0;
    refused = '0;
    fit = '0;
    data = '0;
    for (int unsigned view = 0; view < 4; view++) begin
      if (held > view) begin
        shown[view] = !now[view].refused;
        fit[view]   = now[view].fit;
        if (view < 2) begin
          fresh[view] = now[view].fresh;
          refused[view] = now[view].refused;
          data[view] = now[view].data;
        end
      end
    end
  end

  // Keep every accepted entry in order, lane 0 first. The pop and a refused entry at the head behind it leave.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      flush_late <= 1'b0;
    end else if (flush) begin
      model.delete();
      flush_late <= 1'b1;
    end else begin
      qd_txq_ent_t next  [$];
      int unsigned leave;

      flush_late <= 1'b0;
      next  = now;
      leave = popped;
      if (held > popped && now[popped].refused) begin
        leave++;
      end
      for (int unsigned n = 0; n < leave; n++) begin
        if (next.size() != 0) void'(next.pop_front());
      end
      for (int unsigned place = 0; place < unsigned'(next.size()); place++) begin
        next[place].fresh = 1'b0;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (push[lane]) begin
          next.push_back('{data: in_data[lane], fit: in_fit[lane], refused: in_refuse[lane],
                         checked: in_check[lane], fresh: 1'b1, lane: lane[0]});
        end
      end
      model <= next;
    end
  end

  // The views show the four oldest entries before the pop, refused ones hidden
  for (genvar view = 0; view < 4; view++) begin : g_view
    a_txq_shown :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid[view] == shown[view]);

    a_txq_fit :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid[view] |-> out_fit[view] == fit[view]);
  end

  // The payload of the two oldest entries is right from the cycle after they are first shown, which covers the
  // payload of every take
  for (genvar head = 0; head < 2; head++) begin : g_head
    a_txq_payload :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[head] && !fresh[head] |-> out_data[head] == data[head]);

    a_txq_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_pop[head] && !flush_late |-> held > head && !fresh[head] && out_data[head] == data[head]);

    a_txq_taken_shown :
    assert property (@(posedge clk) disable iff (!rst_n) out_pop[head] && !flush_late |-> !refused[head]);
  end

  a_txq_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == int'(held));

endmodule
