// Bank arbiters of the line buffer, with the DAT-in head's urgent override.
module lhn_databuf_arb #(
    parameter  int unsigned NUM_PORTS   = 9,
    parameter  int unsigned NUM_BANKS   = 4,
    parameter  int unsigned PORT_DAT_IN = 0,
    localparam int unsigned BANK_IDX_W  = $clog2(NUM_BANKS),
    localparam int unsigned PORT_IDX_W  = $clog2(NUM_PORTS)
) (
    input logic clk,
    input logic rst_n,

    input logic [ NUM_PORTS-1:0] port_req,
    input logic [ NUM_PORTS-1:0] port_hold,
    input logic [BANK_IDX_W-1:0] port_bank [NUM_PORTS],
    input logic                  din_urgent,

    output logic [NUM_PORTS-1:0] bank_grant [NUM_BANKS],
    output logic [NUM_BANKS-1:0] bank_enable,
    output logic [NUM_PORTS-1:0] port_grant
);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [ NUM_PORTS-1:0] req;
    logic [ NUM_PORTS-1:0] rr_grant;
    logic                  rr_valid;
    // The one-hot grant is used instead.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PORT_IDX_W-1:0] rr_idx;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                  priority_din;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_req
      assign req[p] = port_req[p] && !port_hold[p] && port_bank[p] == BANK_IDX_W'(b);
    end

    // The pointer stays put on an urgent grant, so the port it would have
    // served keeps its turn.
    assign priority_din = din_urgent && req[PORT_DAT_IN];

    lhn_rr_arb #(
        .N(NUM_PORTS)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (req),
        .advance    (rr_valid && !priority_din),
        .grant      (rr_grant),
        .grant_idx  (rr_idx),
        .grant_valid(rr_valid)
    );

    assign bank_grant[b]  = priority_din ? NUM_PORTS'(1) << PORT_DAT_IN : rr_grant;
    assign bank_enable[b] = rr_valid;
  end

  always_comb begin
    port_grant = '0;
    for (int b = 0; b < NUM_BANKS; b++) port_grant |= bank_grant[b];
  end

endmodule
