// Assertions for lhn_fifo, bound to every instance.
module lhn_fifo_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count
);

  logic push;
  logic pop;
  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // OCCUPANCY
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) (count == COUNT_W'(DEPTH)) |-> !push_ready);
  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !pop_valid);
  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push_valid, pop_ready}));

  // ORDER
  logic [WIDTH-1:0] expected[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop) begin
        a_pop_order :
        assert (expected.size() != 0 && pop_data === expected[0])
        else $error("lhn_fifo_chk: popped %h, expected %h", pop_data, expected[0]);
        if (expected.size() != 0) void'(expected.pop_front());
      end
      if (push) expected.push_back(push_data);
    end
  end

  logic             expected_any;
  logic [WIDTH-1:0] expected_head;

  always_comb begin
    expected_any  = expected.size() != 0;
    expected_head = expected_any ? expected[0] : '0;
  end

  a_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> expected_any && pop_data == expected_head);

endmodule
