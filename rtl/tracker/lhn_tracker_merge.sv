// Merge credits of DMA partial writes whose snoops may return data.
module lhn_tracker_merge
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
#(
    parameter  int unsigned NUM_TRACKERS = 128,
    localparam int unsigned CRD_W        = $clog2(DMA_MERGE_LINES + 1)
) (
    input logic clk,
    input logic rst_n,

    // P6 DECISION
    input lhn_action_t act,

    // SNOOP ANSWERS AND SNOOP DATA EVENTS
    input logic                    done_valid,
    input logic [       TRK_W-1:0] done_trk,
    input logic                    done_data,
    input logic                    sdata_valid,
    input logic [       TRK_W-1:0] sdata_trk,
    input logic [NUM_TRACKERS-1:0] w_snp,
    input logic [NUM_TRACKERS-1:0] sdata_got,

    output logic                    room,        // for the pass in P5
    output logic                    wake_valid,
    output logic [       TRK_W-1:0] wake_trk,
    output logic [       CRD_W-1:0] count,
    output logic [NUM_TRACKERS-1:0] held,
    output logic                    ret_done,
    output logic                    ret_data
);

  localparam int unsigned IDX_W = $clog2(NUM_TRACKERS);

  typedef logic [NUM_TRACKERS-1:0] vec_t;

  // TAKE
  logic take;
  logic park;
  vec_t take_v;
  vec_t park_v;

  assign take   = act.valid && act.merge_take;
  assign park   = act.valid && act.merge_park;
  assign take_v = vec_t'(take) << act.trk;
  assign park_v = vec_t'(park) << act.trk;

  // The take in P6 is not in the count yet.
  assign room   = (32'(count) + 32'(take)) < DMA_MERGE_LINES;

  // RETURN
  // A credit returns when the last answer and the merged data are both in.
  // When they come in the same cycle, the answer returns it.
  vec_t ret_v;

  assign ret_done = done_valid && w_snp[IDX_W'(done_trk)] && held[IDX_W'(done_trk)] &&
      (!done_data || sdata_got[IDX_W'(done_trk)] || (sdata_valid && sdata_trk == done_trk));
  assign ret_data = sdata_valid && held[IDX_W'(sdata_trk)] && !w_snp[IDX_W'(sdata_trk)];
  assign ret_v = (vec_t'(ret_done) << done_trk) | (vec_t'(ret_data) << sdata_trk);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held  <= '0;
      count <= '0;
    end else begin
      held  <= (held & ~ret_v) | take_v;
      count <= count + CRD_W'(take) - CRD_W'(ret_done) - CRD_W'(ret_data);
    end
  end

  // WAKE
  // Every returned credit wakes one parked write. A write that parks while a
  // credit comes back is in P6 or has just set its flag, so a wake owed from
  // that return is kept while any write waits, and dropped otherwise.
  vec_t             waiting;
  vec_t             cand;
  vec_t             wake_grant;
  logic [IDX_W-1:0] wake_idx;
  logic             wake_any;
  logic [CRD_W-1:0] owed;
  logic [  CRD_W:0] owed_sum;

  assign cand = waiting | park_v;

  lhn_rr_arb #(
      .N(NUM_TRACKERS)
  ) u_wake_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (cand),
      .advance    (wake_valid),
      .grant      (wake_grant),
      .grant_idx  (wake_idx),
      .grant_valid(wake_any)
  );

  assign wake_valid = wake_any && owed != '0;
  assign wake_trk = TRK_W'(wake_idx);
  assign owed_sum   = (CRD_W + 1)'(owed) - (CRD_W + 1)'(wake_valid) + (CRD_W + 1)'(ret_done) +
      (CRD_W + 1)'(ret_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
      owed    <= '0;
    end else begin
      waiting <= cand & ~(wake_valid ? wake_grant : '0);
      if (!wake_any) owed <= CRD_W'(ret_done) + CRD_W'(ret_data);
      else if (owed_sum > (CRD_W + 1)'(DMA_MERGE_LINES)) owed <= CRD_W'(DMA_MERGE_LINES);
      else owed <= CRD_W'(owed_sum);
    end
  end

  // UNUSED FIELDS
  logic unused_fields;
  assign unused_fields = ^{act};

endmodule
