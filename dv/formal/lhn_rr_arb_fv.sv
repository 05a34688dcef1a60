// Proof harness for lhn_rr_arb: grant shape and a grant within N advances.
module lhn_rr_arb_fv #(
    parameter int unsigned N = 5
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned WAIT_W = $clog2(N + 1);

  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic             grant_valid;

  lhn_rr_arb #(
      .N(N)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid)
  );

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // ADVANCES PASSED OVER PER REQUESTER
  // A requester counts the advances that went to others while it kept its
  // request. The count saturates at N so that a miss stays visible.
  logic [WAIT_W-1:0] passed_over[N];

  for (genvar i = 0; i < int'(N); i++) begin : g_wait
    always_ff @(posedge clk) begin
      if (!rst_n || !req[i] || grant[i]) passed_over[i] <= '0;
      else if (advance && passed_over[i] != WAIT_W'(N)) passed_over[i] <= passed_over[i] + 1'b1;
    end

    always_comb begin
      if (started && rst_n) a_no_starvation : assert (passed_over[i] < WAIT_W'(N));
    end
  end

  // PROPERTIES
  always_comb begin
    if (started && rst_n) begin
      a_onehot : assert ((grant & (grant - 1'b1)) == '0);
      a_to_requester : assert ((grant & ~req) == '0);
      a_valid : assert (grant_valid == (req != '0));
      if (grant_valid) a_index : assert (grant[grant_idx]);
    end
  end

endmodule
