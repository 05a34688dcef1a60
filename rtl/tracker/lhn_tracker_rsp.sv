// Response channel to the agents, one flit a cycle against link credits.
module lhn_tracker_rsp
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128
) (
    input logic clk,
    input logic rst_n,

    input logic        [NUM_TRACKERS-1:0]              rsp_go,
    input logic        [NUM_TRACKERS-1:0][AGENT_W-1:0] agent,
    input logic        [NUM_TRACKERS-1:0][  TXN_W-1:0] txn,
    input lhn_rsp_op_e [NUM_TRACKERS-1:0]              rsp_op,
    input lhn_state_e  [NUM_TRACKERS-1:0]              rsp_state,

    output logic             grant_valid,
    output logic [TRK_W-1:0] grant_trk,

    // RETRY AND CREDITGRANT FROM INGRESS
    input  logic          msg_valid,
    input  lhn_rsp_flit_t msg,
    output logic          msg_ready,

    output logic                           rsp_out_valid,
    output lhn_rsp_flit_t                  rsp_out_flit,
    input  logic                           rsp_out_lcrd,
    output logic          [LINK_CRD_W-1:0] credits
);

  localparam int unsigned IDX_W = $clog2(NUM_TRACKERS);

  logic                    arb_valid;
  logic [NUM_TRACKERS-1:0] arb_grant;
  logic [       IDX_W-1:0] arb_idx;
  logic                    send;
  logic                    msg_take;
  logic                    msg_turn_q;  // ingress goes first when both wait

  lhn_rr_arb #(
      .N(NUM_TRACKERS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rsp_go),
      .advance    (send),
      .grant      (arb_grant),
      .grant_idx  (arb_idx),
      .grant_valid(arb_valid)
  );

  // TURNS
  // Tracker responses and ingress messages alternate while both wait, so
  // neither side can hold the other off for more than one flit. The ready to
  // ingress does not look at msg_valid, so that no path runs from the ingress
  // message queue through this unit and back.
  assign msg_ready   = (credits != '0) && (msg_turn_q || !arb_valid);
  assign msg_take    = msg_valid && msg_ready;
  assign send        = arb_valid && (credits != '0) && !msg_take;
  assign grant_valid = send;
  assign grant_trk   = TRK_W'(arb_idx);

  always_ff @(posedge clk) begin
    if (!rst_n) msg_turn_q <= 1'b0;
    else if (msg_take) msg_turn_q <= 1'b0;
    else if (send) msg_turn_q <= 1'b1;
  end

  // LINK CREDITS
  always_ff @(posedge clk) begin
    if (!rst_n) credits <= '0;
    else credits <= credits + LINK_CRD_W'(rsp_out_lcrd) - LINK_CRD_W'(send || msg_take);
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_out_valid <= 1'b0;
      rsp_out_flit  <= '0;
    end else begin
      rsp_out_valid <= send || msg_take;
      if (msg_take) begin
        rsp_out_flit <= msg;
      end else if (send) begin
        rsp_out_flit.opcode <= rsp_op[arb_idx];
        rsp_out_flit.tgt    <= agent[arb_idx];
        rsp_out_flit.txn    <= txn[arb_idx];
        rsp_out_flit.htrk   <= (rsp_op[arb_idx] == RSP_COMP_ERR) ? '0 : TRK_W'(arb_idx);
        rsp_out_flit.state  <= rsp_state[arb_idx];
        rsp_out_flit.prio   <= 1'b0;
      end
    end
  end

  logic unused_grant;
  assign unused_grant = ^arb_grant;

endmodule
