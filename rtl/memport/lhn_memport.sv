// AXI4 memory master for line reads and writes, one ID per tracker.
module lhn_memport
  import lhn_pkg::*;
#(
    // AXI IDs are tracker numbers of TRK_W bits, so only the checker reads this.
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_TRACKERS = 128
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    lhn_mem_if.memport   mem,
    lhn_buf_wr_if.writer rdata,
    lhn_buf_rd_if.reader wdata,
    lhn_csr_if.memport   csr,

    // AW
    output logic [TRK_W-1:0] m_axi_awid,
    output logic [ PA_W-1:0] m_axi_awaddr,
    output logic [      7:0] m_axi_awlen,
    output logic [      2:0] m_axi_awsize,
    output logic [      1:0] m_axi_awburst,
    output logic [      3:0] m_axi_awcache,
    output logic [      2:0] m_axi_awprot,
    output logic             m_axi_awvalid,
    input  logic             m_axi_awready,

    // W
    output logic [   FLIT_DATA_W-1:0] m_axi_wdata,
    output logic [    FLIT_BYTES-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    output logic [WORDS_PER_FLIT-1:0] m_axi_wuser,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,

    // B
    input  logic [TRK_W-1:0] m_axi_bid,
    // Bit 0 only tells EXOKAY from OKAY and DECERR from SLVERR.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [      1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             m_axi_bvalid,
    output logic             m_axi_bready,

    // AR
    output logic [TRK_W-1:0] m_axi_arid,
    output logic [ PA_W-1:0] m_axi_araddr,
    output logic [      7:0] m_axi_arlen,
    output logic [      2:0] m_axi_arsize,
    output logic [      1:0] m_axi_arburst,
    output logic [      3:0] m_axi_arcache,
    output logic [      2:0] m_axi_arprot,
    output logic             m_axi_arvalid,
    input  logic             m_axi_arready,

    // R
    input  logic [         TRK_W-1:0] m_axi_rid,
    input  logic [   FLIT_DATA_W-1:0] m_axi_rdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [               1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      m_axi_rlast,
    input  logic [WORDS_PER_FLIT-1:0] m_axi_ruser,
    input  logic                      m_axi_rvalid,
    output logic                      m_axi_rready
);

  localparam int unsigned MAX_READS = 64;
  localparam int unsigned MAX_WRITES = 32;
  localparam int unsigned READ_CNT_W = $clog2(MAX_READS + 1);
  localparam int unsigned WRITE_CNT_W = $clog2(MAX_WRITES + 1);
  localparam int unsigned ADDR_FIFO_DEPTH = 2;
  localparam int unsigned R_FIFO_DEPTH = 4;
  localparam int unsigned W_META_DEPTH = 8;

  // Every burst is one line in two 32-byte beats.
  localparam logic [7:0] AXI_LEN = 8'd1;
  localparam logic [2:0] AXI_SIZE = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE = 4'b0011;  // normal, non-cacheable, bufferable
  localparam logic [2:0] AXI_PROT = 3'b000;

  typedef struct packed {
    logic [TRK_W-1:0]  trk;
    logic [LINE_W-1:0] line;
  } addr_t;

  typedef struct packed {
    logic [TRK_W-1:0]          trk;
    logic                      idx;
    logic [FLIT_DATA_W-1:0]    data;
    logic [WORDS_PER_FLIT-1:0] poison;
  } rbeat_t;

  typedef struct packed {
    logic [TRK_W-1:0]        trk;
    logic [2*FLIT_BYTES-1:0] strb;
  } wjob_t;

  typedef struct packed {
    logic [FLIT_BYTES-1:0] strb;
    logic                  last;
  } wmeta_t;

  // FIFO levels, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(ADDR_FIFO_DEPTH+1)-1:0] ar_count;
  logic [   $clog2(R_FIFO_DEPTH+1)-1:0] r_count;
  logic [$clog2(ADDR_FIFO_DEPTH+1)-1:0] aw_count;
  logic [     $clog2(MAX_WRITES+1)-1:0] wjob_count;
  logic [   $clog2(W_META_DEPTH+1)-1:0] wmeta_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // OUT OF RESET
  // RREADY and BREADY stay low until the first cycle after reset, so that no
  // transfer is taken while the slice is in reset.
  logic                                 running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // READ JOBS
  logic  [READ_CNT_W-1:0] reads;  // accepted, last beat not yet taken
  logic                   ar_push_ready;
  logic                   ar_valid;
  addr_t                  ar_push;
  addr_t                  ar_head;
  logic                   rd_accept;
  logic                   rd_retire;

  assign mem.rd_ready = ar_push_ready && reads != READ_CNT_W'(MAX_READS);
  assign rd_accept = mem.rd_valid && mem.rd_ready;
  assign ar_push.trk = mem.rd_trk;
  assign ar_push.line = mem.rd_line;

  lhn_fifo #(
      .WIDTH($bits(addr_t)),
      .DEPTH(ADDR_FIFO_DEPTH)
  ) u_ar_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rd_accept),
      .push_ready(ar_push_ready),
      .push_data (ar_push),
      .pop_valid (ar_valid),
      .pop_ready (m_axi_arready),
      .pop_data  (ar_head),
      .count     (ar_count)
  );

  assign m_axi_arvalid = ar_valid;
  assign m_axi_arid = ar_head.trk;
  assign m_axi_araddr = {ar_head.line, LINE_OFS_W'(0)};
  assign m_axi_arlen = AXI_LEN;
  assign m_axi_arsize = AXI_SIZE;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot = AXI_PROT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads <= '0;
    end else if (rd_accept && !rd_retire) begin
      reads <= reads + 1'b1;
    end else if (!rd_accept && rd_retire) begin
      reads <= reads - 1'b1;
    end
  end

  // READ DATA
  // A small FIFO keeps RREADY high while a buffer bank is busy for a cycle.
  // The last beat of the two-beat burst is the upper half of the line.
  rbeat_t r_push;
  rbeat_t r_head;
  logic   r_take;
  logic   r_push_ready;

  assign m_axi_rready = running && r_push_ready;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign rd_retire = r_take && m_axi_rlast;
  assign r_push.trk = m_axi_rid;
  assign r_push.idx = m_axi_rlast;
  assign r_push.data = m_axi_rdata;
  assign r_push.poison = m_axi_ruser | {WORDS_PER_FLIT{m_axi_rresp[1]}};

  lhn_fifo #(
      .WIDTH($bits(rbeat_t)),
      .DEPTH(R_FIFO_DEPTH)
  ) u_r_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(m_axi_rvalid && running),
      .push_ready(r_push_ready),
      .push_data (r_push),
      .pop_valid (rdata.valid),
      .pop_ready (rdata.ready),
      .pop_data  (r_head),
      .count     (r_count)
  );

  assign rdata.trk = r_head.trk;
  assign rdata.idx = r_head.idx;
  assign rdata.data = r_head.data;
  assign rdata.poison = r_head.poison;

  // WRITE JOBS
  logic  [WRITE_CNT_W-1:0] writes;  // accepted, B not yet taken
  logic                    aw_push_ready;
  logic                    aw_valid;
  addr_t                   aw_push;
  addr_t                   aw_head;
  logic                    wjob_push_ready;
  logic                    wr_accept;
  logic                    wr_retire;
  wjob_t                   wjob_push;

  assign mem.wr_ready = aw_push_ready && wjob_push_ready && writes != WRITE_CNT_W'(MAX_WRITES);
  assign wr_accept = mem.wr_valid && mem.wr_ready;
  assign aw_push.trk = mem.wr_trk;
  assign aw_push.line = mem.wr_line;
  assign wjob_push.trk = mem.wr_trk;
  assign wjob_push.strb = mem.wr_strb;

  lhn_fifo #(
      .WIDTH($bits(addr_t)),
      .DEPTH(ADDR_FIFO_DEPTH)
  ) u_aw_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wr_accept),
      .push_ready(aw_push_ready),
      .push_data (aw_push),
      .pop_valid (aw_valid),
      .pop_ready (m_axi_awready),
      .pop_data  (aw_head),
      .count     (aw_count)
  );

  assign m_axi_awvalid = aw_valid;
  assign m_axi_awid = aw_head.trk;
  assign m_axi_awaddr = {aw_head.line, LINE_OFS_W'(0)};
  assign m_axi_awlen = AXI_LEN;
  assign m_axi_awsize = AXI_SIZE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot = AXI_PROT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes <= '0;
    end else if (wr_accept && !wr_retire) begin
      writes <= writes + 1'b1;
    end else if (!wr_accept && wr_retire) begin
      writes <= writes - 1'b1;
    end
  end

  // WRITE DATA
  // Beats are read from the buffer in AW order, independently of AW, so the
  // data of later writes streams while earlier addresses wait for AWREADY.
  wjob_t  wjob_head;
  logic   wjob_valid;
  logic   wjob_pop;
  logic   w_second;  // flit 1 of the head job is next
  logic   wmeta_push_ready;
  logic   wmeta_valid;
  wmeta_t wmeta_push;
  wmeta_t wmeta_head;
  logic   w_take;

  lhn_fifo #(
      .WIDTH($bits(wjob_t)),
      .DEPTH(MAX_WRITES)
  ) u_wjob_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wr_accept),
      .push_ready(wjob_push_ready),
      .push_data (wjob_push),
      .pop_valid (wjob_valid),
      .pop_ready (wjob_pop),
      .pop_data  (wjob_head),
      .count     (wjob_count)
  );

  assign wdata.req_valid = wjob_valid && wmeta_push_ready;
  assign wdata.req_trk = wjob_head.trk;
  assign wdata.req_idx = w_second;
  assign wjob_pop = wdata.req_valid && wdata.req_ready && w_second;
  assign wmeta_push.strb = w_second ? wjob_head.strb[FLIT_BYTES+:FLIT_BYTES] :
      wjob_head.strb[FLIT_BYTES-1:0];
  assign wmeta_push.last = w_second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_second <= 1'b0;
    end else if (wdata.req_valid && wdata.req_ready) begin
      w_second <= !w_second;
    end
  end

  lhn_fifo #(
      .WIDTH($bits(wmeta_t)),
      .DEPTH(W_META_DEPTH)
  ) u_wmeta_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wdata.req_valid && wdata.req_ready),
      .push_ready(wmeta_push_ready),
      .push_data (wmeta_push),
      .pop_valid (wmeta_valid),
      .pop_ready (w_take),
      .pop_data  (wmeta_head),
      .count     (wmeta_count)
  );

  assign m_axi_wvalid = wdata.rsp_valid && wmeta_valid;
  assign m_axi_wdata = wdata.rsp_data;
  assign m_axi_wuser = wdata.rsp_poison;
  // A DMA partial write without dirty data carries only the DMA's bytes.
  assign m_axi_wstrb = wmeta_head.strb & wdata.rsp_strb;
  assign m_axi_wlast = wmeta_head.last;
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign wdata.rsp_ready = m_axi_wready && wmeta_valid;

  // WRITE RESPONSES
  assign m_axi_bready = running;
  assign wr_retire = m_axi_bvalid && running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem.wr_done_valid <= 1'b0;
    end else begin
      mem.wr_done_valid <= wr_retire;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_retire) begin
      mem.wr_done_trk <= m_axi_bid;
      mem.wr_done_err <= m_axi_bresp[1];
    end
  end

  // ERROR EVENTS
  lhn_err_evt_t rd_err;
  lhn_err_evt_t wr_err;

  always_comb begin
    rd_err       = '0;
    rd_err.valid = r_take && m_axi_rresp[1];
    rd_err.code  = ERR_AXI_RD;
    rd_err.trk   = m_axi_rid;
    wr_err       = '0;
    wr_err.valid = wr_retire && m_axi_bresp[1];
    wr_err.code  = ERR_AXI_WR;
    wr_err.trk   = m_axi_bid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.err_memport_rd <= '0;
      csr.err_memport_wr <= '0;
    end else begin
      csr.err_memport_rd <= rd_err;
      csr.err_memport_wr <= wr_err;
    end
  end

endmodule
