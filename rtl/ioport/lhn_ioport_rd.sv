// R side of the I/O port: read bursts stepped through the buffer line and answered on R.
module lhn_ioport_rd
  import lhn_pkg::*;
  import lhn_ioport_pkg::*;
#(
    parameter  int unsigned S_AXI_ID_W = 8,
    localparam int unsigned SLOTS      = DMA_QUOTA
) (
    input logic clk,
    input logic rst_n,

    // AXI4 R
    output logic [ S_AXI_ID_W-1:0] s_axi_rid,
    output logic [FLIT_DATA_W-1:0] s_axi_rdata,
    output logic [            1:0] s_axi_rresp,
    output logic                   s_axi_rlast,
    output logic                   s_axi_rvalid,
    input  logic                   s_axi_rready,

    // READS IN SAME-ID ORDER
    input  logic                        issue_valid,
    output logic                        issue_ready,
    input  logic       [    SLOT_W-1:0] issue_slot,
    input  logic       [S_AXI_ID_W-1:0] issue_id,
    input  lhn_burst_t                  rd_burst   [SLOTS],
    input  logic       [     TRK_W-1:0] rd_trk     [SLOTS],

    // BUFFER READS
    output logic                      br_req_valid,
    input  logic                      br_req_ready,
    output logic [         TRK_W-1:0] br_req_trk,
    output logic                      br_req_idx,
    input  logic                      br_rsp_valid,
    output logic                      br_rsp_ready,
    input  logic [   FLIT_DATA_W-1:0] br_rsp_data,
    input  logic [WORDS_PER_FLIT-1:0] br_rsp_poison,

    // LAST BEAT TAKEN
    output logic              r_done,
    output logic [SLOT_W-1:0] r_slot,
    output logic              done_valid,  // a served read, not SLVERR
    output logic [ TRK_W-1:0] done_trk
);

  // A beat is held for four cycles from its buffer request to its R handshake
  // (the buffer's request FIFO, bank read, answer FIFO and the answer FIFO
  // here), so five entries keep one beat a cycle with one cycle to spare for a
  // bank conflict.
  localparam int unsigned BEAT_DEPTH = 5;

  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    logic [S_AXI_ID_W-1:0]     id;
    logic                      last;
    logic                      err;
    logic [WORDS_PER_FLIT-1:0] words;  // words the beat covers
    slot_t                     slot;
    logic [TRK_W-1:0]          trk;
  } beat_t;

  typedef struct packed {
    logic [FLIT_DATA_W-1:0]    data;
    logic [WORDS_PER_FLIT-1:0] poison;
  } rsp_t;

  // FIFO FILL, READ BY THE BOUND CHECKER
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(BEAT_DEPTH+1)-1:0] beat_count;
  logic       [$clog2(BEAT_DEPTH+1)-1:0] rsp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                  r_accept;

  // R BEATS OUT OF THE BUFFER
  logic                                  r_cur_valid;
  slot_t                                 r_cur_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  lhn_burst_t                            r_cur;  // offset stepped in r_offset
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [               TRK_W-1:0] r_cur_trk;
  logic       [          S_AXI_ID_W-1:0] r_cur_id;
  logic       [               OFS_W-1:0] r_offset;
  logic       [                     7:0] r_beat;
  logic                                  r_last;
  logic                                  r_step;
  logic                                  beat_push_ready;
  beat_t                                 beat_push;
  beat_t                                 beat_head;
  logic                                  beat_head_valid;
  rsp_t                                  rsp_push;
  rsp_t                                  rsp_head;
  logic                                  rsp_head_valid;

  assign r_last = (r_beat == r_cur.len);
  assign r_step = r_cur_valid && beat_push_ready && (r_cur.err || br_req_ready);
  assign issue_ready = !r_cur_valid || (r_step && r_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_cur_valid <= 1'b0;
    end else if (issue_valid && issue_ready) begin
      r_cur_valid <= 1'b1;
    end else if (r_step && r_last) begin
      r_cur_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid && issue_ready) begin
      r_cur_slot <= issue_slot;
      r_cur      <= rd_burst[issue_slot];
      r_cur_trk  <= rd_trk[issue_slot];
      r_cur_id   <= issue_id;
      r_offset   <= rd_burst[issue_slot].offset;
      r_beat     <= '0;
    end else if (r_step) begin
      r_offset <= next_offset(r_offset, r_cur.size, r_cur.wrap, r_cur.wrap_mask);
      r_beat   <= r_beat + 1'b1;
    end
  end

  always_comb begin
    beat_push       = '0;
    beat_push.id    = r_cur_id;
    beat_push.last  = r_last;
    beat_push.err   = r_cur.err;
    beat_push.words = lane_words(lane_mask(r_offset[4:0], r_cur.size));
    beat_push.slot  = r_cur_slot;
    beat_push.trk   = r_cur_trk;
  end

  assign br_req_valid = r_cur_valid && !r_cur.err && beat_push_ready;
  assign br_req_trk   = r_cur_trk;
  assign br_req_idx   = r_offset[OFS_W-1];

  // Room in the beat FIFO is room for the buffer's answer, because the answer
  // FIFO is as deep and holds answers of queued beats only.
  lhn_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(r_step),
      .push_ready(beat_push_ready),
      .push_data(beat_push),
      .pop_valid(beat_head_valid),
      .pop_ready(r_accept),
      .pop_data(beat_head),
      .count(beat_count)
  );

  lhn_fifo #(
      .WIDTH($bits(rsp_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(br_rsp_valid),
      .push_ready(br_rsp_ready),
      .push_data (rsp_push),
      .pop_valid (rsp_head_valid),
      .pop_ready (r_accept && !beat_head.err),
      .pop_data  (rsp_head),
      .count     (rsp_count)
  );

  assign rsp_push = '{data: br_rsp_data, poison: br_rsp_poison};

  // R OUT
  assign s_axi_rvalid = beat_head_valid && (beat_head.err || rsp_head_valid);
  assign s_axi_rid = beat_head.id;
  assign s_axi_rdata = beat_head.err ? '0 : rsp_head.data;
  assign s_axi_rresp = (beat_head.err || (|(rsp_head.poison & beat_head.words))) ?
      RESP_SLVERR : RESP_OKAY;
  assign s_axi_rlast = beat_head.last;
  assign r_accept = s_axi_rvalid && s_axi_rready;
  assign r_done = r_accept && beat_head.last;
  assign r_slot = beat_head.slot;

  assign done_valid = r_done && !beat_head.err;
  assign done_trk = beat_head.trk;

endmodule
