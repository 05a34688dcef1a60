// DAT-in intake of the data buffer: input register, FIFO and the head's way out.
module lhn_databuf_din
  import lhn_pkg::*;
#(
    parameter  int unsigned NUM_TRACKERS = 128,
    parameter  int unsigned RAM_W        = 292,
    parameter  int unsigned URGENT       = 4,
    localparam int unsigned DEPTH        = URGENT + 1,
    localparam int unsigned TRK_IDX_W    = $clog2(NUM_TRACKERS),
    localparam int unsigned ROW_IDX_W    = TRK_IDX_W - 1,
    localparam int unsigned BANK_IDX_W   = 2,
    localparam int unsigned COUNT_W      = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // DAT IN
    input logic          dat_in_valid,
    // The snoop unit reads the answer fields of the header.
    /* verilator lint_off UNUSEDSIGNAL */
    input lhn_dat_flit_t dat_in_flit,
    /* verilator lint_on UNUSEDSIGNAL */

    // VERDICTS AND DMA WRITE FLAG OF THE REGISTERED FLIT
    input  logic             wd_expected,     // WriteData that the tracker waits for
    input  logic             wd_operand,      // and the operand of an Atomic
    input  logic             sdata_expected,  // SnpRespData that the snoop unit waits for
    output logic [TRK_W-1:0] line_trk,
    input  logic             line_dma_write,

    // BANK PORT
    output logic                  req,
    output logic [BANK_IDX_W-1:0] bank,
    output logic [ ROW_IDX_W-1:0] row,
    output logic [     RAM_W-1:0] wdata,
    input  logic                  grant,
    output logic                  urgent,

    // HEAD
    output logic                      head_valid,
    output logic [         TRK_W-1:0] head_trk,
    output logic                      head_idx,
    output logic [       AGENT_W-1:0] head_agent,
    output logic [         TXN_W-1:0] head_txn,
    output logic                      head_dirty,
    output logic                      head_line_poison,  // some word of the message
    output logic [   FLIT_DATA_W-1:0] head_data,
    output logic [WORDS_PER_FLIT-1:0] head_poison,
    output logic                      operand_push,
    output logic                      snp_valid,         // SnpRespData at the head
    output logic                      snp_divert,        // for the merge queue

    // LINE EVENT
    output logic         evt_push,
    output lhn_buf_evt_e evt_kind,
    output logic         evt_cancel,

    output lhn_err_evt_t err,

    // CHECKER TAPS
    output logic               in_valid,     // push of an expected flit
    output logic               in_stray,     // flit dropped as unexpected
    output logic               push_ready,
    output logic               pop,
    output logic               head_atomic,
    output logic [COUNT_W-1:0] count
);

  typedef struct packed {
    logic [TRK_W-1:0]          trk;
    logic                      idx;
    lhn_buf_evt_e              kind;
    logic                      cancel;
    logic                      poisoned;  // some word of this flit
    logic                      dirty;
    logic                      atomic;    // operand for the ALU, not stored
    logic                      divert;    // snoop data for a DMA write line
    logic [AGENT_W-1:0]        agent;
    logic [TXN_W-1:0]          txn;
    logic [FLIT_DATA_W-1:0]    data;
    logic [WORDS_PER_FLIT-1:0] poison;
  } din_t;

  // INPUT REGISTER
  logic                              in_flit;  // SnpRespData or WriteData
  logic                              in_bad;
  logic         [         TRK_W-1:0] in_trk;
  logic                              in_idx;
  lhn_buf_evt_e                      in_kind;
  logic                              in_cancel;
  logic                              in_dirty;
  logic         [   FLIT_DATA_W-1:0] in_data;
  logic         [WORDS_PER_FLIT-1:0] in_poison;
  logic         [       AGENT_W-1:0] in_agent;
  logic         [         TXN_W-1:0] in_txn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flit <= 1'b0;
      in_bad  <= 1'b0;
    end else begin
      in_flit <= dat_in_valid && (dat_in_flit.opcode == DAT_SNP_RESP_DATA ||
                                  dat_in_flit.opcode == DAT_WRITE_DATA);
      in_bad <= dat_in_valid && dat_in_flit.opcode != DAT_SNP_RESP_DATA &&
          dat_in_flit.opcode != DAT_WRITE_DATA;
    end
  end

  always_ff @(posedge clk) begin
    if (dat_in_valid) begin
      in_trk    <= dat_in_flit.htrk;
      in_idx    <= dat_in_flit.idx;
      in_kind   <= dat_in_flit.opcode == DAT_WRITE_DATA ? EVT_WRITE_DATA : EVT_SNOOP_DATA;
      in_cancel <= dat_in_flit.opcode == DAT_WRITE_DATA && dat_in_flit.cancel;
      in_dirty  <= dat_in_flit.dirty;
      in_data   <= dat_in_flit.data;
      in_poison <= dat_in_flit.poison;
      in_agent  <= dat_in_flit.agent;
      in_txn    <= dat_in_flit.txn;
    end
  end

  assign line_trk = in_trk;

  // VERDICT
  // The tracker judges WriteData and the snoop unit judges SnpRespData on their
  // own registers of the same flit, in this cycle. A flit that neither expects
  // is dropped here and only logged by its judge, so it writes no bank, enters
  // neither the merge nor the operand queue and leaves the poison record alone.
  // Both judges take the two flits of a message together, so a line gets both
  // flits of a message or neither.
  logic in_write_data;
  logic in_expected;
  logic in_atomic;

  assign in_write_data = in_kind == EVT_WRITE_DATA;
  assign in_expected = in_write_data ? wd_expected : sdata_expected;
  assign in_atomic = in_write_data && wd_operand;
  assign in_valid = in_flit && in_expected;
  assign in_stray = in_flit && !in_expected;

  // FIFO
  // DAT in cannot be stalled. When this FIFO is half full its head wins its
  // bank over the round-robin, so it drains as fast as flits arrive. Atomic
  // operands and snoop data for DMA write lines leave the head at once for
  // queues of their own, whose room the tracker reserves.
  din_t                    push_data;
  din_t                    head;
  logic [NUM_TRACKERS-1:0] poison_saved;

  always_comb begin
    push_data.trk      = in_trk;
    push_data.idx      = in_idx;
    push_data.kind     = in_kind;
    push_data.cancel   = in_cancel && !in_atomic;
    push_data.poisoned = |in_poison;
    push_data.dirty    = in_dirty;
    push_data.atomic   = in_atomic;
    push_data.divert   = !in_write_data && line_dma_write;
    push_data.agent    = in_agent;
    push_data.txn      = in_txn;
    push_data.data     = in_data;
    push_data.poison   = in_poison;
  end

  lhn_fifo #(
      .WIDTH($bits(din_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(in_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (head_valid),
      .pop_ready (pop),
      .pop_data  (head),
      .count     (count)
  );

  assign urgent = count >= COUNT_W'(URGENT);

  // HEAD
  // The line-event FIFO never holds more than two of its four events, because
  // the merge event yields to it from two on, so a flit never waits for event room.
  assign req = head_valid && !head.cancel && !head.atomic && !head.divert;
  assign bank = {head.trk[0], head.idx};
  assign row = head.trk[TRK_IDX_W-1:1];

  // A cancelled WriteData flit writes nothing and only needs room for its event.
  // Snoop data for a DMA write line goes to the merge queue, whose line event
  // follows the merged write.
  assign pop = head_valid && (head.divert || head.atomic || head.cancel || grant);
  assign evt_push = pop && head.idx && !head.atomic && !head.divert;
  assign evt_kind = head.kind;
  assign evt_cancel = head.cancel;

  assign operand_push = head_valid && head.atomic;
  assign snp_valid = head_valid && head.kind == EVT_SNOOP_DATA && !head.atomic;
  assign snp_divert = head_valid && head.divert;
  assign head_atomic = head.atomic;

  assign head_trk = head.trk;
  assign head_idx = head.idx;
  assign head_agent = head.agent;
  assign head_txn = head.txn;
  assign head_dirty = head.dirty;
  assign head_data = head.data;
  assign head_poison = head.poison;
  assign head_line_poison = head.poisoned || poison_saved[head.trk[TRK_IDX_W-1:0]];

  // The head is encoded on its way to the bank. The FIFO keeps the flit as it
  // came, which saves the check bits of every entry.
  lhn_databuf_enc u_enc (
      .data  (head.data),
      .poison(head.poison),
      .row   (wdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison_saved <= '0;
    end else if (pop && !head.idx && !head.atomic) begin
      poison_saved[head.trk[TRK_IDX_W-1:0]] <= head.poisoned;
    end
  end

  // BAD OPCODE
  always_comb begin
    err       = '0;
    err.valid = in_bad;
    err.code  = ERR_BAD_OPCODE;
    err.agent = in_agent;
    err.trk   = in_trk;
  end

endmodule
