// Burst decode and beat stepping for the I/O port, all within one 64-byte line.
package lhn_ioport_pkg;
  import lhn_pkg::*;

  localparam int unsigned DMA_QUOTA = 32;  // bursts held by the port
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned OFS_W = LINE_OFS_W;
  localparam int unsigned MAX_SIZE = 5;  // 32 bytes, the bus width

  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10
  } lhn_axi_burst_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_SLVERR = 2'b10
  } lhn_axi_resp_e;

  // Burst as stored for beat stepping
  typedef struct packed {
    logic             err;        // answered SLVERR, does nothing
    logic [OFS_W-1:0] offset;     // first beat, byte in the line
    logic [7:0]       len;
    logic [2:0]       size;
    logic             wrap;
    logic [OFS_W-1:0] wrap_mask;  // bytes in the wrap window less one
  } lhn_burst_t;

  function automatic logic [OFS_W-1:0] size_mask(input logic [2:0] size);
    return OFS_W'((7'd1 << size) - 7'd1);
  endfunction

  // LEGALITY
  // A legal burst stays within its line. Crossing, FIXED, reserved, wider
  // than the bus and malformed WRAP bursts get err.
  function automatic lhn_burst_t burst_decode(input logic [OFS_W-1:0] offset, input logic [7:0] len,
                                              input logic [2:0] size, input logic [1:0] burst);
    lhn_burst_t        b;
    logic       [ 8:0] beats;
    logic       [13:0] span;
    logic       [14:0] reach;
    logic              len_pow2;
    b.offset = offset;
    b.len = len;
    b.size = size;
    b.wrap = (burst == BURST_WRAP);
    beats = {1'b0, len} + 9'd1;
    span = 14'(beats) << size;
    b.wrap_mask = OFS_W'(span - 14'd1);
    reach = {9'd0, offset & ~size_mask(size)} + {1'b0, span};
    len_pow2 = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
    b.err = 1'b0;
    if (size > 3'(MAX_SIZE)) b.err = 1'b1;
    if (burst == BURST_FIXED || burst == 2'b11) b.err = 1'b1;
    if (burst == BURST_INCR && reach > 15'd64) b.err = 1'b1;
    if (burst == BURST_WRAP) begin
      if (!len_pow2 || (offset & size_mask(size)) != '0 || span > 14'd64) b.err = 1'b1;
    end
    return b;
  endfunction

  // BEAT STEPPING
  function automatic logic [OFS_W-1:0] next_offset(input logic [OFS_W-1:0] offset,
                                                   input logic [2:0] size, input logic wrap,
                                                   input logic [OFS_W-1:0] wrap_mask);
    logic [OFS_W-1:0] step;
    step = (offset & ~size_mask(size)) + OFS_W'(7'd1 << size);
    return wrap ? ((offset & ~wrap_mask) | (step & wrap_mask)) : step;
  endfunction

  // Byte lanes of the beat on the 32-byte bus
  function automatic logic [FLIT_BYTES-1:0] lane_mask(input logic [4:0] offset,
                                                      input logic [2:0] size);
    logic [4:0] high;
    high = offset | 5'((6'd1 << size) - 6'd1);
    return ({FLIT_BYTES{1'b1}} >> (5'd31 - high)) & ({FLIT_BYTES{1'b1}} << offset);
  endfunction

  function automatic logic [WORDS_PER_FLIT-1:0] lane_words(input logic [FLIT_BYTES-1:0] lanes);
    logic [WORDS_PER_FLIT-1:0] words;
    for (int unsigned w = 0; w < WORDS_PER_FLIT; w++) words[w] = |lanes[8*w+:8];
    return words;
  endfunction

endpackage
