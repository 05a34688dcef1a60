// One-port RAM wrapper with a registered read port and testbench access.
module lhn_ram_1p #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef LHN_FAKERAM
  localparam int unsigned MACRO_LIMIT = 4096;  // bits, larger arrays go to macros
  localparam bit USE_MACRO = (DEPTH * WIDTH > MACRO_LIMIT);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // The poke task writes the array from the testbench besides the clocked port.
  /* verilator lint_off MULTIDRIVEN */
  logic [WIDTH-1:0] mem[DEPTH];
  /* verilator lint_on MULTIDRIVEN */

  // TESTBENCH ACCESS
  function automatic logic [WIDTH-1:0] peek(input int row);
`ifndef SYNTHESIS
    if (USE_MACRO) $fatal(1, "lhn_ram_1p: peek is not available on macro tiles");
    if (row < 0 || row >= DEPTH) $fatal(1, "lhn_ram_1p: peek row %0d out of range", row);
`endif
    return mem[row];
  endfunction

  task automatic poke(input int row, input logic [WIDTH-1:0] value);
`ifndef SYNTHESIS
    if (USE_MACRO) $fatal(1, "lhn_ram_1p: poke is not available on macro tiles");
    if (row < 0 || row >= DEPTH) $fatal(1, "lhn_ram_1p: poke row %0d out of range", row);
`endif
    mem[row] <= value;
  endtask

  if (!USE_MACRO) begin : g_flop

    // FLOP ARRAY
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) mem[addr] <= wdata;
        else rdata <= mem[addr];
      end
    end

  end else begin : g_macro
`ifdef LHN_FAKERAM
    // MACRO CHOICE
    localparam int unsigned KIND = (WIDTH <= 64 && DEPTH <= 128) ? 3 :
                                   (WIDTH <= 39 && DEPTH > 256) ? 2 :
                                   (DEPTH <= 64) ? 0 : 1;
    localparam int unsigned MACRO_DEPTH = (KIND == 0) ? 64 :
                                          (KIND == 1) ? 256 :
                                          (KIND == 2) ? 2048 : 128;
    localparam int unsigned MACRO_WIDTH = (KIND == 2) ? 39 : (KIND == 3) ? 64 : 256;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned TILE_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned SEL_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int unsigned PAD_W = TILE_COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       SEL_W-1:0] tile_sel;
    logic [       SEL_W-1:0] tile_sel_q;  // tile row of the last read
    logic [       PAD_W-1:0] wdata_pad;
    logic [       PAD_W-1:0] row_rdata                                [TILE_ROWS];

    // ADDRESS SPLIT
    if (TILE_ROWS > 1) begin : g_deep
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign tile_sel   = SEL_W'(addr >> MACRO_ADDR_W);
    end else begin : g_shallow
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign tile_sel   = '0;
    end

    assign wdata_pad = PAD_W'(wdata);

    always_ff @(posedge clk) begin
      if (en && !we) tile_sel_q <= tile_sel;
    end

    // The macros drive X on a cycle without ce_in, so only the read cycle's tile is used.
    assign rdata = row_rdata[tile_sel_q][WIDTH-1:0];

    // TILES
    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row
      logic tile_ce;
      assign tile_ce = en && (tile_sel == SEL_W'(r));

      for (genvar c = 0; c < TILE_COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;
        assign tile_wdata = wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        if (KIND == 0) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == 1) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == 2) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
      end
    end
`endif
  end

endmodule
