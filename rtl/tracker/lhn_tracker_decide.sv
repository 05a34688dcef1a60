// P5 protocol decision from the registered lookup result and the pass fields.
module lhn_tracker_decide
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
#(
    parameter int unsigned NUM_AGENTS = 32
) (
    input  lhn_pass_t                          pass,
    input  logic                               lk_valid,
    input  logic                               lk_hit,
    input  logic           [        WAY_W-1:0] lk_hit_way,
    input  lhn_fword_t                         lk_hit_word,
    input  logic                               lk_free_valid,
    input  logic           [        WAY_W-1:0] lk_free_way,
    input  logic                               lk_victim_valid,
    input  logic           [        WAY_W-1:0] lk_victim_way,
    input  lhn_fword_t                         lk_victim_word,
    input  logic           [       LINE_W-1:0] lk_victim_line,
    input  logic                               lk_corrected,
    input  lhn_mode_t                          mode,
    input  logic           [RSVD_TRACKERS-1:0] rsvd_avail,
    input  lhn_binv_view_t                     binv,
    output lhn_action_t                        act
);

  localparam logic [MAX_AGENTS-1:0] AGENT_MASK = MAX_AGENTS'((64'd1 << NUM_AGENTS) - 64'd1);

  // LOOKUP VIEW
  logic                        hit;
  lhn_fword_t                  word;
  logic       [MAX_AGENTS-1:0] holders;
  logic                        live;
  logic                        keep_evicting;
  logic       [MAX_AGENTS-1:0] q_bit;
  logic       [MAX_AGENTS-1:0] others;
  logic       [MAX_AGENTS-1:0] rest;
  logic                        q_in;
  logic       [MAX_AGENTS-1:0] owner_bit;
  logic                        owner_like;
  logic                        q_owner;
  logic                        foreign_owner;
  logic                        sole_owner;
  lhn_fword_t                  empty_word;
  logic                        dct;
  logic                        moesi;

  assign hit           = lk_valid && lk_hit;
  assign word          = lk_hit_word;
  assign holders       = hit ? (word.presence & AGENT_MASK) : '0;
  assign live          = hit && (word.fstate != FS_INVALID);
  assign keep_evicting = hit && word.evicting;
  assign q_bit         = MAX_AGENTS'(1) << pass.agent;
  assign others        = holders & ~q_bit;
  assign rest          = holders & ~q_bit;
  assign q_in          = |(holders & q_bit);
  assign owner_bit     = MAX_AGENTS'(1) << word.owner;
  assign owner_like    = live && (word.fstate == FS_UNIQUE || word.fstate == FS_OWNED);
  assign q_owner       = owner_like && (word.owner == pass.agent);
  assign foreign_owner = owner_like && (word.owner != pass.agent);
  assign sole_owner    = foreign_owner && (others == owner_bit);
  assign dct           = mode.direct_transfer;
  assign moesi         = mode.moesi;

  // An entry left without holders stays the victim line's entry while it is evicting.
  always_comb begin
    empty_word = '0;
    empty_word.evicting = keep_evicting;
  end

  // FIRST FREE RESERVED TRACKER
  logic              rsvd_any;
  logic [RSVD_W-1:0] rsvd_pick;

  always_comb begin
    rsvd_any  = |rsvd_avail;
    rsvd_pick = '0;
    for (int i = RSVD_TRACKERS - 1; i >= 0; i--) begin
      if (rsvd_avail[i]) rsvd_pick = RSVD_W'(i);
    end
  end

  // ATOMIC LEGALITY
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

  // REQUEST DECISION
  logic       is_read;
  lhn_fword_t line_word;
  lhn_fword_t fixed_word;

  always_comb begin
    act                = '0;
    act.valid          = pass.valid;
    act.trk            = pass.trk;
    act.kind           = pass.kind;
    act.lookup         = pass.lookup;
    act.line           = pass.line;
    act.set            = pass.set;
    act.fwd_agent      = pass.agent;
    act.fwd_txn        = pass.txn;
    act.snp_agent      = word.owner;
    act.snp_keep_dirty = moesi;
    act.atomic_req     = pass.atomic;
    is_read            = 1'b0;
    line_word          = word;
    fixed_word         = word;

    unique case (pass.kind)
      PASS_DECIDE: begin
        if (pass.valid && pass.active) begin
          act.decided   = 1'b1;
          act.hold_line = 1'b1;

          unique case (pass.opcode)
            REQ_READ_SHARED: begin
              is_read      = 1'b1;
              act.need_ack = 1'b1;
              if (foreign_owner) begin
                act.snp_valid = 1'b1;
                act.snp_op = dct ? SNP_SHARED_FWD : SNP_SHARED;
                act.snp_targets = owner_bit;
                act.cd_todo = !dct;
                act.cd_if_nofwd = dct;
                act.mrd_if_nodata = 1'b1;
                act.cd_state = ST_S;
                act.keep_check = 1'b1;
                act.exp_owned = moesi;
                line_word = '{
                    evicting: keep_evicting,
                    fstate: moesi ? FS_OWNED : FS_SHARED,
                    owner: word.owner,
                    presence: holders | q_bit
                };
              end else if (|others) begin
                act.mrd_todo = 1'b1;
                act.cd_todo = 1'b1;
                act.cd_state = ST_S;
                line_word = '{
                    evicting: keep_evicting,
                    fstate: FS_SHARED,
                    owner: word.owner,
                    presence: holders | q_bit
                };
              end else begin
                act.mrd_todo = 1'b1;
                act.cd_todo = 1'b1;
                act.cd_state = ST_E;
                line_word = '{
                    evicting: keep_evicting,
                    fstate: FS_UNIQUE,
                    owner: pass.agent,
                    presence: q_bit
                };
              end
            end

            REQ_READ_UNIQUE, REQ_UPGRADE: begin
              act.need_ack = 1'b1;
              act.takes_dirty = 1'b1;
              line_word = '{
                  evicting: keep_evicting,
                  fstate: FS_UNIQUE,
                  owner: pass.agent,
                  presence: q_bit
              };
              if (pass.opcode == REQ_UPGRADE && q_in) begin
                // An Upgrade that keeps its copy invalidates the others and gets Comp(M).
                act.rsp_todo    = 1'b1;
                act.rsp_op      = RSP_COMP;
                act.rsp_state   = ST_M;
                act.snp_valid   = |others;
                act.snp_op      = SNP_INVALIDATE;
                act.snp_targets = others;
              end else begin
                is_read      = 1'b1;
                act.cd_state = ST_E;
                if (sole_owner) begin
                  act.snp_valid     = 1'b1;
                  act.snp_op        = dct ? SNP_UNIQUE_FWD : SNP_UNIQUE;
                  act.snp_targets   = owner_bit;
                  act.cd_todo       = !dct;
                  act.cd_if_nofwd   = dct;
                  act.mrd_if_nodata = 1'b1;
                end else if (foreign_owner) begin
                  // An owner with sharers is not asked to forward, and CompData follows the last answer.
                  act.snp_valid     = 1'b1;
                  act.snp_op        = SNP_UNIQUE;
                  act.snp_targets   = others;
                  act.cd_todo       = 1'b1;
                  act.mrd_if_nodata = 1'b1;
                end else if (|others) begin
                  act.snp_valid   = 1'b1;
                  act.snp_op      = SNP_UNIQUE;
                  act.snp_targets = others;
                  act.mrd_todo    = 1'b1;
                  act.cd_todo     = 1'b1;
                end else begin
                  act.mrd_todo = 1'b1;
                  act.cd_todo  = 1'b1;
                end
              end
            end

            REQ_WRITE_BACK: begin
              act.rsp_todo = 1'b1;
              if (q_owner) begin
                act.rsp_op     = RSP_GO_WRITE;
                act.write_back = 1'b1;
                if (word.fstate == FS_OWNED && |rest) begin
                  line_word = '{
                      evicting: keep_evicting,
                      fstate: FS_SHARED,
                      owner: word.owner,
                      presence: rest
                  };
                end else begin
                  line_word = empty_word;
                end
              end else begin
                act.rsp_op = RSP_COMP;
                if (q_in) begin
                  line_word          = word;
                  line_word.presence = rest;
                  if (!(|rest)) line_word = empty_word;
                end
              end
            end

            REQ_EVICT: begin
              act.rsp_todo = 1'b1;
              act.rsp_op   = RSP_COMP;
              if (q_in) begin
                if (!(|rest)) begin
                  line_word = empty_word;
                end else if (q_owner) begin
                  line_word = '{
                      evicting: keep_evicting,
                      fstate: FS_SHARED,
                      owner: word.owner,
                      presence: rest
                  };
                end else begin
                  line_word          = word;
                  line_word.presence = rest;
                end
              end
            end

            // Every holder is invalidated, the requester included, and the
            // line goes to memory after the operation.
            REQ_ATOMIC: begin
              act.rsp_todo = 1'b1;
              if (atomic_legal) begin
                act.atomic     = 1'b1;
                act.rsp_op     = RSP_GO_WRITE;
                act.write_back = 1'b1;
                line_word      = empty_word;
                if (|holders) begin
                  act.snp_valid     = 1'b1;
                  act.snp_op        = SNP_UNIQUE;
                  act.snp_targets   = holders;
                  act.mrd_if_nodata = 1'b1;
                end else begin
                  act.mrd_todo = 1'b1;
                end
              end else begin
                act.rsp_op = RSP_COMP_ERR;
              end
            end

            // An unsupported request was not looked up or inserted, so it
            // gets CompErr, changes nothing and holds no line.
            default: begin
              act.rsp_todo  = 1'b1;
              act.rsp_op    = RSP_COMP_ERR;
              act.hold_line = 1'b0;
            end
          endcase

          // ENTRY WRITE
          if (hit) begin
            act.wr_b_valid = (line_word != word);
            act.wr_b_way = lk_hit_way;
            act.wr_b_word = line_word;
            act.tomb_wake  = line_word.evicting && (line_word.fstate == FS_INVALID) &&
                (word.fstate != FS_INVALID);
          end else if (is_read && lk_free_valid) begin
            act.wr_a_valid = 1'b1;
            act.wr_a_way   = lk_free_way;
            act.wr_a_line  = pass.line;
            act.wr_a_word  = line_word;
          end else if (is_read && lk_victim_valid && rsvd_any) begin
            act.wr_b_valid         = 1'b1;
            act.wr_b_way           = lk_victim_way;
            act.wr_b_word          = lk_victim_word;
            act.wr_b_word.evicting = 1'b1;
            act.inst_wait          = 1'b1;
            act.binv_alloc         = 1'b1;
            act.binv_idx           = rsvd_pick;
            act.binv_line          = lk_victim_line;
            act.binv_way           = lk_victim_way;
            act.binv_word          = line_word;
          end else if (is_read) begin
            // With no way for the line nothing happens and the read re-passes.
            act.decided     = 1'b0;
            act.hold_line   = 1'b0;
            act.need_ack    = 1'b0;
            act.mrd_todo    = 1'b0;
            act.cd_todo     = 1'b0;
            act.takes_dirty = 1'b0;
            act.repass      = 1'b1;
          end
        end
      end

      PASS_CORRECT: begin
        act.corrected = pass.valid;
        if (live) begin
          fixed_word.fstate = FS_SHARED;
          if (pass.corr_drop) begin
            fixed_word.presence = holders & ~(MAX_AGENTS'(1) << pass.snp_agent);
          end
          if (!(|fixed_word.presence)) fixed_word = empty_word;
          act.wr_b_valid = (pass.corr_drop || pass.corr_shared) && (fixed_word != word);
          act.wr_b_way = lk_hit_way;
          act.wr_b_word = fixed_word;
          act.tomb_wake  = act.wr_b_valid && fixed_word.evicting &&
              (fixed_word.fstate == FS_INVALID);
        end
      end

      PASS_BINV: begin
        if (pass.valid && !binv.installed) begin
          // The victim is gone when its way no longer holds it with holders.
          if (!(live && lk_hit_way == binv.way) || pass.active) begin
            act.wr_a_valid     = 1'b1;
            act.wr_a_way       = binv.way;
            act.wr_a_line      = binv.new_line;
            act.wr_a_word      = binv.new_word;
            act.binv_install   = 1'b1;
            act.snp_valid      = live && (lk_hit_way == binv.way) && (|holders);
            act.snp_op         = SNP_UNIQUE;
            act.snp_targets    = holders;
            act.snp_keep_dirty = 1'b0;
          end
        end
      end

      default: ;
    endcase

    act.wr_valid = act.wr_a_valid || act.wr_b_valid || (lk_valid && lk_corrected);

    // KeepDirty is defined for SnpShared and SnpSharedFwd only.
    act.snp_keep_dirty = act.snp_keep_dirty &&
        (act.snp_op == SNP_SHARED || act.snp_op == SNP_SHARED_FWD);

    // Only forwarding snoops name the requester, other snoops send zero.
    if (!(act.snp_op inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD})) begin
      act.fwd_agent = '0;
      act.fwd_txn   = '0;
    end
  end

  // UNUSED MODE FIELDS
  logic unused_fields;
  assign unused_fields = ^{mode.victim_policy, mode.agent_enable, pass.inserted, pass.dma, pass.walk_mask,
                           pass.walk_from, pass.walk_window, pass.install, binv.walk, binv.walk_mask};

endmodule
