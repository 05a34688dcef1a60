// Data buffer jobs from the tracker (CompData out) and line events back.
interface lhn_dataout_if;
  import lhn_pkg::*;

  // COMPDATA JOB: both flits of the tracker's line go out on DAT
  logic                       cd_valid;
  logic                       cd_ready;
  logic         [  TRK_W-1:0] cd_trk;
  logic         [AGENT_W-1:0] cd_agent;
  logic         [  TXN_W-1:0] cd_txn;
  lhn_state_e                 cd_state;

  // LINE EVENT: both flits of a message are stored in the buffer
  logic                       evt_valid;
  logic         [  TRK_W-1:0] evt_trk;
  lhn_buf_evt_e               evt_kind;
  logic                       evt_poison;  // some word of the line is poisoned
  logic                       evt_cancel;  // WriteData without valid data, nothing stored

  modport buffer(
      input cd_valid,
      output cd_ready,
      input cd_trk,
      input cd_agent,
      input cd_txn,
      input cd_state,
      output evt_valid,
      output evt_trk,
      output evt_kind,
      output evt_poison,
      output evt_cancel
  );

  modport tracker(
      output cd_valid,
      input cd_ready,
      output cd_trk,
      output cd_agent,
      output cd_txn,
      output cd_state,
      input evt_valid,
      input evt_trk,
      input evt_kind,
      input evt_poison,
      input evt_cancel
  );
endinterface
