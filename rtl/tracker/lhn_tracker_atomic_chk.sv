// Assertions on the atomic credits of the tracker.
module lhn_tracker_atomic_chk
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128
) (
    input logic clk,
    input logic rst_n,

    input logic [              NUM_TRACKERS-1:0] rsp_go,
    input logic [              NUM_TRACKERS-1:0] atomic,
    input logic [              NUM_TRACKERS-1:0] rsp_offer,
    input logic                                  grant_valid,
    input logic [                     TRK_W-1:0] grant_trk,
    input logic                                  go_valid,
    input logic                                  take_valid,
    input logic [                     TRK_W-1:0] take_trk,
    input logic [$clog2(ATOMIC_CREDITS + 1)-1:0] count,
    input logic [              NUM_TRACKERS-1:0] held,
    input logic [              NUM_TRACKERS-1:0] alloc
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // COUNT
  a_atomic_at_most :
  assert property (int'(count) <= int'(ATOMIC_CREDITS));
  a_atomic_held_count :
  assert property (int'(count) + $countones(held) == int'(ATOMIC_CREDITS));
  a_atomic_held_alloc :
  assert property ((held & ~alloc) == '0);

  // GOWRITE ONLY WITH A CREDIT
  a_atomic_go_with_credit :
  assert property (go_valid |-> count != '0);
  a_atomic_go_once :
  assert property (go_valid |-> !held[grant_trk]);
  a_atomic_go_granted :
  assert property (go_valid |-> grant_valid && atomic[grant_trk]);

  // Other responses are never held back by the credits.
  a_atomic_offer :
  assert property (rsp_offer == (rsp_go & ~(count == '0 ? atomic : '0)));

  // The ALU takes only operands of GoWrites that were sent.
  a_atomic_take_held :
  assert property (take_valid |-> held[take_trk]);

  // COVER
  c_atomic_credits_out :
  cover property (count == '0 && |(rsp_go & atomic));

endmodule
