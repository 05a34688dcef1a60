// Walker view of a filter row at P4: the next way to back-invalidate and the read-window entry.
module lhn_walk_select
  import lhn_pkg::*;
#(
    parameter  int unsigned SET_W   = 12,
    localparam int unsigned TAG_W   = LINE_W - SET_W,
    localparam int unsigned ENTRY_W = TAG_W + secded_chk_w(TAG_W) + FWORD_W + secded_chk_w(FWORD_W)
) (
    input logic clk,
    input logic rst_n,

    // P3 RAW ROW FOR THE READ WINDOW
    input logic [WAYS*ENTRY_W-1:0] row,
    input logic [WAY_W-1:0] row_way,

    // P4 DECODED ROW
    input logic                        valid,
    input logic       [     SET_W-1:0] set,
    input logic       [     TAG_W-1:0] tags    [WAYS],
    input lhn_fword_t                  words   [WAYS],
    input logic       [      WAYS-1:0] ce_tag,
    input logic       [      WAYS-1:0] ce_state,
    input logic       [      WAYS-1:0] ue_tag,
    input logic       [      WAYS-1:0] ue_state,
    input logic       [     WAY_W-1:0] from,
    input logic       [MAX_AGENTS-1:0] mask,

    // P5 RESULT
    output logic                        walk_valid,
    output logic           [ WAY_W-1:0] walk_way,
    output logic           [LINE_W-1:0] walk_line,
    output lhn_fword_t                  walk_word,
    output logic                        walk_lost,   // the way's state word is uncorrectable
    output lhn_win_entry_t              win_entry
);

  localparam int unsigned TAG_CW_W = TAG_W + secded_chk_w(TAG_W);

  // CANDIDATE WAYS
  // A way is walked when its tag is readable and it holds a line that is not
  // being evicted and names an agent of the mask. Evicting ways already have a
  // back-invalidation that snoops every holder. A lost state word may name
  // anyone, so its way is walked whenever the mask is not empty.
  logic [ WAYS-1:0] match;
  logic             any;
  logic [WAY_W-1:0] pick;

  always_comb begin
    for (int w = 0; w < int'(WAYS); w++) begin
      match[w] = !ue_tag[w] && (WAY_W'(w) >= from) && (ue_state[w] ? (|mask) :
          ((words[w].fstate != FS_INVALID) && !words[w].evicting && (|(words[w].presence & mask))));
    end
    any  = |match;
    pick = '0;
    for (int w = int'(WAYS) - 1; w >= 0; w--) begin
      if (match[w]) pick = WAY_W'(w);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_valid <= 1'b0;
    end else begin
      walk_valid <= valid && any;
    end
  end

  always_ff @(posedge clk) begin
    walk_way  <= pick;
    walk_line <= tag_to_line(LINE_W'(tags[pick]), SET_W_MAX'(set), SET_W);
    walk_word <= words[pick];
    walk_lost <= ue_state[pick];
  end

  // READ WINDOW
  logic [ENTRY_W-1:0] raw_p4;
  logic [  WAY_W-1:0] raw_way_p4;

  always_ff @(posedge clk) begin
    raw_p4     <= row[row_way*ENTRY_W+:ENTRY_W];
    raw_way_p4 <= row_way;
  end

  always_ff @(posedge clk) begin
    win_entry          <= '0;
    win_entry.tag      <= WIN_TAG_W'(raw_p4[TAG_W-1:0]);
    win_entry.tag_chk  <= WIN_CHK_W'(raw_p4[TAG_CW_W-1:TAG_W]);
    win_entry.word     <= lhn_fword_t'(raw_p4[TAG_CW_W+:FWORD_W]);
    win_entry.word_chk <= WIN_CHK_W'(raw_p4[ENTRY_W-1:TAG_CW_W+FWORD_W]);
    win_entry.tag_ce   <= ce_tag[raw_way_p4];
    win_entry.tag_ue   <= ue_tag[raw_way_p4];
    win_entry.word_ce  <= ce_state[raw_way_p4];
    win_entry.word_ue  <= ue_state[raw_way_p4];
  end

endmodule
