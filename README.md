# Louiseville-HN

Louiseville-HN is one home-node slice of a 32-cluster server processor. It is the point of coherence and serialization for a hashed sixteenth of physical memory. Agents (the cluster L2 caches) reach it over a credited four-channel protocol of our own, memory sits behind a 256-bit AXI4 master, and software configures it over APB. The RTL is hand-written SystemVerilog.

```
   REQ in                                        SNP out   RSP out   RSP in
     |                                              ^         ^        |
     v                                              |         |        v
+-----------+  candidates  +----------------------+   jobs   +-----------+
|  ingress  |------------->|  tracker, P1 to P6   |--------->|   snoop   |
|  credits, |<-------------|  128 trackers,       |<---------|           |
|  retry,   |  free count  |  decision tables,    |   done   +-----------+
|  removal  |              |  victims, RSP out    |
+-----------+              +----------------------+
                            ^    ^    |    |    |
                DMA bursts  |    |    |    |    | CompData, atomic and DMA jobs, line events
+-----------+---------------+    |    |    |    v
| I/O port  |                    |    |    |  +--------------------------+  DAT in, DAT out
| AXI4      |<--------------------------------->|  data buffer             |<===>
| slave     |   W and R data     |    |    |  |  128 lines, SECDED,      |
+-----------+                    |    |    |  |  poison, DMA merge, ALU  |
                   walker passes |    |    |  +--------------------------+
+-----------+                    |    |    |               ^  |
| registers,|--------------------+    |    |  read, write  |  v
| walker,   |                         |    +--------->+-------------+
| error log |<=== APB                 |               | memory port |<===> AXI4 master
+-----------+               +---------+-----+         +-------------+
                            v               v
                      +----------+    +----------+
                      |  hazard  |    |  filter  |
                      +----------+    +----------+
```

## Features

Built and tested:

- Inclusive snoop filter of FILTER_SETS sets by 16 ways (4,096 sets and 65,536 entries at full size) in four one-port banks, with a precise 32-agent presence vector, SECDED on the tag and state words, single-error correction with write-back, a reset sweep, and two victim policies. An uncorrectable tag word quarantines its way until reset, an uncorrectable state word is rewritten by the next transaction on its line, and both give unknown presence: every request type, DMA reads and writes included, snoops every agent that is enabled or in removal, the requester included.
- 128 trackers, four of them reserved for back-invalidations, with one active transaction per line, per-line wait lists in arrival order kept by a three-stage hazard pipeline, and the six-stage coherence pipeline that picks a candidate whose bank and set are free.
- ReadShared, ReadUnique, Upgrade, WriteBack and Evict in MESI and MOESI, with direct cache-to-cache transfer on or off, writeback and snoop crossings, stale WriteBack and Evict, corrective passes, and victims with back-invalidation and way hand-over.
- Retry and CreditGrant with admission in age order: a fresh request waits behind every older fresh request on its filter set (heads and second slots, whatever the class), kept by same-set age vectors captured at acceptance. A 64-cycle head wait that counts every refused cycle, Retry only for the oldest head of a set whose (agent, class) pair is not queued, one retry queue of pairs in retry order, grants every cycle while trackers are free except behind an earlier grant on the same set, promised trackers, the eight-tracker headroom for the low class, and resend slots that need no request credit. Request payloads sit in a register file behind the RAM wrapper.
- Far atomics (add, and, or, xor, signed and unsigned min and max, swap on 1 to 8 bytes, compare-and-swap on 1 to 16 bytes) executed at home after exclusive ownership, in a three-stage ALU beside the data buffer, with CompErr for misaligned and unsupported encodings. An Atomic's GoWrite waits for one of four atomic credits, which hold room in the buffer's operand queue, so an operand leaves the DAT-in queue in the cycle it reaches its head, whatever the DAT-out link credits do.
- Snoop multicast with answer collection, a 128-line data buffer with SECDED (72,64) and poison, and an AXI4 memory master with up to 64 reads and 32 writes outstanding, whose reads and writes never hold each other up.
- An AXI4 I/O-coherent slave for DMA: bursts within one line of any size up to 32 bytes a beat, INCR and WRAP, narrow and unaligned, up to 32 bursts in flight on their own trackers. Reads snoop a Unique or Owned holder and never allocate, full-line writes invalidate every holder, and partial writes merge the DMA bytes over the owner's dirty data in the data buffer. Snoop data for a DMA write leaves the DAT-in queue at once for an eight-flit merge queue with a pipelined read-merge-write, and the tracker lets at most four partial writes that may get snoop data hold a merge credit, so DAT in never waits for a merge. Writes with one AXI ID snoop in parallel and become visible, and get B, in issue order. Unsupported bursts get SLVERR in their ID's order.
- Agent removal (software stops the agent's new requests, then CompErr for any that still come, drain, back-invalidation of the agent's lines with SnpUnique to that agent only, the AGENT_FLUSH_WAIT handshake while a way is quarantined), filter flush, ECC scrub at a programmed interval, and a filter entry read window, all through one walker that takes at least one pipeline pass in sixteen.
- APB registers: modes, AGENT_EN and the removal status, flush and scrub control, the error log with a counter per error code, interrupt enable and status, and the filter read window (doc/registers.rst, sw/lhn_regs.h).

## Documents

| document | content |
|---|---|
| doc/interface.rst | ports, messages, decision table, ordering, reset, errors, registers |
| doc/design.rst | microarchitecture |
| doc/design_review.rst | review findings and the tests that cover them |
| doc/protocol_check.rst | the protocol models and what they found |
| sw/lhn_regs.h | register header |

## Building and testing

The checks need Verilator 5.052, slang, Verible, Yosys with read_slang, and gcc, and use ccache for the testbench builds where it is installed. make formal also needs SymbiYosys (sby) with yosys-abc and the Yices and Bitwuzla SMT solvers, make model needs rumur (Debian package rumur), and make synth needs OpenROAD-flow-scripts with its ASAP7 platform in $FLOW_HOME. The test command, which CI runs through .ci/run, is:

```
make lint test elab formal coverage
make mutants
```

| target | what it does |
|---|---|
| make lint | Verilator -Wall and slang on the full-size and layout-size builds, Verible format check |
| make test | unit tests and top-level tests with assertions on, on builds instrumented for coverage, measured targets printed |
| make coverage | runs make test if its results do not match the sources, then merges the data of that run: line and branch coverage of the RTL per unit and for the slice, and the cover points with their hits (fails below 90% on either slice figure) |
| make elab | Yosys reads the design with the synthesis flow's read_slang options and RAMs as macros, at 4,096 sets, 256 sets and the layout configuration, and rejects latches, undriven and multiply driven nets on the kept hierarchy (a modport output beside a plain port driving the same net included) and combinational loops after flattening |
| make formal | SymbiYosys proofs at small sizes of the hazard wait lists, the ingress credits, retry queue, retry hold and resend order, the I/O port's same-ID order, the tracker pool, the atomic credits, the data buffer's line-event room, the snoop answers, the FIFO and the round-robin arbiter (doc/verification.rst) |
| make model | the rumur protocol models (outside CI) |
| make synth | ASAP7 synthesis at full size and static timing at 333 MHz (outside CI) |
| make synth-layout | the same for the layout configuration (outside CI) |
| make pnr | placement and routing of one unit of the layout configuration, checked by syn/pnr_check.sh (outside CI) |
| make place-slice | the whole layout configuration through global placement, timed at WC with wires estimated from placement, checked by syn/place_check.sh (outside CI) |
| make netlist-test | the synthesized netlist of the layout configuration in the top-level testbench, one mixed random test (outside CI) |
| make netlist-xprop | the same netlist in Icarus from unknown state, control outputs checked through and after reset (outside CI) |
| make mutants | planted faults against their tests, on copies built like make test. A named test that passed in make test on the same sources is its baseline |

The top-level testbench is built once per filter size and agent and tracker count (``+sets``, ``+agents`` and ``+trackers`` in the testlist, 32 agents and 128 trackers when a test names none), and every test of that configuration runs on that binary with its own plusargs. The tests are methods of one class inside the testbench. Verilator inlines a module task into its caller, which had made the whole test dispatch a single coroutine of about 135,000 lines of C++, too large for gcc to optimize, and it never inlines class methods. A file in dv/tests therefore holds class members only (tasks, functions, variables, localparams). A process that watches the ports goes into dv/tests/lhn_probes.sv, which is included at module scope. A new test is a task in dv/tests, a line in the dispatch of run_test and a line in the testlist.

make test builds the unit benches and the testbench with Verilator's coverage points and writes a results file that names the sources it ran on, and make coverage merges the data of that run, so make test coverage (which .ci/run runs beside lint, elab and formal) runs every test once. The planted-fault copies are built the same way, and a named test that passed in make test on the same sources is taken as its baseline. The testbench C++ is compiled at -O1 with Verilator's DFG pass off. The builds that a planted fault uses (4,096 and 16 sets, read from the table) compile Verilator's C++ files one by one, so that ccache can give each mutant copy every object that its change leaves alone, and the other builds join their files into eight groups, which halves their compile time. The unit benches are compiled file by file with the DFG pass off as well, and stay at -O0 apart from the hazard bench, because they run for seconds. dv/run_tests.sh prints the build time per configuration and the summed and longest test run times, and .ci/run prints the wall time of every stage.

## Synthesis and layout

The requirements' layout is the slice with a 4,096-entry filter (256 sets). The layout configuration is FILTER_SETS=256, NUM_AGENTS=8 and NUM_TRACKERS=32 (LAYOUT_SETS, LAYOUT_AGENTS and LAYOUT_TRACKERS in the Makefile). The tracker's DMA quota stays at 32, so at that size DMA bursts may hold every general tracker. Even so the whole slice synthesizes to about 450,000 cells, more than ten times the 40,000-cell layout guide. The data buffer (256-bit flit FIFOs and SECDED around its banks), the I/O port (32 burst slots) and the filter do not shrink with the agent and tracker counts, so no reduced whole slice comes near the guide.

We therefore take the second allowed form and lay the slice out unit by unit at that size, from one config (syn/config.mk) and one SDC (syn/constraints.sdc). LAYOUT_UNIT names the unit (hazard, regs, walker, memport, ingress, snoop, filter, tracker, ioport, databuf). Its interface ports become plain ports, and the SDC's port delays stand for the rest of the slice. A path between two units must fit in one period, with 45% of it in the sender, 10% for the wire and 45% in the receiver, so every port but the clock has 55% of the period as its maximum input and output delay, 5% as its minimum input delay and 0 as its minimum output delay. A path from an input to an output of one unit gets its own share of the period with set_max_delay, taken from its place in the slice, and its neighbours on that path get matching port delays. The SDC names each such path with its shares. The wiring between units is not laid out. The flow runs the WC and BC corners at 333 MHz, places the fakeram macros with a 2 um halo, and writes the worst setup and hold slack per corner after the final report. syn/pnr_check.sh fails on a missing report, an unrouted net, a router DRC violation, or negative setup or hold slack at either corner.

```
make synth-layout BUILD=build           # whole slice, cells and flops per unit
make pnr LAYOUT_UNIT=hazard BUILD=build # one unit, NUM_CORES=4 by default
make netlist-test BUILD=build           # whole slice netlist in the top-level testbench
make netlist-xprop BUILD=build
```

The units of the layout configuration that have been through make pnr, at 333 MHz with the WC and BC corners. The budget column gives the maximum port delay of the run: the first rows were run under the earlier budget of 30%, which let a path between two units take 140% of a period, and only the walker has been routed under the 55% budgets.

| unit | commit | port budget | cells (synthesis / finish) | result | router DRC | WC setup / hold slack | BC setup / hold slack | wall time, cores | peak memory |
|---|---|---|---|---|---|---|---|---|---|
| regs | 4ca3b62 | 30% | 3,689 | passed | 0 | +425.3 / +49.0 ps | +865.0 / +52.4 ps | 1 h 48 min, 4 | 3.9 GB |
| hazard | 756a7a0 | 30% | 14,093 placed | passed | 0 | +670.3 / +24.4 ps | +1,461.5 / +49.4 ps | 1 h 08 min, 2 | 5.8 GB |
| walker | bf3af68 | 30% | 2,554 / 3,228 | passed | 0 | +1,043.4 / +46.6 ps | +1,128.3 / +44.4 ps | 27 min, 2 | 1.8 GB |
| memport | bf3af68 | 30% | 20,954 / 23,010 | passed | 0 | +1,042.0 / +43.0 ps | +1,124.6 / +50.0 ps | 1 h 48 min, 2 | 7.5 GB |
| snoop | bf3af68 | 30% | 39,417 / 40,492 after clock tree | stopped in detailed routing | not reached | +623.0 / +49.6 ps after global routing | not reached | stopped at 1 h 06 min, 2 | 0.8 GB when stopped |
| ingress | bf3af68 | 30% | 36,981 / 38,879 after clock tree | stopped in detailed routing | 6,562 after the first iteration, 1,827 at 80% of the second | +85.1 / +42.1 ps after global routing | not reached | stopped at 2 h 13 min, 2 | 11.4 GB when stopped |
| walker | 53f8b3d | 55% | 2,554 / 3,231 | passed | 0 | +133.6 / +45.2 ps | +298.2 / +44.6 ps | 1 h 02 min, 2 | 1.8 GB |
| regs | 644b9e5 | 55% | 3,745 / 4,584 after clock tree | stopped in detailed routing | 121 after the second optimization pass | +85.4 / +39.3 ps after global routing | not reached | stopped at 1 h 09 min, 2 | 2.2 GB when stopped |

Every run shared the 8-core host with other builds (load average 8 to 55), so the wall times are upper figures. The slack after global routing comes from the flow's metrics with estimated wires, at the WC corner only. The snoop run was stopped at the start of detailed routing, when three detailed routers and the other work of the host came near its 24 GB. The ingress run was stopped in its second routing iteration, because it would not have finished before the CI run and the landing, which need the host's memory. The worst setup path of the walker and of the memory port runs from an input port to an output port through a few cells (the window set to the walk candidate's set in the walker, the W strobes from the data buffer to WSTRB in the memory port), so under the 30% budgets it was set by the port delays, not by the unit. The walker was timed again on its routed design under the final SDC, with the same figures and +439.9 ps on the window path. The first regs run under the new budgets (commit 53f8b3d) showed -4.7 ps after global routing on the window way output, because 162 ps of clock latency sat inside its 10% share. Those registers now have 15% and the walker's candidate mux 20%, and the second run was stopped in detailed routing at the deadline for the host's CI run. The hazard and memory port units have not been run again under the 55% budgets.

make synth-layout LAYOUT_UNIT=<unit> synthesizes one unit of the layout configuration and times it at the slow corner with an ideal clock against the same SDC (on the RTL of commit f808610, before the atomic credits and the exact free count, with the SDC of commit f9b6e64):

| unit | cells | flops | worst setup slack | port paths that miss |
|---|---|---|---|---|
| data buffer | 161,691 (8 macros) | 19,945 | +157.1 ps | 0 |
| I/O port | 68,216 | 9,902 | +51.5 ps | 0 |
| tracker | 58,685 | 8,400 | -1,224.1 ps | 126 |
| filter | 44,780 (24 macros) | 5,806 | +341.3 ps | 0 |
| snoop | 39,417 | 6,157 | +160.1 ps | 0 |
| ingress | 36,981 | 5,350 | -1,049.9 ps | 147 |
| memory port | 20,954 | 3,901 | +205.5 ps | 0 |
| hazard | 13,456 | 1,866 | +434.3 ps | 0 |
| regs | 3,745 | 341 | +163.6 ps | 0 |
| walker | 2,554 | 463 | +203.8 ps | 0 |

The tracker and ingress misses are paths through the unit that have no share of their own yet (known issue). The cells and flops per submodule of the four largest units are in the storage section of doc/design.rst. The filter (44,877 cells at commit f1f6e00), the tracker (58,384), the I/O port (69,128) and the data buffer (160,371) are above the guide and have not been run. At about 0.3 GB per thousand cells in detailed routing (the memory port took 7.5 GB for 23,000 cells), the tracker, the I/O port and the data buffer would need about 18, 21 and 48 GB.

make netlist-test first has Yosys replace every cell of the netlist by its function in the ASAP7 RVT Liberty files, inside the units, which keep their hierarchy and instance names. Verilator is not given the cell instances themselves, because its inlining decision on the 440,000 cells had not finished after an hour. The result is compiled with the fakeram models of syn/models and the top-level testbench, and a 4,000-cycle random test with DMA runs in MOESI with direct transfer at the layout size. The test passes only on the testbench's PASS line. The Liberty functions are the ones synthesis mapped to, so an error in one of them would not show in this test, while make netlist-xprop simulates the ASAP7 Verilog cell models ($FLOW_HOME/platforms/asap7/verilog/stdcell, the RVT files and empty.v). dv/gate/lhn_gate_top.sv wraps the netlist under the RTL's name. It gives the inclusion checker the filter rows from the macro models, and it stops with an error where a test pokes the filter or reads or pokes the data buffer, so tests that inject errors cannot run on the netlist. The bound assertion checkers of rtl/ are not compiled. make netlist-xprop starts the same netlist in Icarus with every register and RAM unknown and every input known and idle. dv/gate/lhn_gate_xprop.sv checks that the valid, ready, credit and interrupt outputs (and pslverr) are known in every cycle from the first clock edge in reset to 64 cycles after the credit return, and that the valid and ready outputs, irq and pready are low in reset.

## Measured results

| target | requirement | measured | measured by |
|---|---|---|---|
| Read bandwidth, 32 agents streaming ReadShared misses, 120-cycle memory | R channel at least 90% full | 100% (0.50 lines a cycle) | make test (dr8_bandwidth) |
| Snoop latency on an idle slice, REQ port to SNP port | at most 8 cycles | 7 cycles | make test (dr10_snoop_latency) |
| Read bandwidth with the tracker pool short, all low class, every fill bringing an Evict, CompAck 100 cycles late | R channel within 2% of the bound that the specification gives for this stimulus (94.8% on this RTL), and the low class at its share of trackers in 99% of the STATUS reads while a request waits | 87.8% (0.439 lines a cycle), share held in 96.7% of the reads, no Retry (known issue) | make test (sr3_retry_bandwidth) |
| Read bandwidth, 32 agents streaming ReadShared misses, 120-cycle memory, all low class with four requests outstanding per agent | R channel at least 90% full | 100% (0.500 lines a cycle), trackers at most 117 (mean 115.8), 0 Retry. The Retry count is printed, not required, because at this load every head is admitted long before it counts the 64 cycles that Retry needs, so a Retry would break the head rule. retry_recovery holds the Retry requirement | make test (bandwidth_retry) |
| Retry under streaming load, memory AR and then R held until Retry reaches 16 agents, then released | every retried request granted, resent and served, no request waiting over 1,320 cycles (the bound worked out in doc/verification.rst), and the R channel at least 90% full over 8,000 cycles from 1,000 cycles after the release | 22 Retry to 17 agents in two 600-cycle holds, 22 CreditGrant, 22 resends and 22 served, worst wait 978 cycles, 100% (0.500 lines a cycle) | make test (retry_recovery) |
| DAT in while the mesh withholds DAT-out link credits for 3,000 cycles, eight Atomics, six WriteBacks and two snoops of Modified lines | DAT in never waits and nothing is lost, every message completes with the model's values | 28 DAT-in flits (8 of them operands) taken while the slice had no DAT-out credit, every WriteBack in memory before the credits resumed, all values as the model's. Before the atomic credits a_din_no_overflow fired at cycle 4,019 | make test (atomic_dat_out_starved) |
| Fairness, 32 agents asking ownership of one line | at most 31 transfers | 31 by the agents and 31 at the ports | make test (fairness) |
| Fairness with both classes and the tracker pool short, retries counted | at most 31 transfers | 31 by the agents and 31 at the ports with 174 requests counted (dr7_fairness_classes), 31 and 31 with 327 requests (fairness_retry), 31 and 30 for the low-class request held by the headroom in fairness_headroom | make test (dr7_fairness_classes, fairness_retry, fairness_headroom) |
| Clock | 333 MHz on ASAP7 | worst setup slack +425.8 ps at 3.0 ns on the synthesized netlist at 4,096 sets, at the slow corner with an ideal clock and no wires, on the RTL of commit f1f6e00 (bf3af68 gives the same). Path: from the DMA merge queue's registers in the data buffer through the merge issue and the I/O port's read engine into the I/O port's read order queue, 71 cells. 1,730 s and 2.1 GB for the run | make synth |
| Size | none given (40,000-cell layout guide) | 724,977 cells, 84,651 flops, 111 RAM macros and 368,820 um2 at 4,096 sets, on the RTL of commit f1f6e00 (per unit in doc/design_review.rst, DR9) | make synth |
| CI time | half an hour on 8 cores, and within 100 minutes on 2 | 27.9 minutes (1,672 s) on 8 cores for .ci/run from a clean clone with an empty HOME and a cold compiler cache, with no other work running: lint 77 s, elab 138 s, formal 147 s and make test coverage 1,236 s (unit tests 387 s, top-level tests 1,218 s) side by side, then make mutants in 436 s, 176.2 CPU minutes (commit cc640cd). On 2 cores (taskset -c 0,1, the other six cores loaded by other work) 86.8 minutes (5,210 s): lint 148 s, elab 251 s, formal 317 s, make test coverage 3,527 s, make mutants 1,683 s, 166.5 CPU minutes, on commit de26206, which had 16 fewer top-level tests. The run before tests ran once on instrumented builds took 302 CPU minutes | .ci/run |
| Coverage of the RTL over the unit and top-level tests | 90% of lines and 90% of branches | slice 99.0% (612/618) of line points and 98.7% (938/950) of branch points over 17 unit benches and 274 top-level tests, commit cc640cd (per unit in doc/verification.rst) | make coverage (CI stage) |
| DMA throughput, 32 IDs, 120-cycle memory | none | reads 0.214 lines a cycle, full-line writes 0.500 lines a cycle | make test (dma_throughput) |
| Filter flush under traffic | the other agents keep running | 4,096 sets in 44,242 cycles while the other agents went from 512.5 to 529.7 requests per 1,000 cycles | make test (flush_moesi_dct) |
| Size of the layout configuration (256 sets, 8 agents, 32 trackers) | none given (40,000-cell layout guide) | 449,719 cells, 62,132 flops, 32 RAM macros and 107,678 um2 for the whole slice, worst setup slack +492.3 ps at the slow corner on the netlist (the merge queue to the I/O port's read order queue), on the RTL of commit f1f6e00. Largest units: data buffer 160,371, I/O port 69,128, tracker 58,384, filter 44,877 (per unit in DR9) | make synth-layout |
| Routed units of the layout configuration | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, 333 MHz | met by the register, hazard, walker and memory port units (table under Synthesis and layout). The snoop and ingress runs were stopped in detailed routing, with +623.0 ps and +85.1 ps of setup slack at WC after global routing, and the filter, tracker, I/O port and data buffer have not been run (known issue) | make pnr LAYOUT_UNIT=regs, hazard, walker, memport, snoop, ingress |
| Reset from unknown state, layout netlist | every valid, ready, credit and interrupt output known after reset | known in all 152 cycles checked (2,736 checks), and low in reset (netlist of the RTL of commit f1f6e00) | make netlist-xprop |
| Layout netlist in the top-level testbench | one mixed test with snoops, a writeback and a DMA write passes | netlist_mixed passed: 695 requests by cycle 4,092, 199 Retry, 220 DMA writes and 101 DMA reads, 22 filter entries checked for inclusion before the closing flush, and no error from the reference model, the port monitor or the DMA checks (netlist of the RTL of commit f1f6e00, 12 min 47 s wall time, 6.0 GB) | make netlist-test |
| Planted faults | every fault killed, at most two waived | 81 of 83 rows killed, M23 and M25 waived (commit cc640cd, in the CI run above) | make mutants |

The testbench figures below were taken while the -O1 build was introduced, on a shared 8-core host under a load average of 5 to 30, with LHN_JOBS=2 and without ccache. They are given for comparison only.

| figure | testbench at -O0, test tasks inlined | testbench at -O1, tests as class methods | measured by |
|---|---|---|---|
| generated C++ at 4,096 sets | 435,771 lines, one function of 135,574 | 322,513 lines, largest file 14,531 | dv/run_tests.sh build folder |
| build at 4,096 sets, Verilator files grouped | 128 s wall, 196 s user (load 5) | 126 s wall, 219 s user (load 8) | dv/run_tests.sh, one test in the list |
| build at 4,096 sets, Verilator files ungrouped | not measured | 417 s wall, 379 s user (load 26 to 29) | dv/run_tests.sh, one test in the list |
| miss_mesi, dr8_bandwidth, fairness, random_big_filter_8 | 15.5, 151.0, 67.0, 122.8 s | 3.9, 30.4, 11.5, 27.7 s | both binaries run side by side, one pair at a time |
| all 99 top-level tests | not measured | 862 s summed, longest 60 s (atomic_counter_moesi) | dv/run_tests.sh, two at a time |

Both rumur models pass under make model, each run within the five-minute limit: the message model in four mode configurations at one line, with the ingress head wait, the low-class headroom, the admission order and the checks of the fairness bound and of the head bound, and the pipeline model with the hazard result carried from P4. The state counts and times are in doc/protocol_check.rst.

The planted-fault table (dv/mutants/table.tsv) holds 83 deliberate test bugs, 42 of them in control logic. Rows sit in every unit with RTL: hazard, ingress, filter, snoop, data buffer, memory port, registers, I/O port and walker run against their unit tests, the atomic unit against unit_atomic, and the tracker (with its DMA, unknown-presence and retry lines) and the data buffer's atomic path against the top-level tests that reach their lines. make mutants applies every row to a copy of the RTL and counts a row as killed only when the testbench itself fails (a check, an assertion or the cycle watchdog), never on a build error or a wall-clock time-out. Rows M01 to M51 were drawn by dv/mutants/draw.sh with shuf, each fault picked from a fixed operator list, and rows M13 and M24 left the table when their lines left the RTL. Later draws only added rows, some narrowed to one file and a line pattern (draw.sh -f, -m) so that they land on new code: M36 to M39 on the tracker's retry path, M40 to M42 in the I/O port, M43 to M46 on tracker lines of the DMA path, M47 and M48 on the unknown-presence decision, M49 to M51 in the walker and the register block, and M65 to M67 in the walker's way selection and P5 decision. M68 to M78 were drawn on the admission order in ingress (age vectors, candidate register, retry choice, grant records) and M79 on the tracker's RSP-out turn, and M06 left the table with the shifting ingress slots. The free-count register in the tracker has no new row, because its one logic line already carries M36 and draw.sh leaves out reset conditions. M52 to M64 were written by hand rather than drawn: M52 to M55 on the steps of the DMA merge credits (the room at P5, the return on the snoop data, the park and the wake), M56 and M57 on the DMA rows of unknown presence, and M58 to M64 on the data buffer's merge pipeline (the read-after-write wait, the snoop byte choice, the poison rule, the dirty mask, the room in the event register, the line event of merged snoop data and the mask update). M43 (the flag that releases reads waiting for a reserved tracker) first ran against dma_write_rows_mesi and then against dr3_victim_race and victim_wait_2, which never make a read wait for a reserved tracker, and it survived; it now runs against sr1_dma_backinval, which holds all four. M45 (the keep-check flag of a DMA read) survived dma_write_rows_mesi and now runs against the DMA read tests. M52, M54 and M55 survived the random DMA tests, which never have more than four credit holders at once, and now run against dma_merge_stress_mesi. M62 survived unit_databuf_dma until the bench kept the event port busy.

M80 to M87 were drawn with draw.sh -f on the atomic credits of the tracker, the operand queue and the DAT-in head of the data buffer. M87, on the head's stall for line-event room, survived unit_databuf. The databuf_evt proof shows that the line-event FIFO never holds more than two of its four events, so that stall could never act. It was taken out of the RTL, a_din_evt_room still checks the room, and M87 left the table with its line. M32 moved with the arming of an atomic operand to the GoWrite, and M36 with the free count to its new line that counts the frees of the cycle. After the atomic credits and the free-count change were merged, M79 (the tracker's RSP-out turn) survived random_retry_mesi_9 and dr7_fairness_classes, and M83 (the credit return) survived atomic_dat_out_starved and atomic_random_dat_hold_1. They now run against fairness_retry and atomic_cas_mesi, which kill them through a_msg_turn and a_atomic_take_held. M80, M81 and M79 are killed by assertions that restate the rule they break, which is weaker evidence than a failure at the ports.

M23 and M25 survive their tests and are waived in dv/mutants/waivers.tsv. M14 (data buffer urgent DAT-in priority) is killed by a phase of unit_databuf that fills the DAT-in FIFO to its urgent level while memory R contends for the same banks.

## Known issues

- The synthesis figures are from the netlist only, with an ideal clock and no placement or wires, and the units that have been laid out were laid out alone, so the paths between units (the worst ones at both sizes, from the data buffer's merge queue into the I/O port) have not been timed with wires. make synth missed 333 MHz by 7.6 ps on commit 5ede3f4, on a round trip from the I/O port's W engine through the DMA merge issue and back into the I/O port. The registered W beat FIFO broke that round trip, and make synth on commits bf3af68 and f1f6e00 gives +425.8 ps.
- The slice is far above the 40,000-cell layout guide (724,977 cells at 4,096 sets), and even the layout configuration (256 sets, 8 agents, 32 trackers) is 449,719 cells, so the layout goes unit by unit and the wiring between units is not laid out (see DR9 in doc/design_review.rst). The data buffer (160,371 cells), the I/O port (69,128), the tracker (58,384) and the filter (44,877) are above the guide at that size and have not been placed.
- make pnr has met its checks on four of the ten units (registers, hazard, walker, memory port). The snoop and ingress runs were stopped in detailed routing, for memory and for time, after global routing with +623.0 ps and +85.1 ps of setup slack at WC. Ingress still had 1,827 router violations at 80% of its second iteration, so it needed more iterations than this host could give it. The filter, tracker, I/O port and data buffer have not been run, because they are above the guide. By the memory port's figure the data buffer would need about 48 GB in detailed routing, twice the host's 24 GB, and the tracker and the I/O port about 18 and 21 GB, which the host could give only with nothing else running, for several hours each. This is the second round of layout runs, so the miss is listed here with the best figures in the table under Synthesis and layout.
- make netlist-test maps each ASAP7 cell of the netlist to its Liberty function with Yosys before Verilator reads it, because Verilator did not finish elaborating the 440,000 instances of the cell models in 72 minutes. The test therefore takes the cell functions from the same Liberty files that synthesis mapped to, and an error in one of them would not show. make netlist-xprop simulates the ASAP7 Verilog cell models in Icarus. The netlist run on commit f1f6e00 checks 22 filter entries before the closing flush, the same as the agents hold.
- The home model takes over an evicting flag from the filter view, and it drops a flag learned while an agent was in removal or a flush was running when a later view shows the same entry without it, because a walk's back-invalidation clears its own mark without a message when the walked agents have already lost the line. A slice that lost a victim's flag on a held entry during a removal or a flush would therefore not be caught. The home model also cannot tell whether a full set with a quarantined way still has a free way, so the random removal tests break tag words only in sets that their traffic cannot fill, and the path for a WriteBack or Evict dropped after its agent is out was never reached (0 drops).
- sr3_retry_bandwidth fails its two checks. Its 90% figure came from an earlier request, so it now asks for a fill within 2% of the bound that the specification gives for its stimulus (all low class, every fill bringing an Evict, CompAck 100 cycles late) and for the low class at its share of trackers in 99% of the STATUS reads while a request waits. The bound is 94.8% in the CI run of the final RTL, from 117 trackers held for the times the ports show (doc/verification.rst, Retry under streaming load). Two lost cycles per freed tracker were found and fixed in the RTL (a free count one cycle late, and a candidate register left empty while admission was closed), which raised the fill from 85.8% to 88.3% and the share from 13.1% to 97.5% of the reads on the RTL of that fix. With the atomic credits merged as well, the CI run gives 87.8% against 94.8% and 96.7% of the reads. The remaining 16 cycles or so per line sit in times that the specification does not give (P1 to AR, an Evict's pass to its Comp, the release turn), so they were not added to the bound, and they were not traced further. dr8_bandwidth, without the late CompAck, reaches 100%.
- The 8-core CI figure (27.9 minutes) was taken with no other work on the host, and the 2-core figure (86.8 minutes, with the other six cores busy) is within the 100-minute limit by 13 minutes and was taken before the 16 top-level tests of the atomic credits, the victim policy, retry recovery and the walker timing were added, so CI on a 2-core machine with this test list will take somewhat longer than that figure. The test stage sets the length. Verilator's -MAKEFLAGS option replaces the make job flag, so each testbench build compiles one file at a time, and on 8 cores the two ungrouped builds (4,096 and 16 sets) leave cores idle for most of the stage.
- The random filter-error tests (random_dma_state_errors_*, random_removal_ue_*) send an Upgrade or an Atomic as the first request on every line whose word they break, so random DMA traffic no longer finds a broken state word first in them. Unknown presence for a DMA read and a DMA write is reached by dma_unknown_mesi and dma_unknown_moesi_dct only.
- The walker keeps one pass in the pipeline at a time, so a flush visits about one set in eleven cycles.
- walker_scrub_top, which runs scrub until MAINT_STATUS.scrub_rounds stops at 0xFFFF, simulates 6.3 million cycles, and its one run took 2,794 s of wall time on the shared host. It therefore sits in dv/tests/cases/testlist_long, which neither make test nor CI runs (doc/verification.rst gives the command).
- Four home-model cover points stay at zero (Upgrade from Unique, WriteBack stale while still present, Evict of the Owned owner, WriteData cancelled). They cannot be reached while the agents keep the agent rules, as doc/verification.rst explains. The home model checks the policy's preference for a single sharer only where both lines were settled 400 cycles before the read and the set was not filled by reads in the last 4,000 cycles, so the check applies in the victim_policy tests (five or six victims each) but never in the random tests. The interface specification does not say whether a Unique entry, or an Owned entry with at most one sharer besides the owner, counts as a single sharer, so the tests accept either, and policy 1's pseudo-random choice is checked only in that it does not always take the single sharer. After a merge of dirty data the memory write's WUSER is checked only when one partial write waits on the line.
- The message model runs at one line to stay within five minutes. It therefore does not check the set rule across lines, second ingress slots (AO2) or the hold of a head whose own pair is queued (AO3), and the models leave out what doc/protocol_check.rst lists. Neither model covers DMA merge credits.
- A back-invalidation that reads a live wake at P5 instead of its carried result does no harm at the ports, so no top-level test can catch that fault. The hazard unit test checks the carried result.
- Mutants M23 and M25 (tracker) survive their tests and are waived with reasons worked out from the RTL, not proved with eqy or mcy.
- Two merges of the same DMA flit start four cycles apart, because the merge pipeline has no forwarding. W beats from the I/O port enter the DMA merge through a two-entry FIFO with a registered ready, which adds a cycle before a W beat can issue (dma_throughput keeps its figures). The Verilator and slang lint do not report a net with two drivers between an interface and a plain port. make elab does, because it checks drivers on the kept hierarchy (doc/verification.rst, Elaboration check).
- The inclusion checker reads filter data bits without their check bits, and the testbench's X checks cannot fire under two-state Verilator.
- The filter's victim tie-break pointer is shared by all sets, and policy 1 is not uniform over candidates.
- make formal checks the ingress retry-queue order only to 12 cycles from reset (ingress_grants), because neither pdr nor k-induction finished it in half an hour. The grant counts have that bound too, except in ingress_resend, which proves them without bound for resends on the set of their retried request. The admission-order proof (ingress_order) covers the fresh requests that P1 takes. The hold of a head whose pair is queued (AO3, ingress_hold and ingress_hold3) is proved by k-induction at 2 and 3 agents and the resend order on a set (AO4, ingress_resend) at 2 agents, both without removal. Which head is retried (AO1) and the 32-burst quota of the whole I/O port have no proof, and the head bound of ingress is proved only with free trackers (doc/verification.rst lists what each proof leaves out).
- The DMA quota of 32 bursts and the eight-tracker low-class headroom are given as fixed numbers. At NUM_TRACKERS 32 the quota is larger than the 28 general trackers, so DMA reads can hold the whole pool (layout_reduced_trackers does so on purpose).
- Atomic credits: at most four Atomics are between their GoWrite and the ALU's take of their operand, and no test measures what that cap costs in atomic throughput. atomic_rsp_out_starved passes on the RTL before the atomic credits too, so it does not show the fault. The DAT-in head's bank wait of at most eight cycles rests on the round-robin proof, which covers four and five ports, while the data buffer's arbiters have nine. The operand queue (four entries of 281 bits) and the new bank port have not been through make synth.
- Under the 55% port budgets, make synth-layout LAYOUT_UNIT=tracker misses by 1,224.1 ps and LAYOUT_UNIT=ingress by 1,049.9 ps, on paths through the unit that have no share of their own yet: the walk candidate's set to the filter read and hazard insert at P1 (-1,031 ps, crossing regs, walker and tracker in one cycle), the DMA candidate to the allocation (-1,004.4 ps), the I/O port's read done to the walker's reserved-free flag (-1,224.1 ps), and the free count into the ingress candidate (-1,049.9 ps). The whole slice's make synth-layout meets timing on its netlist (+492.3 ps), so these are budget misses, not slice misses, but they need either a share per path or a register in the RTL before those units can be laid out under the rule. make synth at full size has not been run on the RTL with the atomic credits and the exact free count.
- retry_recovery's checks and the victim_policy tests have not been shown to fail on a planted fault.
