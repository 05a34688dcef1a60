// Snoop filter: four banks of set rows with SECDED, looked up and written by the coherence pipeline.
module lhn_filter
  import lhn_pkg::*;
#(
    parameter int unsigned FILTER_SETS = 4096
) (
    input logic                clk,
    input logic                rst_n,
          lhn_filter_if.filter flt,
          lhn_csr_if.filter    csr
);

  // SIZES
  localparam int unsigned SET_W = $clog2(FILTER_SETS);
  localparam int unsigned TAG_W = LINE_W - SET_W;
  localparam int unsigned TAG_CHK_W = secded_chk_w(TAG_W);
  localparam int unsigned STATE_CHK_W = secded_chk_w(FWORD_W);
  localparam int unsigned TAG_CW_W = TAG_W + TAG_CHK_W;
  localparam int unsigned STATE_CW_W = FWORD_W + STATE_CHK_W;
  localparam int unsigned ENTRY_W = TAG_CW_W + STATE_CW_W;
  localparam int unsigned ROW_W = WAYS * ENTRY_W;
  localparam int unsigned ROWS = FILTER_SETS / BANKS;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);

  // Flipping two check bits of a good code word leaves it uncorrectable.
  localparam logic [TAG_CHK_W-1:0] TAG_POISON = TAG_CHK_W'(2'b11);
  localparam logic [STATE_CHK_W-1:0] STATE_POISON = STATE_CHK_W'(2'b11);

  // An all-invalid row encodes to all zeros, because the code is linear.
  localparam logic [ROW_W-1:0] EMPTY_ROW = '0;

  // PIPELINE STATE
  logic                        init_done;
  logic       [ROW_ADDR_W-1:0] sweep_row;

  logic                        p2_valid;
  logic                        p3_valid;
  logic                        p4_valid;
  logic       [     SET_W-1:0] p2_set;
  logic       [     SET_W-1:0] p3_set;
  logic       [     SET_W-1:0] p4_set;
  logic       [    LINE_W-1:0] p2_line;
  logic       [    LINE_W-1:0] p3_line;
  logic       [    LINE_W-1:0] p4_line;
  logic       [   AGENT_W-1:0] p2_agent;
  logic       [   AGENT_W-1:0] p3_agent;
  logic       [   AGENT_W-1:0] p4_agent;
  logic       [     TRK_W-1:0] p2_trk;
  logic       [     TRK_W-1:0] p3_trk;
  logic       [     TRK_W-1:0] p4_trk;
  logic                        quarantined;
  logic       [     ROW_W-1:0] p3_row;  // raw row, output register

  logic       [     TAG_W-1:0] p3_tag                              [ WAYS];
  lhn_fword_t                  p3_word                             [ WAYS];
  logic       [      WAYS-1:0] p3_ce_tag;
  logic       [      WAYS-1:0] p3_ce_state;
  logic       [      WAYS-1:0] p3_ue_tag;
  logic       [      WAYS-1:0] p3_ue_state;

  logic       [     TAG_W-1:0] p4_tag                              [ WAYS];
  lhn_fword_t                  p4_word                             [ WAYS];
  logic       [      WAYS-1:0] p4_ce_tag;
  logic       [      WAYS-1:0] p4_ce_state;
  logic       [      WAYS-1:0] p4_ue_tag;
  logic       [      WAYS-1:0] p4_ue_state;

  logic       [     TAG_W-1:0] p5_tag                              [ WAYS];
  lhn_fword_t                  p5_word                             [ WAYS];
  logic       [      WAYS-1:0] p5_ue_tag;
  logic       [      WAYS-1:0] p5_ue_state;

  logic       [     TAG_W-1:0] p6_tag                              [ WAYS];
  lhn_fword_t                  p6_word                             [ WAYS];
  logic       [      WAYS-1:0] p6_ue_tag;
  logic       [      WAYS-1:0] p6_ue_state;

  logic       [     ROW_W-1:0] write_row;
  logic       [     ROW_W-1:0] bank_rdata                          [BANKS];
  logic       [    BANK_W-1:0] p2_bank;

  // UNUSED INPUT BITS
  // Set bits above SET_W, the index bits of an installed line and the other modes are not needed here.
  logic                        unused_bits;
  assign unused_bits = ^{flt.rd_set, flt.wr_set, flt.wr_a_line, csr.mode};

  // RESET SWEEP
  // Every bank clears one row a cycle in parallel, and init_done then stays set until reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      sweep_row <= '0;
    end else if (!init_done) begin
      sweep_row <= sweep_row + 1'b1;
      if (sweep_row == ROW_ADDR_W'(ROWS - 1)) init_done <= 1'b1;
    end
  end

  assign csr.init_done = init_done;

  // BANKS
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic                  read_here;
    logic                  write_here;
    logic                  en;
    logic                  we;
    logic [ROW_ADDR_W-1:0] addr;
    logic [     ROW_W-1:0] wdata;

    assign read_here  = flt.rd_valid && (flt.rd_set[BANK_W-1:0] == BANK_W'(b));
    assign write_here = flt.wr_valid && (flt.wr_set[BANK_W-1:0] == BANK_W'(b));

    always_comb begin
      if (!init_done) begin
        en    = 1'b1;
        we    = 1'b1;
        addr  = sweep_row;
        wdata = EMPTY_ROW;
      end else begin
        en    = read_here || write_here;
        we    = write_here;
        addr  = write_here ? flt.wr_set[SET_W-1:BANK_W] : flt.rd_set[SET_W-1:BANK_W];
        wdata = write_row;
      end
    end

    lhn_ram_1p #(
        .DEPTH(ROWS),
        .WIDTH(ROW_W)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(bank_rdata[b])
    );
  end

  // P2 AND P3
  assign p2_bank = p2_set[BANK_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
      p4_valid <= 1'b0;
    end else begin
      p2_valid <= flt.rd_valid;
      p3_valid <= p2_valid;
      p4_valid <= p3_valid;
    end
  end

  always_ff @(posedge clk) begin
    p2_set   <= flt.rd_set[SET_W-1:0];
    p2_line  <= flt.rd_line;
    p2_agent <= flt.rd_agent;
    p2_trk   <= flt.rd_trk;
    p3_set   <= p2_set;
    p3_line  <= p2_line;
    p3_agent <= p2_agent;
    p3_trk   <= p2_trk;
    p3_row   <= bank_rdata[p2_bank];
    p4_set   <= p3_set;
    p4_line  <= p3_line;
    p4_agent <= p3_agent;
    p4_trk   <= p3_trk;
  end

  // P3 CORRECTION
  // The RAM output is registered once more before the decoders, so P3 holds the
  // SECDED correction and P4 is left with the compare and the victim choice.
  for (genvar w = 0; w < WAYS; w++) begin : g_decode
    logic [    ENTRY_W-1:0] entry;
    logic [      TAG_W-1:0] tag_raw;
    logic [  TAG_CHK_W-1:0] tag_chk;
    logic [    FWORD_W-1:0] word_raw;
    logic [STATE_CHK_W-1:0] state_chk;
    logic [    FWORD_W-1:0] word_fixed;

    assign entry = p3_row[w*ENTRY_W+:ENTRY_W];
    assign {tag_chk, tag_raw} = entry[TAG_CW_W-1:0];
    assign {state_chk, word_raw} = entry[ENTRY_W-1:TAG_CW_W];

    lhn_secded_dec #(
        .DATA_W(TAG_W)
    ) u_tag_dec (
        .data    (tag_raw),
        .chk     (tag_chk),
        .data_out(p3_tag[w]),
        .ce      (p3_ce_tag[w]),
        .ue      (p3_ue_tag[w])
    );

    lhn_secded_dec #(
        .DATA_W(FWORD_W)
    ) u_state_dec (
        .data    (word_raw),
        .chk     (state_chk),
        .data_out(word_fixed),
        .ce      (p3_ce_state[w]),
        .ue      (p3_ue_state[w])
    );

    assign p3_word[w] = lhn_fword_t'(word_fixed);
  end

  always_ff @(posedge clk) begin
    p4_tag      <= p3_tag;
    p4_word     <= p3_word;
    p4_ce_tag   <= p3_ce_tag;
    p4_ce_state <= p3_ce_state;
    p4_ue_tag   <= p3_ue_tag;
    p4_ue_state <= p3_ue_state;
  end

  // P4 LOOKUP
  lhn_filter_lookup #(
      .SET_W(SET_W)
  ) u_lookup (
      .clk            (clk),
      .rst_n          (rst_n),
      .valid          (p4_valid),
      .set            (p4_set),
      .line           (p4_line),
      .agent          (p4_agent),
      .trk            (p4_trk),
      .tags           (p4_tag),
      .words          (p4_word),
      .ce_tag         (p4_ce_tag),
      .ce_state       (p4_ce_state),
      .ue_tag         (p4_ue_tag),
      .ue_state       (p4_ue_state),
      .policy         (csr.mode.victim_policy),
      .lk_valid       (flt.lk_valid),
      .lk_hit         (flt.lk_hit),
      .lk_hit_way     (flt.lk_hit_way),
      .lk_hit_word    (flt.lk_hit_word),
      .lk_free_valid  (flt.lk_free_valid),
      .lk_free_way    (flt.lk_free_way),
      .lk_victim_valid(flt.lk_victim_valid),
      .lk_victim_way  (flt.lk_victim_way),
      .lk_victim_word (flt.lk_victim_word),
      .lk_victim_line (flt.lk_victim_line),
      .lk_corrected   (flt.lk_corrected),
      .lk_ue_tag      (flt.lk_ue_tag),
      .lk_ue_state    (flt.lk_ue_state),
      .lk_unknown     (flt.lk_unknown),
      .err            (csr.err_filter)
  );

  // WALKER VIEW
  lhn_walk_select #(
      .SET_W(SET_W)
  ) u_walk_select (
      .clk       (clk),
      .rst_n     (rst_n),
      .row       (p3_row),
      .row_way   (flt.wk_row_way),
      .valid     (p4_valid),
      .set       (p4_set),
      .tags      (p4_tag),
      .words     (p4_word),
      .ce_tag    (p4_ce_tag),
      .ce_state  (p4_ce_state),
      .ue_tag    (p4_ue_tag),
      .ue_state  (p4_ue_state),
      .from      (flt.wk_from),
      .mask      (flt.wk_mask),
      .walk_valid(flt.lk_walk_valid),
      .walk_way  (flt.lk_walk_way),
      .walk_line (flt.lk_walk_line),
      .walk_word (flt.lk_walk_word),
      .walk_lost (flt.lk_walk_lost),
      .win_entry (flt.lk_win_entry)
  );

  // QUARANTINE FLAG
  // Set by the first lookup that sees a lost tag word. The RAM keeps the
  // quarantine itself, so only reset, which also sweeps the RAM, clears it.
  always_ff @(posedge clk) begin
    if (!rst_n) quarantined <= 1'b0;
    else if (p4_valid && (p4_ue_tag != '0)) quarantined <= 1'b1;
  end

  assign csr.flt_quarantined = quarantined;

  // P5 AND P6 ROW HOLD
  always_ff @(posedge clk) begin
    p5_tag      <= p4_tag;
    p5_word     <= p4_word;
    p5_ue_tag   <= p4_ue_tag;
    p5_ue_state <= p4_ue_state;
    p6_tag      <= p5_tag;
    p6_word     <= p5_word;
    p6_ue_tag   <= p5_ue_tag;
    p6_ue_state <= p5_ue_state;
  end

  // P6 MERGE AND ENCODE
  // A word that stayed uncorrectable is written back poisoned, so it keeps reading as uncorrectable.
  for (genvar w = 0; w < WAYS; w++) begin : g_encode
    logic                         way_a;
    logic                         way_b;
    logic       [      TAG_W-1:0] tag_next;
    lhn_fword_t                   word_next;
    logic       [  TAG_CHK_W-1:0] tag_chk;
    logic       [STATE_CHK_W-1:0] state_chk;
    logic       [  TAG_CHK_W-1:0] tag_flip;
    logic       [STATE_CHK_W-1:0] state_flip;

    assign way_a = flt.wr_a_valid && (flt.wr_a_way == WAY_W'(w));
    assign way_b = flt.wr_b_valid && (flt.wr_b_way == WAY_W'(w));

    assign tag_next = way_a ? flt.wr_a_line[LINE_W-1:SET_W] : p6_tag[w];

    always_comb begin
      if (way_a) word_next = flt.wr_a_word;
      else if (way_b) word_next = flt.wr_b_word;
      else word_next = p6_word[w];
    end

    lhn_secded_enc #(
        .DATA_W(TAG_W)
    ) u_tag_enc (
        .data(tag_next),
        .chk (tag_chk)
    );

    lhn_secded_enc #(
        .DATA_W(FWORD_W)
    ) u_state_enc (
        .data(word_next),
        .chk (state_chk)
    );

    assign tag_flip = (p6_ue_tag[w] && !way_a) ? TAG_POISON : '0;
    assign state_flip = (p6_ue_state[w] && !way_a && !way_b) ? STATE_POISON : '0;

    assign write_row[w*ENTRY_W+:ENTRY_W] = {
      state_chk ^ state_flip, word_next, tag_chk ^ tag_flip, tag_next
    };
  end

endmodule
