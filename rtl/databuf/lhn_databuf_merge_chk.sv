// Assertions for the merge pipeline of DMA write lines.
module lhn_databuf_merge_chk
  import lhn_pkg::*;
#(
    parameter int unsigned SLOTS = 4
) (
    input logic clk,
    input logic rst_n,

    // MERGE QUEUE AND FIFO
    input logic snp_divert,
    input logic queue_push_ready,
    input logic d_valid,
    input logic merged_push_ready,

    // ISSUE AND RETIRE
    input logic                                rd_req,
    input logic                                rd_grant,
    input logic                                hazard,
    input logic                                wr_req,
    input logic                                wr_grant,
    input logic                                issue,
    input logic                                retire,
    input logic [          SLOTS-1:0]          slot_valid,
    input logic [          SLOTS-1:0][TRK_W:0] slot_flit,
    input logic [  $clog2(SLOTS)-1:0]          slot_head,
    input logic [$clog2(SLOTS+1)-1:0]          slot_count,
    input logic                                e_valid,
    input logic [          TRK_W-1:0]          e_trk,
    input logic                                e_idx,
    input logic                                e_event_due,
    input logic                                evt_valid,
    input logic                                evt_pop
);

  // The tracker lets DMA_MERGE_LINES lines wait for snoop data, two flits each.
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) snp_divert |-> queue_push_ready);

  a_merged_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid |-> merged_push_ready);

  a_slots_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(slot_count) <= SLOTS);

  a_slots_counted :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(slot_count) == 32'($countones(
      slot_valid
  )));

  // BANK PORTS
  a_read_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_req);

  a_write_requested :
  assert property (@(posedge clk) disable iff (!rst_n) wr_grant |-> wr_req);

  // A flit is read only after every older operation on it has written it.
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> !hazard);

  // Operations retire in issue order, so a line event follows every older write.
  a_retire_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire |-> e_valid && slot_valid[slot_head] && slot_flit[slot_head] == {e_trk, e_idx});

  a_issue_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) issue && !retire |-> 32'(slot_count) < SLOTS);

  a_event_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire && e_event_due |-> !evt_valid || evt_pop);

endmodule
