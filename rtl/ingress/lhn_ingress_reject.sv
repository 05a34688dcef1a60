// CompErr for the refused requests of removing agents, merged with the retry messages toward RSP out.
module lhn_ingress_reject
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_AGENTS = 32
) (
    input logic clk,
    input logic rst_n,

    // REFUSED HEADS
    input  logic [NUM_AGENTS-1:0]            head_reject,  // buffer head may leave with CompErr
    input  logic [NUM_AGENTS-1:0]            rs_reject,    // resend may leave with CompErr
    input  logic [NUM_AGENTS-1:0][TXN_W-1:0] head_txn,
    input  logic [NUM_AGENTS-1:0][TXN_W-1:0] rs_txn,
    output logic [NUM_AGENTS-1:0]            reject_head,  // buffer head leaves this cycle
    output logic [NUM_AGENTS-1:0]            reject_rs,    // resend leaves this cycle

    // RETRY MESSAGES
    input  logic          retry_msg_valid,
    input  lhn_rsp_flit_t retry_msg,
    output logic          retry_msg_take,

    // TO RSP OUT
    output logic          msg_valid,
    output lhn_rsp_flit_t msg,
    input  logic          msg_take
);

  localparam int unsigned REJECT_DEPTH = 4;
  localparam int unsigned IDX_W = (NUM_AGENTS > 1) ? $clog2(NUM_AGENTS) : 1;

  // ONE REFUSED HEAD A CYCLE
  // The lowest agent goes first, and its resend before its buffer head.
  logic          [NUM_AGENTS-1:0] either;
  logic          [NUM_AGENTS-1:0] pick;
  logic          [     IDX_W-1:0] pick_idx;
  logic                           pick_valid;
  lhn_rsp_flit_t                  reject_flit;
  logic                           reject_room;
  logic                           reject_push;

  always_comb begin
    either     = head_reject | rs_reject;
    pick_valid = |either;
    pick_idx   = '0;
    for (int a = int'(NUM_AGENTS) - 1; a >= 0; a--) begin
      if (either[a]) pick_idx = IDX_W'(a);
    end
    pick = '0;
    pick[pick_idx] = pick_valid;

    reject_push = pick_valid && reject_room;
    reject_rs = reject_push ? (pick & rs_reject) : '0;
    reject_head = reject_push ? (pick & head_reject & ~rs_reject) : '0;

    reject_flit = '0;
    reject_flit.opcode = RSP_COMP_ERR;
    reject_flit.tgt = AGENT_W'(pick_idx);
    reject_flit.txn = rs_reject[pick_idx] ? rs_txn[pick_idx] : head_txn[pick_idx];
  end

  // COMPERR FIFO
  logic                                       reject_valid;
  lhn_rsp_flit_t                              reject_out;
  logic                                       reject_take;
  logic          [$clog2(REJECT_DEPTH+1)-1:0] reject_count;

  lhn_fifo #(
      .WIDTH($bits(lhn_rsp_flit_t)),
      .DEPTH(REJECT_DEPTH)
  ) u_reject_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(reject_push),
      .push_ready(reject_room),
      .push_data (reject_flit),
      .pop_valid (reject_valid),
      .pop_ready (reject_take),
      .pop_data  (reject_out),
      .count     (reject_count)
  );

  // TURNS WITH THE RETRY MESSAGES
  // A message offered and not taken stays offered, so the choice is held
  // while RSP out waits, even when the other source becomes valid.
  logic reject_turn_q;
  logic reject_sel;
  logic msg_fire;
  logic offer_held_q;
  logic offer_reject_q;

  always_comb begin
    if (offer_held_q) reject_sel = offer_reject_q;
    else reject_sel = reject_valid && (!retry_msg_valid || reject_turn_q);
    msg_valid      = retry_msg_valid || reject_valid;
    msg            = reject_sel ? reject_out : retry_msg;
    msg_fire       = msg_valid && msg_take;
    retry_msg_take = msg_fire && !reject_sel;
    reject_take    = msg_fire && reject_sel;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reject_turn_q  <= 1'b0;
      offer_held_q   <= 1'b0;
      offer_reject_q <= 1'b0;
    end else begin
      if (msg_fire && retry_msg_valid && reject_valid) reject_turn_q <= !reject_sel;
      offer_held_q   <= msg_valid && !msg_take;
      offer_reject_q <= reject_sel;
    end
  end

  // UNUSED OUTPUTS
  logic unused_count;
  assign unused_count = ^reject_count;

endmodule
