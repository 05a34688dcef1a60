// Proof harness for the atomic credits and the GoWrite offers on RSP out.
module lhn_tracker_atomic_fv
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 16
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic          [NUM_TRACKERS-1:0]              rsp_go,
    input logic          [NUM_TRACKERS-1:0]              atomic,
    input logic          [NUM_TRACKERS-1:0][AGENT_W-1:0] agent,
    input logic          [NUM_TRACKERS-1:0][  TXN_W-1:0] txn,
    input lhn_rsp_op_e   [NUM_TRACKERS-1:0]              rsp_op,
    input lhn_state_e    [NUM_TRACKERS-1:0]              rsp_state,
    input logic                                          msg_valid,
    input lhn_rsp_flit_t                                 msg,
    input logic                                          rsp_out_lcrd,
    input logic                                          take_valid,
    input logic          [       TRK_W-1:0]              take_trk
);

  localparam int unsigned CRD_W = $clog2(ATOMIC_CREDITS + 1);

  logic          [NUM_TRACKERS-1:0] rsp_offer;
  logic                             grant_valid;
  logic          [       TRK_W-1:0] grant_trk;
  logic                             go_valid;
  logic          [       CRD_W-1:0] count;
  logic          [NUM_TRACKERS-1:0] held;
  logic                             ret;
  logic                             msg_ready;
  logic                             rsp_out_valid;
  lhn_rsp_flit_t                    rsp_out_flit;
  logic          [  LINK_CRD_W-1:0] credits;

  lhn_tracker_atomic #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsp_go     (rsp_go),
      .atomic     (atomic),
      .rsp_offer  (rsp_offer),
      .grant_valid(grant_valid),
      .grant_trk  (grant_trk),
      .go_valid   (go_valid),
      .take_valid (take_valid),
      .take_trk   (take_trk),
      .count      (count),
      .held       (held),
      .ret        (ret)
  );

  lhn_tracker_rsp #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_rsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .rsp_go       (rsp_offer),
      .agent        (agent),
      .txn          (txn),
      .rsp_op       (rsp_op),
      .rsp_state    (rsp_state),
      .grant_valid  (grant_valid),
      .grant_trk    (grant_trk),
      .msg_valid    (msg_valid),
      .msg          (msg),
      .msg_ready    (msg_ready),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_flit (rsp_out_flit),
      .rsp_out_lcrd (rsp_out_lcrd),
      .credits      (credits)
  );

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // ENVIRONMENT
  // The table offers one GoWrite per Atomic, and a tracker frees only after
  // the ALU has taken its operand, so a tracker that holds a credit never
  // offers an Atomic's GoWrite. The take of the buffer is free.
  always_comb begin
    for (int t = 0; t < int'(NUM_TRACKERS); t++) begin
      assume (!(rsp_go[t] && atomic[t] && held[t]));
    end
  end

  // PROPERTIES
  // Free and held credits add up, a GoWrite of an Atomic leaves only with a
  // free credit, and no other response is ever held back by the credits.
  always_comb begin
    if (started && rst_n) begin
      a_credits : assert (32'(count) + $countones(held) == ATOMIC_CREDITS);
      if (go_valid) a_go_credit : assert (count != '0);
      if (go_valid) a_go_atomic : assert (atomic[grant_trk]);
      a_others : assert ((rsp_offer & ~atomic) == (rsp_go & ~atomic));
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{ret, msg_ready, rsp_out_valid, rsp_out_flit, credits};

endmodule
