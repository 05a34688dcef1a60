// Assertions for the data buffer.
module lhn_databuf_chk
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128,
    parameter int unsigned NUM_PORTS    = 7
) (
    input logic clk,
    input logic rst_n,

    // HANDSHAKES
    input logic                            cd_valid,
    input logic                            cd_ready,
    input logic       [         TRK_W-1:0] cd_trk,
    input logic       [       AGENT_W-1:0] cd_agent,
    input logic       [         TXN_W-1:0] cd_txn,
    input lhn_state_e                      cd_state,
    input logic                            rdata_valid,
    input logic                            rdata_ready,
    input logic       [         TRK_W-1:0] rdata_trk,
    input logic                            rdata_idx,
    input logic       [   FLIT_DATA_W-1:0] rdata_data,
    input logic       [WORDS_PER_FLIT-1:0] rdata_poison,
    input logic                            wreq_valid,
    input logic                            wreq_ready,
    input logic       [         TRK_W-1:0] wreq_trk,
    input logic                            wreq_idx,
    input logic                            wrsp_valid,
    input logic                            wrsp_ready,
    input logic       [   FLIT_DATA_W-1:0] wrsp_data,
    input logic       [WORDS_PER_FLIT-1:0] wrsp_poison,

    // FIFOS
    input logic din_push,
    input logic din_push_ready,
    input logic din_evt_push,
    input logic din_evt_push_ready,
    input logic mem_evt_push,
    input logic mem_evt_push_ready,
    input logic out_push,
    input logic out_push_ready,
    input logic wr_push,
    input logic wr_push_ready,
    input logic [5:0] err_push,
    input logic [5:0] err_push_ready,

    // BANKS AND LINK
    input logic [ NUM_PORTS-1:0] port_req,
    input logic [ NUM_PORTS-1:0] port_grant,
    input logic [ NUM_PORTS-1:0] bank_grant  [4],
    input logic [LINK_CRD_W-1:0] credits,
    input logic                  dat_out_lcrd,
    input logic                  send,

    // DAT IN OPCODES
    input logic          dat_in_valid,
    input lhn_dat_op_e   dat_in_op,
    input logic          err_valid,
    input lhn_err_code_e err_code
);

  localparam logic [LINK_CRD_W-1:0] CREDIT_MAX = '1;

  // HANDSHAKES
  a_cd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cd_valid && !cd_ready |=> cd_valid && $stable(
      cd_trk
  ) && $stable(
      cd_agent
  ) && $stable(
      cd_txn
  ) && $stable(
      cd_state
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

  a_cd_trk_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) cd_valid |-> 32'(cd_trk) < NUM_TRACKERS);

  // FIFOS NEVER OVERFLOW
  a_din_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) din_push |-> din_push_ready);

  a_din_evt_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) din_evt_push |-> din_evt_push_ready);

  a_mem_evt_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) mem_evt_push |-> mem_evt_push_ready);

  a_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_push_ready);

  a_wr_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_push |-> wr_push_ready);

  // Every error event reaches the log.
  a_err_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) (err_push & ~err_push_ready) == '0);

  // A flit with a bad opcode stores nothing, and its event goes ahead of the queued ones.
  a_dat_bad_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_in_valid && dat_in_op != DAT_SNP_RESP_DATA && dat_in_op != DAT_WRITE_DATA |=>
      !din_push ##1 err_valid && err_code == ERR_BAD_OPCODE);

  // BANK ARBITRATION
  for (genvar b = 0; b < 4; b++) begin : g_bank
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_grant[b]));
  end

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (port_grant & ~port_req) == '0);

  // DAT OUT CREDITS
  a_send_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> credits != '0);

  a_credit_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_out_lcrd && credits == CREDIT_MAX |-> send);

endmodule
