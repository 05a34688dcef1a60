# Louiseville-HN

Louiseville-HN is one home-node slice of a 32-cluster server processor. It is the point of coherence and serialization for a hashed sixteenth of physical memory. Agents (the cluster L2 caches) reach it over a credited four-channel protocol of our own, memory sits behind a 256-bit AXI4 master, and software configures it over APB. The RTL is hand-written SystemVerilog.

```
            REQ in                 SNP out   RSP out          RSP in  DAT in      DAT out
              |                       ^         ^                |       |           ^
              v                       |         |                |       v           |
        +-----------+  candidate  +---------------------+  jobs  +--------+   +-------------+
        |  ingress  |------------>|  tracker (P1..P6)   |------->| snoop  |   | data buffer |
        | credits,  |<------------|  128 trackers,      |<-------|        |   | 128 lines,  |
        | retry     | free count  |  decision table,    |  done  +--------+   | SECDED,     |
        | queue     |             |  victims, RSP out   |---------------------| poison,     |
        +-----------+             +---------------------+   CompData, events  | atomic ALU  |
                                   |        |        |                        +-------------+
                           insert, |  read, |        | read/write jobs              ^  |
                           release |  write |        v                              |  v
                          +--------+  +-----------+  +-----------------------------------+
                          | hazard |  |  filter   |  |        memory port (AXI4)         |
                          | CAM,   |  | 4 banks,  |  +-----------------------------------+
                          | lists  |  | 16 ways   |                   |
                          +--------+  +-----------+                 memory
        APB <-> registers (modes, status, error log, irq)
```

## Features

Built and tested today:

- Inclusive snoop filter of FILTER_SETS sets by 16 ways (4,096 sets and 65,536 entries at full size) in four one-port banks, with a precise 32-agent presence vector, SECDED on the tag and state words, single-error correction with write-back, a reset sweep, and two victim policies. An uncorrectable tag word quarantines its way until reset, an uncorrectable state word is rewritten by the next transaction on its line, and both give unknown presence: every request type snoops every agent that is enabled or in removal, the requester included.
- 128 trackers, four of them reserved for back-invalidations, with one active transaction per line, per-line wait lists in arrival order kept by a three-stage hazard pipeline, and the six-stage coherence pipeline that picks a candidate whose bank and set are free.
- ReadShared, ReadUnique, Upgrade, WriteBack and Evict in MESI and MOESI, with direct cache-to-cache transfer on or off, writeback and snoop crossings, stale WriteBack and Evict, corrective passes, and victims with back-invalidation and way hand-over.
- Retry and CreditGrant: a 64-cycle head wait in ingress, one retry queue of (agent, class) pairs in first-retry order, grants every cycle while trackers are free, promised trackers, the eight-tracker headroom for the low class, and resend slots that need no request credit.
- Far atomics (add, and, or, xor, signed and unsigned min and max, swap on 1 to 8 bytes, compare-and-swap on 1 to 16 bytes) executed at home after exclusive ownership, in a three-stage ALU beside the data buffer, with CompErr for misaligned and unsupported encodings.
- Snoop multicast with answer collection, a 128-line data buffer with SECDED (72,64) and poison, and an AXI4 memory master with up to 64 reads and 32 writes outstanding.
- APB registers: mode, status, error log and interrupt.

Not built yet (the ports exist and are held idle):

- the AXI4 I/O-coherent slave, which is never ready and never responds;
- agent removal, filter flush and scrub, and the filter entry read window.

## Documents

| document | content |
|---|---|
| doc/interface.rst | ports, messages, decision table, ordering, reset, errors, registers |
| doc/design.rst | microarchitecture |
| doc/design_review.rst | review findings and the tests that cover them |
| doc/protocol_check.rst | the protocol models and what they found |
| sw/lhn_regs.h | register header |

## Building and testing

The checks need Verilator 5.052, slang, Verible, Yosys with read_slang, and gcc, and use ccache for the testbench builds where it is installed. make model also needs rumur (Debian package rumur), and make synth needs OpenROAD-flow-scripts with its ASAP7 platform in $FLOW_HOME. The test command, which CI runs through .ci/run, is:

```
make lint test elab
make mutants
```

| target | what it does |
|---|---|
| make lint | Verilator -Wall and slang on the full-size and layout-size builds, Verible format check |
| make test | unit tests and top-level tests with assertions on, measured targets printed |
| make elab | Yosys reads the design with RAMs as macros and rejects latches, loops, undriven and multiply driven nets |
| make model | the rumur protocol models (outside CI) |
| make synth | ASAP7 synthesis at full size and static timing at 333 MHz (outside CI) |
| make mutants | planted faults against their tests |

## Measured results

| target | requirement | measured | measured by |
|---|---|---|---|
| Read bandwidth, 32 agents streaming ReadShared misses, 120-cycle memory | R channel at least 90% full | 100% (0.50 lines a cycle) | make test (dr8_bandwidth) |
| Snoop latency on an idle slice, REQ port to SNP port | at most 8 cycles | 7 cycles | make test (dr10_snoop_latency) |
| Read bandwidth with the tracker pool short, all low class, CompAck 100 cycles late | R channel at least 90% full, with Retry | 87.4% (0.437 lines a cycle), no Retry occurred (known issue) | make test (sr3_retry_bandwidth) |
| Fairness, 32 agents asking ownership of one line | at most 31 transfers | 31 | make test (fairness) |
| Fairness with both classes and the tracker pool short, retries counted | at most 31 transfers | 31 with 144 Retry (dr7_fairness_classes). fairness_retry: 31 counted by the agents, 32 by the port monitor (known issue) | make test (dr7_fairness_classes, fairness_retry) |
| Clock | 333 MHz on ASAP7 | not measured, make synth has not finished (see the known issues) | make synth |
| CI time | ten minutes on 8 cores | 14.2 minutes for lint, test, elab and make mutants from a clean clone with a cold compiler cache, on an 8-core machine with nothing else building (an earlier run of the same code took 18.5) | .ci/run |
| Planted faults | every fault killed, at most two waived | 31 of 33 killed, M23 and M25 waived | make mutants |

Both rumur models pass under make model (message model in four mode configurations, pipeline model), with the state counts in doc/protocol_check.rst.

The planted-fault table (dv/mutants/table.tsv) holds 33 deliberate test bugs, 17 of them in control logic, drawn by dv/mutants/draw.sh with shuf, each fault picked from a fixed operator list. Rows sit in every unit with RTL: hazard, ingress, filter, snoop, data buffer, memory port and registers run against their unit tests, the atomic unit against unit_atomic, and the tracker and the data buffer's atomic path against two top-level tests each that reach their lines. make mutants applies every row to a copy of the RTL and counts a row as killed only when the testbench itself fails (a check, an assertion or the cycle watchdog), never on a build error or a wall-clock time-out. Rows M13 and M24 left the table when their lines left the RTL, and later draws added rows for the atomic unit, the data buffer and ingress.

M23 and M25 survive their tests and are waived in dv/mutants/waivers.tsv. M14 (data buffer urgent DAT-in priority) is killed by a phase of unit_databuf that fills the DAT-in FIFO to its urgent level while memory R contends for the same banks.

## Known issues

- make synth has not finished, so there is no cell count, area or timing figure for the slice, and 333 MHz is not shown. ABC mapped the pipelined hazard unit (42,180 generic gates) after about 45 minutes at 4,096 sets and 25 minutes at 256 sets on a loaded machine, and the runs were stopped while the remaining units were being mapped. A run with the hazard unit black-boxed handed ABC 221,685 generic gates for the rest of the slice and was stopped after 71 minutes.
- CI takes 14.2 minutes, above the ten-minute aim. Verilator inlines every top-level test task into one coroutine of about 135,000 lines, which gcc compiles in under two minutes at -O0 but in over ten at -O1, so the top-level testbench is built at -O0 and its long tests run unoptimized.
- sr3_retry_bandwidth misses its target after two attempts. With the first retry rule every request went through Retry once the pool ran short (40% R-channel fill, RSP out carrying five flits a line). With the head timer that counts only cycles in which the pool itself is short, the all-low-class stream with CompAck 100 cycles late is held to 116 trackers by the eight-tracker headroom, gets no Retry, and fills the R channel to 87.4%, the best figure. dr8_bandwidth, without the late CompAck, reaches 100%.
- fairness_retry fails on the port monitor's count of 32 ownership transfers where the agents count 31, because the monitor counts a transfer at its CompAck and so includes one granted before the REQ flit. Separately, the bound of 31 is argued from admission: a low-class request held at its ingress head by the headroom can be passed by same-line high-class requests before it is admitted or retried. No test has shown more than 31 counted from the REQ flit by the agents, and the specification does not yet bound that wait.
- The ingress buffers (about 5,500 flops) and the resend slots (an estimated 11,500 more, not yet counted by synthesis) are not in register-file macros, because every head is read in the same cycle.
- The home model does not check that a victim was due or legal, that a read whose set was full sends CompData only after its entry is installed, or the operand WriteData of an atomic. Four of its cover points are not hit by the random tests (Upgrade from Unique, WriteBack stale while still present, Evict of the Owned owner, WriteData cancelled).
- The pipeline protocol model (make model) still takes the hazard result at P2, as before the hazard unit was pipelined, and has not been rerun. make model takes longer than the five-minute budget for three of the four message-model configurations, and the models leave out what doc/protocol_check.rst lists.
- A back-invalidation that reads a live wake at P5 instead of its carried result does no harm at the ports, so no top-level test can catch that fault. The hazard unit test checks the carried result.
- Mutants M23 and M25 (tracker) survive their tests and are waived with reasons worked out from the RTL, not proved with eqy or mcy.
- lhn_databuf.sv is about 720 lines, above the 600-line guide for one module. An atomic operand waits at the head of the DAT-in queue when four atomics are already queued, so DAT-out credits withheld for a long time also hold up DAT in.
- The inclusion checker reads filter data bits without their check bits, and the testbench's X checks cannot fire under two-state Verilator.
- The filter's victim tie-break pointer is shared by all sets, and policy 1 is not uniform over candidates.
