// Maintenance controls and status between the register block and the walker.
interface lhn_maint_if;
  import lhn_pkg::*;

  // CONTROL
  logic           [MAX_AGENTS-1:0] agent_en;  // AGENT_EN as written
  logic                            flush_start;  // pulse
  logic           [MAX_AGENTS-1:0] flush_done_wr;  // AGENT_FLUSH_DONE write, one cycle
  logic                            scrub_en;
  logic           [          23:0] scrub_interval;
  logic                            win_start;  // FLT_WIN_SEL write, one cycle
  logic           [ SET_W_MAX-1:0] win_set;
  logic           [     WAY_W-1:0] win_way;

  // STATUS
  logic           [MAX_AGENTS-1:0] agent_removing;
  logic           [MAX_AGENTS-1:0] agent_flush_wait;
  logic           [MAX_AGENTS-1:0] agent_out;
  logic                            agent_out_event;  // some agent became out
  logic                            flush_busy;
  logic                            flush_done_event;
  logic                            removal_busy;
  logic           [          15:0] scrub_rounds;

  // FILTER READ WINDOW
  logic                            win_busy;
  logic                            win_valid;
  lhn_win_entry_t                  win_entry;

  modport regs(
      output agent_en,
      output flush_start,
      output flush_done_wr,
      output scrub_en,
      output scrub_interval,
      output win_start,
      output win_set,
      output win_way,
      input agent_removing,
      input agent_flush_wait,
      input agent_out,
      input agent_out_event,
      input flush_busy,
      input flush_done_event,
      input removal_busy,
      input scrub_rounds,
      input win_busy,
      input win_valid,
      input win_entry
  );

  modport walker(
      input agent_en,
      input flush_start,
      input flush_done_wr,
      input scrub_en,
      input scrub_interval,
      input win_start,
      input win_set,
      input win_way,
      output agent_removing,
      output agent_flush_wait,
      output agent_out,
      output agent_out_event,
      output flush_busy,
      output flush_done_event,
      output removal_busy,
      output scrub_rounds,
      output win_busy,
      output win_valid,
      output win_entry
  );
endinterface
