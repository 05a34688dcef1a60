// Records passed between the stages and blocks of the tracker.
package lhn_tracker_pkg;
  import lhn_pkg::*;

  localparam int unsigned RSVD_W = $clog2(RSVD_TRACKERS);

  // PASS KINDS
  typedef enum logic [1:0] {
    PASS_DECIDE  = 2'd0,  // decision pass of a request
    PASS_CORRECT = 2'd1,  // entry rewrite after the last snoop answer
    PASS_BINV    = 2'd2,  // back-invalidation
    PASS_WALK    = 2'd3   // walker visit of a set, no tracker
  } lhn_pass_kind_e;

  // DMA REQUEST KINDS
  typedef enum logic [1:0] {
    DMA_NONE  = 2'd0,
    DMA_READ  = 2'd1,
    DMA_WRITE = 2'd2
  } lhn_dma_kind_e;

  // ATOMIC TARGET
  typedef struct packed {
    lhn_atomic_op_e        op;
    logic [2:0]            size;
    logic [LINE_OFS_W-1:0] offset;  // addr[5:0]
  } lhn_atomic_req_t;

  // STATIC FIELDS OF A TRACKER
  typedef struct packed {
    logic [LINE_W-1:0]  line;
    logic [AGENT_W-1:0] agent;
    logic [TXN_W-1:0]   txn;
    lhn_req_op_e        opcode;
    lhn_atomic_req_t    atomic;
    lhn_dma_kind_e      dma;
  } lhn_trk_static_t;

  // ONE PASS IN P1 TO P5
  typedef struct packed {
    logic                  valid;
    logic [TRK_W-1:0]      trk;
    lhn_pass_kind_e        kind;
    logic                  lookup;       // filter read issued at P1
    logic                  inserted;     // hazard insert issued at P1
    logic                  active;       // owns its line
    logic [LINE_W-1:0]     line;
    logic [SET_W_MAX-1:0]  set;
    logic [AGENT_W-1:0]    agent;
    logic [TXN_W-1:0]      txn;
    lhn_req_op_e           opcode;
    lhn_atomic_req_t       atomic;
    lhn_dma_kind_e         dma;
    logic                  corr_drop;    // snooped agent answered I
    logic                  corr_shared;  // snooped owner answered S
    logic [AGENT_W-1:0]    snp_agent;
    logic [MAX_AGENTS-1:0] walk_mask;    // agents to back-invalidate
    logic [WAY_W-1:0]      walk_from;    // lowest way, or the read-window way
    logic                  walk_window;
    logic                  install;      // the read picks a way again for its entry
  } lhn_pass_t;

  // BACK-INVALIDATION RECORD AS SEEN BY P5
  typedef struct packed {
    logic                  installed;
    logic [WAY_W-1:0]      way;
    logic [LINE_W-1:0]     new_line;
    lhn_fword_t            new_word;
    logic                  walk;       // started by the walker, no read waits
    logic [MAX_AGENTS-1:0] walk_mask;
  } lhn_binv_view_t;

  // P5 DECISION, HELD IN P6
  typedef struct packed {
    logic                 valid;
    logic [TRK_W-1:0]     trk;
    lhn_pass_kind_e       kind;
    logic                 lookup;
    logic [LINE_W-1:0]    line;
    logic [SET_W_MAX-1:0] set;

    // FILTER ROW WRITE
    logic              wr_valid;
    logic              wr_a_valid;
    logic [WAY_W-1:0]  wr_a_way;
    logic [LINE_W-1:0] wr_a_line;
    lhn_fword_t        wr_a_word;
    logic              wr_b_valid;
    logic [WAY_W-1:0]  wr_b_way;
    lhn_fword_t        wr_b_word;

    // SNOOP JOB
    logic                  snp_valid;
    lhn_snp_op_e           snp_op;
    logic [MAX_AGENTS-1:0] snp_targets;
    logic                  snp_keep_dirty;
    logic [AGENT_W-1:0]    fwd_agent;
    logic [TXN_W-1:0]      fwd_txn;

    // REQUEST OUTCOME
    logic               decided;
    logic               hold_line;      // release to the hazard unit when finished
    logic               need_ack;
    logic               cd_todo;
    logic               cd_if_nofwd;    // CompData from the home unless the owner forwarded
    lhn_state_e         cd_state;
    logic               mrd_todo;
    logic               mrd_if_nodata;  // memory read unless snoop data came
    logic               inst_wait;      // entry waits for a back-invalidation
    logic               takes_dirty;    // requester takes dirty ownership
    logic               keep_check;     // answer may differ from the written entry
    logic               exp_owned;
    logic [AGENT_W-1:0] snp_agent;
    logic               write_back;
    logic               rsp_todo;
    lhn_rsp_op_e        rsp_op;
    lhn_state_e         rsp_state;
    logic               repass;
    logic               corrected;
    logic               tomb_wake;      // left a tombstone on the pass line
    logic               atomic;         // GoWrite after the data, operand to the ALU
    lhn_atomic_req_t    atomic_req;
    logic               mwr_todo;       // memory write of the line after the answers
    logic               dma_data;       // DMA read waits for its line in the buffer
    logic               dma_park;       // DMA write waits for its last W beat
    logic               merge_take;     // DMA partial write holds a merge credit
    logic               merge_park;     // and waits for one

    // BACK-INVALIDATION
    logic                  binv_alloc;
    logic [RSVD_W-1:0]     binv_idx;
    logic [LINE_W-1:0]     binv_line;
    logic [WAY_W-1:0]      binv_way;
    lhn_fword_t            binv_word;
    logic                  binv_install;
    logic                  binv_repick;   // victim way quarantined, the read picks again
    logic                  inst_done;     // the read's entry is in place, or never will be
    logic                  binv_walk;
    logic [MAX_AGENTS-1:0] binv_mask;
  } lhn_action_t;

endpackage
