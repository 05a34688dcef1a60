// APB register block: modes, status and the error log.
module lhn_regs
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lhn_csr_if.regs csr,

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

  // REGISTER MAP
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_MODE = 12'h004;
  localparam logic [11:0] ADDR_AGENT_EN = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_ERR_STATUS = 12'h010;
  localparam logic [11:0] ADDR_ERR_INFO0 = 12'h014;
  localparam logic [11:0] ADDR_ERR_LINE_LO = 12'h018;
  localparam logic [11:0] ADDR_ERR_LINE_HI = 12'h01C;
  localparam logic [11:0] ADDR_ERR_COUNT = 12'h020;
  localparam logic [11:0] ADDR_IRQ_EN = 12'h024;

  localparam logic [31:0] ID_VALUE = 32'h4C48_4E01;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned UNITS = 6;

  // MODE AND IRQ ENABLE
  logic                             moesi_q;
  logic                             direct_transfer_q;
  lhn_victim_policy_e               victim_policy_q;
  logic                             irq_en_q;

  // ERROR LOG
  logic                             err_valid_q;
  logic                             err_overflow_q;
  lhn_err_code_e                    err_code_q;
  logic               [AGENT_W-1:0] err_agent_q;
  logic               [  TRK_W-1:0] err_trk_q;
  logic               [ LINE_W-1:0] err_line_q;
  logic               [COUNT_W-1:0] err_count_q;

  // DECODE
  logic                             mapped;
  logic                             writable;
  logic                             setup;
  logic                             access_write;

  always_comb begin
    case (paddr)
      ADDR_ID, ADDR_AGENT_EN, ADDR_STATUS, ADDR_ERR_INFO0, ADDR_ERR_LINE_LO, ADDR_ERR_LINE_HI,
          ADDR_ERR_COUNT: begin
        mapped   = 1'b1;
        writable = 1'b0;
      end
      ADDR_MODE, ADDR_ERR_STATUS, ADDR_IRQ_EN: begin
        mapped   = 1'b1;
        writable = 1'b1;
      end
      default: begin
        mapped   = 1'b0;
        writable = 1'b0;
      end
    endcase
  end

  assign setup        = psel && !penable;
  assign access_write = psel && penable && pwrite && writable && pstrb[0];

  // READ DATA
  logic [31:0] read_data;

  always_comb begin
    read_data = '0;
    case (paddr)
      ADDR_ID:          read_data = ID_VALUE;
      ADDR_MODE:        read_data[3:0] = {victim_policy_q, direct_transfer_q, moesi_q};
      ADDR_AGENT_EN:    read_data = '1;
      ADDR_STATUS: begin
        read_data[0]    = csr.init_done;
        read_data[15:8] = csr.trk_busy;
      end
      ADDR_ERR_STATUS:  read_data[1:0] = {err_overflow_q, err_valid_q};
      ADDR_ERR_INFO0:   read_data[15:0] = {err_trk_q, err_agent_q, err_code_q};
      ADDR_ERR_LINE_LO: read_data = err_line_q[31:0];
      ADDR_ERR_LINE_HI: read_data[LINE_W-33:0] = err_line_q[LINE_W-1:32];
      ADDR_ERR_COUNT:   read_data[COUNT_W-1:0] = err_count_q;
      ADDR_IRQ_EN:      read_data[0] = irq_en_q;
      default:          read_data = '0;
    endcase
  end

  // Read data and the error response are taken in the setup phase and held
  // through the access phase, so the APB outputs come straight from flops.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prdata  <= '0;
      pslverr <= 1'b0;
    end else if (setup) begin
      prdata  <= pwrite ? '0 : read_data;
      pslverr <= !mapped || (pwrite && !writable);
    end else begin
      prdata  <= '0;
      pslverr <= 1'b0;
    end
  end

  // Held low through reset so no transfer completes while the block is in reset.
  always_ff @(posedge clk) begin
    if (!rst_n) pready <= 1'b0;
    else pready <= 1'b1;
  end

  // WRITES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      moesi_q           <= 1'b0;
      direct_transfer_q <= 1'b0;
      victim_policy_q   <= VICTIM_SINGLE_SHARER;
      irq_en_q          <= 1'b0;
    end else if (access_write) begin
      if (paddr == ADDR_MODE) begin
        moesi_q           <= pwdata[0];
        direct_transfer_q <= pwdata[1];
        victim_policy_q   <= lhn_victim_policy_e'(pwdata[3:2]);
      end
      if (paddr == ADDR_IRQ_EN) irq_en_q <= pwdata[0];
    end
  end

  always_comb begin
    csr.mode                 = '0;
    csr.mode.moesi           = moesi_q;
    csr.mode.direct_transfer = direct_transfer_q;
    csr.mode.victim_policy   = victim_policy_q;
    csr.mode.agent_enable    = '1;
  end

  // ERROR EVENTS
  // Events of one cycle are all counted. The lowest unit in the order below
  // is logged, and any event that cannot be logged sets the overflow bit.
  lhn_err_evt_t               events         [UNITS];
  logic         [  UNITS-1:0] event_valid;
  lhn_err_evt_t               first_event;
  logic         [COUNT_W-1:0] event_count;
  logic         [  COUNT_W:0] count_sum;
  logic                       clear_valid;
  logic                       clear_overflow;
  logic                       capture;
  logic                       lost;

  always_comb begin
    events[0]   = csr.err_ingress;
    events[1]   = csr.err_filter;
    events[2]   = csr.err_tracker;
    events[3]   = csr.err_snoop;
    events[4]   = csr.err_databuf;
    events[5]   = csr.err_memport;

    event_count = '0;
    first_event = '0;
    for (int u = int'(UNITS) - 1; u >= 0; u--) begin
      event_valid[u] = events[u].valid;
      event_count    = event_count + COUNT_W'(events[u].valid);
      if (events[u].valid) first_event = events[u];
    end

    clear_valid    = access_write && (paddr == ADDR_ERR_STATUS) && pwdata[0];
    clear_overflow = access_write && (paddr == ADDR_ERR_STATUS) && pwdata[1];
    capture        = first_event.valid && (!err_valid_q || clear_valid);
    lost           = ((|event_valid) && !capture) || (event_count > COUNT_W'(1'b1));
    count_sum      = {1'b0, err_count_q} + {1'b0, event_count};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q    <= 1'b0;
      err_overflow_q <= 1'b0;
      err_count_q    <= '0;
    end else begin
      err_valid_q    <= capture || (err_valid_q && !clear_valid);
      err_overflow_q <= lost || (err_overflow_q && !clear_overflow);
      err_count_q    <= count_sum[COUNT_W] ? '1 : count_sum[COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_code_q  <= ERR_NONE;
      err_agent_q <= '0;
      err_trk_q   <= '0;
      err_line_q  <= '0;
    end else if (capture) begin
      err_code_q  <= first_event.code;
      err_agent_q <= first_event.agent;
      err_trk_q   <= first_event.trk;
      err_line_q  <= first_event.line;
    end
  end

  assign irq = err_valid_q && irq_en_q;

  // Protection type and the upper write bytes carry nothing here.
  logic unused_inputs;
  assign unused_inputs = ^{pprot, pstrb[3:1], pwdata[31:4]};

endmodule
