// Assertions for the bank arbiters of the line buffer.
module lhn_databuf_arb_chk #(
    parameter  int unsigned NUM_PORTS   = 9,
    parameter  int unsigned NUM_BANKS   = 4,
    parameter  int unsigned PORT_DAT_IN = 0,
    localparam int unsigned BANK_IDX_W  = $clog2(NUM_BANKS)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [ NUM_PORTS-1:0] port_req,
    input logic [ NUM_PORTS-1:0] port_hold,
    input logic [BANK_IDX_W-1:0] port_bank  [NUM_PORTS],
    input logic                  din_urgent,
    input logic [ NUM_PORTS-1:0] bank_grant [NUM_BANKS],
    input logic [ NUM_BANKS-1:0] bank_enable,
    input logic [ NUM_PORTS-1:0] port_grant
);

  localparam int unsigned DIN_WAIT_MAX = NUM_PORTS - 1;
  localparam int unsigned WAIT_W = $clog2(DIN_WAIT_MAX + 2);

  // BANK GRANTS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [NUM_PORTS-1:0] bank_req;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_req
      assign bank_req[p] = port_req[p] && !port_hold[p] && port_bank[p] == BANK_IDX_W'(b);
    end

    a_bank_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_grant[b]));

    a_bank_to_requester :
    assert property (@(posedge clk) disable iff (!rst_n) (bank_grant[b] & ~bank_req) == '0);

    a_bank_enable :
    assert property (@(posedge clk) disable iff (!rst_n) bank_enable[b] == (bank_req != '0));
  end

  // DAT-IN PORT
  // The formal proof of the wait bound assumes the first two properties.
  logic [BANK_IDX_W-1:0] din_bank;

  assign din_bank = port_bank[PORT_DAT_IN];

  a_din_never_held :
  assert property (@(posedge clk) disable iff (!rst_n) !port_hold[PORT_DAT_IN]);

  a_din_req_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_req[PORT_DAT_IN] && !port_grant[PORT_DAT_IN] |=>
      port_req[PORT_DAT_IN] && $stable(
      din_bank
  ));

  a_din_urgent_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      din_urgent && port_req[PORT_DAT_IN] |-> port_grant[PORT_DAT_IN]);

  logic [WAIT_W-1:0] din_wait;  // cycles the request has waited so far

  always_ff @(posedge clk) begin
    if (!rst_n || !port_req[PORT_DAT_IN] || port_grant[PORT_DAT_IN]) din_wait <= '0;
    else if (din_wait != '1) din_wait <= din_wait + 1'b1;
  end

  a_din_bank_wait :
  assert property (@(posedge clk) disable iff (!rst_n) int'(din_wait) <= int'(DIN_WAIT_MAX));

endmodule
