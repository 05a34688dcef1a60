Registers
=========

The register block is an APB4 slave on ``clk`` with 32-bit registers and a 12-bit address.
Every transfer takes the setup cycle and one access cycle. PREADY is low while reset is asserted and high from the second cycle after reset on.
We sample the read data and the error response in the setup cycle and hold them through the access cycle.
PRDATA is zero in the access cycle of a write.
A write takes effect at the end of its access cycle, so a read that follows it back to back returns the new value.

PSLVERR is asserted in the access cycle of a transfer to an unmapped address (any address not in the table below, including one that is not a multiple of four) and of a write to a read-only register.
Such a write changes nothing, and an erroring read returns zero.
A write with PSTRB[0] low changes nothing. Otherwise it writes the whole register, whatever PSTRB[3:1] say.
PPROT is ignored.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ID
     - RO
     - 0x4C48_4E01
     - Block identifier
   * - 0x004
     - MODE
     - RW
     - 0x0000_0000
     - Protocol modes
   * - 0x008
     - AGENT_EN
     - RW
     - see fields
     - Agent enables
   * - 0x00C
     - STATUS
     - RO
     - see fields
     - Filter initialization and tracker occupancy
   * - 0x010
     - ERR_STATUS
     - RW1C
     - 0x0000_0000
     - Error log state
   * - 0x014
     - ERR_INFO0
     - RO
     - 0x0000_0000
     - Code, agent and tracker of the logged error
   * - 0x018
     - ERR_LINE_LO
     - RO
     - 0x0000_0000
     - Line address bits 31:0 of the logged error
   * - 0x01C
     - ERR_LINE_HI
     - RO
     - 0x0000_0000
     - Line address bits 41:32 of the logged error, in bits 9:0
   * - 0x020
     - ERR_COUNT
     - RO
     - 0x0000_0000
     - Error events of every code
   * - 0x024
     - IRQ_EN
     - RW
     - 0x0000_0000
     - Interrupt enables, one bit for each IRQ_STATUS bit
   * - 0x028
     - IRQ_STATUS
     - RW1C
     - 0x0000_0000
     - Interrupt causes
   * - 0x02C
     - AGENT_OUT
     - RO
     - 0x0000_0000
     - Agents that are out
   * - 0x030
     - AGENT_FLUSH_WAIT
     - RO
     - 0x0000_0000
     - Agents in removal that wait for AGENT_FLUSH_DONE
   * - 0x034
     - AGENT_FLUSH_DONE
     - WO
     - 0x0000_0000
     - Write 1 to confirm that the agent has written back its cache
   * - 0x038
     - AGENT_REMOVING
     - RO
     - 0x0000_0000
     - Agents in removal
   * - 0x03C
     - FLUSH_CTRL
     - RW
     - 0x0000_0000
     - Filter flush start and busy
   * - 0x040
     - SCRUB_CTRL
     - RW
     - 0x0000_0000
     - Scrub enable
   * - 0x044
     - SCRUB_INTERVAL
     - RW
     - 0x0000_1000
     - Cycles between scrub passes
   * - 0x048
     - MAINT_STATUS
     - RO
     - 0x0000_0000
     - Walker state, quarantine flag and scrub rounds
   * - 0x04C
     - ERR_CLEAR
     - WO
     - 0x0000_0000
     - Write 1 to clear the error counters
   * - 0x050
     - FLT_WIN_SEL
     - RW
     - 0x0000_0000
     - Set and way of the filter read window. A write starts a read.
   * - 0x054
     - FLT_WIN_STATUS
     - RO
     - 0x0000_0000
     - Read window busy, valid and decode result
   * - 0x058
     - FLT_WIN_TAG_LO
     - RO
     - 0x0000_0000
     - Stored tag bits 31:0
   * - 0x05C
     - FLT_WIN_TAG_HI
     - RO
     - 0x0000_0000
     - Stored tag bits above 31 and the tag check bits
   * - 0x060
     - FLT_WIN_PRESENCE
     - RO
     - 0x0000_0000
     - Stored presence vector
   * - 0x064
     - FLT_WIN_STATE
     - RO
     - 0x0000_0000
     - Stored state, owner, evicting flag and state check bits
   * - 0x080 + 4 x (c - 1)
     - ERR_CNT_<name>
     - RO
     - 0x0000_0000
     - Events of error code c (1 to 11), named as in the code table below
   * - 0x0C0
     - CONFIG
     - RO
     - see fields
     - Filter size, agent count and tracker count of the build
   * - 0x0C4
     - VERSION
     - RO
     - 0x0000_0100
     - Release number

Bits not listed in the field tables read as zero and ignore writes.
A WO register reads as zero without an error response.
Offsets 0x068 to 0x07C, 0x0AC to 0x0BC and 0x0C8 up are unmapped.

Fields
------

.. list-table:: MODE
   :header-rows: 1
   :widths: 12 22 12 54

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 0
     - moesi
     - 0
     - 1 selects MOESI (KeepDirty set on SnpShared and SnpSharedFwd), 0 selects MESI
   * - 1
     - direct_transfer
     - 0
     - 1 lets an owner forward CompData straight to the requester
   * - 3:2
     - victim_policy
     - 0
     - 0 prefers an entry with a single sharer, 1 takes a pseudo-random way. Values 2 and 3 are reserved, read back as written and act as 0

`Mode changes`_ states which transactions a mode change applies to.

.. list-table:: AGENT_EN
   :header-rows: 1
   :widths: 12 22 12 54

   * - Bits
     - Field
     - Reset
     - Meaning
   * - a (0 to NUM_AGENTS-1)
     - enable
     - 1
     - Writing 0 to an enabled agent starts its removal. Writing 1 to an agent that is out enables it again. A bit written to 1 while the agent is in removal takes effect when the agent is out. Reads return the last value written.

Bits from NUM_AGENTS up read as zero and ignore writes. At full size (NUM_AGENTS 32) the reset value is 0xFFFF_FFFF.

.. list-table:: STATUS
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 0
     - init_done
     - The filter sweep after reset has finished (0 during the sweep)
   * - 15:8
     - trk_busy
     - Trackers allocated, 0 to 128

.. list-table:: ERR_STATUS
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 0
     - valid
     - An error is logged in ERR_INFO0 and ERR_LINE. Write 1 to clear
   * - 1
     - overflow
     - An error event was not logged because the log was full or another unit's event won the same cycle. Write 1 to clear

.. list-table:: ERR_INFO0
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - code
     - Error code, see below
   * - 8:4
     - agent
     - Agent named by the event
   * - 15:9
     - tracker
     - Tracker named by the event (0 for ingress events)

.. list-table:: IRQ_STATUS
   :header-rows: 1
   :widths: 12 22 14 52

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - err
     - RO
     - Copy of ERR_STATUS.valid
   * - 1
     - flush_done
     - RW1C
     - Set when a filter flush finishes
   * - 2
     - agent_out
     - RW1C
     - Set when an agent becomes out
   * - 3
     - flush_wait
     - RO
     - Some bit of AGENT_FLUSH_WAIT is set

The ``irq`` output is the OR of IRQ_STATUS AND IRQ_EN over bits 3:0, a level from flops. IRQ_EN bits 3:0 enable the causes of the same bit positions. When the event that sets a RW1C bit and the write that clears it fall in the same cycle, the bit stays set.

.. list-table:: Agent removal registers
   :header-rows: 1
   :widths: 22 78

   * - Register
     - Bit a
   * - AGENT_REMOVING
     - Set by the write that clears AGENT_EN bit a of an agent that is not in removal and not out, from the second cycle after its access cycle. Cleared when the agent is out.
   * - AGENT_FLUSH_WAIT
     - Set when the walk for agent a has finished while some way of the filter is quarantined. Cleared when the agent is out.
   * - AGENT_FLUSH_DONE
     - Writing 1 while AGENT_FLUSH_WAIT bit a is set makes the agent out as soon as no message is left between it and the slice (see the interface specification, Agent removal and maintenance). Writing 1 to any other bit has no effect.
   * - AGENT_OUT
     - Set when the agent is out. Cleared from the second cycle after the access cycle A of the write that sets AGENT_EN bit a. For a bit set during removal, A is the cycle before the first cycle in which AGENT_OUT shows the agent, so the bit reads 1 in that one cycle.

An agent that is enabled again is owed two request credits from cycle A+3, where A is the access cycle of the AGENT_EN write. They go back with the other credits, one credit a cycle and round-robin over the agents owed one, so the first pulse comes in cycles A+4 to A+4+(NUM_AGENTS-1) and the second at most NUM_AGENTS cycles after the first. When no other agent is owed a credit, the pulses come in cycles A+4 and A+5. For a bit set again before the agent is out, A is the cycle before the first cycle in which AGENT_OUT shows the agent. AGENT_REMOVING, AGENT_FLUSH_WAIT and AGENT_OUT are never set for an agent from NUM_AGENTS up.

.. list-table:: FLUSH_CTRL
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 0
     - busy
     - Writing 1 starts a flush when none is running. The bit reads 1 until the walker has visited every set and every back-invalidation of the flush has finished, and then clears and sets IRQ_STATUS.flush_done. Writing 0, or writing 1 during a flush, has no effect.

.. list-table:: SCRUB_CTRL and SCRUB_INTERVAL
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Meaning
   * - SCRUB_CTRL.enable
     - 0
     - 1 runs scrub passes, visiting the sets in increasing order and starting again at set 0 after the last set. The first pass is requested SCRUB_INTERVAL cycles after the write that sets the bit (in cycle A+N+1 for access cycle A and interval N), not at once. Writing 0 drops a pass that is requested but has not started
   * - SCRUB_INTERVAL.cycles
     - 23:0
     - Cycles between scrub pass requests while scrub is enabled. Zero acts as one. The count stops while a requested pass waits for the pipeline. A new value applies to the count in progress, so a pass is requested at once when the count has already reached it. Clearing SCRUB_CTRL.enable restarts the count.

.. list-table:: MAINT_STATUS
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 0
     - flush_busy
     - Same as FLUSH_CTRL.busy
   * - 1
     - removal_busy
     - A walk round for agents in removal is under way. The bit is set from the start of the round and clears in the cycle in which its agents enter AGENT_FLUSH_WAIT or, with no way quarantined, before AGENT_OUT shows them. It reads 0 while agents only wait in AGENT_FLUSH_WAIT, a filter flush included, and while a drained agent waits for a round under way to end. A flush round that also walks an agent that had drained when it started shows here as well
   * - 2
     - quarantine
     - Some way of the filter is quarantined (cleared only by reset)
   * - 31:16
     - scrub_rounds
     - Scrub rounds completed over every set since reset, stopping at 0xFFFF

.. list-table:: ERR_CLEAR
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 0
     - counters
     - Writing 1 clears ERR_COUNT and every ERR_CNT register. An event in the cycle of that write is counted from zero.

.. list-table:: Filter read window
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Meaning
   * - FLT_WIN_SEL.set
     - 11:0
     - Set to read. Bits from SET_W up read as zero and ignore writes.
   * - FLT_WIN_SEL.way
     - 19:16
     - Way to read
   * - FLT_WIN_STATUS.busy
     - 0
     - A read is waiting for its pipeline pass. Set by the write to FLT_WIN_SEL.
   * - FLT_WIN_STATUS.valid
     - 1
     - The data registers hold the way named by FLT_WIN_SEL. Cleared by the write to FLT_WIN_SEL, set when its pass leaves P6.
   * - FLT_WIN_STATUS.tag_ce, tag_ue
     - 4, 5
     - The tag word had a correctable or an uncorrectable error
   * - FLT_WIN_STATUS.state_ce, state_ue
     - 6, 7
     - The state word had a correctable or an uncorrectable error
   * - FLT_WIN_TAG_LO.tag
     - 31:0
     - Stored tag bits 31:0
   * - FLT_WIN_TAG_HI.tag
     - 1:0
     - Stored tag bits 33:32 (zero when TAG_W is 32 or less). Tag bits above 33, which exist below 256 sets, are not shown.
   * - FLT_WIN_TAG_HI.check
     - 14:8
     - Stored tag check bits
   * - FLT_WIN_PRESENCE.presence
     - 31:0
     - Stored presence vector
   * - FLT_WIN_STATE.fstate
     - 1:0
     - Stored state (0 Invalid, 1 Shared, 2 Unique, 3 Owned)
   * - FLT_WIN_STATE.owner
     - 8:4
     - Stored owner
   * - FLT_WIN_STATE.evicting
     - 12
     - Stored evicting flag
   * - FLT_WIN_STATE.check
     - 22:16
     - Stored state check bits

The window shows the words as they are stored, before correction. The read is made by a pass of its own through the coherence pipeline, so it sees the row with the writes of every older pass and never races with a transaction. A write to FLT_WIN_SEL during a read replaces the selection, and the data registers then show the later selection.

.. list-table:: CONFIG
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - sets_log2
     - log2 of the filter sets (FILTER_SETS)
   * - 13:8
     - agents
     - Configured agent count (NUM_AGENTS)
   * - 23:16
     - trackers
     - Tracker count (NUM_TRACKERS)

.. list-table:: VERSION
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - minor
     - Minor release number, 0
   * - 15:8
     - major
     - Major release number, 1

CONFIG and VERSION are constants of the build, so software can tell which configuration it runs on before it sizes agent masks, set numbers or tracker counts.
CONFIG reads 0x0080_200C at full size (4,096 sets, 32 agents, 128 trackers) and 0x0020_0808 in the layout configuration (256 sets, 8 agents, 32 trackers).
Like every other read-only register, a write to either one is answered with PSLVERR and changes nothing.

Error log
---------

Every event is counted, also when RSP in and DAT in bring one each in the same cycle.
ERR_COUNT adds every event of every unit and stops at 0xFFFF. ERR_CNT_<name> adds the events of its code in the same way.
While ERR_STATUS.valid is clear, the first event is logged into ERR_INFO0, ERR_LINE_LO and ERR_LINE_HI and valid is set.
The line fields are zero for events of units that do not keep the line address: the data buffer, the memory port, the snoop unit and the tracker's unexpected-message events. Their tracker field names the transaction, which for the memory port is the AXI ID.
The log then holds until software writes 1 to valid.

When several units report in one cycle, we log the event of the first unit in this order: ingress, filter, tracker, snoop, data buffer, memory port.
Overflow is set by any event that is not logged, which covers an event arriving while valid is set and the other events of a cycle with several.
If the write that clears valid and a new event fall in the same cycle, the new event is logged and valid stays set.
Likewise, an event that sets overflow in the cycle of a write clearing overflow leaves it set.

.. list-table:: Error codes
   :header-rows: 1
   :widths: 10 24 14 52

   * - Code
     - Name
     - ERR_CNT offset
     - Event
   * - 1
     - FLT_CE
     - 0x080
     - Filter word corrected
   * - 2
     - FLT_UE_TAG
     - 0x084
     - Uncorrectable filter tag word
   * - 3
     - FLT_UE_STATE
     - 0x088
     - Uncorrectable filter state word
   * - 4
     - BUF_CE
     - 0x08C
     - Data buffer word corrected
   * - 5
     - BUF_UE
     - 0x090
     - Uncorrectable data buffer word
   * - 6
     - AXI_RD
     - 0x094
     - Error response on a memory read
   * - 7
     - AXI_WR
     - 0x098
     - Error response on a memory write
   * - 8
     - NO_CREDIT
     - 0x09C
     - Request flit from an agent holding no request credit, or from an agent number at or above the configured agent count
   * - 9
     - BAD_OPCODE
     - 0x0A0
     - Request flit with opcode 6 or 7. The flit is dropped and its credit returned
   * - 10
     - UNEXPECTED
     - 0x0A4
     - Answer, CompAck or WriteData that no tracker waits for from that agent. A two-flit SnpRespData or WriteData counts once, or up to twice when its flits interleave with another message (interface specification, Errors)
   * - 11
     - AGENT_OFF
     - 0x0A8
     - Request flit from an agent that is out

The software view of these registers is the C header ``sw/lhn_regs.h``.
