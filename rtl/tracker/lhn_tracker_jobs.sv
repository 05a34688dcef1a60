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
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned USED_W = COUNT_W + 1;

  typedef struct packed {
    logic [TRK_W-1:0]  trk;
    logic [LINE_W-1:0] line;
  } job_t;

  // READ AND WRITE CANDIDATES
  logic [NUM_TRACKERS-1:0] wr_req;
  logic                    rd_arb_valid;
  logic [NUM_TRACKERS-1:0] rd_arb_grant;
  logic [       IDX_W-1:0] rd_arb_idx;
  logic                    wr_arb_valid;
  logic [NUM_TRACKERS-1:0] wr_arb_grant;
  logic [       IDX_W-1:0] wr_arb_idx;
  logic                    rd_load;
  logic                    wr_load;

  // A read is served before a write when one entry has both.
  assign wr_req = mwr_go & ~mrd_go;

  lhn_rr_arb #(
      .N(NUM_TRACKERS)
  ) u_rd_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (mrd_go),
      .advance    (rd_load),
      .grant      (rd_arb_grant),
      .grant_idx  (rd_arb_idx),
      .grant_valid(rd_arb_valid)
  );

  lhn_rr_arb #(
      .N(NUM_TRACKERS)
  ) u_wr_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (wr_req),
      .advance    (wr_load),
      .grant      (wr_arb_grant),
      .grant_idx  (wr_arb_idx),
      .grant_valid(wr_arb_valid)
  );

  // ROOM ON EACH PATH
  // A job is granted only while its queue can take it besides the job in the
  // fetch stage, so a fetched job never waits and the line is read once.
  logic               fetch_valid;
  logic               fetch_write;
  logic [  TRK_W-1:0] fetch_trk;
  logic [COUNT_W-1:0] rd_count;
  logic [COUNT_W-1:0] wr_count;
  logic [ USED_W-1:0] rd_used;
  logic [ USED_W-1:0] wr_used;
  logic               rd_room;
  logic               wr_room;

  assign rd_used = USED_W'(rd_count) + USED_W'(fetch_valid && !fetch_write);
  assign wr_used = USED_W'(wr_count) + USED_W'(fetch_valid && fetch_write);
  assign rd_room = rd_used < USED_W'(QUEUE_DEPTH);
  assign wr_room = wr_used < USED_W'(QUEUE_DEPTH);

  // ONE GRANT A CYCLE
  // The line RAM has one read port, so reads and writes take turns when both
  // have a job and room. A path without room never holds the other.
  logic rd_ok;
  logic wr_ok;
  logic write_turn;
  logic [IDX_W-1:0] load_idx;

  assign rd_ok    = rd_arb_valid && rd_room;
  assign wr_ok    = wr_arb_valid && wr_room;
  assign wr_load  = wr_ok && (!rd_ok || write_turn);
  assign rd_load  = rd_ok && !wr_load;
  assign load_idx = wr_load ? wr_arb_idx : rd_arb_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_turn <= 1'b0;
    end else if (rd_load) begin
      write_turn <= 1'b1;
    end else if (wr_load) begin
      write_turn <= 1'b0;
    end
  end

  assign mem_grant_valid = rd_load || wr_load;
  assign mem_grant_trk   = TRK_W'(load_idx);
  assign mem_grant_write = wr_load;

  // LINE FETCH
  logic [LINE_W-1:0] line_rdata;
  logic [RSVD_W-1:0] fetch_rsvd;
  job_t              fetch_job;

  lhn_ram_1r1w #(
      .DEPTH(NUM_TRACKERS),
      .WIDTH(LINE_W)
  ) u_line (
      .clk  (clk),
      .wen  (new_valid),
      .waddr(IDX_W'(new_trk)),
      .wdata(new_line),
      .ren  (mem_grant_valid),
      .raddr(load_idx),
      .rdata(line_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
      fetch_write <= 1'b0;
      fetch_trk   <= '0;
    end else begin
      fetch_valid <= mem_grant_valid;
      fetch_write <= wr_load;
      fetch_trk   <= TRK_W'(load_idx);
    end
  end

  assign fetch_rsvd = RSVD_W'(fetch_trk - TRK_W'(GEN_TRACKERS));
  assign fetch_job.trk = fetch_trk;
  assign fetch_job.line = (int'(fetch_trk) >= int'(GEN_TRACKERS)) ? rsvd_line[fetch_rsvd] :
      line_rdata;

  // READ AND WRITE QUEUES
  logic rd_push_ready;
  logic wr_push_ready;
  job_t rd_head;
  job_t wr_head;

  lhn_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_rd_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fetch_valid && !fetch_write),
      .push_ready(rd_push_ready),
      .push_data (fetch_job),
      .pop_valid (mem_rd_valid),
      .pop_ready (mem_rd_ready),
      .pop_data  (rd_head),
      .count     (rd_count)
  );

  lhn_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_wr_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fetch_valid && fetch_write),
      .push_ready(wr_push_ready),
      .push_data (fetch_job),
      .pop_valid (mem_wr_valid),
      .pop_ready (mem_wr_ready),
      .pop_data  (wr_head),
      .count     (wr_count)
  );

  assign mem_rd_trk  = rd_head.trk;
  assign mem_rd_line = rd_head.line;
  assign mem_wr_trk  = wr_head.trk;
  assign mem_wr_line = wr_head.line;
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
  // The push ready of the queues is read by the bound checker only.
  logic unused_grant;
  assign unused_grant = ^{cd_arb_grant, rd_arb_grant, wr_arb_grant, rd_push_ready, wr_push_ready};

endmodule
