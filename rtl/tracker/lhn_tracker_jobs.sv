// Memory read and write jobs and CompData jobs from the tracker entries.
module lhn_tracker_jobs
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128
) (
    input logic clk,
    input logic rst_n,

    // LINE COPY FOR MEMORY JOBS
    input logic                                 new_valid,
    input logic [        TRK_W-1:0]             new_trk,
    input logic [       LINE_W-1:0]             new_line,
    input logic [RSVD_TRACKERS-1:0][LINE_W-1:0] rsvd_line,

    // READY ENTRIES
    input logic       [NUM_TRACKERS-1:0]              mrd_go,
    input logic       [NUM_TRACKERS-1:0]              mwr_go,
    input logic       [NUM_TRACKERS-1:0]              cd_go,
    input logic       [NUM_TRACKERS-1:0][AGENT_W-1:0] agent,
    input logic       [NUM_TRACKERS-1:0][  TXN_W-1:0] txn,
    input lhn_state_e [NUM_TRACKERS-1:0]              cd_state,

    // MEMORY PORT
    output logic                    mem_rd_valid,
    input  logic                    mem_rd_ready,
    output logic [       TRK_W-1:0] mem_rd_trk,
    output logic [      LINE_W-1:0] mem_rd_line,
    output logic                    mem_wr_valid,
    input  logic                    mem_wr_ready,
    output logic [       TRK_W-1:0] mem_wr_trk,
    output logic [      LINE_W-1:0] mem_wr_line,
    output logic [2*FLIT_BYTES-1:0] mem_wr_strb,

    // DATA BUFFER
    output logic                     cd_valid,
    input  logic                     cd_ready,
    output logic       [  TRK_W-1:0] cd_trk,
    output logic       [AGENT_W-1:0] cd_agent,
    output logic       [  TXN_W-1:0] cd_txn,
    output lhn_state_e               cd_out_state,

    // GRANTS BACK TO THE TABLE
    output logic             mem_grant_valid,
    output logic [TRK_W-1:0] mem_grant_trk,
    output logic             mem_grant_write,
    output logic             cd_grant_valid,
    output logic [TRK_W-1:0] cd_grant_trk
);

  localparam int unsigned IDX_W = $clog2(NUM_TRACKERS);
  localparam int unsigned GEN_TRACKERS = NUM_TRACKERS - RSVD_TRACKERS;

  // MEMORY JOB SELECT
  logic                    mem_arb_valid;
  logic [NUM_TRACKERS-1:0] mem_arb_grant;
  logic [       IDX_W-1:0] mem_arb_idx;
  logic                    mem_load;
  logic                    sel_valid;
  logic [       TRK_W-1:0] sel_trk;
  logic                    sel_write;
  logic                    sel_move;
  logic [      LINE_W-1:0] line_rdata;
  logic [      LINE_W-1:0] sel_line;
  logic [      RSVD_W-1:0] sel_rsvd;

  lhn_rr_arb #(
      .N(NUM_TRACKERS)
  ) u_mem_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (mrd_go | mwr_go),
      .advance    (mem_load),
      .grant      (mem_arb_grant),
      .grant_idx  (mem_arb_idx),
      .grant_valid(mem_arb_valid)
  );

  assign sel_move = sel_valid && (sel_write ? (!mem_wr_valid || mem_wr_ready) :
                                              (!mem_rd_valid || mem_rd_ready));
  assign mem_load = mem_arb_valid && (!sel_valid || sel_move);

  // A read is served before a write when one entry has both.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
      sel_trk   <= '0;
      sel_write <= 1'b0;
    end else if (mem_load) begin
      sel_valid <= 1'b1;
      sel_trk   <= TRK_W'(mem_arb_idx);
      sel_write <= !(|(mrd_go & mem_arb_grant));
    end else if (sel_move) begin
      sel_valid <= 1'b0;
    end
  end

  assign mem_grant_valid = mem_load;
  assign mem_grant_trk   = TRK_W'(mem_arb_idx);
  assign mem_grant_write = !(|(mrd_go & mem_arb_grant));

  lhn_ram_1r1w #(
      .DEPTH(NUM_TRACKERS),
      .WIDTH(LINE_W)
  ) u_line (
      .clk  (clk),
      .wen  (new_valid),
      .waddr(IDX_W'(new_trk)),
      .wdata(new_line),
      .ren  (mem_load || sel_valid),
      .raddr(mem_load ? mem_arb_idx : IDX_W'(sel_trk)),
      .rdata(line_rdata)
  );

  assign sel_rsvd = RSVD_W'(sel_trk - TRK_W'(GEN_TRACKERS));
  assign sel_line = (int'(sel_trk) >= int'(GEN_TRACKERS)) ? rsvd_line[sel_rsvd] : line_rdata;

  // MEMORY JOB REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_rd_valid <= 1'b0;
      mem_rd_trk   <= '0;
      mem_rd_line  <= '0;
    end else if (sel_move && !sel_write) begin
      mem_rd_valid <= 1'b1;
      mem_rd_trk   <= sel_trk;
      mem_rd_line  <= sel_line;
    end else if (mem_rd_ready) begin
      mem_rd_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_wr_valid <= 1'b0;
      mem_wr_trk   <= '0;
      mem_wr_line  <= '0;
    end else if (sel_move && sel_write) begin
      mem_wr_valid <= 1'b1;
      mem_wr_trk   <= sel_trk;
      mem_wr_line  <= sel_line;
    end else if (mem_wr_ready) begin
      mem_wr_valid <= 1'b0;
    end
  end

  assign mem_wr_strb = '1;

  // COMPDATA JOB
  logic                    cd_arb_valid;
  logic [NUM_TRACKERS-1:0] cd_arb_grant;
  logic [       IDX_W-1:0] cd_arb_idx;
  logic                    cd_load;

  lhn_rr_arb #(
      .N(NUM_TRACKERS)
  ) u_cd_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (cd_go),
      .advance    (cd_load),
      .grant      (cd_arb_grant),
      .grant_idx  (cd_arb_idx),
      .grant_valid(cd_arb_valid)
  );

  assign cd_load        = cd_arb_valid && (!cd_valid || cd_ready);
  assign cd_grant_valid = cd_load;
  assign cd_grant_trk   = TRK_W'(cd_arb_idx);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cd_valid     <= 1'b0;
      cd_trk       <= '0;
      cd_agent     <= '0;
      cd_txn       <= '0;
      cd_out_state <= ST_I;
    end else if (cd_load) begin
      cd_valid     <= 1'b1;
      cd_trk       <= TRK_W'(cd_arb_idx);
      cd_agent     <= agent[cd_arb_idx];
      cd_txn       <= txn[cd_arb_idx];
      cd_out_state <= cd_state[cd_arb_idx];
    end else if (cd_ready) begin
      cd_valid <= 1'b0;
    end
  end

  // UNUSED
  logic unused_grant;
  assign unused_grant = ^cd_arb_grant;

endmodule
