// PORT PROBE OF THE HR1 TESTS
bit hr1_on;
int hr1_waiter;  // agent whose REQ flit starts the case
line_t hr1_req_line;
int hr1_releaser;  // agent whose first RSP in flit releases the predecessor
line_t hr1_line;  // line whose snoops are counted
longint hr1_cycle;
longint hr1_req_at;
longint hr1_release_at;
int hr1_data_flits;  // CompData flits to the waiter at the DAT port
longint hr1_received_base;
int hr1_comps;  // Comp to the waiter
int hr1_snoops;  // snoops on hr1_line
int hr1_waiter_snoops;  // of these, to the waiter
int hr1_releaser_snoops;  // of these, to the releaser
lhn_snp_op_e hr1_snoop_op;
longint hr1_snoop_at;
longint hr1_data_at;

always @(posedge clk) begin
  hr1_cycle++;
  if (rst_n && hr1_on) begin
    if (req_valid && int'(req_flit.src) == hr1_waiter && addr_to_line(
            req_flit.addr
        ) == hr1_req_line)
      hr1_req_at = hr1_cycle;
    if (rsp_in_valid && int'(rsp_in_flit.src) == hr1_releaser && hr1_release_at < 0)
      hr1_release_at = hr1_cycle;
    if (snp_valid && snp_flit.line == hr1_line) begin
      if (hr1_snoops == 0) begin
        hr1_snoop_op = snp_flit.opcode;
        hr1_snoop_at = hr1_cycle;
      end
      hr1_snoops++;
      if (int'(snp_flit.tgt) == hr1_waiter) hr1_waiter_snoops++;
      if (int'(snp_flit.tgt) == hr1_releaser) hr1_releaser_snoops++;
    end
    if (dat_out_valid && dat_out_flit.opcode == DAT_COMP_DATA && int'(dat_out_flit.agent) == hr1_waiter)
    begin
      if (hr1_data_flits == 0) hr1_data_at = hr1_cycle;
      hr1_data_flits++;
    end
    if (rsp_out_valid && rsp_out_flit.opcode == RSP_COMP && int'(rsp_out_flit.tgt) == hr1_waiter)
      hr1_comps++;
  end
end

// GoWrite flits seen on RSP out
longint go_writes;
logic [TRK_W-1:0] last_go_write_trk;
always @(posedge clk) begin
  if (rst_n && rsp_out_valid && rsp_out_flit.opcode == RSP_GO_WRITE) begin
    go_writes++;
    last_go_write_trk <= rsp_out_flit.htrk;
  end
end

// GoWrite trackers in the order they leave
logic [TRK_W-1:0] go_write_trks[$];
always @(posedge clk) begin
  if (rst_n && rsp_out_valid && rsp_out_flit.opcode == RSP_GO_WRITE)
    go_write_trks.push_back(rsp_out_flit.htrk);
end

// AGENT_EN WRITES AND THE REQUEST CREDITS OF ONE AGENT
int credit_agent = -1;
longint enable_access_at;  // access cycle of the last AGENT_EN write
longint credit_at[$];
always @(posedge clk) begin
  if (rst_n && psel && penable && pwrite && paddr == REG_AGENT_EN) enable_access_at = cycle;
  if (rst_n && credit_agent >= 0 && req_crd_valid && int'(req_crd_agent) == credit_agent)
    credit_at.push_back(cycle);
end

// MEMORY READ OF ONE LINE: its tracker and the R beats taken
line_t read_watch_line;
int read_watch_trk = -1;
int read_watch_beats;
always @(posedge clk) begin
  if (rst_n && m_axi_arvalid && m_axi_arready && addr_to_line(
          m_axi_araddr
      ) == read_watch_line) begin
    read_watch_trk   = int'(m_axi_arid);
    read_watch_beats = 0;
  end
  if (rst_n && m_axi_rvalid && m_axi_rready && int'(m_axi_rid) == read_watch_trk)
    read_watch_beats++;
end

// OUTPUTS DURING RESET AND APB WAIT STATES
// Outputs seen at an edge were driven at the edge before, so they must be low
// when rst_n was low at that edge.
bit reset_watch_on;
int reset_output_faults;
int apb_wait_faults;
logic rst_n_before;
longint rst_release_at;
always @(posedge clk) begin
  if (reset_watch_on && !rst_n_before && (req_crd_valid || snp_valid || rsp_out_valid ||
      dat_out_valid || m_axi_awvalid || m_axi_wvalid || m_axi_bready || m_axi_arvalid ||
      m_axi_rready || s_axi_awready || s_axi_wready || s_axi_bvalid || s_axi_arready ||
      s_axi_rvalid || pready || irq)) begin
    if (reset_output_faults == 0)
      tb_error($sformatf(
               "cycle %0d: output high after a reset edge (crd %b snp %b rsp %b dat %b aw %b w %b b %b ar %b r %b s_aw %b s_w %b s_b %b s_ar %b s_r %b pready %b irq %b)",
               cycle,
               req_crd_valid,
               snp_valid,
               rsp_out_valid,
               dat_out_valid,
               m_axi_awvalid,
               m_axi_wvalid,
               m_axi_bready,
               m_axi_arvalid,
               m_axi_rready,
               s_axi_awready,
               s_axi_wready,
               s_axi_bvalid,
               s_axi_arready,
               s_axi_rvalid,
               pready,
               irq
               ));
    reset_output_faults++;
  end
  if (rst_n && !rst_n_before) rst_release_at = cycle;
  if (reset_watch_on && rst_n && cycle - rst_release_at >= 2 && psel && penable && !pready)
    apb_wait_faults++;
  rst_n_before <= rst_n;
end

// LAST SNOOP OF ONE LINE
line_t snoop_watch_line;
lhn_snp_flit_t snoop_watch_last;
always @(posedge clk) begin
  if (rst_n && snp_valid && snp_flit.line == snoop_watch_line) snoop_watch_last = snp_flit;
end

// SNOOPS OF THE RESERVED TRACKERS, AND THE LAST SNOOP TO EACH AGENT
// The last four trackers serve only back-invalidations, so in a test without
// victims their snoops are the walker's.
typedef struct {
  longint at;
  int target;
  line_t line;
  lhn_snp_op_e opcode;
} walk_snoop_t;

walk_snoop_t walk_snoops[$];
longint last_snoop_at[MAX_AGENTS];
always @(posedge clk) begin
  if (rst_n && snp_valid) begin
    last_snoop_at[int'(snp_flit.tgt)] = cycle;
    if (int'(snp_flit.htrk) >= NUM_TRACKERS - 4)
      walk_snoops.push_back('{cycle, int'(snp_flit.tgt), snp_flit.line, snp_flit.opcode});
  end
end

// ACCESS CYCLES OF THE AGENT_EN WRITES
longint enable_writes_at[$];
always @(posedge clk) begin
  if (rst_n && psel && penable && pwrite && paddr == REG_AGENT_EN)
    enable_writes_at.push_back(cycle);
end

// RETRY AND CREDITGRANT FLITS BY CLASS
longint retry_flits_of[2];
longint grant_flits_of[2];
always @(posedge clk) begin
  if (rst_n && rsp_out_valid && rsp_out_flit.opcode == RSP_RETRY)
    retry_flits_of[rsp_out_flit.prio]++;
  if (rst_n && rsp_out_valid && rsp_out_flit.opcode == RSP_CREDIT_GRANT)
    grant_flits_of[rsp_out_flit.prio]++;
end

// APB CYCLES: access cycle of the last write, setup cycle of the last read
longint write_access_at;
longint read_setup_at;
always @(posedge clk) begin
  if (rst_n && psel && penable && pwrite) write_access_at = cycle;
  if (rst_n && psel && !penable && !pwrite) read_setup_at = cycle;
end
