// Release and unlink of finished trackers, and the ready reports of DMA trackers.
module lhn_tracker_release
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128
) (
    input logic clk,
    input logic rst_n,

    // ENTRY STATE
    input logic                              new_valid,
    input logic          [        TRK_W-1:0] new_trk,
    input lhn_dma_kind_e                     new_dma,
    input logic          [ NUM_TRACKERS-1:0] idle,       // decided, with nothing left to do
    input logic          [ NUM_TRACKERS-1:0] hold_line,
    input logic          [RSVD_TRACKERS-1:0] binv_rel,
    input logic          [RSVD_TRACKERS-1:0] binv_unl,

    // HAZARD
    output logic             rel_valid,
    output logic [TRK_W-1:0] rel_trk,
    output logic             unl_valid,
    output logic [TRK_W-1:0] unl_trk,

    // I/O PORT AND MEMORY WRITES
    input  logic             wr_done_valid,
    input  logic [TRK_W-1:0] wr_done_trk,
    input  logic             wr_done_err,
    output logic             wr_ready_valid,
    output logic [TRK_W-1:0] wr_ready_trk,
    output logic             wr_ready_err,
    input  logic             wr_release_valid,
    input  logic [TRK_W-1:0] wr_release_trk,
    output logic             rd_ready_valid,
    output logic [TRK_W-1:0] rd_ready_trk,
    input  logic             rd_done_valid,
    input  logic [TRK_W-1:0] rd_done_trk,

    // TRACKER STATE
    output logic [NUM_TRACKERS-1:0] free,
    output logic [NUM_TRACKERS-1:0] free_early,  // without the read-done frees
    output logic [NUM_TRACKERS-1:0] rd_freeable,  // freed by a read-done event
    output logic [RSVD_TRACKERS-1:0] rsvd_rel_sent,
    output logic [NUM_TRACKERS-1:0] dma_read,
    output logic [NUM_TRACKERS-1:0] dma_write
);

  localparam int unsigned GEN_TRACKERS = NUM_TRACKERS - RSVD_TRACKERS;
  localparam int unsigned IDX_W = $clog2(NUM_TRACKERS);

  typedef logic [NUM_TRACKERS-1:0] vec_t;

  function automatic vec_t onehot(input logic valid, input logic [TRK_W-1:0] trk);
    return vec_t'(valid) << trk;
  endfunction

  // FLAGS
  vec_t rel_sent;
  vec_t ready_sent;
  vec_t order_ok;
  vec_t mwr_err;

  // EVENTS
  vec_t new_v;
  vec_t release_v;
  vec_t rd_done_v;
  vec_t wr_err_v;

  assign new_v     = onehot(new_valid, new_trk);
  assign release_v = onehot(wr_release_valid, wr_release_trk);
  assign rd_done_v = onehot(rd_done_valid, rd_done_trk);
  assign wr_err_v  = onehot(wr_done_valid && wr_done_err, wr_done_trk);

  // FINISHED TRACKERS
  vec_t finished;
  vec_t free_now;
  vec_t rel_req;

  // A DMA write that reported ready waits for the port's same-ID order.
  assign finished = idle & ~rel_sent & ~(ready_sent & ~order_ok);
  assign free_now = finished & ~hold_line;

  always_comb begin
    rel_req = finished & hold_line;
    for (int b = 0; b < RSVD_TRACKERS; b++) begin
      rel_req[GEN_TRACKERS+b] = binv_rel[b];
    end
  end

  // RELEASE AND UNLINK
  logic                            rel_arb_valid;
  vec_t                            rel_arb_grant;
  logic [$clog2(NUM_TRACKERS)-1:0] rel_arb_idx;
  logic                            unl_pick_valid;
  logic [              RSVD_W-1:0] unl_pick;
  logic                            rel_issue;

  always_comb begin
    unl_pick_valid = |binv_unl;
    unl_pick       = '0;
    for (int b = RSVD_TRACKERS - 1; b >= 0; b--) begin
      if (binv_unl[b]) unl_pick = RSVD_W'(b);
    end
  end

  // An unlink takes the cycle alone, so a release and an unlink never meet on one line.
  assign rel_issue = rel_arb_valid && !unl_pick_valid;

  lhn_rr_arb #(
      .N(NUM_TRACKERS)
  ) u_rel_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rel_req),
      .advance    (rel_issue),
      .grant      (rel_arb_grant),
      .grant_idx  (rel_arb_idx),
      .grant_valid(rel_arb_valid)
  );

  // A DMA write takes the arbiter twice: first to report ready to the port,
  // then to release once the port has sent its same-ID order.
  logic ready_issue;
  vec_t ready_grant_v;
  vec_t rel_grant_v;

  assign ready_issue = rel_issue && |(rel_arb_grant & dma_write & ~ready_sent);
  assign ready_grant_v = ready_issue ? rel_arb_grant : '0;

  assign rel_grant_v = (rel_issue && !ready_issue) ? rel_arb_grant : (unl_pick_valid ? onehot(
      1'b1, TRK_W'(GEN_TRACKERS) + TRK_W'(unl_pick)
  ) : '0);

  logic             rel_q_valid;
  logic [TRK_W-1:0] rel_q_trk;
  logic             unl_q_valid;
  logic [TRK_W-1:0] unl_q_trk;
  logic             ready_q_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rel_q_valid   <= 1'b0;
      rel_q_trk     <= '0;
      unl_q_valid   <= 1'b0;
      unl_q_trk     <= '0;
      ready_q_valid <= 1'b0;
    end else begin
      rel_q_valid   <= rel_issue && !ready_issue;
      rel_q_trk     <= TRK_W'(rel_arb_idx);
      unl_q_valid   <= unl_pick_valid;
      unl_q_trk     <= TRK_W'(GEN_TRACKERS) + TRK_W'(unl_pick);
      ready_q_valid <= ready_issue;
    end
  end

  assign rel_valid = rel_q_valid;
  assign rel_trk = rel_q_trk;
  assign unl_valid = unl_q_valid;
  assign unl_trk = unl_q_trk;

  // A tracker frees in the cycle its release or unlink is presented. A DMA
  // read keeps its buffer line after the release until the port has read it.
  assign free_early = onehot(
      rel_q_valid && !dma_read[IDX_W'(rel_q_trk)], rel_q_trk
  ) | onehot(
      unl_q_valid, unl_q_trk
  ) | free_now;
  assign rd_freeable = dma_read & rel_sent;
  assign free = free_early | (rd_done_v & rd_freeable);

  assign rsvd_rel_sent = rel_sent[NUM_TRACKERS-1:GEN_TRACKERS];

  // REPORTS TO THE I/O PORT
  assign wr_ready_valid = ready_q_valid;
  assign wr_ready_trk = rel_q_trk;
  assign wr_ready_err = mwr_err[IDX_W'(rel_q_trk)];
  assign rd_ready_valid = rel_q_valid && dma_read[IDX_W'(rel_q_trk)];
  assign rd_ready_trk = rel_q_trk;

  // FLAG UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rel_sent   <= '0;
      dma_read   <= '0;
      dma_write  <= '0;
      ready_sent <= '0;
      order_ok   <= '0;
      mwr_err    <= '0;
    end else begin
      rel_sent <= (rel_sent & ~free) | rel_grant_v;
      dma_read <= (dma_read & ~free) | ((new_dma == DMA_READ) ? new_v : '0);
      dma_write <= (dma_write & ~free) | ((new_dma == DMA_WRITE) ? new_v : '0);
      ready_sent <= (ready_sent & ~free) | ready_grant_v;
      order_ok <= (order_ok & ~free) | release_v;
      mwr_err <= (mwr_err & ~free) | wr_err_v;
    end
  end

endmodule
