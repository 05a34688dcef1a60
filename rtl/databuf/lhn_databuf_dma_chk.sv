// Assertions for the DMA path of the data buffer.
module lhn_databuf_dma_chk
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128
) (
    input logic clk,
    input logic rst_n,

    // W BEATS AND R READS
    input logic                  bw_valid,
    input logic                  bw_ready,
    input logic [     TRK_W-1:0] bw_trk,
    input logic                  bw_idx,
    input logic [FLIT_BYTES-1:0] bw_strb,
    input logic                  bw_last,
    input logic                  br_req_valid,
    input logic                  br_req_ready,
    input logic [     TRK_W-1:0] br_req_trk,
    input logic                  br_req_idx,
    input logic                  rd_inflight,
    input logic                  rsp_push_ready,

    // MERGE
    input logic [NUM_TRACKERS-1:0] dma_line
);

  // HANDSHAKES
  a_bw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bw_valid && !bw_ready |=> bw_valid && $stable(
      bw_trk
  ) && $stable(
      bw_idx
  ) && $stable(
      bw_strb
  ) && $stable(
      bw_last
  ));

  a_br_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      br_req_valid && !br_req_ready |=> br_req_valid && $stable(
      br_req_trk
  ) && $stable(
      br_req_idx
  ));

  // W beats go only into the line of a DMA write.
  a_bw_dma_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      bw_valid && bw_ready |-> dma_line[bw_trk[$clog2(
      NUM_TRACKERS
  )-1:0]]);

  // ANSWER FIFO
  a_rsp_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rd_inflight |-> rsp_push_ready);

endmodule
