// Set index coverage under the assumed slice hash, and tag rebuild.
module lhn_set_index_tb;
  import lhn_pkg::*;

  localparam int unsigned SLICES = 16;
  localparam int unsigned REGION_LINES = 1 << 24;  // aligned 1 GiB of 64-byte lines

  // Chip slice hash assumed by the specification: slice bit i is the parity of
  // the line address bits whose index is i modulo 4.
  function automatic logic [3:0] slice_of(input logic [LINE_W-1:0] line);
    logic [3:0] slice;
    slice = '0;
    for (int bit_index = 0; bit_index < LINE_W; bit_index++) begin
      slice[bit_index%4] ^= line[bit_index];
    end
    return slice;
  endfunction

  int unsigned errors;
  int unsigned hits[];

  task automatic check_coverage(input int unsigned set_w, input logic [LINE_W-1:0] region,
                                input logic [3:0] slice);
    int unsigned sets;
    int unsigned lines;
    int unsigned used;
    logic [LINE_W-1:0] line;
    sets  = 1 << set_w;
    hits  = new[sets];
    lines = 0;

    // SWEEP THE REGION
    for (int unsigned offset = 0; offset < REGION_LINES; offset += 7) begin
      line = region | LINE_W'(offset);
      if (slice_of(line) == slice) begin
        hits[set_index(line, set_w)]++;
        lines++;
      end
    end

    // EVERY SET USED
    used = 0;
    foreach (hits[i]) begin
      if (hits[i] != 0) used++;
    end
    if (used != sets) begin
      errors++;
      $display("set_w %0d region %h slice %0d: %0d of %0d sets used", set_w, region, slice, used,
               sets);
    end
  endtask

  // Rank over GF(2) of the set index bits together with the slice bits, taken
  // over line bits [2*set_w-1:0]. Full rank means every set receives exactly
  // the same share of a slice's lines in any aligned region. It holds for the
  // shipped sizes (256 and 4,096 sets), not for the 16-set test build.
  function automatic int unsigned joint_rank(input int unsigned set_w, input bit plain_xor);
    logic [SET_W_MAX+3:0] rows[2*SET_W_MAX];
    logic [SET_W_MAX+3:0] pivot_row;
    logic [LINE_W-1:0] unit_line;
    logic [SET_W_MAX-1:0] index;
    int unsigned rank;
    for (int bit_index = 0; bit_index < 2 * set_w; bit_index++) begin
      unit_line = LINE_W'(1) << bit_index;
      if (plain_xor) begin
        index = SET_W_MAX'((unit_line ^ (unit_line >> set_w)) & LINE_W'((1 << set_w) - 1));
      end else begin
        index = set_index(unit_line, set_w);
      end
      rows[bit_index] = {slice_of(unit_line), index};
    end
    rank = 0;
    for (int column = 0; column < SET_W_MAX + 4; column++) begin
      for (int row = int'(rank); row < 2 * int'(set_w); row++) begin
        if (rows[row][column]) begin
          pivot_row  = rows[row];
          rows[row]  = rows[rank];
          rows[rank] = pivot_row;
          for (int other = 0; other < 2 * int'(set_w); other++) begin
            if (other != int'(rank) && rows[other][column]) rows[other] ^= pivot_row;
          end
          rank++;
          break;
        end
      end
    end
    return rank;
  endfunction

  task automatic check_rank(input int unsigned set_w);
    if (joint_rank(set_w, 1'b0) != set_w + 4) begin
      errors++;
      $display("set_w %0d: index and slice hash rank %0d, expected %0d", set_w, joint_rank(
               set_w, 1'b0), set_w + 4);
    end

    // The plain XOR fold must show the dependence, or this check proves nothing.
    if (joint_rank(set_w, 1'b1) == set_w + 4) begin
      errors++;
      $display("set_w %0d: rank check did not detect the plain XOR fold", set_w);
    end
  endtask

  task automatic check_rebuild(input int unsigned set_w);
    logic [LINE_W-1:0] line;
    logic [SET_W_MAX-1:0] set;
    for (int trial = 0; trial < 20000; trial++) begin
      line = LINE_W'({$urandom, $urandom});
      set  = set_index(line, set_w);
      if (tag_to_line(line >> set_w, set, set_w) != line) begin
        errors++;
        $display("set_w %0d: line %h rebuilt as %h", set_w, line, tag_to_line(line >> set_w, set,
                                                                              set_w));
      end
    end
  endtask

  initial begin
    errors = 0;
    void'($urandom(1));
    for (int unsigned slice = 0; slice < SLICES; slice += 5) begin
      check_coverage(12, 42'h0, 4'(slice));
      check_coverage(12, 42'h155_0000_0000 & ~42'(REGION_LINES - 1), 4'(slice));
      check_coverage(8, 42'h2AA_0000_0000 & ~42'(REGION_LINES - 1), 4'(slice));
      check_coverage(4, 42'h0, 4'(slice));
    end
    check_rank(12);
    check_rank(8);
    check_rebuild(12);
    check_rebuild(8);
    check_rebuild(4);
    if (errors == 0) $display("TEST set_index PASS");
    else $display("TEST set_index FAIL %0d errors", errors);
    $finish;
  end
endmodule
