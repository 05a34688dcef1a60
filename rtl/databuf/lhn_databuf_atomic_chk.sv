// Assertions for the atomic path of the data buffer.
module lhn_databuf_atomic_chk
  import lhn_pkg::*;
#(
    parameter  int unsigned NUM_TRACKERS = 128,
    localparam int unsigned SLOT_W       = $clog2(ATOMIC_CREDITS)
) (
    input logic clk,
    input logic rst_n,

    input logic              operand_push,
    input logic              operand_push_ready,
    input logic [ TRK_W-1:0] operand_trk,
    input logic [SLOT_W-1:0] flit_write_slot,
    input logic [SLOT_W-1:0] flit_read_slot,
    input logic [SLOT_W-1:0] fifo_write_ptr,
    input logic [SLOT_W-1:0] fifo_read_ptr,
    input logic [SLOT_W-1:0] issue_slot,
    input logic [ TRK_W-1:0] issue_trk,
    input logic [ TRK_W-1:0] issue_head_trk,
    input logic              rd_req,
    input logic              space,
    input logic              issue_start,
    input logic              issue_valid,
    input logic              out_valid,
    input logic              wb_push_ready,
    input logic              old_push_ready,
    input logic              wb_valid,
    input logic              wb_grant,
    input logic              old_valid,
    input logic              old_pop,
    input logic              done_valid
);

  localparam int unsigned TRK_IDX_W = $clog2(NUM_TRACKERS);

  // OPERAND QUEUE
  // The tracker passes one operand an Atomic, and only while the Atomic holds
  // one of the ATOMIC_CREDITS credits, so the queue never refuses the DAT-in head.
  logic [NUM_TRACKERS-1:0] queued;  // operand pushed, target not read yet

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      if (issue_start) queued[issue_head_trk[TRK_IDX_W-1:0]] <= 1'b0;
      if (operand_push) queued[operand_trk[TRK_IDX_W-1:0]] <= 1'b1;
    end
  end

  a_operand_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) operand_push |-> operand_push_ready);
  a_operand_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      operand_push |-> !queued[operand_trk[TRK_IDX_W-1:0]]);
  a_operand_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) operand_push |-> 32'(operand_trk) < NUM_TRACKERS);
  a_queued_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(queued) <= int'(ATOMIC_CREDITS));

  // The operand flits sit in the slots of their headers, and the flit that
  // the ALU takes belongs to the operand whose target was read.
  logic [TRK_W-1:0] slot_trk[ATOMIC_CREDITS];

  always_ff @(posedge clk) begin
    if (operand_push && operand_push_ready) slot_trk[flit_write_slot] <= operand_trk;
  end

  a_flit_slots_follow_fifo :
  assert property (@(posedge clk) disable iff (!rst_n)
      flit_write_slot == fifo_write_ptr && flit_read_slot == fifo_read_ptr);
  a_flit_of_issued_operand :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> slot_trk[issue_slot] == issue_trk);

  // ISSUE
  a_read_with_space :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req |-> space);
  a_start_with_space :
  assert property (@(posedge clk) disable iff (!rst_n) issue_start |-> space);
  a_issue_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) issue_start |=> issue_valid);
  a_issue_only_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> $past(issue_start));

  // QUEUES
  a_wb_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> wb_push_ready);
  a_old_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> old_push_ready);
  a_wb_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) wb_grant |-> wb_valid);
  a_old_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) old_pop |-> old_valid);
  a_done_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> $past(wb_valid && wb_grant));

endmodule
