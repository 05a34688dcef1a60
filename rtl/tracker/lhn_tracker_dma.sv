// P5 decision of a DMA read or write from the registered lookup result.
module lhn_tracker_dma
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
#(
    parameter int unsigned NUM_AGENTS = 32
) (
    input  lhn_pass_t               pass,
    input  logic                    lk_valid,
    input  logic                    lk_hit,
    input  logic        [WAY_W-1:0] lk_hit_way,
    input  lhn_fword_t              lk_hit_word,
    input  logic                    lk_corrected,
    input  logic                    w_done,        // every W beat of the write is in its line
    input  logic                    w_full,        // and the strobes covered all 64 bytes
    input  logic                    merge_room,    // a merge credit is free
    output lhn_action_t             act
);

  localparam logic [MAX_AGENTS-1:0] AGENT_MASK = MAX_AGENTS'((64'd1 << NUM_AGENTS) - 64'd1);

  // LOOKUP VIEW
  logic                        hit;
  lhn_fword_t                  word;
  logic       [MAX_AGENTS-1:0] holders;
  logic                        owner_like;
  logic       [MAX_AGENTS-1:0] owner_bit;
  logic                        merge_need;  // the owner may answer a partial write with data
  lhn_fword_t                  empty_word;
  lhn_fword_t                  line_word;

  assign hit = lk_valid && lk_hit;
  assign word = lk_hit_word;
  assign holders = hit ? (word.presence & AGENT_MASK) : '0;
  assign owner_like = hit && (word.fstate == FS_UNIQUE || word.fstate == FS_OWNED);
  assign owner_bit = MAX_AGENTS'(1) << word.owner;
  assign merge_need = !w_full && owner_like && (holders != '0);

  always_comb begin
    empty_word = '0;
    empty_word.evicting = hit && word.evicting;
  end

  // DECISION
  always_comb begin
    act           = '0;
    act.valid     = pass.valid;
    act.trk       = pass.trk;
    act.kind      = pass.kind;
    act.lookup    = pass.lookup;
    act.line      = pass.line;
    act.set       = pass.set;
    act.snp_agent = word.owner;
    line_word     = word;

    if (pass.valid && pass.active) begin
      if (pass.dma == DMA_READ) begin
        act.decided   = 1'b1;
        act.hold_line = 1'b1;
        act.dma_data  = 1'b1;
        // The owner keeps its state, and an answer from a pending WriteBack
        // drops it from the entry in a corrective pass.
        if (owner_like) begin
          act.snp_valid     = 1'b1;
          act.snp_op        = SNP_DATA;
          act.snp_targets   = owner_bit;
          act.mrd_if_nodata = 1'b1;
          act.keep_check    = 1'b1;
        end else begin
          act.mrd_todo = 1'b1;
        end
      end else if (!w_done) begin
        // Snoop kind depends on the strobes, so the decision waits for the last beat.
        act.dma_park = 1'b1;
      end else if (merge_need && !merge_room) begin
        act.merge_park = 1'b1;
      end else begin
        act.decided     = 1'b1;
        act.hold_line   = 1'b1;
        act.mwr_todo    = 1'b1;
        act.snp_valid   = |holders;
        act.snp_op      = w_full ? SNP_INVALIDATE : SNP_UNIQUE;
        act.snp_targets = holders;
        act.merge_take  = merge_need;
        line_word       = empty_word;
      end

      // ENTRY WRITE
      if (hit) begin
        act.wr_b_valid = (line_word != word);
        act.wr_b_way = lk_hit_way;
        act.wr_b_word = line_word;
        act.tomb_wake  = line_word.evicting && (line_word.fstate == FS_INVALID) &&
            (word.fstate != FS_INVALID);
      end
    end

    act.wr_valid = act.wr_b_valid || (lk_valid && lk_corrected);
  end

  // UNUSED PASS FIELDS
  logic unused_fields;
  assign unused_fields = ^{pass.inserted, pass.agent, pass.txn, pass.opcode, pass.atomic,
                           pass.corr_drop, pass.corr_shared, pass.snp_agent, pass.walk_mask, pass.walk_from,
                           pass.walk_window, pass.install};

endmodule
