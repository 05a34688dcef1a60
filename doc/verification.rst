============
Verification
============

The slice is verified at two levels. The hardest units have testbenches of their own, and the whole slice is tested at its ports against a transaction-level reference model in C. The reference model, the checkers and the top-level tests were written from the interface specification and the top's port list, without reading the RTL bodies. The memory backpressure test (backpressure_memory) is the exception. Its job counts were chosen with the tracker's memory job queues in view, so that the held direction overflows them, but its expected values come from the interface specification and its WriteBack bound from the budgets of the design notes. Expected values come from the model or from the agents' own record of what they stored, never from the design.

Testbench
=========

The top-level testbench (``dv/tb``) contains:

* one behavioral caching agent per configured agent (32 at full size) with MESI and MOESI states, random ReadShared, ReadUnique, Upgrade, stores and loads on their own copies, evictions of their own (WriteBack for M and O, Evict for S and E), snoop answers after random delays, answers from the writeback buffer with cancel of the pending WriteBack, forwarding for Fwd snoops, and CompAck after the data. An agent takes a poisoned fill as the latest value and never poisons its own data, so a test that needs poisoned dirty data names the lines whose SnpRespData an agent sends with poisoned words;
* far atomics from the same agents, on lines in any state including their own, with the operand flit sent on GoWrite and the old value taken from the single CompData flit, and a small share of misaligned or unsupported encodings that must get CompErr;
* a mesh model of the four channels with link credits, random delays and agent-to-agent delivery of forwarded CompData;
* an AXI4 memory model with 120-cycle default read latency, random ready backpressure, out-of-order return across IDs and error injection;
* DMA masters on the I/O-coherent port (``lhn_dma_master.sv``), up to eight sharing the one port, with random legal bursts, illegal bursts, heavy reuse of a few IDs, random VALID gaps and BREADY and RREADY backpressure, and the AXI checks of the slave side (see `DMA checks`_);
* the C reference model over DPI (``dv/model``), which keeps each line's global store order and checks every load, fill and memory write against it, together with single writer or multiple readers on every agent state change. An atomic is a store in that order. It is performed when its requester gets GoWrite, because the home then holds the line alone, and its result and old value come from our own implementation of the operations (``lhn_atomic_ref.c``), which has a self-test of corner values;
* a transaction-level home model in the same C library (``lhn_home.c``), fed by the port monitor, which predicts every transaction from the decision tables and compares it with the slice (see `Home model`_);
* a port monitor that checks link and request credits, one final response per request, GoWrite against stale WriteBacks, snoop ordering against CompAck, the retry rules below and the AXI rules, and records snoop latency and ownership transfers;
* an inclusion checker that reads the filter through its verification view at quiescence and checks inclusion and precision;
* a cycle watchdog;
* a digest of the ports in the port monitor, a hash over every handshake at every top-level port with its cycle, printed at the end of every run (``LHN-MON port digest``, and every 1,000 cycles with ``+digest_trace``).

The agents, the mesh, the memory model and the DMA masters draw their random numbers from a generator of their own process (``lhn_rand_pkg``), seeded from the test's seed, and only the test thread uses $urandom. Verilator takes $urandom of every always block from one generator per thread, so the draws of the clocked testbench processes depended on the order in which it scheduled them within an edge. That order differed between the builds with and without coverage points (at 16 sets and 16 agents the memory model's block ran after the mesh's with coverage points and before it without), so one seed ran two different tests. With a generator per process the draws no longer depend on that order.

We ran both builds once on the RTL of the removal fix with the data buffer's FIFOs at three entries, with the C++ compiled mostly at -O0 outside make test because the host was shared, and compared the digests test by test:

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Configuration
     - Tests
     - Result
   * - 4,096 sets
     - retry_headroom, retry_grant_hold, retry_recovery, retry_bad_resend, retry_reset, writeback_mesi, writeback_moesi_dct, writeback_stale_mesi, atomic_cas_mesi, atomic_credits_out, atomic_dat_out_starved, atomic_victim, dma_partial_dirty_mesi, dma_write_rows_mesi, dma_read_rows_moesi_dct, dma_bursts, dma_quota, dma_merge_stress_mesi, comp_err_removal
     - 19 passed in both builds, equal digests
   * - 256 sets
     - walker_share, config_registers_256
     - 2 passed in both, equal digests
   * - 16 sets
     - removal_late_evict, removal_modified_mesi, dr5_removal_retry, removal_several, removal_reset, random_removal_1, random_removal_2, random_retry_mesi_9, random_dma_mesi_1, atomic_reset, random_removal_ue_1
     - 11 passed in both, equal digests
   * - 256 sets, 8 agents, 32 trackers
     - random_adm_stress_layout_removal_3
     - passed in both, equal digests
   * - 16 sets, 16 agents, 32 trackers
     - random_adm_stress_small_removal_6, random_adm_stress_small_4
     - 2 passed in both, equal digests

On the RTL before the removal fix, removal_late_evict was stopped by the cycle watchdog at cycle 22,238 in both builds, with equal digests.

The port monitor's return of the grant of a dropped resend and the assertion a_out_quiet came after these runs. With both, removal_late_evict, random_removal_1, random_removal_ue_1, removal_several and dr5_removal_retry passed again in the coverage build at 16 sets, with the digests of the table's runs, and unit_walker passed.

The interface specification now makes an agent out only when no message is left between it and the slice (Agent removal and maintenance). The walker waits for ingress and the agent's trackers over the drain's count of idle cycles, and the snoop unit's owed view includes every answer that it expects (design description, Walker). The home model and the port monitor check the rule at every AGENT_OUT that a test sees (see `Removal and filter errors`_). walker_removal_busy_flush_wait expects the agent to stay in removal until its WriteBack's Comp, although that WriteBack waits on another agent's held snoop answer, and removal_evict_held and the random_removal_prompt_out rows test the rule directly. On the RTL whose out waited only for the snoop unit's queued flits and ingress, removal_evict_held, walker_removal_busy_flush_wait and four of the first five random_removal_prompt_out rows failed with a Comp to an agent after AGENT_OUT showed it. With the wait for the trackers, a sweep of 30 further seeds of random_removal_prompt_out failed once (seed 871, now random_removal_prompt_out_small_6): agent 4 was shown out while a DMA write's SnpInvalidate to it was unanswered and it still held the line in M. With the expected answers in the owed view, all six rows, removal_evict_held, removal_late_evict, walker_removal_busy_flush_wait and every walker and flush row passed at -O1 without coverage, and unit_walker and unit_snoop passed.

The testbench takes the filter size, the agent count and the tracker count from the defines LHN_FILTER_SETS, LHN_NUM_AGENTS and LHN_NUM_TRACKERS (4,096, 32 and 128 by default) and passes them to the slice, the agents, the mesh, the port monitor, the inclusion checker and the reference model. ``dv/run_tests.sh`` builds one testbench for each distinct ``+sets``, ``+agents`` and ``+trackers`` of the test list, and a test fails at once on a testbench built for other counts.

Every test starts from random initial state. The testbench is built with ``--x-initial unique`` and run with ``+verilator+rand+reset+2`` and ``+verilator+seed`` at the test's seed, so every variable without an initializer, flops and RAM words of the slice included, starts from a value drawn from that seed and becomes known only through reset or a write. A run from zeros would hide a read before the first write, because an all-zero word is a valid SECDED code word and an Invalid filter entry. The unit benches start the same way, each on its own seed (seed 1 for the set-index bench, which takes none). The checks bound to the RAM wrappers hold from the second clock edge on, in reset too, because the wrappers have no reset and the first edge samples flops of their callers that no reset has reached yet.

Every test ends at quiescence with the monitor's end checks, the inclusion check, the model's final check (memory holds the latest value of every line no agent holds dirty), an idle tracker count in STATUS, and an empty error log unless errors were injected. A test passes only when it prints its PASS line and no check failed.

The inclusion check runs twice at the end of a test. The first run is at quiescence, while the agents still hold their lines, and the second follows the flush in which every agent evicts every line, so it must find the filter empty. Each run also takes the lines held by the agents' own caches, counted apart from the reference model. It fails when one of those lines has no entry, unless the home model holds the line under unknown presence (a set with a quarantined way, or a state word broken by the test and not yet rewritten), and when the reference model holds a different number of lines. A view that reads nothing therefore cannot pass against a model that holds nothing. Both runs print their counts on a line that starts with ``LHN-INCL check``.

Testbench build
---------------

The testbench figures below were taken while the -O1 build was introduced, on a shared 8-core host under a load average of 5 to 30, with LHN_JOBS=2 and without ccache. They are given for comparison only.

.. list-table::
   :header-rows: 1
   :widths: 28 24 28 20

   * - figure
     - testbench at -O0, test tasks inlined
     - testbench at -O1, tests as class methods
     - measured by
   * - generated C++ at 4,096 sets
     - 435,771 lines, one function of 135,574
     - 322,513 lines, largest file 14,531
     - dv/run_tests.sh build folder
   * - build at 4,096 sets, Verilator files grouped
     - 128 s wall, 196 s user (load 5)
     - 126 s wall, 219 s user (load 8)
     - dv/run_tests.sh, one test in the list
   * - build at 4,096 sets, Verilator files ungrouped
     - not measured
     - 417 s wall, 379 s user (load 26 to 29)
     - dv/run_tests.sh, one test in the list
   * - miss_mesi, dr8_bandwidth, fairness, random_big_filter_8
     - 15.5, 151.0, 67.0, 122.8 s
     - 3.9, 30.4, 11.5, 27.7 s
     - both binaries run side by side, one pair at a time
   * - all 99 top-level tests
     - not measured
     - 862 s summed, longest 60 s (atomic_counter_moesi)
     - dv/run_tests.sh, two at a time

Home model
==========

The home model keeps one filter entry per line (state, owner, presence, evicting) as the interface specification defines it, and serializes the transactions of a line in the order in which the slice starts them. A transaction starts at its first home message: a snoop, a memory read, or a response for requests that need neither. Its tracker number ties the later messages to it. A plain snoop does not name the requester, so the prediction is made when the first message that names it arrives (a Fwd snoop, CompData, Comp or GoWrite), and the messages seen before then are checked at that point. The last four trackers (124 to 127 at full size) are taken as back-invalidations.

From the entry at the start, the modes and the request, the model predicts:

* the snoop targets, the opcode, KeepDirty and the Fwd fields;
* the home response (CompData, Comp(M), GoWrite or Comp(I)) and the granted state, with the grant of a ReadUnique taken from the dirty answers as they arrive;
* for an Atomic, GoWrite once the line is in the buffer, the operand WriteData (one flit in the half that holds the target, with cancel clear), and one CompData(I) flit in the same half, or CompErr with tracker zero and nothing else when the operand is misaligned or unsupported (legality is taken from the atomic reference model). The line of an Atomic is released at the B response of its memory write, as the interface specification gives, and its CompData may leave later, while DAT-out credits are withheld. The model then owes the request one CompData flit with the Atomic's tracker, state I and the target's half, matched by agent and txn because the tracker and the line may already serve other transactions. A new request with the same txn before that flit, and a flit still owed at the end, are errors;
* whether a memory read is due, and for the rows that read after an answer without data, that the read follows the answers;
* whether a memory write is due (dirty data that no agent keeps, WriteData that is not cancelled, or the line an Atomic has computed);
* the entry after the answers, as the corrective pass writes it.

The agents' answers are applied as they arrive. A transaction is released in the model once every message the specification lists for its release has been seen. A new transaction on a line that is still active in the model, a response before the last answer, a missing or extra snoop, read or write, and a wrong opcode or grant are errors that name the transaction. The mode comes from the MODE writes on APB. A transaction that starts within 64 cycles of a MODE write may have been decided in the old modes, and its first snoop tells which, so the snoops seen before it was bound are checked before a differing view is compared with its first-pass entry. Plain snoops must send the Fwd fields as zero.

When a line has been idle for 32 cycles after its release, the inclusion checker reads its entry through the filter verification view and the model compares it. The view can differ for two legal reasons that the ports do not show. A corrective pass may land after the last message of its transaction, and a new pass writes the row before its first message leaves, which in the random tests, with link credits held back and many snoops queued, can take more than 400 cycles. A differing view is therefore read again every 400 cycles, and it is an error if it still differs when the test ends. When the line becomes active first, the differing view must be the first-pass entry of either the transaction before (its corrective pass was still to come) or the new one (the table entry, or no entry for a back-invalidation). Such views are counted in the final line. The victim choice is left to the policy, so an evicting flag seen in the view is taken over by the model. A removal walk or a flush marks the ways it takes in the same way, and its back-invalidation writes the entry without the mark. When an earlier transaction has already taken the copies of the walked agents, that back-invalidation sends no snoop. A flag learned while a flush was running, or on a line that an agent in removal held at some point since its removal began, is therefore dropped when a later view shows the same entry without it. A removal walk never marks any other line, so there the flag is a victim's, and it must stay until a back-invalidation starts on the line. A later view of the held entry without it is an error, at the end of the test or when the next transaction on the line starts, whichever comes first. A victim's flag lost during a flush, or on a line that an agent in removal held, is not caught. The order in which the walker visits the sets is free, so the ports do not show which entries the walk has marked, and a walk's back-invalidation may clear its mark without a message. The hand-over of a tombstone does not show at the ports either, so a tombstone may be missing from the view, and a transaction that starts on a tombstone leaves an entry whose evicting flag is taken from the next view.

DMA transactions are described in `DMA checks`_, and removal and unknown presence in `Removal and filter errors`_. The model takes a Retry as the end of a request that never reached the pipeline, so that the resend opens it again, and counts Retry and CreditGrant as cover points. The retry rules themselves are checked by the port monitor (see `Retry checks`_). For an Atomic the model does not see the R data, so it checks only that GoWrite follows the memory read or a data answer, not that the read data has arrived. That the write covers the whole line is left to the port monitor's AXI rules (full-line bursts, all strobes set outside DMA writes). The model does not check which snoops a hand-over saves.

Victims are checked when a back-invalidation starts, except during a flush (16 x FILTER_SETS + 10,000 cycles after the last FLUSH_CTRL write of 1, because the ports do not show when a flush ends), for a walk that snoops an agent in removal and for a line whose state word is broken. The victim entry must have a holder, because a free way or a tombstone is never taken. Each back-invalidation uses up one read of its set that found no entry, and there must be one. The set must also have been full: counting quarantined ways, every way is in use or may have been in use since the REQ flit of that read. A line counts when it holds an entry, is active, has a request or DMA burst waiting, or lost its entry after that REQ flit. The choice of a victim does not show at the ports, so this bound is loose. A read stays eligible for 4,000 cycles after its release, because a snoop may leave long after the pass that wrote the read's entry.

A read issues its memory read only once it has taken its victim, and its victim way is marked evicting in the same pass, so at that memory read some way of the read's set is evicting or already holds the read's line (the back-invalidation installs the read's entry as soon as it becomes active, which can be before the memory read shows). At every memory read of a request that found no entry the inclusion checker reads the set through the verification view in the next cycle. The request may then still be an Atomic, which takes no victim, so the model keeps the view and judges it when a back-invalidation is matched to the read: the set must have had a good way that was evicting or held the read's line. The view is not taken during a flush, in a set with a quarantined way or with a broken state word. The model knows which read took the victim only when that read is the only one of the set that wants a victim, no other request of the set is open on a line without an entry, no DMA burst of the set waits, and no other back-invalidation of the set started in the last 4,000 cycles, and only the memory read of an agent read counts. Under the same conditions a view of the victim line itself, taken after the read's memory read while the line is still held, must show the flag. The model's last line gives the number of set views and held-victim views checked. A first form of this check looked only at the victim line, and M92 (the victim way written without its flag) survived it, because by the time the victim line was viewed the back-invalidation had already replaced its entry, and an empty view was counted as checked. The set view kills M92 in victim_flag_view and victim_flag_view_removal.

The model follows victim_policy from the MODE writes and checks the preference of policies 0, 2 and 3 for a single sharer where the ports leave no doubt about the entries the read saw. The victim must not be an entry with several presence bits while another line of the set, not evicting, was a single sharer, that is, had exactly one presence bit whatever its state (the interface specification, Same filter set). Both lines must have been settled since 400 cycles before the read's REQ flit: no transaction started or released, no entry change, no request or DMA burst open, no differing view and no broken state word. The policy must have been written before that REQ flit. No other read of the set may still be eligible, and no other request of the set may be open on a line without an entry, because such a read may have marked a way evicting, or its back-invalidation may have taken the single sharer with its snoops still queued, without the model knowing. A set that was filled by reads within 4,000 cycles is therefore not checked. Checks are also skipped while an agent is in removal and in a set with a quarantined way. The final line gives the number of victims checked this way, that is, settled victims of a set where the victim or another settled line was a single sharer. The ordinary random tests keep reading their crowded sets, so the check does not apply in them. The victim_policy tests and random_quiet wait for it (see their rows below).

At the first CompData flit of every read, the port monitor asks the inclusion checker whether the filter holds the line with the requester's presence bit. A read writes its entry before its first message, and a read that took a victim sends CompData only after the back-invalidation has written its entry, so the entry must be there in both cases. The check is skipped under unknown presence, in a set with a quarantined way or a broken state word, and for a line whose tag word was lost. The model's final line gives the number of victims and CompData flits checked. The self-test (``dv/model/lhn_model_test.c``, unit_model) runs legal sequences of every kind above and illegal ones that must be flagged: a wrong snoop opcode, a missing and an extra target, a wrong KeepDirty, a wrong grant, an extra and a missing memory write, an early memory read, a GoWrite to a stale WriteBack, Fwd fields in a plain snoop, a wrong final entry, a differing view that no pass explains and a missing corrective pass. For victims it runs a read that takes a victim in a full set of a 16-set filter and sends CompData after the back-invalidation's snoop, and it must flag a victim taken with free ways left, a back-invalidation with no read waiting in its set, a victim without a holder, CompData sent before the read's entry is in the filter, and a view of the victim line without the evicting flag between the read's memory read and the back-invalidation's snoop. For the policy it builds a set with one line Shared by two agents and one Shared by one agent after an Evict, quiet for 4,100 cycles, and it must flag the two-sharer victim under policies 0 and 2 and accept it under policy 1, and accept the single sharer and a Unique line under policy 0. It builds the same set with Unique lines as the only single sharers, and it must flag the two-sharer victim under policies 0 and 3, and accept it under policy 1 and a Unique victim under policy 0. For atomics it runs an Atomic on sharers that include the requester, a miss, a misaligned and an unsupported Atomic, an Atomic on an evicting entry that must leave a tombstone, and an Atomic whose CompData leaves after its tracker and its line have started other requests, and it must flag a late CompData in the wrong half or naming another tracker, a CompData never sent, a requester that is not snooped, a missing memory write, CompData in a state other than I, an entry left valid, and an operand flit in the wrong half or with cancel set. For removal and filter errors it runs a CompErr during a removal with the agent's WriteBack still served, a removal back-invalidation of one sharer, a walk mark that goes without a snoop from a line that the removed agent shared, a ReadShared and a WriteBack under unknown presence, a ReadShared under unknown presence decided just before an agent was enabled again (with and without that agent's snoop), and it must flag a read served during a removal, CompErr to an Evict, an agent shown out while it holds a line, an evicting flag that goes without a message outside a removal, and during a removal on a line that no agent in removal held (found by the final view, and by a view taken just before the next transaction starts), a snoop to an agent that is out, an unknown-presence snoop set without the requester or without an agent enabled 200 cycles before, and a GoWrite under unknown presence. For DMA it runs same-ID writes, DMA reads and writes on an owned line, an Evict followed by a DMA read on the same line and tracker, and a partial and a full-line write waiting together, each with an illegal variant that must be flagged, and a DMA read from memory followed by a partial write on the same line and tracker, whose snoops must open the write. Under unknown presence it runs a DMA read of a dirty line with a bad state word, a DMA read of a lost line from memory, a full-line write in a quarantined set, a partial write over dirty data, a read and a partial write waiting together on a lost line, and a read that takes the data of a WriteBack whose Comp(I) then comes from another tracker, and it must flag SnpData to the owner alone, a memory read after dirty data or before the last answer, a request started on the line before the DMA read's R data, SnpUnique for a full-line write, and full strobes for the partial write on the lost line. For strobes it runs a partial write of a miss with its own strobes, and it must flag those strobes after dirty data, full or other strobes without dirty data, and WUSER poison on a word that the DMA wrote whole. For merges it runs three partial writes waiting on a dirty line whose snoop data has three words poisoned, with the second write served first, and it must flag poison on a word that the served write wrote whole, the poison of a dirty word dropped where the write left bytes of it, and a merged write with no dirty data.

Removal and filter errors
-------------------------

The removal and unknown-presence part of the home model is in ``dv/model/lhn_maint.c``. It follows AGENT_EN from the APB writes that the port monitor sees. A cleared bit puts the agent in removal, and from then on its ReadShared, ReadUnique, Upgrade and Atomic requests must get CompErr with tracker zero and nothing else. A request whose REQ flit came less than three cycles after the write, or that was open at the write, may be served or refused. WriteBack and Evict must be served. The testbench tells the model when it sees AGENT_OUT, and the model then checks that the agent holds no line in the reference model and has no request open at the home. A WriteBack or Evict counts as open until its GoWrite or Comp, also while a tracker serves it behind another transaction. From then on a snoop to the agent is an error, the port monitor drops its REQ flits as the slice must (ERR_AGENT_OFF) and expects it to hold no request credit until two return after AGENT_EN is set again. Any RSP-out or DAT-out flit and any request credit to the agent in that time is also an error. The view of AGENT_OUT comes from APB reads, so a message that leaves between the cycle in which the slice sets the bit and the read that shows it is not caught this way. The directed removal tests read AGENT_OUT every few cycles and compare the port cycle of the last response to the request they hold.

A back-invalidation that snoops only agents in removal, and not every holder, is taken as a walk for the removal. It ends when its answers and any memory write are in and the line is needed by another transaction, or after 400 quiet cycles, and it leaves the entry with the snooped agents' bits cleared (an Owned entry whose owner left becomes Shared). Any other back-invalidation, including those of a flush, must snoop every holder and leave no entry.

Error injection flips bits of the filter RAM model through the verification view, one bit for a correctable error and two for an uncorrectable one. A test that breaks a tag word tells the model the set and the line the way held, and the model forgets that entry. A test that breaks a state word tells the model the line. A transaction that starts on such a line, or that misses in a set with a quarantined way, is predicted from the unknown-presence table: SnpUnique to every agent that is enabled or in removal when the transaction starts, the requester included, a memory read only after the last answer and only when no data came, and the grant, memory write and final entry of the table. The slice takes U when it decides, which can be many cycles before the first snoop leaves, and the testbench sees AGENT_OUT some cycles after the slice sets it. An agent that went out or was enabled again within 64 cycles of the start may therefore be snooped or left out. The first message that must wait for the answers (a memory read, CompData, GoWrite or a DMA memory write) settles which, and a transaction without such a message is released when the other targets have answered. In a quarantined set the model writes Unique(Q) only when its own count of used ways leaves a free way. A transaction whose line loses its tag word while it runs leaves no entry, and a read that is in flight when its set gets a quarantined way may end without one, because its new pass for a way follows unknown presence. The inclusion checker leaves out quarantined ways, and state words while they still hold the injected bits, and it accepts a line held without an entry only in a set with a quarantined way or while its state word is bad. It learns both from the tests that break the words, and it asks the home model whether a held line is under unknown presence. The other ways of such a set are checked for inclusion and precision like those of any set, and no set is left out as a whole.

We checked that the comparison can fail by planting three faults in copies of the tracker's decision logic: a ReadShared on a Shared line granted E (rs_shared_mesi), a ReadUnique on a Shared line that leaves the lowest sharer out of its snoop (ru_shared_mesi), and a MOESI ReadShared that writes Shared where Owned is due (rs_unique_dirty_moesi). Each run stopped at a home model error that names the transaction. These checks are not rows of the planted-fault table, whose lines are drawn at random.

Cover points
------------

Every top-level test prints the points it hit at its end (``LHN-HOME cover``), with a count for each.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Point
     - Hit when
   * - ReadShared miss, Shared
     - the row is decided
   * - ReadShared owner, in each of the four modes
     - a ReadShared finds Unique or Owned, per MESI or MOESI and direct transfer off or on
   * - ReadUnique miss, Shared, Owned with sharers
     - the row is decided
   * - ReadUnique only owner, without and with DCT
     - the owner is the only other holder
   * - Upgrade from a sharer, from Unique, after invalidation
     - the row is decided
   * - WriteBack from Unique, from Owned, stale present, stale absent
     - the row is decided
   * - Evict from Shared, Unique, a sharer under Owned, the Owned owner, stale
     - the row is decided
   * - crossing: snoop answered from a WriteBack, snoop found an Evict
     - a snoop reaches an agent whose WriteBack or Evict of the line waits
   * - corrective pass
     - the entry after the answers differs from the one the table writes first
   * - owner forwarded CompData
     - an answer says the owner forwarded
   * - WriteData cancelled
     - WriteData arrives with cancel set
   * - back-invalidation with snoops, with dirty data
     - a reserved tracker snoops, and an answer hands dirty data
   * - victim marked evicting, tombstone
     - an evicting flag is learned, or a transaction leaves an evicting entry without holders
   * - Atomic on holders, Atomic miss
     - a legal Atomic finds holders, or no holder
   * - Atomic CompErr
     - an Atomic is misaligned or unsupported

   * - DMA read from memory, from the owner, with dirty data
     - a DMA read finds no owner or an owner, and an answer hands dirty data
   * - DMA full-line write and partial write, without and with holders
     - the row is decided
   * - DMA partial write over dirty data
     - an answer to a DMA partial write hands dirty data
   * - DMA write on an evicting entry
     - a DMA write starts on an entry the model knows as evicting
   * - DMA partial write with its own strobes
     - a partial write without dirty data reaches memory with the strobes of a waiting partial write

   * - CompErr during removal
     - a request of an agent in removal gets CompErr
   * - removal back-invalidation
     - a walk for a removal leaves an entry with other holders
   * - unknown presence, read, Upgrade, WriteBack or Evict, Atomic, DMA read, DMA write
     - a request of that kind starts under unknown presence

Four points cannot be hit while the agents keep the agent rules of the interface specification and the slice keeps its tables, so they stay at zero in every run:

* Upgrade from Unique. Only Q's own read or Upgrade writes Unique(Q), and Q then holds E or M, while an Upgrade is sent from S or O. A snoop that takes Q down to S or O also rewrites the entry.
* WriteBack stale, still present. Q sends a WriteBack from M or O, and no row leaves Q in the entry without ownership while Q keeps M or O.
* Evict of the Owned owner. The owner of an Owned entry holds O and evicts with a WriteBack.
* WriteData cancelled. A snoop that cancels a WriteBack comes from a transaction that is active before the WriteBack and is answered before that transaction ends, so the WriteBack then finds its agent gone and gets Comp(I). A GoWrite to it is reported by the port monitor as a GoWrite to a stale WriteBack.

These rows are reached only by requests that break the agent rules, which no test sends.

DMA checks
==========

The DMA masters keep their bursts in queues per ID, in the order of the address handshakes. They check every response against the head of its ID's queue and against the rules of the I/O-coherent port:

* B and R only for an ID with a burst outstanding, B in issue order per ID and only after every W beat of its burst, R beats of one ID in issue order with RLAST on the last beat, and no beat of another burst, of any ID, inside a burst;
* SLVERR on every R beat and on the B of an illegal burst, SLVERR on an R beat that covers a word the memory holds poisoned and OKAY on the others, B SLVERR for a write whose memory write gets an error, and OKAY for exclusive accesses;
* no W beat taken before its AW, while the masters may offer W before AW;
* AWREADY, WREADY and ARREADY low until the filter sweep has ended, and no X on the valid and ready outputs.

Stable B and R payloads under backpressure are checked by the port monitor.

Each legal write enters the reference model at its last W beat with its line bytes, its AXI ID and its number in the ID's issue order, and it is performed in the store order at its memory write, once no agent holds the line. The SV copy of the latest line value is refreshed at that point. Every legal read is checked at its last beat against the versions from the one current at its AR handshake to the latest, on the bytes it covers. A reader that sees a DMA write, an agent fill or load or a DMA read, must also find every earlier write of that ID performed, because each write of an ID becomes visible only after its predecessor did. A B response must follow the memory write of its data.

The home model takes DMA requests as they are accepted (reads at AR, writes at their last W beat, full-line or partial from the strobes) and binds a transaction to one when its first message can only be a DMA request's: SnpData, or a memory write before any snoop. A memory read, SnpUnique or SnpInvalidate can also start a waiting agent request on the line, and then the choice waits until a message names the agent or the line or tracker is taken by another transaction. It predicts SnpData to the owner and the memory read after an answer without data for reads, SnpInvalidate or SnpUnique to every holder for writes, exactly one memory write for a write after the last answer and none for a read unless dirty data came, and the entry after the transaction: unchanged less an owner that answered I for a read, Invalid with the evicting flag kept for a write. Under unknown presence it predicts the DMA rows of the unknown-presence table of the interface specification instead: SnpUnique to U for a read and a partial write, SnpInvalidate to U for a full-line write, the memory read of a read only after the last answer and only when no data came, and an Invalid entry. A read and a partial write both open with SnpUnique there, so when both wait on the line the choice waits for a memory read (a read) or a memory write without dirty data (a partial write). With dirty data the two are checked alike. A SnpInvalidate on an open transaction that has a memory read and may still be a DMA read opens the tracker's next transaction, because an agent request that reads memory never sends SnpInvalidate. A memory write without dirty data on such a transaction's line does the same, because neither a DMA read nor an agent read writes memory without dirty data. Likewise a Comp(I) to a WriteBack or Evict ends an open unknown-presence transaction only when it comes from that transaction's tracker. From another tracker it is a stale one served afterwards, and the open transaction is taken as the waiting DMA read.

A DMA read is released once its data is in: the last R beat of its memory read, or the data answer. A transaction on the line that starts before that is reported. The port monitor hands the model the strobes and WUSER of every memory write, paired with its AW in AW order. The write must carry all ones, except a partial write without dirty data, whose strobes must equal those of a partial write waiting on the line. A word that the DMA wrote whole must carry no poison. After dirty data the reference model checks the merged write whole, however many partial writes wait on the line. Its data must be the bytes of one waiting DMA write over the latest value of the line, which names the write that was served, and its WUSER must then carry the poison of the dirty snoop data on every word that this write did not write whole and no poison on the words it did (the interface specification, Errors). The port monitor hands the model the poison of every dirty SnpRespData for this, and a merged write without dirty data before it is reported. The DMA line at the end gives the number of merged writes checked and how many of them had several partial writes waiting. A partial write served over dirty data removes no strobe pattern, and the patterns left at the end must number the partial writes served that way. When a dirty unknown-presence transaction is taken as a partial write although it was a read, that count can hide a partial write of the same line that never reached memory. The order in which same-ID writes release their lines is checked only through what readers see. A DMA read whose bytes match several versions between its issue and its data is taken to have seen the oldest of them, because a write that changed none of the bytes read can have performed after the read's memory read.


Tests
=====

``make test`` runs the unit tests (``dv/unit/run_unit.sh``) and the top-level list (``dv/tests/cases/testlist``) on fixed seeds with assertions on, from random initial state (`Testbench`_). The unit benches and the testbench are built with the coverage points of `Coverage`_, so that one run gives both the results and the coverage data. Tests named in ``dv/known_issues.txt`` still run and are reported, and do not fail the run.

A test that needs millions of cycles goes into ``dv/tests/cases/testlist_long``, which make test and CI do not run. It is run by hand with the same script:

.. code-block:: sh

   LHN_TESTLIST=dv/tests/cases/testlist_long LHN_TEST_TIMEOUT=7200 bash dv/run_tests.sh build/test-long

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Covers
   * - unit_filter, unit_filter_256
     - filter lookup, free way, both victim policies, reset sweep, single- and double-bit errors injected into the RAM, against an independent model of the filter contents
   * - unit_hazard
     - wait-list order against an arrival-order model, with every list walked each cycle, back-invalidation insertion behind the active tracker, release, unlink and wake in every cycle from an insert's P1 to the cycle after its link, inserts on one line at the set-interlock spacing, tracker reuse in its release cycle
   * - unit_ingress, unit_ingress_8
     - credits after the sweep, credit return, bypass timing (loaded into the tracker's stage in cycle 1 and taken by P1 in cycle 2), bank and set eligibility at a model of the tracker's ingress stage (loaded while at most one entry is held, the oldest free entry taken, the take reported a cycle later, no give-back), no second entry of one agent in the stage, bad opcodes, and a head on a busy set behind a rival on the same set while agents on other sets move the round-robin pointer, which must be taken within 200 cycles. At 8 agents the bench also sends a flit from an agent at or above NUM_AGENTS, and a resend from the agent 8 above one that holds a grant, which must be logged as ERR_NO_CREDIT and leave the grant to its own agent, and it fails in any cycle in which an agent at or above NUM_AGENTS shows as busy to the walker
   * - unit_walkpath, unit_walkpath_256
     - the walker's way choice at P4 and its P5 decision, driven directly with 40,000 random rows and 60,000 random passes plus directed cases (quarantined, evicting and lost ways, the removal mask, the starting way, reserved trackers free or held, Owned and Unique of a removed agent, tombstones, unknown presence), against a reference written in the bench from the walker rules. Fields behind a clear valid bit are not compared, and any free reserved tracker is accepted. The bench fails when a selection case or decision path is never reached
   * - unit_walker
     - the walker alone (8 agents, 64 sets) with its bound checker, against a model of the tracker's walk stage that loads a walker pass in none, 20% or 30% of the cycles and always once it has waited 9 cycles, answers 5 cycles later, and holds the reserved trackers for random times, and against a presence model of every way. Every pass is checked: one in the pipeline at a time, scrub passes in set order, walk passes in set order from the way after the one taken (or the same way when no reserved tracker was free), and window passes on the selected way with the pass result shown. For removal it checks AGENT_REMOVING after the AGENT_EN write, no walk while ingress or a tracker holds the agent, no entry of the agent left, out only after the back-invalidations of the round, AGENT_FLUSH_WAIT with a quarantined way and out only after AGENT_FLUSH_DONE, the agent in the unknown-presence set until its walk ends and out only after its owed snoop flits, an AGENT_FLUSH_DONE that makes the agent out only once ingress holds nothing of it, and in the next cycle when only a tracker still holds a request of it, an enable during removal that takes effect at out, and three agents removed at once. A flush leaves no entry and ignores a second start. When the stage loads the walker only after it has waited 9 cycles, no gap between passes is longer than 16 cycles. A scrub round is counted only after every set was read and is never shorter than its intervals, and beside scrub at intervals 1 and 5 a flush finishes with at most one scrub pass between two of its passes. A reset during a removal clears its state. The bench fails when no back-invalidation, no pass without a free reserved tracker or no window pass occurs
   * - unit_regs
     - the register block alone, with the eleven error-event ports and the walker status driven by the bench, against a model written from the register description: reset values of every register, also after a second reset, field widths and read-back of the RW registers, writes with PSTRB[0] low, PSLVERR and zero read data for unmapped and misaligned offsets and for writes to RO registers, zero PRDATA in write cycles, the walker status fields in AGENT_OUT, AGENT_REMOVING, AGENT_FLUSH_WAIT, FLUSH_CTRL, MAINT_STATUS and the window registers, the RW1C interrupt bits and ``irq``, the per-code counters and ERR_CLEAR, every combination of the eleven ports firing in one cycle with the logging order and overflow, ERR_COUNT and every ERR_CNT against counts kept in the bench from the events it drove (the snoop unit's case of 14 RSP-in and four DAT-in events in consecutive cycles, two events in one cycle, 500 cycles with every port firing and 2,000 cycles of random ports), a new event in the cycle of a write that clears valid or overflow, ERR_COUNT held at 0xFFFF, and the pulses to the walker in the access cycle. A random phase of 13,333 steps, each a transfer or an idle cycle, then drives random events and walker status. Throughout, ``irq``, the mode outputs and the walker controls are compared with the model every cycle. The bench fails when a case (capture with clear, a loss with clear, saturation, loss while full, loss in a cycle with several events, PSLVERR, counter clear, flush start, an interrupt from the walker status) is never reached
   * - unit_ioport
     - the I/O port alone (4,096 sets, 8-bit AXI IDs) with its bound checker. The bench drives 3,000 write and 3,000 read bursts on 4 IDs, INCR and WRAP of every size, narrow and unaligned, with random and stray strobes and 15% illegal bursts (FIXED, the reserved type, a size above 32 bytes, a line crossing, an illegal WRAP), W beats offered before their AW, random VALID gaps and random BREADY and RREADY. It stands in for the tracker and the data buffer: a model of the tracker's DMA stage loads candidates while it holds at most one, at random, and allocates them in load order at random, the ready events and memory write errors come late, and buffer reads are answered from the bench's own line bytes and poison. Against a burst model written from the AXI4 address equations it checks no ready during the filter sweep, each candidate's line, set and bank at its load, every allocation against a loaded candidate, the flit, strobes, data and last flag of every W beat into the buffer, same-ID writes released in issue order and only once ready, B and R in issue order per ID with SLVERR for illegal bursts, poisoned beats and memory write errors, R data and RLAST, no interleaved R bursts, no W beat before its AW, at most 32 trackers and 32 bursts held, and every burst completed. It fails when an illegal kind, a WRAP, a narrow burst, a same-ID chain, a poisoned beat or a memory write error never occurs. Seed 1 passed under ``dv/unit/run_unit.sh``: 6,000 bursts, 17,144 W beats and 18,984 R beats in 37,834 cycles, with 32 trackers and 32 bursts held at the most
   * - unit_snoop
     - first-flit timing, lowest agent first, link credits, answer accumulation, the verdict to the buffer on every DAT-in flit, and unexpected answers and RSP opcode 3 on both channels, at random and in every cycle of a 200-cycle run. Whole SnpRespData answers from agents that a busy job did not snoop go between the flits of the job's own answers, and a SnpResp comes now and then from an agent whose data answer is open. Both are logged and count nothing. A job gets at most one data answer, as in the protocol. Each error-event port must report the flit's event two cycles after it, with its code, agent and tracker, and the bench replays the case of 14 unexpected SnpResp and four SnpRespData messages in consecutive cycles, which must give 18 events
   * - unit_databuf, unit_mempath
     - buffer banks, read-after-event ordering, SECDED injection into several lines at once, memory port outstanding limits and R-channel fill. The bench gives the verdicts of the tracker and the snoop unit, and sends flits judged unexpected to lines being read, between the two flits of a message and, as WriteData, to the trackers of Atomics waiting for their operands. None of them may change a line, an event or an old value. In unit_mempath the memory model answers about one read and one write in 50 with an error response. ERR_AXI_RD events must match the RRESP errors in number. Each ERR_AXI_WR event must name the AXI ID of a write that the model answered with SLVERR or DECERR, each such write must be logged, and ``wr_done_err`` must follow the BRESP of its tracker's write. The bench fails when no write gets an error response. The random phase of unit_databuf marks one to four words of a flit, each corrected (one flipped bit) or uncorrectable (two), and every read of the flit by CompData or memory W must log one ERR_BUF_CE or ERR_BUF_UE event for each marked word. The target flits of 12 of the 16 Atomics get one to four corrected words in the same way. The totals per code must match exactly, and the bench fails unless it marked flits with one, two, three and four corrected words and flits with both kinds. A directed phase sends a DAT-in flit with a bad opcode on each of 700 cycles while CompData and memory W read 24 lines with two to four marked words in both flits (four in every other line). Every event must reach one of the two error ports exactly once, all reader events must arrive before the stream ends, and neither reader may wait more than 40 cycles in a row for its error queue (the bound in the design notes, Data buffer)
   * - unit_databuf_dma
     - W beats and snoop data merged under the byte mask, the poison rule and the memory-write strobes, against the bench's own byte model of every line. Full-line bursts must stream one beat a cycle. Bursts of DMA_MERGE_LINES partial writes get their snoop data back to back with the flits of different lines interleaved, and at every snoop line event both flits are read from the banks and compared with the model, so the event never comes before the merged data. Memory data for other lines keeps the event port busy during the bursts. Dirty snoop data judged unexpected goes before, between and after the flits of a line's own snoop data and must not reach the merge. Last, lines with one to four marked words in every flit, each corrected or uncorrectable, are read by the AXI R path and the memory W path back to back, and every read must log one ERR_BUF_CE or ERR_BUF_UE event for each marked word, counted per code
   * - unit_atomic
     - every operation, size and aligned offset over pairs of boundary values (0, 1, -1, signed minimum and maximum, the edges of the lower half), then 120,000 random cases biased to the same values with ADD carries through the 32-bit half, CAS compare values equal, one bit off or unrelated, and poison on target words, other words, read operand words and ignored operand words. Issues come back to back and with random gaps, and a reset drops operations in flight. The unit has no ready, so there is no backpressure to apply. Results are compared with the C implementation, and the bench fails when a coverage goal (every operation, size and offset, both CAS outcomes at every size, each poison class) is missed
   * - unit_set_index
     - set index against the assumed slice hash (GF(2) rank and sweep), tag rebuild
   * - unit_model
     - the C model's self-test, legal and illegal sequences for the store order and the home model
   * - miss, rs_*, ru_*, upgrade*, writeback*, evict*
     - every decision-table row for ReadShared, ReadUnique, Upgrade, WriteBack and Evict in MESI and MOESI, with direct transfer on and off
   * - dr1_owned_readunique
     - ReadUnique of an Owned line with sharers and delayed answers
   * - dr2_moesi_readshared
     - MOESI ReadShared crossing a pending WriteBack, memory ends with the dirty data
   * - upgrade_lost_*
     - Upgrade from an agent whose copy an earlier transaction invalidated
   * - dr3_victim_race, victim_wait_*
     - a victim chosen while a request for the victim line waits
   * - dr4_handover_writeback, victim_handover_*
     - the way handed over by a WriteBack or Evict of the victim's last holder
   * - victim_policy_0 to victim_policy_3, victim_policy_0_moesi_dct, victim_policy_1_moesi
     - one test per value of the victim policy field, in MESI, MOESI and MOESI with direct transfer. Each case fills a new filter set with 16 lines whose holders the test chooses (Shared by two or three agents, Owned by one of three in MOESI, Shared by one agent after an Evict, Unique in M), and a ReadShared of a 17th line of the set takes a victim. The victim is the line that gets SnpUnique from one of the last four trackers. Its snoops must go to exactly the holders of its entry, which must lose the line, memory must hold its data, the read must fill in E, and a later ReadShared of the new line must snoop the requester and take no victim. The allowed victims are computed from the entries that the decision tables give. Under policies 0, 2 and 3 the victim must be a single sharer, an entry with one presence bit whatever its state: the only Shared one (three sets), one of two, the Shared or the Unique line when the set has both, and the Unique line when it is the only one among lines of several sharers. Every case uses a new set. Under policies 0, 2 and 3 each case waits 4,100 cycles after its fill, so that the home model's single-sharer check applies as well. Under policy 1 any line may be taken, and in at least one of six sets the victim must not be the single sharer. In a last set every line has a transaction in flight: DMA reads held by memory R on four single sharers, whose entries stay as they are, and ReadShared with held CompAcks on the twelve others, whose first-pass entries have two and three sharers. Four reads of new lines follow one another, each once the previous one has issued its memory read, that is, taken its victim. Policy 0 must take the four single sharers, and policy 1 four distinct resident lines, because an evicting way is never taken
   * - victim_policy_switch, victim_policy_switch_moesi_dct
     - agents 28 to 31 run random traffic on other sets while MODE is written with policies 1, 0, 3, 1 and 2 in turn, each write made while a background request is outstanding. After each write come trials with one single sharer as in victim_policy: two under policies 0, 2 and 3, where the victim must be the single sharer, and four under policy 1, where it must not be in at least one. Each write is also followed by a set with one Unique line among lines of several sharers, where policies 0, 2 and 3 must take the Unique line and policy 1 any line
   * - victim_flag_view, victim_flag_view_removal
     - a set of 16 Shared lines in MESI, each with a DMA read held by memory R, and the SNP link credits used up and withheld. A ReadShared of a 17th line of the set takes a victim and issues its memory read, and memory R is then released, so the back-invalidation waits for a link credit after the victim's DMA read ends. After 400 cycles the credits return. The DMA reads must return memory data, exactly one line must be back-invalidated with its holders snooped, and the new line must be filled. The home model must have checked at least one view for the victim's flag (the test fails when it did not), and it flags a set view without the mark. In the removal variant agent 31, which holds no line, is in removal from before the DMA reads until after the snoops, and it must then go out and get its credits back
   * - victim_reserved_wait
     - reads of new lines in four full sets take the four reserved trackers, and the holders of their victims keep their snoops. A ReadShared of a new line in a fifth full set must then issue no memory read and cause no back-invalidation. One of the four back-invalidations is released while the other three stay held, and the read must be filled within 3,000 cycles, with a line of its set snooped by a reserved tracker. Over 24 rounds the release moves by one cycle a round, from 60 to 83 cycles after the read's request, so that it meets every stage of the read's re-pass. A round that misses the limit fails, and the read left waiting then trips the cycle watchdog
   * - random_quiet_mesi, random_quiet_moesi_dct
     - random traffic of all 32 agents on three crowded sets of a 16-set filter and 16 other lines, under policies 0 and 2, stopped six times. After each stop the slice goes idle and stays quiet for 4,100 cycles, and then one agent runs alone for 2,000 cycles at 2% activity, so that a read that misses in a full set is usually the only read of its set that wants a victim. The home model's single-sharer check then applies, and the test prints how many victims it checked and fails when there were none. It checked 9 victims in random_quiet_mesi and 14 in random_quiet_moesi_dct (make test)
   * - hr1_request_*
     - a ReadShared or ReadUnique waiting behind an active ReadShared or ReadUnique whose CompAck reaches the port from 6 cycles before to 12 cycles after the waiter's REQ flit, so that the release meets every stage of the waiter's pass, in MESI and MOESI with direct transfer on and off. The waiter gets one CompData and no snoop, and the holder one snoop.
   * - hr1_backinval_*, hr1_backinval_wait_*
     - a read miss whose victim line has an active ReadUnique, released from 4 cycles before to 20 cycles after the read's REQ flit around the back-invalidation's pass, and a request waiting behind a back-invalidation that its last snoop answer releases. The read completes, a later request for the victim line fills only after the victim's holder has answered, and inclusion holds.
   * - dr10_snoop_latency, snoop_latency_*
     - first snoop flit on an idle slice, target 8 cycles
   * - dr8_bandwidth
     - 32 agents streaming ReadShared misses with evictions, R-channel fill target 90%
   * - pr1_pass_rate_evict
     - 32 agents streaming ReadShared misses to distinct lines with eight lines in each cache, so that every fill brings an Evict, and a 120-cycle memory. The R channel must be at least 90% full, and the requests taken into the pipeline, counted as REQ flits less Retry and as completions, must reach 0.9 a cycle over the window of `Pass rate with an Evict for every fill`_
   * - fairness
     - 32 agents asking ownership of one line, target 31 transfers counted both by the agents and at the ports
   * - dr7_fairness_classes, fairness_retry
     - 32 agents asking ownership of one line in both classes, with background reads and a 300-cycle memory that keep the tracker pool short. Transfers are counted from each request's first acceptance, retries included, by the agents and at the ports, target 31 for both. Both fail without a Retry, and fairness_retry also fails when no request for the hot line was retried
   * - fairness_headroom
     - the pool held three trackers short of the low-class headroom, agents 1 to 31 each with a high-class ReadUnique on one line, and agent 0 with a low-class ReadUnique on it. Each of agents 1 to 31 asks again in the high class as soon as the next owner takes the line. Target 31 for every request, agent 0's low-class request included, by the agents and at the ports
   * - adm_high_behind_low
     - 117 trackers held: a low-class ReadUnique waits at its head, and a high-class ReadUnique of the same line from another agent follows. The high-class request shows admission only after the low-class one is retried, and the low-class request owns the line first
   * - adm_ask_again
     - 117 trackers held, agents 2 and then 5 wait on a line behind the owner's held snoop while agent 1's low-class ReadUnique of the line waits at its head. Agent 2 gets the line, loses it to agent 5 and asks again at once. Its second request does not show admission before agent 1's request left its buffer, and agent 1 owns the line first
   * - adm_two_lines_one_set
     - 117 trackers held: a low-class request on one set, a high-class request on another line of the set and one on another set. The request on the other set shows admission before the held request is retried, and the younger request of the held set not before that Retry
   * - adm_age_reset
     - reset while two requests of one set wait, then a low-class request of that set at the first credit after reset, admitted without waiting, and no Retry on the idle slice. Then the agent of the oldest waiting request of a set is removed, the younger request behind it completes, and after the agent is out and enabled again its new request of the set is retried first and not passed
   * - ao1_retry_age
     - every tracker held and a grant held in the mesh while agents 5 and then 3 send ReadUnique for one line, so that both head timers start together when the resend allocates. Agent 5 is retried first and owns the line first
   * - ao2_second_slot
     - agent 4's low-class Evict held by the headroom at its head and its ReadUnique of a line in the second slot. Agent 6 gets that line, loses it to agent 5 and asks again, and must not show admission before agent 4's ReadUnique left its buffer, nor own the line first
   * - ao3_pair_queued
     - every tracker held, agents 3 and then 5 each with a background retry queued, then agent 5's ReadUnique O and agent 3's younger Y of one line. After a tracker frees, O owns the line before Y
   * - ao4_resend_order
     - every tracker held, agents 5 and then 3 retried for one line, with agent 5's grant held 100 cycles in the mesh, so that agent 3's resend arrives first when its grant is not held back too. Agent 5 owns the line first
   * - ao5_high_oldest
     - agents 8 to 31 stream low-class ReadShared misses with CompAck 400 cycles late, so that retries wait for grants all the time (checked). A high-class ReadUnique of a line held dirty elsewhere, followed by two requests of its set, must leave its buffer within 64 + 31 + 64 R cycles, where R is the mean number of cycles between freed trackers over the 1,000 cycles before it: its 64 cycles at the head, 31 Retries ahead of it one a cycle, and 64 queued pairs with one retry each granted one per freed tracker. The younger requests must not pass it
   * - bandwidth_retry
     - 32 agents streaming low-class ReadShared misses to distinct lines without evictions, each at its limit of four outstanding requests, with a 120-cycle memory. An R-channel fill of at least 90%, with the Retry count, retries per 1,000 requests and the mean outstanding count reported (see `Retry under streaming load`_ for why Retry is not required)
   * - retry_recovery
     - the stream of bandwidth_retry with the memory's AR and R channels held in turn, 600 cycles a hold, until Retry has reached 16 agents. Every Retry is followed by one CreditGrant and one resend, every retried request is served, no request waits longer than the bound of `Retry under streaming load`_ from its first REQ flit to its last CompData flit, and the R channel is at least 90% full over 8,000 cycles from 1,000 cycles after the last release
   * - sr3_retry_bandwidth
     - 32 agents streaming ReadShared misses in the low class with evictions, CompAck sent 100 cycles after the data so that the low class fills its share of the pool. While a request waits for a tracker, the low class holds its share in at least 99% of the STATUS reads, and the R-channel fill is within 2% of the bound of the pool. Retries per 1,000 requests are reported
   * - dr7_grant_in_flight
     - every general tracker held, A retried and its CreditGrant delayed in the mesh while a second tracker frees and B sends a fresh request for the same line. A must own the line before B
   * - retry_headroom
     - 116 trackers held: a low-class request is admitted. 117 held: a low-class request gets Retry no earlier than 64 cycles after its REQ flit, while later high-class requests are served without Retry, and it completes on its grant
   * - retry_bad_resend
     - a resend without a grant, and a resend of the wrong class while the right grant is held back. Each is dropped and logged as ERR_NO_CREDIT with its agent and line, with no response, no credit and no tracker, and the held grant still serves the request
   * - retry_grant_first
     - a CreditGrant that reaches the agent before its Retry (the Retry is delayed in the mesh). The agent keeps the grant and resends when the Retry arrives
   * - retry_reset
     - reset with retries queued and grants in flight, then a request from the first cycle after reset that must wait for the sweep and its credit, and no Retry or CreditGrant afterwards on an idle slice
   * - retry_grant_hold
     - every general tracker held, agents 1 and 2 retried for two lines of one set and agent 3 for a line of another set. Agent 1's CreditGrant is held 400 cycles in the mesh while 16 more trackers free, so that agent 2's grant is held back by it and agent 3's waits behind agent 2 in the queue while far more than eight trackers are free (STATUS checked). A fresh low-class request of agent 4 on a third set must get Retry while the queue waits. No CreditGrant may leave between agent 1's grant and its resend. Agent 2's grant must then leave after that resend and no later than 16 cycles after the resend's memory read, and agent 3's and agent 4's must follow, each within 16 cycles of the one before. The interface specification gives no cycle count for a grant, and 16 is the monitor's limit for a decision to reach RSP out. Every resend must be served, and agent 2's memory read must follow agent 1's
   * - random_retry_*
     - random traffic with the tracker pool short (``+short_trackers=1``: busy agents, slow snoop answers, 200 to 400 cycles of memory latency) in MESI and MOESI, with direct transfer on and off, failing without a Retry
   * - random_adm_stress_*
     - admission order under stress at the layout size (256 sets, 8 agents, 32 trackers) and on a 16-set filter with 16 agents and 32 trackers. Every agent asks for the lines of two or three crowded sets, each with one hot line picked as often as the rest of its set, in both classes, with CompAck 20 to 150 cycles late and 150 to 400 cycles of memory latency, so that Retry, CreditGrant, resends and the low-class headroom act together. The ``_removal`` runs remove one or two agents and enable them again every 1,000 to 3,000 cycles. Transfers are counted from each request's first acceptance on every line, by the agents and at the ports, against the bound of the interface specification for the configured agent count (NUM_AGENTS-1, so 7 and 15). The ``_one_class`` runs keep each agent to one class (even agents low, odd agents high). Each run needs at least 100 Retry and 100 CreditGrant flits, Retry in both classes and a resend, and the admission order checks are on
   * - adm_two_resends*
     - every general tracker held by the other agents, two requests of one agent (the last one, or agent 1 in ``_agent1``) retried and granted, and both resends sent in consecutive cycles, the high-class one first, so that both are in the slice before either allocates. The ``same_class`` runs retry the second low-class request after the first grant has taken the pair out of the queue, and in the ``evict`` runs the first request is an Evict of a line the agent holds. Both requests must complete, with the data of the reads checked, at the layout size, on the 16-set filter with 16 agents and at full size
   * - adm_grant_sweep*
     - as adm_two_resends with a high-class ReadShared and a low-class ReadUnique, but the agent resends each grant as it arrives over a mesh without delay, and the second tracker is freed 0 to 11 cycles after the first CreditGrant, one case an offset, so that the second grant is decided around the arrival of the first resend. Both requests must complete in every case, and the caches are flushed after each case
   * - pr3_last_tracker_resend
     - 122 general trackers held by other agents and one by a ReadShared whose owner keeps its snoop answer, so that STATUS shows one free general tracker with no retried request waiting. The test prints that state and fails a case that does not reach it. A low-class ReadShared X counts its head wait from its REQ flit and gets Retry after 64 cycles. A high-class ReadShared Y of the held line reaches the port from 8 cycles before to 4 cycles after X's Retry flit, one case a cycle, first on another set and then on X's set. When X gets a CreditGrant before any tracker is freed, its resend must be served without one, and STATUS must then show every general tracker allocated, so the free tracker went to exactly one of X and Y. On X's set Y is never admitted before X has left its buffer, so X must be granted and served in every case. On another set the sweep must reach cases of both kinds. In make test on commit 5843734, Y took the tracker when its REQ flit came 5 or more cycles ahead of X's Retry flit, and X was granted from 4 cycles ahead (4 and 9 cases of 13). Every request completes, with the admission order checks on
   * - cex1_resend_fresh, cex1_resend_held
     - the first counterexample of the candidate stage in the message model. Seven general trackers are free, and agents 1, 2 and 0 send a high-class ReadShared, a high-class ReadUnique and a low-class ReadShared to one line, in that order. Agent 0 is short of the low-class headroom, gets Retry and keeps its CreditGrant while agent 2 takes the line from agent 1, and agent 1 then sends a younger high-class ReadShared of the line, which the pool alone would admit. In cex1_resend_fresh that REQ flit reaches the port from 4 cycles before to 4 cycles after agent 0's resend, one case an offset, and offsets -2 to 2 other than 0 must be reached (the REQ port takes one flit a cycle). In cex1_resend_held the holders of three other lines of the set send their CompAcks 0 to 6 cycles before the resend is released, so that the requests waiting behind them pass through the set back to back, and the younger REQ flit follows the resend by 1 or 4 cycles. A probe takes the serves of the line at the ports (CompData, Comp(M), or the Fwd snoop that names the requester). From agent 0's first REQ flit to its own serve, at most one request of each other agent and two in all may take the line, and none first accepted after agent 0's request, so the younger ReadShared must be served after it. cex1_resend_held must also have a case in which the resend is served more than 8 cycles later than the idle snoop latency while the younger request waits. The run reaches that in 6 of 8 cases (16 to 18 cycles late). Whether the stage gave the resend back is not visible at the ports. The admission order checks are on
   * - registers, axi_error
     - register access, PSLVERR, error log capture, memory error responses and poison
   * - snoop_unused_fields
     - the zero Fwd fields of a plain SnpShared, on a seed of its own (every test checks them)
   * - random_*
     - all agents, mixed traffic on a small address pool, 16-set and 4,096-set filters, both modes, reset in mid-traffic with a request in the first cycle the home allows
   * - atomic_cas_*
     - CAS matching and not matching at every size, in both halves of an uncached line, with the memory write and the untouched bytes checked, and no entry left behind
   * - atomic_holders_*
     - an atomic on a line held M elsewhere (direct transfer on and off), E elsewhere answered with and without data, Owned with sharers, Shared by four agents, and held M or S by the requester itself: SnpUnique to every holder, all copies invalidated, the result in memory and no entry left
   * - atomic_counter_*
     - 32 agents adding to one 8-byte counter while they also ReadUnique and store to the other words of the line, with the final counter checked against the sum of the adds, once with 90% of the link credits held back a cycle
   * - atomic_bad
     - unsupported operations and sizes and misaligned offsets on a line held M, from other agents and from the owner: CompErr, no snoop, no memory access, the owner's copy unchanged, and the legal neighbours of those encodings served
   * - atomic_comp_err_fields
     - the CompErr of an unsupported atomic carries htrk, state and prio zero
   * - atomic_poison
     - a poisoned line word in memory: atomics on it and a 16-byte CAS over it change nothing and return a fully poisoned CompData, an atomic beside it is applied, a poisoned read operand word blocks the update and an unread one does not, the word stays poisoned in memory, and the error log stays empty
   * - atomic_full_set
     - an atomic miss in a full filter set takes no victim and sends no snoop, and an atomic on a resident line frees its way for the next miss
   * - atomic_writeback_crossing_*
     - an atomic that snoops an owner whose WriteBack waits behind it, with the old value taken from the writeback buffer
   * - atomic_victim*
     - a new line taking a victim in a full set while atomics arrive for all 16 resident lines
   * - atomic_reset, random_atomic_*
     - reset with atomics outstanding and an Atomic sent at the first request credit after reset, and mixed random traffic with atomics on 16-set and 4,096-set filters
   * - atomic_dat_out_starved
     - the mesh returns no DAT-out link credit for 3,000 cycles from the point at which eight read misses have used up the home's credits. Meanwhile eight agents send legal Atomics of random kind to eight lines (two of them held M by other agents), six agents write back M lines, and two agents read M lines of others with ReadShared and ReadUnique, so that snoop data arrives on DAT in. At least nine DAT-in flits must arrive while the home holds no DAT-out credit, and every WriteBack must be in memory before the credits resume. After they resume every Atomic completes with the old value of the reference model, every line in memory holds its latest value, and every read is filled in its granted state
   * - atomic_rsp_out_starved
     - the same traffic with RSP-out credits withheld for 3,000 cycles once sixteen Evicts have used them up: the two reads of M lines and a read miss are filled while RSP out is withheld, and the GoWrites of the Atomics and the WriteBacks wait. Eight read misses then use up the DAT-out credits, which stay withheld, and RSP out resumes, so every GoWrite that the slice lets go leaves at once. Within the next 1,500 cycles at least nine DAT-in flits, atomic operands among them, must arrive while the home holds no DAT-out credit, and every WriteBack must be in memory. Every message completes after DAT out resumes
   * - atomic_both_out_starved
     - the same traffic with DAT-out credits withheld first and RSP-out credits withheld from 1,000 cycles later, after the WriteBacks got GoWrite. Every WriteBack must be in memory at the end of the 3,000 cycles, DAT out resumes 500 cycles before RSP out, and every message completes
   * - atomic_credits_out
     - 31 link credits a channel, and DAT-out credits withheld for 3,000 cycles once 16 read misses have used them up. 16 agents send two legal Atomics of random kind each to lines of their own, four of them held M by other agents, and the mesh delivers their GoWrites 600 cycles late, so that no operand can arrive within that time. A port probe counts the Atomics whose GoWrite has left on RSP out and whose operand has not yet arrived on DAT in. Each of them holds an atomic credit, so the probe fails when there are more than 13, and the count must reach 13. While it stays there, six WriteBacks and eight Evicts sent when it reached 13 must get their GoWrite or Comp (at least 14 other RSP-out flits in those cycles) and complete, with the written data in memory. After DAT out resumes, every Atomic gets one GoWrite and completes once with the old value of the reference model, and every line in memory holds its latest value
   * - atomic_random_dat_hold_*
     - mixed random traffic with atomics (10% to 40% of the random actions, 5% of them misaligned or unsupported) on a 16-set and a 4,096-set filter, with DAT-out credits withheld for 800 to 3,000 cycles at a time and returned for 200 to 1,200 cycles in between. At least one hold must bring nine DAT-in flits while the home holds no DAT-out credit
   * - atomic_throughput
     - 32 agents send 16 legal Atomics of random kind each, four outstanding, to lines of their own, alternately a miss and a line held M by the next agent, with DAT-out credits flowing. Every Atomic must complete once, with the model's old value and result, every owner must end in I, and every GoWrite, operand and ALU take must match one atomic credit. The figures of `Atomic throughput`_ are printed, not checked
   * - dma_partial_dirty_*
     - a DMA partial write to a line held M by an agent, to an Owned line with a sharer and to a line held E, in MESI and MOESI with direct transfer on and off: SnpUnique to every holder, no memory read, one memory write of the DMA bytes over the dirty line, every copy invalidated, and a later read that sees the merged line
   * - dma_partial_writeback_*
     - the same partial write while the owner's WriteBack waits in the mesh: the answer comes from the writeback buffer, the WriteBack turns stale and only the merged line is written
   * - dr2_dmaread, dr2_dmaread_moesi_dct
     - a DMA read crossing a pending WriteBack: SnpData, the dirty data returned on R and written to memory by the read
   * - dma_read_rows_*
     - DMA reads of a miss, a Shared line, lines held E and M and an Owned line: snoops, memory reads and writes as the table gives them, holders keep their states, and the data is the latest store
   * - dma_write_rows_*
     - full-line writes to a Shared line, an M line and a miss, partial writes to a Shared line and a miss: SnpInvalidate or SnpUnique to every holder, the memory contents, and a later ReadUnique that sees the DMA line
   * - dma_bursts
     - 160 random legal bursts of every size, length, INCR and WRAP, offset and strobe pattern, one at a time with BREADY and RREADY backpressure, each checked against the line value the test keeps
   * - dma_illegal
     - every illegal burst kind as a read and a write (a line crossing, FIXED, the reserved type, a size above 32 bytes, a WRAP of illegal length, unaligned or larger than a line), each between legal bursts of its ID: SLVERR on every R beat and on B, issue order per ID, no snoop, memory access only for the legal bursts, and an empty error log
   * - dma_poison
     - a line with a poisoned word: SLVERR with data on the beat that covers it, OKAY on the other beat, a narrow read, then a write of all eight bytes of the word that clears the poison, and a write of four bytes of another poisoned word that keeps it (the memory model takes a word's poison from WUSER only when all eight bytes are strobed)
   * - dma_write_error
     - a DMA write whose memory write gets SLVERR: B SLVERR, ERR_AXI_WR in the log, and the next write of the line answered OKAY
   * - hr2_dma_same_id
     - two writes of one ID back to back on different banks, the first to a line whose owner answers 400 cycles late: B in issue order, and an agent that reads the second line after its memory write sees it only after the first write reached memory. Then two reads of one ID with the first held by a late SnpData answer: R in issue order
   * - pr2_dma_same_id_held, pr2_dma_same_id_held_layout
     - at full size and at the layout size, two chains of 36 DMA writes with one AXI ID: six partial writes to a line on which an agent's ReadUnique waits for the owner's late snoop answer, then 30 writes to new lines, more than the 32-burst quota. Other agents hold every general tracker but none (first chain) or two (second chain) when the chain is issued, and free them one every 16 cycles once the chain has waited 1,000 cycles, while the line stays held. No B may come while the line is held, and once the pool is free STATUS must show the ReadUnique and as many writes as the quota and the general trackers allow. Readers of four of the new lines, sent while the line is held, must see the DMA data and fill only after the first write reached memory. Memory must hold the held line after each of its writes in issue order, every line must end with its write, and there must be one memory write per DMA write. The cycle watchdog ends a run that deadlocks
   * - cex2_dma_same_id_evict
     - the second counterexample of the candidate stage in the pipeline model. Agent 1 evicts line 2 of a set while a DMA master issues a full-line write W1 and then a partial write W2 with one AXI ID to line 0 of that set, and agent 3 reads line 0 2 or 8 cycles after W2's address handshake. The Evict's REQ flit is swept from 10 cycles before to 10 cycles after W1's address handshake, and offsets -4 to 4 must be reached. In every case B must come in issue order, memory must hold W1 before it holds W2 over W1 and end with W2 over W1, the read must return the line as it was before W1, after W1 or after W2, and both writes, the read and the Evict must complete within 3,000 cycles, or the case fails before the cycle watchdog would
   * - dr4_dma_cycle, dr4_dma_cycle_2
     - a read of a new line in a full set, sent 0, 6 and 20 cycles ahead of a same-ID chain of 17 DMA writes to that line and then to every resident line of the set. Every chain completes in issue order and the read is filled. The cover point of a DMA write on an evicting entry stays at zero in these runs, so they do not show that a back-invalidation ever waited behind a chain write on its victim line. The random DMA tests hit that point
   * - sr1_dma_backinval
     - the same with the four reserved trackers held by back-invalidations whose victims' holders keep their snoops for 1,500 cycles after each chain starts
   * - dma_quota
     - 40 DMA reads whose owners keep their snoops: 32 are accepted and STATUS shows 32 trackers. Agents then hold the other 92 general trackers and a fresh request gets Retry. When the first owner answers, the retried request and the waiting DMA reads both get trackers, and all complete
   * - dma_reset
     - reset in the middle of random agent and DMA traffic, then an AW and an AR offered in the first cycle a master may drive them: no ready before the filter sweep ends, and both complete
   * - dma_throughput
     - DMA reads, then full-line writes, of distinct lines from 32 IDs with one burst outstanding per ID and the 120-cycle memory. The figures are printed, with no target
   * - random_dma_*
     - the random test with two to four DMA masters on the agents' address pool (``+dma=1``), in MESI and MOESI with direct transfer on and off, with reset in mid-traffic, with the tracker pool short, and on the 4,096-set filter
   * - dma_unknown_*
     - DMA reads, full-line writes and partial writes to lines with an uncorrectable state word, held M, held E by an agent that answers with data, held S by two agents and, in MOESI, Owned with a sharer, then to misses and to lost M lines in a set with a quarantined way: SnpUnique (SnpInvalidate for a full-line write) to each of the 32 agents, every copy invalidated, the memory reads and writes of the unknown-presence rows, the DMA data or the memory contents, and a later ReadShared that sees the line
   * - dma_merge_stress_*
     - six rounds of 32 DMA partial writes issued at once from four masters and 32 IDs to lines held M (in MOESI every second line Owned with a sharer), with the owners holding their snoops until no new snoop has come for 300 cycles and then answering together, repeated until every snoop is answered (the largest batch is printed): each line in memory is the DMA bytes over the dirty line, every B is OKAY, and a later reader sees the merged line
   * - dma_merge_poison
     - four rounds of eight lines held M, each given two to four partial writes of different IDs at once while its owner holds the snoop until every write has been taken. Seven owners of each round answer with random poison on their snoop data. The reference model checks each merged write's WUSER, and the test checks that memory holds on each line the poison of the snoop data less the words that some write of the line wrote whole, whatever order the writes were served in, with every B OKAY, the owner in I and memory holding the latest value
   * - dma_stream_stress_*
     - 20,000 cycles in which two masters keep up to two line reads in flight on each of 16 IDs (60% to new lines, 20% to lines held M or E by agents that store to them now and then, 20% to the lines of the random agents), six agents in turn take a new line in M and get two to four partial writes of random IDs on it, half of them with poisoned snoop data, and 16 agents run random reads, stores, WriteBacks and Atomics. RREADY is low in 30% to 70% of the cycles, the memory's AR, AW and W ready and its R valid are offered in 40% to 80% of the cycles, and B comes up to 30 cycles late. Every merge line is checked as in dma_merge_poison and then read back on one of the read IDs, so that its reader checks the same-ID order of the writes. The DMA master and the reference model check every R beat and the same-ID order of the reads, every read must end with two beats and SLVERR exactly on a beat that covers a poisoned word, and the R handshakes at the port must number two per read. The read rate is printed with no target, because the interface specification gives the I/O port none. Runs in MESI, in MOESI with direct transfer, and in MOESI on the 16-set filter
   * - random_dma_state_errors_*
     - random agent and DMA traffic on a 16-set filter, paused every 500 to 2,500 cycles to break the state words of one to four resident lines, which are then served under unknown presence. Traffic is paused for the injection, because a word broken under an active transaction is overwritten by its entry write. The first request on each broken line is an Upgrade from one of its sharers or a legal Atomic from a random agent, sent while the traffic is still paused, because random traffic seldom puts either kind first
   * - register_map
     - every register of the map: reset value, read-only writes with PSLVERR and no change, write-only reads as zero, read-write read-back, unmapped and misaligned offsets, the error log with its first-event capture, overflow, W1C clear, per-code counters, ERR_CLEAR, IRQ_STATUS.err and the interrupt enable
   * - filter_window_*
     - the filter read window under traffic on other lines, compared with the line address, the holders in the reference model and the stored check bits, and a state word with one flipped bit shown as stored with state_ce
   * - removal_modified_*
     - an agent removed while it holds M, E, S and O lines, is a sharer under another owner and has a read pending behind a late owner: CompErr for a new ReadUnique, Upgrade and Atomic, its Evict and WriteBack served, out only when it holds nothing, dirty data in memory, agent_out interrupt, a REQ flit while out dropped and logged as ERR_AGENT_OFF, two credits when enabled again. Other agents complete requests throughout, and their count is printed
   * - dr5_removal_retry
     - an agent removed with three retried requests queued: their grants still come and the resends get CompErr
   * - dr6_ue_removal
     - an agent removed while one of its M lines has an uncorrectable state word and another a corrected one. The agent may leave only when it holds nothing, through the walk or through the AGENT_FLUSH_DONE handshake
   * - sr5_removal_quarantine
     - an agent removed while one of its M lines is in a quarantined way: AGENT_FLUSH_WAIT with its interrupt, the other lines walked, the agent still snooped under unknown presence, out only after its own WriteBack and AGENT_FLUSH_DONE, the line in memory
   * - removal_several
     - three agents removed at once under traffic, one of them enabled again during its removal, which takes effect when it is out
   * - sr2_tag_error_stale_*
     - a full set with two quarantined ways: a ReadUnique meeting the owner's WriteBack and a ReadUnique meeting a sharer's Upgrade. No GoWrite, the snooped WriteBack is cancelled and the Upgrade is served with CompData
   * - unknown_presence_*
     - every request type under unknown presence after tag errors (ReadShared, ReadUnique, Upgrade, WriteBack, Evict, a reader of a dirty lost line, Atomic) and after state-word errors (ReadShared of a dirty line, Upgrade), and a resident line of a quarantined set served from its entry
   * - quarantine_reset
     - a quarantined way logged again at a later lookup and kept, then cleared by reset with no snoop and no error afterwards
   * - flush_*
     - a filter flush under traffic of half the agents in both modes: every entry valid at the start back-invalidated, dirty data in memory, flush_done interrupt, the flush within 16 x FILTER_SETS + 10,000 cycles, and the other agents' request rate before and during the flush printed
   * - scrub
     - one flipped bit in eight rows, four in tag and four in state words: eight ERR_FLT_CE after a scrub round, the rows rewritten as they were, none in the next round, then a tag error quarantined by the scrub and logged again at later rounds
   * - removal_reset, flush_reset
     - reset in the middle of a removal or a flush under traffic, an APB read and a request in the first cycles after reset, the removal and flush state cleared
   * - removal_late_evict
     - an agent that evicts its lines only once its removal walk has started, while every general tracker is held: the Evict gets Retry at its ingress head, the walk ends with its pair queued, and the trackers are then released and four other agents read. The agent must stay in removal until the Evict is served and no Evict may be dropped, and the reads must complete. Without both parts of the removal fix the agent goes out, its resends are dropped with their promises and grant records held, every later fresh request needs Retry, and the closing flush stops at a record, which the cycle watchdog reports
   * - removal_evict_held
     - 16 agents and 32 trackers. Agent 1 holds a line L in E and is removed, and the walk's SnpUnique for L is held 70 cycles at the agent. Memory holds AW and W, a DMA full-line write to L (AWID 2) is accepted behind the back-invalidation, and agent 1 then evicts L, which returns its request credit and waits behind the write. The walk ends when agent 1 answers I. AGENT_OUT and AGENT_REMOVING are read every few cycles from then on, and memory is released 400 cycles later. The agent must not be out while memory is held, the Evict's Comp must leave before the read that shows AGENT_OUT, and the model and the monitor check the open requests and messages of an agent that is out. On the RTL in which out waited only for owed snoops and ingress, a run of this row alone read AGENT_OUT set for agent 1 before memory was released, with the Evict still open, and the Comp left 28 cycles after that read
   * - cex3_removal_grant
     - a grant outstanding when its agent is removed. Every general tracker but one is held, the last is promised to a CreditGrant of agent V, and V's AGENT_EN bit is then cleared, first with the grant kept at the agent and then with the resend held 1,500 cycles in the mesh. While the grant awaits its resend, AGENT_OUT must not show V, because it has not drained, AGENT_REMOVING must show it, and a fresh request of another agent must not be served. The resend must get CompErr. Its promised tracker then goes back to the pool, so the other agent's request, retried meanwhile, must be granted and served with the other trackers still held, and a later fresh request of a third agent must be admitted without Retry. V must then go out, and it is enabled again
   * - random_removal_*
     - random traffic on a 16-set filter with one to three random agents removed and enabled again each round and a flipped check bit in a random row, closed by two scrub rounds. The agents follow the removal rules: their new reads, Upgrades and Atomics stop before AGENT_EN is cleared (requests still waiting for a credit are given up), evictions, loads and stores go on for 50 to 600 cycles, snoops and retried requests are answered and completed, and the request state is reset when the agent is out. An eviction that reaches the port after the agent is out must be dropped, and a WriteBack dropped that way must have handed its data to a snoop
   * - random_removal_ue_*
     - the same with an uncorrectable tag or state word poked each round into the way of a random resident line while the slice is idle (at most four tag words), followed by an Upgrade from a sharer or a legal Atomic as the first request on that line. Tag words are broken only outside the three sets of the line groups, which the traffic fills, because the home model counts only the ways it knows and cannot tell whether a full quarantined set still has a free way for Unique(Q). The flipped check bit of a round is drawn again when it falls in a word that holds an injected uncorrectable error, and a word that still holds a flipped check bit is not broken, because three flipped bits in one word can decode as a correctable error that the home model does not predict (a quarantined way would then be taken back into use). Removals that end in AGENT_FLUSH_WAIT get the software flush and AGENT_FLUSH_DONE. The invariants are checked as in every test: single writer, inclusion with quarantined sets and bad state words counted as held by every agent, and every tracker, buffer line and credit returned
   * - reenable_credits
     - an idle agent removed and enabled again five times while agents 16 to 31 keep the credit port busy: the cycles from the access cycle A of the AGENT_EN write to its two request credits are printed and checked against the bound of the register description: the first in A+4 to A+4+(NUM_AGENTS-1), the second at most NUM_AGENTS cycles after the first
   * - walker_full_set_*
     - an agent removed while it holds a line in all 16 ways of one set (M, E, S beside two sharers, and O with a sharer in MOESI or S beside the former owner in MESI) and an M line elsewhere: exactly one SnpUnique from a reserved tracker for each line it holds and no snoop to any other agent, AGENT_OUT never read together with AGENT_REMOVING or AGENT_FLUSH_WAIT, the other holders left in the stored entries as the reference model holds them, dirty data in memory, the agent_out interrupt, and eight new lines of the set placed in the freed ways without a back-invalidation
   * - walker_removal_flush
     - a flush started while a removal walk waits for the removed agent's held answer, then a removal started while a flush waits for another agent's held answer. FLUSH_CTRL written 0 and then 1 during the flush keeps reading 1. The two walks together send exactly one SnpUnique to every holder of every line, the flush ends within 16 x FILTER_SETS + 10,000 cycles, no entry is left, dirty data is in memory, and flush_done and agent_out are set
   * - walker_two_removals
     - two agents removed by back-to-back AGENT_EN writes (access cycles 3 cycles apart) while they hold lines alone, together, beside a third agent, and owned by one of them or by the third agent: each gets one SnpUnique for each line it holds, the third agent is never snooped and keeps its copies (its Owned line stays Owned), and both come back with two credits
   * - walker_scrub_removal
     - scrub at SCRUB_INTERVAL 5 (``+scrub_interval`` changes it) while a removal walk waits 1,500 cycles for the removed agent's held answer: the walk's first snoop within 4,000 cycles, scrub rounds going on meanwhile, five rows with a flipped check bit (four of another agent's lines, one of the removed agent's) each counted once as ERR_FLT_CE and rewritten, the log naming a walker pass and one of the flipped lines, and the walk's snoops and entries as in walker_full_set
   * - walker_scrub_interval
     - scrub on an idle slice: a round over two rows with a flipped check bit counts two ERR_FLT_CE and logs one of their lines, rounds at SCRUB_INTERVAL 1, 7 and 50 each take at least 16 intervals and at most 16 x (interval + 17) + 64 cycles, and with SCRUB_CTRL clear no round is counted and a new flip stays uncorrected until scrub is switched on again
   * - walker_window_walk
     - window reads of lines that the removed agent shares with another agent, one in every set, from the AGENT_EN write on while the walk waits for the removed agent's answers: each shows the line's tag and either the entry before the walk (marked evicting or not) or the entry after it, and both kinds are seen. A FLT_WIN_SEL write reads busy and not valid right after, a second write during that read replaces the selection and the window shows the later way as stored. After the walk the window of every line equals the stored way and its presence the holders in the reference model
   * - walker_window_errors
     - window reads of an idle way with a flipped tag bit, with an uncorrectable state word and with an uncorrectable tag word: the error bits of FLT_WIN_STATUS, the words as stored before the read, and the event logged by the window's pass as a walker pass (agent and tracker 0), with the way's line for the first two and the line with tag zero in the set for the tag word. MAINT_STATUS shows the quarantine, and the lines are served afterwards
   * - walker_reenable
     - the AGENT_EN bit set again while the agent drains (its ReadShared waits for a late owner): AGENT_EN reads 1, AGENT_REMOVING stays set and AGENT_OUT clear, the request completes, the agent is walked and comes back holding nothing, with exactly two credits, none of them before it left removal. Then a second removal to AGENT_OUT, after which AGENT_OUT reads 0 in the first read after the enabling write
   * - walker_flush_wait
     - a removal with a quarantined way: AGENT_FLUSH_DONE written a few cycles after the removal starts, and AGENT_FLUSH_DONE of an enabled agent, change nothing. AGENT_FLUSH_WAIT and its interrupt come with MAINT_STATUS showing only the quarantine. After the software flush a miss in the quarantined set is sent with the SNP link credits held, so that its snoop to the agent is owed when AGENT_FLUSH_DONE is written: the agent is not out for 300 cycles, and it is out only after that snoop has left
   * - walker_apb_reset
     - APB transfers whose setup cycle is cycle 0 after reset: a read of each walker register returns its reset value without PSLVERR, a flush written then runs after the sweep and sets flush_done, scrub enabled with SCRUB_INTERVAL 0 completes rounds, a window read asked then shows a swept way as all zero, and an agent removed then gets its two credits of the post-sweep return, goes out holding none and comes back with two
   * - walker_share
     - 256 sets with every agent streaming ReadShared misses: a scrub round at SCRUB_INTERVAL 1 within 17 x FILTER_SETS + 200 cycles (one pass in sixteen and the counted cycle), and the removal walk of an idle agent that holds a few lines within 16 x FILTER_SETS + 200 cycles, with the idle round time and both figures printed
   * - walker_scrub_top
     - in the long list: scrub at SCRUB_INTERVAL 1 on an idle slice until MAINT_STATUS.scrub_rounds reaches 0xFFFF, 6.3 million cycles at 16 sets. The count never falls and rises by one at a time in close reads over the first 8 rounds and the last 512, and no faster than one round in FILTER_SETS cycles in between. It reaches 0xFFFF within 10% of 65,535 times the round time of the first rounds. Then a check bit flipped in one row is corrected, so rounds go on, while every read for four round limits (FILTER_SETS x 18 + 64 cycles each) shows 0xFFFF, and it still reads 0xFFFF with scrub switched off. The run took 2,794 s of wall time on the shared host
   * - walker_scrub_retime
     - SCRUB_INTERVAL written while an interval is counted, with one row of every set holding a flipped check bit, so that every scrub pass counts one ERR_FLT_CE. 2,000 cut to 1 halfway through an interval: every row corrected within the rest of the old interval and 16 passes at the new one. 1 made 2,000: no pass from 100 cycles after the write until one new interval has passed, then one pass an interval. 2,000 made 1,500 halfway: the next pass between 468 and 1,564 cycles after the write. It came 498 cycles after the write, as the register description's rule for a new value gives (the count in progress runs on to the new value). The bounds were written before that rule was stated, so they also hold where the old interval ends first or the count restarts
   * - walker_flush_in_wait
     - an agent removed while a way is quarantined waits in AGENT_FLUSH_WAIT, and a flush starts. Every holder of every other line gets exactly one SnpUnique from a reserved tracker and the waiting agent none, the flush ends within 16 x FILTER_SETS + 10,000 cycles with flush_done, no entry is left and dirty data is in memory, and the agent keeps waiting (AGENT_FLUSH_WAIT, AGENT_REMOVING, IRQ_STATUS.flush_wait, MAINT_STATUS showing only the quarantine) until its own WriteBack and AGENT_FLUSH_DONE. Then the same with AGENT_FLUSH_DONE written while the flush waits for a held answer: the agent is out while FLUSH_CTRL still reads 1, and the flush ends as before
   * - walker_scrub_first_pass
     - the first scrub pass after SCRUB_CTRL.enable is set, with a flipped check bit in one row of every set so that every pass counts one ERR_FLT_CE. For access cycle A of the enabling write and interval N, no read of ERR_CNT_FLT_CE with its setup cycle at or before A+N+1 shows the pass, the first read from A+N+23 on does, and no read up to A+2N+1 shows a second pass. This runs at N 100 from reset, 1, 0 (acting as 1) and 2,000, and with the enable cleared halfway through a 300-cycle interval and set again, where the count starts from the second write. Last, the enable is set at interval 1, cleared and set again at interval 200 while back-to-back FLT_WIN_SEL writes keep window passes ahead of scrub: from six cycles after the clearing write the count holds until the request at 201 cycles after the second enabling write, and the pass then comes as above. On a copy with the earlier walker, in which a waiting request outlived the clearing write, this last case failed: no pass was counted 24 cycles after the request
   * - walker_removal_busy_flush_wait
     - MAINT_STATUS through a removal that ends in AGENT_FLUSH_WAIT and a flush while the agent waits. While the walk is held on the removed agent's answer it reads 0x6 (removal_busy and the quarantine). removal_busy must be read 1 during the walk, and it and AGENT_FLUSH_WAIT change in one cycle, judged from the setup cycles of alternating reads. During a flush held on another agent's answer it reads 0x5 while the agent waits, while a second agent, removed during the flush, has drained and waits for its round, and after the first agent's software flush and AGENT_FLUSH_DONE have made it out. The first agent's WriteBack of its quarantined line snoops every agent under unknown presence and waits for the held answer, so AGENT_OUT must stay clear and AGENT_REMOVING must show both agents for 400 cycles after AGENT_FLUSH_DONE. The holder then answers that snoop alone, and the agent must go out within 2,000 cycles, after the WriteBack's Comp, while the flush is still held. After the flush the second agent's own round shows removal_busy in the same way, every holder of the flushed lines gets exactly one SnpUnique, and dirty data is in memory
   * - walker_mix_flush_removal_dma
     - a flush and a removal while agents 16 to 23 make random requests and three DMA masters read and write on the six sets that hold the removed agent's lines. First the flush waits on another agent's held answer when the agent is removed: the agent drains during the flush round, so MAINT_STATUS reads 0x1 and AGENT_OUT stays clear until the flush has ended and the agent's own round has run. Then the agent holds its answers and the flush is written during its round, and MAINT_STATUS reads 0x3. Each back-invalidation snoop is a SnpUnique, no agent gets two for one line, and the removed agent gets them only for lines it held. The flush ends within 16 x FILTER_SETS + 10,000 cycles, no copy or entry of the walked lines is left and memory holds their last value, flush_done and agent_out are set, and every DMA burst completes with the data of the reference model
   * - walker_mix_scrub_flush
     - SCRUB_CTRL and FLUSH_CTRL written in consecutive transfers, scrub first and then flush first, while two agents hold the answers that every back-invalidation of the flush waits for and DMA reads of their lines queue behind them. Six rows carry a flipped check bit. While the flush is held 1,500 cycles, FLUSH_CTRL reads 1, MAINT_STATUS 0x1, and scrub makes no more than one pass an interval. After the answers the flush ends, two more scrub rounds run, every holder gets exactly one SnpUnique, no entry is left, and ERR_CNT_FLT_CE and ERR_COUNT equal the six flipped rows
   * - walker_mix_flush_done_round
     - an agent waits in AGENT_FLUSH_WAIT behind a quarantined way and has written back its cache, while a second agent's removal round is held on its answers with eight of its lines that no DMA burst touches still to walk. DMA reads and writes run on the second agent's other lines and, under unknown presence, on lines of the quarantined set. AGENT_FLUSH_DONE of the first agent, written then, must make it out within 2,000 cycles with MAINT_STATUS at 0x6, AGENT_REMOVING naming only the second agent and at most four back-invalidation snoops sent to it. No snoop may reach the first agent once it is out. The second agent then ends in AGENT_FLUSH_WAIT, every one of the eight lines got one SnpUnique, and it goes out after its own AGENT_FLUSH_DONE
   * - random_walk_mix_*
     - random traffic of every agent and three DMA masters on three crowded sets and spread lines, with rounds that remove one or two agents, start a flush before or after the AGENT_EN write half of the time, hold another agent's answers for up to 600 cycles, and switch scrub on or off at intervals of 1 to 40. The agents must go out with agent_out set and removal_busy clear, each flush must end within 16 x FILTER_SETS + 10,000 cycles with flush_done, and the models check every transaction. random_walk_mix_layout_3 runs it in the layout configuration
   * - random_removal_prompt_out_*
     - random traffic of every agent and three DMA masters on three crowded sets and spread lines, with memory latency drawn each round and AWREADY or WREADY held for 200 to 1,500 cycles in half the rounds. Each round removes one to three agents. Half of them go on evicting at random for 50 to 600 cycles after the AGENT_EN write, and the others keep their lines and evict all of them at once when MAINT_STATUS first shows their walk (or 200 to 1,500 cycles after the write if the walk has not started). A quarter hold their own snoop answers for 100 to 800 cycles, another agent holds its answers in half the rounds, and the first round and a third of the others start a flush (the first round only at 4,096 sets). AGENT_OUT is read back to back, and the first read that shows an agent hands it to the port monitor and the home model. From the access cycle of that read to the AGENT_EN write that sets the bit again, the test itself watches the ports, and any snoop, RSP-out or DAT-out flit or request credit to the agent fails the test, naming the request that the flit answers. The agent's request state is then reset and it comes back with two credits. Each run needs a flush and a burst of late evictions, and the ``_retry`` runs (short tracker pool, CompAcks 20 to 150 cycles late) need an Evict resend. ``_small`` runs at 16 sets with 16 agents and 32 trackers, ``_retry`` at 16 sets and ``_big`` at 4,096 sets. On the RTL whose out rule did not wait for the agent's served requests, the four 16-set runs failed with a Comp to an Evict or an Evict resend after the read that showed its agent out (in random_removal_prompt_out_retry_4 the Comp of an Evict sent at cycle 14,179 left at cycle 14,789, 124 cycles after AGENT_OUT showed agent 19), and the 4,096-set run passed. With the wait for the served requests, the five runs passed, and so did seeds 860 to 879 at 16 agents and 880 to 889 with the short pool, except seed 871 at 16 agents (``+moesi=1 +dct=1 +policy=3``, now random_removal_prompt_out_small_6). There the home model reported agent 4 shown out while it held line 0xb07 in M, because a DMA write's SnpInvalidate to it was still unanswered. Out now also waits for every answer that the snoop unit expects, and all six runs pass.
   * - random_mode_change_*
     - random traffic on a 16-set filter with MODE written every 200 to 800 cycles (MESI or MOESI, direct transfer, victim policy). Link credits return at once, because the home model accepts the modes before a write only for transactions that start within 64 cycles of it
   * - buffer_correctable
     - one flipped data bit in each of four buffered words of the last two of four WriteBacks whose WriteData waits while memory holds AW and W not ready: memory gets the corrected lines, ERR_CNT_BUF_CE counts four and the log names the tracker with a zero line. The W path reads the head write ahead of the handshake, so words of the head write are not broken
   * - buffer_ue_memory, buffer_ue_compdata, buffer_ue_dma
     - two flipped check bits in one buffered word, so that the data stays the stored value and the reference model checks it as usual. The word waits behind other transactions: the fourth of four held WriteBacks (poison on WUSER, memory holds it, a later fill carries it, and a full WriteBack clears it), a read miss whose CompData waits behind four others for DAT link credits (poison on that word of the CompData), and the fifth of five DMA reads held by RREADY (SLVERR on the beat that covers the word only). Each counts one ERR_BUF_UE and logs code 5 with the tracker and a zero line
   * - victim_state_error, victim_tag_error
     - a full set where a read takes as its victim the way of a line whose ReadUnique waits for a held snoop answer, and the state word (tag word) of that way is broken meanwhile. The back-invalidation snoops U (is dropped, and the line is found again by unknown presence), the dirty data reaches memory and the error is counted. The victim choice is the policy's, so the test steers it in up to four attempts and fails when it cannot
   * - layout_*, random_layout_*
     - the layout configuration (256 sets, 8 agents, 32 trackers, ``+agents=8 +trackers=32``): the directed rows of ReadShared, ReadUnique, Upgrade, WriteBack, Evict, snoops with and without direct transfer, a WriteBack crossing, the DMA read and write rows and a partial write over dirty data, and random traffic with and without DMA masters. The tests that name more agents than the configuration has stay at full size
   * - layout_reduced_config
     - AGENT_EN holds one bit per configured agent and ignores writes above them, a REQ flit from the first agent number past the configuration is dropped and logged as ERR_NO_CREDIT with that agent and its line, and every agent is served
   * - layout_reduced_trackers
     - memory 3,000 cycles late, and DMA reads up to the 32-burst quota, then agent read misses, holding every general tracker: STATUS shows exactly NUM_TRACKERS-4, a fresh high-class request gets Retry no earlier than 64 cycles after its REQ flit, and everything completes with the data checked. When the agents cannot hold the rest of the pool, the request must be admitted without Retry
   * - layout_reduced_victim
     - a read miss in a full set spread over the configured agents: one SnpUnique, from one of the last four trackers, and the new line filled
   * - layout_reduced_dma
     - the DMA rows with agents 0 to 3 only (a read of a miss and of an M line, a full-line write to a Shared line, a partial write over an M line), for configurations of four agents
   * - error_request_codes, error_malformed_inputs, error_unexpected, error_stray_comp_ack, error_axi_decerr, error_filter_codes
     - each error code alone, with ERR_STATUS, ERR_INFO0, the line, ERR_COUNT, the code's counter, IRQ_STATUS.err and ``irq`` checked and then cleared. Requests: a fresh REQ flit while both of the agent's credits wait at the ingress head (NO_CREDIT), and REQ opcodes 6 and 7 with the credit returned and no answer (BAD_OPCODE). Malformed inputs: RSP in opcode 3, DAT in opcode 3 and CompData on DAT in (BAD_OPCODE, code and agent only, because the specification names no tracker or line for them). Unexpected messages: SnpResp and CompAck to idle trackers, WriteData and SnpRespData (two flits each) to idle trackers, and a SnpResp from an agent that was not snooped while the owner holds its answer, which must not serve the requester. A CompAck from another agent while the requester holds its own, after which a later ReadUnique must still wait. DECERR on a memory read (words 0 to 3 of the fill poisoned) and on a memory write (AXI_RD, AXI_WR with the AXI ID). A corrected state word, an uncorrectable state word and an uncorrectable tag word met by a request, each logged with the requester, the tracker of its pass and the line. BUF_CE, BUF_UE, AXI_WR with SLVERR and AGENT_OFF are covered by buffer_*, axi_error, dma_write_error and removal_modified
   * - stray_writedata_compdata, stray_snpdata_compdata
     - the mesh returns no DAT-out link credit from reset on, and agents 5 to 12 send ReadShared misses to eight lines, one every two cycles. Once both R beats of the last read are in, agent 3 sends two flits of random data to that read's tracker, a WriteData with txn 77 or a SnpRespData in state I with dirty set. ERR_CNT_UNEXPECTED must count one event, logged with agent 3, that tracker and a zero line, and no CompData may leave meanwhile. When the credits return, every read must be filled in E with the line's memory value, which the agents and the reference model check
   * - stray_writedata_writeback
     - memory holds AWREADY and WREADY low while agents 6 to 10 write back Modified lines. Agent 5 then writes back its Modified line L, and once its GoWrite and both WriteData flits have passed the ports, agent 3 sends two WriteData flits of random data to L's tracker. One ERR_UNEXPECTED event is logged with agent 3 and that tracker. When memory takes AW and W, every line must hold its writer's data (the reference model checks each memory write), and a later read of L must return agent 5's data
   * - error_count_rsp_dat_burst
     - agent 4 sends 14 SnpResp to idle trackers 7 to 10 in consecutive cycles, and from the fourth of these cycles agent 5 sends four SnpRespData to idle trackers 12 to 15, with idx 0 of 12, idx 0 of 13, idx 1 of 12 and idx 1 of 13, then 14 and 15 in the same way. A port probe checks that the flits took those cycles. The SnpResp alone must count 14 and the SnpRespData alone four, one a message. Both together must count the sum in ERR_COUNT and ERR_CNT_UNEXPECTED, with the first SnpResp logged and overflow set
   * - stray_writedata_atomic, stray_snpdata_dma_merge, stray_writedata_own
     - a DAT-in message that no tracker waits for from its agent, sent to a live tracker once the event it waits on has shown at the ports. A WriteData flit of another agent (txn 77, in the target's half) after the GoWrite of an Atomic ADD whose requester gets that GoWrite 300 cycles late, a dirty SnpRespData of an agent that was not snooped after the SnpUnique of an 8-byte DMA partial write whose Modified owner holds its answer, a WriteData of the requester itself while its ReadShared waits only for the held CompAck, and a second WriteData of a WriteBack whose first was taken while memory holds AW and W. Each must be logged as ERR_UNEXPECTED with its agent, the tracker and a zero line, and change nothing else. The Atomic computes on its own operand and returns the old value to its requester only, the merged line is the DMA bytes over the owner's data, the reader gets E without a memory write, and the WriteBack writes its own data. The reference model checks the old value and every memory write
   * - stray_writedata_lone_idx0, stray_writedata_atomic_pair, stray_snpdata_lone_idx0
     - stray messages whose flits alone do not show where they end, each sent by agent 3 once the event it waits on has shown at the ports. A one-flit WriteData (idx 0) to the tracker of agent 5's WriteBack after both of its flits are in, while memory holds AW and W behind the WriteBacks of agents 6 to 10, and after the slice is idle a second one to a tracker picked at random while STATUS shows none allocated. A two-flit WriteData (idx 0, then idx 1) after the GoWrite of an Atomic ADD whose requester gets that GoWrite 300 cycles late. A lone SnpRespData flit (idx 0, state I, dirty) after the SnpShared of a MESI ReadShared whose Modified owner holds its answer. Each message must count one ERR_UNEXPECTED, logged with agent 3, the tracker and a zero line, and change nothing else. The WriteBack writes its own data, a later WriteBack of agent 3 reaches memory, the Atomic returns the old value to its requester only and memory holds the model's result, and the reader gets S with the owner's data, which also reaches memory.
   * - stray_writedata_reuse, stray_writedata_reuse_atomic
     - agent 3 sends idx 0 of a two-flit WriteData to the tracker T of a ReadShared whose requester holds its CompAck, or of an Atomic whose GoWrite reaches its requester 300 cycles late. T is then released (the CompAck, or the Atomic's old value and the B of its memory write), and WriteBacks of Modified lines whose GoWrite reaches their agents 800 cycles late are started one at a time until one gets T. Held ReadShared misses follow if none does. Only then does idx 1 reach T, while the new WriteBack waits for its own WriteData, and a port probe checks that order. The message must count one ERR_UNEXPECTED event, logged with agent 3, T and a zero line, and both transactions must complete as if it had not been sent. In both tests the first WriteBack took T
   * - stray_writedata_burst
     - four rounds, each with four WriteBacks and four Atomics whose GoWrites reach their agents 300 cycles late. Meanwhile agents 3 and 4 send eight two-flit WriteData messages, one flit a cycle, interleaved in pairs (idx 0 of A, idx 0 of B, idx 1 of A, idx 1 of B) or in fours, to free trackers in round 0, to the WriteBacks' trackers in round 1, to the Atomics' trackers in round 2 and to a mix in round 3. A port probe checks the order and cycles of the flits. Each round must count eight ERR_UNEXPECTED events, and every WriteBack and Atomic must complete with the reference model's values
   * - error_malformed_stream, buffer_errors_no_stream, error_count_saturation
     - the mesh returns no DAT-out link credit from reset on. Four read misses, then eight more by agents 4 to 11, wait with their lines in the data buffer, and the eight later lines get flipped bits: a data bit in one word of each flit, data bits in two words of one flit, two check bits in one word, and two check bits in one word with a data bit in the other flit, ten correctable and four uncorrectable words in all. Agent 3 then sends a malformed DAT-in flit every cycle (opcode 3 and CompData in turn, other fields random). The credits return 100 cycles later, and agents 24 to 31 then stream ReadShared misses and Evicts, which send nothing on DAT in. The stream runs alone until every broken read has filled and for at least 400 cycles, then for 1,000 cycles beside random traffic of agents 16 to 31. Every broken read must fill while the stream runs and within 16,000 cycles of its start, with poison on exactly its uncorrectable words and the memory value otherwise. ERR_CNT_BAD_OPCODE must equal the malformed flits that a port probe counts, ERR_CNT_BUF_CE and ERR_CNT_BUF_UE must count one event for each broken word, ERR_COUNT must be the sum (each counter held at 0xFFFF), the other counters must read zero, and the log must hold the first malformed flit with overflow set. DAT in has no ready, so the test checks that it is never held back by accounting for every flit: each malformed flit counts once, and the WriteData and snoop data of the random traffic reach the reference model's values. buffer_errors_no_stream (``+malformed=0``) runs the same without the malformed flits. error_count_saturation (``+plant=0 +stream_cycles=70000``) breaks no word and runs the stream alone for at least 70,000 cycles, so ERR_CNT_BAD_OPCODE and ERR_COUNT must read 0xFFFF at the end
   * - stray_writedata_split
     - agent 3 sends stray WriteData flits to idle trackers 20 to 23: idx 0 to 20 and to 21, idx 1 to 20, a lone idx 0 to 22, idx 1 to 21 and a lone idx 1 to 23, with gaps between some flits, and agent 4 then sends both flits to 22. ERR_COUNT and ERR_CNT_UNEXPECTED must count five, with agent 3 and tracker 20 logged. Agent 3 then sends an idx 0 flit to the tracker of an Atomic ADD whose GoWrite is held 300 cycles in the mesh, which must give one event. The Atomic completes and the slice goes idle, and agent 3's idx 1 flit to that tracker number must give none. A further lone idx 1 flit of agent 3 there must give one, and memory must hold the Atomic's result
   * - stray_snpdata_no_idx1
     - the setup of stray_snpdata_compdata, but agent 3 sends only idx 0 of a SnpRespData (state I, dirty) to the tracker of agent 12's read, taken from its ARID, and never sends idx 1. ERR_COUNT, ERR_CNT_UNEXPECTED and ERR_STATUS.valid are polled in turn from the cycle the flit crosses DAT in, and each must show the event within 20 cycles, judged at the cycle its APB read returns. The event is logged once, with agent 3, that tracker and a zero line, and no CompData leaves. When the credits return, every read is filled in E with the memory value. A second round from a new reset sends a lone idx 0 WriteData (txn 77) in the same place, with the same checks
   * - stray_snpdata_split
     - stray SnpRespData flits (state I, dirty), first to six idle trackers picked at random while STATUS shows none allocated, then all to the tracker of a MESI ReadShared whose Modified owner holds its answer. Each of six cases uses agents of its own: a whole message, a lone idx 0, a lone idx 1, and an idx 0 followed 200 cycles later by idx 1, each one event logged with its agent, the tracker and a zero line. Two agents A and B interleave whole messages one flit a cycle (idx 0 of A, idx 0 of B, idx 1 of A, idx 1 of B), and two more nest theirs with gaps (idx 0 of A, idx 0 of B three cycles later, idx 1 of B, idx 1 of A), and each pair must count two to four events with one of its agents logged. A port probe checks the order and cycles of the flits. The reader gets no CompData while the owner holds its answer. The owner then answers while agent 21 sends eight whole stray messages one flit a cycle, and the probe must see a stray flit between the two flits of the answer. No two stray messages interleave there, so the eight must count exactly eight events. The reader gets S with the owner's data, which also reaches memory in one write
   * - dma_axi_errors
     - DMA reads whose memory read gets SLVERR or DECERR on its first beat: SLVERR on the first R beat only, the data returned, ERR_AXI_RD with the AXI ID, and OKAY on a later read of the line. A DMA write whose memory write gets DECERR: B SLVERR and ERR_AXI_WR, and OKAY on the next write. The illegal bursts and poisoned words are covered by dma_illegal and dma_poison
   * - comp_err_removal
     - ReadShared of both classes from an agent in removal: CompErr with htrk, state and prio zero, no snoop and no memory read, both request credits back, no error logged, its Evict served, and a ReadShared served after it is enabled again. ReadUnique, Upgrade, Atomic and resends are covered by removal_modified and dr5_removal_retry, misaligned and unsupported atomics by atomic_bad
   * - reset_ports
     - reset in the middle of agent, DMA and memory traffic. While reset is asserted the mesh drives random REQ, RSP in and DAT in flits and pulses every link credit, and every valid and ready output, ``pready`` and ``irq`` must be low from the first reset edge. In cycle 0 a REQ flit and a SnpResp arrive, and a WriteData follows in the sweep: ERR_NO_CREDIT from ingress is logged ahead of ERR_UNEXPECTED, with overflow and counts of 1 and 2. STATUS reads init_done 0 without PSLVERR in the sweep, there is no APB wait state, DMA bursts offered from cycle 0 are taken after the sweep, the first request leaves at its first credit, and traffic then runs on two link credits a channel, so that a slice that counted the pulses of reset would send without a credit
   * - mode_change_directed
     - with agents 16 to 31 running random traffic: MOESI to MESI while a KeepDirty SnpShared waits (the owner ends in O and the reader in S), the Owned line then read in MESI (SnpShared without KeepDirty, dirty data to memory), direct transfer switched off while a SnpSharedFwd waits (the forwarded CompData is the reader's only data and the dirty data reaches memory), and a request sent right after a MODE write decided in the new modes
   * - backpressure_memory
     - AR, R, AW, W and B of the memory port held in turn for 600 cycles while four WriteBacks, four read misses and a read of a written line run: reads stop only for AR and R, WriteBacks reach memory except for AW and W, the read of a line waits while its write waits for B, and everything completes when the channel is released
   * - backpressure_dma
     - RREADY held low on a DMA read while a DMA write and agent reads complete, and BREADY held low on a DMA write while its data is in memory and a DMA read and agent reads complete
   * - backpressure_credits_*
     - two link credits a channel, then no returns on one channel for 600 cycles: at most two snoops and not every read of an owned line served while SNP is held, with a read miss served; an Evict still waiting for Comp while RSP is held, with a read miss served; at most one of two read misses filled while DAT is held, with a WriteBack served and in memory

Retry checks
============

The tests hold general trackers by having agents keep the CompAck of a ReadShared miss, since the line and its tracker are released only after the CompAck. STATUS.trk_busy is checked against the number of CompAcks held before each directed case starts.

The port monitor rebuilds the retry queue from the Retry and CreditGrant flits and checks:

* a Retry names an open request that the home has not yet answered, carries its class, htrk zero, comes at least 64 cycles after its REQ flit, and never answers a resend;
* a CreditGrant carries txn and htrk zero and goes to the pair at the head of the queue, which returns to the tail while retries remain;
* where the admission order checks are on, a Retry never goes to a pair that already has a retry queued and not yet granted;
* a resend uses a grant of its class and a retried txn, and takes no request credit;
* a fresh request is not admitted while a retry is queued or a grant awaits its resend;
* at the end no pair is queued, no grant is unused and every request credit is back, and the agents hold no unused grant.

Admission is not visible at the ports. The monitor takes the first CompData, Comp, GoWrite, forwarding snoop or memory read of a request as proof that it was admitted one cycle earlier at the latest, and it reports a fresh request only when every cycle from its REQ flit to that proof fell between a Retry flit and the matching resend. A request admitted just before a Retry, or in a short gap, is not reported. The monitor also assumes that Retry and CreditGrant flits leave in the order in which the home queues and grants them, and it reports a grant seen before its Retry at the ports. The port monitor counts the fairness figure as follows. An ownership transfer is the home's grant of E or M to an agent: the CompData or Comp(M) that it sends, or the SnpUniqueFwd with which it has the owner forward the line. A request is first accepted at its first REQ flit that the slice takes on a request credit, and a Retry does not restart it. Its figure is the number of transfers on its line from that REQ flit to its own grant, and the target is 31. A transfer granted before the REQ flit does not count, even when its CompAck comes later. The agents count the same grants where they arrive, so a grant still in the mesh at the REQ flit adds one to their figure. The bound holds only if a request that waits at its ingress head is not passed there, and the checks below test that order. The following cannot be checked from the ports and are left to the directed tests: the low-class headroom (retry_headroom), the promise of a tracker to a grant (dr7_grant_in_flight, retry_bad_resend, pr3_last_tracker_resend), the hold of a grant behind an earlier grant on its set while the pool frees (retry_grant_hold), and the turns of waiting DMA requests and grants for freed trackers (dma_quota).

The interface specification admits the fresh requests of one filter set in the order of their first acceptance, whatever their classes, and retries them in that order too. The monitor checks this order in the tests that switch it on: the admission tests, the four fairness tests, bandwidth_retry, retry_recovery, pr3_last_tracker_resend and the random_adm_stress tests. A fresh request leaves its ingress buffer by admission, seen at its first home message or memory read as above, or by Retry. For two fresh requests of different agents on one set, the older being the one first accepted, it reports:

* a Retry of the older request after the younger one got Retry, because Retry flits leave in the order in which they are decided;
* a Retry of the older request more than 16 cycles after the younger one showed admission. The port does not show when a Retry is decided, and the 16 cycles are an assumed limit on its way to the RSP port;
* on one line, the older request showing admission after the younger one, because requests on a line wait in the order in which they entered the pipeline;
* on one line, a resend showing admission after the resend of a later grant. The monitor gives each grant to the oldest retried request of its pair.

A younger request admitted while an older one on another line of its set waits is seen only when the older one is retried later, because a first home message can come long after admission. The directed tests therefore compare the port cycles themselves. The monitor keeps, for every fresh request, the cycles of its first REQ flit, its first sign of admission (of the request or its resend) and its first Retry, and a test reports a younger request that shows admission before the older one of its set left its buffer, with 4 cycles allowed for the way of the Retry. Any test switches it on with ``+admission_order``. The random tests in the list other than random_adm_stress_* do not, and two runs of the random test on the 4,096-set filter with the tracker pool short and the check on both passed, with 78 and 32 Retries.


Retry under streaming load
--------------------------

A head gets Retry only after it has counted 64 cycles of shortage. A low-class request is admitted while at least eight general trackers are free, so the low class can hold 117 of the 124 general trackers, its share. Under a steady stream of low-class ReadShared misses with at most four requests outstanding per agent, the 32 agents keep 128 requests against that share. The 11 requests beyond it wait at their heads, and with a tracker freed about every second cycle each waits about 22 cycles on average, far from 64. Retry at this load would break the head rule, so bandwidth_retry and sr3_retry_bandwidth print their Retry counts and do not require a Retry. That Retry works under load and then lets go is tested by retry_recovery.

A port watcher in ``lhn_probes.sv`` follows the requests of these tests. A request is in the slice from its REQ flit or resend until its Retry or its release, which is its CompAck for a read and its Comp for an Evict. The watcher also keeps each request's first REQ flit across retries, its memory read and its last CompData flit, and it fails on an opcode other than ReadShared and Evict, which it does not model.

retry_recovery holds the memory's AR channel, and in the next hold its R channel, for 600 cycles, with 1,000 cycles after each release, until Retry has reached 16 agents (at most eight holds). In a hold the pool stays full, so every waiting head counts each cycle. Only the requests beyond the share wait, and an agent with a retry queued is not retried again, so one hold retries at most 11 agents and the test needs more than one. It then measures the R-channel fill over 8,000 cycles from 1,000 cycles after the last release, and stops the stream.

The wait of a request runs from its first REQ flit to its last CompData flit. Its bound adds the steps that the interface specification leaves a request that meets a hold, with the figures of the test:

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Step
     - Cycles
   * - head wait before the hold ends: 64 counted cycles and up to 31 Retry flits ahead, one a cycle
     - 95
   * - the hold
     - 600
   * - the first trackers free after the release: memory latency to the first beat
     - 121
   * - grants to a retry queue of at most 32 pairs, one per freed tracker at two R beats a line, twice over for a second request of an agent whose pair was queued
     - 128
   * - a second request of an agent whose pair was queued: its own head wait
     - 95
   * - its own read: memory latency to the first beat
     - 121
   * - behind at most 63 other reads at the memory port, two beats each
     - 128
   * - mesh, pipeline and resend round trip
     - 32
   * - bound
     - 1,320

sr3_retry_bandwidth keeps its stimulus: every agent streams low-class ReadShared misses with eight lines in its cache, so each fill brings an Evict, and sends its CompAck 100 cycles after the data, with a 120-cycle memory. Its earlier 90% target came from an earlier request, not from the requirements. It has two checks over an 8,000-cycle window in which the test reads STATUS without pause. Both take their rules from the interface specification (Where requests meet, sections Same tracker pool and Retry and fairness) and their times from the ports.

* Share. At each STATUS read the watcher counts the requests that have been in the slice for at least 8 cycles, the snoop latency target from a REQ flit on an idle slice, which covers their turn in the pipeline. When they outnumber STATUS.trk_busy, a request waits. The read counts as held when trk_busy, the grants that await their resends and the trackers released too recently to be taken again make at least 117, the low-class share. A tracker released by a CompAck in cycle *a* can be allocated from cycle *a* + 4, one released by a Comp in cycle *c* from cycle *c* + 3 (interface specification, Same tracker pool), at most one a cycle, and a tracker that P1 allocates in cycle *u* shows in the trk_busy of a STATUS access from cycle *u* + 3. At least 99% of these reads must be held.
* Fill. The stream is bounded by three rates, and the fill must be within 2% of the lowest:

  .. list-table::
     :header-rows: 1
     :widths: 16 60 24

     * - Limit
       - Rule
       - Lines a cycle
     * - R channel
       - two beats a line
       - 0.5
     * - Passes
       - one pass a cycle, and every line takes the pass of its ReadShared and of its Evict
       - 0.5
     * - Pool
       - 117 trackers. A read holds its tracker from at least a cycle before its AR to 3 cycles after its CompAck, and an Evict from at least a cycle before its Comp to 2 cycles after it. With *h* the sum of these holds a line, taken from the ports in the window
       - 117 / *h*

An Evict that enters the pipeline before the CompAck of its line waits behind the read, holds its tracker while it waits and takes a second pass. The ports do not show which Evicts did so (an Evict sent before the CompAck may wait at ingress instead), so the bound leaves both out and is an upper bound. The test prints the figures of each limit and the port view of the tracker lifetime (REQ flit to AR, AR to the last CompData flit, that flit to the CompAck, REQ flit to Comp for an Evict, and the Evicts sent before the CompAck of their line), so that a shortfall can be placed.

We placed the shortfall with counters in a scratch copy of the testbench, on the RTL before the changes below. A buffer head waited in all 8,001 cycles of the window. P1 took an ingress candidate in 6,866 of them (0.858 passes a cycle, the reads and their Evicts) and a re-pass in 139, so only 139 of the 710 Evicts sent before the CompAck of their line entered the pipeline before it was released. The 1,135 cycles without an ingress take split as follows:

.. list-table::
   :header-rows: 1
   :widths: 76 24

   * - Cause
     - Cycles
   * - eight or more trackers free, but the registered count still showed the freed tracker as allocated
     - 377
   * - admission open, but the candidate register empty, because the choice a cycle ahead loaded nothing while admission was closed
     - 375
   * - fewer than eight trackers free
     - 157
   * - P1 taken by a re-pass
     - 139
   * - the candidate's bank written by P6
     - 87

The same counters showed 2.8 trackers on average waiting for the release arbiter, which frees one line a cycle, and 0.02 held by Evicts waiting behind their line. The first two causes were cycles that no rule of the interface specification asks for. The free count now counts the trackers freed in its own cycle, and the choice loads a head that waits only for admission, so a freed tracker goes to a waiting request in the first cycle P1 can allocate it, which the interface specification now gives as the reuse latency. With both changes the fill rose from 85.8% to 88.3% (0.442 lines a cycle), the mean of STATUS.trk_busy from 114.1 to 115.5, and 97.5% of the reads with a request waiting are held under the share check above (the earlier check, which allowed no reuse latency, found 13.1%).

The pool bound from the ports is 95.3%, with reads held at least 242.6 cycles. At 115.5 trackers and 0.442 lines a cycle a line holds trackers for 261 cycles, so about 16 cycles a line are part of the hold that the ports do not show. They include the cycles from P1 to the AR, the pass of each Evict up to its Comp and the turn at the release arbiter, none of which the interface specification gives, and the fill is 7 points below the bound. In 2.5% of the reads with a request waiting, fewer than 117 trackers were held after the reuse latency. A waiting request may lose its turn in the pipeline, which the specification allows, but we have not placed these reads cycle by cycle. Both checks still fail and the test stays a known issue (make test, sr3_retry_bandwidth). These figures are from the RTL with the two fixes alone. With the atomic credits merged as well, the CI run gives a fill of 87.8% against a bound of 94.8% (reads held at least 243.8 cycles), and the share held in 96.7% of the reads.

Pass rate with an Evict for every fill
======================================

pr1_pass_rate_evict measures how many requests go through the coherence pipeline when every line brings two of them. Each agent streams ReadShared misses to lines of its own and keeps eight lines in its cache, so once the cache is full it evicts a resident line (an Evict, the lines being clean) before every new read. Two rules of the interface specification bound the stream:

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Limit
     - Rule
     - Requests a cycle
   * - R channel
     - two beats a line, and every line takes its ReadShared and its Evict
     - 1.0
   * - Pipeline
     - one pass a cycle (Where requests meet, Same tracker pool)
     - 1.0

The read bandwidth requirement of 0.45 lines a cycle therefore needs 0.9 requests a cycle, and the test asks for both. The other limits are well clear of it. At the unloaded times of about 135 cycles from a read's REQ flit to its CompAck and about 10 for an Evict, four requests outstanding per agent allow about 0.9 lines a cycle, and 0.5 lines a cycle keep about 70 trackers allocated, against the 117 that the low class may hold.

The window opens 1,000 cycles after the last agent's cache has filled. A cache that has filled once stays full, because an agent evicts only to make room, and 1,000 cycles are about seven read lifetimes, so no read of the filling phase, which brings no Evict, is left in the window. The window is 16,000 cycles long. At most 128 requests are in flight, four per agent, so those in flight at either end move a count by at most 0.008 a cycle. The test counts requests taken (REQ flits less Retry flits) and requests completed (last CompData flits and Comp flits), and both must reach 0.9 a cycle. It also checks that the window holds an Evict for every ReadShared, give or take one per agent.

In make test on commit 5843734 (seed 906) the R channel is 100.0% full, 0.500 lines a cycle, 1.000 requests a cycle are taken and 1.000 completed, with no Retry. A source that could offer P1 a new candidate only every second cycle would give at most 0.5 requests a cycle and fail both checks.

Atomic throughput
=================

atomic_throughput measures how fast the slice completes Atomics when nothing but the atomic credits holds them back. Its 512 Atomics go to distinct lines, half of them misses and half held M by another agent, so the home snoops that agent first. The rate is taken over the completions from the 65th to the 448th, which leaves out the start and the drain. A probe on lhn_tracker_atomic gives the cycle in which a credit is taken (the GoWrite winning RSP out), the cycles with every credit held while an Atomic's GoWrite is due, and the ALU's take of each operand. GoWrite and the operand are taken from the ports. The interface specification gives no target for Atomics (Targets and invariants), so the figures are printed and not asserted.

Without the credits the rate is bounded by the ports and the ALU. Per Atomic of this mix:

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Limit
     - Rule
     - Atomics a cycle
   * - DAT in
     - one flit a cycle, the operand flit and, for the half held M, two flits of snoop data, so two flits an Atomic
     - 0.5
   * - memory W
     - every Atomic writes its line, two 256-bit beats
     - 0.5
   * - memory R
     - the misses read their line, two beats, one beat an Atomic
     - 1
   * - REQ in, RSP out, DAT out
     - one flit each (the request, GoWrite, the CompData of the old value)
     - 1
   * - ALU and the operand queue's target read
     - one operation a cycle
     - 1

The bound is therefore 0.5 Atomics a cycle. With ATOMIC_CREDITS credits, Little's law gives at most ATOMIC_CREDITS / *h* Atomics a cycle, where *h* is the mean number of cycles a credit is held. A credit is held for one cycle from the RSP-out grant to GoWrite on the port, then the round trip to the operand on DAT in, then the wait from DAT in to the ALU's take. In the agent model the mesh delivers GoWrite after 0 to 6 cycles, the agent sends the operand in the cycle it gets GoWrite, and the mesh drives it on DAT in after another 0 to 6 cycles and one register. The round trip is therefore 1 to 13 cycles, 7 on average, when DAT in is free. With the test's least wait of 4 cycles from DAT in to the take, *h* is at least 12 cycles on average, so four credits would bound the rate at 0.33 Atomics a cycle, below the 0.5 of the ports. The design notes (Atomic credits) size the credits to the longest hold without a wait on a link, 26 cycles, which gives 13.

Results of make test (atomic_throughput, seed 226, MESI), with the four credits of the first design and with the 13 of the release (the 8-core .ci/run of commit 115a23d):

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Figure
     - 4 credits
     - 13 credits
   * - Atomics a cycle over the window
     - 0.284
     - 0.443
   * - credit hold, mean and worst (least)
     - 13.43 and 63 (6) cycles
     - 26.42 and 72 (7) cycles
   * - GoWrite on RSP out to the operand on DAT in, mean and range
     - 7.88, 1 to 55 cycles
     - 10.01, 1 to 64 cycles
   * - operand on DAT in to the ALU's take, mean and range
     - 4.56, 4 to 8 cycles
     - 15.42, 4 to 27 cycles
   * - cycles with every credit held and a GoWrite due, in the window
     - 960 of 1,353
     - 379 of 866
   * - DAT-in flits and memory line writes a cycle, in the window
     - 0.553 and 0.283
     - 0.821 and 0.396

With four credits the credits set the rate: in 71% of the window's cycles all four were held while a GoWrite was due, and the rate was 95% of 4 / *h*. Run by hand on that build, seeds 227 to 229, and seed 230 in MOESI with direct transfer, gave 0.277 to 0.287 Atomics a cycle. With 13 credits the rate is 0.443, 89% of the 0.5 of the ports, and the hold has doubled because the operand now waits at the operand queue's bank port and for room behind the ALU instead of before its GoWrite. Two runs by hand on copies of the RTL show that the credits no longer set the rate: 20 credits gave 0.435, and 13 credits with the ALU's output queues at eight entries instead of four gave 0.436. We have not traced what holds the rate at 0.44. The round trip reaches 64 cycles against the agent model's 13, which we take to be the wait in the mesh for DAT in (one flit a cycle, round-robin over the agents, each agent's flits in order), but we have not traced it flit by flit.

Planted faults in the tests
===========================

``make mutants`` applies each row of ``dv/mutants/table.tsv`` to a copy of the RTL and runs the row's test on that copy. The rows are deliberate test bugs and never reach the design. A row is killed only when the testbench itself fails (a check, an assertion or the cycle watchdog), never on a build error or a wall-clock time-out. Most rows were drawn at random by ``dv/mutants/draw.sh``.

The table holds 91 rows, 45 of them in control logic and 46 in data paths. One row, M25, is waived in ``dv/mutants/waivers.tsv`` with its reason. One row, M97, is listed with its reason in ``dv/mutants/equivalent.tsv`` as equivalent to the design, and every other row must be killed.

A row listed as equivalent runs no test. ``dv/mutants/run.sh`` applies it to a copy of the RTL as for any other row, and ``dv/mutants/eqy.sh`` then proves with eqy that the row's unit in the copy equals the unit in the design. The unit is read as synthesis reads a layout unit, once at the layout size (256 sets, 8 agents, 32 trackers) and once at full size. Only its ports and registers keep their names, so eqy matches the two at the registers and proves the logic between them for every register state, reachable or not. The row counts as equivalent only when both proofs pass in that run. A failed or undecided proof, a crash or a missing eqy leaves it not decided, which fails make mutants as a survivor does. The report counts the equivalent rows apart (for example ``mutants: 1 killed, 0 survived, 0 waived, 1 equivalent, 0 not decided``).

A row that names several top-level tests runs them one at a time, in the order of the table, and the first test that fails kills the row. The tests after it are not run, and the report names them after the kill (for example ``M30 killed by miss_mesi (211 s), not run: ru_shared_mesi``). A time-out or a crash of one test is no kill, so the next test still runs, and such an outcome is reported only when no later test fails. The report ends with the CPU time of the copies, split into builds and test runs.

How the rows came in
--------------------

Rows sit in every unit with RTL: hazard, ingress, filter, snoop, data buffer, memory port, registers, I/O port and walker run against their unit tests, the atomic unit against unit_atomic, and the tracker (with its DMA, unknown-presence and retry lines) and the data buffer's atomic path against the top-level tests that reach their lines. make mutants applies every row to a copy of the RTL and counts a row as killed only when the testbench itself fails (a check, an assertion or the cycle watchdog), never on a build error or a wall-clock time-out. Rows M01 to M51 were drawn by dv/mutants/draw.sh with shuf, each fault picked from a fixed operator list, and rows M13 and M24 left the table when their lines left the RTL. Later draws only added rows, some narrowed to one file and a line pattern (draw.sh -f, -m) so that they land on new code: M36 to M39 on the tracker's retry path, M40 to M42 in the I/O port, M43 to M46 on tracker lines of the DMA path, M47 and M48 on the unknown-presence decision, M49 to M51 in the walker and the register block, and M65 to M67 in the walker's way selection and P5 decision. M68 to M78 were drawn on the admission order in ingress (age vectors, candidate register, retry choice, grant records) and M79 on the tracker's RSP-out turn, and M06 left the table with the shifting ingress slots. M70, M71, M73 and M74 left it when the candidate stage in the tracker replaced their lines in ingress. The free-count register in the tracker has no new row, because its one logic line already carries M36 and draw.sh leaves out reset conditions. M52 to M64 were written by hand rather than drawn: M52 to M55 on the steps of the DMA merge credits (the room at P5, the return on the snoop data, the park and the wake), M56 and M57 on the DMA rows of unknown presence, and M58 to M64 on the data buffer's merge pipeline (the read-after-write wait, the snoop byte choice, the poison rule, the dirty mask, the room in the event register, the line event of merged snoop data and the mask update). M43 (the flag that releases reads waiting for a reserved tracker) first ran against dma_write_rows_mesi and then against dr3_victim_race and victim_wait_2, which never make a read wait for a reserved tracker, and it survived; it then ran against sr1_dma_backinval, which holds all four, and it survived that test once the tracker had its candidate stages. Under the fault the wait flag wakes a read only while all four reserved trackers are taken, so a waiting read re-passes until one frees and then normally takes it. It stays asleep only when a tracker frees in the two cycles between the read's P5 decision and its wait flag, and then until a later pass takes all four again. In sr1_dma_backinval several reads wait together, and one of them can take the freed tracker and wake the others. M43 now runs against victim_reserved_wait, where one read waits alone while the release is swept across its re-pass, and against random_big_filter_8, which the fault also stops with the cycle watchdog. M45 (the keep-check flag of a DMA read) survived dma_write_rows_mesi and now runs against the DMA read tests. M52, M54 and M55 survived the random DMA tests, which never have more than four credit holders at once, and now run against dma_merge_stress_mesi. M62 survived unit_databuf_dma until the bench kept the event port busy.

M80 to M87 were drawn with draw.sh -f on the atomic credits of the tracker, the operand queue and the DAT-in head of the data buffer. M87, on the head's stall for line-event room, survived unit_databuf. The databuf_evt proof shows that the line-event FIFO never holds more than two of its four events, so that stall could never act. It was taken out of the RTL, a_din_evt_room still checks the room, and M87 left the table with its line. M32 moved with the arming of an atomic operand to the GoWrite, and M36 with the free count to its new line that counts the frees of the cycle. After the atomic credits and the free-count change were merged, M79 (the tracker's RSP-out turn) survived random_retry_mesi_9 and dr7_fairness_classes, and M83 (the credit return) survived atomic_dat_out_starved and atomic_random_dat_hold_1. They now run against fairness_retry and atomic_cas_mesi, which kill them through a_msg_turn and a_atomic_take_held. M80, M81 and M79 are killed by assertions that restate the rule they break, which is weaker evidence than a failure at the ports. M95 and M96 run M80 and M81 again against atomic_credits_out, which runs every atomic credit out, and they are still killed first by a_atomic_offer (see the table below for what the ports show).

M25 survives its tests and is waived in dv/mutants/waivers.tsv. M23 (the tracker's check of a WriteData event) and M32 (the arming of an Atomic's operand) left the table with their lines when the tracker and the snoop unit began to judge every DAT-in flit on arrival. M98 to M101 were then drawn with draw.sh -f and -m on that logic: the tracker's WriteData verdict (M98, M99), the snoop unit's open data answer (M100) and the drop at the DAT-in head (M101). M14 (data buffer urgent DAT-in priority) is killed by a phase of unit_databuf that fills the DAT-in FIFO to its urgent level while memory R contends for the same banks.

M36 and M38 moved again when the tracker's free count and its RSP-out ready were reworked for the port budgets (doc/design.rst, Port budgets of the unit layouts). They now sit on the lines that hold the early free count and the ready, and run against retry_headroom and random_retry_mesi_9, which kill them through a_free_count and a_msg_ready_credit. M88 to M92 came with the release checks below.

M88 to M91 were written by hand for checks that had not yet been shown to fail: retry_recovery and the victim policy tests. M92 (the victim way written without its evicting flag) came with the set view of the home model (see `Home model`_) and is killed by victim_flag_view. We ran them with ``dv/mutants/run.sh`` on copies built like make test, each after its test had passed on the unchanged RTL of the same run.

M93, M95 and M96 came with retry_grant_hold and atomic_credits_out. M93 adds ``short_low`` to the grant condition of ingress, so that a grant fires only while fewer than eight general trackers are free, and M95 and M96 are M80 and M81 run against atomic_credits_out. We ran them with ``dv/mutants/run.sh`` in the same way, after both tests had passed on the unchanged RTL of that run, and ran the copies of M95 and M96 on with a raised error limit (``+verilator+error+limit``) to see what the ports show after the assertion. M79 was run against atomic_credits_out as well and survived, because nothing in that test makes the tracker's RSP-out turn show at the ports, so it stays with fairness_retry and a_msg_turn, and its copy is not in the table.

M97 came with removal_late_evict and the fix of the removal hang (design description, Walker). It drops the ingress term from the walker's out condition and leaves ingress's return of the grant of a resend from an agent that is out in place. The out condition also takes the agent's idle count, which needs ingress to hold nothing of the agent in the same cycle, so the dropped term is implied and M97 is equivalent to the design. eqy proves it at both sizes. M102 was written by hand for the idle count instead. It drops that term, so that an agent goes out while a tracker still serves its late request, and unit_walker kills it. Like M79 to M81 it is killed first by an assertion that restates the rule (a_out_quiet), and the bench's own checks kill it without that assertion. No row covers ingress's return of the grant, because no test delivers a flit in the cycles by which the view of ingress lags the walker.

.. list-table::
   :header-rows: 1
   :widths: 8 40 16 36

   * - Row
     - Fault
     - Test
     - Result
   * - M88
     - the CreditGrant names the pair behind the head of the retry queue, so the head's agent is skipped
     - retry_recovery
     - killed by a_grant_msg_retried at about cycle 4,287. Run on with a raised error limit, the port monitor reports a CreditGrant to a pair with no retry queued at cycle 4,288 and one that passes the head of the queue at cycle 4,310, and the cycle watchdog stops the test at cycle 27,027
   * - M89
     - a grant fires only in a cycle with a Retry, so no CreditGrant is sent once the hold ends and the heads stop being retried
     - retry_recovery
     - killed by the cycle watchdog at cycle 42,795, no assertion before it
   * - M90
     - policies 0, 2 and 3 ignore the single-sharer preference
     - victim_policy_0
     - killed. The first trial with one single sharer takes a line Shared by three agents, which the home model reports at cycle 6,038 and the test's own check at the end of the trial. The home model counts only Shared entries as single sharers, and the test checks the victim itself, so the kill does not rest on how a Unique entry counts
   * - M91
     - the random policy takes the single-sharer preference
     - victim_policy_1
     - killed by the test's check that policy 1 does not take the single sharer in all six trials
   * - M92
     - a read writes its victim way back without the evicting flag
     - victim_flag_view
     - killed by the home model's set view at the read's memory read (cycle 7,504, "no way of set 151 is evicting or holds line"), and victim_flag_view_removal fails the same way
   * - M93
     - a grant fires only while fewer than eight general trackers are free
     - retry_grant_hold
     - killed by the test's own check at cycle 2,076. Agent 1's resend reached the REQ port at cycle 2,048 and its memory read left at cycle 2,060, with 16 trackers free, and no CreditGrant followed. The resends of agents 2 to 4 were never served, and the cycle watchdog stopped the test at cycle 22,098. No assertion fired
   * - M95
     - as M80: the RSP-out offer takes in the Atomic mask with OR instead of AND, so every tracker offers a message while a credit is free, and every tracker that is not an Atomic's while none is
     - atomic_credits_out
     - killed by a_atomic_offer about ten cycles into the run, during the filter sweep. Run on with a raised error limit, the home model reports a Comp to agent 0 with no request outstanding at port cycle 16, long before any Atomic is sent, so the port failure does not come from the credits. A copy in which the mask alone was removed (the offer is ``rsp_go``) was run the same way. a_atomic_go_with_credit fired at about cycle 4,673, and the test's probe reported 14 Atomics with GoWrite and no operand at cycle 4,674, then up to 32. That copy is not in the table
   * - M96
     - as M81: the room of the atomic credits inverted, so no Atomic gets GoWrite while a credit is free
     - atomic_credits_out
     - killed by a_atomic_offer at about cycle 4,541, some 20 cycles after the Atomics were sent. Run on with a raised error limit, no Atomic GoWrite leaves, the test's own check reports at cycle 6,519 that 13 were never out at once, and the cycle watchdog stops the test at cycle 27,526
   * - M97
     - the out condition of an agent in out wait leaves out the ingress term, which the idle count in the same condition already implies
     - removal_late_evict (not run, the row is proved)
     - equivalent. eqy proved the walker of the copy equal to the design's at the layout size and at full size, both proofs in one run (86 s for the row) of ``dv/mutants/run.sh`` on M97 and M102
   * - M102
     - the out condition leaves out the idle count, so an agent goes out while a tracker still serves its late request
     - unit_walker
     - killed by a_out_quiet of the walker checker at time 135,275, in the same run. In a copy that also lacks a_out_quiet and a_out_prompt, which is not in the table, the bench's own checks fail at cycle 13,525, where agent 4 is out and the reference has no agent out, and then report it out while a tracker serves its late request

M93 was first tried against retry_recovery, retry_headroom, ao3_pair_queued, ao4_resend_order, dr7_grant_in_flight and dma_quota, and it survived all of them. A queued pair is granted in the cycle a tracker frees, and fresh requests wait behind the queue, so eight trackers are free while a pair waits only when its grant is held back while they free. retry_grant_hold builds that case with an earlier grant on the pair's set that awaits its resend, and kills M93. The other way to hold a grant back, the DMA turn, still has no such test.

atomic_rsp_out_starved passed on the RTL before the atomic credits (commit f808610). DAT out ran throughout, so the old values left the ALU and an operand never waited long at the DAT-in head. Its stimulus now resumes RSP out while DAT out is withheld, so the GoWrites held during the hold leave together and their operands meet an ALU whose old values cannot leave. On that RTL, with the present testbench, it fails at a_din_no_overflow at about cycle 6,430, 25 cycles after RSP out resumed. Run on with a raised error limit, the six WriteBacks are not in memory when DAT out resumes, and the cycle watchdog stops the test at cycle 27,925. On the present RTL it passes, with 20 DAT-in flits (8 of them atomic operands) while the home held no DAT-out credit.

Formal proofs
=============

``make formal`` runs the SymbiYosys proofs in ``dv/formal``, one ``.sby`` file per property group, each on a harness (``lhn_*_fv.sv``) that instantiates the unit at a small size. The harness holds a reference model of what the unit must do, the assumptions of its legal environment and the properties as immediate assertions, because the Yosys flow takes no SVA sequences or implications. The properties are also written as concurrent SVA in the bound checkers of the hazard unit, the snoop unit, the FIFO, the arbiter, the I/O port, the tracker and ingress, where Verilator checks them at full size in the unit tests and the top-level tests. ``dv/formal/run_formal.sh`` runs the tasks side by side, prints each proof's result, engine, depth and wall time, and fails on any result other than PASS. An undecided proof, a time-out and a missing tool fail as well.

Every proof but ingress_grants is unbounded. abc pdr proves a property for every reachable state or returns a counterexample. Where pdr did not finish within minutes, or took minutes where k-induction takes seconds (ingress_hold), the proof is by k-induction with smtbmc and Yices (Bitwuzla for ingress_resend, whose induction step Yices did not close in six minutes, and for ingress_hold3, which took Yices 297 s), and the invariants it needs are written as further assertions of the harness (named ``i_*``). For the I/O port order the free list holds exactly the free slots, the go queue exactly the bursts free to go, and the chains and tails follow the reference order. For ingress every open request is in exactly one place, the message queue to RSP out holds the messages fired and not yet taken, and the retry queue is the reference queue after those messages. For the retry hold the Retry and CreditGrant messages of each pair alternate through that queue, ending in the unit's retry count. For the resend order every open grant is listed per pair, oldest first, with its set, and the open sets are distinct and each has its own grant record. For the retry choice the Retry messages in the queue to RSP out are a reference queue of the retried heads, in order, and the reference lists hold the class and txn of every waiting request. The depth in the ``.sby`` file is then the induction length. ingress_grants is a bounded check of 12 cycles from reset: with the head wait at 4 cycles that covers the first Retry and the first CreditGrant to fire (a planted fault in the promise count fails at step 11), but not the resends or a pair that goes back to the tail. Neither pdr nor k-induction with the ``i_*`` invariants finished it within half an hour on a loaded host, and the invariants are kept in the harness for a later unbounded proof. Each harness resets the unit in its first cycle and allows a reset in any later cycle.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 14 22 40 24

   * - Proof
     - Size and engine
     - Proved
     - Left out
   * - fifo
     - depth 4, width 3, abc pdr
     - pops in push order against a reference queue, the count, full and empty
     - other depths
   * - rr_arb_n4, rr_arb_n5, rr_arb_n9
     - 4, 5 and 9 requesters, abc pdr
     - one grant, only to a requester, grant_valid and grant_idx agree, and a requester that keeps its request is granted before N advances pass it over. At 9 requesters this is the width of the data buffer's bank arbiters, so a waiting bank port is passed over at most eight times
     - the widths of the other instances (the agent count and the tracker count). The data buffer's five reader error queues use the five-requester width
   * - databuf_arb
     - the data buffer's four bank arbiters as built (lhn_databuf_arb, 9 ports), abc pdr
     - each bank grants at most one port, only a port that requests that bank and is not held, and enables its RAM exactly when some port requests it. The DAT-in port is granted in the cycle of its request at the urgent level, and otherwise waits at most eight cycles for its bank (the Bank grant row of the DAT-in table in the design notes)
     - the request sources themselves. That the head keeps its request and bank is checked in simulation (see `Assumptions`_)
   * - databuf_evt
     - the data buffer's event unit (lhn_databuf_evt) with a four-entry DAT-in event FIFO, the DAT-in error input and five reader queues, abc pdr
     - the DAT-in event FIFO never holds more than two events and always has room for the head's event, whatever the memory, merge and error events do, so the DAT-in head never waits for event room. The DAT-in error event leaves on its own port in the next cycle unchanged, the head of each reader error queue is passed over at most four times between its own turns (a copy of the harness with a bound of three fails at step 7, so four is reached), and a head with up to four marked words leaves within 20 cycles (a_head_leaves, and a copy with a bound of 19 fails at step 21, so 20 is reached)
     - the events' contents and the tracker's use of them, which the data buffer bench checks. The harness assumes that no word is marked both corrected and uncorrectable, which the decoder guarantees and a_err_word_once asserts in simulation. The readers' wait of at most 40 cycles in a row also depends on how soon a held reader stops raising events, which is outside the unit. It is asserted in simulation (a_err_wait_bound) and driven hard in unit_databuf
   * - tracker_atomic
     - 8 trackers, ATOMIC_CREDITS credits, abc pdr
     - the free credits and the held ones always add up to ATOMIC_CREDITS, a GoWrite of an Atomic wins RSP out only while a credit is free, and the offers of every other response pass the mask unchanged
     - the operand queue itself, whose room the bound checker of the data buffer's atomic path asserts in simulation
   * - hazard
     - 4 trackers, lines drawn from 3 values, abc pdr
     - every wait list in the unit equals a reference list in arrival order, with a back-invalidation right behind the active tracker: the same trackers, each linked once, the head active, the same successors, predecessors and tails. The insert result names the predecessor, a release wakes exactly its next waiter a cycle later, and nothing else wakes
     - more trackers and lines, and the tracker's use of the results
   * - snoop
     - 4 trackers, answers from agents 0 to 3, abc pdr
     - an answer counts only while its agent is expected, and once. A SnpRespData opens at its idx 0 flit when no answer of the tracker is open and counts at the same agent's idx 1 flit, a SnpResp from the agent of an open answer does not count, and an idx 0 flit beside a SnpResp of the same agent and tracker does not open. The verdict to the buffer is set exactly for the flits that open or count. The done report comes only after the last answer, once per job, and within NUM_TRACKERS + 1 cycles of it
     - the SNP send path, the owed counts and the collected states (keep, owner, data, dirty), which unit_snoop checks
   * - ingress_credits
     - 2 agents, 16 sets, head wait 4 cycles, abc pdr
     - the unit's credit count equals the agent's, every credit is held, buffered or owed, and an owed credit is returned within NUM_AGENTS cycles
     - removal, and agents that are out
   * - ingress_grants
     - 2 agents, 16 sets, head wait 4 cycles, smtbmc, bounded at depth 12
     - a CreditGrant goes only to a pair with a Retry outstanding, and to the pair at the head of a reference queue built from the Retry and CreditGrant flits at RSP out (first-retry order, back to the tail while retries remain). Every grant is held on RSP out, by its agent or by its resend, and every promised tracker belongs to a grant or to a resend not yet taken. The credit properties hold here too
     - removal (CompErr of a request or a resend), malformed opcodes and the DMA turn's effect on when a grant goes
   * - ingress_progress
     - 2 agents, 16 sets, head wait 4 cycles, smtbmc k-induction, depth 18
     - with free trackers, a buffer head leaves within 5 x NUM_AGENTS + 6 cycles of its arrival (2 x NUM_AGENTS + 2 before the candidate stage, which adds the load, P1's take and its report to every request ahead of the head), and the older vectors order the valid fresh slots of each set totally, in buffer order within an agent
     - a pool that is short, where a head may also wait for the retry queue
   * - ingress_order
     - 2 agents with two credited slots each, 16 sets, head wait 4 cycles, smtbmc k-induction, depth 4
     - a fresh request whose take is reported has no older fresh request waiting on its set, head or second slot, in any agent. The reference keeps every agent's waiting fresh requests in arrival order with their sets and ranks (the number of waiting fresh requests that arrived before). A registered fresh candidate is its agent's head and the oldest waiting request on its set, and at most one agent holds the starved-agent lock
     - heads that get Retry (proved in ingress_retry). Removal, and more than two agents
   * - ingress_hold, ingress_hold3
     - 2 agents (ingress_hold) and 3 agents (ingress_hold3, with Bitwuzla), 16 sets, head wait 4 cycles, smtbmc k-induction, depth 4
     - the retry hold (AO3) at RSP out: the Retry and CreditGrant flits of each (agent, class) pair alternate, a Retry first. A head is therefore retried only while its pair is not in the retry queue, and a pair is in the queue at most once, with one retry. The proof reuses the invariants of ingress_order, so it proves the admission order and the credit properties again
     - which head is retried (proved in ingress_retry at 2 agents), removal, and more than three agents
   * - ingress_retry
     - 2 agents with two credited slots each, 16 sets, head wait 4 cycles, smtbmc k-induction, depth 4
     - the retry choice (AO1) at RSP out: every Retry is for a fresh request that had no older fresh request waiting on its set, head or second slot, in any agent, when it left its buffer. The harness keeps a reference queue of the heads that leave with Retry, each with its agent, class and txn from the lists of ingress_order and whether an older request on its set still waited. Every Retry at RSP out must be the front of that queue, with the same agent, class and txn, and must have had none. At most one head is retried a cycle. The proof reuses the invariants of ingress_order, so it proves the admission order and the credit properties again
     - the cycle in which the head leaves, which the harness takes from the unit as ingress_order does. Removal, and more than two agents
   * - ingress_resend
     - 2 agents, 16 sets, head wait 4 cycles, smtbmc with Bitwuzla k-induction, depth 2
     - the resend order on a set (AO4): of two CreditGrant flits at RSP out whose retried requests are on one set, P1 takes the resend of the earlier grant first, and that resend carries the set of its request. Two free inputs pick the grants, and each is followed through the open grants of its pair, which the agent uses oldest first. The credit properties and the grant and promise counts of ingress_grants (a_grant_held, a_grant_retried, a_promises) are proved here too, without bound but under this proof's assumptions
     - removal and malformed resends (CompErr and ERR_BAD_OPCODE release a record without P1), and more than two agents
   * - ioport_order
     - one direction's same-ID order unit, 4 slots, 2 AXI IDs, smtbmc k-induction, depth 3
     - a new burst gets a free slot, and a burst issues once, when it is ready, with its own ID and only after every earlier burst of its ID. A burst that is ready with every predecessor gone issues within DMA_QUOTA + 1 cycles in which the port takes issues. Writes release and get B at their issue, so this is the order of write release and B
     - the slot-to-tracker map, the B queue and the R path of the port, which unit_ioport and the DMA tests check
   * - tracker
     - 8 trackers (4 general, 4 reserved), 2 agents, 16 sets, abc pdr
     - a new request or DMA burst takes a free general tracker, a back-invalidation takes a free reserved tracker, no other path allocates, and the table and the back-invalidation records agree on the reserved trackers
     - every other tracker property. The tracker's interface inputs are left free, so the proof holds whatever the units around it do

Two constants are scaled: the head wait of ingress (4 cycles instead of 64) and the burst quota of the I/O port (4 slots instead of 32, with 2-bit slot numbers). Neither is a parameter, so the ``.sby`` file changes the constant in a copy of the source in the proof's work folder, and the proof stops on a missing file when the substitution no longer applies.

Assumptions
-----------

Each harness assumes only the legal behaviour of the units around it:

* hazard: tracker numbers below NUM_TRACKERS, an insert only of a tracker that is neither linked nor in flight (it may be released in the same cycle), a release only of the active tracker, an unlink only of a waiting one, no release and unlink on one line in one cycle, and no second insert on a line within five cycles (the set interlock);
* snoop: a job only on a tracker whose last job has reported done, with targets among agents 0 to 3, and answers that carry tracker numbers below NUM_TRACKERS (at full size every number is a tracker). Unexpected answers may come at any time;
* ingress: agents never removed and legal opcodes, a fresh request only on a credit the agent holds and with fewer than MAX_OUTSTANDING requests open, a resend only on a grant it holds, completion only of requests whose take was reported, and RSP out taking only an offered message. The harness holds a model of the tracker's ingress stage: two entries, loaded while at most one is held, taken and given back in any order by free inputs, each report a cycle later. A DMA take is reported only for a DMA load. Tracker counts, the stage's ready, set blocking and the DMA wait are free. An invariant (i_stage) ties the agents that ingress marks as staged to the model's entries and reports, and the reserved trackers to the fresh entries and DMA loads not yet reported;
* ingress, for the resend order only: a fresh request carries the set of its line in the low bits of its txn, which ingress stores and returns but never reads, so the set of a retried request is known from its Retry. A resend is on the set of the oldest retried request of its pair that has not been resent;
* ingress, for the progress proof only: at least 32 free trackers, no set blocking and no DMA candidate, a stage that is always ready and whose entries P1 takes at once and never gives back, RSP out taking every message, and an agent that holds a grant sending its resend before any fresh request;
* I/O port order: allocation only below the quota, a ready event once per burst and only while it waits, never one slot on both event ports in a cycle, and a slot freed only after it issued;
* tracker: none beyond the reset;
* rr_arb: none beyond the reset. Requests and advances are free;
* tracker_atomic: an Atomic's GoWrite is not offered again while its tracker holds a credit;
* databuf_evt: no reader input marks a word both corrected and uncorrectable (the decoder's rule, asserted in simulation as a_err_word_once);
* databuf_arb: the DAT-in port, once it requests and is not granted, requests again in the next cycle with the same bank, and it is never held for the error log. The other eight ports (requests, banks and holds) and the urgent level are free, so the bound holds whatever the memory, DMA, atomic and DAT-out ports do.

The databuf_arb assumptions are those of the design. The DAT-in request is the head of the DAT-in FIFO with no cancel, atomic or divert flag, and the head pops only when it is granted or when one of those flags sends it elsewhere, so an ungranted head stays at the head with the same tracker and half, which give its bank. port_hold has no DAT-in bit. The bank arbiters' checker (lhn_databuf_arb_chk) asserts both as a_din_req_kept and a_din_never_held at full size, together with the concurrent forms of the proved properties (a_bank_onehot, a_bank_to_requester, a_bank_enable, a_din_urgent_wins, a_din_bank_wait). make test binds the checker in every top-level test and data buffer bench. We ran unit_databuf, atomic_dat_out_starved and dma_merge_stress_mesi on this RTL, and none of its assertions fired.

Planted faults
--------------

Each group was run against a deliberately broken copy of the RTL in a scratch folder, never committed as a switch. These are deliberate test bugs, and each run failed as listed.

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - Proof
     - Fault
     - Failed assertion
   * - fifo
     - push_ready tied high
     - a_full at step 5
   * - rr_arb_n4
     - the pointer stays on the granted requester
     - a_no_starvation at step 6
   * - rr_arb_n9
     - the pointer stays on the granted requester
     - a_no_starvation of requester 1 at step 10 (a bounded abc bmc3 run). The SymbiYosys witness converter stops on this trace, so make formal reports ERROR instead of FAIL, which fails as well
   * - databuf_arb
     - the pointer stays on the granted requester (in lhn_rr_arb)
     - a_din_bank_wait at step 11
   * - databuf_arb
     - the urgent override removed (no priority for the DAT-in head)
     - a_din_urgent_wins at step 2
   * - databuf_arb
     - the urgent override taken when the DAT-in port does not request (M14 of the planted-fault table)
     - a_bank_to_requester at step 1
   * - hazard
     - a back-invalidation linked at the tail instead of behind the active tracker
     - a_rsp_pred, a_next and a_prev at step 19
   * - snoop
     - an agent answering on both channels counted twice
     - a_dat_hit at step 2
   * - snoop
     - done raised on the first answer instead of the last
     - a_done_after_last at step 4
   * - ingress_credits
     - a retried head's credit not returned
     - a_credit_total at step 13
   * - ingress_grants
     - a grant that promises no tracker
     - a_promises at step 11
   * - ingress_order
     - a fresh head offered to P1 without being the oldest waiting request on its set
     - i_cand in the induction step, and i_cand at step 8 in a bounded run of depth 16
   * - ingress_hold, ingress_hold3
     - a head retried while its own pair is in the retry queue (the pair check left out of the retry choice)
     - i_alternate in the induction step of both. At 2 agents a bounded run of depth 30 fails i_alternate at step 15, and a_retry_pair_idle at step 15 with the invariants taken out
   * - ingress_retry
     - a head retried while an older fresh request waits on its set (the age check left out of the retry choice)
     - i_sent in the induction step, i_sent at step 11 in a bounded run of depth 30, and a_retry_oldest at step 11 in the same run with i_sent and i_tags taken out
   * - ingress_resend
     - the head pair granted while an earlier grant on its set awaits its resend (the record check left out of the grant hold)
     - i_open in the induction step, i_open at step 12 in a bounded run of depth 30, and a_resend_order at step 17 with the invariants taken out. In that trace agents 0 and 1 are retried on one set and granted in that order, agent 1 resends first, and P1 takes its resend
   * - ioport_order
     - the tail of an ID cleared when any burst of the ID issues
     - i_tail_valid at step 4, and a_issue_order at step 5 with the invariants taken out (bounded run, depth 12)
   * - tracker
     - the reserved tracker taken by the pass in P6 not excluded at P5
     - a_binv_free at step 7

We also lowered the bound of a_din_bank_wait to seven cycles in a copy of the databuf_arb harness, and it failed at step 10, so the wait of eight cycles is reached and the bound is exact. With the urgent override removed, unit_databuf fails as well, on a_din_urgent_wins of the bank arbiters' checker.

The retry-hold fault also fails unit_ingress (seed 1, run on with an error limit so that every assertion shows). a_retry_pair_idle fires at the retry decision, and one clock later the checker's a_pair_one_retry and a_retry_msg_once fire, the second when the extra Retry leaves on RSP out.

Results
-------

``make formal`` passed all eleven proofs in 529 s of wall time with four proofs at a time, on the shared 8-core host under a load average of 15 to 19 from other builds. The hazard proof sets the length. In a .ci/run on a clean clone with every stage at the same priority, the hazard proof passed the time limit (then 900 s) and failed while the testbench builds of three stages held the cores. The simulation stages of .ci/run now run at a lower priority and the limit is 1,800 s. make formal on the same clone, beside the start of the planted-fault stage, then passed all eleven in 121 s, hazard in 119 s.

ingress_hold, ingress_hold3 and ingress_resend came later. Their times below are from ``dv/formal/run_formal.sh`` on the ingress group alone under a load average of about 20, two proofs at a time for ingress_hold and ingress_resend and one at a time for ingress_hold3, where the seven ingress proofs took 121 s together. make formal with all fourteen proofs then passed in 108 s of wall time, two proofs at a time under a load average of 11 to 13, with the hazard proof at 102 s, ingress_hold at 8 s, ingress_hold3 at 19 s and ingress_resend at 16 s. On the same host abc pdr, run on a first version of the harness without the ``i_*`` invariants of these two proofs, proved the retry hold in 213 s and had not proved the resend order after 10 minutes. Yices had not closed the induction step of the resend order after six minutes at depth 2, and runs at depths 3 and 4 were stopped still open after two to four minutes. At 3 agents Bitwuzla had not closed the induction step of the resend order after five minutes, and a bounded run at 3 agents found no failure in steps 0 to 15 before it was stopped at 15 minutes, so the resend order has no proof at 3 agents.

rr_arb_n9 and databuf_arb came with the split of the data buffer's bank arbiters into lhn_databuf_arb. Their times are from ``dv/formal/run_formal.sh`` on the rr_arb and databuf_arb groups, one proof at a time under a load average of about 15, where the four proofs took 6 s together. pdr itself needs 0.4 s for rr_arb_n9 and 0.2 s for databuf_arb, and the rest is the Yosys front end. The full make formal was not run again for them, because no other proof reads the files they changed.

ingress_retry came last. Its time below is from ``dv/formal/run_formal.sh`` on the ingress group alone, two proofs at a time under a load average of about 16, where the eight ingress proofs took 59 s together. The full make formal was not run again for it, because only the ingress proofs read the harness it changed. A cover run of the same harness (depth 30) reached a Retry at RSP out at step 10 and a head retried while a later request on its set waited in the other agent at step 9, so the assertions are reached. The same task at 3 agents (``-G NUM_AGENTS=3``), run once by hand, passed by k-induction at depth 4 in 54 s with Bitwuzla and in 174 s with Yices. make formal does not repeat that run, so the table counts the retry choice at 2 agents only.

With the candidate stages in the tracker, the ingress harness models the tracker's ingress stage, and its proofs gained the stage invariants (i_stage, i_staged_oldest, i_staged_resend). The progress bound grew with the path, so that proof runs at depth 18. make formal then passed all nineteen proofs, two at a time under a load average of about 30 from other builds, with ingress_progress at 49 s, the other ingress proofs at 16 to 40 s and the hazard proof at 221 s. The times in the table are from before that change.

.. list-table::
   :header-rows: 1
   :widths: 30 16 34 20

   * - Proof
     - Result
     - Engine and depth
     - Wall time
   * - fifo
     - PASS
     - abc pdr, unbounded
     - 10 s
   * - rr_arb_n4, rr_arb_n5
     - PASS
     - abc pdr, unbounded
     - 6 s, 6 s
   * - rr_arb_n9
     - PASS
     - abc pdr, unbounded
     - 2 s
   * - databuf_arb
     - PASS
     - abc pdr, unbounded
     - 2 s
   * - hazard
     - PASS
     - abc pdr, unbounded
     - 526 s
   * - snoop
     - PASS
     - abc pdr, unbounded
     - 53 s
   * - ingress_credits
     - PASS
     - abc pdr, unbounded
     - 36 s
   * - ingress_grants
     - PASS
     - smtbmc Yices, bounded at 12
     - 44 s
   * - ingress_progress
     - PASS
     - smtbmc Yices, k-induction at 18
     - 49 s
   * - ingress_order
     - PASS
     - smtbmc Yices, k-induction at 4
     - 28 s
   * - ingress_hold
     - PASS
     - smtbmc Yices, k-induction at 4
     - 26 s
   * - ingress_hold3
     - PASS
     - smtbmc Bitwuzla, k-induction at 4
     - 34 s
   * - ingress_resend
     - PASS
     - smtbmc Bitwuzla, k-induction at 2
     - 43 s
   * - ingress_retry
     - PASS
     - smtbmc Yices, k-induction at 4
     - 15 s
   * - ioport_order
     - PASS
     - smtbmc Yices, k-induction at 3
     - 129 s
   * - tracker
     - PASS
     - abc pdr, unbounded
     - 79 s


Not proved
----------

* The admission order (AO1) is proved at 2 agents for fresh requests taken by P1 and for heads that get Retry, the retry hold (AO3) at 2 and 3 agents and the resend order (AO4) at 2 agents, all without removal.
* The retry-queue order is checked only to 12 cycles (see above). The grant and promise counts are proved without bound only in ingress_resend, where every resend is on the set of its retried request.
* The 32-burst quota of the whole I/O port (the held count against the AXI handshakes) has no proof. The order unit is proved at 4 slots, and the quota is checked in simulation by a_held_in_quota and a_trk_quota.
* The ingress checker carries the credit, grant and admission properties as concurrent SVA at full size, but not the reference lists and ranks of the order proof. The retry hold is there as a_retry_msg_once, a_grant_msg_retried and a_pair_one_retry, and the resend order as a_resend_order.
* The head bound of ingress is proved only with free trackers, where no head is retried.

Elaboration check
=================

``make elab`` reads the RTL with the synthesis front end and the synthesis flow's options (read_slang with the hierarchy kept, SYNTHESIS defined and the RAMs as macros) at 4,096 sets, at 256 sets, and at 256 sets with 8 agents and 32 trackers. On the hierarchy it rejects latches, undriven nets and nets with more than one driver. It then flattens the design and rejects combinational loops, which may pass through several modules.

The driver check must see the hierarchy. An output of an interface modport that its module never drives is still an output port of that module, so the net outside has a second driver when another port or an assignment also drives it. Flattening merges the undriven port into the net and hides the fault, and the flat read that make elab used before (read_slang's default) showed nothing either. Verilator and slang lint do not report it. The synthesis flow keeps the hierarchy too, and its final check stopped on the fault when the split of ingress had made one.

We checked that make elab fails on such a net. In a copy of the repository outside the worktree, the ingress admission module was given the P1 interface again (modport ingress) beside its plain P1 ports, connected to the P1 interface of ingress, which is how the split of ingress had once left it. This is a deliberate test bug and is not committed. Verilator -Wall lint and slang passed that copy, and so did the earlier make elab script, run at 256 sets with 8 agents and 32 trackers only. make elab stopped at 4,096 sets with 117 problems, one for each bit of the P1 candidate, its valid, the message and its valid and the DMA admit signal. The first lines were:

.. code-block:: text

   Warning: multiple conflicting drivers for lhn_ingress$lhn_top.u_ingress.\p1.cand_valid:
       port p1_cand_valid[0] of cell u_admit (lhn_ingress_admit$lhn_top.u_ingress.u_admit)
       port p1_if.cand_valid[0] of cell u_admit (lhn_ingress_admit$lhn_top.u_ingress.u_admit)
   ...
   ERROR: Found 117 problems in 'check -assert'.

On the RTL itself make elab passes at all three sizes. Run side by side with the earlier script on the shared host under a load average of about 25, it took 857 s of wall time and 133 s of user time, against 698 s and 118 s, and the peak memory at 4,096 sets fell from 1.7 GB to 0.75 GB. The hierarchy costs about 13% more processor time. On that host the check at 4,096 sets took 66 s of user time (64 s before), at 256 sets 42 s (33 s) and in the reduced configuration 23 s (19 s).

Coverage
========

``make coverage`` runs ``make test`` first and then merges, in ``dv/coverage.sh``, the data files of the tests that pass with ``verilator_coverage``. The unit benches and the testbench of make test carry Verilator's line and branch points (``--coverage-line``) and cover statements (``--coverage-user``), and every test writes its own data file. Each runner also writes a results file with the outcome of every test and a digest of the files under rtl and dv, and the merge refuses results that are incomplete, uninstrumented or from other sources. The planted-fault copies are built with the same points, so they find their objects in the compiler cache. Verilator places a line point on each block of statements that runs together, and two or more branch points on each if, case and conditional operator, one for every arm. The points are merged per source line over every instance and every bench, so a point counts as reached when any instance of its module reached it in any test.

The testbench, the bound checkers (``*_chk.sv``, ``*_bind.sv``) and Verilator's own library carry no line or branch points. That is set in ``dv/coverage.vlt``, which is also the one list of RTL regions left out, each with its reason. The script drops the same line ranges again when it merges. The RTL regions left out are:

* the mask functions of the SECDED encoder and decoder, which only build localparams and are evaluated by Verilator during elaboration, so their points can never count;
* peek and poke of the RAM wrappers, which are the testbench's access to the arrays for error injection and the inclusion checker and not part of the hardware.

The run prints the line and branch figures of every unit folder and of the slice, and it fails when either slice figure is below 90% or when a passing test leaves no data file. It writes annotated copies of the sources into its build folder, with every missed point marked ``%000000``. rtl/top holds only instances and continuous assignments, which have no line points. A test that fails and is not a known issue stops make test, and make coverage then gives no figures.

The figures below are from the make test coverage stage of the 8-core .ci/run of the release commit (115a23d) on a clean clone, over the 17 unit benches and the 284 top-level tests, with the one known failure (`Tests`_) left out. The stage took 577 s beside lint, elab and formal.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Line points
     - Branch points
   * - rtl/atomic
     - 100.0% (32/32)
     - 100.0% (32/32)
   * - rtl/common
     - 100.0% (15/15)
     - 100.0% (34/34)
   * - rtl/databuf
     - 100.0% (88/88)
     - 99.4% (161/162)
   * - rtl/filter
     - 100.0% (32/32)
     - 100.0% (32/32)
   * - rtl/hazard
     - 100.0% (18/18)
     - 100.0% (34/34)
   * - rtl/ingress
     - 100.0% (117/117)
     - 99.3% (139/140)
   * - rtl/ioport
     - 100.0% (33/33)
     - 100.0% (78/78)
   * - rtl/maint
     - 100.0% (34/34)
     - 100.0% (68/68)
   * - rtl/memport
     - 94.1% (16/17)
     - 94.4% (17/18)
   * - rtl/regs
     - 100.0% (50/50)
     - 97.5% (39/40)
   * - rtl/snoop
     - 100.0% (27/27)
     - 97.0% (64/66)
   * - rtl/tracker
     - 96.9% (158/163)
     - 97.6% (240/246)
   * - slice
     - 99.0% (620/626)
     - 98.7% (938/950)

The points still missed are:

* the Comp rows of a WriteBack from a holder that does not own the line and of an Evict of the Owned owner in the tracker's decision, which match the home-model points that stay at zero (`Cover points`_);
* the CompErr arm for an unsupported opcode in the tracker's decision and in the unknown-presence table, and the snoop-done error event of the tracker;
* the Unique(Q) write of an unknown-presence pass into the lost way, and the corrective pass that finds its line no longer live;
* a granted pair that goes back to the tail of the retry queue with retries left, which the rule that no head is retried while its pair is queued leaves unreachable;
* a link credit returned while the DAT-out or SNP-out count is full, a read and a write error of the memory port in the same cycle, a saturated per-code error counter, an unexpected RSP and DAT answer in one cycle, and a merge-credit count above the merge queue's size.

Over the top-level tests, unknown presence was reached 31 times for an Upgrade, 92 times for an Atomic, 13 times for a DMA read and 22 times for a DMA write, each checked by the home model.

It then prints the cover points with their hits: the home model's points (`Cover points`_), summed over every passing top-level test, and the SystemVerilog cover statements and covergroup bins, read from the merged data file because ``get_coverage()`` returns zero under Verilator. The SystemVerilog points are the six cover statements of the I/O port checker (the 32-burst quota reached, a W beat refused before its AW, SLVERR on R and on B, AW and AR taken in one cycle, and a last W beat). No covergroup is written in the RTL or the testbench. A home model point that stays at zero fails the run unless `Cover points`_ lists it with its reason.

CI time
=======

.ci/run runs lint, elab, formal and make test coverage side by side, and then make mutants. Every stage prints its wall time and its CPU time, which is the user and system time of all its processes. The runners below it split the CPU time further:

* dv/run_tests.sh gives the wall and CPU time of every testbench build and the CPU time of every test, and ``logs/times.txt`` in its build folder lists the tests by CPU time;
* dv/unit/run_unit.sh writes the CPU time of the build and of the run of every bench into ``cpu.txt`` in the bench's folder;
* make mutants writes the CPU time of every copy into ``cpu`` in the copy's folder, split into builds and test runs, and prints the sums.

Where the time goes
-------------------

We ran make test with LHN_JOBS=2 on commit c1eeb1b, which holds the sources of b296f47 with the CPU figures added, on the shared 8-core host while other builds and tests ran beside it (load average 25 to 47). A planted-fault copy was run by hand with dv/mutants/run.sh on the same tree.

.. list-table::
   :header-rows: 1
   :widths: 60 15 25

   * - part
     - CPU time
     - measured by
   * - 17 unit bench builds, the largest unit_filter and unit_filter_256 (102 s each), unit_ingress (78 s) and unit_regs (64 s)
     - 698 s
     - make test, cpu.txt of the benches
   * - 17 unit bench runs
     - 80 s
     - make test, cpu.txt of the benches
   * - 5 testbench builds: 4,096 sets (617 s) and 16 sets (609 s) with their C++ files compiled one by one for the planted faults, 256 sets (299 s), 16 sets with 16 agents and 32 trackers (239 s), 256 sets with 8 agents and 32 trackers (216 s)
     - 1,980 s
     - make test, dv/run_tests.sh
   * - 290 top-level test runs, the longest victim_policy_switch (33 s) and the ten adm_stress tests 226 s together
     - 1,352 s
     - make test, dv/run_tests.sh
   * - one top-level planted-fault copy (M30), every unchanged object from ccache, of which Verilator itself took 22 s
     - 35 s build, 1 s test
     - dv/mutants/run.sh M30

Builds take two thirds of make test, and most of a planted-fault copy is its own Verilator run, which ccache cannot save. No single test dominates the runs.

CPU time on this host is not independent of the load. The same testbench builds took 1.4 to 1.75 times less CPU time in the after-run below, at a load average of about 15, than under the load of the table above, and lint and elab, which no change touched, fell as well. Figures from different times are therefore compared only part by part, each against a part that did not change.

Changes
-------

* unit_filter called its step task, with the pipeline checks under it, from ten places in the test sequence, and a module task is inlined at every call, so the bench's C++ held ten copies of the checks (725,000 lines). One process now calls step for the number of cycles that the sequence hands it. The C++ fell to 272,000 lines and the build from 102 to 58 CPU seconds for each of unit_filter and unit_filter_256, measured under the same load. Both benches print the same counts as before and reach the same points, and the data files differ only in how often combinational blocks were evaluated. M07, M08 and M09 are still killed.
* unit_regs ran its APB access inline at 166 places (377,000 lines of C++). One process now runs the accesses, and the C++ fell to 26,000 lines. Its output is unchanged and M19, M20, M21 and M51 are still killed.
* A testbench build that runs at most two tests of the list is compiled at -O0. For the 256-set build (walker_share and config_registers_256) that took 147 CPU seconds against 299 at -O1, and walker_share ran for 56 CPU seconds against 14, with the same output and the same points.
* A planted-fault row runs its tests one at a time and stops at the first that kills it (`Planted faults in the tests`_). A row whose first test kills it no longer runs its second test, nor builds the second test's configuration when that differs.
* dv/run_tests.sh works out the build key of a test in the shell, without starting grep and cut several times for every line of the list.

We did not shorten any test. The runs are spread over many tests, and the largest group, the ten adm_stress tests, takes 226 CPU seconds. Halving them would save under two CPU minutes, and their fairness figure is the worst over every request of the run, so a shorter run checks fewer requests. No build was merged into another, because walker_share and config_registers_256 need 256 sets with 32 agents and 128 trackers, which no other build has. The 4,096-set and 16-set builds keep their files apart. That costs about 300 CPU seconds each in make test, and it saves more than that in the planted-fault copies, each of which then compiles one or two files.

After the changes
-----------------

We ran .ci/run on commit aeb3810 from a clean clone with an empty HOME, first on all 8 cores with nothing else running, then under taskset on two cores with the other six idle. The commit has 306 top-level tests and 88 planted faults, against 290 and 91 on b296f47, whose runs under the same conditions are given beside them. A later 8-core run on commit edfcf83, with 313 top-level tests, 90 planted faults and every test from random initial state, took 1,176 s and 106.1 CPU minutes (lint 45 s, test 547 s, elab 71 s, formal 102 s, mutants 629 s). It was not run on two cores.

.. list-table::
   :header-rows: 1
   :widths: 22 18 18 18 24

   * - stage
     - 8 cores, b296f47
     - 8 cores, aeb3810
     - 2 cores, b296f47
     - 2 cores, aeb3810
   * - lint
     - 31 s
     - 50 s, 0.7 CPU min
     - 47 s
     - 59 s, 0.5 CPU min
   * - make test coverage
     - 460 s
     - 630 s, 62.3 CPU min
     - 1,634 s
     - 1,700 s, 52.0 CPU min
   * - elab
     - 53 s
     - 82 s, 1.1 CPU min
     - 122 s
     - 103 s, 0.8 CPU min
   * - formal
     - 57 s
     - 119 s, 4.2 CPU min
     - 147 s
     - 168 s, 2.9 CPU min
   * - make mutants
     - 654 s
     - 645 s, 44.1 CPU min
     - 1,218 s
     - 1,211 s, 39.7 CPU min
   * - total
     - 1,117 s, 99.6 CPU min
     - 1,275 s, 112.4 CPU min
     - 2,852 s, 94.1 CPU min
     - 2,911 s, 95.9 CPU min

b296f47 printed only the total CPU time. In the 8-core run of aeb3810 the five testbench builds took 1,710 CPU seconds and the 306 test runs 1,361, the unit benches 567 and 74, and the planted-fault copies 2,383 in builds and 209 in test runs. The total did not fall. The 16 new tests and the RTL added since b296f47 (the candidate stages, the tracker split) came in with the changes, and how much each part added or saved was not measured apart. The planted-fault copies, each a Verilator run of the whole top, are now the largest part after the testbench builds. The two-core figure within 100 minutes is therefore shown on this host only (README, Known issues).

On commit 694ae8d (332 top-level tests, 91 planted-fault rows) the 8-core run from a clean clone with an empty HOME took 1,537 s and 142.2 CPU minutes: lint 49 s and 0.6, make test coverage 642 s and 63.6, elab 77 s and 1.1, formal 159 s and 6.1, make mutants 895 s and 70.7 CPU minutes. The planted-fault copies took 3,814 CPU seconds in builds and 245 in test runs over 89 copies. Three copies (M88, M90 and M91, all on top-level tests) took 634 to 659 s each, against at most 56 s for every other copy. We did not trace why.

