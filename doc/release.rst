==================
Release notes, 1.0
==================

Release 1.0 is the first release of the Louiseville-HN slice. Every unit and feature of the requirements is in the RTL, and every one is exercised by the top-level tests at the slice's ports against the reference model. The VERSION register reads major 1, minor 0, and the CONFIG register gives the build's filter size, agent count and tracker count (doc/registers.rst).

Contents
========

* The RTL of the slice (``rtl/``, file lists ``rtl/lhn.f`` and, for the bound assertion checkers, ``rtl/lhn_chk.f``), with the top module ``lhn_top`` and its parameters FILTER_SETS, NUM_AGENTS and NUM_TRACKERS.
* The interface specification (doc/interface.rst), the register map (doc/registers.rst) and the register header (``sw/lhn_regs.h``).
* The design notes (doc/design.rst), the design review (doc/design_review.rst), the protocol models (doc/protocol_check.rst) and the verification notes (doc/verification.rst).
* The testbench, the C reference model, the unit benches, the formal proofs and the planted-fault table (``dv/``), and the synthesis and layout scripts (``syn/``).

Last changes before the release
===============================

* CONFIG and VERSION registers at 0x0C0 and 0x0C4.
* The single-sharer rule of victim policy 0 is specified: an entry with exactly one presence bit set is a single sharer, whatever its state.
* The data buffer's bank arbiters sit in a module of their own (lhn_databuf_arb), and their DAT-in bound is proved on that module, with the round-robin arbiter proved at nine ports.
* The atomic credits are sized to the longest hold without a wait on a link, 13 instead of 4, which raises atomic_throughput from 0.284 to 0.443 Atomics a cycle (doc/design.rst, Atomic credits).
* The unit layouts run under port budgets that add up across every boundary (55% of the period on each port, with shares for paths through a unit), three tracker crossings were cut in the RTL (the reserved-tracker free to the walker is registered, the RSP-out take towards ingress is a ready, and the read-done free enters the free count last), and make place-slice places and times the whole layout configuration.
* The home model checks the single-sharer rule as specified and a victim's evicting flag in a view of the read's set, and five planted faults (M88 to M92) show the retry recovery, victim policy and evicting-flag checks failing.
* Each testbench build gets its share of the compile jobs, where each had compiled one file at a time under a parallel make.

Configurations
==============

The release was built and tested at these sizes. The top-level testbench is built once per size (``dv/run_tests.sh``).

.. list-table::
   :header-rows: 1
   :widths: 14 12 12 16 46

   * - Filter sets
     - Agents
     - Trackers
     - Top-level tests
     - Use
   * - 4,096
     - 32
     - 128
     - 157
     - full size: every feature and target
   * - 256
     - 32
     - 128
     - 2
     - the layout filter size with the full agent and tracker counts
   * - 16
     - 32
     - 128
     - 79
     - full sets and victims under random traffic, admission stress
   * - 256
     - 8
     - 32
     - 38
     - the layout configuration
   * - 16
     - 16
     - 32
     - 8
     - a reduced configuration for admission stress

make lint and make elab read the design at 4,096 sets, at 256 sets and in the layout configuration, make synth synthesizes it at full size and make synth-layout and make pnr at the layout configuration.

Known issues
============

The known issues of the release are listed in the README, each with its reason. In short:

* Layout: the registers, hazard, walker and memory port units are routed and meet their checks under the 55% port budgets. The snoop and ingress units have not been run under these budgets, and the filter, tracker, I/O port and data buffer, each above the 40,000-cell guide, have not been placed and routed, so about 9% of the layout configuration's cells are laid out.
* Timing: under the port budgets the tracker's P1 handshake misses by 929.3 ps in make synth-layout LAYOUT_UNIT=tracker and the ingress candidate by 176.0 ps. The placed whole slice misses by 1,863.5 ps on the crossing from the data buffer's merge queue into the I/O port. The full-size netlist meets 333 MHz without wires (+405.2 ps).
* Targets: sr3_retry_bandwidth fails its fill and share checks, and the CI time on two cores is given in the README with its stage times.
* Verification: the gaps listed in the README's known issues (a victim's evicting flag lost during a flush, the grant condition weakly tested, the waived planted faults M23 and M25, and the proofs' bounds and assumptions).

At the release every top-level test passed apart from sr3_retry_bandwidth, whose checks are bandwidth figures. The release has since been found to store a SnpRespData or WriteData flit that no tracker waits for from its agent into the line of the tracker it names, and to drop error events that arrive together. Both are data corruption or a lost count at the ports, and both are fixed on the main branch (Stray data and error events, below).

Changes since the release
=========================

These changes are on the main branch and in no release yet. The VERSION register still reads 1.0.

* The data buffer's R reads from the I/O port wait in a two-entry request FIFO, so the buffer's bank grant no longer reaches the I/O port's read order queue in the cycle it is given. A buffer read is answered one cycle later, and the I/O port's R beat and answer FIFOs have one more entry each to keep one beat a cycle. dma_throughput keeps its figures.
* The I/O port's same-ID order units find a burst's predecessor by comparing the IDs of the 32 slots instead of keeping a tail per AXI ID, which takes the I/O port from 68,216 to 45,413 cells at the layout size.
* Seven area cuts in the data buffer (the DAT-in and merged-flit FIFO depths set from their stated need, one SECDED decoder a bank shared by the readers, flits kept unencoded in the DAT-in and atomic write-back queues, a flag a flit to clear the DMA byte masks, a shorter atomic old-value queue and one register less before the ALU) take it from 177,130 to about 151,800 cells at the layout size, with the same throughput figures. An eighth, the DAT-out and memory-write FIFOs at three entries, was reverted after a test hung on it (known issue).
* The retry choice of ingress (AO1) is proved by k-induction (ingress_retry in make formal).
* New top-level tests: retry_grant_hold (a queued grant held back while trackers free), atomic_credits_out (every atomic credit held, seen at the ports), dma_merge_poison and dma_stream_stress_mesi, _moesi_dct and _small (DMA reads streaming while partial writes merge, under random backpressure). The reference model checks the WUSER of a merged memory write however many partial writes wait on the line. Planted faults M93, M95 and M96 are in the table.
* make place-slice continues through the flow's buffering step and checks its report there. The snoop unit is routed under the 55% port budgets.


Closure work
============

These changes are on the main branch as well and in no release yet.

* Each of ingress, the I/O port and the walker loads its candidates into a two-entry candidate stage inside the tracker (lhn_tracker_cand), and P1 reads tracker registers only, so the P1 handshake no longer misses its unit budgets in make synth-layout. The stage adds a cycle to every new request, so the first snoop flit on an idle slice leaves in cycle 8 instead of 7, which is the limit of the interface specification. A walker entry that has waited 8 cycles in its stage goes first.
* A tracker ended by a CompAck in cycle *a* can be allocated again from cycle *a* + 4 instead of *a* + 3, and one ended by a Comp in cycle *c* from *c* + 3 instead of *c* + 2 (interface specification, Same tracker pool).
* Ingress is the one owner of the general tracker pool. It reserves a tracker when it loads a fresh request or a DMA candidate into the stage and sets the DMA candidate's tracker aside a cycle ahead, so P1 checks only the set, the bank and removal. A DMA entry is never given back, and P1 takes the DMA stage in load order.
* Every request to a data buffer bank arbiter comes from registers. The merge read requests from a two-entry stage behind the merge issue, which adds a cycle before its bank read, and the DAT-in head reads the DMA write flag of its line when the flit enters its FIFO.
* Unit ports are timed against a port clock that carries the unit's own clock insertion delay, with every output's delay moved by the spread between the BC and WC latencies (design notes, Port clock).
* make place-slice passes its check, with +28.7 ps at WC after the buffering step, where the release missed by 1,863.5 ps (README, Synthesis and layout).
* The data buffer is split into six partitions under a top module that holds wiring only (design notes, Partitions of the data buffer). Testbenches reach the banks at u_databuf.u_core.u_banks.
* An agent in removal goes out only once ingress holds nothing of it and no snoop flit is owed to it (the full rule is under Agent removal and stray answers), and a resend from an agent that is out returns its grant. This removes a hang in which a late Evict's dropped resend kept admission closed. The DAT-out and memory-write FIFOs of the data buffer have three entries again.
* Every clocked testbench process draws from a random generator of its own, so the builds with and without coverage points run one seed as the same test, and the port monitor prints a digest of the port handshakes (``LHN-MON port digest``).
* New tests and checks: removal_late_evict with planted fault M97 and the assertion a_out_quiet, pr1_pass_rate_evict, pr2_dma_same_id_held, pr2_dma_same_id_held_layout and pr3_last_tracker_resend, and the pool assertions a_reserve_needs_free and a_reserved_count.
* The formal harness of ingress models the tracker's ingress stage, and make formal passes its nineteen proofs with the stage invariants (verification notes, Formal proofs). The rumur models include the candidate stage and pass within the five-minute limit (protocol models, Results).

Stray data and error events
===========================

These changes are on the main branch and in no release yet.

* The tracker judges every WriteData flit and the snoop unit every SnpRespData flit in the cycle after it arrives, and the data buffer drops a flit that no tracker waits for from its agent before its DAT-in FIFO. Such a flit writes no bank, is never merged into a DMA write or taken as an Atomic's operand, and leaves the line's poison record alone. The judge that drops a message logs it once as ERR_UNEXPECTED. The buffer's armed table for Atomic operands is gone, because the tracker's verdict names the operand.
* Every error event reaches the register block on a port of its own (RSP in and DAT in of the snoop unit, memory reads and writes, and the tracker's CompAck, WriteData and snoop-done events), so ERR_COUNT and the per-code counters count events that come together.
* Unit inputs have no minimum input delay in syn/constraints.sdc, so the hold budgets of two unit layouts meet at the port clock's early latency, and tracker_pipe gives its filter row-write outputs the output share of a register.
* The port clock latency is measured on the wires of each layout step that times the ports (after the tree, before the global routing repair and on the routed design), and the routed design is signed off with the routed tree's figure, written as 6_signoff.sdc (design notes, Port clock). make pnr passed for the register block, snoop and the I/O port under this flow, and the routed walker, hazard, memory port and tracker_pipe designs meet every check when timed again with syn/pnr_retime.sh.
* Every top-level test and unit bench starts from random initial state on its own seed.
* A stray WriteData is logged once at its idx 0 flit, and a record per tracker number keeps its sender so that the idx 1 flit gives no second event, also when the tracker is released between the flits. An Atomic's operand flit is taken only in the target's half (idx = addr[5]), and one in the other half is logged as stray while the Atomic waits on. The tracker checker now asserts the snoop-done error port as well. New top-level test: stray_writedata_split.
* DAT-in flits with a bad opcode reach the register block on a port of their own, so a stream of them no longer holds back the bank readers' error events, and the five reader queues share their port in a round robin. Every corrected and every uncorrectable data buffer word is one event, where a flit read counted once.
* New top-level tests: stray_writedata_compdata, stray_snpdata_compdata, stray_writedata_writeback, stray_writedata_atomic, stray_snpdata_dma_merge, stray_writedata_own and error_count_rsp_dat_burst. Planted faults M98 to M101 sit on the new verdict logic, and M23 and M32 left the table with their lines.
* Further tests: stray_writedata_lone_idx0, stray_writedata_atomic_pair, stray_snpdata_lone_idx0, stray_writedata_reuse, stray_writedata_reuse_atomic, stray_writedata_burst, stray_writedata_split, error_malformed_stream, buffer_errors_no_stream and error_count_saturation.

Agent removal and stray answers
===============================

These changes are on the main branch and in no release yet.

* An agent in removal goes out only when no message is left between it and the slice. Besides ingress and the owed snoop flits, the walker now waits until no general tracker serves a request of the agent, with the same count of idle cycles as the drain, and until the snoop unit expects no answer from it. Before, a late WriteBack or Evict held in a tracker got its Comp after AGENT_OUT showed the agent, and an agent could go out with an unanswered snoop while it still held the line dirty (interface specification, Agent removal and maintenance).
* A stray SnpRespData is logged at its idx 0 flit, and a record per tracker number keeps its sender, as for WriteData, so a lone idx 0 flit is logged once and a whole stray message once. The interface specification (Errors) now allows one or two events for a stray message whose flits interleave with another message to a tracker number with the same low log2(NUM_TRACKERS) bits.
* New tests: removal_evict_held, random_removal_prompt_out_* (six seeds and sizes), stray_snpdata_no_idx1 and stray_snpdata_split. walker_removal_busy_flush_wait expects the agent in removal until its WriteBack's Comp. The home model counts a WriteBack or Evict as open at AGENT_OUT until its response, and the port monitor fails any message to an agent that a test has seen out.
* The snoop unit and the walker were laid out again with make pnr on the new RTL and passed (README, Synthesis and layout).
* Planted fault M102 removes the walker's wait for the idle count. M97 no longer changes the design and is proved equivalent with eqy in every make mutants run (dv/mutants/equivalent.tsv).

Still missed
============

The known issues of the README and of the testbench's known-issue list still apply. After the closure work these remain open:

* Layout: make pnr has met its checks under the current SDC on the register block, walker, hazard, memory port, snoop, I/O port and tracker_pipe, 37.3% of the cells of make synth-layout, and tracker_state, the data buffer's six partitions, ingress and the filter have not passed make pnr under it (README, Known issues).
* The filter's write port missed by 166.4 ps before the clock tree (flt.wr_a_valid into a bank macro's write enable), which needs a register or a budget share.
* sr3_retry_bandwidth fails its fill and share checks (87.6% against a bound of 94.7%, share held in 92.5% of the STATUS reads, against 87.8% and 96.7% before the candidate stages), and atomic_throughput gives 0.445 Atomics a cycle against the 0.5 that the ports allow, with no target given.
* No test delivers a resend in the cycles by which the view of ingress lags the walker, so the grant return of a resend from an agent that is out rests on a reading of the grant records and promises.
* The builds with and without coverage points were compared on 35 top-level tests, not on the full testlist.
* The verification gaps of the README stand, among them a victim's evicting flag lost during a flush, the DMA turn that holds a grant back with no test, the waived planted fault M25, the proofs' bounds and assumptions, and the memory R and W bank ports without a request stage.
