// Round-robin arbiter with a combinational grant and a registered pointer.
module lhn_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             advance,
    output logic [    N-1:0] grant,
    output logic [IDX_W-1:0] grant_idx,
    output logic             grant_valid
);

  logic [IDX_W-1:0] pointer;
  logic [    N-1:0] upper_req;  // requesters at or above the pointer
  logic [    N-1:0] pick_from;

  // Priority encoder built as a tree of pairs to keep the depth logarithmic.
  function automatic logic [IDX_W-1:0] lowest_index(input logic [N-1:0] vec);
    logic        [    N-1:0] any_set;
    logic        [IDX_W-1:0] index   [N];
    int unsigned             width;
    any_set = vec;
    for (int i = 0; i < N; i++) index[i] = '0;
    width = N;
    for (int level = 0; level < IDX_W; level++) begin
      for (int i = 0; i < N; i++) begin
        if (2 * i + 1 < width) begin
          index[i]   = any_set[2*i] ? index[2*i] : (index[2*i+1] | IDX_W'(1 << level));
          any_set[i] = any_set[2*i] | any_set[2*i+1];
        end else if (2 * i < width) begin
          index[i]   = index[2*i];
          any_set[i] = any_set[2*i];
        end
      end
      width = (width + 1) / 2;
    end
    return index[0];
  endfunction

  // GRANT
  always_comb begin
    for (int i = 0; i < N; i++) upper_req[i] = req[i] && (IDX_W'(i) >= pointer);
  end

  assign pick_from   = (upper_req != '0) ? upper_req : req;
  assign grant_idx   = lowest_index(pick_from);
  assign grant_valid = (req != '0);

  always_comb begin
    grant = '0;
    if (grant_valid) grant[grant_idx] = 1'b1;
  end

  // POINTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (advance && grant_valid) begin
      pointer <= (grant_idx == IDX_W'(N - 1)) ? '0 : grant_idx + 1'b1;
    end
  end

endmodule
