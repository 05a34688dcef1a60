// Modes and status between the register block and the other units.
interface lhn_csr_if;
  import lhn_pkg::*;

  lhn_mode_t                     mode;
  logic                          init_done;  // filter sweep finished
  logic                          flt_quarantined;  // a lookup has seen an uncorrectable tag word
  logic         [       TRK_W:0] trk_busy;  // allocated trackers

  // AGENT REMOVAL
  logic         [MAX_AGENTS-1:0] agent_removing;  // in removal, not yet out
  logic         [MAX_AGENTS-1:0] agent_out;
  logic         [MAX_AGENTS-1:0] agent_ingress_busy;  // buffered, retried or granted requests
  logic         [MAX_AGENTS-1:0] agent_trk_busy;  // holds a general tracker
  logic         [MAX_AGENTS-1:0] agent_unknown;  // snooped on unknown presence
  logic         [MAX_AGENTS-1:0] agent_snp_owed;  // snoop flits not sent or answers not in yet

  // ERROR EVENTS, ONE PORT A SOURCE
  lhn_err_evt_t                  err_ingress;
  lhn_err_evt_t                  err_filter;
  lhn_err_evt_t                  err_tracker_ack;  // CompAck on RSP in
  lhn_err_evt_t                  err_tracker_data;  // WriteData judged on DAT in
  lhn_err_evt_t                  err_tracker_done;  // snoop done report
  lhn_err_evt_t                  err_snoop_rsp;
  lhn_err_evt_t                  err_snoop_dat;
  lhn_err_evt_t                  err_databuf_din;  // DAT-in flit with a bad opcode
  lhn_err_evt_t                  err_databuf;  // bank readers
  lhn_err_evt_t                  err_memport_rd;
  lhn_err_evt_t                  err_memport_wr;

  modport regs(
      output mode,
      input init_done,
      input flt_quarantined,
      input trk_busy,
      input err_ingress,
      input err_filter,
      input err_tracker_ack,
      input err_tracker_data,
      input err_tracker_done,
      input err_snoop_rsp,
      input err_snoop_dat,
      input err_databuf_din,
      input err_databuf,
      input err_memport_rd,
      input err_memport_wr
  );

  modport walker(
      input flt_quarantined,
      output agent_removing,
      output agent_out,
      input agent_ingress_busy,
      input agent_trk_busy,
      output agent_unknown,
      input agent_snp_owed
  );

  modport ingress(
      input mode,
      input init_done,
      input agent_removing,
      input agent_out,
      output agent_ingress_busy,
      output err_ingress
  );
  modport filter(input mode, output init_done, output flt_quarantined, output err_filter);
  modport tracker(
      input mode,
      input init_done,
      input agent_removing,
      input agent_unknown,
      output trk_busy,
      output agent_trk_busy,
      output err_tracker_ack,
      output err_tracker_data,
      output err_tracker_done
  );
  modport snoop(
      input mode,
      input agent_out,
      output agent_snp_owed,
      output err_snoop_rsp,
      output err_snoop_dat
  );
  modport databuf(output err_databuf_din, output err_databuf);
  modport memport(output err_memport_rd, output err_memport_wr);
endinterface
