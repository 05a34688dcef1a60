// Message fields of every tracker and the log of answers that no tracker waits for.
module lhn_tracker_fields
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128
) (
    input logic clk,
    input logic rst_n,

    // EVENTS
    input logic                         new_valid,
    input logic           [  TRK_W-1:0] new_trk,
    input logic           [AGENT_W-1:0] new_agent,
    input logic           [  TXN_W-1:0] new_txn,
    input lhn_action_t                  act,
    input logic                         done_valid,
    input logic                         done_ok,       // a tracker waits for the answers
    input logic           [  TRK_W-1:0] done_trk,
    input logic                         done_takes,
    input logic                         done_dirty,
    input logic                         ack_seen,
    input logic                         ack_ok_event,
    input lhn_rspi_flit_t               rsp_in_flit,
    input logic                         wd_stray,      // WriteData that no tracker waits for
    input logic           [  TRK_W-1:0] wd_trk,
    input logic           [AGENT_W-1:0] wd_agent,

    // FIELDS AND LOG
    output logic         [NUM_TRACKERS-1:0][AGENT_W-1:0] agent,
    output logic         [NUM_TRACKERS-1:0][  TXN_W-1:0] txn,
    output lhn_state_e   [NUM_TRACKERS-1:0]              cd_state,
    output lhn_rsp_op_e  [NUM_TRACKERS-1:0]              rsp_op,
    output lhn_state_e   [NUM_TRACKERS-1:0]              rsp_state,
    output logic         [NUM_TRACKERS-1:0][AGENT_W-1:0] snp_agent,
    output lhn_err_evt_t                                 err_ack,
    output lhn_err_evt_t                                 err_data,
    output lhn_err_evt_t                                 err_done
);

  // ENTRY FIELDS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      agent     <= '0;
      txn       <= '0;
      cd_state  <= '{default: ST_I};
      rsp_op    <= '{default: RSP_COMP};
      rsp_state <= '{default: ST_I};
      snp_agent <= '0;
    end else begin
      if (new_valid) begin
        agent[new_trk] <= new_agent;
        txn[new_trk]   <= new_txn;
      end
      if (act.valid && act.decided) begin
        cd_state[act.trk]  <= act.cd_state;
        rsp_op[act.trk]    <= act.rsp_op;
        rsp_state[act.trk] <= act.rsp_state;
        snp_agent[act.trk] <= act.snp_agent;
      end
      if (done_ok && done_takes && done_dirty) cd_state[done_trk] <= ST_M;
    end
  end

  // UNEXPECTED MESSAGES
  // CompAck, WriteData and snoop done arrive on separate channels, so each
  // has an event port of its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_ack  <= '0;
      err_data <= '0;
      err_done <= '0;
    end else begin
      err_ack        <= '0;
      err_ack.valid  <= ack_seen && !ack_ok_event;
      err_ack.code   <= ERR_UNEXPECTED;
      err_ack.agent  <= rsp_in_flit.src;
      err_ack.trk    <= rsp_in_flit.htrk;
      err_data       <= '0;
      err_data.valid <= wd_stray;
      err_data.code  <= ERR_UNEXPECTED;
      err_data.agent <= wd_agent;
      err_data.trk   <= wd_trk;
      err_done       <= '0;
      err_done.valid <= done_valid && !done_ok;
      err_done.code  <= ERR_UNEXPECTED;
      err_done.trk   <= done_trk;
    end
  end

  // UNUSED FIELDS
  logic unused_fields;
  assign unused_fields = ^{act, rsp_in_flit};

endmodule
