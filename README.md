# Louiseville-HN

Louiseville-HN is one home-node slice of a 32-cluster server processor. It is the point of coherence and serialization for a hashed sixteenth of physical memory. Agents (the cluster L2 caches) reach it over a credited four-channel protocol of our own, memory sits behind a 256-bit AXI4 master, and software configures it over APB. The RTL is hand-written SystemVerilog.

```
            REQ in                 SNP out   RSP out          RSP in  DAT in      DAT out
              |                       ^         ^                |       |           ^
              v                       |         |                |       v           |
        +-----------+  candidate  +---------------------+  jobs  +--------+   +-------------+
        |  ingress  |------------>|  tracker (P1..P6)   |------->| snoop  |   | data buffer |
        | credits,  |             |  128 trackers,      |<-------|        |   | 128 lines,  |
        | buffers   |             |  decision table,    |  done  +--------+   | SECDED,     |
        +-----------+             |  victims, RSP out   |---------------------| poison      |
                                  +---------------------+   CompData, events  +-------------+
                                   |        |        |                              ^  |
                           insert, |  read, |        | read/write jobs              |  |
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

- Inclusive snoop filter of FILTER_SETS sets by 16 ways (4,096 sets and 65,536 entries at full size) in four one-port banks, with a precise 32-agent presence vector, SECDED on the tag and state words, single-error correction with write-back, a reset sweep, and two victim policies.
- 128 trackers, four of them reserved for back-invalidations, with one active transaction per line, per-line wait lists in arrival order, and the six-stage coherence pipeline that picks a candidate whose bank and set are free.
- ReadShared, ReadUnique, Upgrade, WriteBack and Evict in MESI and MOESI, with direct cache-to-cache transfer on or off, writeback and snoop crossings, stale WriteBack and Evict, corrective passes, and victims with back-invalidation and way hand-over.
- Snoop multicast with answer collection, a 128-line data buffer with SECDED (72,64) and poison, and an AXI4 memory master with up to 64 reads and 32 writes outstanding.
- APB registers: mode, status, error log and interrupt.

Not built yet (the ports exist and are held idle):

- the AXI4 I/O-coherent slave, which is never ready and never responds;
- far atomics, which get CompErr;
- Retry and CreditGrant (a request waits in its ingress buffer until a tracker is free);
- agent removal, filter flush and scrub, and the filter entry read window;
- the uncorrectable filter error policies (quarantine, held by every agent).

## Documents

| document | content |
|---|---|
| doc/interface.rst | ports, messages, decision table, ordering, reset, errors, registers |
| doc/design.rst | microarchitecture |
| doc/design_review.rst | review findings and the tests that cover them |
| doc/protocol_check.rst | the protocol models and what they found |
| sw/lhn_regs.h | register header |

## Building and testing

The checks need Verilator 5.052, slang, Verible, Yosys with read_slang, and gcc. make model also needs rumur (Debian package rumur), and make synth needs OpenROAD-flow-scripts with its ASAP7 platform in $FLOW_HOME. The test command is:

```
make lint test elab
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
| Fairness, 32 agents asking ownership of one line | at most 31 transfers | 31 | make test (fairness, dr7_fairness_classes) |
| Clock | 333 MHz on ASAP7 | not measured, make synth has not finished (see the known issues) | make synth |
| CI time | ten minutes on 8 cores | not shown: lint, test and elab took 26.8 minutes at a load average of 19 to 21, make mutants 8.4 minutes at 11 to 17 | .ci/run |
| Planted faults | every fault killed, at most two waived | 28 killed, M23 and M25 waived, in 8.4 minutes at a load average of 11 to 17 | make mutants |

Both rumur models pass under make model (message model in four mode configurations, pipeline model), with the state counts in doc/protocol_check.rst.

The planted-fault table (dv/mutants/table.tsv) holds 30 deliberate test bugs, 15 of them in control logic: three each in the hazard, ingress, filter, snoop, data buffer, memory port and register units, run against their unit tests, and nine in the tracker, each run against two top-level tests that exercise its line. dv/mutants/draw.sh drew the lines with shuf and picked each fault from its fixed operator list. make mutants applies every row to a copy of the RTL and counts a row as killed only when the testbench itself fails (a check, an assertion or the cycle watchdog), never on a build error or a wall-clock time-out.

In the first complete make mutants run (16.8 minutes at a load average of 15 to 18, with a cold compiler cache for the top-level builds), 26 rows were killed and four tracker rows survived their named tests. M28 and M29 were then run against the Upgrade and writeback-crossing ReadShared tests, which reach their lines, and were killed (a cycle watchdog and a reference-model error), so the table names those tests now. M23 and M25 are waived in dv/mutants/waivers.tsv. M14 (data buffer urgent DAT-in priority) is killed by a phase of unit_databuf that fills the DAT-in FIFO to its urgent level while memory R contends for the same banks and the other banks serve reads. The mutant gives DAT in its bank on every request, so the FIFO never reaches the urgent level and the bench reports it.

The CI times were taken on a shared 8-core machine while other builds ran at normal priority and ours ran under nice 10, so they are not the time on an idle machine. Lint, test and elab used 1,571 CPU-seconds from a clean build folder. The 8.4-minute make mutants run used 672 CPU-seconds and found most objects in the compiler cache that the earlier runs had filled, and the first run with a cold cache for the top-level builds used 1,853.

## Known issues

- make synth has not finished yet. ABC mapped the pipelined hazard unit (42,180 generic gates) only after about 45 minutes at 4,096 sets and about 25 minutes at 256 sets on the loaded machine, and both runs were still mapping the remaining units when these results were written, so there is no cell count, area or timing figure for the slice yet, and 333 MHz is not shown. A run with the hazard unit black-boxed and the rest of the slice flattened handed ABC 221,685 generic gates in one piece and was stopped after 71 minutes.
- The ingress buffers (about 5,500 flops) are not in register-file macros, because all 32 heads are read in the same cycle.
- Mutants M23 and M25 (tracker) survive their tests and are waived. Their reasons were worked out from the RTL and were not proved with eqy or mcy. M25 only adds one stall cycle, and no test measures it.
- make model takes longer than the five-minute budget for three of the four message-model configurations (up to 15 minutes on a loaded machine). The models leave out what doc/protocol_check.rst lists, and the pipeline model does not reach the tombstone wake or the re-pass for want of a reserved tracker.
- CI (.ci/run, make lint test elab and then make mutants) is not shown within the ten-minute aim. On the loaded machine, lint, test and elab alone took 26.8 minutes. In the lint, test and elab part, unit_hazard, then built at -O0 and needing 109 CPU-seconds, ran past the 600-second wall-clock limit, and its bench is now built at -O1.
- The inclusion checker reads filter data bits without their check bits, and the testbench's X checks cannot fire under two-state Verilator.
- The filter's victim tie-break pointer is shared by all sets, and policy 1 is not uniform over candidates.
