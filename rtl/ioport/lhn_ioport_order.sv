// Same-ID issue order of one direction: burst slots chained per AXI ID and a queue of bursts free to go.
module lhn_ioport_order
  import lhn_pkg::*;
  import lhn_ioport_pkg::*;
#(
    parameter int unsigned ID_W = 8
) (
    input logic clk,
    input logic rst_n,

    // NEW BURST
    input  logic              alloc_valid,
    input  logic [  ID_W-1:0] alloc_id,
    input  logic              alloc_ready,  // may go as soon as its predecessors went
    output logic [SLOT_W-1:0] alloc_slot,

    // BURST READY TO GO
    input logic              event_a_valid,
    input logic [SLOT_W-1:0] event_a_slot,
    input logic              event_b_valid,
    input logic [SLOT_W-1:0] event_b_slot,

    // ISSUE IN SAME-ID ORDER
    output logic              issue_valid,
    input  logic              issue_ready,
    output logic [SLOT_W-1:0] issue_slot,
    output logic [  ID_W-1:0] issue_id,

    // SLOT RETURN
    input logic              free_valid,
    input logic [SLOT_W-1:0] free_slot
);

  localparam int unsigned SLOTS = DMA_QUOTA;
  localparam int unsigned COUNT_W = SLOT_W + 1;
  localparam int unsigned PUSH_PORTS = 4;

  typedef logic [SLOT_W-1:0] slot_t;

  // SLOT STATE
  logic  [      ID_W-1:0] slot_id                                                  [     SLOTS];
  logic  [     SLOTS-1:0] waiting;  // allocated and not gone
  logic  [     SLOTS-1:0] pred_pending;  // an earlier burst of the ID has not gone
  logic  [     SLOTS-1:0] ready;
  logic  [     SLOTS-1:0] next_valid;
  slot_t                  next_slot                                                [     SLOTS];

  // FREE LIST
  slot_t                  free_list                                                [     SLOTS];
  slot_t                  free_rd_ptr;
  slot_t                  free_wr_ptr;

  // GO QUEUE
  slot_t                  go_queue                                                 [     SLOTS];
  slot_t                  go_rd_ptr;
  slot_t                  go_wr_ptr;
  logic  [   COUNT_W-1:0] go_count;

  // WAKE OF THE SUCCESSOR, ONE CYCLE AFTER ITS PREDECESSOR WENT
  logic                   wake_valid;
  slot_t                  wake_slot;

  logic                   take;
  logic  [     SLOTS-1:0] tail_match;
  logic                   linked;
  logic  [PUSH_PORTS-1:0] push;
  slot_t                  push_slot                                                [PUSH_PORTS];

  assign alloc_slot  = free_list[free_rd_ptr];
  assign issue_valid = (go_count != '0);
  assign issue_slot  = go_queue[go_rd_ptr];
  assign issue_id    = slot_id[issue_slot];
  assign take        = issue_valid && issue_ready;

  // LINK TO THE TAIL
  // The tail of an ID is its one waiting slot without a successor, found by
  // comparing the IDs of all slots. A tail that goes in this very cycle will
  // not wake anyone, so the new burst is not linked behind it.
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      tail_match[slot] = waiting[slot] && !next_valid[slot] && slot_id[slot] == alloc_id &&
          !(take && issue_slot == SLOT_W'(slot));
    end
  end

  assign linked = alloc_valid && (tail_match != '0);

  // BURSTS FREE TO GO THIS CYCLE
  // A ready event and a wake for one slot in the same cycle push it once, through the wake.
  always_comb begin
    push[0] = alloc_valid && alloc_ready && !linked;
    push_slot[0] = alloc_slot;
    push[1] = event_a_valid && !pred_pending[event_a_slot] &&
        !(wake_valid && wake_slot == event_a_slot);
    push_slot[1] = event_a_slot;
    push[2] = event_b_valid && !pred_pending[event_b_slot] &&
        !(wake_valid && wake_slot == event_b_slot);
    push_slot[2] = event_b_slot;
    push[3] = wake_valid && (ready[wake_slot] || (event_a_valid && event_a_slot == wake_slot) ||
                             (event_b_valid && event_b_slot == wake_slot));
    push_slot[3] = wake_slot;
  end

  // GO QUEUE
  // Every slot is queued at most once, so the queue cannot overflow.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      go_rd_ptr <= '0;
      go_wr_ptr <= '0;
      go_count  <= '0;
    end else begin
      go_wr_ptr <= go_wr_ptr + SLOT_W'($countones(push));
      go_rd_ptr <= go_rd_ptr + SLOT_W'(take);
      go_count  <= go_count + COUNT_W'($countones(push)) - COUNT_W'(take);
    end
  end

  always_ff @(posedge clk) begin
    slot_t position;
    position = go_wr_ptr;
    for (int unsigned port = 0; port < PUSH_PORTS; port++) begin
      if (push[port]) begin
        go_queue[position] <= push_slot[port];
        position = position + 1'b1;
      end
    end
  end

  // FREE LIST
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_rd_ptr <= '0;
      free_wr_ptr <= '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) free_list[slot] <= SLOT_W'(slot);
    end else begin
      if (alloc_valid) free_rd_ptr <= free_rd_ptr + 1'b1;
      if (free_valid) begin
        free_list[free_wr_ptr] <= free_slot;
        free_wr_ptr <= free_wr_ptr + 1'b1;
      end
    end
  end

  // SLOT STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting      <= '0;
      pred_pending <= '0;
      ready        <= '0;
      next_valid   <= '0;
      wake_valid   <= 1'b0;
    end else begin
      if (take) waiting[issue_slot] <= 1'b0;
      if (event_a_valid) ready[event_a_slot] <= 1'b1;
      if (event_b_valid) ready[event_b_slot] <= 1'b1;
      if (wake_valid) pred_pending[wake_slot] <= 1'b0;
      if (alloc_valid) begin
        waiting[alloc_slot]      <= 1'b1;
        pred_pending[alloc_slot] <= linked;
        ready[alloc_slot]        <= alloc_ready;
        next_valid[alloc_slot]   <= 1'b0;
      end
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (alloc_valid && tail_match[slot]) next_valid[slot] <= 1'b1;
      end
      wake_valid <= take && next_valid[issue_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) slot_id[alloc_slot] <= alloc_id;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (alloc_valid && tail_match[slot]) next_slot[slot] <= alloc_slot;
    end
    if (take) wake_slot <= next_slot[issue_slot];
  end

endmodule
