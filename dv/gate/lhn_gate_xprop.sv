// Gate-level bench that starts the netlist from unknown state and checks its control outputs.
`timescale 1ns / 10ps

module lhn_gate_xprop
  import lhn_pkg::*;
#(
    parameter int unsigned FILTER_SETS  = 256,
    parameter int unsigned NUM_AGENTS   = 32,
    parameter int unsigned S_AXI_ID_W   = 8,
    parameter int unsigned RESET_CYCLES = 8
);

  // Cycles after reset: the filter sweep, the credit return and some margin.
  localparam int unsigned RUN_CYCLES = FILTER_SETS / BANKS + 2 * NUM_AGENTS + 64;
  localparam int unsigned CONTROL_W = 18;

  logic                                clk;
  logic                                rst_n;

  // PORTS
  logic                                req_valid;
  lhn_req_flit_t                       req_flit;
  logic                                req_crd_valid;
  logic           [       AGENT_W-1:0] req_crd_agent;
  logic                                snp_valid;
  lhn_snp_flit_t                       snp_flit;
  logic                                snp_lcrd;
  logic                                rsp_out_valid;
  lhn_rsp_flit_t                       rsp_out_flit;
  logic                                rsp_out_lcrd;
  logic                                dat_out_valid;
  lhn_dat_flit_t                       dat_out_flit;
  logic                                dat_out_lcrd;
  logic                                rsp_in_valid;
  lhn_rspi_flit_t                      rsp_in_flit;
  logic                                dat_in_valid;
  lhn_dat_flit_t                       dat_in_flit;

  logic           [         TRK_W-1:0] m_axi_awid;
  logic           [          PA_W-1:0] m_axi_awaddr;
  logic           [               7:0] m_axi_awlen;
  logic           [               2:0] m_axi_awsize;
  logic           [               1:0] m_axi_awburst;
  logic           [               3:0] m_axi_awcache;
  logic           [               2:0] m_axi_awprot;
  logic                                m_axi_awvalid;
  logic                                m_axi_awready;
  logic           [   FLIT_DATA_W-1:0] m_axi_wdata;
  logic           [    FLIT_BYTES-1:0] m_axi_wstrb;
  logic                                m_axi_wlast;
  logic           [WORDS_PER_FLIT-1:0] m_axi_wuser;
  logic                                m_axi_wvalid;
  logic                                m_axi_wready;
  logic           [         TRK_W-1:0] m_axi_bid;
  logic           [               1:0] m_axi_bresp;
  logic                                m_axi_bvalid;
  logic                                m_axi_bready;
  logic           [         TRK_W-1:0] m_axi_arid;
  logic           [          PA_W-1:0] m_axi_araddr;
  logic           [               7:0] m_axi_arlen;
  logic           [               2:0] m_axi_arsize;
  logic           [               1:0] m_axi_arburst;
  logic           [               3:0] m_axi_arcache;
  logic           [               2:0] m_axi_arprot;
  logic                                m_axi_arvalid;
  logic                                m_axi_arready;
  logic           [         TRK_W-1:0] m_axi_rid;
  logic           [   FLIT_DATA_W-1:0] m_axi_rdata;
  logic           [               1:0] m_axi_rresp;
  logic                                m_axi_rlast;
  logic           [WORDS_PER_FLIT-1:0] m_axi_ruser;
  logic                                m_axi_rvalid;
  logic                                m_axi_rready;

  logic           [    S_AXI_ID_W-1:0] s_axi_awid;
  logic           [          PA_W-1:0] s_axi_awaddr;
  logic           [               7:0] s_axi_awlen;
  logic           [               2:0] s_axi_awsize;
  logic           [               1:0] s_axi_awburst;
  logic                                s_axi_awlock;
  logic           [               3:0] s_axi_awcache;
  logic           [               2:0] s_axi_awprot;
  logic                                s_axi_awvalid;
  logic                                s_axi_awready;
  logic           [   FLIT_DATA_W-1:0] s_axi_wdata;
  logic           [    FLIT_BYTES-1:0] s_axi_wstrb;
  logic                                s_axi_wlast;
  logic                                s_axi_wvalid;
  logic                                s_axi_wready;
  logic           [    S_AXI_ID_W-1:0] s_axi_bid;
  logic           [               1:0] s_axi_bresp;
  logic                                s_axi_bvalid;
  logic                                s_axi_bready;
  logic           [    S_AXI_ID_W-1:0] s_axi_arid;
  logic           [          PA_W-1:0] s_axi_araddr;
  logic           [               7:0] s_axi_arlen;
  logic           [               2:0] s_axi_arsize;
  logic           [               1:0] s_axi_arburst;
  logic                                s_axi_arlock;
  logic           [               3:0] s_axi_arcache;
  logic           [               2:0] s_axi_arprot;
  logic                                s_axi_arvalid;
  logic                                s_axi_arready;
  logic           [    S_AXI_ID_W-1:0] s_axi_rid;
  logic           [   FLIT_DATA_W-1:0] s_axi_rdata;
  logic           [               1:0] s_axi_rresp;
  logic                                s_axi_rlast;
  logic                                s_axi_rvalid;
  logic                                s_axi_rready;

  logic           [              11:0] paddr;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic           [              31:0] pwdata;
  logic           [               3:0] pstrb;
  logic           [               2:0] pprot;
  logic           [              31:0] prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                irq;

  // NETLIST
  lhn_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (req_valid),
      .req_flit     (req_flit),
      .req_crd_valid(req_crd_valid),
      .req_crd_agent(req_crd_agent),
      .snp_valid    (snp_valid),
      .snp_flit     (snp_flit),
      .snp_lcrd     (snp_lcrd),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_flit (rsp_out_flit),
      .rsp_out_lcrd (rsp_out_lcrd),
      .dat_out_valid(dat_out_valid),
      .dat_out_flit (dat_out_flit),
      .dat_out_lcrd (dat_out_lcrd),
      .rsp_in_valid (rsp_in_valid),
      .rsp_in_flit  (rsp_in_flit),
      .dat_in_valid (dat_in_valid),
      .dat_in_flit  (dat_in_flit),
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
      .m_axi_rready (m_axi_rready),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock (s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot (s_axi_awprot),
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
      .s_axi_arlock (s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // CONTROL OUTPUTS
  // The valid, ready, credit and interrupt outputs, and APB's pslverr, which must be known too.
  logic [CONTROL_W-1:0] control;
  assign control = {
    req_crd_valid,
    snp_valid,
    rsp_out_valid,
    dat_out_valid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    pready,
    irq,
    pslverr,
    req_crd_valid ? ^req_crd_agent : 1'b0
  };

  // Bits that must be low from the first clock edge with rst_n low, in control order.
  localparam logic [CONTROL_W-1:0] LOW_IN_RESET = 18'b111111111111111100;

  function automatic string name_of(input int index);
    case (index)
      0: return "req_crd_valid";
      1: return "snp_valid";
      2: return "rsp_out_valid";
      3: return "dat_out_valid";
      4: return "m_axi_awvalid";
      5: return "m_axi_wvalid";
      6: return "m_axi_bready";
      7: return "m_axi_arvalid";
      8: return "m_axi_rready";
      9: return "s_axi_awready";
      10: return "s_axi_wready";
      11: return "s_axi_bvalid";
      12: return "s_axi_arready";
      13: return "s_axi_rvalid";
      14: return "pready";
      15: return "irq";
      16: return "pslverr";
      default: return "req_crd_agent";
    endcase
  endfunction

  // CLOCK
  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // STIMULUS
  // Every input is known and idle, while every register of the netlist starts unknown.
  initial begin
    rst_n = 1'b0;
    {req_valid, req_flit, snp_lcrd, rsp_out_lcrd, dat_out_lcrd} = '0;
    {rsp_in_valid, rsp_in_flit, dat_in_valid, dat_in_flit} = '0;
    {m_axi_awready, m_axi_wready, m_axi_bid, m_axi_bresp, m_axi_bvalid} = '0;
    {m_axi_arready, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_ruser, m_axi_rvalid} = '0;
    {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst} = '0;
    {s_axi_awlock, s_axi_awcache, s_axi_awprot, s_axi_awvalid} = '0;
    {s_axi_wdata, s_axi_wstrb, s_axi_wlast, s_axi_wvalid, s_axi_bready} = '0;
    {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst} = '0;
    {s_axi_arlock, s_axi_arcache, s_axi_arprot, s_axi_arvalid, s_axi_rready} = '0;
    {paddr, psel, penable, pwrite, pwdata, pstrb, pprot} = '0;
  end

  // DATA OUTPUTS
  logic [$bits(lhn_snp_flit_t)+$bits(lhn_rsp_flit_t)+$bits(lhn_dat_flit_t)+PA_W+PA_W+31:0] data;
  assign data = {snp_flit, rsp_out_flit, dat_out_flit, m_axi_awaddr, m_axi_araddr, prdata};

  function automatic int unsigned count_unknown(input logic [$bits(data)-1:0] value);
    int unsigned count = 0;
    for (int i = 0; i < $bits(value); i++) if ($isunknown(value[i])) count++;
    return count;
  endfunction

  // CHECKS
  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;

  task automatic check(input bit in_reset);
    for (int i = 0; i < CONTROL_W; i++) begin
      automatic int unsigned bit_index = CONTROL_W - 1 - i;
      automatic logic value = control[bit_index];
      checks++;
      if ($isunknown(value)) begin
        errors++;
        if (errors <= 20) $display("xprop: cycle %0d: %s is %b", cycle, name_of(i), value);
      end else if (in_reset && LOW_IN_RESET[bit_index] && value) begin
        errors++;
        if (errors <= 20) $display("xprop: cycle %0d: %s is high in reset", cycle, name_of(i));
      end
    end
  endtask

  initial begin
    cycle  = 0;
    checks = 0;
    errors = 0;
    // Unknown data outputs show that the netlist did start from unknown state.
    #0.5
$display(
        "xprop: before the first clock edge, %0d unknown control bits, %0d of %0d data bits unknown",
        count_unknown(
            control
        ),
        count_unknown(
            data
        ),
        $bits(
            data
        )
    );
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      #0.5 check(1'b1);
    end
    rst_n = 1'b1;
    for (cycle = 1; cycle <= RUN_CYCLES; cycle++) begin
      @(posedge clk);
      #0.5 check(1'b0);
    end
    $display("xprop: %0d cycles in reset, %0d after, %0d checks, %0d errors", RESET_CYCLES,
             RUN_CYCLES, checks, errors);
    if (errors == 0 && checks == CONTROL_W * (RESET_CYCLES + RUN_CYCLES)) $display("xprop: passed");
    else $display("xprop: FAILED");
    $finish;
  end

endmodule
