// Data buffer jobs from the tracker (CompData out) and line events back.
interface lhn_dataout_if;
  import lhn_pkg::*;

  // COMPDATA JOB: both flits of the tracker's line go out on DAT
  logic                            cd_valid;
  logic                            cd_ready;
  logic           [     TRK_W-1:0] cd_trk;
  logic           [   AGENT_W-1:0] cd_agent;
  logic           [     TXN_W-1:0] cd_txn;
  lhn_state_e                      cd_state;

  // LINE EVENT: both flits of a message are stored in the buffer
  logic                            evt_valid;
  logic           [     TRK_W-1:0] evt_trk;
  lhn_buf_evt_e                    evt_kind;
  logic                            evt_poison;  // some word of the line is poisoned
  logic                            evt_cancel;  // WriteData without valid data, nothing stored
  logic                            evt_full;  // the DMA write covered all 64 bytes
  // The tracker's checker reads the sender, the tracker judged it on arrival.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [   AGENT_W-1:0] evt_agent;  // sender of a DAT-in message
  /* verilator lint_on UNUSEDSIGNAL */

  // ALLOCATION: the byte mask of the tracker's line starts empty
  logic                            al_valid;
  logic           [     TRK_W-1:0] al_trk;
  logic                            al_dma_write;

  // ATOMIC JOB: operation of the tracker's Atomic
  logic                            at_valid;
  logic           [     TRK_W-1:0] at_trk;
  lhn_atomic_op_e                  at_op;
  logic           [           2:0] at_size;
  logic           [LINE_OFS_W-1:0] at_offset;  // addr[5:0]

  // ATOMIC TAKE: the ALU took the operand, and its credit returns
  logic                            at_take_valid;
  logic           [     TRK_W-1:0] at_take_trk;

  // ATOMIC DONE: result in the line, old value queued for DAT out
  logic                            at_done_valid;
  logic           [     TRK_W-1:0] at_done_trk;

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
      output evt_cancel,
      output evt_full,
      output evt_agent,
      input al_valid,
      input al_trk,
      input al_dma_write,
      input at_valid,
      input at_trk,
      input at_op,
      input at_size,
      input at_offset,
      output at_take_valid,
      output at_take_trk,
      output at_done_valid,
      output at_done_trk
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
      input evt_cancel,
      input evt_full,
      input evt_agent,
      output al_valid,
      output al_trk,
      output al_dma_write,
      output at_valid,
      output at_trk,
      output at_op,
      output at_size,
      output at_offset,
      input at_take_valid,
      input at_take_trk,
      input at_done_valid,
      input at_done_trk
  );
endinterface
