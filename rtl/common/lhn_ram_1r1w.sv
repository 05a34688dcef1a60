// Two-port RAM wrapper (one read, one write port) with a registered read port.
module lhn_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wen,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              ren,
    input  logic [ADDR_W-1:0] raddr,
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
    if (USE_MACRO) $fatal(1, "lhn_ram_1r1w: peek is not available on macro tiles");
    if (row < 0 || row >= DEPTH) $fatal(1, "lhn_ram_1r1w: peek row %0d out of range", row);
`endif
    return mem[row];
  endfunction

  task automatic poke(input int row, input logic [WIDTH-1:0] value);
`ifndef SYNTHESIS
    if (USE_MACRO) $fatal(1, "lhn_ram_1r1w: poke is not available on macro tiles");
    if (row < 0 || row >= DEPTH) $fatal(1, "lhn_ram_1r1w: poke row %0d out of range", row);
`endif
    mem[row] <= value;
  endtask

  if (!USE_MACRO) begin : g_flop

    // FLOP ARRAY
    always_ff @(posedge clk) begin
      if (wen) mem[waddr] <= wdata;
      if (ren) rdata <= mem[raddr];
    end

  end else begin : g_macro
`ifdef LHN_FAKERAM
    // MACRO CHOICE
    localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned TILE_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned SEL_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int unsigned PAD_W = TILE_COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [       SEL_W-1:0] write_sel;
    logic [       SEL_W-1:0] read_sel;
    logic [       SEL_W-1:0] read_sel_q;  // tile row of the last read
    logic [       PAD_W-1:0] wdata_pad;
    logic [       PAD_W-1:0] row_rdata                                [TILE_ROWS];

    // ADDRESS SPLIT
    if (TILE_ROWS > 1) begin : g_deep
      assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
      assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
      assign write_sel   = SEL_W'(waddr >> MACRO_ADDR_W);
      assign read_sel    = SEL_W'(raddr >> MACRO_ADDR_W);
    end else begin : g_shallow
      assign macro_waddr = MACRO_ADDR_W'(waddr);
      assign macro_raddr = MACRO_ADDR_W'(raddr);
      assign write_sel   = '0;
      assign read_sel    = '0;
    end

    assign wdata_pad = PAD_W'(wdata);

    always_ff @(posedge clk) begin
      if (ren) read_sel_q <= read_sel;
    end

    assign rdata = row_rdata[read_sel_q][WIDTH-1:0];

    // TILES
    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row
      logic tile_wen;
      logic tile_ren;
      assign tile_wen = wen && (write_sel == SEL_W'(r));
      assign tile_ren = ren && (read_sel == SEL_W'(r));

      for (genvar c = 0; c < TILE_COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;
        assign tile_wdata = wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata),
              .wen_in   (tile_wen),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata),
              .wen_in   (tile_wen),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end
      end
    end
`endif
  end

endmodule
