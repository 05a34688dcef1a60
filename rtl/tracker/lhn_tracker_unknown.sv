// P5 decision for a pass whose lookup gives unknown presence, taken instead of the table decision.
module lhn_tracker_unknown
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
#(
    parameter int unsigned NUM_AGENTS = 32
) (
    input  lhn_pass_t                                         pass,
    input  logic                                              lk_valid,
    input  logic                                              lk_unknown,
    input  logic                                              lk_hit,
    input  logic           [        WAY_W-1:0]                lk_hit_way,
    input  logic                                              lk_free_valid,
    input  logic           [        WAY_W-1:0]                lk_free_way,
    input  logic                                              lk_corrected,
    input  logic           [         WAYS-1:0]                lk_ue_tag,
    input  logic           [   MAX_AGENTS-1:0]                unknown_agents,  // U
    input  logic           [RSVD_TRACKERS-1:0]                rsvd_alloc,
    input  logic           [RSVD_TRACKERS-1:0]                rsvd_installed,
    input  logic           [RSVD_TRACKERS-1:0][SET_W_MAX-1:0] rsvd_set,
    input  logic           [RSVD_TRACKERS-1:0][    WAY_W-1:0] rsvd_way,
    input  lhn_binv_view_t                                    binv,
    input  logic                                              w_done,          // DMA write data in
    input  logic                                              w_full,
    input  logic                                              merge_room,
    output logic                                              take,
    output lhn_action_t                                       act
);

  localparam logic [MAX_AGENTS-1:0] AGENT_MASK = MAX_AGENTS'((64'd1 << NUM_AGENTS) - 64'd1);

  // LOOKUP VIEW
  // A hit here is a way whose tag is good and whose state word is lost. A miss
  // is a line that no good way holds in a set with a quarantined way.
  logic                  lost_word;
  logic                  binv_quarantined;
  logic                  binv_lost_word;
  logic [MAX_AGENTS-1:0] q_bit;
  logic [MAX_AGENTS-1:0] targets;
  logic                  agent_snoop;
  logic [MAX_AGENTS-1:0] dma_targets;
  logic                  dma_snoop;

  assign lost_word        = lk_valid && lk_unknown && lk_hit;
  assign binv_quarantined = lk_valid && lk_ue_tag[binv.way];
  assign binv_lost_word   = lost_word && (lk_hit_way == binv.way);
  assign q_bit            = MAX_AGENTS'(1) << pass.agent;

  // U holds the requester unless it is in out wait or out. It must not be
  // snooped then, although its late WriteBack or Evict can still be decided
  // here. U is empty when every agent is out or in out wait, and such a
  // WriteBack or Evict gets its Comp without snoops.
  assign targets          = unknown_agents & AGENT_MASK;
  assign agent_snoop      = targets != '0;

  // A DMA request has no requester among the agents, and U may be empty.
  assign dma_targets      = unknown_agents & AGENT_MASK;
  assign dma_snoop        = dma_targets != '0;

  // EVICTING FLAG REBUILT FROM THE BACK-INVALIDATIONS
  logic binv_pending;

  always_comb begin
    binv_pending = 1'b0;
    for (int b = 0; b < RSVD_TRACKERS; b++) begin
      if (rsvd_alloc[b] && !rsvd_installed[b] && rsvd_set[b] == pass.set &&
          rsvd_way[b] == lk_hit_way)
        binv_pending = 1'b1;
    end
  end

  // ATOMIC LEGALITY
  // An illegal Atomic gets CompErr and changes nothing, which the table decision already does.
  logic atomic_legal;

  always_comb begin
    unique case (pass.atomic.op)
      AOP_ADD, AOP_AND, AOP_OR, AOP_XOR, AOP_SMIN, AOP_SMAX, AOP_UMIN, AOP_UMAX, AOP_SWAP:
      atomic_legal = pass.atomic.size <= 3'd3;
      AOP_CAS: atomic_legal = pass.atomic.size <= 3'd4;
      default: atomic_legal = 1'b0;
    endcase
    if ((pass.atomic.offset & LINE_OFS_W'((1 << pass.atomic.size) - 1)) != '0) begin
      atomic_legal = 1'b0;
    end
  end

  // DECISION
  lhn_fword_t final_word;
  logic       is_read;
  logic       row_known;  // the request type has an unknown-presence row here
  logic       parked;  // DMA write without its data or a merge credit

  always_comb begin
    act            = '0;
    act.valid      = pass.valid;
    act.trk        = pass.trk;
    act.kind       = pass.kind;
    act.lookup     = pass.lookup;
    act.line       = pass.line;
    act.set        = pass.set;
    act.atomic_req = pass.atomic;
    take           = 1'b0;
    is_read        = 1'b0;
    row_known      = 1'b1;
    parked         = 1'b0;
    final_word     = '0;

    unique case (pass.kind)
      PASS_DECIDE: begin
        // Every row snoops U with SnpUnique and collects any dirty data.
        act.decided     = 1'b1;
        act.hold_line   = 1'b1;
        act.snp_valid   = agent_snoop;
        act.snp_op      = SNP_UNIQUE;
        act.snp_targets = targets;

        // DMA ROWS
        // Snoop data of a partial write is merged in the buffer, which needs a
        // credit, so without one the pass parks like a write without its data.
        if (pass.dma != DMA_NONE) begin
          act.snp_valid   = dma_snoop;
          act.snp_targets = dma_targets;
          if (pass.dma == DMA_READ) begin
            act.dma_data      = 1'b1;
            act.mrd_if_nodata = dma_snoop;
            act.mrd_todo      = !dma_snoop;
          end else if (!w_done || (!w_full && dma_snoop && !merge_room)) begin
            parked         = 1'b1;
            act.decided    = 1'b0;
            act.hold_line  = 1'b0;
            act.snp_valid  = 1'b0;
            act.dma_park   = !w_done;
            act.merge_park = w_done;
          end else begin
            act.mwr_todo   = 1'b1;
            act.snp_op     = w_full ? SNP_INVALIDATE : SNP_UNIQUE;
            act.merge_take = !w_full && dma_snoop;
          end
        end else begin
          unique case (pass.opcode)
            REQ_READ_SHARED: begin
              // Every other copy is invalidated, so the grant is E, and dirty data goes to memory.
              is_read           = 1'b1;
              act.need_ack      = 1'b1;
              act.cd_todo       = 1'b1;
              act.cd_state      = ST_E;
              act.mrd_if_nodata = 1'b1;
            end

            // An Upgrade is served as a ReadUnique, because its copy may be stale.
            REQ_READ_UNIQUE, REQ_UPGRADE: begin
              is_read           = 1'b1;
              act.need_ack      = 1'b1;
              act.cd_todo       = 1'b1;
              act.cd_state      = ST_E;
              act.mrd_if_nodata = 1'b1;
              act.takes_dirty   = 1'b1;
            end

            // No GoWrite: a pending WriteBack that was snooped has handed its
            // data, and any dirty data is written to memory by this tracker.
            REQ_WRITE_BACK, REQ_EVICT: begin
              act.rsp_todo  = 1'b1;
              act.rsp_op    = RSP_COMP;
              act.rsp_state = ST_I;
            end

            REQ_ATOMIC: begin
              row_known         = atomic_legal;
              act.atomic        = 1'b1;
              act.rsp_todo      = 1'b1;
              act.rsp_op        = RSP_GO_WRITE;
              act.write_back    = 1'b1;
              act.mrd_if_nodata = 1'b1;
            end

            default: row_known = 1'b0;
          endcase
        end

        // FINAL ENTRY
        // A lost state word is rewritten in its way. In a quarantined set a
        // read takes a free way if there is one, and otherwise no entry and no
        // victim, because a later miss is again unknown presence.
        final_word.evicting = lost_word && binv_pending;
        if (is_read) begin
          final_word.fstate   = FS_UNIQUE;
          final_word.owner    = pass.agent;
          final_word.presence = q_bit;
        end
        if (parked) begin
          act.wr_b_valid = 1'b0;
        end else if (lost_word) begin
          act.wr_b_valid = 1'b1;
          act.wr_b_way   = lk_hit_way;
          act.wr_b_word  = final_word;
          act.tomb_wake  = final_word.evicting && (final_word.fstate == FS_INVALID);
        end else if (is_read && lk_free_valid) begin
          act.wr_a_valid = 1'b1;
          act.wr_a_way   = lk_free_way;
          act.wr_a_line  = pass.line;
          act.wr_a_word  = final_word;
        end

        take = pass.valid && pass.active && lk_valid && lk_unknown && row_known;

        // REPICK
        // A read whose victim way was quarantined comes back for its entry
        // only. Its line missed when it was decided, so the entry is Unique(Q),
        // and the set now has a quarantined way, so no victim is taken.
        if (pass.install) begin
          act                 = '0;
          act.valid           = pass.valid;
          act.trk             = pass.trk;
          act.kind            = pass.kind;
          act.lookup          = pass.lookup;
          act.line            = pass.line;
          act.set             = pass.set;
          act.inst_done       = 1'b1;
          final_word.fstate   = FS_UNIQUE;
          final_word.owner    = pass.agent;
          final_word.presence = q_bit;
          if (lost_word) begin
            act.wr_b_valid = 1'b1;
            act.wr_b_way   = lk_hit_way;
            act.wr_b_word  = final_word;
          end else if (lk_valid && !lk_hit && lk_free_valid) begin
            act.wr_a_valid = 1'b1;
            act.wr_a_way   = lk_free_way;
            act.wr_a_line  = pass.line;
            act.wr_a_word  = final_word;
          end
          take = pass.valid;
        end
      end

      // The answers cannot be applied to an entry that is not known, so the
      // word stays lost for the next transaction on the line.
      PASS_CORRECT: begin
        act.corrected = pass.valid;
        take          = pass.valid && lk_valid && lk_unknown;
      end

      // A quarantined victim way ends the back-invalidation without snoops or
      // a write, and the read picks a way again in a pass of its own. A lost
      // victim word is handled like a victim with holders: SnpUnique to U
      // once the pass is active. The walker's own back-invalidations are left
      // to the walker decision, which handles lost words itself.
      PASS_BINV: begin
        if (binv_quarantined) begin
          act.binv_install = 1'b1;
          act.binv_repick  = 1'b1;
        end else if (pass.active) begin
          act.wr_a_valid   = 1'b1;
          act.wr_a_way     = binv.way;
          act.wr_a_line    = binv.new_line;
          act.wr_a_word    = binv.new_word;
          act.binv_install = 1'b1;
          act.snp_valid    = (unknown_agents & AGENT_MASK) != '0;
          act.snp_op       = SNP_UNIQUE;
          act.snp_targets  = unknown_agents & AGENT_MASK;
        end
        take = pass.valid && !binv.installed && !binv.walk && (binv_quarantined || binv_lost_word);
      end

      default: ;
    endcase

    act.wr_valid = act.wr_a_valid || act.wr_b_valid || (lk_valid && lk_corrected);
  end

  // UNUSED FIELDS
  // The pass and the back-invalidation view carry fields for other decisions.
  logic unused_fields;
  assign unused_fields = ^{pass, binv};

endmodule
