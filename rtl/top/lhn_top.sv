// Home-node slice top level with flat ports.
module lhn_top
  import lhn_pkg::*;
#(
    parameter int unsigned FILTER_SETS  = 4096,
    parameter int unsigned NUM_TRACKERS = 128,
    parameter int unsigned NUM_AGENTS   = 32,
    parameter int unsigned S_AXI_ID_W   = 8
) (
    input logic clk,
    input logic rst_n,

    // REQ IN AND REQUEST CREDIT RETURN
    input  logic                        req_valid,
    input  lhn_req_flit_t               req_flit,
    output logic                        req_crd_valid,
    output logic          [AGENT_W-1:0] req_crd_agent,

    // SNP OUT
    output logic          snp_valid,
    output lhn_snp_flit_t snp_flit,
    input  logic          snp_lcrd,

    // RSP OUT
    output logic          rsp_out_valid,
    output lhn_rsp_flit_t rsp_out_flit,
    input  logic          rsp_out_lcrd,

    // DAT OUT
    output logic          dat_out_valid,
    output lhn_dat_flit_t dat_out_flit,
    input  logic          dat_out_lcrd,

    // RSP IN AND DAT IN
    input logic           rsp_in_valid,
    input lhn_rspi_flit_t rsp_in_flit,
    input logic           dat_in_valid,
    input lhn_dat_flit_t  dat_in_flit,

    // AXI4 MEMORY MASTER
    output logic [         TRK_W-1:0] m_axi_awid,
    output logic [          PA_W-1:0] m_axi_awaddr,
    output logic [               7:0] m_axi_awlen,
    output logic [               2:0] m_axi_awsize,
    output logic [               1:0] m_axi_awburst,
    output logic [               3:0] m_axi_awcache,
    output logic [               2:0] m_axi_awprot,
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    output logic [   FLIT_DATA_W-1:0] m_axi_wdata,
    output logic [    FLIT_BYTES-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    output logic [WORDS_PER_FLIT-1:0] m_axi_wuser,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    input  logic [         TRK_W-1:0] m_axi_bid,
    input  logic [               1:0] m_axi_bresp,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready,
    output logic [         TRK_W-1:0] m_axi_arid,
    output logic [          PA_W-1:0] m_axi_araddr,
    output logic [               7:0] m_axi_arlen,
    output logic [               2:0] m_axi_arsize,
    output logic [               1:0] m_axi_arburst,
    output logic [               3:0] m_axi_arcache,
    output logic [               2:0] m_axi_arprot,
    output logic                      m_axi_arvalid,
    input  logic                      m_axi_arready,
    input  logic [         TRK_W-1:0] m_axi_rid,
    input  logic [   FLIT_DATA_W-1:0] m_axi_rdata,
    input  logic [               1:0] m_axi_rresp,
    input  logic                      m_axi_rlast,
    input  logic [WORDS_PER_FLIT-1:0] m_axi_ruser,
    input  logic                      m_axi_rvalid,
    output logic                      m_axi_rready,

    // AXI4 I/O-COHERENT SLAVE
    input  logic [ S_AXI_ID_W-1:0] s_axi_awid,
    input  logic [       PA_W-1:0] s_axi_awaddr,
    input  logic [            7:0] s_axi_awlen,
    input  logic [            2:0] s_axi_awsize,
    input  logic [            1:0] s_axi_awburst,
    // Exclusives are served as normal accesses, and AxCACHE and AxPROT are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   s_axi_awlock,
    input  logic [            3:0] s_axi_awcache,
    input  logic [            2:0] s_axi_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   s_axi_awvalid,
    output logic                   s_axi_awready,
    input  logic [FLIT_DATA_W-1:0] s_axi_wdata,
    input  logic [ FLIT_BYTES-1:0] s_axi_wstrb,
    input  logic                   s_axi_wlast,
    input  logic                   s_axi_wvalid,
    output logic                   s_axi_wready,
    output logic [ S_AXI_ID_W-1:0] s_axi_bid,
    output logic [            1:0] s_axi_bresp,
    output logic                   s_axi_bvalid,
    input  logic                   s_axi_bready,
    input  logic [ S_AXI_ID_W-1:0] s_axi_arid,
    input  logic [       PA_W-1:0] s_axi_araddr,
    input  logic [            7:0] s_axi_arlen,
    input  logic [            2:0] s_axi_arsize,
    input  logic [            1:0] s_axi_arburst,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   s_axi_arlock,
    input  logic [            3:0] s_axi_arcache,
    input  logic [            2:0] s_axi_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   s_axi_arvalid,
    output logic                   s_axi_arready,
    output logic [ S_AXI_ID_W-1:0] s_axi_rid,
    output logic [FLIT_DATA_W-1:0] s_axi_rdata,
    output logic [            1:0] s_axi_rresp,
    output logic                   s_axi_rlast,
    output logic                   s_axi_rvalid,
    input  logic                   s_axi_rready,

    // APB
    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic irq
);

  // UNIT BOUNDARIES
  lhn_ingress_if ingress_p1 ();
  lhn_hazard_if hazard ();
  lhn_filter_if filter ();
  lhn_snoop_if snoop ();
  lhn_mem_if mem ();
  lhn_dataout_if dataout ();
  lhn_datin_if datin ();
  lhn_buf_wr_if mem_rdata ();
  lhn_buf_rd_if mem_wdata ();
  lhn_csr_if csr ();
  lhn_dma_if dma ();
  lhn_maint_if maint ();
  lhn_walk_if walk ();

  // REQUEST INGRESS
  lhn_ingress #(
      .NUM_AGENTS (NUM_AGENTS),
      .FILTER_SETS(FILTER_SETS)
  ) u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (req_valid),
      .req_flit     (req_flit),
      .req_crd_valid(req_crd_valid),
      .req_crd_agent(req_crd_agent),
      .p1           (ingress_p1.ingress),
      .csr          (csr.ingress)
  );

  // HAZARD AND SERIALIZATION
  lhn_hazard #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_hazard (
      .clk  (clk),
      .rst_n(rst_n),
      .hzd  (hazard.hazard)
  );

  // SNOOP FILTER
  lhn_filter #(
      .FILTER_SETS(FILTER_SETS)
  ) u_filter (
      .clk  (clk),
      .rst_n(rst_n),
      .flt  (filter.filter),
      .csr  (csr.filter)
  );

  // TRACKER AND PROTOCOL ENGINE
  lhn_tracker #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .NUM_AGENTS  (NUM_AGENTS),
      .FILTER_SETS (FILTER_SETS)
  ) u_tracker (
      .clk          (clk),
      .rst_n        (rst_n),
      .p1           (ingress_p1.tracker),
      .hzd          (hazard.tracker),
      .flt          (filter.tracker),
      .snp          (snoop.tracker),
      .mem          (mem.tracker),
      .dout         (dataout.tracker),
      .datin        (datin.tracker),
      .csr          (csr.tracker),
      .walk         (walk.tracker),
      .dma          (dma.tracker),
      .rsp_in_valid (rsp_in_valid),
      .rsp_in_flit  (rsp_in_flit),
      .dat_in_valid (dat_in_valid),
      .dat_in_flit  (dat_in_flit),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_flit (rsp_out_flit),
      .rsp_out_lcrd (rsp_out_lcrd)
  );

  // SNOOP MULTICAST AND COLLECTION
  lhn_snoop #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_snoop (
      .clk         (clk),
      .rst_n       (rst_n),
      .snp         (snoop.snoop),
      .snp_valid   (snp_valid),
      .snp_flit    (snp_flit),
      .snp_lcrd    (snp_lcrd),
      .rsp_in_valid(rsp_in_valid),
      .rsp_in_flit (rsp_in_flit),
      .dat_in_valid(dat_in_valid),
      .dat_in_flit (dat_in_flit),
      .datin       (datin.snoop),
      .csr         (csr.snoop)
  );

  // DATA BUFFER
  lhn_databuf #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_databuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .dout         (dataout.buffer),
      .datin        (datin.buffer),
      .mem_rdata    (mem_rdata.buffer),
      .mem_wdata    (mem_wdata.buffer),
      .dma          (dma.databuf),
      .dat_in_valid (dat_in_valid),
      .dat_in_flit  (dat_in_flit),
      .dat_out_valid(dat_out_valid),
      .dat_out_flit (dat_out_flit),
      .dat_out_lcrd (dat_out_lcrd),
      .csr          (csr.databuf)
  );

  // MEMORY PORT
  lhn_memport #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_memport (
      .clk          (clk),
      .rst_n        (rst_n),
      .mem          (mem.memport),
      .rdata        (mem_rdata.writer),
      .wdata        (mem_wdata.reader),
      .csr          (csr.memport),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wuser  (m_axi_wuser),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_ruser  (m_axi_ruser),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // REGISTERS
  lhn_regs #(
      .NUM_AGENTS  (NUM_AGENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .FILTER_SETS (FILTER_SETS)
  ) u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .csr    (csr.regs),
      .maint  (maint.regs),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq)
  );

  // FILTER WALKER
  lhn_walker #(
      .NUM_AGENTS (NUM_AGENTS),
      .FILTER_SETS(FILTER_SETS)
  ) u_walker (
      .clk  (clk),
      .rst_n(rst_n),
      .maint(maint.walker),
      .csr  (csr.walker),
      .walk (walk.walker)
  );

  // I/O-COHERENT SLAVE
  lhn_ioport #(
      .FILTER_SETS(FILTER_SETS),
      .S_AXI_ID_W (S_AXI_ID_W)
  ) u_ioport (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (csr.init_done),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .dma          (dma.ioport)
  );

endmodule
