// Atomic credits, held from the GoWrite of an Atomic until the ALU takes its operand.
module lhn_tracker_atomic
  import lhn_pkg::*;
#(
    parameter  int unsigned NUM_TRACKERS = 128,
    localparam int unsigned CRD_W        = $clog2(ATOMIC_CREDITS + 1)
) (
    input logic clk,
    input logic rst_n,

    // GOWRITE OFFERS AND GRANT ON RSP OUT
    input  logic [NUM_TRACKERS-1:0] rsp_go,
    input  logic [NUM_TRACKERS-1:0] atomic,
    output logic [NUM_TRACKERS-1:0] rsp_offer,
    input  logic                    grant_valid,
    input  logic [       TRK_W-1:0] grant_trk,
    output logic                    go_valid,

    // OPERAND TAKEN BY THE ALU
    input logic             take_valid,
    input logic [TRK_W-1:0] take_trk,

    output logic [       CRD_W-1:0] count,
    output logic [NUM_TRACKERS-1:0] held,
    output logic                    ret
);

  localparam int unsigned IDX_W = $clog2(NUM_TRACKERS);

  typedef logic [NUM_TRACKERS-1:0] vec_t;

  // OFFER
  // An Atomic whose GoWrite is due stays out of the RSP arbiter while no
  // credit is free, and the other responses go on. A returned credit lets
  // the arbiter pick one of the waiting Atomics in its round-robin turn.
  logic room;

  assign room      = count != '0;
  assign rsp_offer = rsp_go & ~(room ? '0 : atomic);

  // TAKE AND RETURN
  // RSP out sends one flit a cycle, so at most one credit is taken a cycle.
  vec_t take_v;
  vec_t ret_v;

  assign go_valid = grant_valid && atomic[IDX_W'(grant_trk)];
  assign ret      = take_valid && held[IDX_W'(take_trk)];
  assign take_v   = vec_t'(go_valid) << IDX_W'(grant_trk);
  assign ret_v    = vec_t'(ret) << IDX_W'(take_trk);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held  <= '0;
      count <= CRD_W'(ATOMIC_CREDITS);
    end else begin
      held  <= (held & ~ret_v) | take_v;
      count <= count - CRD_W'(go_valid) + CRD_W'(ret);
    end
  end

endmodule
