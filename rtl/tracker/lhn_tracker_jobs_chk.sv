// Assertions on the memory job paths, bound into lhn_tracker_jobs.
module lhn_tracker_jobs_chk
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128,
    parameter int unsigned QUEUE_DEPTH  = 4,
    parameter int unsigned USED_W       = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_TRACKERS-1:0] mrd_go,
    input logic [NUM_TRACKERS-1:0] mwr_go,
    input logic                    rd_arb_valid,
    input logic                    wr_arb_valid,
    input logic                    rd_room,
    input logic                    wr_room,
    input logic                    rd_ok,
    input logic                    wr_ok,
    input logic                    rd_load,
    input logic                    wr_load,
    input logic [      USED_W-1:0] rd_used,
    input logic [      USED_W-1:0] wr_used,
    input logic                    fetch_valid,
    input logic                    fetch_write,
    input logic                    rd_push_ready,
    input logic                    wr_push_ready,
    input logic                    mem_grant_valid,
    input logic [       TRK_W-1:0] mem_grant_trk,
    input logic                    mem_grant_write
);

  localparam int unsigned IDX_W = $clog2(NUM_TRACKERS);

  logic [IDX_W-1:0] grant_idx;
  assign grant_idx = IDX_W'(mem_grant_trk);

  // GRANTS
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_load && wr_load));
  a_grant_is_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_grant_valid && !mem_grant_write |-> mrd_go[grant_idx]);
  a_grant_is_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_grant_valid && mem_grant_write |-> mwr_go[grant_idx] && !mrd_go[grant_idx]);
  a_load_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_load |-> rd_arb_valid && rd_room) and (wr_load |-> wr_arb_valid && wr_room));

  // INDEPENDENT PATHS
  // A job with room on its own path is granted in this cycle or the next,
  // whatever the other path holds.
  a_read_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) rd_ok && !rd_load |-> wr_load ##1 (!rd_ok || rd_load));
  a_write_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ok && !wr_load |-> rd_load ##1 (!wr_ok || wr_load));

  // QUEUE ROOM
  a_rd_used :
  assert property (@(posedge clk) disable iff (!rst_n) rd_used <= USED_W'(QUEUE_DEPTH));
  a_wr_used :
  assert property (@(posedge clk) disable iff (!rst_n) wr_used <= USED_W'(QUEUE_DEPTH));
  a_rd_fetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid && !fetch_write |-> rd_push_ready);
  a_wr_fetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid && fetch_write |-> wr_push_ready);

endmodule
