// Proof harness for lhn_fifo: order and occupancy against a reference queue.
module lhn_fifo_fv #(
    parameter int unsigned WIDTH = 3,
    parameter int unsigned DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic               push_ready;
  logic               pop_valid;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  lhn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // REFERENCE QUEUE
  logic [WIDTH-1:0] model[DEPTH];
  logic [COUNT_W-1:0] model_count;
  logic push;
  logic pop;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      model_count <= model_count + COUNT_W'(push) - COUNT_W'(pop);
      for (int i = 0; i < int'(DEPTH); i++) begin
        if (pop) model[i] <= (i + 1 < int'(DEPTH)) ? model[i+1] : model[i];
      end
      if (push) model[pop?model_count-1'b1 : model_count] <= push_data;
    end
  end

  // PROPERTIES
  always_comb begin
    if (started && rst_n) begin
      a_count : assert (count == model_count);
      a_count_range : assert (count <= COUNT_W'(DEPTH));
      a_full : assert (push_ready == (count != COUNT_W'(DEPTH)));
      a_empty : assert (pop_valid == (count != '0));
      if (pop_valid) a_order : assert (pop_data == model[0]);
    end
  end

endmodule
