=====================
Louiseville-HN design
=====================

The slice is built around one in-order coherence pipeline that owns the snoop filter. Every request, re-pass and back-invalidation reads its filter set in P1, gets its decision in P5 and writes the row and dispatches its jobs in P6. Around the pipeline sit the units that hold a transaction while it waits: the hazard unit orders transactions on one line, the trackers keep their transient state, the snoop unit counts answers, the data buffer holds the line, and the memory port talks to memory. The ports, messages and outcomes are in the interface specification. This note describes how the RTL produces them.

Units
=====

::

      REQ in                                                       APB
        |                                                           |
        v                                                           v
    +---------+  candidate  +-------------+   job    +---------+  +------+
    | ingress |------------>|   tracker   |--------->|  snoop  |  | regs |--> irq
    |         |<------------|  P1 ... P6  |<---------|         |  +------+
    +---------+  P1 limits  | 128 entries |   done   +---------+   modes,
        |                   +-------------+           |     ^      status,
    credits out              |  |   |  |  |       SNP out   |      error log
                             |  |   |  |  +--> RSP out    RSP in, DAT in
    +---------+   insert,    |  |   |  |
    | hazard  |<-------------+  |   |  +---------------+
    |         |  release, wake  |   |                  |
    +---------+                 |   | CompData jobs,   | read and
                     lookup,    |   | line events      | write jobs
                     row write  v   v                  v
                       +--------+  +---------+  W, R  +---------+
                       | filter |  | databuf |<------>| memport |<==> AXI4 master
                       +--------+  +---------+        +---------+
                                     ^     |
                                  DAT in  DAT out

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Unit
     - Module
     - Job
   * - Request ingress and retry
     - lhn_ingress
     - Request credits, per-agent buffers, the P1 candidate, admission, Retry and CreditGrant
   * - Hazard and serialization
     - lhn_hazard
     - Line CAM over the trackers, per-line wait lists
   * - Snoop filter
     - lhn_filter
     - Four banks of set RAM, SECDED, lookup, victim choice, reset sweep
   * - Tracker and protocol engine
     - lhn_tracker
     - 128 trackers, the coherence pipeline, decisions, RSP out
   * - Snoop multicast and collection
     - lhn_snoop
     - Snoop flits, answer counting, dirty data and ownership
   * - Data buffer
     - lhn_databuf
     - 128 lines in four banks, SECDED, poison, merge, DAT out
   * - Memory port
     - lhn_memport
     - AXI4 master
   * - I/O-coherent port
     - lhn_ioport
     - AXI4 slave, DMA requests, same-ID order
   * - Atomics
     - lhn_atomic
     - ALU over one data flit
   * - Maintenance and registers
     - lhn_regs, lhn_walker
     - APB registers, modes, error log and counters, agent removal, filter flush, scrub, filter read window


Each boundary is a SystemVerilog interface with one modport a side, and lhn_top has flat ports. RSP in goes to the snoop unit (SnpResp, SnpRespFwded) and to the tracker (CompAck). DAT in goes to the data buffer (payload and line events) and to the snoop unit (the SnpRespData header counts as an answer).

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Interface
     - Between
     - Content
   * - lhn_ingress_if
     - ingress, tracker
     - One candidate request a cycle, with its set and bank. Back from P1: take, the bank written by P6, the sets in P2 to P6, and the count of free general trackers. Retry and CreditGrant flits from ingress to the RSP out arbiter.
   * - lhn_hazard_if
     - tracker, hazard
     - Insert at P1 (result at P4), release of the active tracker, unlink of a waiting back-invalidation, wake of the successor.
   * - lhn_filter_if
     - tracker, filter
     - Read at P1, lookup result registered at the end of P4, row write at P6 (way A installs or updates a line, way B changes a state word).
   * - lhn_snoop_if
     - tracker, snoop
     - Snoop job during P6, always accepted. The last answer of a job with the answer summary.
   * - lhn_dataout_if
     - tracker, databuf
     - CompData jobs. Line events when both flits of a message are stored (snoop data, write data, memory data, with poison and cancel). Atomic jobs at P6, the ALU's take of its operand and its completion.
   * - lhn_datin_if
     - tracker, snoop, databuf
     - The verdicts on the DAT-in flit in the buffer's input register: WriteData that the tracker expects, and whether it is an Atomic's operand, and SnpRespData that the snoop unit expects.
   * - lhn_mem_if
     - tracker, memport
     - Read and write jobs, write completions with their error.
   * - lhn_buf_wr_if, lhn_buf_rd_if
     - memport, databuf
     - R beats into the buffer, W beats out of it.
   * - lhn_dma_if
     - ioport, tracker, databuf
     - DMA candidates and their trackers, write release and read completion, W beats into and R beats out of the buffer.
   * - lhn_csr_if
     - regs, walker, all
     - Modes, init_done, tracker occupancy, the error-event ports (see `Registers and maintenance`_), the quarantine flag, and the removal state of every agent with the drain views of ingress and the tracker, and the agents that the snoop unit still owes flits or whose answers it expects.
   * - lhn_maint_if
     - regs, walker
     - Maintenance controls written by software (AGENT_EN, flush, scrub, read window) and the walker's status.
   * - lhn_walk_if
     - walker, tracker
     - One walker candidate for P1, its result at P6, and the reserved trackers in use.

Coherence pipeline
==================

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Stage
     - Unit
     - Work
   * - P1
     - tracker
     - Select one pass among the re-pass queue and the entries of the candidate stages. Allocate the tracker and its buffer line for a new request. Hazard insert. Filter read to the set's bank.
   * - P2
     - filter, hazard
     - RAM read. Hazard line compare.
   * - P3
     - filter, hazard
     - RAM output register. Hazard list update.
   * - P4
     - filter
     - SECDED decode of 16 tag words and 16 state words, tag compare, free way, victim candidate. The lk_* results are registered. The hazard insert result (active or waiting, predecessor) reaches the tracker and travels on with the pass.
   * - P5
     - tracker
     - Decision from the request, the lookup, the modes and the hazard result carried with the pass: snoop targets, memory jobs, responses, new entry, victim. A lookup with unknown presence takes the decision of lhn_tracker_unknown instead of the table (see `Unknown presence`_). A pass whose tracker waits on the line is dropped here.
   * - P6
     - tracker, filter
     - Row write. The filter merges way A and way B into the row it holds from P4. Snoop, memory, data and response jobs are dispatched.

P1 reads only registers of the tracker. Ingress, the I/O port and the walker each load their candidates into a candidate stage of two entries inside the tracker (lhn_tracker_cand). The load valid comes from the source's own register, and the stage's ready means that at most one entry is held, taken from the stage's valid flags. A stage that P1 empties by one entry a cycle therefore takes a new one in the same cycle, and a source still enters one candidate a cycle. One register per source, with a ready from tracker registers, would refill only every other cycle: 0.5 passes a cycle against the 0.9 that streaming reads with their Evicts need (review finding PR1). P1 reports a take or a give-back to the source in the next cycle, from a register. No path runs from a register of another unit through P1, and no take reaches a source in the cycle of its choice.

P1 takes one pass a cycle. Tracker re-passes and back-invalidation passes go first, then the ingress and DMA entries, which take turns when both could enter, then the walker entry. A walker entry that has waited 8 cycles in its stage (9 with its load) goes ahead of all of them. The older of the two ingress entries goes first, and the DMA stage is taken in load order only. An entry is taken only when two conditions hold: its bank is not written by P6 in this cycle, and its set differs from the sets of all valid passes in P2 to P6. There is no forwarding. The interlock guarantees that every pass reads a row that already contains the writes of all older passes on the set. Ingress computes the set when a request arrives and every entry carries its set and bank, so P1 chooses among all entries by bank and interlock, and a busy bank never stalls the pipeline while another entry can go.

Ingress owns the pool of general trackers (see `Ingress and retry`_). It reserves a tracker when it loads a fresh request or a DMA candidate, and a resend uses the tracker promised to its grant. P1 therefore checks only the set, the bank and removal. An ingress entry is given back when its agent is in removal and its opcode is refused there, or when the set interlock has held it for 8 cycles, so it never holds the other agents back. A DMA entry is never given back (see `I/O-coherent port`_).

The DMA and walker stages are built in order (parameter IN_ORDER of lhn_tracker_cand). They look only at the take of entry 0, which is always the older entry, and the stage checker asserts that P1 never takes or gives back their younger entry (a_in_order). The tracker checker keeps its own copy of the DMA loads and compares every DMA take with the oldest of them (a_dma_load_order). This order is required. The pipeline model deadlocked when P1 could take the second write of a same-ID pair on one line ahead of the first, since the second write then became active on the line and waited for the first, which waited behind it (Protocol model checking, Findings).

The stage adds a cycle to every new request. On an idle slice the REQ flit is in the input register in cycle 0 and in the candidate stage in cycle 1, the request passes P1 to P6 in cycles 2 to 7, and the P6 register drives the first snoop flit on the SNP port in cycle 8. This is the limit of the interface specification, so nothing more can be added on this path. It holds only because ingress loads the request of an idle agent straight from its input register and P6 forms the first snoop flit itself (see `Snoop unit`_).

Every pass reads the filter. A pass writes its row at P6 only when it changes an entry or when a single-bit error was corrected.

Filter banks
------------

The filter has four banks, selected by set[1:0]. Each bank is a one-port RAM with FILTER_SETS/4 rows, and one row holds the 16 ways of a set (84 bits a way at full size). A bank does one read or one write a cycle, which is why P1 avoids the bank that P6 writes. The set index folds the tag into the low bits through (1 + x), so that one slice's lines spread over all sets whatever the chip's slice hash (see the interface specification).

After reset the filter writes zero to one row of every bank a cycle, and it raises init_done when the sweep ends. A zero row is a valid code word of Invalid entries.

A tag word that fails SECDED quarantines its way until reset. The filter keeps the quarantine in the RAM itself: when a pass writes the row back, it encodes every uncorrectable tag word (and every uncorrectable state word that the pass does not rewrite) afresh and inverts its two lowest check bits, so the word decodes as uncorrectable again at every later lookup until the reset sweep clears it. This needs no table of quarantined ways. A way A write is the only write that encodes a new tag, and the filter checker asserts that it never lands on a way whose tag word was uncorrectable at P4.

P4 classifies every way once: a way with a lost tag word is never matched, free or a victim, and a way with a good tag and a lost state word matches its line but is never free or a victim. The lookup result then carries ``lk_unknown``, set when the line's own way has a lost state word, or when no good way holds the line and some way of the set is quarantined. A good entry for the line wins over a way with a lost state word, so a stale tag left in a broken way does not hide it.

Every pass that reads a lost or corrected word reports one event on ``csr.err_filter``, registered with the lookup result at the end of P4: an uncorrectable tag first (with the line looked up), then an uncorrectable state word, then a correction (both with the line of the lowest way in that class). The tracker sends the requester and the tracker number with the P1 read (``rd_agent``, ``rd_trk``), and the filter carries them to P4 for the event. Back-invalidations send agent 0.

The removal logic needs to know whether any way is quarantined, so the filter keeps a sticky flag, ``csr.flt_quarantined``. The first lookup that sees an uncorrectable tag word sets it, and only reset clears it, together with the sweep that removes the quarantine from the RAM. The flag only knows words that some pass has read, so it is complete for the sets that a walk has visited.

Victim choice runs in P4 over the non-evicting, non-quarantined ways with a good state word. Policy 0 prefers an entry with one sharer, then any entry, with ties broken by a rotating pointer. Policy 1 takes a way from an LFSR. Values 2 and 3 act as 0. A free way is always used before a victim.

Hazard unit
===========

The hazard unit holds the line address of every allocated tracker in a 128-entry CAM, with an active flag, a next pointer, a previous pointer and a tail flag per tracker. The entries of one line form a list in arrival order, headed by the active tracker. An insert on a line with no tracker makes the new one active. Otherwise the new tracker is linked behind the tail and waits. A back-invalidation is inserted with ins_behind_active: it is linked right behind the active tracker and in front of the waiting ones. A release makes the successor active and wakes it for a new pass. A waiting back-invalidation that finishes without becoming active is unlinked. It always sits right behind the active tracker, so its predecessor is known.

An insert goes through three stages, so that no stage holds more than one of the wide steps:

.. list-table::
   :header-rows: 1
   :widths: 10 60 30

   * - Stage
     - Work
     - Expected depth
   * - P1
     - The insert (tracker, line, ins_behind_active) is registered.
     - none
   * - P2
     - The line is compared with the 128 linked entries and the match vector is registered. The line is written into the tracker's entry, which stays unlinked.
     - 42-bit equality, about 10 two-input gate levels
   * - P3
     - Releases and unlinks of the cycle are applied. The match, less every tracker released or unlinked since the compare, selects the predecessor: the tail, or the active tracker for a back-invalidation. The predecessor is encoded, its next pointer read, and the lists written. The result is registered.
     - about 40 two-input gate levels
   * - P4
     - The result (ins_rsp_active, ins_rsp_pred) reaches the tracker.
     - none

A release or an unlink presented while the insert is in P1, P2 or P3 is folded into its result, as if it had come before the insert. The insert then links behind the released tracker's successor, or becomes active if the line empties. A release of the predecessor from P4 on is not in the result. The new tracker gets the wake one cycle after that release, at P5 at the earliest.

The compare sees linked entries only. Every insert (agent request, back-invalidation, DMA request, atomic, and later walker work) also looks up its filter set, so the set interlock of P1 keeps a second insert on the line out of P1 until the first has left P6. Two inserts on one line are therefore never in the unit together, and no bypass between inserts is needed. The hazard checker asserts this spacing. It holds for the line lists only. Same-ID order of DMA writes is kept by the I/O port (finding HR2 of the design review).

P5 acts only on the result carried with the pass, never on a flag read again at P5. A tracker that becomes active after its link does so through its wake and a new pass, so it is decided exactly once (finding HR1). A back-invalidation record takes the same result when it arrives at P4. It also notes a release of its predecessor in that cycle, because that release is not in the result and the wake follows a cycle later, and the back-invalidation must not unlink in between. A back-invalidation pass that made no insert carries the active flag of its record, read at P1. A wake that comes later sets a new pass if the entry is not installed yet, and otherwise lets the back-invalidation release the line.

Trackers
========

Trackers 0 to 123 are general and serve agent and DMA requests. Trackers 124 to 127 are reserved for back-invalidations (and later walker work), so that a full filter set can always make progress. P1 allocates the lowest free general tracker. Tracker n owns data buffer line n and AXI ID n, so data never waits for buffer space and memory responses need no lookup.

A tracker holds the request, the set and way of its entry, the expected entry, its outstanding work (snoop answers, memory read data, memory write response, WriteData, CompAck, CompData sent) and, for a read that took a victim, the victim way and a flag that its entry is installed. Static fields (request, line, set) go into a register file. The line is released to the hazard unit when the rules of the interface specification are met.

A CompAck or a WriteData counts only if its tracker waits for it and its sender is the requester recorded at allocation. The requester field is a register a tracker, read by the tracker number of the message, so the check is a multiplexer and a 5-bit compare. CompAck is checked as it arrives on RSP in. WriteData is checked as it arrives on DAT in (see `DAT in and RSP in`_), and the buffer stores only the WriteData that the tracker expects, so its line event needs no check. Any other CompAck or WriteData is logged as ERR_UNEXPECTED with its sender and tracker, and leaves the tracker unchanged. A done report of the snoop unit for a tracker that does not wait for answers is logged in the same way. The three checks report on error-event ports of their own (``err_tracker_ack``, ``err_tracker_data``, ``err_tracker_done``).

Tracker modules
---------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - lhn_tracker
     - Connections of the two partitions below and of the tracker's interfaces, with no logic of its own
   * - lhn_tracker_pipe
     - P0 pass arbiter, the static-field register file, the candidate stages, P1 selection and allocation with a copy of the reserved victim lines and sets, the take reports, the DMA quota, stage registers P2 to P5, P1 interlock, and the valids of the P6 filter write and of the snoop and atomic jobs (layout partition)
   * - lhn_tracker_state
     - The table, the merge and atomic credits, the jobs and RSP out, with the free count for ingress, the busy agents and the reserved frees for the walker (layout partition)
   * - lhn_tracker_cand
     - Candidate stage of one source: two entries, the ready, and a count of the cycles an entry was held
   * - lhn_tracker_p5
     - P5 choice among the decision modules (lhn_tracker_decide, lhn_tracker_dma, lhn_tracker_unknown, lhn_tracker_walk) and the P6 action register
   * - lhn_tracker_table
     - Entry flags, event decoding, the verdict on WriteData, the job and pass request vectors, and the busy test of every tracker
   * - lhn_tracker_binv
     - Records of the four reserved trackers
   * - lhn_tracker_fields
     - Requester, transaction and response fields, and the log of unexpected messages
   * - lhn_tracker_release
     - Release arbiter, unlink of back-invalidations, free vector, and the rd_ready and wr_ready reports with their flags
   * - lhn_tracker_merge
     - DMA merge credits and the wake of parked writes
   * - lhn_tracker_atomic
     - Atomic credits and the GoWrite offers of Atomics to RSP out
   * - lhn_tracker_jobs, lhn_tracker_rsp
     - Memory and CompData jobs with the line register file, and RSP out

DMA requests
------------

A DMA candidate comes from the I/O port with its line, set and bank. It is loaded into the DMA stage when the stage holds at most one entry, ingress has set a tracker aside for it (see `Ingress and retry`_), and fewer than 32 DMA trackers are held or staged. The held count is registered, so the tracker taken in the cycle before and the staged entries are added to it. The port also counts its bursts and stops at 32, so the tracker's limit is a second guard that the checker asserts. P1 takes the older DMA entry with the lowest free general tracker when its set and bank are free and it is not the ingress entries' turn, and reports the tracker to the port in the next cycle (alloc_valid, alloc_trk).

The allocation of a DMA write gives the tracker's buffer line a byte-mask entry with an empty mask. The static fields carry a DMA kind (read or write), and P5 sends a decision pass of a DMA tracker to lhn_tracker_dma instead of lhn_tracker_decide. Corrective passes and back-invalidations are decided as for agent requests. The decisions follow the DMA table of the interface specification:

* A read sends SnpData to the owner of a Unique or Owned entry and reads memory only if the owner answered without data. Otherwise it reads memory at once. It never allocates and leaves the entry unchanged. An owner that answers I (from a pending WriteBack) is removed by a corrective pass, and its dirty data is written to memory by the read.
* A write decides only after its last W beat is in the buffer, because the snoop type depends on the strobes. A pass that finds the write active without its data is dropped and the tracker is parked. The data event then sets a new pass. The buffer reports the event with a full flag, and a full-line write sends SnpInvalidate to every holder while a partial write sends SnpUnique. The entry is written Invalid, or a tombstone when evicting, in the first decision pass, which also wakes the back-invalidation of the line. The memory write follows the last answer.

The tracker reports to the port on the release arbiter, one event a cycle:

* A read releases its line once the data is in the buffer, the answers are in and any memory write has its B response. The release is reported as rd_ready. The tracker stays allocated, without its line, until the port sends rd_done after the last R beat.
* A write that has its memory B response is reported as wr_ready with the B error. It releases its line and frees only on wr_release from the port, which sends it in same-ID order. Nothing before the release waits for the port, so a same-ID chain never keeps a back-invalidation waiting.

Eight flags a tracker serve this: read, write, waiting for data, data in, full line, parked, ready sent and order received, plus the memory B error. The release arbiter, the read and write kinds, the two report flags and the B error sit in lhn_tracker_release (see `Tracker modules`_).

Merge credits
^^^^^^^^^^^^^

Snoop data for a DMA partial write is merged into its line by the data buffer, which takes each such flit off the DAT-in head into a merge queue of 2 x DMA_MERGE_LINES flits. DAT in cannot be stalled, so the tracker keeps the queue from overflowing with DMA_MERGE_LINES credits (lhn_tracker_merge). A partial write takes a credit at P5 when it snoops a holder that may answer with data, that is, the owner of a Unique or Owned entry, or U under unknown presence. Full-line writes, reads, and partial writes that find a miss or a Shared entry take none.

A write that needs a credit and finds none is not decided. The pass writes nothing, and the tracker waits with a parked flag. The credit returns in the cycle that the tracker has both the snoop unit's done and the buffer's line event for the snoop data (or done without data). The buffer sends that event only after the merged flits are written, so they have left the queue. Every returned credit wakes one parked write, chosen round-robin, so a parked write takes no pass until a credit is free. A return that comes while a write is between its P5 decision and its parked flag is kept as an owed wake, and owed wakes are dropped when no write waits. A woken write that loses the credit to a newer write parks again, and that write's return wakes the next one.

One credit covers one line because a transaction gets at most one data answer. E, M, O and a WriteBack that has not been cancelled are held by at most one agent at a time, because every transaction that grants ownership snoops the previous owner (or U). An agent whose WriteBack was cancelled by an earlier snoop holds the line in I, so it answers SnpUnique without data even under unknown presence. S holders answer SnpUnique with SnpResp.

The checker asserts that the credit count stays within 0 and DMA_MERGE_LINES, equals the number of trackers holding a credit, and that a tracker holding a credit is never freed.

Atomics
-------

P1 allocates a tracker for every Atomic and inserts it in the hazard unit, so that a misaligned or unsupported one also waits for its turn on the line. Its decision is CompErr, with no lookup result used and no entry written, and the line is released once the CompErr is sent. A legal Atomic is decided as follows:

* On a hit with holders, SnpUnique goes to every holder, the requester included, and the memory read waits for the answers as with mrd_if_nodata. Without holders, or on a miss, the memory read is issued at once.
* A hit entry is written empty at P6 (Invalid, or a tombstone when evicting, which wakes the back-invalidation). A miss allocates nothing.
* The data buffer gets the operation, and GoWrite, write_back and the WriteData wait are recorded in the tracker.

GoWrite waits until the line is in the buffer, that is, until the answers and the data event are in and no memory read is pending, and until an atomic credit is free (below). The atomic done from the buffer stands for the WriteData, and the memory write of the whole line follows it. The line is released after the B response, as for a WriteBack.

Atomic credits
^^^^^^^^^^^^^^

The ALU cannot stall, and its old values leave only with DAT-out link credits. An operand that found the ALU full would therefore wait on the mesh, and DAT in would wait with it. We reserve the room before the agent may send the operand, in the way the merge credits reserve the merge queue. lhn_tracker_atomic keeps ATOMIC_CREDITS (13) credits. An Atomic takes one when its GoWrite wins the RSP-out arbiter, and the credit returns when the ALU takes the operand from the buffer's operand queue (``at_take``). The buffer moves an operand off the DAT-in head into that queue in the cycle it reaches the head. The queue has one entry a credit, so it never refuses an operand, and the operand waits there for the ALU instead of at the head.

While no credit is free, the GoWrite requests of Atomics are masked out of the RSP-out arbiter, and every other tracker response and the ingress messages are offered as before. A returned credit unmasks them, and the arbiter picks one of the waiting Atomics in its round-robin turn. Such an Atomic is parked without a flag of its own. Its decision is made and only its response waits, so it needs no pass and no wake. RSP out sends one flit a cycle, so at most one credit is taken a cycle, and the mask is a single AND on the request vector in front of the arbiter.

We chose credits over the two alternatives:

* A deeper operand queue without credits. Every general tracker can hold an Atomic with GoWrite sent, so only a queue of 124 operands would be safe.
* Holding the GoWrite until the ALU has room. The room is taken when the operand arrives, a mesh round trip later, and other operands can take it first.

A credit covers the GoWrite on RSP out, the agent's WriteData and the wait in the operand queue. When DAT out is held, four old values fill their queue, up to 13 operands wait in the operand queue, and later GoWrites wait for a credit, while DAT in keeps flowing.

We size the credits to the time a credit is held, so that they do not hold Atomics back below the rate that the rest of the slice allows. Every Atomic writes its whole line to memory in two W beats, so no mix of Atomics completes faster than 0.5 a cycle. The operand queue's bank port and the ALU take at most one operand a cycle, and the ALU's room in its two queues of four, held for at least six cycles from the target read to the write-back, allows two in three cycles. DAT in carries one flit a cycle, which is two flits an Atomic when half of them bring snoop data. With no wait for a link, a credit is held for:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Cycles
   * - RSP-out grant to GoWrite on the port
     - 1
   * - GoWrite to the operand on DAT in, with the testbench's agent model (0 to 6 cycles through the mesh each way, the operand sent in the cycle GoWrite arrives, one register)
     - 1 to 13, 7 on average
   * - DAT in to the ALU's take (input register, DAT-in FIFO, operand queue, target read)
     - 4
   * - the target read's wait for its bank, a round-robin over nine ports
     - 0 to 8
   * - hold
     - 6 to 26, about 12 on average

At 0.5 Atomics a cycle and a hold of *h* cycles, 0.5 *h* credits are in use on average (Little's law). The mean hold of 12 cycles needs 6, but holds spread from 6 to 26 cycles, and with 6 or 7 credits a run of long round trips can take all of them while further GoWrites are due. We size to the longest hold, 0.5 x 26 = 13 credits, so that Atomics at the memory port's rate find a free credit as long as the mesh keeps to those delays. A longer wait on the mesh, for example behind snoop data on DAT in, lengthens the hold and can still use up the credits.

atomic_throughput (make test) measures the result. With 13 credits the slice completes 0.443 Atomics a cycle in the CI run of the release (0.444 in the run that sized them), against 0.284 with four, and DAT in carries 0.82 flits a cycle. A credit is now held 26.4 cycles on average, because the operand waits 15.4 cycles from DAT in to the ALU's take, at the target read's bank port and for room behind the ALU, instead of waiting for a credit before its GoWrite. More room does not raise the rate. Runs by hand of the same test with 20 credits, and with 13 credits and eight entries in the write-back and old-value queues, gave 0.435 and 0.436 Atomics a cycle.

The cost is in the operand queue, which holds one operand of 281 bits a credit: 3,653 bits of flops for 13 entries against 1,124 for four. The credit count and the queue's count grow from three bits to four. The tracker's held vector has a bit a tracker whatever the count. make synth-layout LAYOUT_UNIT=databuf gives 2,536 more flops in the buffer's atomic path (9,192 against 6,656), and LAYOUT_UNIT=tracker one more flop. The worst setup slack of both units is unchanged.

The tracker expects the operand of an Atomic from the grant of its GoWrite, the grant that takes the credit, and not from the decision (the decision still sends the operation, size and offset to the buffer at P6). Only a tracker that holds a credit can therefore pass an operand to the queue. lhn_tracker_atomic_chk asserts that free and held credits add up to ATOMIC_CREDITS, that a GoWrite of an Atomic leaves only with a free credit and takes it once, that only a held credit returns, that a freed tracker holds none, and that the offer masks Atomics only, and only while no credit is free. The tracker_atomic proof of make formal holds the count, the GoWrite only with a credit and the offers of other responses at 16 trackers, more than the credits so that every credit can be held while an Atomic waits, with the RSP-out arbiter of lhn_tracker_rsp and a free operand take.

Victims and back-invalidation
-----------------------------

A read that misses in a set with no free way takes a victim in P5 when a reserved tracker is free. P6 marks the victim evicting with a way B write, records the way in the read's tracker, and allocates reserved tracker B with the victim line, set, way, the read's tracker R and R's new entry. R starts its memory read at once and holds its CompData until B reports that the entry is installed. Without a reserved tracker, or without a way that may be taken, R re-passes later.

B enters P1 through its own pass, like any re-pass, and inserts itself behind the victim line's active tracker. It looks up the victim's set, which is the set of every request on the victim line, so the set interlock spaces it from those requests and each sees the other in the CAM. In every pass, active or not, B checks its way:

* When the way no longer holds the victim line, or holds a tombstone, B writes R's entry into the way (way A), tells R, unlinks itself (or releases the line if it is active) and frees its tracker.
* When B is active and the victim has holders, B sends SnpUnique to every holder and writes R's entry in the same pass. It keeps the victim line until the answers are in and any dirty data has its memory B response.
* When B is waiting and the victim has holders, the pass is dropped.
* When the way is quarantined, B frees itself without snoops and without a write, and gives R a pass of its own to pick a way again (see `Unknown presence`_).
* When the victim's state word is lost, B waits until it is active, then sends SnpUnique to U (below) and writes R's entry, which also repairs the word.

Any pass that leaves an evicting entry without holders writes a tombstone (evicting, Invalid) and wakes the B of that line, found by a 4-way compare against the reserved trackers' victim lines. This covers an Evict or WriteBack of the last holder, a DMA write or an Atomic. A DMA write held for same-ID order therefore never keeps a back-invalidation waiting, and the four reserved trackers are always freed by work that does not depend on other reads.

Corrective passes
-----------------

P5 writes the entry that the expected answers give. When the snoop unit's summary differs from the expectation (an agent answered I, or a clean E owner answered S under KeepDirty), the tracker queues one more pass after the last answer. That pass rewrites the entry from done_keep and done_owner, keeps the evicting flag, writes a tombstone if the entry became empty while evicting, and only then releases the line. Dirty data at the home that no agent keeps or takes produces a memory write from the same tracker.

A corrective pass that finds the entry's state word lost, or the line missing in a quarantined set, writes nothing. The answers only say which snooped agents dropped their copies, which cannot be applied to an entry that is not known, and the next transaction on the line gets unknown presence and rewrites the word.

Unknown presence
----------------

lhn_tracker_unknown sits beside lhn_tracker_decide at P5 and decides every pass whose lookup gives unknown presence, so the table module keeps only the rows of known entries. The pipe takes its action instead of the table's when it reports ``take``. It takes an active decision pass of ReadShared, ReadUnique, Upgrade, WriteBack, Evict and a legal Atomic, a corrective pass, and a back-invalidation whose victim way is quarantined or has a lost state word. An illegal Atomic still goes to the table, which sends CompErr and writes nothing. A DMA decision pass with unknown presence is also taken here, ahead of lhn_tracker_dma.

U is ``mode.agent_enable`` (agents neither in removal nor out) or ``agent_unknown`` from the walker (removing agents not yet in out wait). The requester is not added on its own. A requester that is enabled, or in removal but not yet in out wait, is already in U, and a requester in out wait must not be snooped, although its late WriteBack or Evict can still be decided, because the agent goes out only after that request is answered. Such a WriteBack or Evict gets Comp(I) without snoops when U is empty. Every agent row sends SnpUnique to U and expects no forwarding. The rows set the tracker flags that the table rows already use:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Request
     - Tracker flags
   * - ReadShared
     - CompData(E) after the answers, memory read only without snoop data (mrd_if_nodata), CompAck. The requester does not take dirty ownership, so dirty data also goes to memory.
   * - ReadUnique, Upgrade
     - As ReadShared, but takes_dirty, so dirty data turns the grant into M and no memory write follows.
   * - WriteBack, Evict
     - Comp(I) after the last answer, no GoWrite. A snooped WriteBack, the requester's own included, hands its data as SnpRespData, which goes to memory.
   * - Atomic
     - GoWrite once the line is in the buffer, as for an Atomic with holders.
   * - DMA read
     - dma_data and mrd_if_nodata. Dirty data is written to memory, because nobody takes it.
   * - DMA full-line write
     - mwr_todo with SnpInvalidate, after the last W beat.
   * - DMA partial write
     - mwr_todo with SnpUnique, after the last W beat and with a merge credit.

A DMA request has no requester among the agents, so its targets are U alone. When U is empty, a read reads memory at once and a write sends no snoop and takes no credit. A DMA write that has no data yet, or no merge credit, parks as it does for a known entry and writes nothing.

The final entry is Unique(Q) for an agent read and empty otherwise, DMA requests included. A lost state word is rewritten through way B, and its evicting flag is set when a reserved tracker that has not installed its entry names this set and way. Such an entry left empty is a tombstone and wakes its back-invalidation. In a quarantined set a read writes Unique(Q) into the free way if the lookup found one, and otherwise nothing. No victim is taken, so the read never re-passes and CompData does not wait for an install.

A read whose back-invalidation found the victim way quarantined gets one more pass, marked ``install`` and taken by this module whatever the lookup says. The read missed when it was decided, so its entry is Unique(Q), and its set now has a quarantined way, so the pass follows the rule above: the free way if the lookup found one, and otherwise no entry. The pass sets inst_ok in the table, which lets CompData go, and sends nothing else. The victim line needs no snoop, because it now misses the good ways of a quarantined set and every later request on it snoops U.

Snoop unit
==========

The snoop unit takes one job a tracker (opcode, 32-bit target vector, line, keep_dirty, forward fields) during P6 and stores it by tracker number, so it never refuses a job. It sends one snoop flit a cycle when it holds an SNP link credit. Jobs go in arrival order, and within a job the targets go lowest agent first. When the unit is idle and holds a credit, the first flit of a new job is loaded into its output register at the end of P6 from P5's target vector, so the flit is on the SNP port at cycle 8 after the REQ flit.

Per tracker the unit counts the expected answers and collects: the agents that answered S or O, the agent that answered O, whether data came, whether it was dirty, whether CompData was forwarded, and whether the forwarded copy was dirty. SnpResp and SnpRespFwded count on RSP in, and SnpRespData counts on the header of its idx 1 flit once its idx 0 flit has opened the answer (see `DAT in and RSP in`_). After the last answer it reports done to the tracker, which also waits for the buffer's line event before it uses snooped data.

An answer counts only if the bit of its sender is set in the tracker's vector of expected answers, so an answer from an agent that was not snooped, or to a tracker without a job, is logged as ERR_UNEXPECTED. So is a SnpResp from an agent whose data answer is open. The unit also logs RSP in flits with opcode 3 as ERR_BAD_OPCODE. RSP in and DAT in report on error-event ports of their own (``err_snoop_rsp``, ``err_snoop_dat``), two cycles after the flit.

A SnpRespData flit that neither opens nor closes an answer is stray. We count stray SnpRespData messages by the rule that the tracker uses for WriteData (see `Stray WriteData count`_), with records of the snoop unit's own:

* A stray idx 0 flit is logged and writes the record of its tracker number with its sender.
* A stray idx 1 flit from the sender in the record is dropped without an event and clears the record. A stray idx 1 flit from any other agent is logged.
* Any other SnpRespData flit of the recorded sender to that tracker number, an expected one included, clears the record.

An idx 0 flit beside a SnpResp of the same agent for the same tracker, and an idx 0 flit to a tracker whose answer is open, are stray, so they are logged at once. A new job leaves the records alone. The records take 768 flops at full size and 256 at the layout size, where each record also keeps the two tracker-number bits above the index. They are read by the registered tracker number and feed only ``err_snoop_dat`` and themselves, so the verdict to the buffer does not wait for them. As for WriteData, a message counts twice only when its flits interleave with another message to a tracker number with the same low bits, which the interface specification allows (Errors). A stray message that interleaves with its sender's own data answer to the same tracker is such a case, because the idx 1 flit of the answer clears the record. The slice cannot tell the two messages apart, because their flits carry the same agent and tracker.

lhn_snoop_chk keeps its own copy of the rule, a note per record slot holding the full tracker number and the sender, and asserts every event on ``err_snoop_dat`` against it. The snoop proof of make formal holds both error ports of the unit against its reference at 4 trackers and 4 agents, for answers to tracker numbers below 4. unit_snoop sends lone idx 0 and idx 1 flits, interleaved stray messages, and idx 0 flits to open answers and beside a SnpResp, and stray_snpdata_lone_idx0 sends a lone idx 0 flit at the top.

Data buffer
===========

The buffer has 128 lines of two flits, with line n belonging to tracker n. Flit storage is split into four one-port banks selected by (tracker bit 0, flit idx), so the two flits of one line sit in different banks. Each 64-bit word carries SECDED (72 bits) and a poison bit. Writers are DAT in, memory R, the AXI slave W and the atomic unit. Readers are DAT out, memory W, the AXI slave R and the atomic unit. Each bank serves one access a cycle, and small FIFOs in front of the writers that cannot be stalled (DAT in) absorb bank conflicts. Memory R may be held with RREADY.

Each bank has one SECDED decoder behind its read port. A bank's row goes to one reader a cycle, so every reader takes the checked row, poison and per-word error flags of the bank it read in the cycle before, and no reader has a decoder of its own. A double-bit error poisons its word. Every corrected word is logged as one ERR_BUF_CE event and every uncorrectable word as one ERR_BUF_UE event, so a flit read with two corrected words and one uncorrectable word gives three events. The buffer has two error-event ports to the register block. Every bank reader (DAT out, memory W, AXI R, the atomic target read and the merge read) has a two-entry queue of the flits it read with marked words, each entry holding the flit's corrected and uncorrectable word masks with its tracker and agent. A reader stops reading while its queue holds a flit, so no event is lost when several readers mark words in one cycle. The five queues share the reader port (``err_databuf``) through a round-robin that moves on every grant. A granted head gives one event a grant, its uncorrectable words first, and pops with its last word. The log's first-event capture therefore takes ERR_BUF_UE for a flit that has both kinds, as it did when a flit gave one event. A head is passed over at most four times between its own grants and gives at most four events, so it leaves within 20 cycles (a_head_leaves in the databuf_evt proof). A reader holds at most two queued flits (the second from a read granted in the cycle before the first one arrived), so it waits at most 2 x 4 x 5 = 40 cycles in a row (a_err_wait_bound in the data buffer checker). The memory W reader marks only the words that its strobes use, as it poisons only those. A DAT-in flit with a bad opcode (CompData or opcode 3) is dropped and logged as ERR_BAD_OPCODE. DAT in cannot wait, so its event is registered straight onto a port of its own (``err_databuf_din``) two cycles after the flit. A stream of malformed flits on every cycle thus leaves the readers' turns alone. One shared port could not bound the readers' wait, because DAT in can bring an event in every cycle and its events would have to queue without bound. When both flits of a message are stored, the buffer reports a line event to the tracker (snoop data, write data or memory data, with poison, cancel and the agent of a DAT-in message).

The memory R beats and W flits pass through lhn_databuf_mem. The DMA path sits in lhn_databuf_dma, and its merge pipeline in lhn_databuf_merge. The pipeline keeps a DMA-write flag for every line and a 64-bit byte mask for each DMA write line. Partial data merges by read-modify-write under the mask, because the RAM has no write mask. W beats and SnpRespData flits of DMA write lines enter the pipeline in one order, one a cycle, and pass four stages:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Stage
     - Work
   * - Issue
     - The flit's mask decides the operation, and the mask is updated at once, so the next operation on the flit sees it. The operation enters the request stage.
   * - Request
     - An operation that merges requests the merge read port from the head of a two-entry stage and reads its flit in the cycle of the grant. An operation without a read leaves the stage at once.
   * - Merge
     - The stored flit is decoded and merged with the new bytes. The result goes into a three-entry FIFO.
   * - Encode
     - The merged flit is encoded into a register.
   * - Write
     - The flit is written through the merge write port, and the operation retires. Operations retire in issue order.

W beats from the port wait in a two-entry W beat FIFO in front of the issue stage, which adds one cycle between the port's bw_valid and the earliest issue of the beat. bw_ready is the FIFO's not-full flag, and two entries keep one beat a cycle. We registered this crossing because the combinational path from the W engine's burst slot through the entry lookup, the mask read and the merge read-port grant, back into the W engine and on into the same-ID order unit, was the worst setup path of make synth and missed 333 MHz.

* A W beat whose flit has an empty mask needs no read, so a full-line burst streams one beat a cycle. Otherwise the beat's bytes replace the stored bytes under its strobes.
* After the last beat of a burst is written, the buffer reports a DMA data event with a flag that the mask covers all 64 bytes.
* A SnpRespData flit for a DMA write line leaves the DAT-in head in the cycle it reaches it and waits in the merge queue (2 x DMA_MERGE_LINES flits), so DAT in never waits for a merge. The queue goes ahead of W beats at issue. Its bytes fill only the bytes that the mask leaves open. Dirty data sets the whole mask, which makes the memory write a full-line write. Clean data leaves the DMA's strobes in place.
* A word takes the poison of the snooped data unless the DMA wrote all eight of its bytes.
* Snoop data for a flit that the DMA wrote whole passes the pipeline without a bank access.
* The snoop line event is raised when flit 1 retires, so it follows the writes of both flits. It shares the event register of the DMA data event.

Up to four operations are in flight, each holding a slot from its bank read to retire. An operation without a read takes its slot when it leaves the request stage. The FIFO of merged flits has one entry less than the slots. An operation in the merge stage or in the encode register holds a slot too, and the encode register is empty only while the FIFO holds at most the flit merged in the cycle before, so a merged flit always finds room. The merge checker asserts that the slots equal the operations in the three places (a_slots_held) and that the FIFO never refuses a merged flit. An operation that reads its flit waits at the head of the request stage while an older operation on the same flit holds a slot, because that one has not written the flit yet. Every older operation has left the stage by then, so the slots are the only place to look. The merge queue needs no backpressure: the tracker lets at most DMA_MERGE_LINES partial writes that may receive snoop data wait for it, and each receives one message of two flits. The checker asserts that the queue never overflows.

R reads for the port enter a two-entry request FIFO, read the bank through a port of their own and leave through a four-entry answer FIFO, with room reserved before the bank is read. br_req_ready is the request FIFO's not-full flag, so the port never sees a bank grant in the cycle it is given, and two entries keep one read a cycle. The FIFO adds one cycle between a buffer read request and its answer. The DMA checker asserts that the ready is the FIFO's not-full flag and that every bank read is the oldest accepted request, with its tracker carried to the error event. We registered this crossing because the path from the merge queue through the merge read-port grant and the bank arbitration, back into the port's R engine and on into its read order queue, was the worst path of the placed slice (make place-slice). CompData flits for DAT out and flits for memory W wait in FIFOs of three entries, which reserve room in the same way. A flit holds its entry from the bank grant to its send or W handshake, two cycles later at the earliest, so three entries keep one flit a cycle. The memory-write path reads the strobes of its flit from the mask: all ones for a line that is not a DMA write, and the mask otherwise. A word without strobes is not checked and carries no poison, because a flit that no DMA beat touched was never written.

Byte masks
----------

At most 32 DMA trackers are held at once (the tracker's DMA quota), so the masks sit in a table of 32 entries of 64 bits, and every line keeps the 5-bit number of its entry beside its DMA-write flag. The table with its 64 empty flags, the entry numbers and the free vector take 2,784 flops, against 8,192 for a mask per line (an estimate from the RTL, see `Storage outside the RAM macros`_).

* An allocation with al_dma_write takes the lowest free entry, which a priority encoder finds in a 32-bit free vector, writes its number for the line and clears the entry's masks.
* wr_release from the I/O port returns the entry and clears the flag. The port sends it after the memory B response, so the memory write has read its strobes and every merge of the line has retired.
* The strobe read of the memory write goes through the entry number, which adds a 128-to-1 selection of 5 bits in front of the 32-to-1 selection of the mask.
* The mask read at issue uses an entry number that was looked up when the W beat entered its FIFO or the snoop flit entered the merge queue, so the issue stage has no selection by tracker. The entry of a line cannot change while its beats or snoop flits wait, because it is taken at allocation, before any of them, and returned after the memory write.

The table size is the DMA_LINES parameter of lhn_databuf_merge (32), which must match the tracker's DMA quota. The entries have no reset, because a line clears its entry when it takes it, and nothing reads an entry that no live line holds. The clear sets an empty flag for each flit of the entry, and a mask reads as zero while its flag is set. The first merge of the flit writes its mask and clears the flag. The 2,048 mask bits then have the merge update as their only write, and only the 64 flags take the allocation as a second one. The merge checker keeps the owner of every entry and asserts that an allocation finds a free entry, that a line takes and returns its entry once, that no two live lines share an entry, that the count of live lines and free entries adds up to 32, that every issued operation belongs to a live DMA write line and carries the entry number that the line holds, and that no operation of a line is in flight, in the request stage or past it, when it is released. unit_databuf_dma holds 32 write lines open at once and finishes them in random order, each release followed by a new line, so entries are reused while the others hold their bytes.

The merge event register shares the event port with DAT in and memory R. Its event goes when the others are idle or when its turn comes, and never ahead of a half-full DAT-in event FIFO.

CompData jobs from the tracker read both flits and send them on DAT out, one flit a DAT link credit.

The atomic path sits in lhn_databuf_atomic. The tracker sends the operation, size and addr[5:0] of an Atomic at P6, and the WriteData that the tracker judges to be the Atomic's operand (see `DAT in and RSP in`_) is taken as the operand. The operand does not write the line. It leaves the DAT-in head in the cycle it reaches it and waits in an operand queue of ATOMIC_CREDITS entries for room in the ALU (see `Atomic credits`_). The queue head reads the target flit through a bank port of its own, from the bank that the operand's own write would have used, and the buffer tells the tracker that the operand was taken. The decoded flit is registered, and in the same cycle the operand flit is read from its queue slot into the register stage beside it, so the operand needs no register between the queue and the atomic unit. The queue keeps the operand's header in a FIFO and its flit in the slot of the same number, which a push can reuse only from the cycle of that read on. The result flit waits in a write-back queue for its bank and is encoded when it leaves, so the queue holds no check bits, and the old value waits in a queue for DAT out, where it takes turns with the CompData flits. Its agent and txn come from the WriteData header. An old value has at most 16 bytes (a 16-byte CAS), the rest of its flit is zero, and it is poisoned as a whole, so its queue keeps 128 data bits and one poison bit an entry. When the result is in the bank, the buffer tells the tracker (atomic done). Both queues hold four operations, and room in both is reserved when the target read is granted, because the unit cannot stall. A target read that corrected or lost a word waits for its error event like the other bank readers, which holds the operand queue and never the DAT-in head.

DAT in and RSP in
-----------------

Neither channel can be held, so no wait on them may depend on a link credit or on an AXI port. RSP in has no queue. The snoop unit registers every SnpResp and SnpRespFwded and counts it in the next cycle, and the tracker takes a CompAck in the cycle it arrives, so the intake of RSP in never stops. DAT in is registered and written into the DAT-in FIFO of five flits. The FIFO keeps a flit as it came, and the head is encoded on its way to its bank, so the entries hold no check bits.

Every SnpRespData and WriteData flit is judged in the cycle after it arrives, while the buffer holds it in its input register. The snoop unit judges SnpRespData and the tracker judges WriteData, each on its own register of the flit's header, which it loads from the DAT-in port in the same cycle as the buffer. Their verdicts reach the buffer through lhn_datin_if. A flit that neither expects is dropped in front of the DAT-in FIFO. It writes no bank, enters neither the merge queue nor the operand queue, leaves the poison record of its line alone and raises no line event. Its message is logged as ERR_UNEXPECTED by the judge that dropped it, on that judge's own error-event port (``err_tracker_data`` or ``err_snoop_dat``), so the log and the buffer cannot disagree.

The judges take the two flits of a message together, so a line gets both flits of a message or neither:

* WriteData. A tracker expects WriteData from its requester from the grant of its GoWrite until the last flit of the message is judged: the idx 0 and then the idx 1 flit of a WriteBack, or the one operand flit of an Atomic, which goes to the operand queue instead of a bank. Each tracker keeps the idx of the flit that it waits for next, and an Atomic's decision sets it to addr[5], so an operand flit that names the other half is unexpected and the Atomic waits on. The wait ends at the verdict and not at the line event, so a second message from the requester finds it gone while the first is still in the FIFO. A flit before the GoWrite, from another agent, out of order, or to a tracker in the cycle of its allocation or release is unexpected. A stray message is logged once, at its first flit (see `Stray WriteData count`_).
* SnpRespData. The idx 0 flit from an agent whose answer the tracker still expects opens the tracker's data answer, and only that agent's idx 1 flit closes it and counts the answer. While the answer is open, every other SnpRespData flit to the tracker and a SnpResp from the same agent are unexpected. A SnpResp and an idx 0 flit of the same agent for the same tracker, judged in the same cycle, count on RSP in, and the data flit is dropped as stray. WriteData is judged by the tracker alone, and an Atomic's GoWrite leaves only after its snoops are answered, so an open answer never meets the operand. The unit keeps one open answer a tracker, because a transaction gets at most one data answer (see `Merge credits`_). A stray message is logged once, at its idx 0 flit (see `Snoop unit`_).

Each verdict is one lookup by the registered tracker number: the wait flags and the requester field in the tracker, the table of expected answers and the open answers in the snoop unit. It crosses to the buffer within the default port shares and adds no cycle to DAT in. lhn_tracker_chk, lhn_snoop_chk and lhn_databuf_chk assert the rule, the snoop proof of make formal holds the snoop unit's verdict against its reference, and unit_snoop, unit_databuf and unit_databuf_dma send stray flits into and between the messages that they check.

Stray WriteData count
^^^^^^^^^^^^^^^^^^^^^

A flit does not say how many flits its message has, so the tracker logs a stray WriteData at its idx 0 flit and remembers the sender. Every tracker number has a record of one bit and the sender's agent (6 bits, 768 flops at full size). The record is used as follows:

* A stray idx 0 flit is logged and writes the record of its tracker number with its sender.
* A stray idx 1 flit from the sender in the record is dropped without an event and clears the record. A stray idx 1 flit from any other agent is logged.
* Any other flit of the recorded sender to that tracker number, an expected one included, clears the record.

A release leaves the records alone, so a message whose tracker is released and reused between its two flits counts once. The record is read by the registered tracker number beside the requester field, and its result feeds only the error register and the record itself, so the verdict to the buffer is no deeper than before.

The count is one event a message for any number of stray messages of one agent open at once to different trackers, for lone idx 0 and lone idx 1 flits, and for messages at an Atomic's tracker. A lone idx 0 flit followed by a lone idx 1 flit of the same agent to the same tracker number is one message, because its flits need not come in consecutive cycles. When stray messages to tracker numbers with the same low log2(NUM_TRACKERS) bits interleave, a message can count twice, which the interface specification allows (Errors):

* The record holds one sender. When another agent's stray idx 0 flit reaches the same tracker number between the two flits of a stray message, that message counts twice.
* Two stray messages of one agent to one tracker number whose flits interleave count three times.
* In a reduced slice, a tracker number past the last tracker shares the record of the tracker with the same low bits, and the record keeps the high bits beside the agent (8 bits a record at 32 trackers). Messages open at once to two such numbers count as in the first case.

lhn_tracker_chk keeps its own copy of the rule, a note per record slot holding the full tracker number and the sender, and asserts every event on ``err_tracker_data`` against it. stray_writedata_split sends interleaved messages and lone flits of both kinds to idle trackers, and a message whose tracker, an Atomic's, is released between its flits.

The table lists every condition that can hold the head of the DAT-in FIFO.

.. list-table::
   :header-rows: 1
   :widths: 18 12 46 24

   * - Condition
     - Bound
     - Reason
     - Checked by
   * - ALU room for an atomic operand
     - 0 cycles
     - The operand leaves at once for the operand queue. Every operand in that queue or on its way belongs to a tracker that holds one of the ATOMIC_CREDITS (13) atomic credits, and the queue has one entry a credit.
     - a_din_atomic_leaves, a_operand_no_overflow, a_operand_once, a_queued_within_credits, the tracker_atomic proof of the credit count
   * - Merge queue
     - 0 cycles
     - Snoop data of a DMA write line leaves at once for the merge queue, which the merge credits keep from overflowing (see `Merge credits`_).
     - a_din_merge_leaves, the merge checker's queue assertion
   * - Line-event queue to the tracker
     - 0 cycles
     - The tracker takes an event every cycle. The DAT-in event FIFO of four entries goes first once it holds two events, ahead of memory and merge events, and the head adds at most one event a cycle, so the FIFO never holds more than two. The head therefore has no stall for event room, and a_din_evt_room checks that it never needs one.
     - a_din_evt_room, a_din_evt_level, the databuf_evt proof
   * - Bank grant
     - 8 cycles, 0 at the urgent level
     - Each bank has a round-robin arbiter over the nine bank ports (lhn_databuf_arb), and every grant lasts one cycle, so a waiting port is passed over at most eight times. From four flits in the FIFO on (the urgent level), the head wins its bank outright.
     - a_din_head_wait, a_din_urgent_grant, the round-robin proof at nine ports (rr_arb) and the databuf_arb proof of the data buffer's own bank arbiters
   * - Error log
     - 0 cycles
     - A flit with a bad opcode never enters the FIFO, and its event goes to the log on the DAT-in port, which no other source uses. The error event of an atomic target read holds the operand queue, not the head.
     - a_dat_bad_opcode, a_din_err_only_bad_opcode, the databuf_evt proof

Memory R, the DMA path and DAT out reach the banks only through their own ports, so they count only as bank turns within the eight cycles, whatever their AXI channels and link credits do. With these bounds the head leaves within eight cycles, and from the urgent level on it leaves in every cycle, as fast as flits can arrive. The FIFO therefore never holds more than four flits, which a_din_level asserts. It has one entry more than that, because a full FIFO refuses a push even in a cycle in which its head leaves, and a flit that arrives while four wait must still find room.

unit_databuf holds DAT out without credits for 600 cycles while it sends 16 Atomics under the credit rule, with WriteData and snoop data of other lines on three cycles in four. It checks that the head waits at most eight cycles, that the FIFO stays at or below four flits, that an operand waited for a full ALU while DAT in ran, and every old value and result line against the C reference of the operations.

Bank requests
-------------

Every request to a bank arbiter comes from registers. The port's valid, bank and row are read from a register or from the head of a FIFO, with at most a room check on registered counts between them and the arbiter, and the grant pops only the stage that made the request. A choice between queues or a lookup by tracker or mask entry is made before the request enters that stage, so no queue in front of it sees the grant in the cycle it is given. Where a queue feeds the stage and one request a cycle is needed, the stage has two entries and its ready is its registered not-full flag. A single register could only take the next request in the cycle of its own grant.

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - Port
     - Request from
     - Grant pops
   * - DAT in
     - head of the DAT-in FIFO, whose entries carry the DMA write flag of their line
     - the DAT-in FIFO
   * - memory R
     - the memory port's R beat, with room for its line event
     - the memory port's R beat FIFO, through the ready of the buffer write interface
   * - DAT out
     - head of the two-entry CompData job FIFO, with room reserved in the output FIFO
     - the job FIFO, at its second flit
   * - memory W
     - the memory port's write request, with room reserved in the memory-write FIFO
     - the memory port's request, through the ready of the buffer read interface
   * - atomic write-back
     - head of the write-back queue (four entries)
     - the write-back queue
   * - merge read
     - head of the two-entry request stage, with a free slot and no older operation on its flit in flight
     - the request stage
   * - merge write
     - the encode register, with room for its line event
     - the encode register, which loads the next merged flit in the same cycle
   * - DMA read
     - head of the two-entry R request FIFO, with room reserved in the answer FIFO
     - the R request FIFO
   * - atomic target read
     - head of the operand queue (ATOMIC_CREDITS entries), with room reserved in the write-back and old-value queues
     - the operand queue

The merge read had no such stage. The merge issue chose between the merge queue and the W beat FIFO, selected the masks by entry, checked the slots and only then requested the bank, and the grant came back to pop the chosen queue and update its count, 65 cells in one cycle that missed by 684.7 ps in make place-slice after the buffering step. The stage adds a cycle between the issue of every merge operation and its bank read, so a W beat now reaches its bank write five cycles after bw_valid at the earliest. Merges of one flit still start four cycles apart, because the wait for the older write is taken at the stage head, one cycle after issue. The stage holds two operations of 338 bits. make synth-layout LAYOUT_UNIT=databuf on commit df723a4 gives 149,672 cells, 22,097 flops and +171.2 ps of setup slack, with no port path end that misses. The DAT-in head used to select the DMA write flag of its line by tracker on the way to its request. The flag is now read when the flit enters the FIFO, and the merge checker asserts that it still holds when the flit reaches the head (a_divert_current).

The memory R and memory W ports take their requests from the memory port, whose queues see the grant through the interface ready in the same cycle. These paths between two units are budgeted in the SDC (see `Port budgets of the unit layouts`_) and have no request stage in the data buffer.

Memory port
===========

The memory port turns read and write jobs into AXI4 bursts of two 32-byte beats with the tracker number as ID. A counter limits it to 64 reads and 32 writes outstanding, and a job waits while its counter is at the limit. W beats are read from the buffer in AW order. R beats are written into the buffer line of their ID, and the buffer reports the read's completion. B responses go back to the tracker with their error flag. RRESP errors poison the beat, and BRESP errors are logged. R and B errors report on error-event ports of their own (``err_memport_rd``, ``err_memport_wr``). WSTRB is the job's strobes ANDed with the strobes that the buffer returns with each flit, which differ from all ones only for a DMA partial write without dirty data.

The tracker issues memory jobs from lhn_tracker_jobs. One round-robin arbiter picks among the trackers with a read to issue and another among those with a write, and a tracker that has both issues its read first. Each direction has a four-entry queue in front of the port. A job is granted only while its queue can take it besides the job whose line is being fetched, so a fetched job never waits. The job's line comes from a register file with one read port, so one job is granted a cycle, and reads and writes take turns when both have a job and room. A direction that memory holds back therefore fills its own queue and stops its own arbiter, and the other direction keeps at least one job every two cycles, which is what two-beat bursts need. Reads and writes to memory are not ordered with each other. The line's hazard order covers the one case that matters, because a write holds its line until its B response.

Ingress and retry
=================

Ingress keeps a buffer per agent for its two credited requests, returns a credit when a request leaves the buffer, and drops and logs flits without a credit. Each agent offers one candidate: its oldest resend, or else the head of its credited buffer when that head is the oldest waiting fresh request on its filter set and the admission rule lets it in. Ingress picks among the agents round-robin and registers the choice while the payload is read (see `Ingress storage`_). The registered candidate is checked again against the admission rule of its own cycle and then offered to the tracker's ingress stage, which loads it when it holds at most one entry (see `Coherence pipeline`_). A candidate that is not loaded is held. A request that arrives for an agent with an empty buffer bypasses the buffer and is loaded from the input register in the next cycle, when no registered candidate is offered and no fresh request on its set waits. On an idle slice the REQ flit therefore reaches the SNP port in 8 cycles.

A loaded request stays in its slot until the tracker reports, a cycle after P1's choice, that P1 took it or gave it back. Until then it counts for the age order, its head timer and Retry as a waiting request, and its agent offers nothing else. An agent has at most one entry in the stage. A head in the stage is neither retried nor refused, and its timer does not count, because its tracker is already reserved. A request given back is a head again and can be chosen, retried or refused as before.

The choice sees the passes now in P2 to P5 and predicts the bank that the pass now in P5 writes next cycle, and it prefers heads that these passes leave free. This is only a preference. P1 checks the interlock and the bank itself, so a choice that collides with a later pass waits in the stage and the other entry goes. The choice leaves out the agent of the candidate on offer and moves the pointer past it as if it were loaded.

When no head is admitted, the choice takes a head that is refused only by the admission rule, round-robin like any other. The check of its own cycle refuses it while admission stays closed, and the choice is made again in every such cycle, so it holds no other head back. When a freed tracker opens admission, that head is already in the candidate register and is loaded in the same cycle. Before this, the choice loaded nothing while admission was closed, and the first cycle in which admission opened was lost to the empty register (375 of 8,001 cycles in make test, sr3_retry_bandwidth).

Round-robin alone does not bound the wait of an agent whose candidate is eligible only now and then. When its set is busy most of the time, another agent on the same set can win every cycle in which the set is free, because the pointer is moved by agents on other sets in between. Ingress therefore counts, for every agent, the cycles in which another agent's candidate was loaded while this agent had one. At NUM_AGENTS such cycles the agent is starved. One starved agent at a time holds a lock, and the lock holder is chosen in every cycle in which it has a candidate, whatever the pointer says. A lock choice leaves the pointer where it was, so the agents between the pointer and the holder keep their turn. The lock goes round-robin over the starved agents, and it is released when the holder's candidate is taken or the agent has nothing left to offer. The count restarts when P1 takes the agent's candidate. Among fresh requests of one set the age order decides first, so the lock only reorders agents on different sets and resends.

The wait of a candidate at ingress is bounded as follows: at most NUM_AGENTS cycles lost to other agents, then at most NUM_AGENTS-1 other lock holders, each of which is loaded at its next cycle in which the stage has room. The unit bench builds the case that round-robin alone never serves (unit_ingress, "starved head").

The unit is split into seven modules:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - lhn_ingress
     - Input register, flit checks and error events, the busy vector for the walker, and the connections of the other six
   * - lhn_ingress_slots
     - Credited slots and resend slots of every agent, their heads, the payload register file and the age order
   * - lhn_ingress_admit
     - Eligibility, the candidate register and bypass, the agents with an entry in the tracker's stage, the starved-agent lock, head timers and the choice of the head to retry
   * - lhn_ingress_age
     - Older-request vectors of the fresh slots, captured at acceptance
   * - lhn_ingress_retry
     - Retry queue, grants and grant records, promised and reserved trackers, the DMA admission and the message FIFO
   * - lhn_ingress_credit
     - Credits each agent holds and is owed, and the round-robin return of one credit a cycle
   * - lhn_ingress_reject
     - CompErr for the refused requests of removing agents, and the turns of these flits with the retry messages

An agent number from a flit is compared with NUM_AGENTS before it indexes a per-agent array, so a flit from an agent at or above NUM_AGENTS matches no slot, credit or grant. The busy vector for the walker is formed at NUM_AGENTS bits and then widened, so the agents above it read as idle.

Admission order
---------------

Every fresh slot keeps a vector of the fresh slots that hold an older request on the same filter set. When a request enters a slot, its set is compared with the sets of the other 63 slots and the matches are stored as its vector. When a slot empties, its column is cleared in every vector. A slot whose vector is empty is the oldest waiting fresh request on its set. This is a same-set age matrix: it never compares stamps, so nothing wraps, and requests on different sets are not ordered at all.

* A fresh head is offered only when its vector is empty, whatever the classes. A high-class request on the set of a low-class head held by the headroom therefore waits, and other sets go on. The bypass needs no vector, because it requires that no fresh request waits on its set.
* A head is retried only when its vector is empty (AO1) and its own (agent, class) pair is not in the retry queue (AO3). Second slots have vectors too (AO2).
* The queue entry of a pair keeps the set of its retried request, and a grant writes that set into one of 32 grant records. The head pair is not granted while a record on its set awaits its resend, and the record is freed, by set, when the resend leaves ingress (taken by P1, refused with CompErr, dropped as malformed, or dropped because its agent is out). A resend from an agent that is out is dropped and logged like its other flits, but it still frees its record and returns its promise. Otherwise the promise would keep admission closed to every fresh request and the record would hold every later grant on its set. Resends on one set therefore allocate in grant order (AO4). The architecture lets the later resend wait instead. Holding the grant needs no order among resend slots, and it costs nothing on a contested line, where the line's transactions are serialized anyway. A full record table also holds the grant, and a DMA candidate may take a free tracker while the head pair is held.
* The head timer counts the cycles in which too few trackers are unallocated for the head's class, as before, and a head held back by an older request on its set counts while the low class is short. A head refused only because the queue or a grant goes first counts in its turn: one such head a cycle, round-robin over the agents (AO5). No head waits without bound: it counts at least one cycle in every NUM_AGENTS refused cycles, so it is admitted, or it reaches 64 and is retried once the older heads of its set have left and its pair has been granted. We first let every such cycle count for every head. That locked the slice into Retry under streaming load (make test, sr3_retry_bandwidth: 40% R-channel fill with every request retried), because a grant was always out and every waiting head then reached 64. Taking turns keeps the count bounded while at most one head a cycle moves toward Retry this way, so a draining queue is not refilled by all waiting heads together. Retries in global age order would have needed a second age matrix over all slots.

The cost is 64 x 64 flops for the vectors (4,096, of which the 64 on the diagonal are constant), 64 set comparators of 12 bits at acceptance, which also serve the bypass, and 32 records of 13 bits with 4 comparators each for the grant hold and the three ways a resend leaves. The vectors are read only by the choice a cycle ahead and by the retry choice, so the path from a vector through the round-robin to the candidate register and the payload read address stays off the P1 path. The only late input there is the stage's ready, a register of the tracker, which selects between holding the candidate and loading the new choice.

Ingress storage
---------------

Only what eligibility, age and the retry decision read every cycle is kept in flops. The rest of each request (address, opcode and atomic fields, 58 bits) goes into one register file of 192 rows behind lhn_ram_1r1w, 64 rows for the credited slots and 128 for the resend slots. At 11,136 bits it maps to two fakeregfile_128x64 macros in the synthesis build. The source agent and the resend flag are known from the slot. The txn stays in flops because Retry and CompErr flits are formed without a read port.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - State
     - Flops
     - Use
   * - Fresh slots, 64
     - 27 each (1,728)
     - Valid, class, refused-in-removal flag, set, txn, and the compares against P3 to P6 kept from the cycle before
   * - Age vectors
     - 64 x 64 (4,096)
     - Older same-set fresh slots
   * - Resend slots, 128
     - 26 each (3,328)
     - Class, refused flag, set, txn, stored compares
   * - Per agent
     - 21 each (672)
     - Head slot, buffer count, head timer, passed count, resend pointer and count
   * - Retry queue and records
     - about 2,000
     - Queue of 64 pairs, pair counts, the set of each queued pair, 32 grant records, promises, message FIFO
   * - Candidate and input registers
     - about 160
     - The registered choice and the REQ input register

This is about 12,300 flops in all by the declarations. make synth at 4,096 sets counts 12,315 flops and 100,706 cells in ingress, against 18,863 flops and about 125,000 cells before, when the slots held their payloads. The resend slots are sized for what an agent may hold: at most four outstanding requests at this slice, each of which can have been retried and granted, so four resends can wait at once and the slots need no credit. The credited slots stay at two, the agent's request credits.

The payload read address follows the candidate register: the new choice when the candidate is loaded, and the held candidate's row otherwise, so the payload is valid in every cycle the candidate is offered. A row is written only while its slot is empty and read only while it is full, so the register file never sees a read and a write of one row in the same cycle.

Admission and the head timers are decided in ingress from a count of free general trackers that the tracker registers every cycle. The register counts the trackers that stay allocated after the frees of its cycle, so a tracker freed in cycle *t* is in the count of cycle *t* + 1, the first cycle in which P1 can allocate it. Ingress is the one owner of this pool. A fresh request or a DMA candidate reserves a tracker when it is loaded into the tracker's stage. P1's take is reported in the next cycle and reaches the count a cycle after that, so ingress releases the reservation when the report arrives, and a fresh request that is given back returns its tracker the same way. A resend needs no reservation, because its grant holds a promise until P1's take is reported. Had P1 kept its own check of the pool, it could take a fresh request held in the stage for the last free tracker in the cycle in which ingress grants a just-retried pair, and the resend would find no tracker (review finding PR3). With the one-cycle release register and the registered CompAck flag, a CompAck in cycle *a* puts its tracker in the count of cycle *a* + 3, and a Comp sent in cycle *c* in the count of cycle *c* + 2. A request loaded in that cycle is taken by P1 a cycle later, which gives the reuse latency of the interface specification (*a* + 4 and *c* + 3). We first registered the count of the allocated trackers, which showed a freed tracker one cycle after P1 could have taken it. Under streaming load at the low-class share that cycle was lost after every release that opened admission (377 of 8,001 cycles in make test, sr3_retry_bandwidth). A fresh request of the high class needs one tracker free and not promised, and a low-class request needs eight. Both also need an empty retry queue and no promise outstanding, that is no grant whose resend has not yet allocated its tracker.

Retry path
----------

The retry path is built from the following state, all of it in flops and cleared by reset:

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - State
     - Size
     - Use
   * - Head timer
     - 7 bits an agent
     - Counts the cycles in which the buffer head is short of trackers for its class, held by an older request on its set while the low class is short, or refused by the queue or a grant in its turn, up to 64.
   * - Turn
     - 32 bits
     - The head refused only by the queue or a grant that counts in this cycle, round-robin.
   * - Retry queue
     - 64 x (agent, class)
     - FIFO of pairs in retry order. A pair is queued at most once.
   * - Retry count
     - 3 bits a pair
     - Retries of the pair that wait for a grant (0 or 1, because a head is not retried while its pair is queued).
   * - Pair set
     - 12 bits a pair
     - Set of the pair's queued retry, copied into a grant record.
   * - Grant records
     - 32 x 13 bits
     - Set of each grant whose resend has not left ingress.
   * - Grant count
     - 3 bits a pair
     - Grants that wait for their resend. A resend flit is accepted only against it.
   * - Promised trackers
     - 7 bits
     - Grants issued whose resend has not yet been taken by P1, as reported by the tracker.
   * - Reserved trackers
     - 7 bits
     - Fresh requests and DMA candidates loaded into the tracker's stages whose take or give-back has not been reported.
   * - DMA admission
     - 1 bit
     - A tracker set aside for the DMA candidate in this cycle.
   * - Message FIFO
     - 4 x 15 bits
     - Retry and CreditGrant flits waiting for RSP out.

When a head has counted 64 cycles it stops being a candidate, and in the next cycle with room in the message FIFO in which it is the oldest on its set and its pair is not queued, it leaves the buffer with a Retry. One head is retried a cycle, round-robin over the agents. Its credit returns, its pair count goes up, and the pair enters the queue at the tail.

While the queue is not empty and a general tracker is free and not promised, the head pair gets a grant in every cycle unless its set is held by a record: the promise count goes up, the pair count goes down, the grant count goes up, and a record takes the set. A Retry decided in the same cycle is written to the queue and to the message FIFO ahead of the grant, so that the order on RSP out matches the queue.

A resend flit is checked against the grant count of its pair, stored in a resend slot, and offered from the next cycle. When the take is reported, the promise and the record are released, and the tracker that P1 allocated is one of the free trackers that the promises reserved. A resend that is given back keeps its promise. A resend without a grant of its class is dropped as ERR_NO_CREDIT.

The RTL cannot load a fresh request beside a resend, or after a resend's give-back, which are the two orders of the first counterexample of the message model (Protocol model checking, Findings). Fresh admission needs an empty retry queue and no promise, and a promise is released only when P1's take of its resend is reported, or when the resend leaves with CompErr or is dropped, so a resend in the stage or given back still holds every fresh load. This is the models' rule with the promise count in place of the grant records. The ingress checker asserts it (a_fresh_after_resends, also in the ingress_resend proof and the bounded ingress_grants check), and the tracker checker asserts that no fresh entry sits behind a resend in the ingress stage (a_no_fresh_behind_resend).

The RSP out arbiter in the tracker takes the ingress messages as one more requester. When both tracker responses and ingress messages wait, they take turns, one flit each.

A DMA candidate needs a general tracker that is free, not promised and not reserved, like a fresh request, but not an empty retry queue. Ingress decides the admission in the cycle before, from what is left after that cycle's loads and grant, and sets the tracker aside in a register (dma_admit). The tracker and the I/O port read that register directly, and the tracker loads the candidate while it is set. The tracker set aside is left out of the pool for that cycle, whether the candidate is loaded or not, so a fresh request, a grant and the DMA candidate can never take the same last tracker. A load reserves the tracker like a fresh request. While the queue is not empty and a DMA candidate waits, a turn bit hands freed trackers alternately to the head pair and to the DMA candidate: a grant while the candidate waits gives the next tracker to DMA, and a DMA load while the queue is not empty gives the next one back to the queue. The DMA candidate also goes while the head pair is held by a record.

Registers and maintenance
=========================

The register block is an APB4 slave with zero wait states. It holds the modes, drives them to the units through lhn_csr_if, shows init_done and the number of allocated trackers, and keeps the error log. Every error event is counted. An event travels on an error-event port of lhn_csr_if (lhn_err_evt_t: valid, code, agent, tracker, line), and a port carries at most one event a cycle. A unit whose sources can report in the same cycle gives each source a port of its own, so no unit holds back or drops an event. The data buffer's bank readers are the one exception. They share a port and wait while a flit of theirs is queued for its events (see `Data buffer`_), so they never lose one, and their wait is bounded. The filter's port carries one event a pass, as `Filter banks`_ describes.

.. list-table:: Error-event ports, in logging order
   :header-rows: 1
   :widths: 30 16 54

   * - Port
     - Unit
     - Events
   * - ``err_ingress``
     - ingress
     - REQ flit without a credit or grant, with a bad opcode, or from an agent that is out
   * - ``err_filter``
     - filter
     - corrected or uncorrectable word of a pass
   * - ``err_tracker_ack``
     - tracker
     - CompAck that no tracker waits for from its sender
   * - ``err_tracker_data``
     - tracker
     - WriteData message that its tracker does not expect from its sender, judged on DAT in
   * - ``err_tracker_done``
     - tracker
     - snoop done for a tracker that waits for no answers
   * - ``err_snoop_rsp``
     - snoop
     - unexpected SnpResp or SnpRespFwded, RSP in opcode 3
   * - ``err_snoop_dat``
     - snoop
     - unexpected SnpRespData message, judged on DAT in
   * - ``err_databuf_din``
     - data buffer
     - DAT-in flit with a bad opcode
   * - ``err_databuf``
     - data buffer
     - corrected or uncorrectable buffer word of a bank reader
   * - ``err_memport_rd``
     - memory port
     - RRESP error
   * - ``err_memport_wr``
     - memory port
     - BRESP error

The register block adds the valid events of a cycle, up to eleven, to ERR_COUNT and to the counter of each event's code. The log captures the event of the first port in the table with its code, agent, tracker and line, and every event that is not logged sets the overflow bit. Every counter saturates at 0xFFFF, and the valid bit of the log drives ``irq`` through IRQ_EN. The bound checker asserts that each counter rises by exactly the number of valid events of its code.

The register block drives pulses to the walker in the access cycle of a write (flush start, AGENT_FLUSH_DONE, read-window start), so the walker acts at the same edge at which a register would change. ERR_CLEAR zeroes the total and the counters per code.

Walker
------

The walker (lhn_walker) serves agent removal, the filter flush, scrub and the filter read window. It sends one pass at a time to P1 and waits for its result at P6 before it sends the next. The pass is loaded into the tracker's walk stage in the cycle it is offered, goes last at P1, and goes first once it has waited 8 cycles in the stage. With the load cycle and the 6 cycles from P1 to the result, the walker gets a pass in every 16 cycles while it has work and its set is not held by the interlock.

A read-window pass goes first among the walker's jobs. Scrub and the walk round take turns when both have a pass (``walk_turn_q`` is set by a scrub pass and cleared by a round pass), so at most one scrub pass goes between two passes of a removal or flush round at any scrub interval. Without the turn, an interval shorter than the pass latency keeps a scrub pass due whenever the walker is free, and the round would never move.

A walker pass (PASS_WALK) uses no tracker and makes no hazard insert. It reads its set at P1 like any pass. At P4 a selector beside the filter lookup (lhn_walk_select) picks the lowest way, at or above the way named by the pass, whose tag word is good and whose entry is valid, not evicting, and has a bit of the pass's agent mask in its presence. A way with an uncorrectable state word qualifies for any mask that is not empty, because it may name any agent. At P5 the pass takes a free reserved tracker for that way and marks the entry evicting with a way B write, just as a read marks its victim. A lost state word is not written, so the line keeps unknown presence. The reserved tracker then works as a back-invalidation without a waiting read:

* It inserts itself behind the active tracker of the line and checks its way in every pass.
* When it is active and the way still holds the line, it sends SnpUnique to the holders in its mask, writes the entry without them and without the evicting mark, and keeps the line until the answers are in and any dirty data has its memory B response.
* When the way no longer holds the line, or holds a tombstone, it clears the tombstone and frees itself.
* When the entry's state word is uncorrectable, it snoops every agent in U and writes the entry empty.

The walker steps through a set way by way: after a way was taken the next pass starts one way higher, and a way that found no free reserved tracker is tried again. When no way is left the walker moves to the next set. A walk round visits every set once. It starts when the walker is idle and a flush is requested or some agent in removal has drained, and it covers every agent when it is a flush and the drained agents otherwise. Agents that drain during a round wait for the next one. At the end of the round the walker waits until every reserved tracker that was in use has been freed once, because victim back-invalidations of ways that the walk skipped as evicting may still hold one of the agents' lines. The tracker registers the free events that it sends to the walker (the read-done event of the I/O port reaches them in its own cycle), so the round ends one cycle after the last of these frees.

Evicting ways are skipped because their back-invalidation snoops every holder. A flush therefore leaves the line that such a back-invalidation installs, which is a line allocated during the flush. Quarantined ways cannot be walked, because their line is unknown.

Removal keeps six bits an agent: removing, drained, walking, flush wait, out wait and out. Removing is set one cycle after AGENT_EN is cleared. The agent is idle in a cycle in which neither ingress nor the tracker holds anything of it, and drained when it has been idle in four cycles in a row, because both views lag the pipeline by up to two cycles and a request between them shows in neither. Ingress reports the credited buffer, the resend slots, the input register, queued retries and grants that wait for a resend. The tracker reports an agent that holds a general tracker, from a registered OR over the tracker table. After the round the removal is done when the filter's quarantine flag is clear, and otherwise it waits for AGENT_FLUSH_DONE. The flag is complete at that point, because the round has read every set. A done agent moves to out wait, which takes it out of U. It becomes out in the first cycle in which the snoop unit neither owes it a flit nor expects an answer from it, and it has been idle in four cycles in a row, as for the drain. The idle count runs through every step of the removal, so an agent that stayed idle through its round goes out in the first cycle of out wait. A decision taken at P5 in the cycle before out wait is offered to the snoop unit in the first cycle of out wait, where the owed view already counts it, so no decision that names the agent can reach the snoop unit after it is out. The snoop unit counts the flits queued for each agent (up to 128, one a tracker) and reports an agent as owed while its count or the job offered in that cycle is non-zero, or while a tracker expects its answer. The expected answers come from a register that takes the OR over the answer table together with the targets of the job offered in the cycle before. The job's targets are needed because its first flit can leave in the offer cycle without raising a count, and the answer table shows the job only from the next cycle. The view therefore has no gap at a job's start and clears one cycle after the last answer, which only delays out. An agent that is out is never snooped, and no agent goes out while a snoop sent to it is unanswered. lhn_snoop_chk asserts the view with that one-cycle lag, and the snoop proof holds it against the expected answers of its reference.

The agent may still send a WriteBack or Evict after it has drained, and the slice serves it while the agent is in removal. Its Comp must reach the agent before the agent is out, and this is why out waits for ingress and the trackers. Such a request can outlast the round in several ways. It can wait in its tracker behind a back-invalidation of the walk or a DMA write on its line, or for another agent's answer to an unknown-presence snoop. It can also wait at its ingress head behind a full tracker pool, get Retry and then wait for a grant. AGENT_FLUSH_DONE therefore leaves the agent in out wait while its Evict waits on a held snoop answer, and the agent goes out a few cycles after that Evict's Comp. Once the agent has drained, ingress refuses its other requests, so every general tracker of an agent in out wait serves a WriteBack or Evict, which the tracker checker asserts (a_out_wait_write_evict). The walker checker keeps its own history of both views and asserts the out rule (a_out_prompt, a_out_quiet).

random_adm_stress_small_removal_6 stopped on the ingress case while out waited only for the snoop unit:

#. Agent 3 drained, and its walk started. It then sent an Evict, which waited at its ingress head until it got Retry, and its pair entered the retry queue.
#. The round ended, and agent 3 went out with the pair still queued.
#. The pair was granted, which promised a tracker and wrote a grant record for set 4. The resend reached ingress while agent 3 was out and was dropped as a flit of an agent that is out, without freeing the record or the promise.
#. The promise kept admission closed to every fresh request, and the record held the next pair of the queue, which was on set 4. Every head then expired and was retried or waited behind its pair, and no request was admitted, retried or granted again.

Waiting for ingress removes step 2, and a resend that still reaches ingress after its agent is out returns its grant (see `Admission order`_), which removes the effect of step 3. The view of ingress lags by up to two cycles, so a flit that reaches ingress in the last cycles before out can still be buffered for an agent that is out, and the grant return covers that case. removal_late_evict builds the first two steps at 16 sets: with every general tracker held, the victim evicts its lines once its walk has started, and reads of other agents follow the release of the trackers. Its flits do not reach ingress near the cycle of out, so the test reaches the walker's rule only.

Ingress refuses the ReadShared, ReadUnique, Upgrade and Atomic requests of a removing agent at the head of its buffer or resend slots, one a cycle. The refused request leaves with CompErr through a four-entry FIFO that takes turns with the retry messages on the way to RSP out. A refused buffer head returns its credit, and a refused resend returns its promised tracker. A head that has already waited 64 cycles gets its Retry instead, and its resend is refused later. A REQ flit from an agent that is out is dropped and logged as ERR_AGENT_OFF. When the agent becomes out its credit counts are cleared, and when it is enabled again it is owed two credits.

Scrub passes are walker passes with an empty mask. Their lookup corrects and writes back the row like any pass, and the filter logs and keeps the uncorrectable words. A read-window pass reads the named way: the selector registers the raw entry from the P3 row and the decode flags of that way at P4, and the result goes to the register block with the pass result.

Atomic unit
===========

The atomic unit (lhn_atomic) is an ALU over one data flit. It takes the target flit of the line (idx = addr[5]) and the operand flit, and returns the target flit with the result merged in and the old-value flit for CompData. It is a pipeline of three stages with no stall, so it accepts one operation a cycle, and operations of different trackers overlap. Operations on one line never meet in it, because the hazard unit serializes them.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - A1
     - Legality and alignment. The target bytes are shifted down to byte 0 and masked at the operand size, as are the operand (flit bytes 0 to 15) and the compare value (bytes 16 to 31). Signed operands are sign-extended to 64 bits with the top bit inverted, so that one unsigned comparator serves SMIN, SMAX, UMIN and UMAX. The poison of the target words and of the operand words that the operation reads is reduced to one bit.
   * - A2
     - The 64-bit add as a 32-bit low half and a carry-selected high half, AND, OR and XOR. The order keys are compared in 32-bit halves, and the CAS value is compared in four 32-bit words.
   * - A3
     - The halves are combined into less-than and the 128-bit CAS match. The result is selected, shifted back to the target offset and merged into the target bytes of the flit.

Each stage holds at most one 32-bit carry chain, so the 64-bit add and the 64-bit compare never sit in one stage next to the operand alignment. A1 is a 256-bit byte shift and masks. The data buffer registers the decoded target flit before A1, so the RAM read and SECDED decode do not share a cycle with the shift. The timing of the unit is part of make synth.

The unit has flat ports, because it is placed inside the data buffer.

.. list-table::
   :header-rows: 1
   :widths: 24 8 10 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``in_valid``
     - in
     - 1
     - One operation is issued this cycle. There is no ready, every issue is taken.
   * - ``in_trk``
     - in
     - 7
     - Tracker, returned with the result.
   * - ``in_op``
     - in
     - 4
     - lhn_atomic_op_e, ADD to CAS only.
   * - ``in_size``
     - in
     - 3
     - log2 of the operand bytes, 0 to 3 (0 to 4 for CAS).
   * - ``in_offset``
     - in
     - 5
     - addr[4:0], the first target byte in the flit. Aligned to the size.
   * - ``in_target``, ``in_target_poison``
     - in
     - 256, 4
     - Line flit idx = addr[5] from the buffer, with its poison.
   * - ``in_operand``, ``in_operand_poison``
     - in
     - 256, 4
     - The WriteData flit, with its poison.
   * - ``out_valid``
     - out
     - 1
     - Result of the operation issued three cycles earlier.
   * - ``out_trk``
     - out
     - 7
     - Tracker of the operation.
   * - ``out_line``, ``out_line_poison``
     - out
     - 256, 4
     - Target flit to write back. Bytes outside the target are unchanged, and the poison is that of the target flit.
   * - ``out_old``, ``out_old_poison``
     - out
     - 256, 4
     - CompData payload: the old value from byte 0, zero above. Poison is all ones when a target word or a read operand word is poisoned, and zero otherwise.
   * - ``out_applied``
     - out
     - 1
     - The result was merged (no poison). A CAS that did not match is applied and writes the old value.

An operation issued in cycle t gives its result in cycle t+3, with exactly one ``out_valid`` per ``in_valid``. Inputs are sampled only in the issue cycle. The tracker answers misaligned and unsupported Atomics with CompErr, so they are never issued, and the checker asserts this. The checker (lhn_atomic_chk) also asserts the latency, the tracker tag, that bytes outside the target and the line poison are kept, that an unapplied operation leaves the flit unchanged, and that the old value is zero above its size.

I/O-coherent port
=================

The I/O port (lhn_ioport) is the AXI4 slave for DMA masters. It turns every accepted burst into one DMA candidate for the tracker's DMA stage, moves W beats into the tracker's buffer line, returns R beats from it, and keeps the same-ID order of releases, B responses and R bursts. Bursts on different lines overlap up to the quota. The order rules make release, B and R wait for earlier bursts of the same ID only.

Bursts flow through the port as follows:

* The AW and AR channels each feed a two-entry FIFO. The intake takes one burst a cycle from their heads, alternating when both wait. It decodes the burst, gives it a slot of its direction, links it to the last burst of its ID, and queues a legal burst as a P1 candidate with its line, set and bank. A write also enters the W queue.
* The candidate FIFO offers its head to the tracker's DMA stage from its own register, and the stage loads it with cand_ready. The loaded candidate's slot and direction go into a FIFO of four entries. P1 takes the DMA entries in load order and never gives one back, so the allocation report (alloc_valid, alloc_trk, a cycle after P1's take) belongs to the oldest loaded candidate. The port records the tracker for the slot, and for the tracker the slot. Two stage entries and one report in flight fit in the four entries.
* W beats are taken only while some accepted AW still lacks its last beat. The W engine (lhn_ioport_wr) takes the bursts of the W queue in AW order and writes each beat into the tracker's line once the allocation of the burst has been reported, with the strobes masked to the beat's lanes.
* The tracker reports a read when the line is final in the buffer (rd_ready), and a write when everything but same-ID order is done (wr_ready, with the memory B error). Each report makes its burst ready in the order unit of its direction.
* A write goes when it is the first of its ID. The port then sends wr_release and queues B. A read goes to the R engine (lhn_ioport_rd), which reads its beats from the buffer in order and sends them on R. After the last R beat the port sends rd_done, and the tracker frees.

The write's decision, snoops, tombstone and back-invalidation wake never wait for wr_release. Only the line release does, so a same-ID chain never keeps a back-invalidation waiting.

A DMA candidate is never given back once loaded. Had the tracker given back a write W1 held by the interlock or a short pool, a later write W2 of the same ID to the same line could allocate first: W1 then links behind W2 on the line while W2's release waits for W1's same-ID turn, a deadlock. At the layout size the same reorder across lines lets younger bursts hold every general tracker (review finding PR2). The port offers its bursts in intake order and the stage keeps that order.

Admission
---------

The port counts every burst from its address handshake to its B handshake or last R beat, including bursts not yet loaded into the tracker's stage and SLVERR bursts. AWREADY and ARREADY are low while init_done is low and when the count is at the quota of 32. Below 31 both are open. At 31 they take turns, so both handshakes of one cycle can never pass the quota. The ready outputs come from flops only. The tracker counts its DMA trackers as well and asserts the same limit.

Same-ID order
-------------

Each direction has an order unit (lhn_ioport_order) with 32 slots. It holds per slot the ID, a waiting flag (allocated and not gone), a ready flag, a pending-predecessor flag and a link to the successor. The tail of an ID is its one waiting slot without a successor. In the cycle that the intake takes a burst, the unit compares the burst's ID with the IDs of all 32 slots, finds the tail and links the burst behind it. A slot stops waiting when it goes, so an ID whose bursts have all gone has no tail. An earlier version kept a tail register for each of the 256 IDs, which cost 1,536 flops and two 256-way selections per unit for what 32 comparators give.

A slot is pushed into the go queue once it is ready and has no pending predecessor. A ready event with no pending predecessor pushes at once. When a slot goes, its successor is woken in the next cycle and is pushed if it is ready. A new burst whose tail goes in the same cycle is not linked to it, because that tail will wake nobody. The go queue has four write ports (new burst, two ready events, wake) and one read port. Every slot enters it at most once, so 32 entries cannot overflow. A successor therefore goes at least two cycles after its predecessor.

Unsupported bursts
------------------

A burst that crosses its line, is FIXED or reserved, is wider than 32 bytes a beat, or is a WRAP of a bad length, alignment or span takes a slot but no tracker. An SLVERR read is ready at intake and returns arlen+1 beats of SLVERR with zero data in its turn. An SLVERR write is ready when the W engine has dropped its last beat, and its B SLVERR keeps the order of its ID.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Structure
     - Size
     - Use
   * - AW and AR FIFOs
     - 2 x 69 bits each
     - Address skid
   * - Candidate FIFO
     - 4 x 62 bits
     - Legal bursts in intake order
   * - Loaded FIFO
     - 4 x 6 bits
     - Slot and direction of the candidates loaded and not yet allocated
   * - Order units
     - 2 x (32 slots, 32-entry go queue)
     - Same-ID chains
   * - Slot tables
     - 32 reads, 32 writes, 128 tracker-to-slot entries
     - Burst fields, tracker, error flags
   * - W queue and W FIFO
     - 8 bursts, 2 beats
     - W beats in AW order
   * - B queue
     - 32 x 15 bits
     - One entry a write burst, never full
   * - Beat and answer FIFOs
     - 5 beats each
     - R beats between the buffer read and the R handshake

The answer FIFO is as deep as the beat FIFO and holds answers of queued beats only, so a buffer read is issued only with room for its answer, and the buffer never sees the answer refused. The buffer takes a read request into its request FIFO and answers it three cycles later at the earliest, so a beat stays four cycles in the beat FIFO when R is not held. Five entries keep one R beat a cycle with one entry to spare for a bank conflict. The buffer's read ready comes from a register, so the R engine's step and the order unit's issue never wait on the buffer's bank arbitration in the same cycle.

Interface
---------

lhn_dma_if connects the port to the tracker and to the data buffer. Events carry the tracker number, which is also the buffer line.

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - Signal
     - From
     - Meaning
   * - ``cand_valid``, ``cand_write``, ``cand_line``, ``cand_set``, ``cand_bank``
     - port
     - The head of the candidate FIFO, from its register.
   * - ``cand_ready``
     - tracker
     - The DMA stage holds at most one entry, ingress has set a tracker aside and the quota allows one more. The candidate is loaded with cand_valid.
   * - ``alloc_valid``, ``alloc_trk``
     - tracker
     - P1 took the oldest loaded candidate in the cycle before and allocated this general tracker.
   * - ``wr_ready_valid``, ``wr_ready_trk``, ``wr_ready_err``
     - tracker
     - The write is done but for same-ID order. err is the memory B error.
   * - ``wr_release_valid``, ``wr_release_trk``
     - port
     - Release the line and free the tracker. At most one a cycle, always taken. The buffer frees the line's byte-mask entry.
   * - ``rd_ready_valid``, ``rd_ready_trk``
     - tracker
     - The line is final in the buffer.
   * - ``rd_done_valid``, ``rd_done_trk``
     - port
     - The last R beat has left. The tracker may free.
   * - ``bw_*``
     - port
     - One W beat into flit bw_idx of the line, on the AXI lanes, with bw_last on the last beat.
   * - ``br_req_*``, ``br_rsp_*``
     - port, buffer
     - Flit reads of the line, answered in request order.

Checks
------

The bound checker (lhn_ioport_chk) asserts the AXI stability rules on R and B and on the buffer requests, that every ready is low after a reset edge and during the sweep, the quota of bursts and of trackers, W only after AW, room in the B queue and for every buffer answer, that a slot goes only when ready and first of its ID, that the order unit links a new burst behind the last burst of its ID that has not gone, that R bursts never interleave, that a candidate is held until it is loaded and every load is recorded once, that an allocation report has a loaded candidate, and that the tracker events follow allocation, ready, and release or done. The FIFOs carry the common FIFO checker.

The unit testbench (unit_ioport) drives random legal and unsupported bursts of every size, length, type and alignment on a few IDs, with a model of the tracker's DMA stage that loads and allocates at random, random buffer latency and R and B backpressure. Its burst model is written from the AXI4 address and byte-lane equations. It checks every W beat into the buffer, every R beat and response, release and B order per ID, and the quotas.

Sizes and budgets
=================

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Storage
     - Full size
     - Layout build
   * - Filter, four banks
     - 4 x 1,024 rows x 1,344 bits (5.5 Mbit)
     - 4 x 64 rows x 1,408 bits
   * - Data buffer, four banks
     - 4 x 64 flits x 292 bits (256 data, 32 check, 4 poison)
     - same
   * - Data buffer byte masks
     - 32 entries x 64 bits, 128 entry numbers x 5 bits
     - same
   * - Hazard CAM
     - 128 x 42-bit line, next and previous pointers, flags
     - same
   * - Ingress buffers
     - 32 agents x (2 credited requests and 4 resend slots), payloads in 192 x 58 bits
     - same

Snoop path on an idle slice (target 8 cycles):

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Event
   * - 0
     - REQ flit in the top input register.
   * - 1
     - The request bypasses the empty ingress buffer (no fresh request waits on its set), and ingress reserves a tracker and loads it into the tracker's ingress stage.
   * - 2
     - P1: tracker allocated, filter read.
   * - 3, 4
     - P2, P3: RAM read and output register.
   * - 5
     - P4: SECDED, tag compare.
   * - 6
     - P5: decision, target vector.
   * - 7
     - P6: row write, snoop job. The snoop unit loads the first flit into its output register.
   * - 8
     - Snoop flit on the SNP port, at the limit with no cycle spare.

Pass budget (finding DR8 of the design review). Streaming ReadShared misses at 0.45 lines a cycle need 0.45 passes a cycle. Once the agent caches are full every fill is matched by an Evict, which makes 0.9 passes a cycle against the limit of one. Each such pass reads its bank at P1 and writes it at P6, so the four banks see 1.8 accesses a cycle, 0.45 each. An in-order P1 that waits for its bank saturates near 0.8 passes a cycle. Our P1 picks among the heads of 32 agents whose bank is free and whose set is not in flight, and a P6 write blocks only the quarter of the candidates on its bank, so P1 finds a candidate in nearly every cycle. CompAck takes no pass.

Other budgets for that test:

* Trackers: 0.45 lines a cycle times a life of about 150 cycles (pipeline, 120 cycles of memory, data out, CompAck) is about 70 of the 124 general trackers.
* Memory reads in flight: 0.45 x 120 = 54 of the 64 allowed.
* Data buffer: 0.9 flits a cycle written from memory and 0.9 read to DAT out, 1.8 accesses a cycle over four banks.
* Filter coverage: 32 agents with 1 MiB each hold 32,768 lines of one slice's memory, half of its 65,536 entries.

The rest of the slice is expected to need about 70,000 cells, above the layout guide of 40,000, whatever the filter size (finding DR9). Trackers and agents are therefore parameters, and static tracker fields and ingress buffers are meant for register-file macros. The layout configuration has 256 sets, 8 agents and 32 trackers, and it is laid out unit by unit because the data buffer, the I/O port and the filter do not shrink with the agent and tracker counts. The DMA quota stays at 32 trackers, so at the layout configuration DMA bursts may hold every general tracker.

Port budgets of the unit layouts
--------------------------------

A unit that is laid out alone sees the rest of the slice only through the port delays of the SDC, so those delays must add up across every boundary. A path between two units must fit in one period of 3,000 ps: at most 45% (1,350 ps) in the sender from its register to the output port, 10% (300 ps) for the wire, and 45% in the receiver from the input port to its register. Every data port of a unit therefore carries a maximum input or output delay of 55% of the period (1,650 ps), with minimum input and output delays of 0 (Port clock gives the hold rule). The ports of the slice (lhn_top) follow the same rule.

A path from an input to an output of one unit, with no register between, would have no time left under these delays. Each such path gets its own share of the period from its place in the slice, as a set_max_delay between its ports, and the units at its ends get matching port delays on the ports of that path. OpenSTA adds the external delays of both ports to a set_max_delay limit, so the SDC sets the limit to the share plus both 55% port delays (for the walker's 20%, 600 + 1,650 + 1,650 ps), plus the early latency of the port clock (below). Before the port clock, a share that ended at a register's output also had to hold the clock tree latency at that register, because the port delays were taken from the ideal clock. The window registers of the register block first had 10% (300 ps), and their routed output missed it by 5 ps with 162 ps of clock latency, so they have 15%.

.. list-table::
   :header-rows: 1
   :widths: 34 14 10 42

   * - Path through a unit
     - Unit
     - Share
     - Rest of the period
   * - Window set and way to the walk candidate's set and first way
     - walker
     - 20%
     - window registers 15% (register block output delay 85%), two wires of 10%, tracker 45% into its walk stage register
   * - APB write to flush start, flush done and window start
     - registers
     - 20%
     - slice input 55%, wire 10%, walker 15% (input delay 85%)
   * - Flush wait to irq
     - registers
     - 20%
     - walker 15% (output delay 85%), wire 10%, slice output 55%
   * - Agent removal and agent out to the mode
     - registers
     - 10%
     - walker 15% (output delay 85%), two wires of 10%, receiving unit 45%
   * - W valid, data, strobes and poison from the data buffer to the W channel
     - memory port
     - 10%
     - data buffer 25% (output delay 75%), wire 10%, slice output 55%
   * - WREADY to the data buffer's W FIFO
     - memory port
     - 10%
     - slice input 55%, wire 10%, data buffer 25% (input delay 75%)
   * - Memory port buffer requests to their readies (bank arbitration)
     - data buffer
     - 25%
     - requester register 25% (output delay 75%), two wires of 10%, requester 30% (input delay 70%). A ready from a register may take 60%.
   * - Admission register of ingress to the DMA stage's ready
     - tracker
     - 5%
     - ingress register 15% (input delay 25%), two wires of 10%, candidate FIFO pop in the I/O port 60% (output delay 70%, I/O port input delay 40%)
   * - RREADY to the read-done event
     - I/O port
     - 10%
     - slice input 55%, wire 10%, tracker 25% (input delay 75%)
   * - init_done to AWREADY, WREADY and ARREADY
     - I/O port
     - 20%
     - filter register 15% (output delay 85%), wire 10%, slice output 55%
   * - New snoop job to the agents owed a snoop answer
     - snoop
     - 15%
     - tracker P6 45%, two wires of 10%, walker 20% (input delay 80%)
   * - DMA candidate valid to the DMA wait of the retry turn (a gate)
     - tracker
     - 5%
     - candidate FIFO of the I/O port 15% (input delay 25%), two wires of 10%, ingress 60% (output delay 70%, ingress input delay 40%)
   * - Scrub enable to the walk candidate
     - walker
     - 20%
     - scrub registers 15% (register block output delay 85%), two wires of 10%, tracker 45% into its walk stage register

A port driven straight from a register gets an output share of 15% (output delay 85%), and the unit that receives it then has 75% (input delay 25%). This applies to the tracker's stage sets, free count, candidate stage readies and take, give-back and allocation reports, the tracker's P6 row write to the filter (flt.wr_* of the whole tracker, and flt_wr_valid, flt_wr_a_valid and flt_wr_b_valid of the tracker_pipe partition), the admission register of ingress, the walker's removal and out flags, the filter's init_done, the scrub registers of the register block and the data buffer's read ready to the I/O port (the not-full flag of its request FIFO). The I/O port's buffer read requests come from its R engine's registers and enter that FIFO, so they keep the 55% port delays.

The row write had the 55% port delays until the filter's run showed the cost. The tracker drives it from its P6 action register, through one AND for the valids. In the filter, wr_a_valid selects the way, the new tag and word are merged into the row held since P4, and both SECDED encoders run before the bank macro's write pins. That path missed its 45% by 166.4 ps after detailed placement. At 75% it gains 900 ps, so it should meet with about 730 ps to spare, but it has not been timed in a run yet. A register at the filter's input would also close it, and the write would then land at P7. The interlock would have to move with it, because P1 must avoid the bank that is being written. The tracker's blk_bank (lhn_tracker_pipe) would then come from a register that holds the bank of the P6 write for one cycle, instead of from the action register. The set interlock over P2 to P6 could stay as it is: a pass at P7 that writes blocks its bank, and so its set, and a pass that does not write has nothing left to land. The filter would also hold its row, or the encoded row, for one more stage. The share changes no function, so we took the share and left the register out.

Each unit of the layout configuration is synthesized alone and timed at the slow corner against these budgets by make synth-layout LAYOUT_UNIT=<unit>, which lists the worst path at every port. Three paths through the tracker are cut in the RTL, with no change of function:

* The frees of reserved trackers reach the walker (walk.rsvd_free) through a register. The read-done event of the I/O port, which comes from RREADY, frees a tracker in its own cycle, so before the register RREADY crossed three units in one cycle. The walker now sees a free one cycle later, and a walk round ends one cycle after its last reserved tracker is freed instead of in the same cycle. The interface specification gives no cycle for the end of a flush or a removal walk, so no figure stated there changes.
* RSP out offers its turn to the ingress messages as a ready (msg_take) that does not look at msg_valid, and ingress hands a message over in a cycle with both set. The order and timing of the flits on RSP out are unchanged.
* The free count is formed without the read-done event, which then only selects the count or the count plus one. The count is the same in every cycle.

Two groups used to miss, both from the P1 handshake, where a candidate was offered and taken in one cycle. P1 took the candidates of ingress, the walker and the I/O port and drove the filter read, the hazard insert, the data-out allocation and the three takes in the same cycle (tracker -929.3 ps at 120 port path ends), and ingress checked its candidate against the interlock, the admission rule and the removal flags in the cycle it offered it (ingress -176.0 ps at 88 ends, both on the RTL of commit 40d77e6). The candidate stages (see `Coherence pipeline`_) remove both. P1 now starts from tracker registers only, the end of the filter sweep and the removal flags are registered before P1, and ingress selects the offered payload by its candidate register alone, so the admission check of the free count reaches only the offered valid.

The table gives each unit synthesized alone, timed at the slow corner with an ideal clock and no wires (make synth-layout LAYOUT_UNIT=<unit>, RTL of commit 644b9e5, SDC of commit f9b6e64). The rows of the walker and register block are from the RTL of commit 40d77e6 and the SDC of commit 7b91769, and those of the tracker and ingress from commit fb80880. The data buffer row is from the RTL and SDC of commit 13af3c9, and the I/O port row from commit 12dd1d1. The count of port path ends takes every register or output reached from an input port, and every output port, whose worst path misses.

.. list-table::
   :header-rows: 1
   :widths: 16 14 12 16 12 30

   * - Unit
     - Cells
     - Flops
     - Worst setup slack
     - Port path ends that miss
     - Worst path
   * - data buffer
     - 177,208 (8 macros)
     - 23,639
     - +158.3 ps
     - 0
     - memory R index through the bank arbitration to the memory W read ready (before the request FIFO for R reads: 177,130 cells, 23,618 flops and +157.2 ps on the same path, with the I/O port's buffer read ready at +186.9 ps, on the RTL of commit 80bfd53)
   * - I/O port
     - 45,413
     - 7,186
     - +145.9 ps
     - 0
     - RREADY to the read-done event (on the RTL of commit 80bfd53: 68,216 cells, 9,902 flops and +51.5 ps, buffer read ready into the read order queue)
   * - tracker
     - 62,264
     - 8,913
     - +70.6 ps
     - 0
     - admission register of ingress through the DMA stage's ready gate to the I/O port (RTL and SDC of commit fb80880. With the P1 handshake: -929.3 ps and 120 on commit 40d77e6, -1,224.0 ps and 131 on commit 1bbdba7)
   * - filter
     - 44,780 (24 macros)
     - 5,806
     - +341.3 ps
     - 0
     - init_done register to its port
   * - snoop
     - 209.4 ps
     - 327.7 ps
     - make pnr on the snoop RTL and SDC of commit c22ff5d, failed its check (BC hold -8.8 ps)
     - 0
     - job valid to the agents owed an answer
   * - ingress
     - 36,585
     - 5,365
     - +53.4 ps
     - 0
     - tracker free count through the admission rule to the offered valid (RTL and SDC of commit fb80880. With the P1 handshake: -176.0 ps and 88 on commit 40d77e6, -1,076.0 ps and 147 on commit 1bbdba7)
   * - memory port
     - 20,954
     - 3,901
     - +205.5 ps
     - 0
     - W strobes from the data buffer to WSTRB
   * - hazard
     - 121.0 ps
     - 208.7 ps
     - make pnr on commit a274ca0, passed
     - 0
     - unlink tracker number into the previous pointers
   * - registers
     - 3,745
     - 341
     - +163.6 ps
     - 0
     - APB address to the flush controls
   * - walker
     - 83.8 ps
     - 168.4 ps
     - make pnr on commit 03796ce, passed
     - 0
     - window start to the window entry register (before the scrub input share: -578.2 ps and 45, scrub enable to the walk candidate)

The whole slice at the layout size meets the clock with its own ports at 55%: make synth-layout on the RTL of commit 644b9e5 and the SDC of commit f9b6e64 gives 449,719 cells and a worst setup slack of +492.3 ps on the path from the data buffer's merge queue into the I/O port's read order queue, as before, and its worst path from a slice port has +596.0 ps (APB address into the walker's window entry). On the RTL of commit 40d77e6 and the SDC of commit 7b91769 it gives 455,759 cells, +528.6 ps on the same path and +565.1 ps from a slice port (APB address into the window entry). On the RTL of commit 80bfd53 make synth-layout gives 467,046 cells and +607.9 ps from a slice port (APB address into the error counters), and the worst path between registers, which OpenSTA's report_checks finds on that netlist, is still the crossing, with +615.4 ps (2,374.8 ps from a merge queue register to the read order unit's go queue). With the request FIFO for R reads (commit 13af3c9) it gives 468,686 cells and the same +607.9 ps from a slice port. The worst path between registers then lies inside the data buffer's merge pipeline (+1,062.8 ps), and the path through the I/O port's buffer read ready starts at the request FIFO's count (+1,876.9 ps). With the smaller order units (commit 12dd1d1) the slice has 445,026 cells and again +607.9 ps from a slice port, and its worst path between registers, +1,027.3 ps, runs inside ingress from the retry queue to the payload registers. Inside the slice the paths between units are timed as they are, with no budget and no wires, so they do not show the misses above.

Port clock
^^^^^^^^^^

The port delays of the SDC refer to a virtual clock, port_clk, that stands for the registers of the neighbouring units. In the slice one balanced tree clocks every unit, so a neighbour's register sees about the insertion delay of the unit under layout. The first runs timed the ports against the ideal clock instead, so the whole insertion delay of a unit's tree counted against each output's setup check and each input's hold check. The small units absorbed that within their budgets. The filter's tree, which must reach 24 RAM macros, did not: after the clock tree step csr.init_done missed by 547.0 ps, and 6,133 inputs had hold violations (worst -806.3 ps) when we stopped the run.

Every unit and every partition of the data buffer follows the same rule, and no latency is set by hand:

* Before the clock tree exists, the unit's clock is ideal and the port clock has no latency. make synth-layout and the flow's steps up to placement time the ports this way.
* The port clock's source latency is the mean clock arrival over every register and macro clock pin of the unit, measured by syn/port_latency.tcl on the wires of the step that times it, after which the SDC is read again with it. This happens three times in a run. Right after the tree is built, with wires estimated from placement, for the clock tree step's repair (syn/port_latency_cts.tcl wraps the tree command, because the flow has no hook between the tree and that repair). Right before the global routing step's repair, with the global-route wires that the step has just estimated (syn/port_latency_grt.tcl wraps the step's repair). And on the routed design with its extracted parasitics, where syn/pnr_report.tcl times the checks that syn/pnr_check.sh reads.
* The SDC serves both corners at once. The early latency is the mean at BC and the late latency the mean at WC. OpenSTA launches an input's hold check and captures an output's setup check with the early latency, and uses the late latency for the other two, so an input is timed exactly at the corner that decides each check (setup at WC, hold at BC). An input's hold check at WC also launches with the early figure, which makes it tighter than at BC by the spread. That costs hold buffers and is no escape, and in most runs it gives the worst hold slack (regs +19.8 ps at WC against +29.6 ps at BC). In the snoop run the worst WC hold path (+1.1 ps) runs from the snp.job_targets input through the unit to the csr.agent_snp_owed output.
* An output would be captured at the BC latency in its WC setup check and at the WC latency in its BC hold check. The SDC therefore lowers every maximum output delay by the spread between the two latencies and gives every output that spread as its minimum output delay. An output's setup check is then exact at WC and its hold check exact at BC, and at the other corner each is looser by the spread, where the slower or faster cells leave more room. Without this the first register block run under the port clock took 85 hold buffers and still missed hold at BC by 15.0 ps after routing, on a register-driven output. With a 25 ps hold margin it took 248 and passed, the first walker run stopped in the clock tree step's hold repair at the buffer limit (677 hold buffers), and the tracker_pipe run took 3,853. With the output delays moved, none of these three runs needed a hold buffer on an output.
* Hold budgets meet at the early latency. An output's BC hold check asks only that the output changes no earlier than the port clock's early latency, so that is all a receiver may assume, and every input has a minimum input delay of 0. The sender's clock-to-Q and the wire between the units are margin that neither side counts.
* A set_max_delay limit of a path through a unit counts the port clock's late latency at its input and no clock at its end. The lowered output delay gives back the spread, so the SDC adds the early latency to the limit, and the share holds exactly at both corners.

The three measurements are needed because the mean arrival falls from step to step. The placement estimate of the clock wires is longer than the global routes, and these are longer than the routed wires. In the snoop run of make pnr on commit 9d242d5 the mean was 224.4 ps early and 348.1 ps late after the tree, 178.6 and 292.1 ps on the global-route wires, and 140.5 and 247.6 ps routed. Every register of a unit moves with its tree, so the checks between registers keep their margins, while a port timed against a stale figure does not. Signed off with the first figure alone, the routed snoop and I/O port designs of commits c22ff5d and 58ef027 failed BC hold by 8.8 and 24.0 ps at a register-driven output that the routed tree clocks 74 and 97 ps before it, and with the routed mean (syn/pnr_retime.sh) they meet every check. The routed figure is also the better stand-in for the neighbours, whose registers sit on routed wires of the same tree.

The flow keeps a source latency when it propagates the clocks after the tree, while it drops the network latency of a virtual clock, which is why the SDC uses source latency. The figures of a run come from its own tree in its own make pnr run, and are never taken over from another unit or an earlier run. They are written to 4_port_latency.rpt, 5_port_latency.rpt and 6_port_latency.rpt in the run's reports, and syn/pnr_check.sh fails the run if any of them is missing or unparsed, if the routed design carries another figure than the global routing step's, or if the slack was not timed with the routed figure.

Runs made before the global routing measurement can be timed again on their routed database with syn/pnr_retime.sh, which loads the database and its extracted parasitics and runs syn/pnr_report.tcl of the current commit. Below, a run of the current flow gives all three figures, and an earlier run gives its clock tree figure and the routed figure of that timing.

.. list-table::
   :header-rows: 1
   :widths: 14 20 20 20 26

   * - LAYOUT_UNIT
     - Clock tree step (early / late)
     - Global routing step
     - Routed tree
     - Run
   * - regs
     - 72.7 / 129.8 ps
     - 68.5 / 126.5 ps
     - 60.0 / 118.7 ps
     - make pnr on commit 08146d0, passed
   * - walker
     - 83.4 / 164.4 ps
     - 81.3 / 165.5 ps
     - 69.5 / 150.9 ps
     - make pnr on commit 7996d3d, passed
   * - hazard
     - 121.0 / 208.7 ps
     - not measured
     - 91.2 / 176.2 ps
     - make pnr on commit a274ca0, passed, and syn/pnr_retime.sh passed
   * - memport
     - 158.5 / 253.5 ps
     - not measured
     - 106.9 / 194.2 ps
     - make pnr on commit 03796ce, passed, and syn/pnr_retime.sh passed
   * - tracker_pipe
     - 177.0 / 282.8 ps
     - not measured
     - 121.7 / 218.1 ps
     - make pnr on commit a274ca0, passed, and syn/pnr_retime.sh passed
   * - snoop
     - 224.4 / 348.1 ps
     - 178.6 / 292.1 ps
     - 140.5 / 247.6 ps
     - make pnr on commit 9d242d5, passed
   * - ioport
     - 252.3 / 394.3 ps
     - 204.8 / 336.9 ps
     - 160.7 / 283.5 ps
     - make pnr on commit 4998cb7, passed

The units and partitions not in the table (ingress, filter, tracker_state and the six data buffer partitions) have not been run under the port clock.

Partitions of the data buffer
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The data buffer has about 150,000 cells at the layout size, more than one layout run can take. Its top module lhn_databuf therefore holds wiring only, and its logic sits in six partitions, each of which the layout flow takes alone under the LAYOUT_UNIT name below. The partitions follow module boundaries that were already there. The ALU (lhn_atomic) was a submodule of the atomic path and the merge pipeline a submodule of the DMA path, and both are now instances of lhn_databuf, so the queues around the ALU and the R reads become partitions of their own. The core keeps the arbiters and banks together with the ports whose grant reaches further than their own queue in the same cycle: the DAT-in FIFO, whose grant pushes a line event, and the memory side, whose grant answers the memory port and pushes a line event, and with the event unit that takes those events.

.. list-table::
   :header-rows: 1
   :widths: 16 18 36 10 8 12

   * - LAYOUT_UNIT
     - Module
     - Content
     - Cells
     - Flops
     - Worst setup slack
   * - databuf_core
     - lhn_databuf_core
     - bank arbiters, four banks (8 RAM macros) with their decoders, DAT-in register, FIFO and encoder, memory R and W side, line and error events
     - 40,964
     - 3,848
     - +46.6 ps
   * - databuf_merge
     - lhn_databuf_merge
     - byte masks, merge queue, W beat FIFO, request stage, merge pipeline
     - 44,206
     - 7,365
     - +52.6 ps
   * - databuf_atomic
     - lhn_databuf_atomic
     - operand table and queue, ALU input register, write-back and old-value queues
     - 35,250
     - 6,449
     - +170.1 ps
   * - atomic
     - lhn_atomic
     - ALU
     - 12,995
     - 1,843
     - +829.7 ps
   * - databuf_out
     - lhn_databuf_out
     - CompData jobs, output FIFO, DAT out
     - 9,676
     - 1,513
     - +78.8 ps
   * - databuf_dma
     - lhn_databuf_dma
     - R request and answer FIFOs of the I/O port's buffer reads
     - 7,622
     - 1,079
     - +183.3 ps

The figures are from make synth-layout LAYOUT_UNIT=<unit> on the RTL and SDC of commit 36c5ce5, with no port path end that misses in any of the six runs. Their sum, 150,713 cells and 22,097 flops, compares with 150,341 cells and 22,097 flops of make synth-layout LAYOUT_UNIT=databuf on the same RTL (+149.9 ps, no port path end that misses) and 149,672 cells before the split (commit df723a4). The report of the whole unit lists 1,208 cells and 319 flops under top. They are the input register, the saved poison flags and the head logic of lhn_databuf_din, which the flow flattens into the top netlist module because the module is small. lhn_databuf itself holds no cell.

A path between partitions follows the rule between units (45% in the sender, 10% for the wire, 45% in the receiver), and a path that passes through a partition gets its own share, as in `Port budgets of the unit layouts`_. syn/constraints.sdc gives these shares for each partition:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Path
     - Shares
   * - Bank request from outside the core to its grant
     - requester register 25%, wire 10%, core arbitration 25%, wire 10%, requester 30%
   * - Memory port request to its ready
     - memory port 25%, wire 10%, core 25%, wire 10%, memory port 30% (as for the whole unit)
   * - Error event of a reader after its bank read
     - core decoder 35%, wire 10%, reader 10%, wire 10%, core error queue 35%
   * - Merge event ready to the merge write request
     - core event registers 10%, wire 10%, merge pipeline 5%, wire 10%, then the request's shares
   * - Old value valid to its pop
     - atomic queue 15%, wire 10%, DAT out 10%, wire 10%, atomic queue 55%
   * - Verdict of the tracker or the snoop unit on the registered DAT-in flit
     - tracker or snoop unit 45%, wire 10%, core FIFO push 45% (the default shares)
   * - DMA write flag of the registered DAT-in flit
     - core register 15%, wire 10%, merge lookup 15%, wire 10%, core FIFO 50%
   * - Strobes of a memory write flit
     - memory port 25%, wire 10%, merge mask lookup 35%, wire 10%, core 20%

One path needed a change of form. The event unit formed the pop of the merge event from the merge event's valid, so a merge write request went through the core twice in one cycle, and the first core run missed by 1,466.9 ps from dma_evt_valid to dma_evt_pop. The event unit now gives a ready that depends on its own registers only, and the merge pipeline forms the pop from it and its own valid. The events leave in the same cycles as before. The first merge run missed by 65.1 ps on the strobe lookup at a 20% share, which now has 35%, with 20% left to the core, whose part of that path is a register input.

Nothing else changed in function. The data buffer's unit benches and the top-level list pass on the split RTL (sr3_retry_bandwidth fails as its known issue), and dma_throughput, atomic_throughput and dr8_bandwidth give the same figures as before the split. The same assertions are bound to the same logic, now one or two levels further down (lhn_databuf_chk reads the core's signals through u_core). Testbenches reach the banks at u_databuf.u_core.u_banks.g_bank[b].u_ram.

Partitions of the tracker
^^^^^^^^^^^^^^^^^^^^^^^^^

The tracker has about 62,000 cells at the layout size, more than one layout run can take. Its top module lhn_tracker holds wiring only, and its logic sits in two partitions that the layout flow takes alone under the LAYOUT_UNIT names below. The pipeline partition is lhn_tracker_pipe, which now also holds the DMA quota and the valids of the P6 filter write and of the snoop and atomic jobs, because their gates follow registers of the pipeline. The entry partition lhn_tracker_state holds the table with the credits, the jobs and RSP out, and the free count, the busy agents and the reserved frees, which are counted from the table's registers.

.. list-table::
   :header-rows: 1
   :widths: 16 18 38 10 8 10

   * - LAYOUT_UNIT
     - Module
     - Content
     - Cells
     - Flops
     - Worst setup slack
   * - tracker_pipe
     - lhn_tracker_pipe
     - P0 arbiter, static-field register file, candidate stages, P1 choice and allocation, copy of the reserved victim lines and sets, DMA quota, P2 to P5, P5 decision modules, P6 action register and dispatch
     - 27,118
     - 4,196
     - +104.0 ps
   * - tracker_state
     - lhn_tracker_state
     - table with the back-invalidation records, fields and release arbiter, merge and atomic credits, memory and CompData jobs, RSP out, free count, busy agents
     - 35,926
     - 4,931
     - +108.8 ps

The figures are from make synth-layout LAYOUT_UNIT=<unit> on the RTL and SDC of commit 1a1125b, with no port path end that misses in either run. Their sum is 63,044 cells and 9,127 flops, against 62,319 cells and 8,913 flops of make synth-layout LAYOUT_UNIT=tracker before the split (commit 6cf625a, +70.6 ps). make synth-layout LAYOUT_UNIT=tracker on the split RTL gives 63,151 cells and 9,127 flops (+93.1 ps, no port path end that misses). Its report lists 8 buffers and no flop under top, which the flow places on the feedthrough ports, and lhn_tracker itself holds no logic.

The paths between the two partitions follow the rule between units (45% in the sender, 10% for the wire, 45% in the receiver), and an output straight from a register has 15%. Three kinds of path cross the boundary twice in one cycle and get shares of their own in syn/constraints.sdc:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Path
     - Shares
   * - Entry registers (allocation, pending and corrective flags, reserved flags) and the OR of the free general trackers through P1 to the allocation, the hazard insert and the filter read
     - entry register and OR 15%, wire 10%, P1 20%, wire 10%, entry update 45% (or the filter, hazard and buffer units 55%)
   * - Entry registers through the P0 arbiter to the take of a pending tracker
     - entry register 15%, wire 10%, P0 arbiter 30%, wire 10%, update of the pending flags 35%
   * - P6 action register to the merge credit room for P5
     - action register 15%, wire 10%, room compare 10%, wire 10%, P5 55%

Three paths needed a change of form. Each gives the same values in the same cycles as before:

* P1 read the victim line and set of a back-invalidation candidate from the table's records, and the first pipeline run showed 713 ps of P1 logic from those records to the filter read, more than the 600 ps of a 20% share. The pipeline now keeps its own copy of the line and set of the four reserved trackers, written by the same P6 allocation as the table's records, which do not change while the tracker is allocated. lhn_tracker_chk asserts that the copy equals the record of every allocated reserved tracker (a_binv_copy). The copy adds 216 flops at the layout size.
* P1 formed the OR of the free general trackers from the table's allocation vector, and the next run missed by 39.7 ps from alloc through that OR to the filter read. The entry partition now forms the OR after its registers and sends one bit (gen_free_any).
* The table added the W beat of the current cycle to its W flags (w_done, w_full) for P5, so a buffer event passed the entry partition and then the pipeline in one cycle, and the first entry run missed by 947.7 ps from evt_trk to w_full. The table now sends its registered flags, and the pipeline adds the beat of the cycle from the buffer's event itself, with the same allocation check. P5 sees the same flags in the same cycle as before.

The hazard result (ins_rsp_active, ins_rsp_pred) now goes straight to the entry partition instead of through the pipeline. The assertions of lhn_tracker_chk are bound to the same logic and read the entry partition's signals through u_state. The atomic credit checker is bound into lhn_tracker_state. Testbenches reach the atomic credits at u_tracker.u_state.u_atomic.

Earlier layout runs
^^^^^^^^^^^^^^^^^^^

The first make pnr runs, before the release. Those under the 30% budget let a path between two units take 140% of a period, so their slack says nothing about the paths between units. Every run shared the 8-core host with other builds (load average 8 to 55), and the slack after global routing comes from the flow's metrics with estimated wires, at the WC corner only. The snoop run was stopped at the start of detailed routing, when three detailed routers and the other work of the host came near its 24 GB, and the ingress run in its second routing iteration, for time. The first regs run under the 55% budgets (commit 53f8b3d) showed -4.7 ps after global routing on the window way output, because 162 ps of clock latency sat inside its 10% share, so those registers now have 15%.

.. list-table::
   :header-rows: 1

   * - unit
     - commit
     - port budget
     - cells (synthesis / finish)
     - result
     - router DRC
     - WC setup / hold slack
     - BC setup / hold slack
     - wall time, cores
     - peak memory
   * - regs
     - 4ca3b62
     - 30%
     - 3,689
     - passed
     - 0
     - +425.3 / +49.0 ps
     - +865.0 / +52.4 ps
     - 1 h 48 min, 4
     - 3.9 GB
   * - hazard
     - 756a7a0
     - 30%
     - 14,093 placed
     - passed
     - 0
     - +670.3 / +24.4 ps
     - +1,461.5 / +49.4 ps
     - 1 h 08 min, 2
     - 5.8 GB
   * - walker
     - bf3af68
     - 30%
     - 2,554 / 3,228
     - passed
     - 0
     - +1,043.4 / +46.6 ps
     - +1,128.3 / +44.4 ps
     - 27 min, 2
     - 1.8 GB
   * - memport
     - bf3af68
     - 30%
     - 20,954 / 23,010
     - passed
     - 0
     - +1,042.0 / +43.0 ps
     - +1,124.6 / +50.0 ps
     - 1 h 48 min, 2
     - 7.5 GB
   * - snoop
     - bf3af68
     - 30%
     - 39,417 / 40,492 after clock tree
     - stopped in detailed routing
     - not reached
     - +623.0 / +49.6 ps after global routing
     - not reached
     - stopped at 1 h 06 min, 2
     - 0.8 GB when stopped
   * - ingress
     - bf3af68
     - 30%
     - 36,981 / 38,879 after clock tree
     - stopped in detailed routing
     - 6,562 after the first iteration, 1,827 at 80% of the second
     - +85.1 / +42.1 ps after global routing
     - not reached
     - stopped at 2 h 13 min, 2
     - 11.4 GB when stopped
   * - walker
     - 53f8b3d
     - 55%
     - 2,554 / 3,231
     - passed
     - 0
     - +133.6 / +45.2 ps
     - +298.2 / +44.6 ps
     - 1 h 02 min, 2
     - 1.8 GB
   * - regs
     - 644b9e5
     - 55%
     - 3,745 / 4,584 after clock tree
     - stopped in detailed routing
     - 121 after the second optimization pass
     - +85.4 / +39.3 ps after global routing
     - not reached
     - stopped at 1 h 09 min, 2
     - 2.2 GB when stopped

make place-slice is the one run that sees the wires between units. It takes the whole layout configuration through the stock flow's floorplan, macro placement, global placement and the buffering and sizing step after it (repair_design), from the same config and SDC as the unit runs, and times it at WC with wire parasitics estimated from the placement, once after global placement and once after buffering. We turn timing-driven and routability-driven placement off to keep the run short. Right after global placement a long net between units has no repeaters, so its wire delay is pessimistic. The buffering step adds repeaters and sizes drivers for slew, capacitance and fanout, but not for timing, which the flow repairs only in the clock tree step. The clock is ideal, and the reset net is left out as in synthesis. Each report gives the worst setup slack and its path (start, end, the units it crosses by instance name, its cells, and the split of its delay between wires and cells), with the run time and peak memory of the step. syn/place_check.sh checks the report after buffering and fails on a missing report, a line it cannot parse, an unplaced cell or negative setup slack.

On the placed slice the worst path is the crossing from the data buffer's DMA merge queue through the merge issue into the I/O port's read order queue: -2,345.4 ps after global placement, and -1,863.5 ps after the flow's repair_design step, which we ran by hand on the same placement (13,120 buffers inserted). The path has 74 cells and 4,853.4 ps of delay, 347.5 ps of it in wires, so the loss is mostly in cells driving their placed loads. The same path has +533.3 ps at full size on the netlist without wires. The crossing now has a register (the request FIFO of the data buffer's R reads, see `Data buffer`_).

With that register (commit 5a93c11, before the data buffer's area cuts) the worst path after global placement is -1,501.7 ps, from ingress's candidate register through the tracker's P1 into the address of a filter bank macro (37 cells, 4,451.7 ps, 1,494.9 ps of it in wires). That is the P1 handshake whose unit budgets already miss (see above). After buffering the worst path is -684.7 ps inside the data buffer: the merge queue's head decides the merge issue, which requests the merge read port from the bank arbiter, and the grant comes back to pop the queue and update its count in the same cycle (65 cells, 3,662.1 ps, 200.2 ps in wires). The unit's netlist has +165.8 ps on it without wires. The run took 40 min 40 s to global placement and 20 min 6 s for buffering, with a peak of 3.5 GB. The merge read now requests its bank from a two-entry stage (see `Bank requests`_), so the grant no longer reaches the merge queue. make place-slice has not been run with that change. The first path needs the tracker's candidate register per source (known issue in the README).

Storage outside the RAM macros
------------------------------

RAMs sit behind lhn_ram_1p and lhn_ram_1r1w, which place a register-file or SRAM macro for an array of more than 4,096 bits and flops for a smaller one. Everything else is flops. The table lists every unit with more than 2,000 flops at full size. The flop counts are from make synth at 4,096 sets on the RTL of commit f1f6e00, and the array sizes from the declarations. The data buffer's count is older than its operand queue and its area cuts (below), and its arrays are listed as they are declared now.

.. list-table::
   :header-rows: 1
   :widths: 14 10 46 30

   * - Unit
     - Flops
     - Largest arrays (bits)
     - Access
   * - lhn_databuf
     - 22,057
     - atomic operand queue 13 x 21 headers and 13 x 260 flits (3,653), merge queue 8 x 275 (2,200), byte masks 32 x 64 (2,048) with 64 empty flags and 640 bits of entry numbers, atomic operand table 128 x 13 (1,664), DAT-in FIFO 5 x 287 (1,435), write-back queue 4 x 268 (1,072), R answer FIFO 4 x 260 (1,040), memory-write FIFO 3 x 292 (876), DAT-out FIFO 3 x 284 (852), merged-flit FIFO 3 x 273 (819), W beat FIFO 2 x 302 (604), old-value queue 4 x 150 (600), flit registers of the ALU and the merge pipeline
     - FIFOs and tables, a row at a time
   * - lhn_ingress
     - 12,317
     - same-set age vectors 64 x 64 (4,096), set, class and stage fields of the 192 slots, retry queue and grant records. The request payloads (192 x 58) are in a lhn_ram_1r1w register file
     - read whole every cycle by P1 eligibility, the age order and the retry choice
   * - lhn_tracker
     - 11,182
     - entry flags 39 x 128 (4,992), message fields 128 x 27 (3,456), back-invalidation records 4 x 193 (772), stage registers P2 to P6 (994), memory read and write job queues 2 x 4 x 49 (392). The static fields (128 x 73) and the line copy (128 x 42) are lhn_ram_1r1w register files
     - flags and the requester read whole every cycle, the other fields at one or two rows
   * - lhn_snoop
     - 11,106
     - expected answers 128 x 32 (4,096), kept copies 128 x 32 (4,096), send queue 128 x 7 (896)
     - two answers and one job a cycle
   * - lhn_ioport
     - 9,918
     - R answer FIFO 5 x 260 (1,300), two same-ID order units (slot IDs 32 x 8, successor links, free list and go queue 3 x 32 x 5 each), burst table 32 x 25 (800), tracker-to-slot table 128 x 5 (640), W FIFO 2 x 288 (576), B queue 32 x 15 (480)
     - slot IDs compared whole at every intake, go queues written at up to four, then FIFOs and small tables
   * - lhn_hazard
     - 7,764
     - line CAM 128 x 42 (5,376), next and previous pointers 2 x 128 x 7 (1,792)
     - CAM compared whole at every insert
   * - lhn_filter
     - 5,566
     - set row at P3 (1,344), tag and state words at P4 to P6
     - pipeline registers
   * - lhn_memport
     - 3,901
     - write-job FIFO 32 x 71 (2,272), R beat FIFO 4 x 268 (1,072)
     - FIFOs, a row at a time

The tracker's count is from before the stray WriteData records (768 flops at full size). The I/O port's count is from before two later changes: each order unit lost its tail table (1,504 flops fewer per unit at the layout size, make synth-layout LAYOUT_UNIT=ioport), and the R beat and answer FIFOs gained an entry (292 flops). make synth at full size has not been run since.

At the layout size the I/O port, the tracker and the filter split as below, from make synth-layout LAYOUT_UNIT=<unit> on the RTL of commit 644b9e5, and for the I/O port of commit 12dd1d1. The flow keeps a submodule as its own block only above its size limit, so the cells of smaller submodules (the tracker's response unit, the filter's SECDED coders, the FIFOs of the I/O port's top) are counted in the unit's own logic. The data buffer follows in a table of its own.

.. list-table::
   :header-rows: 1
   :widths: 16 34 14 12 24

   * - Unit
     - Submodule
     - Cells
     - Flops
     - Macros
   * - lhn_ioport
     - unit's own logic, with the AW, AR, candidate and B FIFOs
     - 16,043
     - 2,997
     -
   * -
     - u_rd (read engine)
     - 10,263
     - 1,508
     -
   * -
     - u_wr_order (write order unit)
     - 7,049
     - 901
     -
   * -
     - u_rd_order (read order unit)
     - 7,023
     - 901
     -
   * -
     - u_wr (write engine)
     - 5,035
     - 879
     -
   * -
     - total
     - 45,413
     - 7,186
     - 0
   * - lhn_tracker
     - u_pipe (P1 to P6)
     - 22,977
     - 3,509
     -
   * -
     - u_table (entry flags, fields, release, back-invalidation)
     - 17,551
     - 2,907
     -
   * -
     - u_jobs (job queues)
     - 12,593
     - 1,825
     -
   * -
     - unit's own logic, with the response unit
     - 3,717
     - 79
     -
   * -
     - u_merge
     - 1,437
     - 75
     -
   * -
     - u_rsp.u_arb
     - 410
     - 5
     -
   * -
     - total
     - 58,685
     - 8,400
     - 0
   * - lhn_filter
     - unit's own logic (P3 to P6 registers, sweep, SECDED coders)
     - 30,682
     - 5,285
     -
   * -
     - u_lookup
     - 8,200
     - 249
     -
   * -
     - u_walk_select
     - 5,870
     - 272
     -
   * -
     - four bank wrappers
     - 28
     - 0
     - 24 (fakeram7_64x256)
   * -
     - total
     - 44,780
     - 5,806
     - 24

Data buffer area cuts
^^^^^^^^^^^^^^^^^^^^^

The data buffer was the largest unit at the layout size, so we cut what it held twice or larger than its rules need, without giving up a function, a check, or a throughput or latency figure. The cuts, one commit each, are:

* The DAT-in FIFO has five entries instead of eight, one more than the urgent level that bounds it (see `DAT in and RSP in`_).
* The old-value queue of the atomic path keeps the low 16 bytes and one poison bit, because the rest of an old value is zero and its poison covers the whole flit.
* The FIFO of merged flits has three entries, one less than the merge slots (see `Data buffer`_).
* Each bank has one SECDED decoder, which its readers share, instead of one decoder a reader (four instead of five).
* The DAT-in FIFO and the atomic write-back queue keep their flits unencoded, and the encoder sits behind the queue head. This saves 32 check bits an entry.
* A new DMA write line sets an empty flag for each flit of its mask entry instead of clearing the 64 mask bytes, so the 2,048 mask bits lose their second write port.
* The DAT-out and memory-write FIFOs have three entries instead of four, which keeps one flit a cycle (see `Data buffer`_). The cut (commit 7d6ab88) was reverted once, because random_adm_stress_small_removal_6 then stopped in the coverage build of make test. That hang was in the removal of an agent, not in the data buffer (see `Walker`_), and the cut only changed the timing that led to it. The FIFOs have three entries again on top of the removal fix.
* An atomic operand flit goes from its queue slot straight into the ALU's input register, without the register that it passed through after the target read.

make synth-layout LAYOUT_UNIT=databuf gave the figures below on the commit before the cuts (80bfd53) and on each cut. Every run kept positive setup slack at the slow corner with no port path end that misses. The four bank decoders took between 8,468 and 10,732 cells in these runs with the same decoder RTL, because Yosys and ABC map them differently from run to run, so the cell figure of a single cut is good to about 2,000 cells. The flop counts are exact.

.. list-table::
   :header-rows: 1
   :widths: 12 52 12 12 12

   * - Commit
     - Cut
     - Cells
     - Flops
     - Setup slack
   * - 80bfd53
     - before the cuts
     - 177,130
     - 23,618
     - +157.2 ps
   * - ee61250
     - DAT-in FIFO of five entries
     - 171,277
     - 22,660
     - +157.2 ps
   * - 7174343
     - old values of 16 bytes and one poison bit
     - 167,957
     - 22,136
     - +140.0 ps
   * - 47b12a4
     - merged-flit FIFO of three entries
     - 164,447
     - 21,862
     - +158.0 ps
   * - 9c7a8d2
     - one decoder a bank
     - 162,213
     - 21,862
     - +155.4 ps
   * - d901a7f
     - unencoded DAT-in and write-back queues
     - 158,288
     - 21,574
     - +165.0 ps
   * - 50e3758
     - empty flags for the byte masks
     - 153,043
     - 21,638
     - +172.0 ps
   * - 7d6ab88
     - DAT-out and memory-write FIFOs of three entries (reverted once, see above)
     - 147,821
     - 21,060
     - +168.4 ps
   * - 03a0035
     - operand flit read from its queue slot
     - 146,560
     - 20,812
     - +165.8 ps
   * - b94723d
     - DAT-out and memory-write FIFOs of three entries again, after the removal fix and the merge of the buffer-read request FIFO
     - 146,549
     - 20,833
     - +200.0 ps

Per submodule, before the cuts (commit 80bfd53) and after them (commit 03a0035). The eight RAM macros (fakeram7_64x256) sit in the four bank wrappers in both runs.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Submodule
     - Cells before
     - Flops before
     - Cells after
     - Flops after
   * - u_dma (DMA masks, merge and R reads)
     - 67,981
     - 7,952
     - 52,067
     - 7,742
   * - u_atomic (operand queue, ALU, write-back and old-value queues)
     - 55,508
     - 9,192
     - 48,630
     - 8,292
   * - u_din_fifo (DAT-in FIFO)
     - 14,579
     - 2,565
     - 7,860
     - 1,447
   * - u_out (DAT out)
     - 12,586
     - 1,513
     - 7,291
     - 1,228
   * - u_mem (memory R and W)
     - 12,578
     - 1,250
     - 7,179
     - 957
   * - four bank decoders (inside the readers before)
     -
     -
     - 9,652
     - 0
   * - unit's own logic
     - 7,449
     - 319
     - 7,513
     - 319
   * - u_evt (buffer events)
     - 4,432
     - 811
     - 4,432
     - 811
   * - u_din_enc (SECDED encoder)
     - 1,339
     - 0
     - 1,339
     - 0
   * - u_bank_arb (bank arbiters)
     - 666
     - 16
     - 585
     - 16
   * - four bank wrappers
     - 12
     - 0
     - 12
     - 0
   * - total
     - 177,130
     - 23,618
     - 146,560
     - 20,812

The full-size figure of make synth (190,486 cells on the release RTL) has not been measured again after the cuts.

The arrays of the data buffer and the memory port are written and read a row at a time, but each is below the macro limit, so the wrapper would keep them in flops as well. The FIFOs also present their head without a read cycle, which a RAM with a registered read could only do with a prefetch register. We left them in lhn_fifo.

Three arrays must stay in flops because they are read whole or at several rows a cycle:

* The hazard line CAM (5,376 flops) compares the inserted line with all 128 entries in P2. The next and previous pointers (1,792 flops) are read and written at the rows of a release, an unlink and a link in one cycle.
* The snoop unit's expected-answer vectors (4,096 flops) are read at two rows a cycle, for the RSP answer and for the DAT answer, and written at up to three, because a job can start on a third tracker in the same cycle. Every answer also reads whether its row becomes empty, and every row goes into the OR of the owed view in every cycle.
* The snoop unit's kept-copy vectors (4,096 flops) are read, ORed and written at the two answer rows and cleared at the row of a new job, and read at the reported row. Kept as two arrays, one per answer channel, each would be 128 x 32 bits, exactly at the macro limit, and stay in flops.

The job table of the snoop unit (128 jobs) is written at P6 and read a job at a time, so it is already a lhn_ram_1r1w macro.

The tracker and the I/O port have no further array that the wrapper would place as a macro, so nothing of theirs moved. The tracker's large arrays that are written and read a row at a time are already register files: the static fields (128 x 73), read at P1, and the line copy for memory jobs (128 x 42). The rest stays in flops for these reasons:

* The tracker's 39 flag vectors (4,992 flops) hold one bit a tracker. The pass requests, the four job vectors and the release requests are formed from them for all 128 trackers every cycle and feed round-robin arbiters. A cycle sets flags at the rows of an allocation, a P6 decision, a snoop answer, a buffer event, a CompAck and the job grants, and every tracker that finishes without holding its line frees in the same cycle, so any number of rows can be cleared at once.
* Most message fields (3,456 flops) have more than one read or write row a cycle. The requester (640) is read whole for the agents that hold a tracker, which removal waits on, and at the rows of a CompAck, a WriteData, the CompData job and the RSP job. The transaction number (1,024) is read by both jobs, and the CompData state (384) is written at P6 and at the row of a snoop answer. The response fields (768) and the snooped agent (640) are written at P6 and read at one row, by RSP out and by P1 respectively, so they cannot share a read port, and each is far below the limit. They cannot join the static-field register file either, because that one is written at allocation. Copies of the fields grouped by their reader would be 128 x 20 bits for RSP out and 128 x 16 for CompData, both below the limit, so the wrapper would keep them in flops and only add a read cycle to each job.
* The back-invalidation records (772 flops) are compared with the P6 line at all four rows for the tombstone wake.
* Each order unit of the I/O port compares the ID of a new burst with all 32 slot IDs in the intake cycle, and its go queue takes up to four pushes a cycle.
* The port's R answer FIFO (1,300 flops) presents its head without a read cycle, like the FIFOs above, and none of its other arrays holds more than 800 bits.


Synthesis and layout history
============================

These are the synthesis and layout runs on earlier RTL that the design review draws on, oldest first. The figures of the current RTL are in `Sizes and budgets`_.

Full-size synthesis
-------------------

The first make synth ran with the area script of ABC on the design before the I/O port and the walker were added. It gave 547,117 cells (109 macros) at 4,096 sets and 488,967 cells (37 macros) at 256 sets, so the plan's estimate of 70,000 cells for the rest of the slice was low by a factor of seven. Six units were above 40,000 cells each at 32 agents and 128 trackers:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Unit
     - Cells
     - Note
   * - ingress
     - 124,790
     - 18,506 flops in the request and resend slots
   * - data buffer
     - 92,654
     - 12,688 flops around its four RAM banks
   * - filter
     - 90,315
     - 39,552 at 256 sets
   * - snoop
     - 86,860
     - 10,845 flops of per-tracker answer state
   * - hazard
     - 61,988
     -
   * - tracker table
     - 43,786
     -

The layout therefore goes unit by unit at 256 sets, and the ingress, data buffer, snoop and hazard units needed NUM_AGENTS and NUM_TRACKERS reduced before they could fit the guide. That reduced configuration was not synthesized at the time.

A second run, on the design with the I/O port and the walker but before the DMA merge queue, gave 782,966 cells (109 macros) and 376,239 um2 at 4,096 sets. The data buffer grew to 226,306 cells and 22,930 flops. Most of the growth was its DMA path (113,497 cells), where 8,192 of the 8,936 flops were the 64-bit byte masks of the 128 lines. The I/O port added 69,394 cells (9,923 flops). A mask table sized for the 32 DMA trackers, or kept in a register-file macro, would remove most of that growth.

make synth on the RTL of commit 5ede3f4 (the age-ordered ingress with its payload register file, and the DMA mask table of 32 entries) gave 716,634 cells at 4,096 sets. It missed the clock by 7.6 ps on a round trip from the I/O port through the DMA merge issue, which the registered W beat FIFO then broke.

make synth on the RTL of commit f1f6e00 gave 724,977 cells, 84,651 flops, 111 macros and 368,820 um2 at 4,096 sets. The worst setup slack on the netlist was +425.8 ps at the slow corner, from the data buffer's merge queue through the I/O port's read engine into its read order queue, the same path and slack as on commit bf3af68. make synth-layout on the same RTL, at 256 sets, 8 agents and 32 trackers, gave 449,719 cells, 62,132 flops, 32 macros (24 in the filter, 8 in the data buffer) and 107,678 um2, with a worst setup slack of +492.3 ps at the slow corner on the netlist. The units split as follows:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - make synth, cells (flops)
     - make synth-layout, cells (flops)
   * - data buffer
     - 175,276 (22,057)
     - 160,371 (19,945)
   * - tracker
     - 106,087 (11,182)
     - 58,384 (8,401)
   * - ingress
     - 101,669 (12,317)
     - 36,980 (5,350)
   * - filter
     - 95,932 (5,566)
     - 44,877 (5,806)
   * - snoop
     - 88,558 (11,106)
     - 39,441 (6,157)
   * - I/O port
     - 68,632 (9,918)
     - 69,128 (9,902)
   * - hazard
     - 61,362 (7,764)
     - 13,282 (1,866)
   * - memory port
     - 20,990 (3,901)
     - 20,952 (3,901)
   * - registers
     - 3,721 (369)
     - 3,677 (341)
   * - walker
     - 2,750 (471)
     - 2,627 (463)

The data buffer, the I/O port, the tracker and the filter were above the guide even at the layout size.

Unit layouts
------------

The first make pnr runs gave every port 30% of the period as input and output delay. They met every check (all nets routed, 0 router DRC violations, no negative setup or hold slack at WC and BC) on the register unit (commit 4ca3b62), the hazard unit (756a7a0), the walker and the memory port (bf3af68). The snoop and ingress runs (bf3af68) were stopped in detailed routing, with +623.0 ps and +85.1 ps of setup slack at WC after global routing. The filter, the tracker, the I/O port and the data buffer were not run. At the memory port's 0.3 GB per thousand cells in detailed routing, the data buffer would have needed about 48 GB, twice the 24 GB of the host, and the tracker and the I/O port about 18 and 21 GB. The figures of each run are in `Earlier layout runs`_, and the figures per unit in the README.

Under the 30% budget a path between two units could take 140% of a period and still pass both runs (review finding SR6). From commit 53f8b3d every port carries 55%, which leaves 45% to each side and 10% to the wire, and a path through a unit gets its own share (see `Port budgets of the unit layouts`_). Under these budgets make pnr passed on the walker (commit 53f8b3d), and the register block run on commit 644b9e5 was stopped in detailed routing with +85.4 ps of setup slack at WC after global routing. make synth-layout LAYOUT_UNIT=<unit> found paths through the tracker and ingress that missed by up to 1,224 ps, all on the P1 handshake. On commit 40d77e6 the tracker missed by 929.3 ps and ingress by 176.0 ps, and the other eight units met. The candidate stages at P1 removed both misses.

Placed slice
------------

make place-slice on the release RTL missed by 2,345.4 ps after global placement and by 1,863.5 ps after the flow's buffering step, on the crossing from the data buffer's DMA merge queue into the I/O port's read order queue. That crossing now has a register. With it the placed slice missed by 1,501.7 ps after global placement, from ingress through the tracker's P1 into the filter, and by 684.7 ps after buffering, on a request and grant loop inside the data buffer's merge issue. The candidate stages at P1 and the merge read's request stage (see `Bank requests`_) were made for these two paths. `Earlier layout runs`_ gives the paths and run times.

Data buffer at closure
----------------------

make synth-layout LAYOUT_UNIT=databuf with the merge read's request stage, on commit df723a4, gave 149,672 cells and +171.2 ps of setup slack, with no port path end that misses. After the split into six partitions (commit 36c5ce5) each partition has 7,622 to 44,206 cells and no port path end that misses, and the six hold 150,713 cells in all (see `Partitions of the data buffer`_).
