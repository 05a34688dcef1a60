=============
Design review
=============

The architecture plan was reviewed before design work started, by reviewers who worked concrete cases through it, and the plan was changed for every finding. Later changes to the architecture got a second review of the same kind. Each finding names the test or run that covers it, and its result on the release RTL: the tests of the 8-core .ci/run of commit 115a23d, and the synthesis and layout runs that the README lists.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 28 14 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result on the release RTL
   * - DR1
     - MOESI with direct transfer. X holds L in O and Z holds it in S. A ReadUnique from Y that is forwarded by X while Z's invalidation is still on its way lets Y write L and then another line, so Z can read the new value of that line and then the old L.
     - data corruption
     - SnpUniqueFwd only when the owner is the only other holder. Otherwise SnpUnique goes to every holder, and the home sends CompData after the last answer. The same holds for an Upgrade served as ReadUnique.
     - dr1_owned_readunique, with delayed snoop answers
     - 1 of 1 tests passed
   * - DR2
     - X holds L in M with a WriteBack queued behind a DMA read (SnpData) or a MOESI ReadShared (SnpShared with KeepDirty). X answers dirty from its writeback buffer and drops the line. The reader writes no memory, the WriteBack turns stale, and memory keeps the old data.
     - data corruption
     - Dirty data that reaches the home while no agent keeps or takes dirty ownership is written to memory by the transaction that received it, whatever its type.
     - dr2_dmaread, dr2_moesi_readshared
     - 2 of 2 tests passed
   * - DR3
     - A back-invalidation allocated at P6 and a request for the victim line allocated at P1 in the same cycle miss each other in the CAM. Both become active, and the requester ends with a copy and no filter entry.
     - data corruption
     - The back-invalidation enters the hazard unit through its own P1 pass.
     - dr3_victim_race
     - 1 of 1 tests passed
   * - DR4
     - Full set. Read T on line A picks victim V, whose back-invalidation waits behind DMA write W2 on V. W2 waits for its same-ID predecessor W1 on A, which waits behind T: the slice hangs. In a variant all four reserved trackers are held this way.
     - hang
     - An evicting entry stays the victim's until the way changes hands, and the back-invalidation is placed right behind the active transaction on the victim line. The first pass that leaves the victim without holders hands the way over (refined by SR1).
     - dr4_dma_cycle, dr4_handover_writeback
     - 2 of 2 tests passed
   * - DR5
     - Agent A has a retried request when its removal starts. A holds no tracker, so the walker runs and A is shown as out. Then A's grant arrives, and its resend either allocates, gets CompErr and leaks the promised tracker, or never gets a grant.
     - data corruption or hang
     - Resends from an agent in removal get CompErr without allocating, and the promised tracker returns to the pool. Queued retries still get grants. Drained means no tracker, no queued retry and no grant awaiting a resend.
     - dr5_removal_retry
     - 1 of 1 tests passed
   * - DR6
     - A holds V in M while it is being removed. B's lookup finds V's state word uncorrectable and snoops every enabled agent, which skips A. B gets E from memory while A holds M.
     - data corruption
     - Uncorrectable entries and quarantined ways count as held by every agent that is enabled or still being removed.
     - dr6_ue_removal
     - 1 of 1 tests passed
   * - DR7
     - Fairness. A grant is in flight to A when B1 finishes on the line. The freed tracker is not promised, and B1's next request allocates ahead of A's resend, which makes 32 transfers. With a weighted class arbiter, younger high-class retries also overtake an older low-class one.
     - target missed
     - One retry queue of (agent, class) pairs in first-retry order. A grant awaiting its resend blocks fresh allocation like a queued retry. The class sets admission only.
     - dr7_fairness_classes (both classes, background traffic and a short tracker pool, Retry asserted), fairness_retry, dr7_grant_in_flight
     - 3 of 3 tests passed
   * - DR8
     - Streaming needs 0.45 ReadShared and 0.45 Evict passes a cycle. An in-order P1 that waits for a bank being written saturates near 0.8 passes a cycle, which is 80% of the R channel.
     - target missed
     - P1 picks a candidate whose bank is free and whose set is not in P2 to P6. The pass budget counts Evict passes.
     - dr8_bandwidth, run long enough for the agent caches to evict
     - 1 of 1 tests passed
   * - DR9
     - A layout with a 4,096-entry filter keeps every standard cell, and the rest of the slice is about 70,000 cells, above the 40,000-cell guide.
     - area
     - Trackers and agents are parameters, static tracker fields and ingress buffers are meant for register-file macros. The layout configuration is FILTER_SETS=256, NUM_AGENTS=8 and NUM_TRACKERS=32. It is laid out unit by unit from one config and SDC, because the whole slice at that size is still about 430,000 cells.
     - make synth, make synth-layout and make pnr unit by unit, with the history of their figures in the design description (Synthesis and layout history)
     - make synth: 744,032 cells at 4,096 sets and 467,046 in the layout configuration, laid out unit by unit (known issue)
   * - DR10
     - Counting clocked stages, a snoop flit formed in the cycle after P6 reaches the port in cycle 8, which leaves no slack.
     - minor
     - P6 forms the first snoop flit from P5's target vector and the link credit, and the P6 register drives the SNP port in cycle 7. The candidate stages later added a cycle, so the flit now leaves in cycle 8, the limit (Candidate stage review).
     - dr10_snoop_latency, asserting at most 8 cycles
     - 1 of 1 tests passed

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 28 14 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result on the release RTL
   * - SR1
     - Back-invalidations behind ordered DMA writes. A DMA write can empty a victim entry before the back-invalidation has linked behind it, so the write has nothing to unlink and the back-invalidation later waits on a line that the same-ID chain keeps busy. With several such chains the four reserved trackers are held and reads that need ways stop.
     - hang
     - A back-invalidation checks the filter in every pass, active or not, and frees itself when its entry is gone or is a tombstone. A pass that empties an evicting entry writes a tombstone and wakes the back-invalidation.
     - sr1_dma_backinval
     - 1 of 1 tests passed
   * - SR2
     - After a tag error, presence is unknown for the lines of the set. A WriteBack whose data an earlier snoop already took could be accepted and overwrite newer data, and an Upgrade from an agent whose copy was invalidated could get Comp and write on a stale copy.
     - data corruption
     - A snooped pending WriteBack is cancelled, and its WriteData carries cancel. Under unknown presence an Upgrade is served as ReadUnique that also snoops the requester, and a WriteBack or Evict snoops every agent, its requester included, and gets Comp.
     - sr2_tag_error_stale
     - 1 of 1 tests passed
   * - SR3
     - Retry lock-in. Once one request is retried, every later request without a grant is retried too until the queue drains, and each resend competes for the agent's request credits. Under streaming load the slice settles near half the read bandwidth.
     - target missed
     - A new request without a grant waits in its ingress buffer and gets Retry only after 64 cycles in which too few general trackers were unallocated for its class. Cycles in which only the order rule held it back do not count, because counting them kept every request on the retry path at 40% fill. A resend uses its own ingress slot and needs no request credit, because the grant is its credit.
     - sr3_retry_bandwidth (fails, see the known issues: 87.8% fill against a bound of 94.8% in the CI run of the final RTL, and no Retry under its all-low-class stimulus), random_retry_*
     - 4 of 5 tests passed, sr3_retry_bandwidth fails (known issue)
   * - SR4
     - With the index line[11:0] XOR line[23:12], the XOR of set bits i, i+4 and i+8 equals slice bit i of the assumed slice hash. One slice uses 256 of its 4,096 sets, so the filter covers a sixteenth of its size and victims back-invalidate live lines.
     - target missed
     - The tag is folded into the index through (1 + x). The index bits and the slice bits are then linearly independent, and one slice sees every set.
     - unit_set_index
     - 1 of 1 tests passed
   * - SR5
     - An agent being removed holds a dirty line whose entry is in a quarantined way. The walker cannot find the line, the agent is shown as out and is no longer snooped, and a later reader gets the old data from memory.
     - data corruption
     - While any quarantined way may hold one of its lines, the agent keeps being snooped and is not shown as out until it has written back its whole cache and software has confirmed this through the AGENT_FLUSH_DONE handshake of the removal rules.
     - sr5_removal_quarantine
     - 1 of 1 tests passed
   * - SR6
     - Every unit port had 30% of the period as its maximum input and output delay. A unit may then spend 70% of the period from a register to an output and the next unit 70% from that input to a register, so a path between two units can need 140% of a period while both unit runs pass.
     - target missed
     - Every port carries 55%, which leaves 45% to each side and 10% to the wire between them, and a path from an input to an output of one unit gets its own share with set_max_delay (design description, Port budgets of the unit layouts). The whole slice is also placed and timed with wires estimated from placement, which no unit run sees.
     - make synth-layout LAYOUT_UNIT=<unit>, make pnr LAYOUT_UNIT=<unit> under the 55% budgets and make place-slice, with their earlier figures in the design description (Synthesis and layout history)
     - regs, hazard, walker, memport, snoop and the I/O port routed and passed. make synth-layout meets in every unit since the candidate stages. The other units and make place-slice are rows CR5, CR7 and CR9

Hazard pipeline review
======================

The hazard unit was split into three stages (insert register, line compare, list update) so that it meets the clock. The change was reviewed in the same way, with cases worked through the new timing.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 28 14 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result on the release RTL
   * - HR1
     - A is active on L with no waiters. X inserts at P1 in cycle 0, compares in cycle 1 and links behind A in cycle 2. A releases in cycle 3, so X's wake arrives in cycle 4 while X is in P5. If P5 reads the live active flag, X decides in cycle 4, the wake sets a new pass because X is not yet decided, and X decides again in cycle 6. X's requester gets a second CompData or is snooped for its own request. A back-invalidation that reads its flag before its link result has landed reads 0 and never acts, and the read waiting for its way hangs.
     - data corruption or hang
     - P5 acts only on the hazard result carried with the pass. Back-invalidation records take the same result, and the look-back for a released predecessor covers every cycle from the link up to the record. A tracker that becomes active after its link does so through its wake and a new pass.
     - unit_hazard (release, unlink and wake in every cycle from insert to link, release of the predecessor right after the link), hr1_request_*, hr1_backinval_*, hr1_backinval_wait_*
     - 9 of 9 tests passed
   * - HR2
     - DMA writes W1 and W2 with one AXI ID go to different sets and enter P1 in consecutive cycles, which the set interlock allows. If same-ID order were kept by linking W2 behind W1 in the hazard unit, W2's compare would not see W1's link, which lands a cycle later.
     - data corruption
     - Same-ID order is kept by the I/O port, with a tail register per AXI ID and no search. The hazard unit has no bypass between inserts, and that holds for the line lists only, where the set interlock spaces inserts on one line.
     - hr2_dma_same_id
     - 1 of 1 tests passed

Admission order review
======================

The admission order at ingress (a fresh request waits behind every older fresh request on its filter set) was reviewed in the same way, with cases worked through the retry rules. The age rule itself holds no hang, because every hold points to a strictly older request. Five faults were found, and each fix is a rule of `Retry and fairness` in the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 28 14 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result on the release RTL
   * - AO1
     - Agent 5's request on L is accepted in cycle 100 and agent 3's in cycle 120. Both head timers reach 64 together, because the high-class timers paused while a grant was out. Retry goes round-robin over the agents, so agent 3 is retried, granted and served first, and agent 3 owns L twice in agent 5's window: 32 transfers.
     - target miss
     - A head is retried only when no older fresh request on its set still waits.
     - unit_ingress ("retry order"), ao1_retry_age, fairness_retry, and the ingress_retry proof (make formal, 2 agents, without removal)
     - 3 of 3 tests passed, proof passed
   * - AO2
     - Agent 4's head is a low-class Evict held by the headroom, and its ReadUnique of L, accepted at t, sits in the second slot. Agent 9 completes on L after t and asks again. Its request is the oldest head on the set and is admitted ahead of agent 4's.
     - target miss
     - The age order covers every waiting fresh request, second slots included.
     - unit_ingress ("age order"), ao2_second_slot, adm_ask_again
     - 3 of 3 tests passed
   * - AO3
     - The retry queue holds B then A. A's request O on L is retried (A's count is 2), then B's younger Y on L (B's count is 2). Grants go B, A, B, A and are used oldest first, so Y allocates before O.
     - target miss
     - A head is not retried while its own (agent, class) pair is in the queue. It waits at its head until the pair is granted, so each pair has at most one retry waiting and grants follow retry order.
     - unit_ingress ("pair queued"), ao3_pair_queued, ingress_hold (make formal)
     - 2 of 2 tests passed
   * - AO4
     - O (agent 5) and then Y (agent 3) on one set are granted in that order. Agent 3 resends sooner, or P1 reaches agent 3 first, so Y allocates first and links ahead of O.
     - target miss
     - Resends on one set allocate in grant order. The grant record keeps the set, and the slice holds the next grant on a set while an earlier grant on it awaits its resend (the architecture allows holding the resend instead).
     - unit_ingress ("resend order"), ao4_resend_order, adm_two_lines_one_set, ingress_resend (make formal)
     - 3 of 3 tests passed
   * - AO5
     - Trackers free every 3 cycles and about five grants are always out. Low-class heads count and keep the queue busy. The oldest head on L's set is high class and is refused only because the queue or a grant goes first, so its timer never counts. It is never admitted or retried, and every younger head of its set waits behind it.
     - starvation
     - No head waits without bound. A head refused only because the queue or a grant goes first counts in its turn, one such head a cycle round-robin, and a head held by an older one on its set counts while the low class is short. Counting every such cycle for every head locked the slice into Retry under streaming load, which the turns avoid.
     - ao5_high_oldest, adm_high_behind_low, adm_age_reset, bandwidth_retry, sr3_retry_bandwidth, fairness, fairness_headroom, dr7_fairness_classes
     - 7 of 8 tests passed, sr3_retry_bandwidth fails (known issue)

DAT-in intake
=============

The data buffer was found to hold the head of the DAT-in FIFO behind DAT-out link credits, which the interface specification rules out for a channel without backpressure. The case and its fix:

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 28 14 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result on the release RTL
   * - DI1
     - The mesh withholds DAT-out credits for a long time. Four Atomics get GoWrite, send their operands and compute, and their old values wait for DAT out. A fifth Atomic's operand reaches the DAT-in head and waits there for room in the ALU. WriteData of WriteBacks that already had GoWrite and snoop data pile up behind it in the eight-flit FIFO, and the ninth flit overflows it.
     - data corruption
     - The tracker holds an atomic credit for each Atomic from its GoWrite until the ALU takes its operand, and offers the GoWrite of an Atomic to RSP out only while one of the ATOMIC_CREDITS (13) credits is free. The operand leaves the DAT-in head at once for an operand queue with one entry a credit. Every other wait of the head is bounded without link credits or AXI ports (design description, DAT in and RSP in), and each bound is asserted.
     - atomic_dat_out_starved, atomic_rsp_out_starved, atomic_both_out_starved, atomic_random_dat_hold_1, atomic_random_dat_hold_2, unit_databuf (atomic operands with DAT out held), make formal (tracker, databuf_evt)
     - 6 of 6 tests passed


The unit layout runs showed faults in the constraints that a unit gets when it is laid out alone. Each is listed with the run that covers it.
=======
Closure review
==============

The code review of the landed design at closure gave the rows below, each with its fix and the run or test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 28 14 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - CR3
     - An agent in removal sent an Evict after it drained, the Evict got Retry, and the agent went out with its pair queued. The resend that answered the grant was dropped without returning it, so its promise closed admission for good and its record held the next grant on its set (random_adm_stress_small_removal_6, no request completed for 20,000 cycles). Cutting the DAT-out and memory-write FIFOs to three entries had shown it, and putting them back to four had hidden it. The FIFOs changed only the timing.
     - hang
     - An agent goes out only once ingress holds nothing of it and no snoop flit is owed to it (CR10 adds its trackers), and a resend from an agent that is out returns its grant (design description, Walker and Admission order). The FIFOs have three entries again.
     - a_out_quiet, a_out_prompt (walker checker), a_out_wait_write_evict (tracker checker), removal_late_evict, walker_removal_busy_flush_wait, planted faults M97 and M102, random_adm_stress_small_removal_6 in both builds
     - removal_late_evict passed in both builds, and on the RTL before the fix the cycle watchdog stopped it in both. M97 was killed by a_out_quiet, and since CR10 it is proved equivalent and M102 takes its place. unit_databuf, unit_databuf_dma, unit_mempath, unit_walker, unit_ingress and unit_ingress_8 passed. No test reaches the grant return
   * - CR5
     - make place-slice missed by 1,501.7 ps after global placement, from ingress's candidate register through the tracker's P1 into a filter bank macro, and by 684.7 ps after buffering, where the data buffer's merge queue head, bank arbiter and pop on the grant fell in one cycle (65 cells).
     - clock
     - Candidate stages at P1, which reads tracker registers only (design description, Coherence pipeline). Bank arbiters take requests from registers, and the merge read requests from a two-entry stage behind the issue (design description, Bank requests).
     - make place-slice on the new RTL. For the merge read also make synth-layout LAYOUT_UNIT=databuf, the databuf_arb proof, dma_throughput, atomic_throughput, dr8_bandwidth, unit_databuf, unit_databuf_dma and the merge checker (a_grant_starts, a_divert_current, a_release_after_issued)
     - make place-slice passed on commit 5843734: +28.7 ps at WC after buffering (-314.3 ps after global placement on an output of the slice, s_axi_rresp), and neither path of the finding remains. Merge read: make synth-layout met (design description, Synthesis and layout history), the proof passed, and the tests passed with unchanged figures (0.444 Atomics a cycle, DMA reads 0.214 and full-line writes 0.500 lines a cycle, R channel fill 100.0%)
   * - CR7
     - Units never laid out: the tracker (about 59,000 cells) and the data buffer (about 152,000), 70% of the layout configuration's cells, and ingress under the 55% budgets. The filter is row CR9.
     - layout
     - Partitions of at most 45,000 cells whose top module holds wiring only, or a hierarchical layout. The data buffer is split into six partitions and the tracker into two, with port budgets between them in the SDC (design description, Partitions of the data buffer, Partitions of the tracker).
     - make pnr of every partition and of ingress, make synth-layout LAYOUT_UNIT=<partition>, the README's cell sum against make synth-layout, the full top-level list on the split RTL
     - tracker_pipe passed make pnr under the port clock (commit ba29987, WC +18.4 ps setup, BC +7.8 ps hold). tracker_state, ingress and the data buffer's partitions not yet run. Every partition meets in make synth-layout (design description, Synthesis and layout history). The full list passed on the split RTL (289 tests, sr3_retry_bandwidth failing as its known issue), and with the same dma_throughput, atomic_throughput and dr8_bandwidth figures
   * - CR8
     - The build with coverage points and the plain build ran one seed as two different tests. The clocked testbench processes shared one random generator, and Verilator ordered them differently within an edge with coverage. CR3 therefore stopped the coverage build only, and retry_headroom failed on two random mesh delays alone.
     - testbench
     - Every clocked testbench process draws from a generator of its own, and the port monitor prints a digest of the port handshakes. retry_headroom issues its high-class requests once the low-class flit is on the port.
     - 35 top-level tests over the five configurations in both builds, digests compared (verification notes, Testbench)
     - all 35 passed in both builds with equal digests (C++ mostly at -O0, outside make test). The full testlist and make mutants were not run in both builds
   * - CR9
     - The filter's ports were timed against the ideal clock, so its own clock tree to 24 RAM macros counted against them. After the clock tree csr.init_done missed by 547.0 ps, and 6,133 inputs had hold violations.
     - layout
     - Unit ports are timed against a virtual port clock whose source latency is the unit's own mean clock arrival at its register and macro clock pins (early at BC, late at WC), measured by the flow on the wires of each step that times the ports (after the tree, before the global routing repair and on the routed design). The row write input (flt.wr_a_valid, -166.4 ps before the clock tree), driven from the tracker's P6 action register, gets the share of a port driven from a register: 15% in the tracker, 75% in the filter (design description, Port clock, Port budgets of the unit layouts).
     - make pnr LAYOUT_UNIT=filter, with syn/pnr_check.sh checking that the routed design carries the latency
     - the filter not yet run under the rule and the share. Under the rule, with every output's delay moved by the spread between the BC and WC latencies (design description, Port clock), the register block, walker, hazard and tracker_pipe runs passed syn/pnr_check.sh with no hold buffer (README, Synthesis and layout)
   * - CR10
     - An agent in removal went out while a general tracker still served its late Evict, which waited behind the walk's back-invalidation and a DMA write on the same line, and the Comp reached the agent after AGENT_OUT showed it. An agent could also go out between a snoop to it and its answer, while it still held the line dirty, when a DMA write's decision had already taken it out of the entry before its walk.
     - protocol
     - Out waits for the agent's trackers, with the drain's count of idle cycles over ingress and the trackers, and for every answer the snoop unit expects from the agent (design description, Walker and Snoop unit).
     - removal_evict_held, random_removal_prompt_out_\*, walker_removal_busy_flush_wait, unit_walker, a_out_quiet and a_out_prompt (walker checker), the owed view assertion of the snoop checker and proof, planted fault M102
     - removal_evict_held, walker_removal_busy_flush_wait and four random_removal_prompt_out rows failed on the RTL before the fix, and random_removal_prompt_out_small_6 on the RTL that waited for trackers only. All passed in .ci/run on commit 694ae8d, and M102 was killed there. make pnr of the snoop unit and the walker passed
   * - CR11
     - A stray SnpRespData whose idx 1 flit never came was dropped without an event, because the snoop unit logged stray messages at their idx 1 flit.
     - error log
     - The snoop unit logs a stray SnpRespData at its idx 0 flit and keeps a record per tracker number, as the tracker does for WriteData (design description, Snoop unit).
     - stray_snpdata_lone_idx0, stray_snpdata_no_idx1, stray_snpdata_split, unit_snoop, the snoop proof
     - the three tests failed on the RTL before the fix and passed in .ci/run on commit 694ae8d

Candidate stage review
======================

Placing P1's candidate registers inside the tracker (see the design description, Coherence pipeline) was reviewed in the same way, with cases worked through the pipeline, the retry rules and the I/O port's same-ID order. Three faults were found and fixed before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 28 14 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - PR1
     - One candidate register per source, with a ready from tracker registers, cannot refill in the cycle P1 takes it. P1 takes A in c0, ingress loads B in c1 while P1 idles, and P1 takes B in c2. Ingress gives 0.5 passes a cycle against the 0.9 that streaming reads with their Evicts need.
     - target miss (read bandwidth)
     - Each source has a stage of two entries, ready while at most one is held, and P1 chooses among all entries by bank and interlock.
     - dr8_bandwidth, bandwidth_retry, pr1_pass_rate_evict
     - dr8_bandwidth 100.0% (0.500 lines a cycle) and bandwidth_retry 100.0% in dv/run_tests.sh. pr1_pass_rate_evict passed in make test on commit 5843734, with the R channel 100.0% full, 1.000 requests taken and 1.000 completed a cycle against 0.9, and no Retry
   * - PR2
     - DMA writes W1 then W2 to line L with one AXI ID. W1 waits in the tracker's DMA register and is given back, W2 is offered and allocates first. W1 links behind W2 on L, W2's release waits for W1's same-ID turn, and W1 waits for W2 on L. At the layout size the same reorder across lines lets 28 younger bursts hold every general tracker.
     - deadlock
     - A DMA entry is never given back, and P1 takes the DMA stage in load order, so the bursts allocate in the order the I/O port offered them.
     - pr2_dma_same_id_held, pr2_dma_same_id_held_layout, hr2_dma_same_id, dma_quota
     - hr2_dma_same_id and dma_quota passed. pr2_dma_same_id_held and pr2_dma_same_id_held_layout passed in make test on commit 5843734. In both tests 6 bursts of the first chain and 8 of the second were accepted while the pool was held, 32 once it was freed, the held line was in memory after each of its writes, and all 72 writes reached memory
   * - PR3
     - One free general tracker and an empty retry queue. A fresh request sits in the tracker's ingress register. In the same cycle ingress grants a just-retried pair (one promise) while P1, seeing the queue of the cycle before, takes the fresh request. The resend then finds no general tracker, or free minus promised goes to -1. The DMA turn has the same race.
     - lost tracker accounting
     - Ingress is the one owner of the pool. It reserves a tracker when it loads a fresh request or a DMA candidate into the stage, sets the DMA candidate's tracker aside a cycle ahead in a register, and gets a reservation back when the take or give-back is reported. P1 checks only the set, the bank and removal.
     - a_promise_free, a_grant_needs_free, a_reserve_needs_free and a_reserved_count (lhn_ingress_chk), a_resend_finds_tracker (lhn_tracker_chk), pr3_last_tracker_resend, every top-level test
     - no assertion fired in the 290 top-level tests, unit_ingress and unit_ingress_8, and make formal passed its ingress and tracker proofs. pr3_last_tracker_resend passed in make test on commit 5843734. All 27 cases reached one free general tracker with no retried request waiting. On another set X was granted in 9 cases and Y took the tracker first in 4, and on X's set X was granted and served in all 13

Review of the DAT-in verdicts
-----------------------------

Judging every DAT-in flit on arrival (see the design description, DAT in and RSP in) was reviewed after the RTL was written, by a reviewer who read only the requirements, that section and the message, snoop answer, atomic operand and error sections of the interface specification. The reviewer also worked through back-to-back WriteData flits, interleaved messages of different trackers, a tracker allocated or released around a flit, unknown presence with every agent snooped, a DMA partial write's merge, an Atomic operand in the upper half, a full DAT-in FIFO, reset between two flits, agent removal and a cancelled WriteBack, and found them to hold.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 28 14 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - DV1
     - Agent C sends a one-flit WriteData (idx 0) naming the tracker of agent A's WriteBack after its GoWrite. The flit is dropped and never logged, because a stray WriteData is logged at its idx 1 flit. A two-flit stray WriteData to an Atomic's tracker is logged at both flits, and a stray message whose tracker is released and reused between its flits can be too.
     - lost or extra error count
     - The tracker logs a stray WriteData at its idx 0 flit and keeps the sender in a record per tracker number, so that sender's idx 1 flit gives no second event. The records survive a release. A flit does not carry the length of its message, so a few agent faults still count differently (design description, Stray WriteData count). The SnpRespData side is unchanged and listed in the README's known issues.
     - a_stray_write_data_logged (lhn_tracker_chk, against the checker's own record), stray_writedata_split
     - stray_writedata_split passed: five events for five messages to idle trackers, and one for a message whose Atomic's tracker was released between its flits
   * - DV2
     - Agent A's SnpResp and its SnpRespData idx 0 flit for tracker T, A's last expected answer, arrive in the same cycle. If the data judge reads the answer table of the cycle before, it opens a data answer after the SnpResp has counted, and both flits are stored into T's line, which may already serve a new transaction.
     - data corruption under an agent fault
     - The RTL already had it: an idx 0 flit of the agent whose SnpResp counts in the same cycle for the same tracker does not open an answer and is dropped as stray. The design description now states it.
     - lhn_snoop.sv (dat_twice in the open condition)
     - read in the RTL, no test builds the same cycle
   * - DV3
     - An Atomic's operand arrives while a snooped agent's data answer is open at its tracker, and the plan's text made every other data flit to the tracker unexpected, which would drop the operand and hold the Atomic and its credit for good.
     - hang (wording)
     - The snoop unit judges SnpRespData only, and an Atomic's GoWrite leaves after its snoops are answered. The design description now says both.
     - none
     - text only
