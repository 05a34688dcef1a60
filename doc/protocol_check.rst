Protocol model checking
=======================

The coherence protocol and the coherence pipeline are checked with two Murphi
models run by rumur. They were written from the design specification, before
the RTL, and they share no code with it. ``make model`` builds and runs both
(``dv/protocol/run_models.sh``). It is not part of CI.

Running the models
------------------

``make model`` translates each model with rumur, compiles the verifier with
``cc -O2 -mcx16`` and runs it. The script prints one line per run with the
result, the number of states and rules and the run time, followed by the
model's cover points. It fails when rumur or the compiler is missing, when a
model does not build, when a verifier reports an invariant, assertion,
deadlock or liveness failure, when no summary can be read from its output, and
when a run exceeds ``MODEL_TIME_LIMIT`` seconds (1,800 by default).

An unhit cover point is listed but does not fail the run, because some paths
are unreachable by design (see the findings below).

``MODELS`` picks runs by name (for example ``make model MODELS=pipe``), and
``MODEL_THREADS`` sets the number of verifier threads, which by default is one
per hardware thread.

The message-level model is run once per mode. The mode bits are constants
(``MODE_MOESI``, ``MODE_DCT``) that the script overrides.

Message-level model
-------------------

``dv/protocol/lhn_msg.m`` models three caching agents, two lines and the home
as one serialization point per line.

* Agents hold each line in I, S, E, M or O. They issue ReadShared and
  ReadUnique from I, Upgrade from S or O, WriteBack from M or O and Evict from
  S or E, and they store to E or M lines at any time.
* A pending WriteBack keeps the data in a writeback buffer that answers snoops.
  An agent answers a late GoWrite with WriteData (cancel) once a snoop has
  taken the buffer.
* Every channel is unordered. The protocol allows at most one message in
  flight per agent and line on the request, snoop and response channels, so
  each is a set of single slots. Credit grants are counted per agent and
  class.
* The home has two general trackers, a per-line wait list in arrival order,
  the retry queue of (agent, class) pairs in first-retry order, and promised
  trackers for grants awaiting their resend. A resend always allocates. A
  fresh request allocates only when a tracker is free, the retry queue is
  empty and no grant awaits its resend.
* The home follows the decision table of the design specification, including
  direct transfer, KeepDirty, Upgrade after invalidation handled as
  ReadUnique, the corrective entry update from snoop answers and the memory
  write of dirty data that nobody keeps (design review DR2).
* Every message that its receiver does not expect in its current state is an
  error.

Data is kept as its age in the line's store order. The value of the latest
store has age 0 and anything older has age 1. A store ages every other copy
of the line (caches, writeback buffers, messages, tracker buffers and memory),
so a stale copy never aliases the latest value.

The model checks these properties:

* single writer or multiple readers at every instant;
* every valid copy, and every fill when it arrives, holds the latest store;
* dirty data is never lost: when memory does not hold the latest value, an M
  or O copy, a writeback buffer, dirty data in flight or held for CompData(M),
  or a sharer whose Upgrade takes over an O copy does;
* inclusion, in the form the architecture states: every line an agent holds
  has its presence bit, or the active transaction on the line has an
  invalidating snoop outstanding to the agent;
* the entry is exact for a line that is quiet (no request, message or tracker
  for it): presence equals the holders, Unique means one E or M holder,
  Owned means an O owner with S sharers, Shared means S holders and current
  memory;
* one active transaction per line, and promised trackers are free;
* deadlock (rumur's stuttering check) and the liveness property that from
  every reachable state the slice can drain (no request, retry, grant or
  tracker left).

Pipeline model
--------------

``dv/protocol/lhn_pipe.m`` models the coherence pipeline cycle by cycle for
one filter set of two ways and three lines.

* P1 takes one pass a cycle. Tracker re-passes and back-invalidation passes
  come first, then a new agent request or the next write of a DMA same-ID
  pair. A pass enters only when no pass of its set sits in P2 to P6. There is
  no other bypass.
* P1 allocates the tracker, registers the hazard insert and reads the row.
  The insert is linked at the end of P3, after the releases of that cycle and
  of the two before, so those releases are folded into the result. The result
  is carried with the pass from P4 and is also written to the tracker's hazard
  record. P5 decides only on the carried result and the row read at P1. P6
  writes the whole row, allocates the reserved tracker for a victim and wakes
  the back-invalidation of a line that became a tombstone.
* A release of the predecessor from P4 on is not in the result. It makes the
  successor active, sets its record and wakes it. The pass in flight is then
  dropped at P5 as a waiting one, and the tracker is decided by its next
  pass.
* A pass that makes no insert carries the record as read at P1. A
  back-invalidation that finishes at P6 releases the line or unlinks itself
  according to its record. The model sets the record in the cycle of the
  release, which stands for the look-back of the back-invalidation record in
  the design.
* A back-invalidation enters through its own P1 pass, is inserted right behind
  the victim line's active transaction, checks its way in every pass, hands
  the way over and frees itself when it finds a tombstone or another line in
  the way, and otherwise snoops the holders and installs the read's entry when
  it is active.
* The two writes of a DMA pair release in issue order, so the second one can
  hold its line until the first, on another line, has released.

The model checks one active transaction per line, inclusion in the form
above, a line in at most one way, every evicting way with its
back-invalidation, a hazard record that matches the lists for every linked
tracker, at most one pass of a tracker and of the set in the pipeline, no
second decision pass for one transaction, and the liveness property that
every tracker drains. Reading the result of a pass before P4 is an error,
because the model leaves it undefined until the link.

Results
-------

The figures below were measured by ``make model`` on a shared, heavily loaded
host. The state counts are exact, the times depend on the load. Only the
MESI direct-transfer run and the pipeline run met the five-minute budget for
one model run. The other message runs are a known issue until the message
model is cut down further.

The pipeline run is the one with the hazard result carried from P4, measured
by ``make model MODELS=pipe`` with ``MODEL_THREADS=1``. Before that change the
same model explored 764,131 states. The message runs were not repeated,
because their model did not change.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - States
     - Rules fired
     - Time (s)
   * - msg_mesi
     - pass
     - 4,111,771
     - 16,924,478
     - 362
   * - msg_mesi_dct
     - pass
     - 4,213,036
     - 17,184,572
     - 194
   * - msg_moesi
     - pass
     - 18,554,812
     - 69,527,699
     - 337
   * - msg_moesi_dct
     - pass
     - 19,246,234
     - 71,539,369
     - 895
   * - pipe
     - pass
     - 1,206,619
     - 3,160,972
     - 272

What the models leave out
-------------------------

The models were cut down until each run finished in minutes. They leave out:

* in the message model, more than one outstanding request per agent (the
  agent issues its next request after the last home message of the previous
  one), the second priority class, the DMA requester and mode register writes
  during traffic. The model contains all four (``AGENT_MAX_PENDING``,
  ``CLASSES``, ``DMA_ENABLED``, ``MODE_CHANGES``), but with them the state
  space does not finish in the time limit. A partial run with two classes and
  the DMA requester explored 22 million states without an error and was
  stopped;
* request credits and the outstanding-request limit, which never bind with one
  request per agent;
* the pipeline timing of the home in the message model: the decision,
  response, completion and the successor's decision run in one step, and the
  home takes a snoop answer, CompAck or WriteData in the step that sends it;
* in the pipeline model, protocol content: reads install the requester as the
  only holder and snoop every other holder, snoop answers, CompAck and memory
  responses arrive at any cycle, and there is one agent with one request
  outstanding at a time (``AGENT_MAX_PENDING``). With two outstanding requests
  the run passed 5.4 million states without an error and was stopped;
* the second filter set, so the bank conflict rule is never exercised apart
  from the set rule, and the walker, atomics, partial DMA writes, agent
  removal and filter errors.

Findings
--------

The models found no fault in the design as specified. Two counterexamples
came from the first version of the message model, and in both the design was
right and the model's property too strict. Both are kept as directed tests.

* Full DMA write over a modified line. Stimulus: agent A reads line L (E),
  stores (M), then a DMA master writes the whole of L. Expected: A gets
  SnpInvalidate and answers SnpResp(I) without data, memory ends with the DMA
  data, the entry is invalid and a later read returns the DMA data. Seen: the
  dirty-data property failed while the invalidation was outstanding, because
  A's value had been dropped before the DMA data reached memory. The property
  now treats a full DMA write past its decision as superseding the line.
* DMA read of an exclusive line. Stimulus: A holds L in E, a DMA master reads
  L, A answers SnpData with SnpResp(E) and then stores (E to M). Expected: the
  DMA read returns the value from before the store (from memory), A keeps M
  and memory is not written. Seen: the model checked the DMA data against the
  latest store when the read completed. The read is now checked when the
  owner answers, which is where it is performed.

To show that the properties can fail, two faults of design review DR1 and DR2
were applied to copies of the message model (these are deliberate test bugs
and not part of the project). Sending SnpUniqueFwd to an O owner while other
sharers are snooped with SnpUnique broke the single-writer property after 12
steps (MOESI, direct transfer on). Leaving out the memory write of dirty
snoop data that nobody keeps broke the dirty-data property after 8 steps
(MOESI, a KeepDirty SnpShared meeting a pending WriteBack). The same check on
the pipeline model was not conclusive: with the tombstone wake removed, the
pipeline model still passes with the same state count, so the wake path is
not exercised at the modelled size (see the next list).

Finding HR1 was checked the same way on a copy of the pipeline model. With P5
deciding on the live active flag instead of the carried result, the model
fails with a second decision pass after 26 rules: a DMA write releases the
line while an agent read that linked behind it is in P4, the read is decided
at P5 and decided again by the pass that its wake starts. The cover points of
the pipeline run show that releases fall into every part of the insert: 82,638
hits for a release folded into an insert in P1 to P3, 20,979 for a release of
a request's predecessor while the request's pass is in P4 to P6, and 312 for
the same with a back-invalidation.

Cover points show paths that the runs do not reach:

* WriteData with cancel. A snoop that takes a pending writeback buffer is
  always followed by the corrective pass, which clears the agent's presence
  bit, so the WriteBack is always stale and never gets GoWrite.
* A read that finds no free reserved tracker (pipeline model). With one agent
  and one request at a time, no second victim is needed while the reserved
  tracker is busy.
* A back-invalidation that waits behind a transaction whose own pass later
  leaves a tombstone (pipeline model). The back-invalidation always makes its
  first pass after the DMA write's clearing pass, so the tombstone wake is
  never needed. Reaching it takes a second request from the agent.
* SnpInvalidate answered from a writeback buffer (MESI message runs). It
  needs an O owner or a DMA write.

Decisions the notes did not settle
----------------------------------

These rules were needed to make the models complete. They belong in the
design specification.

* Retry and CreditGrant travel on the unordered response channel, so a grant
  can arrive before the Retry it answers. The agent keeps a grant until it
  holds a retried request of that class, and then resends its oldest one.
* A snooped owner that answers a forwarding snoop from its writeback buffer
  sends SnpRespData (dirty, not forwarded). The home then sends CompData from
  its buffer (M for a ReadUnique, S for a ReadShared), never from memory,
  because the memory write of that data may still be in flight.
* A ReadUnique whose SnpUniqueFwd is answered without forwarding gets
  CompData from the buffer (M if the data was dirty) or, without data, from a
  memory read (E).
* SnpInvalidate answered from a writeback buffer carries the data. The home
  drops it, because an Upgrade requester takes dirty ownership and a full DMA
  write supersedes the line.
* An agent with a pending Evict, or whose writeback buffer a snoop has already
  taken, answers every snoop with SnpResp(I). A snoop to an agent that holds
  nothing and has no WriteBack, Evict or Upgrade pending is an error.
* The low-class admission threshold (eight free trackers) is modelled as both
  trackers free.
* A read that needs a victim and finds no free reserved tracker re-passes at
  once, with no wake event. The victim is the non-evicting way with the
  fewest holders, lowest way first.
