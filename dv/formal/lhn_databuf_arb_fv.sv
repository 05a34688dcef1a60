// Proof harness for the line buffer's bank arbiters: the DAT-in wait bound.
module lhn_databuf_arb_fv #(
    parameter  int unsigned NUM_PORTS   = 9,
    parameter  int unsigned NUM_BANKS   = 4,
    parameter  int unsigned PORT_DAT_IN = 0,
    localparam int unsigned BANK_IDX_W  = $clog2(NUM_BANKS)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [           NUM_PORTS-1:0] port_req,
    input logic [           NUM_PORTS-1:0] port_hold,
    input logic [NUM_PORTS*BANK_IDX_W-1:0] port_bank_flat,
    input logic                            din_urgent
);

  localparam int unsigned DIN_WAIT_MAX = NUM_PORTS - 1;
  localparam int unsigned WAIT_W = $clog2(NUM_PORTS + 1);

  logic [BANK_IDX_W-1:0] port_bank[NUM_PORTS];
  logic [NUM_PORTS-1:0] bank_grant[NUM_BANKS];
  logic [NUM_BANKS-1:0] bank_enable;
  logic [NUM_PORTS-1:0] port_grant;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bank_in
    assign port_bank[p] = port_bank_flat[p*BANK_IDX_W+:BANK_IDX_W];
  end

  lhn_databuf_arb #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_BANKS  (NUM_BANKS),
      .PORT_DAT_IN(PORT_DAT_IN)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_req   (port_req),
      .port_hold  (port_hold),
      .port_bank  (port_bank),
      .din_urgent (din_urgent),
      .bank_grant (bank_grant),
      .bank_enable(bank_enable),
      .port_grant (port_grant)
  );

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // DAT-IN PORT BEHAVIOUR
  // The head keeps its request and its bank until it is granted, and it is
  // never held for the error log. The other eight ports and the urgent level
  // are left free.
  logic                  din_pending;
  logic [BANK_IDX_W-1:0] din_bank_last;

  always_ff @(posedge clk) begin
    din_pending   <= rst_n && port_req[PORT_DAT_IN] && !port_grant[PORT_DAT_IN];
    din_bank_last <= port_bank[PORT_DAT_IN];
  end

  always_comb begin
    assume (!port_hold[PORT_DAT_IN]);
    if (started && rst_n && din_pending) begin
      assume (port_req[PORT_DAT_IN]);
      assume (port_bank[PORT_DAT_IN] == din_bank_last);
    end
  end

  // CYCLES THE DAT-IN REQUEST WAITED
  // Saturates one past the bound so that a miss stays visible.
  logic [WAIT_W-1:0] din_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !port_req[PORT_DAT_IN] || port_grant[PORT_DAT_IN]) din_wait <= '0;
    else if (din_wait != WAIT_W'(NUM_PORTS)) din_wait <= din_wait + 1'b1;
  end

  // REFERENCE REQUESTS AND GRANTS PER BANK
  logic [NUM_PORTS-1:0] bank_req  [NUM_BANKS];
  logic [NUM_PORTS-1:0] grant_any;

  always_comb begin
    grant_any = '0;
    for (int b = 0; b < NUM_BANKS; b++) grant_any |= bank_grant[b];
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_req
      assign bank_req[b][p] = port_req[p] && !port_hold[p] && port_bank[p] == BANK_IDX_W'(b);
    end

    always_comb begin
      if (started && rst_n) begin
        a_bank_onehot : assert ((bank_grant[b] & (bank_grant[b] - 1'b1)) == '0);
        a_bank_to_requester : assert ((bank_grant[b] & ~bank_req[b]) == '0);
        a_bank_enable : assert (bank_enable[b] == (bank_req[b] != '0));
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (started && rst_n) begin
      a_port_grant : assert (port_grant == grant_any);
      if (din_urgent && port_req[PORT_DAT_IN]) a_din_urgent_wins : assert (port_grant[PORT_DAT_IN]);
      a_din_bank_wait : assert (din_wait <= WAIT_W'(DIN_WAIT_MAX));
    end
  end

endmodule
