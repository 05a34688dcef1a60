// Proof harness for lhn_ioport_order: same-ID issue order, each burst issued once, and issue within a bound.
module lhn_ioport_order_fv
  import lhn_pkg::*;
  import lhn_ioport_pkg::*;
#(
    parameter int unsigned ID_W = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              alloc_valid,
    input logic [  ID_W-1:0] alloc_id,
    input logic              alloc_ready,
    input logic              event_a_valid,
    input logic [SLOT_W-1:0] event_a_slot,
    input logic              event_b_valid,
    input logic [SLOT_W-1:0] event_b_slot,
    input logic              issue_ready,
    input logic              free_valid,
    input logic [SLOT_W-1:0] free_slot
);

  localparam int unsigned SLOTS = DMA_QUOTA;
  localparam int unsigned ISSUE_BOUND = SLOTS + 1;  // cycles with issue_ready
  localparam int unsigned AGE_W = $clog2(ISSUE_BOUND + 2);

  typedef logic [SLOT_W-1:0] slot_t;

  slot_t            alloc_slot;
  logic             issue_valid;
  slot_t            issue_slot;
  logic  [ID_W-1:0] issue_id;

  lhn_ioport_order #(
      .ID_W(ID_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (alloc_valid),
      .alloc_id     (alloc_id),
      .alloc_ready  (alloc_ready),
      .alloc_slot   (alloc_slot),
      .event_a_valid(event_a_valid),
      .event_a_slot (event_a_slot),
      .event_b_valid(event_b_valid),
      .event_b_slot (event_b_slot),
      .issue_valid  (issue_valid),
      .issue_ready  (issue_ready),
      .issue_slot   (issue_slot),
      .issue_id     (issue_id),
      .free_valid   (free_valid),
      .free_slot    (free_slot)
  );

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // REFERENCE SLOTS
  // older[s][t]: s and t wait with one ID, and s was allocated first.
  logic [SLOTS-1:0] used;
  logic [SLOTS-1:0] issued;
  logic [SLOTS-1:0] ready;
  logic [ ID_W-1:0] slot_id    [SLOTS];
  logic [SLOTS-1:0] older      [SLOTS];
  logic [ SLOT_W:0] used_count;
  logic [SLOTS-1:0] waiting;
  logic [SLOTS-1:0] has_older;
  logic             take;

  assign take = issue_valid && issue_ready;

  always_comb begin
    waiting = used & ~issued;
    for (int t = 0; t < int'(SLOTS); t++) begin
      has_older[t] = 1'b0;
      for (int s = 0; s < int'(SLOTS); s++) begin
        if (older[s][t] && waiting[s]) has_older[t] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used       <= '0;
      issued     <= '0;
      ready      <= '0;
      used_count <= '0;
      for (int s = 0; s < int'(SLOTS); s++) older[s] <= '0;
    end else begin
      used_count <= used_count + (SLOT_W + 1)'(alloc_valid) - (SLOT_W + 1)'(free_valid);
      if (event_a_valid) ready[event_a_slot] <= 1'b1;
      if (event_b_valid) ready[event_b_slot] <= 1'b1;
      if (take) begin
        issued[issue_slot] <= 1'b1;
        older[issue_slot]  <= '0;
      end
      if (free_valid) used[free_slot] <= 1'b0;
      if (alloc_valid) begin
        used[alloc_slot]    <= 1'b1;
        issued[alloc_slot]  <= 1'b0;
        ready[alloc_slot]   <= alloc_ready;
        slot_id[alloc_slot] <= alloc_id;
        older[alloc_slot]   <= '0;
        for (int s = 0; s < int'(SLOTS); s++) begin
          older[s][alloc_slot] <= waiting[s] && !(take && issue_slot == slot_t'(s)) &&
              slot_id[s] == alloc_id;
        end
      end
    end
  end

  // LEGAL ENVIRONMENT
  // The port allocates only below the quota, reports a burst ready once and
  // only while it waits, never reports one slot on both event ports in a
  // cycle, and frees a slot only after it was issued.
  always_comb begin
    if (started && rst_n) begin
      if (alloc_valid) assume (used_count < (SLOT_W + 1)'(SLOTS));
      if (event_a_valid)
        assume (used[event_a_slot] && !issued[event_a_slot] && !ready[event_a_slot]);
      if (event_b_valid)
        assume (used[event_b_slot] && !issued[event_b_slot] && !ready[event_b_slot]);
      if (event_a_valid && event_b_valid) assume (event_a_slot != event_b_slot);
      if (free_valid) assume (used[free_slot] && issued[free_slot]);
    end
  end

  // WAIT OF EVERY BURST THAT MAY GO
  logic [AGE_W-1:0] age[SLOTS];
  logic [SLOTS-1:0] may_go;

  for (genvar s = 0; s < int'(SLOTS); s++) begin : g_slot
    assign may_go[s] = waiting[s] && ready[s] && !has_older[s];

    always_ff @(posedge clk) begin
      if (!rst_n || !may_go[s]) age[s] <= '0;
      else if (issue_ready && age[s] != AGE_W'(ISSUE_BOUND + 1)) age[s] <= age[s] + 1'b1;
    end

    always_comb begin
      if (started && rst_n) a_issue_bound : assert (age[s] <= AGE_W'(ISSUE_BOUND));
    end
  end

  // INVARIANTS
  // The free list holds exactly the free slots, the go queue exactly the
  // bursts free to go, and the chains, tails and wake follow the reference
  // order. They make the order properties provable by induction.
  logic  [ SLOT_W:0] free_slots;
  logic  [SLOTS-1:0] queued;
  slot_t             successor   [SLOTS];
  logic  [SLOTS-1:0] has_younger;
  logic  [ SLOT_W:0] position    [SLOTS];

  always_comb begin
    free_slots = (SLOT_W + 1)'(SLOTS) - used_count;
    queued = '0;
    for (int s = 0; s < int'(SLOTS); s++) position[s] = '0;
    for (int k = 0; k < int'(SLOTS); k++) begin
      if ((SLOT_W + 1)'(k) < dut.go_count) begin
        queued[dut.go_queue[slot_t'(dut.go_rd_ptr+slot_t'(k))]]   = 1'b1;
        position[dut.go_queue[slot_t'(dut.go_rd_ptr+slot_t'(k))]] = (SLOT_W + 1)'(k);
      end
    end
    for (int s = 0; s < int'(SLOTS); s++) begin
      has_younger[s] = 1'b0;
      successor[s]   = '0;
      for (int t = 0; t < int'(SLOTS); t++) begin
        logic between;
        between = 1'b0;
        for (int u = 0; u < int'(SLOTS); u++) if (older[s][u] && older[u][t]) between = 1'b1;
        if (older[s][t]) begin
          has_younger[s] = 1'b1;
          if (!between) successor[s] = slot_t'(t);
        end
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      i_used_count : assert (32'(used_count) == 32'($countones(used)));
      i_free_wr : assert (dut.free_wr_ptr == slot_t'(dut.free_rd_ptr + slot_t'(free_slots)));
      i_go_count : assert (dut.go_count <= (SLOT_W + 1)'(SLOTS));
      i_go_wr : assert (dut.go_wr_ptr == slot_t'(dut.go_rd_ptr + slot_t'(dut.go_count)));
      i_waiting : assert (dut.waiting == waiting);
      if (dut.wake_valid) begin
        i_wake :
        assert (waiting[dut.wake_slot] && !has_older[dut.wake_slot] &&
                         dut.pred_pending[dut.wake_slot] && !queued[dut.wake_slot]);
      end
    end
  end

  for (genvar k = 0; k < int'(SLOTS); k++) begin : g_position
    slot_t free_entry;
    slot_t go_entry;

    assign free_entry = dut.free_list[slot_t'(dut.free_rd_ptr+slot_t'(k))];
    assign go_entry   = dut.go_queue[slot_t'(dut.go_rd_ptr+slot_t'(k))];

    always_comb begin
      if (started && rst_n) begin
        if ((SLOT_W + 1)'(k) < free_slots) begin
          i_free_entry : assert (!used[free_entry]);
          for (int j = k + 1; j < int'(SLOTS); j++) begin
            if ((SLOT_W + 1)'(j) < free_slots) begin
              assert (dut.free_list[slot_t'(dut.free_rd_ptr+slot_t'(j))] != free_entry);
            end
          end
        end
        if ((SLOT_W + 1)'(k) < dut.go_count) begin
          i_go_entry :
          assert (waiting[go_entry] && ready[go_entry] &&
                               !dut.pred_pending[go_entry] && !has_older[go_entry]);
          for (int j = k + 1; j < int'(SLOTS); j++) begin
            if ((SLOT_W + 1)'(j) < dut.go_count) begin
              assert (dut.go_queue[slot_t'(dut.go_rd_ptr+slot_t'(j))] != go_entry);
            end
          end
        end
      end
    end
  end

  for (genvar s = 0; s < int'(SLOTS); s++) begin : g_inv_slot
    always_comb begin
      if (started && rst_n) begin
        if (waiting[s]) begin
          i_slot_id : assert (dut.slot_id[s] == slot_id[s]);
          i_ready : assert (dut.ready[s] == ready[s]);
          i_pending :
          assert (dut.pred_pending[s] ==
                              (has_older[s] || (dut.wake_valid && dut.wake_slot == slot_t'(s))));
          i_queued : assert (queued[s] == (ready[s] && !dut.pred_pending[s]));
          i_next_valid : assert (dut.next_valid[s] == has_younger[s]);
          if (has_younger[s]) i_next_slot : assert (dut.next_slot[s] == successor[s]);
          // A burst free to go waits for its wake or in the go queue, and
          // its wait and the bursts ahead of it stay within the bound.
          if (may_go[s]) begin
            i_may_go : assert (queued[s] || (dut.wake_valid && dut.wake_slot == slot_t'(s)));
            if (queued[s])
              i_wait :
              assert (32'(age[s]) + 32'(position[s]) <= SLOTS);
              else i_wake_wait : assert (age[s] == '0);
          end
        end else begin
          i_not_queued : assert (!queued[s]);
        end
        for (int t = 0; t < int'(SLOTS); t++) begin
          if (older[s][t]) begin
            assert (waiting[s] && waiting[t] && slot_id[s] == slot_id[t] && !older[t][s]);
            for (int u = 0; u < int'(SLOTS); u++) begin
              if (older[t][u]) assert (older[s][u]);
            end
          end
          if (t != s && waiting[s] && waiting[t] && slot_id[s] == slot_id[t]) begin
            assert (older[s][t] || older[t][s]);
          end
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (started && rst_n) begin
      if (alloc_valid) a_alloc_free : assert (!used[alloc_slot]);
      if (issue_valid) begin
        a_issue_held : assert (used[issue_slot] && !issued[issue_slot] && ready[issue_slot]);
        a_issue_id : assert (issue_id == slot_id[issue_slot]);
        a_issue_order : assert (!has_older[issue_slot]);
      end
    end
  end

endmodule
