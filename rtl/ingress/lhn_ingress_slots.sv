// Per-agent request slots of ingress, with their payload register file and same-set age order.
module lhn_ingress_slots
  import lhn_pkg::*;
#(
    parameter  int unsigned NUM_AGENTS   = 32,
    localparam int unsigned LATER_W      = 4,                          // P3 to P6
    localparam int unsigned SLOTS        = REQ_CREDITS,
    localparam int unsigned CNT_W        = $clog2(REQ_CREDITS + 1),
    localparam int unsigned RESEND_SLOTS = MAX_OUTSTANDING,
    localparam int unsigned RS_CNT_W     = $clog2(RESEND_SLOTS + 1),
    localparam int unsigned FRESH        = NUM_AGENTS * SLOTS,
    localparam int unsigned RESENDS      = NUM_AGENTS * RESEND_SLOTS,
    localparam int unsigned FRESH_W      = $clog2(FRESH),
    localparam int unsigned ROW_W        = $clog2(FRESH + RESENDS)
) (
    input logic clk,
    input logic rst_n,

    // ARRIVALS
    input lhn_ingress_req_t                  in_req,
    input logic                              in_refuse,  // refused while the agent is in removal
    input logic             [   LATER_W-1:0] in_later,   // set equals P3..P6 next cycle
    input logic             [NUM_AGENTS-1:0] in_accept,  // fresh request to the agent's buffer
    input logic             [NUM_AGENTS-1:0] rs_accept,  // resend to the agent's resend slots
    input logic             [ SET_W_MAX-1:0] p2_set,

    // DEPARTURES
    input logic [NUM_AGENTS-1:0] leave,         // the buffer head is taken, retried or refused
    input logic [NUM_AGENTS-1:0] taken_credit,
    input logic [NUM_AGENTS-1:0] taken_resend,
    input logic [NUM_AGENTS-1:0] reject_rs,

    // OCCUPANCY
    output logic [NUM_AGENTS-1:0] buf_empty,
    output logic [NUM_AGENTS-1:0] rs_empty,
    output logic [     CNT_W-1:0] buffered   [NUM_AGENTS],
    output logic                  in_set_busy,              // a waiting fresh request is on the set

    // HEADS
    output logic [NUM_AGENTS-1:0][ROW_W-1:0] head_row,
    output logic [NUM_AGENTS-1:0][ROW_W-1:0] rs_head_row,
    output logic [NUM_AGENTS-1:0][SET_W_MAX-1:0] head_set,
    output logic [NUM_AGENTS-1:0][SET_W_MAX-1:0] rs_head_set,
    output logic [NUM_AGENTS-1:0] head_prio,
    output logic [NUM_AGENTS-1:0] head_refuse,
    output logic [NUM_AGENTS-1:0] rs_head_refuse,
    output logic [NUM_AGENTS-1:0][TXN_W-1:0] head_txn,
    output logic [NUM_AGENTS-1:0][TXN_W-1:0] rs_txn,
    output logic [NUM_AGENTS-1:0] head_oldest,  // no older waiting fresh request on the set
    output logic [NUM_AGENTS-1:0][LATER_W-1:0] head_later,
    output logic [NUM_AGENTS-1:0][LATER_W-1:0] rs_head_later,

    // SLOT FIELDS FOR THE CANDIDATE
    output logic [  FRESH-1:0]                fresh_prio_q,
    output logic [  FRESH-1:0]                fresh_refuse_q,
    output logic [  FRESH-1:0][SET_W_MAX-1:0] fresh_set_q,
    output logic [  FRESH-1:0][    TXN_W-1:0] fresh_txn_q,
    output logic [RESENDS-1:0]                rs_prio_q,
    output logic [RESENDS-1:0][SET_W_MAX-1:0] rs_set_q,
    output logic [RESENDS-1:0][    TXN_W-1:0] rs_txn_q,

    // PAYLOAD READ
    input  logic                      payload_ren,
    input  logic          [ROW_W-1:0] payload_raddr,
    output lhn_req_flit_t             payload_flit    // opcode, address and atomic fields
);

  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned RS_PTR_W = $clog2(RESEND_SLOTS);
  localparam int unsigned RESEND_W = $clog2(RESENDS);

  // Request fields that only P1 reads, kept in the register file.
  typedef struct packed {
    logic [PA_W-1:0] addr;
    lhn_req_op_e     opcode;
    lhn_atomic_op_e  atomic_op;
    logic [2:0]      atomic_size;
  } payload_t;

  // SLOT STATE
  // Only what eligibility, age and the retry decision read every cycle is
  // kept in flops. Fresh slot f of agent a is a*SLOTS+s, and resend slot r is
  // a*RESEND_SLOTS+i. Both index the payload rows.
  logic [FRESH-1:0] fresh_valid_q;
  logic [FRESH-1:0][LATER_W-1:0] fresh_later_q;  // set equals P3..P6
  logic [NUM_AGENTS-1:0][SLOT_W-1:0] head_slot_q;
  logic [CNT_W-1:0] count_q[NUM_AGENTS];
  logic [RESENDS-1:0] rs_refuse_q;
  logic [RESENDS-1:0][LATER_W-1:0] rs_later_q;
  logic [NUM_AGENTS-1:0][RS_PTR_W-1:0] rs_head_q;
  logic [RS_CNT_W-1:0] rs_count_q[NUM_AGENTS];

  always_comb begin
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      buf_empty[a] = count_q[a] == '0;
      rs_empty[a]  = rs_count_q[a] == '0;
    end
  end

  assign buffered = count_q;

  // HEADS
  logic [NUM_AGENTS-1:0][SLOT_W-1:0] second_slot;
  logic [NUM_AGENTS-1:0][FRESH_W-1:0] head_fresh;  // fresh slot of the buffer head
  logic [FRESH-1:0] fresh_oldest;
  logic [FRESH-1:0] fresh_p2_hit;
  logic [RESENDS-1:0] rs_p2_hit;

  always_comb begin
    for (int f = 0; f < int'(FRESH); f++) begin
      fresh_p2_hit[f] = fresh_set_q[f] == p2_set;
    end
    for (int r = 0; r < int'(RESENDS); r++) begin
      rs_p2_hit[r] = rs_set_q[r] == p2_set;
    end
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      logic [ FRESH_W-1:0] fresh_row;
      logic [RESEND_W-1:0] resend_row;
      fresh_row = FRESH_W'(a * int'(SLOTS)) + FRESH_W'(head_slot_q[a]);
      resend_row = RESEND_W'(a * int'(RESEND_SLOTS)) + RESEND_W'(rs_head_q[a]);
      second_slot[a] = head_slot_q[a] + SLOT_W'(1);
      head_fresh[a] = fresh_row;
      head_row[a] = ROW_W'(head_fresh[a]);
      rs_head_row[a] = ROW_W'(FRESH) + ROW_W'(resend_row);
      head_set[a] = fresh_set_q[fresh_row];
      head_prio[a] = fresh_prio_q[fresh_row];
      head_refuse[a] = fresh_refuse_q[fresh_row];
      head_txn[a] = fresh_txn_q[fresh_row];
      head_later[a] = {fresh_later_q[fresh_row][LATER_W-2:0], fresh_p2_hit[fresh_row]};
      head_oldest[a] = fresh_oldest[fresh_row];
      rs_head_set[a] = rs_set_q[resend_row];
      rs_head_refuse[a] = rs_refuse_q[resend_row];
      rs_txn[a] = rs_txn_q[resend_row];
      rs_head_later[a] = {rs_later_q[resend_row][LATER_W-2:0], rs_p2_hit[resend_row]};
    end
  end

  // FRESH SLOTS
  logic [FRESH-1:0] fresh_leave;
  logic [FRESH-1:0] fresh_push;
  logic push_any;

  always_comb begin
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      for (int s = 0; s < int'(SLOTS); s++) begin
        fresh_leave[a*int'(SLOTS)+s] = leave[a] && !buf_empty[a] && (head_slot_q[a] == SLOT_W'(s));
      end
    end
  end

  assign push_any = |fresh_push;

  for (genvar a = 0; a < int'(NUM_AGENTS); a++) begin : g_agent
    logic pop;
    logic push;
    logic [SLOT_W-1:0] head_next;
    logic [CNT_W-1:0] kept;  // entries left after the pop
    logic [SLOT_W-1:0] write_slot;

    always_comb begin
      pop        = leave[a] && !buf_empty[a];
      push       = in_accept[a] && !(taken_credit[a] && buf_empty[a]);
      kept       = count_q[a] - CNT_W'(pop);
      head_next  = pop ? second_slot[a] : head_slot_q[a];
      write_slot = head_next + SLOT_W'(kept);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_q[a]     <= '0;
        head_slot_q[a] <= '0;
      end else begin
        count_q[a]     <= kept + CNT_W'(push);
        head_slot_q[a] <= head_next;
      end
    end

    for (genvar s = 0; s < int'(SLOTS); s++) begin : g_slot
      localparam int unsigned F = a * SLOTS + s;

      assign fresh_push[F] = push && (write_slot == SLOT_W'(s));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          fresh_valid_q[F] <= 1'b0;
        end else if (fresh_push[F]) begin
          fresh_valid_q[F] <= 1'b1;
        end else if (fresh_leave[F]) begin
          fresh_valid_q[F] <= 1'b0;
        end
      end

      always_ff @(posedge clk) begin
        if (fresh_push[F]) begin
          fresh_prio_q[F]   <= in_req.flit.prio;
          fresh_refuse_q[F] <= in_refuse;
          fresh_set_q[F]    <= in_req.set;
          fresh_txn_q[F]    <= in_req.flit.txn;
          fresh_later_q[F]  <= in_later;
        end else begin
          fresh_later_q[F] <= {fresh_later_q[F][LATER_W-2:0], fresh_p2_hit[F]};
        end
      end
    end

    // RESEND SLOTS
    logic rs_pop;
    logic rs_push;
    logic [RS_CNT_W-1:0] rs_kept;
    logic [RS_PTR_W-1:0] rs_write;

    always_comb begin
      rs_pop   = taken_resend[a] || reject_rs[a];
      rs_push  = rs_accept[a];
      rs_kept  = rs_count_q[a] - RS_CNT_W'(rs_pop);
      rs_write = rs_head_q[a] + RS_PTR_W'(rs_count_q[a]);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rs_count_q[a] <= '0;
        rs_head_q[a]  <= '0;
      end else begin
        rs_count_q[a] <= rs_kept + RS_CNT_W'(rs_push);
        rs_head_q[a]  <= rs_head_q[a] + RS_PTR_W'(rs_pop);
      end
    end

    for (genvar s = 0; s < int'(RESEND_SLOTS); s++) begin : g_resend
      localparam int unsigned R = a * RESEND_SLOTS + s;

      logic write_in;

      assign write_in = rs_push && (rs_write == RS_PTR_W'(s));

      always_ff @(posedge clk) begin
        if (write_in) begin
          rs_prio_q[R]   <= in_req.flit.prio;
          rs_refuse_q[R] <= in_refuse;
          rs_set_q[R]    <= in_req.set;
          rs_txn_q[R]    <= in_req.flit.txn;
          rs_later_q[R]  <= in_later;
        end else begin
          rs_later_q[R] <= {rs_later_q[R][LATER_W-2:0], rs_p2_hit[R]};
        end
      end
    end
  end

  // AGE ORDER
  lhn_ingress_age #(
      .SLOTS(FRESH)
  ) u_age (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_valid   (fresh_valid_q),
      .slot_set     (fresh_set_q),
      .slot_leave   (fresh_leave),
      .push         (push_any),
      .push_slot    (fresh_push),
      .push_set     (in_req.set),
      .push_set_busy(in_set_busy),
      .oldest       (fresh_oldest)
  );

  // PAYLOAD REGISTER FILE
  // The read address follows the candidate register, so the data is valid in
  // every cycle the candidate waits at P1. A row is written only while its
  // slot is empty, so it is never read and written in one cycle.
  logic                            payload_wen;
  logic     [           ROW_W-1:0] payload_waddr;
  payload_t                        payload_wr;
  payload_t                        payload_rd;
  logic     [$bits(payload_t)-1:0] payload_rdata;

  always_comb begin
    payload_wr.addr        = in_req.flit.addr;
    payload_wr.opcode      = in_req.flit.opcode;
    payload_wr.atomic_op   = in_req.flit.atomic_op;
    payload_wr.atomic_size = in_req.flit.atomic_size;
  end

  always_comb begin
    payload_wen   = 1'b0;
    payload_waddr = '0;
    for (int f = 0; f < int'(FRESH); f++) begin
      if (fresh_push[f]) begin
        payload_wen   = 1'b1;
        payload_waddr = ROW_W'(f);
      end
    end
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      logic [RS_PTR_W-1:0] rs_tail;  // wraps within the agent's resend slots
      rs_tail = rs_head_q[a] + RS_PTR_W'(rs_count_q[a]);
      if (rs_accept[a]) begin
        payload_wen   = 1'b1;
        payload_waddr = ROW_W'(FRESH) + ROW_W'(a * int'(RESEND_SLOTS)) + ROW_W'(rs_tail);
      end
    end
  end

  lhn_ram_1r1w #(
      .DEPTH(FRESH + RESENDS),
      .WIDTH($bits(payload_t))
  ) u_payload (
      .clk  (clk),
      .wen  (payload_wen),
      .waddr(payload_waddr),
      .wdata(payload_wr),
      .ren  (payload_ren),
      .raddr(payload_raddr),
      .rdata(payload_rdata)
  );

  always_comb begin
    payload_rd = payload_t'(payload_rdata);
    payload_flit = '0;
    payload_flit.opcode = payload_rd.opcode;
    payload_flit.addr = payload_rd.addr;
    payload_flit.atomic_op = payload_rd.atomic_op;
    payload_flit.atomic_size = payload_rd.atomic_size;
  end

  // UNUSED INPUTS
  logic unused_bank;
  assign unused_bank = ^in_req.bank;

endmodule
