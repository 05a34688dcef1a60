package lhn_ref_pkg;
  import lhn_pkg::*;

  // DPI IMPORTS
  import "DPI-C" function void lhn_model_configure(
    int num_agents,
    int moesi,
    int direct_transfer,
    int filter_sets
  );
  import "DPI-C" function void lhn_home_trackers(int num_trackers);
  import "DPI-C" function void lhn_model_reset();
  import "DPI-C" function void lhn_model_cycle(longint cycle);
  import "DPI-C" function void lhn_model_max_prints(int count);
  import "DPI-C" function void lhn_model_agent_request(
    int agent,
    longint line,
    int op
  );
  import "DPI-C" function void lhn_model_agent_state(
    int agent,
    longint line,
    int state
  );
  import "DPI-C" function void lhn_model_agent_store(
    int agent,
    longint line,
    bit [511:0] value
  );
  import "DPI-C" function void lhn_model_agent_load(
    int agent,
    longint line,
    bit [511:0] value
  );
  import "DPI-C" function void lhn_model_agent_fill(
    int agent,
    longint line,
    bit [511:0] value,
    int granted
  );
  import "DPI-C" function void lhn_model_agent_comp(
    int agent,
    longint line,
    int granted
  );
  import "DPI-C" function void lhn_model_mem_write_wuser(
    longint line,
    bit [511:0] value,
    longint strb,
    int poison
  );
  import "DPI-C" function void lhn_model_dirty_data(
    longint line,
    int poison
  );
  import "DPI-C" function void lhn_model_dma_write(
    longint line,
    bit [511:0] value,
    longint strb
  );
  import "DPI-C" function void lhn_model_dma_read(
    longint line,
    bit [511:0] value,
    longint strb,
    longint issue_cycle
  );
  import "DPI-C" function void lhn_model_error(string what);
  import "DPI-C" function int lhn_model_errors();
  import "DPI-C" function int lhn_model_final_check();
  import "DPI-C" function int lhn_model_state_of(
    int agent,
    longint line
  );
  import "DPI-C" function int lhn_model_moesi_seen();
  import "DPI-C" function int lhn_model_direct_transfer_seen();
  import "DPI-C" function int lhn_model_line_count();
  import "DPI-C" function void lhn_model_line_get(
    int index,
    output longint line,
    output int holders
  );
  import "DPI-C" function void lhn_model_latest(
    longint line,
    output bit [511:0] value
  );
  import "DPI-C" function void lhn_model_initial(
    longint line,
    output bit [511:0] value
  );

  // HOME MODEL, FED BY THE PORT MONITOR
  import "DPI-C" function void lhn_home_reset();
  import "DPI-C" function void lhn_home_cycle(longint cycle);
  import "DPI-C" function void lhn_home_mode(
    int moesi,
    int direct_transfer
  );
  import "DPI-C" function void lhn_home_policy(int policy);
  import "DPI-C" function void lhn_home_request(
    int agent,
    int txn,
    int op,
    longint line
  );
  import "DPI-C" function void lhn_home_atomic(
    int agent,
    int txn,
    int atomic_op,
    int size_log2,
    int offset
  );
  import "DPI-C" function void lhn_home_snoop(
    int htrk,
    int tgt,
    int op,
    longint line,
    int keep_dirty,
    int fwd_agent,
    int fwd_txn
  );
  import "DPI-C" function void lhn_home_answer(
    int src,
    int htrk,
    int kind,
    int state,
    int dirty,
    int fwded
  );
  import "DPI-C" function void lhn_home_response(
    int tgt,
    int txn,
    int htrk,
    int op,
    int state
  );
  import "DPI-C" function void lhn_home_installed(
    int tgt,
    int txn,
    int installed
  );
  import "DPI-C" function void lhn_home_data(
    int tgt,
    int txn,
    int htrk,
    int state,
    int idx
  );
  import "DPI-C" function void lhn_home_comp_ack(
    int src,
    int htrk
  );
  import "DPI-C" function void lhn_home_write_data(
    int src,
    int htrk,
    int cancel,
    int idx
  );
  import "DPI-C" function void lhn_home_flush();
  import "DPI-C" function void lhn_home_mem_read(
    int id,
    longint line
  );
  import "DPI-C" function void lhn_home_mem_write(
    int id,
    longint line
  );
  import "DPI-C" function void lhn_home_mem_b(int id);
  import "DPI-C" function int lhn_home_check_due(
    output longint line,
    input int all
  );
  import "DPI-C" function void lhn_home_filter(
    longint line,
    int found,
    int evicting,
    int fstate,
    int owner,
    longint presence
  );
  import "DPI-C" function int lhn_home_final_check();
  import "DPI-C" function void lhn_home_cover_report();
  import "DPI-C" function longint lhn_home_policy_checks();
  import "DPI-C" function longint lhn_home_flag_checks();
  import "DPI-C" function int lhn_home_set_view_due(output longint line);
  import "DPI-C" function void lhn_home_set_view(
    longint line,
    int marked
  );

  // AGENT REMOVAL AND FILTER ERRORS
  import "DPI-C" function void lhn_home_agent_enable(longint mask);
  import "DPI-C" function int lhn_home_agent_out(int agent);
  import "DPI-C" function int lhn_home_agent_status(int agent);
  import "DPI-C" function void lhn_home_state_error(longint line);
  import "DPI-C" function void lhn_home_quarantine(
    int set,
    longint lost_line,
    int lost
  );
  import "DPI-C" function int lhn_home_presence_unknown(longint line);
  import "DPI-C" function void lhn_home_maint_report();
  import "DPI-C" function void lhn_model_agent_comp_err(
    int agent,
    longint line
  );

  // Answer kinds of lhn_home_answer
  localparam int HOME_ANSWER_RESP = 0;
  localparam int HOME_ANSWER_FWDED = 1;
  localparam int HOME_ANSWER_DATA = 2;
  // ATOMICS
  import "DPI-C" function void lhn_atomic_model_reset();
  import "DPI-C" function void lhn_atomic_model_poison(
    longint line,
    int mask
  );
  import "DPI-C" function int lhn_atomic_model_issue(
    int agent,
    longint line,
    int op,
    int size_log2,
    int offset,
    bit [255:0] operand,
    int operand_poison
  );
  import "DPI-C" function void lhn_atomic_model_comp_err(
    int agent,
    longint line,
    int op,
    int size_log2,
    int offset
  );
  import "DPI-C" function void lhn_atomic_model_result(
    int agent,
    longint line,
    int idx,
    bit [255:0] data,
    int poison
  );
  import "DPI-C" function int lhn_atomic_model_final_check();
  import "DPI-C" function longint lhn_atomic_model_count(int which);

  class lhn_ref;
    static longint now;

    // SETUP
    static function void configure(int num_agents, bit moesi, bit direct_transfer, int filter_sets);
      lhn_model_configure(num_agents, int'(moesi), int'(direct_transfer), filter_sets);
    endfunction

    // The last four trackers are taken as back-invalidations.
    static function void trackers(int num_trackers);
      lhn_home_trackers(num_trackers);
    endfunction

    // Clears the directory and store order, for a DUT reset or a new test.
    static function void reset();
      lhn_model_reset();
      lhn_atomic_model_reset();
    endfunction

    static function void cycle(longint c);
      now = c;
      lhn_model_cycle(c);
    endfunction

    static function void max_prints(int count);
      lhn_model_max_prints(count);
    endfunction

    // AGENT EVENTS
    static function void agent_request(int agent, logic [LINE_W-1:0] line, lhn_req_op_e op);
      lhn_model_agent_request(agent, longint'(line), int'(op));
    endfunction

    static function void agent_state(int agent, logic [LINE_W-1:0] line, lhn_state_e state);
      lhn_model_agent_state(agent, longint'(line), int'(state));
    endfunction

    static function void agent_store(int agent, logic [LINE_W-1:0] line, logic [511:0] value);
      known(value, "agent_store", agent, line);
      lhn_model_agent_store(agent, longint'(line), value);
    endfunction

    static function void agent_load(int agent, logic [LINE_W-1:0] line, logic [511:0] value);
      known(value, "agent_load", agent, line);
      lhn_model_agent_load(agent, longint'(line), value);
    endfunction

    static function void agent_fill(int agent, logic [LINE_W-1:0] line, logic [511:0] value,
                                    lhn_state_e granted);
      known(value, "agent_fill", agent, line);
      lhn_model_agent_fill(agent, longint'(line), value, int'(granted));
    endfunction

    static function void agent_comp(int agent, logic [LINE_W-1:0] line, lhn_state_e granted);
      lhn_model_agent_comp(agent, longint'(line), int'(granted));
    endfunction

    // ATOMICS
    // Words of a line that memory holds poisoned, eight bits a line
    static function void atomic_poison(logic [LINE_W-1:0] line, logic [7:0] mask);
      lhn_atomic_model_poison(longint'(line), int'(mask));
    endfunction

    static function bit atomic_issue(int agent, logic [LINE_W-1:0] line, logic [3:0] op,
                                     logic [2:0] size, logic [LINE_OFS_W-1:0] offset,
                                     logic [FLIT_DATA_W-1:0] operand,
                                     logic [WORDS_PER_FLIT-1:0] poison);
      known(512'(operand), "atomic_issue", agent, line);
      return lhn_atomic_model_issue(
          agent, longint'(line), int'(op), int'(size), int'(offset), operand, int'(poison)
      ) != 0;
    endfunction

    static function void atomic_comp_err(int agent, logic [LINE_W-1:0] line, logic [3:0] op,
                                         logic [2:0] size, logic [LINE_OFS_W-1:0] offset);
      lhn_atomic_model_comp_err(agent, longint'(line), int'(op), int'(size), int'(offset));
    endfunction

    static function void atomic_result(int agent, logic [LINE_W-1:0] line, logic idx,
                                       logic [FLIT_DATA_W-1:0] data,
                                       logic [WORDS_PER_FLIT-1:0] poison);
      known(512'(data), "atomic_result", agent, line);
      lhn_atomic_model_result(agent, longint'(line), int'(idx), data, int'(poison));
    endfunction

    // Issued, applied, poisoned, CompErr and checked results since reset
    static function longint atomic_count(int which);
      return lhn_atomic_model_count(which);
    endfunction

    // MEMORY AND DMA EVENTS
    static function void mem_write(logic [LINE_W-1:0] line, logic [511:0] value, logic [63:0] strb,
                                   logic [7:0] poison);
      logic [511:0] strobed;
      for (int b = 0; b < 64; b++) strobed[b*8+:8] = strb[b] ? value[b*8+:8] : 8'h00;
      known(strobed, "mem_write", -1, line);
      lhn_model_mem_write_wuser(longint'(line), value, longint'(strb), int'(poison));
    endfunction

    // Dirty snoop data, which a DMA partial write may merge over
    static function void dirty_data(logic [LINE_W-1:0] line, logic [7:0] poison);
      lhn_model_dirty_data(longint'(line), int'(poison));
    endfunction

    static function void dma_write(logic [LINE_W-1:0] line, logic [511:0] value, logic [63:0] strb);
      lhn_model_dma_write(longint'(line), value, longint'(strb));
    endfunction

    static function void dma_read(logic [LINE_W-1:0] line, logic [511:0] value, logic [63:0] strb,
                                  longint issue_cycle);
      lhn_model_dma_read(longint'(line), value, longint'(strb), issue_cycle);
    endfunction

    // RESULTS
    static function void error(string what);
      lhn_model_error(what);
    endfunction

    static function int errors();
      return lhn_model_errors();
    endfunction

    static function void final_check();
      void'(lhn_atomic_model_final_check());
      void'(lhn_model_final_check());
    endfunction

    // QUERIES
    static function lhn_state_e state_of(int agent, logic [LINE_W-1:0] line);
      return lhn_state_e'(lhn_model_state_of(agent, longint'(line)));
    endfunction

    static function bit moesi_seen();
      return lhn_model_moesi_seen() != 0;
    endfunction

    static function bit direct_transfer_seen();
      return lhn_model_direct_transfer_seen() != 0;
    endfunction

    static function int line_count();
      return lhn_model_line_count();
    endfunction

    static function void line_get(int index, output logic [LINE_W-1:0] line,
                                  output logic [MAX_AGENTS-1:0] holders);
      longint line_value;
      int holder_mask;
      lhn_model_line_get(index, line_value, holder_mask);
      line = LINE_W'(line_value);
      holders = MAX_AGENTS'(holder_mask);
    endfunction

    static function logic [511:0] latest(logic [LINE_W-1:0] line);
      bit [511:0] value;
      lhn_model_latest(longint'(line), value);
      return value;
    endfunction

    static function logic [511:0] initial_value(logic [LINE_W-1:0] line);
      bit [511:0] value;
      lhn_model_initial(longint'(line), value);
      return value;
    endfunction

    // X in a value would be read as zero by the model, so it is an error of its own.
    static function void known(logic [511:0] value, string what, int agent,
                               logic [LINE_W-1:0] line);
      if ($isunknown(value))
        lhn_model_error($sformatf("%s: agent %0d line 0x%011h carries X or Z", what, agent, line));
    endfunction
  endclass

endpackage
