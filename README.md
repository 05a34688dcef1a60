# Louiseville-HN

Version 1.0, with the changes listed after the release notes in doc/release.rst (the VERSION register still reads 1.0).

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

Built and tested, each feature with the top-level tests that exercise it (names and patterns of dv/tests/cases/testlist):

| feature | top-level tests |
|---|---|
| Inclusive snoop filter of FILTER_SETS sets by 16 ways (4,096 sets and 65,536 entries at full size) in four one-port banks, with a precise 32-agent presence vector, SECDED on the tag and state words, single-error correction with write-back and a reset sweep | miss_\*, rs_\*, ru_\*, random_big_filter_8, filter_window_\*, error_filter_codes |
| Two victim policies, policy 0 preferring a single sharer (an entry with exactly one presence bit set, whatever its state), policy 1 pseudo-random, and victims with back-invalidation and way hand-over | victim_policy_\*, victim_policy_switch\*, random_quiet_\*, victim_flag_view\*, victim_reserved_wait, dr3_victim_race, victim_wait_\*, dr4_handover_writeback, victim_handover_2, victim_state_error, victim_tag_error |
| Uncorrectable filter words: a broken tag word quarantines its way until reset, a broken state word is rewritten by the next transaction on its line, and both give unknown presence, so every request type, DMA included, snoops every agent that is enabled or in removal, the requester included | unknown_presence_\*, dma_unknown_\*, sr2_tag_error_stale\*, sr5_removal_quarantine, dr6_ue_removal, quarantine_reset, random_dma_state_errors_\*, random_removal_ue_\* |
| 128 trackers, four of them reserved for back-invalidations, one active transaction per line, per-line wait lists in arrival order kept by a three-stage hazard pipeline, and the six-stage coherence pipeline that picks a candidate whose bank and set are free | hr1_\*, dr8_bandwidth, dr4_dma_cycle\*, sr1_dma_backinval, layout_reduced_trackers |
| ReadShared, ReadUnique, Upgrade, WriteBack and Evict in MESI and MOESI, with direct cache-to-cache transfer on or off, writeback and snoop crossings, stale WriteBack and Evict and corrective passes | miss_\*, rs_\*, ru_\*, upgrade_\*, writeback_\*, evict_\*, dr1_owned_readunique, dr2_moesi_readshared, random_mesi_1 to random_moesi_reset_7, layout_\* |
| Retry and CreditGrant with admission in age order on each filter set, a 64-cycle head wait, one retry queue of (agent, class) pairs, grants while trackers are free, promised trackers, the eight-tracker headroom of the low class, and resend slots that need no request credit | fairness, dr7_\*, fairness_retry, fairness_headroom, retry_\*, adm_\*, ao1_retry_age to ao5_high_oldest, bandwidth_retry, retry_recovery, random_retry_\*, random_adm_stress_\*, sr3_retry_bandwidth (known issue) |
| Far atomics (add, and, or, xor, signed and unsigned min and max, swap on 1 to 8 bytes, compare-and-swap on 1 to 16 bytes) at home after exclusive ownership, in a three-stage ALU beside the data buffer, with CompErr for misaligned and unsupported encodings. An Atomic's GoWrite waits for one of 13 atomic credits, which hold room in the buffer's operand queue, so an operand leaves the DAT-in queue in the cycle it reaches its head | atomic_\*, random_atomic_\*, atomic_throughput, atomic_dat_out_starved, atomic_rsp_out_starved, atomic_both_out_starved, stray_writedata_atomic |
| Snoop multicast with answer collection, a 128-line data buffer with SECDED (72,64) and poison that stores only the SnpRespData and WriteData flits that a tracker waits for from their agent, and an AXI4 memory master with up to 64 reads and 32 writes outstanding, whose reads and writes never hold each other up | dr10_snoop_latency, stray_writedata_compdata, stray_snpdata_compdata, stray_writedata_writeback, snoop_latency_moesi_dct, snoop_unused_fields, buffer_correctable, buffer_ue_\*, buffer_errors_no_stream, backpressure_memory, axi_error, error_axi_decerr |
| An AXI4 I/O-coherent slave for DMA: bursts within one line, INCR and WRAP, narrow and unaligned, up to 32 in flight. Reads snoop a Unique or Owned holder and never allocate, full-line writes invalidate every holder, partial writes merge over the owner's dirty data through an eight-flit merge queue with merge credits, and writes with one AXI ID become visible and get B in issue order | dma_\*, stray_snpdata_dma_merge, dr2_dmaread\*, hr2_dma_same_id, random_dma_\*, backpressure_dma, layout_dma_\*, dma_throughput |
| Agent removal with CompErr, drain, back-invalidation and the AGENT_FLUSH_WAIT handshake, filter flush, ECC scrub at a programmed interval and a filter entry read window, all through one walker that takes at least one pipeline pass in sixteen | removal_\*, dr5_removal_retry, comp_err_removal, flush_\*, scrub, walker_\*, random_removal_\*, random_walk_mix_\* |
| APB registers: modes, AGENT_EN and the removal status, flush and scrub control, the error log with a counter per error code, interrupt enable and status, the filter read window, and the read-only CONFIG and VERSION registers (doc/registers.rst, sw/lhn_regs.h) | registers, register_map, config_registers\*, error_\*, stray_\*, mode_change_directed, random_mode_change_\* |
| Reset of each port's logic under traffic, and an access in the first cycle after reset | reset_ports, random_mesi_reset_6, random_moesi_reset_7, retry_reset, atomic_reset, dma_reset, removal_reset, flush_reset, walker_apb_reset, adm_age_reset |

## Documents

| document | content |
|---|---|
| doc/interface.rst | ports, messages, decision table, ordering, reset, errors |
| doc/registers.rst | register map |
| doc/design.rst | microarchitecture, port budgets, storage |
| doc/design_review.rst | review findings and the tests and runs that cover them |
| doc/protocol_check.rst | the protocol models and what they found |
| doc/verification.rst | testbench, reference model, tests, proofs, coverage and planted faults |
| doc/release.rst | release notes |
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
| make test | unit tests and top-level tests with assertions on, each from random initial state on its own seed, on builds instrumented for coverage, measured targets printed |
| make coverage | runs make test if its results do not match the sources, then merges the data of that run: line and branch coverage of the RTL per unit and for the slice, and the cover points with their hits (fails below 90% on either slice figure) |
| make elab | Yosys reads the design with the synthesis flow's read_slang options and RAMs as macros, at 4,096 sets, 256 sets and the layout configuration, and rejects latches, undriven and multiply driven nets on the kept hierarchy (a modport output beside a plain port driving the same net included) and combinational loops after flattening |
| make formal | SymbiYosys proofs at small sizes of the hazard wait lists, the ingress credits, retry queue, retry choice, retry hold and resend order, the I/O port's same-ID order, the tracker pool, the atomic credits, the data buffer's line-event room and bank arbiters, the snoop answers, the FIFO and the round-robin arbiter at four, five and nine ports (doc/verification.rst) |
| make model | the rumur protocol models (outside CI) |
| make synth | ASAP7 synthesis at full size and static timing at 333 MHz (outside CI) |
| make synth-layout | the same for the layout configuration (outside CI) |
| make pnr | placement and routing of one unit of the layout configuration (LAYOUT_UNIT), or of every unit of LAYOUT_UNITS in the Makefile in turn, each checked by syn/pnr_check.sh, with one summary line per run. It fails if any run fails (outside CI) |
| make place-slice | the whole layout configuration through global placement, timed at WC with wires estimated from placement, checked by syn/place_check.sh (outside CI) |
| make netlist-test | the synthesized netlist of the layout configuration in the top-level testbench, one mixed random test (outside CI) |
| make netlist-xprop | the same netlist in Icarus from unknown state, control outputs checked through and after reset (outside CI) |
| make mutants | planted faults against their tests, on copies built like make test. A named test that passed in make test on the same sources is its baseline |

The top-level testbench is built once per filter size and agent and tracker count (``+sets``, ``+agents`` and ``+trackers`` in the testlist, 32 agents and 128 trackers when a test names none), and every test of that configuration runs on that binary with its own plusargs. The tests are methods of one class inside the testbench. Verilator inlines a module task into its caller, which had made the whole test dispatch a single coroutine of about 135,000 lines of C++, too large for gcc to optimize, and it never inlines class methods. A file in dv/tests therefore holds class members only (tasks, functions, variables, localparams). A process that watches the ports goes into dv/tests/lhn_probes.sv, which is included at module scope. A new test is a task in dv/tests, a line in the dispatch of run_test and a line in the testlist.

make test builds the unit benches and the testbench with Verilator's coverage points, each testbench build with its share of the compile jobs, and writes a results file that names the sources it ran on, and make coverage merges the data of that run, so make test coverage (which .ci/run runs beside lint, elab and formal) runs every test once. The planted-fault copies are built the same way, and a named test that passed in make test on the same sources is taken as its baseline. The testbench C++ is compiled at -O1 with Verilator's DFG pass off, except in a build that runs at most two tests of the list (at present the 256-set build), which is compiled at -O0 because there the compile time of -O1 exceeds the run time it saves. The builds that a planted fault uses (4,096 and 16 sets, read from the table) compile Verilator's C++ files one by one, so that ccache can give each mutant copy every object that its change leaves alone, and the other builds join their files into eight groups, which halves their compile time. The unit benches are compiled file by file with the DFG pass off as well, and stay at -O0 apart from the hazard bench, because they run for seconds. dv/run_tests.sh prints the wall and CPU time of every testbench build and the CPU time of every test. It, dv/unit/run_unit.sh and make mutants each give the CPU time of their builds against that of their test runs, and .ci/run prints the wall and CPU time of every stage (Verification, section CI time). A planted-fault row that names several top-level tests runs them one at a time and stops at the first that fails.

## Synthesis and layout

The requirements' layout is the slice with a 4,096-entry filter (256 sets). The layout configuration is FILTER_SETS=256, NUM_AGENTS=8 and NUM_TRACKERS=32 (LAYOUT_SETS, LAYOUT_AGENTS and LAYOUT_TRACKERS in the Makefile). The tracker's DMA quota stays at 32, so at that size DMA bursts may hold every general tracker. Even so the whole slice synthesizes to about 470,000 cells, more than ten times the 40,000-cell layout guide. The data buffer (256-bit flit FIFOs, SECDED around its banks and the atomic operand queue), the I/O port (32 burst slots) and the filter do not shrink with the agent and tracker counts, so no reduced whole slice comes near the guide.

We therefore take the second allowed form and lay the slice out unit by unit at that size, from one config (syn/config.mk) and one SDC (syn/constraints.sdc). LAYOUT_UNIT names the unit (hazard, regs, walker, memport, ingress, snoop, filter, tracker, ioport, databuf) or one of the six partitions of the data buffer (databuf_core, databuf_merge, databuf_atomic, atomic, databuf_out, databuf_dma) or the two of the tracker (tracker_pipe, tracker_state), whose top modules hold wiring only (doc/design.rst, Partitions of the data buffer, Partitions of the tracker). Its interface ports become plain ports, and the SDC's port delays stand for the rest of the slice. A path between two units must fit in one period, with 45% of it in the sender, 10% for the wire and 45% in the receiver, so every port but the clock has 55% of the period as its maximum input and output delay and 0 as its minimum input and output delay while the clock is ideal. The port delays refer to a virtual port clock that stands for the neighbours' registers. It has no latency while the clock is ideal. Once the flow has built the unit's clock tree, syn/port_latency.tcl gives it the mean clock arrival of the unit's register and macro clock pins as source latency, early from the BC corner and late from the WC corner, measured on the wires of each step that times the ports: after the tree on placement wires, before the global routing step's repair on global-route wires, and on the routed design with extracted parasitics, which is the figure that the routed design is signed off with. Every output's maximum delay is lowered by the spread between the two figures, which becomes its minimum delay, so that an output is timed exactly at WC for setup and at BC for hold (doc/design.rst, Port clock). A path from an input to an output of one unit gets its own share of the period with set_max_delay, taken from its place in the slice, and its neighbours on that path get matching port delays. A port driven straight from a register gets 15% as its output share, so that its receiver may take 75%. The SDC names each such path with its shares, and doc/design.rst (Port budgets of the unit layouts) gives the rule and every share. The flow runs the WC and BC corners at 333 MHz, places the fakeram macros with a 2 um halo, and writes the worst setup and hold slack per corner after the final report. syn/pnr_check.sh fails on a missing report, an unrouted net, a router DRC violation, negative setup or hold slack at either corner, or a port clock figure that is missing or that the SDC of its step does not hold (the sign-off SDC of the routed design is written as 6_signoff.sdc beside the flow's results). syn/pnr_retime.sh times the routed design of an earlier run again in the same way.

The wiring between units is not routed. make place-slice takes the whole layout configuration through floorplan, macro placement, global placement and the buffering and sizing step after it, and times it at the WC corner with wire parasitics estimated from the placement, so the paths between units are timed with wires there (below).

```
make synth-layout BUILD=build           # whole slice, cells and flops per unit
make pnr LAYOUT_UNIT=hazard BUILD=build # one unit, NUM_CORES=4 by default
make pnr BUILD=build                    # every unit of LAYOUT_UNITS in turn
make place-slice BUILD=build            # whole slice placed, timed with placement wires
make netlist-test BUILD=build           # whole slice netlist in the top-level testbench
make netlist-xprop BUILD=build
```

make pnr without LAYOUT_UNIT lays out every run of LAYOUT_UNITS in the Makefile in turn. That list is the one place that names the runs: the eight units that fit one run, the two partitions of the tracker and the six partitions of the data buffer. The tracker is listed as its two partitions (LAYOUT_TRACKER_RUNS). syn/pnr_units.sh first checks that every name has its module, so a misspelt run fails at once instead of after the runs before it. Each run prints one line (result, cells at synthesis and finish, router DRC violations, setup and hold slack at WC and BC, wall time, cores and peak memory), the lines of all runs are printed again at the end with the total wall time, and the target fails if any run fails syn/pnr_check.sh.

The runs of make pnr, one row per run, at 333 MHz with the WC and BC corners and the 55% port budgets. The rows marked "ports on the ideal clock" were routed before the port clock, under an SDC that gave every input a minimum delay of 5%. The other rows ran under the port clock, its output rule and inputs with no minimum delay, with the port clock latencies of doc/design.rst (Port clock). The last column compares the run's unit RTL and the SDC with the current commit:

| run | commit | cells (synthesis / finish) | result | router DRC | WC setup / hold slack | BC setup / hold slack | wall time | cores | peak memory | RTL and SDC on the current commit |
|---|---|---|---|---|---|---|---|---|---|---|
| regs | 08146d0 | 4,996 / 5,867 | passed | 0 | +96.4 / +19.8 ps | +253.3 / +29.6 ps | 12 min 49 s | 2 | 2.4 GB | the same |
| walker | 7996d3d | 2,740 / 3,568 | passed | 0 | +21.9 / +20.0 ps | +176.1 / +40.2 ps | 11 min 11 s | 2 | 1.8 GB | the same |
| hazard | a274ca0 | 13,456 / 13,282 | passed | 0 | +8.4 / +50.4 ps | +623.7 / +29.6 ps | 1 h 00 min | 2 | 8.6 GB | the same |
| memport | 03796ce | 20,981 / 22,752 | passed | 0 | +154.2 / +59.9 ps | +230.8 / +12.8 ps | 31 min 03 s | 3 | 7.8 GB | the same |
| snoop | 9d242d5 | 42,151 / 40,962 | passed | 0 | +55.3 / +12.9 ps | +248.4 / +46.3 ps | 51 min 50 s | 6 | 15.0 GB | the same |
| ingress | not run | not run | not run | not run | not run | not run | not run | not run | not run | not run |
| filter | 80bfd53 | 44,780 / not reached | stopped in the clock tree step's hold repair, ports on the ideal clock | not reached | -547.0 ps setup at the csr.init_done output after clock tree synthesis and setup repair, 6,133 hold violations (worst -806.3 ps) when stopped | not reached | stopped at 1 h 01 min | 4 | not recorded | RTL the same, SDC changed (port clock, row write share, inputs with no minimum delay) |
| ioport | 4998cb7 | 45,268 / 48,292 | passed | 0 | +63.7 / +20.2 ps | +182.9 / +40.2 ps | 45 min 41 s | 6 | 15.8 GB | the same |
| tracker_pipe | a274ca0 | 26,987 / 29,321 | passed | 0 | +32.9 / +73.9 ps | +96.9 / +6.5 ps | 1 h 07 min | 3 | 9.9 GB | the same |
| tracker_state | not run | not run | not run | not run | not run | not run | not run | not run | not run | not run |
| databuf_core | not run | not run | not run | not run | not run | not run | not run | not run | not run | not run |
| databuf_merge | not run | not run | not run | not run | not run | not run | not run | not run | not run | not run |
| databuf_atomic | not run | not run | not run | not run | not run | not run | not run | not run | not run | not run |
| atomic | not run | not run | not run | not run | not run | not run | not run | not run | not run | not run |
| databuf_out | not run | not run | not run | not run | not run | not run | not run | not run | not run | not run |
| databuf_dma | not run | not run | not run | not run | not run | not run | not run | not run | not run | not run |

The regs, walker, snoop and I/O port rows come from the current flow, which measures the port clock latency after the tree, before the global routing repair and on the routed design, and signs off with the routed figure (doc/design.rst, Port clock). The I/O port run of commit 4998cb7 passed syn/pnr_check.sh of that commit, which did not yet read the timed figure back from a written SDC, and syn/pnr_retime.sh of commit 0fbcebf gives the same slacks with that check. In the snoop and I/O port runs the global routing step's repair found no hold violation, and the clock tree step's inserted 393 and 3,944 hold buffers. The worst WC hold path of the snoop run (+12.9 ps) goes from the snp.job_targets input to the register of expected answers, and its worst WC setup path (+55.3 ps) from the same input into the job RAM. The hazard, memory port and tracker_pipe rows were signed off with the clock tree step's figure. Their routed designs, timed again with the routed figure by syn/pnr_retime.sh of commit 0fbcebf, met every check:

| run | routed tree latency (early / late) | WC setup / hold slack | BC setup / hold slack |
|---|---|---|---|
| hazard | 91.2 / 176.2 ps | +40.9 / +20.7 ps | +656.2 / +40.5 ps |
| memport | 106.9 / 194.2 ps | +140.8 / +20.5 ps | +230.8 / +29.0 ps |
| tracker_pipe | 121.7 / 218.1 ps | +32.9 / +18.6 ps | +96.9 / +38.1 ps |

Cells of all runs against the make synth-layout total of the same RTL: not summed, because tracker_state, ingress, the filter and the data buffer's partitions have not passed under the current SDC. The runs that passed under it hold 156,579 synthesis cells (regs, walker, hazard, memport, snoop, ioport and tracker_pipe).

The runs shared the 8-core host with other builds (load average 12 to 21). Earlier runs, under the 30% budget that let a path between two units take 140% of a period, are listed in doc/design.rst (Port budgets of the unit layouts). Under it the snoop and ingress runs were stopped in detailed routing. Snoop has since passed under the 55% budgets. Ingress has not been run under them. syn/config.mk gives it 20% utilization and a placement density of 0.40 instead of 30% and 0.55, against the 1,827 router violations of its earlier run, and since the candidate stages make synth-layout LAYOUT_UNIT=ingress meets its port budgets (below). syn/config.mk also gives databuf_atomic, databuf_out and databuf_dma 20% utilization, because their 256-bit ports would crowd the die edge at 30%, and gives the reason for each run that keeps the shared settings. doc/design.rst (Port clock) has the port clock latencies of the runs made under it.

The filter run shows what the unit runs leave out. Its 24 RAM macros make a core of about 380 um on a side at 30% utilization, and its clock tree had to reach them, so the clock arrived at its registers with a large insertion delay. The SDC of that run timed every port against the ideal clock edge, so the whole insertion delay counted against each output (the csr.init_done miss) and against each input's hold check (the 6,133 hold violations, which the flow's hold repair was still working through when we stopped it). In the slice the neighbours' registers see a balanced tree with about the same insertion delay. The ports are now timed against the port clock, which takes the unit's own insertion delay once the flow has built the tree. The other units, with smaller trees (snoop about 330 ps), had absorbed the delay within their budgets. Before the clock tree the filter already missed by 166.4 ps after detailed placement, from the flt.wr_a_valid input into the write pins of a bank macro. The tracker drives that port from its P6 action register, so the row write now has the share of a port driven from a register (tracker 15%, filter 75%, doc/design.rst). The filter has not been run again with either change.

make synth-layout LAYOUT_UNIT=<unit> synthesizes one unit of the layout configuration and times it at the slow corner with an ideal clock against the same SDC, and prints the worst path at every port:

| unit | commit | cells | flops | worst setup slack | port path ends that miss |
|---|---|---|---|---|---|
| data buffer | 5843734 | 145,585 (8 macros) | 21,519 | +164.9 ps | 0 |
| data buffer partition databuf_core | df21b59 | 37,334 (8 macros) | 3,177 | +38.4 ps | 0 |
| data buffer partition databuf_merge | df21b59 | 44,319 | 7,365 | +37.9 ps | 0 |
| data buffer partition databuf_atomic | df21b59 | 34,547 | 6,417 | +96.7 ps | 0 |
| data buffer partition atomic (ALU) | 36c5ce5 | 12,995 | 1,843 | +829.7 ps | 0 |
| data buffer partition databuf_out | df21b59 | 9,665 | 1,513 | +71.9 ps | 0 |
| data buffer partition databuf_dma | df21b59 | 7,620 | 1,079 | +155.3 ps | 0 |
| I/O port | 12dd1d1 | 45,413 | 7,186 | +145.9 ps | 0 |
| tracker | 1a1125b | 63,151 | 9,127 | +93.1 ps | 0 |
| tracker partition tracker_pipe | 5843734 | 26,987 | 4,196 | +93.1 ps | 0 |
| tracker partition tracker_state | 02b065b | 37,515 | 5,281 | +108.7 ps | 0 |
| filter | f808610 | 44,780 (24 macros) | 5,806 | +341.3 ps | 0 |
| snoop | 7e27f0e | 42,151 | 6,636 | +187.1 ps | 0 |
| ingress | 5843734 | 36,699 | 5,365 | +32.7 ps | 0 |
| memory port | f808610 | 20,954 | 3,901 | +205.5 ps | 0 |
| hazard | f808610 | 13,456 | 1,866 | +434.3 ps | 0 |
| regs | 06184f4 | 4,996 | 341 | +195.7 ps | 0 |
| walker | 7e27f0e | 2,740 | 459 | +155.8 ps | 0 |

The filter and hazard figures are from commit f808610, and their own RTL is the same on the current commit. The memory port row is from that commit too, and its RTL has since changed (read and write errors on two event ports). The snoop row is from commit 7e27f0e, with the stray SnpRespData records and the expected answers in the owed view (40,888 cells, 6,348 flops and +251.0 ps on c22ff5d before them). Its worst path runs from the snp.job_valid input to the csr.agent_snp_owed output (5 cells). The walker row is from the same commit, with the wait for trackers and the idle count. The tracker_state row is from commit 02b065b, with the stray WriteData records (36,535 cells, 5,025 flops and +108.4 ps before them, on the c22ff5d merge). Its worst path runs from the allocation flags (u_table/alloc) to the gen_free_any output (5 cells). The regs row is from commit 06184f4, with the eleventh port of the register block for the data buffer's DAT-in errors. On c22ff5d databuf_core had 41,152 cells, 3,554 flops and +47.7 ps, and the register block (commit f7a45f6) 4,971 cells and +185.5 ps. On the snoop row the verdict path from the answer table to datin.sdata_expected has +571.0 ps. tracker_pipe, ingress and the whole data buffer were run on commit 5843734, with the candidate stages in the tracker. Before those stages ingress missed by 176.0 ps at 88 port path ends (commit 40d77e6) and the whole tracker by 929.3 ps, on paths through the tracker's P1 handshake. Ingress's worst path is now from the free count of the P1 interface to its candidate valid (17 cells), and it meets with the smallest margin of any unit. The rows of databuf_core, databuf_merge, databuf_atomic, databuf_out and databuf_dma are from commit df21b59, on which the bank readers pass per-word error masks and log one event a marked word. Before it they had +65.8 ps (databuf_core, commit 06184f4), +52.6 ps (databuf_merge), +169.9 ps (databuf_atomic, c22ff5d), +78.8 ps (databuf_out) and +183.3 ps (databuf_dma, all three on 36c5ce5). The worst path of databuf_merge is now its error valid, from the bank flags to err (6 cells), and the same path limits databuf_atomic (5 cells) and databuf_dma (6 cells). The databuf_out worst path runs from old_valid to old_pop (7 cells), and the databuf_core worst path still runs from the memory event FIFO count to dma_evt_ready (6 cells, 4 on 06184f4), which the change does not touch. The atomic (ALU) row is from commit 36c5ce5. The data buffer row has the merge read's request stage, the DAT-out and memory-write FIFOs back at four entries and the split into partitions (149,672 cells and +171.2 ps before the split, on commit df723a4). It follows eight area cuts (177,130 cells and 23,618 flops before them on the release RTL, and 146,560 cells and 20,812 flops after the last one, on commit 03a0035), of which the FIFOs at three entries were reverted (known issue). The I/O port row follows the order units' smaller tail search (68,216 cells and 9,902 flops on the release RTL). doc/design.rst (Storage outside the RAM macros) gives every cut with its figures and the cells and flops per submodule. The data buffer rows below its own are its six partitions, each synthesized and timed alone against the shares between partitions that syn/constraints.sdc gives, and each below the 45,000 cells that one layout run can take. The whole tracker is above that size, and its two partitions are below it.

make place-slice (syn/place.sh) runs the stock flow for the whole layout configuration through floorplan, macro placement, global placement and the buffering and sizing step that follows (3_4_place_resized, repair_design), with timing-driven and routability-driven placement off to keep the run short. After global placement and again after buffering it estimates the wire parasitics from the placement, times the slice at WC and writes syn/place_report.tcl's short report (cells, macros, die, utilization, worst setup slack, the worst path with its units, cells and wire share), with the run time and peak memory of the step. syn/place_check.sh checks the report after buffering, and fails on a missing or unparsed report, unplaced cells or negative setup slack. The flow's timing repair comes later, in the clock tree step, and is not run.

| stage | commit | cells | worst setup slack at WC | worst path | path cells, delay, wire | wall time, peak memory |
|---|---|---|---|---|---|---|
| after global placement | 5843734 | 416,777 and 32 macros, 595.1 by 595.1 um, 30.1% | -314.3 ps | I/O port read channel register (u_ioport/u_rd) to the s_axi_rresp output of the slice | 10 cells, 1,664.3 ps, 529.1 ps in wires | 37 min 57 s with synthesis and floorplan, 3.3 GB |
| after buffering and sizing | 5843734 | 433,138, 31.0% | +28.7 ps | s_axi_rready input through the I/O port into the tracker's reserved-victim flags (u_tracker.u_state) | 18 cells, 1,312.5 ps after the 1,650 ps input delay, 204.0 ps in wires | 12 min 25 s, 3.5 GB |

syn/place_check.sh passed on this run: no negative setup slack at WC after the buffering step. Commit 5843734 has the tracker's candidate stages and the merge read's request stage. The two paths that missed on commit 5a93c11 are gone: the tracker's P1 handshake from ingress into a filter bank (-1,501.7 ps after global placement) and the data buffer's merge queue pop on its bank grant (-684.7 ps after buffering). Before those, on commit 1bbdba7, the crossing from the data buffer's merge issue into the I/O port missed by 2,345.4 ps, and it now has a register. The path that misses after global placement is an output of the slice held to the 55% port budget, and the buffering step closes it. The flow's timing repair, which comes in the clock tree step, was not run. The host ran a unit layout, synthesis runs and test builds beside this run.

make netlist-test first has Yosys replace every cell of the netlist by its function in the ASAP7 RVT Liberty files, inside the units, which keep their hierarchy and instance names. Verilator is not given the cell instances themselves, because its inlining decision on the 440,000 cells had not finished after an hour. The result is compiled with the fakeram models of syn/models and the top-level testbench, and a 4,000-cycle random test with DMA runs in MOESI with direct transfer at the layout size. The test passes only on the testbench's PASS line. The Liberty functions are the ones synthesis mapped to, so an error in one of them would not show in this test, while make netlist-xprop simulates the ASAP7 Verilog cell models ($FLOW_HOME/platforms/asap7/verilog/stdcell, the RVT files and empty.v). dv/gate/lhn_gate_top.sv wraps the netlist under the RTL's name. It gives the inclusion checker the filter rows from the macro models, and it stops with an error where a test pokes the filter or reads or pokes the data buffer, so tests that inject errors cannot run on the netlist. The bound assertion checkers of rtl/ are not compiled. make netlist-xprop starts the same netlist in Icarus with every register and RAM unknown and every input known and idle. dv/gate/lhn_gate_xprop.sv checks that the valid, ready, credit and interrupt outputs (and pslverr) are known in every cycle from the first clock edge in reset to 64 cycles after the credit return, and that the valid and ready outputs, irq and pready are low in reset.

## Measured results

The make test figures are from the test stage of one .ci/run on commit edfcf83 (8 cores, from a clean clone with an empty HOME), on the coverage builds with every test from random initial state. The other rows name their own runs.

| target | requirement | measured | measured by |
|---|---|---|---|
| Read bandwidth, 32 agents streaming ReadShared misses, 120-cycle memory | R channel at least 90% full | 100% (0.500 lines a cycle) | make test (dr8_bandwidth) |
| Snoop latency on an idle slice, REQ port to SNP port | at most 8 cycles | 8 cycles (ReadShared and ReadUnique, and the port monitor's worst), at the limit because the candidate stage adds a cycle | make test (dr10_snoop_latency) |
| Read bandwidth with the tracker pool short, all low class, every fill bringing an Evict, CompAck 100 cycles late | R channel within 2% of the bound that the specification gives for this stimulus, and the low class at its share of trackers in 99% of the STATUS reads while a request waits | 87.6% (0.438 lines a cycle) against a bound of 94.7%, share held in 92.5% of the reads, no Retry in the measured window (known issue) | make test (sr3_retry_bandwidth) |
| Read bandwidth, 32 agents streaming ReadShared misses, 120-cycle memory, all low class with four requests outstanding per agent | R channel at least 90% full | 100% (0.500 lines a cycle), trackers at most 117 (mean 116.0), 0 Retry. The Retry count is printed, not required, because at this load every head is admitted long before it counts the 64 cycles that Retry needs. retry_recovery holds the Retry requirement | make test (bandwidth_retry) |
| Pass rate, 32 agents streaming ReadShared misses with eight lines in each cache, so that every fill brings an Evict, 120-cycle memory | R channel at least 90% full, which needs 0.9 requests a cycle taken and completed | 100% (0.500 lines a cycle) over 16,000 cycles, 1.000 requests taken a cycle (REQ flits less Retry) and 1.000 completed, from 7,995 ReadShared and 7,998 Evict REQ flits, no Retry | make test (pr1_pass_rate_evict) |
| Retry under streaming load, memory AR and then R held until Retry reaches 16 agents, then released | every retried request granted, resent and served, no request waiting over 1,320 cycles (the bound worked out in doc/verification.rst), and the R channel at least 90% full over 8,000 cycles from 1,000 cycles after the release | 22 Retry to 17 agents in two 600-cycle holds, 22 CreditGrant, 22 resends and 22 served, worst wait 973 cycles, 100% (0.500 lines a cycle) | make test (retry_recovery) |
| DAT in while the mesh withholds DAT-out link credits for 3,000 cycles, eight Atomics, six WriteBacks and two snoops of Modified lines | DAT in never waits and nothing is lost, every message completes with the model's values | 28 DAT-in flits (8 of them operands) taken in the 2,840 cycles without a DAT-out credit, 8 Atomics given GoWrite, every WriteBack in memory before the credits resumed, all values as the model's. On the RTL before the atomic credits (commit f808610) a_din_no_overflow fired at cycle 4,019 | make test (atomic_dat_out_starved) |
| Atomic throughput, 32 agents, Atomics to distinct lines, half misses and half held Modified by another agent | none (0.5 Atomics a cycle allowed by the ports for this mix) | 0.445 Atomics a cycle with the 13 atomic credits, credit held 27.1 cycles on average and 89 at most, every credit held while a GoWrite was due in 403 of the 863 cycles of the window | make test (atomic_throughput) |
| Fairness, 32 agents asking ownership of one line | at most 31 transfers | 31 by the agents and 31 at the ports | make test (fairness) |
| Fairness with both classes and the tracker pool short, retries counted | at most 31 transfers | 31 by the agents and 31 at the ports with 182 requests counted (dr7_fairness_classes), 31 and 31 with 326 requests (fairness_retry), 31 by the agents and 30 at the ports in fairness_headroom, where the low-class request held by the headroom saw 30 | make test (dr7_fairness_classes, fairness_retry, fairness_headroom) |
| DMA throughput, 32 IDs, 120-cycle memory | none | reads 0.213 lines a cycle, full-line writes 0.500 lines a cycle | make test (dma_throughput) |
| Filter flush under traffic | the other agents keep running | 4,096 sets in 46,552 cycles while the other agents went from 539.5 to 528.7 requests per 1,000 cycles | make test (flush_moesi_dct) |
| Clock | 333 MHz on ASAP7 | worst setup slack +508.8 ps at 3.0 ns on the synthesized netlist at 4,096 sets, at the slow corner with an ideal clock and no wires, on commit 5843734. Path: from the rsp_in_flit input, at its 55% input delay, into the tracker's CompAck table (24 cells). 1,402 s and 2.4 GB for the run | make synth |
| Size | none given (40,000-cell layout guide) | 683,826 cells, 84,403 flops, 111 RAM macros and 365,461.7 um2 at 4,096 sets (commit 5843734). Largest units: data buffer 161,678, tracker 113,101, filter 96,110, ingress 89,585, snoop 89,067, hazard 61,306 | make synth |
| Size of the layout configuration (256 sets, 8 agents, 32 trackers) | none given (40,000-cell layout guide) | 419,560 cells, 61,717 flops, 32 RAM macros and 105,268.4 um2 for the whole slice (commit 16304e5), worst setup slack +555.9 ps at the slow corner on the netlist (paddr through the register block into the walker's window entry, 19 cells), 466 s and 1.3 GB for the synthesis step. Largest units: data buffer 141,671, tracker 64,735 (tracker_pipe 27,334 and tracker_state 37,401), filter 45,488, I/O port 45,300 | make synth-layout |
| Routed units of the layout configuration | every standard cell placed and routed, every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, 333 MHz | not met: the register block, walker, hazard, memory port, snoop, I/O port and tracker_pipe runs passed under the current SDC (commits 08146d0, 7996d3d, a274ca0, 03796ce, 9d242d5 and 4998cb7, the hazard, memory port and tracker_pipe runs timed again with the routed tree's latency), 156,579 of the 419,560 cells of make synth-layout on commit 16304e5 (37.3%), counting the synthesis cells of each run. tracker_state, ingress, the filter and the data buffer's partitions have not passed under the current SDC (known issue) | make pnr LAYOUT_UNIT=regs, walker, hazard, memport, tracker_pipe, snoop, ioport, and syn/pnr_retime.sh |
| The whole layout configuration placed and timed with wires | no negative setup slack at WC | met: after the flow's buffering and sizing step, 433,138 cells and 32 macros placed on a 595.1 by 595.1 um die at 31.0% utilization, worst setup slack +28.7 ps at WC, from the s_axi_rready input through the I/O port into the tracker (18 cells, 204.0 ps in wires). Right after global placement -314.3 ps, from the I/O port's read channel register to the s_axi_rresp output (10 cells, 529.1 ps in wires), which the buffering step closes. 37 min 57 s and 3.3 GB to global placement, 12 min 25 s and 3.5 GB for the buffering step, on commit 5843734 | make place-slice |
| Reset from unknown state, layout netlist | every valid, ready, credit and interrupt output known after reset | known in all 152 cycles checked (8 in reset and 144 after, 2,736 checks), and low in reset, on the netlist of make synth-layout of commit 5843734 | make netlist-xprop |
| Layout netlist in the top-level testbench | one mixed test with snoops, a writeback and a DMA write passes | netlist_mixed passed: 623 requests by cycle 4,092, 280 Retry, 158 DMA writes and 109 DMA reads, 128 reads of DMA data checked for same-ID order, 39 filter entries checked for inclusion before the closing flush, and no error from the reference model, the port monitor or the DMA checks, on the netlist of make synth-layout of commit 5843734 (785 s wall time with the cell mapping and the build). The wrapper's view of the atomic credits had to follow the tracker split (commit 7b7524c) before the test would build | make netlist-test |
| CI time | half an hour on 8 cores, and within 100 minutes on 2 | on this host, from a clean clone with an empty HOME and a cold compiler cache: 25.6 minutes (1,537 s) and 142.2 CPU minutes on 8 cores with nothing else running, on commit 694ae8d (332 top-level tests, 91 planted faults): lint 49 s 0.6, make test coverage 642 s 63.6, elab 77 s 1.1, formal 159 s 6.1, then make mutants 895 s 70.7 (wall, CPU minutes). Three planted-fault copies (M88, M90 and M91) took 634 to 659 s each there, against at most 56 s for every other copy, and the copies' builds took 3,814 CPU seconds. The cause was not traced. On commit f6500b5 (323 top-level tests, 90 planted faults) it took 17.8 minutes (1,065 s) and 97.1 CPU minutes. Earlier, 21.3 minutes (1,275 s) and 112.4 CPU minutes on 8 cores with nothing else running, and 48.5 minutes (2,911 s) and 95.9 CPU minutes under taskset on two cores with the other six idle, both on commit aeb3810 (306 top-level tests, 88 planted faults). Per stage (wall, CPU minutes), 8 cores: lint 50 s 0.7, make test coverage 630 s 62.3, elab 82 s 1.1, formal 119 s 4.2, then make mutants 645 s 44.1; 2 cores: lint 59 s 0.5, make test coverage 1,700 s 52.0, elab 103 s 0.8, formal 168 s 2.9, then make mutants 1,211 s 39.7. Before the CPU changes, on commit b296f47 (290 top-level tests, 91 planted faults) on the same host: 1,117 s and 99.6 CPU minutes on 8 cores (lint 31 s, test 460 s, elab 53 s, formal 57 s, mutants 654 s) and 2,852 s and 94.1 CPU minutes on two cores (lint 47 s, test 1,634 s, elab 122 s, formal 147 s, mutants 1,218 s); that commit printed no CPU time per stage. A host of the slower kind took 2,421 s and 213.2 CPU minutes for b296f47 on 8 cores (known issue) | .ci/run |
| Coverage of the RTL over the unit and top-level tests | 90% of lines and 90% of branches | slice 99.5% (643/646) of line points and 99.2% (976/984) of branch points over 17 unit benches and 332 top-level tests, in the 8-core .ci/run on commit 694ae8d (per unit, on the release, in doc/verification.rst) | make coverage (CI stage) |
| Planted faults | every fault killed, at most two waived | 89 of 91 rows killed, M25 waived, M97 proved equivalent by eqy (commit 694ae8d, in the 8-core .ci/run) | make mutants |

Both rumur models pass under make model, each run within the five-minute limit: the message model in four mode configurations at one line, with the ingress head wait, the low-class headroom, the admission order and the checks of the fairness bound and of the head bound, and the pipeline model with the hazard result carried from P4. The state counts and times are in doc/protocol_check.rst. Both models take in the candidate stages of the tracker, with the give-back and the DMA stage's load order (doc/protocol_check.rst). They do not cover the atomic credits or the port-budget cuts in the tracker.

The planted-fault table (dv/mutants/table.tsv) holds 91 deliberate test bugs, 45 of them in control logic, and doc/verification.rst (Planted faults in the tests) tells how the rows came in. M25 survives its tests and is waived in dv/mutants/waivers.tsv. M97 no longer changes the design, because the term it drops is implied by the walker's idle count, and make mutants proves it equivalent with eqy in every run (dv/mutants/equivalent.tsv).

## Known issues

Targets and layout:

- make pnr has met its checks under the current SDC on 156,579 of the 419,560 cells of make synth-layout (37.3%), so the requirement that every standard cell of the layout configuration is placed and routed is not met. The register block, walker, hazard, memory port, snoop, I/O port and tracker_pipe runs passed with inputs at no minimum delay (doc/design.rst, Port clock). What remains:
  - tracker_state (about 36,500 cells) has not been run. A run of that size takes over an hour on three cores and did not fit beside the other work of the host.
  - The filter (44,780 cells) stopped in the clock tree step of its run on commit 80bfd53, when its ports were timed against the ideal clock: csr.init_done missed by 547.0 ps after the clock tree's setup repair and 6,133 inputs had hold violations. The port clock and the row write's 75% share address both, but the filter has not been run again.
  - Ingress (36,699 cells) meets its budgets in make synth-layout since the candidate stages (+32.7 ps on commit 5843734), and has not been run under them. Its 20% utilization and 0.40 density in syn/config.mk, set against the 1,827 router violations of its earlier run, have not been tried.
  - None of the data buffer's six partitions (at most 44,206 cells each) has been through make pnr.
  - The output rule of the port clock (doc/design.rst, Port clock) lowers every maximum output delay by the spread between the BC and WC latencies, so an output's setup check is exact at WC and looser by the spread at BC, and its hold check the other way round. That the loose checks are covered by the exact ones is reasoned, not shown by a run.
  - The port clock stands for neighbours whose registers see this unit's own mean arrival. The sign-off carries no clock uncertainty for skew between units, no check of a unit's spread of arrivals around its mean, and no target insertion delay per corner for the slice's tree, and the assembled slice has not been timed with every unit's routed netlist and parasitics. The snoop run meets WC hold by +12.9 ps, on a path from an input to a register.
  - 6_final.sdc and the flow's own finish metrics keep the global routing step's port clock figure. The sign-off figures are those of 6_corners.rpt and 6_signoff.sdc.
  - The hazard, memory port and tracker_pipe runs were made before the global routing measurement. Their routed designs meet every check when timed again with the routed figure (syn/pnr_retime.sh), but they were not run again.
  Layout runs have now been made in four rounds, so the miss is listed here with the best figures in the table under Synthesis and layout.
- sr3_retry_bandwidth fails its two checks. It asks for a fill within 2% of the bound that the specification gives for its stimulus (all low class, every fill bringing an Evict, CompAck 100 cycles late) and for the low class at its share of trackers in 99% of the STATUS reads while a request waits. In make test on commit 5843734 it reaches 87.6% (0.438 lines a cycle) against a bound of 94.7%, with the share held in 92.5% of the reads and no Retry in the measured window. The release reached 87.8% against 94.8% with the share held in 96.7%, so the fill is 0.2 points lower and the share 4.2 points lower. The fall was traced with counters in a scratch copy of the testbench, not in the product: in 197 of the 201 reads that fall short, admission had been open for the six cycles before, so the missing trackers were free and not reserved while P1 ran behind bursts of releases. Over the 8,001-cycle window P1 spent 305 cycles on Evict re-passes (225 on the RTL just before the candidate stages, commit b296f47) and idled in 199 cycles in which every entry of the ingress stage sat on the bank that P6 wrote, while another waiting head had its bank and set free. Ingress picks a candidate's bank a cycle ahead, and that choice goes stale while the entry waits in the stage. Having ingress also avoid the bank of the pass in P3, or letting P1 fall back to another head, might close the gap and was not tried. Why the re-passes rose was not traced. The test's share check is also looser than the interface specification (Same tracker pool): it counts a released tracker both as busy until STATUS shows it freed and in the reuse window, and counted exactly as the specification counts, from the state in the read's own cycle, the share held in 60.1% of the reads (71.2% on b296f47). The same scratch counters found 1,243 of 7,003 releases in the window after which the tracker was allocated later than the one-a-cycle reuse time of the specification allows, by up to 9 cycles. They compared per tracker, so this may only show the release turn freeing trackers in another order, and it was not resolved which. The remaining 16 cycles or so per line sit in times that the specification does not give (P1 to AR, an Evict's pass to its Comp, the release turn), so they were not added to the bound, and they were not traced further. dr8_bandwidth, without the late CompAck, reaches 100%. This target has had more than two attempts, so the miss is listed here.
- Atomic throughput: atomic_throughput completes 0.445 Atomics a cycle with the 13 atomic credits (0.443 on the release), against 0.5 that the ports allow for its mix (doc/verification.rst, Atomic throughput), and 20 credits or deeper ALU output queues did not raise it. What holds it there has not been traced. The interface specification gives no Atomic target.
- CI time on two cores is not shown to stay within 100 minutes on a host of the slower kind. On this host .ci/run took 48.5 minutes and 95.9 CPU minutes on two cores, and 112.4 CPU minutes on 8 (commit aeb3810), against 94.1 and 99.6 before the CPU changes (commit b296f47). The changes (smaller unit bench C++, -O0 for builds of at most two tests, planted-fault rows that stop at their first kill) did not bring the total down, with 16 top-level tests and the candidate-stage RTL added since; the parts were not measured apart. A host of the slower kind took 213.2 CPU minutes for b296f47 on 8 cores, about 2.1 times this host's figure, so a two-core run there would take about 100 to 120 minutes. Most of a planted-fault copy is its own Verilator run of the whole top (2,383 CPU seconds over 86 copies in the 8-core run), which the compiler cache cannot save; building the units as separate Verilator libraries, so that a copy re-verilates only its own unit, was not tried. CPU time on this host also depends on the load, so figures from different runs are compared only under the same conditions.

Verification gaps:

- The home model checks a victim's evicting flag in a view of the read's set at its memory read (M92 is killed by it) and takes over the flag from later views. A flag lost during a flush, or on a line that an agent in removal held, is not caught: the order in which the walker visits the sets is free, so the ports do not show which entries a walk has marked, and a walk's back-invalidation may clear its mark without a message. The home model also cannot tell whether a full set with a quarantined way still has a free way, so the random removal tests break tag words only in sets that their traffic cannot fill, and the path for a WriteBack or Evict dropped after its agent is out was never reached (0 drops).
- The single-sharer preference of policy 0 is checked where the victim and a single-sharer line of the set were settled 400 cycles before the read and the set was not filled by reads in the last 4,000 cycles. That holds in the victim_policy tests and in random_quiet_mesi and random_quiet_moesi_dct (9 and 14 victims checked), and never in the other random tests. Policy 1's pseudo-random choice is checked only in that it does not always take the single sharer. Four home-model cover points stay at zero (Upgrade from Unique, WriteBack stale while still present, Evict of the Owned owner, WriteData cancelled), because they cannot be reached while the agents keep the agent rules (doc/verification.rst). After a merge of dirty data the reference model names the served partial write by the data written and checks WUSER against that write's strobes, however many partial writes wait on the line. Two waiting writes that would leave the same merged line cannot be told apart, and the model then takes the first. No test builds that case. The testbench agents drop the poison of a fill from their copy, so poisoned dirty data comes only from agents that a test tells to poison their snoop data (dma_merge_poison, dma_stream_stress_*).
- With 13 atomic credits, atomic_dat_out_starved and atomic_both_out_starved send eight Atomics and do not run the credits out. atomic_credits_out does: with DAT out withheld and the GoWrites reaching the agents 600 cycles late, 13 Atomics hold a GoWrite without their operand for 475 cycles (atomic_credits_out in make test, measured on the coverage build that dv/mutants/run.sh uses as its baseline), a port probe fails when more than 13 do, and six WriteBacks and eight Evicts sent meanwhile get their GoWrite or Comp and complete. The copies of M80 and M81 against it (M95, M96) are still killed first by the assertion a_atomic_offer. Run on with a raised error limit, M96 fails the test's own check that 13 GoWrites go out, and M95 fails in the home model on a stray Comp during the filter sweep, before any Atomic, so its port failure does not come from the credits. A copy with only the mask removed, which is not in the table, is reported by the probe one cycle after the assertion a_atomic_go_with_credit. M79 survives atomic_credits_out and is still killed only by a_msg_turn (fairness_retry). M88 (a CreditGrant that skips the head's agent) is first caught by the RTL assertion a_grant_msg_retried, and the port monitor reports it one cycle later.
- A grant condition that fires only while fewer than eight trackers are free (M93) survived retry_recovery, retry_headroom, ao3_pair_queued, ao4_resend_order, dr7_grant_in_flight and dma_quota. retry_grant_hold kills it with its own check: an earlier grant on a set, held 400 cycles in the mesh, holds back the next pair of the queue while 16 more trackers free, and after that grant's resend no CreditGrant follows. The other way a grant is held back while trackers free, the DMA turn, has no such test.
- The hang that random_adm_stress_small_removal_6 showed with the data buffer's DAT-out and memory-write FIFOs at three entries was in the removal of an agent. The agent sent an Evict after it had drained, the Evict got Retry behind a full tracker pool, the agent went out when its walk ended, and ingress dropped the resend that answered the grant without returning the grant's promise and record, which then held every grant and admission (doc/design.rst, Walker). An agent now goes out only when neither ingress nor a tracker holds a request of it, the snoop unit owes it no flit and awaits no answer from it, and a resend from an agent that is out returns its grant. removal_late_evict, removal_evict_held and random_removal_prompt_out_\* reach the first change, and M102 in the planted-fault table removes the wait for ingress and the trackers. The second change acts only on a flit that reaches ingress in the two cycles by which its view lags the walker, which no test builds, so it rests on a reading of the grant records and promises. The FIFOs have three entries again. The per-cut cell figures of the data buffer's area work vary by about 2,000 cells between synthesis runs of the same RTL, so the small cuts are not measured more finely than that.
- The builds with and without coverage points ran one seed as two different tests, because Verilator draws $urandom of every always block from one generator per thread and the coverage points changed the order of the clocked testbench processes within an edge. retry_headroom also failed on that alone: its check that the low-class REQ flit reaches the port first depended on two random mesh delays, so the test now issues the high-class requests once that flit is on the port. The clocked testbench processes now have a generator each (doc/verification.rst, Testbench), and the port monitor prints a digest of every handshake at the ports. On the RTL of the fix, with the FIFOs at three entries, both builds ran 35 top-level tests once (with the C++ compiled mostly at -O0, outside make test): 19 at 4,096 sets, 11 at 16 sets, 2 at 256 sets, 1 at 256 sets with 8 agents and 32 trackers and 2 at 16 sets with 16 agents and 32 trackers, among them random_adm_stress_small_removal_6, retry_headroom and removal_late_evict. Every test passed in both builds with equal digests (doc/verification.rst, Testbench). The full testlist has since run on commit 5843734 in the coverage build of make test only, and random_adm_stress_small_removal_6, retry_headroom and removal_late_evict passed in it.
- The snoop unit keeps one open data answer per tracker, from an expected idx 0 flit to the same agent's idx 1 flit. A second snooped agent that starts a SnpRespData to the same tracker meanwhile is judged stray, and the tracker then waits for that agent's answer without end. The snoop answers of the interface specification give data from one agent per snoop at most, so legal agents never do this, and no test does it.
- A bank reader of the data buffer waits at most 40 cycles in a row for its error queue, because a queued flit gives one event a marked word. The databuf_evt proof bounds only the wait of a queue head (20 cycles). The 40-cycle bound is asserted in simulation (a_err_wait_bound), and only unit_databuf drives it with a long stream of events, for DAT out and memory W, where the readers waited at most 15 cycles. The AXI R, atomic and merge readers are not stressed this way.
- The merge read of the data buffer is the one bank reader whose error events no bench reaches with marked words. unit_databuf marks words on the CompData, memory W and atomic target reads, and unit_databuf_dma on the AXI R and memory W reads. The atomic target flits get corrected words only, because the bench's reference does not model the data of an uncorrectable word.
- The databuf_arb proof assumes that the DAT-in head keeps its request and bank until it is granted and is never held for the error log. Both are asserted in simulation (a_din_req_kept, a_din_never_held), not proved.
- The random filter-error tests (random_dma_state_errors_*, random_removal_ue_*) send an Upgrade or an Atomic as the first request on every line whose word they break, so random DMA traffic no longer finds a broken state word first in them. Unknown presence for a DMA read and a DMA write is reached by dma_unknown_mesi and dma_unknown_moesi_dct only.
- The walker keeps one pass in the pipeline at a time, so a flush visits about one set in eleven cycles.
- walker_scrub_top, which runs scrub until MAINT_STATUS.scrub_rounds stops at 0xFFFF, simulates 6.3 million cycles, and its one run took 2,794 s of wall time on the shared host. It therefore sits in dv/tests/cases/testlist_long, which neither make test nor CI runs (doc/verification.rst gives the command).
- The message model runs at one line to stay within five minutes. It therefore does not check the set rule across lines, second ingress slots (AO2) or the hold of a head whose own pair is queued (AO3), and the models leave out what doc/protocol_check.rst lists. Neither model covers DMA merge credits.
- A back-invalidation that reads a live wake at P5 instead of its carried result does no harm at the ports, so no top-level test can catch that fault. The hazard unit test checks the carried result.
- Mutant M25 (tracker) survives its tests and is waived with a reason worked out from the RTL, not proved with eqy or mcy.
- The memory R and memory W bank ports take their requests from the memory port, and the memory port's queues see the grant through the interface ready in the same cycle. These paths between two units have their shares in the SDC (25% in the data buffer) and no request stage, unlike the other bank ports (doc/design.rst, Bank requests). A stage in the data buffer would add a cycle to every memory fill and memory write, and it was not made.
- Two merges of the same DMA flit start four cycles apart, because the merge pipeline has no forwarding. W beats from the I/O port enter the DMA merge through a two-entry FIFO with a registered ready, which adds a cycle before a W beat can issue (dma_throughput keeps its figures). The Verilator and slang lint do not report a net with two drivers between an interface and a plain port. make elab does, because it checks drivers on the kept hierarchy (doc/verification.rst, Elaboration check).
- The inclusion checker reads filter data bits without their check bits, and the testbench's X checks cannot fire under two-state Verilator.
- The filter's victim tie-break pointer is shared by all sets, and policy 1 is not uniform over candidates.
- make formal checks the ingress retry-queue order only to 12 cycles from reset (ingress_grants), because neither pdr nor k-induction finished it in half an hour. The grant counts have that bound too, except in ingress_resend, which proves them without bound for resends on the set of their retried request. The admission order (AO1) is proved at 2 agents for the fresh requests that P1 takes (ingress_order) and for the heads that get Retry (ingress_retry). The hold of a head whose pair is queued (AO3, ingress_hold and ingress_hold3) is proved by k-induction at 2 and 3 agents and the resend order on a set (AO4, ingress_resend) at 2 agents, all without removal. The 32-burst quota of the whole I/O port has no proof, and the head bound of ingress is proved only with free trackers (doc/verification.rst lists what each proof leaves out).
- The DMA quota of 32 bursts and the eight-tracker low-class headroom are given as fixed numbers. At NUM_TRACKERS 32 the quota is larger than the 28 general trackers, so DMA reads can hold the whole pool (layout_reduced_trackers does so on purpose).
- make netlist-test maps each ASAP7 cell of the netlist to its Liberty function with Yosys before Verilator reads it, because Verilator did not finish elaborating the 440,000 instances of the cell models in 72 minutes. The test therefore takes the cell functions from the same Liberty files that synthesis mapped to, and an error in one of them would not show. make netlist-xprop simulates the ASAP7 Verilog cell models in Icarus. The netlist run checks the 39 filter entries that the agents hold before the closing flush.
