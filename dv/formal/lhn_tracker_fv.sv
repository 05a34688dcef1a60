// Proof harness for the tracker pool: no tracker allocated twice, reserved trackers for back-invalidations only.
module lhn_tracker_fv
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 8,
    parameter int unsigned NUM_AGENTS   = 2,
    parameter int unsigned FILTER_SETS  = 16
) (
    input logic           clk,
    input logic           rst_n,
    input logic           rsp_in_valid,
    input lhn_rspi_flit_t rsp_in_flit,
    input logic           dat_in_valid,
    input lhn_dat_flit_t  dat_in_flit,
    input logic           rsp_out_lcrd
);

  localparam int unsigned GEN_TRACKERS = NUM_TRACKERS - RSVD_TRACKERS;

  // Every input of the tracker that comes through an interface is left
  // undriven here and becomes a free input of the proof.
  lhn_ingress_if p1 ();
  lhn_hazard_if hzd ();
  lhn_filter_if flt ();
  lhn_snoop_if snp ();
  lhn_mem_if mem ();
  lhn_dataout_if dout ();
  lhn_datin_if datin ();
  lhn_csr_if csr ();
  lhn_dma_if dma ();
  lhn_walk_if walk ();

  logic          rsp_out_valid;
  lhn_rsp_flit_t rsp_out_flit;

  lhn_tracker #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .NUM_AGENTS  (NUM_AGENTS),
      .FILTER_SETS (FILTER_SETS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .p1           (p1),
      .hzd          (hzd),
      .flt          (flt),
      .snp          (snp),
      .mem          (mem),
      .dout         (dout),
      .datin        (datin),
      .csr          (csr),
      .dma          (dma),
      .walk         (walk),
      .rsp_in_valid (rsp_in_valid),
      .rsp_in_flit  (rsp_in_flit),
      .dat_in_valid (dat_in_valid),
      .dat_in_flit  (dat_in_flit),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_flit (rsp_out_flit),
      .rsp_out_lcrd (rsp_out_lcrd)
  );

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // PROPERTIES
  // A new request or DMA burst takes a free general tracker, and a
  // back-invalidation takes a free reserved one. No other path sets alloc.
  logic [NUM_TRACKERS-1:0] alloc_q;
  logic [NUM_TRACKERS-1:0] taken_q;
  logic [NUM_TRACKERS-1:0] taken;
  logic [NUM_TRACKERS-1:0] binv_taken;

  always_comb begin
    taken = '0;
    binv_taken = '0;
    if (dut.new_valid) taken[dut.new_trk] = 1'b1;
    if (dut.act.valid && dut.act.binv_alloc) binv_taken[GEN_TRACKERS+dut.act.binv_idx] = 1'b1;
  end

  always_ff @(posedge clk) begin
    alloc_q <= dut.alloc;
    taken_q <= taken | binv_taken;
  end

  always_comb begin
    if (started && rst_n) begin
      if (dut.new_valid) begin
        a_new_general : assert (32'(dut.new_trk) < GEN_TRACKERS);
        a_new_free : assert (!dut.alloc[dut.new_trk]);
      end
      if (dut.act.valid && dut.act.binv_alloc) begin
        a_binv_free : assert (!dut.alloc[GEN_TRACKERS+dut.act.binv_idx]);
      end
      // The back-invalidation records and the table agree on the reserved trackers.
      a_rsvd_views : assert (dut.alloc[NUM_TRACKERS-1:GEN_TRACKERS] == dut.rsvd_alloc);
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n && $past(rst_n)) begin
      a_alloc_source : assert ((dut.alloc & ~alloc_q & ~taken_q) == '0);
    end
  end

endmodule
