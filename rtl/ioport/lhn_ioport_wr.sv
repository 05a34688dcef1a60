// W side of the I/O port: W beats in AW order, stepped through their bursts into the buffer.
module lhn_ioport_wr
  import lhn_pkg::*;
  import lhn_ioport_pkg::*;
#(
    localparam int unsigned SLOTS  = DMA_QUOTA,
    localparam int unsigned HELD_W = $clog2(DMA_QUOTA + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // AXI4 W
    input  logic [FLIT_DATA_W-1:0] s_axi_wdata,
    input  logic [ FLIT_BYTES-1:0] s_axi_wstrb,
    input  logic                   s_axi_wlast,
    input  logic                   s_axi_wvalid,
    output logic                   s_axi_wready,

    // ACCEPTED WRITES, IN AW ORDER
    input  logic                    aw_accept,
    input  logic                    aw_pop,
    input  logic       [SLOT_W-1:0] aw_slot,
    input  lhn_burst_t              aw_burst,
    output logic                    wq_push_ready,
    input  logic       [ SLOTS-1:0] wr_taken,             // the slot has its tracker
    input  logic       [ TRK_W-1:0] wr_trk       [SLOTS],

    // W BEATS INTO THE BUFFER
    output logic                   bw_valid,
    input  logic                   bw_ready,
    output logic [      TRK_W-1:0] bw_trk,
    output logic                   bw_idx,
    output logic [FLIT_DATA_W-1:0] bw_data,
    output logic [ FLIT_BYTES-1:0] bw_strb,
    output logic                   bw_last,

    // LAST BEAT OF A BURST ANSWERED SLVERR
    output logic              err_event,
    output logic [SLOT_W-1:0] err_slot
);

  localparam int unsigned WQ_DEPTH = 8;
  localparam int unsigned WIN_DEPTH = 2;

  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    slot_t      slot;
    lhn_burst_t burst;
  } wq_t;

  typedef struct packed {
    logic [FLIT_DATA_W-1:0] data;
    logic [FLIT_BYTES-1:0]  strb;
  } win_t;

  // FIFO FILL, READ BY THE BOUND CHECKER
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(WQ_DEPTH+1)-1:0] wq_count;
  logic [$clog2(WIN_DEPTH+1)-1:0] win_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // W QUEUE IN AW ORDER
  wq_t wq_push;
  wq_t wq_head;
  logic wq_head_valid;
  logic wq_pop;

  lhn_fifo #(
      .WIDTH($bits(wq_t)),
      .DEPTH(WQ_DEPTH)
  ) u_wq_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_pop),
      .push_ready(wq_push_ready),
      .push_data (wq_push),
      .pop_valid (wq_head_valid),
      .pop_ready (wq_pop),
      .pop_data  (wq_head),
      .count     (wq_count)
  );

  assign wq_push = '{slot: aw_slot, burst: aw_burst};

  // W BEATS IN
  // A W beat is taken only while some accepted AW still lacks its last beat.
  logic [HELD_W-1:0] w_credit;
  logic              win_push_ready;
  logic              w_accept;
  win_t              win_push;
  win_t              win_head;
  logic              win_head_valid;
  logic              win_pop;

  assign s_axi_wready = init_done && win_push_ready && (w_credit != '0);
  assign w_accept = s_axi_wvalid && s_axi_wready;
  assign win_push = '{data: s_axi_wdata, strb: s_axi_wstrb};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_credit <= '0;
    end else begin
      w_credit <= w_credit + HELD_W'(aw_accept) - HELD_W'(w_accept && s_axi_wlast);
    end
  end

  lhn_fifo #(
      .WIDTH($bits(win_t)),
      .DEPTH(WIN_DEPTH)
  ) u_win_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(w_accept),
      .push_ready(win_push_ready),
      .push_data (win_push),
      .pop_valid (win_head_valid),
      .pop_ready (win_pop),
      .pop_data  (win_head),
      .count     (win_count)
  );

  // W BEATS INTO THE BUFFER
  logic                   w_cur_valid;
  slot_t                  w_cur_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  lhn_burst_t             w_cur;  // offset stepped in w_offset
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [OFS_W-1:0] w_offset;
  logic       [      7:0] w_beat;
  logic                   w_last;
  logic                   w_step;

  assign w_last = (w_beat == w_cur.len);
  assign w_step = w_cur_valid && win_head_valid &&
      (w_cur.err || (wr_taken[w_cur_slot] && bw_ready));
  assign win_pop = w_step;
  assign wq_pop = wq_head_valid && (!w_cur_valid || (w_step && w_last));
  assign err_event = w_step && w_last && w_cur.err;
  assign err_slot = w_cur_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_cur_valid <= 1'b0;
    end else if (wq_pop) begin
      w_cur_valid <= 1'b1;
    end else if (w_step && w_last) begin
      w_cur_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (wq_pop) begin
      w_cur_slot <= wq_head.slot;
      w_cur      <= wq_head.burst;
      w_offset   <= wq_head.burst.offset;
      w_beat     <= '0;
    end else if (w_step) begin
      w_offset <= next_offset(w_offset, w_cur.size, w_cur.wrap, w_cur.wrap_mask);
      w_beat   <= w_beat + 1'b1;
    end
  end

  assign bw_valid = w_cur_valid && win_head_valid && !w_cur.err && wr_taken[w_cur_slot];
  assign bw_trk   = wr_trk[w_cur_slot];
  assign bw_idx   = w_offset[OFS_W-1];
  assign bw_data  = win_head.data;
  assign bw_strb  = win_head.strb & lane_mask(w_offset[4:0], w_cur.size);
  assign bw_last  = w_last;

endmodule
