// Assertions for lhn_rr_arb, bound to every instance.
module lhn_rr_arb_chk #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [    N-1:0] req,
    input logic             advance,
    input logic [    N-1:0] grant,
    input logic [IDX_W-1:0] grant_idx,
    input logic             grant_valid
);

  // GRANT SHAPE
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_grant_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (req != '0));
  a_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_idx]);

  // FAIRNESS
  // A requester that keeps its request is granted within N advances.
  for (genvar i = 0; i < N; i++) begin : g_wait
    int unsigned passed_over;

    always_ff @(posedge clk) begin
      if (!rst_n || !req[i] || grant[i]) passed_over <= 0;
      else if (advance) passed_over <= passed_over + 1;
    end

    a_no_starvation :
    assert property (@(posedge clk) disable iff (!rst_n) passed_over < N);
  end

endmodule
