// Assertions for the memory port.
module lhn_memport_chk
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128
) (
    input logic clk,
    input logic rst_n,

    // TRACKER JOBS
    input logic                    rd_valid,
    input logic                    rd_ready,
    input logic [       TRK_W-1:0] rd_trk,
    input logic [      LINE_W-1:0] rd_line,
    input logic                    wr_valid,
    input logic                    wr_ready,
    input logic [       TRK_W-1:0] wr_trk,
    input logic [      LINE_W-1:0] wr_line,
    input logic [2*FLIT_BYTES-1:0] wr_strb,

    // BUFFER PORTS
    input logic                      rdata_valid,
    input logic                      rdata_ready,
    input logic [         TRK_W-1:0] rdata_trk,
    input logic                      rdata_idx,
    input logic [   FLIT_DATA_W-1:0] rdata_data,
    input logic [WORDS_PER_FLIT-1:0] rdata_poison,
    input logic                      wreq_valid,
    input logic                      wreq_ready,
    input logic [         TRK_W-1:0] wreq_trk,
    input logic                      wreq_idx,
    input logic                      wrsp_valid,
    input logic                      wrsp_ready,
    input logic [   FLIT_DATA_W-1:0] wrsp_data,
    input logic [WORDS_PER_FLIT-1:0] wrsp_poison,

    // AXI
    input logic                      awvalid,
    input logic                      awready,
    input logic [         TRK_W-1:0] awid,
    input logic [          PA_W-1:0] awaddr,
    input logic                      wvalid,
    input logic                      wready,
    input logic [   FLIT_DATA_W-1:0] wdata,
    input logic [    FLIT_BYTES-1:0] wstrb,
    input logic                      wlast,
    input logic [WORDS_PER_FLIT-1:0] wuser,
    input logic                      arvalid,
    input logic                      arready,
    input logic [         TRK_W-1:0] arid,
    input logic [          PA_W-1:0] araddr,
    input logic                      rvalid,
    input logic                      rready,
    input logic                      rlast,
    input logic [         TRK_W-1:0] rid,
    input logic                      rresp_err,  // SLVERR or DECERR
    input logic                      bvalid,
    input logic                      bready,
    input logic [         TRK_W-1:0] bid,
    input logic                      bresp_err,

    // ERROR EVENTS
    input lhn_err_evt_t err_rd,
    input lhn_err_evt_t err_wr,

    // COUNTERS
    input logic [6:0] reads,
    input logic [5:0] writes,
    input logic [5:0] wjob_count,
    input logic       wmeta_push,
    input logic       wmeta_push_ready
);

  // AXI HANDSHAKES
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      arid
  ) && $stable(
      araddr
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awid
  ) && $stable(
      awaddr
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ) && $stable(
      wuser
  ));

  a_ar_id_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> 32'(arid) < NUM_TRACKERS);

  a_aw_id_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> 32'(awid) < NUM_TRACKERS);

  // INTERNAL HANDSHAKES
  a_rd_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_trk
  ) && $stable(
      rd_line
  ));

  a_wr_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_trk
  ) && $stable(
      wr_line
  ) && $stable(
      wr_strb
  ));

  a_rdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdata_valid && !rdata_ready |=> rdata_valid && $stable(
      rdata_trk
  ) && $stable(
      rdata_idx
  ) && $stable(
      rdata_data
  ) && $stable(
      rdata_poison
  ));

  a_wreq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wreq_valid && !wreq_ready |=> wreq_valid && $stable(
      wreq_trk
  ) && $stable(
      wreq_idx
  ));

  a_wrsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrsp_valid && !wrsp_ready |=> wrsp_valid && $stable(
      wrsp_data
  ) && $stable(
      wrsp_poison
  ));

  // OUTSTANDING LIMITS
  a_reads_max :
  assert property (@(posedge clk) disable iff (!rst_n) reads <= 7'd64);

  a_writes_max :
  assert property (@(posedge clk) disable iff (!rst_n) writes <= 6'd32);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rlast |-> reads != '0);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && bready |-> writes != '0);

  a_wjob_within_writes :
  assert property (@(posedge clk) disable iff (!rst_n) wjob_count <= writes);

  a_wmeta_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wmeta_push |-> wmeta_push_ready);

  // ERROR EVENTS
  // Every R beat and every B with SLVERR or DECERR is reported in the next
  // cycle on the port of its channel, also when both come in one cycle.
  lhn_err_evt_t rd_due;
  lhn_err_evt_t wr_due;

  always_ff @(posedge clk) begin
    rd_due       <= '0;
    rd_due.valid <= rst_n && rvalid && rready && rresp_err;
    rd_due.code  <= ERR_AXI_RD;
    rd_due.trk   <= rid;
    wr_due       <= '0;
    wr_due.valid <= rst_n && bvalid && bready && bresp_err;
    wr_due.code  <= ERR_AXI_WR;
    wr_due.trk   <= bid;
  end

  a_rd_error_reported :
  assert property (@(posedge clk) disable iff (!rst_n) err_rd.valid == rd_due.valid);

  a_rd_error_fields :
  assert property (@(posedge clk) disable iff (!rst_n) rd_due.valid |-> err_rd == rd_due);

  a_wr_error_reported :
  assert property (@(posedge clk) disable iff (!rst_n) err_wr.valid == wr_due.valid);

  a_wr_error_fields :
  assert property (@(posedge clk) disable iff (!rst_n) wr_due.valid |-> err_wr == wr_due);

endmodule
