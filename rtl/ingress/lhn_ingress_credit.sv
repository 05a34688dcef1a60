// Request credits that each agent holds and is owed, and their return one a cycle.
module lhn_ingress_credit
  import lhn_pkg::*;
#(
    parameter  int unsigned NUM_AGENTS = 32,
    localparam int unsigned CNT_W      = $clog2(REQ_CREDITS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                  init_done,
    input logic [NUM_AGENTS-1:0] out,

    // CREDITS USED AND FREED
    input logic [     CNT_W-1:0] buffered [NUM_AGENTS],  // requests in the credited buffer
    input logic [NUM_AGENTS-1:0] consume,                // a flit took a credit
    input logic [NUM_AGENTS-1:0] taken,                  // buffer head taken by P1
    input logic [NUM_AGENTS-1:0] retried,
    input logic [NUM_AGENTS-1:0] refused,                // buffer head left with CompErr
    input logic [NUM_AGENTS-1:0] malformed,              // credited flit dropped on its opcode

    output logic [NUM_AGENTS-1:0] has_credit,
    output logic                  req_crd_valid,
    output logic [   AGENT_W-1:0] req_crd_agent
);

  localparam int unsigned IDX_W = (NUM_AGENTS > 1) ? $clog2(NUM_AGENTS) : 1;

  logic [CNT_W-1:0] held_q[NUM_AGENTS];  // credits the agent holds
  logic [CNT_W-1:0] owed_q[NUM_AGENTS];  // credits waiting for return
  logic [NUM_AGENTS-1:0] out_q;
  logic credits_given_q;

  logic [NUM_AGENTS-1:0] owed_any;
  logic [NUM_AGENTS-1:0] crd_grant;
  logic [IDX_W-1:0] crd_idx;
  logic crd_any;
  logic init_rise;

  always_ff @(posedge clk) begin
    if (!rst_n) out_q <= '0;
    else out_q <= out;
  end

  // RETURN ARBITER
  // Credits go back one a cycle, round-robin over the agents owed one. The
  // agent's count moves at the same edge, so a flit sent on the returned
  // credit always finds it. An agent in its first cycle out is still owed
  // credits but gets none, so the pulse follows the grant, not the debts.
  always_comb begin
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      owed_any[a]   = owed_q[a] != '0;
      has_credit[a] = held_q[a] != '0;
    end
    init_rise = init_done && !credits_given_q;
  end

  lhn_rr_arb #(
      .N(NUM_AGENTS)
  ) u_return_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (owed_any & ~out),
      .advance    (1'b1),
      .grant      (crd_grant),
      .grant_idx  (crd_idx),
      .grant_valid(crd_any)
  );

  // COUNTS PER AGENT
  for (genvar a = 0; a < int'(NUM_AGENTS); a++) begin : g_agent
    logic [CNT_W-1:0] owed_add;

    assign owed_add = CNT_W'(taken[a]) + CNT_W'(retried[a]) + CNT_W'(refused[a]) +
        CNT_W'(malformed[a]);

    // An agent that is out holds no credit. Enabled again, it gets two.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q[a] <= '0;
        owed_q[a] <= '0;
      end else if (out[a]) begin
        held_q[a] <= '0;
        owed_q[a] <= '0;
      end else begin
        held_q[a] <= held_q[a] - CNT_W'(consume[a]) + CNT_W'(crd_grant[a]);
        if (init_rise) begin
          owed_q[a] <= CNT_W'(REQ_CREDITS);
        end else if (out_q[a]) begin
          // Requests still buffered keep their credits until they leave.
          owed_q[a] <= CNT_W'(REQ_CREDITS) - buffered[a] + owed_add;
        end else begin
          owed_q[a] <= owed_q[a] + owed_add - CNT_W'(crd_grant[a]);
        end
      end
    end
  end

  // CREDIT PULSE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_given_q <= 1'b0;
      req_crd_valid   <= 1'b0;
      req_crd_agent   <= '0;
    end else begin
      credits_given_q <= credits_given_q || init_done;
      req_crd_valid   <= crd_any;
      req_crd_agent   <= AGENT_W'(crd_idx);
    end
  end

endmodule
